`include "vq_assert.svh"

module vq_validator
  import vq_pkg::*;
  import vq_cfg_pkg::*;
  import vq_front_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  vq_slot_t     slot_i,
    output vq_slot_t     slot_o,
    output vq_tbl_resp_t tbl_resp_o,
    output logic         init_done_o,
    output logic         enable_o
);

  localparam vq_limits_t LIMIT_RESET = '{max_qty: '1, max_price: '1, min_price: '0};

  // initialization sweep
  logic                sweep_q;
  logic [SYMBOL_W-1:0] sweep_index_q;
  logic                init_done_q;
  (* keep *)
  logic                enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q       <= 1'b1;
      sweep_index_q <= '0;
      init_done_q   <= 1'b0;
      enable_q      <= 1'b0;
    end else if (sweep_q) begin
      sweep_index_q <= sweep_index_q + 1'b1;
      if (32'(sweep_index_q) == SYMBOLS - 1) begin
        sweep_q     <= 1'b0;
        init_done_q <= 1'b1;
        enable_q    <= 1'b1;
      end
    end
  end

  // the unit's port and the unit's own logic each have a copy of the flag
  assign init_done_o = init_done_q;
  assign enable_o = enable_q;

  // table access; a write and every later read meet in this cycle's order,
  // so no forwarding is needed
  logic                      is_event;
  logic                      is_command;
  logic                      index_in_range;
  logic                      table_write;
  logic                      table_read;
  logic                      write_enable;
  logic       [SYMBOL_W-1:0] write_address;
  logic       [ LIMIT_W-1:0] write_data;
  logic       [SYMBOL_W-1:0] read_address;
  vq_limits_t                limits;

  assign is_event = slot_i.kind == SLOT_EVENT;
  assign is_command = slot_i.kind == SLOT_COMMAND;
  assign index_in_range = slot_i.cmd.index < SYMBOLS;
  assign table_write = is_command && slot_i.cmd.op == CMD_TABLE_WRITE
      && slot_i.cmd.table_id == TBL_LIMITS && index_in_range;
  assign table_read = is_command && slot_i.cmd.op == CMD_TABLE_READ
      && slot_i.cmd.table_id == TBL_LIMITS;

  always_comb begin
    write_enable  = table_write;
    write_address = slot_i.cmd.index[SYMBOL_W-1:0];
    write_data    = slot_i.cmd.data[LIMIT_W-1:0];
    if (sweep_q) begin
      write_enable  = 1'b1;
      write_address = sweep_index_q;
      write_data    = LIMIT_RESET;
    end
  end

  assign read_address = is_event ? slot_i.msg.symbol[SYMBOL_W-1:0] : slot_i.cmd.index[SYMBOL_W-1:0];

  vq_ram_1r1w #(
      .WIDTH       (LIMIT_W),
      .DEPTH       (SYMBOLS),
      .READ_LATENCY(2)
  ) u_limits (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (write_enable),
      .waddr_i(write_address),
      .wdata_i(write_data),
      .re_i   (is_event || table_read),
      .raddr_i(read_address),
      .rdata_o(limits)
  );

  // range checks that need no table
  vq_early_t early;
  logic heartbeat;

  assign heartbeat = slot_i.msg.msg_type == MSG_HEARTBEAT;

  always_comb begin
    early.session = 32'(slot_i.msg.session) >= SESSIONS;
    early.symbol = !heartbeat && 32'(slot_i.msg.symbol) >= SYMBOLS;
    early.participant = !heartbeat && 32'(slot_i.msg.participant) >= PARTICIPANTS;
    early.uses_price = slot_i.msg.msg_type inside {MSG_ADD, MSG_REPLACE};
    early.uses_qty = slot_i.msg.msg_type inside {MSG_ADD, MSG_PARTIAL, MSG_REPLACE, MSG_EXECUTE};
    early.read_in_range = index_in_range;
  end

  // two stages while the table is read
  vq_slot_t  slot_a_q;
  vq_slot_t  slot_b_q;
  vq_early_t early_a_q;
  vq_early_t early_b_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_a_q  <= '0;
      slot_b_q  <= '0;
      early_a_q <= '0;
      early_b_q <= '0;
    end else begin
      slot_a_q  <= slot_i;
      slot_b_q  <= slot_a_q;
      early_a_q <= early;
      early_b_q <= early_a_q;
    end
  end

  // cause, first failing check in the order of the cause table; the
  // sequencer later puts its own causes between session range and unknown type
  vq_cause_e cause;
  logic      price_bad;
  logic      qty_bad;

  assign price_bad = early_b_q.uses_price
      && (slot_b_q.msg.price < limits.min_price || slot_b_q.msg.price > limits.max_price);
  assign qty_bad = early_b_q.uses_qty
      && (slot_b_q.msg.qty == '0 || slot_b_q.msg.qty > limits.max_qty);

  always_comb begin
    cause = slot_b_q.cause;
    if (slot_b_q.cause == CAUSE_CRC) begin
      cause = CAUSE_CRC;
    end else if (early_b_q.session) begin
      cause = CAUSE_SESSION_RANGE;
    end else if (slot_b_q.cause == CAUSE_UNKNOWN_TYPE) begin
      cause = CAUSE_UNKNOWN_TYPE;
    end else if (early_b_q.symbol) begin
      cause = CAUSE_SYMBOL_RANGE;
    end else if (early_b_q.participant) begin
      cause = CAUSE_PARTICIPANT_RANGE;
    end else if (price_bad) begin
      cause = CAUSE_PRICE_RANGE;
    end else if (qty_bad) begin
      cause = CAUSE_QTY_RANGE;
    end
  end

  // output
  vq_slot_t     slot_q;
  vq_tbl_resp_t resp_q;
  logic         read_b;

  assign read_b = slot_b_q.kind == SLOT_COMMAND && slot_b_q.cmd.op == CMD_TABLE_READ
      && slot_b_q.cmd.table_id == TBL_LIMITS;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
      resp_q <= '0;
    end else begin
      slot_q <= slot_b_q;
      if (slot_b_q.kind == SLOT_EVENT) begin
        slot_q.cause <= cause;
      end
      resp_q <= '0;
      if (read_b) begin
        resp_q.valid <= 1'b1;
        if (early_b_q.read_in_range) begin
          resp_q.data[LIMIT_W-1:0] <= limits;
        end
      end
    end
  end

  assign slot_o = slot_q;
  assign tbl_resp_o = resp_q;

  `VQ_ASSERT_NEVER(a_val_slot_in_sweep, clk_i, rst_ni, sweep_q && slot_i.kind != SLOT_EMPTY)
  `VQ_ASSERT(a_val_resp_with_slot, clk_i, rst_ni, tbl_resp_o.valid |-> slot_o.kind == SLOT_COMMAND)
  `VQ_ASSERT(a_val_cause_event, clk_i, rst_ni,
             slot_o.kind != SLOT_EVENT |-> slot_o.cause == CAUSE_NONE)
  `VQ_ASSERT_KNOWN(a_val_cause_known, clk_i, rst_ni,
                   slot_o.kind == SLOT_EVENT ? slot_o.cause : CAUSE_NONE)
  `VQ_ASSERT_KNOWN(a_val_done_known, clk_i, rst_ni, init_done_o)
  `VQ_ASSERT(a_val_done_copy, clk_i, rst_ni, enable_o == init_done_o)
  `VQ_ASSERT(a_val_done_sweep, clk_i, rst_ni, init_done_o == !sweep_q)

endmodule
