module tb_book;

  import vq_pkg::*;
  import vq_cfg_pkg::*;

  // figures from the book chapter of the reference manual
  localparam int unsigned LATENCY = 6;
  localparam int unsigned WINDOW = 256;
  localparam int unsigned GUARD = 64;
  localparam int unsigned FAR_LEVELS = 32;
  localparam longint unsigned MAX_ANCHOR = 64'hFFFF_FF00;
  localparam longint unsigned AGG_MAX = 64'hFFFF_FFFF;
  localparam int unsigned ROWS = 2 * SYMBOLS;

  logic clk;
  logic rst_n;
  vq_cfg_t cfg_pending;
  logic cfg_load;
  vq_slot_t slot_in;
  vq_slot_t slot_out;
  vq_tbl_resp_t resp;
  logic init_done;
  logic overflow_full;
  logic agg_overflow;
  logic crossed;
  logic suspect;

  vq_book dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_pending_i  (cfg_pending),
      .cfg_load_i     (cfg_load),
      .slot_i         (slot_in),
      .slot_o         (slot_out),
      .tbl_resp_o     (resp),
      .init_done_o    (init_done),
      .overflow_full_o(overflow_full),
      .agg_overflow_o (agg_overflow),
      .crossed_o      (crossed),
      .suspect_o      (suspect)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // watchdog
  longint unsigned cycle;
  longint unsigned max_cycles;

  always @(posedge clk) begin
    if (cycle > max_cycles) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  // expected results of one slot
  typedef struct {
    longint unsigned       stamp;
    bit                    care;
    vq_slot_t              slot;
    bit                    report;
    vq_bbo_t               prior;
    vq_bbo_t               after;
    bit                    suspect;
    bit                    resp;
    logic [TBL_DATA_W-1:0] resp_data;
    logic [TBL_DATA_W-1:0] resp_mask;
    bit                    overflow_full;
    bit                    agg_overflow;
    bit                    crossed;
    bit                    newly_suspect;
    string                 what;
    // an add whose placement depends on where the window is, judged when it comes out
    bit                    placement_open;
    int unsigned           symbol;
    bit                    side;
    int unsigned           price;
    longint unsigned       qty;
    longint unsigned       time_ns;
  } expect_t;

  expect_t exp_q[$];
  int unsigned errors;
  int unsigned checked;
  int unsigned pulses_seen[4];
  int unsigned placements_refused;

  task automatic fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
    if (errors >= 20) begin
      $fatal(1, "too many errors");
    end
  endtask

  function automatic string bbo_text(input vq_bbo_t b);
    return $sformatf("bid %0d:%0d ask %0d:%0d", b.bid_valid, b.bid, b.ask_valid, b.ask);
  endfunction

  task automatic check_outputs();
    expect_t  e;
    vq_slot_t want;
    if (exp_q.size() == 0 || exp_q[0].stamp + LATENCY + 1 != cycle) begin
      if (exp_q.size() != 0 && exp_q[0].stamp + LATENCY + 1 < cycle) begin
        fail("expected slot never came out");
      end
      return;
    end
    e = exp_q.pop_front();
    if (!e.care) return;
    checked++;
    if (e.placement_open) judge_placement(e);
    want = e.slot;
    want.bbo_before = e.report ? e.prior : '0;
    want.bbo_after = e.report ? e.after : '0;
    want.suspect = e.report ? e.suspect : 1'b0;
    if (slot_out.bbo_before !== want.bbo_before) begin
      fail($sformatf(
           "%s: bbo before %s, expected %s",
           e.what,
           bbo_text(
               slot_out.bbo_before
           ),
           bbo_text(
               want.bbo_before
           )
           ));
    end
    if (slot_out.bbo_after !== want.bbo_after) begin
      fail($sformatf(
           "%s: bbo after %s, expected %s",
           e.what,
           bbo_text(
               slot_out.bbo_after
           ),
           bbo_text(
               want.bbo_after
           )
           ));
    end
    if (slot_out.suspect !== want.suspect) begin
      fail($sformatf("%s: suspect %b, expected %b", e.what, slot_out.suspect, want.suspect));
    end
    if (slot_out !== want) begin
      fail($sformatf(
           "%s: slot fields not passed through (index %0d, expected %0d)",
           e.what,
           slot_out.index,
           want.index
           ));
    end
    if (resp.valid !== e.resp) begin
      fail($sformatf("%s: response valid %b, expected %b", e.what, resp.valid, e.resp));
    end else if (e.resp && ((resp.data & e.resp_mask) !== (e.resp_data & e.resp_mask))) begin
      fail($sformatf(
           "%s: response %h, expected %h (mask %h)",
           e.what,
           resp.data[127:0],
           e.resp_data[127:0],
           e.resp_mask[127:0]
           ));
    end else if (!e.resp && (resp.data !== '0)) begin
      fail($sformatf("%s: response data without valid", e.what));
    end
    if ({overflow_full, agg_overflow, crossed, suspect} !==
        {e.overflow_full, e.agg_overflow, e.crossed, e.newly_suspect}) begin
      fail($sformatf(
           "%s: pulses full %b agg %b crossed %b suspect %b, expected %b %b %b %b",
           e.what,
           overflow_full,
           agg_overflow,
           crossed,
           suspect,
           e.overflow_full,
           e.agg_overflow,
           e.crossed,
           e.newly_suspect
           ));
    end
    pulses_seen[0] += overflow_full;
    pulses_seen[1] += agg_overflow;
    pulses_seen[2] += crossed;
    pulses_seen[3] += suspect;
  endtask

  // the driver moves slots on the falling edge, the monitor checks on the rising edge
  // what the previous rising edge produced
  always @(posedge clk) begin
    check_outputs();
  end


  // Re-centering steps of one side as the book writes them. The bound test times the
  // move from outside, since any read of the side would itself delay the steps.
  bit watch_on;
  int unsigned watch_row;
  longint unsigned watch_target;
  int unsigned watch_steps;
  longint unsigned watch_done;

  always @(posedge clk) begin
    if (watch_on && (dut.u_side.res_o.kind == vq_book_pkg::SOP_STEP) &&
        (2 * int'(dut.u_side.res_o.symbol) + int'(dut.u_side.res_o.side) == watch_row)) begin
      watch_steps++;
      if ((watch_done == 0) && (dut.u_side.res_o.row.anchor == watch_target)) watch_done = cycle;
    end
  end

  // reference book and the testbench's own orders
  typedef struct {
    int unsigned     symbol;
    bit              side;
    int unsigned     price;
    longint unsigned qty;
  } order_t;

  longint unsigned book_ref[ROWS][int unsigned];
  longint unsigned order_sum[ROWS][int unsigned];
  bit suspect_ref[SYMBOLS];
  bit lost_ref[SYMBOLS];
  bit cross_ref[SYMBOLS];
  longint unsigned since_ref[SYMBOLS];
  longint unsigned grace_active;
  order_t orders[int unsigned];
  int unsigned live_ids[$];
  int unsigned next_id;
  int unsigned next_index;
  longint unsigned now_ns;

  function automatic int unsigned row_of(input int unsigned symbol, input bit side);
    return 2 * symbol + side;
  endfunction

  function automatic vq_bbo_t ref_bbo(input int unsigned symbol);
    vq_bbo_t b;
    int unsigned p;
    b = '0;
    if (book_ref[row_of(symbol, 0)].last(p) != 0) begin
      b.bid_valid = 1'b1;
      b.bid = p;
    end
    if (book_ref[row_of(symbol, 1)].first(p) != 0) begin
      b.ask_valid = 1'b1;
      b.ask = p;
    end
    return b;
  endfunction

  function automatic longint unsigned ref_level(input int unsigned symbol, input bit side,
                                                input int unsigned price);
    int unsigned row;
    row = row_of(symbol, side);
    if (lost_ref[symbol]) begin
      return book_ref[row].exists(price) ? book_ref[row][price] : 0;
    end
    // the book must hold exactly what the live orders add up to
    return order_sum[row].exists(price) ? order_sum[row][price] : 0;
  endfunction

  function automatic void mark(input int unsigned symbol, input bit cause, inout expect_t e);
    e.newly_suspect = cause && !suspect_ref[symbol];
    if (cause) suspect_ref[symbol] = 1'b1;
    e.suspect = suspect_ref[symbol];
  endfunction

  function automatic void ref_op(input int unsigned symbol, input bit side, input bit add,
                                 input int unsigned price, input longint unsigned qty,
                                 input bit crossing, input longint unsigned t, input bit not_placed,
                                 inout expect_t e);
    int unsigned row;
    longint unsigned level;
    bit cause;
    bit is_crossed;
    row = row_of(symbol, side);
    cause = 1'b0;
    e.report = 1'b1;
    e.prior = ref_bbo(symbol);
    level = book_ref[row].exists(price) ? book_ref[row][price] : 0;
    if (add) begin
      if (not_placed) begin
        e.overflow_full = 1'b1;
        cause = 1'b1;
        lost_ref[symbol] = 1'b1;
      end else if (level + qty > AGG_MAX) begin
        e.agg_overflow = 1'b1;
        cause = 1'b1;
        lost_ref[symbol] = 1'b1;
      end else if (level + qty != 0) begin
        book_ref[row][price] = level + qty;
      end
    end else if (level > qty) begin
      book_ref[row][price] = level - qty;
    end else if (book_ref[row].exists(price)) begin
      book_ref[row].delete(price);
    end
    e.after = ref_bbo(symbol);
    if (crossing) begin
      is_crossed = e.after.bid_valid && e.after.ask_valid && (e.after.bid >= e.after.ask);
      if (!is_crossed) begin
        cross_ref[symbol] = 1'b0;
      end else if (!cross_ref[symbol]) begin
        cross_ref[symbol] = 1'b1;
        since_ref[symbol] = t;
      end else if (t - since_ref[symbol] > grace_active) begin
        e.crossed = 1'b1;
        cause = 1'b1;
      end
    end
    mark(symbol, cause, e);
  endfunction

  function automatic void ref_reset();
    for (int r = 0; r < ROWS; r++) begin
      book_ref[r].delete();
      order_sum[r].delete();
    end
    for (int s = 0; s < SYMBOLS; s++) begin
      suspect_ref[s] = 1'b0;
      lost_ref[s] = 1'b0;
      cross_ref[s] = 1'b0;
      since_ref[s] = 0;
    end
    orders.delete();
    live_ids.delete();
  endfunction

  function automatic void sum_add(input int unsigned row, input int unsigned price,
                                  input longint signed delta);
    longint unsigned level;
    level = order_sum[row].exists(price) ? order_sum[row][price] : 0;
    level = level + delta;
    if (level == 0) order_sum[row].delete(price);
    else order_sum[row][price] = level;
  endfunction

  function automatic void drop_live(input int unsigned id);
    for (int i = 0; i < live_ids.size(); i++) begin
      if (live_ids[i] == id) begin
        live_ids[i] = live_ids[live_ids.size()-1];
        void'(live_ids.pop_back());
        break;
      end
    end
    orders.delete(id);
  endfunction

  // slots
  function automatic vq_slot_t blank_slot();
    vq_slot_t s;
    s = '0;
    s.index = next_index;
    next_index++;
    // fields that belong to other units must pass untouched
    s.pane = $urandom;
    s.port = 1'(next_index);
    s.counts[1] = $urandom;
    s.pair_estimate = $urandom;
    s.bbo_before = '{bid_valid: 1'b1, bid: $urandom, ask_valid: 1'b0, ask: $urandom};
    s.bbo_after = '{bid_valid: 1'b0, bid: $urandom, ask_valid: 1'b1, ask: $urandom};
    s.suspect = 1'($urandom);
    return s;
  endfunction

  function automatic expect_t quiet(input string what);
    expect_t e;
    e.stamp = 0;
    e.care = 1'b1;
    e.slot = '0;
    e.report = 1'b0;
    e.prior = '0;
    e.after = '0;
    e.suspect = 1'b0;
    e.resp = 1'b0;
    e.resp_data = '0;
    e.resp_mask = '0;
    e.overflow_full = 1'b0;
    e.agg_overflow = 1'b0;
    e.crossed = 1'b0;
    e.newly_suspect = 1'b0;
    e.what = what;
    e.placement_open = 1'b0;
    e.symbol = 0;
    e.side = 1'b0;
    e.price = 0;
    e.qty = 0;
    e.time_ns = 0;
    return e;
  endfunction

  function automatic vq_slot_t event_slot(input vq_msg_type_e kind, input int unsigned symbol,
                                          input bit side, input int unsigned price,
                                          input longint unsigned qty, input int unsigned id);
    vq_slot_t s;
    s = blank_slot();
    s.kind = SLOT_EVENT;
    s.msg.msg_type = kind;
    s.msg.symbol = 16'(symbol);
    s.msg.side = vq_side_e'(side);
    s.msg.price = price;
    s.msg.qty = 32'(qty);
    s.msg.order_id = id;
    s.msg.timestamp = now_ns;
    s.stream_time = now_ns;
    return s;
  endfunction

  function automatic vq_book_op_t book_op(input bit add, input int unsigned symbol, input bit side,
                                          input int unsigned price, input longint unsigned qty,
                                          input bit second);
    vq_book_op_t op;
    op.kind = add ? BOOK_ADD : BOOK_SUB;
    op.second = second;
    op.symbol = SYMBOL_W'(symbol);
    op.side = vq_side_e'(side);
    op.price = price;
    op.qty = 32'(qty);
    return op;
  endfunction

  // The tests hand one action a cycle to the driver, which alone updates the reference
  // book and builds the slot. Verilator inlines every task that touches module state, so
  // keeping this work in one place keeps its build small.
  typedef enum {
    ACT_IDLE,
    ACT_ADD,
    ACT_SUB,
    ACT_REPLACE,
    ACT_SECOND,
    ACT_REJECT,
    ACT_HEARTBEAT,
    ACT_READ_LEVEL,
    ACT_READ_SYMBOL,
    ACT_READ_FAR,
    ACT_RESYNC
  } act_e;

  typedef struct {
    act_e            act;
    int unsigned     symbol;
    bit              side;
    int unsigned     price;
    longint unsigned qty;
    int unsigned     old_price;
    longint unsigned old_qty;
    int unsigned     id;
    vq_msg_type_e    msg;
    vq_cause_e       cause;
    bit              not_placed;
    bit              epoch;
    bit              placement_open;
    int unsigned     entry;
    longint unsigned anchor;
    bit              check_level;
  } act_t;

  act_t next_act;
  bit   act_pending;
  bit   driving;

  function automatic act_t action(input act_e kind, input int unsigned symbol = 0,
                                  input bit side = 1'b0, input int unsigned price = 0,
                                  input longint unsigned qty = 0);
    act_t a;
    a = '{default: 0, act: kind, msg: MSG_ADD, cause: CAUSE_NONE};
    a.symbol = symbol;
    a.side = side;
    a.price = price;
    a.qty = qty;
    return a;
  endfunction

  task automatic issue(input act_t a);
    next_act = a;
    act_pending = 1'b1;
    wait (!act_pending);
  endtask

  function automatic vq_slot_t command_slot(input vq_cmd_op_e op, input vq_table_e table_id,
                                            input int unsigned index);
    vq_slot_t s;
    s = blank_slot();
    s.kind = SLOT_COMMAND;
    s.cmd.op = op;
    s.cmd.table_id = table_id;
    s.cmd.index = index;
    s.cmd.data = {$urandom, $urandom, 32'h0, 32'h0};
    return s;
  endfunction

  // The specification allows a new level to go unplaced only while its side holds 32
  // levels outside the window. The testbench does not model the window, so it accepts an
  // unplaced level when the price is new and the side already holds 32 levels or more.
  task automatic judge_placement(inout expect_t e);
    int unsigned row;
    bit not_placed;
    row = row_of(e.symbol, e.side);
    not_placed = overflow_full === 1'b1;
    if (not_placed && (book_ref[row].exists(e.price) || book_ref[row].num() < FAR_LEVELS)) begin
      fail($sformatf("%s: level not placed with %0d levels on the side", e.what, book_ref[row].num()
           ));
      not_placed = 1'b0;
    end
    if (not_placed) placements_refused++;
    ref_op(e.symbol, e.side, 1'b1, e.price, e.qty, 1'b1, e.time_ns, not_placed, e);
  endtask

  task automatic perform(input act_t a, output vq_slot_t s, output expect_t e);
    vq_bbo_t b;
    bit marks;
    e = quiet("idle");
    case (a.act)
      ACT_ADD: begin
        s = event_slot(MSG_ADD, a.symbol, a.side, a.price, a.qty, a.id);
        s.op = book_op(1'b1, a.symbol, a.side, a.price, a.qty, 1'b0);
        s.epoch = a.epoch;
        e = quiet($sformatf("add %0d/%0d @%0d x%0d", a.symbol, a.side, a.price, a.qty));
        if (a.placement_open) begin
          e.placement_open = 1'b1;
          e.symbol = a.symbol;
          e.side = a.side;
          e.price = a.price;
          e.qty = a.qty;
          e.time_ns = now_ns;
        end else begin
          ref_op(a.symbol, a.side, 1'b1, a.price, a.qty, 1'b1, now_ns, a.not_placed, e);
        end
      end
      ACT_SUB: begin
        s = event_slot(a.msg, a.symbol, a.side, a.price, a.qty, a.id);
        s.op = book_op(1'b0, a.symbol, a.side, a.price, a.qty, 1'b0);
        e = quiet($sformatf("sub %0d/%0d @%0d x%0d", a.symbol, a.side, a.price, a.qty));
        ref_op(a.symbol, a.side, 1'b0, a.price, a.qty, 1'b1, now_ns, 1'b0, e);
      end
      ACT_REPLACE: begin
        s = event_slot(MSG_REPLACE, a.symbol, a.side, a.price, a.qty, a.id);
        s.op = book_op(1'b0, a.symbol, a.side, a.old_price, a.old_qty, 1'b0);
        e = quiet($sformatf("replace %0d/%0d @%0d", a.symbol, a.side, a.old_price));
        ref_op(a.symbol, a.side, 1'b0, a.old_price, a.old_qty, 1'b0, now_ns, 1'b0, e);
      end
      ACT_SECOND: begin
        // the second half rides in an otherwise empty slot whose stream time means nothing
        s = blank_slot();
        s.stream_time = $urandom;
        s.op = book_op(1'b1, a.symbol, a.side, a.price, a.qty, 1'b1);
        e = quiet($sformatf("replace %0d/%0d to @%0d x%0d", a.symbol, a.side, a.price, a.qty));
        ref_op(a.symbol, a.side, 1'b1, a.price, a.qty, 1'b1, now_ns, a.not_placed, e);
      end
      ACT_REJECT: begin
        s = event_slot(MSG_ADD, a.symbol, 1'b0, $urandom, 1, $urandom);
        s.cause = a.cause;
        e = quiet($sformatf("reject %0d cause %0d", a.symbol, a.cause));
        if (a.symbol < SYMBOLS) begin
          marks = (a.cause == CAUSE_DUP_ORDER) || (a.cause == CAUSE_FIELD_MISMATCH) ||
              (a.cause == CAUSE_OVER_RESTING) || (a.cause == CAUSE_TABLE_FULL);
          e.report = 1'b1;
          e.prior = ref_bbo(a.symbol);
          e.after = e.prior;
          mark(a.symbol, marks, e);
        end
      end
      ACT_HEARTBEAT: begin
        s = event_slot(MSG_HEARTBEAT, $urandom, 1'b0, 0, 0, 0);
        e = quiet("heartbeat");
      end
      ACT_READ_LEVEL: begin
        s = command_slot(CMD_TABLE_READ, TBL_LEVEL, a.symbol);
        s.cmd.data[0] = a.side;
        s.cmd.data[63:32] = a.price;
        e = quiet($sformatf("level %0d/%0d @%0d", a.symbol, a.side, a.price));
        e.resp = 1'b1;
        e.resp_mask = '1;
        if (a.symbol < SYMBOLS) e.resp_data[31:0] = 32'(ref_level(a.symbol, a.side, a.price));
      end
      ACT_READ_SYMBOL: begin
        s = command_slot(CMD_TABLE_READ, TBL_SYMBOL, a.symbol);
        e = quiet($sformatf("symbol %0d", a.symbol));
        e.resp = 1'b1;
        e.resp_mask = '1;
        if (a.symbol < SYMBOLS) begin
          b = ref_bbo(a.symbol);
          e.resp_data[1] = suspect_ref[a.symbol];
          e.resp_data[8] = b.bid_valid;
          e.resp_data[9] = b.ask_valid;
          e.resp_data[63:32] = b.bid;
          e.resp_data[95:64] = b.ask;
          e.resp_data[96] = cross_ref[a.symbol];
        end
      end
      ACT_READ_FAR: begin
        s = command_slot(CMD_TABLE_READ, TBL_OVERFLOW, a.symbol);
        s.cmd.data[0] = a.side;
        s.cmd.data[36:32] = 5'(a.entry);
        e = quiet($sformatf("far %0d/%0d entry %0d", a.symbol, a.side, a.entry));
        e.resp = 1'b1;
        e.resp_data[127:96] = 32'(a.anchor);
        e.resp_mask[127:96] = '1;
        if (a.check_level) begin
          e.resp_data[31:0] = 32'(a.qty);
          e.resp_data[63:32] = a.price;
          e.resp_data[64] = a.not_placed;
          e.resp_mask[64:0] = '1;
        end
      end
      ACT_RESYNC: begin
        s = command_slot(CMD_SYMBOL_RESYNC, TBL_LIMITS, a.symbol);
        e = quiet($sformatf("resync %0d", a.symbol));
        if (a.symbol < SYMBOLS) begin
          book_ref[row_of(a.symbol, 0)].delete();
          book_ref[row_of(a.symbol, 1)].delete();
          suspect_ref[a.symbol] = 1'b0;
          lost_ref[a.symbol] = 1'b0;
          cross_ref[a.symbol] = 1'b0;
        end
      end
      default: s = blank_slot();
    endcase
  endtask

  // the driver moves one slot each falling edge, an idle one when no action waits
  always @(negedge clk) begin
    vq_slot_t s;
    expect_t  e;
    if (driving) begin
      if (act_pending) begin
        perform(next_act, s, e);
        act_pending = 1'b0;
      end else begin
        s = blank_slot();
        e = quiet("idle");
      end
      slot_in = s;
      e.stamp = cycle;
      e.slot  = s;
      exp_q.push_back(e);
    end
    cycle++;
  end

  // what the tests call
  task automatic idle(input int unsigned n);
    repeat (n) issue(action(ACT_IDLE));
  endtask

  task automatic add_order(input int unsigned symbol, input bit side, input int unsigned price,
                           input longint unsigned qty, output int unsigned id,
                           input bit not_placed = 1'b0, input bit epoch = 1'b0,
                           input bit placement_open = 1'b0);
    act_t a;
    id = next_id;
    next_id++;
    orders[id] = '{symbol: symbol, side: side, price: price, qty: qty};
    live_ids.push_back(id);
    sum_add(row_of(symbol, side), price, qty);
    a = action(ACT_ADD, symbol, side, price, qty);
    a.id = id;
    a.not_placed = not_placed;
    a.epoch = epoch;
    a.placement_open = placement_open;
    issue(a);
    // the outcome is judged, and the reference updated, before the next action
    if (placement_open) idle(LATENCY + 1);
  endtask

  // cancel, partial cancel or execute of some of the order
  task automatic reduce_order(input int unsigned id, input longint unsigned qty,
                              input vq_msg_type_e kind = MSG_CANCEL);
    act_t   a;
    order_t o;
    o = orders[id];
    if (qty > o.qty || kind == MSG_CANCEL) qty = o.qty;
    sum_add(row_of(o.symbol, o.side), o.price, -longint'(qty));
    if (qty == o.qty) drop_live(id);
    else orders[id].qty = o.qty - qty;
    a = action(ACT_SUB, o.symbol, o.side, o.price, qty);
    a.id = id;
    a.msg = kind;
    issue(a);
  endtask

  task automatic replace_order(input int unsigned id, input int unsigned price,
                               input longint unsigned qty, input bit not_placed = 1'b0);
    act_t   a;
    order_t o;
    o = orders[id];
    sum_add(row_of(o.symbol, o.side), o.price, -longint'(o.qty));
    sum_add(row_of(o.symbol, o.side), price, qty);
    orders[id].price = price;
    orders[id].qty = qty;
    a = action(ACT_REPLACE, o.symbol, o.side, price, qty);
    a.id = id;
    a.old_price = o.price;
    a.old_qty = o.qty;
    issue(a);
    a.act = ACT_SECOND;
    a.not_placed = not_placed;
    issue(a);
  endtask

  task automatic reject(input int unsigned symbol, input vq_cause_e cause);
    act_t a;
    a = action(ACT_REJECT, symbol);
    a.cause = cause;
    issue(a);
  endtask

  task automatic heartbeat();
    issue(action(ACT_HEARTBEAT));
  endtask

  task automatic read_level(input int unsigned symbol, input bit side, input int unsigned price);
    issue(action(ACT_READ_LEVEL, symbol, side, price));
  endtask

  task automatic read_symbol(input int unsigned symbol);
    issue(action(ACT_READ_SYMBOL, symbol));
  endtask

  // overflow read of the anchor and, when asked, one far level
  task automatic read_far(input int unsigned symbol, input bit side, input int unsigned entry,
                          input longint unsigned anchor, input bit check_level = 1'b0,
                          input bit valid = 1'b0, input int unsigned price = 0,
                          input longint unsigned agg = 0);
    act_t a;
    a = action(ACT_READ_FAR, symbol, side, price, agg);
    a.entry = entry;
    a.anchor = anchor;
    a.check_level = check_level;
    a.not_placed = valid;
    issue(a);
  endtask

  task automatic resync(input int unsigned symbol);
    int unsigned doomed[$];
    if (symbol < SYMBOLS) begin
      order_sum[row_of(symbol, 0)].delete();
      order_sum[row_of(symbol, 1)].delete();
      // the order table treats the symbol's orders as stale from here on
      foreach (orders[id]) begin
        if (orders[id].symbol == symbol) doomed.push_back(id);
      end
      foreach (doomed[i]) drop_live(doomed[i]);
    end
    issue(action(ACT_RESYNC, symbol));
  endtask

  // documented window placement once the side has settled
  function automatic longint unsigned settled_anchor(input bit side, input longint unsigned best);
    longint signed target;
    target = side ? longint'(best) - GUARD : longint'(best) - (WINDOW - 1 - GUARD);
    if (target < 0) return 0;
    if (target > longint'(MAX_ANCHOR)) return MAX_ANCHOR;
    return longint'(target);
  endfunction

  // reset and initialization
  task automatic core_reset();
    driving = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    slot_in = '0;
    cfg_load = 1'b0;
    exp_q.delete();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    ref_reset();
    while (!init_done) @(negedge clk);
    // the active configuration is loaded before the first message
    @(negedge clk);
    cfg_load = 1'b1;
    grace_active = cfg_pending.cross_grace_ns;
    @(negedge clk);
    cfg_load = 1'b0;
    driving  = 1'b1;
  endtask

  task automatic drain();
    idle(LATENCY + 2);
  endtask

  `include "tb_book_tests.svh"

  initial begin
    string test;
    int unsigned seed;
    int unsigned slots;
    errors = 0;
    checked = 0;
    cycle = 0;
    next_id = 1;
    next_index = 0;
    now_ns = 1000;
    rst_n = 1'b0;
    slot_in = '0;
    driving = 1'b0;
    act_pending = 1'b0;
    cfg_pending = '0;
    cfg_pending.cross_grace_ns = 500;
    cfg_load = 1'b0;
    if (!$value$plusargs("test=%s", test)) test = "directed";
    if (!$value$plusargs("slots=%d", slots)) slots = 20000;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    void'($urandom(seed));
    core_reset();
    if (test == "directed") begin
      run_directed();
    end else if (test == "random") begin
      random_run(slots, 8);
      final_sweep();
    end else if (test == "dense") begin
      level_cap = 48;
      random_run(slots, 4);
      final_sweep();
      $display("book_dense: %0d levels refused", placements_refused);
    end else if (test == "spread") begin
      random_run(slots, SYMBOLS);
      final_sweep();
    end else begin
      $fatal(1, "unknown test %s", test);
    end
    drain();
    if (errors != 0) begin
      $fatal(1, "FAIL book_%s: %0d errors", test, errors);
    end
    $display("book_%s: %0d slots checked, pulses full %0d agg %0d crossed %0d suspect %0d", test,
             checked, pulses_seen[0], pulses_seen[1], pulses_seen[2], pulses_seen[3]);
    $display("PASS book_%s", test);
    $finish;
  end

endmodule
