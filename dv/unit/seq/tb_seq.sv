module tb_seq;
  import vq_cfg_pkg::*;
  import vq_pkg::*;

  localparam int unsigned LATENCY = 4;
  localparam longint unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned SETTLE = 4;

  typedef logic [65:0] wide_t;

  // clock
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
  vq_cfg_t      cfg_pending_i;
  logic         cfg_load_i;
  vq_slot_t     slot_i;
  vq_slot_t     slot_o;
  vq_tbl_resp_t tbl_resp_o;
  logic         init_done_o;
  logic         commit_pending_i;
  logic         gap_o;
  logic         accepted_any_o;

  vq_sequencer dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_pending_i   (cfg_pending_i),
      .cfg_load_i      (cfg_load_i),
      .slot_i          (slot_i),
      .slot_o          (slot_o),
      .tbl_resp_o      (tbl_resp_o),
      .init_done_o     (init_done_o),
      .commit_pending_i(commit_pending_i),
      .gap_o           (gap_o),
      .accepted_any_o  (accepted_any_o)
  );

  // reference model, written from the sequence rules and the pane rule

  typedef enum int {
    UNSYNC = 0,
    IN_SEQ = 1,
    GAP    = 2
  } state_e;

  state_e                m_state        [SESSIONS];
  logic    [       31:0] m_expected     [SESSIONS];
  logic    [SYMBOLS-1:0] m_row          [SESSIONS];
  logic    [SYMBOLS-1:0] m_quarantine;
  wide_t                 m_end;
  logic    [       31:0] m_pane;
  logic    [       63:0] m_stream;
  logic                  m_phased;
  logic                  m_accepted_any;
  vq_cfg_t               m_active;
  vq_cfg_t               m_pending;
  logic                  m_commit;
  logic                  m_epoch_done;

  task automatic model_reset();
    for (int s = 0; s < SESSIONS; s++) begin
      m_state[s] = UNSYNC;
      m_expected[s] = '0;
      m_row[s] = '0;
    end
    m_quarantine = '0;
    m_end = '0;
    m_pane = '0;
    m_stream = '0;
    m_phased = 1'b0;
    m_accepted_any = 1'b0;
    m_commit = 1'b0;
    m_epoch_done = 1'b0;
  endtask

  typedef struct {
    vq_slot_t        slot;
    logic            resp_valid;
    logic [255:0]    resp_data;
    longint unsigned due;
  } expect_t;

  // the pane rule for one message that passes checks 1 to 10
  task automatic model_time(input logic [63:0] t, inout vq_slot_t out);
    wide_t width;
    int unsigned k;
    logic [31:0] pane_before;
    if (t > m_stream) m_stream = t;
    width = wide_t'(m_active.pane_ns);
    if (!m_phased) begin
      m_phased = 1'b1;
      m_end = wide_t'(t) + width;
      return;
    end
    if (wide_t'(t) < m_end) return;
    pane_before = m_pane;
    k = 0;
    for (int j = 0; j < PANES; j++) begin
      if (wide_t'(t) >= m_end + wide_t'(j) * width) k++;
    end
    if (wide_t'(t) < m_end + wide_t'(PANES - 1) * width) begin
      m_pane = m_pane + k;
      m_end = m_end + wide_t'(k) * width;
      out.pane_step = 5'(k);
    end else begin
      m_pane = m_pane + PANES;
      m_end = wide_t'(t) + width;
      out.pane_step = 5'(PANES);
    end
    if (m_commit && !m_epoch_done) begin
      out.epoch = 1'b1;
      m_epoch_done = 1'b1;
      out.restart_sketch = m_pending.seed != m_active.seed
          || m_pending.key_mode != m_active.key_mode;
      if (m_pending.pane_ns != m_active.pane_ns) begin
        out.restart_all = 1'b1;
        m_pane = pane_before + PANES;
        m_end = wide_t'(t) + wide_t'(m_pending.pane_ns);
        out.pane_step = 5'(PANES);
      end
      m_active = m_pending;
    end
  endtask

  function automatic logic sequenced(input vq_slot_t s);
    return s.kind == SLOT_EVENT && s.cause != CAUSE_CRC && s.cause != CAUSE_SESSION_RANGE;
  endfunction

  task automatic model_slot(input vq_slot_t in, output expect_t e);
    vq_slot_t out;
    logic heartbeat;
    logic passes;
    int unsigned s;
    int unsigned x;
    out = in;
    out.gap = 1'b0;
    out.quarantined = 1'b0;
    out.pane_step = '0;
    out.epoch = 1'b0;
    out.restart_all = 1'b0;
    out.restart_sketch = 1'b0;
    e.resp_valid = 1'b0;
    e.resp_data = '0;
    heartbeat = in.msg.msg_type == MSG_HEARTBEAT;
    s = in.msg.session;
    x = in.msg.symbol;

    if (sequenced(in)) begin
      logic [31:0] next;
      next = heartbeat ? in.msg.seq : in.msg.seq + 1;
      if (m_state[s] == UNSYNC && in.msg.retrans) begin
        out.cause = CAUSE_REPLAY;
      end else if (m_state[s] == UNSYNC) begin
        m_state[s] = IN_SEQ;
        m_expected[s] = next;
      end else if (in.msg.seq == m_expected[s]) begin
        m_expected[s] = next;
      end else if (in.msg.seq > m_expected[s]) begin
        out.gap = 1'b1;
        m_state[s] = GAP;
        m_expected[s] = next;
      end else begin
        out.cause = in.msg.retrans ? CAUSE_REPLAY : CAUSE_DUPLICATE;
      end
      if (out.cause == CAUSE_NONE
          && 65'(in.msg.timestamp) > 65'(in.stream_time) + 65'(m_active.skew_ns)) begin
        out.cause = CAUSE_TIME_SKEW;
      end
      passes = out.cause == CAUSE_NONE;
      if (passes && !heartbeat) m_row[s][x] = 1'b1;
      if (out.gap) m_quarantine = m_quarantine | m_row[s];
      if (passes && !heartbeat && m_state[s] == GAP) m_quarantine[x] = 1'b1;
      if (passes) begin
        m_accepted_any = 1'b1;
        model_time(in.msg.timestamp, out);
      end
    end
    if (in.kind == SLOT_EVENT && !heartbeat && x < SYMBOLS) out.quarantined = m_quarantine[x];

    if (in.kind == SLOT_COMMAND) begin
      case (in.cmd.op)
        CMD_SESSION_RESYNC: begin
          if (in.cmd.index < SESSIONS) begin
            if (m_state[in.cmd.index] == IN_SEQ) m_quarantine = m_quarantine | m_row[in.cmd.index];
            if (in.cmd.data[32]) begin
              m_state[in.cmd.index] = IN_SEQ;
              m_expected[in.cmd.index] = in.cmd.data[31:0];
            end else begin
              m_state[in.cmd.index] = UNSYNC;
              m_expected[in.cmd.index] = '0;
            end
            m_row[in.cmd.index] = '0;
          end
        end
        CMD_SYMBOL_RESYNC: begin
          if (in.cmd.index < SYMBOLS) m_quarantine[in.cmd.index] = 1'b0;
        end
        CMD_TABLE_READ: begin
          if (in.cmd.table_id == TBL_SESSION) begin
            e.resp_valid = 1'b1;
            if (in.cmd.index < SESSIONS) begin
              e.resp_data[1:0]   = 2'(m_state[in.cmd.index]);
              e.resp_data[63:32] = m_expected[in.cmd.index];
            end
          end else if (in.cmd.table_id == TBL_SYMBOL) begin
            e.resp_valid = 1'b1;
            if (in.cmd.index < SYMBOLS) e.resp_data[0] = m_quarantine[in.cmd.index];
          end
        end
        default: ;
      endcase
    end
    out.pane = m_pane;
    out.stream_time = m_stream;
    e.slot = out;
  endtask

  // driver: one slot a cycle from a queue, empty slots otherwise
  vq_slot_t        to_send                  [      $];
  expect_t         expected                 [      $];
  int unsigned     errors = 0;
  int unsigned     cause_seen               [ CAUSES];
  int unsigned     gaps_seen = 0;
  int unsigned     epochs_seen = 0;
  int unsigned     restarts_seen = 0;
  int unsigned     sketch_restarts_seen = 0;
  int unsigned     step_seen                [PANES+1];
  int unsigned     applied                  [longint unsigned];
  longint unsigned last_busy = 0;
  logic            drive_enable = 1'b0;
  longint unsigned commit_clear_at = 0;
  logic            commit_raise = 1'b0;

  task automatic fail(input string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  always @(posedge clk_i) begin
    vq_slot_t s;
    expect_t  e;
    if (!rst_ni || !drive_enable) begin
      slot_i <= '0;
    end else begin
      s = '0;
      if (to_send.size() != 0) begin
        s = to_send.pop_front();
        last_busy = cycle;
      end
      slot_i <= s;
      model_slot(s, e);
      e.due = cycle + LATENCY + 1;
      expected.push_back(e);
    end
  end

  // commit pending, raised by the commit task
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      commit_pending_i <= 1'b0;
      commit_raise = 1'b0;
    end else if (commit_raise) begin
      commit_pending_i <= 1'b1;
      commit_raise = 1'b0;
    end else if (commit_pending_i && cycle == commit_clear_at) begin
      commit_pending_i <= 1'b0;
    end
  end

  // monitor
  always @(posedge clk_i) begin
    expect_t e;
    if (rst_ni) begin
      if (expected.size() != 0 && expected[0].due == cycle) begin
        e = expected.pop_front();
        check_slot(e);
      end else if (slot_o.kind != SLOT_EMPTY) begin
        fail("slot out of the sequencer without a slot in");
      end
      // the register block drops commit pending only when the epoch slot
      // has passed every unit
      if (commit_pending_i && slot_o.epoch) commit_clear_at = cycle + 40;
    end
  end

  task automatic check_slot(input expect_t e);
    vq_slot_t a;
    vq_slot_t b;
    a = slot_o;
    b = e.slot;
    if (a.kind != b.kind) begin
      fail($sformatf("kind %0d, expected %0d", a.kind, b.kind));
      return;
    end
    if (a.kind == SLOT_EVENT) begin
      if (a.msg != b.msg || a.port != b.port || a.index != b.index) fail("message fields changed");
      if (a.cause != b.cause)
        fail($sformatf(
             "session %0d seq %0d: cause %s, expected %s",
             b.msg.session,
             b.msg.seq,
             a.cause.name(),
             b.cause.name()
             ));
      if (a.gap != b.gap)
        fail($sformatf(
             "session %0d seq %0d: gap %0b, expected %0b", b.msg.session, b.msg.seq, a.gap, b.gap));
      if (a.quarantined != b.quarantined)
        fail($sformatf(
             "session %0d seq %0d symbol %0d: quarantined %0b, expected %0b",
             b.msg.session,
             b.msg.seq,
             b.msg.symbol,
             a.quarantined,
             b.quarantined
             ));
      cause_seen[b.cause]++;
      if (b.gap) gaps_seen++;
      if (a.cause == CAUSE_NONE && a.msg.msg_type != MSG_HEARTBEAT)
        applied[{a.msg.session, a.msg.seq}]++;
    end
    if (a.kind == SLOT_COMMAND && a.cmd != b.cmd) fail("command changed");
    if (a.pane != b.pane) fail($sformatf("pane %0d, expected %0d", a.pane, b.pane));
    if (a.pane_step != b.pane_step)
      fail($sformatf("pane step %0d, expected %0d", a.pane_step, b.pane_step));
    if (a.stream_time != b.stream_time)
      fail($sformatf("stream time %0d, expected %0d", a.stream_time, b.stream_time));
    if (a.epoch != b.epoch || a.restart_all != b.restart_all
        || a.restart_sketch != b.restart_sketch)
      fail($sformatf(
           "epoch flags %b%b%b, expected %b%b%b",
           a.epoch,
           a.restart_all,
           a.restart_sketch,
           b.epoch,
           b.restart_all,
           b.restart_sketch
           ));
    if (gap_o != b.gap) fail("gap pulse differs from the slot's gap");
    if (tbl_resp_o.valid != e.resp_valid) fail("table response valid differs");
    if (e.resp_valid && tbl_resp_o.data != e.resp_data)
      fail($sformatf("table read %0h, expected %0h", tbl_resp_o.data[63:0], e.resp_data[63:0]));
    step_seen[b.pane_step]++;
    if (b.epoch) epochs_seen++;
    if (b.restart_all) restarts_seen++;
    if (b.restart_sketch) sketch_restarts_seen++;
  endtask

  // stimulus helpers

  logic [63:0] now_ns;

  function automatic vq_slot_t event_slot(input vq_msg_type_e kind, input int unsigned session,
                                          input logic [31:0] seq, input int unsigned symbol,
                                          input logic [63:0] timestamp, input logic retrans = 1'b0,
                                          input vq_cause_e cause = CAUSE_NONE);
    vq_slot_t s;
    s = '0;
    s.kind = SLOT_EVENT;
    s.port = 1'($urandom);
    s.index = $urandom;
    s.msg.msg_type = kind;
    s.msg.retrans = retrans;
    s.msg.side = vq_side_e'($urandom % 2);
    s.msg.session = 8'(session);
    s.msg.participant = 16'($urandom % PARTICIPANTS);
    s.msg.symbol = 16'(symbol);
    s.msg.seq = seq;
    s.msg.order_id = $urandom;
    s.msg.price = $urandom;
    s.msg.qty = $urandom;
    s.msg.timestamp = timestamp;
    s.cause = cause;
    s.stream_time = now_ns;
    return s;
  endfunction

  task automatic send(input vq_slot_t s);
    to_send.push_back(s);
  endtask

  task automatic add_on_port(input logic port, input int unsigned session, input logic [31:0] seq,
                             input int unsigned symbol, input logic [63:0] timestamp);
    vq_slot_t s;
    s = event_slot(MSG_ADD, session, seq, symbol, timestamp);
    s.port = port;
    send(s);
  endtask

  task automatic add(input int unsigned session, input logic [31:0] seq, input int unsigned symbol,
                     input logic [63:0] timestamp, input vq_cause_e cause = CAUSE_NONE);
    send(event_slot(MSG_ADD, session, seq, symbol, timestamp, 1'b0, cause));
  endtask

  task automatic beat(input int unsigned session, input logic [31:0] seq,
                      input logic [63:0] timestamp, input logic retrans = 1'b0);
    send(event_slot(MSG_HEARTBEAT, session, seq, 0, timestamp, retrans));
  endtask

  task automatic command(input vq_cmd_op_e op, input vq_table_e table_id, input logic [31:0] index);
    vq_slot_t s;
    s = '0;
    s.kind = SLOT_COMMAND;
    s.cmd.op = op;
    s.cmd.table_id = table_id;
    s.cmd.index = index;
    s.cmd.data = {$urandom, $urandom, $urandom, $urandom};
    if (op == CMD_SESSION_RESYNC) s.cmd.data[32] = 1'b0;
    s.stream_time = now_ns;
    send(s);
  endtask

  // session resync with the start flag; the other data bits are random
  task automatic resync_start(input logic [31:0] session, input logic [31:0] number);
    vq_slot_t s;
    s = '0;
    s.kind = SLOT_COMMAND;
    s.cmd.op = CMD_SESSION_RESYNC;
    s.cmd.table_id = vq_table_e'($urandom);
    s.cmd.index = session;
    s.cmd.data = {$urandom, $urandom, $urandom, $urandom};
    s.cmd.data[32] = 1'b1;
    s.cmd.data[31:0] = number;
    s.stream_time = now_ns;
    send(s);
  endtask

  task automatic read_session(input int unsigned session);
    command(CMD_TABLE_READ, TBL_SESSION, session);
  endtask

  task automatic read_symbol(input int unsigned symbol);
    command(CMD_TABLE_READ, TBL_SYMBOL, symbol);
  endtask

  task automatic wait_cycles(input int unsigned n);
    repeat (n) @(posedge clk_i);
  endtask

  task automatic drain();
    while (to_send.size() != 0 || cycle < last_busy + LATENCY + 4) @(posedge clk_i);
  endtask

  // configuration as the register block presents it: the pending set
  // settles for some cycles before a load or a commit
  task automatic set_pending(input logic [31:0] pane_ns, input logic [31:0] skew_ns,
                             input logic [31:0] seed0 = 32'h2545F491,
                             input vq_key_mode_e key_mode = KEY_SYMBOL);
    vq_cfg_t c;
    c = cfg_pending_i;
    c.pane_ns = pane_ns;
    c.skew_ns = skew_ns;
    c.seed[0] = seed0;
    c.key_mode = key_mode;
    cfg_pending_i <= c;
    m_pending = c;
    wait_cycles(SETTLE);
  endtask

  task automatic direct_load(input logic [31:0] pane_ns, input logic [31:0] skew_ns);
    drain();
    set_pending(pane_ns, skew_ns);
    cfg_load_i <= 1'b1;
    @(posedge clk_i);
    cfg_load_i <= 1'b0;
    m_active = m_pending;
  endtask

  task automatic commit(input logic [31:0] pane_ns, input logic [31:0] skew_ns,
                        input logic [31:0] seed0 = 32'h2545F491,
                        input vq_key_mode_e key_mode = KEY_SYMBOL);
    drain();
    while (commit_pending_i) @(posedge clk_i);
    wait_cycles(2);
    set_pending(pane_ns, skew_ns, seed0, key_mode);
    commit_raise = 1'b1;
    m_commit = 1'b1;
    m_epoch_done = 1'b0;
    @(posedge clk_i);
  endtask

  task automatic do_reset();
    rst_ni <= 1'b0;
    drive_enable = 1'b0;
    wait_cycles(3);
    to_send.delete();
    expected.delete();
    model_reset();
    cfg_load_i <= 1'b0;
    rst_ni <= 1'b1;
    @(posedge clk_i);
    while (!init_done_o) @(posedge clk_i);
    drive_enable = 1'b1;
  endtask

  // directed checks that look at the model's state as well

  task automatic expect_state(input int unsigned session, input state_e state,
                              input logic [31:0] expected_seq);
    if (m_state[session] != state || m_expected[session] != expected_seq)
      fail($sformatf(
           "model session %0d: state %0d expected %0d, wanted %0d and %0d",
           session,
           m_state[session],
           m_expected[session],
           state,
           expected_seq
           ));
  endtask

  // every sequence rule, heartbeats included, and the table reads of each step
  task automatic phase_rules();
    now_ns = 64'd1_000_000;
    add(1, 100, 1, now_ns);  // unsynchronized
    add(1, 101, 1, now_ns);  // equal
    add(1, 103, 2, now_ns);  // above: gap
    add(1, 102, 3, now_ns);  // duplicate
    send(event_slot(MSG_CANCEL, 1, 102, 3, now_ns, 1'b1));  // replay
    add(1, 50, 3, now_ns);  // far below
    read_session(1);
    beat(1, 104, now_ns);  // heartbeat at expected
    beat(1, 104, now_ns);
    beat(1, 110, now_ns);  // heartbeat gap
    beat(1, 109, now_ns);  // heartbeat duplicate
    beat(1, 109, now_ns, 1'b1);  // heartbeat replay
    add(1, 110, 4, now_ns);
    read_session(1);
    beat(2, 7, now_ns);  // heartbeat synchronizes
    add(2, 7, 5, now_ns);
    read_session(2);
    add(3, 32'hFFFF_FFFE, 5, now_ns);  // unsigned comparison at the top
    add(3, 32'hFFFF_FFFF, 5, now_ns);
    add(3, 32'd0, 5, now_ns);  // expected wrapped to zero
    read_session(3);
    read_session(SESSIONS);
    drain();
    expect_state(1, GAP, 111);
    expect_state(2, IN_SEQ, 8);
    if (cause_seen[CAUSE_DUPLICATE] < 3 || cause_seen[CAUSE_REPLAY] < 2) fail("rules missed");
  endtask

  // a message that passes the crc and session checks is numbered whatever
  // its later checks give
  task automatic phase_numbered();
    now_ns = 64'd2_000_000;
    add(4, 1, 6, now_ns);
    add(4, 2, SYMBOLS + 3, now_ns, CAUSE_SYMBOL_RANGE);
    add(4, 3, 6, now_ns, CAUSE_PRICE_RANGE);
    send(event_slot(vq_msg_type_e'(4'd9), 4, 4, 6, now_ns, 1'b0, CAUSE_UNKNOWN_TYPE));
    add(4, 5, 6, now_ns, CAUSE_PARTICIPANT_RANGE);
    add(4, 6, 6, now_ns, CAUSE_QTY_RANGE);
    add(4, 7, 6, now_ns + 64'd5_000_000);  // time skew
    add(4, 8, 6, now_ns, CAUSE_CRC);  // not numbered
    add(4, 8, 6, now_ns);
    add(70, 9, 6, now_ns, CAUSE_SESSION_RANGE);  // not numbered
    add(4, 9, 6, now_ns);
    read_session(4);
    drain();
    expect_state(4, IN_SEQ, 10);
    if (cause_seen[CAUSE_TIME_SKEW] == 0) fail("skew reject not seen");
  endtask

  // gap quarantine through the map, resyncs, and events of a gap-open session
  task automatic phase_quarantine();
    now_ns = 64'd3_000_000;
    add(5, 1, 10, now_ns);
    add(5, 2, 11, now_ns);
    add(5, 3, 12, now_ns, CAUSE_PRICE_RANGE);  // rejected: not in the row
    add(6, 1, 20, now_ns);
    add(6, 2, 10, now_ns);
    read_symbol(10);
    add(5, 9, 13, now_ns);  // gap
    read_symbol(10);
    read_symbol(11);
    read_symbol(12);
    read_symbol(13);
    read_symbol(20);
    add(6, 3, 20, now_ns);  // other session: 20 stays clear
    add(6, 4, 11, now_ns);  // flag from the other session's gap
    add(5, 10, 30, now_ns);  // gap-open session quarantines its symbol
    add(5, 11, 31, now_ns, CAUSE_QTY_RANGE);  // unless rejected
    read_symbol(30);
    read_symbol(31);
    command(CMD_SYMBOL_RESYNC, TBL_SYMBOL, 10);
    read_symbol(10);
    add(6, 5, 10, now_ns);  // cleared
    command(CMD_SESSION_RESYNC, TBL_SESSION, 5);
    read_session(5);
    add(5, 500, 40, now_ns);  // resynchronized from any number
    add(5, 502, 41, now_ns);  // gap: only symbols since the resync
    read_symbol(40);
    read_symbol(11);
    command(CMD_SYMBOL_RESYNC, TBL_SYMBOL, SYMBOLS);
    command(CMD_SESSION_RESYNC, TBL_SESSION, SESSIONS + 5);
    drain();
    if (m_quarantine[20] || !m_quarantine[40] || !m_quarantine[41] || m_quarantine[10])
      fail("quarantine model off its plan");
  endtask

  // the same session in consecutive slots, through both bypasses
  task automatic phase_back_to_back();
    now_ns = 64'd4_000_000;
    for (int round = 0; round < 40; round++) begin
      int unsigned s = 8 + round % 3;
      add(s, 32'(round * 10 + 1), 50 + round % 5, now_ns);
      add(s, 32'(round * 10 + 3), 55 + round % 5, now_ns);
      add(s, 32'(round * 10 + 4), 60, now_ns);
      add(s, 32'(round * 10 + 4), 61, now_ns);
      command(CMD_SESSION_RESYNC, TBL_SESSION, s);
      add(s, 32'(round * 10 + 7), 62, now_ns);
      beat(s, 32'(round * 10 + 9), now_ns);
      command(CMD_SYMBOL_RESYNC, TBL_SYMBOL, 50 + round % 5);
      add(s, 32'(round * 10 + 9), 50 + round % 5, now_ns);
    end
    drain();
  endtask

  // timestamps against the time input plus the allowance
  task automatic phase_skew();
    direct_load(1000, 500);
    now_ns = 64'd10_000_000;
    add(11, 1, 1, now_ns + 500);
    add(11, 2, 1, now_ns + 501);
    beat(11, 3, now_ns + 501);
    add(11, 3, 1, now_ns - 64'd9_000_000);
    now_ns = 64'hFFFF_FFFF_FFFF_FF00;  // the limit needs a 65th bit
    add(11, 4, 1, 64'hFFFF_FFFF_FFFF_FFFF);
    drain();
  endtask

  // pane jumps from one slot to the next
  task automatic phase_panes();
    logic [63:0] t;
    do_reset();
    direct_load(1000, 32'hFFFF_FFFF);
    now_ns = 64'd50_000_000;
    t = 64'd20_000_000;
    add(12, 1, 1, t);  // phases, end at t + 1000
    add(12, 2, 1, t + 999);  // same pane
    add(12, 3, 1, t + 1000);  // 1, end t + 2000
    add(12, 4, 1, t + 16000);  // 15, end t + 17000
    add(12, 5, 1, t - 5);  // earlier timestamps count in the pane
    add(12, 6, 1, t + 31999);  // 15 again, just below the clamp
    add(12, 7, 1, t + 47000);  // 16: rephased, end t + 48000
    add(12, 8, 1, t + 48000);  // 1 from the rephased end
    add(12, 9, 1, t + 89000);  // far: 16, end t + 90000
    add(12, 10, 1, t + 90000);  // 1 right after a rephase
    add(12, 11, 1, t + 105000);  // 15 two slots after a rephase
    add(12, 12, 1, t + 107000);  // 2 after 15
    add(12, 13, 1, t + 110000);  // 3 after 2
    add(12, 14, 1, t + 126000);  // 16 after 3
    beat(12, 15, t + 127000);  // heartbeats move time too
    drain();
    for (int i = 0; i < 60; i++) begin
      t = t + 64'(500 + $urandom % 16_000);
      if ($urandom % 5 == 0) t = t - 64'($urandom % 3000);
      add(12, 32'(16 + i), 1 + $urandom % 4, t);
    end
    drain();
    // the largest widths, where every bit of the multiples counts
    for (int w = 0; w < 2; w++) begin
      logic [31:0] width;
      logic [31:0] seq;
      width = (w == 0) ? 32'd62_500_000 : 32'hFFFF_FFF7;
      seq   = 32'(200 + w * 100);
      direct_load(width, 32'hFFFF_FFFF);
      t = t + 64'd1_000_000_000_000;
      now_ns = t + 64'd1_000_000_000_000;
      add(12, seq, 1, t);  // far: rephased at t + width
      for (int k = 1; k <= 16; k++) begin
        add(12, seq + 32'(2 * k - 1), 1, t + 64'(width) * 64'(k + 1) - 1);
        t = t + 64'(width) * 64'(k);
        add(12, seq + 32'(2 * k), 1, t + 64'(width) * 64'(k));
      end
      drain();
    end
    if (step_seen[1] == 0 || step_seen[15] == 0 || step_seen[16] == 0 || step_seen[2] == 0)
      fail("pane steps not all seen");
  endtask

  // a long silence, then traffic; a single far-future timestamp
  task automatic phase_silence();
    logic [63:0] t;
    do_reset();
    direct_load(6250, 1_000_000);
    now_ns = 64'd7_000_000_000;
    t = now_ns;
    for (int i = 0; i < 20; i++) begin
      add(13, 32'(1 + i), 2, t);
      t = t + 64'd900;
    end
    now_ns = now_ns + 64'd30_000_000_000;  // thirty seconds of silence
    add(13, 21, 2, now_ns + 64'd2_000_000_000);  // far future: rejected
    add(13, 22, 2, now_ns - 64'd100);  // accepted, empties every window
    add(13, 23, 2, now_ns + 64'd1_000);
    drain();
    if (cause_seen[CAUSE_TIME_SKEW] == 0 || m_stream != now_ns + 64'd1_000)
      fail("silence not handled");
  endtask

  // commits: a new skew alone, a new pane width, new seeds, once each
  task automatic phase_epochs();
    logic [63:0] t;
    do_reset();
    direct_load(2000, 100_000);
    now_ns = 64'd90_000_000;
    t = now_ns - 64'd1_000_000;
    if (accepted_any_o) fail("accepted before any message");
    add(14, 1, 3, t);
    drain();
    if (!accepted_any_o) fail("accepted flag not set");

    commit(2000, 50_000);
    add(14, 2, 3, t + 100);  // no advance, no epoch
    add(14, 3, 3, t + 2000);  // epoch, no restart
    add(14, 4, 3, t + 4000);
    add(14, 5, 3, now_ns + 60_000);  // the new allowance
    drain();

    commit(3000, 50_000);
    add(14, 6, 3, t + 4100);
    add(14, 7, 3, t + 6000);  // epoch and window restart
    add(14, 8, 3, t + 6000 + 3000);  // panes of the new width
    add(14, 9, 3, t + 9000 + 3000 * 15);
    drain();

    commit(3000, 50_000, 32'h1234_5678);
    add(14, 10, 3, t + 60000);  // epoch and sketch restart
    add(14, 11, 3, t + 63000);
    drain();

    commit(4000, 40_000, 32'h1234_5678, KEY_SESSION);
    add(14, 12, 3, t + 70000);  // epoch in consecutive slots
    add(14, 13, 3, t + 74000);
    add(14, 14, 3, t + 78000);
    drain();

    // a rephase in the slot after a restart uses the new width
    commit(5000, 40_000, 32'h1234_5678, KEY_SESSION);
    add(14, 15, 3, t + 90000);
    add(14, 16, 3, t + 170000);
    add(14, 17, 3, t + 174500);
    add(14, 18, 3, t + 175000);
    add(14, 19, 3, t + 179500);
    drain();
    if (epochs_seen != 5 || restarts_seen != 3 || sketch_restarts_seen != 2)
      fail($sformatf(
           "epochs %0d, restarts %0d, sketch restarts %0d",
           epochs_seen,
           restarts_seen,
           sketch_restarts_seen
           ));
  endtask

  // one session on both ports, with a message lost on the port that leads:
  // the gap opens, and the other port's copies are duplicates
  task automatic phase_dual_feed();
    now_ns = 64'd6_000_000;
    for (int n = 1; n <= 6; n++) begin
      if (n != 3) begin
        add_on_port(1'b0, 22, n, 48 + n % 2, now_ns);
      end
      if (n >= 2) begin
        add_on_port(1'b1, 22, n - 1, 48 + (n - 1) % 2, now_ns);
      end
    end
    read_session(22);
    read_symbol(48);
    read_symbol(49);
    drain();
    expect_state(22, GAP, 7);
    if (!m_quarantine[48] || !m_quarantine[49]) fail("dual feed loss did not quarantine");
  endtask

  // the session model's counterexample with a loss: a cancel lost just before
  // the resync of a session in sequence leaves its order behind, so the resync
  // must quarantine the row
  task automatic phase_lose_resync();
    now_ns = 64'd5_000_000;
    add(20, 1, 42, now_ns);
    add(20, 2, 43, now_ns);
    read_symbol(42);
    // 3 is lost
    command(CMD_SESSION_RESYNC, TBL_SESSION, 20);
    read_symbol(42);
    read_symbol(43);
    read_session(20);
    add(20, 4, 44, now_ns);
    read_session(20);
    read_symbol(44);
    drain();
    expect_state(20, IN_SEQ, 5);
    if (!m_quarantine[42] || !m_quarantine[43] || m_quarantine[44])
      fail("resync in sequence did not quarantine its row");
    // a resync of a gap-open session leaves symbols resynchronized since the
    // gap alone
    add(23, 1, 45, now_ns);
    add(23, 3, 46, now_ns);
    command(CMD_SYMBOL_RESYNC, TBL_SYMBOL, 45);
    command(CMD_SESSION_RESYNC, TBL_SESSION, 23);
    read_symbol(45);
    read_symbol(46);
    drain();
    if (m_quarantine[45] || !m_quarantine[46]) fail("gap-open resync quarantine off its plan");
  endtask

  // the session model's counterexample with a replay: an add retransmitted
  // after its order ended reaches the session after a resync and must not
  // synchronize it
  task automatic phase_resync_replay();
    int unsigned replays_before;
    now_ns = 64'd5_500_000;
    add(21, 1, 47, now_ns);
    send(event_slot(MSG_EXECUTE, 21, 3, 47, now_ns));  // gap
    command(CMD_SESSION_RESYNC, TBL_SESSION, 21);
    command(CMD_SYMBOL_RESYNC, TBL_SYMBOL, 47);
    drain();
    replays_before = cause_seen[CAUSE_REPLAY];
    send(event_slot(MSG_ADD, 21, 1, 47, now_ns, 1'b1));
    beat(21, 2, now_ns, 1'b1);
    read_session(21);
    read_symbol(47);
    send(event_slot(MSG_ADD, 21, 4, 47, now_ns));  // first live message
    send(event_slot(MSG_CANCEL, 21, 3, 47, now_ns, 1'b1));  // replay once in sequence
    read_session(21);
    drain();
    expect_state(21, IN_SEQ, 5);
    if (cause_seen[CAUSE_REPLAY] != replays_before + 3) fail("replays after a resync not rejected");
    if (m_quarantine[47]) fail("replay case quarantined");
  endtask

  // every number of a range applied exactly once at the sequencer's output
  task automatic expect_applied_once(input int unsigned session, input logic [31:0] first,
                                     input logic [31:0] last);
    for (logic [32:0] n = 33'(first); n <= 33'(last); n++) begin
      longint unsigned key = {8'(session), n[31:0]};
      int unsigned times = applied.exists(key) ? applied[key] : 0;
      if (times != 1) fail($sformatf("session %0d seq %0d applied %0d times", session, n, times));
    end
  endtask

  // one session on both ports, port 1 two messages behind; a start resync at
  // the recovery point while port 1 still holds copies of applied messages
  task automatic phase_start_dual();
    now_ns = 64'd6_500_000;
    for (int n = 1; n <= 4; n++) begin
      add_on_port(1'b0, 24, n, 32 + n, now_ns);
      if (n >= 3) begin
        add_on_port(1'b1, 24, n - 2, 30 + n, now_ns);
      end
    end
    resync_start(24, 5);
    for (int n = 3; n <= 6; n++) begin
      if (n >= 5) begin
        add_on_port(1'b0, 24, n, 32 + n, now_ns);
      end
      add_on_port(1'b1, 24, n, 32 + n, now_ns);
      if (n == 3) read_session(24);
    end
    read_session(24);
    read_symbol(33);
    read_symbol(37);
    drain();
    expect_state(24, IN_SEQ, 7);
    expect_applied_once(24, 1, 6);
    if (!m_quarantine[33] || !m_quarantine[36] || m_quarantine[37])
      fail("start resync in sequence did not quarantine its row alone");
  endtask

  // the flag-clear form with the same lag: the late copy synchronizes the
  // session and is applied again, and the start number bits are ignored
  task automatic phase_clear_dual();
    now_ns = 64'd6_600_000;
    for (int n = 1; n <= 3; n++) begin
      add_on_port(1'b0, 30, n, 21 + n, now_ns);
    end
    command(CMD_SESSION_RESYNC, TBL_SESSION, 30);
    add_on_port(1'b1, 30, 3, 24, now_ns);
    read_session(30);
    drain();
    expect_state(30, IN_SEQ, 4);
    if (applied[{8'd30, 32'd3}] != 2) fail("flag-clear resync changed");
  endtask

  // start resyncs from gap-open and unsynchronized quarantine nothing; the
  // rules then hold around the start number
  task automatic phase_start_states();
    now_ns = 64'd6_700_000;
    // from gap-open
    add(25, 1, 14, now_ns);
    add(25, 3, 15, now_ns);  // gap
    command(CMD_SYMBOL_RESYNC, TBL_SYMBOL, 14);
    command(CMD_SYMBOL_RESYNC, TBL_SYMBOL, 15);
    resync_start(25, 100);
    add(25, 99, 16, now_ns);  // live below: duplicate, in the next slot
    read_session(25);
    read_symbol(14);
    read_symbol(15);
    send(event_slot(MSG_ADD, 25, 98, 16, now_ns, 1'b1));  // replay
    send(event_slot(MSG_ADD, 25, 100, 17, now_ns, 1'b1));  // retransmitted, equal: in sequence
    add(25, 101, 18, now_ns);
    read_symbol(17);
    add(25, 103, 19, now_ns);  // gap quarantines the row since the resync
    read_symbol(16);
    read_symbol(17);
    read_symbol(18);
    read_session(25);
    drain();
    expect_state(25, GAP, 104);
    if (m_quarantine[14] || m_quarantine[15] || m_quarantine[16] || !m_quarantine[17]
        || !m_quarantine[19])
      fail("gap-open start resync off its plan");

    // from unsynchronized, after a flag-clear resync has quarantined the row
    add(26, 7, 25, now_ns);
    command(CMD_SESSION_RESYNC, TBL_SESSION, 26);
    command(CMD_SYMBOL_RESYNC, TBL_SYMBOL, 25);
    resync_start(26, 200);
    read_symbol(25);
    beat(26, 199, now_ns);  // heartbeat below: duplicate
    beat(26, 200, now_ns);  // at the start number
    send(event_slot(MSG_CANCEL, 26, 199, 26, now_ns, 1'b1));  // replay
    add(26, 200, 26, now_ns);
    add(26, 200, 26, now_ns);  // duplicate of the first after the resync
    beat(26, 203, now_ns);  // heartbeat gap
    read_symbol(26);
    read_session(26);
    drain();
    expect_state(26, GAP, 203);
    if (m_quarantine[25] || !m_quarantine[26]) fail("unsynchronized start resync off its plan");

    // from in sequence the row is quarantined first, as without the flag
    add(27, 1, 27, now_ns);
    resync_start(27, 1000);
    add(27, 2, 28, now_ns);  // live below the start number
    read_symbol(27);
    read_symbol(28);
    read_session(27);
    drain();
    expect_state(27, IN_SEQ, 1000);
    if (!m_quarantine[27] || m_quarantine[28]) fail("in-sequence start resync off its plan");

    // start numbers at both ends of the range, back to back with a resync
    resync_start(28, 32'hFFFF_FFFF);
    add(28, 32'hFFFF_FFFF, 29, now_ns);
    add(28, 32'd0, 29, now_ns);  // expected wrapped
    resync_start(29, 32'd0);
    resync_start(29, 32'd10);  // a second start resync replaces the first
    add(29, 32'd0, 39, now_ns);  // now below
    add(29, 32'd10, 39, now_ns);
    resync_start(SESSIONS + 2, 5);  // out of range: nothing
    read_session(28);
    read_session(29);
    drain();
    expect_state(28, IN_SEQ, 1);
    expect_state(29, IN_SEQ, 11);
    if (cause_seen[CAUSE_DUPLICATE] == 0 || cause_seen[CAUSE_REPLAY] == 0)
      fail("start resync rejects not seen");
  endtask

  // random traffic over a few sessions and symbols
  task automatic phase_random(input int unsigned slots);
    logic [63:0] t;
    logic [31:0] next_seq[8];
    do_reset();
    direct_load(64, 2000);
    now_ns = 64'd1_000_000_000;
    t = now_ns;
    for (int s = 0; s < 8; s++) next_seq[s] = $urandom % 1000;
    for (int i = 0; i < slots; i++) begin
      int unsigned r = $urandom % 100;
      int unsigned s = $urandom % 8;
      now_ns = now_ns + 64'($urandom % 40);
      if (r < 70) begin
        vq_cause_e cause = CAUSE_NONE;
        logic [31:0] seq = next_seq[s];
        int unsigned c = $urandom % 100;
        if (c < 4) cause = CAUSE_CRC;
        else if (c < 6) cause = CAUSE_UNKNOWN_TYPE;
        else if (c < 9) cause = CAUSE_PRICE_RANGE;
        else if (c < 10) cause = CAUSE_SYMBOL_RANGE;
        if ($urandom % 15 == 0) seq = seq + 1 + $urandom % 3;
        if ($urandom % 12 == 0) seq = seq - 1 - $urandom % 4;
        if (cause != CAUSE_CRC && seq >= next_seq[s]) next_seq[s] = seq + 1;
        t = now_ns - 64'($urandom % 400);
        if ($urandom % 20 == 0) t = now_ns + 64'd1990 + 64'($urandom % 20);
        if ($urandom % 300 == 0) now_ns = now_ns + 64'($urandom % 5000);
        send(event_slot(
             $urandom % 10 == 0 ? MSG_HEARTBEAT : vq_msg_type_e'(1 + $urandom % 5),
             s,
             seq,
             $urandom % 24,
             t,
             1'($urandom % 2),
             cause
             ));
      end else if (r < 73) begin
        if ($urandom % 2 == 0) command(CMD_SESSION_RESYNC, TBL_SESSION, s);
        else resync_start(s, next_seq[s] + 32'($urandom % 7) - 32'd3);
      end else if (r < 76) begin
        command(CMD_SYMBOL_RESYNC, TBL_SYMBOL, $urandom % 24);
      end else if (r < 80) begin
        read_symbol($urandom % 24);
      end else if (r < 84) begin
        read_session(s);
      end else if (r < 86 && !commit_pending_i) begin
        drain();
        if ($urandom % 2 == 0) commit(32'(32 + $urandom % 64), 2000);
        else commit(64, 2000, $urandom);
      end
      if ($urandom % 3 == 0) begin
        drain();
      end
    end
    drain();
  endtask

  initial begin
    vq_cfg_t c;
    c = '0;
    c.pane_ns = 32'd6_250_000;
    c.skew_ns = 32'd1_000_000;
    c.seed[0] = 32'h2545F491;
    cfg_pending_i = c;
    m_pending = c;
    m_active = '0;
    cfg_load_i = 1'b0;
    now_ns = '0;
    for (int i = 0; i < CAUSES; i++) cause_seen[i] = 0;
    for (int i = 0; i <= PANES; i++) step_seen[i] = 0;

    do_reset();
    direct_load(6_250_000, 1_000_000);
    $display("phase rules at %0d, %0d errors before", cycle, errors);
    phase_rules();
    $display("phase numbered at %0d, %0d errors before", cycle, errors);
    phase_numbered();
    $display("phase quarantine at %0d, %0d errors before", cycle, errors);
    phase_quarantine();
    $display("phase back_to_back at %0d, %0d errors before", cycle, errors);
    phase_back_to_back();
    $display("phase dual_feed at %0d, %0d errors before", cycle, errors);
    phase_dual_feed();
    $display("phase lose_resync at %0d, %0d errors before", cycle, errors);
    phase_lose_resync();
    $display("phase resync_replay at %0d, %0d errors before", cycle, errors);
    phase_resync_replay();
    $display("phase start_dual at %0d, %0d errors before", cycle, errors);
    phase_start_dual();
    $display("phase clear_dual at %0d, %0d errors before", cycle, errors);
    phase_clear_dual();
    $display("phase start_states at %0d, %0d errors before", cycle, errors);
    phase_start_states();
    $display("phase skew at %0d, %0d errors before", cycle, errors);
    phase_skew();
    $display("phase panes at %0d, %0d errors before", cycle, errors);
    phase_panes();
    $display("phase silence at %0d, %0d errors before", cycle, errors);
    phase_silence();
    $display("phase epochs at %0d, %0d errors before", cycle, errors);
    phase_epochs();
    $display("phase random at %0d, %0d errors before", cycle, errors);
    phase_random(6000);

    // reset with slots in flight, then a slot in the first cycle it allows
    for (int i = 0; i < 10; i++) add(1, 32'(i), 1, now_ns);
    wait_cycles(3);
    do_reset();
    direct_load(100, 1000);
    add(1, 5, 1, now_ns);
    read_session(1);
    drain();

    if (errors != 0) $fatal(1, "FAIL tb_seq: %0d errors", errors);
    $display("gaps %0d, epochs %0d, skew rejects %0d, duplicates %0d, replays %0d", gaps_seen,
             epochs_seen, cause_seen[CAUSE_TIME_SKEW], cause_seen[CAUSE_DUPLICATE],
             cause_seen[CAUSE_REPLAY]);
    $display("PASS tb_seq");
    $finish;
  end

endmodule
