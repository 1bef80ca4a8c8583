`include "vq_assert.svh"

module vq_book_side
  import vq_pkg::*;
  import vq_cfg_pkg::*;
  import vq_book_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  vq_side_op_t               op_i,
    output vq_side_res_t              res_o,
    output logic                      agg_overflow_o,
    output logic                      overflow_full_o,
    output logic         [RESP_W-1:0] read_data_o
);

  localparam int unsigned OCC_BITS = WINDOW_TICKS;
  localparam int unsigned ROW_BITS = $bits(vq_side_row_t);

  function automatic vq_side_res_t gate(input vq_side_res_t res, input logic live);
    vq_side_res_t gated;
    gated = res;
    if (!live) begin
      gated.kind = SOP_NONE;
      gated.row_we = 1'b0;
      gated.level_we = 1'b0;
    end
    return gated;
  endfunction

  // rams
  logic [AGG_W-1:0] level_rdata;
  logic [1:0][OCC_BITS-1:0] occ_rdata;
  logic [1:0][ROW_BITS-1:0] row_rdata;
  logic read_row;
  logic read_level;

  vq_side_res_t res3;
  vq_side_res_t res4;
  vq_side_res_t res5;

  assign read_row   = op_i.kind != SOP_NONE;
  assign read_level = has_level(op_i.kind);

  vq_ram_1r1w #(
      .WIDTH       (AGG_W),
      .DEPTH       (LEVELS),
      .READ_LATENCY(2)
  ) u_level_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (res3.level_we),
      .waddr_i({res3.symbol, res3.side, res3.tick}),
      .wdata_i(res3.level),
      .re_i   (read_level),
      .raddr_i({op_i.symbol, op_i.side, op_i.tick}),
      .rdata_o(level_rdata)
  );

  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic write_bank;

    assign write_bank = res3.row_we && ((res3.kind == SOP_CLEAR) || (res3.side == vq_side_e'(b)));

    vq_ram_1r1w #(
        .WIDTH       (OCC_BITS),
        .DEPTH       (SYMBOLS),
        .READ_LATENCY(2)
    ) u_occ_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (write_bank),
        .waddr_i(res3.symbol),
        .wdata_i(res3.occ),
        .re_i   (read_row),
        .raddr_i(op_i.symbol),
        .rdata_o(occ_rdata[b])
    );

    vq_ram_1r1w #(
        .WIDTH       (ROW_BITS),
        .DEPTH       (SYMBOLS),
        .READ_LATENCY(2)
    ) u_row_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (write_bank),
        .waddr_i(res3.symbol),
        .wdata_i(res3.row),
        .re_i   (read_row),
        .raddr_i(op_i.symbol),
        .rdata_o(row_rdata[b])
    );
  end

  // stage 1
  vq_side_op_t op1_q;
  vq_side_op_t op2_q;
  vq_side_op_t op1;
  vq_side_op_t op2;
  logic live1_q;
  logic live2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live1_q <= 1'b0;
      live2_q <= 1'b0;
    end else begin
      live1_q <= op_i.kind != SOP_NONE;
      live2_q <= op1.kind != SOP_NONE;
    end
  end

  always_ff @(posedge clk_i) begin
    op1_q <= op_i;
    op2_q <= op1;
  end

  always_comb begin
    op1 = op1_q;
    op1.kind = live1_q ? op1_q.kind : SOP_NONE;
    op2 = op2_q;
    op2.kind = live2_q ? op2_q.kind : SOP_NONE;
  end

  // prices the execute stage compares against
  logic [WINDOW_TICKS-1:0] tick_onehot1;
  logic [PAGE_W-1:0] page_below1;
  logic page_below_ok1;
  logic [PRICE_W-1:0] match_price1;
  logic [PRICE_W-1:0] order_price1;

  always_comb begin
    tick_onehot1 = '0;
    tick_onehot1[op1.tick] = 1'b1;
  end

  assign page_below1 = op1.price[PRICE_W-1:TICK_W] - PAGE_W'(1);
  assign page_below_ok1 = op1.price[PRICE_W-1:TICK_W] != '0;

  // a step brings in the level at match price and pushes out the one at order price
  always_comb begin
    match_price1 = op1.price;
    order_price1 = op1.price;
    if (op1.kind == SOP_STEP) begin
      if (op1.step.up) begin
        match_price1 = op1.step.anchor_to + PRICE_W'(WINDOW_TICKS - 1);
        order_price1 = op1.step.anchor_to - PRICE_W'(1);
      end else begin
        match_price1 = op1.step.anchor_to;
        order_price1 = op1.step.anchor_to + PRICE_W'(WINDOW_TICKS);
      end
    end
  end

  // forwarding selects for stage 2, youngest first
  vq_side_tag_t tag1;
  vq_side_tag_t [2:0] older_tag;
  logic [2:0][TICK_W-1:0] older_tick;
  logic [2:0] row_hit1;
  logic [2:0] level_hit1;
  logic [2:0] row_sel1;
  logic [2:0] level_sel1;

  assign tag1 = '{kind: op1.kind, symbol: op1.symbol, side: op1.side};
  assign older_tag[0] = '{kind: op2.kind, symbol: op2.symbol, side: op2.side};
  assign older_tag[1] = '{kind: res3.kind, symbol: res3.symbol, side: res3.side};
  assign older_tag[2] = '{kind: res4.kind, symbol: res4.symbol, side: res4.side};
  assign older_tick[0] = op2.tick;
  assign older_tick[1] = res3.tick;
  assign older_tick[2] = res4.tick;

  always_comb begin
    for (int k = 0; k < 3; k++) begin
      row_hit1[k] = row_hit(older_tag[k], tag1.symbol, tag1.side);
      level_hit1[k] = has_level(older_tag[k].kind) && has_level(tag1.kind) &&
          (older_tag[k].symbol == tag1.symbol) && (older_tag[k].side == tag1.side) &&
          (older_tick[k] == op1.tick);
    end
    row_sel1[0]   = row_hit1[0];
    row_sel1[1]   = row_hit1[1] && !row_hit1[0];
    row_sel1[2]   = row_hit1[2] && !row_hit1[1] && !row_hit1[0];
    level_sel1[0] = level_hit1[0];
    level_sel1[1] = level_hit1[1] && !level_hit1[0];
    level_sel1[2] = level_hit1[2] && !level_hit1[1] && !level_hit1[0];
  end

  // stage 2
  logic [WINDOW_TICKS-1:0] tick_onehot2_q;
  logic [PAGE_W-1:0] page_below2_q;
  logic page_below_ok2_q;
  logic [PRICE_W-1:0] match_price2_q;
  logic [PRICE_W-1:0] order_price2_q;
  logic [2:0] row_sel2_q;
  logic [2:0] level_sel2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_sel2_q   <= '0;
      level_sel2_q <= '0;
    end else begin
      row_sel2_q   <= row_sel1;
      level_sel2_q <= level_sel1;
    end
  end

  always_ff @(posedge clk_i) begin
    tick_onehot2_q <= tick_onehot1;
    page_below2_q <= page_below1;
    page_below_ok2_q <= page_below_ok1;
    match_price2_q <= match_price1;
    order_price2_q <= order_price1;
  end

  // execute on the state left by every older operation
  vq_side_row_t row_in;
  logic [OCC_BITS-1:0] occ_in;
  logic [AGG_W-1:0] level_in;

  always_comb begin
    if (row_sel2_q[0]) begin
      row_in = res3.row;
      occ_in = res3.occ;
    end else if (row_sel2_q[1]) begin
      row_in = res4.row;
      occ_in = res4.occ;
    end else if (row_sel2_q[2]) begin
      row_in = res5.row;
      occ_in = res5.occ;
    end else begin
      row_in = vq_side_row_t'(row_rdata[op2.side]);
      occ_in = occ_rdata[op2.side];
    end
    if (level_sel2_q[0]) begin
      level_in = res3.level;
    end else if (level_sel2_q[1]) begin
      level_in = res4.level;
    end else if (level_sel2_q[2]) begin
      level_in = res5.level;
    end else begin
      level_in = level_rdata;
    end
  end

  vq_side_row_t row_out;
  logic [OCC_BITS-1:0] occ_out;
  logic [AGG_W-1:0] level_out;
  logic row_we;
  logic level_we;
  logic agg_overflow;
  logic overflow_full;
  logic step_ok;
  logic [RESP_W-1:0] read_data;

  vq_book_exec u_exec (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .op_i           (op2),
      .tick_onehot_i  (tick_onehot2_q),
      .page_below_i   (page_below2_q),
      .page_below_ok_i(page_below_ok2_q),
      .match_price_i  (match_price2_q),
      .order_price_i  (order_price2_q),
      .row_i          (row_in),
      .occ_i          (occ_in),
      .level_i        (level_in),
      .row_o          (row_out),
      .occ_o          (occ_out),
      .level_o        (level_out),
      .row_we_o       (row_we),
      .level_we_o     (level_we),
      .agg_overflow_o (agg_overflow),
      .overflow_full_o(overflow_full),
      .step_ok_o      (step_ok),
      .read_data_o    (read_data)
  );

  // results, written at stage 3 and kept for forwarding until the ram returns them
  vq_side_res_t res3_q;
  vq_side_res_t res4_q;
  vq_side_res_t res5_q;
  logic [5:3] live_q;
  logic agg_overflow3_q;
  logic overflow_full3_q;
  logic [RESP_W-1:0] read_data3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
      agg_overflow3_q <= 1'b0;
      overflow_full3_q <= 1'b0;
    end else begin
      live_q <= {live_q[4:3], op2.kind != SOP_NONE};
      agg_overflow3_q <= agg_overflow;
      overflow_full3_q <= overflow_full;
    end
  end

  always_ff @(posedge clk_i) begin
    res3_q <= '{
        kind: op2.kind,
        engine: op2.engine,
        symbol: op2.symbol,
        side: op2.side,
        tick: op2.tick,
        row_we: row_we,
        level_we: level_we,
        row: row_out,
        occ: occ_out,
        level: level_out
    };
    res4_q <= res3_q;
    res5_q <= res4_q;
    read_data3_q <= read_data;
  end

  always_comb begin
    res3 = gate(res3_q, live_q[3]);
    res4 = gate(res4_q, live_q[4]);
    res5 = gate(res5_q, live_q[5]);
  end

  // the two oldest copies only serve as forwarding data
  logic unused_copies;
  assign unused_copies = ^{res4.engine, res4.row_we, res4.level_we, res5.kind, res5.engine,
                           res5.symbol, res5.side, res5.tick, res5.row_we, res5.level_we};

  assign res_o = res3;
  assign agg_overflow_o = agg_overflow3_q;
  assign overflow_full_o = overflow_full3_q;
  assign read_data_o = read_data3_q;

  // invariants
`ifndef SYNTHESIS
  logic row_sorted;
  logic row_outside;
  logic occ_level_known;

  // far levels stay packed, strictly sorted best first, non-empty and outside the window
  always_comb begin
    row_sorted  = 1'b1;
    row_outside = 1'b1;
    for (int i = 0; i < OVERFLOW_LEVELS; i++) begin
      vq_ovf_level_t here;
      here = res3.row.level[i];
      if (here.valid) begin
        if ((here.agg == '0) ||
            ((here.price >= res3.row.anchor) &&
             ({1'b0, here.price} <= {1'b0, res3.row.anchor} + (PRICE_W + 1)'(WINDOW_TICKS - 1)))) begin
          row_outside = 1'b0;
        end
      end
      if (i > 0) begin
        logic prev_valid;
        logic [PRICE_W-1:0] prev_price;
        prev_valid = res3.row.level[i-1].valid;
        prev_price = res3.row.level[i-1].price;
        if (here.valid && !prev_valid) begin
          row_sorted = 1'b0;
        end
        if (here.valid && (res3.side == SIDE_BID) && (here.price >= prev_price)) begin
          row_sorted = 1'b0;
        end
        if (here.valid && (res3.side == SIDE_ASK) && (here.price <= prev_price)) begin
          row_sorted = 1'b0;
        end
      end
    end
  end

  assign occ_level_known = !$isunknown(occ_in) && !$isunknown(row_in);

  `VQ_ASSERT(a_row_sorted, clk_i, rst_ni, res3.row_we |-> row_sorted)
  `VQ_ASSERT(a_row_outside, clk_i, rst_ni, res3.row_we |-> row_outside)
  `VQ_ASSERT(a_anchor_range, clk_i, rst_ni, res3.row_we |-> (res3.row.anchor <= MAX_ANCHOR))
  `VQ_ASSERT(a_exact_step_applies, clk_i, rst_ni,
             ((op2.kind == SOP_STEP) && op2.step.exact) |-> step_ok)
  `VQ_ASSERT(a_row_state_known, clk_i, rst_ni,
             ((op2.kind != SOP_NONE) && (op2.kind != SOP_CLEAR)) |-> occ_level_known)
  `VQ_ASSERT(a_level_known, clk_i, rst_ni,
             (has_level(op2.kind) && |(occ_in & tick_onehot2_q)) |-> !$isunknown(level_in))
  `VQ_ASSERT(a_sel_onehot, clk_i, rst_ni, $onehot0(row_sel2_q) && $onehot0(level_sel2_q))
`endif

endmodule
