-- Receive reorder pipeline, cycle by cycle

const
  SN_MOD: 8;
  HALF_MOD: 4;
  WIN: 2;
  SESSIONS: 2;
  SETUP_SSN: 0;

type
  sn_t: 0..SN_MOD-1;
  offset_t: 0..SN_MOD-1;
  rel_t: 0..WIN-1;
  slot_t: 0..WIN-1;
  session_id_t: 0..SESSIONS-1;

  slot_state_e: enum { S_EMPTY, S_PENDING, S_DONE };
  event_e: enum { EV_OFFER, EV_COMMIT, EV_BAR, EV_BA_READ, EV_SETUP, EV_DRAIN, EV_RELEASE, EV_SWEEP };
  answer_e: enum { A_STORE, A_DUPLICATE, A_OLD, A_REFUSE, A_NONE };

  session_t: record
    valid: boolean;
    start: sn_t;
    head: sn_t;
    bitmap: array [rel_t] of boolean;
    slot: array [slot_t] of slot_state_e;
  end;

  event_t: record
    kind: event_e;
    session: session_id_t;
    sn: sn_t;
    expired: boolean;
  end;

  result_t: record
    state: session_t;
    answer: answer_e;
    released: boolean;
    release_sn: sn_t;
    bitmap_start: sn_t;
  end;

  compute_stage_t: record
    valid: boolean;
    event: event_t;
    state: session_t;
  end;

  write_stage_t: record
    valid: boolean;
    event: event_t;
    result: result_t;
  end;

var
  -- session RAM and pipeline
  ram: array [session_id_t] of session_t;
  compute_stage: compute_stage_t;
  write_stage: write_stage_t;

  -- sources that wait for the arbiter
  ba_read_valid: boolean;
  ba_read_session: session_id_t;
  setup_valid: boolean;
  setup_session: session_id_t;
  drain_valid: boolean;
  drain_session: session_id_t;
  drain_slot: slot_t;
  release_due: array [session_id_t] of boolean;
  timer_expired: array [session_id_t] of boolean;
  dag_busy_last: boolean;

  -- checker state
  held: array [session_id_t] of array [sn_t] of boolean;

function sn_add(a: sn_t; b: offset_t): sn_t;
begin
  return (a + b) % SN_MOD;
end;

function sn_diff(a: sn_t; b: sn_t): offset_t;
begin
  return (a + SN_MOD - b) % SN_MOD;
end;

function head_ahead(st: session_t): boolean;
begin
  return sn_diff(st.head, st.start) <= WIN;
end;

function head_behind(st: session_t): boolean;
begin
  return !head_ahead(st);
end;

-- A move must leave the head less than half the space behind WinStartR
function lag_ok(st: session_t; new_start: sn_t): boolean;
begin
  if head_ahead(st) then
    return true;
  end;
  return sn_diff(st.start, st.head) + sn_diff(new_start, st.start) < HALF_MOD;
end;

function buffer_empty(st: session_t): boolean;
begin
  for k: slot_t do
    if st.slot[k] != S_EMPTY then
      return false;
    end;
  end;
  return true;
end;

function releasable(st: session_t): boolean;
begin
  if !st.valid then
    return false;
  end;
  return st.slot[st.head % WIN] = S_DONE | (st.slot[st.head % WIN] = S_EMPTY & head_behind(st));
end;

function has_hole(st: session_t): boolean;
begin
  if !st.valid then
    return false;
  end;
  return st.slot[st.head % WIN] = S_EMPTY & head_ahead(st) & !buffer_empty(st);
end;

function move_window(st: session_t; new_start: sn_t): session_t;
var
  out: session_t;
  shift: offset_t;
begin
  out := st;
  shift := sn_diff(new_start, st.start);
  for i: rel_t do
    if i + shift < WIN then
      out.bitmap[i] := st.bitmap[i + shift];
    else
      out.bitmap[i] := false;
    end;
  end;
  out.start := new_start;
  return out;
end;

function fresh_session(ssn: sn_t): session_t;
var
  out: session_t;
begin
  out.valid := true;
  out.start := ssn;
  out.head := ssn;
  for i: rel_t do
    out.bitmap[i] := false;
  end;
  for k: slot_t do
    out.slot[k] := S_EMPTY;
  end;
  return out;
end;

-- Classify an SN; act only when commit is set
function classify(st: session_t; sn: sn_t; commit: boolean): result_t;
var
  r: result_t;
  next: session_t;
  d: offset_t;
begin
  r.state := st;
  r.released := false;
  r.answer := A_OLD;
  if !st.valid then
    return r;
  end;

  d := sn_diff(sn, st.start);
  if d >= HALF_MOD then
    return r;
  end;

  next := st;
  if d >= WIN then
    if !lag_ok(st, sn_add(sn, SN_MOD - WIN + 1)) then
      r.answer := A_REFUSE;
      return r;
    end;
    next := move_window(st, sn_add(sn, SN_MOD - WIN + 1));
  end;

  if next.bitmap[sn_diff(sn, next.start)] then
    r.answer := A_DUPLICATE;
  elsif sn_diff(sn, next.head) >= WIN then
    r.answer := A_REFUSE;
  else
    r.answer := A_STORE;
    next.bitmap[sn_diff(sn, next.start)] := true;
    next.slot[sn % WIN] := S_PENDING;
  end;

  if commit then
    r.state := next;
  end;
  return r;
end;

-- One event applied to one session state
function apply(st: session_t; ev: event_t): result_t;
var
  r: result_t;
  k: slot_t;
begin
  r.state := st;
  r.answer := A_NONE;
  r.released := false;
  switch ev.kind
  case EV_OFFER:
    r := classify(st, ev.sn, false);
  case EV_COMMIT:
    r := classify(st, ev.sn, true);
  case EV_BAR:
    if st.valid then
      if sn_diff(ev.sn, st.start) > 0 & sn_diff(ev.sn, st.start) < HALF_MOD & lag_ok(st, ev.sn) then
        r.state := move_window(st, ev.sn);
      end;
    end;
  case EV_BA_READ:
    if st.valid then
      r.bitmap_start := st.start;
    end;
  case EV_SETUP:
    r.state := fresh_session(SETUP_SSN);
  case EV_DRAIN:
    k := ev.sn % WIN;
    if st.valid & st.slot[k] = S_PENDING then
      r.state.slot[k] := S_DONE;
    end;
  case EV_RELEASE:
    if releasable(st) then
      k := st.head % WIN;
      if st.slot[k] = S_DONE then
        r.released := true;
        r.release_sn := st.head;
        r.state.slot[k] := S_EMPTY;
        r.state.head := sn_add(st.head, 1);
      else
        -- pass empty slots up to the next held slot or WinStartR in one step
        while r.state.slot[r.state.head % WIN] = S_EMPTY & head_behind(r.state) do
          r.state.head := sn_add(r.state.head, 1);
        end;
      end;
    end;
  case EV_SWEEP:
    if ev.expired & has_hole(st) then
      while r.state.slot[r.state.head % WIN] = S_EMPTY do
        r.state.head := sn_add(r.state.head, 1);
      end;
      if sn_diff(r.state.head, r.state.start) > 0 & sn_diff(r.state.head, r.state.start) <= WIN then
        r.state := move_window(r.state, r.state.head);
      end;
    end;
  end;
  return r;
end;

function same_session(a: session_t; b: session_t): boolean;
begin
  if a.valid != b.valid then
    return false;
  end;
  if !a.valid then
    return true;
  end;
  if a.start != b.start | a.head != b.head then
    return false;
  end;
  for i: rel_t do
    if a.bitmap[i] != b.bitmap[i] then
      return false;
    end;
  end;
  for k: slot_t do
    if a.slot[k] != b.slot[k] then
      return false;
    end;
  end;
  return true;
end;

function drain_in_flight(s: session_id_t; k: slot_t): boolean;
begin
  if drain_valid & drain_session = s & drain_slot = k then
    return true;
  end;
  if compute_stage.valid & compute_stage.event.kind = EV_DRAIN & compute_stage.event.session = s & compute_stage.event.sn = k then
    return true;
  end;
  if write_stage.valid & write_stage.event.kind = EV_DRAIN & write_stage.event.session = s & write_stage.event.sn = k then
    return true;
  end;
  return false;
end;

-- No event and no drain result of the session in flight
function session_quiet(s: session_id_t): boolean;
begin
  if compute_stage.valid & compute_stage.event.session = s then
    return false;
  end;
  if write_stage.valid & write_stage.event.session = s then
    return false;
  end;
  if drain_valid & drain_session = s then
    return false;
  end;
  for k: slot_t do
    if ram[s].valid & ram[s].slot[k] = S_PENDING then
      return false;
    end;
  end;
  return true;
end;

-- Compare the written result with the sequential reference and keep score
procedure write_back();
var
  s: session_id_t;
  expect: result_t;
  pos: sn_t;
begin
  s := write_stage.event.session;
  expect := apply(ram[s], write_stage.event);
  assert same_session(expect.state, write_stage.result.state) "forwarded state differs from the sequential reference";
  assert expect.answer = write_stage.result.answer "answer differs from the sequential reference";
  assert expect.released = write_stage.result.released "release differs from the sequential reference";
  if write_stage.event.kind = EV_BA_READ & ram[s].valid then
    assert expect.bitmap_start = write_stage.result.bitmap_start "block-ack read differs from the sequential reference";
  end;

  switch write_stage.event.kind
  case EV_COMMIT:
    if write_stage.result.answer = A_STORE then
      assert !held[s][write_stage.event.sn] "SN stored twice";
      held[s][write_stage.event.sn] := true;
    end;
  case EV_SETUP:
    for i: sn_t do
      assert !held[s][i] "setup discards a held SN";
    end;
  case EV_RELEASE:
    if write_stage.result.released then
      pos := write_stage.result.release_sn;
      assert held[s][pos] "released an SN that was never stored";
      assert ram[s].valid & pos = ram[s].head "release out of order";
      held[s][pos] := false;
    elsif ram[s].valid then
      pos := ram[s].head;
      while pos != write_stage.result.state.head do
        assert !held[s][pos] "head passed a stored SN";
        pos := sn_add(pos, 1);
      end;
    end;
  case EV_SWEEP:
    if ram[s].valid then
      pos := ram[s].head;
      while pos != write_stage.result.state.head do
        assert !held[s][pos] "timeout passed a stored SN";
        pos := sn_add(pos, 1);
      end;
    end;
  else
  end;

  ram[s] := write_stage.result.state;
  if releasable(ram[s]) then
    release_due[s] := true;
  end;
  if !has_hole(ram[s]) then
    timer_expired[s] := false;
  end;
end;

function rotate_state(st: session_t; r: offset_t): session_t;
var
  out: session_t;
begin
  out := st;
  if st.valid then
    out.start := sn_diff(st.start, r);
    out.head := sn_diff(st.head, r);
  end;
  return out;
end;

function has_sn(kind: event_e): boolean;
begin
  return kind = EV_OFFER | kind = EV_COMMIT | kind = EV_BAR;
end;

-- Every rule acts alike on SNs shifted by a multiple of the window, so shift
-- each session to keep WinStartR below the window size. This folds the state
-- space without losing any ordering between events.
procedure canonical();
var
  r: offset_t;
  copy: array [sn_t] of boolean;
begin
  for s: session_id_t do
    if ram[s].valid & ram[s].start >= WIN then
      r := ram[s].start - ram[s].start % WIN;
      ram[s] := rotate_state(ram[s], r);
      if compute_stage.valid & compute_stage.event.session = s then
        if has_sn(compute_stage.event.kind) then
          compute_stage.event.sn := sn_diff(compute_stage.event.sn, r);
        end;
        compute_stage.state := rotate_state(compute_stage.state, r);
      end;
      if write_stage.valid & write_stage.event.session = s then
        if has_sn(write_stage.event.kind) then
          write_stage.event.sn := sn_diff(write_stage.event.sn, r);
        end;
        write_stage.result.state := rotate_state(write_stage.result.state, r);
        if write_stage.result.released then
          write_stage.result.release_sn := sn_diff(write_stage.result.release_sn, r);
        end;
        if write_stage.event.kind = EV_BA_READ & !isundefined(write_stage.result.bitmap_start) then
          write_stage.result.bitmap_start := sn_diff(write_stage.result.bitmap_start, r);
        end;
      end;
      for i: sn_t do
        copy[i] := held[s][sn_add(i, r)];
      end;
      held[s] := copy;
    end;
  end;
end;

-- One clock: compute stage, arbiter and read stage, write stage
procedure clock(dag_valid: boolean; dag_kind: event_e; dag_session: session_id_t; dag_sn: sn_t);
var
  computed: result_t;
  pick: event_t;
  picked: boolean;
  state_in: session_t;
begin
  -- compute on the forwarded state
  if compute_stage.valid then
    computed := apply(compute_stage.state, compute_stage.event);
  end;

  -- arbitrate: MPDU and BlockAckReq, block-ack read, setup, drain, release, sweep
  picked := true;
  undefine pick;
  pick.expired := false;
  if dag_valid then
    pick.kind := dag_kind;
    pick.session := dag_session;
    pick.sn := dag_sn;
  elsif ba_read_valid then
    pick.kind := EV_BA_READ;
    pick.session := ba_read_session;
    ba_read_valid := false;
    undefine ba_read_session;
  elsif setup_valid then
    pick.kind := EV_SETUP;
    pick.session := setup_session;
    setup_valid := false;
    undefine setup_session;
  elsif drain_valid then
    pick.kind := EV_DRAIN;
    pick.session := drain_session;
    pick.sn := drain_slot;
    drain_valid := false;
    undefine drain_session;
    undefine drain_slot;
  elsif release_due[0] | release_due[1] then
    pick.kind := EV_RELEASE;
    if release_due[0] then
      pick.session := 0;
    else
      pick.session := 1;
    end;
    release_due[pick.session] := false;
  else
    -- Sweep session 0 only, because session 1 never holds a slot
    pick.kind := EV_SWEEP;
    pick.session := 0;
    pick.expired := timer_expired[0];
    timer_expired[0] := false;
  end;
  assert !(setup_valid & (pick.kind = EV_DRAIN | pick.kind = EV_RELEASE | pick.kind = EV_SWEEP)) "setup passed over";

  -- read stage: RAM read returns the old word, forward compute then write stage
  if compute_stage.valid & compute_stage.event.session = pick.session then
    state_in := computed.state;
  elsif write_stage.valid & write_stage.event.session = pick.session then
    state_in := write_stage.result.state;
  else
    state_in := ram[pick.session];
  end;

  -- write stage
  if write_stage.valid then
    write_back();
  end;

  -- advance
  if compute_stage.valid then
    write_stage.valid := true;
    write_stage.event := compute_stage.event;
    write_stage.result := computed;
  else
    undefine write_stage;
    write_stage.valid := false;
  end;
  compute_stage.valid := picked;
  compute_stage.event := pick;
  compute_stage.state := state_in;
  dag_busy_last := dag_valid;
  canonical();
end;

startstate "reset"
begin
  undefine ram;
  for s: session_id_t do
    ram[s].valid := false;
    release_due[s] := false;
    timer_expired[s] := false;
    for i: sn_t do
      held[s][i] := false;
    end;
  end;
  undefine compute_stage;
  compute_stage.valid := false;
  undefine write_stage;
  write_stage.valid := false;
  ba_read_valid := false;
  undefine ba_read_session;
  setup_valid := false;
  undefine setup_session;
  drain_valid := false;
  undefine drain_session;
  undefine drain_slot;
  dag_busy_last := false;
end;

-- Idle cycle on the deaggregator port
rule "clock, no MPDU"
  true
==>
begin
  clock(false, EV_OFFER, 0, 0);
end;

-- Deaggregator request; a frame takes at least two cycles, so never two in a row.
-- SNs are drawn relative to the session's WinStartR in the RAM: one old SN,
-- the window, and the move region, because every old SN acts alike. Only
-- session 0 carries MPDUs and block-ack reads, and session 1 sees BlockAckReqs
-- that move its window by one and setup, which keeps the run under five
-- minutes.
ruleset k: 0..2; s: session_id_t; n: 0..HALF_MOD do
  rule "clock with deaggregator request"
    !dag_busy_last & ram[s].valid & !(setup_valid & setup_session = s) & !(k = 2 & n = HALF_MOD) & (s = 0 | (k = 2 & n = 1))
  ==>
  var
    sn: sn_t;
  begin
    sn := sn_add(ram[s].start, n);
    switch k
    case 0:
      clock(true, EV_OFFER, s, sn);
    case 1:
      clock(true, EV_COMMIT, s, sn);
    case 2:
      clock(true, EV_BAR, s, sn);
    end;
  end;
end;

ruleset s: session_id_t do
  rule "block-ack read arrives"
    !ba_read_valid & ram[s].valid & s = 0
  ==>
  begin
    ba_read_valid := true;
    ba_read_session := s;
  end;

  -- The host sets a session up again only when its buffer is empty. Session 0
  -- is set up once, session 1 again and again.
  rule "session setup arrives"
    !setup_valid & (!ram[s].valid | (s = 1 & buffer_empty(ram[s]))) & session_quiet(s)
  ==>
  begin
    setup_valid := true;
    setup_session := s;
  end;

  rule "hole timer expires"
    has_hole(ram[s]) & !timer_expired[s]
  ==>
  begin
    timer_expired[s] := true;
  end;
end;

-- The drain reports a committed MPDU once, in any order
ruleset s: session_id_t; k: slot_t do
  rule "drain result arrives"
    !drain_valid & ram[s].valid & ram[s].slot[k] = S_PENDING & !drain_in_flight(s, k)
  ==>
  begin
    drain_valid := true;
    drain_session := s;
    drain_slot := k;
  end;
end;

invariant "a releasable session has a release step due or in flight"
  forall s: session_id_t do
    releasable(ram[s]) -> (release_due[s]
      | (compute_stage.valid & compute_stage.event.session = s)
      | (write_stage.valid & write_stage.event.session = s))
  end;

invariant "head trails WinStartR by less than half the space"
  forall s: session_id_t do
    ram[s].valid -> (head_ahead(ram[s]) | sn_diff(ram[s].start, ram[s].head) < HALF_MOD)
  end;
