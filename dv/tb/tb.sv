`timescale 1ps / 1ps

module tb;
  import vq_pkg::*;

  localparam int unsigned CORE_PERIOD_PS = 1739;
  localparam int unsigned CORE_HIGH_PS = 869;
  localparam int unsigned CORE_LOW_PS = CORE_PERIOD_PS - CORE_HIGH_PS;
  localparam int unsigned MAC_HALF_PS = 1280;
  localparam int unsigned MAC1_PHASE_PS = 731;
  localparam int unsigned RESET_OFFSET_PS = 300;
  localparam longint START_NOTICE_PS = 4 * 2 * MAC_HALF_PS;
  localparam int unsigned POWER_ON_CYCLES = 16;
  localparam longint QUIET_CYCLES = 500;
  localparam int unsigned POLL_LIMIT = 200000;
  localparam longint MATCH_WINDOW = 4000;
  localparam longint DEFAULT_WATCHDOG = 4000000;
  localparam longint GATEWAY_QUIET = 2 * vq_cfg_pkg::PARTICIPANTS + QUIET_CYCLES;
  localparam int unsigned ADDR_W = 12;
  localparam int unsigned DATA_W = 32;
  localparam int unsigned BEAT_W = 64;
  localparam int unsigned KEEP_W = 8;
  localparam int unsigned PORTS = 2;
  localparam int unsigned MAX_PAYLOAD = 1472;
  localparam int unsigned FRAME_MESSAGES = MAX_PAYLOAD / MSG_BYTES;

  // clocks and resets
  logic clk;
  logic rst_n;
  logic [63:0] cycle;
  logic [TIME_W-1:0] time_ns;
  logic [TIME_W-1:0] time_previous;
  logic [TIME_W-1:0] time_base;
  logic [63:0] time_cycle;

  logic monitor_clk;
  logic monitor_on;

  // With +core_clock_late=N the core clock is stopped at power-on and starts
  // N cycles after the core reset is asserted, as before a PLL locks.
  initial begin
    int unsigned late_cycles;
    longint      start_ps;
    clk = 1'b0;
    monitor_clk = 1'b0;
    if ($value$plusargs("core_clock_late=%d", late_cycles)) begin
      start_ps = longint'(late_cycles) * CORE_PERIOD_PS;
      if ($test$plusargs("random_start")) begin
        start_ps += RESET_OFFSET_PS;
      end
      #(start_ps);
    end
    #(CORE_LOW_PS);
    forever begin
      clk = 1'b1;
      monitor_clk = monitor_on;
      #(CORE_HIGH_PS);
      clk = 1'b0;
      monitor_clk = 1'b0;
      #(CORE_LOW_PS);
    end
  end

  // A design started from random state (+random_start) applies an
  // asynchronous reset whose net starts low only at the first clock edge,
  // where the hardware clears its flops at once. Each reset then falls from
  // high at power-on, and the bus models and the merge monitor start at the
  // second core clock edge.
  initial begin
    monitor_on = !$test$plusargs("random_start");
    if (!monitor_on) begin
      @(posedge clk);
      @(negedge clk);
      monitor_on = 1'b1;
    end
  end

  // The reset synchronizers of a design started from random state are set
  // released at time zero, so that each reset net inside the design also
  // falls from high when its input is asserted. A synchronizer whose last
  // stage starts low would otherwise hold its flops' reset low without an
  // edge, and with a late clock they would keep random values until the
  // release edge. The hardware clears them as soon as the input falls. A
  // netlist keeps none of these scopes, and its tests start from reset.
`ifndef VQ_NETLIST
  initial begin
    if ($test$plusargs("random_start")) begin
      u_dut.u_core_reset.chain_q = '1;
      u_dut.u_mac0_reset.chain_q = '1;
      u_dut.u_mac1_reset.chain_q = '1;
      u_dut.u_port0.u_ptr_rst_sync.chain_q = '1;
      u_dut.u_port1.u_ptr_rst_sync.chain_q = '1;
    end
  end
`endif

  // the cycle number changes on the falling edge, so every process reads the
  // same number at a rising edge
  initial begin
    cycle = '0;
    time_ns = '0;
    time_previous = '0;
    time_base = '0;
    time_cycle = '0;
  end

  always @(negedge clk) begin
    time_previous <= time_ns;
    time_ns <= time_base + ((cycle + 1 - time_cycle) * CORE_PERIOD_PS) / 1000;
    cycle <= cycle + 1;
  end

  // design
  logic        mac0_clk;
  logic        mac0_rst_n;
  logic [BEAT_W-1:0] mac0_tdata;
  logic [KEEP_W-1:0] mac0_tkeep;
  logic        mac0_tlast;
  logic        mac0_tuser;
  logic        mac0_tvalid;
  logic        mac0_tready;
  logic        mac1_clk;
  logic        mac1_rst_n;
  logic [BEAT_W-1:0] mac1_tdata;
  logic [KEEP_W-1:0] mac1_tkeep;
  logic        mac1_tlast;
  logic        mac1_tuser;
  logic        mac1_tvalid;
  logic        mac1_tready;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [ADDR_W-1:0] paddr;
  logic [DATA_W-1:0] pwdata;
  logic [3:0]  pstrb;
  logic [2:0]  pprot;
  logic [DATA_W-1:0] prdata;
  logic        pready;
  logic        pslverr;
  logic [BEAT_W-1:0] dma_tdata;
  logic [KEEP_W-1:0] dma_tkeep;
  logic        dma_tlast;
  logic        dma_tvalid;
  logic        dma_tready;
  logic [BEAT_W-1:0] thr_tdata;
  logic        thr_tvalid;
  logic        thr_tlast;
  logic        thr_tready;
  logic        irq;

  vq_top u_dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .time_ns_i    (time_ns),
    .mac0_clk_i   (mac0_clk),
    .mac0_rst_ni  (mac0_rst_n),
    .mac0_tdata_i (mac0_tdata),
    .mac0_tkeep_i (mac0_tkeep),
    .mac0_tlast_i (mac0_tlast),
    .mac0_tuser_i (mac0_tuser),
    .mac0_tvalid_i(mac0_tvalid),
    .mac0_tready_o(mac0_tready),
    .mac1_clk_i   (mac1_clk),
    .mac1_rst_ni  (mac1_rst_n),
    .mac1_tdata_i (mac1_tdata),
    .mac1_tkeep_i (mac1_tkeep),
    .mac1_tlast_i (mac1_tlast),
    .mac1_tuser_i (mac1_tuser),
    .mac1_tvalid_i(mac1_tvalid),
    .mac1_tready_o(mac1_tready),
    .psel_i       (psel),
    .penable_i    (penable),
    .pwrite_i     (pwrite),
    .paddr_i      (paddr),
    .pwdata_i     (pwdata),
    .pstrb_i      (pstrb),
    .pprot_i      (pprot),
    .prdata_o     (prdata),
    .pready_o     (pready),
    .pslverr_o    (pslverr),
    .dma_tdata_o  (dma_tdata),
    .dma_tkeep_o  (dma_tkeep),
    .dma_tlast_o  (dma_tlast),
    .dma_tvalid_o (dma_tvalid),
    .dma_tready_i (dma_tready),
    .thr_tdata_o  (thr_tdata),
    .thr_tvalid_o (thr_tvalid),
    .thr_tlast_o  (thr_tlast),
    .thr_tready_i (thr_tready),
    .irq_o        (irq)
  );

  // bus-functional models
  vq_tb_mac #(
    .PORT              (0),
    .HALF_PERIOD_PS    (MAC_HALF_PS),
    .PHASE_PS          (0),
    .CORE_FIRST_EDGE_PS(CORE_LOW_PS),
    .CORE_PERIOD_PS    (CORE_PERIOD_PS)
  ) u_mac0 (
    .clk_o   (mac0_clk),
    .rst_no  (mac0_rst_n),
    .tdata_o (mac0_tdata),
    .tkeep_o (mac0_tkeep),
    .tlast_o (mac0_tlast),
    .tuser_o (mac0_tuser),
    .tvalid_o(mac0_tvalid),
    .tready_i(mac0_tready)
  );

  vq_tb_mac #(
    .PORT              (1),
    .HALF_PERIOD_PS    (MAC_HALF_PS),
    .PHASE_PS          (MAC1_PHASE_PS),
    .CORE_FIRST_EDGE_PS(CORE_LOW_PS),
    .CORE_PERIOD_PS    (CORE_PERIOD_PS)
  ) u_mac1 (
    .clk_o   (mac1_clk),
    .rst_no  (mac1_rst_n),
    .tdata_o (mac1_tdata),
    .tkeep_o (mac1_tkeep),
    .tlast_o (mac1_tlast),
    .tuser_o (mac1_tuser),
    .tvalid_o(mac1_tvalid),
    .tready_i(mac1_tready)
  );

  vq_tb_apb u_apb (
    .clk_i    (monitor_clk),
    .rst_ni   (rst_n),
    .cycle_i  (cycle),
    .irq_i    (irq),
    .psel_o   (psel),
    .penable_o(penable),
    .pwrite_o (pwrite),
    .paddr_o  (paddr),
    .pwdata_o (pwdata),
    .pstrb_o  (pstrb),
    .pprot_o  (pprot),
    .prdata_i (prdata),
    .pready_i (pready),
    .pslverr_i(pslverr)
  );

  vq_tb_dma u_dma (
    .clk_i   (monitor_clk),
    .rst_ni  (rst_n),
    .cycle_i (cycle),
    .tdata_i (dma_tdata),
    .tkeep_i (dma_tkeep),
    .tlast_i (dma_tlast),
    .tvalid_i(dma_tvalid),
    .tready_o(dma_tready)
  );

  vq_tb_gateway #(
    .ENTRIES(vq_cfg_pkg::PARTICIPANTS)
  ) u_gateway (
    .clk_i   (monitor_clk),
    .rst_ni  (rst_n),
    .cycle_i (cycle),
    .tdata_i (thr_tdata),
    .tlast_i (thr_tlast),
    .tvalid_i(thr_tvalid),
    .tready_o(thr_tready)
  );

  // logs and options
  string  dir;
  int     merge_fd;
  int     lat_fd;
  int     arrival_fd;
  longint watchdog_cycles;
  bit     lossless;

  initial begin
    if (!$value$plusargs("dir=%s", dir)) begin
      $fatal(1, "tb: +dir=DIR is required");
    end
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) begin
      watchdog_cycles = DEFAULT_WATCHDOG;
    end
    lossless = $test$plusargs("lossless");
    merge_fd = $fopen({dir, "/merge.log"}, "w");
    lat_fd = $fopen({dir, "/lat.log"}, "w");
    arrival_fd = $fopen({dir, "/arrival.log"}, "w");
    if (merge_fd == 0 || lat_fd == 0 || arrival_fd == 0) begin
      $fatal(1, "tb: cannot write the logs in %s", dir);
    end
    u_mac0.open_log(dir);
    u_mac1.open_log(dir);
    u_apb.open_log(dir);
    u_dma.open_log(dir);
    u_gateway.open_log(dir);
  end

  // watchdog
  always @(posedge clk) begin
    if (longint'(cycle) >= watchdog_cycles) begin
      $fatal(1, "tb: watchdog expired at cycle %0d", cycle);
    end
    if (rst_n === 1'b1 && $isunknown(irq)) begin
      $error("tb: interrupt unknown at cycle %0d", cycle);
    end
  end

  // merge output and apb write monitor
  typedef struct {
    logic [7:0]  session;
    logic [31:0] seq;
    longint      merge_cycle;
    longint      start_cycle;
    logic        port;
    int unsigned position;
  } vq_merged_t;

  vq_merged_t  merged[$];
  longint      last_merge;
  int unsigned slots_seen[PORTS];
  logic [31:0] next_seq[64];
  bit          seq_known[64];

  initial begin
    last_merge = 0;
    slots_seen = '{default: 0};
    seq_known = '{default: 1'b0};
  end

  function automatic string encode_msg(input vq_msg_t msg);
    logic [MSG_BITS-1:0] bytes;
    bytes = '0;
    bytes[MSG_BITS-1 -: 8] = {msg.msg_type, 2'b00, msg.retrans, msg.side};
    bytes[MSG_BITS-9 -: 8] = msg.session;
    bytes[MSG_BITS-17 -: 16] = msg.participant;
    bytes[MSG_BITS-33 -: 16] = msg.symbol;
    bytes[MSG_BITS-49 -: 32] = msg.seq;
    bytes[MSG_BITS-81 -: 32] = msg.order_id;
    bytes[MSG_BITS-113 -: 32] = msg.price;
    bytes[MSG_BITS-145 -: 32] = msg.qty;
    bytes[MSG_BITS-177 -: 64] = msg.timestamp;
    return $sformatf("%h", bytes);
  endfunction

  // messages whose alert cannot be due any more, where an alert may wait in a
  // fully stalled sink for as long as the stall lasts
  function automatic bit stale_merge(input longint merge_cycle);
    longint stall;
    stall = u_dma.last_full_stall;
    return merge_cycle + MATCH_WINDOW < longint'(cycle) &&
           (merge_cycle > stall || stall + MATCH_WINDOW < longint'(cycle));
  endfunction

  function automatic void note_event(input logic port, input vq_msg_t msg);
    vq_merged_t entry;
    bit found;
    entry.session = msg.session;
    entry.seq = msg.seq;
    entry.merge_cycle = longint'(cycle);
    entry.start_cycle = 0;
    entry.port = port;
    if (port == 1'b0) begin
      found = u_mac0.take_start(entry.session, entry.seq, entry.start_cycle, entry.position);
    end else begin
      found = u_mac1.take_start(entry.session, entry.seq, entry.start_cycle, entry.position);
    end
    if (found) begin
      $fdisplay(arrival_fd, "%h %h", cycle, entry.start_cycle);
    end

    // a heartbeat shares its number with the next message and raises no alert
    if (found && msg.msg_type != MSG_HEARTBEAT) begin
      merged.push_back(entry);
    end
    while (merged.size() != 0 && stale_merge(merged[0].merge_cycle)) begin
      void'(merged.pop_front());
    end
  endfunction

  // a session carried on one port in order, as lossless tests send it
  function automatic void check_order(input vq_msg_t msg);
    int unsigned session;
    session = int'(msg.session[5:0]);
    if (msg.msg_type == MSG_HEARTBEAT) begin
      return;
    end
    if (seq_known[session] && msg.seq != next_seq[session]) begin
      $error("tb: session %0d sequence %0d left the merge where %0d was due, cycle %0d",
             session, msg.seq, next_seq[session], cycle);
    end
    seq_known[session] = 1'b1;
    next_seq[session] = msg.seq + 1;
  endfunction

  always @(posedge monitor_clk) begin
    vq_slot_t slot;
    bit crc_ok;

    if (rst_n === 1'b1 && u_dut.merge_valid === 1'b1) begin
      slot = u_dut.merge_slot;
      last_merge = longint'(cycle);
      case (slot.kind)
        SLOT_EVENT: begin
          crc_ok = (slot.cause != CAUSE_CRC);
          if (slot.stream_time != time_ns && slot.stream_time != time_previous) begin
            $error("tb: slot time %h is not the time input %h near cycle %0d",
                   slot.stream_time, time_ns, cycle);
          end
          $fdisplay(merge_fd, "E %h %0d %h %h %s %0d", cycle, slot.port, slot.index,
                    slot.stream_time, encode_msg(slot.msg), crc_ok);
          slots_seen[slot.port]++;
          if (crc_ok) begin
            note_event(slot.port, slot.msg);
          end
          if (lossless) begin
            check_order(slot.msg);
          end
        end
        SLOT_COMMAND: begin
          $fdisplay(merge_fd, "C %h %0d %0d %h %h", cycle, slot.cmd.op, slot.cmd.table_id,
                    slot.cmd.index, slot.cmd.data);
        end
        default: begin
          $error("tb: merge slot of kind %0d at cycle %0d", slot.kind, cycle);
        end
      endcase
    end

    if (psel === 1'b1 && penable === 1'b1 && pready === 1'b1 && pwrite === 1'b1) begin
      $fdisplay(merge_fd, "A %h %h %h", cycle, paddr, pwdata);
    end
  end

  // alerts by the position of their message in its frame
  covergroup cg_alert_position with function sample (int unsigned port, int unsigned position);
    c_port : coverpoint port {bins port[] = {[0 : PORTS - 1]};}
    c_position : coverpoint position {bins position[] = {[0 : FRAME_MESSAGES - 1]};}
    c_alert_frame_position : cross c_port, c_position;
  endgroup

  cg_alert_position alert_position = new();

  // alert latency
  always @(posedge clk) begin
    longint first_cycle;
    logic [7:0] session;
    logic [31:0] seq;
    bit found;
    longint start;

    while (u_dma.take_alert(first_cycle, session, seq)) begin
      found = 1'b0;
      start = 0;
      for (int i = 0; i < merged.size(); i++) begin
        if (merged[i].session == session && merged[i].seq == seq &&
            (merged[i].merge_cycle + MATCH_WINDOW >= first_cycle ||
             merged[i].merge_cycle <= u_dma.last_full_stall)) begin
          start = merged[i].start_cycle;
          alert_position.sample(merged[i].port, merged[i].position);
          merged.delete(i);
          found = 1'b1;
          break;
        end
      end
      if (!found) begin
        $error("tb: alert for session %0d sequence %0d matches no message at the merge",
               session, seq);
      end else if (start > u_dma.last_full_stall) begin
        // an alert that met a fully stalled sink has no latency bound
        $fdisplay(lat_fd, "L %h %h %h", session, seq, first_cycle - start);
      end
    end
  end

  // script
  // the log line follows every slot of the cycle in which the reset is asserted
  task automatic core_reset(input int unsigned cycles);
    #(RESET_OFFSET_PS);
    hold_core_reset(cycles);
  endtask

  // the core reset placed lead_ps before the mac edge that takes the last beat
  // of the frame that the port sends now or next, or after it for a negative lead
  task automatic core_reset_at_end(input int unsigned port, input longint lead_ps,
                                   input int unsigned cycles);
    longint fall_ps;
    if (port == 0) begin
      wait (u_mac0.end_due);
      fall_ps = u_mac0.end_due_ps - lead_ps;
      u_mac0.end_watched = 1'b1;
    end else begin
      wait (u_mac1.end_due);
      fall_ps = u_mac1.end_due_ps - lead_ps;
      u_mac1.end_watched = 1'b1;
    end
    if (fall_ps < longint'($time)) begin
      $fatal(1, "tb: core reset due at %0d ps on port %0d, already past at %0d ps", fall_ps, port,
             $time);
    end
    #(fall_ps - longint'($time));
    hold_core_reset(cycles);
  endtask

  // the core reset placed lead_ps before the mac edge that takes the first beat
  // of the frame that the port sends next, or after it for a negative lead; the
  // port holds that frame until the first of its edges at least four mac cycles
  // and the lead ahead
  task automatic core_reset_at_start(input int unsigned port, input longint lead_ps,
                                     input int unsigned cycles);
    longint start_ps;
    longint fall_ps;
    start_ps = longint'($time) + START_NOTICE_PS + ((lead_ps > 0) ? lead_ps : 0);
    if (port == 0) begin
      start_ps = u_mac0.edge_at_or_after(start_ps);
      u_mac0.hold_start(start_ps);
    end else begin
      start_ps = u_mac1.edge_at_or_after(start_ps);
      u_mac1.hold_start(start_ps);
    end
    fall_ps = start_ps - lead_ps;
    #(fall_ps - longint'($time));
    hold_core_reset(cycles);
  endtask

  // assert, release and log, with the cycle of the fall; no slot or write is
  // logged while the reset is held
  task automatic hold_core_reset(input int unsigned cycles);
    longint      fall_ps;
    logic [63:0] fall_cycle;
    rst_n = 1'b0;
    fall_ps = $time;
    fall_cycle = cycle;
    repeat (cycles) begin
      @(posedge clk);
    end
    rst_n <= 1'b1;
    $fdisplay(merge_fd, "R %h core %h %h", fall_cycle, fall_ps, $time);
  endtask

  task automatic drain();
    longint quiet_from;
    while (!(u_mac0.idle() && u_mac1.idle())) begin
      @(posedge clk);
    end
    quiet_from = longint'(cycle);
    forever begin
      @(posedge clk);
      if (longint'(cycle) - later(quiet_from, last_merge) >= QUIET_CYCLES &&
          longint'(cycle) - later(quiet_from, u_dma.last_valid) >= QUIET_CYCLES) begin
        break;
      end
    end
  endtask

  function automatic longint later(input longint a, input longint b);
    return (a > b) ? a : b;
  endfunction

  task automatic finish_test();
    u_gateway.drain(GATEWAY_QUIET);
    if (lossless) begin
      if (u_mac0.messages_sent != slots_seen[0] || u_mac1.messages_sent != slots_seen[1]) begin
        $error("tb: messages sent %0d and %0d, left the merge %0d and %0d",
               u_mac0.messages_sent, u_mac1.messages_sent, slots_seen[0], slots_seen[1]);
      end
    end
    $display("tb: end at cycle %0d, %0d and %0d messages sent, %0d and %0d merged, %0d records",
             cycle, u_mac0.messages_sent, u_mac1.messages_sent, slots_seen[0], slots_seen[1],
             u_dma.records, ", %0d cut by a core reset", u_dma.cut_records);
    $display("tb: %0d throttle commands taken, %0d cycles with a command held", u_gateway.taken,
             u_gateway.stalled_cycles);
    $fclose(merge_fd);
    $fclose(lat_fd);
    $fclose(arrival_fd);
    u_mac0.close_log();
    u_mac1.close_log();
    u_apb.close_log();
    u_dma.close_log();
    u_gateway.close_log();
    $finish;
  endtask

  initial begin : script
    string       line;
    string       command;
    string       name;
    string       domain;
    int          fd;
    int          probe;
    int          line_number;
    int          fields;
    bit          ended;
    int unsigned port;
    int unsigned polls;
    int unsigned count;
    longint      lead;
    int unsigned power_on_cycles;
    logic [63:0] value;
    logic [ADDR_W-1:0] addr;
    logic [DATA_W-1:0] data;
    logic [DATA_W-1:0] mask;

    // power-on reset of all three domains, the core's for +core_reset=N cycles
    if (!$value$plusargs("core_reset=%d", power_on_cycles)) begin
      power_on_cycles = POWER_ON_CYCLES;
    end
    if ($test$plusargs("random_start")) begin
      rst_n = 1'b1;
      #(RESET_OFFSET_PS);
    end
    rst_n = 1'b0;
    fork
      u_mac0.power_on(POWER_ON_CYCLES);
      u_mac1.power_on(POWER_ON_CYCLES);
      if ($test$plusargs("core_clock_late")) begin
        #(longint'(power_on_cycles) * CORE_PERIOD_PS);
        rst_n = 1'b1;
      end else begin
        repeat (power_on_cycles) begin
          @(posedge clk);
        end
        rst_n <= 1'b1;
      end
    join
    @(posedge clk);

    fd = $fopen({dir, "/stim.txt"}, "r");
    if (fd == 0) begin
      $fatal(1, "tb: cannot read %s/stim.txt", dir);
    end
    line_number = 0;
    ended = 1'b0;
    while ($fgets(line, fd) != 0) begin
      line_number++;
      command = "";
      if ($sscanf(line, "%s", command) < 1) begin
        continue;
      end

      case (command)
        "WAIT": begin
          fields = $sscanf(line, "WAIT %h", count);
          if (fields != 1) begin
            $fatal(1, "tb: stim.txt line %0d not parsed: %s", line_number, line);
          end
          repeat (count) begin
            @(posedge clk);
          end
        end

        "APBW": begin
          fields = $sscanf(line, "APBW %h %h", addr, data);
          if (fields != 2) begin
            $fatal(1, "tb: stim.txt line %0d not parsed: %s", line_number, line);
          end
          u_apb.write(addr, data);
        end

        "APBR": begin
          fields = $sscanf(line, "APBR %h", addr);
          if (fields != 1) begin
            $fatal(1, "tb: stim.txt line %0d not parsed: %s", line_number, line);
          end
          u_apb.read(addr, 1'b1, data);
        end

        "APBL": begin
          fields = $sscanf(line, "APBL %h", addr);
          if (fields != 1) begin
            $fatal(1, "tb: stim.txt line %0d not parsed: %s", line_number, line);
          end
          u_apb.read_live(addr);
        end

        "POLL": begin
          fields = $sscanf(line, "POLL %h %h %h", addr, mask, value);
          if (fields != 3) begin
            $fatal(1, "tb: stim.txt line %0d not parsed: %s", line_number, line);
          end
          polls = 0;
          forever begin
            u_apb.read(addr, 1'b0, data);
            if ((data & mask) == value[DATA_W-1:0]) begin
              break;
            end
            polls++;
            if (polls >= POLL_LIMIT) begin
              $fatal(1, "tb: stim.txt line %0d, %h still reads %h", line_number, addr, data);
            end
          end
        end

        "SEND": begin
          fields = $sscanf(line, "SEND %d %s", port, name);
          if (fields != 2 || port >= PORTS) begin
            $fatal(1, "tb: stim.txt line %0d not parsed: %s", line_number, line);
          end
          probe = $fopen({dir, "/", name}, "r");
          if (probe == 0) begin
            $fatal(1, "tb: stim.txt line %0d, no frame file %s", line_number, name);
          end
          $fclose(probe);
          if (port == 0) begin
            u_mac0.queue_file(name);
          end else begin
            u_mac1.queue_file(name);
          end
        end

        "DRAIN": begin
          drain();
        end

        "RESET": begin
          fields = $sscanf(line, "RESET %s %h", domain, count);
          if (fields != 2) begin
            $fatal(1, "tb: stim.txt line %0d not parsed: %s", line_number, line);
          end
          case (domain)
            "core": begin
              core_reset(count);
            end
            "p0": begin
              u_mac0.reset(count);
              @(posedge clk);
            end
            "p1": begin
              u_mac1.reset(count);
              @(posedge clk);
            end
            default: begin
              $fatal(1, "tb: stim.txt line %0d, no domain %s", line_number, domain);
            end
          endcase
        end

        "RESETEND": begin
          fields = $sscanf(line, "RESETEND %d %d %h", port, lead, count);
          if (fields != 3 || port >= PORTS) begin
            $fatal(1, "tb: stim.txt line %0d not parsed: %s", line_number, line);
          end
          core_reset_at_end(port, lead, count);
        end

        "RESETSTART": begin
          fields = $sscanf(line, "RESETSTART %d %d %h", port, lead, count);
          if (fields != 3 || port >= PORTS) begin
            $fatal(1, "tb: stim.txt line %0d not parsed: %s", line_number, line);
          end
          core_reset_at_start(port, lead, count);
        end

        "DMABP": begin
          fields = $sscanf(line, "DMABP %h", count);
          if (fields != 1) begin
            $fatal(1, "tb: stim.txt line %0d not parsed: %s", line_number, line);
          end
          u_dma.set_stall(count);
        end

        "TIME": begin
          fields = $sscanf(line, "TIME %h", value);
          if (fields != 1) begin
            $fatal(1, "tb: stim.txt line %0d not parsed: %s", line_number, line);
          end
          // commands start just after a rising edge, so the next edge sees the value
          time_base = value;
          time_cycle = cycle + 1;
        end

        "END": begin
          ended = 1'b1;
          break;
        end

        default: begin
          $fatal(1, "tb: stim.txt line %0d not parsed: %s", line_number, line);
        end
      endcase
    end
    $fclose(fd);
    if (!ended) begin
      $fatal(1, "tb: stim.txt ends without END");
    end
    finish_test();
  end

endmodule
