`include "vq_assert.svh"

module vq_heavy
  import vq_pkg::*, vq_cfg_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  vq_cfg_t      cfg_pending_i,
    input  logic         cfg_load_i,
    input  vq_slot_t     slot_i,
    output vq_tbl_resp_t tbl_resp_o,
    output logic         init_done_o,

    input  logic       hh_stats_en_i,
    output logic       hh_valid_o,
    output vq_hh_rec_t hh_rec_o,
    input  logic       hh_ready_i,
    output logic       hh_dropped_o
);

  localparam int unsigned SLOTS = HH_SLOTS;
  localparam int unsigned SLOT_W = HH_SLOT_W;
  localparam int unsigned LEVELS = (SLOT_W + 1) / 2;
  // a candidate is the minimum over the slots as the counted event this many
  // counted events earlier found them
  localparam int unsigned SNAPSHOT_AGE = LEVELS + 1;
  localparam int unsigned STEP_W = PANE_IDX_W + 1;
  localparam int unsigned YOUNG_PANES = PANES;
  localparam int unsigned DEBT_W = 32;

  typedef logic [PANES-1:0][TOTAL_W-1:0] starts_t;

  // the registers hold no RAM, so the tracker is ready out of reset
  assign init_done_o = 1'b1;

  // active key mode
  vq_key_mode_e key_mode_q;
  vq_key_mode_e key_mode;

  assign key_mode = slot_i.epoch ? cfg_pending_i.key_mode : key_mode_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_mode_q <= KEY_SYMBOL;
    end else if (cfg_load_i || slot_i.epoch) begin
      key_mode_q <= cfg_pending_i.key_mode;
    end
  end

  // input stage: slot class, key and pane step; empty slots carry no pane,
  // and a slot moves the pane by at most 16, so five bits give the step
  logic              counted;
  logic              table_read;
  logic [PANE_W-1:0] pane_q;
  logic [PANE_W-1:0] pane;
  logic [PANE_W-1:0] pane_step;
  logic [STEP_W-1:0] step;

  assign counted = (slot_i.kind == SLOT_EVENT) && (slot_i.cause == CAUSE_NONE) &&
                   (slot_i.msg.msg_type != MSG_HEARTBEAT) && !slot_i.op.second;
  assign table_read = (slot_i.kind == SLOT_COMMAND) && (slot_i.cmd.op == CMD_TABLE_READ) &&
                      (slot_i.cmd.table_id == TBL_HEAVY);
  assign pane_step = slot_i.pane - pane_q;
  assign pane = (slot_i.kind != SLOT_EMPTY) ? slot_i.pane : pane_q;
  assign step = pane[STEP_W-1:0] - pane_q[STEP_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pane_q <= '0;
    end else begin
      pane_q <= pane;
    end
  end

  logic               x_counted_q;
  logic               x_read_q;
  logic               x_clear_q;
  logic               x_stats_q;
  logic [ STEP_W-1:0] x_step_q;
  logic [ PANE_W-1:0] x_pane_q;
  logic [       31:0] x_key_q;
  logic [TOTAL_W-1:0] x_estimate_q;
  logic [       31:0] x_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_counted_q <= 1'b0;
      x_read_q    <= 1'b0;
      x_clear_q   <= 1'b0;
      x_stats_q   <= 1'b0;
      x_step_q    <= '0;
      x_pane_q    <= '0;
    end else begin
      x_counted_q <= counted;
      x_read_q    <= table_read;
      x_clear_q   <= slot_i.epoch && (cfg_pending_i.key_mode != key_mode_q);
      x_stats_q   <= hh_stats_en_i;
      x_step_q    <= step;
      x_pane_q    <= pane;
    end
  end

  // the key is compared with every slot's key here, a cycle ahead of its
  // use; the promotion made by the slot ahead in that cycle is patched in
  // at the next stage
  logic [     31:0] key;
  logic [SLOTS-1:0] early_hit;
  logic [SLOTS-1:0] x_early_hit_q;

  assign key = {
    slot_i.msg.participant,
    (key_mode == KEY_SESSION) ? {8'd0, slot_i.msg.session} : slot_i.msg.symbol
  };

  always_ff @(posedge clk_i) begin
    x_key_q       <= key;
    x_early_hit_q <= early_hit;
    x_estimate_q  <= slot_i.pair_estimate;
    x_index_q     <= slot_i.cmd.index;
  end

  // slot state; oldest_q holds the start of the oldest pane of the window,
  // so that the window count is one subtraction from registers
  logic    [SLOTS-1:0]              occupied_q;
  logic    [SLOTS-1:0][       31:0] key_q;
  logic    [SLOTS-1:0][TOTAL_W-1:0] count_q;
  logic    [SLOTS-1:0][TOTAL_W-1:0] rank_base_q;
  logic    [SLOTS-1:0][TOTAL_W-1:0] oldest_q;
  logic    [SLOTS-1:0][ STEP_W-1:0] young_q;
  starts_t [SLOTS-1:0]              start_q;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      early_hit[s] = (key_q[s] == key);
    end
  end

  // a - b with the upper half formed for both borrows and chosen by the
  // lower half, so that the carry chain is half as long
  localparam int unsigned HALF_W = TOTAL_W / 2;

  function automatic logic [TOTAL_W-1:0] difference(input logic [TOTAL_W-1:0] a,
                                                    input logic [TOTAL_W-1:0] b);
    logic [          HALF_W:0] low;
    logic [TOTAL_W-HALF_W-1:0] high;
    logic [TOTAL_W-HALF_W-1:0] high_borrowed;
    low = {1'b0, a[HALF_W-1:0]} - {1'b0, b[HALF_W-1:0]};
    high = a[TOTAL_W-1:HALF_W] - b[TOTAL_W-1:HALF_W];
    high_borrowed = a[TOTAL_W-1:HALF_W] - b[TOTAL_W-1:HALF_W] - (TOTAL_W - HALF_W)'(1);
    return {low[HALF_W] ? high_borrowed : high, low[HALF_W-1:0]};
  endfunction

  // window count and rank of every slot as the previous slot left it
  logic [SLOTS-1:0][TOTAL_W-1:0] window_count;
  logic [SLOTS-1:0][TOTAL_W-1:0] rank;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      window_count[s] = difference(count_q[s], oldest_q[s]);
      rank[s] = difference(rank_base_q[s], oldest_q[s]);
    end
  end

  // ageing
  logic [     PANES-1:0] entered;
  logic [PANE_IDX_W-1:0] oldest;
  logic                  advance;
  logic                  emptied;
  logic [     SLOTS-1:0] young;
  logic [PANE_IDX_W-1:0] offset;
  logic [     SLOTS-1:0] occupied_after_clear;

  assign oldest  = x_pane_q[PANE_IDX_W-1:0] + PANE_IDX_W'(1);
  assign advance = (x_step_q != '0);
  assign emptied = (x_step_q >= STEP_W'(PANES));

  always_comb begin
    for (int j = 0; j < PANES; j++) begin
      offset = x_pane_q[PANE_IDX_W-1:0] - PANE_IDX_W'(j);
      entered[j] = emptied || (STEP_W'(offset) < x_step_q);
    end
    for (int s = 0; s < SLOTS; s++) begin
      young[s] = (young_q[s] > x_step_q);
      occupied_after_clear[s] = occupied_q[s] && !x_clear_q;
    end
  end

  // lookup and promotion; the slot promoted into by the slot ahead holds its
  // key now, which the early comparison did not see
  logic              last_promote_q;
  logic [SLOT_W-1:0] last_slot_q;
  logic [      31:0] last_key_q;
  logic              last_key_match;

  assign last_key_match = (last_key_q == x_key_q);

  logic [       SLOTS-1:0]             hit;
  logic                                any_hit;
  logic                                candidate_occupied;
  logic [     TOTAL_W-1:0]             candidate_rank;
  logic [      SLOT_W-1:0]             candidate;
  logic                                excluded;
  logic                                promote;
  logic [SNAPSHOT_AGE-1:0]             promoted_q;
  logic [SNAPSHOT_AGE-1:0][SLOT_W-1:0] promoted_slot_q;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      hit[s] = x_counted_q && occupied_after_clear[s] &&
               ((last_promote_q && (last_slot_q == SLOT_W'(s))) ? last_key_match : x_early_hit_q[s]);
    end
    any_hit  = |hit;
    excluded = 1'b0;
    for (int a = 0; a < SNAPSHOT_AGE; a++) begin
      if (promoted_q[a] && (promoted_slot_q[a] == candidate)) excluded = 1'b1;
    end
    promote = x_counted_q && !any_hit && !excluded &&
              (!candidate_occupied || (x_estimate_q > candidate_rank));
  end

  // the snapshot of a counted event is the slots as the previous slot left
  // them, before this slot's own ageing and key-mode change
  vq_heavy_tree #(
      .SLOTS (SLOTS),
      .RANK_W(TOTAL_W)
  ) u_tree (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .advance_i (x_counted_q),
      .occupied_i(occupied_q),
      .rank_i    (rank),
      .occupied_o(candidate_occupied),
      .rank_o    (candidate_rank),
      .slot_o    (candidate)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_promote_q <= 1'b0;
    end else begin
      last_promote_q <= promote;
    end
  end

  always_ff @(posedge clk_i) begin
    last_slot_q <= candidate;
    last_key_q  <= x_key_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      promoted_q      <= '0;
      promoted_slot_q <= '0;
    end else if (x_counted_q) begin
      promoted_q      <= {promoted_q[SNAPSHOT_AGE-2:0], promote};
      promoted_slot_q <= {promoted_slot_q[SNAPSHOT_AGE-2:0], candidate};
    end
  end

  // slot updates: ageing first, then the event
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupied_q <= '0;
    end else begin
      occupied_q <= occupied_after_clear;
      if (promote) begin
        occupied_q[candidate] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < SLOTS; s++) begin
      young_q[s] <= young[s] ? young_q[s] - x_step_q : '0;
      rank_base_q[s] <= (young[s] ? rank_base_q[s] : count_q[s]) + TOTAL_W'(hit[s]);
      count_q[s] <= count_q[s] + TOTAL_W'(hit[s]);
      if (advance) begin
        oldest_q[s] <= emptied ? count_q[s] : start_q[s][oldest];
      end
      for (int j = 0; j < PANES; j++) begin
        if (entered[j]) start_q[s][j] <= count_q[s];
      end
    end
    if (promote) begin
      key_q[candidate]       <= x_key_q;
      count_q[candidate]     <= TOTAL_W'(1);
      rank_base_q[candidate] <= x_estimate_q;
      oldest_q[candidate]    <= '0;
      young_q[candidate]     <= STEP_W'(YOUNG_PANES);
      start_q[candidate]     <= '0;
    end
  end

  // statistics records
  logic                                 copy_q;
  logic                                 copy_stats_q;
  logic                                 copy_valid;
  logic       [ SLOTS-1:0]              pending_q;
  logic       [ SLOTS-1:0][       31:0] record_key_q;
  logic       [ SLOTS-1:0][TOTAL_W-1:0] record_count_q;
  logic       [PANE_W-1:0]              record_pane_q;
  logic                                 out_valid_q;
  vq_hh_rec_t                           out_rec_q;
  logic                                 load;
  logic       [SLOT_W-1:0]              next_slot;
  logic       [ SLOTS-1:0]              pending_left;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_q       <= 1'b0;
      copy_stats_q <= 1'b0;
    end else begin
      copy_q       <= advance;
      copy_stats_q <= x_stats_q;
    end
  end

  logic [PANE_W-1:0] copy_pane_q;

  always_ff @(posedge clk_i) begin
    copy_pane_q <= x_pane_q;
  end

  assign copy_valid = copy_q;
  assign load = (pending_q != '0) && (!out_valid_q || hh_ready_i);

  always_comb begin
    next_slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (pending_q[s]) next_slot = SLOT_W'(s);
    end
    pending_left = pending_q;
    if (load) pending_left[next_slot] = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q   <= '0;
      out_valid_q <= 1'b0;
    end else begin
      if (copy_valid) begin
        pending_q <= copy_stats_q ? occupied_q : '0;
      end else begin
        pending_q <= pending_left;
      end
      if (load) begin
        out_valid_q <= 1'b1;
      end else if (hh_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (copy_valid) begin
      record_key_q   <= key_q;
      record_count_q <= window_count;
      record_pane_q  <= copy_pane_q;
    end
    if (load) begin
      out_rec_q.slot  <= next_slot;
      out_rec_q.key   <= record_key_q[next_slot];
      out_rec_q.count <= record_count_q[next_slot];
      out_rec_q.pane  <= record_pane_q;
    end
  end

  assign hh_valid_o = out_valid_q;
  assign hh_rec_o   = out_rec_q;

  // dropped records, one pulse each
  logic [ SLOTS-1:0] dropped_q;
  logic [  SLOT_W:0] dropped_count_q;
  logic [  SLOT_W:0] dropped_count;
  logic [DEBT_W-1:0] debt_q;

  always_comb begin
    dropped_count = '0;
    for (int s = 0; s < SLOTS; s++) begin
      dropped_count = dropped_count + (SLOT_W + 1)'(dropped_q[s]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropped_q       <= '0;
      dropped_count_q <= '0;
      debt_q          <= '0;
    end else begin
      dropped_q       <= copy_valid ? pending_left : '0;
      dropped_count_q <= dropped_count;
      debt_q          <= debt_q + DEBT_W'(dropped_count_q) - DEBT_W'(debt_q != '0);
    end
  end

  assign hh_dropped_o = (debt_q != '0);

  // table read
  logic                  read_select_q;
  logic                  read_occupied_q;
  logic [          31:0] read_key_q;
  logic [   TOTAL_W-1:0] read_count_q;
  logic [   TOTAL_W-1:0] read_rank_base_q;
  logic [   TOTAL_W-1:0] read_oldest_q;
  logic                  read_valid_q;
  logic [TBL_DATA_W-1:0] read_data_q;
  logic [    SLOT_W-1:0] read_slot;

  assign read_slot = x_index_q[SLOT_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_select_q <= 1'b0;
      read_valid_q  <= 1'b0;
    end else begin
      read_select_q <= x_read_q;
      read_valid_q  <= read_select_q;
    end
  end

  always_ff @(posedge clk_i) begin
    read_occupied_q  <= (x_index_q < 32'(SLOTS)) && occupied_q[read_slot];
    read_key_q       <= key_q[read_slot];
    read_count_q     <= count_q[read_slot];
    read_rank_base_q <= rank_base_q[read_slot];
    read_oldest_q    <= oldest_q[read_slot];
    read_data_q      <= '0;
    if (read_occupied_q) begin
      read_data_q[0]      <= 1'b1;
      read_data_q[63:32]  <= read_key_q;
      read_data_q[95:64]  <= difference(read_count_q, read_oldest_q);
      read_data_q[127:96] <= difference(read_rank_base_q, read_oldest_q);
    end
  end

  always_comb begin
    tbl_resp_o       = '0;
    tbl_resp_o.valid = read_valid_q;
    tbl_resp_o.data  = read_data_q;
  end

  `VQ_ASSERT_KNOWN(a_heavy_kind_known, clk_i, rst_ni, slot_i.kind)
  `VQ_ASSERT_KNOWN(a_heavy_ready_known, clk_i, rst_ni, hh_ready_i)
  `VQ_ASSERT(a_heavy_one_hit, clk_i, rst_ni, $onehot0(hit))
  `VQ_ASSERT(a_heavy_promote_miss, clk_i, rst_ni, promote |-> !any_hit)
  `VQ_ASSERT(a_heavy_record_stable, clk_i, rst_ni,
             (hh_valid_o && !hh_ready_i) |=> (hh_valid_o && $stable(hh_rec_o)))
  `VQ_ASSERT(a_heavy_record_slot, clk_i, rst_ni, hh_valid_o |-> (32'(hh_rec_o.slot) < SLOTS))
  `VQ_ASSERT(a_heavy_pane_step, clk_i, rst_ni,
             (slot_i.kind != SLOT_EMPTY) |-> (pane_step <= PANE_W'(PANES)))

endmodule
