`include "vq_assert.svh"

module vq_book_side
  import vq_pkg::*;
  import vq_cfg_pkg::*;
  import vq_book_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  vq_side_op_t                op_i,
    output vq_side_res_t               res_o,
    output logic         [PRICE_W-1:0] search_anchor_o,
    output logic                       agg_overflow_o,
    output logic                       overflow_full_o,
    output logic         [ RESP_W-1:0] read_data_o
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

  assign page_below1 = PAGE_W'(add32(PRICE_W'(op1.price[PRICE_W-1:TICK_W]), '1, 1'b0));
  assign page_below_ok1 = op1.price[PRICE_W-1:TICK_W] != '0;

  // a step brings in the level at match price and pushes out the one at order price
  always_comb begin
    match_price1 = op1.price;
    order_price1 = op1.price;
    if (op1.kind == SOP_STEP) begin
      if (op1.step.up) begin
        match_price1 = PRICE_W'(add32(op1.step.anchor_to, PRICE_W'(WINDOW_TICKS - 1), 1'b0));
        order_price1 = PRICE_W'(add32(op1.step.anchor_to, '1, 1'b0));
      end else begin
        match_price1 = op1.step.anchor_to;
        order_price1 = PRICE_W'(add32(op1.step.anchor_to, PRICE_W'(WINDOW_TICKS), 1'b0));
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

  // The older forwarded result is chosen here, so the execute stage picks only between
  // the latest result, this one word and the ram.
  vq_side_row_t older_row1;
  logic [OCC_BITS-1:0] older_occ1;
  logic [AGG_W-1:0] older_level1;
  vq_side_sel_t sel1;

  assign older_row1 = row_sel1[1] ? res3.row : res4.row;
  assign older_occ1 = row_sel1[1] ? res3.occ : res4.occ;
  assign older_level1 = level_sel1[1] ? res3.level : res4.level;
  assign sel1 = '{young: row_sel1[0], older: row_sel1[1] || row_sel1[2], side: op1.side};

  // stage 2
  localparam int unsigned OCC_SLICE_W = 64;
  localparam int unsigned OCC_SLICES = OCC_BITS / OCC_SLICE_W;

  logic [WINDOW_TICKS-1:0] tick_onehot2_q;
  logic [PAGE_W-1:0] page_below2_q;
  logic page_below_ok2_q;
  logic [PRICE_W-1:0] order_price2_q;
  logic [1:0] level_sel2_q;
  vq_side_row_t older_row2_q;
  logic [OCC_BITS-1:0] older_occ2_q;
  logic [AGG_W-1:0] older_level2_q;

  // The select and the operation's compare values are registered once per far level and
  // once per occupancy slice, so that no single flop drives the whole row. The tests have
  // copies of their own, apart from the ones that steer the row. The copies are kept
  // apart, because synthesis merges equal registers.
  (* keep *)
  vq_side_sel_t [OVERFLOW_LEVELS-1:0] lane_sel2_q;
  (* keep *)
  vq_side_sel_t [OVERFLOW_LEVELS-1:0] test_sel2_q;
  (* keep *)
  vq_side_sel_t window_sel2_q;
  (* keep *)
  vq_side_sel_t [OVERFLOW_LEVELS-1:0] agg_sel2_q;
  (* keep *)
  vq_side_lane_t [OVERFLOW_LEVELS-1:0] lane2_q;
  (* keep *)
  vq_side_sel_t [OCC_SLICES:0] slice2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_sel2_q <= '0;
      slice2_q <= '0;
      lane_sel2_q <= '0;
      test_sel2_q <= '0;
      window_sel2_q <= '0;
      agg_sel2_q <= '0;
    end else begin
      level_sel2_q <= {level_sel1[1] || level_sel1[2], level_sel1[0]};
      window_sel2_q <= sel1;
      for (int s = 0; s <= OCC_SLICES; s++) begin
        slice2_q[s] <= sel1;
      end
      for (int i = 0; i < OVERFLOW_LEVELS; i++) begin
        lane_sel2_q[i] <= sel1;
        test_sel2_q[i] <= sel1;
        agg_sel2_q[i]  <= sel1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    tick_onehot2_q <= tick_onehot1;
    page_below2_q <= page_below1;
    page_below_ok2_q <= page_below_ok1;
    order_price2_q <= order_price1;
    older_row2_q <= older_row1;
    older_occ2_q <= older_occ1;
    older_level2_q <= older_level1;
    for (int i = 0; i < OVERFLOW_LEVELS; i++) begin
      lane2_q[i].add <= op1.kind == SOP_ADD;
      lane2_q[i].bound <= (op1.kind == SOP_ADD) ? ~op1.qty : op1.qty;
      lane2_q[i].addend <= (op1.kind == SOP_ADD) ? op1.qty : ~op1.qty;
      lane2_q[i].match_price <= match_price1;
      lane2_q[i].order_price <= order_price1;
    end
  end

  // The execute loop reads a copy of the latest result of its own. The result register
  // also drives the write data of the RAMs, about thirty macro pins a bit, and the
  // forwarding and search stages.
  (* keep *)
  vq_side_row_t latest_row3_q;
  (* keep *)
  logic [OCC_BITS-1:0] latest_occ3_q;
  (* keep *)
  logic [AGG_W-1:0] latest_level3_q;

  // the search compares every far level and tick with the anchor, from a copy of its own
  (* keep *)
  logic [PRICE_W-1:0] search_anchor3_q;

  // execute on the state left by every older operation
  vq_side_row_t [1:0] bank_row;
  vq_side_row_t ram_row;
  logic [OCC_BITS-1:0] ram_occ;
  vq_side_row_t row_in;
  vq_side_row_t row_old;
  logic [OCC_BITS-1:0] occ_in;
  logic [OCC_BITS-1:0] occ_old;
  logic [AGG_W-1:0] level_in;
  logic [AGG_W-1:0] level_old;

  assign bank_row[0] = vq_side_row_t'(row_rdata[0]);
  assign bank_row[1] = vq_side_row_t'(row_rdata[1]);

  always_comb begin
    vq_side_sel_t top;
    top = slice2_q[OCC_SLICES];
    ram_row.anchor = bank_row[top.side].anchor;
    row_old.anchor = top.older ? older_row2_q.anchor : ram_row.anchor;
    row_in.anchor = top.young ? latest_row3_q.anchor : row_old.anchor;
    for (int i = 0; i < OVERFLOW_LEVELS; i++) begin
      vq_side_sel_t sel;
      sel = lane_sel2_q[i];
      ram_row.level[i].valid = bank_row[sel.side].level[i].valid;
      ram_row.level[i].price = bank_row[sel.side].level[i].price;
      ram_row.level[i].agg = bank_row[agg_sel2_q[i].side].level[i].agg;
      row_old.level[i].valid = sel.older ? older_row2_q.level[i].valid : ram_row.level[i].valid;
      row_old.level[i].price = sel.older ? older_row2_q.level[i].price : ram_row.level[i].price;
      row_old.level[i].agg = agg_sel2_q[i].older ? older_row2_q.level[i].agg : ram_row.level[i].agg;
      row_in.level[i] = sel.young ? latest_row3_q.level[i] : row_old.level[i];
    end
    for (int s = 0; s < OCC_SLICES; s++) begin
      vq_side_sel_t sel;
      sel = slice2_q[s];
      ram_occ[s*OCC_SLICE_W+:OCC_SLICE_W] = occ_rdata[sel.side][s*OCC_SLICE_W+:OCC_SLICE_W];
      occ_old[s*OCC_SLICE_W+:OCC_SLICE_W] =
          sel.older ? older_occ2_q[s*OCC_SLICE_W+:OCC_SLICE_W] : ram_occ[s*OCC_SLICE_W+:OCC_SLICE_W];
      occ_in[s*OCC_SLICE_W+:OCC_SLICE_W] =
          sel.young ? latest_occ3_q[s*OCC_SLICE_W+:OCC_SLICE_W] : occ_old[s*OCC_SLICE_W+:OCC_SLICE_W];
    end
  end

  assign level_old = level_sel2_q[1] ? older_level2_q : level_rdata;
  assign level_in  = level_sel2_q[0] ? latest_level3_q : level_old;

  // Sums with the operation's quantity are formed on the latest result and on the older
  // state alike, so that the loop through the latest result holds no forwarding select
  // in front of an adder.
  logic [AGG_W:0] level_sum;
  logic [AGG_W-1:0] level_diff;
  logic level_drains;
  logic [OVERFLOW_LEVELS-1:0][AGG_W-1:0] far_updated;

  // The far sums on the latest and older states and on the word of each RAM bank are
  // kept apart, because synthesis otherwise shares one adder among them and puts the
  // select back in front of it. The bank is chosen after the sum, so the side's select
  // tree does not lie in front of the adder.
  (* keep *)
  logic [OVERFLOW_LEVELS-1:0][AGG_W-1:0] far_young;
  (* keep *)
  logic [OVERFLOW_LEVELS-1:0][AGG_W-1:0] far_older;
  (* keep *)
  logic [1:0][OVERFLOW_LEVELS-1:0][AGG_W-1:0] far_bank;

  // The far sums use the prefix adder, because synthesis rebuilt the 8-bit pieces of
  // these sums as one ripple chain with the carry of the pieces below fed into the top.
  // The carry out is dropped, as the aggregate tests decide overflow and drain.
  // verilator lint_off PINCONNECTEMPTY
  for (genvar i = 0; i < OVERFLOW_LEVELS; i++) begin : g_far
    vq_prefix_adder #(
        .WIDTH(AGG_W)
    ) u_young (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .left_i (latest_row3_q.level[i].agg),
        .right_i(lane2_q[i].addend),
        .carry_i(!lane2_q[i].add),
        .sum_o  (far_young[i]),
        .carry_o()
    );

    vq_prefix_adder #(
        .WIDTH(AGG_W)
    ) u_older (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .left_i (older_row2_q.level[i].agg),
        .right_i(lane2_q[i].addend),
        .carry_i(!lane2_q[i].add),
        .sum_o  (far_older[i]),
        .carry_o()
    );

    for (genvar b = 0; b < 2; b++) begin : g_bank
      vq_prefix_adder #(
          .WIDTH(AGG_W)
      ) u_bank (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .left_i (bank_row[b].level[i].agg),
          .right_i(lane2_q[i].addend),
          .carry_i(!lane2_q[i].add),
          .sum_o  (far_bank[b][i]),
          .carry_o()
      );
    end
  end
  // verilator lint_on PINCONNECTEMPTY

  always_comb begin
    logic [  AGG_W:0] sum_young;
    logic [  AGG_W:0] sum_old;
    logic [AGG_W-1:0] diff_young;
    logic [AGG_W-1:0] diff_old;
    sum_young  = add32(latest_level3_q, op2.qty, 1'b0);
    sum_old    = add32(level_old, op2.qty, 1'b0);
    diff_young = AGG_W'(sub32(latest_level3_q, op2.qty));
    diff_old   = AGG_W'(sub32(level_old, op2.qty));
    level_sum  = level_sel2_q[0] ? sum_young : sum_old;
    level_diff = level_sel2_q[0] ? diff_young : diff_old;
    level_drains = level_sel2_q[0] ? !gt32(latest_level3_q, op2.qty) : !gt32(level_old, op2.qty);
    for (int i = 0; i < OVERFLOW_LEVELS; i++) begin
      if (agg_sel2_q[i].young) begin
        far_updated[i] = far_young[i];
      end else if (agg_sel2_q[i].older) begin
        far_updated[i] = far_older[i];
      end else begin
        far_updated[i] = far_bank[agg_sel2_q[i].side][i];
      end
    end
  end

  // The execute stage's tests are made on every candidate state at once, the word of
  // each RAM bank among them, so that the forwarding select and the side's bank select
  // come after them and the loop through the latest result holds no wide compare in
  // series with a select.
  localparam int unsigned CANDIDATES = 4;
  localparam int unsigned CAND_BANK = 2;

  function automatic int unsigned source(input vq_side_sel_t sel);
    if (sel.young) begin
      return 0;
    end
    if (sel.older) begin
      return 1;
    end
    return (sel.side == SIDE_BID) ? CAND_BANK : CAND_BANK + 1;
  endfunction

  vq_side_row_t [CANDIDATES-1:0] row_cand;
  logic [CANDIDATES-1:0][OCC_BITS-1:0] occ_cand;
  vq_row_test_t [CANDIDATES-1:0] test_cand;
  vq_row_test_t test_in;

  assign row_cand[0] = latest_row3_q;
  assign row_cand[1] = older_row2_q;
  assign row_cand[CAND_BANK] = bank_row[0];
  assign row_cand[CAND_BANK+1] = bank_row[1];
  assign occ_cand[0] = latest_occ3_q;
  assign occ_cand[1] = older_occ2_q;
  assign occ_cand[CAND_BANK] = occ_rdata[0];
  assign occ_cand[CAND_BANK+1] = occ_rdata[1];

  always_comb begin
    for (int c = 0; c < CANDIDATES; c++) begin
      logic [PRICE_W-1:0] anchor;
      logic same_page;
      logic next_page;
      logic tick_at_or_above;
      anchor = row_cand[c].anchor;
      for (int i = 0; i < OVERFLOW_LEVELS; i++) begin
        vq_ovf_level_t level;
        logic above;
        logic at;
        logic ahead;
        logic above_bound;

        // the side picks the direction after the compare, not its operands before it
        level = row_cand[c].level[i];
        above = gt32(level.price, lane2_q[i].order_price);
        at = level.price == lane2_q[i].order_price;
        ahead = (test_sel2_q[i].side == SIDE_BID) ? above : !(above || at);
        test_cand[c].equal[i] = level.valid && (level.price == lane2_q[i].match_price);
        test_cand[c].ahead[i] = level.valid && ahead;
        // one compare serves both tests, since an add reads only the carry and a
        // subtract only the drain
        above_bound = gt32(level.agg, lane2_q[i].bound);
        test_cand[c].drains[i] = !above_bound;
        test_cand[c].carry[i] = above_bound;
      end
      test_cand[c].occupied = |(occ_cand[c] & tick_onehot2_q);

      // window membership by page and tick: the anchor's page at or above its tick, or
      // the next page below it
      same_page = op2.price[PRICE_W-1:TICK_W] == anchor[PRICE_W-1:TICK_W];
      next_page = page_below_ok2_q && (page_below2_q == anchor[PRICE_W-1:TICK_W]);
      tick_at_or_above = op2.price[TICK_W-1:0] >= anchor[TICK_W-1:0];
      test_cand[c].in_window = (same_page && tick_at_or_above) || (next_page && !tick_at_or_above);
    end
  end

  always_comb begin
    int unsigned window_source;
    window_source = source(window_sel2_q);
    test_in.occupied = test_cand[window_source].occupied;
    test_in.in_window = test_cand[window_source].in_window;
    for (int i = 0; i < OVERFLOW_LEVELS; i++) begin
      int unsigned c;
      c = source(test_sel2_q[i]);
      test_in.equal[i]  = test_cand[c].equal[i];
      test_in.ahead[i]  = test_cand[c].ahead[i];
      test_in.drains[i] = test_cand[c].drains[i];
      test_in.carry[i]  = test_cand[c].carry[i];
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
      .test_i         (test_in),
      .level_sum_i    (level_sum),
      .level_diff_i   (level_diff),
      .level_drains_i (level_drains),
      .far_updated_i  (far_updated),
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
  logic [4:3] live_q;
  logic agg_overflow3_q;
  logic overflow_full3_q;
  logic [RESP_W-1:0] read_data3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
      agg_overflow3_q <= 1'b0;
      overflow_full3_q <= 1'b0;
    end else begin
      live_q <= {live_q[3], op2.kind != SOP_NONE};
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
    latest_row3_q <= row_out;
    latest_occ3_q <= occ_out;
    latest_level3_q <= level_out;
    search_anchor3_q <= row_out.anchor;
    res4_q <= res3_q;
    read_data3_q <= read_data;
  end

  always_comb begin
    res3 = gate(res3_q, live_q[3]);
    res4 = gate(res4_q, live_q[4]);
  end

  // the oldest copy only serves as forwarding data
  logic unused_copies;
  assign unused_copies = ^{res4.engine, res4.row_we, res4.level_we};

  assign res_o = res3;
  assign search_anchor_o = search_anchor3_q;
  assign agg_overflow_o = agg_overflow3_q;
  assign overflow_full_o = overflow_full3_q;
  assign read_data_o = read_data3_q;

  // invariants
`ifndef SYNTHESIS
  logic row_sorted;
  logic row_outside;
  logic occ_level_known;
  logic sel_copies_agree;
  logic latest_copy_agrees;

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

  always_comb begin
    sel_copies_agree = 1'b1;
    for (int i = 0; i < OVERFLOW_LEVELS; i++) begin
      if ((lane_sel2_q[i] != slice2_q[0]) || (test_sel2_q[i] != slice2_q[0]) ||
          (agg_sel2_q[i] != slice2_q[0])) begin
        sel_copies_agree = 1'b0;
      end
    end
    for (int s = 1; s <= OCC_SLICES; s++) begin
      if (slice2_q[s] != slice2_q[0]) begin
        sel_copies_agree = 1'b0;
      end
    end
    if (window_sel2_q != slice2_q[0]) begin
      sel_copies_agree = 1'b0;
    end
  end

  assign latest_copy_agrees = (latest_row3_q === res3_q.row) && (latest_occ3_q === res3_q.occ) &&
      (latest_level3_q === res3_q.level) && (search_anchor3_q === res3_q.row.anchor);

  `VQ_ASSERT(a_row_sorted, clk_i, rst_ni, res3.row_we |-> row_sorted)
  `VQ_ASSERT(a_row_outside, clk_i, rst_ni, res3.row_we |-> row_outside)
  `VQ_ASSERT(a_anchor_range, clk_i, rst_ni, res3.row_we |-> (res3.row.anchor <= MAX_ANCHOR))
  `VQ_ASSERT(a_exact_step_applies, clk_i, rst_ni,
             ((op2.kind == SOP_STEP) && op2.step.exact) |-> step_ok)
  `VQ_ASSERT(a_row_state_known, clk_i, rst_ni,
             ((op2.kind != SOP_NONE) && (op2.kind != SOP_CLEAR)) |-> occ_level_known)
  `VQ_ASSERT(a_level_known, clk_i, rst_ni,
             (has_level(op2.kind) && |(occ_in & tick_onehot2_q)) |-> !$isunknown(level_in))
  `VQ_ASSERT(a_sel_onehot, clk_i, rst_ni, !(slice2_q[0].young && slice2_q[0].older))
  `VQ_ASSERT(a_level_sel_onehot, clk_i, rst_ni, $onehot0(level_sel2_q))
  `VQ_ASSERT(a_sel_copies, clk_i, rst_ni, sel_copies_agree)
  `VQ_ASSERT(a_latest_copy, clk_i, rst_ni, latest_copy_agrees)
`endif

endmodule
