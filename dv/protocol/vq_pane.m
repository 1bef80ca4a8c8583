const
  -- the clamp, 16 panes in the design
  CLAMP: 5;
  TOP_TIME: 13;
  TOP_WIDTH: 2;
  SETTLE: 1;

type
  time_t: 0..TOP_TIME;
  width_t: 0..TOP_WIDTH;
  end_t: 0..TOP_TIME + TOP_WIDTH;
  diff_t: -(TOP_TIME + TOP_WIDTH)..TOP_TIME;
  step_t: 0..CLAMP;
  age_t: 0..SETTLE;

  slot_t: record
    valid: boolean;
    accepted: boolean;
    time: time_t;
    -- stage 2 results
    from_end: diff_t;
    from_ahead: diff_t;
    end_active: end_t;
    end_pending: end_t;
    version: boolean;
  end;

var
  stage2: slot_t;
  stage3: slot_t;

  -- pane state
  pane_end: end_t;
  phased: boolean;
  last_step: step_t;
  last_from_time: boolean;

  -- configuration
  width: width_t;
  pending_width: width_t;
  version: boolean;
  commit_pending: boolean;
  pending_age: age_t;
  epoch_done: boolean;

  -- reference
  ref_end: end_t;
  ref_phased: boolean;
  ref_width: width_t;

procedure clear_slot(var s: slot_t);
begin
  undefine s;
  s.valid := false;
end;

-- the pane rule, applied once to an accepted message; returns the step
function pane_rule(t: time_t; restart: boolean; var e: end_t; var ph: boolean;
                   p: width_t): step_t;
var k: step_t;
begin
  if restart then
    e := t + p;
    ph := true;
    return CLAMP;
  end;
  if !ph then
    e := t + p;
    ph := true;
    return 0;
  end;
  k := 0;
  for j: 0..CLAMP - 1 do
    if t >= e + j * p then
      k := k + 1;
    end;
  end;
  if k = CLAMP then
    e := t + p;
  else
    e := e + k * p;
  end;
  return k;
end;

procedure clock(n: slot_t; commit: boolean; new_width: width_t; clear_commit: boolean);
var
  advance: boolean;
  epoch: boolean;
  restart: boolean;
  k: step_t;
  count: 0..2 * CLAMP;
  p: width_t;
  tp: end_t;
  ref_step: step_t;
  ref_restart: boolean;
  load: boolean;
  old_end: end_t;
  old_width: width_t;
  old_pending: width_t;
  old_version: boolean;
begin
  old_end := pane_end;
  old_width := width;
  old_pending := pending_width;
  old_version := version;

  -- stage 3: count boundaries
  load := false;
  k := 0;
  restart := false;
  epoch := false;
  if stage3.valid & stage3.accepted then
    if stage3.version != version then
      tp := stage3.end_pending;
    else
      tp := stage3.end_active;
    end;
    if !phased then
      advance := false;
    elsif last_from_time then
      for i: 0..CLAMP - 1 do
        if stage3.from_ahead >= (i + 1) * width then
          k := k + 1;
        end;
      end;
      advance := k > 0;
    else
      count := 0;
      for i: 0..2 * CLAMP - 2 do
        if stage3.from_end >= i * width & i >= last_step & i < last_step + CLAMP then
          count := count + 1;
        end;
      end;
      k := count;
      advance := k > 0;
    end;

    epoch := advance & commit_pending & !epoch_done & pending_age = SETTLE;
    restart := epoch & pending_width != width;
    p := width;
    if epoch then
      load := true;
      p := pending_width;
    end;

    -- reference first, with the epoch that the pipeline chose
    ref_restart := restart;
    if epoch then
      ref_width := pending_width;
    end;
    ref_step := pane_rule(stage3.time, ref_restart, ref_end, ref_phased, ref_width);

    if restart then
      pane_end := stage3.end_pending;
      last_step := 0;
      last_from_time := true;
      k := CLAMP;
    elsif !phased then
      pane_end := tp;
      phased := true;
      last_step := 0;
      last_from_time := true;
    elsif k = CLAMP then
      pane_end := tp;
      last_step := 0;
      last_from_time := true;
    else
      pane_end := pane_end + k * width;
      last_step := k;
      last_from_time := false;
    end;

    assert k = ref_step "pane step differs from the rule";
    assert pane_end = ref_end "pane end differs from the rule";
    assert !advance | phased "advance while unphased";
  else
    last_step := 0;
    last_from_time := false;
  end;

  -- stage 2: differences against the pane end of two slots back
  if stage2.valid then
    -- only the difference that stage 3 will use is kept
    if last_from_time then
      stage2.from_ahead := stage2.time - stage3.time;
    else
      stage2.from_end := stage2.time - old_end;
    end;
    stage2.end_active := stage2.time + old_width;
    stage2.end_pending := stage2.time + old_pending;
    stage2.version := old_version;
  end;

  -- configuration
  if load then
    width := pending_width;
    version := !version;
    epoch_done := true;
  end;
  if commit_pending & clear_commit & epoch_done then
    commit_pending := false;
    epoch_done := false;
  end;
  if commit & !commit_pending then
    if new_width != pending_width then
      pending_age := 0;
    end;
    pending_width := new_width;
    commit_pending := true;
  elsif pending_age < SETTLE then
    pending_age := pending_age + 1;
  end;

  stage3 := stage2;
  stage2 := n;
  if !stage3.valid then clear_slot(stage3); end;
  if !stage2.valid then clear_slot(stage2); end;
end;

-- a rejected message leaves the pane stage as an empty slot does, so every
-- message here is accepted; commits come and go in cycles of empty slots
ruleset t: time_t do
  rule "message enters"
    true
  ==>
  var n: slot_t;
  begin
    undefine n;
    n.valid := true;
    n.accepted := true;
    n.time := t;
    clock(n, false, 0, false);
  end;
end;

ruleset commit: boolean; w: width_t; done: boolean do
  rule "empty slot enters"
    (commit | w = 0) & (!done | commit_pending)
  ==>
  var n: slot_t;
  begin
    clear_slot(n);
    clock(n, commit, w, done);
  end;
end;

startstate "reset"
begin
  clear_slot(stage2);
  clear_slot(stage3);
  pane_end := 0;
  phased := false;
  last_step := 0;
  last_from_time := false;
  width := 1;
  pending_width := 1;
  version := false;
  commit_pending := false;
  pending_age := SETTLE;
  epoch_done := false;
  ref_end := 0;
  ref_phased := false;
  ref_width := 1;
end;

invariant "configuration agrees" ref_width = width;
