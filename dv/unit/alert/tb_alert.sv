module tb_alert #(
    parameter int unsigned SLOT_DELAY = 0
);
  import vq_cfg_pkg::*;
  import vq_pkg::*;

  // numbers from the alert engine chapter, each longer by the slot delay
  localparam int unsigned DETECT_DELAY = 8 + SLOT_DELAY;
  localparam int unsigned SLOT_LATENCY = 9 + SLOT_DELAY;
  localparam int unsigned TABLE_LATENCY = 9 + SLOT_DELAY;
  localparam int unsigned REQUEST_LATENCY = 8 + SLOT_DELAY;
  localparam int unsigned ALERT_RECORDS = 8;
  localparam int unsigned STATS_RECORDS = 16;
  localparam int unsigned LATENCY_TARGET = 22 + SLOT_DELAY;
  localparam int unsigned RECORD_BEATS = 12;
  // four alert records ahead of the last, behind the rest of a pane record
  localparam int unsigned BURST_LATENCY_LIMIT = 14 + 4 * RECORD_BEATS + SLOT_DELAY;
  localparam int unsigned INIT_CYCLES_MAX = 40_000;
  localparam longint unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam logic [63:0] TIME_BASE = 64'h0000_0007_0000_0000;

  typedef enum int {
    READY_HIGH,
    READY_RANDOM,
    READY_LOW
  } ready_mode_e;

  // clock, reset and time
  logic clk_i = 1'b0;
  logic rst_ni;
  longint unsigned cycle = 0;

  always #1 clk_i = ~clk_i;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
  end

  // design under test
  vq_cfg_t             cfg_pending_i;
  logic                cfg_load_i;
  vq_slot_t            slot_i;
  vq_pat_result_t      pattern_i;
  vq_pat_result_t      pattern_drive;
  vq_slot_t            slot_o;
  vq_thr_req_t         thr_req_o;
  vq_tbl_resp_t        tbl_resp_o;
  logic                init_done_o;
  logic         [63:0] time_ns_i;
  logic                pane_stats_en_i;
  logic                hh_stats_en_i;
  logic                hh_valid_i;
  vq_hh_rec_t          hh_rec_i;
  logic                hh_ready_o;
  logic         [63:0] dma_tdata_o;
  logic         [ 7:0] dma_tkeep_o;
  logic                dma_tlast_o;
  logic                dma_tvalid_o;
  logic                dma_tready_i;
  logic                alert_o;
  logic                suppressed_symbol_o;
  logic                suppressed_rate_o;
  logic                alert_dropped_o;
  logic                stats_dropped_o;

  assign time_ns_i = TIME_BASE + cycle;

  // the tracker's result arrives SLOT_DELAY cycles after its slot
  if (SLOT_DELAY == 0) begin : g_pattern_now
    assign pattern_i = pattern_drive;
  end else begin : g_pattern_later
    vq_pat_result_t line_q[SLOT_DELAY];

    always @(posedge clk_i) begin
      line_q[0] <= pattern_drive;
      for (int k = 1; k < SLOT_DELAY; k++) begin
        line_q[k] <= line_q[k-1];
      end
    end

    assign pattern_i = line_q[SLOT_DELAY-1];
  end

  vq_alert #(
      .SLOT_DELAY(SLOT_DELAY)
  ) dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cfg_pending_i      (cfg_pending_i),
      .cfg_load_i         (cfg_load_i),
      .slot_i             (slot_i),
      .pattern_i          (pattern_i),
      .slot_o             (slot_o),
      .thr_req_o          (thr_req_o),
      .tbl_resp_o         (tbl_resp_o),
      .init_done_o        (init_done_o),
      .time_ns_i          (time_ns_i),
      .pane_stats_en_i    (pane_stats_en_i),
      .hh_stats_en_i      (hh_stats_en_i),
      .hh_valid_i         (hh_valid_i),
      .hh_rec_i           (hh_rec_i),
      .hh_ready_o         (hh_ready_o),
      .dma_tdata_o        (dma_tdata_o),
      .dma_tkeep_o        (dma_tkeep_o),
      .dma_tlast_o        (dma_tlast_o),
      .dma_tvalid_o       (dma_tvalid_o),
      .dma_tready_i       (dma_tready_i),
      .alert_o            (alert_o),
      .suppressed_symbol_o(suppressed_symbol_o),
      .suppressed_rate_o  (suppressed_rate_o),
      .alert_dropped_o    (alert_dropped_o),
      .stats_dropped_o    (stats_dropped_o)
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

  typedef struct {
    logic [3:0]  bits;
    logic [63:0] schedule;
  } part_state_t;

  typedef struct {
    logic [63:0]     beats[RECORD_BEATS];
    longint unsigned drive_cycle;
  } exp_alert_t;

  typedef struct {logic [63:0] beats[5];} exp_pane_t;

  typedef struct {logic [63:0] beats[4];} exp_heavy_t;

  typedef struct {
    logic [255:0]    data;
    longint unsigned drive_cycle;
  } exp_table_t;

  vq_cfg_t                pending;
  vq_cfg_t                model_cfg;
  part_state_t            model_part         [int];
  bit                     model_pair         [longint];
  longint unsigned        model_pane         [longint];
  logic            [31:0] model_accepted;
  logic            [31:0] model_rejected;
  int                     alert_occupancy;
  int                     stats_occupancy;
  bit                     stats_held;

  exp_alert_t             exp_alerts         [$];
  exp_pane_t              exp_panes          [$];
  exp_heavy_t             exp_heavies        [$];
  exp_table_t             exp_tables         [$];

  // throttle requests, one per slot, and the pair window after a sketch restart
  vq_thr_req_t            exp_requests       [longint unsigned];
  bit                     model_restarted;
  longint unsigned        model_restart_pane;
  int                     exp_triggers;
  int                     seen_triggers;

  // expected and seen event counts
  int                     exp_alert_count;
  int                     exp_sup_symbol;
  int                     exp_sup_rate;
  int                     exp_alert_dropped;
  int                     exp_stats_dropped;
  int                     seen_alert_count;
  int                     seen_sup_symbol;
  int                     seen_sup_rate;
  int                     seen_alert_dropped;
  int                     seen_stats_dropped;

  function automatic vq_cfg_t base_cfg();
    vq_cfg_t cfg;
    cfg = '0;
    cfg.pane_ns = 32'd6_250_000;
    cfg.skew_ns = 32'd1_000_000;
    cfg.token_ns = 32'd1000;
    cfg.token_depth = 8'd4;
    cfg.cancel_den = 16'd1;
    cfg.order_den = 16'd1;
    cfg.rate_on = '1;
    cfg.rate_off = '1;
    cfg.cancel_on_num = '1;
    cfg.cancel_off_num = '1;
    cfg.cancel_min = '1;
    cfg.order_on_num = '1;
    cfg.order_off_num = '1;
    cfg.order_min = '1;
    cfg.fleeting_on = '1;
    cfg.fleeting_off = '1;
    cfg.pair_on = '1;
    cfg.pair_off = '1;
    return cfg;
  endfunction

  // thresholds used by the directed tests
  function automatic vq_cfg_t test_cfg();
    vq_cfg_t cfg;
    cfg = base_cfg();
    cfg.class_enable = 8'hFF;
    cfg.rate_on = 32'd100;
    cfg.rate_off = 32'd80;
    cfg.cancel_den = 16'd3;
    cfg.cancel_on_num = 16'd12;
    cfg.cancel_off_num = 16'd6;
    cfg.cancel_min = 32'd10;
    cfg.order_den = 16'd2;
    cfg.order_on_num = 16'd16;
    cfg.order_off_num = 16'd8;
    cfg.order_min = 32'd20;
    cfg.fleeting_on = 32'd30;
    cfg.fleeting_off = 32'd20;
    cfg.pair_on = 32'd50;
    cfg.pair_off = 32'd40;
    cfg.token_ns = 32'd1;
    cfg.token_depth = 8'd255;
    cfg.thr_class = 8'hFF;
    return cfg;
  endfunction

  function automatic void model_reset();
    model_part.delete();
    model_pair.delete();
    model_pane.delete();
    model_accepted  = '0;
    model_rejected  = '0;
    alert_occupancy = 0;
    stats_occupancy = 0;
    exp_alerts.delete();
    exp_panes.delete();
    exp_heavies.delete();
    exp_tables.delete();
    exp_requests.delete();
    model_restarted = 1'b0;
    model_cfg = '0;
  endfunction

  function automatic logic [4:0] class_tests(input vq_slot_t s, input vq_cfg_t cfg, input bit off);
    logic [4:0] result;
    logic [63:0] m, a, c, x, f, pair;
    logic [63:0] c_den, a_den, x_cancel, x_order;
    m = 64'(s.counts[LANE_MESSAGES]);
    a = 64'(s.counts[LANE_ADDS]);
    c = 64'(s.counts[LANE_CANCELS]);
    x = 64'(s.counts[LANE_EXECUTIONS]);
    f = 64'(s.counts[LANE_FLEETING]);
    pair = 64'(s.pair_estimate);
    c_den = c * 64'(cfg.cancel_den);
    a_den = a * 64'(cfg.order_den);
    if (!off) begin
      x_cancel  = x * 64'(cfg.cancel_on_num);
      x_order   = x * 64'(cfg.order_on_num);
      result[0] = m > 64'(cfg.rate_on);
      result[1] = (c_den > x_cancel) && (c >= 64'(cfg.cancel_min));
      result[2] = (a_den > x_order) && (a >= 64'(cfg.order_min));
      result[3] = f > 64'(cfg.fleeting_on);
      result[4] = pair > 64'(cfg.pair_on);
    end else begin
      x_cancel  = x * 64'(cfg.cancel_off_num);
      x_order   = x * 64'(cfg.order_off_num);
      result[0] = m <= 64'(cfg.rate_off);
      result[1] = !((c_den > x_cancel) && (c >= 64'(cfg.cancel_min)));
      result[2] = !((a_den > x_order) && (a >= 64'(cfg.order_min)));
      result[3] = f <= 64'(cfg.fleeting_off);
      result[4] = pair <= 64'(cfg.pair_off);
    end
    return result;
  endfunction

  function automatic longint pair_key(input int participant, input int key);
    return longint'(participant) * 65536 + longint'(key);
  endfunction

  function automatic int key_of(input vq_slot_t s, input vq_cfg_t cfg);
    return (cfg.key_mode == KEY_SESSION) ? int'(s.msg.session) : int'(s.msg.symbol);
  endfunction

  function automatic void expect_alert(input vq_slot_t s, input vq_pat_result_t p,
                                       input logic [7:0] mask, input longint unsigned drive_cycle);
    exp_alert_t e;
    e.beats[0] = {8'h01, 8'(RECORD_BEATS), mask, 8'h00, s.msg.participant, s.msg.symbol};
    e.beats[1] = {s.msg.session, 4'(s.msg.msg_type), 20'h0, s.msg.seq};
    e.beats[2] = {s.msg.order_id, s.pane};
    e.beats[3] = s.msg.timestamp;
    e.beats[4] = TIME_BASE + 64'(drive_cycle) + 64'(DETECT_DELAY);
    e.beats[5] = {s.counts[LANE_MESSAGES], s.counts[LANE_ADDS]};
    e.beats[6] = {s.counts[LANE_CANCELS], s.counts[LANE_EXECUTIONS]};
    e.beats[7] = {s.counts[LANE_FLEETING], s.counts[LANE_AWAY]};
    e.beats[8] = {s.pair_estimate, 32'h0};
    // episode evidence only when a pattern class is in the mask
    for (int k = 0; k < EVIDENCE_BEATS; k++) begin
      e.beats[9+k] = (mask[7:5] != '0) ? p.evidence[k] : '0;
    end
    e.drive_cycle = drive_cycle;
    exp_alerts.push_back(e);
  endfunction

  function automatic void model_evaluate(input vq_slot_t s, input vq_pat_result_t p,
                                         input longint unsigned drive_cycle);
    int                  participant;
    longint              key;
    part_state_t         state;
    logic        [  4:0] bits;
    logic        [  4:0] on;
    logic        [  4:0] off;
    logic        [  7:0] mask;
    logic        [  4:0] clear;
    bit                  queued;
    logic        [127:0] limit;
    logic        [ 63:0] t;
    participant = int'(s.msg.participant);
    key = pair_key(participant, key_of(s, model_cfg));
    state = '{bits: '0, schedule: '0};
    if (model_part.exists(participant)) begin
      state = model_part[participant];
    end
    bits = {1'b0, state.bits};
    if (model_pair.exists(key)) begin
      bits[4] = model_pair[key];
    end
    on = class_tests(s, model_cfg, 1'b0);
    off = class_tests(s, model_cfg, 1'b1);
    // pattern classes come raised from the tracker and keep no state bit
    mask = {p.raised, model_cfg.class_enable[4:0] & ~bits & on};
    clear = model_cfg.class_enable[4:0] & bits & off;
    queued = 1'b0;
    t = s.stream_time;
    if (mask != '0) begin
      limit = 128'(t) + 128'(model_cfg.token_depth - 1) * 128'(model_cfg.token_ns);
      if (s.suspect || s.quarantined) begin
        exp_sup_symbol++;
      end else if (model_cfg.token_depth == 0 || limit < 128'(state.schedule)) begin
        exp_sup_rate++;
      end else begin
        if (alert_occupancy >= ALERT_RECORDS) begin
          exp_alert_dropped++;
        end else begin
          state.schedule = ((state.schedule > t) ? state.schedule : t) + 64'(model_cfg.token_ns);
          queued = 1'b1;
          alert_occupancy++;
          exp_alert_count++;
          expect_alert(s, p, mask, drive_cycle);
        end
      end
    end
    bits = (bits & ~clear) | (queued ? mask[4:0] : 5'b0);
    state.bits = bits[3:0];
    model_part[participant] = state;
    model_pair[key] = bits[4];
  endfunction

  function automatic void model_stats(input vq_slot_t s);
    bit counted;
    longint unsigned total;
    exp_pane_t e;
    counted = s.cause == CAUSE_NONE && s.msg.msg_type != MSG_HEARTBEAT;
    if (s.pane_step != 0 && pane_stats_en_i) begin
      total = 0;
      for (longint j = longint'(s.pane) - 15; j <= longint'(s.pane); j++) begin
        if (model_pane.exists(j)) begin
          total += model_pane[j];
        end
      end
      if (stats_occupancy >= STATS_RECORDS) begin
        exp_stats_dropped++;
      end else begin
        stats_occupancy++;
        e.beats[0] = {8'h02, 8'd5, 16'h0, s.pane};
        e.beats[1] = s.stream_time;
        e.beats[2] = {32'h0, 32'(total)};
        e.beats[3] = {model_accepted, model_rejected};
        e.beats[4] = '0;
        exp_panes.push_back(e);
      end
    end
    if (s.cause == CAUSE_NONE) begin
      model_accepted++;
    end else begin
      model_rejected++;
    end
    if (counted) begin
      if (model_pane.exists(longint'(s.pane))) begin
        model_pane[longint'(s.pane)]++;
      end else begin
        model_pane[longint'(s.pane)] = 1;
      end
    end
  endfunction

  function automatic void model_table_read(input vq_slot_t s, input longint unsigned drive_cycle);
    exp_table_t  e;
    int          participant;
    part_state_t state;
    longint      key;
    participant = int'(s.cmd.index);
    key = pair_key(participant, int'(s.cmd.data[15:0]));
    e.data = '0;
    e.drive_cycle = drive_cycle;
    if (s.cmd.index >= PARTICIPANTS) begin
      exp_tables.push_back(e);
      return;
    end
    state = '{bits: '0, schedule: '0};
    if (model_part.exists(participant)) begin
      state = model_part[participant];
    end
    e.data[3:0] = state.bits;
    if (model_pair.exists(key) && s.cmd.data[15:0] < SYMBOLS) begin
      e.data[4] = model_pair[key];
    end
    e.data[127:64] = state.schedule;
    e.drive_cycle  = drive_cycle;
    exp_tables.push_back(e);
  endfunction

  // The trigger mask of the Throttle output section: on tests whatever the
  // state bits, raised pattern classes, both enables, no blocked symbol, and
  // no pair class from a sketch restart until the pane number reaches the
  // restart slot's plus 16. The rate limit and the fifo play no part.
  function automatic logic [7:0] trigger_mask(input vq_slot_t s, input vq_pat_result_t p);
    logic [7:0] mask;
    if (s.kind == SLOT_EVENT && s.restart_sketch) begin
      model_restarted = 1'b1;
      model_restart_pane = longint'(s.pane);
    end
    if (s.kind != SLOT_EVENT || s.cause != CAUSE_NONE || s.msg.msg_type == MSG_HEARTBEAT ||
        s.suspect || s.quarantined) begin
      return '0;
    end
    mask = {p.raised, class_tests(s, model_cfg, 1'b0)} & model_cfg.class_enable &
        model_cfg.thr_class;
    if (model_restarted && longint'(s.pane) < model_restart_pane + 16) begin
      mask[CLASS_PAIR] = 1'b0;
    end
    return mask;
  endfunction

  function automatic void model_request(input vq_slot_t s, input vq_pat_result_t p,
                                        input longint unsigned drive_cycle);
    vq_thr_req_t r;
    r.kind = s.kind;
    r.epoch = s.epoch;
    r.participant = s.msg.participant[PARTICIPANT_W-1:0];
    r.stream_time = s.stream_time;
    r.mask = trigger_mask(s, p);
    r.cmd = s.cmd;
    exp_triggers += int'(r.mask != '0);
    exp_requests[drive_cycle] = r;
  endfunction

  function automatic void model_slot(input vq_slot_t s, input vq_pat_result_t p,
                                     input longint unsigned drive_cycle);
    model_request(s, p, drive_cycle);
    if (s.kind == SLOT_EVENT && (s.restart_sketch || s.restart_all)) begin
      model_pair.delete();
    end
    if (s.kind == SLOT_EVENT) begin
      model_stats(s);
      if (s.cause == CAUSE_NONE && s.msg.msg_type != MSG_HEARTBEAT) begin
        model_evaluate(s, p, drive_cycle);
      end
    end
    if (s.kind == SLOT_COMMAND && s.cmd.op == CMD_TABLE_READ && s.cmd.table_id == TBL_ALERT) begin
      model_table_read(s, drive_cycle);
    end
  endfunction

  // slot driver

  vq_slot_t        history         [longint unsigned];
  logic     [63:0] stream_time;
  logic     [31:0] pane;
  logic     [31:0] message_count;

  bit              throttle = 1'b1;

  // The tracker's result names its slot in every cycle. The model judges an
  // event with the symbol's flags after all its own book operations, so a
  // replace whose second operation makes the symbol suspect is judged suspect.
  task automatic apply(input vq_slot_t s, input bit load, input vq_pat_result_t p = '0,
                       input bit suspect_after = 1'b0);
    vq_slot_t judged;
    if (load || (s.kind != SLOT_EMPTY && s.epoch)) begin
      model_cfg = pending;
    end
    p.kind = s.kind;
    p.port = s.port;
    p.index = s.index;
    cfg_load_i = load;
    slot_i = s;
    pattern_drive = p;
    history[cycle] = s;
    judged = s;
    judged.suspect = s.suspect || suspect_after;
    model_slot(judged, p, cycle);
  endtask

  task automatic drive(input vq_slot_t s, input bit load = 1'b0, input vq_pat_result_t p = '0,
                       input bit suspect_after = 1'b0);
    @(negedge clk_i);
    apply(s, load, p, suspect_after);
  endtask

  task automatic idle(input int cycles);
    vq_slot_t s;
    s = '0;
    for (int i = 0; i < cycles; i++) begin
      drive(s);
    end
  endtask

  // pending set changes, then settles before any load, as the control block guarantees
  task automatic set_pending(input vq_cfg_t cfg);
    pending = cfg;
    cfg_pending_i = cfg;
    idle(4);
  endtask

  task automatic load_now(input vq_cfg_t cfg);
    vq_slot_t s;
    set_pending(cfg);
    s = '0;
    drive(s, 1'b1);
  endtask

  typedef struct {
    int          participant;
    int          symbol;
    int          session;
    logic [31:0] messages;
    logic [31:0] adds;
    logic [31:0] cancels;
    logic [31:0] executions;
    logic [31:0] fleeting;
    logic [31:0] away;
    logic [31:0] pair;
    bit          blocked;
    logic [63:0] advance_ns;
    int          pane_step;
    bit          epoch;
    bit          restart;
    logic [2:0]  raised;
    bit          stray_evidence;
    bit          momentum;
    // spoof and layer episode
    logic        trade_side;
    logic [31:0] traded;
    logic [31:0] pulled;
    logic [15:0] orders;
    logic [31:0] level_map;
    logic [31:0] since_trade;
    // momentum episode
    logic        direction;
    logic [31:0] drive_ref;
    logic [31:0] exit_ref;
    logic [31:0] peak;
    logic [31:0] exit_qty;
    logic [15:0] drives;
    logic [30:0] since_start;
  } event_t;

  function automatic event_t ev(input int participant, input int symbol = 1);
    event_t e;
    e = '{default: '0};
    e.participant = participant;
    e.symbol = symbol;
    e.session = 3;
    e.advance_ns = 64'd10;
    return e;
  endfunction

  function automatic vq_slot_t event_slot(input event_t e);
    vq_slot_t s;
    s = '0;
    stream_time = stream_time + e.advance_ns;
    pane = pane + 32'(e.pane_step);
    message_count = message_count + 1;
    s.kind = SLOT_EVENT;
    s.port = message_count[0];
    s.index = message_count;
    s.msg.msg_type = vq_msg_type_e'(1 + (message_count % 5));
    s.msg.side = vq_side_e'(message_count[1]);
    s.msg.session = 8'(e.session);
    s.msg.participant = 16'(e.participant);
    s.msg.symbol = 16'(e.symbol);
    s.msg.seq = message_count;
    s.msg.order_id = 32'h5000_0000 ^ (message_count * 32'd2654435761);
    s.msg.price = 32'd1000 + message_count[7:0];
    s.msg.qty = 32'd10;
    s.msg.timestamp = stream_time - 64'(message_count[3:0]);
    s.cause = CAUSE_NONE;
    s.pane = pane;
    s.pane_step = 5'(e.pane_step);
    s.epoch = e.epoch;
    s.restart_sketch = e.restart;
    s.stream_time = stream_time;
    s.suspect = e.blocked && message_count[0];
    s.quarantined = e.blocked && !message_count[0];
    s.counts[LANE_MESSAGES] = e.messages;
    s.counts[LANE_ADDS] = e.adds;
    s.counts[LANE_CANCELS] = e.cancels;
    s.counts[LANE_EXECUTIONS] = e.executions;
    s.counts[LANE_FLEETING] = e.fleeting;
    s.counts[LANE_AWAY] = e.away;
    s.pair_estimate = e.pair;
    return s;
  endfunction

  // Beats 9 to 11 of the record as the specification lays them out, for a
  // spoof or layer episode and for a momentum episode.
  function automatic logic [EVIDENCE_BEATS-1:0][63:0] evidence_of(input event_t e);
    logic [EVIDENCE_BEATS-1:0][63:0] beats;
    if (e.raised[2] || (e.raised == '0 && e.momentum)) begin
      beats[0] = {e.drive_ref, e.exit_ref};
      beats[1] = {e.peak, e.exit_qty};
      beats[2] = {e.drives, 7'h0, e.direction, 8'h0, 1'b0, e.since_start};
    end else begin
      beats[0] = {e.traded, e.pulled};
      beats[1] = {e.orders, 7'h0, e.trade_side, 2'b00, 6'($countones(e.level_map)), e.level_map};
      beats[2] = {32'h0, e.since_trade};
    end
    return beats;
  endfunction

  // The evidence is what the tracker hands over with a raised class. A stray
  // evidence is driven without one, which the record must not show.
  function automatic vq_pat_result_t pattern_of(input event_t e);
    vq_pat_result_t p;
    p = '0;
    p.raised = e.raised;
    if (e.raised != '0 || e.stray_evidence) begin
      p.evidence = evidence_of(e);
    end
    return p;
  endfunction

  function automatic void set_evidence(ref event_t e);
    e.trade_side = 1'($urandom_range(1));
    e.traded = $urandom;
    e.pulled = $urandom;
    e.orders = 16'($urandom);
    e.level_map = $urandom & $urandom;
    e.since_trade = 32'($urandom_range(1_000_000));
    e.direction = 1'($urandom_range(1));
    e.drive_ref = $urandom;
    e.exit_ref = $urandom;
    e.peak = $urandom;
    e.exit_qty = $urandom;
    e.drives = 16'($urandom);
    e.since_start = 31'($urandom_range(2_000_000_000));
  endfunction

  // the directed tests keep the alert fifo from filling unless they mean to
  task automatic send(input event_t e);
    vq_slot_t s;
    while (throttle && alert_occupancy >= 4) begin
      s = '0;
      drive(s);
    end
    drive(event_slot(e), 1'b0, pattern_of(e));
  endtask

  // a replace and the empty slot behind it with its second book operation,
  // which leaves the symbol suspect when asked
  task automatic send_replace(input event_t e, input bit second_suspect);
    vq_slot_t s;
    vq_slot_t second;
    while (throttle && alert_occupancy >= 4) begin
      s = '0;
      drive(s);
    end
    s = event_slot(e);
    s.msg.msg_type = MSG_REPLACE;
    s.op.kind = BOOK_SUB;
    s.op.symbol = s.msg.symbol[SYMBOL_W-1:0];
    s.op.side = s.msg.side;
    second = '0;
    second.op = s.op;
    second.op.kind = BOOK_ADD;
    second.op.second = 1'b1;
    second.suspect = s.suspect || second_suspect;
    drive(s, 1'b0, pattern_of(e), second_suspect);
    drive(second);
  endtask

  // heartbeat or rejected message, optionally advancing the pane
  task automatic send_other(input bit heartbeat, input int pane_step,
                            input logic [63:0] advance_ns);
    vq_slot_t s;
    s = '0;
    stream_time = stream_time + advance_ns;
    pane = pane + 32'(pane_step);
    message_count = message_count + 1;
    s.kind = SLOT_EVENT;
    s.msg.msg_type = heartbeat ? MSG_HEARTBEAT : MSG_CANCEL;
    s.msg.session = 8'(message_count[5:0]);
    s.msg.participant = 16'(message_count[7:0]);
    s.msg.seq = message_count;
    s.cause = heartbeat ? CAUSE_NONE : vq_cause_e'(1 + (message_count % 16));
    s.pane = pane;
    s.pane_step = 5'(pane_step);
    s.stream_time = stream_time;
    s.counts[LANE_MESSAGES] = 32'hFFFF_FFFF;
    s.counts[LANE_CANCELS] = 32'hFFFF_FFFF;
    s.pair_estimate = 32'hFFFF_FFFF;
    drive(s);
  endtask

  task automatic table_read(input int participant, input int key);
    vq_slot_t s;
    s = '0;
    s.kind = SLOT_COMMAND;
    s.cmd.op = CMD_TABLE_READ;
    s.cmd.table_id = TBL_ALERT;
    s.cmd.index = 32'(participant);
    s.cmd.data[15:0] = 16'(key);
    drive(s);
  endtask

  // heavy-hitter source

  vq_hh_rec_t heavy_queue [$];
  bit         heavy_taken;

  always @(negedge clk_i) begin
    if (!rst_ni) begin
      hh_valid_i <= 1'b0;
    end else if (!hh_valid_i || heavy_taken) begin
      if (heavy_queue.size() > 0) begin
        hh_valid_i <= 1'b1;
        hh_rec_i   <= heavy_queue.pop_front();
      end else begin
        hh_valid_i <= 1'b0;
      end
    end
  end

  // the engine registers the enable, so a change applies from the next cycle
  bit hh_stats_en_seen;

  always @(posedge clk_i) begin
    heavy_taken = rst_ni && hh_valid_i && hh_ready_o;
    if (heavy_taken) begin
      if (hh_stats_en_seen) begin
        exp_heavy_t e;
        e.beats[0] = {8'h03, 8'd4, 16'(hh_rec_i.slot), hh_rec_i.pane};
        e.beats[1] = {32'h0, hh_rec_i.key};
        e.beats[2] = {32'h0, hh_rec_i.count};
        e.beats[3] = '0;
        exp_heavies.push_back(e);
        stats_occupancy++;
      end
    end
    hh_stats_en_seen = rst_ni && hh_stats_en_i;
  end

  // dma sink and monitors

  ready_mode_e            ready_mode = READY_HIGH;
  int                     ready_percent = 70;
  logic            [63:0] beats                   [$];
  longint unsigned        record_start;
  longint unsigned        present_start;
  bit                     presented;
  longint unsigned        stats_starts            [$];
  int                     max_alert_latency;
  int                     last_alert_latency;
  string                  record_order;

  always @(negedge clk_i) begin
    unique case (ready_mode)
      READY_HIGH: dma_tready_i <= 1'b1;
      READY_LOW: dma_tready_i <= 1'b0;
      default: dma_tready_i <= ($urandom_range(99) < ready_percent);
    endcase
  end

  function automatic void check_beats(input string kind, input logic [63:0] got[$],
                                      input logic [63:0] want[], input int skip = -1);
    for (int i = 0; i < want.size(); i++) begin
      if (i != skip && got[i] !== want[i]) begin
        fail($sformatf("%s record beat %0d: got %016h, want %016h", kind, i, got[i], want[i]));
      end
    end
  endfunction

  function automatic void finish_record(input longint unsigned first_present);
    logic [7:0] kind;
    logic [7:0] length;
    kind   = beats[0][63:56];
    length = beats[0][55:48];
    if (int'(length) != beats.size()) begin
      fail($sformatf("record type %0h has %0d beats, header says %0d", kind, beats.size(), length));
      return;
    end
    unique case (kind)
      8'h01: begin
        exp_alert_t e;
        logic [63:0] want[];
        int latency;
        if (exp_alerts.size() == 0) begin
          fail("unexpected alert record");
          return;
        end
        e = exp_alerts.pop_front();
        want = new[RECORD_BEATS];
        foreach (want[i]) want[i] = e.beats[i];
        check_beats("alert", beats, want);
        latency = int'(first_present - e.drive_cycle);
        last_alert_latency = latency;
        if (latency > max_alert_latency) begin
          max_alert_latency = latency;
        end
        // priority: no statistics record may start once the alert is queued
        foreach (stats_starts[i]) begin
          if (stats_starts[i] >= e.drive_cycle + DETECT_DELAY + 2) begin
            fail($sformatf(
                 "statistics record started at %0d ahead of an alert queued at %0d",
                 stats_starts[i],
                 e.drive_cycle + DETECT_DELAY
                 ));
          end
        end
        stats_starts.delete();
        alert_occupancy--;
        record_order = {record_order, "A"};
      end
      8'h02: begin
        exp_pane_t e;
        logic [63:0] want[];
        if (exp_panes.size() == 0) begin
          fail("unexpected pane record");
          return;
        end
        e = exp_panes.pop_front();
        want = new[5];
        foreach (want[i]) want[i] = e.beats[i];
        check_beats("pane", beats, want);
        stats_starts.push_back(first_present);
        stats_occupancy--;
        record_order = {record_order, "P"};
      end
      8'h03: begin
        exp_heavy_t e;
        logic [63:0] want[];
        if (exp_heavies.size() == 0) begin
          fail("unexpected heavy-hitter record");
          return;
        end
        e = exp_heavies.pop_front();
        want = new[4];
        foreach (want[i]) want[i] = e.beats[i];
        check_beats("heavy", beats, want);
        stats_starts.push_back(first_present);
        stats_occupancy--;
        record_order = {record_order, "H"};
      end
      default: fail($sformatf("unknown record type %0h", kind));
    endcase
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      if (dma_tvalid_o !== 1'b0) begin
        fail("dma_tvalid_o high in reset");
      end
      if (hh_ready_o !== 1'b0) begin
        fail("hh_ready_o high in reset");
      end
      beats.delete();
      presented = 1'b0;
    end else begin
      if (dma_tvalid_o && !presented) begin
        presented = 1'b1;
        present_start = cycle;
      end
      if (dma_tvalid_o && dma_tready_i) begin
        if (dma_tkeep_o !== 8'hFF) begin
          fail("dma_tkeep_o not all ones");
        end
        if (beats.size() == 0) begin
          record_start = present_start;
        end
        beats.push_back(dma_tdata_o);
        presented = 1'b0;
        if (beats.size() > RECORD_BEATS) begin
          fail("record without tlast");
          beats.delete();
        end else if (dma_tlast_o) begin
          finish_record(record_start);
          beats.delete();
        end
      end
    end
  end

  // event pulses
  always @(posedge clk_i) begin
    if (rst_ni) begin
      seen_alert_count += int'(alert_o);
      seen_sup_symbol += int'(suppressed_symbol_o);
      seen_sup_rate += int'(suppressed_rate_o);
      seen_alert_dropped += int'(alert_dropped_o);
      seen_stats_dropped += int'(stats_dropped_o);
    end
  end

  // throttle requests, compared field by field for the slot that they carry
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      exp_requests.delete();
    end else if (cycle >= REQUEST_LATENCY && exp_requests.exists(cycle - REQUEST_LATENCY)) begin
      vq_thr_req_t want;
      want = exp_requests[cycle-REQUEST_LATENCY];
      exp_requests.delete(cycle - REQUEST_LATENCY);
      seen_triggers += int'(thr_req_o.mask != '0);
      if (thr_req_o.kind !== want.kind || thr_req_o.epoch !== want.epoch ||
          thr_req_o.mask !== want.mask) begin
        fail($sformatf("throttle request kind %0d epoch %0b mask %02h, want %0d %0b %02h",
                       thr_req_o.kind, thr_req_o.epoch, thr_req_o.mask, want.kind, want.epoch,
                       want.mask));
      end
      if (want.kind != SLOT_EMPTY && (thr_req_o.participant !== want.participant ||
                                      thr_req_o.stream_time !== want.stream_time)) begin
        fail("throttle request participant or stream time differs from its slot");
      end
      if (want.kind == SLOT_COMMAND && thr_req_o.cmd !== want.cmd) begin
        fail("throttle request command differs from its slot");
      end
    end
  end

  // slot pass-through and table responses
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (cycle >= SLOT_LATENCY && history.exists(cycle - SLOT_LATENCY)) begin
        if (slot_o !== history[cycle-SLOT_LATENCY]) begin
          fail("slot_o differs from slot_i delayed by the unit latency");
        end
        history.delete(cycle - SLOT_LATENCY);
      end
      if (tbl_resp_o.valid) begin
        if (exp_tables.size() == 0) begin
          fail("unexpected table response");
        end else begin
          exp_table_t e;
          e = exp_tables.pop_front();
          if (cycle - e.drive_cycle > TABLE_LATENCY) begin
            fail("table response later than its command at slot_o");
          end
          if (tbl_resp_o.data !== e.data) begin
            fail($sformatf("table response %h, want %h", tbl_resp_o.data[127:0], e.data[127:0]));
          end
        end
      end else if (tbl_resp_o.data !== '0) begin
        fail("table response data not zero while not valid");
      end
    end
  end

  // test steps

  task automatic reset_dut(input int low_cycles);
    int waited;
    @(negedge clk_i);
    rst_ni = 1'b0;
    slot_i = '0;
    pattern_drive = '0;
    cfg_load_i = 1'b0;
    repeat (low_cycles) @(negedge clk_i);
    model_reset();
    history.delete();
    heavy_queue.delete();
    stats_starts.delete();
    rst_ni = 1'b1;
    // a table read in the first cycle after reset finds the state cleared
    begin
      vq_slot_t s;
      s = '0;
      s.kind = SLOT_COMMAND;
      s.cmd.op = CMD_TABLE_READ;
      s.cmd.table_id = TBL_ALERT;
      s.cmd.index = 32'd3;
      apply(s, 1'b0);
    end
    waited = 0;
    while (!init_done_o) begin
      idle(1);
      waited++;
      if (waited > INIT_CYCLES_MAX) begin
        $fatal(1, "initialization sweep longer than %0d cycles", INIT_CYCLES_MAX);
      end
    end
    $display("initialization sweep: %0d cycles", waited + 1);
  endtask

  task automatic drain();
    int waited;
    waited = 0;
    while (exp_alerts.size() > 0 || exp_panes.size() > 0 || exp_heavies.size() > 0 ||
           heavy_queue.size() > 0 || hh_valid_i || exp_tables.size() > 0 || beats.size() > 0) begin
      idle(1);
      waited++;
      if (waited > 20_000) begin
        $fatal(1, "records not drained: %0d alerts, %0d panes, %0d heavy, %0d tables",
               exp_alerts.size(), exp_panes.size(), exp_heavies.size(), exp_tables.size());
      end
    end
    idle(SLOT_LATENCY + 2);
  endtask

  task automatic check_counts(input string name);
    if (seen_alert_count != exp_alert_count || seen_sup_symbol != exp_sup_symbol ||
        seen_sup_rate != exp_sup_rate || seen_alert_dropped != exp_alert_dropped ||
        seen_stats_dropped != exp_stats_dropped) begin
      fail($sformatf(
           {
             "%s: pulses alerts %0d/%0d, suppressed symbol %0d/%0d, suppressed rate ",
             "%0d/%0d, alert dropped %0d/%0d, stats dropped %0d/%0d (seen/model)"
           },
           name,
           seen_alert_count,
           exp_alert_count,
           seen_sup_symbol,
           exp_sup_symbol,
           seen_sup_rate,
           exp_sup_rate,
           seen_alert_dropped,
           exp_alert_dropped,
           seen_stats_dropped,
           exp_stats_dropped
           ));
    end
  endtask

  // hand-counted outcome of a directed test, beside the model's
  int mark_alerts;
  int mark_symbol;
  int mark_rate;
  int mark_dropped;

  task automatic mark();
    mark_alerts = exp_alert_count;
    mark_symbol = exp_sup_symbol;
    mark_rate = exp_sup_rate;
    mark_dropped = exp_alert_dropped;
  endtask

  task automatic expect_outcome(input string name, input int alerts, input int symbol,
                                input int rate, input int dropped);
    drain();
    check_counts(name);
    if (exp_alert_count - mark_alerts != alerts || exp_sup_symbol - mark_symbol != symbol ||
        exp_sup_rate - mark_rate != rate || exp_alert_dropped - mark_dropped != dropped) begin
      fail($sformatf(
           "%s: alerts %0d, suppressed %0d/%0d, dropped %0d; want %0d, %0d/%0d, %0d",
           name,
           exp_alert_count - mark_alerts,
           exp_sup_symbol - mark_symbol,
           exp_sup_rate - mark_rate,
           exp_alert_dropped - mark_dropped,
           alerts,
           symbol,
           rate,
           dropped
           ));
    end
    $display("%s: done", name);
  endtask

  // each class raised, held, cleared by its off test and raised again
  task automatic test_classes();
    event_t e;
    load_now(test_cfg());
    mark();

    e = ev(7);
    e.messages = 101;
    send(e);
    send(e);
    e.messages = 90;
    send(e);
    e.messages = 80;
    send(e);
    e.messages = 101;
    send(e);

    e = ev(8);
    e.cancels = 40;
    e.executions = 9;
    send(e);
    e.executions = 10;
    send(e);
    e.executions = 20;
    send(e);
    e.executions = 9;
    send(e);
    e.cancels = 9;
    e.executions = 0;
    send(e);
    e.cancels = 10;
    send(e);

    e = ev(9);
    e.adds = 100;
    e.executions = 12;
    send(e);
    e.executions = 25;
    send(e);
    e.executions = 24;
    send(e);
    e.adds = 19;
    e.executions = 0;
    send(e);
    e.adds = 20;
    send(e);

    e = ev(10);
    e.fleeting = 31;
    send(e);
    e.fleeting = 21;
    send(e);
    e.fleeting = 20;
    send(e);
    e.fleeting = 31;
    send(e);

    e = ev(11, 5);
    e.pair = 51;
    send(e);
    e.pair = 41;
    send(e);
    e.pair = 40;
    send(e);
    e.pair = 51;
    send(e);

    // two classes in one record
    e = ev(12);
    e.messages = 200;
    e.fleeting = 200;
    send(e);
    expect_outcome("classes", 12, 0, 0, 0);
  endtask

  // pattern classes from the tracker, alone, together and beside a rate class
  task automatic test_pattern();
    vq_cfg_t cfg;
    event_t  e;
    load_now(test_cfg());
    mark();

    // spoof, layer and both, each with the episode's evidence
    for (int k = 1; k <= 3; k++) begin
      e = ev(110 + k);
      e.raised = 3'(k);
      set_evidence(e);
      send(e);
    end

    // a pattern class and a rate class in one record; the next event finds
    // the rate bit set and raises the pattern class alone
    e = ev(114);
    e.messages = 200;
    e.raised = 3'b001;
    set_evidence(e);
    send(e);
    e.raised = 3'b010;
    set_evidence(e);
    send(e);
    table_read(114, 1);

    // a rate-only record shows no evidence, even where the result carries some
    e = ev(115);
    e.fleeting = 200;
    e.stray_evidence = 1'b1;
    set_evidence(e);
    send(e);
    e = ev(116);
    e.stray_evidence = 1'b1;
    set_evidence(e);
    send(e);
    expect_outcome("pattern classes", 6, 0, 0, 0);

    // a pattern alert held back by the rate limit is counted and sets no bit
    cfg = test_cfg();
    cfg.token_ns = 32'd1000;
    cfg.token_depth = 8'd1;
    load_now(cfg);
    mark();
    e = ev(117);
    e.advance_ns = 64'd2000;
    e.raised = 3'b001;
    set_evidence(e);
    send(e);
    e.advance_ns = 64'd100;
    e.raised = 3'b010;
    send(e);
    e.messages = 200;
    e.raised = 3'b011;
    send(e);
    table_read(117, 1);
    e.advance_ns = 64'd1000;
    e.raised = 3'b000;
    send(e);
    table_read(117, 1);
    expect_outcome("pattern rate limit", 2, 0, 2, 0);

    // a pattern alert that finds the alert fifo full is dropped and counted
    load_now(test_cfg());
    drain();
    mark();
    ready_mode = READY_LOW;
    throttle   = 1'b0;
    for (int i = 0; i < 8; i++) begin
      e = ev(120 + i);
      e.raised = 3'b001;
      set_evidence(e);
      send(e);
    end
    e = ev(128);
    e.raised = 3'b010;
    set_evidence(e);
    send(e);
    e = ev(129);
    e.messages = 200;
    e.raised = 3'b011;
    set_evidence(e);
    send(e);
    table_read(129, 1);
    idle(20);
    ready_mode = READY_HIGH;
    throttle   = 1'b1;
    expect_outcome("pattern fifo full", 8, 0, 0, 2);

    // the dropped rate class is raised by the next event
    mark();
    e = ev(129);
    e.messages = 200;
    send(e);
    expect_outcome("rate class after a drop", 1, 0, 0, 0);
  endtask

  // momentum from the tracker, with its own evidence layout
  task automatic test_momentum();
    vq_cfg_t cfg;
    event_t  e;
    load_now(test_cfg());
    mark();

    // momentum alone, in both directions
    for (int k = 0; k < 2; k++) begin
      e = ev(130 + k);
      e.raised = 3'b100;
      set_evidence(e);
      e.direction = 1'(k);
      send(e);
    end

    // momentum and a rate class in one record, then momentum alone
    e = ev(132);
    e.messages = 200;
    e.raised = 3'b100;
    set_evidence(e);
    send(e);
    set_evidence(e);
    send(e);
    table_read(132, 1);

    // stray momentum evidence shows in no record
    e = ev(133);
    e.fleeting = 200;
    e.stray_evidence = 1'b1;
    e.momentum = 1'b1;
    set_evidence(e);
    send(e);
    e = ev(134);
    e.stray_evidence = 1'b1;
    e.momentum = 1'b1;
    set_evidence(e);
    send(e);

    // the engine takes momentum as raised, because the tracker applies the enable
    cfg = test_cfg();
    cfg.class_enable = 8'h7F;
    load_now(cfg);
    e = ev(135);
    e.raised = 3'b100;
    set_evidence(e);
    send(e);
    expect_outcome("momentum", 6, 0, 0, 0);

    // momentum under the rate limit, bucket of one
    cfg = test_cfg();
    cfg.token_ns = 32'd1000;
    cfg.token_depth = 8'd1;
    load_now(cfg);
    mark();
    e = ev(136);
    e.advance_ns = 64'd2000;
    e.raised = 3'b100;
    set_evidence(e);
    send(e);
    e.advance_ns = 64'd100;
    set_evidence(e);
    send(e);
    e.raised = 3'b001;
    send(e);
    e.advance_ns = 64'd1000;
    e.raised = 3'b100;
    send(e);
    table_read(136, 1);
    expect_outcome("momentum rate limit", 2, 0, 2, 0);

    // momentum on a full alert fifo is dropped and counted
    load_now(test_cfg());
    drain();
    mark();
    ready_mode = READY_LOW;
    throttle   = 1'b0;
    for (int i = 0; i < 9; i++) begin
      e = ev(140 + i);
      e.raised = (i % 2 == 0) ? 3'b100 : 3'b010;
      set_evidence(e);
      send(e);
    end
    e = ev(149);
    e.messages = 200;
    e.raised = 3'b100;
    set_evidence(e);
    send(e);
    idle(20);
    ready_mode = READY_HIGH;
    throttle   = 1'b1;
    expect_outcome("momentum fifo full", 8, 0, 0, 2);
  endtask

  task automatic test_suppression();
    vq_cfg_t cfg;
    event_t  e;
    mark();

    // a blocked symbol counts the alert and leaves the bit clear
    e = ev(20);
    e.messages = 150;
    e.blocked = 1'b1;
    send(e);
    send(e);
    e.blocked = 1'b0;
    send(e);
    send(e);
    expect_outcome("symbol suppression", 1, 2, 0, 0);

    // one token every 1000 ns, bucket of one
    cfg = test_cfg();
    cfg.token_ns = 32'd1000;
    cfg.token_depth = 8'd1;
    load_now(cfg);
    mark();
    e = ev(21);
    e.messages = 150;
    e.advance_ns = 64'd2000;
    send(e);
    e.messages   = 0;
    e.advance_ns = 64'd100;
    send(e);
    e.messages = 150;
    send(e);
    send(e);
    e.advance_ns = 64'd900;
    send(e);
    expect_outcome("rate suppression", 2, 0, 2, 0);

    // distances in stream time beyond the lag arithmetic saturate
    cfg.token_ns = 32'hF000_0000;
    cfg.token_depth = 8'd2;
    load_now(cfg);
    mark();
    e = ev(23);
    e.messages = 150;
    send(e);
    e.messages   = 0;
    e.advance_ns = 64'd0;
    send(e);
    e.messages = 150;
    send(e);
    e.messages = 0;
    send(e);
    e.messages   = 150;
    e.advance_ns = 64'h0004_0000_0000_0000;
    send(e);
    e.messages   = 0;
    e.advance_ns = 64'd0;
    send(e);
    send(ev(24));
    e.messages   = 150;
    e.advance_ns = 64'h0100_0000_0000_0000;
    send(e);
    expect_outcome("saturated distances", 4, 0, 0, 0);

    // depth zero allows none
    cfg.token_depth = 8'd0;
    load_now(cfg);
    mark();
    e = ev(22);
    e.messages = 150;
    send(e);
    expect_outcome("depth zero", 0, 0, 1, 0);
    load_now(test_cfg());
  endtask

  // pair bits belong to the sketch key
  task automatic test_pair_keys();
    vq_cfg_t cfg;
    event_t  e;
    cfg = test_cfg();
    cfg.class_enable = 7'b0010000;
    load_now(cfg);
    mark();
    e = ev(30, 1);
    e.pair = 60;
    send(e);
    e.symbol = 2;
    send(e);
    e.pair = 10;
    send(e);
    e.symbol = 1;
    e.pair   = 60;
    send(e);
    e.symbol = 2;
    send(e);
    table_read(30, 1);
    table_read(30, 2);
    table_read(30, 3);
    // a restart clears the bits from its own slot on
    e.symbol = 1;
    e.restart = 1'b1;
    e.epoch = 1'b1;
    e.pane_step = 1;
    send(e);
    e.restart = 1'b0;
    e.epoch = 1'b0;
    e.pane_step = 0;
    send(e);
    table_read(30, 2);
    // beyond the participant and symbol counts
    table_read(PARTICIPANTS + 30, 2);
    table_read(30, 2 + SYMBOLS);
    expect_outcome("pair per key", 4, 0, 0, 0);

    // session keying: two symbols on one session share the bit
    cfg.key_mode = KEY_SESSION;
    set_pending(cfg);
    mark();
    e = ev(31, 1);
    e.session = 5;
    e.pair = 60;
    e.epoch = 1'b1;
    e.restart = 1'b1;
    e.pane_step = 1;
    send(e);
    e.epoch = 1'b0;
    e.restart = 1'b0;
    e.pane_step = 0;
    e.symbol = 2;
    send(e);
    e.session = 6;
    send(e);
    table_read(31, 5);
    expect_outcome("session keying", 2, 0, 0, 0);
    load_now(test_cfg());
  endtask

  // a throttle command passes the engine and reaches the controller's request
  task automatic throttle_command(input vq_cmd_op_e op, input int participant);
    vq_slot_t s;
    s = '0;
    s.kind = SLOT_COMMAND;
    s.cmd.op = op;
    s.cmd.table_id = TBL_THROTTLE;
    s.cmd.index = 32'(participant);
    s.cmd.data = {$urandom, $urandom, $urandom, $urandom};
    s.stream_time = stream_time;
    drive(s);
  endtask

  int mark_trigger_count;

  task automatic expect_triggers(input string name, input int triggers);
    drain();
    if (exp_triggers - mark_trigger_count != triggers) begin
      fail($sformatf("%s: %0d triggers, want %0d", name, exp_triggers - mark_trigger_count,
                     triggers));
    end
    mark_trigger_count = exp_triggers;
  endtask

  // the throttle request of each slot; the monitor compares every slot with
  // the model, and the hand counts here keep the cases from being vacuous
  task automatic test_trigger();
    vq_cfg_t cfg;
    event_t  e;
    drain();
    mark_trigger_count = exp_triggers;

    // THR_CLASS holds rate, fleeting, pair and momentum
    cfg = test_cfg();
    cfg.thr_class = 8'b1001_1001;
    load_now(cfg);
    mark();
    e = ev(150);
    e.messages = 101;
    send(e);
    // the state bit stops the alert but not the trigger
    send(e);
    e = ev(151);
    e.cancels = 40;
    e.executions = 9;
    send(e);
    e = ev(152);
    e.fleeting = 31;
    e.raised = 3'b001;
    set_evidence(e);
    send(e);
    e = ev(153);
    e.raised = 3'b100;
    set_evidence(e);
    send(e);
    e = ev(154);
    e.messages = 101;
    e.blocked = 1'b1;
    send(e);
    send(e);
    expect_outcome("trigger classes", 4, 2, 0, 0);
    expect_triggers("trigger classes", 4);

    // CLASS_ENABLE limits the mask too; heartbeats and rejects never trigger
    cfg.class_enable = 8'hFE;
    load_now(cfg);
    mark();
    e = ev(155);
    e.messages = 101;
    send(e);
    send_other(1'b1, 0, 64'd5);
    send_other(1'b0, 0, 64'd5);
    expect_outcome("trigger enables", 0, 0, 0, 0);
    expect_triggers("trigger enables", 0);

    // neither the rate limit nor a full alert fifo touches the request
    cfg = test_cfg();
    cfg.token_ns = 32'd1000;
    cfg.token_depth = 8'd1;
    load_now(cfg);
    mark();
    e = ev(156);
    e.advance_ns = 64'd2000;
    e.raised = 3'b100;
    set_evidence(e);
    send(e);
    e.advance_ns = 64'd100;
    send(e);
    expect_outcome("trigger under the rate limit", 1, 0, 1, 0);
    expect_triggers("trigger under the rate limit", 2);

    load_now(test_cfg());
    drain();
    mark();
    ready_mode = READY_LOW;
    throttle   = 1'b0;
    for (int i = 0; i < 9; i++) begin
      e = ev(160 + i);
      e.raised = 3'b100;
      set_evidence(e);
      send(e);
    end
    idle(20);
    ready_mode = READY_HIGH;
    throttle   = 1'b1;
    expect_outcome("trigger with the fifo full", 8, 0, 0, 1);
    expect_triggers("trigger with the fifo full", 9);

    // the pair class stays out from the restart slot until the pane number
    // reaches the restart slot's plus 16, while the alert may still report it
    cfg = test_cfg();
    load_now(cfg);
    set_pending(cfg);
    mark();
    e = ev(157, 3);
    e.pair = 51;
    e.restart = 1'b1;
    e.epoch = 1'b1;
    e.pane_step = 1;
    send(e);
    e.restart = 1'b0;
    e.epoch = 1'b0;
    e.pane_step = 5;
    e.messages = 101;
    send(e);
    table_read(157, 3);
    throttle_command(CMD_THR_SET, 157);
    e.pane_step = 10;
    e.messages = 0;
    send(e);
    e.pane_step = 1;
    send(e);
    e.pane_step = 0;
    send(e);
    throttle_command(CMD_THR_RELEASE, 0);
    // a second restart opens a new window
    set_pending(cfg);
    e.restart = 1'b1;
    e.epoch = 1'b1;
    e.pane_step = 1;
    send(e);
    e.restart = 1'b0;
    e.epoch = 1'b0;
    e.pane_step = 15;
    send(e);
    e.pane_step = 1;
    send(e);
    throttle_command(CMD_THR_REFRESH, 0);
    expect_outcome("pair window", 3, 0, 0, 0);
    expect_triggers("pair window", 4);
    load_now(test_cfg());
  endtask

  // back-to-back events of one participant through the decision loop
  // a replace is judged with the flags after its second book operation, for
  // the alert and for the trigger alike
  task automatic test_replace_second();
    vq_cfg_t cfg;
    event_t  e;
    drain();
    mark_trigger_count = exp_triggers;
    cfg = test_cfg();
    cfg.thr_class = 8'b0000_0001;
    load_now(cfg);
    mark();
    e = ev(170);
    e.messages = 101;
    send_replace(e, 1'b1);
    send_replace(e, 1'b1);
    send_replace(e, 1'b0);
    expect_outcome("replace made suspect by its second operation", 1, 2, 0, 0);
    expect_triggers("replace made suspect by its second operation", 1);
  endtask

  task automatic test_back_to_back();
    vq_cfg_t cfg;
    event_t  e;
    cfg = test_cfg();
    cfg.token_ns = 32'd100;
    cfg.token_depth = 8'd2;
    load_now(cfg);
    mark();
    for (int i = 0; i < 24; i++) begin
      e = ev(40 + (i % 3 == 2 ? 1 : 0));
      e.messages = (i % 2 == 0) ? 150 : 10;
      e.fleeting = (i % 4 < 2) ? 40 : 0;
      e.advance_ns = 64'(30 * (i % 5));
      send(e);
      if (alert_occupancy >= 4) begin
        idle(40);
      end
    end
    table_read(40, 1);
    table_read(41, 1);
    drain();
    check_counts("back to back");
    $display("back to back: %0d alerts, %0d rate suppressed", exp_alert_count - mark_alerts,
             exp_sup_rate - mark_rate);
    load_now(test_cfg());
  endtask

  // statistics records against the model's window
  task automatic test_pane_records();
    vq_hh_rec_t h;
    pane_stats_en_i = 1'b1;
    hh_stats_en_i   = 1'b1;
    for (int i = 0; i < 40; i++) begin
      event_t e;
      e = ev(50 + i % 4);
      e.pane_step = (i % 7 == 3) ? 1 : 0;
      if (i == 20) e.pane_step = 3;
      if (i == 30) e.pane_step = 16;
      send(e);
      if (i % 5 == 0) send_other(1'b1, (i % 10 == 0) ? 2 : 0, 64'd5);
      if (i % 6 == 0) send_other(1'b0, 0, 64'd0);
    end
    for (int i = 0; i < 6; i++) begin
      h.slot  = HH_SLOT_W'(i * 7);
      h.key   = 32'h0001_0000 * (i + 1) + 32'(i);
      h.count = 32'd100 + 32'(i);
      h.pane  = pane;
      heavy_queue.push_back(h);
    end
    send_other(1'b1, 1, 64'd50);
    drain();
    check_counts("pane records");
    hh_stats_en_i = 1'b0;
    h.slot = '0;
    heavy_queue.push_back(h);
    drain();
    pane_stats_en_i = 1'b0;
    $display("pane records: done");
  endtask

  // a single alert with empty fifos, then a burst behind a statistics record
  task automatic test_latency();
    event_t e;
    load_now(test_cfg());
    ready_mode = READY_HIGH;
    drain();
    e = ev(60);
    e.messages = 500;
    send(e);
    drain();
    $display("alert latency, empty fifos: %0d cycles", last_alert_latency);
    if (last_alert_latency > LATENCY_TARGET) begin
      fail($sformatf("alert latency %0d above %0d", last_alert_latency, LATENCY_TARGET));
    end

    pane_stats_en_i = 1'b1;
    send_other(1'b1, 1, 64'd5);
    idle(1);
    throttle = 1'b0;
    for (int i = 0; i < 5; i++) begin
      e = ev(61 + i);
      e.messages = 500;
      send(e);
    end
    throttle = 1'b1;
    drain();
    pane_stats_en_i = 1'b0;
    $display("alert latency, four alerts and a pane record ahead: %0d cycles", last_alert_latency);
    if (last_alert_latency > BURST_LATENCY_LIMIT) begin
      fail($sformatf("burst alert latency %0d above %0d", last_alert_latency, BURST_LATENCY_LIMIT));
    end
  endtask

  // full fifos drop and count, and the core never waits
  task automatic test_fifo_full();
    event_t e;
    load_now(test_cfg());
    drain();
    mark();
    ready_mode = READY_LOW;
    throttle   = 1'b0;
    for (int i = 0; i < 12; i++) begin
      e = ev(70 + i);
      e.messages = 500;
      send(e);
    end
    // a dropped alert leaves the schedule time and the bits as they were
    table_read(70, 1);
    table_read(81, 1);
    idle(20);
    ready_mode = READY_HIGH;
    throttle   = 1'b1;
    expect_outcome("alert fifo full", 8, 0, 0, 4);
    // the dropped alerts left their bits clear, so they are raised again
    mark();
    for (int i = 0; i < 12; i++) begin
      e = ev(70 + i);
      e.messages = 500;
      send(e);
    end
    expect_outcome("alerts after drops", 4, 0, 0, 0);

    ready_mode = READY_LOW;
    pane_stats_en_i = 1'b1;
    for (int i = 0; i < 20; i++) begin
      send_other(1'b1, 1, 64'd5);
    end
    idle(20);
    ready_mode = READY_HIGH;
    drain();
    check_counts("statistics fifo full");
    if (exp_stats_dropped != 4) begin
      fail($sformatf("statistics drops %0d, want 4", exp_stats_dropped));
    end
    pane_stats_en_i = 1'b0;
    $display("statistics fifo full: done");
  endtask

  // an alert behind queued statistics waits for the record in progress only
  task automatic test_priority();
    event_t     e;
    vq_hh_rec_t h;
    load_now(test_cfg());
    drain();
    ready_mode = READY_LOW;
    pane_stats_en_i = 1'b1;
    hh_stats_en_i = 1'b1;
    for (int i = 0; i < 8; i++) begin
      h.slot  = HH_SLOT_W'(i);
      h.key   = 32'(1000 + i);
      h.count = 32'(50 - i);
      h.pane  = pane;
      heavy_queue.push_back(h);
    end
    idle(30);
    send_other(1'b1, 1, 64'd5);
    idle(30);
    e = ev(100);
    e.messages = 500;
    send(e);
    idle(30);
    record_order = "";
    ready_mode   = READY_HIGH;
    drain();
    $display("record order with an alert behind statistics: %s", record_order);
    if (record_order.substr(0, 1) != "HA") begin
      fail($sformatf("alert not taken at the first record boundary: %s", record_order));
    end

    // continuous statistics under random backpressure
    max_alert_latency = 0;
    ready_mode = READY_RANDOM;
    ready_percent = 60;
    for (int i = 0; i < 300; i++) begin
      if (i % 3 == 0 && heavy_queue.size() < 4) begin
        h.slot  = HH_SLOT_W'(i);
        h.key   = 32'(i);
        h.count = 32'(i * 3);
        h.pane  = pane;
        heavy_queue.push_back(h);
      end
      if (i % 25 == 0 && alert_occupancy < 3) begin
        e = ev(101 + (i % 5));
        e.messages = (i % 50 == 0) ? 500 : 10;
        send(e);
      end else if (i % 40 == 7 && stats_occupancy < 8) begin
        send_other(1'b1, 1, 64'd7);
      end else begin
        idle(1);
      end
    end
    ready_mode = READY_HIGH;
    drain();
    check_counts("priority");
    pane_stats_en_i = 1'b0;
    hh_stats_en_i   = 1'b0;
    $display("priority: done, longest alert latency %0d cycles", max_alert_latency);
  endtask

  // random traffic against the model
  task automatic test_random(input int slots, input bit backpressure);
    vq_cfg_t cfg;
    int      participants  [8] = '{0, 1, 2, 3, 200, 201, PARTICIPANTS - 1, PARTICIPANTS - 2};
    int      epochs;
    int      pending_epoch;
    epochs = 0;
    pending_epoch = 0;
    ready_mode = backpressure ? READY_RANDOM : READY_HIGH;
    ready_percent = 70;
    pane_stats_en_i = 1'b1;
    hh_stats_en_i = 1'b1;
    for (int n = 0; n < slots; n++) begin
      int choice;
      // a new pending set now and then, loaded at a later epoch slot
      if (n % 700 == 50) begin
        cfg = test_cfg();
        cfg.class_enable = 8'($urandom_range(255));
        cfg.rate_on = 32'($urandom_range(60, 120));
        cfg.rate_off = cfg.rate_on - 32'($urandom_range(0, 30));
        cfg.cancel_den = 16'($urandom_range(1, 4));
        cfg.cancel_on_num = 16'($urandom_range(2, 12));
        cfg.cancel_off_num = 16'($urandom_range(1, 12));
        cfg.cancel_min = 32'($urandom_range(0, 30));
        cfg.order_den = 16'($urandom_range(1, 4));
        cfg.order_on_num = 16'($urandom_range(2, 12));
        cfg.order_off_num = 16'($urandom_range(1, 12));
        cfg.order_min = 32'($urandom_range(0, 30));
        cfg.fleeting_on = 32'($urandom_range(10, 40));
        cfg.fleeting_off = 32'($urandom_range(5, 40));
        cfg.pair_on = 32'($urandom_range(20, 60));
        cfg.pair_off = 32'($urandom_range(10, 60));
        cfg.token_ns = ($urandom_range(3) == 0) ? 32'hF000_0000 + 32'($urandom) % 32'h0FFF_FFFF :
            32'($urandom_range(10, 3000));
        cfg.token_depth = ($urandom_range(9) == 0) ? 8'd0 : 8'($urandom_range(1, 6));
        cfg.key_mode = vq_key_mode_e'($urandom_range(1));
        cfg.thr_class = 8'($urandom_range(255));
        set_pending(cfg);
        pending_epoch = 1;
      end
      if (alert_occupancy >= 4 || stats_occupancy >= 8) begin
        idle(1);
        continue;
      end
      choice = $urandom_range(99);
      if (choice < 60) begin
        event_t e;
        int base;
        e = ev(participants[$urandom_range(7)], $urandom_range(3));
        e.session = $urandom_range(2);
        base = 60 + $urandom_range(60);
        e.messages = 32'(base);
        e.adds = 32'($urandom_range(base));
        e.cancels = 32'($urandom_range(base));
        e.executions = 32'($urandom_range(12));
        e.fleeting = 32'($urandom_range(45));
        e.away = 32'($urandom);
        e.pair = 32'($urandom_range(70));
        e.blocked = $urandom_range(9) == 0;
        unique case ($urandom_range(
            9
        ))
          0: e.advance_ns = 64'($urandom) << $urandom_range(8);
          1, 2: e.advance_ns = 0;
          default: e.advance_ns = 64'($urandom_range(400));
        endcase
        e.pane_step = ($urandom_range(30) == 0) ? $urandom_range(1, 17) - 1 : 0;
        if (e.pane_step > 16) e.pane_step = 16;
        if (pending_epoch && e.pane_step == 0 && $urandom_range(3) == 0) begin
          e.pane_step = 1;
        end
        if (pending_epoch && e.pane_step != 0) begin
          e.epoch = 1'b1;
          e.restart = 1'b1;
          pending_epoch = 0;
          epochs++;
        end
        // the tracker raises only enabled classes, and none on a blocked symbol
        if (!e.blocked && $urandom_range(19) == 0) begin
          logic [7:0] enable;
          enable = e.epoch ? pending.class_enable : model_cfg.class_enable;
          // pulls raise spoof and layer, exits raise momentum, never both kinds
          if ($urandom_range(2) == 0) begin
            e.raised = 3'b100 & enable[7:5];
          end else begin
            e.raised = 3'($urandom_range(1, 3)) & enable[7:5];
          end
          set_evidence(e);
        end
        send(e);
      end else if (choice < 68) begin
        send_other($urandom_range(1), ($urandom_range(20) == 0) ? 1 : 0, 64'($urandom_range(100)));
      end else if (choice < 74) begin
        table_read(participants[$urandom_range(7)], $urandom_range(3));
      end else if (choice < 77) begin
        vq_hh_rec_t h;
        h.slot  = HH_SLOT_W'($urandom);
        h.key   = $urandom;
        h.count = $urandom;
        h.pane  = pane;
        if (heavy_queue.size() < 2) heavy_queue.push_back(h);
        idle(1);
      end else begin
        idle(1);
      end
    end
    ready_mode = READY_HIGH;
    drain();
    check_counts("random");
    $display(
        "random (%0d slots, backpressure %0d): %0d epochs, %0d alerts, %0d suppressed symbol, %0d suppressed rate",
        slots, backpressure, epochs, exp_alert_count, exp_sup_symbol, exp_sup_rate);
    pane_stats_en_i = 1'b0;
    hh_stats_en_i   = 1'b0;
  endtask

  // reset with records in flight, then traffic from the first cycle after the sweep
  task automatic test_reset_in_traffic();
    event_t e;
    load_now(test_cfg());
    ready_mode = READY_RANDOM;
    pane_stats_en_i = 1'b1;
    for (int i = 0; i < 30; i++) begin
      e = ev(90 + i % 3);
      e.messages = (i % 2 == 0) ? 500 : 0;
      e.pane_step = (i % 9 == 0) ? 1 : 0;
      send(e);
    end
    reset_dut(3);
    exp_alert_count = seen_alert_count;
    exp_sup_symbol = seen_sup_symbol;
    exp_sup_rate = seen_sup_rate;
    exp_alert_dropped = seen_alert_dropped;
    exp_stats_dropped = seen_stats_dropped;
    ready_mode = READY_HIGH;
    pane_stats_en_i = 1'b0;
    load_now(test_cfg());
    mark();
    e = ev(90);
    e.messages = 500;
    send(e);
    table_read(90, 1);
    expect_outcome("after reset", 1, 0, 0, 0);
  endtask

  initial begin
    // reset is asserted by an edge, so that every simulator applies it
    rst_ni = 1'b1;
    rst_ni <= 1'b0;
    cfg_pending_i = base_cfg();
    pending = base_cfg();
    cfg_load_i = 1'b0;
    slot_i = '0;
    pattern_drive = '0;
    pane_stats_en_i = 1'b0;
    hh_stats_en_i = 1'b0;
    hh_valid_i = 1'b0;
    hh_rec_i = '0;
    dma_tready_i = 1'b1;
    stream_time = 64'h0000_0002_0000_0000;
    pane = 32'd100;
    message_count = '0;
    exp_alert_count = 0;
    exp_sup_symbol = 0;
    exp_sup_rate = 0;
    exp_alert_dropped = 0;
    exp_stats_dropped = 0;
    seen_alert_count = 0;
    seen_sup_symbol = 0;
    seen_sup_rate = 0;
    seen_alert_dropped = 0;
    seen_stats_dropped = 0;
    max_alert_latency = 0;
    exp_triggers = 0;
    seen_triggers = 0;

    reset_dut(5);
    test_classes();
    test_pattern();
    test_momentum();
    test_suppression();
    test_pair_keys();
    test_trigger();
    test_replace_second();
    test_back_to_back();
    test_pane_records();
    test_latency();
    test_fifo_full();
    test_priority();
    test_random(20000, 1'b0);
    test_random(20000, 1'b1);
    test_reset_in_traffic();
    drain();
    check_counts("end");
    $display("throttle requests: %0d triggers seen, %0d from the model", seen_triggers,
             exp_triggers);
    if (errors == 0) begin
      $display("PASS tb_alert");
    end else begin
      $fatal(1, "FAIL tb_alert: %0d errors", errors);
    end
    $finish;
  end

endmodule
