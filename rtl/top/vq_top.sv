`include "vq_assert.svh"

module vq_top
  import vq_pkg::*;
(
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic [TIME_W-1:0] time_ns_i,

  input  logic        mac0_clk_i,
  input  logic        mac0_rst_ni,
  input  logic [63:0] mac0_tdata_i,
  input  logic [7:0]  mac0_tkeep_i,
  input  logic        mac0_tlast_i,
  input  logic        mac0_tuser_i,
  input  logic        mac0_tvalid_i,
  output logic        mac0_tready_o,

  input  logic        mac1_clk_i,
  input  logic        mac1_rst_ni,
  input  logic [63:0] mac1_tdata_i,
  input  logic [7:0]  mac1_tkeep_i,
  input  logic        mac1_tlast_i,
  input  logic        mac1_tuser_i,
  input  logic        mac1_tvalid_i,
  output logic        mac1_tready_o,

  input  logic        psel_i,
  input  logic        penable_i,
  input  logic        pwrite_i,
  input  logic [11:0] paddr_i,
  input  logic [31:0] pwdata_i,
  input  logic [3:0]  pstrb_i,
  input  logic [2:0]  pprot_i,
  output logic [31:0] prdata_o,
  output logic        pready_o,
  output logic        pslverr_o,

  output logic [63:0] dma_tdata_o,
  output logic [7:0]  dma_tkeep_o,
  output logic        dma_tlast_o,
  output logic        dma_tvalid_o,
  input  logic        dma_tready_i,

  output logic [63:0] thr_tdata_o,
  output logic        thr_tvalid_o,
  output logic        thr_tlast_o,
  input  logic        thr_tready_i,

  output logic irq_o
);

  // reset synchronizers
  logic core_rst_n;
  logic mac0_rst_n;
  logic mac1_rst_n;

  vq_reset_sync u_core_reset (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(core_rst_n)
  );

  vq_reset_sync u_mac0_reset (
    .clk_i (mac0_clk_i),
    .rst_ni(mac0_rst_ni),
    .rst_no(mac0_rst_n)
  );

  vq_reset_sync u_mac1_reset (
    .clk_i (mac1_clk_i),
    .rst_ni(mac1_rst_ni),
    .rst_no(mac1_rst_n)
  );

  // configuration and control
  vq_cfg_t      cfg_pending;
  logic         cfg_load;
  logic         commit_pending;
  logic         accepted_any;
  vq_port_cfg_t port0_cfg;
  vq_port_cfg_t port1_cfg;
  logic         pause;
  logic         pane_stats_en;
  logic         hh_stats_en;
  logic         cmd_valid;
  vq_cmd_t      cmd;
  logic         cmd_ready;
  logic         order_resync_ready;
  logic         pattern_resync_ready;
  logic         resync_ready;
  logic         core_ready;

  // ports
  logic                          msg0_valid;
  logic [31:0]                   msg0_index;
  logic [MSG_BITS-1:0]           msg0_data;
  logic                          msg0_ready;
  logic                          msg1_valid;
  logic [31:0]                   msg1_index;
  logic [MSG_BITS-1:0]           msg1_data;
  logic                          msg1_ready;
  logic [PORT_COUNTS-1:0][15:0]  port0_count_inc;
  logic [PORT_COUNTS-1:0][15:0]  port1_count_inc;

  vq_port u_port0 (
    .mac_clk_i   (mac0_clk_i),
    .mac_rst_ni  (mac0_rst_n),
    .mac_tdata_i (mac0_tdata_i),
    .mac_tkeep_i (mac0_tkeep_i),
    .mac_tlast_i (mac0_tlast_i),
    .mac_tuser_i (mac0_tuser_i),
    .mac_tvalid_i(mac0_tvalid_i),
    .mac_tready_o(mac0_tready_o),
    .clk_i       (clk_i),
    .rst_ni      (core_rst_n),
    .cfg_i       (port0_cfg),
    .core_ready_i(core_ready),
    .msg_valid_o (msg0_valid),
    .msg_index_o (msg0_index),
    .msg_data_o  (msg0_data),
    .msg_ready_i (msg0_ready),
    .count_inc_o (port0_count_inc)
  );

  vq_port u_port1 (
    .mac_clk_i   (mac1_clk_i),
    .mac_rst_ni  (mac1_rst_n),
    .mac_tdata_i (mac1_tdata_i),
    .mac_tkeep_i (mac1_tkeep_i),
    .mac_tlast_i (mac1_tlast_i),
    .mac_tuser_i (mac1_tuser_i),
    .mac_tvalid_i(mac1_tvalid_i),
    .mac_tready_o(mac1_tready_o),
    .clk_i       (clk_i),
    .rst_ni      (core_rst_n),
    .cfg_i       (port1_cfg),
    .core_ready_i(core_ready),
    .msg_valid_o (msg1_valid),
    .msg_index_o (msg1_index),
    .msg_data_o  (msg1_data),
    .msg_ready_i (msg1_ready),
    .count_inc_o (port1_count_inc)
  );

  // core pipeline
  logic     merge_valid;
  vq_slot_t merge_slot;
  vq_slot_t front_slot;
  vq_slot_t seq_slot;
  vq_slot_t order_slot;
  vq_slot_t book_slot;
  vq_slot_t pdir_slot;
  vq_slot_t sketch_slot;
  vq_slot_t end_slot;

  vq_tbl_resp_t front_resp;
  vq_tbl_resp_t seq_resp;
  vq_tbl_resp_t order_resp;
  vq_tbl_resp_t book_resp;
  vq_tbl_resp_t pdir_resp;
  vq_tbl_resp_t sketch_resp;
  vq_tbl_resp_t heavy_resp;
  vq_tbl_resp_t pattern_resp;
  vq_tbl_resp_t alert_resp;
  vq_tbl_resp_t throttle_resp;
  vq_tbl_resp_t tbl_resp;

  logic front_init_done;
  logic seq_init_done;
  logic order_init_done;
  logic book_init_done;
  logic pdir_init_done;
  logic sketch_init_done;
  logic heavy_init_done;
  logic pattern_init_done;
  logic alert_init_done;
  logic throttle_init_done;
  logic init_done;

  logic gap;
  logic stash_full;
  logic relocation;
  logic eviction;
  logic momentum_eviction;
  logic overflow_full;
  logic agg_overflow;
  logic crossed;
  logic suspect;
  logic alert;
  logic suppressed_symbol;
  logic suppressed_rate;
  logic alert_dropped;
  logic stats_dropped;
  logic hh_dropped;

  logic [TOTAL_W-1:0] pre_restart;

  vq_thr_req_t thr_req;
  logic        release_ready;
  logic        thr_cmd_done;
  logic        thr_raise;
  logic        thr_release;
  logic        thr_software;
  logic        thr_deferred;
  logic        thr_taken;

  logic       hh_valid;
  vq_hh_rec_t hh_rec;
  logic       hh_ready;

  vq_pat_result_t pattern_result;

  vq_front u_front (
    .clk_i        (clk_i),
    .rst_ni       (core_rst_n),
    .msg0_valid_i (msg0_valid),
    .msg0_index_i (msg0_index),
    .msg0_data_i  (msg0_data),
    .msg0_ready_o (msg0_ready),
    .msg1_valid_i (msg1_valid),
    .msg1_index_i (msg1_index),
    .msg1_data_i  (msg1_data),
    .msg1_ready_o (msg1_ready),
    .cmd_valid_i  (cmd_valid),
    .cmd_i        (cmd),
    .cmd_ready_o  (cmd_ready),
    .pause_i      (pause),
    .time_ns_i    (time_ns_i),
    .merge_valid_o(merge_valid),
    .merge_slot_o (merge_slot),
    .slot_o       (front_slot),
    .tbl_resp_o   (front_resp),
    .init_done_o  (front_init_done)
  );

  vq_sequencer u_sequencer (
    .clk_i           (clk_i),
    .rst_ni          (core_rst_n),
    .cfg_pending_i   (cfg_pending),
    .cfg_load_i      (cfg_load),
    .slot_i          (front_slot),
    .slot_o          (seq_slot),
    .tbl_resp_o      (seq_resp),
    .init_done_o     (seq_init_done),
    .commit_pending_i(commit_pending),
    .gap_o           (gap),
    .accepted_any_o  (accepted_any)
  );

  vq_order_table u_order_table (
    .clk_i         (clk_i),
    .rst_ni        (core_rst_n),
    .cfg_pending_i (cfg_pending),
    .cfg_load_i    (cfg_load),
    .slot_i        (seq_slot),
    .slot_o        (order_slot),
    .tbl_resp_o    (order_resp),
    .init_done_o   (order_init_done),
    .stash_full_o  (stash_full),
    .relocation_o  (relocation),
    .resync_ready_o(order_resync_ready)
  );

  vq_book u_book (
    .clk_i          (clk_i),
    .rst_ni         (core_rst_n),
    .cfg_pending_i  (cfg_pending),
    .cfg_load_i     (cfg_load),
    .slot_i         (order_slot),
    .slot_o         (book_slot),
    .tbl_resp_o     (book_resp),
    .init_done_o    (book_init_done),
    .overflow_full_o(overflow_full),
    .agg_overflow_o (agg_overflow),
    .crossed_o      (crossed),
    .suspect_o      (suspect)
  );

  vq_pdir u_pdir (
    .clk_i        (clk_i),
    .rst_ni       (core_rst_n),
    .cfg_pending_i(cfg_pending),
    .cfg_load_i   (cfg_load),
    .slot_i       (book_slot),
    .slot_o       (pdir_slot),
    .tbl_resp_o   (pdir_resp),
    .init_done_o  (pdir_init_done),
    .pre_restart_o(pre_restart)
  );

  vq_sketch u_sketch (
    .clk_i        (clk_i),
    .rst_ni       (core_rst_n),
    .cfg_pending_i(cfg_pending),
    .cfg_load_i   (cfg_load),
    .slot_i       (pdir_slot),
    .slot_o       (sketch_slot),
    .tbl_resp_o   (sketch_resp),
    .init_done_o  (sketch_init_done),
    .pre_restart_i(pre_restart)
  );

  vq_heavy u_heavy (
    .clk_i        (clk_i),
    .rst_ni       (core_rst_n),
    .cfg_pending_i(cfg_pending),
    .cfg_load_i   (cfg_load),
    .slot_i       (sketch_slot),
    .tbl_resp_o   (heavy_resp),
    .init_done_o  (heavy_init_done),
    .hh_stats_en_i(hh_stats_en),
    .hh_valid_o   (hh_valid),
    .hh_rec_o     (hh_rec),
    .hh_ready_i   (hh_ready),
    .hh_dropped_o (hh_dropped)
  );

  // The tracker works beside the participant directory and the sketch. Its
  // default alignment is their latency in series, so its result lines up
  // with the sketch's output slot, and the unit's own netlist links as it is.
  vq_pattern u_pattern (
    .clk_i              (clk_i),
    .rst_ni             (core_rst_n),
    .cfg_pending_i      (cfg_pending),
    .cfg_load_i         (cfg_load),
    .slot_i             (book_slot),
    .result_o           (pattern_result),
    .tbl_resp_o         (pattern_resp),
    .init_done_o        (pattern_init_done),
    .resync_ready_o     (pattern_resync_ready),
    .eviction_o         (eviction),
    .momentum_eviction_o(momentum_eviction)
  );

  vq_alert u_alert (
    .clk_i              (clk_i),
    .rst_ni             (core_rst_n),
    .cfg_pending_i      (cfg_pending),
    .cfg_load_i         (cfg_load),
    .slot_i             (sketch_slot),
    .pattern_i          (pattern_result),
    .slot_o             (end_slot),
    .thr_req_o          (thr_req),
    .tbl_resp_o         (alert_resp),
    .init_done_o        (alert_init_done),
    .time_ns_i          (time_ns_i),
    .pane_stats_en_i    (pane_stats_en),
    .hh_stats_en_i      (hh_stats_en),
    .hh_valid_i         (hh_valid),
    .hh_rec_i           (hh_rec),
    .hh_ready_o         (hh_ready),
    .dma_tdata_o        (dma_tdata_o),
    .dma_tkeep_o        (dma_tkeep_o),
    .dma_tlast_o        (dma_tlast_o),
    .dma_tvalid_o       (dma_tvalid_o),
    .dma_tready_i       (dma_tready_i),
    .alert_o            (alert),
    .suppressed_symbol_o(suppressed_symbol),
    .suppressed_rate_o  (suppressed_rate),
    .alert_dropped_o    (alert_dropped),
    .stats_dropped_o    (stats_dropped)
  );

  // The throttle controller takes every slot from the alert engine's mask
  // stage, so its commands reach the gateway before the slot's alert record.
  vq_throttle u_throttle (
    .clk_i          (clk_i),
    .rst_ni         (core_rst_n),
    .cfg_pending_i  (cfg_pending),
    .cfg_load_i     (cfg_load),
    .req_i          (thr_req),
    .tbl_resp_o     (throttle_resp),
    .init_done_o    (throttle_init_done),
    .release_ready_o(release_ready),
    .cmd_done_o     (thr_cmd_done),
    .raise_o        (thr_raise),
    .release_o      (thr_release),
    .software_o     (thr_software),
    .deferred_o     (thr_deferred),
    .taken_o        (thr_taken),
    .thr_tdata_o    (thr_tdata_o),
    .thr_tvalid_o   (thr_tvalid_o),
    .thr_tlast_o    (thr_tlast_o),
    .thr_tready_i   (thr_tready_i)
  );

  // table responses, each gated by its own valid
  localparam int unsigned RESPONDERS = 10;

  vq_tbl_resp_t [RESPONDERS-1:0] unit_resp;

  assign unit_resp = {
    front_resp, seq_resp, order_resp, book_resp, pdir_resp, sketch_resp, heavy_resp, pattern_resp,
    alert_resp, throttle_resp
  };

  always_comb begin
    tbl_resp = '0;
    for (int unit = 0; unit < RESPONDERS; unit++) begin
      tbl_resp.valid = tbl_resp.valid | unit_resp[unit].valid;
      tbl_resp.data  = tbl_resp.data | (unit_resp[unit].valid ? unit_resp[unit].data : '0);
    end
  end

  // initialization sweeps
  assign init_done = front_init_done & seq_init_done & order_init_done & book_init_done
      & pdir_init_done & sketch_init_done & heavy_init_done & pattern_init_done & alert_init_done
      & throttle_init_done;
  assign core_ready = init_done;

  // a symbol resync waits for both scrubbers' passes
  assign resync_ready = order_resync_ready & pattern_resync_ready;

  vq_csr u_csr (
    .clk_i              (clk_i),
    .rst_ni             (core_rst_n),
    .psel_i             (psel_i),
    .penable_i          (penable_i),
    .pwrite_i           (pwrite_i),
    .paddr_i            (paddr_i),
    .pwdata_i           (pwdata_i),
    .pstrb_i            (pstrb_i),
    .pprot_i            (pprot_i),
    .prdata_o           (prdata_o),
    .pready_o           (pready_o),
    .pslverr_o          (pslverr_o),
    .cfg_pending_o      (cfg_pending),
    .cfg_load_o         (cfg_load),
    .commit_pending_o   (commit_pending),
    .accepted_any_i     (accepted_any),
    .port0_cfg_o        (port0_cfg),
    .port1_cfg_o        (port1_cfg),
    .pause_o            (pause),
    .pane_stats_en_o    (pane_stats_en),
    .hh_stats_en_o      (hh_stats_en),
    .cmd_valid_o        (cmd_valid),
    .cmd_o              (cmd),
    .cmd_ready_i        (cmd_ready),
    .resync_ready_i     (resync_ready),
    .release_ready_i    (release_ready),
    .tbl_resp_i         (tbl_resp),
    .end_slot_i         (end_slot),
    .init_done_i        (init_done),
    .gap_i              (gap),
    .alert_i            (alert),
    .suppressed_symbol_i(suppressed_symbol),
    .suppressed_rate_i  (suppressed_rate),
    .alert_dropped_i    (alert_dropped),
    .stats_dropped_i    (stats_dropped),
    .hh_dropped_i       (hh_dropped),
    .overflow_full_i    (overflow_full),
    .agg_overflow_i     (agg_overflow),
    .crossed_i          (crossed),
    .suspect_i          (suspect),
    .relocation_i       (relocation),
    .eviction_i         (eviction),
    .momentum_eviction_i(momentum_eviction),
    .stash_full_i       (stash_full),
    .thr_cmd_done_i     (thr_cmd_done),
    .thr_raise_i        (thr_raise),
    .thr_release_i      (thr_release),
    .thr_software_i     (thr_software),
    .thr_deferred_i     (thr_deferred),
    .thr_taken_i        (thr_taken),
    .port0_count_inc_i  (port0_count_inc),
    .port1_count_inc_i  (port1_count_inc),
    .irq_o              (irq_o)
  );

  `VQ_ASSERT(a_merge_kind, clk_i, core_rst_n, merge_valid |-> (merge_slot.kind != SLOT_EMPTY))
  `VQ_ASSERT(a_no_message_before_init, clk_i, core_rst_n,
            (merge_valid && merge_slot.kind == SLOT_EVENT) |-> init_done)
  `VQ_ASSERT(a_pattern_aligned, clk_i, core_rst_n,
            pattern_result.kind == sketch_slot.kind && pattern_result.port == sketch_slot.port &&
            pattern_result.index == sketch_slot.index)
  `VQ_ASSERT_KNOWN(a_dma_valid_known, clk_i, core_rst_n, dma_tvalid_o)
  `VQ_ASSERT_KNOWN(a_thr_valid_known, clk_i, core_rst_n, thr_tvalid_o)
  `VQ_ASSERT_KNOWN(a_irq_known, clk_i, core_rst_n, irq_o)

endmodule
