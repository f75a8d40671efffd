-- Redundant store release, replay and mode-switch protocol

const
  NUM_STORES: 2;
  REPLAY_FAIL_LIMIT: 2;
  WINDOW: 2;
  CHANNEL_SLOTS: 6;

type
  copy_t: 0..1;
  seq_t: 0..NUM_STORES;
  value_t: 0..3;
  fault_t: enum { FAULT_NONE, FAULT_TRANSIENT, FAULT_PERMANENT, FAULT_QUEUE_UPSET };
  mode_t: enum { MODE_REDUNDANT, MODE_SPLIT };
  switch_t: enum { SWITCH_NONE, SWITCH_PENDING, SWITCH_STOP, SWITCH_DRAIN, SWITCH_DONE };
  msg_kind_t: enum { MSG_RESULT, MSG_STORE, MSG_ACK };

  msg_t: record
    kind: msg_kind_t;
    copy: copy_t;
    seq: seq_t;
    value: value_t;
  end;

  slot_t: record
    valid: boolean;
    msg: msg_t;
  end;

var
  fault: fault_t;
  fault_used: boolean;
  mode: mode_t;
  switch_state: switch_t;
  fatal: boolean;

  -- Copies: next store to execute
  issue_seq: array [copy_t] of seq_t;

  -- Comparator: next pair to compare, the copies' results for it
  retired: seq_t;
  result_valid: array [copy_t] of boolean;
  result_value: array [copy_t] of value_t;
  last_recovery_seq: seq_t;
  failed_replays: 0..REPLAY_FAIL_LIMIT;
  detections_at_seq: 0..REPLAY_FAIL_LIMIT + 1;

  -- Release gate: committed stores of thread 0 and the retained copies
  committed: seq_t;
  released: seq_t;
  queue_value: array [seq_t] of value_t;
  retained_value: array [seq_t] of value_t;
  store_outstanding: boolean;

  -- Memory: how many stores arrived and the last value
  memory_writes: seq_t;
  memory_value: value_t;

  -- Interrupt
  irq_pending: boolean;
  irq_taken: boolean;
  irq_seq: seq_t;
  unresolved_divergence: boolean;

  -- The waiting switch restarted on a trap of the replaying thread, and the
  -- replays that a transient fault has cost
  restarted_on_trap: boolean;
  replays: 0..REPLAY_FAIL_LIMIT + 1;

  channel: array [0..CHANNEL_SLOTS - 1] of slot_t;

function correct_value(seq: seq_t): value_t;
begin
  return seq + 1;
end;

procedure send(kind: msg_kind_t; copy: copy_t; seq: seq_t; value: value_t);
var placed: boolean;
begin
  placed := false;
  for i: 0..CHANNEL_SLOTS - 1 do
    if !placed & !channel[i].valid then
      channel[i].valid := true;
      channel[i].msg.kind := kind;
      channel[i].msg.copy := copy;
      channel[i].msg.seq := seq;
      channel[i].msg.value := value;
      placed := true;
    endif;
  endfor;
  assert placed "channel full";
end;

procedure drop(i: 0..CHANNEL_SLOTS - 1);
begin
  channel[i].valid := false;
  undefine channel[i].msg;
end;

-- Remove every unretired result of both copies and restart at the retired pair
procedure recovery_flush();
begin
  for i: 0..CHANNEL_SLOTS - 1 do
    if channel[i].valid & channel[i].msg.kind = MSG_RESULT then
      drop(i);
    endif;
  endfor;
  for c: copy_t do
    issue_seq[c] := retired;
    result_valid[c] := false;
    undefine result_value[c];
  endfor;
end;

function in_flight(c: copy_t): 0..NUM_STORES;
var n: 0..NUM_STORES;
begin
  n := 0;
  for i: 0..CHANNEL_SLOTS - 1 do
    if channel[i].valid & channel[i].msg.kind = MSG_RESULT & channel[i].msg.copy = c then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function finished(): boolean;
begin
  return fatal
       | (memory_writes = NUM_STORES & !store_outstanding
          & (!irq_pending | irq_taken)
          & (switch_state = SWITCH_NONE | switch_state = SWITCH_DONE));
end;

startstate "reset"
  fault := FAULT_NONE;
  fault_used := false;
  mode := MODE_REDUNDANT;
  switch_state := SWITCH_NONE;
  fatal := false;
  for c: copy_t do
    issue_seq[c] := 0;
    result_valid[c] := false;
    undefine result_value[c];
  endfor;
  retired := 0;
  last_recovery_seq := NUM_STORES;
  failed_replays := 0;
  detections_at_seq := 0;
  committed := 0;
  released := 0;
  undefine queue_value;
  undefine retained_value;
  store_outstanding := false;
  memory_writes := 0;
  memory_value := 0;
  irq_pending := false;
  irq_taken := false;
  undefine irq_seq;
  unresolved_divergence := false;
  restarted_on_trap := false;
  replays := 0;
  for i: 0..CHANNEL_SLOTS - 1 do
    channel[i].valid := false;
    undefine channel[i].msg;
  endfor;
end;

-- Choose the fault scenario once, before anything runs
ruleset f: fault_t do
  rule "choose fault"
    !fault_used & fault = FAULT_NONE & f != FAULT_NONE & retired = 0
    & issue_seq[0] = 0 & issue_seq[1] = 0
  ==>
    fault := f;
  end;
endruleset;

-- A copy executes its next store and sends the result to the comparator
ruleset c: copy_t do
  rule "copy executes"
    !fatal & issue_seq[c] < NUM_STORES & issue_seq[c] < retired + WINDOW
    & switch_state != SWITCH_STOP & switch_state != SWITCH_DRAIN
    & (mode = MODE_REDUNDANT | c = 0)
  ==>
  var v: value_t;
  begin
    v := correct_value(issue_seq[c]);
    if c = 1 & issue_seq[c] = 1 & fault = FAULT_PERMANENT then
      v := 3;
    endif;
    if c = 1 & issue_seq[c] = 1 & fault = FAULT_TRANSIENT & !fault_used then
      v := 3;
      fault_used := true;
    endif;
    send(MSG_RESULT, c, issue_seq[c], v);
    issue_seq[c] := issue_seq[c] + 1;
  end;
endruleset;

-- The comparator takes a result
ruleset i: 0..CHANNEL_SLOTS - 1 do
  rule "comparator receives result"
    channel[i].valid & channel[i].msg.kind = MSG_RESULT
    & !result_valid[channel[i].msg.copy]
    & channel[i].msg.seq <= retired
  ==>
  var c: copy_t;
  begin
    c := channel[i].msg.copy;
    if channel[i].msg.seq != retired then
      error "result of a pair that already retired";
    endif;
    result_valid[c] := true;
    result_value[c] := channel[i].msg.value;
    drop(i);
  end;
endruleset;

-- Retire or replay the oldest pair. Nothing retires after the drain flush.
rule "comparator decides"
  !fatal & retired < NUM_STORES & switch_state != SWITCH_DRAIN
  & result_valid[0] & (result_valid[1] | mode = MODE_SPLIT)
==>
begin
  if mode = MODE_SPLIT | result_value[0] = result_value[1] then
    -- Agreed: commit thread 0's store and retain thread 1's copy. A diverged
    -- pair may retire in split mode, on copy 0 only, once the switch that
    -- waited for it restarted on a trap.
    if mode = MODE_REDUNDANT & !result_valid[1] then
      error "a pair retired unchecked in redundant mode";
    endif;
    if mode = MODE_SPLIT & unresolved_divergence & !restarted_on_trap then
      error "a diverged pair retired after a switch that did not wait for it";
    endif;
    unresolved_divergence := false;
    queue_value[retired] := result_value[0];
    if mode = MODE_REDUNDANT then
      retained_value[retired] := result_value[1];
    else
      retained_value[retired] := result_value[0];
    endif;
    committed := committed + 1;
    retired := retired + 1;
    detections_at_seq := 0;
    for k: copy_t do
      result_valid[k] := false;
      undefine result_value[k];
    endfor;
    if switch_state = SWITCH_PENDING then
      switch_state := SWITCH_STOP;
    endif;
  else
    -- Divergence: replay, counting detections at one pair
    if last_recovery_seq = retired then
      detections_at_seq := detections_at_seq + 1;
    else
      detections_at_seq := 1;
    endif;
    last_recovery_seq := retired;
    unresolved_divergence := true;
    if fault = FAULT_TRANSIENT then
      replays := replays + 1;
    endif;
    if detections_at_seq > REPLAY_FAIL_LIMIT then
      fatal := true;
    else
      recovery_flush();
      if switch_state = SWITCH_STOP then
        switch_state := SWITCH_PENDING;
      endif;
    endif;
  endif;
end;

-- An upset flips thread 0's queued store after the pair agreed
rule "store queue upset"
  fault = FAULT_QUEUE_UPSET & !fault_used & committed > released & !store_outstanding
==>
begin
  queue_value[released] := 3;
  fault_used := true;
end;

-- Release the oldest committed store after a second comparison
rule "release store"
  !fatal & committed > released & !store_outstanding
==>
begin
  if queue_value[released] != retained_value[released] then
    fatal := true;
  else
    send(MSG_STORE, 0, released, queue_value[released]);
    store_outstanding := true;
  endif;
end;

-- Memory performs a store and acknowledges it
ruleset i: 0..CHANNEL_SLOTS - 1 do
  rule "memory receives store"
    channel[i].valid & channel[i].msg.kind = MSG_STORE
  ==>
  begin
    if channel[i].msg.seq != memory_writes then
      error "store out of order or duplicated";
    endif;
    memory_value := channel[i].msg.value;
    memory_writes := memory_writes + 1;
    send(MSG_ACK, 0, channel[i].msg.seq, channel[i].msg.value);
    drop(i);
  end;
endruleset;

ruleset i: 0..CHANNEL_SLOTS - 1 do
  rule "release gate receives ack"
    channel[i].valid & channel[i].msg.kind = MSG_ACK
  ==>
  begin
    if !store_outstanding | channel[i].msg.seq != released then
      error "acknowledge without an outstanding store";
    endif;
    store_outstanding := false;
    undefine retained_value[released];
    undefine queue_value[released];
    released := released + 1;
    drop(i);
  end;
endruleset;

-- Software requests a switch to split mode
--
-- A switch requested while a replayed pair has not yet retired waits until
-- the pair retires or its thread traps, because the drain would otherwise
-- finish the switch and run the diverged pair on one copy unchecked. The stop
-- step lets the pairs in flight retire, and a divergence there sends the
-- switch back to waiting. A write just ahead of a divergence report lets the
-- drain flush remove the diverged pair before its compare, so the fault then
-- costs no replay.
rule "mode write"
  switch_state = SWITCH_NONE & mode = MODE_REDUNDANT & !fatal
==>
begin
  if unresolved_divergence then
    switch_state := SWITCH_PENDING;
  else
    switch_state := SWITCH_STOP;
  endif;
end;

-- The drain flush removes every unretired result of both copies
rule "drain flush"
  switch_state = SWITCH_STOP & !fatal
==>
begin
  recovery_flush();
  switch_state := SWITCH_DRAIN;
end;

-- The drain ends when every committed store is out
rule "switch completes"
  switch_state = SWITCH_DRAIN & !fatal & committed = released & !store_outstanding
==>
begin
  mode := MODE_SPLIT;
  switch_state := SWITCH_DONE;
end;

-- An interrupt line rises and is later taken by both copies at one pair,
-- never during a switch. Its thread flush clears the failed-replay count,
-- and committed stores keep leaving.
rule "interrupt raised"
  !irq_pending & !fatal
==>
begin
  irq_pending := true;
end;

-- A trap of the replaying thread restarts a waiting switch.
rule "interrupt taken"
  irq_pending & !irq_taken & !fatal & switch_state != SWITCH_STOP
  & switch_state != SWITCH_DRAIN & !result_valid[0] & !result_valid[1]
==>
begin
  irq_taken := true;
  irq_seq := retired;
  detections_at_seq := 0;
  recovery_flush();
  if switch_state = SWITCH_PENDING then
    switch_state := SWITCH_STOP;
    restarted_on_trap := true;
  endif;
end;

rule "finished"
  finished()
==>
begin
end;

invariant "no store before agreement"
  released <= committed & committed <= retired;

invariant "memory holds only agreed values"
  memory_writes = 0 | memory_value = memory_writes;

invariant "mode changes only with no store in flight"
  switch_state != SWITCH_DONE | (committed = released & !store_outstanding)
  | mode = MODE_SPLIT;

invariant "nothing retires after the drain flush"
  switch_state != SWITCH_DRAIN | (!result_valid[0] & !result_valid[1]);

invariant "a transient fault is recovered"
  !(fatal & (fault = FAULT_NONE | fault = FAULT_TRANSIENT));

invariant "a transient fault costs at most one replay"
  fault != FAULT_TRANSIENT | replays <= 1;

invariant "window bound"
  forall c: copy_t do issue_seq[c] <= retired + WINDOW end;
