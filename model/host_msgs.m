-- Host ownership protocol: messages on the four host channels, one host cache,
-- two lines sharing a one-way directory set, and GPU operations at the slice.

const
  NUM_LINES: 2;
  MAX_VAL: 2;
  GPU_OPS: 2;
  HOST_WRITES: 1;
  CHAN_DEPTH: 4;
  WAIT_GRANT_ACK: true;
  PARITY_ERRORS: 0;
  REBUILD_FROM_RECORD: true;

type
  line_t: 0..NUM_LINES-1;
  val_t: 0..MAX_VAL;
  hstate_t: enum { H_I, H_S, H_E };
  dstate_t: enum { D_S, D_E };
  hreq_t: enum { REQ_NONE, REQ_RS, REQ_RU };
  gpu_t: enum { GPU_NONE, GPU_SYS_READ, GPU_WRITE };
  recall_t: enum { RCL_NONE, RCL_TO_I, RCL_TO_S };

  msg_kind_t: enum {
    READ_SHARED, READ_UNIQUE,
    CLEAN_EVICT, DIRTY_EVICT, RECALL_ACK, RECALL_ACK_DATA, GRANT_ACK,
    RECALL_TO_I, RECALL_TO_S,
    GRANT_S, GRANT_E, EVICT_ACK
  };

  msg_t: record
    kind: msg_kind_t;
    line: line_t;
    data: val_t;
  end;

  chan_t: record
    slot: array [0..CHAN_DEPTH-1] of msg_t;
    count: 0..CHAN_DEPTH;
  end;

  host_line_t: record
    state: hstate_t;
    value: val_t;
    dirty: boolean;
    pending: hreq_t;
    evicting: boolean;
  end;

  slice_line_t: record
    value: val_t;
    grant_pending: boolean;
    recall: recall_t;
    gpu: gpu_t;
    gpu_value: val_t;
    host_req: hreq_t;
  end;

var
  req_chan: chan_t;
  wb_chan: chan_t;
  rcl_chan: chan_t;
  gnt_chan: chan_t;
  host: array [line_t] of host_line_t;
  slice: array [line_t] of slice_line_t;
  dir_valid: boolean;
  dir_line: line_t;
  dir_state: dstate_t;
  latest: array [line_t] of val_t;
  gpu_budget: 0..GPU_OPS;
  host_write_budget: 0..HOST_WRITES;
  -- The recall channel's own record of outstanding recalls, kept apart from the directory
  -- entry, so a parity error never loses it
  outstanding: array [line_t] of recall_t;
  -- A directory parity error leaves the entry unusable until an operation of the set meets
  -- it. The slice then forgets the entry with its grant and recall bits. A line is lost
  -- from the moment its entry goes bad, and the ownership checks leave a lost line out.
  -- When an operation of the lost line meets the entry while the line's recall is still
  -- outstanding, the entry is rebuilt from the record and the line is checked again at
  -- once. Otherwise the line is checked again when the recall of it sent after the error
  -- has been answered, except when that recall was sent while a grant of the line was
  -- still on the grant channel, which it can overtake. A lost line that an operation of
  -- another line forgets stays lost.
  dir_bad: boolean;
  lost: array [line_t] of boolean;
  forfeit: array [line_t] of boolean;
  error_recall: array [line_t] of boolean;
  parity_budget: 0..PARITY_ERRORS;

-- Channels are in-order queues; empty slots are left undefined
procedure send(var c: chan_t; k: msg_kind_t; l: line_t; d: val_t; has_data: boolean);
begin
  assert c.count < CHAN_DEPTH "channel overflow";
  c.slot[c.count].kind := k;
  c.slot[c.count].line := l;
  if has_data then
    c.slot[c.count].data := d;
  else
    undefine c.slot[c.count].data;
  endif;
  c.count := c.count + 1;
end;

procedure pop(var c: chan_t);
begin
  for i: 0..CHAN_DEPTH-2 do
    c.slot[i] := c.slot[i+1];
  endfor;
  undefine c.slot[CHAN_DEPTH-1];
  c.count := c.count - 1;
end;

function dir_holds(l: line_t): boolean;
begin
  return dir_valid & dir_line = l;
end;

-- A line may start a new slice operation only when nothing of it is in progress
function line_idle(l: line_t): boolean;
begin
  return (!WAIT_GRANT_ACK | !slice[l].grant_pending) & slice[l].recall = RCL_NONE &
    outstanding[l] = RCL_NONE;
end;

procedure start_recall(l: line_t; to_shared: boolean);
begin
  assert outstanding[l] = RCL_NONE "second recall of a line while one is outstanding";
  if to_shared then
    outstanding[l] := RCL_TO_S;
  else
    outstanding[l] := RCL_TO_I;
  endif;
  if to_shared then
    slice[l].recall := RCL_TO_S;
    send(rcl_chan, RECALL_TO_S, l, 0, false);
  else
    slice[l].recall := RCL_TO_I;
    send(rcl_chan, RECALL_TO_I, l, 0, false);
  endif;
end;

function grant_in_flight(l: line_t): boolean;
begin
  return exists i: 0..CHAN_DEPTH-1 do
    i < gnt_chan.count & gnt_chan.slot[i].line = l &
    (gnt_chan.slot[i].kind = GRANT_S | gnt_chan.slot[i].kind = GRANT_E)
  endexists;
end;

-- The first operation of the set that meets a bad entry drops it. When the operation's
-- line has a recall outstanding, the entry was that line's: it is rebuilt as exclusive
-- with the recorded recall, and the operation waits for that recall. Otherwise the
-- operation recalls its own line to invalid.
procedure drop_bad_entry(l: line_t);
var gone: line_t;
begin
  gone := dir_line;
  dir_bad := false;
  if REBUILD_FROM_RECORD & outstanding[l] != RCL_NONE then
    assert gone = l "a line with a recall outstanding had no entry";
    assert !grant_in_flight(l) "grant in flight under an outstanding recall";
    dir_state := D_E;
    slice[l].grant_pending := false;
    slice[l].recall := outstanding[l];
    lost[l] := false;
  else
    if gone = l & grant_in_flight(l) then
      forfeit[l] := true;
    endif;
    dir_valid := false;
    undefine dir_line;
    undefine dir_state;
    slice[gone].grant_pending := false;
    slice[gone].recall := RCL_NONE;
    error_recall[l] := true;
    start_recall(l, false);
  endif;
end;

-- A parked host request is served once its line is idle and the directory has room
procedure try_host_request(l: line_t);
var other: line_t;
begin
  -- A bad entry hides the grant and recall bits of its own line, so that line looks idle
  if slice[l].host_req != REQ_NONE & ((dir_bad & dir_line = l) | line_idle(l)) &
     slice[l].gpu = GPU_NONE then
    if dir_bad then
      drop_bad_entry(l);
    elsif dir_holds(l) | !dir_valid then
      dir_valid := true;
      dir_line := l;
      if slice[l].host_req = REQ_RS then
        dir_state := D_S;
        send(gnt_chan, GRANT_S, l, slice[l].value, true);
      else
        dir_state := D_E;
        send(gnt_chan, GRANT_E, l, slice[l].value, true);
      endif;
      slice[l].grant_pending := true;
      slice[l].host_req := REQ_NONE;
    else
      -- Directory set full: recall the victim to invalid first
      other := dir_line;
      if line_idle(other) & slice[other].gpu = GPU_NONE then
        start_recall(other, false);
      endif;
    endif;
  endif;
end;

-- A parked GPU operation finishes, or recalls, once its line is idle
procedure try_gpu(l: line_t);
begin
  if slice[l].gpu != GPU_NONE & ((dir_bad & dir_line = l) | line_idle(l)) then
    if dir_bad then
      drop_bad_entry(l);
    elsif slice[l].gpu = GPU_SYS_READ then
      if dir_holds(l) & dir_state = D_E then
        start_recall(l, true);
      else
        assert slice[l].value = latest[l] | lost[l] "sys-scope read returned stale data";
        slice[l].gpu := GPU_NONE;
        undefine slice[l].gpu_value;
      endif;
    else
      if dir_holds(l) then
        start_recall(l, false);
      else
        slice[l].value := slice[l].gpu_value;
        latest[l] := slice[l].gpu_value;
        slice[l].gpu := GPU_NONE;
        undefine slice[l].gpu_value;
      endif;
    endif;
  endif;
end;

procedure retry_all();
begin
  for l: line_t do
    try_gpu(l);
  endfor;
  for l: line_t do
    try_host_request(l);
  endfor;
end;

startstate
begin
  undefine req_chan;
  undefine wb_chan;
  undefine rcl_chan;
  undefine gnt_chan;
  req_chan.count := 0;
  wb_chan.count := 0;
  rcl_chan.count := 0;
  gnt_chan.count := 0;
  for l: line_t do
    host[l].state := H_I;
    undefine host[l].value;
    host[l].dirty := false;
    host[l].pending := REQ_NONE;
    host[l].evicting := false;
    slice[l].value := 0;
    slice[l].grant_pending := false;
    slice[l].recall := RCL_NONE;
    slice[l].gpu := GPU_NONE;
    undefine slice[l].gpu_value;
    slice[l].host_req := REQ_NONE;
    latest[l] := 0;
    outstanding[l] := RCL_NONE;
  endfor;
  dir_valid := false;
  undefine dir_line;
  undefine dir_state;
  gpu_budget := GPU_OPS;
  host_write_budget := HOST_WRITES;
  dir_bad := false;
  for l: line_t do
    lost[l] := false;
    forfeit[l] := false;
    error_recall[l] := false;
  endfor;
  parity_budget := PARITY_ERRORS;
end;

rule "directory parity error"
  dir_valid & !dir_bad & parity_budget > 0
==>
begin
  parity_budget := parity_budget - 1;
  dir_bad := true;
  lost[dir_line] := true;
end;

-- Host cache
ruleset l: line_t do
  rule "host ReadShared"
    host[l].state = H_I & host[l].pending = REQ_NONE & !host[l].evicting
  ==>
  begin
    host[l].pending := REQ_RS;
    send(req_chan, READ_SHARED, l, 0, false);
  end;

  rule "host ReadUnique"
    host[l].state != H_E & host[l].pending = REQ_NONE & !host[l].evicting
  ==>
  begin
    host[l].pending := REQ_RU;
    send(req_chan, READ_UNIQUE, l, 0, false);
  end;

  rule "host writes an exclusive line"
    host[l].state = H_E & host_write_budget > 0
  ==>
  begin
    host_write_budget := host_write_budget - 1;
    host[l].value := 1;
    host[l].dirty := true;
    latest[l] := 1;
  end;

  rule "host evicts"
    host[l].state != H_I & host[l].pending = REQ_NONE
  ==>
  begin
    if host[l].dirty then
      send(wb_chan, DIRTY_EVICT, l, host[l].value, true);
    else
      send(wb_chan, CLEAN_EVICT, l, 0, false);
    endif;
    host[l].state := H_I;
    undefine host[l].value;
    host[l].dirty := false;
    host[l].evicting := true;
  end;
endruleset;

-- The host answers a recall at once, whatever it has pending
rule "host takes a recall"
  rcl_chan.count > 0
==>
var m: msg_t; l: line_t;
begin
  m := rcl_chan.slot[0];
  l := m.line;
  pop(rcl_chan);
  if host[l].state = H_E & host[l].dirty then
    send(wb_chan, RECALL_ACK_DATA, l, host[l].value, true);
  else
    send(wb_chan, RECALL_ACK, l, 0, false);
  endif;
  if host[l].state != H_I then
    if m.kind = RECALL_TO_S then
      host[l].state := H_S;
    else
      host[l].state := H_I;
      undefine host[l].value;
    endif;
    host[l].dirty := false;
  endif;
end;

rule "host takes a grant or evict acknowledgement"
  gnt_chan.count > 0
==>
var m: msg_t; l: line_t;
begin
  m := gnt_chan.slot[0];
  l := m.line;
  pop(gnt_chan);
  switch m.kind
  case GRANT_S, GRANT_E:
    assert host[l].pending != REQ_NONE "grant without a request";
    assert host[l].pending = REQ_RU | m.kind = GRANT_S "exclusive grant for a shared request";
    if m.kind = GRANT_S then
      host[l].state := H_S;
    else
      host[l].state := H_E;
    endif;
    host[l].value := m.data;
    host[l].dirty := false;
    host[l].pending := REQ_NONE;
    send(wb_chan, GRANT_ACK, l, 0, false);
  case EVICT_ACK:
    assert host[l].evicting "evict acknowledgement without an evict";
    host[l].evicting := false;
  else
    error "unexpected message on the grant channel";
  endswitch;
end;

-- Slice
rule "slice parks a host request"
  req_chan.count > 0
==>
var m: msg_t; l: line_t;
begin
  m := req_chan.slot[0];
  l := m.line;
  pop(req_chan);
  assert slice[l].host_req = REQ_NONE "second request for a line";
  if m.kind = READ_SHARED then
    slice[l].host_req := REQ_RS;
  else
    slice[l].host_req := REQ_RU;
  endif;
  retry_all();
end;

rule "slice takes a write-back channel message"
  wb_chan.count > 0
==>
var m: msg_t; l: line_t;
begin
  m := wb_chan.slot[0];
  l := m.line;
  pop(wb_chan);
  switch m.kind
  case CLEAN_EVICT, DIRTY_EVICT:
    if m.kind = DIRTY_EVICT then
      slice[l].value := m.data;
    endif;
    if dir_holds(l) & !dir_bad then
      dir_valid := false;
      undefine dir_line;
      undefine dir_state;
    endif;
    send(gnt_chan, EVICT_ACK, l, 0, false);
  case RECALL_ACK, RECALL_ACK_DATA:
    -- The record answers for the recall even when the directory lost its bit
    assert outstanding[l] != RCL_NONE "recall acknowledgement without a recall";
    outstanding[l] := RCL_NONE;
    if m.kind = RECALL_ACK_DATA then
      slice[l].value := m.data;
    endif;
    if error_recall[l] then
      error_recall[l] := false;
      lost[l] := forfeit[l];
    endif;
    if dir_holds(l) & !dir_bad then
      if slice[l].recall = RCL_TO_S then
        dir_state := D_S;
      else
        dir_valid := false;
        undefine dir_line;
        undefine dir_state;
      endif;
    endif;
    slice[l].recall := RCL_NONE;
  case GRANT_ACK:
    assert slice[l].grant_pending | parity_budget < PARITY_ERRORS
      "grant acknowledgement without a grant";
    slice[l].grant_pending := false;
  else
    error "unexpected message on the write-back channel";
  endswitch;
  retry_all();
end;

ruleset l: line_t do
  rule "GPU sys-scope read"
    gpu_budget > 0 & slice[l].gpu = GPU_NONE
  ==>
  begin
    gpu_budget := gpu_budget - 1;
    slice[l].gpu := GPU_SYS_READ;
    retry_all();
  end;

  rule "GPU write"
    gpu_budget > 0 & slice[l].gpu = GPU_NONE
  ==>
  begin
    gpu_budget := gpu_budget - 1;
    slice[l].gpu := GPU_WRITE;
    slice[l].gpu_value := 2;
    retry_all();
  end;
endruleset;

-- Nothing in flight and nothing waiting: the end of a run, not a deadlock
function quiescent(): boolean;
begin
  return req_chan.count = 0 & wb_chan.count = 0 & rcl_chan.count = 0 & gnt_chan.count = 0 &
    forall l: line_t do
      slice[l].gpu = GPU_NONE & slice[l].host_req = REQ_NONE & slice[l].recall = RCL_NONE &
      outstanding[l] = RCL_NONE &
      !slice[l].grant_pending & host[l].pending = REQ_NONE & !host[l].evicting
    endforall;
end;

rule "quiescent"
  quiescent()
==>
begin
  for l: line_t do
    assert host[l].dirty | slice[l].value = latest[l] | lost[l] "dirty data lost";
  endfor;
end;

-- Recalls of a line on their way to the host, or answered and not yet taken by the slice
function recalls_in_flight(l: line_t): 0..2 * CHAN_DEPTH;
var n: 0..2 * CHAN_DEPTH;
begin
  n := 0;
  for i: 0..CHAN_DEPTH-1 do
    if i < rcl_chan.count & rcl_chan.slot[i].line = l then
      n := n + 1;
    endif;
    if i < wb_chan.count & wb_chan.slot[i].line = l &
       (wb_chan.slot[i].kind = RECALL_ACK | wb_chan.slot[i].kind = RECALL_ACK_DATA) then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

-- Every line, lost or not
invariant "at most one recall per line is outstanding"
  forall l: line_t do
    recalls_in_flight(l) <= 1
  endforall;

-- Ownership
invariant "the directory records every host copy"
  forall l: line_t do
    (host[l].state != H_I & !lost[l]) -> dir_holds(l)
  endforall;

invariant "an exclusive host copy is exclusive in the directory"
  forall l: line_t do
    (host[l].state = H_E & !lost[l]) -> (dir_holds(l) & dir_state = D_E)
  endforall;

invariant "a shared host copy holds the latest data"
  forall l: line_t do
    (host[l].state = H_S & !lost[l]) -> host[l].value = latest[l]
  endforall;

-- Progress: from every state, every request and recall can still finish
liveness "every run can finish" quiescent();
