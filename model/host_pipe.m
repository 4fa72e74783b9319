-- Host ownership in the tag pipeline, cycle by cycle: the directory is read in the
-- RAM stage and written at commit, with per-line order from the ordering queue,
-- the completion class, send-back and wake-up, and the two forwarding paths of the
-- plan (directory writes and way choices to younger operations of the same set,
-- and recall events into operations between the RAM stage and commit). A host
-- request brings its line in before its grant, and takes its directory entry as
-- pending at the commit that starts that fetch. A request that recalls a victim
-- gets the victim's entry as pending at the commit of the recall answer.

const
  NUM_LINES: 2;
  QUEUE_SLOTS: 3;
  CPL_SLOTS: 6;
  OPS_BUDGET: 3;
  FORWARD: true;
  WAIT_LINE_RECALL: true;
  TAKE_AT_FETCH: true;
  TAKE_AT_ANSWER: true;

type
  line_t: 0..NUM_LINES-1;
  qidx_t: 0..QUEUE_SLOTS-1;
  cidx_t: 0..CPL_SLOTS-1;
  stage_t: 1..4;
  kind_t: enum { K_READ_SHARED, K_GPU_WRITE, K_CLEAN_EVICT, K_RECALL_ACK, K_GRANT_ACK };
  wait_t: enum { W_NONE, W_RECALL, W_FETCH };

  -- What an operation has read of the one-way directory set. A pending entry belongs
  -- to the request of its line that is fetching it, and the host has no copy yet.
  snap_t: record
    valid: boolean;
    line: line_t;
    pending: boolean;
  end;

  op_t: record
    kind: kind_t;
    line: line_t;
    qslot: qidx_t;
    from_queue: boolean;
    snap: snap_t;
    recall_seen: boolean;
  end;

  slot_t: record
    valid: boolean;
    op: op_t;
  end;

  qentry_t: record
    valid: boolean;
    kind: kind_t;
    line: line_t;
    age: 0..OPS_BUDGET;
    in_flight: boolean;
    wait: wait_t;
    wait_line: line_t;
    fetched: boolean;
    evictions: 0..2;
  end;

  centry_t: record
    valid: boolean;
    kind: kind_t;
    line: line_t;
  end;

var
  pipe: array [stage_t] of slot_t;
  queue: array [qidx_t] of qentry_t;
  cpl: array [cidx_t] of centry_t;
  dir: snap_t;
  host_holds: array [line_t] of boolean;
  recalling: array [line_t] of boolean;
  host_evicting: array [line_t] of boolean;
  -- The request that a directory eviction of the line was sent for
  victim_for: array [line_t] of record valid: boolean; line: line_t; end;
  budget: 0..OPS_BUDGET;
  next_age: 0..OPS_BUDGET;

function line_in_flight(l: line_t): boolean;
begin
  return exists s: stage_t do pipe[s].valid & pipe[s].op.line = l endexists;
end;

-- An entry may issue when it is the oldest of its line, not parked, and its line is not in flight
function queue_ready(q: qidx_t): boolean;
begin
  return queue[q].valid & !queue[q].in_flight & queue[q].wait = W_NONE &
    !line_in_flight(queue[q].line) &
    !(exists r: qidx_t do queue[r].valid & queue[r].line = queue[q].line & queue[r].age < queue[q].age endexists) &
    !(exists c: cidx_t do cpl[c].valid & cpl[c].line = queue[q].line endexists);
end;

function cpl_ready(c: cidx_t): boolean;
begin
  return cpl[c].valid & !line_in_flight(cpl[c].line);
end;

procedure add_cpl(k: kind_t; l: line_t);
var placed: boolean;
begin
  placed := false;
  for c: cidx_t do
    if !placed & !cpl[c].valid then
      cpl[c].valid := true;
      cpl[c].kind := k;
      cpl[c].line := l;
      placed := true;
    endif;
  endfor;
  assert placed "completion buffer overflow";
end;

-- A directory write at commit, seen by younger operations of the set
procedure dir_write(v: boolean; l: line_t; p: boolean);
begin
  dir.valid := v;
  if v then
    dir.line := l;
    dir.pending := p;
  else
    undefine dir.line;
    undefine dir.pending;
  endif;
  if FORWARD then
    for s: 1..3 do
      if pipe[s].valid then
        pipe[s].op.snap := dir;
      endif;
    endfor;
  endif;
end;

-- The last record of every completion wakes all recall waiters of its directory set,
-- whatever line they wait for. Both lines share the one set, so that is every waiter,
-- and a waiter whose recall is still outstanding parks again when it retries.
procedure set_event();
begin
  for q: qidx_t do
    if queue[q].valid & queue[q].wait = W_RECALL then
      queue[q].wait := W_NONE;
      undefine queue[q].wait_line;
    endif;
  endfor;
  -- Event forwarding into operations between the RAM stage and commit
  for s: 1..3 do
    if pipe[s].valid then
      pipe[s].op.recall_seen := true;
    endif;
  endfor;
end;

procedure recall_done(l: line_t);
begin
  recalling[l] := false;
  set_event();
end;

procedure send_back(op: op_t; w: wait_t; l: line_t);
begin
  queue[op.qslot].in_flight := false;
  if w = W_RECALL & (recalling[l] | !op.recall_seen) then
    queue[op.qslot].wait := W_RECALL;
    queue[op.qslot].wait_line := l;
  else
    -- The awaited recall finished while the operation was in the pipeline
    queue[op.qslot].wait := W_NONE;
  endif;
end;

procedure start_recall(l: line_t);
begin
  if !recalling[l] then
    recalling[l] := true;
  endif;
end;

procedure retire(op: op_t);
begin
  if op.from_queue then
    undefine queue[op.qslot];
    queue[op.qslot].valid := false;
    queue[op.qslot].in_flight := false;
  endif;
end;

-- Commit: decide from what the operation has read, then write the directory
procedure commit(op: op_t);
begin
  -- A request or GPU operation on a line under recall waits for the recall
  if WAIT_LINE_RECALL & (op.kind = K_READ_SHARED | op.kind = K_GPU_WRITE) & recalling[op.line] then
    send_back(op, W_RECALL, op.line);
    return;
  endif;
  switch op.kind
  case K_READ_SHARED:
    if TAKE_AT_ANSWER & !(op.snap.valid & op.snap.line = op.line) &
       exists v: line_t do victim_for[v].valid & victim_for[v].line = op.line endexists then
      -- The answer of the request's victim will hand it that entry
      for v: line_t do
        if victim_for[v].valid & victim_for[v].line = op.line then
          send_back(op, W_RECALL, v);
        endif;
      endfor;
    elsif op.snap.valid & op.snap.line != op.line then
      -- Set full. A request that has fetched holds a pending entry and never gets here.
      assert !queue[op.qslot].fetched "a request that has fetched waits for a directory entry";
      if op.snap.pending | recalling[op.snap.line] then
        -- No victim: wait for the set to change
        send_back(op, W_RECALL, op.snap.line);
      else
        start_recall(op.snap.line);
        if queue[op.qslot].evictions < 2 then
          queue[op.qslot].evictions := queue[op.qslot].evictions + 1;
        endif;
        if TAKE_AT_ANSWER then
          victim_for[op.snap.line].valid := true;
          victim_for[op.snap.line].line := op.line;
        endif;
        send_back(op, W_RECALL, op.snap.line);
      endif;
    elsif !queue[op.qslot].fetched then
      -- The line is brought in first. The entry is taken now unless the line has one.
      if TAKE_AT_FETCH & !op.snap.valid then
        dir_write(true, op.line, true);
      endif;
      queue[op.qslot].fetched := true;
      queue[op.qslot].in_flight := false;
      queue[op.qslot].wait := W_FETCH;
    else
      dir_write(true, op.line, false);
      host_holds[op.line] := true;
      add_cpl(K_GRANT_ACK, op.line);
      retire(op);
    endif;
  case K_GPU_WRITE:
    if op.snap.valid & op.snap.line = op.line & !op.snap.pending then
      start_recall(op.line);
      send_back(op, W_RECALL, op.line);
    else
      assert !host_holds[op.line] "GPU write to a line the host holds, without a recall";
      retire(op);
    endif;
  case K_CLEAN_EVICT, K_RECALL_ACK:
    -- An evict that crossed a recall leaves the entry to the recall answer
    if dir.valid & dir.line = op.line & !dir.pending &
       !(op.kind = K_CLEAN_EVICT & recalling[op.line]) then
      if op.kind = K_RECALL_ACK & victim_for[op.line].valid then
        dir_write(true, victim_for[op.line].line, true);
      else
        dir_write(false, op.line, false);
      endif;
    endif;
    if op.kind = K_RECALL_ACK then
      victim_for[op.line].valid := false;
      undefine victim_for[op.line].line;
    endif;
    if op.kind = K_RECALL_ACK then
      recall_done(op.line);
    else
      set_event();
    endif;
  case K_GRANT_ACK:
    set_event();
  endswitch;
end;

procedure advance();
var op: op_t;
begin
  if pipe[4].valid then
    op := pipe[4].op;
    undefine pipe[4];
    pipe[4].valid := false;
    commit(op);
  endif;
  for i: 0..2 do
    if pipe[3-i].valid then
      pipe[4-i] := pipe[3-i];
      undefine pipe[3-i];
      pipe[3-i].valid := false;
    endif;
  endfor;
end;

-- The directory is read when the operation enters the RAM stage
procedure enter(k: kind_t; l: line_t; q: qidx_t; from_queue: boolean);
begin
  pipe[1].valid := true;
  pipe[1].op.kind := k;
  pipe[1].op.line := l;
  if from_queue then
    pipe[1].op.qslot := q;
  else
    undefine pipe[1].op.qslot;
  endif;
  pipe[1].op.from_queue := from_queue;
  pipe[1].op.snap := dir;
  pipe[1].op.recall_seen := false;
end;

startstate
begin
  for s: stage_t do
    undefine pipe[s];
    pipe[s].valid := false;
  endfor;
  for q: qidx_t do
    undefine queue[q];
    queue[q].valid := false;
    queue[q].in_flight := false;
  endfor;
  for c: cidx_t do
    undefine cpl[c];
    cpl[c].valid := false;
  endfor;
  dir.valid := false;
  undefine dir.line;
  undefine dir.pending;
  for l: line_t do
    host_holds[l] := false;
    recalling[l] := false;
    host_evicting[l] := false;
    victim_for[l].valid := false;
    undefine victim_for[l].line;
  endfor;
  budget := OPS_BUDGET;
  next_age := 0;
end;

-- New requests reach the ordering queue
ruleset q: qidx_t; l: line_t; k: kind_t do
  rule "request admitted"
    budget > 0 & !queue[q].valid & (k = K_READ_SHARED | k = K_GPU_WRITE) &
    !(k = K_READ_SHARED & (host_holds[l] | exists r: qidx_t do queue[r].valid & queue[r].kind = K_READ_SHARED & queue[r].line = l endexists))
  ==>
  begin
    budget := budget - 1;
    queue[q].valid := true;
    queue[q].kind := k;
    queue[q].line := l;
    queue[q].age := next_age;
    next_age := next_age + 1;
    queue[q].in_flight := false;
    queue[q].wait := W_NONE;
    undefine queue[q].wait_line;
    queue[q].fetched := false;
    queue[q].evictions := 0;
  end;
endruleset;

-- The fill of a fetch arrives, or the fetched line is replaced before the grant and the
-- request must fetch it again
ruleset q: qidx_t do
  rule "fill arrives"
    queue[q].valid & queue[q].wait = W_FETCH
  ==>
  begin
    queue[q].wait := W_NONE;
  end;

  rule "fetched line replaced"
    queue[q].valid & queue[q].fetched & queue[q].wait = W_NONE & !queue[q].in_flight
  ==>
  begin
    queue[q].fetched := false;
  end;
endruleset;

-- The host evicts, or answers a recall, with a completion
ruleset l: line_t do
  rule "host evicts"
    host_holds[l] & !recalling[l]
  ==>
  begin
    host_holds[l] := false;
    add_cpl(K_CLEAN_EVICT, l);
  end;

  rule "host answers a recall"
    recalling[l] & !(exists c: cidx_t do cpl[c].valid & cpl[c].kind = K_RECALL_ACK & cpl[c].line = l endexists)
  ==>
  begin
    host_holds[l] := false;
    add_cpl(K_RECALL_ACK, l);
  end;
endruleset;

-- One clock: every stage advances, and one operation may issue (completions first)
ruleset q: qidx_t do
  rule "clock, issue a queue entry"
    queue_ready(q) & !(exists c: cidx_t do cpl_ready(c) endexists)
  ==>
  begin
    advance();
    if queue_ready(q) then
      queue[q].in_flight := true;
      enter(queue[q].kind, queue[q].line, q, true);
    endif;
  end;
endruleset;

ruleset c: cidx_t do
  rule "clock, issue a completion"
    cpl_ready(c)
  ==>
  var k: kind_t; l: line_t;
  begin
    k := cpl[c].kind;
    l := cpl[c].line;
    advance();
    if !line_in_flight(l) then
      undefine cpl[c];
      cpl[c].valid := false;
      enter(k, l, 0, false);
    endif;
  end;
endruleset;

rule "clock, nothing to issue"
  exists s: stage_t do pipe[s].valid endexists
==>
begin
  advance();
end;

function quiescent(): boolean;
begin
  return budget = 0 &
    (forall q: qidx_t do !queue[q].valid endforall) &
    (forall c: cidx_t do !cpl[c].valid endforall) &
    (forall s: stage_t do !pipe[s].valid endforall) &
    (forall l: line_t do !recalling[l] endforall);
end;

rule "finished"
  quiescent()
==>
begin
end;

invariant "the directory records every host copy"
  forall l: line_t do
    host_holds[l] -> (dir.valid & dir.line = l)
  endforall;

invariant "a pending entry belongs to a fetching request of its line"
  (dir.valid & dir.pending) ->
    (!host_holds[dir.line] &
     exists q: qidx_t do queue[q].valid & queue[q].kind = K_READ_SHARED & queue[q].line = dir.line endexists);

invariant "a host request sends at most one directory eviction"
  forall q: qidx_t do
    queue[q].valid -> queue[q].evictions <= 1
  endforall;

invariant "one operation per line between issue and commit"
  forall s: stage_t do forall t: stage_t do
    (s != t & pipe[s].valid & pipe[t].valid) -> pipe[s].op.line != pipe[t].op.line
  endforall endforall;

liveness "every run can finish" quiescent();
