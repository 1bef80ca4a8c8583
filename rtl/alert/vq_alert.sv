`include "vq_assert.svh"

module vq_alert
  import vq_cfg_pkg::*;
  import vq_pkg::*;
  import vq_alert_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  vq_cfg_t                   cfg_pending_i,
    input  logic                      cfg_load_i,
    input  vq_slot_t                  slot_i,
    output vq_slot_t                  slot_o,
    output vq_tbl_resp_t              tbl_resp_o,
    output logic                      init_done_o,
    input  logic         [TIME_W-1:0] time_ns_i,
    input  logic                      pane_stats_en_i,
    input  logic                      hh_stats_en_i,
    input  logic                      hh_valid_i,
    input  vq_hh_rec_t                hh_rec_i,
    output logic                      hh_ready_o,
    output logic         [      63:0] dma_tdata_o,
    output logic         [       7:0] dma_tkeep_o,
    output logic                      dma_tlast_o,
    output logic                      dma_tvalid_o,
    input  logic                      dma_tready_i,
    output logic                      alert_o,
    output logic                      suppressed_symbol_o,
    output logic                      suppressed_rate_o,
    output logic                      alert_dropped_o,
    output logic                      stats_dropped_o
);

  localparam int unsigned ALERT_COUNT_W = $clog2(ALERT_DEPTH + 1);
  localparam int unsigned STATS_COUNT_W = $clog2(STATS_DEPTH + 1);

  logic init_done;
  logic state_init_done;
  logic pair_init_done;

  assign init_done   = state_init_done && pair_init_done;
  assign init_done_o = init_done;

  // rate-limit tolerance (TOKEN_DEPTH - 1) * TOKEN_NS of the pending set. The
  // pending set is stable for several cycles before any unit can load it.
  logic [      7:0] depth_less;
  logic [     23:0] tau_low_q;
  logic [     23:0] tau_high_q;
  logic [TAU_W-1:0] tau_pending_q;

  assign depth_less = cfg_pending_i.token_depth - 1'b1;

  always_ff @(posedge clk_i) begin
    tau_low_q <= depth_less * cfg_pending_i.token_ns[15:0];
    tau_high_q <= depth_less * cfg_pending_i.token_ns[31:16];
    tau_pending_q <= {tau_high_q, 16'h0} + TAU_W'(tau_low_q);
  end

  // active configuration, loaded as the epoch slot enters stage 1
  logic                     load;
  vq_cfg_t                  cfg_active_q;
  logic         [TAU_W-1:0] tau_active_q;
  vq_key_mode_e             key_mode;

  assign load = cfg_load_i || (slot_i.kind != SLOT_EMPTY && slot_i.epoch);
  assign key_mode = load ? cfg_pending_i.key_mode : cfg_active_q.key_mode;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_active_q <= '0;
      tau_active_q <= '0;
    end else if (load) begin
      cfg_active_q <= cfg_pending_i;
      tau_active_q <= tau_pending_q;
    end
  end

  // slot delay line
  vq_slot_t slot_q[1:ALERT_LATENCY];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 1; k <= ALERT_LATENCY; k++) begin
        slot_q[k] <= '0;
      end
    end else begin
      slot_q[1] <= slot_i;
      for (int k = 2; k <= ALERT_LATENCY; k++) begin
        slot_q[k] <= slot_q[k-1];
      end
    end
  end

  assign slot_o = slot_q[ALERT_LATENCY];

  // stage 0: what the slot asks of the alert state
  logic                     evaluate;
  logic                     table_read;
  logic                     restart;
  logic [PARTICIPANT_W-1:0] participant;
  logic [     SYMBOL_W-1:0] key;

  assign evaluate = init_done && slot_i.kind == SLOT_EVENT && slot_i.cause == CAUSE_NONE &&
      slot_i.msg.msg_type != MSG_HEARTBEAT;
  assign table_read = slot_i.kind == SLOT_COMMAND && slot_i.cmd.op == CMD_TABLE_READ &&
      slot_i.cmd.table_id == TBL_ALERT;
  assign restart = slot_i.kind == SLOT_EVENT && (slot_i.restart_sketch || slot_i.restart_all);

  always_comb begin
    if (table_read) begin
      participant = slot_i.cmd.index[PARTICIPANT_W-1:0];
      key = slot_i.cmd.data[SYMBOL_W-1:0];
    end else begin
      participant = slot_i.msg.participant[PARTICIPANT_W-1:0];
      key = (key_mode == KEY_SESSION) ? SYMBOL_W'(slot_i.msg.session) :
          slot_i.msg.symbol[SYMBOL_W-1:0];
    end
  end

  // class tests
  logic               evaluate_q;
  logic [CLASSES-1:0] on;
  logic [CLASSES-1:0] off;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evaluate_q <= 1'b0;
    end else begin
      evaluate_q <= evaluate;
    end
  end

  vq_alert_eval u_eval (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_active_q),
      .valid_i        (evaluate_q),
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

  // participant state, rate limit and decision
  vq_rate_cfg_t                           rate_cfg;
  logic                                   full;
  logic               [ALERT_COUNT_W-1:0] reserved_q;
  vq_alert_decision_t                     decision;
  logic               [      CLASSES-1:0] read_state;
  logic               [       TIME_W-1:0] read_time;

  assign rate_cfg = '{
          tau: tau_active_q,
          token_ns: cfg_active_q.token_ns,
          depth_zero: cfg_active_q.token_depth == '0
      };

  vq_alert_state u_state (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .event_i       (evaluate),
      .read_i        (table_read),
      .participant_i (participant),
      .stream_time_i (slot_q[1].stream_time),
      .rate_cfg_i    (rate_cfg),
      .class_enable_i(cfg_active_q.class_enable),
      .pair_source_i (pair_source),
      .pair_bit_i    (pair_bit),
      .on_i          (on),
      .off_i         (off),
      .blocked_i     (slot_q[STAGE_DECIDE].suspect || slot_q[STAGE_DECIDE].quarantined),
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

  assign full = reserved_q + ALERT_COUNT_W'(decision.queued) >= ALERT_COUNT_W'(ALERT_DEPTH);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_q + ALERT_COUNT_W'(decision.queued) - ALERT_COUNT_W'(alert_pop);
    end
  end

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
      .kind_i         (slot_q[1].kind),
      .cause_i        (slot_q[1].cause),
      .msg_type_i     (slot_q[1].msg.msg_type),
      .pane_i         (slot_q[1].pane),
      .pane_step_i    (slot_q[1].pane_step),
      .stream_time_i  (slot_q[1].stream_time),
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

  // event pulses
  assign alert_o = decision.queued;
  assign suppressed_symbol_o = decision.suppressed_symbol;
  assign suppressed_rate_o = decision.suppressed_rate;
  assign alert_dropped_o = decision.dropped;

  // table read response
  logic read_done;

  assign read_done = slot_q[ALERT_LATENCY].kind == SLOT_COMMAND &&
      slot_q[ALERT_LATENCY].cmd.op == CMD_TABLE_READ &&
      slot_q[ALERT_LATENCY].cmd.table_id == TBL_ALERT;

  // an index or key beyond the sizes reads as zero
  logic read_in_range;
  logic key_in_range;

  assign read_in_range = slot_q[ALERT_LATENCY].cmd.index < 32'(PARTICIPANTS);
  assign key_in_range  = slot_q[ALERT_LATENCY].cmd.data[15:0] < 16'(SYMBOLS);

  always_comb begin
    tbl_resp_o = '0;
    if (read_done) begin
      tbl_resp_o.valid = 1'b1;
      if (read_in_range) begin
        tbl_resp_o.data[STATE_BITS-1:0] = read_state[STATE_BITS-1:0];
        tbl_resp_o.data[int'(CLASS_PAIR)] = read_state[CLASS_PAIR] && key_in_range;
        tbl_resp_o.data[127:64] = read_time;
      end
    end
  end

  `VQ_ASSERT(a_alert_reserved_range, clk_i, rst_ni, reserved_q <= ALERT_COUNT_W'(ALERT_DEPTH))
  `VQ_ASSERT(a_alert_reserved_cover, clk_i, rst_ni, reserved_q >= alert_count)
  `VQ_ASSERT_NEVER(a_alert_pop_unreserved, clk_i, rst_ni, alert_pop && reserved_q == '0)
  `VQ_ASSERT_NEVER(a_alert_tvalid_in_init, clk_i, rst_ni, !init_done && dma_tvalid_o)
  `VQ_ASSERT_KNOWN(a_alert_slot_kind_known, clk_i, rst_ni, slot_i.kind)
  `VQ_ASSERT_KNOWN(a_alert_load_known, clk_i, rst_ni, load)
  `VQ_ASSERT_KNOWN(a_alert_pulses_known, clk_i, rst_ni, {alert_o, suppressed_symbol_o,
                                                         suppressed_rate_o, alert_dropped_o,
                                                         stats_dropped_o, hh_ready_o})

endmodule
