`include "vq_assert.svh"

module vq_top_cover
  import vq_cfg_pkg::*;
  import vq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic core_rst_ni,

    input logic mac0_clk_i,
    input logic mac0_rst_ni,
    input logic mac0_tvalid_i,
    input logic mac0_tready_i,
    input logic mac1_clk_i,
    input logic mac1_rst_ni,
    input logic mac1_tvalid_i,
    input logic mac1_tready_i,

    input logic        psel_i,
    input logic        penable_i,
    input logic        pwrite_i,
    input logic [11:0] paddr_i,
    input logic [31:0] pwdata_i,

    input logic [PORT_COUNTS-1:0][15:0] port0_count_inc_i,
    input logic [PORT_COUNTS-1:0][15:0] port1_count_inc_i,

    input vq_slot_t seq_slot_i,
    input vq_slot_t book_slot_i,
    input vq_slot_t end_slot_i,

    input logic gap_i,
    input logic stash_full_i,
    input logic overflow_full_i,
    input logic crossed_i,
    input logic alert_dropped_i,
    input logic stats_dropped_i,
    input logic init_done_i,

    // unit internals, by hierarchical reference in the bind
    input logic [1:0] payload_i,
    input logic [1:0] vlan_i,
    input logic [1:0] ip_options_i,
    input logic [1:0] udp_checksum_set_i,
    input logic [1:0] payload_lane2_i,
    input logic [1:0] payload_lane6_i,
    input logic       stash_full_level_i,
    input logic       commit_busy_i,
    input logic       recenter_i,
    input logic       cross_healed_i
);

  localparam logic [11:0] REG_COMMIT = 12'h010;

  // frame drops and end-of-frame counts, either port
  logic [PORT_COUNTS-1:0] port_count;

  always_comb begin
    for (int i = 0; i < PORT_COUNTS; i++) begin
      port_count[i] = (port0_count_inc_i[i] != '0) || (port1_count_inc_i[i] != '0);
    end
  end

  `VQ_COVER(c_drop_disabled, clk_i, core_rst_ni, port_count[PORT_DISABLED])
  `VQ_COVER(c_drop_runt, clk_i, core_rst_ni, port_count[PORT_RUNT])
  `VQ_COVER(c_drop_not_ip_udp, clk_i, core_rst_ni, port_count[PORT_NOT_IP_UDP])
  `VQ_COVER(c_drop_ip_checksum, clk_i, core_rst_ni, port_count[PORT_IP_CHECKSUM])
  `VQ_COVER(c_drop_fragment, clk_i, core_rst_ni, port_count[PORT_FRAGMENT])
  `VQ_COVER(c_drop_oversize, clk_i, core_rst_ni, port_count[PORT_OVERSIZE])
  `VQ_COVER(c_drop_filtered, clk_i, core_rst_ni, port_count[PORT_FILTERED])
  `VQ_COVER(c_drop_not_ready, clk_i, core_rst_ni, port_count[PORT_NOT_READY])
  `VQ_COVER(c_frame_udp_checksum, clk_i, core_rst_ni, port_count[PORT_UDP_CHECKSUM])
  `VQ_COVER(c_frame_error, clk_i, core_rst_ni, port_count[PORT_FRAME_ERROR])
  `VQ_COVER(c_frame_length, clk_i, core_rst_ni, port_count[PORT_LENGTH])
  `VQ_COVER(c_frame_partial, clk_i, core_rst_ni, port_count[PORT_PARTIAL])
  `VQ_COVER(c_drop_fifo_full, clk_i, core_rst_ni, port_count[PORT_FIFO_FULL])
  `VQ_COVER(c_drop_port_reset, clk_i, core_rst_ni, port_count[PORT_RESET])

  // accepted frame variants, seen as payload leaves the header parser
  `VQ_COVER(c_frame_vlan, mac0_clk_i, mac0_rst_ni, payload_i[0] && vlan_i[0])
  `VQ_COVER(c_frame_ip_options, mac0_clk_i, mac0_rst_ni, payload_i[0] && ip_options_i[0])
  `VQ_COVER(c_frame_udp_checksum_zero, mac0_clk_i, mac0_rst_ni,
            payload_i[0] && !udp_checksum_set_i[0])
  `VQ_COVER(c_payload_lane2_port0, mac0_clk_i, mac0_rst_ni, payload_i[0] && payload_lane2_i[0])
  `VQ_COVER(c_payload_lane6_port0, mac0_clk_i, mac0_rst_ni, payload_i[0] && payload_lane6_i[0])
  `VQ_COVER(c_payload_lane2_port1, mac1_clk_i, mac1_rst_ni, payload_i[1] && payload_lane2_i[1])
  `VQ_COVER(c_payload_lane6_port1, mac1_clk_i, mac1_rst_ni, payload_i[1] && payload_lane6_i[1])

  // message rejects at the end of the pipeline
  logic end_event;

  assign end_event = end_slot_i.kind == SLOT_EVENT;

  `VQ_COVER(c_reject_crc, clk_i, core_rst_ni, end_event && end_slot_i.cause == CAUSE_CRC)
  `VQ_COVER(c_reject_unknown_type, clk_i, core_rst_ni,
            end_event && end_slot_i.cause == CAUSE_UNKNOWN_TYPE)
  `VQ_COVER(c_reject_session_range, clk_i, core_rst_ni,
            end_event && end_slot_i.cause == CAUSE_SESSION_RANGE)
  `VQ_COVER(c_reject_symbol_range, clk_i, core_rst_ni,
            end_event && end_slot_i.cause == CAUSE_SYMBOL_RANGE)
  `VQ_COVER(c_reject_participant_range, clk_i, core_rst_ni,
            end_event && end_slot_i.cause == CAUSE_PARTICIPANT_RANGE)
  `VQ_COVER(c_reject_price_range, clk_i, core_rst_ni,
            end_event && end_slot_i.cause == CAUSE_PRICE_RANGE)
  `VQ_COVER(c_reject_qty_range, clk_i, core_rst_ni,
            end_event && end_slot_i.cause == CAUSE_QTY_RANGE)
  `VQ_COVER(c_reject_time_skew, clk_i, core_rst_ni,
            end_event && end_slot_i.cause == CAUSE_TIME_SKEW)
  `VQ_COVER(c_reject_dup_order, clk_i, core_rst_ni,
            end_event && end_slot_i.cause == CAUSE_DUP_ORDER)
  `VQ_COVER(c_reject_unknown_order, clk_i, core_rst_ni,
            end_event && end_slot_i.cause == CAUSE_UNKNOWN_ORDER)
  `VQ_COVER(c_reject_field_mismatch, clk_i, core_rst_ni,
            end_event && end_slot_i.cause == CAUSE_FIELD_MISMATCH)
  `VQ_COVER(c_reject_stale_order, clk_i, core_rst_ni,
            end_event && end_slot_i.cause == CAUSE_STALE_ORDER)
  `VQ_COVER(c_reject_table_full, clk_i, core_rst_ni,
            end_event && end_slot_i.cause == CAUSE_TABLE_FULL)
  `VQ_COVER(c_reject_over_resting, clk_i, core_rst_ni,
            end_event && end_slot_i.cause == CAUSE_OVER_RESTING)

  // sequence
  `VQ_COVER(c_gap, clk_i, core_rst_ni, gap_i)
  `VQ_COVER(c_duplicate_port0, clk_i, core_rst_ni,
            end_event && end_slot_i.cause == CAUSE_DUPLICATE && !end_slot_i.port)
  `VQ_COVER(c_duplicate_port1, clk_i, core_rst_ni,
            end_event && end_slot_i.cause == CAUSE_DUPLICATE && end_slot_i.port)
  `VQ_COVER(c_replay, clk_i, core_rst_ni, end_event && end_slot_i.cause == CAUSE_REPLAY)

  // panes and epochs, on the sequencer's output
  logic seq_accepted;

  assign seq_accepted = seq_slot_i.kind == SLOT_EVENT && seq_slot_i.cause == CAUSE_NONE;

  `VQ_COVER(c_pane_step_1, clk_i, core_rst_ni, seq_accepted && seq_slot_i.pane_step == 5'd1)
  `VQ_COVER(c_pane_step_13, clk_i, core_rst_ni, seq_accepted && seq_slot_i.pane_step == 5'd13)
  `VQ_COVER(c_pane_restart_16, clk_i, core_rst_ni, seq_accepted && seq_slot_i.pane_step == 5'd16)
  `VQ_COVER(c_epoch_thresholds, clk_i, core_rst_ni,
            seq_slot_i.epoch && !seq_slot_i.restart_all && !seq_slot_i.restart_sketch)
  `VQ_COVER(c_epoch_window, clk_i, core_rst_ni, seq_slot_i.epoch && seq_slot_i.restart_all)
  `VQ_COVER(c_epoch_seeds, clk_i, core_rst_ni, seq_slot_i.epoch && seq_slot_i.restart_sketch)
  `VQ_COVER(c_seed_switch_mid_stream, clk_i, core_rst_ni,
            (seq_slot_i.epoch && seq_slot_i.restart_sketch) ##[1:64] seq_accepted)

  // a cancel whose own slot advances the pane, so its counter's oldest pane
  // expires in the access that counts the cancel
  logic book_accepted;

  assign book_accepted = book_slot_i.kind == SLOT_EVENT && book_slot_i.cause == CAUSE_NONE;

  `VQ_COVER(c_event_expires_own_pane, clk_i, core_rst_ni,
            book_accepted && book_slot_i.pane_step != '0)

  logic book_cancel;

  assign book_cancel = book_slot_i.msg.msg_type == MSG_CANCEL
      || book_slot_i.msg.msg_type == MSG_PARTIAL;

  `VQ_COVER(c_cancel_expires_own_pane, clk_i, core_rst_ni,
            book_accepted && book_cancel && book_slot_i.pane_step != '0)

  // configuration
  logic commit_write;

  assign commit_write = psel_i && penable_i && pwrite_i && paddr_i == REG_COMMIT && pwdata_i[0];

  `VQ_COVER(c_commit_while_pending, clk_i, core_rst_ni, commit_write && commit_busy_i)

  // records out
  `VQ_COVER(c_alert_dropped, clk_i, core_rst_ni, alert_dropped_i)
  `VQ_COVER(c_stats_dropped, clk_i, core_rst_ni, stats_dropped_i)

  // order table
  `VQ_COVER(c_stash_full, clk_i, core_rst_ni, stash_full_i)
  `VQ_COVER(c_insert_stash_full, clk_i, core_rst_ni,
            seq_accepted && seq_slot_i.msg.msg_type == MSG_ADD && stash_full_level_i)

  // book
  logic               book_crossed;
  logic               replace_add;
  logic [PRICE_W-1:0] best;
  logic               best_valid;
  logic [  PRICE_W:0] distance;

  assign book_crossed = book_slot_i.bbo_after.bid_valid && book_slot_i.bbo_after.ask_valid
      && book_slot_i.bbo_after.bid >= book_slot_i.bbo_after.ask;
  assign replace_add = book_accepted && book_slot_i.msg.msg_type == MSG_REPLACE;
  assign best = (book_slot_i.op.side == SIDE_BID) ? book_slot_i.bbo_before.bid
      : book_slot_i.bbo_before.ask;
  assign best_valid = (book_slot_i.op.side == SIDE_BID) ? book_slot_i.bbo_before.bid_valid
      : book_slot_i.bbo_before.ask_valid;
  assign distance = (book_slot_i.msg.price >= best) ? {1'b0, book_slot_i.msg.price - best}
      : {1'b0, best - book_slot_i.msg.price};

  `VQ_COVER(c_overflow_full, clk_i, core_rst_ni, overflow_full_i)
  `VQ_COVER(c_recenter, clk_i, core_rst_ni, recenter_i)
  `VQ_COVER(c_crossed_beyond_grace, clk_i, core_rst_ni, crossed_i)
  `VQ_COVER(c_crossed_healed_within_grace, clk_i, core_rst_ni, cross_healed_i)
  `VQ_COVER(c_crossed_by_gap, clk_i, core_rst_ni,
            book_accepted && book_crossed && book_slot_i.quarantined)
  `VQ_COVER(c_replace_beyond_window, clk_i, core_rst_ni,
            replace_add && best_valid && distance >= (PRICE_W + 1)'(WINDOW_TICKS))

  // resets: frames and accesses at their edges
  logic port0_was_reset;
  logic port1_was_reset;

  always_ff @(posedge mac0_clk_i or negedge mac0_rst_ni) begin
    if (!mac0_rst_ni) begin
      port0_was_reset <= 1'b1;
    end else if (mac0_tready_i) begin
      port0_was_reset <= 1'b0;
    end
  end

  always_ff @(posedge mac1_clk_i or negedge mac1_rst_ni) begin
    if (!mac1_rst_ni) begin
      port1_was_reset <= 1'b1;
    end else if (mac1_tready_i) begin
      port1_was_reset <= 1'b0;
    end
  end

  `VQ_COVER(c_port0_frame_after_reset, mac0_clk_i, mac0_rst_ni,
            port0_was_reset && mac0_tready_i && mac0_tvalid_i)
  `VQ_COVER(c_port1_frame_after_reset, mac1_clk_i, mac1_rst_ni,
            port1_was_reset && mac1_tready_i && mac1_tvalid_i)
  `VQ_COVER(c_frame_at_core_reset, mac0_clk_i, mac0_rst_ni, !core_rst_ni && mac0_tvalid_i)

  // the first cycle after a core reset, seen at the port, and the sweep
  logic rst_q;

  always_ff @(posedge clk_i) begin
    rst_q <= rst_ni;
  end

  `VQ_COVER(c_apb_after_core_reset, clk_i, rst_ni, !rst_q && psel_i)
  `VQ_COVER(c_apb_during_sweep, clk_i, core_rst_ni, psel_i && penable_i && !init_done_i)

  // pattern tracker, by upward reference into u_pattern; stage 7 is the set
  // update, stage 10 the totals and stage 14 the fired bits
  logic                                                       pattern_update;
  vq_pattern_pkg::pat_event_t                                 pattern_event;
  logic                       [vq_pattern_pkg::PAT_WAY_W-1:0] pattern_way;
  logic                                                       pattern_side_open;
  logic                                                       pattern_unscrubbed;
  logic                                                       pattern_tie;
  logic                                                       pattern_expired;
  logic                                                       pattern_stale_gen;
  logic                                                       pattern_scrub_write;
  logic                                                       pattern_copy;

  assign pattern_update = u_pattern.u_pairs.req_q[7];
  assign pattern_event = u_pattern.u_pairs.ev;
  assign pattern_scrub_write = u_pattern.u_pairs.write_q &&
      (u_pattern.u_pairs.access_o.action == vq_pattern_pkg::ACT_NONE);

  always_comb begin
    pattern_way = '0;
    for (int w = 0; w < PAT_WAYS; w++) begin
      if (u_pattern.u_pairs.take[w]) begin
        pattern_way = vq_pattern_pkg::PAT_WAY_W'(w);
      end
    end
    pattern_side_open = u_pattern.u_pairs.in_word.view.way[pattern_way].episode[pattern_event.side].open;
    pattern_unscrubbed = u_pattern.u_pairs.in_word.data[pattern_way].episode[0].opened ||
                         u_pattern.u_pairs.in_word.data[pattern_way].episode[1].opened;
    pattern_tie = 1'b0;
    for (int w = 0; w < PAT_WAYS; w++) begin
      if (w != int'(pattern_way) && u_pattern.u_pairs.in_word.view.way[w].remaining ==
          u_pattern.u_pairs.in_word.view.way[pattern_way].remaining) begin
        pattern_tie = 1'b1;
      end
    end
    pattern_expired   = 1'b0;
    pattern_stale_gen = 1'b0;
    for (int w = 0; w < PAT_WAYS; w++) begin
      for (int e = 0; e < 2; e++) begin
        if (u_pattern.u_pairs.partial6_q[w][e].live &&
            !u_pattern.u_pairs.view6[w].episode[e].open) begin
          pattern_expired = 1'b1;
        end
        if (u_pattern.u_pairs.ram_set[w].episode[e].opened &&
            u_pattern.u_pairs.ram_set[w].episode[e].gen != u_pattern.u_pairs.way_gen[w]) begin
          pattern_stale_gen = 1'b1;
        end
      end
    end
    pattern_copy = 1'b0;
    for (int k = 3; k < 7; k++) begin
      pattern_copy = pattern_copy || u_pattern.u_pairs.copy_hit[k];
    end
  end

  logic pattern_trade;
  logic pattern_pull;
  logic pattern_read;
  logic pattern_read_copy_q;

  // a read whose set came from a write in flight, one stage before the update
  always_ff @(posedge clk_i) begin
    pattern_read_copy_q <= u_pattern.u_pairs.req_q[6] && u_pattern.u_pairs.stage_q[6].ev.read &&
                           u_pattern.u_pairs.copy_valid[6];
  end

  assign pattern_trade = pattern_update && pattern_event.opening;
  assign pattern_pull  = pattern_update && pattern_event.counted;
  assign pattern_read  = pattern_update && pattern_event.read;

  // episode steps
  `VQ_COVER(c_pattern_open, clk_i, core_rst_ni, pattern_trade && !u_pattern.u_pairs.has_own)
  `VQ_COVER(c_pattern_extend, clk_i, core_rst_ni,
            pattern_trade && ((u_pattern.u_pairs.own & u_pattern.u_pairs.extend) != '0))
  `VQ_COVER(
      c_pattern_restart_past_window, clk_i, core_rst_ni,
      pattern_trade && u_pattern.u_pairs.has_own && pattern_side_open && ((u_pattern.u_pairs.own & u_pattern.u_pairs.extend) == '0))
  `VQ_COVER(c_pattern_pull_counted, clk_i, core_rst_ni,
            u_pattern.u_pairs.access_o.action == vq_pattern_pkg::ACT_COUNT)
  `VQ_COVER(c_pattern_pull_nothing, clk_i, core_rst_ni,
            pattern_pull && (u_pattern.u_pairs.counted_way != '0) && (pattern_event.qty == '0))
  `VQ_COVER(c_pattern_pull_no_episode, clk_i, core_rst_ni,
            pattern_pull && (u_pattern.u_pairs.counted_way == '0))
  `VQ_COVER(c_pattern_spoof, clk_i, core_rst_ni, u_pattern.result_o.raised[0])
  `VQ_COVER(c_pattern_layer, clk_i, core_rst_ni, u_pattern.result_o.raised[1])
  `VQ_COVER(c_pattern_expiry, clk_i, core_rst_ni, u_pattern.u_pairs.req_q[6] && pattern_expired)
  `VQ_COVER(c_pattern_closed_by_generation, clk_i, core_rst_ni,
            u_pattern.u_pairs.req_q[5] && pattern_stale_gen)

  // allocation
  `VQ_COVER(c_pattern_own_way, clk_i, core_rst_ni, pattern_trade && u_pattern.u_pairs.has_own)
  `VQ_COVER(c_pattern_lowest_free, clk_i, core_rst_ni,
            pattern_trade && u_pattern.u_pairs.allocate && !u_pattern.u_pairs.evict)
  `VQ_COVER(
      c_pattern_free_unscrubbed, clk_i, core_rst_ni,
      pattern_trade && u_pattern.u_pairs.allocate && !u_pattern.u_pairs.evict && pattern_unscrubbed)
  `VQ_COVER(c_pattern_eviction, clk_i, core_rst_ni, pattern_trade && u_pattern.u_pairs.evict)
  `VQ_COVER(c_pattern_eviction_tie, clk_i, core_rst_ni,
            pattern_trade && u_pattern.u_pairs.evict && pattern_tie)

  // forwarding: from the update ahead, from a write in flight at each stage
  // of the read, from a scrubber visit, to a table read, and in the totals
  // and fired bits
  `VQ_COVER(c_pattern_forward_update, clk_i, core_rst_ni,
            (pattern_trade || pattern_pull) && u_pattern.u_pairs.link)
  `VQ_COVER(c_pattern_forward_write_3, clk_i, core_rst_ni, u_pattern.u_pairs.copy_hit[3])
  `VQ_COVER(c_pattern_forward_write_4, clk_i, core_rst_ni, u_pattern.u_pairs.copy_hit[4])
  `VQ_COVER(c_pattern_forward_write_5, clk_i, core_rst_ni, u_pattern.u_pairs.copy_hit[5])
  `VQ_COVER(c_pattern_forward_write_6, clk_i, core_rst_ni, u_pattern.u_pairs.copy_hit[6])
  `VQ_COVER(c_pattern_forward_scrub, clk_i, core_rst_ni,
            pattern_scrub_write && (pattern_copy || (pattern_trade && u_pattern.u_pairs.link)))
  `VQ_COVER(c_pattern_forward_read, clk_i, core_rst_ni,
            pattern_read && (u_pattern.u_pairs.link || pattern_read_copy_q))
  `VQ_COVER(c_pattern_forward_totals, clk_i, core_rst_ni,
            u_pattern.u_totals.u_totals.link || u_pattern.u_totals.u_totals.pre_hit_q)
  `VQ_COVER(c_pattern_forward_fired, clk_i, core_rst_ni,
            u_pattern.u_totals.u_fired.link || u_pattern.u_totals.u_fired.pre_hit_q)

  // momentum table, the same stages as the spoofing table
  logic                                                        momentum_update;
  vq_pattern_pkg::pat_event_t                                  momentum_event;
  logic                        [vq_pattern_pkg::PAT_WAY_W-1:0] momentum_way;
  logic                                                        momentum_tie;
  logic                                                        momentum_unscrubbed;
  logic                                                        momentum_expired;
  logic                                                        momentum_stale_gen;
  logic                                                        momentum_drive;
  logic                                                        momentum_exit;
  vq_pattern_pkg::pat_action_e                                 momentum_action;

  assign momentum_update = u_pattern.u_momentum_pairs.req_q[7];
  assign momentum_event  = u_pattern.u_momentum_pairs.ev;
  assign momentum_drive  = momentum_update && momentum_event.opening;
  assign momentum_exit   = momentum_update && momentum_event.counted;
  assign momentum_action = u_pattern.u_momentum_pairs.access8.action;

  always_comb begin
    momentum_way = '0;
    for (int w = 0; w < PAT_WAYS; w++) begin
      if (u_pattern.u_momentum_pairs.take[w]) begin
        momentum_way = vq_pattern_pkg::PAT_WAY_W'(w);
      end
    end
    momentum_tie = 1'b0;
    for (int w = 0; w < PAT_WAYS; w++) begin
      if (w != int'(momentum_way) && u_pattern.u_momentum_pairs.in_word.view.way[w].remaining ==
          u_pattern.u_momentum_pairs.in_word.view.way[momentum_way].remaining) begin
        momentum_tie = 1'b1;
      end
    end
    momentum_unscrubbed = u_pattern.u_momentum_pairs.in_word.data[momentum_way].episode[0].opened ||
                          u_pattern.u_momentum_pairs.in_word.data[momentum_way].episode[1].opened;
    momentum_expired = 1'b0;
    momentum_stale_gen = 1'b0;
    for (int w = 0; w < PAT_WAYS; w++) begin
      for (int e = 0; e < 2; e++) begin
        if (u_pattern.u_momentum_pairs.partial6_q[w][e].live &&
            !u_pattern.u_momentum_pairs.view6[w].episode[e].open) begin
          momentum_expired = 1'b1;
        end
        if (u_pattern.u_momentum_pairs.ram_set[w].episode[e].opened &&
            u_pattern.u_momentum_pairs.ram_set[w].episode[e].gen !=
            u_pattern.u_momentum_pairs.way_gen[w]) begin
          momentum_stale_gen = 1'b1;
        end
      end
    end
  end

  // episode steps
  `VQ_COVER(c_momentum_open, clk_i, core_rst_ni,
            momentum_drive && (momentum_action == vq_pattern_pkg::ACT_RESTART))
  `VQ_COVER(c_momentum_extend, clk_i, core_rst_ni,
            momentum_drive && (momentum_action == vq_pattern_pkg::ACT_EXTEND))
  `VQ_COVER(c_momentum_late_drive, clk_i, core_rst_ni,
            momentum_drive && u_pattern.u_momentum_pairs.ignore)
  `VQ_COVER(c_momentum_exit_counted, clk_i, core_rst_ni, u_pattern.u_momentum_totals.counted10)
  `VQ_COVER(c_momentum_exit_no_episode, clk_i, core_rst_ni,
            momentum_exit && (u_pattern.u_momentum_pairs.counted_way == '0))
  `VQ_COVER(
      c_momentum_exit_no_reference, clk_i, core_rst_ni,
      (u_pattern.u_momentum_totals.access10.action == vq_pattern_pkg::ACT_COUNT) && !u_pattern.u_momentum_totals.base10.exit_valid)
  `VQ_COVER(
      c_momentum_exit_short, clk_i, core_rst_ni,
      (u_pattern.u_momentum_totals.access10.action == vq_pattern_pkg::ACT_COUNT) && u_pattern.u_momentum_totals.base10.exit_valid && !u_pattern.u_momentum_totals.beyond10)
  `VQ_COVER(c_momentum_expiry, clk_i, core_rst_ni,
            u_pattern.u_momentum_pairs.req_q[6] && momentum_expired)
  `VQ_COVER(c_momentum_closed_by_generation, clk_i, core_rst_ni,
            u_pattern.u_momentum_pairs.req_q[5] && momentum_stale_gen)
  `VQ_COVER(c_momentum_fired, clk_i, core_rst_ni, u_pattern.result_o.raised[2])
  `VQ_COVER(c_momentum_fired_blocks, clk_i, core_rst_ni,
            u_pattern.u_momentum_totals.tested && u_pattern.u_momentum_totals.fired_before)
  `VQ_COVER(
      c_momentum_drives_saturate, clk_i, core_rst_ni,
      (u_pattern.u_momentum_totals.access10.action == vq_pattern_pkg::ACT_EXTEND) && (u_pattern.u_momentum_totals.base10.drives == '1))
  `VQ_COVER(
      c_momentum_exited_saturates, clk_i, core_rst_ni,
      u_pattern.u_momentum_totals.counted10 && u_pattern.u_momentum_totals.exited_sum10[QTY_W])

  // allocation
  `VQ_COVER(c_momentum_own_way, clk_i, core_rst_ni,
            momentum_drive && u_pattern.u_momentum_pairs.has_own)
  `VQ_COVER(
      c_momentum_lowest_free, clk_i, core_rst_ni,
      momentum_drive && u_pattern.u_momentum_pairs.allocate && !u_pattern.u_momentum_pairs.evict)
  `VQ_COVER(
      c_momentum_free_unscrubbed, clk_i, core_rst_ni,
      momentum_drive && u_pattern.u_momentum_pairs.allocate && !u_pattern.u_momentum_pairs.evict && momentum_unscrubbed)
  `VQ_COVER(c_momentum_eviction, clk_i, core_rst_ni,
            momentum_drive && u_pattern.u_momentum_pairs.evict)
  `VQ_COVER(c_momentum_eviction_tie, clk_i, core_rst_ni,
            momentum_drive && u_pattern.u_momentum_pairs.evict && momentum_tie)

  // Forwarding distance of each table: the nearest access ahead on the same
  // set, one to five slots ahead of an event at its update.
  localparam int unsigned FORWARD_DISTANCES = 5;

  logic [FORWARD_DISTANCES:1]                pattern_ahead_q;
  logic [FORWARD_DISTANCES:1][PAT_SET_W-1:0] pattern_ahead_set_q;
  logic [FORWARD_DISTANCES:1]                momentum_ahead_q;
  logic [FORWARD_DISTANCES:1][PAT_SET_W-1:0] momentum_ahead_set_q;
  logic [FORWARD_DISTANCES:1]                pattern_distance;
  logic [FORWARD_DISTANCES:1]                momentum_distance;

  always_ff @(posedge clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      pattern_ahead_q  <= '0;
      momentum_ahead_q <= '0;
    end else begin
      pattern_ahead_q  <= {pattern_ahead_q[FORWARD_DISTANCES-1:1], pattern_update};
      momentum_ahead_q <= {momentum_ahead_q[FORWARD_DISTANCES-1:1], momentum_update};
    end
  end

  always_ff @(posedge clk_i) begin
    pattern_ahead_set_q <= {
      pattern_ahead_set_q[FORWARD_DISTANCES-1:1], u_pattern.u_pairs.stage_q[7].set
    };
    momentum_ahead_set_q <= {
      momentum_ahead_set_q[FORWARD_DISTANCES-1:1], u_pattern.u_momentum_pairs.stage_q[7].set
    };
  end

  always_comb begin
    logic pattern_nearer;
    logic momentum_nearer;
    pattern_nearer  = 1'b0;
    momentum_nearer = 1'b0;
    for (int d = 1; d <= FORWARD_DISTANCES; d++) begin
      pattern_distance[d] = (pattern_trade || pattern_pull) && !pattern_nearer &&
          pattern_ahead_q[d] && (pattern_ahead_set_q[d] == u_pattern.u_pairs.stage_q[7].set);
      momentum_distance[d] = (momentum_drive || momentum_exit) && !momentum_nearer &&
          momentum_ahead_q[d] &&
          (momentum_ahead_set_q[d] == u_pattern.u_momentum_pairs.stage_q[7].set);
      pattern_nearer = pattern_nearer || (pattern_ahead_q[d] &&
          (pattern_ahead_set_q[d] == u_pattern.u_pairs.stage_q[7].set));
      momentum_nearer = momentum_nearer || (momentum_ahead_q[d] &&
          (momentum_ahead_set_q[d] == u_pattern.u_momentum_pairs.stage_q[7].set));
    end
  end

  `VQ_COVER(c_pattern_forward_distance_1, clk_i, core_rst_ni, pattern_distance[1])
  `VQ_COVER(c_pattern_forward_distance_2, clk_i, core_rst_ni, pattern_distance[2])
  `VQ_COVER(c_pattern_forward_distance_3, clk_i, core_rst_ni, pattern_distance[3])
  `VQ_COVER(c_pattern_forward_distance_4, clk_i, core_rst_ni, pattern_distance[4])
  `VQ_COVER(c_pattern_forward_distance_5, clk_i, core_rst_ni, pattern_distance[5])
  `VQ_COVER(c_momentum_forward_distance_1, clk_i, core_rst_ni, momentum_distance[1])
  `VQ_COVER(c_momentum_forward_distance_2, clk_i, core_rst_ni, momentum_distance[2])
  `VQ_COVER(c_momentum_forward_distance_3, clk_i, core_rst_ni, momentum_distance[3])
  `VQ_COVER(c_momentum_forward_distance_4, clk_i, core_rst_ni, momentum_distance[4])
  `VQ_COVER(c_momentum_forward_distance_5, clk_i, core_rst_ni, momentum_distance[5])
  `VQ_COVER(c_momentum_forward_totals, clk_i, core_rst_ni,
            u_pattern.u_momentum_totals.u_totals.link || u_pattern.u_momentum_totals.u_totals.pre_hit_q)
  `VQ_COVER(c_momentum_forward_fired, clk_i, core_rst_ni,
            u_pattern.u_momentum_totals.u_fired.link || u_pattern.u_momentum_totals.u_fired.pre_hit_q)

endmodule
