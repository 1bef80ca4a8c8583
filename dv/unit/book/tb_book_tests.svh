// directed tests and the random stream, included in tb_book

localparam bit BID = 1'b0;
localparam bit ASK = 1'b1;

int unsigned used_symbols[$];

// long enough for the engine to finish whatever other sides it has queued
task automatic settle();
  idle(150);
endtask

function automatic void use_symbol(input int unsigned symbol);
  foreach (used_symbols[i]) begin
    if (used_symbols[i] == symbol) return;
  end
  used_symbols.push_back(symbol);
endfunction

function automatic int unsigned live_levels(input int unsigned symbol, input bit side);
  return order_sum[row_of(symbol, side)].num();
endfunction

// every level and the header of each symbol the test touched, plus empty prices around them
task automatic final_sweep();
  int unsigned p;
  foreach (used_symbols[i]) begin
    int unsigned symbol;
    symbol = used_symbols[i];
    read_symbol(symbol);
    for (int side = 0; side < 2; side++) begin
      int unsigned row;
      row = row_of(symbol, side[0]);
      if (order_sum[row].first(p) != 0) begin
        do begin
          read_level(symbol, side[0], p);
          read_level(symbol, side[0], p + 1);
        end while (order_sum[row].next(
            p
        ) != 0);
      end
      if (book_ref[row].first(p) != 0) begin
        do begin read_level(symbol, side[0], p);
            end while (book_ref[row].next(p) != 0);
      end
    end
  end
endtask

task automatic test_replace_beyond();
  int unsigned a;
  int unsigned b;
  int unsigned c;
  int unsigned d;
  int unsigned id;
  use_symbol(1);
  use_symbol(2);

  // bid side settles around 10000, then an order jumps above its window
  add_order(1, BID, 10000, 100, a);
  add_order(1, BID, 10000, 50, b);
  add_order(1, BID, 9990, 70, c);
  add_order(1, BID, 9950, 30, d);
  settle();
  read_far(1, BID, 0, settled_anchor(BID, 10000));
  replace_order(a, 10400, 120);
  read_level(1, BID, 10400);
  read_level(1, BID, 10000);
  settle();
  read_far(1, BID, 0, settled_anchor(BID, 10400));
  read_level(1, BID, 9990);
  read_level(1, BID, 9950);
  read_symbol(1);

  // far below, then the same price with a new quantity
  replace_order(d, 5000, 30);
  read_level(1, BID, 5000);
  read_level(1, BID, 9950);
  replace_order(b, 10000, 80);
  read_level(1, BID, 10000);

  // one order replaced twice in a row while the window is still moving
  replace_order(a, 11000, 5);
  replace_order(a, 9000, 6);
  read_level(1, BID, 11000);
  read_level(1, BID, 9000);
  read_symbol(1);
  settle();
  read_far(1, BID, 0, settled_anchor(BID, 10000));

  // ask side: the best moves below the window
  add_order(2, ASK, 20000, 10, id);
  add_order(2, ASK, 20010, 20, c);
  add_order(2, ASK, 20100, 30, d);
  settle();
  read_far(2, ASK, 0, settled_anchor(ASK, 20000));
  replace_order(id, 19500, 15);
  read_symbol(2);
  settle();
  read_far(2, ASK, 0, settled_anchor(ASK, 19500));
  read_level(2, ASK, 20000);
  read_level(2, ASK, 20010);
  read_level(2, ASK, 20100);
  read_level(2, ASK, 19500);
  reduce_order(c, 20);
  reduce_order(d, 30);
  read_symbol(2);
endtask

// the best walks while events land on both edges of the window and steps run between them
task automatic walk(input int unsigned symbol, input bit side, input int unsigned start,
                    input int unsigned moves);
  int unsigned best;
  int unsigned id;
  int unsigned held [$];
  use_symbol(symbol);
  best = start;
  add_order(symbol, side, best, 10, id);
  held.push_back(id);
  for (int i = 0; i < moves; i++) begin
    int unsigned rim;
    best = side ? best - $urandom_range(4, 1) : best + $urandom_range(4, 1);
    add_order(symbol, side, best, $urandom_range(50, 1), id);
    held.push_back(id);
    // near the guard rim and near the deep rim of a settled window
    rim = side ? best - GUARD + $urandom_range(3, 0) : best + GUARD - $urandom_range(3, 0);
    if ($urandom_range(1, 0) != 0) begin
      rim = side ? best + (WINDOW - 1 - GUARD) + $urandom_range(2, 0) :
          best - (WINDOW - 1 - GUARD) - $urandom_range(2, 0);
    end
    add_order(symbol, side, rim, $urandom_range(50, 1), id);
    held.push_back(id);
    if ($urandom_range(3, 0) == 0) read_level(symbol, side, rim);
    while (live_levels(
        symbol, side
    ) > 24 || held.size() > 40) begin
      int unsigned old;
      old = held.pop_front();
      if (orders.exists(old)) reduce_order(old, 0);
    end
    idle($urandom_range(2, 0));
  end
  settle();
  read_symbol(symbol);
  // a jump far past the window
  best = side ? best - 10000 : best + 10000;
  for (int i = 0; i < 5; i++) begin
    add_order(symbol, side, side ? best + 7 * i : best - 7 * i, 9, id);
    held.push_back(id);
  end
  while (held.size() > 5) begin
    int unsigned old;
    old = held.pop_front();
    if (orders.exists(old)) reduce_order(old, 0);
  end
  read_symbol(symbol);
  settle();
  read_far(symbol, side, 0, settled_anchor(side, best));
endtask

task automatic test_recenter_edge();
  walk(3, BID, 50000, 300);
  walk(4, ASK, 80000, 300);
endtask

task automatic test_overflow_full();
  int unsigned id;
  int unsigned far0;
  int unsigned keep;
  use_symbol(5);
  add_order(5, BID, 100000, 10, keep);
  settle();
  read_far(5, BID, 0, settled_anchor(BID, 100000));

  // 32 levels far below the window fill the overflow row
  add_order(5, BID, 50000, 7, far0);
  for (int k = 1; k < FAR_LEVELS; k++) begin
    add_order(5, BID, 50000 + 3 * k, 7 + k, id);
  end
  read_far(5, BID, 0, settled_anchor(BID, 100000), 1'b1, 1'b1, 50000 + 3 * 31, 38);
  read_far(5, BID, 31, settled_anchor(BID, 100000), 1'b1, 1'b1, 50000, 7);
  read_symbol(5);

  // one more far level finds no room, while the window and known far levels take orders
  add_order(5, BID, 50200, 5, id, 1'b1);
  add_order(5, BID, 99900, 5, id);
  add_order(5, BID, 50003, 5, id);
  add_order(5, BID, 100200, 5, id, 1'b1);
  read_level(5, BID, 50200);
  read_level(5, BID, 100200);
  read_level(5, BID, 50003);
  read_level(5, BID, 99900);
  read_symbol(5);

  // a step that must push the bottom tick out waits for room. The second add makes the
  // first one's plan stale, so a one-tick step tries and is dropped.
  add_order(5, BID, 99809, 4, id);
  add_order(5, BID, 100060, 4, id);
  add_order(5, BID, 100060, 4, id);
  settle();
  read_far(5, BID, 0, settled_anchor(BID, 100000));
  reduce_order(far0, 0);
  settle();
  read_far(5, BID, 0, settled_anchor(BID, 100060));
  read_level(5, BID, 99809);
  read_level(5, BID, 50000);
  read_symbol(5);
endtask

// one step takes the bottom tick out and brings a far level in at the top
task automatic test_swap();
  int unsigned id;
  use_symbol(16);
  add_order(16, BID, 20000, 10, id);
  settle();
  add_order(16, BID, 19809, 11, id);
  add_order(16, BID, 20065, 12, id);
  read_symbol(16);
  settle();
  read_far(16, BID, 0, settled_anchor(BID, 20065), 1'b1, 1'b1, 19809, 11);
  read_level(16, BID, 19809);
  read_level(16, BID, 20065);
  read_level(16, BID, 20000);
endtask

// The longest move of one side: 32 far levels enter and 32 window levels leave in turn,
// each in a step of its own, then a last step reaches the target. Far prices are mirrored
// for the ask side.
task automatic recenter_bound(input int unsigned symbol, input bit side);
  int unsigned id;
  int unsigned anchor;
  int unsigned target;
  longint unsigned start;
  use_symbol(symbol);
  anchor = 99809;
  add_order(symbol, side, mirror(side, 100000), 10, id);
  settle();
  for (int k = 0; k < FAR_LEVELS; k++) begin
    add_order(symbol, side, mirror(side, anchor + 1 + 2 * k), 3, id);
  end
  settle();
  read_far(symbol, side, 0, side ? mirror(side, anchor + WINDOW - 1) : anchor);

  // the far levels arrive back to back, so the first step waits behind them
  target = anchor + 2 * FAR_LEVELS + 63;
  watch_row = row_of(symbol, side);
  watch_target = side ? mirror(side, target + WINDOW - 1) : target;
  watch_steps = 0;
  watch_done = 0;
  watch_on = 1'b1;
  for (int k = 0; k < FAR_LEVELS; k++) begin
    add_order(symbol, side, mirror(side, anchor + WINDOW + 2 * k), 4, id);
  end
  start = cycle;
  idle(1000);
  watch_on = 1'b0;
  if (watch_done == 0) begin
    fail($sformatf("side %0d/%0d never reached its target", symbol, side));
  end else begin
    $display(
        "book_recenter_bound: side %0d/%0d, %0d steps, target reached %0d cycles after the last operation",
        symbol, side, watch_steps, watch_done - start);
  end
  read_far(symbol, side, 0, watch_target);
  read_symbol(symbol);
endtask

function automatic int unsigned mirror(input bit side, input int unsigned price);
  return side ? 300000 - price : price;
endfunction

// With the overflow row full, a move stops where the next tick would push a level out,
// and goes on to the target once an operation finds room and the hysteresis passed.
task automatic test_stop_short();
  int unsigned id;
  int unsigned far0;
  use_symbol(17);
  add_order(17, BID, 200000, 10, id);
  settle();
  read_far(17, BID, 0, 199809);
  add_order(17, BID, 150000, 5, far0);
  for (int k = 1; k < FAR_LEVELS; k++) begin
    add_order(17, BID, 150000 + 3 * k, 5, id);
  end
  add_order(17, BID, 199859, 6, id);
  add_order(17, BID, 200064, 7, id);
  settle();
  read_far(17, BID, 0, 199859);
  read_level(17, BID, 199859);

  // room alone does not restart a move within the hysteresis
  reduce_order(far0, 0);
  settle();
  read_far(17, BID, 0, 199859);
  add_order(17, BID, 200110, 8, id);
  settle();
  read_far(17, BID, 0, settled_anchor(BID, 200110));
  read_far(17, BID, 0, settled_anchor(BID, 200110), 1'b1, 1'b1, 199859, 6);
  read_level(17, BID, 199859);
  read_symbol(17);
endtask

// each cause of a suspect symbol, cleared by a resynchronization
task automatic test_suspect_causes();
  int unsigned id;
  int unsigned bid;
  vq_cause_e causes[4] = '{
      CAUSE_DUP_ORDER,
      CAUSE_FIELD_MISMATCH,
      CAUSE_OVER_RESTING,
      CAUSE_TABLE_FULL
  };
  for (int c = 0; c < 4; c++) begin
    use_symbol(20 + c);
    add_order(20 + c, BID, 500, 5, id);
    reject(20 + c, causes[c]);
    read_symbol(20 + c);
    resync(20 + c);
    read_symbol(20 + c);
    add_order(20 + c, BID, 500, 5, id);
  end

  // a level that finds no room
  use_symbol(24);
  add_order(24, BID, 100000, 1, id);
  settle();
  for (int k = 0; k < FAR_LEVELS; k++) add_order(24, BID, 90000 + k, 1, id);
  add_order(24, BID, 80000, 1, id, 1'b1);
  read_symbol(24);
  resync(24);
  read_symbol(24);
  read_level(24, BID, 90000);
  add_order(24, BID, 80000, 1, id);
  read_symbol(24);

  // an aggregate past 2^32 - 1
  use_symbol(25);
  add_order(25, ASK, 700, 64'hFFFF_FFFF, id);
  add_order(25, ASK, 700, 1, id);
  read_symbol(25);
  resync(25);
  read_symbol(25);
  read_level(25, ASK, 700);

  // crossed past the grace, then resynchronized while still crossed in the model's view
  use_symbol(26);
  now_ns = 10000;
  add_order(26, BID, 300, 5, bid);
  add_order(26, ASK, 290, 5, id);
  now_ns = 11000;
  add_order(26, ASK, 295, 5, id);
  read_symbol(26);
  resync(26);
  read_symbol(26);
  now_ns = 11100;
  add_order(26, BID, 280, 5, id);
  add_order(26, ASK, 285, 5, id);
  read_symbol(26);
endtask

task automatic test_crossed();
  int unsigned lost;
  int unsigned id;
  int unsigned ask;
  use_symbol(6);
  use_symbol(7);
  use_symbol(8);
  use_symbol(9);

  // the cancel of the bid at 100 never arrives, an ask at 99 crosses it
  now_ns = 1000;
  add_order(6, BID, 100, 10, lost);
  now_ns = 1010;
  add_order(6, ASK, 102, 10, id);
  now_ns = 2000;
  add_order(6, ASK, 99, 10, id);
  read_symbol(6);
  now_ns = 2300;
  add_order(6, ASK, 105, 10, id);
  now_ns = 2500;
  add_order(6, ASK, 106, 10, id);
  now_ns = 2600;
  reject(6, CAUSE_UNKNOWN_ORDER);
  read_symbol(6);
  add_order(6, ASK, 107, 10, id);
  read_symbol(6);
  add_order(6, ASK, 108, 10, id);

  // crossed within the grace, uncrossed, crossed again later
  now_ns = 3000;
  add_order(7, BID, 100, 10, id);
  add_order(7, ASK, 99, 10, ask);
  now_ns = 3200;
  reduce_order(ask, 0);
  now_ns = 4000;
  add_order(7, ASK, 98, 10, id);
  now_ns = 4400;
  add_order(7, BID, 90, 10, id);
  now_ns = 4600;
  add_order(7, BID, 91, 10, id);
  read_symbol(7);

  // a replace that leaves the book crossed keeps the first crossing time
  now_ns = 5000;
  add_order(8, BID, 100, 10, id);
  add_order(8, ASK, 99, 10, ask);
  now_ns = 5600;
  replace_order(ask, 98, 10);
  read_symbol(8);

  // an epoch slot switches the grace for itself and later slots, not for the slot ahead.
  // The pending set stays put until the epoch has passed, as a commit does.
  now_ns = 6000;
  add_order(9, BID, 100, 10, id);
  add_order(9, ASK, 100, 10, id);
  now_ns = 6200;
  add_order(9, BID, 79, 10, id);
  cfg_pending.cross_grace_ns = 100;
  grace_active = 100;
  add_order(9, BID, 80, 10, id, 1'b0, 1'b1);
  read_symbol(9);
  idle(LATENCY);
  cfg_pending.cross_grace_ns = 500;
  grace_active = 500;
  add_order(9, BID, 81, 10, id, 1'b0, 1'b1);
  idle(LATENCY);
  now_ns = 7000;
endtask

task automatic test_back_to_back();
  int unsigned id;
  int unsigned ids[$];
  use_symbol(10);

  // one window level
  add_order(10, BID, 1000, 5, id);
  ids.push_back(id);
  for (int i = 0; i < 4; i++) begin
    add_order(10, BID, 1000, 6 + i, id);
    ids.push_back(id);
  end
  reduce_order(ids[1], 2, MSG_PARTIAL);
  reduce_order(ids[1], 0);
  reduce_order(ids[2], 3, MSG_EXECUTE);
  add_order(10, BID, 1000, 1, id);
  read_level(10, BID, 1000);
  settle();

  // one far level, created, grown, drained and created again
  add_order(10, BID, 500, 3, id);
  add_order(10, BID, 500, 4, ids[0]);
  reduce_order(id, 0);
  reduce_order(ids[0], 0);
  add_order(10, BID, 500, 8, id);
  read_level(10, BID, 500);

  // one overflow row, different levels in consecutive slots
  add_order(10, BID, 400, 1, ids[1]);
  add_order(10, BID, 410, 2, ids[2]);
  add_order(10, BID, 420, 3, ids[3]);
  add_order(10, BID, 405, 4, ids[4]);
  reduce_order(ids[2], 0);
  add_order(10, BID, 415, 5, id);
  read_level(10, BID, 400);
  read_level(10, BID, 410);
  read_level(10, BID, 415);
  read_level(10, BID, 405);

  // window and overflow of one side, then both sides, in consecutive slots
  add_order(10, BID, 990, 1, id);
  add_order(10, BID, 430, 1, id);
  add_order(10, BID, 991, 1, id);
  add_order(10, ASK, 1100, 1, id);
  add_order(10, BID, 992, 1, id);
  add_order(10, ASK, 1101, 1, id);
  add_order(10, ASK, 2000, 1, id);
  read_symbol(10);
  read_level(10, ASK, 2000);

  // resync next to operations on the symbol
  add_order(10, ASK, 1102, 1, id);
  resync(10);
  add_order(10, ASK, 1103, 1, id);
  read_level(10, ASK, 1102);
  read_level(10, ASK, 1103);
  read_symbol(10);
  resync(10);
  read_level(10, ASK, 1103);
  read_symbol(10);
endtask

task automatic test_limits();
  int unsigned id;
  use_symbol(11);
  use_symbol(12);
  use_symbol(13);
  use_symbol(14);

  // window level and far level above 2^32 - 1
  add_order(11, BID, 2000, 64'hFFFF_FFF0, id);
  add_order(11, BID, 2000, 32'h20, id);
  read_level(11, BID, 2000);
  add_order(12, ASK, 3000, 1, id);
  settle();
  add_order(12, ASK, 9000, 64'hFFFF_FFFF, id);
  add_order(12, ASK, 9000, 1, id);
  read_level(12, ASK, 9000);
  read_symbol(12);

  // prices at both ends of the range
  add_order(14, BID, 32'hFFFF_FFFF, 2, id);
  add_order(14, ASK, 0, 2, id);
  add_order(14, ASK, 5, 2, id);
  settle();
  read_far(14, BID, 0, settled_anchor(BID, 32'hFFFF_FFFF));
  read_far(14, ASK, 0, settled_anchor(ASK, 0));
  add_order(14, BID, 32'hFFFF_FF10, 2, id);
  add_order(14, BID, 32'hFFFF_FFFE, 2, id);
  read_level(14, BID, 32'hFFFF_FF10);
  read_level(14, BID, 32'hFFFF_FFFE);
  read_symbol(14);

  // reject causes that do and do not mark the symbol
  reject(13, CAUSE_UNKNOWN_ORDER);
  reject(13, CAUSE_STALE_ORDER);
  reject(13, CAUSE_CRC);
  read_symbol(13);
  reject(13, CAUSE_FIELD_MISMATCH);
  reject(13, CAUSE_OVER_RESTING);
  reject(13, CAUSE_TABLE_FULL);
  reject(12, CAUSE_DUP_ORDER);
  reject(SYMBOLS + 3, CAUSE_SYMBOL_RANGE);
  heartbeat();
  read_symbol(13);

  // commands outside the symbol range answer with zero
  read_level(SYMBOLS, BID, 5);
  read_symbol(SYMBOLS + 1);
  resync(SYMBOLS);
  resync(13);
  read_symbol(13);
endtask

task automatic test_resync();
  int unsigned id;
  use_symbol(15);
  add_order(15, BID, 7000, 3, id);
  add_order(15, BID, 6000, 3, id);
  add_order(15, ASK, 7100, 3, id);
  add_order(15, ASK, 9100, 3, id);
  reject(15, CAUSE_DUP_ORDER);
  read_symbol(15);
  resync(15);
  read_symbol(15);
  read_level(15, BID, 7000);
  read_level(15, BID, 6000);
  read_level(15, ASK, 7100);
  read_level(15, ASK, 9100);
  add_order(15, ASK, 7100, 4, id);
  add_order(15, BID, 100, 4, id);
  read_level(15, ASK, 7100);
  read_symbol(15);
endtask

// traffic, then a core reset in the middle of it
task automatic test_reset();
  int unsigned touched[$];
  random_run(400, 4);
  touched = used_symbols;
  core_reset();
  // the first slot after initialization is an operation
  begin
    int unsigned id;
    add_order(touched[0], BID, 777, 3, id);
  end
  foreach (touched[i]) read_symbol(touched[i]);
  read_level(touched[0], BID, 777);
endtask

// Subtracts whose level plus quantity would carry past 32 bits: a cancel, an execute, the
// first half of a replace and a partial cancel, each after its add and back to back, in
// the window and in the overflow. None of them is an aggregate overflow.
task automatic subtract_carry(input int unsigned symbol, input bit side);
  int unsigned near;
  int unsigned other;
  int unsigned far;
  int unsigned id;
  int unsigned first;
  use_symbol(symbol);
  near  = side ? 5010 : 4990;
  other = side ? 5020 : 4980;
  far   = side ? 9000 : 1000;
  add_order(symbol, side, 5000, 1, id);
  settle();

  // level from the ram, then back to back
  add_order(symbol, side, near, 64'h8000_0000, id);
  idle(8);
  reduce_order(id, 0);
  add_order(symbol, side, near, 64'h8000_0000, id);
  reduce_order(id, 64'h8000_0000, MSG_EXECUTE);
  add_order(symbol, side, near, 64'h8000_0000, id);
  replace_order(id, other, 5);
  read_level(symbol, side, near);
  read_level(symbol, side, other);
  reduce_order(id, 0);

  add_order(symbol, side, near, 64'hFFFF_FFF0, id);
  reduce_order(id, 64'h10, MSG_PARTIAL);
  read_level(symbol, side, near);
  reduce_order(id, 0);

  add_order(symbol, side, near, 64'h7FFF_FFFF, first);
  add_order(symbol, side, near, 64'h4000_0001, id);
  reduce_order(id, 0);
  read_level(symbol, side, near);
  reduce_order(first, 0);

  // a far level
  add_order(symbol, side, far, 64'h8000_0000, id);
  reduce_order(id, 0);
  add_order(symbol, side, far, 64'hFFFF_FFF0, id);
  reduce_order(id, 64'h10, MSG_PARTIAL);
  read_level(symbol, side, far);
  read_symbol(symbol);
endtask

task automatic run_directed();
  test_replace_beyond();
  test_recenter_edge();
  test_overflow_full();
  test_swap();
  test_crossed();
  test_back_to_back();
  test_limits();
  test_resync();
  test_stop_short();
  test_suspect_causes();
  subtract_carry(27, BID);
  subtract_carry(28, ASK);
  settle();
  recenter_bound(18, BID);
  recenter_bound(19, ASK);
  final_sweep();
  drain();
  test_reset();
  final_sweep();
endtask

// random stream, a market per symbol with drifting mid, far levels, crossings and jumps
longint unsigned mid[int unsigned];
int unsigned check_q[$][3];
bit crossing_price;
int unsigned level_cap = FAR_LEVELS;
int unsigned crossing_ids[$];

function automatic int unsigned clamp_price(input longint signed price);
  if (price < 0) return 0;
  if (price > longint'(AGG_MAX)) return 32'hFFFF_FFFF;
  return 32'(price);
endfunction

function automatic int unsigned new_price(input int unsigned symbol, input bit side);
  longint signed spread;
  int unsigned   pick;
  pick = $urandom_range(99, 0);
  if (pick < 70) spread = $urandom_range(40, 0);
  else if (pick < 92) spread = $urandom_range(300, 40);
  else spread = $urandom_range(900, 300);
  // a few orders cross the mid and the other side, and most are soon gone again
  crossing_price = $urandom_range(99, 0) < 3;
  if (crossing_price) spread = -longint'($urandom_range(5, 0));
  if (side) return clamp_price(longint'(mid[symbol]) + spread);
  return clamp_price(longint'(mid[symbol]) - 1 - spread);
endfunction

// the side keeps at most level_cap levels; with the default of 32 no far level can lack room
function automatic int unsigned capped_price(input int unsigned symbol, input bit side,
                                             input int unsigned price);
  int unsigned row;
  int unsigned k;
  int unsigned p;
  row = row_of(symbol, side);
  if (order_sum[row].exists(price) || order_sum[row].num() < level_cap) return price;
  k = $urandom_range(order_sum[row].num() - 1, 0);
  void'(order_sum[row].first(p));
  repeat (k) void'(order_sum[row].next(p));
  return p;
endfunction

function automatic int unsigned pick_order(input int unsigned symbol);
  int unsigned candidates[$];
  foreach (live_ids[i]) begin
    if (orders[live_ids[i]].symbol == symbol) candidates.push_back(live_ids[i]);
  end
  if (candidates.size() == 0) return 0;
  return candidates[$urandom_range(candidates.size()-1, 0)];
endfunction

task automatic queue_check(input int unsigned symbol, input bit side, input int unsigned price);
  check_q.push_back('{symbol, side, price});
endtask

// a new level on a side that already holds 32 may find no room
function automatic bit new_level_at_risk(input int unsigned symbol, input bit side,
                                         input int unsigned price);
  int unsigned row;
  row = row_of(symbol, side);
  return !book_ref[row].exists(price) && (book_ref[row].num() >= FAR_LEVELS);
endfunction

// The new price of a replace must not risk a new level either, judged on the side as the
// first half of the replace leaves it; the order's own level may already be gone.
function automatic int unsigned replace_price(input order_t o, input int unsigned price);
  int unsigned row;
  int unsigned left[$];
  int unsigned p;
  row = row_of(o.symbol, o.side);
  foreach (book_ref[row][q]) begin
    if (q != o.price || book_ref[row][q] > o.qty) left.push_back(q);
  end
  if (price inside {left} || left.size() < FAR_LEVELS) return price;
  p = left[$urandom_range(left.size()-1, 0)];
  return p;
endfunction

task automatic random_event(input int unsigned symbol);
  int unsigned pick;
  int unsigned id;
  bit side;
  int unsigned price;
  order_t o;
  bit risky;
  now_ns += $urandom_range(40, 0);
  if ($urandom_range(9, 0) == 0) begin
    mid[symbol] = clamp_price(longint'(mid[symbol]) + $urandom_range(6, 0) - 3);
  end
  if ($urandom_range(999, 0) < 3) begin
    mid[symbol] = ($urandom_range(1, 0) != 0) ? mid[symbol] + 3000 : mid[symbol] - 3000;
    if (mid[symbol] < 400 || mid[symbol] > 64'hFFFF_F000) mid[symbol] = 500_000;
    // orders left on the wrong side of the new mid go soon
    foreach (live_ids[i]) begin
      o = orders[live_ids[i]];
      if (o.symbol == symbol && (o.side ? o.price <= mid[symbol] : o.price >= mid[symbol])) begin
        crossing_ids.push_back(live_ids[i]);
      end
    end
  end
  // most crossing orders are cancelled within a few events, some outlive the grace
  if (crossing_ids.size() != 0 && $urandom_range(1, 0) == 0) begin
    id = crossing_ids.pop_front();
    if (orders.exists(id) && $urandom_range(9, 0) != 0) begin
      o = orders[id];
      reduce_order(id, 0);
      queue_check(o.symbol, o.side, o.price);
      return;
    end
  end
  id   = pick_order(symbol);
  pick = (id == 0) ? 0 : $urandom_range(99, 0);
  if (pick < 45) begin
    side  = 1'($urandom);
    price = capped_price(symbol, side, new_price(symbol, side));
    risky = new_level_at_risk(symbol, side, price);
    // a burst on one level in consecutive slots
    if (!risky && $urandom_range(19, 0) == 0) begin
      repeat ($urandom_range(5, 2)) add_order(symbol, side, price, $urandom_range(300, 1), id);
      reduce_order(id, $urandom_range(3, 1), MSG_PARTIAL);
    end
    add_order(symbol, side, price, $urandom_range(500, 1), id, 1'b0, 1'b0, risky);
    if (crossing_price) crossing_ids.push_back(id);
    queue_check(symbol, side, price);
  end else if (pick < 70) begin
    o = orders[id];
    reduce_order(id, 0);
    queue_check(symbol, o.side, o.price);
  end else if (pick < 85) begin
    o = orders[id];
    reduce_order(id, $urandom_range(40, 1), ($urandom_range(1, 0
                 ) != 0) ? MSG_PARTIAL : MSG_EXECUTE);
    queue_check(symbol, o.side, o.price);
  end else begin
    o = orders[id];
    price = capped_price(symbol, o.side, new_price(symbol, o.side));
    price = replace_price(o, price);
    replace_order(id, price, $urandom_range(500, 1));
    queue_check(symbol, o.side, o.price);
    queue_check(symbol, o.side, price);
  end
endtask

task automatic random_run(input int unsigned slots, input int unsigned hot);
  int unsigned market[$];
  longint unsigned start_cycle;
  // a hot set that includes the first and last symbol
  market.push_back(0);
  if (hot > 1) market.push_back(SYMBOLS - 1);
  while (market.size() < hot) begin
    int unsigned s;
    s = $urandom_range(SYMBOLS - 1, 0);
    if (!(s inside {market})) market.push_back(s);
  end
  foreach (market[i]) begin
    int unsigned pick;
    use_symbol(market[i]);
    pick = $urandom_range(9, 0);
    if (pick == 0) mid[market[i]] = 150;
    else if (pick == 1) mid[market[i]] = 64'hFFFF_FF80;
    else mid[market[i]] = $urandom_range(4_000_000, 10_000);
  end
  start_cycle = cycle;
  while (cycle - start_cycle < slots) begin
    int unsigned pick;
    int unsigned symbol;
    pick   = $urandom_range(999, 0);
    symbol = market[$urandom_range(market.size()-1, 0)];
    if (pick < 120 && check_q.size() != 0) begin
      int unsigned entry[3];
      entry = check_q.pop_front();
      read_level(entry[0], entry[1][0], entry[2]);
    end else if (pick < 150) begin
      read_symbol(symbol);
    end else if (pick < 170) begin
      reject(symbol, vq_cause_e'($urandom_range(16, 9)));
    end else if (pick < 180) begin
      heartbeat();
    end else if (pick < 182) begin
      resync(symbol);
    end else if (pick < 600) begin
      random_event(symbol);
    end else begin
      idle(1);
    end
  end
  while (check_q.size() != 0) begin
    int unsigned entry[3];
    entry = check_q.pop_front();
    read_level(entry[0], entry[1][0], entry[2]);
  end
endtask
