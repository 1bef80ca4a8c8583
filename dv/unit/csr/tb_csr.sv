module tb_csr;
  import vq_cfg_pkg::*;
  import vq_pkg::*;

  // numbers from the control and status chapter
  localparam int unsigned SETTLE_CYCLES = 4;
  localparam int unsigned CMD_TAIL_CYCLES = 8;
  localparam int unsigned APB_WAIT_MAX = 1;
  localparam longint unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned EVENT_COUNTERS = 18;
  localparam logic [31:0] VERSION = 32'h0001_0300;
  localparam logic [31:0] IRQ_ALL = 32'hFF;

  typedef enum int {
    T_RO,
    T_RW,
    T_WO,
    T_W1C
  } reg_type_e;

  typedef struct {
    logic [11:0] addr;
    string       name;
    reg_type_e   kind;
    logic [31:0] reset;
    logic [31:0] mask;
  } reg_def_t;

  logic clk_i = 1'b0;
  logic rst_ni;
  longint unsigned cycle = 0;

  always #1 clk_i = ~clk_i;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  // design under test
  logic                                 psel_i;
  logic                                 penable_i;
  logic                                 pwrite_i;
  logic         [           11:0]       paddr_i;
  logic         [           31:0]       pwdata_i;
  logic         [            3:0]       pstrb_i;
  logic         [            2:0]       pprot_i;
  logic         [           31:0]       prdata_o;
  logic                                 pready_o;
  logic                                 pslverr_o;
  vq_cfg_t                              cfg_pending_o;
  logic                                 cfg_load_o;
  logic                                 commit_pending_o;
  logic                                 accepted_any_i;
  vq_port_cfg_t                         port0_cfg_o;
  vq_port_cfg_t                         port1_cfg_o;
  logic                                 pause_o;
  logic                                 pane_stats_en_o;
  logic                                 hh_stats_en_o;
  logic                                 cmd_valid_o;
  vq_cmd_t                              cmd_o;
  logic                                 cmd_ready_i;
  logic                                 resync_ready_i;
  logic                                 release_ready_i;
  vq_tbl_resp_t                         tbl_resp_i;
  vq_slot_t                             end_slot_i;
  logic                                 init_done_i;
  logic                                 gap_i;
  logic                                 alert_i;
  logic                                 suppressed_symbol_i;
  logic                                 suppressed_rate_i;
  logic                                 alert_dropped_i;
  logic                                 stats_dropped_i;
  logic                                 overflow_full_i;
  logic                                 agg_overflow_i;
  logic                                 crossed_i;
  logic                                 suspect_i;
  logic                                 relocation_i;
  logic                                 eviction_i;
  logic                                 momentum_eviction_i;
  logic                                 stash_full_i;
  logic                                 thr_cmd_done_i;
  logic                                 thr_raise_i;
  logic                                 thr_release_i;
  logic                                 thr_software_i;
  logic                                 thr_deferred_i;
  logic                                 thr_taken_i;
  logic         [PORT_COUNTS-1:0][15:0] port0_count_inc_i;
  logic         [PORT_COUNTS-1:0][15:0] port1_count_inc_i;
  logic                                 irq_o;

  vq_csr dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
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
      .cfg_pending_o      (cfg_pending_o),
      .cfg_load_o         (cfg_load_o),
      .commit_pending_o   (commit_pending_o),
      .accepted_any_i     (accepted_any_i),
      .port0_cfg_o        (port0_cfg_o),
      .port1_cfg_o        (port1_cfg_o),
      .pause_o            (pause_o),
      .pane_stats_en_o    (pane_stats_en_o),
      .hh_stats_en_o      (hh_stats_en_o),
      .cmd_valid_o        (cmd_valid_o),
      .cmd_o              (cmd_o),
      .cmd_ready_i        (cmd_ready_i),
      .resync_ready_i     (resync_ready_i),
      .release_ready_i    (release_ready_i),
      .tbl_resp_i         (tbl_resp_i),
      .end_slot_i         (end_slot_i),
      .init_done_i        (init_done_i),
      .gap_i              (gap_i),
      .alert_i            (alert_i),
      .suppressed_symbol_i(suppressed_symbol_i),
      .suppressed_rate_i  (suppressed_rate_i),
      .alert_dropped_i    (alert_dropped_i),
      .stats_dropped_i    (stats_dropped_i),
      .hh_dropped_i       (1'b0),
      .overflow_full_i    (overflow_full_i),
      .agg_overflow_i     (agg_overflow_i),
      .crossed_i          (crossed_i),
      .suspect_i          (suspect_i),
      .relocation_i       (relocation_i),
      .eviction_i         (eviction_i),
      .momentum_eviction_i(momentum_eviction_i),
      .stash_full_i       (stash_full_i),
      .thr_cmd_done_i     (thr_cmd_done_i),
      .thr_raise_i        (thr_raise_i),
      .thr_release_i      (thr_release_i),
      .thr_software_i     (thr_software_i),
      .thr_deferred_i     (thr_deferred_i),
      .thr_taken_i        (thr_taken_i),
      .port0_count_inc_i  (port0_count_inc_i),
      .port1_count_inc_i  (port1_count_inc_i),
      .irq_o              (irq_o)
  );

  int errors = 0;

  function automatic void fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
    if (errors > 20) begin
      $fatal(1, "too many errors");
    end
  endfunction

  // register map, from the specification

  reg_def_t regs[$];

  function automatic void add(input logic [11:0] addr, input string name, input reg_type_e kind,
                              input logic [31:0] reset, input logic [31:0] mask);
    reg_def_t r;
    r.addr  = addr;
    r.name  = name;
    r.kind  = kind;
    r.reset = reset;
    r.mask  = mask;
    regs.push_back(r);
  endfunction

  // configuration registers at their offset from 0x100, reset value and writable bits
  typedef struct {
    logic [7:0]  offset;
    string       name;
    logic [31:0] reset;
    logic [31:0] mask;
  } cfg_def_t;

  cfg_def_t cfg_regs[$];

  function automatic void add_cfg(input logic [7:0] offset, input string name,
                                  input logic [31:0] reset, input logic [31:0] mask);
    cfg_def_t c;
    c.offset = offset;
    c.name   = name;
    c.reset  = reset;
    c.mask   = mask;
    cfg_regs.push_back(c);
  endfunction

  function automatic void define_map();
    add_cfg(8'h00, "PANE_NS", 32'd6_250_000, '1);
    add_cfg(8'h04, "SKEW_NS", 32'd1_000_000, '1);
    add_cfg(8'h08, "FLEETING_NS", 32'd0, '1);
    add_cfg(8'h0C, "AWAY_TICKS", 32'd0, '1);
    add_cfg(8'h10, "CROSS_GRACE_NS", 32'd0, '1);
    add_cfg(8'h14, "CLASS_ENABLE", 32'd0, 32'hFF);
    add_cfg(8'h18, "KEY_MODE", 32'd0, 32'h1);
    add_cfg(8'h20, "SEED0", 32'h2545_F491, '1);
    add_cfg(8'h24, "SEED1", 32'h9E37_79B9, '1);
    add_cfg(8'h28, "SEED2", 32'h7FEB_352D, '1);
    add_cfg(8'h2C, "SEED3", 32'h846C_A68B, '1);
    add_cfg(8'h30, "RATE_ON", '1, '1);
    add_cfg(8'h34, "RATE_OFF", '1, '1);
    add_cfg(8'h38, "CANCEL_NUM", '1, '1);
    add_cfg(8'h3C, "CANCEL_DEN", 32'd1, 32'hFFFF);
    add_cfg(8'h40, "CANCEL_MIN", '1, '1);
    add_cfg(8'h44, "ORDER_NUM", '1, '1);
    add_cfg(8'h48, "ORDER_DEN", 32'd1, 32'hFFFF);
    add_cfg(8'h4C, "ORDER_MIN", '1, '1);
    add_cfg(8'h50, "FLEET_ON", '1, '1);
    add_cfg(8'h54, "FLEET_OFF", '1, '1);
    add_cfg(8'h58, "PAIR_ON", '1, '1);
    add_cfg(8'h5C, "PAIR_OFF", '1, '1);
    add_cfg(8'h60, "TOKEN_NS", 32'd1000, '1);
    add_cfg(8'h64, "TOKEN_DEPTH", 32'd4, 32'hFF);
    add_cfg(8'h68, "SPOOF_MIN", '1, '1);
    add_cfg(8'h6C, "SPOOF_NUM", 32'hFFFF, 32'hFFFF);
    add_cfg(8'h70, "SPOOF_DEN", 32'd1, 32'hFFFF);
    add_cfg(8'h74, "LAYER_LEVELS", 32'd63, 32'h3F);
    add_cfg(8'h78, "LAYER_MIN", '1, '1);
    add_cfg(8'h7C, "LAYER_TICKS", 32'd0, 32'h1F);
    add_cfg(8'h80, "PATTERN_NS", 32'd1_000_000, 32'h3FFF_FFFF);
    add_cfg(8'h84, "IGN_NS", 32'd1_000_000, 32'h3FFF_FFFF);
    add_cfg(8'h88, "IGN_TICKS", 32'hFFFF, 32'hFFFF);
    add_cfg(8'h8C, "IGN_DRIVES", 32'hFFFF, 32'hFFFF);
    add_cfg(8'h90, "IGN_MIN", '1, '1);
    add_cfg(8'h94, "THR_CTRL", 32'h30, 32'h31);
    add_cfg(8'h98, "THR_CLASS", 32'd0, 32'hFF);
    add_cfg(8'h9C, "THR_DURATION", 32'd60_000_000, '1);
    add_cfg(8'hA0, "THR_HOLD", 32'd1_000_000, '1);
    add_cfg(8'hA4, "THR_CAP1", 32'd1_000, 32'h3FFF);
    add_cfg(8'hA8, "THR_CAP2", 32'd200, 32'h3FFF);
    add_cfg(8'hAC, "THR_CAP3", 32'd50, 32'h3FFF);

    add(12'h000, "ID", T_RO, 32'h5651_5344, '0);
    add(12'h004, "VERSION", T_RO, VERSION, '0);
    add(12'h008, "CTRL", T_RW, 0, 32'h1F);
    add(12'h00C, "STATUS", T_RO, 0, '0);
    add(12'h010, "COMMIT", T_WO, 0, '0);
    add(12'h014, "IRQ_STATUS", T_W1C, 0, '0);
    add(12'h018, "IRQ_ENABLE", T_RW, 0, IRQ_ALL);
    add(12'h01C, "COUNTER_CLEAR", T_WO, 0, '0);
    for (int p = 0; p < 2; p++) begin
      add(12'h040 + 12'(16 * p), $sformatf("P%0d_MAC_HI", p), T_RW, 0, 32'h1_FFFF);
      add(12'h044 + 12'(16 * p), $sformatf("P%0d_MAC_LO", p), T_RW, 0, '1);
      add(12'h048 + 12'(16 * p), $sformatf("P%0d_IP", p), T_RW, 0, '1);
      add(12'h04C + 12'(16 * p), $sformatf("P%0d_UDP", p), T_RW, 0, 32'hFFFF);
    end
    foreach (cfg_regs[i]) begin
      add(12'h100 + 12'(cfg_regs[i].offset), cfg_regs[i].name, T_RW, cfg_regs[i].reset,
          cfg_regs[i].mask);
      add(12'h200 + 12'(cfg_regs[i].offset), {"ACTIVE_", cfg_regs[i].name}, T_RO, cfg_regs[i].reset,
          '0);
    end
    add(12'h300, "TBL_CTRL", T_RW, 0, 32'hF7);
    add(12'h304, "TBL_INDEX", T_RW, 0, '1);
    for (int i = 0; i < 4; i++)
    add(12'h310 + 12'(4 * i), $sformatf("TBL_WDATA%0d", i), T_RW, 0, '1);
    add(12'h320, "TBL_STATUS", T_RO, 0, '0);
    for (int i = 0; i < 8; i++)
    add(12'h340 + 12'(4 * i), $sformatf("TBL_RDATA%0d", i), T_RO, 0, '0);
    for (int i = 0; i <= 16; i++)
    add(12'h400 + 12'(4 * i), $sformatf("MSG_COUNTER%0d", i), T_RO, 0, '0);
    for (int i = 0; i < EVENT_COUNTERS; i++)
    add(12'h480 + 12'(4 * i), $sformatf("EVENT_COUNTER%0d", i), T_RO, 0, '0);
    for (int i = 0; i < 32; i++)
    add(12'h500 + 12'(4 * i), $sformatf("PORT_COUNTER%0d", i), T_RO, 0, '0);
  endfunction

  function automatic int find_reg(input logic [11:0] addr);
    foreach (regs[i]) begin
      if (regs[i].addr == addr) return i;
    end
    return -1;
  endfunction

  // apb master

  typedef struct {
    bit          write;
    logic [11:0] addr;
    logic [31:0] wdata;
    logic [3:0]  strb;
  } apb_request_t;

  typedef struct {
    logic [31:0] rdata;
    logic        err;
  } apb_response_t;

  // setup phase, driven at a falling edge
  task automatic drive_setup(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                             input logic [3:0] strb = 4'hF);
    psel_i = 1'b1;
    penable_i = 1'b0;
    pwrite_i = write;
    paddr_i = addr;
    pwdata_i = write ? wdata : '0;
    pstrb_i = write ? strb : 4'h0;
    pprot_i = 3'($urandom);
  endtask

  // Access phase until pready_o, returning at the next falling edge with the
  // bus still selected. Wait states are counted only outside reset.
  task automatic complete_access(output logic [31:0] rdata, output logic err, output int waits);
    penable_i = 1'b1;
    waits = 0;
    forever begin
      @(posedge clk_i);
      if (pready_o) break;
      if (rst_ni) waits++;
      if (waits > APB_WAIT_MAX) begin
        fail($sformatf("APB access to %03h took %0d wait states", paddr_i, waits));
      end
    end
    rdata = prdata_o;
    err   = pslverr_o;
    @(negedge clk_i);
  endtask

  task automatic release_bus();
    psel_i = 1'b0;
    penable_i = 1'b0;
    pwrite_i = 1'b0;
  endtask

  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    int waits;
    @(negedge clk_i);
    drive_setup(write, addr, wdata, strb);
    @(negedge clk_i);
    complete_access(rdata, err, waits);
    release_bus();
  endtask

  // transfers with each setup phase in the cycle after the previous access
  task automatic apb_burst(input apb_request_t requests[$], output apb_response_t responses[$]);
    int waits;
    responses.delete();
    @(negedge clk_i);
    foreach (requests[i]) begin
      apb_response_t response;
      drive_setup(requests[i].write, requests[i].addr, requests[i].wdata, requests[i].strb);
      @(negedge clk_i);
      complete_access(response.rdata, response.err, waits);
      responses.push_back(response);
    end
    release_bus();
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data,
                           input bit expect_error = 1'b0);
    logic [31:0] unused;
    logic        err;
    apb(1'b1, addr, data, 4'hF, unused, err);
    if (err !== expect_error) begin
      fail($sformatf("write %03h: pslverr %0b, want %0b", addr, err, expect_error));
    end
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data,
                          input bit expect_error = 1'b0);
    logic err;
    apb(1'b0, addr, '0, 4'h0, data, err);
    if (err !== expect_error) begin
      fail($sformatf("read %03h: pslverr %0b, want %0b", addr, err, expect_error));
    end
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] want, input string what);
    logic [31:0] data;
    read_reg(addr, data);
    if (data !== want) begin
      fail($sformatf("%s: %03h reads %08h, want %08h", what, addr, data, want));
    end
  endtask

  // pipeline side

  task automatic cycles(input int n);
    repeat (n) @(negedge clk_i);
  endtask

  int load_pulses;
  int commit_requests;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      load_pulses += int'(cfg_load_o);
    end
  end

  // the pending set must settle before any unit can load it
  vq_cfg_t         pending_seen;
  longint unsigned pending_changed;
  logic            commit_pending_seen;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      pending_changed = cycle;
      commit_pending_seen = 1'b0;
    end else begin
      if (cfg_pending_o !== pending_seen) begin
        pending_changed = cycle;
      end
      if ((cfg_load_o || (commit_pending_o && !commit_pending_seen)) &&
          cycle - pending_changed < SETTLE_CYCLES) begin
        fail($sformatf("pending set loaded %0d cycles after it changed", cycle - pending_changed));
      end
      commit_pending_seen = commit_pending_o;
    end
    pending_seen = cfg_pending_o;
  end

  // pslverr_o only in the completing cycle of an access
  always @(posedge clk_i) begin
    if (rst_ni && pslverr_o !== 1'b0 && !(psel_i && penable_i && pready_o)) begin
      fail("pslverr_o high outside an access phase");
    end
  end

  // Stand-in for the throttle controller, which passes a command a few cycles
  // after its slot leaves the alert engine. A test can hold the pulse back.
  localparam int unsigned THR_DONE_DELAY = 5;

  longint unsigned thr_done_due[$];
  bit              thr_done_manual;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      thr_done_due.delete();
    end else if (end_slot_i.kind == SLOT_COMMAND && !thr_done_manual) begin
      thr_done_due.push_back(cycle + THR_DONE_DELAY);
    end
  end

  always @(negedge clk_i) begin
    thr_cmd_done_i = 1'b0;
    if (thr_done_due.size() > 0 && thr_done_due[0] == cycle) begin
      thr_cmd_done_i = 1'b1;
      void'(thr_done_due.pop_front());
    end
  end

  // a done pulse in the next cycle, from a test that holds the stand-in back
  task automatic controller_done();
    thr_done_due.push_back(cycle + 1);
    cycles(1);
  endtask

  task automatic send_end_slot(input vq_slot_t s);
    @(negedge clk_i);
    end_slot_i = s;
    @(negedge clk_i);
    end_slot_i = '0;
  endtask

  // tests

  task automatic reset_dut();
    @(negedge clk_i);
    rst_ni = 1'b0;
    cycles(3);
    rst_ni = 1'b1;
  endtask

  task automatic test_reset_values();
    logic [31:0] data;
    logic        err;
    int          mapped;
    foreach (regs[i]) begin
      if (regs[i].kind == T_WO) begin
        expect_reg(regs[i].addr, 32'h0, {"reset ", regs[i].name});
      end else begin
        expect_reg(regs[i].addr, regs[i].reset, {"reset ", regs[i].name});
      end
    end
    // every word address: mapped ones answer, the rest are errors
    mapped = 0;
    for (int a = 0; a < 4096; a += 4) begin
      apb(1'b0, 12'(a), '0, 4'h0, data, err);
      if (err !== (find_reg(12'(a)) < 0)) begin
        fail($sformatf("read %03h: pslverr %0b", a, err));
      end
      mapped += int'(!err);
    end
    for (int a = 1; a < 4; a++) begin
      apb(1'b0, 12'h008 + 12'(a), '0, 4'h0, data, err);
      if (err !== 1'b1) fail($sformatf("misaligned read %03h without error", 12'h008 + a));
    end
    if (mapped != regs.size()) begin
      fail($sformatf("%0d mapped words, the map has %0d", mapped, regs.size()));
    end
    $display("reset values: %0d registers", regs.size());
  endtask

  task automatic test_access_types();
    logic [31:0] data;
    logic [31:0] value;
    logic        err;
    foreach (regs[i]) begin
      reg_def_t r;
      r = regs[i];
      if (r.addr == 12'h300 || r.addr == 12'h008 || r.addr == 12'h014) continue;
      value = $urandom;
      unique case (r.kind)
        T_RW: begin
          write_reg(r.addr, value);
          expect_reg(r.addr, value & r.mask, {"read back ", r.name});
          // a write with a strobe low changes nothing
          apb(1'b1, r.addr, ~value, 4'b1011, data, err);
          if (!err) fail({"strobe low accepted at ", r.name});
          expect_reg(r.addr, value & r.mask, {"after strobe error ", r.name});
        end
        T_RO: begin
          read_reg(r.addr, data);
          write_reg(r.addr, value, 1'b1);
          expect_reg(r.addr, data, {"after write to read-only ", r.name});
        end
        T_WO: begin
          expect_reg(r.addr, 32'h0, {"write-only ", r.name});
        end
        default: ;
      endcase
    end
    // unmapped writes are errors
    write_reg(12'h11C, 32'h1, 1'b1);
    write_reg(12'h21C, 32'h1, 1'b1);
    write_reg(12'h1B0, 32'h1, 1'b1);
    write_reg(12'h2B0, 32'h1, 1'b1);
    write_reg(12'h600, 32'h1, 1'b1);
    write_reg(12'h00A, 32'h1, 1'b1);
    $display("access types: done");
  endtask

  task automatic test_ctrl_and_ports();
    logic [31:0] mac_hi;
    write_reg(12'h040, 32'h0001_A1B2);
    write_reg(12'h044, 32'hC3D4_E5F6);
    write_reg(12'h048, 32'h0A00_0001);
    write_reg(12'h04C, 32'h0000_3039);
    write_reg(12'h050, 32'h0000_1122);
    write_reg(12'h054, 32'h3344_5566);
    write_reg(12'h058, 32'h0A00_0002);
    write_reg(12'h05C, 32'h0000_303A);
    write_reg(12'h008, 32'h0000_001D);
    cycles(1);
    if (!port0_cfg_o.enable || port1_cfg_o.enable || !pane_stats_en_o || !hh_stats_en_o ||
        !pause_o) begin
      fail("CTRL bits not on their outputs");
    end
    if (port0_cfg_o.mac_addr !== 48'hA1B2_C3D4_E5F6 || !port0_cfg_o.mac_filter ||
        port0_cfg_o.ip_addr !== 32'h0A00_0001 || port0_cfg_o.udp_port !== 16'h3039) begin
      fail("port 0 configuration not on its output");
    end
    if (port1_cfg_o.mac_addr !== 48'h1122_3344_5566 || port1_cfg_o.mac_filter ||
        port1_cfg_o.ip_addr !== 32'h0A00_0002 || port1_cfg_o.udp_port !== 16'h303A) begin
      fail("port 1 configuration not on its output");
    end
    // port 0 registers are locked while it is enabled, port 1 is not
    write_reg(12'h044, 32'h0, 1'b1);
    write_reg(12'h04C, 32'h0, 1'b1);
    expect_reg(12'h044, 32'hC3D4_E5F6, "locked port register");
    write_reg(12'h05C, 32'h0000_4000);
    write_reg(12'h008, 32'h0000_0002);
    write_reg(12'h05C, 32'h0, 1'b1);
    write_reg(12'h04C, 32'h0000_4001);
    write_reg(12'h008, 32'h0);
    expect_reg(12'h05C, 32'h0000_4000, "port 1 UDP");
    expect_reg(12'h04C, 32'h0000_4001, "port 0 UDP");
    $display("control and ports: done");
  endtask

  // configuration values seen by the units
  function automatic logic [31:0] cfg_word(input vq_cfg_t cfg, input logic [7:0] offset);
    unique case (offset)
      8'h00:   return cfg.pane_ns;
      8'h04:   return cfg.skew_ns;
      8'h08:   return cfg.fleeting_ns;
      8'h0C:   return cfg.away_ticks;
      8'h10:   return cfg.cross_grace_ns;
      8'h14:   return 32'(cfg.class_enable);
      8'h18:   return 32'(cfg.key_mode);
      8'h20:   return cfg.seed[0];
      8'h24:   return cfg.seed[1];
      8'h28:   return cfg.seed[2];
      8'h2C:   return cfg.seed[3];
      8'h30:   return cfg.rate_on;
      8'h34:   return cfg.rate_off;
      8'h38:   return {cfg.cancel_off_num, cfg.cancel_on_num};
      8'h3C:   return 32'(cfg.cancel_den);
      8'h40:   return cfg.cancel_min;
      8'h44:   return {cfg.order_off_num, cfg.order_on_num};
      8'h48:   return 32'(cfg.order_den);
      8'h4C:   return cfg.order_min;
      8'h50:   return cfg.fleeting_on;
      8'h54:   return cfg.fleeting_off;
      8'h58:   return cfg.pair_on;
      8'h5C:   return cfg.pair_off;
      8'h60:   return cfg.token_ns;
      8'h64:   return 32'(cfg.token_depth);
      8'h68:   return cfg.spoof_min;
      8'h6C:   return 32'(cfg.spoof_num);
      8'h70:   return 32'(cfg.spoof_den);
      8'h74:   return 32'(cfg.layer_levels);
      8'h78:   return cfg.layer_min;
      8'h7C:   return 32'(cfg.layer_ticks);
      8'h80:   return 32'(cfg.pattern_ns);
      8'h84:   return 32'(cfg.ign_ns);
      8'h88:   return 32'(cfg.ign_ticks);
      8'h8C:   return 32'(cfg.ign_drives);
      8'h90:   return cfg.ign_min;
      8'h94:   return 32'({cfg.thr_max_level, 3'b000, cfg.thr_enable});
      8'h98:   return 32'(cfg.thr_class);
      8'h9C:   return cfg.thr_duration_us;
      8'hA0:   return cfg.thr_hold_us;
      8'hA4:   return 32'(cfg.thr_cap[0]);
      8'hA8:   return 32'(cfg.thr_cap[1]);
      8'hAC:   return 32'(cfg.thr_cap[2]);
      default: return 32'hDEAD_BEEF;
    endcase
  endfunction

  logic [31:0] shadow_model[logic [7:0]];

  task automatic write_shadows();
    foreach (cfg_regs[i]) begin
      logic [31:0] value;
      value = $urandom & cfg_regs[i].mask;
      shadow_model[cfg_regs[i].offset] = value;
      write_reg(12'h100 + 12'(cfg_regs[i].offset), value);
    end
  endtask

  task automatic check_cfg(input vq_cfg_t cfg, input string what);
    foreach (cfg_regs[i]) begin
      if (cfg_word(cfg, cfg_regs[i].offset) !== shadow_model[cfg_regs[i].offset]) begin
        fail($sformatf(
             "%s: %s is %08h, want %08h",
             what,
             cfg_regs[i].name,
             cfg_word(
                 cfg, cfg_regs[i].offset
             ),
             shadow_model[cfg_regs[i].offset]
             ));
      end
    end
  endtask

  task automatic check_active(input string what);
    foreach (cfg_regs[i]) begin
      expect_reg(12'h200 + 12'(cfg_regs[i].offset), shadow_model[cfg_regs[i].offset], what);
    end
  endtask

  task automatic test_direct_commit();
    int loads;
    int waited;
    vq_cfg_t previous_set;
    accepted_any_i = 1'b0;
    write_shadows();
    previous_set = cfg_pending_o;
    loads = load_pulses;
    write_reg(12'h010, 32'h1);
    expect_reg(12'h00C, 32'h3, "STATUS just after a commit");
    check_cfg(cfg_pending_o, "pending set after commit");
    waited = 0;
    while (load_pulses == loads) begin
      cycles(1);
      waited++;
      if (waited > 2 * SETTLE_CYCLES + 4) begin
        fail("no load pulse after a commit before the first message");
        break;
      end
    end
    if (commit_pending_o) fail("epoch requested for a direct commit");
    cycles(4);
    if (load_pulses != loads + 1) fail("more than one load pulse");
    expect_reg(12'h00C, 32'h1, "STATUS after the direct load");
    check_active("ACTIVE after the direct load");
    if (previous_set == cfg_pending_o) fail("pending set unchanged by the commit");
    $display("direct commit: loaded %0d cycles after the commit write", waited);
  endtask

  task automatic test_epoch_commit();
    int              loads;
    int              waited;
    logic     [31:0] committed[logic [7:0]];
    logic     [31:0] prior    [logic [7:0]];
    vq_slot_t        s;
    accepted_any_i = 1'b1;
    prior = shadow_model;
    write_shadows();
    committed = shadow_model;
    loads = load_pulses;
    write_reg(12'h010, 32'h1);
    // pending stays put while the commit waits; later shadow writes wait for the next commit
    write_reg(12'h010, 32'h1, 1'b1);
    write_shadows();
    waited = 0;
    while (!commit_pending_o) begin
      cycles(1);
      waited++;
      if (waited > 2 * SETTLE_CYCLES + 4) begin
        fail("commit_pending_o not raised");
        break;
      end
    end
    begin
      logic [31:0] later[logic [7:0]];
      later = shadow_model;
      shadow_model = committed;
      check_cfg(cfg_pending_o, "pending set while the epoch waits");
      shadow_model = prior;
      check_active("ACTIVE before the epoch");
      shadow_model = later;
    end
    cycles(20);
    expect_reg(12'h00C, 32'h3, "STATUS while the epoch waits");
    if (load_pulses != loads) fail("load pulse after the first message");
    // slots without the epoch flag change nothing
    s = '0;
    s.kind = SLOT_EVENT;
    send_end_slot(s);
    expect_reg(12'h00C, 32'h3, "STATUS after an ordinary slot");
    s.epoch = 1'b1;
    send_end_slot(s);
    cycles(1);
    if (commit_pending_o) fail("commit_pending_o still high after the epoch");
    expect_reg(12'h00C, 32'h1, "STATUS after the epoch");
    begin
      logic [31:0] later[logic [7:0]];
      later = shadow_model;
      shadow_model = committed;
      check_active("ACTIVE after the epoch");
      shadow_model = later;
    end
    // the second set goes through its own commit
    write_reg(12'h010, 32'h1);
    while (!commit_pending_o) cycles(1);
    check_cfg(cfg_pending_o, "second pending set");
    s = '0;
    s.kind = SLOT_EVENT;
    s.epoch = 1'b1;
    send_end_slot(s);
    cycles(1);
    check_active("ACTIVE after the second epoch");
    // writing zero to COMMIT does nothing
    write_reg(12'h010, 32'h0);
    expect_reg(12'h00C, 32'h1, "STATUS after writing zero to COMMIT");
    $display("epoch commit: done");
  endtask

  // one read set up a given number of cycles after the epoch slot's cycle
  task automatic read_after_epoch(input int delay, input logic [11:0] addr,
                                  output logic [31:0] data);
    vq_slot_t s;
    logic     err;
    int       waits;
    s = '0;
    s.kind = SLOT_EVENT;
    s.epoch = 1'b1;
    @(negedge clk_i);
    end_slot_i = s;
    repeat (delay) begin
      @(negedge clk_i);
      end_slot_i = '0;
    end
    drive_setup(1'b0, addr, '0);
    @(negedge clk_i);
    end_slot_i = '0;
    complete_access(data, err, waits);
    release_bus();
    if (err) fail($sformatf("read %03h after the epoch: error", addr));
  endtask

  // A read set up in the epoch slot's cycle sees the old set and a busy
  // commit, and one set up in the next cycle sees the new set and none.
  task automatic test_epoch_read_cycle();
    for (int round = 0; round < 4; round++) begin
      logic [31:0] prior   [logic [7:0]];
      logic [31:0] data;
      logic [31:0] want;
      logic [ 7:0] offset;
      logic [11:0] addr;
      bit          changed;
      int          delay;
      bit          status;
      delay = round % 2;
      status = round >= 2;
      accepted_any_i = 1'b1;
      prior = shadow_model;
      changed = 1'b0;
      while (!changed) begin
        write_shadows();
        foreach (cfg_regs[i]) begin
          if (!changed && shadow_model[cfg_regs[i].offset] !== prior[cfg_regs[i].offset]) begin
            offset  = cfg_regs[i].offset;
            changed = 1'b1;
          end
        end
      end
      write_reg(12'h010, 32'h1);
      while (!commit_pending_o) cycles(1);
      addr = status ? 12'h00C : 12'h200 + 12'(offset);
      if (status) want = (delay == 0) ? 32'h3 : 32'h1;
      else want = (delay == 0) ? prior[offset] : shadow_model[offset];
      read_after_epoch(delay, addr, data);
      if (data !== want) begin
        fail($sformatf(
             "%03h set up %0d cycles after the epoch slot reads %08h, want %08h",
             addr,
             delay,
             data,
             want
             ));
      end
      check_active("ACTIVE after the epoch");
    end
    $display("epoch read cycle: done");
  endtask

  task automatic finish_command(input vq_tbl_resp_t responses[$], input bit expect_done = 1'b1);
    vq_slot_t s;
    // responses arrive while the command travels
    foreach (responses[i]) begin
      @(negedge clk_i);
      tbl_resp_i = responses[i];
      @(negedge clk_i);
      tbl_resp_i = '0;
    end
    s = '0;
    s.kind = SLOT_COMMAND;
    send_end_slot(s);
  endtask

  task automatic test_commands();
    logic         [ 31:0] data;
    vq_tbl_resp_t         responses[$];
    vq_tbl_resp_t         r;
    logic         [255:0] expected;
    int                   waited;
    write_reg(12'h018, 32'h40);
    write_reg(12'h014, IRQ_ALL);
    write_reg(12'h304, 32'h0000_0123);
    write_reg(12'h310, 32'h1111_1111);
    write_reg(12'h314, 32'h2222_2222);
    write_reg(12'h318, 32'h3333_3333);
    write_reg(12'h31C, 32'h4444_4444);
    cmd_ready_i = 1'b0;
    write_reg(12'h300, 32'h0000_0083);
    expect_reg(12'h320, 32'h1, "TBL_STATUS while busy");
    expect_reg(12'h00C, 32'h5, "STATUS command busy");
    write_reg(12'h300, 32'h0000_0083, 1'b1);
    cycles(1);
    if (!cmd_valid_o) fail("cmd_valid_o low after TBL_CTRL");
    if (cmd_o.op != CMD_TABLE_READ || cmd_o.table_id != TBL_ALERT || cmd_o.index != 32'h123 ||
        cmd_o.data != 128'h4444_4444_3333_3333_2222_2222_1111_1111) begin
      fail("command fields differ from the registers");
    end
    // index changes after the start do not reach the command in flight
    write_reg(12'h304, 32'h0000_0456);
    cycles(3);
    if (!cmd_valid_o || cmd_o.index != 32'h123) fail("command not held while cmd_ready_i is low");
    @(negedge clk_i);
    cmd_ready_i = 1'b1;
    @(negedge clk_i);
    cmd_ready_i = 1'b0;
    if (cmd_valid_o) fail("cmd_valid_o high after the handshake");
    expected = '0;
    for (int i = 0; i < 3; i++) begin
      r.valid = 1'b1;
      r.data = '0;
      r.data[64*i+:64] = {$urandom, $urandom};
      expected |= r.data;
      responses.push_back(r);
    end
    finish_command(responses);
    cycles(CMD_TAIL_CYCLES - 3);
    expect_reg(12'h320, 32'h1, "TBL_STATUS during the tail");
    waited = 0;
    do begin
      read_reg(12'h320, data);
      waited++;
    end while (data[0] && waited < 10);
    if (data !== 32'h2) fail($sformatf("TBL_STATUS %08h after completion, want done", data));
    if (!irq_o) fail("CMD_DONE interrupt not raised");
    expect_reg(12'h014, 32'h40, "IRQ_STATUS after a command");
    for (int i = 0; i < 8; i++) begin
      expect_reg(12'h340 + 12'(4 * i), expected[32*i+:32], "TBL_RDATA");
    end
    write_reg(12'h014, 32'h40);
    cycles(2);
    if (irq_o) fail("irq_o high after W1C");

    // a symbol resync waits for resync_ready_i
    resync_ready_i = 1'b0;
    cmd_ready_i = 1'b1;
    write_reg(12'h304, 32'd17);
    write_reg(12'h300, 32'h0000_0002);
    cycles(10);
    if (cmd_valid_o) fail("symbol resync offered before resync_ready_i");
    expect_reg(12'h320, 32'h1, "TBL_STATUS while the resync waits");
    @(negedge clk_i);
    resync_ready_i = 1'b1;
    @(negedge clk_i);
    if (cmd_o.op != CMD_SYMBOL_RESYNC || cmd_o.index != 32'd17) fail("symbol resync fields");
    cycles(2);
    if (cmd_valid_o) fail("symbol resync not taken");
    responses.delete();
    finish_command(responses);
    cycles(CMD_TAIL_CYCLES + 2);
    expect_reg(12'h320, 32'h2, "TBL_STATUS after the resync");
    for (int i = 0; i < 8; i++) begin
      expect_reg(12'h340 + 12'(4 * i), 32'h0, "TBL_RDATA cleared by a new command");
    end
    // other commands do not wait for resync_ready_i
    resync_ready_i = 1'b0;
    write_reg(12'h300, 32'h0000_0001);
    cycles(2);
    finish_command(responses);
    cycles(CMD_TAIL_CYCLES + 2);
    expect_reg(12'h320, 32'h2, "TBL_STATUS after a session resync");
    resync_ready_i = 1'b1;
    write_reg(12'h014, IRQ_ALL);
    $display("commands: done");
  endtask

  // counters by cause, events and ports
  longint unsigned message_model  [17];
  longint unsigned event_model    [EVENT_COUNTERS];
  longint unsigned port_model     [ 2] [16];
  bit              traffic_on;
  bit              traffic_was_on;

  task automatic clear_models();
    foreach (message_model[i]) message_model[i] = 0;
    foreach (event_model[i]) event_model[i] = 0;
    foreach (port_model[p, i]) port_model[p][i] = 0;
  endtask

  always @(negedge clk_i) begin
    traffic_was_on <= traffic_on;
    if (traffic_on) begin
      vq_slot_t s;
      logic [EVENT_COUNTERS-1:0] ev;
      s = '0;
      if ($urandom_range(3) != 0) begin
        s.kind  = SLOT_EVENT;
        s.cause = ($urandom_range(1) == 0) ? CAUSE_NONE : vq_cause_e'($urandom_range(1, 16));
        message_model[s.cause]++;
      end else if ($urandom_range(1) == 0) begin
        s.kind  = SLOT_EMPTY;
        s.cause = vq_cause_e'($urandom_range(16));
      end
      end_slot_i = s;
      ev = EVENT_COUNTERS'($urandom) & EVENT_COUNTERS'($urandom);
      {thr_taken_i, thr_deferred_i, thr_software_i, thr_release_i, thr_raise_i,
       momentum_eviction_i, eviction_i, relocation_i, suspect_i, crossed_i, agg_overflow_i,
       overflow_full_i, stats_dropped_i, alert_dropped_i, suppressed_rate_i, suppressed_symbol_i,
       alert_i, gap_i} = ev;
      for (int i = 0; i < EVENT_COUNTERS; i++) event_model[i] += ev[i];
      for (int i = 0; i < 16; i++) begin
        port0_count_inc_i[i] = ($urandom_range(3) == 0) ? 16'($urandom) : 16'h0;
        port1_count_inc_i[i] = ($urandom_range(3) == 0) ? 16'($urandom_range(3)) : 16'h0;
        port_model[0][i] += port0_count_inc_i[i];
        port_model[1][i] += port1_count_inc_i[i];
      end
    end else if (traffic_was_on) begin
      end_slot_i = '0;
      {thr_taken_i, thr_deferred_i, thr_software_i, thr_release_i, thr_raise_i,
       momentum_eviction_i, eviction_i, relocation_i, suspect_i, crossed_i, agg_overflow_i,
       overflow_full_i, stats_dropped_i, alert_dropped_i, suppressed_rate_i, suppressed_symbol_i,
       alert_i, gap_i} = '0;
      port0_count_inc_i = '0;
      port1_count_inc_i = '0;
    end
  end

  task automatic check_counters(input string what);
    for (int i = 0; i <= 16; i++) expect_reg(12'h400 + 12'(4 * i), 32'(message_model[i]), what);
    for (int i = 0; i < EVENT_COUNTERS; i++) begin
      expect_reg(12'h480 + 12'(4 * i), 32'(event_model[i]), what);
    end
    for (int i = 0; i < 16; i++) begin
      expect_reg(12'h500 + 12'(4 * i), 32'(port_model[0][i]), what);
      expect_reg(12'h540 + 12'(4 * i), 32'(port_model[1][i]), what);
    end
  endtask

  task automatic test_counters();
    write_reg(12'h01C, 32'h1);
    cycles(3);
    clear_models();
    check_counters("counters after clear");
    traffic_on = 1'b1;
    // reads during traffic must complete without waits; values are checked once quiet
    for (int i = 0; i < 40; i++) begin
      logic [31:0] data;
      read_reg(12'h400 + 12'(4 * $urandom_range(16)), data);
    end
    cycles(3000);
    traffic_on = 1'b0;
    cycles(3);
    check_counters("counters after traffic");
    // a wrap of a 32-bit counter
    @(negedge clk_i);
    port0_count_inc_i[PORT_FRAMES] = 16'hFFFF;
    repeat (65538) begin
      @(negedge clk_i);
      port_model[0][PORT_FRAMES] += 16'hFFFF;
    end
    port0_count_inc_i = '0;
    cycles(3);
    expect_reg(12'h504, 32'(port_model[0][PORT_FRAMES]), "wrapped counter");
    write_reg(12'h01C, 32'h0);
    expect_reg(12'h504, 32'(port_model[0][PORT_FRAMES]), "counter after writing zero to clear");
    write_reg(12'h01C, 32'h1);
    cycles(3);
    clear_models();
    check_counters("counters cleared");
    $display("counters: done");
  endtask

  // the pattern fields reach the units at the epoch, with their field widths
  task automatic test_pattern_epoch();
    vq_slot_t s;
    accepted_any_i = 1'b1;
    write_reg(12'h168, 32'd5000);
    write_reg(12'h16C, 32'hABCD_0003);
    write_reg(12'h170, 32'hFFFF_0002);
    write_reg(12'h174, 32'hFFFF_FFC4);
    write_reg(12'h178, 32'd700);
    write_reg(12'h17C, 32'hFFFF_FFFF);
    write_reg(12'h180, 32'hFFFF_FFFF);
    expect_reg(12'h16C, 32'h0000_0003, "SPOOF_NUM field");
    expect_reg(12'h174, 32'h0000_0004, "LAYER_LEVELS field");
    expect_reg(12'h180, 32'h3FFF_FFFF, "PATTERN_NS field");
    write_reg(12'h010, 32'h1);
    while (!commit_pending_o) cycles(1);
    if (cfg_pending_o.spoof_min !== 32'd5000 || cfg_pending_o.spoof_num !== 16'd3 ||
        cfg_pending_o.spoof_den !== 16'd2 || cfg_pending_o.layer_levels !== 6'd4 ||
        cfg_pending_o.layer_min !== 32'd700 || cfg_pending_o.layer_ticks !== 5'd31 ||
        cfg_pending_o.pattern_ns !== 30'h3FFF_FFFF) begin
      fail("pattern fields of the pending set differ from the writes");
    end
    if (cfg_pending_o.class_enable !== 8'(shadow_model[8'h14])) begin
      fail("CLASS_ENABLE of the pending set");
    end
    expect_reg(12'h280, shadow_model[8'h80], "ACTIVE_PATTERN_NS before the epoch");
    s = '0;
    s.kind = SLOT_EVENT;
    s.epoch = 1'b1;
    send_end_slot(s);
    cycles(1);
    expect_reg(12'h268, 32'd5000, "ACTIVE_SPOOF_MIN after the epoch");
    expect_reg(12'h26C, 32'd3, "ACTIVE_SPOOF_NUM after the epoch");
    expect_reg(12'h270, 32'd2, "ACTIVE_SPOOF_DEN after the epoch");
    expect_reg(12'h274, 32'd4, "ACTIVE_LAYER_LEVELS after the epoch");
    expect_reg(12'h278, 32'd700, "ACTIVE_LAYER_MIN after the epoch");
    expect_reg(12'h27C, 32'd31, "ACTIVE_LAYER_TICKS after the epoch");
    expect_reg(12'h280, 32'h3FFF_FFFF, "ACTIVE_PATTERN_NS after the epoch");
    shadow_model[8'h68] = 32'd5000;
    shadow_model[8'h6C] = 32'd3;
    shadow_model[8'h70] = 32'd2;
    shadow_model[8'h74] = 32'd4;
    shadow_model[8'h78] = 32'd700;
    shadow_model[8'h7C] = 32'd31;
    shadow_model[8'h80] = 32'h3FFF_FFFF;
    check_active("ACTIVE after the pattern epoch");
    $display("pattern epoch: done");
  endtask

  task automatic pulse(ref logic signal);
    @(negedge clk_i);
    signal = 1'b1;
    @(negedge clk_i);
    signal = 1'b0;
  endtask

  task automatic expect_irq(input int bit_index, input string what);
    logic [31:0] status;
    cycles(2);
    read_reg(12'h014, status);
    if (status !== (32'h1 << bit_index)) begin
      fail($sformatf("%s: IRQ_STATUS %08h, want bit %0d alone", what, status, bit_index));
    end
    if (!irq_o) fail($sformatf("%s: irq_o low with the bit enabled", what));
    write_reg(12'h014, status);
    cycles(2);
    if (irq_o) fail($sformatf("%s: irq_o high after W1C", what));
    expect_reg(12'h014, 32'h0, {what, " cleared"});
  endtask

  task automatic test_interrupts();
    logic [31:0] status;
    write_reg(12'h014, IRQ_ALL);
    write_reg(12'h018, IRQ_ALL);
    cycles(2);
    expect_reg(12'h014, 32'h0, "IRQ_STATUS before the interrupt tests");
    pulse(suspect_i);
    expect_irq(0, "SUSPECT");
    pulse(gap_i);
    expect_irq(1, "GAP");
    pulse(alert_dropped_i);
    expect_irq(2, "RECORD_DROPPED from an alert");
    pulse(stats_dropped_i);
    expect_irq(2, "RECORD_DROPPED from statistics");
    pulse(thr_deferred_i);
    expect_irq(7, "THR_DEFERRED");
    // the stash interrupt is set once per filling
    @(negedge clk_i);
    stash_full_i = 1'b1;
    expect_irq(3, "STASH_FULL");
    cycles(5);
    expect_reg(12'h014, 32'h0, "STASH_FULL held level");
    @(negedge clk_i);
    stash_full_i = 1'b0;
    @(negedge clk_i);
    port1_count_inc_i[PORT_FIFO_FULL] = 16'd2;
    @(negedge clk_i);
    port1_count_inc_i = '0;
    expect_irq(4, "FIFO_OVERFLOW");
    @(negedge clk_i);
    init_done_i = 1'b0;
    cycles(3);
    init_done_i = 1'b1;
    expect_irq(5, "INIT_DONE");
    // a disabled bit is recorded but does not interrupt
    write_reg(12'h018, IRQ_ALL & ~32'h1);
    pulse(suspect_i);
    cycles(2);
    if (irq_o) fail("irq_o high for a disabled bit");
    expect_reg(12'h014, 32'h1, "disabled bit recorded");
    write_reg(12'h018, IRQ_ALL);
    cycles(2);
    if (!irq_o) fail("irq_o low once the bit is enabled");
    // W1C leaves the other bits
    pulse(gap_i);
    cycles(2);
    write_reg(12'h014, 32'h1);
    expect_reg(12'h014, 32'h2, "W1C of one bit");
    write_reg(12'h014, 32'h2);
    write_reg(12'h018, 32'h0);
    $display("interrupts: done");
  endtask

  // transfers in consecutive cycles, each with its expected response
  typedef struct {
    apb_request_t request;
    bit           want_error;
    bit           check_data;
    logic [31:0]  want_data;
  } apb_step_t;

  function automatic apb_step_t write_step(input logic [11:0] addr, input logic [31:0] data,
                                           input bit want_error = 1'b0,
                                           input logic [3:0] strb = 4'hF);
    apb_step_t step;
    step.request = '{write: 1'b1, addr: addr, wdata: data, strb: strb};
    step.want_error = want_error;
    step.check_data = 1'b0;
    step.want_data = '0;
    return step;
  endfunction

  function automatic apb_step_t read_step(input logic [11:0] addr, input logic [31:0] want_data,
                                          input bit want_error = 1'b0, input bit check_data = 1'b1);
    apb_step_t step;
    step.request = '{write: 1'b0, addr: addr, wdata: '0, strb: 4'h0};
    step.want_error = want_error;
    step.check_data = check_data && !want_error;
    step.want_data = want_data;
    return step;
  endfunction

  task automatic run_burst(input apb_step_t steps[$], input string what,
                           output apb_response_t responses[$]);
    apb_request_t requests[$];
    foreach (steps[i]) requests.push_back(steps[i].request);
    apb_burst(requests, responses);
    foreach (steps[i]) begin
      string transfer;
      transfer = $sformatf(
          "%s, transfer %0d (%s %03h)",
          what,
          i,
          steps[i].request.write ? "write" : "read",
          steps[i].request.addr
      );
      if (responses[i].err !== steps[i].want_error) begin
        fail($sformatf("%s: pslverr %0b, want %0b", transfer, responses[i].err, steps[i].want_error
             ));
      end
      if (steps[i].check_data && responses[i].rdata !== steps[i].want_data) begin
        fail($sformatf("%s: reads %08h, want %08h", transfer, responses[i].rdata, steps[i].want_data
             ));
      end
    end
  endtask

  task automatic test_back_to_back();
    apb_step_t            steps          [$];
    apb_response_t        responses      [$];
    vq_tbl_resp_t         table_responses[$];
    vq_tbl_resp_t         response;
    logic          [31:0] value;
    logic          [31:0] active_skew;
    vq_slot_t             s;

    // a write and a read of the same register
    foreach (regs[i]) begin
      if (regs[i].kind != T_RW || regs[i].addr == 12'h008 || regs[i].addr == 12'h300) continue;
      value = $urandom;
      steps = '{write_step(regs[i].addr, value), read_step(regs[i].addr, value & regs[i].mask)};
      run_burst(steps, {"write then read of ", regs[i].name}, responses);
    end
    steps = '{
        write_step(12'h130, 32'h1111_1111),
        write_step(12'h130, 32'h2222_2222),
        read_step(12'h130, 32'h2222_2222)
    };
    run_burst(steps, "two writes then a read", responses);

    // a port enable locks the port registers from the next transfer on
    steps = '{
        write_step(12'h04C, 32'h0000_1234),
        write_step(12'h008, 32'h0000_0001),
        read_step(12'h008, 32'h0000_0001),
        write_step(12'h04C, 32'h0000_5678, 1'b1),
        read_step(12'h04C, 32'h0000_1234),
        write_step(12'h008, 32'h0000_0000),
        write_step(12'h04C, 32'h0000_9ABC),
        read_step(12'h04C, 32'h0000_9ABC)
    };
    run_burst(steps, "port lock", responses);

    // a commit is pending from the next transfer, and a second one is refused
    read_reg(12'h204, active_skew);
    steps = '{
        write_step(12'h104, 32'h0BAD_F00D),
        write_step(12'h010, 32'h1),
        read_step(12'h00C, 32'h3),
        write_step(12'h010, 32'h1, 1'b1),
        write_step(12'h104, 32'h0000_0777),
        read_step(12'h204, active_skew),
        read_step(12'h104, 32'h0000_0777)
    };
    run_burst(steps, "commit then STATUS", responses);
    if (cfg_pending_o.skew_ns !== 32'h0BAD_F00D) fail("shadow write before a commit not pending");
    while (!commit_pending_o) cycles(1);
    s = '0;
    s.kind = SLOT_EVENT;
    s.epoch = 1'b1;
    send_end_slot(s);
    steps = '{read_step(12'h00C, 32'h1), read_step(12'h204, 32'h0BAD_F00D)};
    run_burst(steps, "STATUS and ACTIVE after the epoch", responses);

    // a command is busy from the next transfer and TBL_RDATA is cleared
    cmd_ready_i = 1'b1;
    write_reg(12'h300, 32'h0000_0083);
    cycles(2);
    response.valid = 1'b1;
    response.data = '0;
    response.data[31:0] = 32'hC0FF_EE01;
    table_responses = '{response};
    finish_command(table_responses);
    cycles(CMD_TAIL_CYCLES + 2);
    expect_reg(12'h340, 32'hC0FF_EE01, "TBL_RDATA0 before the next command");
    cmd_ready_i = 1'b0;
    steps = '{
        write_step(12'h304, 32'h0000_0055),
        write_step(12'h300, 32'h0000_0083),
        read_step(12'h00C, 32'h5),
        read_step(12'h320, 32'h1),
        write_step(12'h300, 32'h0000_0001, 1'b1),
        read_step(12'h300, 32'h0000_0083),
        read_step(12'h340, 32'h0)
    };
    run_burst(steps, "TBL_CTRL then STATUS", responses);
    if (!cmd_valid_o || cmd_o.op != CMD_TABLE_READ || cmd_o.index != 32'h55) begin
      fail("command started back to back differs from the registers");
    end
    @(negedge clk_i);
    cmd_ready_i = 1'b1;
    @(negedge clk_i);
    table_responses.delete();
    finish_command(table_responses);
    cycles(CMD_TAIL_CYCLES + 2);
    steps = '{
        read_step(12'h320, 32'h2),
        write_step(12'h300, 32'h0000_0001),
        read_step(12'h320, 32'h1),
        read_step(12'h00C, 32'h5)
    };
    run_burst(steps, "TBL_CTRL after a completion", responses);
    cycles(2);
    finish_command(table_responses);
    cycles(CMD_TAIL_CYCLES + 2);
    expect_reg(12'h320, 32'h2, "TBL_STATUS after the second command");

    // W1C, then the status in the next transfer
    write_reg(12'h014, IRQ_ALL);
    pulse(gap_i);
    pulse(suspect_i);
    cycles(2);
    steps = '{
        write_step(12'h018, 32'h3),
        read_step(12'h014, 32'h3),
        write_step(12'h014, 32'h1),
        read_step(12'h014, 32'h2),
        write_step(12'h014, 32'h2),
        read_step(12'h014, 32'h0)
    };
    run_burst(steps, "W1C then IRQ_STATUS", responses);
    if (irq_o) fail("irq_o high after every status bit was cleared");
    write_reg(12'h018, 32'h0);

    // a counter cleared in one transfer reads zero in the next
    cycles(3);
    steps = '{
        read_step(12'h480, 32'h0, 1'b0, 1'b0),
        write_step(12'h01C, 32'h1),
        read_step(12'h480, 32'h0),
        read_step(12'h4A4, 32'h0),
        read_step(12'h504, 32'h0)
    };
    run_burst(steps, "COUNTER_CLEAR then a counter", responses);
    if (responses[0].rdata == 32'h0) fail("GAPS zero before the clear, so the clear went unseen");
    pulse(gap_i);
    cycles(3);
    steps = '{read_step(12'h480, 32'h1), write_step(12'h01C, 32'h0), read_step(12'h480, 32'h1)};
    run_burst(steps, "COUNTER_CLEAR of zero then a counter", responses);

    // errors in their own transfer only
    steps = '{
        write_step(12'h000, 32'h1, 1'b1),
        read_step(12'h000, 32'h5651_5344),
        read_step(12'h600, 32'h0, 1'b1),
        write_step(12'h018, 32'h11, 1'b1, 4'b0111),
        read_step(12'h018, 32'h0),
        read_step(12'h00A, 32'h0, 1'b1),
        write_step(12'h018, 32'h11),
        read_step(12'h018, 32'h11),
        write_step(12'h308, 32'h1, 1'b1),
        write_step(12'h21C, 32'h1, 1'b1),
        read_step(12'h010, 32'h0),
        write_step(12'h018, 32'h0)
    };
    run_burst(steps, "errors", responses);
    $display("back-to-back transfers: done");
  endtask

  // PATTERN_EVICTIONS counts every pulse, back to back included, and clears
  task automatic test_evictions();
    apb_step_t     steps    [$];
    apb_response_t responses[$];
    write_reg(12'h01C, 32'h1);
    cycles(3);
    @(negedge clk_i);
    eviction_i = 1'b1;
    cycles(3);
    eviction_i = 1'b0;
    cycles(2);
    eviction_i = 1'b1;
    @(negedge clk_i);
    eviction_i = 1'b0;
    cycles(3);
    expect_reg(12'h4AC, 32'd4, "PATTERN_EVICTIONS after four pulses");
    expect_reg(12'h4A8, 32'd0, "RELOCATIONS beside the evictions");
    steps = '{
        write_step(12'h01C, 32'h1),
        read_step(12'h4AC, 32'h0),
        read_step(12'h4B0, 32'h0),
        read_step(12'h4C8, 32'h0, 1'b1)
    };
    run_burst(steps, "COUNTER_CLEAR then PATTERN_EVICTIONS", responses);
    $display("pattern evictions: done");
  endtask

  // MOMENTUM_EVICTIONS counts its own pulses beside PATTERN_EVICTIONS
  task automatic test_momentum_evictions();
    apb_step_t     steps    [$];
    apb_response_t responses[$];
    write_reg(12'h01C, 32'h1);
    cycles(3);
    @(negedge clk_i);
    momentum_eviction_i = 1'b1;
    cycles(2);
    momentum_eviction_i = 1'b0;
    eviction_i = 1'b1;
    @(negedge clk_i);
    momentum_eviction_i = 1'b1;
    @(negedge clk_i);
    momentum_eviction_i = 1'b0;
    eviction_i = 1'b0;
    cycles(3);
    expect_reg(12'h4B0, 32'd3, "MOMENTUM_EVICTIONS after three pulses");
    expect_reg(12'h4AC, 32'd2, "PATTERN_EVICTIONS beside the momentum evictions");
    steps = '{
        write_step(12'h01C, 32'h1),
        read_step(12'h4B0, 32'h0),
        write_step(12'h4B0, 32'h1, 1'b1),
        read_step(12'h4C8, 32'h0, 1'b1)
    };
    run_burst(steps, "COUNTER_CLEAR then MOMENTUM_EVICTIONS", responses);
    $display("momentum evictions: done");
  endtask

  // the ignition fields reach the units at the epoch, with their field widths
  task automatic test_momentum_epoch();
    vq_slot_t s;
    accepted_any_i = 1'b1;
    write_reg(12'h114, 32'hFFFF_FF80);
    write_reg(12'h184, 32'hFFFF_FFFF);
    write_reg(12'h188, 32'hABCD_0003);
    write_reg(12'h18C, 32'h1234_0005);
    write_reg(12'h190, 32'd4000);
    expect_reg(12'h114, 32'h0000_0080, "CLASS_ENABLE field");
    expect_reg(12'h184, 32'h3FFF_FFFF, "IGN_NS field");
    expect_reg(12'h188, 32'h0000_0003, "IGN_TICKS field");
    expect_reg(12'h18C, 32'h0000_0005, "IGN_DRIVES field");
    expect_reg(12'h190, 32'd4000, "IGN_MIN");
    write_reg(12'h010, 32'h1);
    while (!commit_pending_o) cycles(1);
    if (cfg_pending_o.class_enable !== 8'h80 || cfg_pending_o.ign_ns !== 30'h3FFF_FFFF ||
        cfg_pending_o.ign_ticks !== 16'd3 || cfg_pending_o.ign_drives !== 16'd5 ||
        cfg_pending_o.ign_min !== 32'd4000) begin
      fail("ignition fields of the pending set differ from the writes");
    end
    expect_reg(12'h284, shadow_model[8'h84], "ACTIVE_IGN_NS before the epoch");
    expect_reg(12'h288, shadow_model[8'h88], "ACTIVE_IGN_TICKS before the epoch");
    expect_reg(12'h28C, shadow_model[8'h8C], "ACTIVE_IGN_DRIVES before the epoch");
    expect_reg(12'h290, shadow_model[8'h90], "ACTIVE_IGN_MIN before the epoch");
    s = '0;
    s.kind = SLOT_EVENT;
    s.epoch = 1'b1;
    send_end_slot(s);
    cycles(1);
    expect_reg(12'h214, 32'h0000_0080, "ACTIVE_CLASS_ENABLE after the epoch");
    expect_reg(12'h284, 32'h3FFF_FFFF, "ACTIVE_IGN_NS after the epoch");
    expect_reg(12'h288, 32'd3, "ACTIVE_IGN_TICKS after the epoch");
    expect_reg(12'h28C, 32'd5, "ACTIVE_IGN_DRIVES after the epoch");
    expect_reg(12'h290, 32'd4000, "ACTIVE_IGN_MIN after the epoch");
    shadow_model[8'h14] = 32'h80;
    shadow_model[8'h84] = 32'h3FFF_FFFF;
    shadow_model[8'h88] = 32'd3;
    shadow_model[8'h8C] = 32'd5;
    shadow_model[8'h90] = 32'd4000;
    check_active("ACTIVE after the ignition epoch");
    $display("momentum epoch: done");
  endtask

  // a read of table 11 is carried and answered like one of table 10
  task automatic test_momentum_table();
    vq_tbl_resp_t         responses[$];
    vq_tbl_resp_t         r;
    logic         [255:0] expected;
    logic         [ 31:0] data;
    cmd_ready_i = 1'b1;
    write_reg(12'h304, 32'd63);
    write_reg(12'h310, 32'h0000_0102);
    write_reg(12'h300, 32'h0000_00B3);
    expect_reg(12'h300, 32'h0000_00B3, "TBL_CTRL with table 11");
    cycles(1);
    if (cmd_o.op != CMD_TABLE_READ || cmd_o.table_id != TBL_MOMENTUM || cmd_o.index != 32'd63 ||
        cmd_o.data[31:0] != 32'h0000_0102) begin
      fail("table 11 command fields differ from the registers");
    end
    r.valid = 1'b1;
    for (int i = 0; i < 8; i++) begin
      r.data[32*i+:32] = $urandom;
    end
    expected = r.data;
    responses.push_back(r);
    finish_command(responses);
    cycles(CMD_TAIL_CYCLES + 2);
    expect_reg(12'h320, 32'h2, "TBL_STATUS after a table 11 read");
    for (int i = 0; i < 8; i++) begin
      read_reg(12'h340 + 12'(4 * i), data);
      if (data !== expected[32*i+:32]) begin
        fail($sformatf("TBL_RDATA%0d of table 11 reads %08h, want %08h", i, data,
                       expected[32*i+:32]));
      end
    end
    cmd_ready_i = 1'b0;
    $display("momentum table read: done");
  endtask

  // the throttle registers reach the units at the epoch, with their field widths
  task automatic test_throttle_epoch();
    vq_slot_t s;
    accepted_any_i = 1'b1;
    write_reg(12'h194, 32'hFFFF_FFEE);
    write_reg(12'h198, 32'hFFFF_FF5A);
    write_reg(12'h19C, 32'd3_600_000_000);
    write_reg(12'h1A0, 32'd250_000);
    write_reg(12'h1A4, 32'hFFFF_FFFF);
    write_reg(12'h1A8, 32'h0001_2345);
    write_reg(12'h1AC, 32'd7);
    expect_reg(12'h194, 32'h0000_0020, "THR_CTRL fields");
    expect_reg(12'h198, 32'h0000_005A, "THR_CLASS field");
    expect_reg(12'h1A4, 32'h0000_3FFF, "THR_CAP1 field");
    expect_reg(12'h1A8, 32'h0000_2345, "THR_CAP2 field");
    write_reg(12'h010, 32'h1);
    while (!commit_pending_o) cycles(1);
    if (cfg_pending_o.thr_enable !== 1'b0 || cfg_pending_o.thr_max_level !== 2'd2 ||
        cfg_pending_o.thr_class !== 8'h5A || cfg_pending_o.thr_duration_us !== 32'd3_600_000_000 ||
        cfg_pending_o.thr_hold_us !== 32'd250_000 || cfg_pending_o.thr_cap[0] !== 14'h3FFF ||
        cfg_pending_o.thr_cap[1] !== 14'h2345 || cfg_pending_o.thr_cap[2] !== 14'd7) begin
      fail("throttle fields of the pending set differ from the writes");
    end
    expect_reg(12'h294, shadow_model[8'h94], "ACTIVE_THR_CTRL before the epoch");
    s = '0;
    s.kind = SLOT_EVENT;
    s.epoch = 1'b1;
    send_end_slot(s);
    cycles(1);
    shadow_model[8'h94] = 32'h20;
    shadow_model[8'h98] = 32'h5A;
    shadow_model[8'h9C] = 32'd3_600_000_000;
    shadow_model[8'hA0] = 32'd250_000;
    shadow_model[8'hA4] = 32'h3FFF;
    shadow_model[8'hA8] = 32'h2345;
    shadow_model[8'hAC] = 32'd7;
    check_active("ACTIVE after the throttle epoch");
    // the enable bit alone
    write_reg(12'h194, 32'h0000_0001);
    write_reg(12'h010, 32'h1);
    while (!commit_pending_o) cycles(1);
    if (cfg_pending_o.thr_enable !== 1'b1 || cfg_pending_o.thr_max_level !== 2'd0) begin
      fail("THR_CTRL enable bit of the pending set");
    end
    send_end_slot(s);
    cycles(1);
    shadow_model[8'h94] = 32'h1;
    check_active("ACTIVE after the throttle enable");
    $display("throttle epoch: done");
  endtask

  // one command through offer, slot and the controller's done pulse
  task automatic start_command(input logic [31:0] ctrl, input logic [31:0] index,
                               input logic [127:0] data);
    write_reg(12'h304, index);
    for (int i = 0; i < 4; i++) write_reg(12'h310 + 12'(4 * i), data[32*i+:32]);
    write_reg(12'h300, ctrl);
  endtask

  task automatic take_command(input string what);
    int waited;
    waited = 0;
    while (!cmd_valid_o) begin
      cycles(1);
      if (++waited > 20) begin
        fail({what, ": not offered"});
        return;
      end
    end
    @(negedge clk_i);
    cmd_ready_i = 1'b1;
    @(negedge clk_i);
    cmd_ready_i = 1'b0;
  endtask

  task automatic wait_done(input string what);
    logic [31:0] data;
    int          waited;
    waited = 0;
    do begin
      read_reg(12'h320, data);
      waited++;
    end while (data[0] && waited < 40);
    if (data !== 32'h2) fail($sformatf("%s: TBL_STATUS %08h, want done", what, data));
  endtask

  // throttle set, release-all and refresh, and a read of table 12
  task automatic test_throttle_commands();
    vq_tbl_resp_t         responses[$];
    vq_tbl_resp_t         r;
    logic         [127:0] data;
    logic         [ 31:0] word;
    cmd_ready_i = 1'b0;
    release_ready_i = 1'b1;

    // a set carries its fields, and TBL_STATUS stays busy until the
    // controller has passed it, however long after the tail
    data = {32'd0, 32'd500, 32'd60_000_000, 32'd2};
    start_command(32'h0000_00C5, 32'd77, data);
    expect_reg(12'h300, 32'h0000_00C5, "TBL_CTRL of a throttle set");
    take_command("throttle set");
    if (cmd_o.op != CMD_THR_SET || cmd_o.table_id != TBL_THROTTLE || cmd_o.index != 32'd77 ||
        cmd_o.data != data) begin
      fail("throttle set fields differ from the registers");
    end
    thr_done_manual = 1'b1;
    finish_command(responses);
    cycles(CMD_TAIL_CYCLES + 20);
    expect_reg(12'h320, 32'h1, "TBL_STATUS before the controller passes the set");
    expect_reg(12'h00C, 32'h5, "STATUS before the controller passes the set");
    write_reg(12'h300, 32'h0000_00C7, 1'b1);
    controller_done();
    thr_done_manual = 1'b0;
    expect_reg(12'h320, 32'h2, "TBL_STATUS after the controller passed the set");

    // a done pulse ahead of the tail's end completes the command with the tail
    start_command(32'h0000_0007, 32'd0, '0);
    take_command("throttle refresh");
    if (cmd_o.op != CMD_THR_REFRESH) fail("throttle refresh op");
    thr_done_manual = 1'b1;
    finish_command(responses);
    controller_done();
    thr_done_manual = 1'b0;
    cycles(CMD_TAIL_CYCLES - 4);
    expect_reg(12'h320, 32'h1, "TBL_STATUS in the tail after the controller's pulse");
    wait_done("throttle refresh");

    // a release-all is held until release_ready_i, and other commands are not
    release_ready_i = 1'b0;
    start_command(32'h0000_0006, 32'd0, '0);
    cycles(10);
    if (cmd_valid_o) fail("release-all offered before release_ready_i");
    expect_reg(12'h320, 32'h1, "TBL_STATUS while the release-all waits");
    @(negedge clk_i);
    release_ready_i = 1'b1;
    take_command("throttle release-all");
    if (cmd_o.op != CMD_THR_RELEASE) fail("throttle release-all op");
    finish_command(responses);
    wait_done("throttle release-all");

    release_ready_i = 1'b0;
    start_command(32'h0000_0007, 32'd0, '0);
    cycles(1);
    if (!cmd_valid_o) fail("refresh held by release_ready_i");
    take_command("refresh while no release-all may go");
    finish_command(responses);
    wait_done("refresh while no release-all may go");
    start_command(32'h0000_00C5, 32'd5, '0);
    cycles(1);
    if (!cmd_valid_o) fail("set held by release_ready_i");
    take_command("set while no release-all may go");
    finish_command(responses);
    wait_done("set while no release-all may go");
    resync_ready_i = 1'b0;
    release_ready_i = 1'b1;
    start_command(32'h0000_0006, 32'd0, '0);
    cycles(1);
    if (!cmd_valid_o) fail("release-all held by resync_ready_i");
    take_command("release-all while no resync may go");
    finish_command(responses);
    wait_done("release-all while no resync may go");
    resync_ready_i = 1'b1;

    // a table 12 read takes the controller's response
    start_command(32'h0000_00C3, 32'd200, '0);
    take_command("throttle table read");
    if (cmd_o.op != CMD_TABLE_READ || cmd_o.table_id != TBL_THROTTLE || cmd_o.index != 32'd200) begin
      fail("table 12 read fields");
    end
    r = '0;
    r.valid = 1'b1;
    r.data[1:0] = 2'd3;
    r.data[2] = 1'b1;
    r.data[15:8] = 8'h91;
    r.data[127:64] = {$urandom, $urandom};
    r.data[191:128] = {$urandom, $urandom};
    responses.push_back(r);
    finish_command(responses);
    wait_done("throttle table read");
    for (int i = 0; i < 8; i++) begin
      read_reg(12'h340 + 12'(4 * i), word);
      if (word !== r.data[32*i+:32]) begin
        fail($sformatf("TBL_RDATA%0d of table 12 reads %08h, want %08h", i, word,
                       r.data[32*i+:32]));
      end
    end
    release_ready_i = 1'b1;
    $display("throttle commands: done");
  endtask

  // pready low in reset, a full access in the first cycle after it, and reset in mid-command
  task automatic test_reset();
    logic [31:0] data;
    logic        err;
    int          waits;
    accepted_any_i = 1'b1;
    write_reg(12'h100, 32'h1234);
    write_reg(12'h010, 32'h1);
    write_reg(12'h304, 32'h9);
    cmd_ready_i = 1'b0;
    write_reg(12'h300, 32'h3);
    write_reg(12'h008, 32'h3);
    @(negedge clk_i);
    rst_ni = 1'b0;
    accepted_any_i = 1'b0;
    init_done_i = 1'b0;
    drive_setup(1'b0, 12'h000, '0);
    @(negedge clk_i);
    penable_i = 1'b1;
    repeat (5) begin
      @(posedge clk_i);
      if (pready_o !== 1'b0) fail("pready_o high in reset");
      if (cmd_valid_o !== 1'b0 || commit_pending_o !== 1'b0 || irq_o !== 1'b0) begin
        fail("control output high in reset");
      end
    end
    @(negedge clk_i);
    release_bus();
    rst_ni = 1'b1;
    // setup phase in the first cycle after reset
    drive_setup(1'b0, 12'h000, '0);
    @(negedge clk_i);
    complete_access(data, err, waits);
    release_bus();
    if (waits != 0) fail("no zero-wait access in the first cycles after reset");
    if (data !== 32'h5651_5344 || err) fail("ID read after reset");
    foreach (regs[i]) begin
      if (regs[i].kind != T_WO && regs[i].addr != 12'h00C) begin
        expect_reg(regs[i].addr, regs[i].reset, {"after reset ", regs[i].name});
      end
    end
    if (cmd_valid_o || port0_cfg_o.enable) fail("command or port enable survived reset");
    expect_reg(12'h00C, 32'h0, "STATUS after reset");
    $display("reset: done");
  endtask

  typedef enum int {
    SETUP_BEFORE_RESET,
    SETUP_IN_RESET,
    SETUP_AFTER_RESET
  } reset_setup_e;

  // One transfer around a core reset. A transfer whose access phase is held
  // across the reset completes in the second cycle after it, and one whose
  // setup phase is the first cycle after it has no wait state.
  task automatic access_around_reset(input bit write, input logic [11:0] addr,
                                     input logic [31:0] wdata, input reset_setup_e setup,
                                     output logic [31:0] rdata, input string what);
    logic err;
    int   waits;
    int   want_waits;
    @(negedge clk_i);
    unique case (setup)
      SETUP_BEFORE_RESET: begin
        drive_setup(write, addr, wdata);
        @(negedge clk_i);
        rst_ni = 1'b0;
        penable_i = 1'b1;
        cycles(3);
      end
      SETUP_IN_RESET: begin
        rst_ni = 1'b0;
        @(negedge clk_i);
        drive_setup(write, addr, wdata);
        @(negedge clk_i);
        penable_i = 1'b1;
        cycles(2);
      end
      default: begin
        rst_ni = 1'b0;
        cycles(3);
        drive_setup(write, addr, wdata);
      end
    endcase
    rst_ni = 1'b1;
    want_waits = 1;
    if (setup == SETUP_AFTER_RESET) begin
      want_waits = 0;
      @(negedge clk_i);
    end
    complete_access(rdata, err, waits);
    release_bus();
    if (waits != want_waits) begin
      fail($sformatf("%s: %0d wait states after reset, want %0d", what, waits, want_waits));
    end
    if (err) fail({what, ": pslverr"});
  endtask

  // reads with the setup phase before, in and after reset
  task automatic test_access_across_reset();
    logic [31:0] data;
    access_around_reset(1'b0, 12'h004, '0, SETUP_BEFORE_RESET, data, "read held across reset");
    if (data !== VERSION) fail("held access read wrong data after reset");
    access_around_reset(1'b0, 12'h004, '0, SETUP_IN_RESET, data, "read set up in reset");
    if (data !== VERSION) fail("read set up in reset returned wrong data");
    access_around_reset(1'b0, 12'h000, '0, SETUP_AFTER_RESET, data, "read set up after reset");
    if (data !== 32'h5651_5344) fail("read set up after reset returned wrong data");
    $display("access held across reset: done");
  endtask

  // writes with the setup phase before, in and after reset
  task automatic test_write_across_reset();
    logic [31:0] unused;
    access_around_reset(1'b1, 12'h018, 32'hFFFF_FF33, SETUP_BEFORE_RESET, unused,
                        "write held across reset");
    expect_reg(12'h018, 32'h33, "IRQ_ENABLE written with its access phase across reset");
    access_around_reset(1'b1, 12'h018, 32'hFFFF_FF55, SETUP_IN_RESET, unused,
                        "write set up in reset");
    expect_reg(12'h018, 32'h55, "IRQ_ENABLE written with its setup phase in reset");
    access_around_reset(1'b1, 12'h018, 32'h0000_002A, SETUP_AFTER_RESET, unused,
                        "write in the first cycle after reset");
    expect_reg(12'h018, 32'h2A, "IRQ_ENABLE written in the first cycle after reset");
    $display("writes across reset: done");
  endtask

  int loads_at_boot;

  initial begin
    // reset is asserted by an edge, so that every simulator applies it
    rst_ni = 1'b1;
    rst_ni <= 1'b0;
    psel_i = 1'b0;
    penable_i = 1'b0;
    pwrite_i = 1'b0;
    paddr_i = '0;
    pwdata_i = '0;
    pstrb_i = '0;
    pprot_i = '0;
    accepted_any_i = 1'b0;
    cmd_ready_i = 1'b0;
    resync_ready_i = 1'b1;
    tbl_resp_i = '0;
    end_slot_i = '0;
    init_done_i = 1'b0;
    {thr_taken_i, thr_deferred_i, thr_software_i, thr_release_i, thr_raise_i,
     momentum_eviction_i, eviction_i, relocation_i, suspect_i, crossed_i, agg_overflow_i,
     overflow_full_i, stats_dropped_i, alert_dropped_i, suppressed_rate_i, suppressed_symbol_i,
     alert_i, gap_i} = '0;
    release_ready_i = 1'b1;
    thr_done_manual = 1'b0;
    stash_full_i = 1'b0;
    port0_count_inc_i = '0;
    port1_count_inc_i = '0;
    traffic_on = 1'b0;
    traffic_was_on = 1'b0;
    load_pulses = 0;
    define_map();

    cycles(3);
    rst_ni = 1'b1;
    cycles(SETTLE_CYCLES + 3);
    if (load_pulses != 1) fail($sformatf("%0d load pulses after reset, want 1", load_pulses));
    test_reset_values();
    init_done_i = 1'b1;
    expect_reg(12'h00C, 32'h1, "STATUS with initialization done");
    test_access_types();
    test_ctrl_and_ports();
    test_direct_commit();
    test_epoch_commit();
    test_epoch_read_cycle();
    test_commands();
    test_pattern_epoch();
    test_momentum_epoch();
    test_momentum_table();
    test_throttle_epoch();
    test_throttle_commands();
    test_counters();
    test_evictions();
    test_momentum_evictions();
    test_interrupts();
    test_back_to_back();
    test_reset();
    test_access_across_reset();
    test_write_across_reset();
    if (errors == 0) begin
      $display("PASS tb_csr");
    end else begin
      $fatal(1, "FAIL tb_csr: %0d errors", errors);
    end
    $finish;
  end

endmodule
