const
  -- sizes; make model also runs two sessions on one symbol
  SESSIONS: 1;
  SYMBOLS: 2;
  LAST_SEQ: 3;
  PORT_DEPTH: 2;
  MAX_QTY: 2;
  REPLAYS: 1;
  HEARTBEATS: 1;
  START_WITH_COPIES: true;

type
  session_t: scalarset(SESSIONS);
  symbol_t: scalarset(SYMBOLS);
  seq_t: 0..LAST_SEQ + 1;
  number_t: 1..LAST_SEQ;
  start_t: 1..LAST_SEQ + 1;
  qty_t: 1..MAX_QTY;
  port_t: 0..1;
  fill_t: 0..PORT_DEPTH;
  budget_t: 0..REPLAYS;
  beats_t: 0..HEARTBEATS;

  kind_t: enum { ADD, CANCEL, PARTIAL, REPLACE, EXECUTE, JUNK };
  state_t: enum { UNSYNC, IN_SEQ, GAP_OPEN };

  msg_t: record
    kind: kind_t;
    symbol: symbol_t;
    qty: qty_t;
  end;

  wire_t: record
    session: session_t;
    seq: seq_t;
    heartbeat: boolean;
    retrans: boolean;
  end;

  order_t: record
    live: boolean;
    symbol: symbol_t;
    qty: qty_t;
  end;

  -- a numbered message and the exchange's order after it
  log_t: record
    msg: msg_t;
    after: order_t;
  end;

  port_fifo_t: record
    count: fill_t;
    entry: array [0..PORT_DEPTH - 1] of wire_t;
  end;

var
  -- exchange
  next_seq: array [session_t] of seq_t;
  log: array [session_t] of array [number_t] of log_t;
  exch_order: array [session_t] of order_t;
  replays_left: budget_t;
  beats_left: beats_t;

  -- network
  port: array [port_t] of port_fifo_t;

  -- block
  state: array [session_t] of state_t;
  expected: array [session_t] of seq_t;
  row: array [session_t] of array [symbol_t] of boolean;
  quarantined: array [symbol_t] of boolean;
  suspect: array [symbol_t] of boolean;
  order: array [session_t] of order_t;

  -- checker only
  consumed: array [session_t] of seq_t;
  seen: array [session_t] of array [number_t] of boolean;

-- helpers

procedure clear_order(var o: order_t);
begin
  o.live := false;
  undefine o.symbol;
  undefine o.qty;
end;

procedure push(p: port_t; w: wire_t);
begin
  if port[p].count < PORT_DEPTH then
    port[p].entry[port[p].count] := w;
    port[p].count := port[p].count + 1;
  end;
end;

procedure pop(p: port_t);
begin
  for i: 0..PORT_DEPTH - 1 do
    if i + 1 < port[p].count then
      port[p].entry[i] := port[p].entry[i + 1];
    end;
  end;
  port[p].count := port[p].count - 1;
  undefine port[p].entry[port[p].count];
end;

function in_flight(s: session_t): boolean;
begin
  for p: port_t do
    for i: 0..PORT_DEPTH - 1 do
      if i < port[p].count & port[p].entry[i].session = s then
        return true;
      end;
    end;
  end;
  return false;
end;

-- a copy of a message that the block has applied, still in a port
function stale_copy(s: session_t): boolean;
begin
  for p: port_t do
    for i: 0..PORT_DEPTH - 1 do
      if i < port[p].count & port[p].entry[i].session = s & !port[p].entry[i].heartbeat
         & !port[p].entry[i].retrans & port[p].entry[i].seq <= consumed[s] then
        return true;
      end;
    end;
  end;
  return false;
end;

function flagged(x: symbol_t): boolean;
begin
  return quarantined[x] | suspect[x];
end;

function held_at_exchange(s: session_t): boolean;
begin
  if consumed[s] = 0 then
    return false;
  end;
  alias o: log[s][consumed[s]].after do
    return o.live & o.symbol = order[s].symbol & o.qty = order[s].qty;
  end;
end;

function in_port(s: session_t; n: seq_t): boolean;
begin
  for p: port_t do
    for i: 0..PORT_DEPTH - 1 do
      if i < port[p].count & port[p].entry[i].session = s
         & port[p].entry[i].seq = n & !port[p].entry[i].heartbeat then
        return true;
      end;
    end;
  end;
  return false;
end;

-- forget what no rule or invariant can read again, so that equal futures
-- share one state
procedure collect();
begin
  for s: session_t do
    for n: number_t do
      if n < next_seq[s] & n != consumed[s] & replays_left = 0 & !in_port(s, n) then
        undefine log[s][n];
      end;
      if n < expected[s] then
        seen[s][n] := false;
      end;
    end;
  end;
end;

-- order table and book, for a message that passed the sequencer
procedure apply(s: session_t; m: msg_t);
begin
  alias o: order[s] do
    if m.kind = ADD then
      if o.live then
        assert flagged(o.symbol) "add of an order the block holds";
        suspect[m.symbol] := true;
      else
        o.live := true;
        o.symbol := m.symbol;
        o.qty := m.qty;
      end;
    elsif !o.live then
      -- unknown order: rejected, book unchanged
    elsif o.symbol != m.symbol then
      assert flagged(o.symbol) | flagged(m.symbol) "order field mismatch";
      suspect[m.symbol] := true;
    else
      switch m.kind
      case CANCEL:
        clear_order(o);
      case PARTIAL, EXECUTE:
        if m.qty > o.qty then
          assert flagged(o.symbol) "quantity above the resting quantity";
          suspect[o.symbol] := true;
        elsif m.qty = o.qty then
          clear_order(o);
        else
          o.qty := o.qty - m.qty;
        end;
      case REPLACE:
        o.qty := m.qty;
      end;
    end;
  end;
end;

-- sequencer, one message from the head of a port
procedure sequence(w: wire_t);
var
  s: session_t;
  gap: boolean;
  numbered: boolean;
begin
  s := w.session;
  gap := false;
  numbered := !w.heartbeat;

  if state[s] = UNSYNC then
    -- a retransmission never synchronizes a session: rejected as a replay
    if w.retrans then
      return;
    end;
    state[s] := IN_SEQ;
  elsif w.seq < expected[s] then
    return;
  elsif w.seq > expected[s] then
    gap := true;
    -- a gap needs a number that the block never took
    assert exists n: number_t do
      n >= expected[s] & n < w.seq & !seen[s][n]
    end "gap without a missing message";
    state[s] := GAP_OPEN;
    for x: symbol_t do
      if row[s][x] then
        quarantined[x] := true;
      end;
    end;
  end;

  if numbered then
    expected[s] := w.seq + 1;
    seen[s][w.seq] := true;
    assert w.seq > consumed[s] "message applied out of order";
    consumed[s] := w.seq;
    alias m: log[s][w.seq].msg do
      if m.kind != JUNK then
        row[s][m.symbol] := true;
        if state[s] = GAP_OPEN then
          quarantined[m.symbol] := true;
        end;
        apply(s, m);
      end;
    end;
  else
    expected[s] := w.seq;
  end;
end;

-- exchange: one new numbered message, sent on each port or lost there

ruleset s: session_t; x: symbol_t; q: qty_t; k: kind_t; copy0: boolean; copy1: boolean do
  rule "exchange sends"
    next_seq[s] <= LAST_SEQ
    & (k = ADD | k = JUNK | exch_order[s].live)
    & (k != ADD | !exch_order[s].live)
    & (k != PARTIAL | q < exch_order[s].qty)
    & (k != EXECUTE | q <= exch_order[s].qty)
    & (k = ADD | k = REPLACE | k = PARTIAL | k = EXECUTE | q = 1)
    & (k = ADD | (k = JUNK & x = x) | x = exch_order[s].symbol)
  ==>
  var m: msg_t; w: wire_t;
  begin
    m.kind := k;
    m.qty := q;
    if k = ADD then
      m.symbol := x;
    elsif k = JUNK then
      m.symbol := x;
    else
      m.symbol := exch_order[s].symbol;
    end;
    log[s][next_seq[s]].msg := m;

    switch k
    case ADD:
      exch_order[s].live := true;
      exch_order[s].symbol := x;
      exch_order[s].qty := q;
    case CANCEL:
      clear_order(exch_order[s]);
    case PARTIAL, EXECUTE:
      if q = exch_order[s].qty then
        clear_order(exch_order[s]);
      else
        exch_order[s].qty := exch_order[s].qty - q;
      end;
    case REPLACE:
      exch_order[s].qty := q;
    case JUNK:
    end;

    log[s][next_seq[s]].after := exch_order[s];

    w.session := s;
    w.seq := next_seq[s];
    w.heartbeat := false;
    w.retrans := false;
    if copy0 then push(0, w); end;
    if copy1 then push(1, w); end;
    next_seq[s] := next_seq[s] + 1;
    collect();
  end;
end;

ruleset s: session_t; copy0: boolean; copy1: boolean do
  rule "exchange heartbeat"
    next_seq[s] > 1 & beats_left > 0
  ==>
  var w: wire_t;
  begin
    w.session := s;
    w.seq := next_seq[s];
    w.heartbeat := true;
    w.retrans := false;
    if copy0 then push(0, w); end;
    if copy1 then push(1, w); end;
    beats_left := beats_left - 1;
  end;
end;

ruleset s: session_t; n: number_t; p: port_t do
  rule "exchange replays"
    replays_left > 0 & n < next_seq[s] & port[p].count < PORT_DEPTH
  ==>
  var w: wire_t;
  begin
    w.session := s;
    w.seq := n;
    w.heartbeat := false;
    w.retrans := true;
    push(p, w);
    replays_left := replays_left - 1;
    collect();
  end;
end;

-- merge: the head of either port enters the sequencer

ruleset p: port_t do
  rule "merge takes a message"
    port[p].count > 0
  ==>
  var w: wire_t;
  begin
    w := port[p].entry[0];
    pop(p);
    sequence(w);
    collect();
  end;
end;

-- software

procedure quarantine_row(s: session_t);
begin
  -- a loss just before the resync would otherwise never show as a gap
  if state[s] = IN_SEQ then
    for x: symbol_t do
      if row[s][x] then
        quarantined[x] := true;
      end;
    end;
  end;
  for x: symbol_t do
    row[s][x] := false;
  end;
end;

-- without the start flag, only while no copy of the session is in a port
ruleset s: session_t do
  rule "session resync"
    state[s] != UNSYNC & !in_flight(s)
  ==>
  begin
    quarantine_row(s);
    state[s] := UNSYNC;
    expected[s] := 0;
  end;
end;

-- with the start flag, at any time; the start number is the lowest one that
-- software may give, one above the last applied number, or the exchange's
-- next number
ruleset s: session_t; n: start_t do
  rule "session resync with a start number"
    n > consumed[s] & (n = consumed[s] + 1 | n = next_seq[s])
    & (START_WITH_COPIES | !in_flight(s))
  ==>
  begin
    cover "start resync with an applied copy in a port" stale_copy(s);
    cover "start resync of a gap-open session" state[s] = GAP_OPEN;
    cover "start resync of an unsynchronized session" state[s] = UNSYNC;
    quarantine_row(s);
    state[s] := IN_SEQ;
    expected[s] := n;
    collect();
  end;
end;

ruleset x: symbol_t do
  rule "symbol resync"
    quarantined[x] | suspect[x]
  ==>
  begin
    quarantined[x] := false;
    suspect[x] := false;
    for s: session_t do
      if order[s].live & order[s].symbol = x then
        clear_order(order[s]);
      end;
    end;
  end;
end;

-- the feed has ended and the ports have drained
rule "idle"
  forall s: session_t do next_seq[s] = LAST_SEQ + 1 end
  & port[0].count = 0 & port[1].count = 0
==>
begin
end;

startstate "reset"
begin
  for s: session_t do
    next_seq[s] := 1;
    for n: number_t do
      undefine log[s][n];
      seen[s][n] := false;
    end;
    clear_order(exch_order[s]);
    state[s] := UNSYNC;
    expected[s] := 0;
    for x: symbol_t do
      row[s][x] := false;
    end;
    clear_order(order[s]);
    consumed[s] := 0;
  end;
  for x: symbol_t do
    quarantined[x] := false;
    suspect[x] := false;
  end;
  for p: port_t do
    port[p].count := 0;
    for i: 0..PORT_DEPTH - 1 do
      undefine port[p].entry[i];
    end;
  end;
  replays_left := REPLAYS;
  beats_left := HEARTBEATS;
end;

-- no phantom orders: an order that the block holds on a symbol that is
-- neither quarantined nor suspect is live at the exchange, as of the last
-- message that the session consumed, with the same symbol and quantity
invariant "no phantom order"
  forall s: session_t do
    (order[s].live & !flagged(order[s].symbol)) -> held_at_exchange(s)
  end;

-- a row covers every symbol on which the session holds an order that no
-- quarantine covers
invariant "row covers live orders"
  forall s: session_t do
    (order[s].live & !quarantined[order[s].symbol]) -> row[s][order[s].symbol]
  end;

invariant "gap-open quarantines its row"
  forall s: session_t do
    state[s] = GAP_OPEN ->
      forall x: symbol_t do
        (row[s][x] & !quarantined[x]) -> !(order[s].live & order[s].symbol = x)
      end
  end;

-- every session can be brought back to a clean state
liveness "recoverable"
  forall s: session_t do state[s] != GAP_OPEN end
  & forall x: symbol_t do !quarantined[x] & !suspect[x] end;
