-- Compare, retire and release pipeline, cycle by cycle

const
  PARTITION: 4;
  GROUP: 2;
  PROGRAM: 4;
  MARKS: 1;

type
  thread_t: 0..1;
  index_t: 0..PARTITION - 1;
  count_t: 0..PARTITION;
  seq_t: 0..PROGRAM;
  slot_t: 0..GROUP - 1;
  group_count_t: 0..GROUP;

  entry_t: record
    valid: boolean;
    complete: boolean;
    value: boolean;
    store: boolean;
    marked: boolean;
    seq: seq_t;
  end;

  snapshot_t: record
    complete: boolean;
    value: boolean;
    store: boolean;
    marked: boolean;
    seq: seq_t;
  end;

var
  rob: array [thread_t] of array [index_t] of entry_t;
  head: array [thread_t] of index_t;
  tail: array [thread_t] of index_t;
  count: array [thread_t] of count_t;

  -- Compare stage register
  group_valid: boolean;
  group_start: index_t;
  group_count: group_count_t;
  group_entry: array [thread_t] of array [slot_t] of snapshot_t;

  dispatched: array [thread_t] of seq_t;
  retired: seq_t;
  stores_retired: seq_t;
  stores_released: seq_t;
  fault_used: boolean;
  recoveries: 0..3;
  marks_used: 0..MARKS;
  refetches: 0..MARKS;

function wrap(i: 0..2 * PARTITION): index_t;
begin
  if i >= PARTITION then
    return i - PARTITION;
  else
    return i;
  endif;
end;

-- Distance of an entry from the head of its partition
function offset(i: index_t; h: index_t): count_t;
begin
  if i >= h then
    return i - h;
  else
    return i + PARTITION - h;
  endif;
end;

function is_store(seq: seq_t): boolean;
begin
  return seq = 1 | seq = 3;
end;

procedure clear_group();
begin
  group_valid := false;
  group_count := 0;
  undefine group_start;
  undefine group_entry;
end;

-- Read up to GROUP pairs starting at an index
procedure read_group(start: index_t; available: count_t);
var n: group_count_t;
begin
  clear_group();
  n := 0;
  for s: slot_t do
    if s < available then
      n := n + 1;
      for t: thread_t do
        group_entry[t][s].complete := rob[t][wrap(start + s)].complete;
        group_entry[t][s].value := rob[t][wrap(start + s)].value;
        group_entry[t][s].store := rob[t][wrap(start + s)].store;
        group_entry[t][s].marked := rob[t][wrap(start + s)].marked;
        group_entry[t][s].seq := rob[t][wrap(start + s)].seq;
      endfor;
    endif;
  endfor;
  if n > 0 then
    group_valid := true;
    group_start := start;
    group_count := n;
  endif;
end;

-- Thread flush of one copy: empty its partition and restart it at the
-- retired instruction, while the other copy keeps its entries
procedure thread_flush(t: thread_t);
begin
  for i: index_t do
    rob[t][i].valid := false;
    undefine rob[t][i].complete;
    undefine rob[t][i].value;
    undefine rob[t][i].store;
    undefine rob[t][i].marked;
    undefine rob[t][i].seq;
  endfor;
  tail[t] := head[t];
  count[t] := 0;
  dispatched[t] := retired;
end;

-- Recovery flush: empty both partitions, restart at the retired instruction
procedure recovery_flush();
begin
  for t: thread_t do
    thread_flush(t);
  endfor;
  clear_group();
end;

-- Whether the retire stage ends the cycle in a recovery or a refetch
function flushes(): boolean;
begin
  if !group_valid then
    return false;
  endif;
  for s: slot_t do
    if s < group_count then
      if group_entry[0][s].marked | group_entry[1][s].marked then
        return s = 0;
      endif;
      if !group_entry[0][s].complete | !group_entry[1][s].complete then
        return false;
      endif;
      if group_entry[0][s].value != group_entry[1][s].value
         | group_entry[0][s].seq != group_entry[1][s].seq then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

-- Whether a store can be waiting for the port after the retire stage
function store_waiting(): boolean;
begin
  if stores_released < stores_retired then
    return true;
  endif;
  if group_valid then
    for s: slot_t do
      if s < group_count then
        if group_entry[0][s].store then
          return true;
        endif;
      endif;
    endfor;
  endif;
  return false;
end;

-- Whether a copy can dispatch after the retire stage
function can_dispatch(): boolean;
begin
  for t: thread_t do
    if dispatched[t] < PROGRAM & (count[t] < PARTITION | group_valid) then
      return true;
    endif;
  endfor;
  return false;
end;

startstate "reset"
  for t: thread_t do
    for i: index_t do
      rob[t][i].valid := false;
      undefine rob[t][i].complete;
      undefine rob[t][i].value;
      undefine rob[t][i].store;
      undefine rob[t][i].marked;
      undefine rob[t][i].seq;
    endfor;
    head[t] := 0;
    tail[t] := 0;
    count[t] := 0;
    dispatched[t] := 0;
  endfor;
  clear_group();
  retired := 0;
  stores_retired := 0;
  stores_released := 0;
  fault_used := false;
  recoveries := 0;
  marks_used := 0;
  refetches := 0;
end;

-- One clock cycle with the inputs the environment chooses
-- The event is none, an upset of thread 1's completion, or a refetch mark on
-- thread 0's completion
ruleset dispatch_now: boolean;
        complete0: 0..PARTITION;
        complete1: 0..PARTITION;
        event: 0..2;
        release_ready: boolean do
  -- Take only inputs that can change the next state. Completing an empty or
  -- complete entry, an event that misses its entry, a dispatch or release with
  -- nothing to move and any input of a flushing cycle repeat the next state of
  -- other inputs. The terms run in this order because an entry is read only
  -- after an earlier term found it valid.
  rule "cycle"
    (retired < PROGRAM | stores_released < stores_retired)
    & (complete0 = PARTITION
       | (rob[0][complete0].valid
          & (!rob[0][complete0].complete
             | (event = 2 & marks_used < MARKS & !rob[0][complete0].store))))
    & (complete1 = PARTITION
       | (rob[1][complete1].valid
          & (!rob[1][complete1].complete | (event = 1 & !fault_used))))
    & (event = 0
       | (event = 1 & complete1 < PARTITION & !fault_used)
       | (event = 2 & complete0 < PARTITION & marks_used < MARKS
          & !rob[0][complete0].store))
    & (!dispatch_now | can_dispatch())
    & (!release_ready | store_waiting())
    & (!flushes() | (!dispatch_now & complete0 = PARTITION & complete1 = PARTITION & event = 0))
  ==>
  var
    retire_count: group_count_t;
    diverged: boolean;
    stop: boolean;
    full: boolean;
    next_start: index_t;
    available: count_t;
    refetch: array [thread_t] of boolean;
    complete_at: array [thread_t] of 0..PARTITION;
  begin
    -- Retire stage: leading complete pairs that agree
    -- A marked slot is not compared. A marked oldest entry refetches its own
    -- copy, and the other copy waits.
    retire_count := 0;
    diverged := false;
    stop := false;
    for t: thread_t do
      refetch[t] := false;
    endfor;
    if group_valid then
      if group_start != head[0] | group_start != head[1] then
        error "compare group is not at the head";
      endif;
      for s: slot_t do
        if !stop & s < group_count then
          if group_entry[0][s].marked | group_entry[1][s].marked then
            stop := true;
            if s = 0 then
              for t: thread_t do
                refetch[t] := group_entry[t][0].marked;
              endfor;
            endif;
          elsif group_entry[0][s].complete & group_entry[1][s].complete then
            if group_entry[0][s].value = group_entry[1][s].value
               & group_entry[0][s].seq = group_entry[1][s].seq then
              if group_entry[0][s].seq != retired then
                error "retirement out of order or repeated";
              endif;
              if group_entry[0][s].marked | group_entry[1][s].marked then
                error "a marked load retired";
              endif;
              retired := retired + 1;
              if group_entry[0][s].store then
                stores_retired := stores_retired + 1;
              endif;
              retire_count := retire_count + 1;
            else
              diverged := true;
              stop := true;
            endif;
          else
            stop := true;
          endif;
        endif;
      endfor;
    endif;

    -- Free the retired entries
    for t: thread_t do
      for s: slot_t do
        if s < retire_count then
          rob[t][head[t]].valid := false;
          undefine rob[t][head[t]].complete;
          undefine rob[t][head[t]].value;
          undefine rob[t][head[t]].store;
          undefine rob[t][head[t]].marked;
          undefine rob[t][head[t]].seq;
          head[t] := wrap(head[t] + 1);
          count[t] := count[t] - 1;
        endif;
      endfor;
    endfor;

    -- Release one retired store when the port is ready
    if release_ready & stores_released < stores_retired then
      stores_released := stores_released + 1;
    endif;

    if diverged then
      if recoveries < 3 then
        recoveries := recoveries + 1;
      endif;
      recovery_flush();
    elsif refetch[0] | refetch[1] then
      for t: thread_t do
        if refetch[t] then
          thread_flush(t);
          if refetches < MARKS then
            refetches := refetches + 1;
          endif;
        endif;
      endfor;
      clear_group();
    else
      -- Compare stage: look ahead after a full group, reread after a bubble.
      -- Only the offsets that both copies hold are read.
      full := group_valid & retire_count = group_count;
      if full | !group_valid then
        next_start := head[0];
        if count[0] < count[1] then
          available := count[0];
        else
          available := count[1];
        endif;
        read_group(next_start, available);
      else
        clear_group();
      endif;

      -- Completion of one entry per thread. A load may also be marked for
      -- refetch, because an older store of its copy resolved after it.
      complete_at[0] := complete0;
      complete_at[1] := complete1;
      for t: thread_t do
        if complete_at[t] < PARTITION then
          if rob[t][complete_at[t]].valid then
            rob[t][complete_at[t]].complete := true;
            if t = 1 & event = 1 & !fault_used then
              rob[1][complete_at[t]].value := !rob[1][complete_at[t]].value;
              fault_used := true;
            endif;
            if t = 0 & event = 2 & marks_used < MARKS & !rob[0][complete_at[t]].store then
              rob[0][complete_at[t]].marked := true;
              marks_used := marks_used + 1;
            endif;
          endif;
        endif;
      endfor;

      -- Dispatch into each copy in program order from its own restart point
      for t: thread_t do
        if dispatch_now & dispatched[t] < PROGRAM & count[t] < PARTITION then
          rob[t][tail[t]].valid := true;
          rob[t][tail[t]].complete := false;
          rob[t][tail[t]].value := false;
          rob[t][tail[t]].store := is_store(dispatched[t]);
          rob[t][tail[t]].marked := false;
          rob[t][tail[t]].seq := dispatched[t];
          tail[t] := wrap(tail[t] + 1);
          count[t] := count[t] + 1;
          dispatched[t] := dispatched[t] + 1;
        endif;
      endfor;
    endif;
  end;
endruleset;

rule "finished"
  retired = PROGRAM & stores_released = stores_retired
==>
begin
end;

invariant "partitions stay aligned"
  head[0] = head[1]
  & forall t: thread_t do forall i: index_t do
      rob[t][i].valid -> (offset(i, head[t]) < count[t] & rob[t][i].seq = retired + offset(i, head[t]))
    end end;

invariant "no store leaves before retirement"
  stores_released <= stores_retired;

invariant "a single upset is recovered once, and a mark costs no recovery"
  recoveries <= 1 & (recoveries = 0 | fault_used);
