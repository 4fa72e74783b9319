// The 12-cycle bound of a write-back channel half's reservation, included in dsy_top_tests.svh

// Cycle of the first record of a write-back channel half at or after a cycle, or -1
function automatic longint wbb_half_record(bit [40:0] line, bit half, longint since, output bit wbb);
  wbb = 1'b0;
  foreach (cs_log[i])
    if (cs_log[i].src == SRC_HCPL && cs_log[i].line == line && cs_log[i].half == half &&
        cs_log[i].cyc >= since) begin
      wbb = cs_log[i].sb_valid && cs_log[i].sb_reason == WAIT_WBB_RES;
      return cs_log[i].cyc;
    end
  return -1;
endfunction

// Bounds on the room of a parked half after the memory's B responses, stopped
// while partition 0 had twice its write-back quota of writes awaiting B, were
// released in cycle t_open. The first B frees a slot in the cycle after its
// handshake, and the buffer shows the room a cycle later.
function automatic void wbb_room_window(longint t_open, output longint lo, output longint hi);
  lo = -1;
  hi = -1;
  foreach (mem_b_log_cycle[k])
    if (lo < 0 && mem_b_log_cycle[k] >= t_open) begin
      lo = mem_b_log_cycle[k] + 1;
      hi = mem_b_log_cycle[k] + 2;
    end
endfunction

// Wait for a half's first record after a cycle, which must be a WBB_RES send-back
task automatic wbb_wait_parked(bit [40:0] line, longint since, string what, output longint t);
  bit wbb;
  longint start = cycle;
  t = -1;
  while (t < 0) begin
    @(posedge clk);
    t = wbb_half_record(line, 1'b0, since, wbb);
    if (cycle - start > 3000) sb_fail($sformatf("%s: half 0 of host line %h has no record", what, line));
  end
  if (!wbb)
    sb_fail($sformatf("%s: half 0 of host line %h was not sent back WBB_RES (record at %0d)", what, line, t));
endtask

// Wait until both halves of a host line have been written
task automatic wbb_wait_written(bit [40:0] line, longint since, string what);
  longint start = cycle;
  int done;
  do begin
    wait_cycles(8);
    done = 0;
    foreach (cs_log[i])
      if (cs_log[i].valid && cs_log[i].src == SRC_HCPL && cs_log[i].line == line &&
          cs_log[i].outcome == CS_WRITE && cs_log[i].cyc >= since)
        done++;
    if (cycle - start > 20000) sb_fail($sformatf("%s: host line %h has %0d of 2 halves written", what, line, done));
  end while (done < 2);
endtask

// Host lines held exclusive and dirty by the host, with the slice's copies
// dropped. Each drop is a range command of one line, and we return the longest
// time from a command's acceptance to its step's record.
task automatic wbb_host_lines(bit [40:0] xs[$], output longint step_latency);
  step_latency = 0;
  foreach (xs[i]) begin
    host_cmd(HCMD_RU, xs[i]);
    host_cmd(HCMD_STORE, xs[i]);
  end
  host_quiesce();
  drain();
  foreach (xs[i]) begin
    mnt_command(MNT_INVAL, MNT_RANGE, 0, '0, {xs[i], 7'b0}, 1);
    mnt_wait();
    for (int k = mnt_first_rec; k < mnt_recs.size(); k++)
      if (mnt_recs[k].line == xs[i] && mnt_recs[k].cyc - mnt_accept > step_latency)
        step_latency = mnt_recs[k].cyc - mnt_accept;
  end
endtask

// Back-to-back 64-byte reads of a few lines from one port, in turn. The reads of a
// kept feed are listed, so that the end of a round can wait for them.
bit wbb_feed_on[16];
dsy_req wbb_feed_reqs[$];

task automatic wbb_read_feed(int port, bit [40:0] lines[$], int part, bit keep);
  wbb_feed_on[port] = 1'b1;
  fork
    begin
      int next = 0;
      while (wbb_feed_on[port]) begin
        while (cp_req_q[port].size() < 2) begin
          cp_read(port, {lines[next], 1'(next % 2), 6'b0}, 1'b1, '1, 3'(part));
          if (keep) wbb_feed_reqs.push_back(last_req);
          next = (next + 1) % lines.size();
        end
        @(posedge clk);
      end
    end
  join_none
endtask

// Stop the feeds of some ports and wait for the kept reads handed to the slice
task automatic wbb_feed_stop(int ports[$]);
  foreach (ports[i]) wbb_feed_on[ports[i]] = 1'b0;
  @(posedge clk);
  foreach (ports[i]) cp_req_q[ports[i]].delete();
  wait_cycles(200);
  foreach (wbb_feed_reqs[i]) if (wbb_feed_reqs[i].t_accept != 0) wait_closed(wbb_feed_reqs[i]);
  wbb_feed_reqs.delete();
endtask

// A half parked for partition 0's write-back entry gets its room while MSHR
// repairs are queued for the completion class. The memory stops offering B
// responses, so partition 0's evictions keep its room for writes awaiting B
// taken. The host writes back an absent line, and its half 0 is sent back
// WBB_RES. Twelve misses of partition 2 then fetch from memory, which holds
// their data and fails them all at once when released, and B is released a
// few cycles later, so room frees while the repairs of the failed fetches wait. The slice checker of the
// reservation bound (12 cycles from the room to the half's next record) checks
// the outcome.
task automatic t_wb_bound_repair();
  localparam int ROUNDS = 4;
  localparam int MISSES = 12;
  localparam int REPAIR_PART = 2;
  localparam int FETCH_LATENCY = 40;
  localparam int REPAIR_LAG = 6;
  int delays[ROUNDS] = '{16, 22, 10, 4};
  longint step_latency;
  bit [40:0] xs[$];
  bit [41:0] halves[ROUNDS][$];
  longint t_open[ROUNDS];
  longint t_parked[ROUNDS];
  int reached;
  if (NUM_PARTS < 3 || NUM_PORTS < 8) sb_fail("the case needs three partitions and eight ports");
  mnt_setup(1);
  host_gnt_ready_pct = 100;

  // Partition 0 keeps one way and one write-back entry
  set_ways(0, 16'h0001);
  mnt_wait_shrink();
  reg_write(reg_part(0, 2), {8'b0, 8'd1, 8'(NUM_MSHRS / NUM_PARTS), 8'd32});
  for (int r = 0; r < ROUNDS; r++) xs.push_back(hline(1500 + 9 * r, 0));
  wbb_host_lines(xs, step_latency);
  mem_latency = FETCH_LATENCY;

  // Partition 0's dirty evictions
  fp_log_start();
  fp_evict_on = 1'b1;
  fp_evict_writes = 0;
  for (int p = 0; p < 2; p++) fp_evict_feed(p, 0, 200, 8);
  wait_cycles(300);

  for (int r = 0; r < ROUNDS; r++) begin
    string what = $sformatf("round %0d", r);
    dsy_req reads[$];
    longint t0, t_rel, start;
    bit all_fetched;
    int repairs;
    bit wbb;

    // Partition 0's writes awaiting B keep its room, and half 0 waits for it
    mem_b_stall = 1'b1;
    wait_cycles(40);
    t0 = cycle;
    host_cmd(HCMD_EVICT, xs[r]);
    wbb_wait_parked(xs[r], t0, what, t_parked[r]);

    // Misses whose fetches fail, held at the memory until all are out
    for (int j = 0; j < MISSES; j++) begin
      bit [47:0] a = line_addr(9100 + r * MISSES + j, 40 + j);
      halves[r].push_back(a[47:6]);
      mem_rerr_once[a[47:6]] = 1'b1;
      mem_r_hold[a[47:6]] = 1'b1;
      cp_read(4 + j % 4, a, 1'b1, '1, 3'(REPAIR_PART));
      reads.push_back(last_req);
    end
    start = cycle;
    do begin
      @(posedge clk);
      all_fetched = 1'b1;
      foreach (halves[r][j]) begin
        bit seen = 1'b0;
        foreach (mem_ar_log_half[k]) if (mem_ar_log_cycle[k] >= t0 && mem_ar_log_half[k] == halves[r][j]) seen = 1'b1;
        if (!seen) all_fetched = 1'b0;
      end
      if (cycle - start > 3000) sb_fail($sformatf("%s: the misses did not all fetch", what));
    end while (!all_fetched);
    wait_cycles(FETCH_LATENCY + 10);

    // The fetches fail back to back, and B is released while their repairs queue
    foreach (halves[r][j]) mem_r_hold.delete(halves[r][j]);
    t_rel = cycle;
    wait_cycles(delays[r]);
    mem_b_stall = 1'b0;
    t_open[r] = cycle;
    wait_cycles(12);
    repairs = 0;
    foreach (cs_log[i]) if (cs_log[i].src == SRC_REPAIR && cs_log[i].cyc > t_open[r]) repairs++;
    $display("wb_bound_repair: %s, half 0 of %h parked at %0d, fetches released at %0d, B at %0d, %0d repairs recorded and half %0s 12 cycles later",
             what, xs[r], t_parked[r], t_rel, t_open[r], repairs,
             wbb_half_record(xs[r], 1'b0, t_open[r], wbb) < 0 ? "not recorded" : "recorded");

    foreach (reads[i]) wait_closed(reads[i]);
    wbb_wait_written(xs[r], t0, what);
  end
  fp_evict_stop();
  host_quiesce();
  cs_log_on = 1'b0;

  // Reach: repairs whose fetches had failed in time for their requests to be
  // on the completion class when the half was first offered, and which issued
  // only after the latest cycle of the room
  reached = 0;
  for (int r = 0; r < ROUNDS; r++) begin
    longint t_next, lo, hi;
    bit wbb;
    int waiting = 0;
    int ahead = 0;
    t_next = wbb_half_record(xs[r], 1'b0, t_parked[r] + 1, wbb);
    wbb_room_window(t_open[r], lo, hi);
    foreach (halves[r][j]) begin
      longint t_err = mem_rerr_at.exists(halves[r][j]) ? mem_rerr_at[halves[r][j]][$] : -1;
      longint t_rep = -1;
      foreach (cs_log[i])
        if (t_rep < 0 && cs_log[i].src == SRC_REPAIR && cs_log[i].line == halves[r][j][41:1] && cs_log[i].cyc >= t_err)
          t_rep = cs_log[i].cyc;
      if (t_err < 0) sb_fail($sformatf("round %0d: the fetch of half %h did not fail", r, halves[r][j]));
      if (t_rep < 0) sb_fail($sformatf("round %0d: the failed fetch of half %h has no REPAIR record", r, halves[r][j]));
      if (lo >= 0 && hi >= 0 && t_err + REPAIR_LAG < lo - 1 && t_rep > hi + FP_ISSUE_TO_RECORD) waiting++;
      if (t_rep > lo && t_rep < t_next) ahead++;
    end
    $display("wb_bound_repair: round %0d, room between %0d and %0d, %0d repairs waited there, %0d recorded ahead of the half, half recorded at %0d",
             r, lo, hi, waiting, ahead, t_next);
    if (waiting >= 2) reached++;
  end
  if (reached == 0) sb_fail("in no round did two repairs wait for the completion class at the half's room");

  // The host's data read back
  foreach (xs[i]) begin
    cp_read(i % NUM_PORTS, {xs[i], 7'b0}, 1'b1, '1, 3'(2));
    cp_read((i + 1) % NUM_PORTS, {xs[i], 7'h40}, 1'b1, '1, 3'(2));
  end
  drain();
  host_gnt_ready_pct = 80;
  mem_latency = 200;
  restore_partitions();
  mnt_wait_shrink();
endtask

// A half parked for partition 0's write-back entry gets its room while a
// maintenance line step of its own line waits for an allocation hold of their
// set. Partition 3 has one way, which holds a line that partition 1 reads back
// to back, and partition 3's read of another line of the set is sent back NONE
// twice and takes the hold, which lasts until that read's next record. The
// memory stops offering B responses, so partition 0's evictions keep its room
// for writes awaiting B taken, and the host writes back an absent line of the
// set, whose half 0 is sent back WBB_RES. As soon as the commit stream shows
// the hold, a clean of the host line is written, and B is released a few
// cycles later, a different number in each round, so room frees while the
// step may still wait. The
// slice checker of the reservation bound checks the outcome.
task automatic t_wb_bound_mnt_step();
  localparam int ROUNDS = 12;
  localparam int SET = 101;
  localparam int HOT_PART = 1;
  localparam int BUSY_PART = 2;
  localparam int HOLD_PART = 3;
  int delays[4] = '{4, 6, 2, 8};
  bit [40:0] xs[$];
  bit [40:0] busy[$];
  bit [40:0] allocs[ROUNDS];
  bit held[ROUNDS];
  longint t_hold[ROUNDS];
  longint t_cmd[ROUNDS];
  longint t_open[ROUNDS];
  longint t_parked[ROUNDS];
  longint step_latency;
  int holds, reached;
  if (NUM_PARTS < 4 || NUM_PORTS < 8 || SETS != 512)
    sb_fail("the case needs four partitions, eight ports and 512 sets");
  mnt_setup(1);
  host_gnt_ready_pct = 100;

  // Ways, partition 0's one write-back entry and the queue weights
  set_ways(0, 16'h0001);
  set_ways(HOT_PART, 16'h000E);
  set_ways(BUSY_PART, 16'h00E0);
  set_ways(HOLD_PART, 16'h0010);
  mnt_wait_shrink();
  reg_write(reg_part(0, 2), {8'b0, 8'd1, 8'(NUM_MSHRS / NUM_PARTS), 8'd32});
  reg_write(reg_part(HOT_PART, 3), 32'h01FF);
  reg_write(reg_part(BUSY_PART, 3), 32'h01FF);
  for (int r = 0; r < ROUNDS; r++) xs.push_back(hline(SET + SETS * (r % 4), r / 4));
  wbb_host_lines(xs, step_latency);

  // Partition 0's dirty evictions, and partition 2's hits in other sets
  fp_log_start();
  fp_evict_on = 1'b1;
  fp_evict_writes = 0;
  for (int p = 0; p < 2; p++) fp_evict_feed(p, 0, 200, 8);
  for (int k = 0; k < 24; k++) busy.push_back(line_addr(9500 + k / 8, 300 + k % 8) >> 7);
  for (int p = 4; p < 7; p++) wbb_read_feed(p, busy, BUSY_PART, 1'b0);
  wait_cycles(500);

  holds = 0;
  for (int r = 0; r < ROUNDS; r++) begin
    string what = $sformatf("round %0d", r);
    bit [40:0] hot[$];
    dsy_req alloc_req;
    longint t0, start;
    int scan, nones;
    bit decided;
    bit wbb;
    int hot_ports[$] = '{2, 3};

    // The hold partition's one way of the set takes the hot line
    hot.push_back(line_addr(9400 + 2 * r, SET) >> 7);
    allocs[r] = line_addr(9401 + 2 * r, SET) >> 7;
    cp_read(7, {hot[0], 7'b0}, 1'b1, '1, 3'(HOLD_PART));
    wait_closed(last_req);
    foreach (hot_ports[i]) wbb_read_feed(hot_ports[i], hot, HOT_PART, 1'b1);

    // The clean's range, ready for a write of the command alone
    reg_write(REG_MNT_BASE_LO, {xs[r][24:0], 7'b0});
    reg_write(REG_MNT_BASE_HI, 32'(xs[r][40:25]));
    reg_write(REG_MNT_LINES, 32'd1);
    reg_write(REG_IRQ_STATUS, 32'h4);
    wait_cycles(60);

    // Partition 0's writes awaiting B keep its room, and half 0 waits for it
    mem_b_stall = 1'b1;
    wait_cycles(40);
    t0 = cycle;
    host_cmd(HCMD_EVICT, xs[r]);
    wbb_wait_parked(xs[r], t0, what, t_parked[r]);

    // The allocation, sent back NONE twice for the hot line in flight, takes the hold
    cp_read(7, {allocs[r], 7'b0}, 1'b1, '1, 3'(HOLD_PART));
    alloc_req = last_req;
    nones = 0;
    decided = 1'b0;
    start = cycle;
    scan = cs_log.size();
    while (!decided && nones < 2) begin
      @(posedge clk);
      for (; scan < cs_log.size(); scan++)
        if (cs_log[scan].src == 4'd7 && cs_log[scan].line == allocs[r]) begin
          if (cs_log[scan].sb_valid && cs_log[scan].sb_reason == WAIT_NONE) nones++;
          else decided = 1'b1;
        end
      if (cycle - start > 5000) sb_fail($sformatf("%s: the allocation has no record", what));
    end
    held[r] = !decided && nones == 2;

    // The clean, written under the hold, then the room
    if (held[r]) begin
      holds++;
      t_hold[r] = cycle;
      reg_write(REG_MNT_CMD, {16'b0, 9'b0, 3'b0, 2'(MNT_RANGE), 2'(MNT_CLEAN)});
      t_cmd[r] = cycle;
      wait_cycles(delays[(holds - 1) % 4]);
    end
    mem_b_stall = 1'b0;
    t_open[r] = cycle;
    if (held[r])
      $display("wb_bound_mnt_step: %s, set %0d held for line %h, seen at %0d, clean of host line %h written at %0d, half 0 parked since %0d, B released at %0d",
               what, SET, allocs[r], t_hold[r], xs[r], t_cmd[r], t_parked[r], t_open[r]);

    wait_closed(alloc_req);
    wbb_wait_written(xs[r], t0, what);
    wbb_feed_stop(hot_ports);
    if (held[r]) begin
      bit [31:0] st;
      start = cycle;
      while (mnt_irq_rise <= t_cmd[r]) begin
        @(posedge clk);
        if (cycle - start > 20000) sb_fail($sformatf("%s: the clean of one line is not done", what));
      end
      reg_read(REG_MNT_STATUS, st);
      if ((st & (MNT_DONE | MNT_ERROR | MNT_REJECT | MNT_BUSY)) != MNT_DONE)
        sb_fail($sformatf("%s: maintenance status %h after the clean", what, st));
    end
  end
  for (int p = 4; p < 7; p++) wbb_feed_on[p] = 1'b0;
  fp_evict_stop();
  host_quiesce();
  cs_log_on = 1'b0;

  // Reach: the step of the line would have been taken into the in-flight table
  // before the half's earliest offer, had its set not been held (a step takes
  // six cycles from there to its record), it issued only after the latest
  // cycle of the room, and it was recorded after the holder's record ended the
  // hold
  reached = 0;
  for (int r = 0; r < ROUNDS; r++) begin
    longint t_end = -1;
    longint t_step = -1;
    longint t_next, lo, hi;
    bit wbb;
    if (!held[r]) continue;
    t_next = wbb_half_record(xs[r], 1'b0, t_parked[r] + 1, wbb);
    wbb_room_window(t_open[r], lo, hi);
    foreach (cs_log[i]) begin
      if (t_end < 0 && cs_log[i].src == 4'd7 && cs_log[i].line == allocs[r] && cs_log[i].cyc >= t_hold[r])
        t_end = cs_log[i].cyc;
      if (t_step < 0 && cs_log[i].src == SRC_MAINT && cs_log[i].line == xs[r] && cs_log[i].cyc >= t_cmd[r])
        t_step = cs_log[i].cyc;
    end
    $display("wb_bound_mnt_step: round %0d, clean written at %0d, room between %0d and %0d, hold ended by the allocation's record at %0d, step recorded at %0d, half at %0d",
             r, t_cmd[r], lo, hi, t_end, t_step, t_next);
    if (lo >= 0 && hi >= 0 && t_cmd[r] + step_latency - 6 < lo - 1 && t_step - FP_ISSUE_TO_RECORD > hi && t_step > t_end)
      reached++;
  end
  $display("wb_bound_mnt_step: %0d of %0d rounds took the hold, %0d reached the case, a step not held records %0d cycles after its command",
           holds, ROUNDS, reached, step_latency);
  if (reached == 0) sb_fail("in no round did the room come while the step of the half's line waited for the hold");

  // The host's data read back
  foreach (xs[i]) begin
    cp_read(i % NUM_PORTS, {xs[i], 7'b0}, 1'b1, '1, 3'(2));
    cp_read((i + 1) % NUM_PORTS, {xs[i], 7'h40}, 1'b1, '1, 3'(2));
  end
  drain();
  host_gnt_ready_pct = 80;
  restore_partitions();
  mnt_wait_shrink();
endtask

`DSY_TEST("wb_bound_repair", t_wb_bound_repair())
`DSY_TEST("wb_bound_mnt_step", t_wb_bound_mnt_step())
