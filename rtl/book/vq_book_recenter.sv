`include "vq_assert.svh"

module vq_book_recenter
  import vq_pkg::*;
  import vq_cfg_pkg::*;
  import vq_book_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     enable_i,
    input  vq_plan_t                 plan_i,
    input  logic         [ROW_W-1:0] next_row_i,
    input  vq_side_tag_t [LATENCY:1] tag_i,
    input  logic                     idle_i,
    output logic                     inject_o,
    output vq_side_op_t              op_o
);

  vq_engine_e mode_q;
  vq_engine_e mode_d;
  vq_hold_t hold_q;
  vq_hold_t hold_d;
  logic [SIDE_ROWS-1:0] flags_q;
  logic [FLAG_SEL_W-1:0] walk_q;
  logic [FLAG_SEL_W-1:0] walk_d;
  logic [BURST_W-1:0] burst_q;
  logic [BURST_W-1:0] burst_d;
  logic waiting_q;
  logic [FLAG_GROUP_W-1:0] group_q;
  logic [FLAG_GROUP_W-1:0] group_d;

  function automatic logic tags_touch(input vq_side_tag_t [LATENCY:1] tags, input int first,
                                      input int last, input logic [ROW_W-1:0] row);
    logic hit;
    hit = 1'b0;
    for (int k = first; k <= last; k++) begin
      hit |= row_hit(tags[k], row[ROW_W-1:1], vq_side_e'(row[0]));
    end
    return hit;
  endfunction

  function automatic logic tags_clear(input vq_side_tag_t [LATENCY:1] tags, input int first,
                                      input int last, input logic [SYMBOL_W-1:0] symbol);
    logic hit;
    hit = 1'b0;
    for (int k = first; k <= last; k++) begin
      hit |= (tags[k].kind == SOP_CLEAR) && (tags[k].symbol == symbol);
    end
    return hit;
  endfunction

  // A plan is stale once a younger operation has touched its side. Only registered tags
  // are looked at: the slot entering now is seen one cycle later, before any step can
  // take a slot after it.
  //
  // The tags older than the first are compared a cycle ahead, against the row of the next
  // plan and the tags that move up into their place, so the plan itself meets one compare.
  logic [ROW_W-1:0] plan_row;
  logic older_stale_q;
  logic older_cleared_q;
  logic plan_stale;
  logic plan_cleared;
  logic plan_take;
  logic plan_own;

  assign plan_row = {plan_i.symbol, plan_i.side};
  assign plan_stale = older_stale_q || tags_touch(tag_i, 1, 1, plan_row);
  assign plan_cleared = older_cleared_q || tags_clear(tag_i, 1, 1, plan_i.symbol);
  assign plan_take = plan_i.need && !plan_cleared && (plan_stale || !plan_i.blocked);
  assign plan_own = (mode_q != ENGINE_FREE) && (plan_i.symbol == hold_q.symbol) &&
      (plan_i.side == hold_q.side);

  // a side that has had its run of steps makes way for other waiting sides
  logic yield;
  assign yield = (burst_q == '1) && waiting_q;

  // waiting requests, one group of flags a cycle
  //
  // A flag edit is registered and written into flags_q a cycle after it is decided, so
  // the late decision drives a few registers and not every row. The edit is held as a
  // one-hot group and one-hot bits within it, so no register drives every row either.
  // flags_now is the array with the edit applied, the flags as they stand.
  //
  // group_q holds the flags of the group at walk_q. It is formed a cycle ahead for the
  // group kept and for the next group, and the walk only chooses between them, to keep
  // the 64:1 select of flags_q off the path into the engine's decision.
  logic [FLAG_GROUPS-1:0] edit_group_q;
  logic [FLAG_GROUPS-1:0] plan_group;
  logic [FLAG_GROUP_W-1:0] edit_set_q;
  logic [FLAG_GROUP_W-1:0] edit_set_d;
  logic [FLAG_GROUP_W-1:0] edit_clear_q;
  logic [FLAG_GROUP_W-1:0] edit_clear_d;
  logic [FLAG_GROUPS-1:0] probe_group_q;
  logic [FLAG_GROUPS-1:0] walk_group;
  logic [FLAG_GROUP_W-1:0] probe_clear_q;
  logic [FLAG_GROUP_W-1:0] probe_clear_d;
  logic [SIDE_ROWS-1:0] flags_now;

  function automatic logic [FLAG_GROUP_W-1:0] edit_group(
      input logic [FLAG_GROUP_W-1:0] flags, input logic edit_hit,
      input logic [FLAG_GROUP_W-1:0] set, input logic [FLAG_GROUP_W-1:0] clear,
      input logic probe_hit, input logic [FLAG_GROUP_W-1:0] probe_clear);
    logic [FLAG_GROUP_W-1:0] edited;
    edited = edit_hit ? ((flags & ~clear) | set) : flags;
    return probe_hit ? (edited & ~probe_clear) : edited;
  endfunction

  always_comb begin
    for (int g = 0; g < FLAG_GROUPS; g++) begin
      flags_now[FLAG_GROUP_W*g+:FLAG_GROUP_W] = edit_group(
        flags_q[FLAG_GROUP_W*g+:FLAG_GROUP_W],
        edit_group_q[g],
        edit_set_q,
        edit_clear_q,
        probe_group_q[g],
        probe_clear_q
      );
    end
  end

  logic [FLAG_IDX_W-1:0] group_first;
  logic [FLAG_GROUP_W-1:0] first_bit;
  logic [FLAG_GROUP_W-1:0] plan_bit;
  logic [FLAG_GROUP_W-1:0] group_ahead;
  logic plan_in_group;
  logic plan_in_ahead;
  logic [ROW_W-1:0] walk_row;

  always_comb begin
    group_first = '0;
    for (int i = FLAG_GROUP_W - 1; i >= 0; i--) begin
      if (group_q[i]) group_first = FLAG_IDX_W'(i);
    end
  end

  assign first_bit = FLAG_GROUP_W'(1) << group_first;
  assign plan_bit  = FLAG_GROUP_W'(1) << plan_row[FLAG_IDX_W-1:0];

  if (FLAG_GROUPS > 1) begin : g_walk_row
    logic [FLAG_SEL_W-1:0] walk_next;

    assign walk_next = walk_q + FLAG_SEL_W'(1);
    assign walk_row = {walk_q, group_first};
    assign walk_group = FLAG_GROUPS'(1) << walk_q;
    assign plan_group = FLAG_GROUPS'(1) << plan_row[ROW_W-1:FLAG_IDX_W];
    assign plan_in_group = plan_row[ROW_W-1:FLAG_IDX_W] == walk_q;
    assign plan_in_ahead = plan_row[ROW_W-1:FLAG_IDX_W] == walk_next;

    // the pending edit is applied after the select of the next group
    assign group_ahead = edit_group(
        flags_q[FLAG_GROUP_W*walk_next+:FLAG_GROUP_W],
        edit_group_q[walk_next],
        edit_set_q,
        edit_clear_q,
        probe_group_q[walk_next],
        probe_clear_q
    );
  end else begin : g_walk_one
    assign walk_row = ROW_W'(group_first);
    assign walk_group = 1'b1;
    assign plan_group = 1'b1;
    assign plan_in_group = 1'b1;
    assign plan_in_ahead = 1'b0;
    assign group_ahead = '0;
  end

  // hold from a plan
  vq_hold_t plan_hold;
  vq_hold_t probe_hold;

  always_comb begin
    plan_hold.probe = 1'b0;
    plan_hold.symbol = plan_i.symbol;
    plan_hold.side = plan_i.side;
    plan_hold.stale = plan_stale;
    plan_hold.up = plan_i.up;
    plan_hold.anchor = plan_i.anchor;
    plan_hold.anchor_multi = plan_i.anchor_multi;
    plan_hold.anchor_one = plan_i.anchor_one;
    plan_hold.tick_multi = plan_i.tick_multi;
    plan_hold.tick_one = plan_i.tick_one;
    probe_hold = plan_hold;
    probe_hold.probe = 1'b1;
    probe_hold.symbol = walk_row[ROW_W-1:1];
    probe_hold.side = vq_side_e'(walk_row[0]);
  end

  logic hold_touched;
  logic hold_cleared;
  logic hold_stale;

  assign hold_touched = row_hit(tag_i[1], hold_q.symbol, hold_q.side);
  assign hold_cleared = (tag_i[1].kind == SOP_CLEAR) && (tag_i[1].symbol == hold_q.symbol);
  assign hold_stale = hold_q.stale || hold_touched;
  assign inject_o = (mode_q == ENGINE_HOLD) && enable_i && idle_i && !hold_cleared;

  logic row_set;
  logic row_clear;
  logic probe_take;
  logic walk_on;

  always_comb begin
    mode_d = mode_q;
    hold_d = hold_q;
    walk_d = walk_q;
    burst_d = burst_q;
    row_clear = 1'b0;
    probe_take = 1'b0;
    walk_on = 1'b0;

    // event plans that the engine cannot take now wait as flags. The side the engine
    // works on needs none, because its next plan sees the event.
    row_set = plan_i.valid && !plan_i.engine && plan_i.need && !plan_i.blocked && !plan_own;

    unique case (mode_q)
      ENGINE_FREE: begin
        // A free engine loads the plan's fields on every cycle, so only the symbol, side
        // and probe bit wait on the scan. A probe reads none of the others.
        burst_d = '0;
        hold_d  = plan_hold;
        if (plan_i.valid && !plan_i.engine && plan_take) begin
          mode_d = ENGINE_HOLD;
          row_clear = 1'b1;
        end else if (enable_i && (group_q != '0)) begin
          mode_d = ENGINE_HOLD;
          hold_d = probe_hold;
          probe_take = 1'b1;
        end else begin
          walk_d  = (FLAG_GROUPS > 1) ? walk_q + FLAG_SEL_W'(1) : '0;
          walk_on = 1'b1;
        end
      end
      ENGINE_HOLD: begin
        hold_d.stale = hold_stale;
        if (inject_o) begin
          mode_d = ENGINE_FLIGHT;
        end else if (hold_cleared) begin
          mode_d = ENGINE_FREE;
        end
      end
      ENGINE_FLIGHT: begin
        if (plan_i.valid && plan_i.engine) begin
          if (plan_take && yield) begin
            mode_d  = ENGINE_FREE;
            row_set = 1'b1;
          end else if (plan_take) begin
            mode_d  = ENGINE_HOLD;
            hold_d  = plan_hold;
            burst_d = burst_q + BURST_W'(1);
          end else begin
            mode_d = ENGINE_FREE;
          end
        end
      end
      default: mode_d = ENGINE_FREE;
    endcase

    // flag edits, a clear after a set of the same row
    edit_set_d = (row_set && !row_clear) ? plan_bit : '0;
    edit_clear_d = row_clear ? plan_bit : '0;
    probe_clear_d = probe_take ? first_bit : '0;

    // same edits on the group at the next walk
    if (walk_on && (FLAG_GROUPS > 1)) begin
      group_d = group_ahead;
      if (row_set && plan_in_ahead) group_d |= plan_bit;
    end else begin
      group_d = group_q;
      if (row_set && plan_in_group) group_d |= plan_bit;
      if (row_clear && plan_in_group) group_d &= ~plan_bit;
      if (probe_take) group_d &= ~first_bit;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q <= ENGINE_FREE;
      hold_q <= '0;
      flags_q <= '0;
      walk_q <= '0;
      burst_q <= '0;
      waiting_q <= 1'b0;
      group_q <= '0;
      older_stale_q <= 1'b0;
      older_cleared_q <= 1'b0;
      edit_group_q <= '0;
      edit_set_q <= '0;
      edit_clear_q <= '0;
      probe_group_q <= '0;
      probe_clear_q <= '0;
    end else begin
      mode_q <= mode_d;
      hold_q <= hold_d;
      flags_q <= flags_now;
      walk_q <= walk_d;
      burst_q <= burst_d;
      waiting_q <= |flags_now;
      group_q <= group_d;
      older_stale_q <= tags_touch(tag_i, 1, LATENCY - 1, next_row_i);
      older_cleared_q <= tags_clear(tag_i, 1, LATENCY - 1, next_row_i[ROW_W-1:1]);
      edit_group_q <= plan_group;
      edit_set_q <= edit_set_d;
      edit_clear_q <= edit_clear_d;
      probe_group_q <= walk_group;
      probe_clear_q <= probe_clear_d;
    end
  end

  // planned reach when nothing touched the side since, else one tick
  always_comb begin
    op_o = '0;
    op_o.engine = 1'b1;
    op_o.symbol = hold_q.symbol;
    op_o.side = hold_q.side;
    if (hold_q.probe) begin
      op_o.kind = SOP_PROBE;
    end else begin
      op_o.kind = SOP_STEP;
      op_o.tick = hold_stale ? hold_q.tick_one : hold_q.tick_multi;
      op_o.step.up = hold_q.up;
      op_o.step.exact = !hold_stale;
      op_o.step.anchor_from = hold_q.anchor;
      op_o.step.anchor_to = hold_stale ? hold_q.anchor_one : hold_q.anchor_multi;
    end
  end

  `VQ_ASSERT(a_engine_alone, clk_i, rst_ni,
             (plan_i.valid && plan_i.engine) |-> (mode_q == ENGINE_FLIGHT))
  `VQ_ASSERT(a_inject_idle, clk_i, rst_ni, inject_o |-> idle_i)
  `VQ_ASSERT(a_group_current, clk_i, rst_ni,
             group_q == flags_now[FLAG_GROUP_W*walk_q+:FLAG_GROUP_W])
  `VQ_ASSERT(a_older_stale, clk_i, rst_ni, plan_i.valid |-> (older_stale_q == tags_touch(
                                           tag_i, 2, LATENCY, plan_row)))
  `VQ_ASSERT(a_older_cleared, clk_i, rst_ni, plan_i.valid |-> (older_cleared_q == tags_clear(
                                             tag_i, 2, LATENCY, plan_i.symbol)))
  `VQ_ASSERT_KNOWN(a_mode_known, clk_i, rst_ni, mode_q)

endmodule
