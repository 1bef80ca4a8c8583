-- One rule firing is one core cycle. The model has one way RAM register
-- where the RTL has two, so X1 forwards from W and P8 only, and operations
-- enter at the RAM read (P4) without the hash stages. GENERATIONS selects
-- the half with symbol resync and the scrubber, which runs without
-- relocation. Adds carry ADD_QTY, so with 1 every partial cancel removes
-- its order. With 2 partial cancels also update orders in place, at five
-- times the states.

const
  GENERATIONS: false;
  WAYS: 2;
  ENTRIES: 1;
  STASH: 2;
  QTY_MAX: 2;
  ADD_QTY: 1;
  BOUND: 2;

type
  way_t: 0..WAYS-1;
  pos_t: 0..ENTRIES-1;
  slot_t: 0..STASH-1;
  origin_t: 0..WAYS;
  chain_t: 0..BOUND;
  qty_t: 1..QTY_MAX;
  gen_t: 0..1;
  key_t: scalarset(3);

  kind_t: enum { K_NONE, K_ADD, K_CANCEL, K_PARTIAL, K_REPLACE,
                 K_RELOC, K_SCRUB, K_CLEAN, K_RESYNC, K_HISTORY };
  cause_t: enum { C_NONE, C_DUP, C_UNKNOWN, C_STALE, C_OVER, C_FULL };
  lkind_t: enum { L_NONE, L_WAY, L_STASH };
  abs_t: enum { A_ABSENT, A_LIVE, A_STALE };

  entry_t: record
    valid: boolean;
    key: key_t;
    qty: qty_t;
    gen: gen_t;
  end;

  srec_t: record
    e: entry_t;
    origin: origin_t;
    chain: chain_t;
  end;

  loc_t: record
    kind: lkind_t;
    way: way_t;
    pos: pos_t;
    slot: slot_t;
  end;

  row_t: array [pos_t] of entry_t;
  rows_t: array [way_t] of row_t;
  wmask_t: array [way_t] of array [pos_t] of boolean;
  smask_t: array [slot_t] of boolean;
  stash_t: array [slot_t] of srec_t;
  wflag_t: array [way_t] of boolean;

  op_t: record
    kind: kind_t;
    key: key_t;
    arg: qty_t;
    rslot: slot_t;
    tag: boolean;
    -- read and stash search
    ram: rows_t;
    match: smask_t;
    -- X1 view
    held: boolean;
    stale: boolean;
    loc: loc_t;
    rec: srec_t;
    f1: loc_t;
    f2: loc_t;
    g1: loc_t;
    g2: loc_t;
    rows: rows_t;
    snap: gen_t;
    -- X2 decision
    cause: cause_t;
    wwe: boolean;
    wloc: loc_t;
    went: entry_t;
    wipe: wmask_t;
    swe: boolean;
    sslot: slot_t;
    srec: srec_t;
    sclr: boolean;
    cslot: slot_t;
    ven: boolean;
    vloc: loc_t;
    wfree: boolean;
    wfloc: loc_t;
    park: boolean;
    moved: boolean;
    pheld: boolean;
    pstale: boolean;
    ploc: loc_t;
    prec: srec_t;
    -- forwarding history
    frows: rows_t;
    wrote: wflag_t;
  end;

var
  ram: rows_t;
  stash: stash_t;
  busy: smask_t;
  parked: smask_t;
  gen: gen_t;
  pend: boolean;
  sptr: 0..1;
  tag: boolean;
  done: boolean;
  turn: boolean;
  p4: op_t;
  p5: op_t;
  p6: op_t;
  p7: op_t;
  p8: op_t;

-- helpers

procedure clear_entry(var e: entry_t);
begin
  undefine e;
  e.valid := false;
end;

procedure clear_srec(var r: srec_t);
begin
  undefine r;
  r.e.valid := false;
end;

procedure loc_none(var l: loc_t);
begin
  undefine l;
  l.kind := L_NONE;
end;

procedure loc_way(var l: loc_t; w: way_t; p: pos_t);
begin
  undefine l;
  l.kind := L_WAY;
  l.way := w;
  l.pos := p;
end;

procedure loc_stash(var l: loc_t; s: slot_t);
begin
  undefine l;
  l.kind := L_STASH;
  l.slot := s;
end;

function loc_eq(a: loc_t; b: loc_t): boolean;
begin
  if a.kind != b.kind then return false; endif;
  if a.kind = L_WAY then return a.way = b.way & a.pos = b.pos; endif;
  if a.kind = L_STASH then return a.slot = b.slot; endif;
  return true;
end;

function entry_eq(a: entry_t; b: entry_t): boolean;
begin
  if a.valid != b.valid then return false; endif;
  if !a.valid then return true; endif;
  return a.key = b.key & a.qty = b.qty & a.gen = b.gen;
end;

function live(e: entry_t; g: gen_t): boolean;
begin
  return e.valid & e.gen = g;
end;

function stale_e(e: entry_t; g: gen_t): boolean;
begin
  return e.valid & e.gen != g;
end;

function keyed(k: kind_t): boolean;
begin
  return k = K_ADD | k = K_CANCEL | k = K_PARTIAL | k = K_REPLACE | k = K_RELOC;
end;

function reads_ram(k: kind_t): boolean;
begin
  return keyed(k) | k = K_SCRUB;
end;

procedure op_idle(var o: op_t);
begin
  undefine o;
  o.kind := K_NONE;
end;

-- rows and flags a write stage leaves

function wrote_way(var o: op_t; w: way_t): boolean;
begin
  if o.kind = K_NONE then return false; endif;
  if o.wwe & o.wloc.way = w then return true; endif;
  if o.kind = K_SCRUB then
    for p: pos_t do
      if o.wipe[w][p] then return true; endif;
    end;
  endif;
  return false;
end;

function final_row(var o: op_t; w: way_t): row_t;
var r: row_t;
begin
  r := o.rows[w];
  if o.wwe & o.wloc.way = w then
    r[o.wloc.pos] := o.went;
  endif;
  if o.kind = K_SCRUB then
    for p: pos_t do
      if o.wipe[w][p] then clear_entry(r[p]); endif;
    end;
  endif;
  return r;
end;

function clean_hit(var o: op_t; var st: stash_t; s: slot_t): boolean;
begin
  return o.kind = K_CLEAN & stale_e(st[s].e, o.snap);
end;

-- state writes of one operation at W

procedure apply(var o: op_t; var r: rows_t; var st: stash_t);
var fr: row_t;
begin
  for w: way_t do
    if wrote_way(o, w) then
      fr := final_row(o, w);
      r[w] := fr;
    endif;
  end;
  if o.kind != K_NONE & o.swe then
    st[o.sslot] := o.srec;
  endif;
  if o.kind != K_NONE & o.sclr then
    clear_srec(st[o.cslot]);
  endif;
  if o.kind = K_CLEAN then
    for s: slot_t do
      if clean_hit(o, st, s) then clear_srec(st[s]); endif;
    end;
  endif;
end;

-- abstract contents of a key, as the serial specification sees them

function abs_of(var r: rows_t; var st: stash_t; k: key_t; g: gen_t): abs_t;
begin
  for w: way_t do
    for p: pos_t do
      if r[w][p].valid & r[w][p].key = k then
        if r[w][p].gen = g then return A_LIVE; else return A_STALE; endif;
      endif;
    end;
  end;
  for s: slot_t do
    if st[s].e.valid & st[s].e.key = k then
      if st[s].e.gen = g then return A_LIVE; else return A_STALE; endif;
    endif;
  end;
  return A_ABSENT;
end;

function qty_of(var r: rows_t; var st: stash_t; k: key_t): qty_t;
begin
  for w: way_t do
    for p: pos_t do
      if r[w][p].valid & r[w][p].key = k then return r[w][p].qty; endif;
    end;
  end;
  for s: slot_t do
    if st[s].e.valid & st[s].e.key = k then return st[s].e.qty; endif;
  end;
  error "qty_of on an absent key";
end;

function count_key(var r: rows_t; var st: stash_t; k: key_t): 0..6;
var n: 0..6;
begin
  n := 0;
  for w: way_t do
    for p: pos_t do
      if r[w][p].valid & r[w][p].key = k then n := n + 1; endif;
    end;
  end;
  for s: slot_t do
    if st[s].e.valid & st[s].e.key = k then n := n + 1; endif;
  end;
  return n;
end;

function way_has_free(var r: rows_t; g: gen_t): boolean;
begin
  for w: way_t do
    for p: pos_t do
      if !live(r[w][p], g) then return true; endif;
    end;
  end;
  return false;
end;

function stash_has_free(var st: stash_t; g: gen_t): boolean;
begin
  for s: slot_t do
    if !live(st[s].e, g) then return true; endif;
  end;
  return false;
end;

-- rows forwarded from W and P8 at X1, stash view corrected for P8 and W

procedure stage_x1(var o: op_t);
var
  r: rows_t;
  m: smask_t;
  v: smask_t;
  sr: stash_t;
  hits: 0..6;
  e: entry_t;
begin
  if o.kind = K_RESYNC | o.kind = K_CLEAN | o.kind = K_NONE then
    undefine o.ram;
    undefine o.match;
    o.snap := gen;
    return;
  endif;

  for w: way_t do
    if wrote_way(p7, w) then
      r[w] := final_row(p7, w);
    elsif p8.kind != K_NONE & p8.wrote[w] then
      r[w] := p8.frows[w];
    else
      r[w] := o.ram[w];
    endif;
  end;
  undefine o.ram;
  o.snap := gen;

  if o.kind = K_SCRUB then
    o.rows := r;
    undefine o.match;
    return;
  endif;

  m := o.match;
  undefine o.match;
  if p8.kind != K_NONE & p8.swe then
    m[p8.sslot] := p8.srec.e.key = o.key;
  endif;
  if p7.kind != K_NONE & p7.swe then
    m[p7.sslot] := p7.srec.e.key = o.key;
  endif;
  for s: slot_t do
    v[s] := stash[s].e.valid;
    sr[s] := stash[s];
  end;
  if p7.kind != K_NONE & p7.swe then
    v[p7.sslot] := true;
    sr[p7.sslot] := p7.srec;
  endif;
  if p7.kind != K_NONE & p7.sclr then
    v[p7.cslot] := false;
  endif;
  if p7.kind = K_CLEAN then
    for s: slot_t do
      if clean_hit(p7, stash, s) then v[s] := false; endif;
    end;
  endif;

  -- lookup
  hits := 0;
  o.held := false;
  o.stale := false;
  loc_none(o.loc);
  clear_srec(o.rec);
  for w: way_t do
    for p: pos_t do
      e := r[w][p];
      if e.valid & e.key = o.key then
        hits := hits + 1;
        o.held := true;
        loc_way(o.loc, w, p);
        o.rec.e := e;
        o.rec.origin := WAYS;
        o.rec.chain := 0;
      endif;
    end;
  end;
  for s: slot_t do
    if m[s] & v[s] then
      hits := hits + 1;
      o.held := true;
      loc_stash(o.loc, s);
      o.rec := sr[s];
    endif;
  end;
  assert hits <= 1 "key found in more than one place";
  if o.held then
    o.stale := o.rec.e.gen != gen;
  endif;

  -- two free way entries, position-major, and two free stash slots
  loc_none(o.f1);
  loc_none(o.f2);
  for p: pos_t do
    for w: way_t do
      if !live(r[w][p], gen) then
        if o.f1.kind = L_NONE then
          loc_way(o.f1, w, p);
        elsif o.f2.kind = L_NONE then
          loc_way(o.f2, w, p);
        endif;
      endif;
    end;
  end;
  loc_none(o.g1);
  loc_none(o.g2);
  for s: slot_t do
    if !v[s] | sr[s].e.gen != gen then
      if o.g1.kind = L_NONE then
        loc_stash(o.g1, s);
      elsif o.g2.kind = L_NONE then
        loc_stash(o.g2, s);
      endif;
    endif;
  end;

  if o.kind = K_CANCEL | o.kind = K_PARTIAL | o.kind = K_REPLACE | o.kind = K_ADD | o.kind = K_RELOC then
    o.rows := r;
  endif;
end;

-- correction for the operation one ahead (now at W) and decision at X2

procedure new_entry(var e: entry_t; k: key_t; q: qty_t; g: gen_t);
begin
  e.valid := true;
  e.key := k;
  e.qty := q;
  e.gen := g;
end;

procedure stage_x2(var o: op_t; var n: op_t);
var
  held: boolean;
  stale: boolean;
  loc: loc_t;
  rec: srec_t;
  wf: loc_t;
  sf: loc_t;
  rows: rows_t;
  e: entry_t;
  vw: way_t;
  tr: rows_t;
  ts: stash_t;
  g: gen_t;
  victim: entry_t;
  over: boolean;
begin
  g := o.snap;

  -- defaults
  o.cause := C_NONE;
  o.wwe := false;
  undefine o.wloc;
  undefine o.went;
  o.swe := false;
  undefine o.sslot;
  undefine o.srec;
  o.sclr := false;
  undefine o.cslot;
  o.ven := false;
  undefine o.vloc;
  o.wfree := false;
  undefine o.wfloc;
  o.park := false;
  o.moved := false;
  for w: way_t do
    for p: pos_t do
      o.wipe[w][p] := false;
    end;
  end;

  -- true state before this operation: memory plus the write at W
  tr := ram;
  ts := stash;
  apply(n, tr, ts);

  if o.kind = K_SCRUB then
    for w: way_t do
      if wrote_way(n, w) then
        rows[w] := final_row(n, w);
      else
        rows[w] := o.rows[w];
      endif;
    end;
    for w: way_t do
      for p: pos_t do
        o.wipe[w][p] := stale_e(rows[w][p], g);
        assert entry_eq(rows[w][p], tr[w][p]) "scrub row differs from the ways";
      end;
    end;
    o.rows := rows;
    undefine o.held; undefine o.stale; undefine o.loc; undefine o.rec;
    undefine o.f1; undefine o.f2; undefine o.g1; undefine o.g2;
    undefine o.pheld; undefine o.pstale; undefine o.ploc; undefine o.prec;
    return;
  endif;

  if !keyed(o.kind) then
    undefine o.rows;
    undefine o.held; undefine o.stale; undefine o.loc; undefine o.rec;
    undefine o.f1; undefine o.f2; undefine o.g1; undefine o.g2;
    undefine o.pheld; undefine o.pstale; undefine o.ploc; undefine o.prec;
    return;
  endif;

  held := o.held;
  stale := o.stale;
  loc := o.loc;
  rec := o.rec;

  -- found entry
  if keyed(n.kind) & n.key = o.key then
    held := n.pheld;
    stale := n.pstale;
    loc := n.ploc;
    rec := n.prec;
  elsif held then
    if loc.kind = L_WAY then
      if n.kind != K_NONE & n.ven & loc_eq(n.vloc, loc) then
        loc_stash(loc, n.sslot);
        rec := n.srec;
      elsif n.kind != K_NONE & n.wwe & loc_eq(n.wloc, loc) then
        held := false;
      elsif n.kind = K_SCRUB & n.wipe[loc.way][loc.pos] then
        held := false;
      endif;
    else
      if n.kind != K_NONE & n.swe & n.sslot = loc.slot then
        held := false;
      elsif n.kind != K_NONE & n.sclr & n.cslot = loc.slot then
        held := false;
      elsif n.kind = K_CLEAN & stale then
        held := false;
      endif;
    endif;
  endif;
  if !held then
    stale := false;
    loc_none(loc);
    clear_srec(rec);
  endif;

  -- rows
  for w: way_t do
    if wrote_way(n, w) then
      rows[w] := final_row(n, w);
    else
      rows[w] := o.rows[w];
    endif;
  end;

  -- free entries
  loc_none(wf);
  if o.f1.kind != L_NONE & !(n.kind != K_NONE & n.wwe & loc_eq(n.wloc, o.f1)) then
    wf := o.f1;
  elsif o.f2.kind != L_NONE & !(n.kind != K_NONE & n.wwe & loc_eq(n.wloc, o.f2)) then
    wf := o.f2;
  elsif n.kind != K_NONE & n.wfree then
    wf := n.wfloc;
  endif;
  loc_none(sf);
  if o.g1.kind != L_NONE & !(n.kind != K_NONE & n.swe & n.sslot = o.g1.slot) then
    sf := o.g1;
  elsif o.g2.kind != L_NONE & !(n.kind != K_NONE & n.swe & n.sslot = o.g2.slot) then
    sf := o.g2;
  elsif n.kind != K_NONE & n.sclr then
    loc_stash(sf, n.cslot);
  endif;

  -- the corrected view must be the true state
  if held then
    assert abs_of(tr, ts, o.key, g) != A_ABSENT "forwarded entry not in the table";
    if loc.kind = L_WAY then
      assert entry_eq(rec.e, tr[loc.way][loc.pos]) "forwarded way entry differs";
    else
      assert entry_eq(rec.e, ts[loc.slot].e) "forwarded stash entry differs";
      assert rec.origin = ts[loc.slot].origin & rec.chain = ts[loc.slot].chain "forwarded stash record differs";
    endif;
    assert stale = (rec.e.gen != g) "forwarded generation differs";
  else
    assert abs_of(tr, ts, o.key, g) = A_ABSENT "key held but not found";
  endif;
  if wf.kind != L_NONE then
    assert !live(tr[wf.way][wf.pos], g) "way entry chosen as free is live";
  else
    assert !way_has_free(tr, g) "a free way entry was missed";
  endif;
  if sf.kind != L_NONE then
    assert !live(ts[sf.slot].e, g) "stash slot chosen as free is live";
  else
    assert !stash_has_free(ts, g) "a free stash slot was missed";
  endif;
  for w: way_t do
    for p: pos_t do
      assert entry_eq(rows[w][p], tr[w][p]) "corrected row differs from the ways";
    end;
  end;

  -- decision
  switch o.kind
  case K_ADD:
    new_entry(e, o.key, o.arg, g);
    if held & !stale then
      o.cause := C_DUP;
    elsif held then
      if loc.kind = L_WAY then
        o.wwe := true;
        o.wloc := loc;
        o.went := e;
      else
        o.swe := true;
        o.sslot := loc.slot;
        o.srec.e := e;
        o.srec.origin := WAYS;
        o.srec.chain := 0;
      endif;
      held := true;
      stale := false;
      rec.e := e;
      rec.origin := WAYS;
      rec.chain := 0;
    elsif wf.kind != L_NONE then
      o.wwe := true;
      o.wloc := wf;
      o.went := e;
      held := true;
      stale := false;
      loc := wf;
      rec.e := e;
      rec.origin := WAYS;
      rec.chain := 0;
    elsif sf.kind != L_NONE then
      o.swe := true;
      o.sslot := sf.slot;
      o.srec.e := e;
      o.srec.origin := WAYS;
      o.srec.chain := 0;
      held := true;
      stale := false;
      loc := sf;
      rec := o.srec;
    else
      o.cause := C_FULL;
    endif;

  case K_CANCEL, K_PARTIAL, K_REPLACE:
    if !held then
      o.cause := C_UNKNOWN;
    elsif stale then
      o.cause := C_STALE;
    else
      e := rec.e;
      over := o.kind = K_PARTIAL & o.arg > e.qty;
      if over then
        o.cause := C_OVER;
      elsif o.kind = K_CANCEL | (o.kind = K_PARTIAL & o.arg = e.qty) then
        if loc.kind = L_WAY then
          o.wwe := true;
          o.wloc := loc;
          clear_entry(o.went);
          o.wfree := true;
          o.wfloc := loc;
        else
          o.sclr := true;
          o.cslot := loc.slot;
        endif;
        held := false;
        loc_none(loc);
        clear_srec(rec);
      else
        if o.kind = K_PARTIAL then
          e.qty := e.qty - o.arg;
        else
          e.qty := o.arg;
        endif;
        rec.e := e;
        if loc.kind = L_WAY then
          o.wwe := true;
          o.wloc := loc;
          o.went := e;
        else
          o.swe := true;
          o.sslot := loc.slot;
          o.srec := rec;
        endif;
      endif;
    endif;

  case K_RELOC:
    if held & loc.kind = L_STASH then
      if stale then
        o.sclr := true;
        o.cslot := loc.slot;
        held := false;
        stale := false;
        loc_none(loc);
        clear_srec(rec);
      elsif wf.kind != L_NONE then
        o.wwe := true;
        o.wloc := wf;
        o.went := rec.e;
        o.sclr := true;
        o.cslot := loc.slot;
        o.moved := true;
        loc := wf;
        rec.origin := WAYS;
        rec.chain := 0;
      elsif rec.chain < BOUND then
        vw := 0;
        if rec.origin = vw then
          vw := 1;
        endif;
        victim := rows[vw][0];
        assert live(victim, g) "relocation victim is not live";
        o.wwe := true;
        loc_way(o.wloc, vw, 0);
        o.went := rec.e;
        o.swe := true;
        o.sslot := loc.slot;
        o.srec.e := victim;
        o.srec.origin := vw;
        o.srec.chain := rec.chain + 1;
        o.ven := true;
        o.vloc := o.wloc;
        loc := o.wloc;
        rec.origin := WAYS;
        rec.chain := 0;
      else
        o.swe := true;
        o.sslot := loc.slot;
        o.srec := rec;
        o.srec.chain := 0;
        o.park := true;
        rec.chain := 0;
      endif;
    endif;

  else
  endswitch;

  o.pheld := held;
  o.pstale := stale;
  o.ploc := loc;
  o.prec := rec;

  -- keep only the rows this operation writes
  for w: way_t do
    if o.wwe & o.wloc.way = w then
      o.rows[w] := rows[w];
    else
      undefine o.rows[w];
    endif;
  end;
  undefine o.held; undefine o.stale; undefine o.loc; undefine o.rec;
  undefine o.f1; undefine o.f2; undefine o.g1; undefine o.g2;
end;

-- the serial specification holds between the table before and after W

procedure check_w(var o: op_t);
var
  r0: rows_t;
  s0: stash_t;
  r1: rows_t;
  s1: stash_t;
  a0: abs_t;
  a1: abs_t;
  g: gen_t;
begin
  if !(keyed(o.kind) | o.kind = K_SCRUB | o.kind = K_CLEAN) then return; endif;
  g := o.snap;
  r0 := ram;
  s0 := stash;
  r1 := ram;
  s1 := stash;
  apply(o, r1, s1);

  for k: key_t do
    a0 := abs_of(r0, s0, k, g);
    a1 := abs_of(r1, s1, k, g);
    assert count_key(r1, s1, k) <= 1 "key held twice";
    if keyed(o.kind) & o.kind != K_RELOC & k = o.key then
      switch o.kind
      case K_ADD:
        if a0 = A_LIVE then
          assert o.cause = C_DUP "add of a live key not rejected";
          assert a1 = A_LIVE & qty_of(r1, s1, k) = qty_of(r0, s0, k) "rejected add changed the order";
        elsif o.cause = C_FULL then
          assert !way_has_free(r0, g) & !stash_has_free(s0, g) "table full with a free entry";
          assert a1 = a0 "rejected add changed the table";
        else
          assert o.cause = C_NONE "add rejected";
          assert a1 = A_LIVE & qty_of(r1, s1, k) = o.arg "add not stored";
        endif;
      case K_CANCEL, K_PARTIAL, K_REPLACE:
        if a0 = A_ABSENT then
          assert o.cause = C_UNKNOWN & a1 = A_ABSENT "absent order not rejected as unknown";
        elsif a0 = A_STALE then
          assert o.cause = C_STALE & a1 = A_STALE "stale order not rejected as stale";
        elsif o.kind = K_CANCEL then
          assert o.cause = C_NONE & a1 = A_ABSENT "cancel did not remove";
        elsif o.kind = K_REPLACE then
          assert o.cause = C_NONE & a1 = A_LIVE & qty_of(r1, s1, k) = o.arg "replace not applied";
        elsif o.arg > qty_of(r0, s0, k) then
          assert o.cause = C_OVER & a1 = A_LIVE & qty_of(r1, s1, k) = qty_of(r0, s0, k) "partial over resting not rejected";
        elsif o.arg = qty_of(r0, s0, k) then
          assert o.cause = C_NONE & a1 = A_ABSENT "partial to zero did not remove";
        else
          assert o.cause = C_NONE & a1 = A_LIVE & qty_of(r1, s1, k) = qty_of(r0, s0, k) - o.arg "partial not applied";
        endif;
      else
      endswitch;
    else
      -- other keys only lose stale entries
      if a0 = A_STALE then
        assert a1 = A_STALE | a1 = A_ABSENT "stale entry changed";
      else
        assert a1 = a0 "another key changed";
        if a0 = A_LIVE then
          assert qty_of(r1, s1, k) = qty_of(r0, s0, k) "another key's data changed";
        endif;
      endif;
    endif;
  end;
end;

-- one core cycle

function any_wrote(var o: op_t): boolean;
begin
  for w: way_t do
    if wrote_way(o, w) then return true; endif;
  end;
  return false;
end;

procedure cycle(var issue_in: op_t);
var
  issue: op_t;
  x1: op_t;
  x2: op_t;
  rd: op_t;
  h: op_t;
  reloc_ready: boolean;
  use_reloc: boolean;
  rs: slot_t;
  resync_x1: boolean;
  unpark: boolean;
begin
  -- background operations take idle slots
  issue := issue_in;
  if issue.kind = K_NONE then
    reloc_ready := false;
    for s: slot_t do
      if !GENERATIONS & !reloc_ready & stash[s].e.valid & !busy[s] & !parked[s] then
        reloc_ready := true;
        rs := s;
      endif;
    end;
    use_reloc := reloc_ready & (!pend | !turn);
    if reloc_ready & pend then
      turn := !turn;
    endif;
    if use_reloc then
      issue.kind := K_RELOC;
      issue.key := stash[rs].e.key;
      issue.rslot := rs;
      busy[rs] := true;
    elsif pend then
      if sptr = 0 then
        issue.kind := K_SCRUB;
        sptr := 1;
      else
        issue.kind := K_CLEAN;
        issue.tag := tag;
        sptr := 0;
        pend := false;
      endif;
    endif;
  endif;

  -- X2 ahead of X1 so that the older operation goes first
  x2 := p6;
  if x2.kind != K_NONE then
    stage_x2(x2, p7);
  endif;

  x1 := p5;
  resync_x1 := x1.kind = K_RESYNC;
  if x1.kind != K_NONE then
    stage_x1(x1);
  endif;

  -- rows that the operation now at X2 writes reach X2 from W, so X1 need
  -- not keep them
  if x1.kind = K_SCRUB | keyed(x1.kind) then
    for w: way_t do
      if wrote_way(x2, w) then undefine x1.rows[w]; endif;
    end;
  endif;

  -- the operation behind reads the state after this one only for an equal
  -- key, and its victim and freed places only when it is keyed
  if x2.kind != K_NONE & keyed(x2.kind) & !(keyed(x1.kind) & x1.key = x2.key) then
    undefine x2.pheld; undefine x2.pstale; undefine x2.ploc; undefine x2.prec;
  endif;
  if x2.kind != K_NONE & keyed(x2.kind) & !keyed(x1.kind) then
    undefine x2.vloc; undefine x2.wfloc;
  endif;

  -- RAM read and stash search at P4, before the write at W lands, so
  -- that write is not seen
  rd := p4;
  if rd.kind != K_NONE & reads_ram(rd.kind) then
    rd.ram := ram;
    for w: way_t do
      if wrote_way(p7, w) | wrote_way(x2, w) then undefine rd.ram[w]; endif;
    end;
  endif;
  if rd.kind != K_NONE & keyed(rd.kind) then
    for s: slot_t do
      rd.match[s] := stash[s].e.valid & stash[s].e.key = rd.key;
    end;
  endif;

  -- W writes
  check_w(p7);
  unpark := false;
  if p7.kind != K_NONE then
    if p7.wfree | p7.kind = K_RESYNC then unpark := true; endif;
    if p7.kind = K_SCRUB & any_wrote(p7) then unpark := true; endif;
    if unpark then
      for s: slot_t do parked[s] := false; end;
    endif;
    if p7.kind = K_RELOC then
      busy[p7.rslot] := false;
    endif;
    if p7.swe then
      parked[p7.sslot] := p7.park;
    endif;
    if p7.sclr then
      parked[p7.cslot] := false;
    endif;
    if p7.kind = K_CLEAN & p7.tag = tag then
      done := true;
    endif;
  endif;

  -- history kept for forwarding
  op_idle(h);
  if p7.kind != K_NONE & (p7.swe | any_wrote(p7)) then
    h.kind := K_HISTORY;
    h.swe := p7.swe;
    if p7.swe then
      h.sslot := p7.sslot;
      h.srec := p7.srec;
    endif;
    for w: way_t do
      h.wrote[w] := wrote_way(p7, w);
      if h.wrote[w] then
        h.frows[w] := final_row(p7, w);
      endif;
    end;
  endif;
  if p7.kind != K_NONE then
    apply(p7, ram, stash);
  endif;
  p8 := h;

  p7 := x2;
  p6 := x1;

  p5 := rd;
  p4 := issue;

  if resync_x1 then
    gen := 1 - gen;
  endif;
end;

startstate
begin
  for w: way_t do
    for p: pos_t do
      clear_entry(ram[w][p]);
    end;
  end;
  for s: slot_t do
    clear_srec(stash[s]);
    busy[s] := false;
    parked[s] := false;
  end;
  gen := 0;
  pend := false;
  sptr := 0;
  tag := false;
  done := true;
  turn := false;
  op_idle(p4);
  op_idle(p5);
  op_idle(p6);
  op_idle(p7);
  op_idle(p8);
end;


  rule "idle"
    true ==>
  var o: op_t;
  begin
    op_idle(o);
    cycle(o);
  end;

  rule "resync"
    GENERATIONS & done ==>
  var o: op_t;
  begin
    op_idle(o);
    o.kind := K_RESYNC;
    tag := !tag;
    pend := true;
    sptr := 0;
    done := false;
    cycle(o);
  end;

  ruleset k: key_t do
    rule "add"
      true ==>
    var o: op_t;
    begin
      op_idle(o);
      o.kind := K_ADD;
      o.key := k;
      o.arg := ADD_QTY;
      cycle(o);
    end;

    rule "partial"
      true ==>
    var o: op_t;
    begin
      op_idle(o);
      o.kind := K_PARTIAL;
      o.key := k;
      o.arg := 1;
      cycle(o);
    end;
  end;

-- global properties

invariant "each key in at most one place"
  forall k: key_t do count_key(ram, stash, k) <= 1 end;

invariant "no stale entry once the scrub pass is done"
  done -> (forall w: way_t do forall p: pos_t do !stale_e(ram[w][p], gen) end end)
        & (forall s: slot_t do !stale_e(stash[s].e, gen) end);

invariant "busy slots have a relocation in flight"
  forall s: slot_t do
    busy[s] = ((p4.kind = K_RELOC & p4.rslot = s)
             | (p5.kind = K_RELOC & p5.rslot = s) | (p6.kind = K_RELOC & p6.rslot = s)
             | (p7.kind = K_RELOC & p7.rslot = s))
  end;

-- Relocation goes on for every stash entry that is not parked, so progress
-- needs an entry to wait parked only while the ways are full. A resync makes
-- entries free at X1 and unparks them at W, two cycles later.
invariant "a parked entry waits only while the ways are full"
  forall s: slot_t do
    (parked[s] & stash[s].e.valid)
      -> (!way_has_free(ram, gen) | p6.kind = K_RESYNC | p7.kind = K_RESYNC)
  end;
