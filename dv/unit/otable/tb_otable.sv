module tb_otable;
  import vq_cfg_pkg::*;
  import vq_pkg::*;

  // numbers from the order table chapter
  localparam int unsigned LATENCY = 7;
  localparam int unsigned LATENCY_LIMIT = 12;
  localparam int unsigned SWEEP_CYCLES_MAX = OT_BUCKETS + 16;
  localparam int unsigned ENTRIES = OT_WAYS * OT_BUCKETS * OT_BUCKET_ENTRIES;
  localparam int unsigned LOAD_PERCENT = 90;
  localparam longint unsigned WATCHDOG_CYCLES = 4_000_000;
  localparam logic [3:0][31:0] MULT = {32'h27D4EB2F, 32'hC2B2AE3D, 32'h85EBCA77, 32'h9E3779B1};

  // clock and reset
  logic clk_i = 1'b0;
  logic rst_ni;
  longint unsigned cycle = 0;

  always #1 clk_i = ~clk_i;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
  end

  // design under test
  vq_cfg_t      cfg_pending_i;
  logic         cfg_load_i;
  vq_slot_t     slot_i;
  vq_slot_t     slot_o;
  vq_tbl_resp_t tbl_resp_o;
  logic         init_done_o;
  logic         stash_full_o;
  logic         relocation_o;
  logic         resync_ready_o;

  vq_order_table dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_pending_i (cfg_pending_i),
      .cfg_load_i    (cfg_load_i),
      .slot_i        (slot_i),
      .slot_o        (slot_o),
      .tbl_resp_o    (tbl_resp_o),
      .init_done_o   (init_done_o),
      .stash_full_o  (stash_full_o),
      .relocation_o  (relocation_o),
      .resync_ready_o(resync_ready_o)
  );

  int errors = 0;

  function automatic void fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
    if (errors > 20) begin
      $fatal(1, "too many errors");
    end
  endfunction

  always @(posedge clk_i) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  // reference model

  typedef logic [37:0] key_t;

  typedef struct {
    int unsigned symbol;
    int unsigned participant;
    logic        side;
    logic [31:0] price;
    logic [31:0] qty;
    logic [31:0] add_time;
    logic [3:0]  generation;
  } order_t;

  order_t orders[key_t];
  logic [3:0] generation[SYMBOLS];

  // keys held, for picking one at random
  key_t key_list[$];
  int key_pos[key_t];

  function automatic void model_put(input key_t key, input order_t o);
    if (!orders.exists(key)) begin
      key_pos[key] = key_list.size();
      key_list.push_back(key);
    end
    orders[key] = o;
  endfunction

  function automatic void model_remove(input key_t key);
    int   pos;
    key_t last;
    if (!orders.exists(key)) return;
    orders.delete(key);
    pos = key_pos[key];
    last = key_list[key_list.size()-1];
    key_list[pos] = last;
    key_pos[last] = pos;
    void'(key_list.pop_back());
    key_pos.delete(key);
  endfunction

  function automatic key_t key_of(input int unsigned session, input logic [31:0] id);
    return {session[5:0], id};
  endfunction

  function automatic logic live(input key_t key);
    return orders.exists(key) && (orders[key].generation == generation[orders[key].symbol]);
  endfunction

  // way bucket of a key, computed on 64 bits
  function automatic int unsigned bucket_of(input key_t key, input int way);
    logic [31:0] k;
    logic [63:0] product;
    k = key[31:0] ^ (32'(key[37:32]) << 26);
    product = 64'(k) * 64'(MULT[way]);
    return int'(product[31:0] >> (32 - $clog2(OT_BUCKETS)));
  endfunction

  // expectation of one output slot
  typedef struct {
    logic [31:0]     index;
    longint unsigned drive_cycle;
    vq_slot_t        slot;
    logic            resp_valid;
    logic [159:0]    resp;
    logic            full_allowed;
    logic            stale_either;
    key_t            key;
  } expect_t;

  expect_t expected[$];
  logic [31:0] next_index = 0;
  logic strict_stale = 1'b1;
  logic full_allowed = 1'b0;
  int table_full_seen = 0;
  int stash_full_seen = 0;
  int relocations_seen = 0;
  int checked = 0;

  function automatic vq_book_op_t book(input vq_book_kind_e kind, input logic second,
                                       input int unsigned symbol, input logic side,
                                       input logic [31:0] price, input logic [31:0] qty);
    vq_book_op_t op;
    op.kind = kind;
    op.second = second;
    op.symbol = SYMBOL_W'(symbol);
    op.side = vq_side_e'(side);
    op.price = price;
    op.qty = qty;
    return op;
  endfunction

  function automatic vq_ot_info_t info(input logic found, input order_t o,
                                       input logic [31:0] qty_after);
    vq_ot_info_t result;
    result.found = found;
    result.participant = PARTICIPANT_W'(o.participant);
    result.add_time = o.add_time;
    result.price = o.price;
    result.qty_before = found ? o.qty : 32'd0;
    result.qty_after = qty_after;
    return result;
  endfunction

  // applies an event to the model and returns the slot the table must give
  function automatic void model_event(inout vq_slot_t s, inout expect_t e,
                                      output vq_book_op_t second);
    key_t   key;
    order_t stored;
    order_t added;
    logic   held;
    logic   is_live;
    key = key_of(s.msg.session, s.msg.order_id);
    held = orders.exists(key);
    is_live = live(key);
    second = '0;
    e.key = key;
    if (held) begin
      stored = orders[key];
    end
    if (s.kind != SLOT_EVENT || s.cause != CAUSE_NONE || s.msg.msg_type == MSG_HEARTBEAT) begin
      return;
    end
    if (s.msg.msg_type == MSG_ADD) begin
      if (is_live) begin
        s.cause = CAUSE_DUP_ORDER;
        s.ot = info(1'b1, stored, stored.qty);
        return;
      end
      added.symbol = s.msg.symbol;
      added.participant = s.msg.participant;
      added.side = s.msg.side;
      added.price = s.msg.price;
      added.qty = s.msg.qty;
      added.add_time = s.msg.timestamp[31:0];
      added.generation = generation[s.msg.symbol];
      model_put(key, added);
      s.ot = info(1'b0, added, added.qty);
      s.ot.qty_before = '0;
      s.op = book(BOOK_ADD, 1'b0, added.symbol, added.side, added.price, added.qty);
      e.full_allowed = full_allowed;
      return;
    end
    if (!held) begin
      s.cause = CAUSE_UNKNOWN_ORDER;
      return;
    end
    if (!is_live) begin
      s.cause = CAUSE_STALE_ORDER;
      e.stale_either = !strict_stale;
      return;
    end
    s.ot = info(1'b1, stored, stored.qty);
    if (stored.participant != s.msg.participant || stored.symbol != s.msg.symbol ||
        stored.side != s.msg.side) begin
      s.cause = CAUSE_FIELD_MISMATCH;
      return;
    end
    if ((s.msg.msg_type == MSG_PARTIAL || s.msg.msg_type == MSG_EXECUTE) &&
        s.msg.qty > stored.qty) begin
      s.cause = CAUSE_OVER_RESTING;
      return;
    end
    case (s.msg.msg_type)
      MSG_CANCEL: begin
        model_remove(key);
        s.ot.qty_after = '0;
        s.op = book(BOOK_SUB, 1'b0, stored.symbol, stored.side, stored.price, stored.qty);
      end
      MSG_PARTIAL, MSG_EXECUTE: begin
        s.ot.qty_after = stored.qty - s.msg.qty;
        if (s.ot.qty_after == 0) begin
          model_remove(key);
        end else begin
          orders[key].qty = s.ot.qty_after;
        end
        s.op = book(BOOK_SUB, 1'b0, stored.symbol, stored.side, stored.price, s.msg.qty);
      end
      default: begin
        orders[key].price = s.msg.price;
        orders[key].qty = s.msg.qty;
        s.ot.qty_after = s.msg.qty;
        s.op = book(BOOK_SUB, 1'b0, stored.symbol, stored.side, stored.price, stored.qty);
        second = book(BOOK_ADD, 1'b1, stored.symbol, stored.side, s.msg.price, s.msg.qty);
      end
    endcase
  endfunction

  function automatic void model_command(inout vq_slot_t s, inout expect_t e);
    key_t key;
    if (s.kind != SLOT_COMMAND) begin
      return;
    end
    if (s.cmd.op == CMD_SYMBOL_RESYNC && s.cmd.index < SYMBOLS) begin
      generation[s.cmd.index] = generation[s.cmd.index] + 1'b1;
    end else if (s.cmd.op == CMD_TABLE_READ && s.cmd.table_id == TBL_ORDER) begin
      e.resp_valid = 1'b1;
      key = key_of(32'(s.cmd.data[37:32]), s.cmd.data[31:0]);
      if (s.cmd.data[39:38] == 2'b00 && live(key)) begin
        e.resp[0] = 1'b1;
        e.resp[15:4] = 12'(orders[key].participant);
        e.resp[31:16] = 16'(orders[key].symbol);
        e.resp[32] = orders[key].side;
        e.resp[95:64] = orders[key].price;
        e.resp[127:96] = orders[key].qty;
        e.resp[159:128] = orders[key].add_time;
      end
    end else if (s.cmd.op == CMD_TABLE_READ && s.cmd.table_id == TBL_SYMBOL) begin
      e.resp_valid = 1'b1;
      if (s.cmd.index < SYMBOLS) begin
        e.resp[7:4] = generation[s.cmd.index];
      end
    end
  endfunction

  // stale orders are gone once the scrubber has passed
  function automatic void model_scrubbed();
    key_t keys[$];
    foreach (orders[key]) begin
      if (!live(key)) begin
        keys.push_back(key);
      end
    end
    foreach (keys[i]) begin
      model_remove(keys[i]);
    end
  endfunction

  // driver

  vq_book_op_t second_pending = '0;

  task automatic apply(input vq_slot_t s);
    expect_t     e;
    vq_book_op_t second;
    @(negedge clk_i);
    e = '{default: '0};
    s.index = next_index;
    next_index++;
    if (second_pending.kind != BOOK_NONE && s.kind != SLOT_EMPTY) begin
      fail("testbench: the slot after a replace must be empty");
    end
    slot_i = s;
    e.index = s.index;
    e.drive_cycle = cycle;
    second = '0;
    if (init_done_o) begin
      model_event(s, e, second);
      model_command(s, e);
    end else begin
      e.resp_valid = s.kind == SLOT_COMMAND && s.cmd.op == CMD_TABLE_READ &&
          (s.cmd.table_id == TBL_ORDER || s.cmd.table_id == TBL_SYMBOL);
    end
    if (second_pending.kind != BOOK_NONE) begin
      s.op = second_pending;
    end
    second_pending = second;
    e.slot = s;
    expected.push_back(e);
  endtask

  task automatic idle(input int slots);
    repeat (slots) apply('0);
  endtask

  task automatic send(input vq_msg_type_e msg_type, input key_t key, input int unsigned symbol,
                      input int unsigned participant, input logic side, input logic [31:0] price,
                      input logic [31:0] qty);
    vq_slot_t s;
    s = '0;
    s.kind = SLOT_EVENT;
    s.msg.msg_type = msg_type;
    s.msg.session = 8'(key[37:32]);
    s.msg.order_id = key[31:0];
    s.msg.symbol = 16'(symbol);
    s.msg.participant = 16'(participant);
    s.msg.side = vq_side_e'(side);
    s.msg.price = price;
    s.msg.qty = qty;
    s.msg.timestamp = {32'h0000_0001, 32'(cycle * 7)};
    apply(s);
    if (msg_type == MSG_REPLACE) begin
      apply('0);
    end
  endtask

  // an event on a stored order, with the stored fields
  task automatic send_on(input vq_msg_type_e msg_type, input key_t key, input logic [31:0] price,
                         input logic [31:0] qty);
    order_t o;
    if (!orders.exists(key)) begin
      fail("testbench: send_on of a key the model does not hold");
      return;
    end
    o = orders[key];
    send(msg_type, key, o.symbol, o.participant, o.side, price, qty);
  endtask

  task automatic command(input vq_cmd_op_e op, input vq_table_e table_id, input logic [31:0] index,
                         input logic [127:0] data);
    vq_slot_t s;
    s = '0;
    s.kind = SLOT_COMMAND;
    s.cmd.op = op;
    s.cmd.table_id = table_id;
    s.cmd.index = index;
    s.cmd.data = data;
    apply(s);
  endtask

  task automatic read_order(input key_t key);
    command(CMD_TABLE_READ, TBL_ORDER, 0, {88'd0, 2'b00, key});
  endtask

  // monitor

  always @(posedge clk_i) begin
    if (stash_full_o) stash_full_seen++;
    if (relocation_o) relocations_seen++;
  end

  always @(posedge clk_i) begin
    expect_t  e;
    vq_slot_t want;
    if (rst_ni && expected.size() > 0 && cycle == expected[0].drive_cycle + LATENCY) begin
      e = expected.pop_front();
      want = e.slot;
      checked++;
      if (slot_o.index != e.index) begin
        fail($sformatf("slot %0d came out in place of %0d", slot_o.index, e.index));
      end else if (e.full_allowed && slot_o.cause == CAUSE_TABLE_FULL) begin
        table_full_seen++;
        if (orders.exists(e.key) && orders[e.key].add_time == want.ot.add_time) begin
          model_remove(e.key);
        end
        if (slot_o.op.kind != BOOK_NONE || slot_o.ot != '0) begin
          fail("table-full reject carries an operation");
        end
      end else if (e.stale_either && want.cause == CAUSE_STALE_ORDER &&
                   slot_o.cause == CAUSE_UNKNOWN_ORDER) begin
        if (slot_o.op != want.op || slot_o.ot != want.ot) begin
          fail("stale reject carries an operation");
        end
      end else if (slot_o !== want) begin
        fail($sformatf(
             "slot %0d: cause %s/%s op %0d/%0d qty %0d/%0d price %0d/%0d ot found %0d/%0d qty %0d/%0d",
             e.index,
             slot_o.cause.name(),
             want.cause.name(),
             slot_o.op.kind,
             want.op.kind,
             slot_o.op.qty,
             want.op.qty,
             slot_o.op.price,
             want.op.price,
             slot_o.ot.found,
             want.ot.found,
             slot_o.ot.qty_after,
             want.ot.qty_after
             ));
      end
      if (tbl_resp_o.valid !== e.resp_valid) begin
        fail($sformatf(
             "slot %0d: table response valid %b, want %b", e.index, tbl_resp_o.valid, e.resp_valid
             ));
      end else if (e.resp_valid && tbl_resp_o.data !== 256'(e.resp)) begin
        fail($sformatf(
             "slot %0d: table response %h, want %h", e.index, tbl_resp_o.data[159:0], e.resp));
      end
    end else if (rst_ni && tbl_resp_o.valid) begin
      fail("table response without a read");
    end
  end

  // test steps

  task automatic reset_dut();
    int waited;
    @(negedge clk_i);
    rst_ni = 1'b0;
    slot_i = '0;
    repeat (3) @(negedge clk_i);
    expected.delete();
    orders.delete();
    key_list.delete();
    key_pos.delete();
    foreach (generation[i]) generation[i] = '0;
    second_pending = '0;
    rst_ni = 1'b1;
    // a table read in the first cycle after reset, during the sweep
    command(CMD_TABLE_READ, TBL_SYMBOL, 0, '0);
    waited = 0;
    while (!init_done_o) begin
      idle(1);
      waited++;
      if (waited > SWEEP_CYCLES_MAX) begin
        $fatal(1, "reset sweep longer than %0d cycles", SWEEP_CYCLES_MAX);
      end
    end
    if (!resync_ready_o) begin
      fail("resync ready low after the sweep");
    end
  endtask

  task automatic drain();
    idle(LATENCY + 2);
    if (expected.size() > LATENCY + 2) begin
      fail("expectations left over");
    end
  endtask

  // random fields of a new order
  function automatic key_t fresh_key();
    key_t key;
    do begin
      key = {6'($urandom_range(0, SESSIONS - 1)), $urandom()};
    end while (orders.exists(
        key
    ));
    return key;
  endfunction

  task automatic add_random(input key_t key);
    send(MSG_ADD, key, $urandom_range(0, SYMBOLS - 1), $urandom_range(0, PARTICIPANTS - 1),
         1'($urandom), $urandom_range(1, 100_000), $urandom_range(1, 1000));
  endtask

  function automatic key_t any_order();
    return key_list[$urandom_range(0, key_list.size()-1)];
  endfunction

  // tests

  task automatic test_chains();
    key_t k;
    key_t j;
    k = key_of(5, 32'h0000_1234);
    // add then cancel in the next slot
    send(MSG_ADD, k, 3, 17, 0, 1000, 50);
    send_on(MSG_CANCEL, k, 0, 0);
    send(MSG_CANCEL, k, 3, 17, 0, 0, 0);
    // add, partial, replace, execute back to back
    send(MSG_ADD, k, 3, 17, 1, 2000, 80);
    send_on(MSG_PARTIAL, k, 0, 30);
    send_on(MSG_REPLACE, k, 2100, 60);
    send_on(MSG_EXECUTE, k, 0, 10);
    send_on(MSG_REPLACE, k, 2050, 40);
    send_on(MSG_REPLACE, k, 2040, 45);
    send_on(MSG_EXECUTE, k, 0, 45);
    send(MSG_PARTIAL, k, 3, 17, 1, 0, 1);
    // every reject cause met on the table
    j = key_of(63, 32'hFFFF_FFFF);
    send(MSG_CANCEL, j, 1, 1, 0, 0, 0);
    send(MSG_ADD, j, 1, 2, 0, 500, 9);
    send(MSG_ADD, j, 1, 2, 0, 500, 9);
    send(MSG_CANCEL, j, 1, 3, 0, 0, 0);
    send(MSG_CANCEL, j, 2, 2, 0, 0, 0);
    send(MSG_CANCEL, j, 1, 2, 1, 0, 0);
    send_on(MSG_EXECUTE, j, 0, 10);
    send_on(MSG_PARTIAL, j, 0, 9);
    // untouched slots
    begin
      vq_slot_t s;
      s = '0;
      s.kind = SLOT_EVENT;
      s.msg.msg_type = MSG_HEARTBEAT;
      apply(s);
      s.msg.msg_type = MSG_CANCEL;
      s.cause = CAUSE_CRC;
      apply(s);
    end
    // table reads
    send(MSG_ADD, j, 7, 200, 1, 32'hDEAD_BEEF, 123);
    read_order(j);
    read_order(k);
    command(CMD_TABLE_READ, TBL_ORDER, 0, {88'd0, 8'd64, 32'hFFFF_FFFF});
    command(CMD_TABLE_READ, TBL_SYMBOL, 7, '0);
    command(CMD_TABLE_READ, TBL_SYMBOL, SYMBOLS, '0);
    command(CMD_TABLE_READ, TBL_LEVEL, 7, '0);
    send_on(MSG_CANCEL, j, 0, 0);
    drain();
  endtask

  task automatic test_resync();
    key_t keys[8];
    key_t other;
    int unsigned symbol;
    symbol = SYMBOLS - 1;
    strict_stale = 1'b1;
    for (int i = 0; i < 8; i++) begin
      keys[i] = key_of(i, 32'h7700_0000 + i);
      send(MSG_ADD, keys[i], symbol, 9, i % 2, 400 + i, 10 + i);
    end
    other = key_of(9, 32'h7700_1000);
    send(MSG_ADD, other, 0, 9, 0, 300, 5);
    drain();
    command(CMD_SYMBOL_RESYNC, TBL_LIMITS, symbol, '0);
    send_on(MSG_CANCEL, keys[0], 0, 0);
    read_order(keys[1]);
    command(CMD_TABLE_READ, TBL_SYMBOL, symbol, '0);
    send_on(MSG_EXECUTE, keys[2], 0, 1);
    send(MSG_ADD, keys[3], symbol, 9, 0, 999, 4);
    send_on(MSG_PARTIAL, keys[3], 0, 1);
    read_order(keys[3]);
    read_order(other);
    drain();
    if (resync_ready_o) begin
      fail("resync ready high before the scrubber pass");
    end
    while (!resync_ready_o) begin
      idle(1);
    end
    drain();
    model_scrubbed();
    send(MSG_CANCEL, keys[4], symbol, 9, 0, 0, 0);
    read_order(keys[5]);
    send_on(MSG_CANCEL, keys[3], 0, 0);
    send_on(MSG_CANCEL, other, 0, 0);
    drain();
  endtask

  // keys whose four buckets all lie in the lowest eighth of each way
  task automatic region_keys(output key_t keys[$], input int count);
    key_t key;
    logic [31:0] id;
    id = 0;
    while (keys.size() < count) begin
      key = key_of(11, id);
      if (bucket_of(
              key, 0
          ) < OT_BUCKETS / 8 && bucket_of(
              key, 1
          ) < OT_BUCKETS / 8 && bucket_of(
              key, 2
          ) < OT_BUCKETS / 8 && bucket_of(
              key, 3
          ) < OT_BUCKETS / 8) begin
        keys.push_back(key);
      end
      id++;
    end
  endtask

  task automatic test_fill();
    key_t keys[$];
    key_t spare[$];
    key_t stash_key;
    int region;
    int full_before;
    int relocations_before;
    region = OT_BUCKETS / 8 * OT_WAYS * OT_BUCKET_ENTRIES;
    region_keys(keys, region + OT_STASH + 44);
    for (int i = 0; i < 4; i++) begin
      spare.push_back(keys.pop_back());
    end
    full_allowed = 1'b1;
    full_before  = stash_full_seen;
    foreach (keys[i]) begin
      send(MSG_ADD, keys[i], 4, 44, 0, 100 + i, 1 + i);
    end
    drain();
    full_allowed = 1'b0;
    if (table_full_seen == 0) fail("no table-full reject with the region overfilled");
    if (stash_full_seen == full_before) fail("no stash-full pulse");
    $display("fill: %0d keys, %0d table-full rejects", keys.size(), table_full_seen);

    // a relocation meeting an event on the same key, in either order
    for (int round = 0; round < 8; round++) begin
      stash_key = '0;
      for (int j = 0; j < OT_STASH; j++) begin
        if (dut.stash_live_q[j] && !dut.busy_q[j] && dut.stash_kicks_q[j] < 8) begin
          stash_key = dut.stash_q[j].key;
          break;
        end
      end
      if (!orders.exists(stash_key)) begin
        fail("stash key not in the model");
        break;
      end
      case (round)
        0: begin
          idle(1);
          send_on(MSG_CANCEL, stash_key, 0, 0);
        end
        1: begin
          send_on(MSG_PARTIAL, stash_key, 0, 1);
          idle(1);
          send_on(MSG_REPLACE, stash_key, 777, 3);
        end
        2: begin
          idle(1);
          send_on(MSG_REPLACE, stash_key, 778, 5);
          send_on(MSG_EXECUTE, stash_key, 0, 2);
        end
        3: begin
          send_on(MSG_CANCEL, stash_key, 0, 0);
          idle(2);
        end
        default: begin
          // the freed stash entry takes a new key, used in the next slots
          send_on(MSG_CANCEL, stash_key, 0, 0);
          send(MSG_ADD, spare[round-4], 4, 45, 1, 300, 20);
          send_on(MSG_PARTIAL, spare[round-4], 0, 5);
          if (round % 2 == 0) send_on(MSG_REPLACE, spare[round-4], 310, 7);
          send_on(MSG_EXECUTE, spare[round-4], 0, 7);
          if (round % 2 == 1) send_on(MSG_CANCEL, spare[round-4], 0, 0);
        end
      endcase
      read_order(stash_key);
      if (round >= 4) read_order(spare[round-4]);
      drain();
    end

    // free half the region, let relocation drain the stash, then check every key
    relocations_before = relocations_seen;
    foreach (keys[i]) begin
      if (i % 2 == 0 && live(keys[i])) begin
        send_on(MSG_CANCEL, keys[i], 0, 0);
      end
    end
    idle(4000);
    drain();
    if (relocations_seen == relocations_before) fail("no relocation after the region was freed");
    if (dut.stash_live_q != '0) fail("stash not drained");
    foreach (keys[i]) begin
      read_order(keys[i]);
    end
    foreach (keys[i]) begin
      if (live(keys[i])) begin
        send_on(MSG_CANCEL, keys[i], 0, 0);
      end
    end
    drain();
    $display("relocation: %0d settled", relocations_seen - relocations_before);
  endtask

  // random keys to the load target at one event every third slot, then a mix at that load
  task automatic test_load(input int events);
    int   target;
    int   live_count;
    key_t key;
    target = ENTRIES * LOAD_PERCENT / 100;
    full_allowed = 1'b0;
    strict_stale = 1'b1;
    while (orders.num() < target) begin
      add_random(fresh_key());
      idle(2);
    end
    for (int n = 0; n < events; n++) begin
      int pick;
      pick = $urandom_range(0, 99);
      if (pick < 30) begin
        if (orders.num() < target) add_random(fresh_key());
        else send_on(MSG_CANCEL, any_order(), 0, 0);
      end else if (pick < 50) begin
        send_on(MSG_CANCEL, any_order(), 0, 0);
        add_random(fresh_key());
      end else if (pick < 65) begin
        key = any_order();
        send_on(MSG_PARTIAL, key, 0, $urandom_range(1, orders[key].qty + 2));
      end else if (pick < 80) begin
        key = any_order();
        send_on(MSG_EXECUTE, key, 0, $urandom_range(1, orders[key].qty));
      end else if (pick < 90) begin
        key = any_order();
        send_on(MSG_REPLACE, key, $urandom_range(1, 100_000), $urandom_range(1, 1000));
      end else if (pick < 95) begin
        read_order(any_order());
      end else begin
        send(MSG_CANCEL, fresh_key(), 1, 1, 0, 0, 0);
      end
      idle(2);
    end
    drain();
    live_count = 0;
    for (int j = 0; j < OT_STASH; j++) begin
      live_count += dut.stash_live_q[j];
    end
    $display("load: %0d orders, %0d in the stash, %0d settled", orders.num(), live_count,
             relocations_seen);
    if (table_full_seen != 0) fail("table-full reject under the load target");
  endtask

  // dense random traffic on few keys with resyncs, reads and a reset in mid-traffic
  task automatic test_random(input int slots);
    key_t pool[$];
    key_t key;
    int resync_state;
    strict_stale = 1'b0;
    for (int i = 0; i < 48; i++) begin
      pool.push_back(key_of($urandom_range(0, 3), $urandom_range(0, 15)));
    end
    resync_state = 0;
    for (int n = 0; n < slots; n++) begin
      int pick;
      key  = pool[$urandom_range(0, pool.size()-1)];
      pick = $urandom_range(0, 99);
      if (resync_state == 1 && !resync_ready_o) resync_state = 2;
      if (resync_state == 2 && resync_ready_o) begin
        resync_state = 0;
      end
      if (pick < 25) begin
        send(MSG_ADD, key, $urandom_range(0, 3), $urandom_range(0, 3), 1'($urandom), $urandom_range(
             1, 50), $urandom_range(1, 20));
      end else if (pick < 60 && orders.exists(key)) begin
        vq_msg_type_e types[4] = '{MSG_CANCEL, MSG_PARTIAL, MSG_REPLACE, MSG_EXECUTE};
        send_on(types[$urandom_range(0, 3)], key, $urandom_range(1, 50), $urandom_range(1, 20));
      end else if (pick < 65) begin
        send($urandom_range(0, 1) ? MSG_CANCEL : MSG_EXECUTE, key, $urandom_range(0, 3),
             $urandom_range(0, 3), 1'($urandom), 5, $urandom_range(1, 20));
      end else if (pick < 72) begin
        read_order(key);
      end else if (pick < 73 && resync_state == 0 && resync_ready_o) begin
        command(CMD_SYMBOL_RESYNC, TBL_LIMITS, $urandom_range(0, 3), '0);
        resync_state = 1;
      end else if (pick < 75) begin
        command(CMD_TABLE_READ, TBL_SYMBOL, $urandom_range(0, 3), '0);
      end else begin
        idle(1);
      end
    end
    drain();
    // the model forgets stale orders only when no resync waits for its pass
    while (!resync_ready_o) idle(1);
    drain();
    model_scrubbed();
    foreach (pool[i]) read_order(pool[i]);
    drain();
  endtask

  initial begin
    string test;
    int    seed;
    int    slots;
    cfg_pending_i = '0;
    cfg_load_i = 1'b0;
    slot_i = '0;
    rst_ni = 1'b0;
    if (!$value$plusargs("test=%s", test)) test = "directed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("slots=%d", slots)) slots = 20_000;
    void'($urandom(seed));
    reset_dut();
    case (test)
      "directed": begin
        test_chains();
        test_resync();
        if (OT_BUCKETS <= 1024) test_fill();
        test_chains();
      end
      "load": begin
        test_load(slots);
      end
      "random": begin
        test_random(slots);
        // reset in mid-traffic, then the same again
        fork
          test_random(slots);
        join_none
        repeat (500) @(negedge clk_i);
        disable fork;
        reset_dut();
        test_random(slots / 4);
      end
      default: $fatal(1, "unknown test %s", test);
    endcase
    drain();
    $display("%0d slots checked, %0d stash-full pulses, %0d relocations", checked, stash_full_seen,
             relocations_seen);
    if (errors == 0) begin
      $display("PASS tb_otable %s", test);
      $finish;
    end else begin
      $fatal(1, "FAIL tb_otable %s: %0d errors", test, errors);
    end
  end

endmodule
