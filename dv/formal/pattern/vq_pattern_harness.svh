  // the includer declares clk, rst_n, cfg_pending, cfg_load, slot_in, ALIGN and
  // suspect_after, the symbol's suspect flag after the slot's last book operation
  vq_pat_result_t result;
  vq_tbl_resp_t   tbl_resp;
  logic           init_done;
  logic           resync_ready;
  logic           eviction;
  logic           momentum_eviction;

  vq_pattern #(
      .ALIGN(ALIGN)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .cfg_pending_i      (cfg_pending),
      .cfg_load_i         (cfg_load),
      .slot_i             (slot_in),
      .result_o           (result),
      .tbl_resp_o         (tbl_resp),
      .init_done_o        (init_done),
      .resync_ready_o     (resync_ready),
      .eviction_o         (eviction),
      .momentum_eviction_o(momentum_eviction)
  );

  logic [31:0] ref_evictions;
  logic [31:0] dut_evictions;
  logic [31:0] trades;
  logic [31:0] pulls;
  logic [31:0] spoofs;
  logic [31:0] layers;
  logic [31:0] reads;
  logic [31:0] open_reads;
  logic [31:0] pending_reads;
  logic [31:0] ref_momentum_evictions;
  logic [31:0] dut_momentum_evictions;
  logic [31:0] drives;
  logic [31:0] exits;
  logic [31:0] momentum;

  vq_pattern_check #(
      .ALIGN(ALIGN)
  ) u_check (
      .clk_i                   (clk),
      .rst_ni                  (rst_n),
      .cfg_pending_i           (cfg_pending),
      .cfg_load_i              (cfg_load),
      .slot_i                  (slot_in),
      .suspect_after_i         (suspect_after),
      .result_i                (result),
      .tbl_resp_i              (tbl_resp),
      .eviction_i              (eviction),
      .momentum_eviction_i     (momentum_eviction),
      .control_we_i            (u_dut.u_pairs.u_ram.we_i),
      .control_addr_i          (u_dut.u_pairs.u_ram.waddr_i),
      .control_data_i          (u_dut.u_pairs.u_ram.wdata_i),
      .totals_we_i             (u_dut.u_totals.u_totals.u_ram.we_i),
      .totals_addr_i           (u_dut.u_totals.u_totals.u_ram.waddr_i),
      .totals_data_i           (u_dut.u_totals.u_totals.u_ram.wdata_i),
      .fired_we_i              (u_dut.u_totals.u_fired.u_ram.we_i),
      .fired_addr_i            (u_dut.u_totals.u_fired.u_ram.waddr_i),
      .fired_data_i            (u_dut.u_totals.u_fired.u_ram.wdata_i),
      .momentum_control_we_i   (u_dut.u_momentum_pairs.u_ram.we_i),
      .momentum_control_addr_i (u_dut.u_momentum_pairs.u_ram.waddr_i),
      .momentum_control_data_i (u_dut.u_momentum_pairs.u_ram.wdata_i),
      .momentum_totals_we_i    (u_dut.u_momentum_totals.u_totals.u_ram.we_i),
      .momentum_totals_addr_i  (u_dut.u_momentum_totals.u_totals.u_ram.waddr_i),
      .momentum_totals_data_i  (u_dut.u_momentum_totals.u_totals.u_ram.wdata_i),
      .momentum_fired_we_i     (u_dut.u_momentum_totals.u_fired.u_ram.we_i),
      .momentum_fired_addr_i   (u_dut.u_momentum_totals.u_fired.u_ram.waddr_i),
      .momentum_fired_data_i   (u_dut.u_momentum_totals.u_fired.u_ram.wdata_i),
      .ref_evictions_o         (ref_evictions),
      .dut_evictions_o         (dut_evictions),
      .trades_o                (trades),
      .pulls_o                 (pulls),
      .spoofs_o                (spoofs),
      .layers_o                (layers),
      .reads_o                 (reads),
      .open_reads_o            (open_reads),
      .pending_reads_o         (pending_reads),
      .ref_momentum_evictions_o(ref_momentum_evictions),
      .dut_momentum_evictions_o(dut_momentum_evictions),
      .drives_o                (drives),
      .exits_o                 (exits),
      .momentum_o              (momentum)
  );
