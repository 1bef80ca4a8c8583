module tb_pdir;
  import vq_pkg::*, vq_cfg_pkg::*;

  parameter int unsigned RANDOM_SLOTS = 150000;
  parameter int unsigned HOT_PARTICIPANTS = 6;

  localparam int unsigned LATENCY = 7;
  localparam int unsigned INIT_LIMIT = 40000;

  logic                       clk;
  logic                       rst_n;
  vq_cfg_t                    cfg_pending;
  logic                       cfg_load;
  vq_slot_t                   slot_in;
  vq_slot_t                   slot_out;
  vq_tbl_resp_t               tbl_resp;
  logic                       init_done;
  logic         [TOTAL_W-1:0] pre_restart;

  vq_pdir u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cfg_pending_i(cfg_pending),
      .cfg_load_i   (cfg_load),
      .slot_i       (slot_in),
      .slot_o       (slot_out),
      .tbl_resp_o   (tbl_resp),
      .init_done_o  (init_done),
      .pre_restart_o(pre_restart)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    #(2 * 64'd5000000);
    $fatal(1, "tb_pdir: watchdog expired");
  end

  // reference state
  typedef struct {
    vq_slot_t              slot;
    vq_pd_counts_t         counts;
    logic [TOTAL_W-1:0]    pre_restart;
    bit                    read;
    logic [TBL_DATA_W-1:0] read_data;
  } expect_t;

  int unsigned            lane_count         [longint unsigned];
  logic            [31:0] ref_pane;
  logic            [31:0] ref_restart_pane;
  logic            [31:0] ref_fleeting_ns;
  logic            [31:0] ref_away_ticks;
  expect_t                expected           [$];
  longint unsigned        counted_events;
  longint unsigned        reads;
  longint unsigned        fleeting_events;
  longint unsigned        away_events;
  longint unsigned        pre_restart_events;

  function automatic longint unsigned lane_key(input int unsigned participant,
                                               input logic [31:0] pane, input int unsigned lane);
    return (longint'(participant) << 40) | (longint'(pane) << 3) | longint'(lane);
  endfunction

  function automatic int unsigned windowed(input int unsigned participant, input logic [31:0] pane,
                                           input int unsigned lane, input logic [31:0] below);
    int unsigned sum = 0;
    for (int unsigned age = 0; age < PANES; age++) begin
      logic [31:0] p;
      if (pane < age) break;
      p = pane - age;
      if (p >= below) continue;
      if (lane_count.exists(lane_key(participant, p, lane))) begin
        sum += lane_count[lane_key(participant, p, lane)];
      end
    end
    return sum;
  endfunction

  // the reference applies a slot at the time it is driven
  task automatic model(input vq_slot_t slot, input vq_cfg_t pending);
    expect_t e;
    bit counted;
    bit [PD_LANES-1:0] lanes;
    int unsigned participant;
    logic [31:0] lifetime;
    logic [32:0] behind;
    logic [31:0] best;
    bit best_valid;

    if (slot.epoch) begin
      ref_fleeting_ns = pending.fleeting_ns;
      ref_away_ticks  = pending.away_ticks;
    end
    if (slot.kind != SLOT_EMPTY) ref_pane = slot.pane;
    if (slot.restart_sketch) ref_restart_pane = ref_pane;

    e.slot = slot;
    e.slot.counts = '0;
    e.counts = '0;
    e.pre_restart = '0;
    e.read = 1'b0;
    e.read_data = '0;

    counted = (slot.kind == SLOT_EVENT) && (slot.cause == CAUSE_NONE) &&
              (slot.msg.msg_type != MSG_HEARTBEAT) && !slot.op.second;

    if (counted) begin
      participant = slot.msg.participant;
      lanes = '0;
      lanes[LANE_MESSAGES] = 1'b1;
      lanes[LANE_ADDS] = (slot.msg.msg_type == MSG_ADD);
      lanes[LANE_CANCELS] = (slot.msg.msg_type == MSG_CANCEL) || (slot.msg.msg_type == MSG_PARTIAL);
      lanes[LANE_EXECUTIONS] = (slot.msg.msg_type == MSG_EXECUTE);
      lifetime = slot.msg.timestamp[31:0] - slot.ot.add_time;
      lanes[LANE_FLEETING] = (slot.msg.msg_type == MSG_CANCEL) && (lifetime < ref_fleeting_ns);
      best_valid = (slot.msg.side == SIDE_BID) ? slot.bbo_before.bid_valid : slot.bbo_before.ask_valid;
      best = (slot.msg.side == SIDE_BID) ? slot.bbo_before.bid : slot.bbo_before.ask;
      if (slot.msg.side == SIDE_BID) begin
        behind = {1'b0, best} - {1'b0, slot.msg.price};
      end else begin
        behind = {1'b0, slot.msg.price} - {1'b0, best};
      end
      lanes[LANE_AWAY] = (slot.msg.msg_type == MSG_ADD) && !slot.suspect && !slot.quarantined &&
                         best_valid && !behind[32] && (behind[31:0] > ref_away_ticks);
      for (int l = 0; l < PD_LANES; l++) begin
        if (lanes[l]) begin
          if (lane_count.exists(lane_key(participant, ref_pane, l))) begin
            lane_count[lane_key(participant, ref_pane, l)]++;
          end else begin
            lane_count[lane_key(participant, ref_pane, l)] = 1;
          end
        end
        e.counts[l] = windowed(participant, ref_pane, l, 32'hFFFF_FFFF);
      end
      e.slot.counts = e.counts;
      e.pre_restart = windowed(participant, ref_pane, LANE_MESSAGES, ref_restart_pane);
      counted_events++;
      if (lanes[LANE_FLEETING]) fleeting_events++;
      if (lanes[LANE_AWAY]) away_events++;
      if (e.pre_restart != 0) pre_restart_events++;
    end

    if ((slot.kind == SLOT_COMMAND) && (slot.cmd.op == CMD_TABLE_READ) &&
        (slot.cmd.table_id == TBL_PARTICIPANT)) begin
      e.read = 1'b1;
      reads++;
      if (slot.cmd.index < PARTICIPANTS) begin
        for (int l = 0; l < PD_LANES; l++) begin
          e.read_data[32*l+:32] = windowed(slot.cmd.index, ref_pane, l, 32'hFFFF_FFFF);
        end
      end
    end
    expected.push_back(e);
  endtask

  // compare the output slot with the slot driven LATENCY cycles earlier
  always @(negedge clk) begin
    if (rst_n && (expected.size() > LATENCY)) begin
      expect_t e;
      e = expected.pop_front();
      if (slot_out !== e.slot) begin
        $error(
            "tb_pdir: slot out differs: kind %0d type %0d participant %0d counts %p, expected %p",
            slot_out.kind, slot_out.msg.msg_type, slot_out.msg.participant, slot_out.counts,
            e.slot.counts);
      end
      if (pre_restart !== e.pre_restart) begin
        $error("tb_pdir: pre-restart count %0d, expected %0d", pre_restart, e.pre_restart);
      end
      if (tbl_resp.valid !== e.read) begin
        $error("tb_pdir: table response valid %b, expected %b", tbl_resp.valid, e.read);
      end else if (e.read && (tbl_resp.data !== e.read_data)) begin
        $error("tb_pdir: table response %h, expected %h", tbl_resp.data[191:0], e.read_data[191:0]);
      end
    end else if ((rst_n === 1'b1) && (slot_out !== '0)) begin
      // from the release of reset until the first slot driven after it,
      // whatever the start state
      $error("tb_pdir: slot out not empty before the first slot after reset: kind %0d cause %0d",
             slot_out.kind, slot_out.cause);
    end
  end

  // stimulus
  logic [31:0] pane_number;
  int unsigned hot[HOT_PARTICIPANTS];
  vq_slot_t    last_event;

  function automatic vq_slot_t random_event();
    vq_slot_t s;
    int unsigned roll;
    s = '0;
    s.kind = SLOT_EVENT;
    s.port = 1'($urandom);
    s.index = $urandom;
    roll = $urandom_range(99);
    s.msg.msg_type = (roll < 30) ? MSG_ADD : (roll < 55) ? MSG_CANCEL : (roll < 65) ? MSG_PARTIAL :
                     (roll < 75) ? MSG_REPLACE : (roll < 92) ? MSG_EXECUTE : MSG_HEARTBEAT;
    s.msg.side = vq_side_e'($urandom_range(1));
    s.msg.session = 8'($urandom_range(SESSIONS - 1));
    s.msg.participant = ($urandom_range(99) < 70) ? 16'(hot[$urandom_range(HOT_PARTICIPANTS-1)]) :
        16'($urandom_range(PARTICIPANTS - 1));
    s.msg.symbol = 16'($urandom_range(SYMBOLS - 1));
    s.msg.seq = $urandom;
    s.msg.order_id = $urandom;
    s.msg.price = 32'd100000 + $urandom_range(400);
    s.msg.qty = $urandom_range(1000, 1);
    s.msg.timestamp = {32'($urandom), 32'($urandom)};
    s.cause = ($urandom_range(99) < 88) ? CAUSE_NONE : vq_cause_e'($urandom_range(CAUSES - 1, 1));
    // lifetimes around the fleeting limit, wrapping the low 32 bits at times
    roll = $urandom_range(9);
    s.ot.add_time = s.msg.timestamp[31:0] - ((roll < 3) ? ref_fleeting_ns - 32'(roll) + 32'd1 :
                                             (roll < 6) ? $urandom_range(2 * ref_fleeting_ns + 2) :
        (roll < 8) ? $urandom : 32'd0);
    s.ot.found = 1'b1;
    s.ot.participant = s.msg.participant[PARTICIPANT_W-1:0];
    // best prices around the away limit
    s.bbo_before.bid_valid = ($urandom_range(9) != 0);
    s.bbo_before.ask_valid = ($urandom_range(9) != 0);
    roll = $urandom_range(5);
    s.bbo_before.bid = s.msg.price + ref_away_ticks + 32'(roll) - 32'd2;
    s.bbo_before.ask = s.msg.price - ref_away_ticks - 32'(roll) + 32'd2;
    if ($urandom_range(9) == 0) s.bbo_before.bid = $urandom;
    s.suspect = ($urandom_range(19) == 0);
    s.quarantined = ($urandom_range(19) == 0);
    s.stream_time = s.msg.timestamp;
    return s;
  endfunction

  task automatic drive(input vq_slot_t s);
    slot_in = s;
    model(s, cfg_pending);
    @(negedge clk);
  endtask

  task automatic random_slots(input int unsigned slots);
    vq_slot_t s;
    int unsigned roll;
    for (int unsigned n = 0; n < slots; n++) begin
      roll = $urandom_range(999);
      if (roll < 300) begin
        // empty slots carry no pane, so give them a wrong one
        s = '0;
        s.kind = SLOT_EMPTY;
        s.pane = $urandom;
        drive(s);
        continue;
      end
      if (roll < 320) begin
        s = '0;
        s.kind = SLOT_COMMAND;
        s.cmd.op = CMD_TABLE_READ;
        s.cmd.table_id = ($urandom_range(9) == 0) ? TBL_SKETCH : TBL_PARTICIPANT;
        s.cmd.index = ($urandom_range(19) == 0) ? $urandom : ($urandom_range(1) == 0) ?
            32'(hot[$urandom_range(HOT_PARTICIPANTS-1)]) : 32'($urandom_range(PARTICIPANTS - 1));
        s.pane = pane_number;
        drive(s);
        continue;
      end
      if (roll < 335 && last_event.msg.msg_type == MSG_REPLACE) begin
        s = last_event;
        s.op.second = 1'b1;
        drive(s);
        continue;
      end
      s = random_event();
      roll = $urandom_range(999);
      if (roll < 40) begin
        pane_number += 1;
      end else if (roll < 44) begin
        pane_number += $urandom_range(PANES, 2);
      end else if (roll < 46) begin
        // an epoch, with new limits and at times a sketch restart
        pane_number += 1;
        s.epoch = 1'b1;
        cfg_pending.fleeting_ns = ($urandom_range(3) == 0) ? $urandom :
            32'd1000 + $urandom_range(3000);
        cfg_pending.away_ticks = $urandom_range(8);
        s.restart_sketch = ($urandom_range(1) == 0);
        // a new window length: 16 panes in place of the slot's own advance
        if ($urandom_range(3) == 0) begin
          s.restart_all = 1'b1;
          pane_number += PANES - 1;
        end
      end else if (roll < 48) begin
        // a pending set that no epoch loads yet
        cfg_pending.fleeting_ns = $urandom;
        cfg_pending.away_ticks  = $urandom;
      end
      s.pane = pane_number;
      s.pane_step = 5'(s.pane - ref_pane);
      last_event = s;
      drive(s);
    end
  endtask

  // back-to-back events of one participant around pane advances
  task automatic burst_one_participant();
    vq_slot_t s;
    for (int n = 0; n < 64; n++) begin
      s = random_event();
      s.msg.participant = 16'(hot[0]);
      s.cause = CAUSE_NONE;
      if (n % 9 == 0) pane_number += 1;
      if (n == 40) pane_number += PANES;
      s.pane = pane_number;
      drive(s);
    end
  endtask

  task automatic reset_core(input int unsigned cycles);
    rst_n   = 1'b0;
    slot_in = '0;
    repeat (cycles) @(negedge clk);
    expected.delete();
    lane_count.delete();
    ref_pane = '0;
    ref_restart_pane = '0;
    pane_number = '0;
    ref_fleeting_ns = '0;
    ref_away_ticks = '0;
    rst_n = 1'b1;
  endtask

  task automatic wait_init();
    int unsigned cycles = 0;
    while (!init_done) begin
      drive('0);
      cycles++;
      if (cycles > INIT_LIMIT) $fatal(1, "tb_pdir: initialization sweep too long");
    end
  endtask

  task automatic load_config();
    cfg_pending = '0;
    cfg_pending.fleeting_ns = 32'd2000;
    cfg_pending.away_ticks = 32'd3;
    cfg_load = 1'b1;
    ref_fleeting_ns = cfg_pending.fleeting_ns;
    ref_away_ticks = cfg_pending.away_ticks;
    drive('0);
    cfg_load = 1'b0;
  endtask

  initial begin
    counted_events = 0;
    reads = 0;
    fleeting_events = 0;
    away_events = 0;
    pre_restart_events = 0;
    cfg_pending = '0;
    cfg_load = 1'b0;
    last_event = '0;
    foreach (hot[i]) hot[i] = $urandom_range(PARTICIPANTS - 1);
    reset_core(5);
    wait_init();
    load_config();

    burst_one_participant();
    random_slots(RANDOM_SLOTS);

    // reset in mid-traffic, then an event in the first cycle after the sweep
    random_slots(500);
    reset_core(3);
    wait_init();
    load_config();
    random_slots(RANDOM_SLOTS / 10);

    repeat (LATENCY + 2) drive('0);
    if (counted_events == 0 || reads == 0 || fleeting_events == 0 || away_events == 0 ||
        pre_restart_events == 0) begin
      $fatal(
          1,
          "tb_pdir: a case was not reached: %0d counted, %0d reads, %0d fleeting, %0d away, %0d pre-restart",
          counted_events, reads, fleeting_events, away_events, pre_restart_events);
    end
    $display(
        "PASS tb_pdir participants %0d: %0d counted, %0d reads, %0d fleeting, %0d away, %0d pre-restart",
        PARTICIPANTS, counted_events, reads, fleeting_events, away_events, pre_restart_events);
    $finish;
  end

endmodule
