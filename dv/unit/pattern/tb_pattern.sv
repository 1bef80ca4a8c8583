module tb_pattern;
  import vq_pkg::*, vq_cfg_pkg::*;

  parameter int unsigned RANDOM_SLOTS = 60000;
  parameter int unsigned RANDOM_SETS = 3;

  localparam int unsigned ALIGN = PDIR_LATENCY + SKETCH_LATENCY;
  localparam int unsigned INIT_LIMIT = 40000;
  // a resync waits for at most two scrubber passes
  localparam int unsigned RESYNC_LIMIT = 2 * PAT_SETS;
  localparam int unsigned CONTROL_STAGE = 8;
  localparam longint unsigned WINDOW = 64'd1_000_000;
  localparam longint unsigned STEP_LIMIT = 64'd1 << 30;

  typedef struct {
    int unsigned participant;
    int unsigned symbol;
  } pair_t;

  logic     clk;
  logic     rst_n;
  vq_cfg_t  cfg_pending;
  logic     cfg_load;
  vq_slot_t slot_in;

  `include "vq_pattern_harness.svh"

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    #(2 * 64'd4000000);
    $fatal(1, "tb_pattern: watchdog expired");
  end

  // control outputs are never unknown outside reset
  always @(negedge clk) begin
    if (rst_n && $isunknown({init_done, resync_ready, eviction, tbl_resp.valid, result.kind})) begin
      $error("tb_pattern: unknown value on a control output");
    end
  end

  // In any PAT_SETS idle slots the scrubber visits every set of both tables,
  // seen at the control writes, where each idle slot arrives CONTROL_STAGE
  // cycles after the slot itself.
  logic        [CONTROL_STAGE-1:0] idle_line_q;
  int unsigned                     spoof_unvisited   [PAT_SETS];
  int unsigned                     momentum_unvisited[PAT_SETS];
  int unsigned                     worst_unvisited;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_line_q <= '0;
      for (int set = 0; set < PAT_SETS; set++) begin
        spoof_unvisited[set] <= 0;
        momentum_unvisited[set] <= 0;
      end
    end else begin
      idle_line_q <= {idle_line_q[CONTROL_STAGE-2:0], init_done && idle_for_scrubber(slot_in)};
      for (int set = 0; set < PAT_SETS; set++) begin
        if (u_dut.u_pairs.u_ram.we_i && u_dut.u_pairs.u_ram.waddr_i == PAT_SET_W'(set)) begin
          spoof_unvisited[set] <= 0;
        end else if (idle_line_q[CONTROL_STAGE-1]) begin
          spoof_unvisited[set] <= spoof_unvisited[set] + 1;
        end
        if (u_dut.u_momentum_pairs.u_ram.we_i &&
            u_dut.u_momentum_pairs.u_ram.waddr_i == PAT_SET_W'(set)) begin
          momentum_unvisited[set] <= 0;
        end else if (idle_line_q[CONTROL_STAGE-1]) begin
          momentum_unvisited[set] <= momentum_unvisited[set] + 1;
        end
      end
    end
  end

  always_comb begin
    worst_unvisited = 0;
    for (int set = 0; set < PAT_SETS; set++) begin
      if (spoof_unvisited[set] > worst_unvisited) worst_unvisited = spoof_unvisited[set];
      if (momentum_unvisited[set] > worst_unvisited) worst_unvisited = momentum_unvisited[set];
    end
  end

  a_scrub_bound :
  assert property (@(posedge clk) disable iff (!rst_n) worst_unvisited < PAT_SETS)
  else $error("tb_pattern: a set went unvisited for %0d idle slots", $sampled(worst_unvisited));

  // stimulus state
  longint unsigned        stream_ns;
  longint unsigned        advance_ns;
  logic            [31:0] next_index;
  logic                   epoch_next;
  logic                   suspect_next;
  logic                   second_suspect_next;
  logic                   suspect_after;
  logic                   quarantined_next;
  logic                   bid_valid         [SYMBOLS];
  logic                   ask_valid         [SYMBOLS];
  logic            [31:0] best_bid          [SYMBOLS];
  logic            [31:0] best_ask          [SYMBOLS];
  logic                   resync_waiting;
  logic                   resync_seen_low;
  int unsigned            idle_since_resync;
  int unsigned            errors;
  bit                     verbose;

  // trace of evictions and raised classes, before the edge updates the reference
  always @(posedge clk) begin
    if (verbose && rst_n) begin
      if (u_check.eviction) begin
        $display("%0t reference evicts at slot %0d, clock %0d", $time, slot_in.index,
                 u_check.u_ref.now);
        for (int w = 0; w < PAT_WAYS; w++) begin
          $display(
              "  way %0d: p %0d s %0d, bid episode %b deadline %0d, ask episode %b deadline %0d",
              w, u_check.u_ref.set_read[w].participant, u_check.u_ref.set_read[w].symbol,
              u_check.u_ref.set_read[w].episode[0].opened,
              u_check.u_ref.set_read[w].episode[0].deadline,
              u_check.u_ref.set_read[w].episode[1].opened,
              u_check.u_ref.set_read[w].episode[1].deadline);
        end
      end
      if (eviction) $display("%0t tracker eviction pulse", $time);
      if (u_check.expected.raised != 0) begin
        $display("%0t reference raises %b at slot %0d", $time, u_check.expected.raised,
                 slot_in.index);
      end
    end
  end

  a_resync_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(resync_waiting && !resync_ready && idle_since_resync > RESYNC_LIMIT))
  else $error("tb_pattern: resync_ready low after %0d idle slots", $sampled(idle_since_resync));

  // expected changes of one case
  logic [31:0] mark_spoofs;
  logic [31:0] mark_layers;
  logic [31:0] mark_evictions;
  logic [31:0] mark_pulls;
  logic [31:0] mark_momentum;
  logic [31:0] mark_momentum_evictions;
  logic [31:0] mark_exits;

  function automatic int unsigned set_of(input int unsigned participant, input int unsigned symbol);
    logic [31:0] product;
    product = {16'(participant), 16'(symbol)} * 32'hCC9E_2D51;
    return int'(product[31-:PAT_SET_W]);
  endfunction

  // pairs of one set, from participant first up
  function automatic void pairs_in_set(input int unsigned set, input int unsigned count,
                                       input int unsigned first, ref pair_t pairs[$]);
    pairs.delete();
    for (int unsigned p = first; p < PARTICIPANTS; p++) begin
      for (int unsigned s = 0; s < SYMBOLS; s++) begin
        if (pairs.size() < count && set_of(p, s) == set) begin
          pair_t found;
          found.participant = p;
          found.symbol = s;
          pairs.push_back(found);
          break;
        end
      end
    end
    if (pairs.size() < count) $fatal(1, "tb_pattern: only %0d pairs in set %0d", pairs.size(), set);
  endfunction

  function automatic vq_cfg_t base_config();
    vq_cfg_t c;
    c = '0;
    c.pane_ns = $urandom;
    c.skew_ns = $urandom;
    c.away_ticks = $urandom;
    c.class_enable = 8'hFF;
    c.rate_on = $urandom;
    c.token_ns = $urandom;
    c.spoof_min = 32'd100;
    c.spoof_num = 16'd1;
    c.spoof_den = 16'd1;
    c.layer_levels = 6'd3;
    c.layer_min = 32'd100;
    c.layer_ticks = 5'd5;
    c.pattern_ns = PAT_WINDOW_W'(WINDOW);
    c.ign_ns = PAT_WINDOW_W'(WINDOW);
    c.ign_ticks = 16'd3;
    c.ign_drives = 16'd3;
    c.ign_min = 32'd100;
    return c;
  endfunction

  // A slot is idle for the scrubber when it carries no accepted order event
  // and no read of either pattern table.
  function automatic logic idle_for_scrubber(input vq_slot_t s);
    if (s.kind == SLOT_EVENT && s.cause == CAUSE_NONE &&
        s.msg.msg_type inside {MSG_ADD, MSG_CANCEL, MSG_PARTIAL, MSG_REPLACE, MSG_EXECUTE}) begin
      return 1'b0;
    end
    if (s.kind == SLOT_COMMAND && s.cmd.op == CMD_TABLE_READ &&
        s.cmd.table_id inside {TBL_PATTERN, TBL_MOMENTUM}) begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // one slot a cycle; messages carry the pending advance of stream time
  task automatic send(input vq_slot_t s);
    s.port  = 1'($urandom);
    s.index = next_index;
    next_index++;
    if (s.kind == SLOT_EVENT) begin
      // a message that leaves stream time alone may carry an older timestamp
      s.msg.timestamp = stream_ns;
      if ($urandom_range(3) == 0 && stream_ns > 64'd100_000)
        s.msg.timestamp -= $urandom_range(100_000);
      if (advance_ns != 0) begin
        stream_ns += advance_ns;
        s.msg.timestamp = stream_ns;
      end
      advance_ns = 0;
      s.epoch = epoch_next;
      epoch_next = 1'b0;
    end
    s.stream_time = stream_ns;
    slot_in = s;
    if (verbose && s.kind != SLOT_EMPTY) begin
      $display(
          "%0t slot %0d: kind %0d type %0d cause %0d p %0d s %0d side %0d price %0d qty %0d ot %0d/%0d bbo %0d:%0d/%0d:%0d flags %b%b epoch %b stream %0d cmd %0d/%0d index %0h data %0h",
          $time, s.index, s.kind, s.msg.msg_type, s.cause, s.msg.participant, s.msg.symbol,
          s.msg.side, s.msg.price, s.msg.qty, s.ot.price, s.ot.qty_before, s.bbo_before.bid_valid,
          s.bbo_before.bid, s.bbo_before.ask_valid, s.bbo_before.ask, s.suspect, s.quarantined,
          s.epoch, s.stream_time, s.cmd.op, s.cmd.table_id, s.cmd.index, s.cmd.data[8:0]);
    end
    if (idle_for_scrubber(s)) idle_since_resync++;
    @(negedge clk);
    cfg_load = 1'b0;
    if (resync_waiting) begin
      if (!resync_ready) resync_seen_low = 1'b1;
      if (resync_seen_low && resync_ready) resync_waiting = 1'b0;
    end
  endtask

  task automatic idle(input int unsigned slots);
    repeat (slots) send('0);
  endtask

  function automatic vq_slot_t message(input vq_msg_type_e msg_type, input pair_t pair,
                                       input vq_side_e side, input logic [31:0] price,
                                       input logic [31:0] qty);
    vq_slot_t s;
    s = '0;
    s.kind = SLOT_EVENT;
    s.cause = CAUSE_NONE;
    s.msg.msg_type = msg_type;
    s.msg.side = side;
    s.msg.session = 8'($urandom_range(SESSIONS - 1));
    s.msg.participant = 16'(pair.participant);
    s.msg.symbol = 16'(pair.symbol);
    s.msg.seq = $urandom;
    s.msg.order_id = $urandom;
    s.msg.price = price;
    s.msg.qty = qty;
    s.ot.found = (msg_type != MSG_ADD);
    s.ot.participant = PARTICIPANT_W'(pair.participant);
    s.bbo_before.bid_valid = bid_valid[pair.symbol];
    s.bbo_before.bid = best_bid[pair.symbol];
    s.bbo_before.ask_valid = ask_valid[pair.symbol];
    s.bbo_before.ask = best_ask[pair.symbol];
    s.bbo_after = s.bbo_before;
    s.suspect = suspect_next;
    s.quarantined = quarantined_next;
    suspect_next = 1'b0;
    quarantined_next = 1'b0;
    return s;
  endfunction

  task automatic trade(input pair_t pair, input vq_side_e side, input logic [31:0] qty);
    vq_slot_t s;
    s = message(MSG_EXECUTE, pair, side, 32'd1005, qty);
    s.ot.price = 32'd1005;
    s.ot.qty_before = qty;
    s.ot.qty_after = '0;
    send(s);
  endtask

  task automatic cancel(input pair_t pair, input vq_side_e side, input logic [31:0] price,
                        input logic [31:0] rest);
    vq_slot_t s;
    s = message(MSG_CANCEL, pair, side, price, rest);
    s.ot.price = price;
    s.ot.qty_before = rest;
    send(s);
  endtask

  task automatic partial(input pair_t pair, input vq_side_e side, input logic [31:0] price,
                         input logic [31:0] rest, input logic [31:0] cut);
    vq_slot_t s;
    s = message(MSG_PARTIAL, pair, side, price, cut);
    s.ot.price = price;
    s.ot.qty_before = rest;
    s.ot.qty_after = rest - cut;
    send(s);
  endtask

  // the merge leaves an empty slot behind every replace
  task automatic replace(input pair_t pair, input vq_side_e side, input logic [31:0] old_price,
                         input logic [31:0] old_qty, input logic [31:0] new_price,
                         input logic [31:0] new_qty);
    vq_slot_t s;
    s = message(MSG_REPLACE, pair, side, new_price, new_qty);
    s.ot.price = old_price;
    s.ot.qty_before = old_qty;
    s.ot.qty_after = new_qty;
    s.op.kind = BOOK_SUB;
    suspect_after = second_suspect_next;
    send(s);
    suspect_after = 1'b0;
    s.kind = SLOT_EMPTY;
    s.op.kind = BOOK_ADD;
    s.op.second = 1'b1;
    s.suspect = s.suspect || second_suspect_next;
    second_suspect_next = 1'b0;
    send(s);
  endtask

  task automatic add(input pair_t pair, input vq_side_e side, input logic [31:0] price,
                     input logic [31:0] qty);
    send(message(MSG_ADD, pair, side, price, qty));
  endtask

  task automatic heartbeat();
    pair_t none;
    vq_slot_t s;
    none.participant = 0;
    none.symbol = 0;
    s = message(MSG_HEARTBEAT, none, SIDE_BID, '0, '0);
    s.msg.participant = '0;
    send(s);
  endtask

  task automatic later(input longint unsigned ns);
    advance_ns += ns;
  endtask

  // a limited step closes every episode
  task automatic close_all();
    later(STEP_LIMIT + 64'd1);
    heartbeat();
  endtask

  task automatic read(input int unsigned set, input int unsigned way, input int unsigned side);
    vq_slot_t s;
    s = '0;
    s.kind = SLOT_COMMAND;
    s.cmd.op = CMD_TABLE_READ;
    s.cmd.table_id = TBL_PATTERN;
    s.cmd.index = set;
    s.cmd.data[1:0] = 2'(way);
    s.cmd.data[8] = 1'(side);
    s.cmd.data[127:9] = 119'({$urandom, $urandom, $urandom, $urandom});
    send(s);
  endtask

  task automatic read_set(input int unsigned set);
    for (int unsigned way = 0; way < PAT_WAYS; way++) begin
      for (int unsigned side = 0; side < 2; side++) read(set, way, side);
    end
  endtask

  task automatic wait_resync_ready();
    while (resync_waiting) begin
      send('0);
      if (idle_since_resync > RESYNC_LIMIT) begin
        $error("tb_pattern: resync_ready still low after %0d idle slots", RESYNC_LIMIT);
        errors++;
        resync_waiting = 1'b0;
      end
    end
  endtask

  task automatic resync(input int unsigned symbol);
    vq_slot_t s;
    wait_resync_ready();
    s = '0;
    s.kind = SLOT_COMMAND;
    s.cmd.op = CMD_SYMBOL_RESYNC;
    s.cmd.index = symbol;
    idle_since_resync = 0;
    resync_waiting = (symbol < SYMBOLS);
    resync_seen_low = 1'b0;
    send(s);
    if (symbol < SYMBOLS && resync_ready) begin
      $error("tb_pattern: resync_ready high in the cycle after a symbol resync");
      errors++;
    end
  endtask

  task automatic load(input vq_cfg_t c);
    cfg_pending = c;
    cfg_load = 1'b1;
    send('0);
  endtask

  task automatic set_best(input int unsigned symbol, input logic [31:0] bid,
                          input logic [31:0] ask);
    bid_valid[symbol] = 1'b1;
    ask_valid[symbol] = 1'b1;
    best_bid[symbol]  = bid;
    best_ask[symbol]  = ask;
  endtask

  // an execute at the order's own stored price
  task automatic execute(input pair_t pair, input vq_side_e side, input logic [31:0] price,
                         input logic [31:0] qty);
    vq_slot_t s;
    s = message(MSG_EXECUTE, pair, side, price, qty);
    s.ot.price = price;
    s.ot.qty_before = qty;
    send(s);
  endtask

  // a bid above or an offer below the touch, which then becomes the touch
  task automatic drive(input pair_t pair, input vq_side_e side, input logic [31:0] price);
    add(pair, side, price, 100);
    if (side == SIDE_BID) best_bid[pair.symbol] = price;
    else best_ask[pair.symbol] = price;
  endtask

  task automatic read_momentum(input int unsigned set);
    vq_slot_t s;
    for (int unsigned way = 0; way < PAT_WAYS; way++) begin
      for (int unsigned direction = 0; direction < 2; direction++) begin
        s = '0;
        s.kind = SLOT_COMMAND;
        s.cmd.op = CMD_TABLE_READ;
        s.cmd.table_id = TBL_MOMENTUM;
        s.cmd.index = set;
        s.cmd.data[1:0] = 2'(way);
        s.cmd.data[8] = 1'(direction);
        send(s);
      end
    end
  endtask

  task automatic expect_momentum(input string name, input int raised, input int evicted,
                                 input int counted);
    if (momentum - mark_momentum != 32'(raised) ||
        ref_momentum_evictions - mark_momentum_evictions != 32'(evicted) ||
        exits - mark_exits != 32'(counted)) begin
      $error(
          "tb_pattern: %s: reference gave %0d momentum, %0d evictions, %0d exits; worked out %0d, %0d, %0d",
          name, momentum - mark_momentum, ref_momentum_evictions - mark_momentum_evictions,
          exits - mark_exits, raised, evicted, counted);
      errors++;
    end
  endtask

  task automatic mark();
    mark_spoofs = spoofs;
    mark_layers = layers;
    mark_evictions = ref_evictions;
    mark_pulls = pulls;
    mark_momentum = momentum;
    mark_momentum_evictions = ref_momentum_evictions;
    mark_exits = exits;
  endtask

  // hand-worked outcome of a case, against the reference's counts
  task automatic expect_case(input string name, input int spoof, input int layer, input int evicted,
                             input int counted);
    if (spoofs - mark_spoofs != 32'(spoof) || layers - mark_layers != 32'(layer) ||
        ref_evictions - mark_evictions != 32'(evicted) ||
        (counted >= 0 && pulls - mark_pulls != 32'(counted))) begin
      $error(
          "tb_pattern: %s: reference gave %0d spoof, %0d layer, %0d evictions, %0d pulls; worked out %0d, %0d, %0d, %0d",
          name, spoofs - mark_spoofs, layers - mark_layers, ref_evictions - mark_evictions,
          pulls - mark_pulls, spoof, layer, evicted, counted);
      errors++;
    end
  endtask

  // every read answered and every eviction pulsed
  task automatic drain(input string name);
    idle(ALIGN + 2);
    if (pending_reads != 0) begin
      $error("tb_pattern: %s: %0d table reads unanswered", name, pending_reads);
      errors++;
    end
    if (dut_momentum_evictions != ref_momentum_evictions) begin
      $error("tb_pattern: %s: %0d momentum eviction pulses, expected %0d", name,
             dut_momentum_evictions, ref_momentum_evictions);
      errors++;
    end
    if (dut_evictions != ref_evictions) begin
      $error("tb_pattern: %s: %0d eviction pulses, expected %0d", name, dut_evictions,
             ref_evictions);
      errors++;
    end
  endtask

  task automatic core_reset(input int unsigned cycles);
    rst_n = 1'b0;
    slot_in = '0;
    cfg_load = 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      if (init_done !== 1'b0) begin
        $error("tb_pattern: init_done high during reset");
        errors++;
      end
    end
    stream_ns = 0;
    advance_ns = 0;
    epoch_next = 1'b0;
    suspect_next = 1'b0;
    second_suspect_next = 1'b0;
    suspect_after = 1'b0;
    quarantined_next = 1'b0;
    resync_waiting = 1'b0;
    cfg_pending = '0;
    rst_n = 1'b1;
  endtask

  // only empty slots reach the tracker during the sweep
  task automatic wait_init();
    int unsigned cycles;
    cycles = 0;
    send('0);
    if (init_done !== 1'b0) begin
      $error("tb_pattern: init_done high in the first cycle after reset");
      errors++;
    end
    while (init_done !== 1'b1) begin
      send('0);
      cycles++;
      if (cycles > INIT_LIMIT) $fatal(1, "tb_pattern: initialization sweep too long");
    end
    if (verbose) $display("%0t initialization sweep done after %0d cycles", $time, cycles + 1);
  endtask

  // directed cases
  pair_t pairs[$];
  pair_t more [$];

  task automatic case_trade_then_pull();
    pair_t a;
    close_all();
    mark();
    pairs_in_set(5, 1, 0, pairs);
    a = pairs[0];
    set_best(a.symbol, 1000, 1002);
    trade(a, SIDE_ASK, 50);
    cancel(a, SIDE_BID, 1000, 500);
    cancel(a, SIDE_BID, 999, 200);
    cancel(a, SIDE_BID, 996, 200);
    cancel(a, SIDE_BID, 994, 200);
    cancel(a, SIDE_ASK, 1002, 200);
    read_set(5);
    drain("trade then pull");
    expect_case("trade then pull", 1, 1, 0, 3);
  endtask

  task automatic case_pull_then_trade();
    pair_t b;
    close_all();
    mark();
    pairs_in_set(9, 1, 3, pairs);
    b = pairs[0];
    set_best(b.symbol, 1000, 1002);
    cancel(b, SIDE_BID, 1000, 500);
    trade(b, SIDE_ASK, 50);
    read_set(9);
    cancel(b, SIDE_ASK, 1002, 500);
    cancel(b, SIDE_BID, 1000, 500);
    read_set(9);
    drain("pull then trade");
    expect_case("pull then trade", 1, 0, 0, 1);
  endtask

  // back to back, then interleaved
  task automatic case_same_set(input int unsigned set, input int unsigned count);
    close_all();
    mark();
    pairs_in_set(set, count, 7, pairs);
    foreach (pairs[i]) set_best(pairs[i].symbol, 1000, 1002);
    foreach (pairs[i]) trade(pairs[i], SIDE_ASK, 50);
    foreach (pairs[i]) cancel(pairs[i], SIDE_BID, 1000, 500);
    read_set(set);
    close_all();
    foreach (pairs[i]) begin
      trade(pairs[i], SIDE_BID, 50);
      cancel(pairs[i], SIDE_ASK, 1002, 500);
    end
    read_set(set);
    foreach (pairs[i]) begin
      trade(pairs[i], SIDE_BID, 50);
      partial(pairs[(i+1)%count], SIDE_ASK, 1003, 500, 100);
    end
    read_set(set);
    drain("pairs of one set");
    expect_case("pairs of one set", 2 * count, 0, 0, 3 * count);
  endtask

  task automatic case_five_pairs();
    close_all();
    mark();
    pairs_in_set(17, 6, 11, pairs);
    foreach (pairs[i]) set_best(pairs[i].symbol, 1000, 1002);
    for (int i = 0; i < 4; i++) trade(pairs[i], SIDE_ASK, 50);
    // equal deadlines take way 0
    trade(pairs[4], SIDE_ASK, 50);
    read_set(17);
    cancel(pairs[0], SIDE_BID, 1000, 500);
    cancel(pairs[4], SIDE_BID, 1000, 500);
    later(10);
    trade(pairs[1], SIDE_ASK, 50);
    later(10);
    trade(pairs[2], SIDE_ASK, 50);
    later(10);
    trade(pairs[4], SIDE_ASK, 50);
    // earliest deadline is way 3
    trade(pairs[0], SIDE_ASK, 50);
    read_set(17);
    // then way 1
    trade(pairs[5], SIDE_ASK, 50);
    read_set(17);
    drain("five pairs");
    expect_case("five pairs", 1, 0, 3, 1);
  endtask

  // the new pair's other episode starts closed
  task automatic case_evict_both_sides();
    close_all();
    mark();
    pairs_in_set(18, 5, 3, pairs);
    foreach (pairs[i]) set_best(pairs[i].symbol, 1000, 1002);
    trade(pairs[0], SIDE_ASK, 50);
    trade(pairs[0], SIDE_BID, 50);
    for (int i = 1; i < 4; i++) trade(pairs[i], SIDE_ASK, 50);
    later(7);
    trade(pairs[4], SIDE_ASK, 50);
    read_set(18);
    cancel(pairs[4], SIDE_ASK, 1002, 500);
    cancel(pairs[4], SIDE_BID, 1000, 500);
    read_set(18);
    drain("evict both sides");
    expect_case("evict both sides", 1, 0, 1, 1);
  endtask

  task automatic case_expiry_reuse();
    close_all();
    mark();
    pairs_in_set(23, 6, 5, pairs);
    foreach (pairs[i]) set_best(pairs[i].symbol, 1000, 1002);
    trade(pairs[0], SIDE_ASK, 50);
    later(10);
    trade(pairs[1], SIDE_ASK, 50);
    later(10);
    trade(pairs[2], SIDE_ASK, 50);
    later(10);
    trade(pairs[3], SIDE_ASK, 50);
    later(WINDOW - 100);
    trade(pairs[0], SIDE_ASK, 50);
    trade(pairs[1], SIDE_BID, 50);
    // way 2 has just expired and way 3 not yet, by the trade's own step
    later(95);
    trade(pairs[4], SIDE_ASK, 50);
    trade(pairs[5], SIDE_ASK, 50);
    read(23, 2, 1);
    read_set(23);
    drain("expiry reuse");
    expect_case("expiry reuse", 0, 0, 1, 0);
  endtask

  task automatic case_read_after_event();
    close_all();
    mark();
    pairs_in_set(31, 2, 0, pairs);
    set_best(pairs[0].symbol, 1000, 1002);
    set_best(pairs[1].symbol, 1000, 1002);
    trade(pairs[0], SIDE_ASK, 50);
    read(31, 0, 1);
    cancel(pairs[0], SIDE_BID, 1000, 40);
    read(31, 0, 1);
    trade(pairs[1], SIDE_BID, 70);
    read(31, 1, 0);
    read(31, 1, 1);
    read(PAT_SETS, 0, 0);
    read(32'hFFFF_FFFF, 0, 1);
    drain("read after event");
    expect_case("read after event", 0, 0, 0, 1);
  endtask

  // a steady trader keeps no episode past one window from its start
  task automatic case_restart();
    pair_t a;
    close_all();
    mark();
    pairs_in_set(40, 1, 20, pairs);
    a = pairs[0];
    set_best(a.symbol, 1000, 1002);
    trade(a, SIDE_ASK, 500);
    cancel(a, SIDE_BID, 1000, 2000);
    later(WINDOW / 2);
    trade(a, SIDE_ASK, 500);
    later(WINDOW / 2);
    trade(a, SIDE_ASK, 500);
    read_set(40);
    later(WINDOW / 2);
    trade(a, SIDE_ASK, 500);
    read_set(40);
    cancel(a, SIDE_BID, 1000, 2000);
    for (int i = 0; i < 8; i++) begin
      later(WINDOW / 2);
      trade(a, SIDE_ASK, 500);
    end
    cancel(a, SIDE_BID, 1001, 2000);
    read_set(40);
    drain("restart");
    expect_case("restart", 3, 0, 0, 3);
  endtask

  // requoting at the touch withdraws nothing
  task automatic case_requote();
    pair_t a;
    close_all();
    mark();
    pairs_in_set(41, 1, 30, pairs);
    a = pairs[0];
    set_best(a.symbol, 1000, 1030);
    trade(a, SIDE_ASK, 50);
    for (int i = 0; i < 20; i++) begin
      set_best(a.symbol, 1000 + i, 1030);
      replace(a, SIDE_BID, 1000 + i, 500, 1001 + i, 500);
    end
    read_set(41);
    replace(a, SIDE_BID, 1020, 500, 1019, 600);
    replace(a, SIDE_BID, 1020, 500, 1019, 200);
    replace(a, SIDE_BID, 1019, 200, 900, 200);
    replace(a, SIDE_BID, 900, 200, 1019, 200);
    read_set(41);
    drain("requote");
    expect_case("requote", 1, 0, 0, 2);
  endtask

  // an episode keeps the window of its last trade
  task automatic case_epoch_window();
    vq_cfg_t c;
    pair_t   a;
    close_all();
    pairs_in_set(42, 4, 40, pairs);
    foreach (pairs[i]) set_best(pairs[i].symbol, 1000, 1002);
    c = base_config();
    c.pattern_ns = 1000;
    load(c);
    mark();
    trade(pairs[0], SIDE_ASK, 50);
    c.pattern_ns = 5000;
    cfg_pending  = c;
    epoch_next   = 1'b1;
    later(100);
    heartbeat();
    later(1400);
    cancel(pairs[0], SIDE_BID, 1000, 500);
    trade(pairs[1], SIDE_ASK, 50);
    read_set(42);
    later(4000);
    cancel(pairs[1], SIDE_BID, 1000, 500);
    // the epoch slot uses its own new window
    c.pattern_ns = 800;
    cfg_pending  = c;
    epoch_next   = 1'b1;
    trade(pairs[2], SIDE_ASK, 50);
    later(900);
    cancel(pairs[2], SIDE_BID, 1000, 500);
    cancel(pairs[1], SIDE_BID, 1000, 500);
    // a slot beside a load still uses the old window
    c.pattern_ns = 300;
    cfg_pending = c;
    cfg_load = 1'b1;
    trade(pairs[3], SIDE_ASK, 50);
    later(500);
    cancel(pairs[3], SIDE_BID, 1000, 500);
    read_set(42);
    drain("epoch window");
    expect_case("epoch window", 2, 0, 0, 3);
    load(base_config());
  endtask

  task automatic case_flags_and_resync();
    pair_t a;
    pair_t b;
    pair_t c;
    close_all();
    mark();
    pairs_in_set(43, 1, 50, pairs);
    a = pairs[0];
    b.participant = a.participant + 1;
    b.symbol = a.symbol;
    pairs_in_set(44, 1, 60, pairs);
    c = pairs[0];
    set_best(a.symbol, 1000, 1002);
    set_best(c.symbol, 1000, 1002);
    suspect_next = 1'b1;
    trade(a, SIDE_ASK, 50);
    cancel(a, SIDE_BID, 1000, 500);
    read_set(43);
    trade(a, SIDE_ASK, 50);
    quarantined_next = 1'b1;
    cancel(a, SIDE_BID, 1000, 500);
    suspect_next = 1'b1;
    quarantined_next = 1'b1;
    cancel(a, SIDE_BID, 1000, 500);
    read_set(43);
    cancel(a, SIDE_BID, 1000, 500);
    trade(b, SIDE_BID, 50);
    resync(a.symbol);
    read_set(43);
    read_set(set_of(b.participant, b.symbol));
    cancel(a, SIDE_BID, 1000, 500);
    cancel(b, SIDE_ASK, 1002, 500);
    // sixteen resyncs bring the generation round
    trade(c, SIDE_ASK, 50);
    cancel(c, SIDE_BID, 1000, 500);
    for (int i = 0; i < 16; i++) resync(c.symbol);
    wait_resync_ready();
    read_set(44);
    cancel(c, SIDE_BID, 999, 500);
    trade(c, SIDE_ASK, 50);
    cancel(c, SIDE_BID, 999, 500);
    read_set(44);
    resync(SYMBOLS);
    resync(32'hFFFF_0000 | a.symbol);
    read_set(44);
    drain("flags and resync");
    expect_case("flags and resync", 3, 0, 0, 3);
  endtask

  // reads just ahead of a resync of their symbol see the episode open
  task automatic case_read_before_resync();
    pair_t a;
    close_all();
    mark();
    pairs_in_set(49, 1, 0, pairs);
    a = pairs[0];
    set_best(a.symbol, 1000, 1002);
    wait_resync_ready();
    trade(a, SIDE_BID, 50);
    read_set(49);
    resync(a.symbol);
    read_set(49);
    wait_resync_ready();
    trade(a, SIDE_ASK, 50);
    read(49, 0, 1);
    resync(a.symbol);
    drain("read before resync");
    expect_case("read before resync", 0, 0, 0, 0);
  endtask

  // stream-time jumps past 2^32 ns and around the window
  task automatic case_jumps();
    vq_cfg_t c;
    close_all();
    pairs_in_set(45, 6, 70, pairs);
    foreach (pairs[i]) set_best(pairs[i].symbol, 1000, 1002);
    c = base_config();
    c.pattern_ns = 1_000_000_000;
    load(c);
    mark();
    trade(pairs[0], SIDE_ASK, 50);
    later((64'd1 << 32) + 64'd105_000_000);
    heartbeat();
    cancel(pairs[0], SIDE_BID, 1000, 500);
    trade(pairs[1], SIDE_ASK, 50);
    later(64'd1_000_000_000 - 1);
    heartbeat();
    cancel(pairs[1], SIDE_BID, 1000, 500);
    trade(pairs[2], SIDE_ASK, 50);
    later(64'd1_000_000_000);
    cancel(pairs[2], SIDE_BID, 1000, 500);
    trade(pairs[3], SIDE_ASK, 50);
    later(64'd1_000_000_001);
    cancel(pairs[3], SIDE_BID, 1000, 500);
    read_set(45);
    c.pattern_ns = PAT_WINDOW_W'(STEP_LIMIT - 1);
    load(c);
    trade(pairs[4], SIDE_ASK, 50);
    later(STEP_LIMIT);
    cancel(pairs[4], SIDE_BID, 1000, 500);
    trade(pairs[5], SIDE_ASK, 50);
    later(STEP_LIMIT - 1);
    cancel(pairs[5], SIDE_BID, 1000, 500);
    read_set(45);
    later(64'd1 << 40);
    heartbeat();
    read_set(45);
    drain("jumps");
    expect_case("jumps", 3, 0, 0, 3);
    load(base_config());
  endtask

  task automatic case_enables();
    vq_cfg_t c;
    pair_t   a;
    close_all();
    pairs_in_set(46, 2, 80, pairs);
    a = pairs[0];
    set_best(a.symbol, 1000, 1002);
    set_best(pairs[1].symbol, 1000, 1002);
    c = base_config();
    c.class_enable = 7'h40;
    load(c);
    mark();
    trade(a, SIDE_ASK, 50);
    cancel(a, SIDE_BID, 1000, 500);
    read_set(46);
    c.class_enable = 8'hFF;
    load(c);
    cancel(a, SIDE_BID, 1000, 10);
    c.class_enable = 7'h1F;
    cfg_pending = c;
    epoch_next = 1'b1;
    trade(pairs[1], SIDE_ASK, 50);
    cancel(pairs[1], SIDE_BID, 1000, 500);
    cancel(pairs[1], SIDE_BID, 999, 500);
    cancel(pairs[1], SIDE_BID, 998, 500);
    read_set(46);
    c.class_enable = 7'h40;
    load(c);
    cancel(pairs[1], SIDE_BID, 997, 500);
    drain("enables");
    expect_case("enables", 1, 1, 0, 6);
    load(base_config());
  endtask

  task automatic case_saturation();
    vq_cfg_t c;
    pair_t   a;
    pair_t   b;
    close_all();
    pairs_in_set(47, 2, 90, pairs);
    a = pairs[0];
    b = pairs[1];
    set_best(a.symbol, 1000, 1002);
    set_best(b.symbol, 1000, 1002);
    c = base_config();
    c.spoof_min = '1;
    c.spoof_den = 16'd2;
    c.layer_min = '1;
    c.layer_levels = 6'd63;
    load(c);
    mark();
    trade(a, SIDE_ASK, 32'hFFFF_FFFF);
    trade(a, SIDE_ASK, 32'd5);
    read_set(47);
    cancel(a, SIDE_BID, 1000, 32'hFFFF_FFF0);
    cancel(a, SIDE_BID, 1000, 32'h100);
    read_set(47);
    c = base_config();
    c.layer_levels = 6'd2;
    c.layer_min = '0;
    c.spoof_min = 32'hFFFF;
    load(c);
    trade(b, SIDE_ASK, 1);
    for (int i = 0; i < 65536; i++) cancel(b, SIDE_BID, 1000, 1);
    read_set(47);
    cancel(b, SIDE_BID, 999, 1);
    read_set(47);
    drain("saturation");
    expect_case("saturation", 2, 1, 0, 65539);
    load(base_config());
  endtask

  task automatic case_layer_ticks();
    vq_cfg_t c;
    pair_t   a;
    close_all();
    pairs_in_set(48, 1, 100, pairs);
    a = pairs[0];
    c = base_config();
    c.layer_ticks = 5'd0;
    c.spoof_min = '1;
    c.layer_levels = 6'd63;
    load(c);
    mark();
    set_best(a.symbol, 1000, 1010);
    trade(a, SIDE_ASK, 50);
    cancel(a, SIDE_BID, 1000, 10);
    cancel(a, SIDE_BID, 999, 10);
    cancel(a, SIDE_BID, 1005, 10);
    trade(a, SIDE_BID, 50);
    cancel(a, SIDE_ASK, 1010, 10);
    cancel(a, SIDE_ASK, 1011, 10);
    cancel(a, SIDE_ASK, 1003, 10);
    read_set(48);
    c.layer_ticks = 5'd31;
    load(c);
    cancel(a, SIDE_BID, 969, 10);
    cancel(a, SIDE_BID, 968, 10);
    cancel(a, SIDE_ASK, 1041, 10);
    cancel(a, SIDE_ASK, 1042, 10);
    // compared without wrap
    set_best(a.symbol, 32, 32'hFFFF_FFF0);
    cancel(a, SIDE_BID, 32'hFFFF_FFF0, 10);
    cancel(a, SIDE_ASK, 32'hFFFF_FFFF, 10);
    cancel(a, SIDE_ASK, 5, 10);
    bid_valid[a.symbol] = 1'b0;
    cancel(a, SIDE_BID, 1000, 10);
    replace(a, SIDE_ASK, 32'hFFFF_FFF0, 10, 0, 4);
    read_set(48);
    drain("layer ticks");
    expect_case("layer ticks", 0, 0, 0, 10);
    load(base_config());
  endtask

  // three drives move the bid by 5, and the ask has moved by 3 at the exit
  task automatic case_ignition();
    pair_t a;
    close_all();
    mark();
    pairs_in_set(52, 1, 0, pairs);
    a = pairs[0];
    set_best(a.symbol, 1000, 1010);
    drive(a, SIDE_BID, 1001);
    drive(a, SIDE_BID, 1003);
    later(100);
    drive(a, SIDE_BID, 1005);
    read_momentum(52);
    execute(a, SIDE_ASK, 1012, 500);
    execute(a, SIDE_ASK, 1013, 60);
    execute(a, SIDE_ASK, 1013, 60);
    read_momentum(52);
    execute(a, SIDE_ASK, 1020, 500);
    // the mirror image, down on the ask
    set_best(a.symbol, 990, 1000);
    drive(a, SIDE_ASK, 999);
    drive(a, SIDE_ASK, 996);
    drive(a, SIDE_ASK, 995);
    execute(a, SIDE_BID, 988, 200);
    execute(a, SIDE_BID, 987, 200);
    read_momentum(52);
    drain("ignition");
    expect_momentum("ignition", 2, 0, 4);
  endtask

  // quotes that only narrow the spread leave the exit side where it was
  task automatic case_narrowing();
    pair_t a;
    close_all();
    mark();
    pairs_in_set(53, 1, 0, pairs);
    a = pairs[0];
    set_best(a.symbol, 100, 106);
    drive(a, SIDE_BID, 101);
    replace(a, SIDE_BID, 101, 100, 102, 100);
    best_bid[a.symbol] = 102;
    replace(a, SIDE_BID, 102, 100, 103, 100);
    best_bid[a.symbol] = 103;
    execute(a, SIDE_ASK, 106, 200);
    read_momentum(53);
    // no exit side best at the opening
    close_all();
    ask_valid[a.symbol] = 1'b0;
    drive(a, SIDE_BID, 104);
    drive(a, SIDE_BID, 105);
    drive(a, SIDE_BID, 106);
    ask_valid[a.symbol] = 1'b1;
    execute(a, SIDE_ASK, 200, 200);
    read_momentum(53);
    drain("narrowing");
    expect_momentum("narrowing", 0, 0, 0);
  endtask

  // a drive more than one window after the start changes nothing
  task automatic case_ramp();
    pair_t a;
    close_all();
    mark();
    pairs_in_set(54, 1, 0, pairs);
    a = pairs[0];
    set_best(a.symbol, 100, 110);
    drive(a, SIDE_BID, 101);
    later(WINDOW * 3 / 10);
    drive(a, SIDE_BID, 103);
    later(WINDOW / 2);
    drive(a, SIDE_BID, 106);
    later(WINDOW * 3 / 10);
    drive(a, SIDE_BID, 107);
    read_momentum(54);
    set_best(a.symbol, 107, 113);
    later(WINDOW / 10);
    execute(a, SIDE_ASK, 113, 200);
    read_momentum(54);
    // past the deadline the next drive opens afresh
    later(WINDOW + 1);
    drive(a, SIDE_BID, 108);
    read_momentum(54);
    drive(a, SIDE_BID, 109);
    drive(a, SIDE_BID, 112);
    execute(a, SIDE_ASK, 116, 200);
    drain("ramp");
    expect_momentum("ramp", 2, 0, 2);
  endtask

  // drives of five pairs in one set evict a momentum way, never a spoofing one
  task automatic case_momentum_set();
    close_all();
    mark();
    pairs_in_set(55, 6, 0, pairs);
    foreach (pairs[i]) set_best(pairs[i].symbol, 1000, 1010);
    trade(pairs[0], SIDE_ASK, 50);
    for (int i = 1; i < 5; i++) drive(pairs[i], SIDE_BID, 1001 + i);
    read_momentum(55);
    cancel(pairs[0], SIDE_BID, 1000, 500);
    read_set(55);
    // back to back into one set
    for (int i = 1; i < 6; i++) drive(pairs[i], SIDE_ASK, 1009 - i);
    for (int i = 1; i < 6; i++) replace(pairs[i], SIDE_BID, 1000, 10, 1020, 10);
    for (int i = 1; i < 6; i++) execute(pairs[i], SIDE_BID, 990, 200);
    read_momentum(55);
    drain("momentum set");
    expect_case("momentum set", 1, 0, 2, 1);
  endtask

  // a way held open over many scrubber passes with a closed episode beside it
  task automatic case_held_open();
    pair_t   a;
    vq_cfg_t c;
    close_all();
    c = base_config();
    c.ign_ns = 1000;
    load(c);
    mark();
    pairs_in_set(56, 1, 0, pairs);
    a = pairs[0];
    for (int round = 0; round < 4; round++) begin
      close_all();
      set_best(a.symbol, 100, 110);
      drive(a, SIDE_ASK, 109 - round);
      later(500);
      drive(a, SIDE_BID, 101 + round);
      // the down episode has closed, the up one stays open
      later(600);
      heartbeat();
      idle(5 * PAT_SETS);
      read_momentum(56);
      drive(a, SIDE_ASK, 108 - round);
      drive(a, SIDE_BID, 102 + round);
      idle(3 * PAT_SETS);
      read_momentum(56);
    end
    drain("held open");
    expect_momentum("held open", 0, 0, 0);
    load(base_config());
  endtask

  // every symbol's generation as the sweep left it
  // a replace whose second book operation leaves the symbol suspect changes
  // no episode, as a pull or as a drive
  task automatic case_second_suspect();
    pair_t a;
    close_all();
    mark();
    pairs_in_set(57, 1, 0, pairs);
    a = pairs[0];
    set_best(a.symbol, 1000, 1010);
    trade(a, SIDE_ASK, 50);
    second_suspect_next = 1'b1;
    replace(a, SIDE_BID, 1000, 500, 900, 500);
    read_set(57);
    second_suspect_next = 1'b1;
    replace(a, SIDE_BID, 1000, 300, 1001, 300);
    read_momentum(57);
    replace(a, SIDE_BID, 1000, 500, 900, 500);
    read_set(57);
    drain("second operation suspect");
    expect_case("second operation suspect", 1, 0, 0, 1);
  endtask

  task automatic case_generations();
    pair_t a;
    close_all();
    for (int unsigned s = 0; s < SYMBOLS; s++) begin
      a.participant = (s * 7) % PARTICIPANTS;
      a.symbol = s;
      trade(a, SIDE_ASK, 1);
      read_set(set_of(a.participant, a.symbol));
    end
    drain("generations");
  endtask

  // random traffic over a few sets
  task automatic random_traffic(input int unsigned slots, input int unsigned sets);
    pair_t                  pool    [$];
    int unsigned            set_list[$];
    bit                     burst;
    vq_cfg_t                c;
    pair_t                  pair;
    vq_side_e               side;
    logic            [31:0] price;
    logic            [31:0] rest;
    vq_slot_t               s;
    int unsigned            roll;
    longint unsigned        window;

    for (int i = 0; i < sets; i++) begin
      set_list.push_back($urandom_range(PAT_SETS - 1));
      pairs_in_set(set_list[i], 7, $urandom_range(PARTICIPANTS / 2), more);
      foreach (more[j]) pool.push_back(more[j]);
    end
    foreach (pool[i]) set_best(pool[i].symbol, 1000 + $urandom_range(20), 1030);
    window = 64'd50_000;
    c = base_config();
    c.pattern_ns = PAT_WINDOW_W'(window);
    load(c);
    burst = 1;

    for (int unsigned n = 0; n < slots; n++) begin
      if (n % 400 == 0) burst = !burst;
      roll = $urandom_range(999);

      // idle and command slots
      if (!burst && roll < 250) begin
        send('0);
        continue;
      end
      if (roll >= 940 && roll < 990) begin
        if (roll < 945) read($urandom, $urandom_range(3), $urandom_range(1));
        else if (roll < 950) begin
          s = '0;
          s.kind = SLOT_COMMAND;
          s.cmd.op = vq_cmd_op_e'($urandom_range(4));
          s.cmd.table_id = vq_table_e'($urandom_range(9));
          s.cmd.index = set_list[$urandom_range(sets-1)];
          if (s.cmd.op != CMD_SYMBOL_RESYNC) send(s);
        end else begin
          read(set_list[$urandom_range(sets-1)], $urandom_range(3), $urandom_range(1));
        end
        continue;
      end
      if (roll >= 990 && roll < 993 && !resync_waiting) begin
        resync(($urandom_range(19) == 0) ? SYMBOLS : pool[$urandom_range(pool.size()-1)].symbol);
        continue;
      end

      // configuration changes
      if (roll >= 993) begin
        c = base_config();
        window = (roll < 996) ? 64'd50_000 : 64'd2_000 + $urandom_range(200_000);
        c.pattern_ns = PAT_WINDOW_W'(window);
        c.class_enable = ($urandom_range(3) == 0) ? 8'($urandom) : 8'hFF;
        c.spoof_min = $urandom_range(3000);
        c.spoof_num = 16'($urandom_range(8));
        c.spoof_den = 16'($urandom_range(8));
        c.layer_levels = 6'($urandom_range(8));
        c.layer_min = $urandom_range(3000);
        c.layer_ticks = 5'($urandom);
        if (roll < 997) begin
          cfg_pending = c;
          cfg_load = 1'b1;
        end else begin
          cfg_pending = c;
          epoch_next  = 1'b1;
        end
      end

      // time moves with most messages
      roll = $urandom_range(999);
      if (roll < 300) later(0);
      else if (roll < 950) later($urandom_range(32'(window / 100)));
      else if (roll < 980) later(window - 2 + $urandom_range(4));
      else if (roll < 995) later($urandom_range(32'(window)));
      else later(STEP_LIMIT - 2 + {$urandom_range(7), 31'($urandom)});

      pair = pool[$urandom_range(pool.size()-1)];
      side = vq_side_e'($urandom_range(1));
      if ($urandom_range(9) == 0) begin
        best_bid[pair.symbol]  = best_bid[pair.symbol] + 32'($urandom_range(4)) - 32'd2;
        bid_valid[pair.symbol] = ($urandom_range(15) != 0);
        ask_valid[pair.symbol] = ($urandom_range(15) != 0);
      end
      price = ((side == SIDE_BID) ? best_bid[pair.symbol] : best_ask[pair.symbol]) +
          32'($urandom_range(50)) - 32'd25;
      rest = ($urandom_range(199) == 0) ? 32'hFFFF_FF00 + $urandom_range(255) :
          $urandom_range(1000, 1);
      suspect_next = ($urandom_range(39) == 0);
      second_suspect_next = ($urandom_range(39) == 0);
      quarantined_next = ($urandom_range(39) == 0);

      roll = $urandom_range(99);
      if (roll < 10) add(pair, side, price, rest);
      else if (roll < 25) trade(pair, side, $urandom_range(300, 1));
      else if (roll < 35) execute(pair, side, price, $urandom_range(300, 1));
      else if (roll < 55) cancel(pair, side, price, rest);
      else if (roll < 70) partial(pair, side, price, rest, $urandom_range(32'(rest), 1));
      else if (roll < 85) begin
        replace(pair, side, price, rest, price + 32'($urandom_range(40)) - 32'd20, $urandom_range(
                1000, 1));
      end else if (roll < 90) begin
        suspect_next = 1'b0;
        quarantined_next = 1'b0;
        heartbeat();
      end else begin
        s = message(vq_msg_type_e'($urandom_range(5, 1)), pair, side, price, rest);
        s.cause = vq_cause_e'($urandom_range(CAUSES - 1, 1));
        s.ot.price = price;
        s.ot.qty_before = rest;
        send(s);
      end
    end
    foreach (set_list[i]) read_set(set_list[i]);
    drain("random");
    load(base_config());
  endtask

  string test;
  int unsigned slots;

  initial begin
    errors = 0;
    next_index = '0;
    cfg_pending = '0;
    cfg_load = 1'b0;
    slot_in = '0;
    for (int s = 0; s < SYMBOLS; s++) begin
      bid_valid[s] = 1'b1;
      ask_valid[s] = 1'b1;
      best_bid[s]  = 32'd1000;
      best_ask[s]  = 32'd1002;
    end
    verbose = $test$plusargs("verbose");
    if (!$value$plusargs("test=%s", test)) test = "directed";
    if (!$value$plusargs("slots=%d", slots)) slots = RANDOM_SLOTS;

    core_reset(4);
    wait_init();
    load(base_config());

    if (test == "directed") begin
      case_trade_then_pull();
      case_pull_then_trade();
      case_same_set(12, 2);
      case_same_set(13, 3);
      case_five_pairs();
      case_evict_both_sides();
      case_expiry_reuse();
      case_read_after_event();
      case_restart();
      case_requote();
      case_epoch_window();
      case_flags_and_resync();
      case_read_before_resync();
      case_jumps();
      case_enables();
      case_layer_ticks();
      case_saturation();
      case_ignition();
      case_narrowing();
      case_ramp();
      case_momentum_set();
      case_held_open();
      case_second_suspect();
    end else if (test == "random") begin
      random_traffic(slots, RANDOM_SETS);
      random_traffic(slots / 4, 2);
    end else if (test == "reset") begin
      // a core reset in mid-traffic, then an event in the first slot after the sweep
      case_generations();
      random_traffic(600, 2);
      random_traffic(300, 2);
      core_reset(3);
      wait_init();
      mark();
      pairs_in_set(50, 1, 0, pairs);
      set_best(pairs[0].symbol, 1000, 1002);
      cfg_pending = base_config();
      epoch_next  = 1'b1;
      trade(pairs[0], SIDE_ASK, 50);
      cancel(pairs[0], SIDE_BID, 1000, 500);
      read_set(50);
      drain("reset");
      expect_case("reset", 1, 0, 0, 1);
      case_generations();
      random_traffic(slots, 2);
    end else begin
      $fatal(1, "tb_pattern: unknown test %s", test);
    end

    if (drives == 0 || exits == 0 || momentum == 0) begin
      $error("tb_pattern: momentum was not reached: %0d drives, %0d counted exits, %0d raised",
             drives, exits, momentum);
      errors++;
    end
    if (trades == 0 || pulls == 0 || spoofs == 0 || open_reads == 0) begin
      $error(
          "tb_pattern: a case was not reached: %0d trades, %0d pulls, %0d spoofs, %0d open reads",
          trades, pulls, spoofs, open_reads);
      errors++;
    end
    if (test == "random" && (layers == 0 || ref_evictions == 0)) begin
      $error("tb_pattern: random traffic raised %0d layers and %0d evictions", layers,
             ref_evictions);
      errors++;
    end
    errors += u_check.failures;
    if (errors != 0) $fatal(1, "tb_pattern: %0d errors", errors);
    $display(
        "PASS tb_pattern %s: %0d trades, %0d counted pulls, %0d spoof, %0d layer, %0d evictions, %0d drives, %0d counted exits, %0d momentum, %0d momentum evictions, %0d reads (%0d open)",
        test, trades, pulls, spoofs, layers, ref_evictions, drives, exits, momentum,
        ref_momentum_evictions, reads, open_reads);
    $finish;
  end

endmodule
