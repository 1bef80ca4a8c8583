const
  -- sizes
  SESSIONS: 2;
  SYMBOLS: 2;
  TOP_SEQ: 1;

type
  session_t: scalarset(SESSIONS);
  symbol_t: scalarset(SYMBOLS);
  seq_t: 0..TOP_SEQ;
  expected_t: 0..TOP_SEQ + 1;

  kind_t: enum { EMPTY, EVENT, SESSION_RESYNC, SYMBOL_RESYNC };
  state_t: enum { UNSYNC, IN_SEQ, GAP_OPEN };
  cause_t: enum { NONE, LATE, DUPLICATE, REPLAY };

  record_t: record
    state: state_t;
    expected: expected_t;
  end;

  row_t: array [symbol_t] of boolean;

  -- what the slot must carry out of the sequencer
  result_t: record
    cause: cause_t;
    gap: boolean;
    quarantined: boolean;
  end;

  slot_t: record
    kind: kind_t;
    session: session_t;
    symbol: symbol_t;
    seq: seq_t;
    heartbeat: boolean;
    retrans: boolean;
    late: boolean;
    -- pipeline values
    rec: record_t;
    gap_open: boolean;
    resync_in_seq: boolean;
    result: result_t;
    -- the reference's answer
    expect: result_t;
  end;

var
  -- pipeline
  stage2: slot_t;
  stage3: slot_t;
  records: array [session_t] of record_t;
  map: array [session_t] of row_t;
  map_read: row_t;
  last_write_valid: boolean;
  last_write_session: session_t;
  last_write_row: row_t;
  quarantine: row_t;

  -- reference, applied in slot order as each slot enters
  ref_records: array [session_t] of record_t;
  ref_map: array [session_t] of row_t;
  ref_quarantine: row_t;

procedure clear_slot(var s: slot_t);
begin
  undefine s;
  s.kind := EMPTY;
end;

function is_event(s: slot_t): boolean;
begin
  return s.kind = EVENT;
end;

-- the sequence rules on one record; returns the cause and updates r
procedure rules(var r: record_t; seq: seq_t; heartbeat: boolean; retrans: boolean;
                var cause: cause_t; var gap: boolean);
begin
  gap := false;
  cause := NONE;
  if r.state = UNSYNC & retrans then
    cause := REPLAY;
    return;
  elsif r.state = UNSYNC then
    r.state := IN_SEQ;
  elsif seq < r.expected then
    if retrans then
      cause := REPLAY;
    else
      cause := DUPLICATE;
    end;
    return;
  elsif seq > r.expected then
    gap := true;
    r.state := GAP_OPEN;
  end;
  if heartbeat then
    r.expected := seq;
  else
    r.expected := seq + 1;
  end;
end;

-- reference: the whole slot at once
procedure reference(var s: slot_t);
var
  cause: cause_t;
  gap: boolean;
  passes: boolean;
begin
  s.expect.cause := NONE;
  s.expect.gap := false;
  s.expect.quarantined := false;
  switch s.kind
  case EVENT:
    rules(ref_records[s.session], s.seq, s.heartbeat, s.retrans, cause, gap);
    s.expect.gap := gap;
    if cause = NONE & s.late then
      cause := LATE;
    end;
    s.expect.cause := cause;
    passes := cause = NONE & !s.heartbeat;
    if passes then
      ref_map[s.session][s.symbol] := true;
    end;
    if gap then
      for x: symbol_t do
        if ref_map[s.session][x] then ref_quarantine[x] := true; end;
      end;
    end;
    if passes & ref_records[s.session].state = GAP_OPEN then
      ref_quarantine[s.symbol] := true;
    end;
    if !s.heartbeat then
      s.expect.quarantined := ref_quarantine[s.symbol];
    end;
  case SESSION_RESYNC:
    if ref_records[s.session].state = IN_SEQ then
      for x: symbol_t do
        if ref_map[s.session][x] then ref_quarantine[x] := true; end;
      end;
    end;
    ref_records[s.session].state := UNSYNC;
    ref_records[s.session].expected := 0;
    for x: symbol_t do ref_map[s.session][x] := false; end;
  case SYMBOL_RESYNC:
    ref_quarantine[s.symbol] := false;
  end;
end;

-- stage 2: sequence rules on the record read in stage 1
procedure decide(var s: slot_t; var next: record_t; var write: boolean);
var
  cause: cause_t;
  gap: boolean;
begin
  write := false;
  undefine next;
  switch s.kind
  case EVENT:
    next := s.rec;
    rules(next, s.seq, s.heartbeat, s.retrans, cause, gap);
    write := true;
    s.result.gap := gap;
    if cause = NONE & s.late then
      cause := LATE;
    end;
    s.result.cause := cause;
    s.gap_open := next.state = GAP_OPEN;
  case SESSION_RESYNC:
    s.resync_in_seq := s.rec.state = IN_SEQ;
    next.state := UNSYNC;
    next.expected := 0;
    write := true;
  end;
end;

-- one clock: the environment offers slot n to stage 1
procedure clock(n: slot_t);
var
  next: record_t;
  write: boolean;
  row: row_t;
  passes: boolean;
  new_slot: slot_t;
  read_address: session_t;
  read_valid: boolean;
  map_write: boolean;
begin
  -- stage 3: map row, bypassed from the previous stage-3 write
  map_write := false;
  if stage3.kind = EVENT | stage3.kind = SESSION_RESYNC then
    if last_write_valid & last_write_session = stage3.session then
      row := last_write_row;
    else
      row := map_read;
    end;
  end;
  switch stage3.kind
  case EVENT:
    passes := stage3.result.cause = NONE & !stage3.heartbeat;
    if passes then row[stage3.symbol] := true; end;
    map_write := true;
    if stage3.result.gap then
      for x: symbol_t do
        if row[x] then quarantine[x] := true; end;
      end;
    end;
    if passes & stage3.gap_open then
      quarantine[stage3.symbol] := true;
    end;
    if !stage3.heartbeat then
      stage3.result.quarantined := quarantine[stage3.symbol];
    else
      stage3.result.quarantined := false;
    end;
    assert stage3.result.cause = stage3.expect.cause "cause differs from the rules";
    assert stage3.result.gap = stage3.expect.gap "gap differs from the rules";
    assert stage3.result.quarantined = stage3.expect.quarantined "quarantined flag differs";
  case SESSION_RESYNC:
    if stage3.resync_in_seq then
      for x: symbol_t do
        if row[x] then quarantine[x] := true; end;
      end;
    end;
    for x: symbol_t do row[x] := false; end;
    map_write := true;
  case SYMBOL_RESYNC:
    quarantine[stage3.symbol] := false;
  end;

  -- stage 2: rules and record write, map read issued
  decide(stage2, next, write);
  read_valid := stage2.kind = EVENT | stage2.kind = SESSION_RESYNC;
  if read_valid then
    read_address := stage2.session;
  end;

  -- stage 1: record read, bypassed from the stage-2 write
  new_slot := n;
  if n.kind = EVENT | n.kind = SESSION_RESYNC then
    if write & stage2.session = n.session then
      new_slot.rec := next;
    else
      new_slot.rec := records[n.session];
    end;
  end;

  -- clock edge: the RAM returns the row before this cycle's write
  if read_valid then
    map_read := map[read_address];
  else
    undefine map_read;
  end;
  if map_write then
    map[stage3.session] := row;
    last_write_valid := true;
    last_write_session := stage3.session;
    last_write_row := row;
  else
    last_write_valid := false;
    undefine last_write_session;
    undefine last_write_row;
  end;
  if write then
    records[stage2.session] := next;
  end;
  stage3 := stage2;
  stage2 := new_slot;
  if stage2.kind = EMPTY then
    clear_slot(stage2);
  end;
  if stage3.kind = EMPTY then
    clear_slot(stage3);
  end;
end;

ruleset s: session_t; x: symbol_t; q: seq_t; hb: boolean; rt: boolean; late: boolean do
  rule "event enters"
    !(hb & late)
  ==>
  var n: slot_t;
  begin
    undefine n;
    n.kind := EVENT;
    n.session := s;
    n.seq := q;
    n.heartbeat := hb;
    n.retrans := rt;
    n.late := late;
    if !hb then
      n.symbol := x;
    end;
    reference(n);
    clock(n);
  end;
end;

ruleset s: session_t do
  rule "session resync enters"
    true
  ==>
  var n: slot_t;
  begin
    undefine n;
    n.kind := SESSION_RESYNC;
    n.session := s;
    reference(n);
    clock(n);
  end;
end;

ruleset x: symbol_t do
  rule "symbol resync enters"
    true
  ==>
  var n: slot_t;
  begin
    undefine n;
    n.kind := SYMBOL_RESYNC;
    n.symbol := x;
    reference(n);
    clock(n);
  end;
end;

rule "empty slot enters"
  true
==>
var n: slot_t;
begin
  clear_slot(n);
  clock(n);
end;

startstate "reset"
begin
  clear_slot(stage2);
  clear_slot(stage3);
  for s: session_t do
    records[s].state := UNSYNC;
    records[s].expected := 0;
    ref_records[s].state := UNSYNC;
    ref_records[s].expected := 0;
    for x: symbol_t do
      map[s][x] := false;
      ref_map[s][x] := false;
    end;
  end;
  for x: symbol_t do
    quarantine[x] := false;
    ref_quarantine[x] := false;
  end;
  undefine map_read;
  last_write_valid := false;
  undefine last_write_session;
  undefine last_write_row;
end;

-- with the pipeline drained, its tables are the reference's
invariant "drained pipeline matches the rules"
  (stage2.kind = EMPTY & stage3.kind = EMPTY)
  ->
  (records = ref_records & map = ref_map & quarantine = ref_quarantine);
