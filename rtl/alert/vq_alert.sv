`include "vq_assert.svh"

module vq_alert
  import vq_cfg_pkg::*;
  import vq_pkg::*;
  import vq_alert_pkg::*;
#(
    parameter int unsigned SLOT_DELAY = 0
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  vq_cfg_t                     cfg_pending_i,
    input  logic                        cfg_load_i,
    input  vq_slot_t                    slot_i,
    input  vq_pat_result_t              pattern_i,
    output vq_slot_t                    slot_o,
    output vq_thr_req_t                 thr_req_o,
    output vq_tbl_resp_t                tbl_resp_o,
    output logic                        init_done_o,
    input  logic           [TIME_W-1:0] time_ns_i,
    input  logic                        pane_stats_en_i,
    input  logic                        hh_stats_en_i,
    input  logic                        hh_valid_i,
    input  vq_hh_rec_t                  hh_rec_i,
    output logic                        hh_ready_o,
    output logic           [      63:0] dma_tdata_o,
    output logic           [       7:0] dma_tkeep_o,
    output logic                        dma_tlast_o,
    output logic                        dma_tvalid_o,
    input  logic                        dma_tready_i,
    output logic                        alert_o,
    output logic                        suppressed_symbol_o,
    output logic                        suppressed_rate_o,
    output logic                        alert_dropped_o,
    output logic                        stats_dropped_o
);

  localparam int unsigned ALERT_COUNT_W = $clog2(ALERT_DEPTH + 1);
  localparam int unsigned STATS_COUNT_W = $clog2(STATS_DEPTH + 1);

  logic init_done;
  logic state_init_done;
  logic pair_init_done;

  assign init_done = state_init_done && pair_init_done;

  vq_slot_t slot_in;
  vq_slot_t stats_slot;
  vq_slot_t slot_q          [1:ALERT_LATENCY];
  vq_cfg_t  pending_q;
  logic     load_q;
  logic     init_done_q;
  logic     init_done_out_q;

  // Slots wait here when the tracker's result comes later than the sketch's
  // slot. The configuration load is not delayed, because it acts only before
  // the first accepted message, when no slot on the way is evaluated.
  if (SLOT_DELAY == 0) begin : g_no_delay
    assign slot_in = slot_i;
    assign stats_slot = slot_q[1];
  end else begin : g_delay
    vq_slot_t delay_q[1:SLOT_DELAY];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int k = 1; k <= SLOT_DELAY; k++) begin
          delay_q[k] <= '0;
        end
      end else begin
        delay_q[1] <= slot_i;
        for (int k = 2; k <= SLOT_DELAY; k++) begin
          delay_q[k] <= delay_q[k-1];
        end
      end
    end

    // statistics need nothing from the tracker and keep their place beside
    // the heavy-hitter tracker
    assign slot_in = delay_q[SLOT_DELAY];
    assign stats_slot = delay_q[1];
  end

  // inputs registered before any logic
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 1; k <= ALERT_LATENCY; k++) begin
        slot_q[k] <= '0;
      end
      load_q <= 1'b0;
      init_done_q <= 1'b0;
      init_done_out_q <= 1'b0;
    end else begin
      slot_q[1] <= slot_in;
      for (int k = 2; k <= ALERT_LATENCY; k++) begin
        slot_q[k] <= slot_q[k-1];
      end
      load_q <= cfg_load_i;
      init_done_q <= init_done;
      init_done_out_q <= init_done;
    end
  end

  always_ff @(posedge clk_i) begin
    pending_q <= cfg_pending_i;
  end

  assign slot_o = slot_q[ALERT_LATENCY];
  assign init_done_o = init_done_out_q;

  // The tracker's result travels beside its slot, the raised bits to the
  // decision and the evidence to the queue stage, so that the pattern
  // classes cost no stage. The evidence moves only behind a raised class,
  // which keeps its registers still on almost every slot.
  logic         [PATTERN_CLASSES-1:0] raised_q  [1:STAGE_DECIDE];
  vq_evidence_t                       evidence_q[ 1:STAGE_QUEUE];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 1; k <= STAGE_DECIDE; k++) begin
        raised_q[k] <= '0;
      end
    end else begin
      raised_q[1] <= pattern_i.raised;
      for (int k = 2; k <= STAGE_DECIDE; k++) begin
        raised_q[k] <= raised_q[k-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pattern_i.raised != '0) begin
      evidence_q[1] <= pattern_i.evidence;
    end
    for (int k = 2; k <= STAGE_QUEUE; k++) begin
      if (raised_q[k-1] != '0) begin
        evidence_q[k] <= evidence_q[k-1];
      end
    end
  end

  // Rate-limit tolerance (TOKEN_DEPTH - 1) * TOKEN_NS of the pending set, from
  // 8 x 8 digit products over three cycles. The pending set is stable for
  // several cycles before any unit can load it.
  localparam int unsigned TOKEN_DIGITS = 4;

  // Both factors are registered beside pending_q, one copy of TOKEN_DEPTH - 1
  // for each digit product and a copy of TOKEN_NS that drives the products
  // alone, because the bits of pending_q also fan out to the configuration
  // multiplexer.
  (* keep *)
  logic [TOKEN_DIGITS-1:0][DIGIT_W-1:0] depth_less_q;
  (* keep *)
  logic [TOKEN_DIGITS-1:0][DIGIT_W-1:0] token_digit_q;
  logic [TOKEN_DIGITS-1:0][2*DIGIT_W-1:0] tau_digit_q;
  logic [1:0][23:0] tau_row_q;
  logic [23:0] tau_sum;
  logic [TAU_W-1:0] tau_pending_q;

  assign tau_sum = tau_row_q[1] + 24'(tau_row_q[0][23:16]);

  always_ff @(posedge clk_i) begin
    depth_less_q  <= {TOKEN_DIGITS{cfg_pending_i.token_depth - 8'd1}};
    token_digit_q <= cfg_pending_i.token_ns;
    for (int k = 0; k < TOKEN_DIGITS; k++) begin
      tau_digit_q[k] <= digit_product(depth_less_q[k], token_digit_q[k]);
    end
    for (int k = 0; k < 2; k++) begin
      tau_row_q[k] <= {tau_digit_q[2*k+1] + 16'(tau_digit_q[2*k][15:8]), tau_digit_q[2*k][7:0]};
    end
    tau_pending_q <= {tau_sum, tau_row_q[0][15:0]};
  end

  // active configuration, already seen by the slot that loads it
  logic                load;
  vq_cfg_t             cfg_active_q;
  logic    [TAU_W-1:0] tau_active_q;
  vq_cfg_t             cfg;
  logic    [TAU_W-1:0] tau;

  assign load = load_q || (slot_q[1].kind != SLOT_EMPTY && slot_q[1].epoch);
  assign cfg  = load ? pending_q : cfg_active_q;
  assign tau  = load ? tau_pending_q : tau_active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_active_q <= '0;
      tau_active_q <= '0;
    end else if (load) begin
      cfg_active_q <= pending_q;
      tau_active_q <= tau_pending_q;
    end
  end

  // stage 1: what the slot asks of the alert state
  logic                     evaluate;
  logic                     table_read;
  logic                     restart;
  logic [PARTICIPANT_W-1:0] participant;
  logic [     SYMBOL_W-1:0] key;

  assign evaluate = init_done_q && slot_q[1].kind == SLOT_EVENT && slot_q[1].cause == CAUSE_NONE &&
      slot_q[1].msg.msg_type != MSG_HEARTBEAT;
  assign table_read = slot_q[1].kind == SLOT_COMMAND && slot_q[1].cmd.op == CMD_TABLE_READ &&
      slot_q[1].cmd.table_id == TBL_ALERT;
  assign restart = slot_q[1].kind == SLOT_EVENT &&
      (slot_q[1].restart_sketch || slot_q[1].restart_all);

  always_comb begin
    if (table_read) begin
      participant = slot_q[1].cmd.index[PARTICIPANT_W-1:0];
      key = slot_q[1].cmd.data[SYMBOL_W-1:0];
    end else begin
      participant = slot_q[1].msg.participant[PARTICIPANT_W-1:0];
      key = (cfg.key_mode == KEY_SESSION) ? SYMBOL_W'(slot_q[1].msg.session) :
          slot_q[1].msg.symbol[SYMBOL_W-1:0];
    end
  end

  // class tests
  logic [RATE_CLASSES-1:0] on;
  logic [RATE_CLASSES-1:0] off;

  vq_alert_eval u_eval (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg),
      .valid_i        (evaluate),
      .counts_i       (slot_q[1].counts),
      .pair_estimate_i(slot_q[1].pair_estimate),
      .on_o           (on),
      .off_o          (off)
  );

  // pair-class bits
  logic [PAIR_FWD:1] pair_source;
  logic              pair_bit;
  logic              pair_bit_out;

  vq_alert_pair u_pair (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .event_i    (evaluate),
      .read_i     (table_read),
      .index_i    ({participant, key}),
      .restart_i  (restart),
      .source_o   (pair_source),
      .bit_o      (pair_bit),
      .bit_i      (pair_bit_out),
      .init_done_o(pair_init_done)
  );

  // Symbol flags for the decision and the trigger. The second book operation
  // of a replace rides the empty slot behind it, so that slot's suspect flag
  // counts for the replace too. Formed a stage early.
  logic blocked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blocked_q <= 1'b0;
    end else begin
      blocked_q <= slot_q[STAGE_DECIDE-1].suspect || slot_q[STAGE_DECIDE-1].quarantined ||
                   (slot_q[STAGE_DECIDE-2].op.second && slot_q[STAGE_DECIDE-2].suspect);
    end
  end

  // throttle trigger of every slot, from the mask stage
  vq_alert_trigger u_trigger (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .evaluate_i          (evaluate),
      .kind_i              (slot_q[1].kind),
      .pane_i              (slot_q[1].pane),
      .restart_sketch_i    (slot_q[1].restart_sketch),
      .limit_i             (cfg.class_enable & cfg.thr_class),
      .decide_kind_i       (slot_q[STAGE_DECIDE].kind),
      .decide_epoch_i      (slot_q[STAGE_DECIDE].epoch),
      .decide_participant_i(slot_q[STAGE_DECIDE].msg.participant[PARTICIPANT_W-1:0]),
      .decide_time_i       (slot_q[STAGE_DECIDE].stream_time),
      .decide_cmd_i        (slot_q[STAGE_DECIDE].cmd),
      .blocked_i           (blocked_q),
      .on_i                (on),
      .raised_i            (raised_q[STAGE_DECIDE]),
      .req_o               (thr_req_o)
  );

  // participant state, rate limit and decision
  vq_rate_cfg_t                           rate_cfg;
  logic                                   full;
  logic               [ALERT_COUNT_W-1:0] reserved_q;
  vq_alert_decision_t                     decision;
  logic               [ RATE_CLASSES-1:0] read_state;
  logic               [       TIME_W-1:0] read_time;

  assign rate_cfg = '{tau: tau, token_ns: cfg.token_ns, depth_zero: cfg.token_depth == '0};

  vq_alert_state u_state (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .event_i       (evaluate),
      .read_i        (table_read),
      .participant_i (participant),
      .stream_time_i (slot_q[1].stream_time),
      .rate_cfg_i    (rate_cfg),
      .class_enable_i(cfg.class_enable[RATE_CLASSES-1:0]),
      .pair_source_i (pair_source),
      .pair_bit_i    (pair_bit),
      .on_i          (on),
      .off_i         (off),
      .raised_i      (raised_q[STAGE_DECIDE]),
      .blocked_i     (blocked_q),
      .full_i        (full),
      .decision_o    (decision),
      .pair_bit_o    (pair_bit_out),
      .read_state_o  (read_state),
      .read_time_o   (read_time),
      .init_done_o   (state_init_done)
  );

  // alert fifo, with entries reserved at the decision
  logic                              alert_pop;
  logic                              alert_valid;
  logic          [ALERT_COUNT_W-1:0] alert_count;
  vq_alert_rec_t                     alert_head;
  vq_alert_rec_t                     alert_record;
  logic                              pattern_alert;
  vq_evidence_t                      evidence_record;
  vq_evidence_t                      evidence_head;
  logic                              evidence_valid;
  logic          [ALERT_COUNT_W-1:0] evidence_count;

  assign full = reserved_q + ALERT_COUNT_W'(decision.queued) >= ALERT_COUNT_W'(ALERT_DEPTH);

  // the stream's ready only selects between counts formed from registers
  logic [ALERT_COUNT_W-1:0] reserved_up;
  logic [ALERT_COUNT_W-1:0] reserved_down;

  assign reserved_up   = reserved_q + 1'b1;
  assign reserved_down = reserved_q - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else begin
      case ({decision.queued, alert_pop})
        2'b10:   reserved_q <= reserved_up;
        2'b01:   reserved_q <= reserved_down;
        default: reserved_q <= reserved_q;
      endcase
    end
  end

  assign pattern_alert = decision.mask[CLASSES-1:RATE_CLASSES] != '0;

  always_comb begin
    alert_record.mask = decision.mask;
    alert_record.participant = slot_q[STAGE_QUEUE].msg.participant;
    alert_record.symbol = slot_q[STAGE_QUEUE].msg.symbol;
    alert_record.session = slot_q[STAGE_QUEUE].msg.session;
    alert_record.msg_type = slot_q[STAGE_QUEUE].msg.msg_type;
    alert_record.seq = slot_q[STAGE_QUEUE].msg.seq;
    alert_record.order_id = slot_q[STAGE_QUEUE].msg.order_id;
    alert_record.pane = slot_q[STAGE_QUEUE].pane;
    alert_record.timestamp = slot_q[STAGE_QUEUE].msg.timestamp;
    alert_record.detect_time = time_ns_i;
    alert_record.counts = slot_q[STAGE_QUEUE].counts;
    alert_record.pair_estimate = slot_q[STAGE_QUEUE].pair_estimate;
  end

  assign evidence_record = pattern_alert ? evidence_q[STAGE_QUEUE] : '0;

  vq_alert_fifo #(
      .T    (vq_alert_rec_t),
      .DEPTH(ALERT_DEPTH)
  ) u_alert_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .write_i(decision.queued),
      .data_i (alert_record),
      .pop_i  (alert_pop),
      .valid_o(alert_valid),
      .head_o (alert_head),
      .count_o(alert_count)
  );

  // The evidence has a FIFO of its own beside the records', moved by the same
  // write and pop, because one array of both would be larger than synthesis
  // builds from registers.
  vq_alert_fifo #(
      .T    (vq_evidence_t),
      .DEPTH(ALERT_DEPTH)
  ) u_evidence_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .write_i(decision.queued),
      .data_i (evidence_record),
      .pop_i  (alert_pop),
      .valid_o(evidence_valid),
      .head_o (evidence_head),
      .count_o(evidence_count)
  );

  // statistics records
  logic                                stats_write;
  vq_stats_entry_t                     stats_entry;
  logic                                stats_pop;
  logic                                stats_valid;
  vq_stats_entry_t                     stats_head;
  logic            [STATS_COUNT_W-1:0] stats_count;

  vq_alert_stats u_stats (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .advance_next_i (slot_i.kind == SLOT_EVENT && slot_i.pane_step != '0),
      .kind_i         (stats_slot.kind),
      .cause_i        (stats_slot.cause),
      .msg_type_i     (stats_slot.msg.msg_type),
      .pane_i         (stats_slot.pane),
      .pane_step_i    (stats_slot.pane_step),
      .stream_time_i  (stats_slot.stream_time),
      .init_done_i    (init_done),
      .pane_stats_en_i(pane_stats_en_i),
      .hh_stats_en_i  (hh_stats_en_i),
      .hh_valid_i     (hh_valid_i),
      .hh_rec_i       (hh_rec_i),
      .hh_ready_o     (hh_ready_o),
      .write_o        (stats_write),
      .entry_o        (stats_entry),
      .count_i        (stats_count),
      .dropped_o      (stats_dropped_o)
  );

  vq_alert_fifo #(
      .T    (vq_stats_entry_t),
      .DEPTH(STATS_DEPTH)
  ) u_stats_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .write_i(stats_write),
      .data_i (stats_entry),
      .pop_i  (stats_pop),
      .valid_o(stats_valid),
      .head_o (stats_head),
      .count_o(stats_count)
  );

  // record stream
  vq_alert_dma u_dma (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alert_valid_i(alert_valid),
      .alert_i      (alert_head),
      .evidence_i   (evidence_head),
      .alert_pop_o  (alert_pop),
      .stats_valid_i(stats_valid),
      .stats_i      (stats_head),
      .stats_pop_o  (stats_pop),
      .dma_tdata_o  (dma_tdata_o),
      .dma_tkeep_o  (dma_tkeep_o),
      .dma_tlast_o  (dma_tlast_o),
      .dma_tvalid_o (dma_tvalid_o),
      .dma_tready_i (dma_tready_i)
  );

  // event pulses, a cycle after the decision
  logic alert_q;
  logic suppressed_symbol_q;
  logic suppressed_rate_q;
  logic alert_dropped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alert_q <= 1'b0;
      suppressed_symbol_q <= 1'b0;
      suppressed_rate_q <= 1'b0;
      alert_dropped_q <= 1'b0;
    end else begin
      alert_q <= decision.queued;
      suppressed_symbol_q <= decision.suppressed_symbol;
      suppressed_rate_q <= decision.suppressed_rate;
      alert_dropped_q <= decision.dropped;
    end
  end

  assign alert_o = alert_q;
  assign suppressed_symbol_o = suppressed_symbol_q;
  assign suppressed_rate_o = suppressed_rate_q;
  assign alert_dropped_o = alert_dropped_q;

  // Table read response, registered from stage 8 so that it leaves with the
  // command slot on slot_o. An index or key beyond the sizes reads as zero.
  logic         read_done;
  logic         read_in_range;
  logic         key_in_range;
  vq_tbl_resp_t resp_q;

  assign read_done = slot_q[STAGE_QUEUE].kind == SLOT_COMMAND &&
      slot_q[STAGE_QUEUE].cmd.op == CMD_TABLE_READ &&
      slot_q[STAGE_QUEUE].cmd.table_id == TBL_ALERT;
  assign read_in_range = slot_q[STAGE_QUEUE].cmd.index < 32'(PARTICIPANTS);
  assign key_in_range = slot_q[STAGE_QUEUE].cmd.data[15:0] < 16'(SYMBOLS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_q <= '0;
    end else begin
      resp_q <= '0;
      if (read_done) begin
        resp_q.valid <= 1'b1;
        if (read_in_range) begin
          resp_q.data[STATE_BITS-1:0] <= read_state[STATE_BITS-1:0];
          resp_q.data[int'(CLASS_PAIR)] <= read_state[CLASS_PAIR] && key_in_range;
          resp_q.data[127:64] <= read_time;
        end
      end
    end
  end

  assign tbl_resp_o = resp_q;

  // the tracker's result belongs to the slot beside it
  logic pattern_aligned;

  assign pattern_aligned = pattern_i.kind == slot_in.kind && pattern_i.port == slot_in.port &&
      pattern_i.index == slot_in.index;

  `VQ_ASSERT(a_alert_reserved_range, clk_i, rst_ni, reserved_q <= ALERT_COUNT_W'(ALERT_DEPTH))
  `VQ_ASSERT(a_alert_reserved_cover, clk_i, rst_ni, reserved_q >= alert_count)
  `VQ_ASSERT_NEVER(a_alert_pop_unreserved, clk_i, rst_ni, alert_pop && reserved_q == '0)
  `VQ_ASSERT(a_alert_evidence_beside, clk_i, rst_ni,
             evidence_count == alert_count && evidence_valid == alert_valid)
  `VQ_ASSERT_NEVER(a_alert_tvalid_in_init, clk_i, rst_ni, !init_done && dma_tvalid_o)
  `VQ_ASSERT(a_alert_pattern_aligned, clk_i, rst_ni, slot_in.kind != SLOT_EMPTY |-> pattern_aligned)
  `VQ_ASSERT(a_alert_pattern_event, clk_i, rst_ni,
             pattern_i.raised != '0 |-> slot_in.kind == SLOT_EVENT && slot_in.cause == CAUSE_NONE)
  `VQ_ASSERT_NEVER(
      a_alert_pattern_one_kind, clk_i, rst_ni,
      pattern_i.raised[PATTERN_CLASSES-1] && pattern_i.raised[PATTERN_CLASSES-2:0] != '0)
  `VQ_ASSERT(
      a_alert_blocked_aligned, clk_i, rst_ni,
      blocked_q == (slot_q[STAGE_DECIDE].suspect || slot_q[STAGE_DECIDE].quarantined || (slot_q[STAGE_DECIDE-1].op.second && slot_q[STAGE_DECIDE-1].suspect)))
  `VQ_ASSERT(a_alert_token_copy, clk_i, rst_ni, token_digit_q == pending_q.token_ns)
  `VQ_ASSERT_KNOWN(a_alert_slot_kind_known, clk_i, rst_ni, slot_i.kind)
  `VQ_ASSERT_KNOWN(a_alert_raised_known, clk_i, rst_ni, pattern_i.raised)
  `VQ_ASSERT_KNOWN(a_alert_load_known, clk_i, rst_ni, load)
  `VQ_ASSERT_KNOWN(a_alert_pulses_known, clk_i, rst_ni, {alert_o, suppressed_symbol_o,
                                                         suppressed_rate_o, alert_dropped_o,
                                                         stats_dropped_o, hh_ready_o})

endmodule
