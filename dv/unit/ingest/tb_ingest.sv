module tb_ingest;

  import vq_pkg::*;
  import tb_ingest_pkg::*;

  timeunit 1ps; timeprecision 1ps;

  localparam int MAC_HALF = 1280;
  localparam int MAC_PERIOD = 2 * MAC_HALF;
  localparam int CORE_LOW = 870;
  localparam int CORE_HIGH = 869;
  localparam int CORE_PERIOD = CORE_LOW + CORE_HIGH;
  localparam real LATENCY_LIMIT = 12.0;
  localparam int WATCHDOG_MAC_CYCLES = 3_000_000;
  localparam longint RESET_WINDOW = 25 * MAC_PERIOD;
  localparam int DRAIN_MAC_CYCLES = 400;
  localparam int FLUSH_MAC_CYCLES = 100;
  localparam longint INDEX_SLACK = 128;
  localparam int BACKLOG_FRAMES = 33_000;
  localparam int FIFO_DEPTH = vq_cfg_pkg::MSG_FIFO_DEPTH;
  localparam int RUNT_LENGTHS[10] = '{1, 7, 8, 13, 14, 15, 20, 33, 34, 41};

  // frame of the core reset sweep: untagged, 20-byte IPv4 header
  localparam int EOF_PAYLOAD_AT = 42;
  localparam int EOF_MSGS = 4;
  localparam int EOF_BEATS = (EOF_PAYLOAD_AT + 32 * EOF_MSGS + 7) / 8;
  localparam int EOF_HOLD = 16;
  localparam int EOF_STEP = MAC_PERIOD / 20;

  localparam vq_port_cfg_t CFG_RESET = '{
      enable: 1'b1,
      mac_addr: 48'h02_00_5E_10_00_01,
      mac_filter: 1'b1,
      ip_addr: 32'h0A00_0001,
      udp_port: 16'd30001
  };

  // clocks, independent and free running

  logic mac_clk;
  logic clk;

  initial begin
    mac_clk = 1'b0;
    forever #(MAC_HALF) mac_clk = ~mac_clk;
  end

  initial begin
    clk = 1'b0;
    #(411);
    forever begin
      clk = 1'b1;
      #(CORE_HIGH);
      clk = 1'b0;
      #(CORE_LOW);
    end
  end

  initial begin
    repeat (WATCHDOG_MAC_CYCLES) @(posedge mac_clk);
    $fatal(1, "watchdog: test did not finish");
  end

  // device under test

  logic                                 mac_rst_n;
  logic                                 rst_n;
  logic         [           63:0]       tdata;
  logic         [            7:0]       tkeep;
  logic                                 tlast;
  logic                                 tuser;
  logic                                 tvalid;
  logic                                 tready;
  vq_port_cfg_t                         cfg;
  logic                                 core_ready;
  logic                                 msg_valid;
  logic         [           31:0]       msg_index;
  logic         [   MSG_BITS-1:0]       msg_data;
  logic                                 msg_ready;
  logic         [PORT_COUNTS-1:0][15:0] count_inc;

  vq_port dut (
      .mac_clk_i   (mac_clk),
      .mac_rst_ni  (mac_rst_n),
      .mac_tdata_i (tdata),
      .mac_tkeep_i (tkeep),
      .mac_tlast_i (tlast),
      .mac_tuser_i (tuser),
      .mac_tvalid_i(tvalid),
      .mac_tready_o(tready),
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .cfg_i       (cfg),
      .core_ready_i(core_ready),
      .msg_valid_o (msg_valid),
      .msg_index_o (msg_index),
      .msg_data_o  (msg_data),
      .msg_ready_i (msg_ready),
      .count_inc_o (count_inc)
  );

  // scoreboard state

  typedef struct packed {
    logic [MSG_BITS-1:0] data;
    logic [31:0]         frame_id;
    logic [31:0]         last_beat;
    logic [31:0]         index;
    logic [31:0]         epoch;
  } expected_msg_t;

  typedef struct packed {
    logic [PORT_COUNTS-1:0] counts;
    logic [63:0]            eof_time;
    logic                   ended;
    logic                   aborted;
  } frame_rec_t;

  typedef struct packed {
    logic        core;
    logic [63:0] t_assert;
    logic [63:0] t_release;
  } reset_ev_t;

  expected_msg_t expected_q       [          $];
  longint        accept_time      [          $];
  int            frame_base       [          $];
  frame_rec_t    frames           [          $];
  reset_ev_t     resets           [          $];
  longint        index_offset     [          $];
  bit            index_known      [          $];

  int            epoch;
  int unsigned   model_index;
  int unsigned   serial;
  bit            enabled_tb;
  bit            ready_tb;
  int            ready_mode;
  int            errors;

  longint        sums             [PORT_COUNTS];
  int            n_cut;
  int            n_delivered;
  int            n_port_resets;
  int            phase_fid;
  bit            latency_on;
  real           latency_max;
  real           latency_all_max;
  int            n_latency;
  longint        tready_rise;
  logic          tready_d;
  int            post_reset_frame;
  int            frame_msgs       [          $];
  int            frame_got        [          $];
  longint        total            [PORT_COUNTS];
  bit            seen_offset      [        128];
  bit            seen_keep        [          9];

  function automatic void fail(input string msg);
    errors++;
    $error("%s", msg);
  endfunction

  // core side: consumer, counters, message checks

  always @(posedge clk) begin
    case (ready_mode)
      0:       msg_ready <= 1'b1;
      1:       msg_ready <= 1'b0;
      default: msg_ready <= $urandom_range(0, 3) != 0;
    endcase
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < PORT_COUNTS; i++) sums[i] += longint'(count_inc[i]);
      if (msg_valid && msg_ready) deliver();
    end
  end

  task automatic deliver();
    int            pos;
    expected_msg_t e;
    pos = -1;
    for (int i = 0; i < expected_q.size(); i++) begin
      if (expected_q[i].data == msg_data) begin
        pos = i;
        break;
      end
    end
    if (pos < 0) begin
      fail($sformatf("message index %0d matches no expected message", msg_index));
      return;
    end
    repeat (pos) void'(expected_q.pop_front());
    e = expected_q.pop_front();
    n_delivered++;
    frame_got[e.frame_id]++;

    if (!index_known[e.epoch]) begin
      longint offset;
      offset = longint'(msg_index) - longint'(e.index);
      if (offset < -INDEX_SLACK || offset > INDEX_SLACK) begin
        fail($sformatf("index %0d after a core reset, model %0d", msg_index, e.index));
      end
      index_offset[e.epoch] = offset;
      index_known[e.epoch]  = 1'b1;
    end else if (longint'(msg_index) != longint'(e.index) + index_offset[e.epoch]) begin
      fail($sformatf(
           "message index %0d, expected %0d", msg_index, longint'(e.index) + index_offset[e.epoch]
           ));
      // follow the port from here, so that one skip is reported once
      index_offset[e.epoch] = longint'(msg_index) - longint'(e.index);
    end

    if (latency_on) begin
      real    latency;
      int     beat;
      longint t_beat;
      beat   = frame_base[e.frame_id] + int'(e.last_beat);
      t_beat = accept_time[beat];
      latency    = real'($time - t_beat) / real'(CORE_PERIOD);
      n_latency++;
      if (latency > latency_max) latency_max = latency;
      if (latency > LATENCY_LIMIT) fail($sformatf("latency %0.2f core cycles", latency));
    end
  endtask

  // the driver changes the stream on falling edges; this monitor records
  // what the port took on each rising edge, for the driver to read
  logic   beat_taken;
  logic   reset_seen;
  longint beat_time;

  always @(posedge mac_clk) begin
    if (tready && !tready_d) tready_rise = $time;
    tready_d   <= tready;
    beat_taken <= tvalid && tready && mac_rst_n;
    reset_seen <= !mac_rst_n;
    beat_time  <= $time;
  end

  // mac side: frame generation and the stream driver

  task automatic abort_frame(input int frame_id, input int beats);
    int removed;
    frames[frame_id].aborted = 1'b1;
    removed = 0;
    for (int i = expected_q.size() - 1; i >= 0; i--) begin
      if (expected_q[i].frame_id == 32'(frame_id) && int'(expected_q[i].last_beat) >= beats) begin
        expected_q.delete(i);
        removed++;
      end
    end
    n_cut -= removed;
    post_reset_frame = frame_id + 1;
    tvalid = 1'b0;
  endtask

  task automatic drive_frame(input int frame_id, input byte_q_t f, input bit user,
                             input int bubble_pct);
    int nbeats;
    nbeats = (f.size() + 7) / 8;
    while (!mac_rst_n || reset_seen) @(negedge mac_clk);
    for (int b = 0; b < nbeats; b++) begin
      logic [63:0] d;
      logic [ 7:0] k;
      if (b > 0 && bubble_pct > 0) begin
        while ($urandom_range(
            0, 99
        ) < bubble_pct) begin
          tvalid = 1'b0;
          @(negedge mac_clk);
          if (reset_seen) begin
            abort_frame(frame_id, b);
            return;
          end
        end
      end
      for (int l = 0; l < 8; l++) begin
        int idx;
        idx = 8 * b + l;
        d[8*l+:8] = (idx < f.size()) ? f[idx] : 8'($urandom);
        k[l] = idx < f.size();
      end
      tvalid = 1'b1;
      tdata  = d;
      tkeep  = k;
      tlast  = b == nbeats - 1;
      tuser  = user && (b == nbeats - 1);
      do begin
        @(negedge mac_clk);
        if (reset_seen) begin
          abort_frame(frame_id, b);
          return;
        end
      end while (!beat_taken);
      if (b == 0) frame_base[frame_id] = accept_time.size();
      accept_time.push_back(beat_time);
    end
    frames[frame_id].ended    = 1'b1;
    frames[frame_id].eof_time = beat_time;
    tvalid = 1'b0;
  endtask

  task automatic send_spec(input frame_spec_t s, input int gap = 0, input int bubble_pct = 0);
    byte_q_t                        f;
    logic         [PORT_COUNTS-1:0] counts;
    model_msg_q_t                   msgs;
    frame_rec_t                     record;
    int                             frame_id;
    build_frame(s, serial, f);
    model_frame(f, s.user, enabled_tb, ready_tb, cfg, counts, msgs);
    frame_id = frames.size();
    if ($test$plusargs("trace")) begin
      $display("frame %0d bytes %0d counts %h messages %0d", frame_id, f.size(), counts,
               msgs.size());
    end
    record.counts   = counts;
    record.eof_time = '0;
    record.ended    = 1'b0;
    record.aborted  = 1'b0;
    frames.push_back(record);
    frame_base.push_back(-1);
    frame_msgs.push_back(msgs.size());
    frame_got.push_back(0);
    if (counts[PORT_FRAMES]) begin
      int l;
      l = (f[12] == 8'h81 && f[13] == 8'h00) ? 18 : 14;
      seen_offset[l+4*int'(f[l][3:0])+8] = 1'b1;
      seen_keep[(f.size()-1)%8+1] = 1'b1;
    end
    foreach (msgs[m]) begin
      expected_msg_t e;
      e.data      = msgs[m].data;
      e.frame_id  = 32'(frame_id);
      e.last_beat = msgs[m].last_off / 8;
      e.index     = model_index;
      e.epoch     = 32'(epoch);
      model_index++;
      expected_q.push_back(e);
      n_cut++;
    end
    drive_frame(frame_id, f, s.user, bubble_pct);
    repeat (gap) @(negedge mac_clk);
  endtask

  task automatic packed_spec(output frame_spec_t s);
    s        = good_spec(cfg);
    s.vlan   = $urandom_range(0, 1) != 0;
    s.ihl    = ($urandom_range(0, 2) == 0) ? 4'($urandom_range(6, 15)) : 4'd5;
    s.n_msgs = max_msgs(int'(s.ihl));
  endtask

  task automatic send_packed(input int n);
    for (int i = 0; i < n; i++) begin
      frame_spec_t s;
      packed_spec(s);
      send_spec(s);
    end
  endtask

  // resets

  task automatic port_reset(input int hold);
    @(negedge mac_clk);
    port_reset_now(hold);
  endtask

  task automatic port_reset_now(input int hold);
    reset_ev_t ev;
    mac_rst_n   = 1'b0;
    ev.core     = 1'b0;
    ev.t_assert = $time;
    epoch++;
    index_offset.push_back(0);
    index_known.push_back(1'b1);
    model_index = 0;
    n_port_resets++;
    repeat (hold) @(negedge mac_clk);
    mac_rst_n    = 1'b1;
    ev.t_release = $time;
    resets.push_back(ev);
  endtask

  task automatic core_reset(input int hold);
    @(negedge clk);
    core_reset_now(hold);
  endtask

  task automatic core_reset_now(input int hold);
    reset_ev_t ev;
    rst_n       = 1'b0;
    core_ready  = 1'b0;
    ready_tb    = 1'b0;
    ev.core     = 1'b1;
    ev.t_assert = $time;
    // nothing queued before the reset may appear after it
    expected_q.delete();
    n_cut         = 0;
    n_delivered   = 0;
    n_port_resets = 0;
    for (int i = 0; i < PORT_COUNTS; i++) sums[i] = 0;
    // the frame in progress counts once, under DISABLED if it started so
    for (int i = phase_fid; i < frames.size(); i++) begin
      if (!frames[i].ended && !frames[i].aborted && !frames[i].counts[PORT_DISABLED]) begin
        frames[i].counts = PORT_COUNTS'(1) << PORT_NOT_READY;
      end
    end
    epoch++;
    index_offset.push_back(0);
    index_known.push_back(1'b0);
    repeat (hold) @(negedge clk);
    rst_n        = 1'b1;
    ev.t_release = $time;
    resets.push_back(ev);
  endtask

  task automatic set_enable(input bit en);
    tvalid = 1'b0;
    repeat (8) @(negedge mac_clk);
    cfg.enable = en;
    enabled_tb = en;
    repeat (8) @(negedge mac_clk);
  endtask

  task automatic set_core_ready(input bit rdy);
    tvalid = 1'b0;
    repeat (8) @(negedge mac_clk);
    core_ready = rdy;
    ready_tb   = rdy;
    repeat (8) @(negedge mac_clk);
  endtask

  // phases

  task automatic phase_begin(input bit latency);
    phase_fid     = frames.size();
    n_cut         = 0;
    n_delivered   = 0;
    n_port_resets = 0;
    resets.delete();
    for (int i = 0; i < PORT_COUNTS; i++) sums[i] = 0;
    latency_on  = latency;
    latency_max = 0.0;
    n_latency   = 0;
  endtask

  task automatic drain();
    tvalid = 1'b0;
    ready_mode = 0;
    repeat (DRAIN_MAC_CYCLES) @(negedge mac_clk);
  endtask

  task automatic check_phase(input string name, input bit no_loss);
    longint lo        [PORT_COUNTS];
    longint hi        [PORT_COUNTS];
    longint last_core;
    int     drops;
    longint flushed;
    int     n_frames;

    expected_q.delete();
    drops   = n_cut - n_delivered;
    flushed = sums[PORT_FIFO_FULL] + sums[PORT_RESET];
    if (sums[PORT_MESSAGES] != longint'(n_delivered)) begin
      fail($sformatf("%s: MESSAGES %0d, delivered %0d", name, sums[PORT_MESSAGES], n_delivered));
    end
    if (flushed > longint'(drops) || flushed + longint'(n_port_resets) < longint'(drops)) begin
      fail($sformatf(
           "%s: %0d messages not delivered, FIFO_FULL %0d, PORT_RESET %0d",
           name,
           drops,
           sums[PORT_FIFO_FULL],
           sums[PORT_RESET]
           ));
    end
    if (no_loss && drops != 0) fail($sformatf("%s: %0d messages lost", name, drops));

    last_core = -1;
    foreach (resets[r]) if (resets[r].core) last_core = longint'(resets[r].t_assert);
    for (int i = 0; i < PORT_COUNTS; i++) begin
      lo[i] = 0;
      hi[i] = 0;
    end
    n_frames = 0;
    for (int i = phase_fid; i < frames.size(); i++) begin
      bit uncertain;
      if (frames[i].aborted) continue;
      if (!frames[i].ended) begin
        fail($sformatf("%s: frame %0d never ended", name, i));
        continue;
      end
      if (last_core >= 0 && longint'(frames[i].eof_time) < last_core - RESET_WINDOW) continue;
      uncertain = 1'b0;
      foreach (resets[r]) begin
        if (longint'(frames[i].eof_time) >= longint'(resets[r].t_assert) - RESET_WINDOW &&
            longint'(frames[i].eof_time) <= longint'(resets[r].t_release) + RESET_WINDOW) begin
          uncertain = 1'b1;
        end
      end
      n_frames++;
      for (int c = 0; c < PORT_COUNTS; c++) begin
        if (frames[i].counts[c]) begin
          hi[c]++;
          if (!uncertain) lo[c]++;
        end
      end
    end
    for (int c = 0; c < PORT_COUNTS; c++) begin
      if (c == PORT_MESSAGES || c == PORT_FIFO_FULL || c == PORT_RESET) continue;
      if (sums[c] < lo[c] || sums[c] > hi[c]) begin
        vq_port_count_e which;
        which = vq_port_count_e'(c);
        fail($sformatf(
             "%s: counter %s is %0d, expected %0d to %0d", name, which.name(), sums[c], lo[c], hi[c]
             ));
      end
    end
    if (latency_max > latency_all_max) latency_all_max = latency_max;
    for (int c = 0; c < PORT_COUNTS; c++) total[c] += sums[c];
    $display("%-14s frames %5d  messages %6d  delivered %6d  fifo_full %4d  port_reset %3d%s",
             name, n_frames, n_cut, n_delivered, sums[PORT_FIFO_FULL], sums[PORT_RESET],
             latency_on ? $sformatf("  latency max %0.2f over %0d", latency_max, n_latency) : "");
  endtask

  // directed frames

  task automatic headers_phase();
    frame_spec_t s;
    frame_spec_t g;
    g = good_spec(cfg);

    send_spec(g);
    s = g;
    s.ethertype = 16'h86DD;
    send_spec(s, 1);
    s = g;
    s.vlan = 1'b1;
    s.ethertype = 16'h0806;
    send_spec(s);
    s = g;
    s.version = 4'd6;
    send_spec(s);
    s = g;
    s.ihl = 4'd4;
    send_spec(s, 2);
    s = g;
    s.ihl = 4'd0;
    send_spec(s);
    s = g;
    s.proto = 8'd6;
    send_spec(s);
    s = g;
    s.ip_csum_bad = 1'b1;
    send_spec(s);
    s = g;
    s.vlan = 1'b1;
    s.ihl = 4'd15;
    s.ip_csum_bad = 1'b1;
    send_spec(s);
    s = g;
    s.mf = 1'b1;
    send_spec(s);
    s = g;
    s.frag_off = 13'd1;
    send_spec(s, 3);
    s = g;
    s.frag_off = 13'h1FFF;
    send_spec(s);
    s = g;
    s.total_len = 1501;
    send_spec(s);
    s = g;
    s.total_len = 1500;
    s.n_msgs = 1;
    send_spec(s);
    s = g;
    s.dst_mac = 48'h02_00_5E_10_00_02;
    send_spec(s);
    s = g;
    s.dst_ip = 32'h0A00_0002;
    send_spec(s);
    s = g;
    s.dst_port = 16'd30002;
    send_spec(s);

    // runts around the end of the udp header
    foreach (RUNT_LENGTHS[i]) begin
      s = g;
      s.pad = 1'b0;
      s.trunc = RUNT_LENGTHS[i];
      send_spec(s);
    end
    s = g;
    s.pad = 1'b0;
    s.n_msgs = 0;
    send_spec(s);
    s = g;
    s.vlan = 1'b1;
    s.pad = 1'b0;
    s.trunc = 45;
    send_spec(s);
    s = g;
    s.vlan = 1'b1;
    s.pad = 1'b0;
    s.trunc = 46;
    send_spec(s);
    s = g;
    s.vlan = 1'b1;
    s.ihl = 4'd15;
    s.trunc = 85;
    send_spec(s);
    s = g;
    s.vlan = 1'b1;
    s.ihl = 4'd15;
    s.trunc = 86;
    send_spec(s);

    // causes that meet, each counted under the first in table order
    s = g;
    s.trunc = 20;
    s.ethertype = 16'h86DD;
    send_spec(s);
    s = g;
    s.ethertype = 16'h86DD;
    s.ip_csum_bad = 1'b1;
    send_spec(s);
    s = g;
    s.ip_csum_bad = 1'b1;
    s.mf = 1'b1;
    send_spec(s);
    s = g;
    s.mf = 1'b1;
    s.total_len = 1600;
    send_spec(s);
    s = g;
    s.total_len = 1600;
    s.dst_ip = 32'h0A00_0003;
    send_spec(s);
    s = g;
    s.dst_port = 16'd1;
    s.udp_csum = CSUM_BAD;
    send_spec(s);

    // end-of-frame causes
    s = g;
    s.udp_csum = CSUM_BAD;
    send_spec(s);
    s = g;
    s.udp_csum = CSUM_NONE;
    send_spec(s);
    s = g;
    s.vlan = 1'b1;
    s.ihl = 4'd9;
    s.udp_csum = CSUM_BAD;
    s.n_msgs = 5;
    send_spec(s);
    s = g;
    s.user = 1'b1;
    send_spec(s);
    s = g;
    s.n_msgs = 4;
    s.trunc = 42 + 32 * 2 + 10;
    send_spec(s);
    s = g;
    s.n_msgs = 4;
    s.trunc = 42 + 32 * 2;
    send_spec(s);
    s = g;
    s.n_msgs = 4;
    s.trunc = 42 + 32 * 3 - 1;
    send_spec(s);
    s = g;
    s.udp_len = 5;
    send_spec(s);
    s = g;
    s.udp_len = 0;
    s.udp_csum = CSUM_NONE;
    send_spec(s);
    s = g;
    s.n_msgs = 2;
    s.extra = 60;
    s.udp_len = 8 + 32 * 3 + 4;
    send_spec(s);
    s = g;
    s.n_msgs = 2;
    s.extra = 60;
    s.udp_len = 8 + 32 * 3;
    s.udp_csum = CSUM_NONE;
    send_spec(s);
    s = g;
    s.n_msgs = 3;
    s.tail = 5;
    send_spec(s);
    s = g;
    s.n_msgs = 0;
    s.tail = 31;
    send_spec(s);
    s = g;
    s.n_msgs = 0;
    send_spec(s);
    s = g;
    s.n_msgs = 1;
    s.extra = 13;
    send_spec(s);
    s = g;
    s.n_msgs = 2;
    s.user = 1'b1;
    s.tail = 3;
    s.udp_csum = CSUM_BAD;
    send_spec(s);
  endtask

  // every ethernet and ipv4 header length, so every payload alignment, and
  // every byte count of the last beat
  task automatic offsets_phase();
    for (int vlan = 0; vlan < 2; vlan++) begin
      for (int ihl = 5; ihl <= 15; ihl++) begin
        for (int tail = 0; tail < 8; tail++) begin
          frame_spec_t s;
          s        = good_spec(cfg);
          s.vlan   = vlan != 0;
          s.ihl    = 4'(ihl);
          s.n_msgs = 1 + (tail % 3);
          s.tail   = tail * 4 + (tail % 4);
          s.pad    = tail[0];
          send_spec(s, tail % 2);
        end
      end
    end
  endtask

  task automatic random_phase(input int n, input int max_gap, input int bubble_pct);
    for (int i = 0; i < n; i++) begin
      send_spec(random_spec(cfg), (max_gap > 0) ? $urandom_range(0, max_gap) : 0, bubble_pct);
    end
  endtask

  // one frame with a core reset asserted lead ps before the edge that takes
  // its last beat, or after that edge when lead is negative, then one frame
  // of one message to check the next index
  task automatic reset_eof_run(input bit en, input bit ready, input int lead);
    frame_spec_t    s;
    int             fid;
    int             epoch_before;
    longint         t_first;
    longint         t_last;
    longint         t_assert;
    int             in_progress;
    int             cut;
    vq_port_count_e cause;
    string          where;
    string          seen;
    bit             bad;

    if (enabled_tb != en) set_enable(en);
    if (ready_tb != ready) set_core_ready(ready);
    s            = good_spec(cfg);
    s.n_msgs     = EOF_MSGS;
    fid          = frames.size();
    epoch_before = epoch;
    fork
      send_spec(s);
      begin
        do @(negedge mac_clk); while (frames.size() <= fid || frame_base[fid] < 0);
        t_first = accept_time[frame_base[fid]];
        t_last  = t_first + longint'(EOF_BEATS - 1) * MAC_PERIOD;
        #(t_last - longint'(lead) - $time);
        t_assert = $time;
        core_reset_now(EOF_HOLD);
      end
    join
    where = $sformatf(
        "core at eof, %s, reset %0.2f MAC cycles before the last beat",
        !en ? "disabled port" : ready ? "enabled port" : "core not ready",
        real'(lead) / real'(MAC_PERIOD)
    );
    if (accept_time.size() != frame_base[fid] + EOF_BEATS ||
        accept_time[frame_base[fid]+EOF_BEATS-1] != t_last) begin
      fail($sformatf("%s: the frame was not taken one beat a cycle", where));
    end

    // in progress when its last beat is taken after the assertion; on the
    // edge itself either outcome is allowed, but only once
    drain();
    cause       = en ? PORT_NOT_READY : PORT_DISABLED;
    in_progress = (t_assert < t_last) ? 1 : (t_assert > t_last) ? 0 : -1;
    if (in_progress < 0 && sums[cause] <= 1) in_progress = int'(sums[cause]);
    bad  = 1'b0;
    seen = "";
    for (int c = 0; c < PORT_COUNTS; c++) begin
      vq_port_count_e which;
      which = vq_port_count_e'(c);
      if (sums[c] != ((c == cause) ? longint'(in_progress) : 0)) bad = 1'b1;
      if (sums[c] != 0 || c == PORT_NOT_READY || c == PORT_DISABLED || c == PORT_FRAMES) begin
        seen = {seen, $sformatf(" %s %0d", which.name(), sums[c])};
      end
    end
    if (bad) fail($sformatf("%s:%s, expected %s %0d", where, seen, cause.name(), in_progress));

    // messages cut before the assertion keep their index, the others take none
    cut = 0;
    for (int m = 0; m < frame_msgs[fid]; m++) begin
      longint t_msg;
      t_msg = t_first + longint'((EOF_PAYLOAD_AT + 32 * m + 31) / 8) * MAC_PERIOD;
      if (t_msg < t_assert || (t_msg == t_assert && in_progress == 0)) cut++;
    end
    index_offset[epoch] = index_offset[epoch_before] + cut - frame_msgs[fid];
    index_known[epoch]  = 1'b1;

    set_core_ready(1'b1);
    if (!en) set_enable(1'b1);
    s        = good_spec(cfg);
    s.n_msgs = 1;
    send_spec(s);
    drain();
    if (sums[PORT_FRAMES] != 1 || sums[PORT_MESSAGES] != 1) begin
      fail($sformatf(
           "%s: next frame gave FRAMES %0d and MESSAGES %0d",
           where,
           sums[PORT_FRAMES],
           sums[PORT_MESSAGES]
           ));
    end
  endtask

  // leads from eight MAC cycles after the last beat, which puts the frame's
  // count in every register from the end-of-frame stages to the
  // accumulators, in quarters of a cycle, then from one cycle after to three
  // before in twentieths, then 0.99 and random leads. The port is enabled,
  // then disabled, then enabled while the core is not ready.
  task automatic reset_eof_phase();
    phase_begin(1'b0);
    port_reset(6);
    while (!tready) @(negedge mac_clk);
    for (int mode = 0; mode < 3; mode++) begin
      bit en;
      bit ready;
      en    = mode != 1;
      ready = mode != 2;
      for (int lead = -8 * MAC_PERIOD; lead < -MAC_PERIOD; lead += MAC_PERIOD / 4) begin
        reset_eof_run(en, ready, lead);
      end
      for (int lead = -MAC_PERIOD; lead <= 3 * MAC_PERIOD; lead += EOF_STEP) begin
        reset_eof_run(en, ready, lead);
      end
      reset_eof_run(en, ready, 99 * MAC_PERIOD / 100);
      repeat (8) reset_eof_run(en, ready, $urandom_range(0, 3 * MAC_PERIOD));
    end
    check_phase("core at eof", 1'b0);
  endtask

  // test sequence

  initial begin
    frame_spec_t s;

    // resets fall before the first clock edge, so that they have an edge
    // whatever the initial state
    mac_rst_n       = 1'b1;
    rst_n           = 1'b1;
    tvalid          = 1'b0;
    tdata           = '0;
    tkeep           = '0;
    tlast           = 1'b0;
    tuser           = 1'b0;
    cfg             = CFG_RESET;
    core_ready      = 1'b0;
    ready_tb        = 1'b0;
    enabled_tb      = 1'b1;
    ready_mode      = 0;
    errors          = 0;
    epoch           = 0;
    model_index     = 0;
    serial          = 0;
    latency_all_max = 0.0;
    tready_d        = 1'b0;
    beat_taken      = 1'b0;
    reset_seen      = 1'b1;
    index_offset.push_back(0);
    index_known.push_back(1'b1);
    #(100);
    mac_rst_n = 1'b0;
    rst_n     = 1'b0;

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge mac_clk);
    mac_rst_n = 1'b1;
    while (!tready) @(negedge mac_clk);
    set_core_ready(1'b1);

    phase_begin(1'b1);
    headers_phase();
    drain();
    check_phase("headers", 1'b1);

    phase_begin(1'b1);
    offsets_phase();
    drain();
    check_phase("offsets", 1'b1);

    phase_begin(1'b1);
    random_phase(600, 3, 0);
    drain();
    check_phase("random", 1'b1);

    phase_begin(1'b0);
    random_phase(300, 2, 20);
    drain();
    check_phase("bubbles", 1'b1);

    phase_begin(1'b1);
    send_packed(60);
    drain();
    check_phase("line rate", 1'b1);

    phase_begin(1'b0);
    ready_mode = 2;
    random_phase(300, 0, 0);
    send_packed(10);
    drain();
    check_phase("backpressure", 1'b0);

    phase_begin(1'b0);
    send_packed(2);
    ready_mode = 1;
    send_packed(6);
    ready_mode = 0;
    send_packed(4);
    drain();
    check_phase("fifo full", 1'b0);
    if (sums[PORT_FIFO_FULL] == 0) fail("fifo full: no message was dropped");

    // while the core waits, the fifo holds its depth of messages, its read
    // register one more and the output register the presented one
    phase_begin(1'b0);
    ready_mode = 1;
    repeat (20) @(negedge clk);
    s = good_spec(cfg);
    s.n_msgs = FIFO_DEPTH + 2 + 8;
    s.ihl = 4'd5;
    send_spec(s);
    repeat (100) @(negedge mac_clk);
    drain();
    check_phase("fifo depth", 1'b0);
    if (sums[PORT_MESSAGES] != FIFO_DEPTH + 2 || sums[PORT_FIFO_FULL] != 8) begin
      fail($sformatf(
           "fifo depth: %0d delivered and %0d dropped", sums[PORT_MESSAGES], sums[PORT_FIFO_FULL]));
    end

    // a frame every cycle behind a message that the core does not take: the
    // runt count passes 0x8000 before the fifo has room again
    phase_begin(1'b0);
    ready_mode = 1;
    s = good_spec(cfg);
    s.n_msgs = 1;
    send_spec(s);
    s.pad   = 1'b0;
    s.trunc = 8;
    repeat (BACKLOG_FRAMES) send_spec(s);
    drain();
    check_phase("count backlog", 1'b1);

    phase_begin(1'b1);
    set_enable(1'b0);
    random_phase(20, 2, 0);
    cfg.ip_addr  = 32'h0A00_0063;
    cfg.udp_port = 16'd31000;
    set_enable(1'b1);
    random_phase(20, 2, 0);
    s = good_spec(CFG_RESET);
    send_spec(s);
    set_enable(1'b0);
    cfg.mac_filter = 1'b0;
    set_enable(1'b1);
    for (int i = 0; i < 10; i++) begin
      s = random_spec(cfg);
      s.dst_mac = {$urandom, $urandom};
      send_spec(s, 1);
    end
    set_enable(1'b0);
    cfg = CFG_RESET;
    set_enable(1'b1);
    drain();
    check_phase("enable", 1'b1);

    phase_begin(1'b1);
    set_core_ready(1'b0);
    random_phase(20, 2, 0);
    set_core_ready(1'b1);
    random_phase(20, 2, 0);
    drain();
    check_phase("core ready", 1'b1);

    // port reset under line-rate traffic; the next frame waits with tvalid
    // high and must be taken in the first cycle that tready is high
    phase_begin(1'b0);
    post_reset_frame = -1;
    fork
      send_packed(12);
      begin
        repeat ($urandom_range(300, 1500)) @(negedge mac_clk);
        port_reset(6);
      end
    join
    drain();
    check_phase("port reset", 1'b0);
    if (post_reset_frame < 0 || frame_base[post_reset_frame] < 0) begin
      fail("port reset: no frame followed the reset");
    end else if (accept_time[frame_base[post_reset_frame]] != tready_rise) begin
      fail("port reset: the next frame was not taken when tready rose");
    end else if (frame_got[post_reset_frame] != frame_msgs[post_reset_frame] ||
                 frame_msgs[post_reset_frame] == 0) begin
      fail($sformatf(
           "port reset: the next frame delivered %0d of %0d messages",
           frame_got[post_reset_frame],
           frame_msgs[post_reset_frame]
           ));
    end

    // port reset while the core is not reading, so the flush has work to do
    phase_begin(1'b0);
    send_packed(2);
    ready_mode = 1;
    fork
      send_packed(4);
      begin
        repeat ($urandom_range(400, 600)) @(negedge mac_clk);
        port_reset(10);
        repeat (200) @(negedge clk);
        ready_mode = 0;
      end
    join
    send_packed(2);
    drain();
    check_phase("port flush", 1'b0);
    if (sums[PORT_RESET] == 0) fail("port flush: nothing was flushed");

    // port reset while the core reads nothing: the flush must end and
    // discard every message, the two already read from the fifo included
    phase_begin(1'b0);
    ready_mode = 1;
    for (int i = 0; i < 6; i++) begin
      s = good_spec(cfg);
      s.n_msgs = 1;
      send_spec(s, 4);
    end
    repeat (40) @(negedge mac_clk);
    port_reset(6);
    repeat (FLUSH_MAC_CYCLES) @(negedge mac_clk);
    if (!tready) fail("flush paused: tready still low while the core reads nothing");
    ready_mode = 0;
    drain();
    check_phase("flush paused", 1'b0);
    if (sums[PORT_MESSAGES] != 0 || sums[PORT_RESET] != longint'(n_cut)) begin
      fail($sformatf(
           "flush paused: MESSAGES %0d and PORT_RESET %0d, expected 0 and %0d",
           sums[PORT_MESSAGES],
           sums[PORT_RESET],
           n_cut
           ));
    end

    // port reset 0 to 6 cycles after the last beat of four frames: every
    // frame is counted, and every message is delivered or flushed
    phase_begin(1'b0);
    for (int delay = 0; delay <= 6; delay++) begin
      for (int i = 0; i < 4; i++) begin
        s = good_spec(cfg);
        s.n_msgs = 2;
        send_spec(s);
      end
      repeat (delay) @(negedge mac_clk);
      port_reset_now(4);
      drain();
    end
    check_phase("reset at eof", 1'b0);
    if (sums[PORT_FRAMES] != 28) begin
      fail($sformatf("reset at eof: FRAMES %0d, expected 28", sums[PORT_FRAMES]));
    end
    if (sums[PORT_RESET] + longint'(n_delivered) != longint'(n_cut)) begin
      fail($sformatf(
           "reset at eof: %0d delivered and %0d flushed of %0d",
           n_delivered,
           sums[PORT_RESET],
           n_cut
           ));
    end

    // core reset three beats before the end of a frame, so that the frame
    // ends while the reset is held and counts once under NOT_READY
    phase_begin(1'b0);
    fork
      for (int i = 0; i < 2; i++) begin
        s = good_spec(cfg);
        s.n_msgs = 4;
        send_spec(s);
      end
      begin
        while (frames.size() < phase_fid + 2 || frame_base[phase_fid+1] < 0 ||
               accept_time.size() - frame_base[phase_fid+1] < 19) begin
          @(negedge mac_clk);
        end
        core_reset(16);
      end
    join
    drain();
    set_core_ready(1'b1);
    drain();
    check_phase("reset in frame", 1'b0);
    if (sums[PORT_NOT_READY] != 1) begin
      fail($sformatf("reset in frame: NOT_READY %0d, expected 1", sums[PORT_NOT_READY]));
    end

    reset_eof_phase();

    // core reset under traffic, then a sweep with traffic, then ready
    phase_begin(1'b0);
    fork
      random_phase(250, 1, 0);
      begin
        repeat ($urandom_range(500, 1500)) @(negedge mac_clk);
        core_reset(20);
      end
    join
    drain();
    set_core_ready(1'b1);
    random_phase(100, 1, 0);
    drain();
    check_phase("core reset", 1'b0);

    // core reset with a full fifo: nothing written before it may appear
    phase_begin(1'b0);
    send_packed(2);
    ready_mode = 1;
    fork
      send_packed(8);
      begin
        repeat ($urandom_range(600, 900)) @(negedge mac_clk);
        core_reset(12);
        ready_mode = 0;
      end
    join
    drain();
    set_core_ready(1'b1);
    send_packed(3);
    drain();
    check_phase("core flush", 1'b0);

    // both resets at once, then line rate again
    phase_begin(1'b1);
    fork
      port_reset(40);
      core_reset(30);
    join
    set_core_ready(1'b1);
    send_packed(10);
    drain();
    check_phase("both resets", 1'b1);

    // coverage: every counter, every payload offset and every byte count of
    // a last beat
    for (int c = 0; c < PORT_COUNTS; c++) begin
      if (total[c] == 0) begin
        vq_port_count_e which;
        which = vq_port_count_e'(c);
        fail($sformatf("counter %s never counted", which.name()));
      end
    end
    for (int vlan = 0; vlan < 2; vlan++) begin
      for (int ihl = 5; ihl <= 15; ihl++) begin
        if (!seen_offset[14+4*vlan+4*ihl+8])
          fail($sformatf("payload offset %0d not seen", 14 + 4 * vlan + 4 * ihl + 8));
      end
    end
    for (int k = 1; k <= 8; k++)
    if (!seen_keep[k]) fail($sformatf("last beat of %0d bytes not seen", k));

    $display("latency max %0.2f core cycles (limit %0.0f)", latency_all_max, LATENCY_LIMIT);
    if (errors != 0) $fatal(1, "tb_ingest: %0d errors", errors);
    $display("PASS tb_ingest");
    $finish;
  end

endmodule
