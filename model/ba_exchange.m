-- Block-ack exchange over a lossy medium

const
  SN_MOD: 8;
  HALF_MOD: 4;
  WIN: 2;
  MSDUS: 10;
  RETRY_LIMIT: 2;
  LOSS_BUDGET: 3;

type
  sn_t: 0..SN_MOD-1;
  offset_t: 0..SN_MOD-1;
  slot_t: 0..WIN-1;
  rel_t: 0..WIN-1;
  msdu_t: 0..MSDUS-1;
  count_t: 0..MSDUS;
  retry_t: 0..RETRY_LIMIT;
  loss_t: 0..LOSS_BUDGET;
  queue_index_t: 0..WIN-1;
  queue_count_t: 0..WIN;

  entry_state_e: enum { O_IDLE, O_UNSENT, O_IN_FLIGHT, O_FAILED, O_ACKED, O_DROPPED };
  orig_state_e: enum { O_READY, O_WAIT_DATA_BA, O_WAIT_BAR_BA, O_DONE };
  fate_e: enum { F_OPEN, F_ACKED, F_DROPPED };
  slot_state_e: enum { S_EMPTY, S_PENDING, S_STORED };
  message_e: enum { MSG_DATA, MSG_BAR };

  orig_entry_t: record
    state: entry_state_e;
    retries: retry_t;
    msdu: msdu_t;
  end;

  slot_record_t: record
    state: slot_state_e;
    sn: sn_t;
    msdu: msdu_t;
  end;

  message_t: record
    kind: message_e;
    sn: sn_t;
    msdu: msdu_t;
  end;

var
  -- originator
  orig_state: orig_state_e;
  orig_start: sn_t;
  orig_entry: array [sn_t] of orig_entry_t;
  orig_next_msdu: count_t;
  orig_bar_due: boolean;

  -- recipient scoreboard and reorder buffer
  recip_start: sn_t;
  recip_bitmap: array [sn_t] of boolean;
  recip_head: sn_t;
  recip_slot: array [slot_t] of slot_record_t;
  recip_any_good: boolean;

  -- medium
  data_queue: array [queue_index_t] of message_t;
  data_count: queue_count_t;
  ppdu_on_air: boolean;
  ba_valid: boolean;
  ba_ssn: sn_t;
  ba_bitmap: array [rel_t] of boolean;
  losses: loss_t;

  -- checker state
  fate: array [msdu_t] of fate_e;
  received: array [msdu_t] of boolean;
  delivered: array [msdu_t] of boolean;
  last_delivered: count_t;
  any_delivered: boolean;

function sn_add(a: sn_t; b: offset_t): sn_t;
begin
  return (a + b) % SN_MOD;
end;

function sn_diff(a: sn_t; b: sn_t): offset_t;
begin
  return (a + SN_MOD - b) % SN_MOD;
end;

function head_behind_start(): boolean;
begin
  return recip_head != recip_start & sn_diff(recip_start, recip_head) < HALF_MOD;
end;

-- The head may trail WinStartR by less than half the space after a move
function lag_ok(new_start: sn_t): boolean;
begin
  if sn_diff(recip_head, recip_start) <= WIN then
    return true;
  end;
  return sn_diff(recip_start, recip_head) + sn_diff(new_start, recip_start) < HALF_MOD;
end;

-- Clear bitmap bits that leave the window when it moves to new_start
procedure recip_move_window(new_start: sn_t);
var
  k: offset_t;
begin
  for i: rel_t do
    k := sn_add(recip_start, i);
    if sn_diff(k, recip_start) < sn_diff(new_start, recip_start) then
      recip_bitmap[k] := false;
    end;
  end;
  recip_start := new_start;
end;

-- Classify and act on a frame with a good FCS
procedure recip_commit(sn: sn_t; msdu: msdu_t);
var
  d: offset_t;
  s: slot_t;
begin
  d := sn_diff(sn, recip_start);
  recip_any_good := true;

  -- old: behind WinStartR
  if d >= HALF_MOD then
    return;
  end;

  -- window move: beyond the end, ahead by less than half the space
  if d >= WIN then
    if !lag_ok(sn_add(sn, SN_MOD - WIN + 1)) then
      return;
    end;
    recip_move_window(sn_add(sn, SN_MOD - WIN + 1));
  end;

  -- duplicate
  if recip_bitmap[sn] then
    return;
  end;

  -- refuse: the buffer ahead of the head has no room for this lap
  if sn_diff(sn, recip_head) >= WIN then
    return;
  end;

  s := sn % WIN;
  assert recip_slot[s].state = S_EMPTY "store into a held slot";
  recip_slot[s].state := S_PENDING;
  recip_slot[s].sn := sn;
  recip_slot[s].msdu := msdu;
  recip_bitmap[sn] := true;
  received[msdu] := true;
end;

-- Recipient answers a BlockAckReq
procedure recip_bar(ssn: sn_t);
var
  d: offset_t;
begin
  d := sn_diff(ssn, recip_start);
  if d > 0 & d < HALF_MOD & lag_ok(ssn) then
    recip_move_window(ssn);
  end;
end;

procedure send_block_ack();
begin
  assert !ba_valid "block ack channel busy";
  ba_valid := true;
  ba_ssn := recip_start;
  for i: rel_t do
    ba_bitmap[i] := recip_bitmap[sn_add(recip_start, i)];
  end;
end;

procedure record_fate(sn: sn_t);
var
  m: msdu_t;
begin
  m := orig_entry[sn].msdu;
  if orig_entry[sn].state = O_ACKED then
    assert received[m] "acknowledged MSDU never received";
    fate[m] := F_ACKED;
  else
    fate[m] := F_DROPPED;
  end;
end;

-- Move the originator window past acked and dropped entries
procedure orig_advance();
var
  moved_past_drop: boolean;
  fresh: sn_t;
begin
  moved_past_drop := false;
  while orig_entry[orig_start].state = O_ACKED | orig_entry[orig_start].state = O_DROPPED do
    if orig_entry[orig_start].state = O_DROPPED then
      moved_past_drop := true;
    end;
    record_fate(orig_start);
    undefine orig_entry[orig_start];
    orig_entry[orig_start].state := O_IDLE;
    orig_start := sn_add(orig_start, 1);
    fresh := sn_add(orig_start, WIN - 1);
    if orig_next_msdu < MSDUS then
      orig_entry[fresh].state := O_UNSENT;
      orig_entry[fresh].retries := 0;
      orig_entry[fresh].msdu := orig_next_msdu;
      orig_next_msdu := orig_next_msdu + 1;
    end;
  end;
  if moved_past_drop then
    orig_bar_due := true;
  end;
end;

-- Count a failed transmission of one entry
procedure orig_fail(sn: sn_t);
begin
  if orig_entry[sn].retries + 1 >= RETRY_LIMIT then
    orig_entry[sn].state := O_DROPPED;
    orig_entry[sn].retries := RETRY_LIMIT;
  else
    orig_entry[sn].state := O_FAILED;
    orig_entry[sn].retries := orig_entry[sn].retries + 1;
  end;
end;

-- Merge a block ack into the originator window
procedure orig_merge(ssn: sn_t);
var
  k: sn_t;
  d: offset_t;
begin
  -- drop entries the recipient has already passed
  d := sn_diff(ssn, orig_start);
  if d > 0 & d < HALF_MOD then
    for i: rel_t do
      k := sn_add(orig_start, i);
      if sn_diff(k, orig_start) < d & orig_entry[k].state != O_IDLE & orig_entry[k].state != O_ACKED then
        orig_entry[k].state := O_DROPPED;
      end;
    end;
  end;

  -- acknowledge by bitmap
  for i: rel_t do
    k := sn_add(ssn, i);
    if ba_bitmap[i] & sn_diff(k, orig_start) < WIN then
      if orig_entry[k].state = O_IN_FLIGHT | orig_entry[k].state = O_FAILED then
        assert received[orig_entry[k].msdu] "block ack covers an MSDU never stored";
        orig_entry[k].state := O_ACKED;
      end;
    end;
  end;
end;

procedure orig_fail_in_flight();
begin
  for i: sn_t do
    if orig_entry[i].state = O_IN_FLIGHT then
      orig_fail(i);
    end;
  end;
end;

function all_resolved(): boolean;
begin
  return orig_next_msdu = MSDUS & orig_entry[orig_start].state = O_IDLE;
end;

function window_has_work(): boolean;
begin
  for i: rel_t do
    if orig_entry[sn_add(orig_start, i)].state = O_UNSENT | orig_entry[sn_add(orig_start, i)].state = O_FAILED then
      return true;
    end;
  end;
  return false;
end;

function medium_idle(): boolean;
begin
  return !ppdu_on_air & data_count = 0 & !ba_valid;
end;

function buffer_empty(): boolean;
begin
  for s: slot_t do
    if recip_slot[s].state != S_EMPTY then
      return false;
    end;
  end;
  return true;
end;

procedure push_message(kind: message_e; sn: sn_t; msdu: msdu_t);
begin
  assert data_count < WIN "data queue overflow";
  data_queue[data_count].kind := kind;
  data_queue[data_count].sn := sn;
  if kind = MSG_DATA then
    data_queue[data_count].msdu := msdu;
  end;
  data_count := data_count + 1;
end;

procedure pop_message();
begin
  for i: queue_index_t do
    if i + 1 < data_count then
      data_queue[i] := data_queue[i + 1];
    end;
  end;
  data_count := data_count - 1;
  undefine data_queue[data_count];
end;

startstate "reset"
begin
  undefine orig_entry;
  for i: sn_t do
    orig_entry[i].state := O_IDLE;
  end;
  orig_state := O_READY;
  orig_start := 0;
  for i: rel_t do
    orig_entry[i].state := O_UNSENT;
    orig_entry[i].retries := 0;
    orig_entry[i].msdu := i;
  end;
  orig_next_msdu := WIN;
  orig_bar_due := false;

  recip_start := 0;
  recip_head := 0;
  for i: sn_t do
    recip_bitmap[i] := false;
  end;
  undefine recip_slot;
  for s: slot_t do
    recip_slot[s].state := S_EMPTY;
  end;
  recip_any_good := false;

  undefine data_queue;
  data_count := 0;
  ppdu_on_air := false;
  ba_valid := false;
  undefine ba_ssn;
  undefine ba_bitmap;
  losses := 0;

  for m: msdu_t do
    fate[m] := F_OPEN;
    received[m] := false;
    delivered[m] := false;
  end;
  last_delivered := 0;
  any_delivered := false;
end;

-- Originator sends a BlockAckReq when one is due
rule "originator sends BlockAckReq"
  orig_state = O_READY & orig_bar_due & medium_idle()
==>
begin
  push_message(MSG_BAR, orig_start, 0);
  ppdu_on_air := true;
  orig_state := O_WAIT_BAR_BA;
end;

-- Originator sends every unsent and failed MPDU of its window
rule "originator sends A-MPDU"
  orig_state = O_READY & !orig_bar_due & medium_idle() & window_has_work()
==>
var
  k: sn_t;
begin
  for i: rel_t do
    k := sn_add(orig_start, i);
    if orig_entry[k].state = O_UNSENT | orig_entry[k].state = O_FAILED then
      push_message(MSG_DATA, k, orig_entry[k].msdu);
      orig_entry[k].state := O_IN_FLIGHT;
    end;
  end;
  ppdu_on_air := true;
  orig_state := O_WAIT_DATA_BA;
end;

-- Medium loses the next frame, or its FCS fails
rule "medium loses frame"
  data_count > 0 & losses < LOSS_BUDGET
==>
begin
  pop_message();
  losses := losses + 1;
end;

-- Recipient takes the next frame with a good FCS
rule "recipient receives frame"
  data_count > 0
==>
begin
  switch data_queue[0].kind
  case MSG_DATA:
    recip_commit(data_queue[0].sn, data_queue[0].msdu);
  case MSG_BAR:
    recip_bar(data_queue[0].sn);
    send_block_ack();
  end;
  pop_message();
end;

-- Receive end: answer an A-MPDU with at least one good MPDU
rule "recipient receive end"
  ppdu_on_air & data_count = 0
==>
begin
  if orig_state = O_WAIT_DATA_BA & recip_any_good then
    send_block_ack();
  end;
  recip_any_good := false;
  ppdu_on_air := false;
end;

rule "medium loses block ack"
  ba_valid & losses < LOSS_BUDGET
==>
begin
  ba_valid := false;
  undefine ba_ssn;
  undefine ba_bitmap;
  losses := losses + 1;
end;

-- Originator takes a block ack
rule "originator receives block ack"
  ba_valid & !ppdu_on_air
==>
begin
  switch orig_state
  case O_WAIT_DATA_BA:
    orig_merge(ba_ssn);
    orig_fail_in_flight();
  case O_WAIT_BAR_BA:
    orig_merge(ba_ssn);
    orig_bar_due := false;
  else
    error "block ack while no response is expected";
  end;
  ba_valid := false;
  undefine ba_ssn;
  undefine ba_bitmap;
  orig_advance();
  if all_resolved() then
    orig_state := O_DONE;
  else
    orig_state := O_READY;
  end;
end;

-- Originator response timeout
rule "originator response timeout"
  (orig_state = O_WAIT_DATA_BA | orig_state = O_WAIT_BAR_BA) & medium_idle()
==>
begin
  if orig_state = O_WAIT_DATA_BA then
    orig_fail_in_flight();
  end;
  orig_bar_due := true;
  orig_advance();
  if all_resolved() then
    orig_state := O_DONE;
  else
    orig_state := O_READY;
  end;
end;

-- Drain result: the MPDU reached host memory
ruleset s: slot_t do
  rule "drain result"
    recip_slot[s].state = S_PENDING
  ==>
  begin
    recip_slot[s].state := S_STORED;
  end;
end;

-- Release step: release the head, or pass empty slots up to WinStartR
rule "release step"
  recip_slot[recip_head % WIN].state = S_STORED | head_behind_start()
==>
var
  s: slot_t;
  m: msdu_t;
begin
  s := recip_head % WIN;
  if recip_slot[s].state = S_STORED then
    assert recip_slot[s].sn = recip_head "head slot holds another SN";
    m := recip_slot[s].msdu;
    assert !delivered[m] "MSDU delivered twice";
    assert !any_delivered | m > last_delivered "MSDU delivered out of order";
    delivered[m] := true;
    last_delivered := m;
    any_delivered := true;
    undefine recip_slot[s];
    recip_slot[s].state := S_EMPTY;
    recip_head := sn_add(recip_head, 1);
  elsif recip_slot[s].state = S_EMPTY then
    while recip_slot[recip_head % WIN].state = S_EMPTY & head_behind_start() do
      recip_head := sn_add(recip_head, 1);
    end;
  end;
end;

-- Hole timeout: pass the hole and move WinStartR up to the new head
rule "hole timeout"
  recip_slot[recip_head % WIN].state = S_EMPTY
  & sn_diff(recip_head, recip_start) <= WIN
  & !buffer_empty()
==>
var
  d: offset_t;
begin
  while recip_slot[recip_head % WIN].state = S_EMPTY do
    recip_head := sn_add(recip_head, 1);
  end;
  d := sn_diff(recip_head, recip_start);
  if d > 0 & d <= WIN then
    recip_move_window(recip_head);
  end;
end;

-- Everything resolved and quiet
rule "complete"
  orig_state = O_DONE & medium_idle() & buffer_empty()
  & !head_behind_start()
==>
begin
end;

invariant "acknowledged MSDUs are delivered at the end"
  (orig_state = O_DONE & medium_idle() & buffer_empty())
  -> forall m: msdu_t do
       fate[m] != F_OPEN
       & (fate[m] = F_ACKED -> delivered[m])
       & (delivered[m] | fate[m] = F_DROPPED)
     end;

invariant "window entries in range"
  forall i: sn_t do
    orig_entry[i].state != O_IDLE -> sn_diff(i, orig_start) < WIN
  end;

invariant "recipient bitmap inside its window"
  forall i: sn_t do
    recip_bitmap[i] -> sn_diff(i, recip_start) < WIN
  end;

invariant "held slots lie between head and head plus window"
  forall s: slot_t do
    recip_slot[s].state != S_EMPTY
    -> (recip_slot[s].sn % WIN = s & sn_diff(recip_slot[s].sn, recip_head) < WIN)
  end;

invariant "slots between WinStartR and head are acknowledged"
  forall i: rel_t do
    (sn_diff(recip_head, recip_start) <= WIN & i < sn_diff(recip_head, recip_start))
    -> recip_bitmap[sn_add(recip_start, i)]
  end;

invariant "head trails WinStartR by less than half the space"
  sn_diff(recip_start, recip_head) < HALF_MOD | sn_diff(recip_head, recip_start) <= WIN;
