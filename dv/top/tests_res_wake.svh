// MSHR_RES and WBB_RES waiters against new operations timed to the frees, included in dsy_top_tests.svh

// Rounds, one offset each, from the calibrated free to the newcomer's record
localparam int RW_OFFSET_FIRST = -10;
localparam int RW_OFFSET_LAST = 12;

// Newcomers sent in one round, after which the waiter must get the next free
localparam int RW_NEWCOMERS = 8;

localparam int RW_MEM_LATENCY = 40;
localparam int RW_B_DELAY = 120;
localparam longint RW_TAG = 30000;
localparam int RW_POOL_FIRST = 8;
localparam int RW_POOL_SETS = 16;
localparam int RW_WAITER_SET = 40;
localparam longint RW_ROUND_MAX = 20000;

// Cycles the test leaves between the two write-backs that fill partition 0's
// slots for writes awaiting B, so that their frees come apart
localparam int RW_LANE_GAP = RW_B_DELAY / 2;

bit rw_wbb;
bit [3:0] rw_reason;
longint rw_next_tag;
int rw_port_turn;
int rw_pool_turn;
longint rw_base;
dsy_req rw_reqs[bit [40:0]];

// Figures over all rounds
int rw_rounds_lost;
int rw_lost_total;
int rw_lost_most;
int rw_older_total;
int rw_retries_total;
int rw_unwoken_total;
longint rw_wait_longest;
longint rw_after_free_min;
longint rw_after_free_max;
longint rw_retry_after_free_max;

function automatic int rw_port();
  rw_port_turn = rw_port_turn % (NUM_PORTS - 1) + 1;
  return rw_port_turn;
endfunction

// A line of the set that no earlier operation of the test has touched
function automatic bit [47:0] rw_fresh(int set);
  bit [47:0] a = line_addr(RW_TAG + rw_next_tag, set);
  rw_next_tag++;
  return a;
endfunction

function automatic int rw_pool_set();
  int set = RW_POOL_FIRST + rw_pool_turn % RW_POOL_SETS;
  rw_pool_turn++;
  return set;
endfunction

// One operation that needs the resource: a read miss of an absent line, or a
// full-half write of an absent line whose set holds a dirty line of partition 0
function automatic dsy_req rw_send(int port, int set);
  bit [47:0] a = rw_fresh(set);
  if (rw_wbb) cp_write(port, a, 1'b1, '1, 3'd0);
  else cp_read(port, a, 1'b1, '1, 3'd0);
  rw_reqs[a[47:7]] = last_req;
  return last_req;
endfunction

function automatic int rw_newcomer_set();
  return rw_wbb ? rw_pool_set() : int'(rw_next_tag % SETS);
endfunction

// A record that takes the resource: a MISS allocates an MSHR, because every read
// of the test is of an absent line, and every write of the test evicts a dirty line
function automatic bit rw_takes(cs_rec_t r);
  if (r.sb_valid || r.part != 3'd0 || int'(r.src) >= NUM_PORTS) return 1'b0;
  return rw_wbb ? r.outcome == CS_WRITE : r.outcome == CS_MISS;
endfunction

// Memory events that come a fixed time before a free: the read address of a
// fetch, or the last W beat of a write-back, whose B frees a slot for a write
// awaiting B
function automatic int rw_anchor_count();
  return rw_wbb ? mem_w_log.size() : mem_ar_log_cycle.size();
endfunction

function automatic bit rw_anchor(int i, output longint cyc);
  if (rw_wbb) begin
    cyc = mem_w_log[i].cyc;
    return mem_w_log[i].last;
  end
  cyc = mem_ar_log_cycle[i];
  return 1'b1;
endfunction

task automatic rw_wait_closed(dsy_req r, string what);
  longint t0 = cycle;
  while (!r.closed) begin
    @(posedge clk);
    if (cycle - t0 > RW_ROUND_MAX)
      sb_fail($sformatf("%s not answered in %0d cycles", what, RW_ROUND_MAX));
  end
endtask

task automatic rw_wait_anchor(int since, output int index, output longint cyc);
  longint t0 = cycle;
  forever begin
    for (index = since; index < rw_anchor_count(); index++) if (rw_anchor(index, cyc)) return;
    @(posedge clk);
    if (cycle - t0 > RW_ROUND_MAX) sb_fail("no write-back reached memory");
  end
endtask

// Nothing of the round before holds an MSHR, an entry or a slot
task automatic rw_settle();
  drain();
  while (mem_b_count < mem_aw_count) @(posedge clk);
  wait_cycles(16);
endtask

// Room for one more write of partition 0 at a cycle: its one entry is not
// holding a write-back and fewer than two of its writes await B. An entry is
// taken at a record that evicts and freed at its write's last W beat, so the
// free can be a cycle or two late against the W queue.
function automatic bit rw_room(longint t);
  int taken = 0;
  int w_last = 0;
  int b = 0;
  foreach (cs_log[i]) if (cs_log[i].cyc <= t && rw_takes(cs_log[i])) taken++;
  foreach (mem_w_log[i]) if (mem_w_log[i].cyc <= t && mem_w_log[i].last) w_last++;
  foreach (mem_b_log_cycle[i]) if (mem_b_log_cycle[i] <= t) b++;
  return taken - w_last < 1 && w_last - b < 2;
endfunction

// The first cycle after the given one with room
function automatic longint rw_wbb_free_after(longint after);
  longint events[$];
  foreach (mem_w_log[i])
  if (mem_w_log[i].cyc > after && mem_w_log[i].last) events.push_back(mem_w_log[i].cyc);
  foreach (mem_b_log_cycle[i]) if (mem_b_log_cycle[i] > after) events.push_back(mem_b_log_cycle[i]);
  events.sort();
  foreach (events[i]) if (rw_room(events[i])) return events[i];
  return -1;
endfunction

// The free that a record after the given cycle took. Entry and slot frees are
// seen on the memory port. An MSHR free is not seen at the ports, so we take the
// first response beat of the read that held it, as the calibration does.
function automatic longint rw_free_before(longint after, dsy_req holder);
  if (rw_wbb) return rw_wbb_free_after(after);
  return holder == null ? -1 : holder.t_first_rsp;
endfunction

// Time from an anchor to the record of an operation pushed then, less the time
// from the anchor to the free, measured on one operation alone. For an MSHR we
// take the free at its read's first response beat, which the offsets sweep around.
task automatic rw_calibrate();
  longint push, anchor, free_at;
  int since = rw_anchor_count();
  int index;
  dsy_req r;
  push = cycle;
  r = rw_send(rw_port(), rw_newcomer_set());
  rw_wait_closed(r, "the calibration operation");
  if (rw_wbb) begin
    rw_wait_anchor(since, index, anchor);
    while (mem_b_log_cycle.size() == 0 || mem_b_log_cycle[$] <= anchor) @(posedge clk);
    free_at = mem_b_log_cycle[$];
  end else begin
    void'(rw_anchor(since, anchor));
    free_at = r.t_first_rsp;
  end
  rw_base = (free_at - anchor) - (r.chunks[0].commit_cycle - push);
  $display("res_wake: anchor to free %0d cycles, push to record %0d cycles", free_at - anchor,
           r.chunks[0].commit_cycle - push);
  rw_settle();
endtask

// One round. Openers take the resource, the waiter is sent back for it, and for
// every anchor a newcomer of another line is pushed so that its record comes at
// the offset from the free, until the round has sent its newcomers. Then the
// waiter's records are checked against the other operations that took the
// resource meanwhile.
task automatic rw_round(int offset);
  longint start = cycle;
  int since = rw_anchor_count();
  int seen;
  int pushed = 0;
  longint due[$];
  longint anchor;
  dsy_req waiter;
  dsy_req opener;
  bit sent_back[bit [40:0]];
  bit w_first = 1'b0;
  longint w_first_at, w_prev_at, w_commit_at = -1;
  int takings_since = 0;
  int lost = 0;
  int older = 0;
  int retries = 0;
  longint last_taking = -1;
  longint last_event = -1;
  longint lost_free = -1;
  bit [41:0] last_half;
  dsy_req holder = null;
  int index;

  // Openers
  opener = rw_send(rw_port(), rw_newcomer_set());
  if (rw_wbb) begin
    rw_wait_anchor(since, index, anchor);
    while (cycle < anchor + RW_LANE_GAP) @(posedge clk);
    opener = rw_send(rw_port(), rw_newcomer_set());
    rw_wait_anchor(index + 1, index, anchor);
  end else while (opener.chunks.size() == 0 || !opener.chunks[0].done) @(posedge clk);

  // The waiter and the newcomers
  waiter = rw_send(0, rw_wbb ? RW_WAITER_SET : rw_newcomer_set());
  seen   = since;
  forever begin
    bit w_done = waiter.chunks.size() > 0 && waiter.chunks[0].done;
    for (; seen < rw_anchor_count(); seen++)
    if (rw_anchor(seen, anchor) && !w_done && pushed + due.size() < RW_NEWCOMERS)
      due.push_back(anchor + rw_base + offset);
    while (due.size() > 0 && due[0] <= cycle) begin
      void'(due.pop_front());
      void'(rw_send(rw_port(), rw_newcomer_set()));
      pushed++;
    end
    if (w_done && due.size() == 0) break;
    @(posedge clk);
    if (cycle - start > RW_ROUND_MAX)
      sb_fail($sformatf(
              "offset %0d: the waiter was not committed within %0d cycles", offset, RW_ROUND_MAX));
  end
  rw_settle();

  // The waiter's records against the takings of others
  foreach (cs_log[i]) begin
    cs_rec_t r = cs_log[i];
    if (r.cyc < start || int'(r.src) >= NUM_PORTS) continue;
    if (r.line == waiter.addr[47:7]) begin
      if (!w_first) begin
        if (!r.sb_valid || r.sb_reason != rw_reason)
          sb_fail($sformatf(
                  "offset %0d: the waiter's first record is not a send-back for the resource (valid %0d reason %0d)",
                  offset,
                  r.valid,
                  r.sb_reason
                  ));
        w_first = 1'b1;
        w_first_at = r.cyc;
      end else if (r.sb_valid) begin
        if (r.sb_reason != rw_reason)
          sb_fail($sformatf(
                  "offset %0d: the waiter was sent back with reason %0d at cycle %0d",
                  offset,
                  r.sb_reason,
                  r.cyc
                  ));
        if (takings_since == 0)
          sb_fail($sformatf(
                  "offset %0d: the waiter was issued again and sent back at cycle %0d with no free taken since its record at %0d",
                  offset,
                  r.cyc,
                  w_prev_at
                  ));
        if (lost_free >= 0 && r.cyc - lost_free > rw_retry_after_free_max)
          rw_retry_after_free_max = r.cyc - lost_free;
        retries++;
      end else begin
        w_commit_at = r.cyc;
        break;
      end
      w_prev_at = r.cyc;
      last_event = r.cyc;
      takings_since = 0;
      continue;
    end
    if (r.sb_valid && r.sb_reason == rw_reason) sent_back[r.line] = 1'b1;
    if (!rw_takes(r)) continue;
    if (!rw_reqs.exists(r.line))
      sb_fail($sformatf("record of line %h, which the test did not send", r.line));
    if (!w_first) begin
      last_taking = r.cyc;
      last_half = {r.line, r.half};
      holder = rw_reqs[r.line];
      continue;
    end

    // The specification gives no figure for this wait (Send-back reasons), so we
    // check the bound its wording implies: a free goes to the waiter unless an
    // operation that was never sent back for it, or an older waiter, reaches
    // commit first, and once the newcomers stop the waiter takes the next free.
    if (sent_back.exists(r.line)) begin
      if (rw_reqs[r.line].t_accept > waiter.t_accept)
        sb_fail($sformatf(
                "offset %0d: a waiter accepted after the waiter took the resource at cycle %0d (line %h)",
                offset,
                r.cyc,
                r.line
                ));
      older++;
    end else begin
      lost_free = rw_free_before(last_event, holder);
      lost++;
      if (lost_free >= 0 && r.cyc - lost_free < rw_after_free_min)
        rw_after_free_min = r.cyc - lost_free;
      if (lost_free >= 0 && r.cyc - lost_free > rw_after_free_max)
        rw_after_free_max = r.cyc - lost_free;
    end
    last_taking = r.cyc;
    last_event = r.cyc;
    last_half = {r.line, r.half};
    holder = rw_reqs[r.line];
    takings_since++;
  end
  if (w_commit_at < 0) sb_fail($sformatf("offset %0d: no commit record of the waiter", offset));

  // The waiter's commit after the last free that another operation took. An
  // entry or slot free is seen on the memory port. An MSHR is freed within
  // T_RSP + 640 + A cycles of RVALID of its fetch (Response acceptance), where
  // T_RSP is zero because every client takes its responses at once, and A is at
  // most the reads then unanswered.
  begin
    longint bound;
    if (rw_wbb) begin
      longint f = rw_wbb_free_after(last_taking);
      if (f < 0)
        sb_fail($sformatf(
                "offset %0d: no free after the last taking at cycle %0d", offset, last_taking));
      bound = f + FP_WAKE;
    end else begin
      longint rv = mem_r_last.exists(last_half) ? mem_r_last[last_half] : -1;
      int waiting = 0;
      if (rv < 0)
        sb_fail($sformatf(
                "offset %0d: no read data for the MSHR taken at cycle %0d", offset, last_taking));
      foreach (rw_reqs[l]) if (rw_reqs[l].t_accept <= rv && rw_reqs[l].t_first_rsp > rv) waiting++;
      bound = rv + 640 + waiting + FP_WAKE;
    end
    if (w_commit_at > bound)
      sb_fail($sformatf(
              "offset %0d: the waiter committed at cycle %0d, after the bound %0d from the last free taken by another operation",
              offset,
              w_commit_at,
              bound
              ));
  end

  $display(
      "res_wake: offset %0d, %0d newcomers, %0d frees lost to them and %0d to older waiters, waiter sent back %0d times after its first record and committed %0d cycles after it",
      offset, pushed, lost, older, retries, w_commit_at - w_first_at);
  rw_unwoken_total += lost + older - retries;
  if (lost > 0) rw_rounds_lost++;
  rw_lost_total += lost;
  rw_older_total += older;
  rw_retries_total += retries;
  if (lost > rw_lost_most) rw_lost_most = lost;
  if (w_commit_at - w_first_at > rw_wait_longest) rw_wait_longest = w_commit_at - w_first_at;
endtask

// Partition 0 has one MSHR, or one write-back entry, and an operation of port 0
// waits for it. In each round newcomers from the other ports are timed to reach
// commit at one offset from each free, so that those just after the free take
// it from the woken waiter (interface specification, Send-back reasons).
task automatic t_res_wake(bit wbb);
  int hq = 128 / NUM_PARTS;
  int mq = NUM_MSHRS / NUM_PARTS;
  int wq = 16 / NUM_PARTS > 0 ? 16 / NUM_PARTS : 1;
  string resource = "MSHR";
  string free_seen = "the holder's first response beat";
  if (NUM_PORTS < 3) sb_fail("the case needs three ports");
  wait_ready();
  rw_wbb = wbb;
  rw_reason = wbb ? WAIT_WBB_RES : WAIT_MSHR_RES;
  rw_after_free_min = 1 << 30;
  mem_latency = RW_MEM_LATENCY;
  mem_latency_max = 0;
  if (wbb) begin
    resource = "write-back entry";
    free_seen = "the free";
    mem_b_delay_min = RW_B_DELAY;
    mem_b_delay_max = RW_B_DELAY;
    set_ways(0, 16'h0001);
    mnt_wait_shrink();
    reg_write(reg_part(0, 2), {8'b0, 8'd1, 8'(mq), 8'(hq)});

    // A dirty line of partition 0 in each set the writes use
    for (int s = 0; s < RW_POOL_SETS; s++) void'(rw_send(rw_port(), rw_pool_set()));
    void'(rw_send(rw_port(), RW_WAITER_SET));
    drain();
  end else reg_write(reg_part(0, 2), {8'b0, 8'(wq), 8'd1, 8'(hq)});

  fp_log_start();
  rw_calibrate();
  for (int offset = RW_OFFSET_FIRST; offset <= RW_OFFSET_LAST; offset++) rw_round(offset);
  cs_log_on = 1'b0;
  $display(
      "res_wake: %s, %0d of %0d rounds lost frees, %0d frees lost to newcomers in all, at most %0d in one round, %0d to older waiters, %0d send-backs of waiters after the first, %0d frees taken by others with no retry of the waiter, longest wait %0d cycles",
      resource, rw_rounds_lost, RW_OFFSET_LAST - RW_OFFSET_FIRST + 1, rw_lost_total, rw_lost_most,
      rw_older_total, rw_retries_total, rw_unwoken_total, rw_wait_longest);
  $display(
      "res_wake: newcomers that took a free were recorded %0d to %0d cycles after %s, and the waiter's retries at most %0d",
      rw_after_free_min, rw_after_free_max, free_seen, rw_retry_after_free_max);

  // The case was reached
  if (rw_lost_total == 0)
    sb_fail("no free was taken by an operation that had not been sent back for it");

  mem_latency = 200;
  mem_b_delay_min = 1;
  mem_b_delay_max = 8;
  restore_partitions();
  mnt_wait_shrink();
endtask

`DSY_TEST("res_wake_mshr", t_res_wake(1'b0))
`DSY_TEST("res_wake_wbb", t_res_wake(1'b1))
