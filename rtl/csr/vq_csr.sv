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
    input  logic                                 stash_full_i,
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

  // apb: ready from the first cycle after reset; read data and the error are
  // taken in the setup phase, so every apb output comes from a register
  logic              ready_q;
  logic              access;
  logic              write;
  logic              error;
  logic              error_q;
  vq_access_e        kind;
  logic       [31:0] read_data;
  logic       [31:0] read_data_q;

  assign pready_o = ready_q;
  assign access = psel_i && penable_i && pready_o;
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      read_data_q <= '0;
      error_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
      if (psel_i && !access) begin
        read_data_q <= read_data;
        error_q <= error;
      end
    end
  end

  assign write = access && pwrite_i && !error_q;
  assign pslverr_o = error_q;
  assign prdata_o = read_data_q;

  // CTRL, interrupt enables and port registers
  logic       port_index;
  logic [3:0] port_offset;

  assign port_index  = paddr_i[4];
  assign port_offset = paddr_i[3:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q <= '0;
      irq_enable_q <= '0;
      port_q[0] <= '0;
      port_q[1] <= '0;
    end else if (write) begin
      if (paddr_i == ADDR_CTRL) begin
        ctrl_q <= pwdata_i[CTRL_W-1:0];
      end
      if (paddr_i == ADDR_IRQ_ENABLE) begin
        irq_enable_q <= pwdata_i[IRQS-1:0];
      end
      if (in_range(paddr_i, ADDR_PORT0, 8)) begin
        unique case (port_offset)
          PORT_MAC_HI: begin
            port_q[port_index].mac_addr[47:32] <= pwdata_i[15:0];
            port_q[port_index].mac_filter <= pwdata_i[16];
          end
          PORT_MAC_LO: port_q[port_index].mac_addr[31:0] <= pwdata_i;
          PORT_IP: port_q[port_index].ip_addr <= pwdata_i;
          PORT_UDP: port_q[port_index].udp_port <= pwdata_i[15:0];
          default: ;
        endcase
      end
    end
  end

  assign port0_cfg_o = '{
          enable: ctrl_q[CTRL_PORT0_ENABLE],
          mac_addr: port_q[0].mac_addr,
          mac_filter: port_q[0].mac_filter,
          ip_addr: port_q[0].ip_addr,
          udp_port: port_q[0].udp_port
      };
  assign port1_cfg_o = '{
          enable: ctrl_q[CTRL_PORT1_ENABLE],
          mac_addr: port_q[1].mac_addr,
          mac_filter: port_q[1].mac_filter,
          ip_addr: port_q[1].ip_addr,
          udp_port: port_q[1].udp_port
      };
  assign pane_stats_en_o = ctrl_q[CTRL_PANE_STATS];
  assign hh_stats_en_o = ctrl_q[CTRL_HEAVY_STATS];
  assign pause_o = ctrl_q[CTRL_PAUSE];

  // shadow, pending and active configuration
  logic                commit;
  logic [SETTLE_W-1:0] settle_q;
  logic                settling_q;
  logic                boot_q;
  logic                epoch_wait_q;
  logic                load_q;
  logic                epoch_apply;

  assign commit = write && paddr_i == ADDR_COMMIT && pwdata_i[0];
  assign epoch_apply = epoch_wait_q && end_slot_i.kind != SLOT_EMPTY && end_slot_i.epoch;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= cfg_reset();
      pending_q <= cfg_reset();
      active_q <= cfg_reset();
      commit_busy_q <= 1'b0;
      settle_q <= SETTLE_W'(CFG_SETTLE - 1);
      settling_q <= 1'b1;
      boot_q <= 1'b1;
      epoch_wait_q <= 1'b0;
      load_q <= 1'b0;
    end else begin
      load_q <= 1'b0;
      if (write && in_range(paddr_i, ADDR_SHADOW, 26)) begin
        shadow_q <= cfg_write(shadow_q, paddr_i[7:0], pwdata_i);
      end
      if (commit) begin
        pending_q <= shadow_q;
        commit_busy_q <= 1'b1;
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
            active_q <= pending_q;
            commit_busy_q <= 1'b0;
            boot_q <= 1'b0;
          end else begin
            epoch_wait_q <= 1'b1;
          end
        end
      end
      if (epoch_apply) begin
        active_q <= pending_q;
        commit_busy_q <= 1'b0;
        epoch_wait_q <= 1'b0;
      end
    end
  end

  assign cfg_pending_o = pending_q;
  assign cfg_load_o = load_q;
  assign commit_pending_o = epoch_wait_q;

  // table commands and counters
  logic [31:0] cmd_read_data;
  logic [31:0] counter_read_data;

  vq_csr_cmd u_cmd (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .write_i       (write),
      .write_addr_i  (paddr_i),
      .write_data_i  (pwdata_i),
      .read_addr_i   (paddr_i),
      .read_data_o   (cmd_read_data),
      .busy_o        (cmd_busy),
      .done_o        (cmd_done),
      .cmd_valid_o   (cmd_valid_o),
      .cmd_o         (cmd_o),
      .cmd_ready_i   (cmd_ready_i),
      .resync_ready_i(resync_ready_i),
      .tbl_resp_i    (tbl_resp_i),
      .slot_done_i   (end_slot_i.kind == SLOT_COMMAND)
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
  end

  vq_csr_counters u_counters (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (write && paddr_i == ADDR_COUNTER_CLEAR && pwdata_i[0]),
      .slot_kind_i(end_slot_i.kind),
      .cause_i    (end_slot_i.cause),
      .event_i    (events),
      .port0_inc_i(port0_count_inc_i),
      .port1_inc_i(port1_count_inc_i),
      .read_word_i(paddr_i[11:2]),
      .read_data_o(counter_read_data)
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
    irq_clear = (write && paddr_i == ADDR_IRQ_STATUS) ? pwdata_i[IRQS-1:0] : '0;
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
  always_comb begin
    read_data = '0;
    unique case (1'b1)
      paddr_i == ADDR_ID: read_data = ID_VALUE;
      paddr_i == ADDR_VERSION: read_data = VERSION_VALUE;
      paddr_i == ADDR_CTRL: read_data[CTRL_W-1:0] = ctrl_q;
      paddr_i == ADDR_STATUS: read_data[2:0] = {cmd_busy, commit_busy_q, init_done_i};
      paddr_i == ADDR_IRQ_STATUS: read_data[IRQS-1:0] = irq_status_q;
      paddr_i == ADDR_IRQ_ENABLE: read_data[IRQS-1:0] = irq_enable_q;
      in_range(
          paddr_i, ADDR_PORT0, 8
      ): begin
        unique case (port_offset)
          PORT_MAC_HI: begin
            read_data[15:0] = port_q[port_index].mac_addr[47:32];
            read_data[16]   = port_q[port_index].mac_filter;
          end
          PORT_MAC_LO: read_data = port_q[port_index].mac_addr[31:0];
          PORT_IP: read_data = port_q[port_index].ip_addr;
          PORT_UDP: read_data[15:0] = port_q[port_index].udp_port;
          default: read_data = '0;
        endcase
      end
      in_range(paddr_i, ADDR_SHADOW, 26): read_data = cfg_read(shadow_q, paddr_i[7:0]);
      in_range(paddr_i, ADDR_ACTIVE, 26): read_data = cfg_read(active_q, paddr_i[7:0]);
      in_range(paddr_i, ADDR_TBL_CTRL, 32): read_data = cmd_read_data;
      in_range(paddr_i, ADDR_MSG_COUNTERS, 96): read_data = counter_read_data;
      default: read_data = '0;
    endcase
  end

  `VQ_ASSERT(a_csr_apb_stable, clk_i, rst_ni,
             psel_i && penable_i && !pready_o |=> psel_i && penable_i && $stable
             ({pwrite_i, paddr_i, pwdata_i, pstrb_i}))
  `VQ_ASSERT(a_csr_apb_setup, clk_i, rst_ni,
             psel_i && !penable_i |=> psel_i && penable_i && $stable({pwrite_i, paddr_i}))
  `VQ_ASSERT_NEVER(a_csr_epoch_unexpected, clk_i, rst_ni,
                   end_slot_i.kind != SLOT_EMPTY && end_slot_i.epoch && !epoch_wait_q)
  `VQ_ASSERT(a_csr_pending_stable, clk_i, rst_ni, commit_busy_q && !commit |=> $stable(pending_q))
  `VQ_ASSERT_KNOWN(a_csr_apb_known, clk_i, rst_ni, {
                   psel_i, psel_i ? {penable_i, pwrite_i, paddr_i} : 14'h0})
  `VQ_ASSERT_KNOWN(a_csr_irq_known, clk_i, rst_ni, irq_o)
  `VQ_ASSERT_KNOWN(a_csr_outputs_known, clk_i, rst_ni, {pready_o, cfg_load_o, commit_pending_o,
                                                        cmd_valid_o})

endmodule
