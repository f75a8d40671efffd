-- Compare, retire and release pipeline, cycle by cycle

const
  PARTITION: 4;
  GROUP: 2;
  PROGRAM: 5;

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
    seq: seq_t;
  end;

  snapshot_t: record
    complete: boolean;
    value: boolean;
    store: boolean;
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

  dispatched: seq_t;
  retired: seq_t;
  stores_retired: seq_t;
  stores_released: seq_t;
  fault_used: boolean;
  recoveries: 0..3;

function wrap(i: 0..2 * PARTITION): index_t;
begin
  if i >= PARTITION then
    return i - PARTITION;
  else
    return i;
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

-- Recovery flush: empty both partitions, restart at the retired instruction
procedure recovery_flush();
begin
  for t: thread_t do
    for i: index_t do
      rob[t][i].valid := false;
      undefine rob[t][i].complete;
      undefine rob[t][i].value;
      undefine rob[t][i].store;
      undefine rob[t][i].seq;
    endfor;
    tail[t] := head[t];
    count[t] := 0;
  endfor;
  dispatched := retired;
  clear_group();
end;

startstate "reset"
  for t: thread_t do
    for i: index_t do
      rob[t][i].valid := false;
      undefine rob[t][i].complete;
      undefine rob[t][i].value;
      undefine rob[t][i].store;
      undefine rob[t][i].seq;
    endfor;
    head[t] := 0;
    tail[t] := 0;
    count[t] := 0;
  endfor;
  clear_group();
  dispatched := 0;
  retired := 0;
  stores_retired := 0;
  stores_released := 0;
  fault_used := false;
  recoveries := 0;
end;

-- One clock cycle with the inputs the environment chooses
ruleset dispatch_now: boolean;
        complete0: 0..PARTITION;
        complete1: 0..PARTITION;
        upset: boolean;
        release_ready: boolean do
  rule "cycle"
    retired < PROGRAM | stores_released < stores_retired
  ==>
  var
    retire_count: group_count_t;
    diverged: boolean;
    stop: boolean;
    full: boolean;
    next_start: index_t;
    available: count_t;
  begin
    -- Retire stage: leading complete pairs that agree
    retire_count := 0;
    diverged := false;
    stop := false;
    if group_valid then
      if group_start != head[0] | group_start != head[1] then
        error "compare group is not at the head";
      endif;
      for s: slot_t do
        if !stop & s < group_count then
          if group_entry[0][s].complete & group_entry[1][s].complete then
            if group_entry[0][s].value = group_entry[1][s].value
               & group_entry[0][s].seq = group_entry[1][s].seq then
              if group_entry[0][s].seq != retired then
                error "retirement out of order or repeated";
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
    else
      -- Compare stage: look ahead after a full group, reread after a bubble
      full := group_valid & retire_count = group_count;
      if full | !group_valid then
        next_start := head[0];
        available := count[0];
        read_group(next_start, available);
      else
        clear_group();
      endif;

      -- Completion of one entry per thread
      for t: thread_t do
        if t = 0 & complete0 < PARTITION then
          if rob[0][complete0].valid then
            rob[0][complete0].complete := true;
          endif;
        endif;
        if t = 1 & complete1 < PARTITION then
          if rob[1][complete1].valid then
            rob[1][complete1].complete := true;
            if upset & !fault_used then
              rob[1][complete1].value := !rob[1][complete1].value;
              fault_used := true;
            endif;
          endif;
        endif;
      endfor;

      -- Dispatch one pair, aligned in both partitions
      if dispatch_now & dispatched < PROGRAM & count[0] < PARTITION then
        for t: thread_t do
          rob[t][tail[t]].valid := true;
          rob[t][tail[t]].complete := false;
          rob[t][tail[t]].value := false;
          rob[t][tail[t]].store := is_store(dispatched);
          rob[t][tail[t]].seq := dispatched;
          tail[t] := wrap(tail[t] + 1);
          count[t] := count[t] + 1;
        endfor;
        dispatched := dispatched + 1;
      endif;
    endif;
  end;
endruleset;

rule "finished"
  retired = PROGRAM & stores_released = stores_retired
==>
begin
end;

invariant "partitions stay aligned"
  head[0] = head[1] & tail[0] = tail[1] & count[0] = count[1];

invariant "no store leaves before retirement"
  stores_released <= stores_retired;

invariant "a single upset is recovered once"
  recoveries <= 1;
