`include "vq_assert.svh"

module vq_heavy
  import vq_pkg::*, vq_cfg_pkg::*, vq_heavy_pkg::*;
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
  localparam int unsigned SNAPSHOT_AGE = LEVELS;
  localparam int unsigned STEP_W = PANE_IDX_W + 1;
  localparam int unsigned COUNT_W = PANE_COUNT_W;
  localparam int unsigned TABLE_STAGES = 4;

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

  // counted events are numbered; event n reads slot n mod SLOTS for its
  // re-rank, and updates the slot read RERANK_DELAY counted events earlier,
  // which a second counter gives straight from a register
  logic [SLOT_W-1:0] event_number_q;
  logic [SLOT_W-1:0] rerank_number_q;
  logic [SLOT_W-1:0] rerank_next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_number_q  <= '0;
      rerank_number_q <= SLOT_W'(SLOTS - RERANK_DELAY);
      rerank_next_q   <= SLOT_W'(SLOTS - RERANK_DELAY + 1);
    end else if (counted) begin
      event_number_q  <= event_number_q + SLOT_W'(1);
      rerank_number_q <= rerank_number_q + SLOT_W'(1);
      rerank_next_q   <= rerank_next_q + SLOT_W'(1);
    end
  end

  // slot state
  logic [       SLOTS-1:0]              occupied_q;
  logic [       SLOTS-1:0][       31:0] key_q;
  logic [       SLOTS-1:0][TOTAL_W-1:0] rank_q;
  logic [       SLOTS-1:0][COUNT_W-1:0] current_q;
  logic [       SLOTS-1:0][  AGE_W-1:0] age_q;
  logic                                 previous_hit_q;
  logic [      SLOT_W-1:0]              previous_hit_slot_q;

  // re-rank buffer, one entry per counted event in flight
  logic [RERANK_DELAY-1:0][ SLOT_W-1:0] rerank_slot_q;
  logic [RERANK_DELAY-1:0]              rerank_void_q;
  logic [RERANK_DELAY-1:0][TOTAL_W-1:0] rerank_total_q;
  logic [RERANK_IDX_W-1:0]              rerank_index;
  logic [      SLOT_W-1:0]              rerank_slot;
  logic [     TOTAL_W-1:0]              rerank_sum;
  logic [     COUNT_W-1:0]              rerank_current_q;
  logic [     COUNT_W-1:0]              rerank_current_next_q;
  logic [     COUNT_W-1:0]              rerank_current;
  logic                                 rerank_current_hit;

  // x stage
  logic                                 x_counted_q;
  logic                                 x_read_q;
  logic                                 x_clear_q;
  logic                                 x_stats_q;
  logic [      STEP_W-1:0]              x_step_q;
  logic [      PANE_W-1:0]              x_pane_q;
  logic [      PANE_W-1:0]              x_prev_pane_q;
  logic [            31:0]              x_key_q;
  logic [     TOTAL_W-1:0]              x_estimate_q;
  logic [            31:0]              x_index_q;
  logic [      SLOT_W-1:0]              x_event_slot_q;
  logic [RERANK_IDX_W-1:0]              x_rerank_index_q;
  logic [      SLOT_W-1:0]              x_rerank_slot_q;
  logic [     TOTAL_W-1:0]              x_rerank_sum_q;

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

  // the current-pane count is added a stage ahead of the update. It is read
  // a cycle earlier still, for the slot of the next counted event whether or
  // not the slot in the input stage counts, and the hit of the x stage in
  // that cycle is added back. An advance or a promotion in that cycle voids
  // the re-rank, so only hits need the correction.
  assign rerank_index = event_number_q[RERANK_IDX_W-1:0];
  assign rerank_slot = rerank_number_q;
  assign rerank_current = x_counted_q ? rerank_current_next_q : rerank_current_q;
  assign rerank_current_hit = previous_hit_q && (previous_hit_slot_q == rerank_slot);
  assign rerank_sum = rerank_total_q[rerank_index] + TOTAL_W'(rerank_current) +
                      TOTAL_W'(rerank_current_hit);

  always_ff @(posedge clk_i) begin
    rerank_current_q      <= current_q[rerank_number_q];
    rerank_current_next_q <= current_q[rerank_next_q];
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

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      early_hit[s] = (key_q[s] == key);
    end
  end

  always_ff @(posedge clk_i) begin
    x_key_q          <= key;
    x_early_hit_q    <= early_hit;
    x_estimate_q     <= slot_i.pair_estimate;
    x_index_q        <= slot_i.cmd.index;
    x_prev_pane_q    <= pane_q;
    x_event_slot_q   <= event_number_q;
    x_rerank_index_q <= rerank_index;
    x_rerank_slot_q  <= rerank_slot;
    x_rerank_sum_q   <= rerank_sum;
  end

  // ageing
  logic             advance;
  logic             emptied;
  logic [SLOTS-1:0] occupied_after_clear;

  assign advance = (x_step_q != '0);
  assign emptied = (x_step_q >= STEP_W'(PANES));
  assign occupied_after_clear = x_clear_q ? '0 : occupied_q;

  // lookup and promotion; the slot promoted into by the slot ahead holds its
  // key now, which the early comparison did not see
  logic              last_promote_q;
  logic [SLOT_W-1:0] last_slot_q;
  logic [      31:0] last_key_q;
  logic              last_key_match;

  assign last_key_match = (last_key_q == x_key_q);

  logic [       SLOTS-1:0]             hit;
  logic                                any_hit;
  logic [      SLOT_W-1:0]             hit_slot;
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
    hit_slot = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (hit[s]) hit_slot |= SLOT_W'(s);
    end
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
      .rank_i    (rank_q),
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

  // re-rank from the buffer entry that this event replaces; the hit of the
  // slot ahead on the same slot came after the current-pane count was read
  logic               rerank;
  logic [TOTAL_W-1:0] rerank_rank;
  logic [TOTAL_W-1:0] rerank_rank_hit;

  assign rerank = x_counted_q && !rerank_void_q[x_rerank_index_q] && !advance && !x_clear_q &&
                  occupied_q[x_rerank_slot_q];
  assign rerank_rank = x_rerank_sum_q +
                       TOTAL_W'(previous_hit_q && (previous_hit_slot_q == x_rerank_slot_q));
  assign rerank_rank_hit = rerank_rank + TOTAL_W'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      previous_hit_q <= 1'b0;
    end else begin
      previous_hit_q <= any_hit;
    end
  end

  always_ff @(posedge clk_i) begin
    previous_hit_slot_q <= hit_slot;
  end

  // slot updates: ageing first, then the re-rank, then the event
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
      logic [STEP_W:0] aged;
      aged = (STEP_W + 1)'(age_q[s]) + (STEP_W + 1)'(x_step_q);
      if (advance) begin
        age_q[s] <= (aged >= (STEP_W + 1)'(PANES)) ? AGE_W'(PANES) : AGE_W'(aged);
        current_q[s] <= COUNT_W'(hit[s]);
      end else begin
        current_q[s] <= current_q[s] + COUNT_W'(hit[s]);
      end
    end
    if (promote) begin
      key_q[candidate]     <= x_key_q;
      current_q[candidate] <= COUNT_W'(1);
      age_q[candidate]     <= '0;
    end
  end

  // a free slot ranks 0, so the comparison tree takes the ranks as they are
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rank_q <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (!occupied_after_clear[s] || emptied) begin
          rank_q[s] <= TOTAL_W'(hit[s]);
        end else if (rerank && (x_rerank_slot_q == SLOT_W'(s))) begin
          rank_q[s] <= hit[s] ? rerank_rank_hit : rerank_rank;
        end else begin
          rank_q[s] <= rank_q[s] + TOTAL_W'(hit[s]);
        end
      end
      if (promote) begin
        rank_q[candidate] <= x_estimate_q;
      end
    end
  end

  // re-rank buffer: a new entry for this event, and entries voided by an
  // advance or by a promotion into their slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rerank_void_q <= '1;
      rerank_slot_q <= '0;
    end else begin
      for (int e = 0; e < RERANK_DELAY; e++) begin
        if (x_counted_q && (x_rerank_index_q == RERANK_IDX_W'(e))) begin
          rerank_slot_q[e] <= x_event_slot_q;
          rerank_void_q[e] <= promote && (candidate == x_event_slot_q);
        end else if (advance || (promote && (candidate == rerank_slot_q[e]))) begin
          rerank_void_q[e] <= 1'b1;
        end
      end
    end
  end

  // y stage: the RAM write of the event, and the RAM read of the slot
  logic                    y_counted_q;
  logic                    y_read_q;
  logic                    y_advance_q;
  logic                    y_stats_q;
  logic                    y_touch_q;
  logic                    y_promote_q;
  logic [      PANE_W-1:0] y_pane_q;
  logic [      PANE_W-1:0] y_prev_pane_q;
  logic [      SLOT_W-1:0] y_touch_slot_q;
  logic [     TOTAL_W-1:0] y_estimate_q;
  logic [      SLOT_W-1:0] y_event_slot_q;
  logic [RERANK_IDX_W-1:0] y_event_index_q;
  logic                    y_read_occupied_q;
  logic [      SLOT_W-1:0] y_read_slot_q;
  logic [            31:0] y_read_key_q;
  logic [     TOTAL_W-1:0] y_read_rank_q;
  logic [     COUNT_W-1:0] y_read_current_q;
  logic [       AGE_W-1:0] y_read_age_q;

  logic [      SLOT_W-1:0] read_slot;

  assign read_slot = x_index_q[SLOT_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      y_counted_q <= 1'b0;
      y_read_q    <= 1'b0;
      y_advance_q <= 1'b0;
      y_stats_q   <= 1'b0;
      y_touch_q   <= 1'b0;
      y_promote_q <= 1'b0;
      y_pane_q    <= '0;
    end else begin
      y_counted_q <= x_counted_q;
      y_read_q    <= x_read_q;
      y_advance_q <= advance;
      y_stats_q   <= x_stats_q;
      y_touch_q   <= any_hit || promote;
      y_promote_q <= promote;
      y_pane_q    <= x_pane_q;
    end
  end

  always_ff @(posedge clk_i) begin
    y_prev_pane_q     <= x_prev_pane_q;
    y_touch_slot_q    <= promote ? candidate : hit_slot;
    y_estimate_q      <= x_estimate_q;
    y_event_slot_q    <= x_event_slot_q;
    y_event_index_q   <= x_rerank_index_q;
    y_read_occupied_q <= (x_index_q < 32'(SLOTS)) && occupied_q[read_slot];
    y_read_slot_q     <= read_slot;
    y_read_key_q      <= key_q[read_slot];
    y_read_rank_q     <= rank_q[read_slot];
    y_read_current_q  <= current_q[read_slot];
    y_read_age_q      <= age_q[read_slot];
  end

  // record rounds, taken when the advancing slot is in the y stage
  logic                           round_start;
  logic                           record_issue;
  logic        [      SLOT_W-1:0] record_slot;
  logic        [       AGE_W-1:0] record_age;
  logic        [      PANE_W-1:0] record_pane;
  logic                           record_touch;
  logic                           history_init_done;
  logic                           result_valid;
  vq_hh_read_e                    result_kind;
  logic        [      SLOT_W-1:0] result_slot;
  logic        [RERANK_IDX_W-1:0] result_index;
  logic        [     TOTAL_W-1:0] result_total;

  assign round_start = y_advance_q;

  vq_heavy_records #(
      .SLOTS(SLOTS)
  ) u_records (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .round_start_i (round_start),
      .stats_i       (y_stats_q),
      .occupied_i    (occupied_q),
      .key_i         (key_q),
      .age_i         (age_q),
      .pane_i        (y_pane_q),
      .touch_i       (y_touch_q),
      .touch_slot_i  (y_touch_slot_q),
      .port_free_i   (!y_counted_q && !y_read_q),
      .issue_o       (record_issue),
      .issue_slot_o  (record_slot),
      .issue_age_o   (record_age),
      .issue_pane_o  (record_pane),
      .issue_touch_o (record_touch),
      .result_valid_i(result_valid && (result_kind == HH_READ_RECORD)),
      .result_slot_i (result_slot),
      .result_total_i(result_total),
      .hh_valid_o    (hh_valid_o),
      .hh_rec_o      (hh_rec_o),
      .hh_ready_i    (hh_ready_i),
      .hh_dropped_o  (hh_dropped_o)
  );

  // RAM read: the event's re-rank, else a table read, else a record, else
  // the scrubber
  logic                     read_valid;
  vq_hh_read_t              read;
  logic        [SLOT_W-1:0] scrub_slot_q;
  logic        [ AGE_W-1:0] event_age;

  assign event_age = age_q[y_event_slot_q];

  always_comb begin
    read_valid = history_init_done;
    read       = '0;
    read.pane  = y_pane_q;
    read.slot  = scrub_slot_q;
    read.kind  = HH_READ_SCRUB;
    if (y_counted_q) begin
      read.kind  = HH_READ_RERANK;
      read.slot  = y_event_slot_q;
      read.age   = event_age;
      read.young = (event_age < AGE_W'(PANES));
      read.index = y_event_index_q;
    end else if (y_read_q) begin
      read.kind  = HH_READ_TABLE;
      read.slot  = y_read_slot_q;
      read.pane  = y_prev_pane_q;
      read.age   = y_read_age_q;
      read.extra = TOTAL_W'(y_read_current_q);
    end else if (record_issue) begin
      read.kind  = HH_READ_RECORD;
      read.slot  = record_slot;
      read.pane  = record_pane;
      read.age   = record_age;
      read.extra = TOTAL_W'(record_touch);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_slot_q <= '0;
    end else if (history_init_done && !y_counted_q && !y_read_q && !record_issue) begin
      scrub_slot_q <= scrub_slot_q + SLOT_W'(1);
    end
  end

  vq_hh_entry_t count_entry;

  assign count_entry = '{pane: y_pane_q, count: current_q[y_touch_slot_q]};

  vq_heavy_history #(
      .SLOTS(SLOTS)
  ) u_history (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .count_we_i     (y_touch_q),
      .count_slot_i   (y_touch_slot_q),
      .count_entry_i  (count_entry),
      .estimate_we_i  (y_promote_q),
      .estimate_slot_i(y_touch_slot_q),
      .estimate_i     (y_estimate_q),
      .read_valid_i   (read_valid),
      .read_i         (read),
      .pane_i         (y_pane_q),
      .flush_records_i(round_start),
      .result_valid_o (result_valid),
      .result_kind_o  (result_kind),
      .result_slot_o  (result_slot),
      .result_index_o (result_index),
      .result_total_o (result_total),
      .init_done_o    (init_done_o),
      .enable_o       (history_init_done)
  );

  // re-rank results wait in the buffer for their update
  always_ff @(posedge clk_i) begin
    if (result_valid && (result_kind == HH_READ_RERANK)) begin
      rerank_total_q[result_index] <= result_total;
    end
  end

  // table read: the slot's registers go alongside its RAM read
  logic [TABLE_STAGES-1:0]              table_occupied_q;
  logic [TABLE_STAGES-1:0][       31:0] table_key_q;
  logic [TABLE_STAGES-1:0][TOTAL_W-1:0] table_rank_q;
  logic                                 response_valid_q;
  logic [  TBL_DATA_W-1:0]              response_data_q;

  always_ff @(posedge clk_i) begin
    table_occupied_q <= {table_occupied_q[TABLE_STAGES-2:0], y_read_occupied_q};
    table_key_q      <= {table_key_q[TABLE_STAGES-2:0], y_read_key_q};
    table_rank_q     <= {table_rank_q[TABLE_STAGES-2:0], y_read_rank_q};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      response_valid_q <= 1'b0;
    end else begin
      response_valid_q <= result_valid && (result_kind == HH_READ_TABLE);
    end
  end

  always_ff @(posedge clk_i) begin
    response_data_q <= '0;
    if (table_occupied_q[TABLE_STAGES-1]) begin
      response_data_q[0]      <= 1'b1;
      response_data_q[63:32]  <= table_key_q[TABLE_STAGES-1];
      response_data_q[95:64]  <= result_total;
      response_data_q[127:96] <= table_rank_q[TABLE_STAGES-1];
    end
  end

  always_comb begin
    tbl_resp_o       = '0;
    tbl_resp_o.valid = response_valid_q;
    tbl_resp_o.data  = response_data_q;
  end

  `VQ_ASSERT_KNOWN(a_heavy_kind_known, clk_i, rst_ni, slot_i.kind)
  `VQ_ASSERT(a_heavy_one_hit, clk_i, rst_ni, $onehot0(hit))
  `VQ_ASSERT(a_heavy_promote_miss, clk_i, rst_ni, promote |-> !any_hit)
  `VQ_ASSERT(a_heavy_pane_step, clk_i, rst_ni,
             (slot_i.kind != SLOT_EMPTY) |-> (pane_step <= PANE_W'(PANES)))
  `VQ_ASSERT(a_heavy_no_slot_in_init, clk_i, rst_ni,
             !history_init_done |-> (slot_i.kind == SLOT_EMPTY))
  `VQ_ASSERT(a_heavy_result_order, clk_i, rst_ni,
             (result_valid && (result_kind == HH_READ_TABLE)) |-> $past(y_read_q, 4))
  `VQ_ASSERT(a_heavy_rerank_slot, clk_i, rst_ni,
             !rerank_void_q[rerank_index] |-> (rerank_slot_q[rerank_index] == rerank_number_q))
  for (genvar s = 0; s < SLOTS; s++) begin : g_free
    `VQ_ASSERT(a_heavy_free_rank, clk_i, rst_ni, !occupied_q[s] |-> (rank_q[s] == '0))
  end
  `VQ_COVER(c_heavy_rerank, clk_i, rst_ni, rerank)
  `VQ_COVER(c_heavy_rerank_void, clk_i, rst_ni, x_counted_q && rerank_void_q[x_rerank_index_q])

endmodule
