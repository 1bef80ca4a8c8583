`include "vq_assert.svh"

module vq_csr_cmd
  import vq_pkg::*;
  import vq_csr_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 write_i,
    input  logic         [           11:0]       write_addr_i,
    input  logic         [           31:0]       write_data_i,
    output logic         [TABLE_WORDS-1:0][31:0] words_o,
    output logic                                 busy_o,
    output logic                                 done_o,
    output logic                                 cmd_valid_o,
    output vq_cmd_t                              cmd_o,
    input  logic                                 cmd_ready_i,
    input  logic                                 resync_ready_i,
    input  logic                                 release_ready_i,
    input  vq_tbl_resp_t                         tbl_resp_i,
    input  logic                                 slot_done_i,
    input  logic                                 thr_done_i
);

  localparam int unsigned WDATA_WORDS = CMD_DATA_W / 32;
  localparam int unsigned RDATA_WORDS = TBL_DATA_W / 32;
  localparam int unsigned TAIL_W = $clog2(CMD_TAIL + 1);

  typedef enum logic [1:0] {
    CMD_IDLE    = 2'd0,
    CMD_OFFER   = 2'd1,
    CMD_TRAVEL  = 2'd2,
    CMD_TAILING = 2'd3
  } state_e;

  // software-visible registers
  vq_cmd_op_e                         op_q;
  vq_table_e                          table_q;
  logic       [           31:0]       index_q;
  logic       [WDATA_WORDS-1:0][31:0] wdata_q;
  logic       [RDATA_WORDS-1:0][31:0] rdata_q;
  logic                               done_q;
  logic                               start;

  assign start = write_i && write_addr_i == ADDR_TBL_CTRL;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_q <= CMD_NONE;
      table_q <= TBL_LIMITS;
      index_q <= '0;
      wdata_q <= '0;
    end else if (write_i) begin
      if (start) begin
        op_q <= vq_cmd_op_e'(write_data_i[2:0]);
        table_q <= vq_table_e'(write_data_i[7:4]);
      end
      if (write_addr_i == ADDR_TBL_INDEX) begin
        index_q <= write_data_i;
      end
      if (in_range(write_addr_i, ADDR_TBL_WDATA, WDATA_WORDS)) begin
        wdata_q[write_addr_i[3:2]] <= write_data_i;
      end
    end
  end

  // Command flow: offered to the merge, carried by its slot, then a short
  // tail that also waits for the throttle controller to pass the command. A
  // symbol resync is offered only once the scrubbers of the order table and
  // the pattern tracker allow it, and a throttle release-all only once the
  // controller's sweep has made a whole pass since the last one. The offer is
  // registered, so it rises a cycle after the ready and then holds until taken.
  // The command register drives cmd_o alone, so the waits of its operation
  // are kept in flags of their own.

  state_e                  state_q;
  vq_cmd_t                 cmd_q;
  logic       [TAIL_W-1:0] tail_q;
  logic                    valid_q;
  (* keep *)
  logic                    valid_out_q;
  logic                    thr_passed_q;
  logic                    wait_resync_q;
  logic                    wait_release_q;
  vq_cmd_op_e              start_op;
  logic                    start_resync;
  logic                    start_release;
  logic                    start_ready;
  logic                    offer_ready;

  assign start_op = vq_cmd_op_e'(write_data_i[2:0]);
  assign start_resync = start_op == CMD_SYMBOL_RESYNC;
  assign start_release = start_op == CMD_THR_RELEASE;
  assign start_ready = !(start_resync && !resync_ready_i) && !(start_release && !release_ready_i);
  assign offer_ready = !(wait_resync_q && !resync_ready_i) && !(wait_release_q && !release_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CMD_IDLE;
      cmd_q <= '0;
      tail_q <= '0;
      done_q <= 1'b0;
      rdata_q <= '0;
      valid_q <= 1'b0;
      valid_out_q <= 1'b0;
      thr_passed_q <= 1'b0;
      wait_resync_q <= 1'b0;
      wait_release_q <= 1'b0;
    end else begin
      unique case (state_q)
        CMD_IDLE: begin
          if (start) begin
            state_q <= CMD_OFFER;
            valid_q <= start_ready;
            valid_out_q <= start_ready;
            thr_passed_q <= 1'b0;
            wait_resync_q <= start_resync;
            wait_release_q <= start_release;
            cmd_q <= '{
                op: start_op,
                table_id: vq_table_e'(write_data_i[7:4]),
                index: index_q,
                data: wdata_q
            };
            done_q <= 1'b0;
            rdata_q <= '0;
          end
        end
        CMD_OFFER: begin
          if (valid_q && cmd_ready_i) begin
            state_q <= CMD_TRAVEL;
            valid_q <= 1'b0;
            valid_out_q <= 1'b0;
          end else if (offer_ready) begin
            valid_q <= 1'b1;
            valid_out_q <= 1'b1;
          end
        end
        CMD_TRAVEL: begin
          if (slot_done_i) begin
            state_q <= CMD_TAILING;
            tail_q  <= TAIL_W'(CMD_TAIL - 1);
          end
        end
        CMD_TAILING: begin
          if (tail_q != '0) begin
            tail_q <= tail_q - 1'b1;
          end else if (thr_passed_q || thr_done_i) begin
            state_q <= CMD_IDLE;
            done_q  <= 1'b1;
          end
        end
        default: state_q <= CMD_IDLE;
      endcase
      if (state_q != CMD_IDLE && thr_done_i) begin
        thr_passed_q <= 1'b1;
      end
      if (state_q != CMD_IDLE && tbl_resp_i.valid) begin
        rdata_q <= rdata_q | tbl_resp_i.data;
      end
    end
  end

  assign cmd_valid_o = valid_out_q;
  assign cmd_o = cmd_q;
  assign busy_o = state_q != CMD_IDLE;
  assign done_o = done_q;

  // table block as read words
  localparam int unsigned WDATA_BASE = int'(ADDR_TBL_WDATA[6:2]);
  localparam int unsigned RDATA_BASE = int'(ADDR_TBL_RDATA[6:2]);

  always_comb begin
    words_o = '0;
    words_o[ADDR_TBL_CTRL[6:2]][2:0] = op_q;
    words_o[ADDR_TBL_CTRL[6:2]][7:4] = table_q;
    words_o[ADDR_TBL_INDEX[6:2]] = index_q;
    words_o[ADDR_TBL_STATUS[6:2]][1:0] = {done_q, busy_o};
    for (int i = 0; i < WDATA_WORDS; i++) begin
      words_o[WDATA_BASE+i] = wdata_q[i];
    end
    for (int i = 0; i < RDATA_WORDS; i++) begin
      words_o[RDATA_BASE+i] = rdata_q[i];
    end
  end

  `VQ_ASSERT_NEVER(a_cmd_start_busy, clk_i, rst_ni, start && busy_o)
  `VQ_ASSERT(a_cmd_valid_offer, clk_i, rst_ni, valid_q |-> state_q == CMD_OFFER)
  `VQ_ASSERT(a_cmd_resync_ready, clk_i, rst_ni,
             $rose(valid_q) && cmd_q.op == CMD_SYMBOL_RESYNC |-> $past(resync_ready_i))
  `VQ_ASSERT(a_cmd_release_ready, clk_i, rst_ni,
             $rose(valid_q) && cmd_q.op == CMD_THR_RELEASE |-> $past(release_ready_i))
  `VQ_ASSERT(a_cmd_valid_copy, clk_i, rst_ni, valid_out_q == valid_q)
  `VQ_ASSERT_NEVER(a_cmd_thr_done_idle, clk_i, rst_ni, thr_done_i && state_q == CMD_IDLE)
  `VQ_ASSERT(a_cmd_valid_hold, clk_i, rst_ni,
             cmd_valid_o && !cmd_ready_i |=> state_q == CMD_OFFER && $stable(cmd_o))
  `VQ_ASSERT_NEVER(a_cmd_response_idle, clk_i, rst_ni, tbl_resp_i.valid && state_q == CMD_IDLE)
  `VQ_ASSERT_KNOWN(a_cmd_valid_known, clk_i, rst_ni, cmd_valid_o)
  `VQ_ASSERT_KNOWN(a_cmd_ready_known, clk_i, rst_ni, cmd_valid_o ? cmd_ready_i : 1'b0)

endmodule
