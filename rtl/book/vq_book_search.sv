`include "vq_assert.svh"

module vq_book_search
  import vq_pkg::*;
  import vq_cfg_pkg::*;
  import vq_book_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  vq_side_res_t               res_i,
    input  logic         [PRICE_W-1:0] anchor_i,
    output vq_best_t                   best_o,
    output vq_plan_t                   plan_o,
    output logic         [  ROW_W-1:0] next_row_o
);

  localparam int unsigned N = OVERFLOW_LEVELS;

  function automatic logic [GROUP_IDX_W-1:0] group_msb(input logic [GROUP_W-1:0] bits);
    logic [GROUP_IDX_W-1:0] index;
    index = '0;
    for (int i = 0; i < GROUP_W; i++) begin
      if (bits[i]) index = GROUP_IDX_W'(i);
    end
    return index;
  endfunction

  function automatic logic [GROUP_IDX_W-1:0] group_lsb(input logic [GROUP_W-1:0] bits);
    logic [GROUP_IDX_W-1:0] index;
    index = '0;
    for (int i = GROUP_W - 1; i >= 0; i--) begin
      if (bits[i]) index = GROUP_IDX_W'(i);
    end
    return index;
  endfunction

  function automatic logic [GROUP_SEL_W-1:0] pick_msb(input logic [GROUPS-1:0] bits);
    logic [GROUP_SEL_W-1:0] index;
    index = '0;
    for (int i = 0; i < GROUPS; i++) begin
      if (bits[i]) index = GROUP_SEL_W'(i);
    end
    return index;
  endfunction

  function automatic logic [GROUP_SEL_W-1:0] pick_lsb(input logic [GROUPS-1:0] bits);
    logic [GROUP_SEL_W-1:0] index;
    index = '0;
    for (int i = GROUPS - 1; i >= 0; i--) begin
      if (bits[i]) index = GROUP_SEL_W'(i);
    end
    return index;
  endfunction

  logic [7:4] live_q;

  // stage 3, group scan of the window and far levels around it
  logic [PRICE_W-1:0] anchor3;
  logic [WINDOW_TICKS-1:0] upper_page;
  logic [WINDOW_TICKS-1:0] upper_occ;
  logic [WINDOW_TICKS-1:0] lower_occ;
  logic [N-1:0] valid3;
  logic [N-1:0] above3;
  logic [N-1:0] prefix3;
  logic [N-1:0] prefix_next3;
  logic [N-1:0] prefix_prev3;
  logic [N-1:0] last_in_prefix;
  logic [N-1:0] first_after_prefix;
  vq_best_t prefix_last;
  vq_best_t prefix_after;
  vq_scan_t scan_d;
  vq_scan_t scan_q;

  assign anchor3 = anchor_i;

  // ticks below the anchor tick hold prices of the next page up
  always_comb begin
    for (int s = 0; s < WINDOW_TICKS; s++) begin
      upper_page[s] = TICK_W'(s) < anchor3[TICK_W-1:0];
    end
  end

  assign upper_occ = res_i.occ & upper_page;
  assign lower_occ = res_i.occ & ~upper_page;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      valid3[i] = res_i.row.level[i].valid;
      above3[i] = valid3[i] && (res_i.row.level[i].price > anchor3);
    end
  end

  // bids hold the far levels above the window first, asks those below
  assign prefix3 = (res_i.side == SIDE_BID) ? above3 : (valid3 & ~above3);
  assign prefix_next3 = {1'b0, prefix3[N-1:1]};
  assign prefix_prev3 = {prefix3[N-2:0], 1'b0};
  assign last_in_prefix = prefix3 & ~prefix_next3;
  assign first_after_prefix = valid3 & ~prefix3 & (prefix_prev3 | N'(1));

  always_comb begin
    prefix_last  = '0;
    prefix_after = '0;
    for (int i = 0; i < N; i++) begin
      prefix_last.price |= last_in_prefix[i] ? res_i.row.level[i].price : '0;
      prefix_after.price |= first_after_prefix[i] ? res_i.row.level[i].price : '0;
    end
    prefix_last.valid  = |last_in_prefix;
    prefix_after.valid = |first_after_prefix;
  end

  always_comb begin
    scan_d.kind = res_i.kind;
    scan_d.engine = res_i.engine;
    scan_d.symbol = res_i.symbol;
    scan_d.side = res_i.side;
    scan_d.anchor = anchor3;
    scan_d.next_page = PAGE_W'(add32(PRICE_W'(anchor3[PRICE_W-1:TICK_W]), '0, 1'b1));
    for (int g = 0; g < GROUPS; g++) begin
      scan_d.upper_any[g] = |upper_occ[g*GROUP_W+:GROUP_W];
      scan_d.upper_msb[g] = group_msb(upper_occ[g*GROUP_W+:GROUP_W]);
      scan_d.upper_lsb[g] = group_lsb(upper_occ[g*GROUP_W+:GROUP_W]);
      scan_d.lower_any[g] = |lower_occ[g*GROUP_W+:GROUP_W];
      scan_d.lower_msb[g] = group_msb(lower_occ[g*GROUP_W+:GROUP_W]);
      scan_d.lower_lsb[g] = group_lsb(lower_occ[g*GROUP_W+:GROUP_W]);
    end
    scan_d.top = '{valid: valid3[0], price: res_i.row.level[0].price};
    scan_d.top_above = above3[0];
    if (res_i.side == SIDE_BID) begin
      scan_d.next_up   = prefix_last;
      scan_d.next_down = prefix_after;
    end else begin
      scan_d.next_up   = prefix_after;
      scan_d.next_down = prefix_last;
    end
    scan_d.full = valid3[N-1];
  end

  // stage 4, lowest and highest occupied ticks and best price of the side
  logic upper_any4;
  logic lower_any4;
  logic [TICK_W-1:0] upper_high4;
  logic [TICK_W-1:0] upper_low4;
  logic [TICK_W-1:0] lower_high4;
  logic [TICK_W-1:0] lower_low4;
  logic [PAGE_W-1:0] page4;
  vq_span_t span_d;
  vq_span_t span_q;

  always_comb begin
    logic [GROUP_SEL_W-1:0] group;
    upper_any4 = |scan_q.upper_any;
    lower_any4 = |scan_q.lower_any;
    group = pick_msb(scan_q.upper_any);
    upper_high4 = {group, scan_q.upper_msb[group]};
    group = pick_lsb(scan_q.upper_any);
    upper_low4 = {group, scan_q.upper_lsb[group]};
    group = pick_msb(scan_q.lower_any);
    lower_high4 = {group, scan_q.lower_msb[group]};
    group = pick_lsb(scan_q.lower_any);
    lower_low4 = {group, scan_q.lower_lsb[group]};
  end

  assign page4 = scan_q.anchor[PRICE_W-1:TICK_W];

  always_comb begin
    span_d.kind = live_q[4] ? scan_q.kind : SOP_NONE;
    span_d.engine = scan_q.engine;
    span_d.symbol = scan_q.symbol;
    span_d.side = scan_q.side;
    span_d.anchor = scan_q.anchor;
    span_d.occupied = upper_any4 || lower_any4;
    span_d.high = upper_any4 ? {scan_q.next_page, upper_high4} : {page4, lower_high4};
    span_d.low = lower_any4 ? {page4, lower_low4} : {scan_q.next_page, upper_low4};
    span_d.next_up = scan_q.next_up;
    span_d.next_down = scan_q.next_down;
    span_d.full = scan_q.full;

    // a far level beats the window only on the aggressive side of it
    if (scan_q.top.valid && (scan_q.top_above == (scan_q.side == SIDE_BID))) begin
      span_d.best = scan_q.top;
    end else if (span_d.occupied) begin
      span_d.best.valid = 1'b1;
      span_d.best.price = (scan_q.side == SIDE_BID) ? span_d.high : span_d.low;
    end else begin
      span_d.best = scan_q.top;
    end
  end

  // stage 5, target anchor and the bounds of one step, with every wide add here
  logic [PRICE_W:0] target_diff;
  logic [PRICE_W:0] down_occ5;
  vq_limit_t limit_d;
  vq_limit_t limit_q;

  localparam logic [PRICE_W:0] UNBOUNDED = {1'b1, {PRICE_W{1'b0}}};

  assign target_diff = sub32(
      span_q.best.price, (span_q.side == SIDE_BID) ? BID_OFFSET : ASK_OFFSET
  );
  assign down_occ5 = sub32(span_q.high, PRICE_W'(WINDOW_TICKS));

  always_comb begin
    limit_d.kind = live_q[5] ? span_q.kind : SOP_NONE;
    limit_d.engine = span_q.engine;
    limit_d.symbol = span_q.symbol;
    limit_d.side = span_q.side;
    limit_d.anchor = span_q.anchor;
    limit_d.best_valid = span_q.best.valid;
    if (target_diff[PRICE_W]) begin
      limit_d.target = '0;
    end else if (target_diff[PRICE_W-1:0] > MAX_ANCHOR) begin
      limit_d.target = MAX_ANCHOR;
    end else begin
      limit_d.target = target_diff[PRICE_W-1:0];
    end
    limit_d.anchor_plus = add32(span_q.anchor, PRICE_W'(HYST_TICKS), 1'b0);
    limit_d.anchor_minus = sub32(span_q.anchor, PRICE_W'(HYST_TICKS));

    // moving up, the lowest tick leaves first and the nearest far level above enters
    limit_d.up_occ = span_q.occupied ? add32(span_q.low, '0, 1'b1) : UNBOUNDED;
    limit_d.up_far = span_q.next_up.valid ?
        sub32(span_q.next_up.price, PRICE_W'(WINDOW_TICKS - 1)) : UNBOUNDED;
    limit_d.down_occ_valid = span_q.occupied && !down_occ5[PRICE_W];
    limit_d.down_occ = down_occ5[PRICE_W-1:0];
    limit_d.down_far_valid = span_q.next_down.valid;
    limit_d.down_far = span_q.next_down.price;

    // the furthest anchor that keeps the first level to leave inside the window
    limit_d.up_creep = span_q.low;
    limit_d.up_stuck = span_q.low[TICK_W-1:0] == span_q.anchor[TICK_W-1:0];
    limit_d.down_creep = PRICE_W'(sub32(span_q.high, PRICE_W'(WINDOW_TICKS - 1)));
    limit_d.down_stuck = span_q.high[TICK_W-1:0] == (span_q.anchor[TICK_W-1:0] - TICK_W'(1));
    limit_d.anchor_inc = PRICE_W'(add32(span_q.anchor, '0, 1'b1));
    limit_d.anchor_dec = PRICE_W'(add32(span_q.anchor, '1, 1'b0));
    limit_d.full = span_q.full;
  end

  // stage 6, every compare in parallel, then the direction picks its bounds
  logic [PRICE_W:0] up_target6;
  logic up_occ_first6;
  logic up_far_first6;
  logic down_occ_first6;
  logic down_far_first6;
  logic up6;
  logic plan_kind6;
  logic beyond6;
  vq_reach_t reach_d;
  vq_reach_t reach_q;

  assign up_target6 = {1'b0, limit_q.target};

  // a bound that ties with another one moves both levels in one step
  assign up_occ_first6 = (limit_q.up_occ <= up_target6) && (limit_q.up_occ <= limit_q.up_far);
  assign up_far_first6 = (limit_q.up_far <= up_target6) && (limit_q.up_far <= limit_q.up_occ);
  assign down_occ_first6 = limit_q.down_occ_valid && (limit_q.down_occ >= limit_q.target) &&
      (!limit_q.down_far_valid || (limit_q.down_occ >= limit_q.down_far));
  assign down_far_first6 = limit_q.down_far_valid && (limit_q.down_far >= limit_q.target) &&
      (!limit_q.down_occ_valid || (limit_q.down_far >= limit_q.down_occ));

  assign up6 = limit_q.target > limit_q.anchor;
  assign plan_kind6 = live_q[6] && ((limit_q.kind == SOP_ADD) || (limit_q.kind == SOP_SUB) ||
      (limit_q.kind == SOP_STEP) || (limit_q.kind == SOP_PROBE));
  assign beyond6 = ({1'b0, limit_q.target} > limit_q.anchor_plus) ||
      (!limit_q.anchor_minus[PRICE_W] && (limit_q.target < limit_q.anchor_minus[PRICE_W-1:0]));

  // an event starts a move only past the hysteresis, the engine then runs to the target
  always_comb begin
    reach_d.valid = plan_kind6;
    reach_d.engine = limit_q.engine;
    reach_d.symbol = limit_q.symbol;
    reach_d.side = limit_q.side;
    reach_d.up = up6;
    if (limit_q.engine) begin
      reach_d.need = limit_q.best_valid && (limit_q.target != limit_q.anchor);
    end else begin
      reach_d.need = limit_q.best_valid && beyond6;
    end
    reach_d.anchor = limit_q.anchor;
    reach_d.target = limit_q.target;
    reach_d.full   = limit_q.full;
    if (up6) begin
      reach_d.leaves = up_occ_first6;
      reach_d.enters = up_far_first6;
      reach_d.occ_bound = limit_q.up_occ[PRICE_W-1:0];
      reach_d.far_bound = limit_q.up_far[PRICE_W-1:0];
      reach_d.creep = limit_q.up_creep;
      reach_d.stuck = limit_q.up_stuck;
      reach_d.anchor_one = limit_q.anchor_inc;
    end else begin
      reach_d.leaves = down_occ_first6;
      reach_d.enters = down_far_first6;
      reach_d.occ_bound = limit_q.down_occ;
      reach_d.far_bound = limit_q.down_far;
      reach_d.creep = limit_q.down_creep;
      reach_d.stuck = limit_q.down_stuck;
      reach_d.anchor_one = limit_q.anchor_dec;
    end
  end

  // stage 7, the plan. A step that would push a level into a full row stops short of it.
  logic [PRICE_W-1:0] reach7;
  logic short7;
  logic [PRICE_W-1:0] anchor_to7;

  always_comb begin
    if (reach_q.leaves) begin
      reach7 = reach_q.occ_bound;
    end else if (reach_q.enters) begin
      reach7 = reach_q.far_bound;
    end else begin
      reach7 = reach_q.target;
    end
  end

  assign short7 = reach_q.leaves && !reach_q.enters && reach_q.full;
  assign anchor_to7 = short7 ? reach_q.creep : reach7;

  always_comb begin
    plan_o.valid = live_q[7] && reach_q.valid;
    plan_o.engine = reach_q.engine;
    plan_o.symbol = reach_q.symbol;
    plan_o.side = reach_q.side;
    plan_o.need = plan_o.valid && reach_q.need;
    plan_o.blocked = short7 && reach_q.stuck;
    plan_o.up = reach_q.up;
    plan_o.anchor = reach_q.anchor;
    plan_o.anchor_multi = anchor_to7;
    plan_o.anchor_one = reach_q.anchor_one;
    plan_o.tick_multi = reach_q.up ? (anchor_to7[TICK_W-1:0] - TICK_W'(1)) : anchor_to7[TICK_W-1:0];
    plan_o.tick_one = reach_q.up ? reach_q.anchor[TICK_W-1:0] :
        (reach_q.anchor[TICK_W-1:0] - TICK_W'(1));
  end

  // pipeline registers

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else begin
      live_q <= {live_q[6:4], res_i.kind != SOP_NONE};
    end
  end

  always_ff @(posedge clk_i) begin
    scan_q  <= scan_d;
    span_q  <= span_d;
    limit_q <= limit_d;
    reach_q <= reach_d;
  end

  logic unused_res;
  assign unused_res = ^{res_i.tick, res_i.row_we, res_i.level_we, res_i.level, res_i.row.anchor};

  assign best_o = span_q.best;
  assign next_row_o = {limit_q.symbol, limit_q.side};

  `VQ_ASSERT(a_next_row, clk_i, rst_ni,
             plan_o.valid |-> ({plan_o.symbol, plan_o.side} == $past(next_row_o)))
  `VQ_ASSERT(
      a_plan_moves, clk_i, rst_ni,
      (plan_o.need && !plan_o.blocked) |-> (plan_o.up ? (plan_o.anchor_multi > plan_o.anchor) : (plan_o.anchor_multi < plan_o.anchor)))
  `VQ_ASSERT(a_plan_in_range, clk_i, rst_ni, plan_o.need |-> (plan_o.anchor_multi <= MAX_ANCHOR))
  `VQ_ASSERT(
      a_plan_short_of_target, clk_i, rst_ni,
      plan_o.need |-> (plan_o.up ? (plan_o.anchor_multi <= reach_q.target) : (plan_o.anchor_multi >= reach_q.target)))

endmodule
