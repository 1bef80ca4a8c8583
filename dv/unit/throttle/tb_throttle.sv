module tb_throttle;
  import vq_pkg::*, vq_cfg_pkg::*, tb_throttle_pkg::*;

  parameter int unsigned ENTRIES = PARTICIPANTS;
  parameter int unsigned RANDOM_SLOTS = 40000;

  // controller latency allowed while the gateway takes every beat
  localparam int unsigned LATENCY = 32;
  // cycles of a gateway taking every beat after which the FIFO holds no backlog
  localparam int unsigned SETTLE = THR_FIFO_DEPTH + 3 * LATENCY;
  localparam int unsigned INIT_LIMIT = 4 * ENTRIES + 1000;
  localparam int unsigned DONE_LIMIT = 64;

  logic                             clk;
  logic                             rst_n;
  vq_cfg_t                          cfg_pending;
  logic                             cfg_load;
  vq_thr_req_t                      req;
  vq_tbl_resp_t                     tbl_resp;
  logic                             init_done;
  logic                             release_ready;
  logic                             cmd_done;
  logic                             raise_pulse;
  logic                             release_pulse;
  logic                             software_pulse;
  logic                             deferred_pulse;
  logic                             taken_pulse;
  logic                      [63:0] thr_tdata;
  logic                             thr_tvalid;
  logic                             thr_tlast;
  logic                             thr_tready;

  vq_throttle #(
      .ENTRIES(ENTRIES)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_pending_i  (cfg_pending),
      .cfg_load_i     (cfg_load),
      .req_i          (req),
      .tbl_resp_o     (tbl_resp),
      .init_done_o    (init_done),
      .release_ready_o(release_ready),
      .cmd_done_o     (cmd_done),
      .raise_o        (raise_pulse),
      .release_o      (release_pulse),
      .software_o     (software_pulse),
      .deferred_o     (deferred_pulse),
      .taken_o        (taken_pulse),
      .thr_tdata_o    (thr_tdata),
      .thr_tvalid_o   (thr_tvalid),
      .thr_tlast_o    (thr_tlast),
      .thr_tready_i   (thr_tready)
  );

  tb_throttle_ref #(.ENTRIES(ENTRIES)) u_ref ();

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    #(2 * 64'd6000000);
    $fatal(1, "tb_throttle: watchdog expired");
  end

  // stream handshake
  a_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      thr_tvalid && !thr_tready |=> thr_tvalid && $stable(thr_tdata))
  else $error("tb_throttle: a beat changed or was withdrawn before it was taken");

  a_last :
  assert property (@(posedge clk) disable iff (!rst_n) thr_tvalid |-> thr_tlast)
  else $error("tb_throttle: a beat without tlast");

  // from a random start state the reset takes effect at the first edge
  bit reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_seen |-> !thr_tvalid)
  else $error("tb_throttle: tvalid high in reset");

  a_init_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !thr_tvalid)
  else $error("tb_throttle: tvalid high before the initialization sweep ended");

  a_init_stays :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done)
  else $error("tb_throttle: init_done fell outside reset");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {thr_tvalid, init_done, release_ready, cmd_done, raise_pulse, release_pulse, software_pulse,
       deferred_pulse, taken_pulse, tbl_resp.valid}
  ))
  else $error("tb_throttle: unknown value on a control output");

  a_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) thr_tvalid |-> !$isunknown(thr_tdata))
  else $error("tb_throttle: unknown beat data");

  a_response_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !tbl_resp.valid |-> tbl_resp.data == '0)
  else $error("tb_throttle: table response data without valid");

  // gateway
  typedef enum int {
    READY_STEADY,
    READY_RANDOM,
    READY_LONG,
    READY_STALLED
  } ready_mode_e;

  ready_mode_e ready_mode;
  int unsigned burst;

  always @(posedge clk) begin
    case (ready_mode)
      READY_STEADY: thr_tready <= 1'b1;
      READY_RANDOM: thr_tready <= $urandom_range(1, 0);
      READY_LONG: begin
        if (burst == 0) begin
          thr_tready <= !thr_tready;
          burst = thr_tready ? $urandom_range(3000, 100) : $urandom_range(400, 20);
        end else begin
          burst--;
        end
      end
      default: thr_tready <= 1'b0;
    endcase
  end

  // observed stream and pulses since the core reset
  longint unsigned cycle;
  longint unsigned beats;
  longint unsigned ready_low;
  bit              ready_ever_low;
  logic     [15:0] next_seq;
  int              seen_generation;
  command_t        seen           [ENTRIES] [$];
  caps_t           seen_caps      [$];
  longint unsigned seen_release_alls;
  int unsigned     sent_changes;
  int unsigned     raise_count;
  int unsigned     release_count;
  int unsigned     software_count;
  int unsigned     deferred_count;
  int unsigned     taken_count;
  int unsigned     raise_applied;
  int unsigned     release_applied;
  int unsigned     responses;
  flight_t         flight         [$];
  bit              release_all_flying;
  longint unsigned release_all_done;
  longint unsigned beat_cycles    [$];
  // the last software release-all: first cycle of release_ready after its
  // slot, and the cycle its beat was taken
  bit              release_all_open;
  longint unsigned release_all_ready;
  longint unsigned release_all_taken;
  // splits of the caps events into the runs of the caps beats, and the
  // raises and sets that order them
  int unsigned     caps_stride;
  bit              caps_allowed   [];
  bit              caps_alive     [];
  longint unsigned caps_low       [];
  longint unsigned caps_high      [];
  bit              caps_open;
  bit              caps_unsplit;
  caps_order_t     caps_orders    [$];
  // a matching pass that only narrows the splits, with its failures left to the last pass
  bit              narrowing;
  int unsigned     errors;
  bit              verbose;

  function automatic void fail(input string text);
    if (narrowing) return;
    $error("tb_throttle: %s (cycle %0d)", text, cycle);
    errors++;
  endfunction

  function automatic void clear_seen();
    for (int unsigned p = 0; p < ENTRIES; p++) seen[p].delete();
    seen_caps.delete();
    beats = 0;
    ready_ever_low = 1'b0;
    ready_low = 0;
    next_seq = '0;
    seen_generation = -1;
    seen_release_alls = 0;
    sent_changes = 0;
    raise_count = 0;
    release_count = 0;
    software_count = 0;
    deferred_count = 0;
    taken_count = 0;
    raise_applied = 0;
    release_applied = 0;
    responses = 0;
    flight.delete();
    release_all_flying = 1'b0;
    release_all_done = 0;
    beat_cycles.delete();
    release_all_open = 1'b0;
    release_all_ready = 0;
    release_all_taken = 0;
    caps_orders.delete();
    caps_unsplit = 1'b0;
  endfunction

  function automatic string kind_name(input logic [3:0] code);
    case (code)
      THR_KIND_RELEASE_ALL: return "release-all";
      THR_KIND_CAPS: return "caps";
      THR_KIND_RAISE: return "raise";
      THR_KIND_RELEASE: return "release";
      THR_KIND_SET: return "set";
      THR_KIND_RESEND: return "resend";
      default: return $sformatf("code %0d", code);
    endcase
  endfunction

  function automatic void take_beat(input logic [63:0] data);
    vq_thr_level_beat_t beat;
    vq_thr_caps_beat_t  caps;
    command_t           command;
    caps_t              seen_cap;
    int unsigned        p;
    beat = data;
    caps = data;
    if (verbose) begin
      $display("%0d beat %s p %0d level %0d classes %h seq %0d", cycle, kind_name(data[63:60]),
               beat.participant, beat.level, beat.classes, beat.seq);
    end
    if (beat.seq != next_seq) fail($sformatf("sequence number %0d, expected %0d", beat.seq, next_seq));
    next_seq = beat.seq + 16'd1;
    if (beats == 0 && beat.kind != THR_KIND_RELEASE_ALL) begin
      fail($sformatf("first command after reset is %s", kind_name(data[63:60])));
    end
    if (beats == 1 && beat.kind != THR_KIND_CAPS) begin
      fail($sformatf("second command after reset is %s", kind_name(data[63:60])));
    end
    if (beat.zero_high != '0) fail("bits 59:58 of a beat set");
    case (data[63:60])
      THR_KIND_RELEASE_ALL: begin
        if (data[59:16] != '0) fail("a release-all with level, classes or participant");
        seen_generation++;
        if (beats != 0) begin
          seen_release_alls++;
          if (seen_release_alls == u_ref.release_alls.size()) begin
            release_all_taken = cycle;
            check_release_all_entry();
          end
        end
      end
      THR_KIND_CAPS: begin
        seen_cap.caps = {caps.cap_level3, caps.cap_level2, caps.cap_level1};
        seen_cap.cycle = cycle;
        seen_cap.position = beats;
        seen_cap.ready_low = ready_low;
        seen_caps.push_back(seen_cap);
      end
      THR_KIND_RAISE, THR_KIND_RELEASE, THR_KIND_SET, THR_KIND_RESEND: begin
        p = beat.participant;
        if (beat.zero_low != '0) fail("bits 47:32 of a level command set");
        if (beat.kind == THR_KIND_RAISE && (beat.level == '0 || beat.classes == '0)) begin
          fail("a raise to level 0 or without classes");
        end
        if (beat.kind inside {THR_KIND_RELEASE, THR_KIND_SET} && beat.classes != '0) begin
          fail($sformatf("a %s with classes", kind_name(data[63:60])));
        end
        if (beat.kind == THR_KIND_RELEASE && beat.level != '0) fail("a release above level 0");
        if (beat.kind != THR_KIND_RESEND) sent_changes++;
        if (p >= ENTRIES) begin
          fail($sformatf("a command of participant %0d", p));
        end else if (seen_generation < 0) begin
          fail("a level command before the first release-all");
        end else begin
          command.kind = beat.kind;
          command.level = beat.level;
          command.classes = beat.classes;
          command.cycle = cycle;
          command.position = beats;
          command.ready_low = ready_low;
          command.generation = seen_generation;
          seen[p].push_back(command);
        end
      end
      default: fail($sformatf("beat with code %0d", data[63:60]));
    endcase
    beat_cycles.push_back(cycle);
    beats++;
  endfunction

  // A command at stream position p enters the FIFO no earlier than the beat at
  // p - THR_FIFO_DEPTH is taken, so release_ready before that beat let a second
  // release-all in while the first still waited.
  function automatic void check_release_all_entry();
    longint unsigned position;
    position = beats;
    if (position < THR_FIFO_DEPTH || !release_all_open || release_all_ready == 0) return;
    if (release_all_ready <= beat_cycles[position-THR_FIFO_DEPTH]) begin
      fail($sformatf(
           "release_ready at cycle %0d, before the release-all of the slot at cycle %0d can have entered the FIFO (beat %0d taken at cycle %0d)",
           release_all_ready, u_ref.release_all_cycle, position - THR_FIFO_DEPTH,
           beat_cycles[position-THR_FIFO_DEPTH]));
    end
  endfunction

  // every edge: outputs first, from the cycle before, then the slot the controller samples
  always @(posedge clk) begin
    if (!rst_n) begin
      u_ref.clear();
      clear_seen();
    end else begin
      if (!thr_tready) begin
        ready_low = cycle;
        ready_ever_low = 1'b1;
      end
      if (thr_tvalid && thr_tready) take_beat(thr_tdata);

      // counter pulses
      raise_count += raise_pulse;
      release_count += release_pulse;
      software_count += software_pulse;
      deferred_count += deferred_pulse;
      taken_count += taken_pulse;
      if (deferred_pulse && !ready_ever_low) fail("a level change deferred while the gateway took every beat");
      while (raise_applied < u_ref.raise_cycles.size() &&
             u_ref.raise_cycles[raise_applied] + LATENCY <= cycle) begin
        raise_applied++;
      end
      if (raise_count > u_ref.raise_cycles.size()) fail("more raise pulses than raises");
      if (raise_count < raise_applied) fail("a raise pulse is missing or late");
      while (release_applied < u_ref.release_due.size() &&
             u_ref.release_due[release_applied] + LATENCY <= cycle) begin
        release_applied++;
      end
      if (release_count > u_ref.release_items) fail("more release pulses than ended entries");
      if (release_count < release_applied) fail("a release at the end is missing or late");
      if (software_count > u_ref.software) fail("more software pulses than software commands");
      if (taken_count > beats || taken_count + 2 < beats) begin
        fail($sformatf("%0d taken pulses for %0d beats", taken_count, beats));
      end

      // table responses and command completion
      if (tbl_resp.valid) begin
        if (responses >= u_ref.reads.size()) begin
          fail("a table response without a throttle read");
        end else if (!u_ref.reads[responses].in_range) begin
          if (tbl_resp.data != '0) fail("a read out of range returned data");
          responses++;
        end else begin
          logic [TBL_DATA_W-1:0] expected, got;
          expected = u_ref.reads[responses].data;
          got = tbl_resp.data;
          got[2] = 1'b0;
          if (got !== expected) begin
            fail($sformatf(
                 "read of the slot at cycle %0d: level %0d classes %h end %0d hold %0d, expected level %0d classes %h end %0d hold %0d, other bits %0d",
                 u_ref.reads[responses].cycle, got[1:0], got[15:8], got[127:64], got[191:128],
                 expected[1:0], expected[15:8], expected[127:64], expected[191:128],
                 {got[255:192], got[63:16], got[7:3]} != '0));
          end
          responses++;
        end
      end
      if (cmd_done) begin
        if (flight.size() == 0) begin
          fail("cmd_done without a command");
        end else begin
          flight_t done;
          done = flight.pop_front();
          if (done.read >= 0 && responses <= done.read) begin
            if (u_ref.reads[done.read].in_range) fail("cmd_done of a throttle read before its response");
            else responses = done.read + 1;
          end
          if (done.release_all) begin
            release_all_flying = 1'b0;
            release_all_done = cycle;
          end
        end
      end
      if (flight.size() != 0 && flight[0].cycle + DONE_LIMIT < cycle) begin
        fail($sformatf("no cmd_done for the command of cycle %0d", flight[0].cycle));
        void'(flight.pop_front());
      end

      // a second release-all only once the first has entered the FIFO and
      // the sweep has made one whole pass after it
      if (release_ready && release_all_open && release_all_ready == 0 && !release_all_flying &&
          cycle > release_all_done + 1) begin
        release_all_ready = cycle;
        if (seen_release_alls == u_ref.release_alls.size()) check_release_all_entry();
      end
      if (release_ready && u_ref.release_all_seen && !release_all_flying &&
          cycle > release_all_done + 1 && u_ref.free_since < ENTRIES) begin
        fail($sformatf("release_ready after %0d free slots since the release-all",
                       u_ref.free_since));
      end
      if (!release_ready && u_ref.release_all_seen && !release_all_flying &&
          u_ref.release_pass_cycle != 0 && seen_release_alls == u_ref.release_alls.size() &&
          u_ref.release_pass_cycle + LATENCY < cycle && release_all_taken + LATENCY < cycle) begin
        fail("release_ready low a whole pass after the release-all and after its beat");
      end
      if (!release_ready && !u_ref.release_all_seen && u_ref.started &&
          u_ref.start_cycle + LATENCY < cycle) begin
        fail("release_ready low with no software release-all since the reset");
      end
      if (req.kind == SLOT_COMMAND && req.cmd.op == CMD_THR_RELEASE && u_ref.started &&
          !release_ready) begin
        fail("the testbench gave a release-all while release_ready was low");
      end

      // the slot
      if (u_ref.started && req.kind == SLOT_COMMAND) begin
        flight_t command;
        command.cycle = cycle;
        command.release_all = req.cmd.op == CMD_THR_RELEASE;
        command.read = req.cmd.op == CMD_TABLE_READ && req.cmd.table_id == TBL_THROTTLE ?
            int'(u_ref.reads.size()) : -1;
        flight.push_back(command);
        if (command.release_all) begin
          release_all_flying = 1'b1;
          release_all_open = 1'b1;
          release_all_ready = 0;
          release_all_taken = 0;
        end
      end
      if (verbose) begin
        int unsigned caps_before;
        caps_before = u_ref.caps_events.size();
        u_ref.step(req, cfg_pending, cfg_load, init_done, cycle);
        for (int unsigned k = caps_before; k < u_ref.caps_events.size(); k++) begin
          $display("%0d caps event %0d: %0d %0d %0d", cycle, k, u_ref.caps_events[k].caps[0],
                   u_ref.caps_events[k].caps[1], u_ref.caps_events[k].caps[2]);
        end
        if (req.kind == SLOT_COMMAND) $display("%0d command %0d index %0d", cycle, req.cmd.op, req.cmd.index);
        if (req.epoch && req.kind != SLOT_EMPTY) $display("%0d epoch", cycle);
      end else begin
        u_ref.step(req, cfg_pending, cfg_load, init_done, cycle);
      end
    end
    cycle <= cycle + 1;
  end

  // per participant, generation by generation
  int unsigned skipped_mandatory;
  int unsigned skipped_optional;

  // Event k can join the caps command of beat j, which carries event k - 1,
  // only while that command still waits: its beat not yet taken at the slot of
  // event k, and the gateway not taking every beat from well before event k - 1.
  function automatic bit caps_may_join(input int unsigned k, input int unsigned j);
    if (seen_caps[j].cycle <= u_ref.caps_events[k].cycle) return 1'b0;
    if (seen_caps[j].ready_low + SETTLE < u_ref.caps_events[k-1].cycle &&
        u_ref.caps_events[k-1].cycle + LATENCY < u_ref.caps_events[k].cycle) begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // The command of beat j cannot have entered the FIFO before its beat at
  // THR_FIFO_DEPTH positions earlier was taken, so an event that reached the
  // controller before then found it waiting and adds no caps command.
  function automatic bit caps_must_join(input int unsigned k, input int unsigned j);
    longint unsigned position;
    position = seen_caps[j].position;
    return position >= THR_FIFO_DEPTH &&
        beat_cycles[position-THR_FIFO_DEPTH] > u_ref.caps_events[k].cycle + LATENCY;
  endfunction

  // Beat j can carry the run of caps events k to m: its beat comes after
  // event k, events k + 1 to m may join it, it carries the caps of event m,
  // and event m + 1 did not have to join it.
  function automatic bit caps_run(input int unsigned j, input int unsigned k, input int unsigned m);
    if (seen_caps[j].cycle <= u_ref.caps_events[k].cycle) return 1'b0;
    for (int unsigned n = k + 1; n <= m; n++) if (!caps_may_join(n, j)) return 1'b0;
    if (seen_caps[j].caps != u_ref.caps_events[m].caps) return 1'b0;
    return m + 1 == u_ref.caps_events.size() || !caps_must_join(m + 1, j);
  endfunction

  // Splits the caps events into runs, one for each caps beat. Node (j, k)
  // stands for beat j carrying a run that starts at event k, and node
  // (count, k) for events k onwards still on their way, which a drained stream
  // does not allow. Only the nodes set in caps_allowed are used, and
  // caps_alive ends up holding the nodes that lie on a whole split.
  function automatic bit split_caps(input bit drained);
    int unsigned events;
    int unsigned count;
    bit          reach [];
    bit          found;
    events = u_ref.caps_events.size();
    count = seen_caps.size();
    caps_stride = events + 1;
    reach = new[(count + 1) * caps_stride];
    caps_alive = new[(count + 1) * caps_stride];
    foreach (reach[n]) reach[n] = 1'b0;
    foreach (caps_alive[n]) caps_alive[n] = 1'b0;
    reach[0] = caps_allowed[0];
    for (int unsigned j = 0; j < count; j++) begin
      for (int unsigned k = 0; k < events; k++) begin
        if (!reach[j*caps_stride+k]) continue;
        for (int unsigned m = k; m < events; m++) begin
          if (m > k && !caps_may_join(m, j)) break;
          if (caps_allowed[(j+1)*caps_stride+m+1] && caps_run(j, k, m)) begin
            reach[(j+1)*caps_stride+m+1] = 1'b1;
          end
        end
      end
    end
    found = 1'b0;
    for (int unsigned k = drained ? events : 0; k <= events; k++) begin
      caps_alive[count*caps_stride+k] = reach[count*caps_stride+k];
      found |= reach[count*caps_stride+k];
    end
    for (int j = int'(count) - 1; j >= 0; j--) begin
      for (int unsigned k = 0; k < events; k++) begin
        if (!reach[j*caps_stride+k]) continue;
        for (int unsigned m = k; m < events && !caps_alive[j*caps_stride+k]; m++) begin
          if (m > k && !caps_may_join(m, j)) break;
          if (caps_alive[(j+1)*caps_stride+m+1] && caps_run(j, k, m)) begin
            caps_alive[j*caps_stride+k] = 1'b1;
          end
        end
      end
    end
    return found;
  endfunction

  // earliest and latest slot at which each beat's run can start
  function automatic void caps_bounds();
    int unsigned events;
    int unsigned count;
    events = u_ref.caps_events.size();
    count = seen_caps.size();
    caps_low = new[count + 1];
    caps_high = new[count + 1];
    caps_open = 1'b0;
    for (int unsigned j = 0; j <= count; j++) begin
      caps_low[j] = '1;
      caps_high[j] = 0;
      for (int unsigned k = 0; k < events; k++) begin
        if (!caps_alive[j*caps_stride+k]) continue;
        if (u_ref.caps_events[k].cycle < caps_low[j]) caps_low[j] = u_ref.caps_events[k].cycle;
        if (u_ref.caps_events[k].cycle > caps_high[j]) caps_high[j] = u_ref.caps_events[k].cycle;
      end
    end
    caps_open = caps_alive[count*caps_stride+events];
  endfunction

  function automatic void show_caps();
    for (int unsigned n = 0; n < u_ref.caps_events.size() || n < seen_caps.size(); n++) begin
      if (n < u_ref.caps_events.size()) begin
        $display("  caps event %0d: slot %0d %0d %0d %0d", n, u_ref.caps_events[n].cycle,
                 u_ref.caps_events[n].caps[0], u_ref.caps_events[n].caps[1],
                 u_ref.caps_events[n].caps[2]);
      end
      if (n < seen_caps.size()) begin
        $display("  caps beat %0d: position %0d cycle %0d %0d %0d %0d", n, seen_caps[n].position,
                 seen_caps[n].cycle, seen_caps[n].caps[0], seen_caps[n].caps[1],
                 seen_caps[n].caps[2]);
      end
    end
  endfunction

  // every split that the caps beats allow
  function automatic void group_caps(input string name, input bit drained);
    caps_allowed = new[(seen_caps.size() + 1) * (u_ref.caps_events.size() + 1)];
    foreach (caps_allowed[n]) caps_allowed[n] = 1'b1;
    caps_orders.delete();
    caps_unsplit = !split_caps(drained);
    if (caps_unsplit) begin
      show_caps();
      fail($sformatf(
           "%s: %0d caps commands for %0d caps events, with no split into runs that wait at the head of the line and carry the caps of their last event",
           name, seen_caps.size(), u_ref.caps_events.size()));
      return;
    end
    caps_bounds();
  endfunction

  // A caps command is never overtaken and overtakes nothing, so a raise or set
  // is on the same side of every caps beat as its slot is of the first event
  // of the beat's run. While the participants are matched, each beat is taken
  // on its own with every run start of some split. Without a split the order
  // is not checked, the split having failed already.
  function automatic bit caps_in_order(input longint unsigned slot, input longint unsigned position);
    if (caps_unsplit) return 1'b1;
    foreach (seen_caps[j]) begin
      if (position > seen_caps[j].position ? slot < caps_low[j] : slot >= caps_high[j]) return 1'b0;
    end
    if (!caps_open && slot >= caps_high[seen_caps.size()]) return 1'b0;
    return 1'b1;
  endfunction

  // Then one split must put every matched raise and set on its side of every
  // caps beat at once.
  function automatic bit settle_caps(input string name, input bit drained);
    int unsigned     events;
    int unsigned     count;
    longint unsigned earliest [];
    longint unsigned latest  [];
    bit              previous [];
    if (caps_unsplit) return 1'b0;
    previous = caps_alive;
    events = u_ref.caps_events.size();
    count = seen_caps.size();
    earliest = new[count + 1];
    latest = new[count + 1];
    for (int unsigned j = 0; j <= count; j++) begin
      earliest[j] = 0;
      latest[j] = '1;
    end
    foreach (caps_orders[n]) begin
      for (int unsigned j = 0; j <= count; j++) begin
        if (j < count && caps_orders[n].position > seen_caps[j].position) begin
          if (caps_orders[n].last < latest[j]) latest[j] = caps_orders[n].last;
        end else if (caps_orders[n].first + 1 > earliest[j]) begin
          earliest[j] = caps_orders[n].first + 1;
        end
      end
    end
    for (int unsigned j = 0; j <= count; j++) begin
      for (int unsigned k = 0; k <= events; k++) begin
        caps_allowed[j*caps_stride+k] = caps_alive[j*caps_stride+k] &&
            (k == events || (u_ref.caps_events[k].cycle >= earliest[j] &&
                             u_ref.caps_events[k].cycle <= latest[j]));
      end
    end
    if (!split_caps(drained)) begin
      if (narrowing) begin
        caps_alive = previous;
        return 1'b0;
      end
      show_caps();
      for (int unsigned j = 0; j <= count; j++) begin
        $display("  run of caps beat %0d: from slot %0d to %0d, raises and sets put it at %0d to %0d",
                 j, caps_low[j], caps_high[j], earliest[j], latest[j]);
      end
      fail($sformatf(
           "%s: no split of the caps events puts every raise and set on its side of every caps command",
           name));
      caps_unsplit = 1'b1;
      return 1'b0;
    end
    return caps_alive != previous;
  endfunction

  function automatic void match_participant(input int unsigned p, input bit drained);
    int unsigned e;
    int unsigned o;
    int unsigned refresh_resends;
    int          last_generation;
    e = 0;
    o = 0;
    refresh_resends = 0;
    last_generation = int'(u_ref.generation);
    for (int g = 0; g <= last_generation; g++) begin
      change_t         expected   [$];
      command_t        observed   [$];
      int unsigned     i;
      longint unsigned start;
      expected.delete();
      observed.delete();
      while (e < u_ref.changes[p].size() && u_ref.changes[p][e].generation == g) begin
        expected.push_back(u_ref.changes[p][e]);
        e++;
      end
      while (o < seen[p].size() && seen[p][o].generation == g) begin
        observed.push_back(seen[p][o]);
        o++;
      end
      start = g == 0 ? u_ref.start_cycle : u_ref.release_alls[g-1];
      i = 0;
      foreach (observed[n]) begin
        command_t command;
        bit       found;
        command = observed[n];
        found = 1'b0;
        if (command.kind == THR_KIND_RESEND) begin
          logic            [1:0] previous_level;
          logic            [7:0] previous_held;
          longint unsigned       previous_cycle;
          longint unsigned       next_cycle;
          previous_level = i == 0 ? 2'd0 : expected[i-1].level;
          previous_held = i == 0 ? 8'd0 : expected[i-1].held;
          previous_cycle = i == 0 ? start : expected[i-1].cycle;
          next_cycle = i < expected.size() ? expected[i].cycle : command.cycle;
          // a refresh pass that met the entry at its present level
          if (command.level == previous_level && command.classes == previous_held &&
              command.level != '0) begin
            foreach (u_ref.refreshes[r]) begin
              if (!found && u_ref.refreshes[r].start < command.cycle &&
                  u_ref.refreshes[r].start < next_cycle &&
                  (u_ref.refreshes[r].finish == 0 || u_ref.refreshes[r].finish >= previous_cycle)) begin
                refresh_resends++;
                found = 1'b1;
              end
            end
          end
          // otherwise a deferred change
          for (int unsigned k = i; !found && k < expected.size(); k++) begin
            if (expected[k].cycle >= command.cycle) break;
            if (expected[k].level == command.level && expected[k].held == command.classes) begin
              for (int unsigned m = i; m <= k; m++) begin
                if (expected[m].optional || (expected[m].kind == THR_KIND_RELEASE && expected[m].deadline == 0)) begin
                  skipped_optional++;
                end else begin
                  skipped_mandatory++;
                end
              end
              i = k + 1;
              found = 1'b1;
            end
          end
        end else begin
          for (int unsigned j = i; !found && j < expected.size(); j++) begin
            if (expected[j].cycle >= command.cycle) break;
            if (expected[j].kind == command.kind && expected[j].level == command.level &&
                expected[j].classes == command.classes &&
                (command.kind == THR_KIND_RELEASE || caps_in_order(expected[j].cycle, command.position))) begin
              for (int unsigned m = i; m < j; m++) begin
                if (expected[m].optional || (expected[m].kind == THR_KIND_RELEASE && expected[m].deadline == 0)) begin
                  skipped_optional++;
                end else begin
                  skipped_mandatory++;
                end
              end
              if (command.ready_low + SETTLE < expected[j].cycle) begin
                if (command.kind != THR_KIND_RELEASE && command.cycle > expected[j].cycle + LATENCY) begin
                  fail($sformatf("participant %0d: %s of the slot at cycle %0d sent at cycle %0d",
                                 p, kind_name(command.kind), expected[j].cycle, command.cycle));
                end
                if (command.kind == THR_KIND_RELEASE && expected[j].deadline != 0 &&
                    command.cycle > expected[j].deadline + LATENCY) begin
                  fail($sformatf("participant %0d: release due by cycle %0d sent at cycle %0d", p,
                                 expected[j].deadline, command.cycle));
                end
              end
              if (command.kind != THR_KIND_RELEASE) begin
                caps_order_t order;
                order.position = command.position;
                order.first = expected[j].cycle;
                order.last = expected[j].cycle;
                for (int unsigned k = j + 1; narrowing && k < expected.size(); k++) begin
                  if (expected[k].cycle >= command.cycle) break;
                  if (expected[k].kind == command.kind && expected[k].level == command.level &&
                      expected[k].classes == command.classes &&
                      caps_in_order(expected[k].cycle, command.position)) begin
                    order.last = expected[k].cycle;
                  end
                end
                caps_orders.push_back(order);
              end
              i = j + 1;
              found = 1'b1;
            end
          end
        end
        if (!found && narrowing) return;
        if (!found) begin
          fail($sformatf(
               "participant %0d generation %0d: %s level %0d classes %h at cycle %0d matches no update after the %0d-th, or none on its side of the caps commands",
               p, g, kind_name(command.kind), command.level, command.classes, command.cycle, i));
          for (int unsigned k = 0; k < expected.size(); k++) begin
            $display("  expected %s level %0d classes %h held %h slot %0d deadline %0d optional %0d",
                     kind_name(expected[k].kind), expected[k].level, expected[k].classes,
                     expected[k].held, expected[k].cycle, expected[k].deadline,
                     expected[k].optional);
          end
          for (int unsigned k = 0; k < observed.size(); k++) begin
            $display("  seen %s level %0d classes %h at cycle %0d", kind_name(observed[k].kind),
                     observed[k].level, observed[k].classes, observed[k].cycle);
          end
          foreach (u_ref.refreshes[r]) begin
            if (u_ref.refreshes[r].start < command.cycle &&
                (u_ref.refreshes[r].finish == 0 || u_ref.refreshes[r].finish >= start)) begin
              $display("  refresh pass from cycle %0d to %0d", u_ref.refreshes[r].start,
                       u_ref.refreshes[r].finish);
            end
          end
          return;
        end
      end
      for (int unsigned m = i; m < expected.size(); m++) begin
        if (expected[m].optional || (expected[m].kind == THR_KIND_RELEASE && expected[m].deadline == 0)) begin
          skipped_optional++;
        end else begin
          skipped_mandatory++;
        end
      end
      if (drained && g == last_generation) begin
        logic [1:0] last_level;
        last_level = observed.size() == 0 ? 2'd0 : observed[$].level;
        if (last_level != u_ref.present_level(p)) begin
          fail($sformatf("participant %0d: last command carries level %0d, its level is %0d", p,
                         last_level, u_ref.present_level(p)));
        end
      end
    end
    if (o != seen[p].size()) fail($sformatf("participant %0d: commands after the last release-all", p));
    // a pass visits the entry once, and a refresh starts at most one pass
    if (refresh_resends > u_ref.refreshes.size()) begin
      fail($sformatf("participant %0d: %0d resends in %0d refresh passes", p, refresh_resends,
                     u_ref.refreshes.size()));
    end
  endfunction

  // The whole stream since the core reset against the reference. A drained
  // stream must be complete; before a reset only what was sent is checked.
  function automatic void check_stream(input string name, input bit drained);
    int          applied;
    skipped_mandatory = 0;
    skipped_optional = 0;
    group_caps(name, drained);
    // Each narrowing pass keeps the run starts that some matching of the
    // participants allows, taking every update that a command may stand for
    // from the earliest match on.
    narrowing = 1'b1;
    for (int unsigned pass = 0; !caps_unsplit && pass < 64; pass++) begin
      caps_orders.delete();
      for (int unsigned p = 0; p < ENTRIES; p++) match_participant(p, drained);
      if (!settle_caps(name, drained)) break;
      caps_bounds();
    end
    narrowing = 1'b0;
    skipped_mandatory = 0;
    skipped_optional = 0;
    caps_orders.delete();
    for (int unsigned p = 0; p < ENTRIES; p++) match_participant(p, drained);
    void'(settle_caps(name, drained));

    // refresh passes while the gateway took every beat
    foreach (u_ref.refreshes[r]) begin
      if (u_ref.refreshes[r].complete && ready_low < u_ref.refreshes[r].start) begin
        for (int unsigned p = 0; p < ENTRIES; p++) begin
          bit resent;
          resent = 1'b0;
          foreach (seen[p][n]) begin
            if (seen[p][n].kind == THR_KIND_RESEND && seen[p][n].cycle > u_ref.refreshes[r].start &&
                seen[p][n].cycle <= u_ref.refreshes[r].finish + LATENCY) begin
              resent = 1'b1;
            end
          end
          if (u_ref.refreshes[r].qualifies[p] && !resent) begin
            fail($sformatf("%s: no resend of participant %0d in the refresh pass of cycle %0d",
                           name, p, u_ref.refreshes[r].start));
          end
        end
      end
    end

    // release-all commands
    if (seen_release_alls > u_ref.release_alls.size() ||
        (drained && seen_release_alls != u_ref.release_alls.size())) begin
      fail($sformatf("%s: %0d release-all commands after the first, expected %0d", name,
                     seen_release_alls, u_ref.release_alls.size()));
    end
    if (!drained) return;
    if (seen_caps.size() != 0 && seen_caps[$].caps != u_ref.active.thr_cap) begin
      fail($sformatf("%s: the last caps command does not carry the present caps", name));
    end

    // counters
    applied = raise_count + release_count + u_ref.sets;
    if (deferred_count != applied - int'(sent_changes)) begin
      fail($sformatf("%s: %0d deferred pulses, %0d level changes applied and %0d sent", name,
                     deferred_count, applied, sent_changes));
    end
    if (deferred_count < skipped_mandatory || deferred_count > skipped_mandatory + skipped_optional) begin
      fail($sformatf("%s: %0d deferred pulses, %0d updates missing from the stream (%0d optional)",
                     name, deferred_count, skipped_mandatory + skipped_optional, skipped_optional));
    end
    if (raise_count != u_ref.raises) begin
      fail($sformatf("%s: %0d raise pulses, expected %0d", name, raise_count, u_ref.raises));
    end
    if (release_count < u_ref.mandatory_releases || release_count > u_ref.release_items) begin
      fail($sformatf("%s: %0d release pulses, expected %0d to %0d", name, release_count,
                     u_ref.mandatory_releases, u_ref.release_items));
    end
    if (software_count != u_ref.software) begin
      fail($sformatf("%s: %0d software pulses, expected %0d", name, software_count, u_ref.software));
    end
    if (taken_count != beats) fail($sformatf("%s: %0d taken pulses, %0d beats", name, taken_count, beats));
    if (responses != u_ref.reads.size()) begin
      fail($sformatf("%s: %0d table responses for %0d reads", name, responses, u_ref.reads.size()));
    end
    if (flight.size() != 0) fail($sformatf("%s: %0d commands without cmd_done", name, flight.size()));
    $display("%0d %s: %0d beats, %0d raises, %0d releases, %0d software, %0d deferred, %0d caps, %0d release-all, %0d reads",
             cycle, name, beats, raise_count, release_count, software_count, deferred_count,
             seen_caps.size(), seen_release_alls, responses);
  endfunction

  // stimulus
  longint unsigned now;
  bit              epoch_next;

  function automatic vq_thr_req_t empty_req();
    vq_thr_req_t r;
    r = '0;
    r.kind = SLOT_EMPTY;
    r.stream_time = now;
    return r;
  endfunction

  // Only a message slot can advance the pane number, so the epoch goes on the
  // next event slot.
  task automatic present(input vq_thr_req_t r);
    r.stream_time = now;
    if (r.kind == SLOT_EVENT && epoch_next) begin
      r.epoch = 1'b1;
      epoch_next = 1'b0;
    end
    req <= r;
    @(posedge clk);
    @(negedge clk);
  endtask

  task automatic idle(input int unsigned slots);
    repeat (slots) present(empty_req());
  endtask

  task automatic advance(input longint unsigned ns);
    now += ns;
  endtask

  task automatic trigger(input int unsigned p, input logic [7:0] mask);
    vq_thr_req_t r;
    r = empty_req();
    r.kind = SLOT_EVENT;
    r.participant = PARTICIPANT_W'(p);
    r.mask = mask;
    present(r);
  endtask

  task automatic event_only(input int unsigned p);
    vq_thr_req_t r;
    r = empty_req();
    r.kind = SLOT_EVENT;
    r.participant = PARTICIPANT_W'(p);
    present(r);
  endtask

  task automatic command(input vq_cmd_op_e op, input vq_table_e table_id, input logic [31:0] index,
                         input logic [CMD_DATA_W-1:0] data);
    vq_thr_req_t r;
    r = empty_req();
    r.kind = SLOT_COMMAND;
    r.cmd.op = op;
    r.cmd.table_id = table_id;
    r.cmd.index = index;
    r.cmd.data = data;
    present(r);
  endtask

  task automatic set_level(input logic [31:0] p, input int unsigned level,
                           input logic [31:0] duration_us, input logic [31:0] guard_us);
    logic [CMD_DATA_W-1:0] data;
    data = '0;
    data[1:0] = 2'(level);
    data[63:32] = duration_us;
    data[95:64] = guard_us;
    command(CMD_THR_SET, TBL_LIMITS, p, data);
  endtask

  task automatic read(input logic [31:0] p);
    command(CMD_TABLE_READ, TBL_THROTTLE, p, '0);
  endtask

  task automatic refresh();
    command(CMD_THR_REFRESH, TBL_LIMITS, 0, '0);
  endtask

  // A release-all waits, as software's command does, until the controller
  // takes one.
  task automatic release_all();
    int unsigned waited;
    waited = 0;
    while (!release_ready || release_all_flying) begin
      idle(1);
      waited++;
      if (waited > 4 * ENTRIES + 200) begin
        fail("release_ready stayed low");
        return;
      end
    end
    command(CMD_THR_RELEASE, TBL_LIMITS, 0, '0);
  endtask

  // a new configuration, loaded by the next slot that is not empty
  task automatic new_config(input vq_cfg_t c);
    cfg_pending <= c;
    idle(4);
    epoch_next = 1'b1;
  endtask

  function automatic vq_cfg_t base_config();
    vq_cfg_t c;
    c = '0;
    c.class_enable = 8'hFF;
    c.thr_enable = 1'b1;
    c.thr_max_level = 2'd3;
    c.thr_class = 8'hFF;
    c.thr_duration_us = 32'd100;
    c.thr_hold_us = 32'd10;
    c.thr_cap[0] = 14'd1000;
    c.thr_cap[1] = 14'd200;
    c.thr_cap[2] = 14'd50;
    return c;
  endfunction

  task automatic wait_init();
    int unsigned waited;
    waited = 0;
    while (!u_ref.started) begin
      idle(1);
      waited++;
      if (waited > INIT_LIMIT) $fatal(1, "tb_throttle: the initialization sweep did not end");
    end
  endtask

  // empty slots with the gateway taking every beat, until the stream is quiet
  task automatic drain(input string name);
    ready_mode_e mode;
    int unsigned quiet;
    mode = ready_mode;
    ready_mode = READY_STEADY;
    idle(3 * ENTRIES + 2 * LATENCY);
    quiet = 0;
    for (int unsigned n = 0; quiet < LATENCY; n++) begin
      idle(1);
      quiet = thr_tvalid || flight.size() != 0 ? 0 : quiet + 1;
      if (n > 20000) begin
        fail($sformatf("%s: the stream did not drain", name));
        break;
      end
    end
    check_stream(name, 1'b1);
    ready_mode = mode;
  endtask

  // the reference against levels worked by hand
  task automatic expect_level(input int unsigned p, input logic [1:0] level);
    if (u_ref.present_level(p) != level) begin
      fail($sformatf("reference: participant %0d at level %0d, worked out %0d", p,
                     u_ref.present_level(p), level));
    end
  endtask

  task automatic expect_times(input int unsigned p, input longint unsigned t_end,
                              input longint unsigned t_hold);
    if (u_ref.t_end[p] != t_end || u_ref.t_hold[p] != t_hold) begin
      fail($sformatf("reference: participant %0d end %0d hold %0d, worked out %0d and %0d", p,
                     u_ref.t_end[p], u_ref.t_hold[p], t_end, t_hold));
    end
  endtask

  function automatic int unsigned count_seen(input int unsigned p, input vq_thr_kind_e kind);
    int unsigned count;
    count = 0;
    for (int unsigned n = 0; n < seen[p].size(); n++) if (seen[p][n].kind == kind) count++;
    return count;
  endfunction

  task automatic core_reset(input vq_cfg_t c, input bit request_first);
    int unsigned waited;
    check_stream("before reset", 1'b0);
    rst_n = 1'b0;
    req = empty_req();
    repeat (3) @(negedge clk);
    cfg_pending = c;
    cfg_load = 1'b0;
    epoch_next = 1'b0;
    // The load comes in the first cycle, well inside the initialization sweep
    // at every size.
    req = empty_req();
    cfg_load = 1'b1;
    rst_n = 1'b1;
    @(posedge clk);
    @(negedge clk);
    cfg_load = 1'b0;
    if (!request_first) begin
      wait_init();
      return;
    end

    // a trigger in the first cycle that init_done allows
    waited = 0;
    while (!init_done) begin
      idle(1);
      waited++;
      if (waited > INIT_LIMIT) $fatal(1, "tb_throttle: the initialization sweep did not end");
    end
    trigger(1, 8'h01);
    if (!u_ref.started) fail("the reference did not start with init_done");
  endtask

  // directed cases
  task automatic case_post_reset();
    idle(LATENCY);
    if (beats < 2) fail("no release-all and caps after the initialization sweep");
    drain("post reset");
  endtask

  task automatic case_back_to_back();
    vq_cfg_t c;
    c = base_config();
    c.thr_hold_us = 0;
    new_config(c);
    for (int unsigned distance = 1; distance <= 12; distance++) begin
      int unsigned p;
      p = distance % ENTRIES;
      set_level(p, 0, 0, 0);
      advance(10);
      trigger(p, 8'h01);
      idle(distance - 1);
      advance(10);
      trigger(p, 8'h02);
      idle(distance - 1);
      advance(10);
      trigger(p, 8'h04);
      idle(distance - 1);
      read(p);
      expect_level(p, 3);
      idle(distance - 1);
      trigger(p, 8'h08);
      idle(distance - 1);
      read(p);
    end
    drain("back-to-back raises");

    // extensions inside the hold-off
    c.thr_hold_us = 50;
    new_config(c);
    for (int unsigned distance = 1; distance <= 12; distance++) begin
      int unsigned     p;
      longint unsigned first;
      p = (distance + 3) % ENTRIES;
      set_level(p, 0, 0, 0);
      advance(100);
      first = now;
      trigger(p, 8'h10);
      idle(distance - 1);
      advance(1000);
      trigger(p, 8'h20);
      read(p);
      expect_level(p, 1);
      expect_times(p, now + 100_000, first + 50_000);
      idle(distance - 1);
      advance(60_000);
      trigger(p, 8'h40);
      idle(distance - 1);
      read(p);
      expect_level(p, 2);
    end
    drain("back-to-back extensions");
  endtask

  task automatic case_neighbours();
    vq_cfg_t c;
    c = base_config();
    c.thr_hold_us = 0;
    new_config(c);
    for (int unsigned distance = 1; distance <= 4; distance++) begin
      int unsigned p;
      p = (distance * 3) % ENTRIES;
      set_level(p, 0, 0, 0);
      advance(10);
      trigger(p, 8'h01);
      idle(distance - 1);
      set_level(p, 2, 40, 0);
      idle(distance - 1);
      advance(10);
      trigger(p, 8'h80);
      idle(distance - 1);
      read(p);
      expect_level(p, 3);
      set_level(p, 0, 0, 5);
      idle(distance - 1);
      trigger(p, 8'h01);
      idle(distance - 1);
      read(p);
      expect_level(p, 0);
      advance(5000);
      trigger(p, 8'h03);
      read(p);
      expect_level(p, 1);
      set_level(p, 1, 0, 0);
      idle(distance - 1);
      read(p);
      trigger(p, 8'h05);
      read(p);
    end
    drain("neighbouring commands");
  endtask

  // stream time standing exactly at the end and at the hold-off end
  task automatic case_exact_end();
    vq_cfg_t c;
    c = base_config();
    c.thr_duration_us = 20;
    c.thr_hold_us = 20;
    new_config(c);
    set_level(6 % ENTRIES, 0, 0, 0);
    set_level(7 % ENTRIES, 2, 10, 0);
    trigger(6 % ENTRIES, 8'h01);
    advance(10_000);
    read(7 % ENTRIES);
    expect_level(7 % ENTRIES, 0);
    drain("end reached exactly");
    if (count_seen(7 % ENTRIES, THR_KIND_RELEASE) == 0) fail("no release at an end reached exactly");
    advance(10_000);
    read(6 % ENTRIES);
    expect_level(6 % ENTRIES, 0);
    trigger(6 % ENTRIES, 8'h02);
    expect_level(6 % ENTRIES, 1);
    drain("trigger at the hold-off end");
  endtask

  task automatic case_sweep_meets_trigger();
    vq_cfg_t     c;
    int unsigned p;
    int unsigned releases;
    c = base_config();
    c.thr_duration_us = 2;
    c.thr_hold_us = 0;
    new_config(c);
    p = 2 % ENTRIES;
    set_level(p, 0, 0, 0);
    releases = count_seen(p, THR_KIND_RELEASE);
    trigger(p, 8'h01);
    advance(3000);
    // the end has passed and no free slot has come since
    trigger(p, 8'h02);
    trigger(p, 8'h04);
    read(p);
    expect_level(p, 2);
    advance(3000);
    read(p);
    trigger(p, 8'h08);
    drain("trigger after the end");
    if (count_seen(p, THR_KIND_RELEASE) != releases) begin
      fail($sformatf("trigger after the end: a release of participant %0d before its raise", p));
    end

    // ended inside the hold-off: nothing, and the sweep releases it later
    c.thr_hold_us = 20;
    new_config(c);
    for (int unsigned q = 0; q < ENTRIES; q++) trigger(q, 8'h01);
    advance(5000);
    for (int unsigned q = 0; q < ENTRIES; q++) trigger(q, 8'h02);
    read(0);
    idle(ENTRIES / 2);
    for (int unsigned q = 0; q < ENTRIES; q++) trigger(q, 8'h02);
    advance(20_000);
    for (int unsigned q = 0; q < ENTRIES; q += 2) trigger(q, 8'h04);
    idle(1);
    for (int unsigned q = 1; q < ENTRIES; q += 2) trigger(q, 8'h08);
    drain("sweep and triggers");
  endtask

  task automatic case_fifo_full();
    vq_cfg_t c;
    c = base_config();
    c.thr_hold_us = 0;
    c.thr_duration_us = 1000;
    new_config(c);
    ready_mode = READY_STALLED;
    for (int unsigned level = 1; level <= 3; level++) begin
      for (int unsigned p = 0; p < ENTRIES && p < 16; p++) begin
        advance(10);
        trigger(p, 8'(1 << level));
      end
    end
    idle(2 * ENTRIES);
    release_all();
    for (int unsigned p = 0; p < ENTRIES && p < 12; p++) trigger(p, 8'h01);
    c.thr_cap[2] = 14'd7;
    new_config(c);
    trigger(0, 8'h10);
    for (int unsigned p = 0; p < ENTRIES && p < 12; p += 3) set_level(p, 3, 30, 0);
    refresh();
    idle(2 * ENTRIES);
    for (int unsigned p = 0; p < 4; p++) trigger(p, 8'h20);
    ready_mode = READY_STEADY;
    drain("full FIFO");
    if (deferred_count == 0) fail("full FIFO: nothing was deferred");
    if (count_seen(0, THR_KIND_RESEND) == 0) fail("full FIFO: no resend of participant 0");

    // a caps command waits at the head of the line with the FIFO full
    ready_mode = READY_STALLED;
    for (int unsigned p = 0; p < ENTRIES && p < 20; p++) set_level(p, 1 + p % 3, 500, 0);
    c.thr_cap[0] = 14'd999;
    new_config(c);
    for (int unsigned p = 0; p < 6; p++) trigger(p, 8'h40);
    idle(3);
    release_all();
    for (int unsigned p = 0; p < 6; p++) trigger(p, 8'h80);
    idle(ENTRIES);
    ready_mode = READY_STEADY;
    idle(20);
    for (int unsigned p = 0; p < 6; p++) trigger(p, 8'h01);
    drain("caps and release-all at the head of the line");
  endtask

  task automatic case_release_all();
    vq_cfg_t c;
    c = base_config();
    c.thr_hold_us = 0;
    new_config(c);
    for (int unsigned p = 0; p < ENTRIES && p < 8; p++) set_level(p, 2, 1000, 1000);
    trigger(1, 8'h01);
    release_all();
    trigger(1, 8'h02);
    read(1);
    read(2);
    trigger(2, 8'h04);
    expect_level(1, 1);
    // the second waits for release_ready
    release_all();
    read(2);
    trigger(3, 8'h01);
    idle(2);
    release_all();
    release_all();
    drain("release-all");
  endtask

  task automatic case_refresh();
    vq_cfg_t c;
    c = base_config();
    c.thr_duration_us = 100_000;
    new_config(c);
    for (int unsigned p = 0; p < ENTRIES; p += 2) set_level(p, 1 + p % 3, 1000, 0);
    refresh();
    idle(2 * ENTRIES);
    drain("refresh");
    refresh();
    idle(ENTRIES / 2);
    refresh();
    idle(2 * ENTRIES);
    for (int unsigned p = 0; p < ENTRIES; p += 2) begin
      if (count_seen(p, THR_KIND_RESEND) < 2) begin
        fail($sformatf("refresh: %0d resends of participant %0d", count_seen(p, THR_KIND_RESEND), p));
      end
    end
    drain("refresh restarted");
  endtask

  task automatic case_caps_at_trigger();
    vq_cfg_t     c;
    int unsigned p;
    p = 5 % ENTRIES;
    c = base_config();
    set_level(p, 0, 0, 0);
    c.thr_cap[0] = 14'd3000;
    c.thr_cap[1] = 14'd16383;
    c.thr_duration_us = 7;
    new_config(c);
    trigger(p, 8'h11);
    read(p);
    expect_times(p, now + 7000, now + 10_000);
    drain("caps at a trigger");
  endtask

  task automatic case_max_level();
    vq_cfg_t c;
    c = base_config();
    c.thr_hold_us = 0;
    new_config(c);
    release_all();
    trigger(0, 8'h01);
    trigger(0, 8'h01);
    trigger(0, 8'h01);
    expect_level(0, 3);
    c.thr_max_level = 2'd1;
    new_config(c);
    advance(50_000);
    trigger(0, 8'h02);
    read(0);
    expect_level(0, 3);
    expect_times(0, now + 100_000, now - 50_000);
    trigger(1, 8'h01);
    trigger(1, 8'h01);
    read(1);
    expect_level(1, 1);
    c.thr_max_level = 2'd0;
    new_config(c);
    trigger(1, 8'h02);
    trigger(2, 8'h04);
    trigger(2, 8'h04);
    set_level(3, 3, 50, 0);
    trigger(3, 8'h08);
    read(3);
    expect_level(3, 3);
    c.thr_max_level = 2'd2;
    new_config(c);
    trigger(1, 8'h20);
    trigger(1, 8'h20);
    expect_level(1, 2);
    drain("maximum level");
  endtask

  task automatic case_long_times();
    vq_cfg_t         c;
    longint unsigned hour;
    hour = 64'd3_600_000_000_000;
    c = base_config();
    c.thr_duration_us = 32'd4_000_000_000;
    c.thr_hold_us = 32'd3_700_000_000;
    new_config(c);
    now = 64'd9_000_000_000_000_000;
    trigger(0, 8'h01);
    read(0);
    advance(hour / 2);
    trigger(0, 8'h02);
    read(0);
    expect_level(0, 1);
    advance(hour / 2 + 64'd200_000_000_000);
    trigger(0, 8'h04);
    read(0);
    expect_level(0, 2);
    set_level(1, 2, 32'hFFFF_FFFF, 32'hFFFF_FFFF);
    read(1);
    // a jump of three hours ends both
    idle(8);
    advance(3 * hour);
    read(0);
    read(1);
    expect_level(0, 0);
    idle(2 * ENTRIES);
    trigger(1, 8'h01);
    read(1);
    expect_level(1, 1);
    // a guard of over an hour holds the next trigger off
    set_level(1, 0, 0, 32'hFFFF_FFFF);
    advance(hour);
    trigger(1, 8'h02);
    read(1);
    expect_level(1, 0);
    advance(hour);
    trigger(1, 8'h04);
    read(1);
    expect_level(1, 1);
    drain("long times");
  endtask

  task automatic case_disabled_and_others();
    vq_cfg_t c;
    c = base_config();
    c.thr_enable = 1'b0;
    c.thr_duration_us = 5;
    new_config(c);
    trigger(4 % ENTRIES, 8'h01);
    trigger(4 % ENTRIES, 8'h01);
    read(4 % ENTRIES);
    expect_level(4 % ENTRIES, 0);
    set_level(4 % ENTRIES, 2, 3, 0);
    event_only(4 % ENTRIES);
    read(4 % ENTRIES);
    advance(4000);
    idle(2 * ENTRIES);
    read(4 % ENTRIES);
    // out of range and other commands
    set_level(PARTICIPANTS, 1, 100, 0);
    set_level(32'hFFFF_FFFF, 2, 100, 0);
    idle(DONE_LIMIT);
    read(PARTICIPANTS);
    idle(DONE_LIMIT);
    read(32'hFFFF_FFFF);
    idle(DONE_LIMIT);
    command(CMD_SESSION_RESYNC, TBL_LIMITS, 3, '0);
    command(CMD_TABLE_READ, TBL_PARTICIPANT, 3, '0);
    command(CMD_TABLE_WRITE, TBL_LIMITS, 3, '1);
    command(CMD_TABLE_READ, TBL_MOMENTUM, 4, '0);
    refresh();
    drain("disabled, out of range and other commands");
  endtask

  // A release-all given only once release_ready allows it, after up to the
  // given number of empty slots.
  task automatic try_release_all(input int unsigned slots, output bit given);
    int unsigned waited;
    waited = 0;
    while ((!release_ready || release_all_flying) && waited < slots) begin
      idle(1);
      waited++;
    end
    given = release_ready && !release_all_flying;
    if (given) command(CMD_THR_RELEASE, TBL_LIMITS, 0, '0);
  endtask

  // refreshes, cap changes and release-alls behind a gateway that opens only
  // for a few beats every third round
  task automatic case_stall();
    vq_cfg_t     c;
    int unsigned given;
    int unsigned held;
    bit          taken;
    c = base_config();
    c.thr_hold_us = 0;
    new_config(c);
    ready_mode = READY_STALLED;
    given = 0;
    held = 0;
    for (int unsigned n = 0; n < 12; n++) begin
      for (int unsigned p = 0; p < 4; p++) trigger(p, 8'(1 << (n % 8)));
      try_release_all(n % 3 == 0 ? 2 * ENTRIES : 0, taken);
      if (taken) given++;
      else held++;
      refresh();
      c.thr_cap[n%3] = 14'(100 + n);
      new_config(c);
      trigger(n % ENTRIES, 8'h01);
      refresh();
      c.thr_cap[(n+1)%3] = 14'(300 + n);
      new_config(c);
      idle(ENTRIES);
      if (n % 3 == 2) begin
        ready_mode = READY_STEADY;
        idle(4);
        ready_mode = READY_STALLED;
      end
    end
    ready_mode = READY_STEADY;
    drain("release-all and caps behind a stalled gateway");
    if (given < 3 || held == 0) begin
      fail($sformatf("stalled gateway: %0d release-alls given and %0d held, the case needs 3 and 1",
                     given, held));
    end
  endtask

  // release-all and caps commands on their way to the gateway
  function automatic int unsigned waiting_heads();
    int unsigned heads;
    heads = u_ref.release_alls.size() - seen_release_alls;
    if (u_ref.caps_events.size() != 0 &&
        (seen_caps.size() == 0 || seen_caps[$].cycle <= u_ref.caps_events[$].cycle)) begin
      heads++;
    end
    return heads;
  endfunction

  // random traffic over few participants, so that they meet often
  task automatic random_traffic(input int unsigned slots);
    vq_cfg_t     c;
    int unsigned next_epoch;
    c = base_config();
    c.thr_duration_us = 40;
    c.thr_hold_us = 8;
    new_config(c);
    next_epoch = $urandom_range(800, 200);
    for (int unsigned n = 0; n < slots; n++) begin
      int unsigned p;
      int unsigned pick;
      p = $urandom_range(99, 0) < 60 ? $urandom_range(2, 0) : $urandom_range(ENTRIES - 1, 0);
      if ($urandom_range(999, 0) == 0) advance($urandom_range(400_000, 30_000));
      else advance($urandom_range(1500, 0));
      if (n == next_epoch) begin
        c.thr_enable = $urandom_range(9, 0) != 0;
        c.thr_max_level = 2'($urandom_range(3, 0));
        c.thr_duration_us = $urandom_range(100, 1);
        c.thr_hold_us = $urandom_range(2, 0) == 0 ? 0 : $urandom_range(30, 1);
        if ($urandom_range(3, 0) == 0 && (unbounded || waiting_heads() == 0)) begin
          c.thr_cap[$urandom_range(2, 0)] = 14'($urandom);
        end
        new_config(c);
        next_epoch = n + $urandom_range(900, 150);
      end
      pick = $urandom_range(99, 0);
      if (pick < 40) begin
        idle(1);
      end else if (pick < 58) begin
        trigger(p, 8'($urandom_range(255, 1)));
      end else if (pick < 72) begin
        event_only(p);
      end else if (pick < 84) begin
        read(p);
      end else if (pick < 91) begin
        set_level($urandom_range(49, 0) == 0 ? PARTICIPANTS : p, $urandom_range(3, 0),
                  $urandom_range(80, 0), $urandom_range(20, 0));
      end else if (pick < 93) begin
        if (release_ready && !release_all_flying && (unbounded || waiting_heads() == 0)) begin
          command(CMD_THR_RELEASE, TBL_LIMITS, 0, '0);
        end else begin
          idle(1);
        end
      end else if (pick < 94) begin
        if (unbounded || waiting_heads() == 0) refresh();
        else idle(1);
      end else begin
        command($urandom_range(1, 0) ? CMD_SESSION_RESYNC : CMD_TABLE_READ,
                vq_table_e'($urandom_range(11, 0)), p, '0);
      end
    end
  endtask

  string       test;
  string       ready;
  int unsigned slots;
  bit          early;
  bit          unbounded;

  initial begin
    errors = 0;
    narrowing = 1'b0;
    cycle = 0;
    now = 64'd1_000_000;
    epoch_next = 1'b0;
    ready_mode = READY_STEADY;
    burst = 0;
    thr_tready = 1'b1;
    req = '0;
    cfg_pending = base_config();
    cfg_load = 1'b0;
    rst_n = 1'b0;
    verbose = $test$plusargs("verbose");
    early = $test$plusargs("early");
    unbounded = 1'b0;
    if (!$value$plusargs("test=%s", test)) test = "directed";
    if (!$value$plusargs("ready=%s", ready)) ready = "steady";
    if (!$value$plusargs("slots=%d", slots)) slots = RANDOM_SLOTS;

    repeat (4) @(negedge clk);
    core_reset(base_config(), 1'b0);

    if (test == "directed") begin
      case_post_reset();
      case_back_to_back();
      case_neighbours();
      case_exact_end();
      case_sweep_meets_trigger();
      case_release_all();
      case_refresh();
      case_caps_at_trigger();
      case_max_level();
      case_disabled_and_others();
      case_fifo_full();
    end else if (test == "long") begin
      case_long_times();
    end else if (test == "stall") begin
      case_stall();
      unbounded = 1'b1;
      ready_mode = READY_LONG;
      random_traffic(slots);
      drain("random with heads unbounded");
    end else if (test == "random") begin
      case (ready)
        "steady": ready_mode = READY_STEADY;
        "random": ready_mode = READY_RANDOM;
        "long": ready_mode = READY_LONG;
        default: $fatal(1, "tb_throttle: unknown ready mode %s", ready);
      endcase
      random_traffic(slots);
      drain("random");
    end else if (test == "reset") begin
      // a core reset in mid-traffic with a beat held, and with +early a
      // trigger in the first cycle after the initialization sweep
      ready_mode = READY_RANDOM;
      random_traffic(3000);
      ready_mode = READY_STALLED;
      random_traffic(200);
      if (!thr_tvalid) fail("no beat held at the reset");
      core_reset(base_config(), early);
      ready_mode = READY_STEADY;
      read(1);
      drain("after reset");
      if (early && count_seen(1, THR_KIND_RAISE) != 1) begin
        fail($sformatf("%0d raises of the trigger in the first cycle after the initialization sweep",
                       count_seen(1, THR_KIND_RAISE)));
      end
      ready_mode = READY_LONG;
      random_traffic(slots);
      core_reset(base_config(), early);
      ready_mode = READY_RANDOM;
      random_traffic(slots / 4);
      drain("random after reset");
    end else begin
      $fatal(1, "tb_throttle: unknown test %s", test);
    end

    if (errors != 0) $fatal(1, "tb_throttle: %0d errors", errors);
    $display("PASS tb_throttle %s, %0d entries, gateway %s", test, ENTRIES, ready);
    $finish;
  end

endmodule
