module tb_heavy;
  import vq_pkg::*, vq_cfg_pkg::*;

  parameter int unsigned RANDOM_SLOTS = 60000;
  parameter int unsigned KEY_SPACE = 4 * HH_SLOTS;

  localparam int unsigned SLOTS = HH_SLOTS;
  localparam int unsigned LEVELS = (HH_SLOT_W + 1) / 2;
  localparam int unsigned SNAPSHOT_AGE = LEVELS;
  localparam int unsigned RERANK_DELAY = 8;
  localparam int unsigned READ_LATENCY = 7;
  localparam int unsigned READ_LIMIT = 8;

  logic         clk;
  logic         rst_n;
  vq_cfg_t      cfg_pending;
  logic         cfg_load;
  vq_slot_t     slot_in;
  vq_tbl_resp_t tbl_resp;
  logic         init_done;
  logic         stats_en;
  logic         hh_valid;
  vq_hh_rec_t   hh_rec;
  logic         hh_ready;
  logic         hh_dropped;

  vq_heavy u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cfg_pending_i(cfg_pending),
      .cfg_load_i   (cfg_load),
      .slot_i       (slot_in),
      .tbl_resp_o   (tbl_resp),
      .init_done_o  (init_done),
      .hh_stats_en_i(stats_en),
      .hh_valid_o   (hh_valid),
      .hh_rec_o     (hh_rec),
      .hh_ready_i   (hh_ready),
      .hh_dropped_o (hh_dropped)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    #(2 * 64'd5000000);
    $fatal(1, "tb_heavy: watchdog expired");
  end

  // reference of the promotion rule, from the heavy-hitter chapter
  typedef struct packed {
    logic        occupied;
    logic [31:0] rank;
  } leaf_t;

  typedef leaf_t [SLOTS-1:0] snapshot_t;

  bit                  ref_occupied     [SLOTS];
  logic         [31:0] ref_key          [SLOTS];
  logic         [31:0] ref_promoted_pane[SLOTS];
  logic         [31:0] ref_estimate     [SLOTS];
  logic         [31:0] ref_rank         [SLOTS];
  logic         [31:0] ring_pane        [SLOTS] [PANES];
  int unsigned         ring_count       [SLOTS] [PANES];
  snapshot_t           history          [    $];
  int                  promoted_history [    $];
  logic         [31:0] ref_pane;
  vq_key_mode_e        ref_key_mode;

  typedef struct {
    logic [31:0] pane;
    vq_hh_rec_t  records[$];
  } round_t;

  round_t          rounds              [$];
  longint unsigned expected_records;
  longint unsigned delivered;
  longint unsigned total_delivered = 0;
  longint unsigned dropped_pulses;
  longint unsigned counted_events;
  longint unsigned hits;
  longint unsigned promotions;
  longint unsigned refusals;
  longint unsigned evictions;
  longint unsigned reads;
  longint unsigned reranks;
  longint unsigned voided_by_pane;
  longint unsigned voided_by_promotion;
  longint unsigned rank_zeroed;

  // re-ranks in flight, one per counted event
  typedef struct {
    int unsigned slot;
    logic [31:0] pane;
    bit          voided;
  } rerank_t;

  rerank_t     reranks_due  [$];
  int unsigned event_number;

  typedef struct {
    longint unsigned       due;
    logic [TBL_DATA_W-1:0] data;
  } read_t;

  read_t           read_queue    [$];
  longint unsigned cycle;
  int unsigned     ready_percent;

  function automatic int unsigned exact_count(input int unsigned s, input logic [31:0] pane);
    int unsigned sum = 0;
    for (int j = 0; j < PANES; j++) begin
      if ((pane - ring_pane[s][j] < PANES) && (ring_pane[s][j] - ref_promoted_pane[s] < 32'h8000_0000)) begin
        sum += ring_count[s][j];
      end
    end
    return sum;
  endfunction

  // the rank that a re-rank gives: the exact count and, while young, the
  // inherited estimate
  function automatic logic [31:0] rank_of(input int unsigned s, input logic [31:0] pane);
    logic [31:0] r;
    r = exact_count(s, pane);
    if (pane - ref_promoted_pane[s] < PANES) r = r + ref_estimate[s] - 1;
    return r;
  endfunction

  // the smallest {occupied, rank}, lowest slot on a tie
  function automatic int unsigned smallest(input snapshot_t snap);
    int unsigned best = 0;
    for (int unsigned s = 1; s < SLOTS; s++) begin
      if ({snap[s].occupied, snap[s].rank} < {snap[best].occupied, snap[best].rank}) best = s;
    end
    return best;
  endfunction

  task automatic model(input vq_slot_t slot, input vq_cfg_t pending, input bit stats);
    bit                 counted;
    bit                 advanced;
    logic        [31:0] key;
    snapshot_t          snap;
    snapshot_t          old;
    int unsigned        candidate;
    int                 hit_slot;
    bit                 excluded;
    round_t             round;
    vq_hh_rec_t         rec;

    // a counted event's snapshot is the slots as the previous slot left them
    for (int unsigned s = 0; s < SLOTS; s++) begin
      snap[s].occupied = ref_occupied[s];
      snap[s].rank = ref_occupied[s] ? ref_rank[s] : '0;
    end

    // a step of 16 empties every window and leaves no slot young
    advanced = 1'b0;
    if ((slot.kind != SLOT_EMPTY) && (slot.pane != ref_pane)) begin
      if (slot.pane - ref_pane >= PANES) begin
        for (int unsigned s = 0; s < SLOTS; s++) ref_rank[s] = '0;
        rank_zeroed++;
      end
      ref_pane = slot.pane;
      advanced = 1'b1;
    end

    if (slot.epoch) begin
      if (pending.key_mode != ref_key_mode) begin
        for (int unsigned s = 0; s < SLOTS; s++) ref_occupied[s] = 1'b0;
      end
      ref_key_mode = pending.key_mode;
    end

    counted = (slot.kind == SLOT_EVENT) && (slot.cause == CAUSE_NONE) &&
              (slot.msg.msg_type != MSG_HEARTBEAT) && !slot.op.second;
    if (counted) begin
      counted_events++;

      // the re-rank read by the counted event RERANK_DELAY events earlier
      if (reranks_due.size() == RERANK_DELAY) begin
        rerank_t r;
        r = reranks_due.pop_front();
        if (r.pane != ref_pane) begin
          voided_by_pane++;
        end else if (r.voided) begin
          voided_by_promotion++;
        end else if (ref_occupied[r.slot]) begin
          ref_rank[r.slot] = rank_of(r.slot, ref_pane);
          reranks++;
        end
      end

      key = {
        slot.msg.participant,
        (ref_key_mode == KEY_SESSION) ? {8'd0, slot.msg.session} : slot.msg.symbol
      };
      // the candidate comes from the slots as the event SNAPSHOT_AGE counted
      // events earlier found them, or from the empty tracker
      if (history.size() == SNAPSHOT_AGE) begin
        old = history.pop_front();
      end else begin
        for (int unsigned s = 0; s < SLOTS; s++) old[s] = '0;
      end
      history.push_back(snap);
      candidate = smallest(old);
      excluded  = 1'b0;
      foreach (promoted_history[i]) begin
        if (promoted_history[i] == int'(candidate)) excluded = 1'b1;
      end

      hit_slot = -1;
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if (ref_occupied[s] && (ref_key[s] == key)) hit_slot = s;
      end
      if (hit_slot >= 0) begin
        hits++;
        count_in(hit_slot, ref_pane);
        ref_rank[hit_slot]++;
        promoted_history.push_back(-1);
      end else if (!excluded && (!old[candidate].occupied || (slot.pair_estimate > old[candidate].rank))) begin
        promotions++;
        if (ref_occupied[candidate]) evictions++;
        ref_occupied[candidate] = 1'b1;
        ref_key[candidate] = key;
        ref_promoted_pane[candidate] = ref_pane;
        ref_estimate[candidate] = slot.pair_estimate;
        ref_rank[candidate] = slot.pair_estimate;
        foreach (reranks_due[i]) begin
          if (reranks_due[i].slot == candidate) reranks_due[i].voided = 1'b1;
        end
        for (int j = 0; j < PANES; j++) begin
          ring_pane[candidate][j]  = ref_pane - PANES;
          ring_count[candidate][j] = 0;
        end
        count_in(candidate, ref_pane);
        promoted_history.push_back(candidate);
      end else begin
        refusals++;
        promoted_history.push_back(-1);
      end
      if (promoted_history.size() > SNAPSHOT_AGE) void'(promoted_history.pop_front());

      begin
        rerank_t r;
        r.slot   = event_number % SLOTS;
        r.pane   = ref_pane;
        r.voided = (promoted_history[$] == int'(r.slot));
        reranks_due.push_back(r);
        event_number++;
      end
    end

    // statistics records see the slots as the advancing slot left them
    if (advanced && stats) begin
      round.pane = ref_pane;
      round.records = {};
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if (ref_occupied[s]) begin
          rec.slot  = HH_SLOT_W'(s);
          rec.key   = ref_key[s];
          rec.count = exact_count(s, ref_pane);
          rec.pane  = ref_pane;
          round.records.push_back(rec);
          expected_records++;
        end
      end
      rounds.push_back(round);
    end

    if ((slot.kind == SLOT_COMMAND) && (slot.cmd.op == CMD_TABLE_READ) &&
        (slot.cmd.table_id == TBL_HEAVY)) begin
      read_t r;
      r.due  = cycle + READ_LATENCY;
      r.data = '0;
      if ((slot.cmd.index < SLOTS) && ref_occupied[slot.cmd.index]) begin
        r.data[0] = 1'b1;
        r.data[63:32] = ref_key[slot.cmd.index];
        r.data[95:64] = exact_count(slot.cmd.index, ref_pane);
        r.data[127:96] = ref_rank[slot.cmd.index];
      end
      read_queue.push_back(r);
      reads++;
    end
  endtask

  task automatic count_in(input int unsigned s, input logic [31:0] pane);
    int unsigned j;
    j = pane % PANES;
    if (ring_pane[s][j] != pane) begin
      ring_pane[s][j]  = pane;
      ring_count[s][j] = 0;
    end
    ring_count[s][j]++;
  endtask

  // responses and records, checked on the falling edge
  always @(negedge clk) begin
    if (rst_n) begin
      cycle++;
      if (tbl_resp.valid) begin
        if (read_queue.size() == 0) begin
          $error("tb_heavy: table response with no read");
        end else begin
          read_t r;
          r = read_queue.pop_front();
          if (cycle - (r.due - READ_LATENCY) > READ_LIMIT) begin
            $error("tb_heavy: table response later than %0d cycles", READ_LIMIT);
          end
          if (tbl_resp.data !== r.data) begin
            $error("tb_heavy: table response %h, expected %h", tbl_resp.data[127:0], r.data[127:0]);
          end
        end
      end
      if (hh_dropped) dropped_pulses++;
      // ready for the next rising edge, which takes the record if valid
      hh_ready = ($urandom_range(99) < ready_percent);
      if (hh_valid && hh_ready) check_record(hh_rec);
    end
  end

  // a round delivers a prefix of its records; the rest are dropped
  task automatic check_record(input vq_hh_rec_t rec);
    while ((rounds.size() != 0) &&
           ((rounds[0].records.size() == 0) || (rounds[0].pane != rec.pane))) begin
      void'(rounds.pop_front());
    end
    if (rounds.size() == 0) begin
      $error("tb_heavy: record for slot %0d pane %0d was not expected", rec.slot, rec.pane);
    end else if (rounds[0].records[0] !== rec) begin
      $error(
          "tb_heavy: record slot %0d key %h count %0d pane %0d, expected slot %0d key %h count %0d",
          rec.slot, rec.key, rec.count, rec.pane, rounds[0].records[0].slot,
          rounds[0].records[0].key, rounds[0].records[0].count);
      void'(rounds[0].records.pop_front());
    end else begin
      void'(rounds[0].records.pop_front());
    end
    delivered++;
  endtask

  // stimulus
  logic [31:0] pane_number;
  logic [15:0] participant_of[KEY_SPACE];
  logic [15:0] symbol_of[KEY_SPACE];
  logic [7:0] session_of[KEY_SPACE];
  int unsigned exact[longint unsigned];

  task automatic drive(input vq_slot_t s);
    slot_in = s;
    model(s, cfg_pending, stats_en);
    @(negedge clk);
  endtask

  // a few keys carry most events
  function automatic int unsigned draw_key();
    int unsigned roll = $urandom_range(99);
    if (roll < 40) return $urandom_range(SLOTS / 8);
    if (roll < 70) return $urandom_range(SLOTS);
    return $urandom_range(KEY_SPACE - 1);
  endfunction

  function automatic vq_slot_t event_for(input int unsigned k);
    vq_slot_t s;
    s = '0;
    s.kind = SLOT_EVENT;
    s.msg.msg_type = ($urandom_range(19) == 0) ? MSG_HEARTBEAT : MSG_ADD;
    s.msg.participant = participant_of[k];
    s.msg.symbol = symbol_of[k];
    s.msg.session = session_of[k];
    s.cause = ($urandom_range(49) == 0) ? CAUSE_DUPLICATE : CAUSE_NONE;
    if ($urandom_range(99) == 0) s.op.second = 1'b1;
    // any estimate at or above one serves the tracker; some sit just below a
    // multiple of 2^16, so that ranks borrow across the halves of a word
    s.pair_estimate = 32'd1 + $urandom_range(3) +
        (($urandom_range(9) == 0) ? $urandom_range(400) : 0);
    if ($urandom_range(19) == 0) s.pair_estimate = 32'd65531 + $urandom_range(8);
    return s;
  endfunction

  task automatic random_slots(input int unsigned slots);
    vq_slot_t s;
    int unsigned roll;
    int unsigned k;
    for (int unsigned n = 0; n < slots; n++) begin
      roll = $urandom_range(999);
      if (roll < 250) begin
        s = '0;
        s.kind = SLOT_EMPTY;
        s.pane = $urandom;
        drive(s);
        continue;
      end
      if (roll < 270) begin
        s = '0;
        s.kind = SLOT_COMMAND;
        s.cmd.op = CMD_TABLE_READ;
        s.cmd.table_id = ($urandom_range(9) == 0) ? TBL_SKETCH : TBL_HEAVY;
        s.cmd.index = ($urandom_range(19) == 0) ? $urandom : $urandom_range(SLOTS - 1);
        s.pane = pane_number;
        drive(s);
        continue;
      end
      k = draw_key();
      s = event_for(k);
      roll = $urandom_range(9999);
      if (roll < 150) begin
        pane_number += 1;
      end else if (roll < 165) begin
        pane_number += $urandom_range(PANES, 2);
      end else if (roll < 168) begin
        pane_number += 1;
        s.epoch = 1'b1;
        if ($urandom_range(1)) cfg_pending.key_mode = vq_key_mode_e'(!cfg_pending.key_mode);
      end else if (roll < 170) begin
        stats_en = !stats_en;
      end else if (roll < 172) begin
        ready_percent = $urandom_range(100);
      end
      s.pane = pane_number;
      drive(s);
      // the same key again in the next slot
      if ($urandom_range(9) == 0) drive(s);
    end
  endtask

  // one key counted past 2^16, with a pane advance every 2,000 events, so
  // that window counts borrow across the halves of a word
  task automatic hammer_one_key();
    vq_slot_t s;
    vq_slot_t read;
    s = event_for(0);
    s.msg.msg_type = MSG_ADD;
    s.cause = CAUSE_NONE;
    s.op.second = 1'b0;
    s.pair_estimate = 32'd100000;
    for (int n = 0; n < 70000; n++) begin
      if (n % 2000 == 1999) pane_number += 1;
      s.pane = pane_number;
      drive(s);
      if (n % 1000 == 999) begin
        read = '0;
        read.kind = SLOT_COMMAND;
        read.cmd.op = CMD_TABLE_READ;
        read.cmd.table_id = TBL_HEAVY;
        read.pane = pane_number;
        for (int unsigned i = 0; i < SLOTS; i++) begin
          read.cmd.index = i;
          drive(read);
        end
      end
    end
  endtask

  // a burst of pane advances closer together than a round of records
  task automatic advance_burst();
    vq_slot_t s;
    for (int n = 0; n < 3 * SLOTS; n++) begin
      s = event_for(draw_key());
      if (n % 7 == 0) pane_number += 1;
      s.pane = pane_number;
      drive(s);
    end
  endtask

  // every slot read through the table interface
  task automatic read_all();
    vq_slot_t read;
    read = '0;
    read.kind = SLOT_COMMAND;
    read.cmd.op = CMD_TABLE_READ;
    read.cmd.table_id = TBL_HEAVY;
    read.pane = pane_number;
    for (int unsigned i = 0; i < SLOTS; i++) begin
      read.cmd.index = i;
      drive(read);
    end
  endtask

  // a counted event of a key that is in no slot, with a large estimate
  function automatic vq_slot_t stranger();
    vq_slot_t s;
    s = event_for(0);
    s.msg.msg_type = MSG_ADD;
    s.cause = CAUSE_NONE;
    s.op.second = 1'b0;
    s.msg.participant = 16'($urandom_range(PARTICIPANTS - 1));
    s.msg.symbol = 16'($urandom_range(SYMBOLS - 1));
    s.pair_estimate = 32'd200 + $urandom_range(2000);
    return s;
  endfunction

  // ranks while the sweep is under way: counted events back to back after
  // an advance, with hits, promotions, a jump of three panes before the
  // sweep has come round, and jumps of 5 and 16 panes to start a pass
  task automatic sweep_cases();
    vq_slot_t s;
    for (int p = 0; p < 18; p++) begin
      pane_number += 1;
      for (int n = 0; n < 2 * SLOTS; n++) begin
        s = event_for(draw_key());
        s.cause = CAUSE_NONE;
        s.op.second = 1'b0;
        s.pane = pane_number;
        drive(s);
      end
    end
    read_all();
    for (int pass = 0; pass < 6; pass++) begin
      pane_number += (pass == 2) ? 5 : ((pass == 4) ? PANES : 1);
      for (int n = 0; n < 3 * SLOTS / 2; n++) begin
        s = (n % 8 == 3) ? stranger() : event_for(draw_key());
        if (n == SLOTS / 2) pane_number += 3;
        s.pane = pane_number;
        drive(s);
        if (n % 64 == 0) read_all();
      end
      read_all();
    end
  endtask

  task automatic reset_core(input int unsigned cycles);
    rst_n   = 1'b0;
    slot_in = '0;
    repeat (cycles) @(negedge clk);
    for (int unsigned s = 0; s < SLOTS; s++) begin
      ref_occupied[s] = 1'b0;
      ref_rank[s] = '0;
    end
    reranks_due.delete();
    event_number = 0;
    history.delete();
    promoted_history.delete();
    rounds.delete();
    read_queue.delete();
    ref_pane = '0;
    pane_number = '0;
    ref_key_mode = KEY_SYMBOL;
    cfg_pending = '0;
    rst_n = 1'b1;
    // the pane RAM is cleared before the first slot
    while (!init_done) @(negedge clk);
  endtask

  // empty slots until no record is offered and the drop pulses have ended
  task automatic drain();
    vq_slot_t s;
    int unsigned quiet = 0;
    longint unsigned cycles = 0;
    ready_percent = 100;
    s = '0;
    while (quiet < 2 * SLOTS) begin
      drive(s);
      quiet = (hh_valid || hh_dropped) ? 0 : quiet + 1;
      cycles++;
      if (cycles > 64'd1000000) $fatal(1, "tb_heavy: records or drop pulses never ended");
    end
  endtask

  initial begin
    expected_records = 0;
    delivered = 0;
    dropped_pulses = 0;
    counted_events = 0;
    hits = 0;
    promotions = 0;
    refusals = 0;
    evictions = 0;
    reads = 0;
    reranks = 0;
    voided_by_pane = 0;
    voided_by_promotion = 0;
    rank_zeroed = 0;
    cycle = 0;
    stats_en = 1'b1;
    hh_ready = 1'b1;
    ready_percent = 100;
    cfg_load = 1'b0;
    for (int unsigned k = 0; k < KEY_SPACE; k++) begin
      participant_of[k] = 16'($urandom_range(PARTICIPANTS - 1));
      symbol_of[k] = 16'($urandom_range(SYMBOLS - 1));
      session_of[k] = 8'($urandom_range(SESSIONS - 1));
    end
    reset_core(5);
    if (!init_done) $fatal(1, "tb_heavy: not ready after reset");

    sweep_cases();
    random_slots(RANDOM_SLOTS);
    hammer_one_key();
    advance_burst();
    ready_percent = 30;
    random_slots(RANDOM_SLOTS / 4);
    drain();

    if (dropped_pulses == 0) $fatal(1, "tb_heavy: no record was dropped");
    // reset in mid-traffic, then an event in the first cycle after it
    if (expected_records != delivered + dropped_pulses) begin
      $error("tb_heavy: %0d records expected, %0d delivered, %0d dropped", expected_records,
             delivered, dropped_pulses);
    end
    random_slots(300);
    reset_core(3);
    total_delivered += delivered;
    expected_records = 0;
    delivered = 0;
    dropped_pulses = 0;
    stats_en = 1'b1;
    random_slots(RANDOM_SLOTS / 10);
    drain();
    if (expected_records != delivered + dropped_pulses) begin
      $error("tb_heavy: %0d records expected, %0d delivered, %0d dropped", expected_records,
             delivered, dropped_pulses);
    end

    if (reranks == 0 || voided_by_pane == 0 || voided_by_promotion == 0 || rank_zeroed == 0) begin
      $fatal(
          1,
          "tb_heavy: a re-rank case was not reached: %0d re-ranks, %0d voided by an advance, %0d by a promotion, %0d jumps of 16",
          reranks, voided_by_pane, voided_by_promotion, rank_zeroed);
    end
    if (hits == 0 || promotions == 0 || refusals == 0 || evictions == 0 || reads == 0 ||
        total_delivered == 0 || delivered == 0) begin
      $fatal(
          1,
          "tb_heavy: a case was not reached: %0d hits, %0d promotions, %0d refused, %0d evictions, %0d reads, %0d records",
          hits, promotions, refusals, evictions, reads, delivered);
    end
    $display(
        "PASS tb_heavy slots %0d: %0d counted, %0d hits, %0d promotions (%0d evictions), %0d refused, %0d reads, %0d records after reset",
        SLOTS, counted_events, hits, promotions, evictions, refusals, reads, delivered);
    $display(
        "PASS tb_heavy re-ranks: %0d applied, %0d voided by an advance, %0d by a promotion, %0d jumps of 16",
        reranks, voided_by_pane, voided_by_promotion, rank_zeroed);
    $finish;
  end

endmodule
