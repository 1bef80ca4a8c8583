`include "vq_assert.svh"

module vq_csr
  import vq_pkg::*;
  import vq_csr_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 psel_i,
    input  logic                                 penable_i,
    input  logic                                 pwrite_i,
    input  logic         [           11:0]       paddr_i,
    input  logic         [           31:0]       pwdata_i,
    input  logic         [            3:0]       pstrb_i,
    input  logic         [            2:0]       pprot_i,
    output logic         [           31:0]       prdata_o,
    output logic                                 pready_o,
    output logic                                 pslverr_o,
    output vq_cfg_t                              cfg_pending_o,
    output logic                                 cfg_load_o,
    output logic                                 commit_pending_o,
    input  logic                                 accepted_any_i,
    output vq_port_cfg_t                         port0_cfg_o,
    output vq_port_cfg_t                         port1_cfg_o,
    output logic                                 pause_o,
    output logic                                 pane_stats_en_o,
    output logic                                 hh_stats_en_o,
    output logic                                 cmd_valid_o,
    output vq_cmd_t                              cmd_o,
    input  logic                                 cmd_ready_i,
    input  logic                                 resync_ready_i,
    input  logic                                 release_ready_i,
    input  vq_tbl_resp_t                         tbl_resp_i,
    input  vq_slot_t                             end_slot_i,
    input  logic                                 init_done_i,
    input  logic                                 gap_i,
    input  logic                                 alert_i,
    input  logic                                 suppressed_symbol_i,
    input  logic                                 suppressed_rate_i,
    input  logic                                 alert_dropped_i,
    input  logic                                 stats_dropped_i,
    input  logic                                 hh_dropped_i,
    input  logic                                 overflow_full_i,
    input  logic                                 agg_overflow_i,
    input  logic                                 crossed_i,
    input  logic                                 suspect_i,
    input  logic                                 relocation_i,
    input  logic                                 eviction_i,
    input  logic                                 momentum_eviction_i,
    input  logic                                 stash_full_i,
    input  logic                                 thr_cmd_done_i,
    input  logic                                 thr_raise_i,
    input  logic                                 thr_release_i,
    input  logic                                 thr_software_i,
    input  logic                                 thr_deferred_i,
    input  logic                                 thr_taken_i,
    input  logic         [PORT_COUNTS-1:0][15:0] port0_count_inc_i,
    input  logic         [PORT_COUNTS-1:0][15:0] port1_count_inc_i,
    output logic                                 irq_o
);

  localparam int unsigned SETTLE_W = $clog2(CFG_SETTLE + 1);

  typedef struct packed {
    logic [47:0] mac_addr;
    logic        mac_filter;
    logic [31:0] ip_addr;
    logic [15:0] udp_port;
  } port_regs_t;

  // apb: ready from the first cycle after reset; the port has its own copy
  logic                 ready_q;
  (* keep *)
  logic                 pready_q;
  logic                 access;
  logic                 setup;
  logic                 error;
  logic                 error_q;
  vq_access_e           kind;
  vq_csr_write_t        strobe_d;
  vq_csr_write_t        strobe_q;
  logic          [11:0] addr_q;
  logic          [31:0] wdata_q;
  logic          [31:0] read_data;
  logic          [31:0] read_data_q;

  assign pready_o = pready_q;
  assign access = psel_i && penable_i && ready_q;
  assign setup = psel_i && !access;
  assign kind = access_of(paddr_i);

  // control registers
  logic       [CTRL_W-1:0] ctrl_q;
  logic       [  IRQS-1:0] irq_status_q;
  logic       [  IRQS-1:0] irq_enable_q;
  port_regs_t              port_q            [2];
  vq_cfg_t                 shadow_q;
  vq_cfg_t                 pending_q;
  vq_cfg_t                 active_q;
  logic                    commit_busy_q;
  logic                    cmd_busy;
  logic                    cmd_done;
  logic                    port_write_locked;

  always_comb begin
    port_write_locked = 1'b0;
    if (in_range(paddr_i, ADDR_PORT0, 4)) begin
      port_write_locked = ctrl_q[CTRL_PORT0_ENABLE];
    end else if (in_range(paddr_i, ADDR_PORT1, 4)) begin
      port_write_locked = ctrl_q[CTRL_PORT1_ENABLE];
    end
  end

  // errors complete the access and change nothing
  always_comb begin
    error = 1'b0;
    if (kind == ACCESS_NONE) begin
      error = 1'b1;
    end else if (pwrite_i) begin
      if (kind == ACCESS_RO || pstrb_i != 4'hF || port_write_locked) begin
        error = 1'b1;
      end else if (paddr_i == ADDR_COMMIT && commit_busy_q) begin
        error = 1'b1;
      end else if (paddr_i == ADDR_TBL_CTRL && cmd_busy) begin
        error = 1'b1;
      end
    end
  end

  // A write is decided in its setup phase and its strobe registered, because
  // APB always follows a setup phase with an access phase, which completes
  // without wait states. penable_i then reaches only the strobe registers.
  assign strobe_d = (setup && pwrite_i && !error) ? write_select(paddr_i) : '0;

  // The address, data and read data registers load in every cycle, so that no
  // APB input drives a wide enable. The access phase uses only what they took
  // at the end of the setup phase. The error is kept to the access phase, so
  // that pslverr_o is low whenever it is not sampled.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      pready_q <= 1'b0;
      read_data_q <= '0;
      error_q <= 1'b0;
      strobe_q <= '0;
      addr_q <= '0;
      wdata_q <= '0;
    end else begin
      ready_q <= 1'b1;
      pready_q <= 1'b1;
      read_data_q <= read_data;
      error_q <= setup && error;
      strobe_q <= strobe_d;
      addr_q <= paddr_i;
      wdata_q <= pwdata_i;
    end
  end

  assign pslverr_o = error_q;
  assign prdata_o  = read_data_q;

  // CTRL, interrupt enables and port registers
  logic       port_index;
  logic [3:0] port_offset;

  assign port_index  = addr_q[4];
  assign port_offset = addr_q[3:0];

  // CTRL and the port registers feed the read words and, through copies of
  // their own, the other units
  logic       [CTRL_W-1:0] ctrl_d;
  port_regs_t              port_d     [2];
  (* keep *)
  logic       [CTRL_W-1:0] ctrl_out_q;
  (* keep *)
  port_regs_t              port_out_q [2];

  always_comb begin
    ctrl_d = ctrl_q;
    port_d = port_q;
    if (strobe_q.ctrl) begin
      ctrl_d = wdata_q[CTRL_W-1:0];
    end
    if (strobe_q.port) begin
      unique case (port_offset)
        PORT_MAC_HI: begin
          port_d[port_index].mac_addr[47:32] = wdata_q[15:0];
          port_d[port_index].mac_filter = wdata_q[16];
        end
        PORT_MAC_LO: port_d[port_index].mac_addr[31:0] = wdata_q;
        PORT_IP: port_d[port_index].ip_addr = wdata_q;
        PORT_UDP: port_d[port_index].udp_port = wdata_q[15:0];
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q <= '0;
      ctrl_out_q <= '0;
      irq_enable_q <= '0;
      for (int p = 0; p < 2; p++) begin
        port_q[p] <= '0;
        port_out_q[p] <= '0;
      end
    end else begin
      ctrl_q <= ctrl_d;
      ctrl_out_q <= ctrl_d;
      if (strobe_q.irq_enable) begin
        irq_enable_q <= wdata_q[IRQS-1:0];
      end
      for (int p = 0; p < 2; p++) begin
        port_q[p] <= port_d[p];
        port_out_q[p] <= port_d[p];
      end
    end
  end

  assign port0_cfg_o = '{
          enable: ctrl_out_q[CTRL_PORT0_ENABLE],
          mac_addr: port_out_q[0].mac_addr,
          mac_filter: port_out_q[0].mac_filter,
          ip_addr: port_out_q[0].ip_addr,
          udp_port: port_out_q[0].udp_port
      };
  assign port1_cfg_o = '{
          enable: ctrl_out_q[CTRL_PORT1_ENABLE],
          mac_addr: port_out_q[1].mac_addr,
          mac_filter: port_out_q[1].mac_filter,
          ip_addr: port_out_q[1].ip_addr,
          udp_port: port_out_q[1].udp_port
      };
  assign pane_stats_en_o = ctrl_out_q[CTRL_PANE_STATS];
  assign hh_stats_en_o = ctrl_out_q[CTRL_HEAVY_STATS];
  assign pause_o = ctrl_out_q[CTRL_PAUSE];

  // shadow, pending and active configuration
  localparam int unsigned CFG_BITS = $bits(vq_cfg_t);
  localparam int unsigned SLICES = 32;
  localparam int unsigned SLICE_W = (CFG_BITS + SLICES - 1) / SLICES;

  logic                   commit;
  logic    [SETTLE_W-1:0] settle_q;
  logic                   settling_q;
  logic                   boot_q;
  logic                   epoch_wait_q;
  (* keep *)
  logic                   commit_pending_q;
  logic                   load_q;
  logic                   epoch_apply;
  vq_cfg_t                active_read;

  // copies are kept apart, because synthesis merges equal registers
  (* keep *)
  logic    [  SLICES-1:0] commit_slice_q;
  (* keep *)
  logic    [  SLICES-1:0] busy_slice_q;

  assign commit = strobe_q.commit && wdata_q[0];
  assign epoch_apply = epoch_wait_q && end_slot_i.kind != SLOT_EMPTY && end_slot_i.epoch;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= cfg_reset();
      commit_busy_q <= 1'b0;
      busy_slice_q <= '0;
      settle_q <= SETTLE_W'(CFG_SETTLE - 1);
      settling_q <= 1'b1;
      boot_q <= 1'b1;
      epoch_wait_q <= 1'b0;
      commit_pending_q <= 1'b0;
      load_q <= 1'b0;
    end else begin
      load_q <= 1'b0;
      if (strobe_q.shadow) begin
        shadow_q <= cfg_write(shadow_q, addr_q[7:0], wdata_q);
      end
      if (commit) begin
        commit_busy_q <= 1'b1;
        busy_slice_q <= '1;
        settle_q <= SETTLE_W'(CFG_SETTLE - 1);
        settling_q <= 1'b1;
        boot_q <= 1'b0;
      end else if (settling_q) begin
        if (settle_q != '0) begin
          settle_q <= settle_q - 1'b1;
        end else begin
          settling_q <= 1'b0;
          // before the first accepted message the set is loaded everywhere at once;
          // after reset the reset values are loaded the same way
          if (boot_q || !accepted_any_i) begin
            load_q <= 1'b1;
            commit_busy_q <= 1'b0;
            busy_slice_q <= '0;
            boot_q <= 1'b0;
          end else begin
            epoch_wait_q <= 1'b1;
            commit_pending_q <= 1'b1;
          end
        end
      end
      if (epoch_apply) begin
        commit_busy_q <= 1'b0;
        busy_slice_q <= '0;
        epoch_wait_q <= 1'b0;
        commit_pending_q <= 1'b0;
      end
    end
  end

  // The wide enables come from one register per slice of the set, to keep
  // each select a short net. The commit copies are decided in the setup phase.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_slice_q <= '0;
    end else begin
      commit_slice_q <= {SLICES{strobe_d.commit && pwdata_i[0]}};
    end
  end

  // The active copy equals the pending set whenever no commit is busy, so it
  // follows the pending set then and is read from it. It loads one cycle after
  // the commit is applied, and the read selects the pending set in that cycle.
  // The units take the pending set from a copy that drives nothing else.
  (* keep *)
  vq_cfg_t pending_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= cfg_reset();
      pending_out_q <= cfg_reset();
      active_q <= cfg_reset();
    end else begin
      for (int i = 0; i < CFG_BITS; i++) begin
        if (commit_slice_q[i/SLICE_W]) begin
          pending_q[i] <= shadow_q[i];
          pending_out_q[i] <= shadow_q[i];
        end
        if (!busy_slice_q[i/SLICE_W]) begin
          active_q[i] <= pending_q[i];
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < CFG_BITS; i++) begin
      active_read[i] = busy_slice_q[i/SLICE_W] ? active_q[i] : pending_q[i];
    end
  end

  assign cfg_pending_o = pending_out_q;
  assign cfg_load_o = load_q;
  assign commit_pending_o = commit_pending_q;

  // table commands and counters
  logic [  TABLE_WORDS-1:0][31:0] table_words;
  logic [COUNTER_WORDS-1:0][31:0] counter_words;

  vq_csr_cmd u_cmd (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .write_i        (strobe_q.table_block),
      .write_addr_i   (addr_q),
      .write_data_i   (wdata_q),
      .words_o        (table_words),
      .busy_o         (cmd_busy),
      .done_o         (cmd_done),
      .cmd_valid_o    (cmd_valid_o),
      .cmd_o          (cmd_o),
      .cmd_ready_i    (cmd_ready_i),
      .resync_ready_i (resync_ready_i),
      .release_ready_i(release_ready_i),
      .tbl_resp_i     (tbl_resp_i),
      .slot_done_i    (end_slot_i.kind == SLOT_COMMAND),
      .thr_done_i     (thr_cmd_done_i)
  );

  // two sources of statistics drops may pulse in one cycle
  logic [EVENT_COUNTS-1:0][1:0] events;

  always_comb begin
    events = '0;
    events[EVENT_GAPS] = 2'(gap_i);
    events[EVENT_ALERTS] = 2'(alert_i);
    events[EVENT_SUPPRESSED_SYMBOL] = 2'(suppressed_symbol_i);
    events[EVENT_SUPPRESSED_RATE] = 2'(suppressed_rate_i);
    events[EVENT_ALERT_DROPPED] = 2'(alert_dropped_i);
    events[EVENT_STATS_DROPPED] = 2'(stats_dropped_i) + 2'(hh_dropped_i);
    events[EVENT_OVERFLOW_FULL] = 2'(overflow_full_i);
    events[EVENT_AGG_OVERFLOW] = 2'(agg_overflow_i);
    events[EVENT_CROSSED] = 2'(crossed_i);
    events[EVENT_SUSPECT_SYMBOLS] = 2'(suspect_i);
    events[EVENT_RELOCATIONS] = 2'(relocation_i);
    events[EVENT_PATTERN_EVICTIONS] = 2'(eviction_i);
    events[EVENT_MOMENTUM_EVICTIONS] = 2'(momentum_eviction_i);
    events[EVENT_THR_RAISES] = 2'(thr_raise_i);
    events[EVENT_THR_RELEASES] = 2'(thr_release_i);
    events[EVENT_THR_SOFTWARE] = 2'(thr_software_i);
    events[EVENT_THR_DEFERRED] = 2'(thr_deferred_i);
    events[EVENT_THR_TAKEN] = 2'(thr_taken_i);
  end

  // Counters read as zero in the cycle after the clearing write, while their
  // clear is applied, so that the next transfer reads them cleared. An
  // increment in that cycle is ordered after the read.
  logic counter_clear;
  logic counters_clearing_q;

  assign counter_clear = strobe_q.counter_clear && wdata_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counters_clearing_q <= 1'b0;
    end else begin
      counters_clearing_q <= counter_clear;
    end
  end

  vq_csr_counters u_counters (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (counter_clear),
      .slot_kind_i(end_slot_i.kind),
      .cause_i    (end_slot_i.cause),
      .event_i    (events),
      .port0_inc_i(port0_count_inc_i),
      .port1_inc_i(port1_count_inc_i),
      .words_o    (counter_words)
  );

  // interrupts
  logic            stash_full_q;
  logic            init_done_q;
  logic            cmd_done_q;
  logic [IRQS-1:0] irq_set;
  logic [IRQS-1:0] irq_clear;
  logic            irq_q;

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_SUSPECT] = suspect_i;
    irq_set[IRQ_GAP] = gap_i;
    irq_set[IRQ_RECORD_DROPPED] = alert_dropped_i || stats_dropped_i || hh_dropped_i;
    irq_set[IRQ_STASH_FULL] = stash_full_i && !stash_full_q;
    irq_set[IRQ_FIFO_OVERFLOW] = port0_count_inc_i[PORT_FIFO_FULL] != '0 ||
        port1_count_inc_i[PORT_FIFO_FULL] != '0;
    irq_set[IRQ_INIT_DONE] = init_done_i && !init_done_q;
    irq_set[IRQ_CMD_DONE] = cmd_done && !cmd_done_q;
    irq_set[IRQ_THR_DEFERRED] = thr_deferred_i;
    irq_clear = strobe_q.irq_status ? wdata_q[IRQS-1:0] : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stash_full_q <= 1'b0;
      init_done_q <= 1'b0;
      cmd_done_q <= 1'b0;
      irq_status_q <= '0;
      irq_q <= 1'b0;
    end else begin
      stash_full_q <= stash_full_i;
      init_done_q <= init_done_i;
      cmd_done_q <= cmd_done;
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      irq_q <= |(((irq_status_q & ~irq_clear) | irq_set) & irq_enable_q);
    end
  end

  assign irq_o = irq_q;

  // read data, from the address of the setup phase
  localparam int unsigned MISC_WORDS = 32;
  localparam int unsigned PORT_WORD = int'(ADDR_PORT0[6:2]);
  localparam int unsigned MAC_HI_WORD = int'(PORT_MAC_HI[3:2]);
  localparam int unsigned MAC_LO_WORD = int'(PORT_MAC_LO[3:2]);
  localparam int unsigned IP_WORD = int'(PORT_IP[3:2]);
  localparam int unsigned UDP_WORD = int'(PORT_UDP[3:2]);

  logic [MISC_WORDS-1:0][31:0] misc_words;
  logic [ CFG_WORDS-1:0][31:0] shadow_words;
  logic [ CFG_WORDS-1:0][31:0] active_words;

  always_comb begin
    misc_words = '0;
    misc_words[ADDR_ID[6:2]] = ID_VALUE;
    misc_words[ADDR_VERSION[6:2]] = VERSION_VALUE;
    misc_words[ADDR_CTRL[6:2]][CTRL_W-1:0] = ctrl_q;
    misc_words[ADDR_STATUS[6:2]][2:0] = {cmd_busy, commit_busy_q, init_done_i};
    misc_words[ADDR_IRQ_STATUS[6:2]][IRQS-1:0] = irq_status_q;
    misc_words[ADDR_IRQ_ENABLE[6:2]][IRQS-1:0] = irq_enable_q;
    for (int p = 0; p < 2; p++) begin
      misc_words[PORT_WORD+4*p+MAC_HI_WORD][15:0] = port_q[p].mac_addr[47:32];
      misc_words[PORT_WORD+4*p+MAC_HI_WORD][16] = port_q[p].mac_filter;
      misc_words[PORT_WORD+4*p+MAC_LO_WORD] = port_q[p].mac_addr[31:0];
      misc_words[PORT_WORD+4*p+IP_WORD] = port_q[p].ip_addr;
      misc_words[PORT_WORD+4*p+UDP_WORD][15:0] = port_q[p].udp_port;
    end
  end

  assign shadow_words = cfg_words(shadow_q);
  assign active_words = cfg_words(active_read);

  // The read is one AND-OR over every word below 0x600, selected by two
  // one-hot address fields, to keep paddr_i within the setup phase that the
  // input delay leaves.
  localparam int unsigned READ_SPACE = 384;
  localparam int unsigned LOW_WORDS = 16;
  localparam int unsigned HIGH_WORDS = READ_SPACE / LOW_WORDS;
  localparam int unsigned COUNTER_ROW = int'(ADDR_MSG_COUNTERS[11:6]);
  localparam int unsigned COUNTER_ROWS = COUNTER_WORDS / LOW_WORDS;

  logic [READ_SPACE-1:0][          31:0] read_words;
  logic [READ_SPACE-1:0]                 read_loose;
  logic [READ_SPACE-1:0]                 read_select;
  logic [HIGH_WORDS-1:0]                 high_select;
  logic [ LOW_WORDS-1:0]                 low_select;
  logic [          31:0][READ_SPACE-1:0] read_columns;
  logic                                  aligned;

  always_comb begin
    for (int i = 0; i < READ_SPACE; i++) begin
      read_words[i] = '0;
    end
    read_words[int'(ADDR_ID[11:2])+:MISC_WORDS] = misc_words;
    read_words[int'(ADDR_SHADOW[11:2])+:CFG_WORDS] = shadow_words;
    read_words[int'(ADDR_ACTIVE[11:2])+:CFG_WORDS] = active_words;
    read_words[int'(ADDR_TBL_CTRL[11:2])+:TABLE_WORDS] = table_words;
    read_words[int'(ADDR_MSG_COUNTERS[11:2])+:COUNTER_WORDS] = counter_words;
  end

  // table data words and counters ignore the low address bits
  always_comb begin
    read_loose = '0;
    read_loose[int'(ADDR_TBL_WDATA[11:2])+:CMD_DATA_W/32] = '1;
    read_loose[int'(ADDR_TBL_RDATA[11:2])+:TBL_DATA_W/32] = '1;
    read_loose[int'(ADDR_MSG_COUNTERS[11:2])+:COUNTER_WORDS] = '1;
  end

  assign aligned = paddr_i[1:0] == 2'b00;

  always_comb begin
    for (int i = 0; i < HIGH_WORDS; i++) begin
      high_select[i] = paddr_i[11:6] == 6'(i) &&
          !(counters_clearing_q && i >= COUNTER_ROW && i < COUNTER_ROW + COUNTER_ROWS);
    end
    for (int i = 0; i < LOW_WORDS; i++) begin
      low_select[i] = paddr_i[5:2] == 4'(i);
    end
    for (int i = 0; i < READ_SPACE; i++) begin
      read_select[i] = high_select[i/LOW_WORDS] && low_select[i%LOW_WORDS] &&
          (aligned || read_loose[i]);
    end
  end

  always_comb begin
    for (int b = 0; b < 32; b++) begin
      for (int i = 0; i < READ_SPACE; i++) begin
        read_columns[b][i] = read_select[i] && read_words[i][b];
      end
      read_data[b] = |read_columns[b];
    end
  end

  `VQ_ASSERT(a_csr_apb_stable, clk_i, rst_ni,
             psel_i && penable_i && !pready_o |=> psel_i && penable_i && $stable
             ({pwrite_i, paddr_i, pwdata_i, pstrb_i}))
  `VQ_ASSERT(a_csr_apb_setup, clk_i, rst_ni, psel_i && !penable_i |=> psel_i && penable_i && $stable
                                             ({pwrite_i, paddr_i, pwdata_i, pstrb_i}))
  `VQ_ASSERT_NEVER(a_csr_epoch_unexpected, clk_i, rst_ni,
                   end_slot_i.kind != SLOT_EMPTY && end_slot_i.epoch && !epoch_wait_q)
  `VQ_ASSERT(a_csr_error_in_access, clk_i, rst_ni, pslverr_o |-> access)
  `VQ_ASSERT(a_csr_write_completes, clk_i, rst_ni, strobe_q != '0 |-> access && $onehot(strobe_q))
  `VQ_ASSERT(
      a_csr_setup_held, clk_i, rst_ni,
      access |-> addr_q == paddr_i && wdata_q == pwdata_i && (strobe_q != '0) == (pwrite_i && !error_q))
  `VQ_ASSERT(a_csr_read_onehot, clk_i, rst_ni, psel_i |-> $onehot0(read_select))
  `VQ_ASSERT(a_csr_pending_stable, clk_i, rst_ni, commit_busy_q && !commit |=> $stable(pending_q))
  `VQ_ASSERT(a_csr_slice_copies, clk_i, rst_ni,
             commit_slice_q == {SLICES{commit}} && busy_slice_q == {SLICES{commit_busy_q}})
  `VQ_ASSERT(
      a_csr_output_copies, clk_i, rst_ni,
      pready_q == ready_q && ctrl_out_q == ctrl_q && port_out_q[0] == port_q[0] && port_out_q[1] == port_q[1] && pending_out_q == pending_q && commit_pending_q == epoch_wait_q)
  `VQ_ASSERT_KNOWN(a_csr_apb_known, clk_i, rst_ni, {
                   psel_i, psel_i ? {penable_i, pwrite_i, paddr_i} : 14'h0})
  `VQ_ASSERT_KNOWN(a_csr_irq_known, clk_i, rst_ni, irq_o)
  `VQ_ASSERT_KNOWN(a_csr_outputs_known, clk_i, rst_ni, {pready_o, cfg_load_o, commit_pending_o,
                                                        cmd_valid_o})
  `VQ_ASSERT_KNOWN(a_csr_thr_known, clk_i, rst_ni, {release_ready_i, thr_cmd_done_i, thr_raise_i,
                                                    thr_release_i, thr_software_i, thr_deferred_i,
                                                    thr_taken_i})

endmodule
