`include "vq_assert.svh"

// assertions alone use the clock and reset
module vq_book_exec
  import vq_pkg::*;
  import vq_cfg_pkg::*;
  import vq_book_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  vq_side_op_t                                   op_i,
    input  logic         [   WINDOW_TICKS-1:0]            tick_onehot_i,
    input  vq_row_test_t                                  test_i,
    input  logic         [            AGG_W:0]            level_sum_i,
    input  logic         [          AGG_W-1:0]            level_diff_i,
    input  logic                                          level_drains_i,
    input  logic         [OVERFLOW_LEVELS-1:0][AGG_W-1:0] far_updated_i,
    input  logic         [        PRICE_W-1:0]            order_price_i,
    input  vq_side_row_t                                  row_i,
    input  logic         [   WINDOW_TICKS-1:0]            occ_i,
    input  logic         [          AGG_W-1:0]            level_i,
    output vq_side_row_t                                  row_o,
    output logic         [   WINDOW_TICKS-1:0]            occ_o,
    output logic         [          AGG_W-1:0]            level_o,
    output logic                                          row_we_o,
    output logic                                          level_we_o,
    output logic                                          agg_overflow_o,
    output logic                                          overflow_full_o,
    output logic                                          step_ok_o,
    output logic         [         RESP_W-1:0]            read_data_o
);

  logic occupied;
  logic [AGG_W-1:0] level_now;
  logic [PRICE_W-1:0] anchor;
  logic in_window;

  assign anchor = row_i.anchor;

  // the level ram is never cleared, so its word counts only under an occupied tick
  assign occupied = test_i.occupied;
  assign level_now = occupied ? level_i : '0;
  assign in_window = test_i.in_window;

  // window level
  logic [AGG_W:0] level_sum;
  logic [AGG_W-1:0] level_diff;
  logic level_drains;
  logic window_overflow;
  logic [AGG_W-1:0] window_level;
  logic window_occupied;

  assign level_sum = level_sum_i;
  assign level_diff = level_diff_i;
  assign level_drains = level_drains_i;
  // the sum is formed for a subtract too, where its carry means no overflow
  assign window_overflow = (op_i.kind == SOP_ADD) && occupied && level_sum[AGG_W];

  always_comb begin
    if (op_i.kind == SOP_ADD) begin
      window_occupied = occupied || (op_i.qty != '0);
      if (!occupied) begin
        window_level = op_i.qty;
      end else if (level_sum[AGG_W]) begin
        window_level = level_i;
      end else begin
        window_level = level_sum[AGG_W-1:0];
      end
    end else begin
      window_occupied = occupied && !level_drains;
      window_level = window_occupied ? level_diff : '0;
    end
  end

  // overflow
  vq_edit_e edit;
  logic anchor_ok;
  vq_ovf_level_t move_level;
  vq_ovf_level_t [OVERFLOW_LEVELS-1:0] ovf_level;
  logic match;
  logic [AGG_W-1:0] match_agg;
  logic ovf_agg_overflow;
  logic ovf_full;
  logic move_ok;

  assign anchor_ok  = anchor == op_i.step.anchor_from;
  assign move_level = '{valid: 1'b1, price: order_price_i, agg: level_i};

  always_comb begin
    edit = EDIT_NONE;
    unique case (op_i.kind)
      SOP_ADD:  edit = in_window ? EDIT_NONE : EDIT_ADD;
      SOP_SUB:  edit = in_window ? EDIT_NONE : EDIT_SUB;
      SOP_STEP: edit = anchor_ok ? EDIT_MOVE : EDIT_NONE;
      default:  ;
    endcase
  end

  vq_book_ovf_edit u_edit (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .edit_i        (edit),
      .order_price_i (order_price_i),
      .qty_i         (op_i.qty),
      .equal_i       (test_i.equal),
      .ahead_i       (test_i.ahead),
      .drains_i      (test_i.drains),
      .carry_i       (test_i.carry),
      .updated_i     (far_updated_i),
      .move_out_i    (occupied),
      .move_level_i  (move_level),
      .level_i       (row_i.level),
      .level_o       (ovf_level),
      .match_o       (match),
      .match_agg_o   (match_agg),
      .agg_overflow_o(ovf_agg_overflow),
      .full_o        (ovf_full),
      .move_ok_o     (move_ok)
  );

  // results
  logic set_tick;
  logic tick_value;

  always_comb begin
    row_o = row_i;
    row_o.level = ovf_level;
    set_tick = 1'b0;
    tick_value = 1'b0;
    level_o = level_now;
    level_we_o = 1'b0;
    row_we_o = 1'b0;
    agg_overflow_o = 1'b0;
    overflow_full_o = 1'b0;
    step_ok_o = 1'b0;
    unique case (op_i.kind)
      SOP_ADD, SOP_SUB: begin
        row_we_o = 1'b1;
        if (in_window) begin
          set_tick = 1'b1;
          tick_value = window_occupied;
          level_o = window_level;
          level_we_o = 1'b1;
          agg_overflow_o = window_overflow;
        end else begin
          agg_overflow_o  = ovf_agg_overflow;
          overflow_full_o = ovf_full;
        end
      end
      SOP_STEP: begin
        row_we_o  = 1'b1;
        step_ok_o = move_ok;
        if (move_ok) begin
          row_o.anchor = op_i.step.anchor_to;
          set_tick = 1'b1;
          tick_value = match;
          level_o = match ? match_agg : '0;
          level_we_o = 1'b1;
        end
      end
      SOP_CLEAR: begin
        row_we_o = 1'b1;
        row_o = '0;
      end
      default: ;
    endcase
  end

  always_comb begin
    if (op_i.kind == SOP_CLEAR) begin
      occ_o = '0;
    end else if (set_tick) begin
      occ_o = (occ_i & ~tick_onehot_i) | (tick_value ? tick_onehot_i : '0);
    end else begin
      occ_o = occ_i;
    end
  end

  // table reads
  vq_ovf_level_t read_level;

  assign read_level = row_i.level[op_i.entry];

  always_comb begin
    read_data_o = '0;
    if (op_i.kind == SOP_LEVEL_READ) begin
      if (in_window) begin
        read_data_o[AGG_W-1:0] = level_now;
      end else begin
        read_data_o[AGG_W-1:0] = match ? match_agg : '0;
      end
    end else if (op_i.kind == SOP_OVF_READ) begin
      read_data_o[31:0] = read_level.agg;
      read_data_o[63:32] = read_level.price;
      read_data_o[64] = read_level.valid;
      read_data_o[127:96] = anchor;
    end
  end

  logic unused_op;
  assign unused_op = ^{op_i.engine, op_i.symbol, op_i.side, op_i.tick, op_i.price, op_i.step.up,
                       op_i.step.exact};

  `VQ_ASSERT(a_tick_onehot, clk_i, rst_ni, (op_i.kind != SOP_NONE) |-> $onehot(tick_onehot_i))
  `VQ_ASSERT(a_step_anchor, clk_i, rst_ni, move_ok |-> anchor_ok)
  `VQ_ASSERT(a_level_write_tick, clk_i, rst_ni, level_we_o |-> set_tick)
  `VQ_ASSERT(
      a_window_or_overflow, clk_i, rst_ni,
      ((op_i.kind == SOP_ADD) || (op_i.kind == SOP_SUB)) |-> (in_window == (edit == EDIT_NONE)))

endmodule
