module tb_front;
  import vq_cfg_pkg::*;
  import vq_pkg::*;

  localparam int unsigned LATENCY = 3;
  localparam longint unsigned WATCHDOG_CYCLES = 400_000;
  localparam logic [63:0] TIME_BASE = 64'h0000_0123_4567_0000;

  // clock and time
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  longint unsigned cycle = 0;

  always #1 clk_i = ~clk_i;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  // design under test
  logic                        msg_valid_i   [2];
  logic         [        31:0] msg_index_i   [2];
  logic         [MSG_BITS-1:0] msg_data_i    [2];
  logic                        msg_ready_o   [2];
  logic                        cmd_valid_i;
  vq_cmd_t                     cmd_i;
  logic                        cmd_ready_o;
  logic                        pause_i;
  logic         [  TIME_W-1:0] time_ns_i;
  logic                        merge_valid_o;
  vq_slot_t                    merge_slot_o;
  vq_slot_t                    slot_o;
  vq_tbl_resp_t                tbl_resp_o;
  logic                        init_done_o;

  assign time_ns_i = TIME_BASE + 64'(cycle) * 64'd7;

  vq_front dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .msg0_valid_i (msg_valid_i[0]),
      .msg0_index_i (msg_index_i[0]),
      .msg0_data_i  (msg_data_i[0]),
      .msg0_ready_o (msg_ready_o[0]),
      .msg1_valid_i (msg_valid_i[1]),
      .msg1_index_i (msg_index_i[1]),
      .msg1_data_i  (msg_data_i[1]),
      .msg1_ready_o (msg_ready_o[1]),
      .cmd_valid_i  (cmd_valid_i),
      .cmd_i        (cmd_i),
      .cmd_ready_o  (cmd_ready_o),
      .pause_i      (pause_i),
      .time_ns_i    (time_ns_i),
      .merge_valid_o(merge_valid_o),
      .merge_slot_o (merge_slot_o),
      .slot_o       (slot_o),
      .tbl_resp_o   (tbl_resp_o),
      .init_done_o  (init_done_o)
  );

  // reference: crc, fields and checks, written from the message format

  function automatic logic [7:0] byte_of(input logic [MSG_BITS-1:0] data, input int unsigned n);
    return data[8*n+:8];
  endfunction

  function automatic logic [15:0] ref_crc(input logic [MSG_BITS-1:0] data, input int unsigned n);
    logic [15:0] crc;
    logic        feedback;
    crc = 16'hFFFF;
    for (int b = 0; b < n; b++) begin
      for (int i = 7; i >= 0; i--) begin
        feedback = crc[15] ^ data[8*b+i];
        crc = {crc[14:0], 1'b0};
        if (feedback) crc = crc ^ 16'h1021;
      end
    end
    return crc;
  endfunction

  function automatic logic [63:0] be(input logic [MSG_BITS-1:0] data, input int unsigned first,
                                     input int unsigned n);
    logic [63:0] value = '0;
    for (int i = 0; i < n; i++) value = (value << 8) | 64'(byte_of(data, first + i));
    return value;
  endfunction

  function automatic vq_msg_t ref_fields(input logic [MSG_BITS-1:0] data);
    vq_msg_t m;
    m.msg_type    = vq_msg_type_e'(byte_of(data, 0) >> 4);
    m.retrans     = data[1];
    m.side        = vq_side_e'(data[0]);
    m.session     = byte_of(data, 1);
    m.participant = 16'(be(data, 2, 2));
    m.symbol      = 16'(be(data, 4, 2));
    m.seq         = 32'(be(data, 6, 4));
    m.order_id    = 32'(be(data, 10, 4));
    m.price       = 32'(be(data, 14, 4));
    m.qty         = 32'(be(data, 18, 4));
    m.timestamp   = be(data, 22, 8);
    return m;
  endfunction

  // limits table as software wrote it
  logic [31:0] min_price[SYMBOLS];
  logic [31:0] max_price[SYMBOLS];
  logic [31:0] max_qty  [SYMBOLS];

  task automatic reset_limits();
    for (int s = 0; s < SYMBOLS; s++) begin
      min_price[s] = 32'd0;
      max_price[s] = 32'hFFFF_FFFF;
      max_qty[s]   = 32'hFFFF_FFFF;
    end
  endtask

  function automatic vq_cause_e ref_cause(input logic [MSG_BITS-1:0] data);
    vq_msg_t m;
    int unsigned t;
    m = ref_fields(data);
    t = int'(byte_of(data, 0) >> 4);
    if (ref_crc(data, 30) != 16'(be(data, 30, 2))) return CAUSE_CRC;
    if (m.session >= SESSIONS) return CAUSE_SESSION_RANGE;
    if (t < 1 || t > 6) return CAUSE_UNKNOWN_TYPE;
    if (t == 6) return CAUSE_NONE;
    if (m.symbol >= SYMBOLS) return CAUSE_SYMBOL_RANGE;
    if (m.participant >= PARTICIPANTS) return CAUSE_PARTICIPANT_RANGE;
    if ((t == 1 || t == 4) && (m.price < min_price[m.symbol] || m.price > max_price[m.symbol]))
      return CAUSE_PRICE_RANGE;
    if ((t == 1 || t == 3 || t == 4 || t == 5) && (m.qty == 0 || m.qty > max_qty[m.symbol]))
      return CAUSE_QTY_RANGE;
    return CAUSE_NONE;
  endfunction

  // message builder
  function automatic logic [MSG_BITS-1:0] build(
      input int unsigned kind, input logic retrans, input logic side, input int unsigned session,
      input int unsigned participant, input int unsigned symbol, input logic [31:0] seq,
      input logic [31:0] order_id, input logic [31:0] price, input logic [31:0] qty,
      input logic [63:0] timestamp);
    logic [MSG_BITS-1:0] d;
    logic [15:0] crc;
    d = '0;
    d[7:0] = {4'(kind), 2'b00, retrans, side};
    d[15:8] = 8'(session);
    for (int i = 0; i < 2; i++) d[8*(2+i)+:8] = 8'(participant >> (8 * (1 - i)));
    for (int i = 0; i < 2; i++) d[8*(4+i)+:8] = 8'(symbol >> (8 * (1 - i)));
    for (int i = 0; i < 4; i++) d[8*(6+i)+:8] = seq[8*(3-i)+:8];
    for (int i = 0; i < 4; i++) d[8*(10+i)+:8] = order_id[8*(3-i)+:8];
    for (int i = 0; i < 4; i++) d[8*(14+i)+:8] = price[8*(3-i)+:8];
    for (int i = 0; i < 4; i++) d[8*(18+i)+:8] = qty[8*(3-i)+:8];
    for (int i = 0; i < 8; i++) d[8*(22+i)+:8] = timestamp[8*(7-i)+:8];
    crc = ref_crc(d, 30);
    d[8*30+:8] = crc[15:8];
    d[8*31+:8] = crc[7:0];
    return d;
  endfunction

  function automatic logic [MSG_BITS-1:0] simple(input int unsigned kind, input int unsigned symbol,
                                                 input logic [31:0] price, input logic [31:0] qty);
    return build(kind, 1'b0, 1'b0, 3, 17, symbol, 32'd100, 32'd55, price, qty, 64'd1234);
  endfunction

  // port sources: a queue per port, held until taken
  typedef struct {
    logic [31:0]         index;
    logic [MSG_BITS-1:0] data;
  } sent_t;

  sent_t              to_send           [2] [$];
  sent_t              in_flight         [2] [$];
  logic        [31:0] next_index        [2];
  int unsigned        stall_percent = 0;
  logic               hold              [2];

  task automatic queue_msg(input int unsigned port, input logic [MSG_BITS-1:0] data);
    sent_t s;
    s.index = next_index[port];
    s.data = data;
    next_index[port] = next_index[port] + 1 + (($urandom % 8 == 0) ? $urandom % 3 : 0);
    to_send[port].push_back(s);
  endtask

  always @(posedge clk_i) begin
    for (int p = 0; p < 2; p++) begin
      if (!rst_ni) begin
        msg_valid_i[p] <= 1'b0;
        hold[p] = 1'b0;
      end else begin
        if (msg_valid_i[p] && msg_ready_o[p]) begin
          in_flight[p].push_back(to_send[p].pop_front());
          hold[p] = 1'b0;
        end
        if (!hold[p] && to_send[p].size() != 0 && ($urandom % 100) >= stall_percent) begin
          hold[p] = 1'b1;
        end
        msg_valid_i[p] <= hold[p];
        if (hold[p]) begin
          msg_index_i[p] <= to_send[p][0].index;
          msg_data_i[p]  <= to_send[p][0].data;
        end else begin
          msg_index_i[p] <= 32'hx;
          msg_data_i[p]  <= 'x;
        end
      end
    end
  end

  // command source
  vq_cmd_t cmd_queue[$];
  vq_cmd_t cmd_sent[$];
  logic    cmd_hold;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      cmd_valid_i <= 1'b0;
      cmd_hold = 1'b0;
    end else begin
      if (cmd_valid_i && cmd_ready_o) begin
        cmd_sent.push_back(cmd_queue.pop_front());
        cmd_hold = 1'b0;
      end
      if (!cmd_hold && cmd_queue.size() != 0) cmd_hold = 1'b1;
      cmd_valid_i <= cmd_hold;
      cmd_i <= cmd_hold ? cmd_queue[0] : 'x;
    end
  end

  function automatic vq_cmd_t limits_cmd(input vq_cmd_op_e op, input int unsigned symbol,
                                         input logic [31:0] low, input logic [31:0] high,
                                         input logic [31:0] qty);
    vq_cmd_t c;
    c = '0;
    c.op = op;
    c.table_id = TBL_LIMITS;
    c.index = symbol;
    c.data[95:0] = {qty, high, low};
    return c;
  endfunction

  // merge monitor and reference of the validator output
  typedef struct {
    vq_slot_t        slot;
    logic            resp_valid;
    logic [127:0]    resp_data;
    longint unsigned due;
  } expect_t;

  expect_t         expected                 [     $];
  int unsigned     errors = 0;
  int unsigned     events_seen = 0;
  int unsigned     commands_seen = 0;
  int unsigned     cause_seen               [CAUSES];
  logic            last_replace = 1'b0;
  int              last_port = -1;
  int              alternations = 0;
  int              repeats = 0;
  logic            count_alternation = 1'b0;
  longint unsigned last_command_cycle = 0;
  longint unsigned last_event_cycle = 0;

  task automatic fail(input string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  always @(posedge clk_i) begin
    expect_t e;
    if (!rst_ni) begin
      last_replace = 1'b0;
    end else begin
      if (last_replace && merge_valid_o) fail("slot after a replace is not empty");
      last_replace = 1'b0;
      e.slot = '0;
      e.resp_valid = 1'b0;
      e.resp_data = '0;
      e.due = cycle + LATENCY;
      if (merge_valid_o) begin
        if (merge_slot_o.stream_time != time_ns_i) fail("merge time is not the time input");
        if (merge_slot_o.kind == SLOT_EVENT) begin
          int p;
          sent_t s;
          vq_msg_t m;
          vq_cause_e c;
          p = merge_slot_o.port;
          if (in_flight[p].size() == 0) begin
            fail($sformatf("event on port %0d that was never taken", p));
          end else begin
            s = in_flight[p].pop_front();
            m = ref_fields(s.data);
            c = ref_cause(s.data);
            if (merge_slot_o.index != s.index)
              fail($sformatf("port %0d index %0h, expected %0h", p, merge_slot_o.index, s.index));
            if (merge_slot_o.msg != m)
              fail($sformatf("port %0d index %0h fields differ", p, s.index));
            if ((merge_slot_o.cause == CAUSE_CRC) != (c == CAUSE_CRC))
              fail($sformatf("port %0d index %0h crc verdict differs", p, s.index));
            e.slot = merge_slot_o;
            e.slot.cause = c;
            cause_seen[c]++;
            events_seen++;
            last_replace = m.msg_type == MSG_REPLACE;
            if (count_alternation && last_port >= 0) begin
              if (p != last_port) alternations++;
              else repeats++;
            end
            last_port = p;
            last_event_cycle = cycle;
          end
        end else if (merge_slot_o.kind == SLOT_COMMAND) begin
          vq_cmd_t c;
          if (cmd_sent.size() == 0) begin
            fail("command that was never offered");
          end else begin
            c = cmd_sent.pop_front();
            if (merge_slot_o.cmd != c) fail("command differs from the one offered");
            e.slot = merge_slot_o;
            if (c.table_id == TBL_LIMITS && c.op == CMD_TABLE_READ) begin
              e.resp_valid = 1'b1;
              if (c.index < SYMBOLS)
                e.resp_data = {32'd0, max_qty[c.index], max_price[c.index], min_price[c.index]};
            end
            if (c.table_id == TBL_LIMITS && c.op == CMD_TABLE_WRITE && c.index < SYMBOLS) begin
              min_price[c.index] = c.data[31:0];
              max_price[c.index] = c.data[63:32];
              max_qty[c.index]   = c.data[95:64];
            end
            commands_seen++;
            last_command_cycle = cycle;
          end
        end
      end
      if (merge_valid_o) expected.push_back(e);

      // validator output, a fixed number of cycles later
      if (expected.size() != 0 && expected[0].due == cycle) begin
        e = expected.pop_front();
        if (slot_o.kind != e.slot.kind) begin
          fail($sformatf("slot kind %0d, expected %0d", slot_o.kind, e.slot.kind));
        end else if (e.slot.kind == SLOT_EVENT) begin
          if (slot_o.port != e.slot.port || slot_o.index != e.slot.index || slot_o.msg != e.slot.msg)
            fail("event slot differs after the validator");
          if (slot_o.cause != e.slot.cause)
            fail($sformatf(
                 "port %0d index %0h cause %s, expected %s",
                 e.slot.port,
                 e.slot.index,
                 slot_o.cause.name(),
                 e.slot.cause.name()
                 ));
          if (slot_o.stream_time != e.slot.stream_time) fail("slot time changed");
        end else if (e.slot.kind == SLOT_COMMAND) begin
          if (slot_o.cmd != e.slot.cmd) fail("command slot differs after the validator");
        end
        if (tbl_resp_o.valid != e.resp_valid) fail("table response valid differs");
        if (e.resp_valid && tbl_resp_o.data != 256'(e.resp_data))
          fail($sformatf("limits read %0h, expected %0h", tbl_resp_o.data[95:0], e.resp_data[95:0]
               ));
      end else if (slot_o.kind != SLOT_EMPTY) begin
        fail("validator output without a merge slot");
      end
    end
  end

  // helpers

  task automatic wait_cycles(input int unsigned n);
    repeat (n) @(posedge clk_i);
  endtask

  task automatic drain();
    int unsigned quiet = 0;
    while (quiet < 20) begin
      @(posedge clk_i);
      if (to_send[0].size() == 0 && to_send[1].size() == 0 && in_flight[0].size() == 0
          && in_flight[1].size() == 0 && cmd_queue.size() == 0 && cmd_sent.size() == 0
          && expected.size() == 0)
        quiet++;
      else quiet = 0;
    end
  endtask

  task automatic do_reset();
    rst_ni <= 1'b0;
    wait_cycles(3);
    for (int p = 0; p < 2; p++) begin
      to_send[p].delete();
      in_flight[p].delete();
    end
    cmd_queue.delete();
    cmd_sent.delete();
    expected.delete();
    reset_limits();
    rst_ni <= 1'b1;
  endtask

  task automatic wait_init();
    longint unsigned start = cycle;
    while (!init_done_o) begin
      if (msg_ready_o[0] || msg_ready_o[1] || cmd_ready_o) fail("ready during the sweep");
      @(posedge clk_i);
    end
    if (cycle - start < SYMBOLS) fail("initialization finished before the sweep could");
  endtask

  // random message near the limits of a few symbols
  function automatic logic [MSG_BITS-1:0] random_msg();
    int unsigned kind;
    int unsigned session;
    int unsigned symbol;
    int unsigned participant;
    logic [31:0] price;
    logic [31:0] qty;
    logic [MSG_BITS-1:0] d;
    int unsigned r = $urandom % 100;
    kind = (r < 6) ? ($urandom % 2 == 0 ? 0 : 7 + $urandom % 9) : 1 + $urandom % 6;
    session = ($urandom % 20 == 0) ? SESSIONS + $urandom % 192 : $urandom % SESSIONS;
    symbol = ($urandom % 20 == 0) ? SYMBOLS + $urandom % 100 : $urandom % 8;
    participant = ($urandom % 20 == 0) ? PARTICIPANTS + $urandom % 100 : $urandom % PARTICIPANTS;
    price = 32'(900 + $urandom % 1300);
    qty = ($urandom % 10 == 0) ? 32'd0 : 32'(1 + $urandom % 600);
    d = build(
        kind,
        1'($urandom),
        1'($urandom),
        session,
        participant,
        symbol,
        $urandom,
        $urandom,
        price,
        qty,
        {
          $urandom, $urandom
        }
    );
    if ($urandom % 12 == 0) begin
      int unsigned bit_number = $urandom % MSG_BITS;
      d[bit_number] = ~d[bit_number];
    end
    return d;
  endfunction

  // directed phases

  task automatic check_crc_reference();
    logic [MSG_BITS-1:0] d = '0;
    string check = "123456789";
    for (int i = 0; i < 9; i++) d[8*i+:8] = check[i];
    if (ref_crc(d, 9) != 16'h29B1) fail("testbench crc misses the check value");
  endtask

  task automatic phase_fields();
    logic [MSG_BITS-1:0] d;
    // every byte distinct, so a swapped or shifted field shows
    d = build(
        5,
        1'b1,
        1'b1,
        8'h2A,
        16'h0BCD,
        16'h0123,
        32'hA1B2C3D4,
        32'h11223344,
        32'h55667788,
        32'h0000_0009,
        64'h0102030405060708
    );
    queue_msg(0, d);
    d = build(1, 1'b0, 1'b0, 8'h00, 16'h0000, 16'h0000, 32'h0, 32'h0, 32'h0, 32'h1, 64'h0);
    queue_msg(1, d);
    drain();
  endtask

  task automatic phase_crc();
    logic [MSG_BITS-1:0] good;
    logic [MSG_BITS-1:0] bad;
    int unsigned count_before;
    good = simple(1, 2, 1000, 10);
    count_before = cause_seen[CAUSE_CRC];
    queue_msg(0, good);
    for (int b = 0; b < MSG_BYTES; b++) begin
      int unsigned bit_number = 8 * b + $urandom % 8;
      bad = good;
      bad[bit_number] = ~bad[bit_number];
      queue_msg(b % 2, bad);
    end
    drain();
    if (cause_seen[CAUSE_CRC] - count_before != MSG_BYTES) fail("a corrupted byte passed the crc");
  endtask

  task automatic phase_causes();
    // limits on symbol 5: prices 1000 to 2000, quantity up to 100
    cmd_queue.push_back(limits_cmd(CMD_TABLE_WRITE, 5, 1000, 2000, 100));
    drain();
    queue_msg(0, simple(1, 5, 1000, 100));  // at both limits
    queue_msg(0, simple(1, 5, 2000, 1));
    queue_msg(0, simple(1, 5, 999, 10));  // price
    queue_msg(0, simple(1, 5, 2001, 10));
    queue_msg(0, simple(4, 5, 999, 10));  // replace price
    queue_msg(0, simple(2, 5, 1, 0));  // cancel uses neither
    queue_msg(0, simple(5, 5, 1, 10));  // execute ignores price
    queue_msg(0, simple(5, 5, 1500, 101));  // quantity
    queue_msg(0, simple(3, 5, 1500, 0));
    queue_msg(0, simple(1, 5, 999, 0));  // price first
    queue_msg(0, build(6, 0, 0, 3, 60000, 60000, 1, 2, 0, 0, 5));  // heartbeat ignores ranges
    queue_msg(0, build(1, 0, 0, 3, 17, SYMBOLS, 1, 2, 1500, 5, 5));  // symbol
    queue_msg(0, build(1, 0, 0, 3, PARTICIPANTS, 5, 1, 2, 1500, 5, 5));  // participant
    queue_msg(0, build(1, 0, 0, 3, PARTICIPANTS, SYMBOLS, 1, 2, 1500, 5, 5));  // symbol first
    queue_msg(0, build(9, 0, 0, 3, 17, SYMBOLS, 1, 2, 1500, 5, 5));  // unknown type first
    queue_msg(0, build(0, 0, 0, 3, 17, 5, 1, 2, 1500, 5, 5));
    queue_msg(0, build(15, 0, 0, SESSIONS, 17, 5, 1, 2, 1500, 5, 5));  // session first
    queue_msg(0, build(1, 0, 0, 255, 17, 5, 1, 2, 1500, 5, 5));
    begin
      logic [MSG_BITS-1:0] d;
      d = build(1, 0, 0, SESSIONS, 17, 5, 1, 2, 1500, 5, 5);
      d[0] = ~d[0];
      queue_msg(0, d);  // crc first
    end
    drain();
    cmd_queue.push_back(limits_cmd(CMD_TABLE_READ, 5, 0, 0, 0));
    cmd_queue.push_back(limits_cmd(CMD_TABLE_READ, 6, 0, 0, 0));
    cmd_queue.push_back(limits_cmd(CMD_TABLE_WRITE, SYMBOLS, 7, 8, 9));
    cmd_queue.push_back(limits_cmd(CMD_TABLE_READ, SYMBOLS, 0, 0, 0));
    cmd_queue.push_back(limits_cmd(CMD_TABLE_READ, SYMBOLS - 1, 0, 0, 0));
    drain();
    for (int c = 1; c <= int'(CAUSE_QTY_RANGE); c++) begin
      if (cause_seen[c] == 0) fail($sformatf("cause %0d never seen", c));
    end
  endtask

  // a write, and in the very next slot an event on the same symbol
  task automatic phase_write_then_use();
    pause_i <= 1'b1;
    queue_msg(1, simple(1, 6, 500, 10));
    wait_cycles(10);
    cmd_queue.push_back(limits_cmd(CMD_TABLE_WRITE, 6, 600, 700, 50));
    while (!(cmd_valid_i && cmd_ready_o)) @(posedge clk_i);
    pause_i <= 1'b0;
    wait_cycles(3);
    if (!(last_event_cycle == last_command_cycle + 1))
      fail("event did not follow the limits write in the next slot");
    drain();
    if (cause_seen[CAUSE_PRICE_RANGE] == 0) fail("new limits not seen");
  endtask

  task automatic phase_round_robin();
    count_alternation = 1'b1;
    alternations = 0;
    repeats = 0;
    last_port = -1;
    pause_i <= 1'b1;
    for (int i = 0; i < 24; i++) begin
      queue_msg(0, simple(1, 2, 1000, 1));
      queue_msg(1, simple(2, 2, 1000, 1));
    end
    wait_cycles(30);
    pause_i <= 1'b0;
    drain();
    count_alternation = 1'b0;
    if (repeats > 2 || alternations < 40)
      fail($sformatf("ports did not alternate: %0d alternations, %0d repeats", alternations, repeats
           ));
  endtask

  // replaces back to back with commands waiting: every replace leaves an
  // empty slot, and commands never fill it
  task automatic phase_replace_bubble();
    int unsigned count_before = commands_seen;
    for (int i = 0; i < 12; i++) begin
      queue_msg(i % 2, simple(4, 3, 1000, 5));
      cmd_queue.push_back(limits_cmd(CMD_TABLE_READ, 3, 0, 0, 0));
    end
    drain();
    if (commands_seen - count_before != 12) fail("commands lost");
  endtask

  task automatic phase_pause();
    longint unsigned paused_at;
    pause_i <= 1'b1;
    @(posedge clk_i);
    paused_at = cycle;
    for (int i = 0; i < 6; i++) queue_msg(i % 2, simple(1, 4, 1000, 5));
    for (int i = 0; i < 3; i++) cmd_queue.push_back(limits_cmd(CMD_TABLE_READ, 4, 0, 0, 0));
    wait_cycles(60);
    if (last_event_cycle > paused_at) fail("event taken while paused");
    if (cmd_queue.size() != 0 || cmd_sent.size() != 0) fail("commands held by the pause");
    pause_i <= 1'b0;
    drain();
  endtask

  task automatic phase_random(input int unsigned messages, input int unsigned commands);
    for (int i = 0; i < messages; i++) begin
      queue_msg($urandom % 2, random_msg());
      if ($urandom % messages < commands) begin
        int unsigned s = $urandom % 10;
        if ($urandom % 2 == 0) begin
          cmd_queue.push_back(
              limits_cmd(
              CMD_TABLE_WRITE, s, 900 + $urandom % 200, 1800 + $urandom % 400, 300 + $urandom % 400
              ));
        end else begin
          cmd_queue.push_back(limits_cmd(CMD_TABLE_READ, s, 0, 0, 0));
        end
      end
      if ($urandom % 50 == 0) begin
        pause_i <= 1'b1;
        wait_cycles($urandom % 20);
        pause_i <= 1'b0;
      end
      if ($urandom % 4 == 0) @(posedge clk_i);
    end
  endtask

  initial begin
    for (int p = 0; p < 2; p++) next_index[p] = 32'(p * 1000);
    for (int c = 0; c < CAUSES; c++) cause_seen[c] = 0;
    pause_i = 1'b0;
    reset_limits();
    check_crc_reference();

    do_reset();
    wait_init();
    cmd_queue.push_back(limits_cmd(CMD_TABLE_READ, 0, 0, 0, 0));
    cmd_queue.push_back(limits_cmd(CMD_TABLE_READ, SYMBOLS - 1, 0, 0, 0));
    drain();

    phase_fields();
    phase_crc();
    phase_causes();
    phase_write_then_use();
    phase_round_robin();
    phase_replace_bubble();
    phase_pause();

    stall_percent = 30;
    phase_random(1500, 150);
    drain();
    stall_percent = 0;
    phase_random(1500, 300);
    drain();

    // reset in mid-traffic, then traffic from the first cycle it allows
    phase_random(200, 20);
    wait_cycles(7);
    do_reset();
    wait_init();
    phase_random(600, 60);
    drain();

    if (errors != 0) $fatal(1, "FAIL tb_front: %0d errors", errors);
    $display("events %0d, commands %0d", events_seen, commands_seen);
    $display("PASS tb_front");
    $finish;
  end

endmodule
