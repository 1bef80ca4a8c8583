module tb_sketch;
  import vq_pkg::*, vq_cfg_pkg::*;

  parameter int unsigned RANDOM_SLOTS = 120000;
  parameter int unsigned HOT_PAIRS = 8;

  localparam int unsigned LATENCY = 8;
  localparam int unsigned INIT_LIMIT = 40000;
  localparam real E = 2.718281828459045;

  logic                       clk;
  logic                       rst_n;
  vq_cfg_t                    cfg_pending;
  logic                       cfg_load;
  vq_slot_t                   slot_in;
  vq_slot_t                   slot_out;
  vq_tbl_resp_t               tbl_resp;
  logic                       init_done;
  logic         [TOTAL_W-1:0] pre_restart;

  vq_sketch u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cfg_pending_i(cfg_pending),
      .cfg_load_i   (cfg_load),
      .slot_i       (slot_in),
      .slot_o       (slot_out),
      .tbl_resp_o   (tbl_resp),
      .init_done_o  (init_done),
      .pre_restart_i(pre_restart)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    #(2 * 64'd5000000);
    $fatal(1, "tb_sketch: watchdog expired");
  end

  // reference: per row and column, counts by sketch pane; the sketch is
  // emptied at a restart instead of moving a pane offset
  int unsigned         row_count           [longint unsigned];
  int unsigned         pair_symbol         [longint unsigned];
  int unsigned         pair_session        [longint unsigned];
  int unsigned         participant_messages[longint unsigned];
  logic         [31:0] ref_seed            [SKETCH_ROWS];
  vq_key_mode_e        ref_key_mode;
  logic         [31:0] ref_pane;
  logic         [31:0] ref_restart_pane;
  int unsigned         ref_restarts;
  bit                  ref_restarted;

  typedef struct {
    vq_slot_t              slot;
    bit                    read;
    logic [TBL_DATA_W-1:0] read_data;
    logic [31:0]           exact;
    logic [31:0]           window_total;
    bit                    check_accuracy;
  } expect_t;

  expect_t         expected        [          $];
  longint unsigned counted_events;
  longint unsigned reads;
  longint unsigned accuracy_events;
  longint unsigned accurate_events;
  longint unsigned collisions_seen;
  longint unsigned same_key_seen;
  int unsigned     all_count       [longint unsigned];
  longint unsigned last_column_key [SKETCH_ROWS];
  longint unsigned last_key;

  function automatic int unsigned column_of(input logic [31:0] key, input logic [31:0] seed);
    logic [63:0] product;
    product = 64'(key) * 64'(seed | 32'd1);
    return int'(product[31:0] >> (32 - SKETCH_W));
  endfunction

  function automatic longint unsigned row_key(input int unsigned row, input int unsigned column,
                                              input logic [31:0] pane);
    return (longint'(row) << 56) | (longint'(column) << 32) | longint'(pane);
  endfunction

  function automatic int unsigned get(ref int unsigned map[longint unsigned],
                                      input longint unsigned k);
    return map.exists(k) ? map[k] : 0;
  endfunction

  function automatic int unsigned window_sum(ref int unsigned map[longint unsigned],
                                             input longint unsigned prefix, input logic [31:0] pane,
                                             input logic [31:0] below);
    int unsigned sum = 0;
    for (int unsigned age = 0; age < PANES; age++) begin
      if (pane < age) break;
      if (pane - age >= below) continue;
      sum += get(map, prefix | longint'(pane - age));
    end
    return sum;
  endfunction

  function automatic logic [31:0] key_of(input vq_slot_t s, input vq_key_mode_e mode);
    return {s.msg.participant, (mode == KEY_SESSION) ? {8'd0, s.msg.session} : s.msg.symbol};
  endfunction

  task automatic model(input vq_slot_t slot, input vq_cfg_t pending,
                       output logic [TOTAL_W-1:0] pre);
    expect_t e;
    bit counted;
    logic [31:0] key;
    int unsigned column[SKETCH_ROWS];
    int unsigned current[SKETCH_ROWS];
    int unsigned smallest;
    int unsigned total;
    int unsigned estimate;
    longint unsigned prefix;

    if (slot.epoch) begin
      ref_key_mode = pending.key_mode;
      for (int r = 0; r < SKETCH_ROWS; r++) ref_seed[r] = pending.seed[r];
    end
    if (slot.kind != SLOT_EMPTY) ref_pane = slot.pane;
    if (slot.restart_sketch) begin
      row_count.delete();
      ref_restart_pane = ref_pane;
      ref_restarts++;
      ref_restarted = 1'b1;
    end

    e.slot = slot;
    e.slot.pair_estimate = '0;
    e.read = 1'b0;
    e.read_data = '0;
    e.exact = 0;
    e.window_total = 0;
    e.check_accuracy = 1'b0;
    pre = '0;

    counted = (slot.kind == SLOT_EVENT) && (slot.cause == CAUSE_NONE) &&
              (slot.msg.msg_type != MSG_HEARTBEAT) && !slot.op.second;
    if (counted) begin
      key = key_of(slot, ref_key_mode);
      // participant messages before the restart, as the directory gives them
      prefix = longint'(slot.msg.participant) << 32;
      participant_messages[prefix|longint'(ref_pane)] =
          get(participant_messages, prefix | longint'(ref_pane)) + 1;
      pre = ref_restarted ? window_sum(participant_messages, prefix, ref_pane, ref_restart_pane) :
          0;

      // conservative update of the current pane
      smallest = 32'hFFFF_FFFF;
      for (int r = 0; r < SKETCH_ROWS; r++) begin
        column[r]  = column_of(key, ref_seed[r]);
        current[r] = get(row_count, row_key(r, column[r], ref_pane));
        if (current[r] < smallest) smallest = current[r];
      end
      estimate = 32'hFFFF_FFFF;
      for (int r = 0; r < SKETCH_ROWS; r++) begin
        if (current[r] == smallest) row_count[row_key(r, column[r], ref_pane)] = current[r] + 1;
        total = window_sum(row_count, row_key(r, column[r], 0), ref_pane, 32'hFFFF_FFFF);
        if (total < estimate) estimate = total;
        if (last_column_key[r] == ((longint'(r) << 32) | column[r]) && (longint'(key) != last_key)) begin
          collisions_seen++;
        end
        last_column_key[r] = (longint'(r) << 32) | column[r];
      end
      if (longint'(key) == last_key) same_key_seen++;
      last_key = longint'(key);
      e.slot.pair_estimate = estimate + pre;

      // exact windowed count of the pair in both keyings
      prefix = (longint'(slot.msg.participant) << 48) | (longint'(slot.msg.symbol) << 32);
      pair_symbol[prefix|longint'(ref_pane)] = get(pair_symbol, prefix | longint'(ref_pane)) + 1;
      if (ref_key_mode == KEY_SYMBOL)
        e.exact = window_sum(pair_symbol, prefix, ref_pane, 32'hFFFF_FFFF);
      prefix = (longint'(slot.msg.participant) << 48) | (longint'(slot.msg.session) << 32);
      pair_session[prefix|longint'(ref_pane)] = get(pair_session, prefix | longint'(ref_pane)) + 1;
      if (ref_key_mode == KEY_SESSION)
        e.exact = window_sum(pair_session, prefix, ref_pane, 32'hFFFF_FFFF);
      all_count[ref_pane] = get(all_count, ref_pane) + 1;
      e.window_total = window_sum(all_count, 0, ref_pane, 32'hFFFF_FFFF);
      e.check_accuracy = !ref_restarted || (ref_pane - ref_restart_pane >= PANES);
      counted_events++;
    end

    if ((slot.kind == SLOT_COMMAND) && (slot.cmd.op == CMD_TABLE_READ) &&
        (slot.cmd.table_id == TBL_SKETCH)) begin
      e.read = 1'b1;
      reads++;
      if (slot.cmd.data[31:16] < SKETCH_WIDTH) begin
        e.read_data[31:0] = window_sum(row_count, row_key(slot.cmd.data[1:0], slot.cmd.data[31:16],
                                                          0), ref_pane, 32'hFFFF_FFFF);
        e.read_data[63:32] = 32'(PANE_TAG_W'(ref_pane));
      end
    end
    expected.push_back(e);
  endtask

  always @(negedge clk) begin
    if (rst_n && (expected.size() > LATENCY)) begin
      expect_t e;
      e = expected.pop_front();
      if (slot_out !== e.slot) begin
        $error("tb_sketch: slot out differs: kind %0d estimate %0d, expected %0d", slot_out.kind,
               slot_out.pair_estimate, e.slot.pair_estimate);
      end
      if (e.exact != 0) begin
        if (slot_out.pair_estimate < e.exact) begin
          $error("tb_sketch: estimate %0d below the exact count %0d", slot_out.pair_estimate,
                 e.exact);
        end
        if (e.check_accuracy) begin
          accuracy_events++;
          if (real'(slot_out.pair_estimate - e.exact) <= E / real'(SKETCH_WIDTH) *
                                                         real'(e.window_total)) begin
            accurate_events++;
          end
        end
      end
      if (tbl_resp.valid !== e.read) begin
        $error("tb_sketch: table response valid %b, expected %b", tbl_resp.valid, e.read);
      end else if (e.read && (tbl_resp.data !== e.read_data)) begin
        $error("tb_sketch: table response %h, expected %h", tbl_resp.data[63:0], e.read_data[63:0]);
      end
    end else if ((rst_n === 1'b1) && (slot_out !== '0)) begin
      // from the release of reset until the first slot driven after it,
      // whatever the start state
      $error("tb_sketch: slot out not empty before the first slot after reset: kind %0d cause %0d",
             slot_out.kind, slot_out.cause);
    end
  end

  // stimulus
  logic [31:0] pane_number;
  vq_slot_t    hot[HOT_PAIRS];

  task automatic drive(input vq_slot_t s);
    logic [TOTAL_W-1:0] pre;
    slot_in = s;
    model(s, cfg_pending, pre);
    pre_restart = pre;
    @(negedge clk);
  endtask

  function automatic vq_slot_t random_event();
    vq_slot_t s;
    int unsigned roll;
    s = '0;
    s.kind = SLOT_EVENT;
    s.index = $urandom;
    roll = $urandom_range(99);
    s.msg.msg_type = (roll < 35) ? MSG_ADD : (roll < 65) ? MSG_CANCEL : (roll < 75) ? MSG_REPLACE :
                     (roll < 93) ? MSG_EXECUTE : MSG_HEARTBEAT;
    s.msg.participant = 16'($urandom_range(PARTICIPANTS - 1));
    s.msg.symbol = 16'($urandom_range(SYMBOLS - 1));
    s.msg.session = 8'($urandom_range(SESSIONS - 1));
    s.msg.seq = $urandom;
    s.msg.order_id = $urandom;
    s.msg.timestamp = {32'd0, $urandom};
    s.cause = ($urandom_range(99) < 92) ? CAUSE_NONE : vq_cause_e'($urandom_range(CAUSES - 1, 1));
    return s;
  endfunction

  function automatic vq_slot_t hot_event();
    vq_slot_t s;
    s = random_event();
    s.msg.participant = hot[$urandom_range(HOT_PAIRS-1)].msg.participant;
    s.msg.symbol = hot[$urandom_range(HOT_PAIRS-1)].msg.symbol;
    s.msg.session = hot[$urandom_range(HOT_PAIRS-1)].msg.session;
    if ($urandom_range(1)) s = hot[$urandom_range(HOT_PAIRS-1)];
    s.cause = CAUSE_NONE;
    return s;
  endfunction

  // a commit: the pending set changes, and the next advancing slot, some
  // slots later, is the epoch
  task automatic new_seeds(inout vq_slot_t s);
    vq_slot_t idle;
    for (int r = 0; r < SKETCH_ROWS; r++) cfg_pending.seed[r] = $urandom;
    if ($urandom_range(2) == 0) cfg_pending.key_mode = vq_key_mode_e'(!cfg_pending.key_mode);
    idle = '0;
    repeat (2) drive(idle);
    s.epoch = 1'b1;
    s.restart_sketch = 1'b1;
  endtask

  // two keys that share the column of one row and not of another
  task automatic find_row_collision(output vq_slot_t a, output vq_slot_t b);
    logic [31:0] key_a;
    logic [31:0] key_b;
    for (int tries = 0; tries < 1000000; tries++) begin
      a = random_event();
      b = random_event();
      a.cause = CAUSE_NONE;
      b.cause = CAUSE_NONE;
      a.msg.msg_type = MSG_ADD;
      b.msg.msg_type = MSG_CANCEL;
      key_a = key_of(a, ref_key_mode);
      key_b = key_of(b, ref_key_mode);
      if ((key_a != key_b) && (column_of(
              key_a, ref_seed[1]
          ) == column_of(
              key_b, ref_seed[1]
          )) && (column_of(
              key_a, ref_seed[2]
          ) != column_of(
              key_b, ref_seed[2]
          ))) begin
        return;
      end
    end
    $fatal(1, "tb_sketch: no row collision found");
  endtask

  // a seed whose low bit is clear, built so that the product of an odd key
  // with the forced seed lies just above a column boundary: leaving the low
  // bit clear, in either half of the product, moves the column
  task automatic seed_low_bit();
    vq_slot_t    a;
    logic [31:0] key;
    logic [31:0] inverse;
    logic [31:0] target;
    a = hot[0];
    a.cause = CAUSE_NONE;
    a.msg.msg_type = MSG_ADD;
    a.msg.symbol = 16'(SYMBOLS - 1);
    a.msg.session = 8'(SESSIONS - 1);
    key = key_of(a, cfg_pending.key_mode);
    inverse = key;
    repeat (5) inverse = inverse * (32'd2 - key * inverse);
    target = ($urandom & ~((32'd1 << (32 - SKETCH_W)) - 1)) + 32'd1;
    pane_number += 1;
    cfg_pending.seed[0] = target * inverse - 32'd1;
    drive('0);
    a.epoch = 1'b1;
    a.restart_sketch = 1'b1;
    a.pane = pane_number;
    drive(a);
    a.epoch = 1'b0;
    a.restart_sketch = 1'b0;
    repeat (4) drive(a);
    a = '0;
    a.kind = SLOT_COMMAND;
    a.cmd.op = CMD_TABLE_READ;
    a.cmd.table_id = TBL_SKETCH;
    a.cmd.data[31:16] = 16'(column_of(key, cfg_pending.seed[0]));
    a.pane = pane_number;
    drive(a);
    a.cmd.data[31:16] = a.cmd.data[31:16] - 16'd1;
    drive(a);
  endtask

  // seeds and keys at the corners of the multiply, each pair as an epoch
  // that restarts the sketch, then a table read of its column in every row
  task automatic hash_corners();
    logic     [31:0] seeds       [6];
    logic     [47:0] keys        [4];
    vq_slot_t        a;
    vq_slot_t        read;
    logic     [31:0] key;
    seeds = '{32'hFFFF_FFFF, 32'h8000_0000, 32'hAAAA_AAAA, 32'h5555_5554, 32'h7FFF_FFFF, 32'hCCCC_CCCD};
    keys = '{48'hFFFF_FFFF_FF, 48'h8000_8001_80, 48'hAAAA_5555_A5, 48'h7FFF_0001_01};
    for (int c = 0; c < 12; c++) begin
      for (int r = 0; r < SKETCH_ROWS; r++) cfg_pending.seed[r] = seeds[(c+r)%6];
      cfg_pending.key_mode = vq_key_mode_e'(c % 2);
      pane_number += 1;
      drive('0);
      a = hot[0];
      a.cause = CAUSE_NONE;
      a.msg.msg_type = MSG_ADD;
      {a.msg.participant, a.msg.symbol, a.msg.session} = keys[c%4];
      a.epoch = 1'b1;
      a.restart_sketch = 1'b1;
      a.pane = pane_number;
      drive(a);
      key = key_of(a, cfg_pending.key_mode);
      read = '0;
      read.kind = SLOT_COMMAND;
      read.cmd.op = CMD_TABLE_READ;
      read.cmd.table_id = TBL_SKETCH;
      read.pane = pane_number;
      for (int r = 0; r < SKETCH_ROWS; r++) begin
        read.cmd.data[1:0] = 2'(r);
        read.cmd.data[31:16] = 16'(column_of(key, cfg_pending.seed[r]));
        drive(read);
      end
    end

    // random seeds again for the traffic that follows
    a = hot_event();
    pane_number += 1;
    new_seeds(a);
    a.pane = pane_number;
    drive(a);
  endtask

  task automatic directed_bursts();
    vq_slot_t a;
    vq_slot_t b;
    // one key back to back, across a pane advance
    a = hot[0];
    a.cause = CAUSE_NONE;
    a.msg.msg_type = MSG_ADD;
    for (int n = 0; n < 40; n++) begin
      if (n == 20) pane_number += 1;
      a.pane = pane_number;
      drive(a);
    end
    // two keys sharing one row word, alternating and in pairs
    find_row_collision(a, b);
    for (int n = 0; n < 60; n++) begin
      a.pane = pane_number;
      b.pane = pane_number;
      drive((n % 3 == 2) ? b : a);
      drive(b);
    end
  endtask

  task automatic random_slots(input int unsigned slots);
    vq_slot_t s;
    int unsigned roll;
    for (int unsigned n = 0; n < slots; n++) begin
      roll = $urandom_range(999);
      if (roll < 300) begin
        s = '0;
        s.kind = SLOT_EMPTY;
        s.pane = $urandom;
        drive(s);
        continue;
      end
      if (roll < 315) begin
        s = '0;
        s.kind = SLOT_COMMAND;
        s.cmd.op = CMD_TABLE_READ;
        s.cmd.table_id = ($urandom_range(9) == 0) ? TBL_PARTICIPANT : TBL_SKETCH;
        s.cmd.data[1:0] = 2'($urandom);
        s.cmd.data[31:16] = ($urandom_range(9) == 0) ? 16'($urandom) :
            16'($urandom_range(SKETCH_WIDTH - 1));
        s.pane = pane_number;
        drive(s);
        continue;
      end
      s = ($urandom_range(99) < 60) ? hot_event() : random_event();
      roll = $urandom_range(9999);
      if (roll < 300) begin
        pane_number += 1;
      end else if (roll < 320) begin
        pane_number += $urandom_range(PANES, 2);
      end else if (roll < 328) begin
        // a seed or key-mode switch in mid-stream
        pane_number += 1;
        new_seeds(s);
      end else if (roll < 331) begin
        // a new window length restarts every window
        pane_number += PANES;
        s.epoch = 1'b1;
        s.restart_all = 1'b1;
      end
      s.pane = pane_number;
      drive(s);
    end
  endtask

  task automatic reset_core(input int unsigned cycles);
    rst_n = 1'b0;
    slot_in = '0;
    pre_restart = '0;
    repeat (cycles) @(negedge clk);
    expected.delete();
    row_count.delete();
    pair_symbol.delete();
    pair_session.delete();
    participant_messages.delete();
    all_count.delete();
    ref_pane = '0;
    ref_restart_pane = '0;
    ref_restarts = 0;
    ref_restarted = 1'b0;
    pane_number = '0;
    rst_n = 1'b1;
  endtask

  task automatic start();
    int unsigned cycles = 0;
    while (!init_done) begin
      drive('0);
      cycles++;
      if (cycles > INIT_LIMIT) $fatal(1, "tb_sketch: initialization sweep too long");
    end
    // configuration loaded before the first message
    cfg_pending = '0;
    for (int r = 0; r < SKETCH_ROWS; r++) cfg_pending.seed[r] = $urandom;
    cfg_pending.key_mode = KEY_SYMBOL;
    cfg_load = 1'b1;
    ref_key_mode = cfg_pending.key_mode;
    for (int r = 0; r < SKETCH_ROWS; r++) ref_seed[r] = cfg_pending.seed[r];
    drive('0);
    cfg_load = 1'b0;
  endtask

  initial begin
    counted_events = 0;
    reads = 0;
    accuracy_events = 0;
    accurate_events = 0;
    collisions_seen = 0;
    same_key_seen = 0;
    last_key = '1;
    foreach (last_column_key[r]) last_column_key[r] = '1;
    cfg_pending = '0;
    cfg_load = 1'b0;
    reset_core(5);
    start();
    foreach (hot[i]) begin
      hot[i] = random_event();
      hot[i].cause = CAUSE_NONE;
      if (hot[i].msg.msg_type == MSG_HEARTBEAT) hot[i].msg.msg_type = MSG_ADD;
    end

    directed_bursts();
    seed_low_bit();
    hash_corners();
    random_slots(RANDOM_SLOTS);

    // reset in mid-traffic, then an event in the first cycle after the sweep
    reset_core(3);
    start();
    random_slots(RANDOM_SLOTS / 10);
    repeat (LATENCY + 2) drive('0);

    if (counted_events == 0 || reads == 0 || collisions_seen == 0 || same_key_seen == 0 ||
        ref_restarts == 0) begin
      $fatal(1, "tb_sketch: a case was not reached");
    end
    if (real'(accurate_events) < 0.99 * real'(accuracy_events)) begin
      $error("tb_sketch: %0d of %0d estimates within e/%0d of the window total", accurate_events,
             accuracy_events, SKETCH_WIDTH);
    end
    $display(
        "PASS tb_sketch width %0d: %0d counted, %0d reads, %0d back-to-back, %0d row collisions, %0d restarts, %0d of %0d estimates within e/width of the window total",
        SKETCH_WIDTH, counted_events, reads, same_key_seen, collisions_seen, ref_restarts,
        accurate_events, accuracy_events);
    $finish;
  end

endmodule
