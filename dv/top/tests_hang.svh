// Maintenance under a write-back quota of zero, and host write-backs behind a port that holds its responses or behind partition 0 evictions

// WAY send-backs of a client read of one line
bit [40:0] hang_probe_line;
longint hang_probe_way;

always @(posedge clk)
  if (!in_reset && u_dut.u_tag_pipe.cs_sb_valid && u_dut.u_tag_pipe.cs_sb_reason == WAIT_WAY &&
      int'(u_dut.u_tag_pipe.cs_src) < NUM_PORTS && u_dut.u_tag_pipe.cs_line == hang_probe_line)
    hang_probe_way++;

// Write-back records of maintenance steps on a line since a cycle
function automatic int hang_wb_records(bit [40:0] line, longint since);
  int n = 0;
  foreach (mnt_recs[i]) if (mnt_recs[i].cyc >= since && mnt_recs[i].line == line && mnt_recs[i].mask[3:0] != 0) n++;
  return n;
endfunction

// A partition writes dirty lines and then has its write-back quota set to zero. A range
// clean, a whole-cache clean-invalidate and the removal of all its ways must each
// finish and write every line back, the write-backs charged to partition 0.
task automatic t_hang_wbb_quota_zero();
  localparam int LINES = 24;
  localparam int INTERVAL = 2;
  int part = 1;
  bit [15:0] all = 16'((32'h1 << NUM_WAYS) - 1);
  bit [47:0] lines[$];
  bit [31:0] quota, value, st;
  longint base_time, limit;
  string what;
  if (NUM_PARTS < 2) sb_fail("the quota case needs two partitions");
  mnt_setup(INTERVAL);
  for (int i = 0; i < LINES; i++) lines.push_back(line_addr(7600, 40 + i));
  reg_read(reg_part(part, 2), quota);

  // A walk of the whole cache with nothing to write back sets the time limit. Each
  // dirty line adds a step and a write-back, and the last B a memory round trip.
  mnt_command(MNT_CLEAN, MNT_ALL);
  mnt_wait();
  base_time = mnt_done_cycle - mnt_accept;
  limit = 2 * base_time + 4 * LINES * INTERVAL + 4 * mem_latency + 1000;

  for (int round = 0; round < 4; round++) begin
    longint t0;
    int missing = 0;
    case (round)
      0: what = "range clean";
      1: what = "whole-cache clean-invalidate";
      2: what = "removal of every way";
      default: what = "whole-cache clean-invalidate with the quota zeroed under the partition's writes";
    endcase

    // Dirty lines of the partition, written under its reset quota
    foreach (lines[i]) mnt_write_line(i % NUM_PORTS, lines[i], part);
    drain();
    if (round == 3) begin
      mnt_command(MNT_CLEAN_INVAL, MNT_ALL);
      for (int i = 0; i < 2 * LINES; i++)
        cp_write(i % NUM_PORTS, line_addr(7610 + i / LINES, 40 + i % LINES), 1'b1, '1, 3'(part));
      wait_cycles(20);
    end
    reg_write(reg_part(part, 2), quota & 32'hFF00_FFFF);
    reg_read(reg_part(part, 2), value);
    if (value[23:16] != 0) sb_fail($sformatf("%s: write-back quota reads %0d after a write of zero", what, value[23:16]));
    if (round < 3)
      foreach (lines[i])
        if (mem_compare({lines[i][47:7], 1'b0}) == 0 || mem_compare({lines[i][47:7], 1'b1}) == 0)
          sb_fail($sformatf("%s: line %h is not dirty in the cache before the walk", what, lines[i]));

    t0 = round == 3 ? mnt_accept : cycle;
    if (round != 2) begin
      if (round == 0) mnt_command(MNT_CLEAN, MNT_RANGE, 0, '0, lines[0], LINES);
      else if (round == 1) mnt_command(MNT_CLEAN_INVAL, MNT_ALL);
      do begin
        wait_cycles(16);
        reg_read(REG_MNT_STATUS, st);
      end while ((st & MNT_DONE) == 0 && cycle - mnt_accept < limit);
      $display("%s with write-back quota zero: %0s %0d cycles after acceptance, limit %0d (%0d for a walk with nothing to do)",
               what, (st & MNT_DONE) ? "done" : "not done", cycle - mnt_accept, limit, base_time);
      if ((st & MNT_DONE) == 0)
        sb_fail($sformatf("%s: not done %0d cycles after acceptance with partition %0d's write-back quota at zero",
                          what, cycle - mnt_accept, part));
      mnt_wait();
    end else begin
      int bad;
      mnt_snap.delete();
      mnt_snap_skip.delete();
      mnt_rewritten.delete();
      foreach (lines[i]) begin
        mnt_snapshot_half(lines[i][47:6]);
        mnt_snapshot_half(lines[i][47:6] + 1);
      end
      set_ways(part, 16'h0000);
      mnt_wait_shrink(limit);
      $display("%s with write-back quota zero: SHRINK clear %0d cycles after the mask write, limit %0d", what,
               cycle - t0, limit);
      wait_cycles(2 * mem_latency);
      bad = mnt_check_memory("after the way-mask walk");
      if (bad != 0) sb_fail($sformatf("%s: %0d halves lost dirty data", what, bad));
      set_ways(part, all);
    end
    foreach (lines[i]) if (hang_wb_records(lines[i][47:7], t0) == 0) missing++;
    $display("%s with write-back quota zero: %0d of %0d lines written back", what, LINES - missing, LINES);
    if (missing != 0) sb_fail($sformatf("%s: %0d lines were not written back", what, missing));

    // The partition's own writes that wait for a write-back entry go on once it has one
    reg_write(reg_part(part, 2), quota);
    drain();

    // The dropping walks left every line out of the cache
    if (round == 1 || round == 2)
      foreach (lines[i]) begin
        bit [2:0] outcome[2];
        mnt_read_line(i % NUM_PORTS, lines[i], part, outcome);
        if (outcome[0] == CS_HIT || outcome[1] == CS_HIT)
          sb_fail($sformatf("%s: line %h still hit after the walk", what, lines[i]));
      end
    drain();
  end
  restore_partitions();
  mnt_wait_shrink();

  // Every line reads back as the reference model has it
  foreach (lines[i]) begin
    cp_read(i % NUM_PORTS, lines[i], 1'b1, '1, 3'(part));
    cp_read((i + 1) % NUM_PORTS, lines[i] + 48'h40, 1'b1, '1, 3'(part));
  end
  drain();
endtask

// A host DirtyEvict (round 0) or RecallAckData (round 1) of a line that is absent from
// the slice, while MSHRs of a port that holds its responses hold every way of
// partition 0 in its set. Another partition's sys-scope read of a host-held line must
// be answered within BOUND cycles, and the host's data must reach memory.
task automatic t_hang_host_wb_stall();
  localparam longint BOUND = 3000;
  localparam int SLOW_FILL = 1500;
  int held = NUM_PORTS - 1;
  bit [47:0] hits[$];
  if (NUM_PARTS < 4 || NUM_PORTS < 4) sb_fail("the case needs four partitions and four ports");
  mnt_setup(1);

  // Partition 0 keeps two ways, so that two misses hold all of them
  set_ways(0, 16'h0003);
  mnt_wait_shrink();
  rv_hit_lines(3, 7830, 41, 16, hits);

  for (int round = 0; round < 2; round++) begin
    int dset = 100 + round * 37;
    bit [40:0] x = hline(dset, 60 + round);
    bit [40:0] y = hline(dset + 200, 60 + round);
    int set = int'(x % SETS);
    string what = round ? "RecallAckData" : "DirtyEvict";
    dsy_req fills[4];
    dsy_req probe, access, recaller;
    longint t0, t_access, t_b, t_ar;
    longint t_w[2];
    bit dropped = 1'b0;

    // The host holds x and y exclusive and dirty, with word 11 of x poisoned, and x
    // then leaves the slice
    host_cmd(HCMD_RU, x);
    host_cmd(HCMD_STORE, x);
    host_poison_cmd(x, 16'h0800);
    host_cmd(HCMD_RU, y);
    host_cmd(HCMD_STORE, y);
    host_quiesce();
    drain();
    mnt_command(MNT_INVAL, MNT_RANGE, 0, '0, {x, 7'b0}, 1);
    mnt_wait();
    for (int i = mnt_first_rec; i < mnt_recs.size(); i++)
      if (mnt_recs[i].line == x && mnt_recs[i].mask[4]) dropped = 1'b1;
    if (!dropped) sb_fail($sformatf("%s: the invalidate did not drop line %h", what, x));

    // Two partition 0 misses of x's set from the held port, two reads each, whose fills
    // return only after hit reads have taken the port's response space. The port keeps
    // one credit, so one read may be answered and each MSHR still has a read waiting.
    cp_rsp_ready_pct[held] = 0;
    mem_latency = SLOW_FILL;
    for (int k = 0; k < 4; k++) begin
      cp_read(held, line_addr(7900 + 2 * round + k / 2, set) + 48'((k % 2) * 32), 1'b0, 64'hFFFF_FFFF, 3'(0));
      fills[k] = last_req;
    end
    t0 = cycle;
    foreach (fills[k])
      while (fills[k].chunks.size() == 0 || !fills[k].chunks[0].done) begin
        @(posedge clk);
        if (cycle - t0 > 1000) sb_fail($sformatf("%s: the misses of the held port did not commit", what));
      end
    wait_cycles(30);
    mem_latency = 200;
    foreach (fills[k])
      if (fills[k].chunks[0].outcome != CS_MISS)
        sb_fail($sformatf("%s: the held port's read %0d of set %0d did not miss", what, k, set));
    rv_fill_port(held, hits, 3, 48);
    while (cycle - t0 < SLOW_FILL + 400) @(posedge clk);

    // Every way of partition 0 in the set is held: a partition 0 read is sent back WAY
    hang_probe_line = line_addr(7950 + round, set) >> 7;
    hang_probe_way = 0;
    cp_read(0, {hang_probe_line, 7'b0}, 1'b0, 64'hFFFF_FFFF, 3'(0));
    probe = last_req;
    t0 = cycle;
    while (hang_probe_way == 0) begin
      @(posedge clk);
      if (cycle - t0 > 500)
        sb_fail($sformatf("%s: a partition 0 read of set %0d was not sent back WAY, so its ways were not all held",
                          what, set));
    end
    foreach (fills[k]) if (fills[k].closed) sb_fail($sformatf("%s: the held port's client took a response", what));

    // The host's message of x, then partition 1's sys-scope read of y
    if (round == 0) host_cmd(HCMD_EVICT, x);
    else recaller = gpu_read(2, x, 1'b0, 1'b1, 3'(2));
    wait_cycles(200);
    t_access = cycle;
    access = gpu_read(1, y, 1'b1, 1'b1, 3'(1));
    while (!access.closed && cycle - t_access < BOUND) @(posedge clk);
    $display("%s of an absent line: partition 1's sys-scope read of a host-held line %0s after %0d cycles, port %0d held",
             what, access.closed ? "answered" : "not answered", cycle - t_access, held);
    if (!access.closed)
      sb_fail($sformatf("%s of an absent line: partition 1's sys-scope read was not answered within %0d cycles while port %0d held its responses",
                        what, BOUND, held));
    host_quiesce(BOUND);
    if (round == 1) wait_closed(recaller, BOUND);
    foreach (fills[k])
      if (fills[k].closed) sb_fail($sformatf("%s: the held port's client took a response before it was released", what));

    // Both halves of x went to memory while the port was held
    for (int hf = 0; hf < 2; hf++) begin
      t_w[hf] = -1;
      foreach (mem_w_log[k])
        if (t_w[hf] < 0 && mem_w_log[k].cyc >= t_access - 200 && mem_w_log[k].half == {x, 1'(hf)})
          t_w[hf] = mem_w_log[k].cyc;
    end
    $display("%s of an absent line: memory writes of x at %0d and %0d, port %0d still held", what, t_w[0],
             t_w[1], held);
    if (t_w[0] < 0 || t_w[1] < 0)
      sb_fail($sformatf("%s: the host's data of line %h were not written to memory while port %0d held its responses",
                        what, x, held));

    // The port drains, and the host's data read back, no fetch of x going ahead of a B
    cp_rsp_ready_pct[held] = 100;
    drain();
    host_quiesce();
    cp_read(0, {x, 7'b0}, 1'b1, '1, 3'(1));
    cp_read(1, {x, 7'h40}, 1'b1, '1, 3'(1));
    drain();
    t0 = t_w[0] < t_w[1] ? t_w[0] : t_w[1];
    t_b = prog_first_b(x, t0);
    t_ar = prog_first_ar(x, t0);
    $display("%s of an absent line: first B of x at %0d, first fetch of x at %0d", what, t_b, t_ar);
    if (t_ar >= 0 && (t_b < 0 || t_ar <= t_b))
      sb_fail($sformatf("%s: line %h was fetched at %0d, before the B of the host's data at %0d", what, x, t_ar, t_b));
    poison_flush(x, 16'h0800);
    poison_flush(y, 16'h0);
    $display("%s of an absent line: line %h read back with its poison and reached memory", what, x);
  end
  restore_partitions();
  mnt_wait_shrink();
endtask

// Write-back channel records of one line: its WBB_RES send-backs, the longest run of them
// in a row, and the cycle of each half's WRITE record
bit [40:0] rsv_probe_line;
int rsv_probe_wbb;
int rsv_probe_run;
int rsv_probe_run_max;
longint rsv_probe_commit[2];

always @(posedge clk)
  if (!in_reset && int'(u_dut.u_tag_pipe.cs_src) == 14 && u_dut.u_tag_pipe.cs_line == rsv_probe_line) begin
    if (u_dut.u_tag_pipe.cs_sb_valid && u_dut.u_tag_pipe.cs_sb_reason == WAIT_WBB_RES) begin
      rsv_probe_wbb++;
      rsv_probe_run++;
      if (rsv_probe_run > rsv_probe_run_max) rsv_probe_run_max = rsv_probe_run;
    end else if (u_dut.u_tag_pipe.cs_sb_valid || u_dut.u_tag_pipe.cs_valid) begin
      rsv_probe_run = 0;
    end
    if (u_dut.u_tag_pipe.cs_valid && rsv_probe_commit[u_dut.u_tag_pipe.cs_half] < 0)
      rsv_probe_commit[u_dut.u_tag_pipe.cs_half] = cycle;
  end

// WBB_RES send-backs of maintenance steps
int rsv_probe_mnt_wbb;

always @(posedge clk)
  if (!in_reset && int'(u_dut.u_tag_pipe.cs_src) == 13 && u_dut.u_tag_pipe.cs_sb_valid &&
      u_dut.u_tag_pipe.cs_sb_reason == WAIT_WBB_RES)
    rsv_probe_mnt_wbb++;

// Partition 0 keeps one write-back entry and way, and port 0 streams full-line writes of
// partition 0 that each evict a dirty line. The host evicts a dirty line that is absent
// from the slice, and partition 1 then reads another host-held line, whose recall answer
// waits behind the evict in the write-back channel. Each half of the evict reserves the
// entry at its first WBB_RES record, so it is never sent back WBB_RES twice in a row and
// both halves and the read finish within BOUND cycles, long before the stream ends. Then
// partition 2, with its write-back quota at zero, has dirty lines cleaned by a range clean
// under a second stream, and the steps that are sent back WBB_RES for partition 0's entry
// reserve it, so the clean finishes while the stream is still queued.
task automatic t_hang_host_wb_reserve();
  localparam longint BOUND = 2000;
  localparam int CLEAN_LINES = 48;
  localparam longint CLEAN_BOUND = 8000;
  localparam int WRITES = 600;
  localparam int SETS_USED = 8;
  bit [40:0] x = hline(310, 71);
  bit [40:0] y = hline(311, 71);
  bit [31:0] quota;
  bit dropped = 1'b0;
  dsy_req access;
  longint t_evict;
  if (NUM_PARTS < 2) sb_fail("the case needs two partitions");
  mnt_setup(1);

  // The host holds x and y exclusive and dirty, and x then leaves the slice
  host_cmd(HCMD_RU, x);
  host_cmd(HCMD_STORE, x);
  host_cmd(HCMD_RU, y);
  host_cmd(HCMD_STORE, y);
  host_quiesce();
  drain();
  mnt_command(MNT_INVAL, MNT_RANGE, 0, '0, {x, 7'b0}, 1);
  mnt_wait();
  for (int i = mnt_first_rec; i < mnt_recs.size(); i++)
    if (mnt_recs[i].line == x && mnt_recs[i].mask[4]) dropped = 1'b1;
  if (!dropped) sb_fail($sformatf("the invalidate did not drop line %h", x));

  // One way and one write-back entry for partition 0, and a slow W channel
  set_ways(0, 16'h0001);
  mnt_wait_shrink();
  reg_read(reg_part(0, 2), quota);
  reg_write(reg_part(0, 2), (quota & 32'hFF00_FFFF) | 32'h0001_0000);
  mem_ready_pct = 25;

  // The stream, and the evict once every set's own way holds a dirty line
  for (int i = 0; i < WRITES; i++)
    cp_write(0, line_addr(8100 + i / SETS_USED, 200 + i % SETS_USED), 1'b1, '1, 3'(0));
  wait_cycles(600);
  rsv_probe_line = x;
  rsv_probe_wbb = 0;
  rsv_probe_run = 0;
  rsv_probe_run_max = 0;
  rsv_probe_commit[0] = -1;
  rsv_probe_commit[1] = -1;
  t_evict = cycle;
  host_cmd(HCMD_EVICT, x);
  wait_cycles(20);
  access = gpu_read(1, y, 1'b1, 1'b1, 3'(1));
  while ((!access.closed || rsv_probe_commit[0] < 0 || rsv_probe_commit[1] < 0) &&
         cycle - t_evict < BOUND)
    @(posedge clk);
  $display("evict of an absent line under a partition 0 eviction stream: halves written at +%0d and +%0d, %0d WBB_RES records (at most %0d in a row), sys-scope read of a recalled line %0s at +%0d, %0d of %0d stream writes still queued",
           rsv_probe_commit[0] - t_evict, rsv_probe_commit[1] - t_evict, rsv_probe_wbb,
           rsv_probe_run_max, access.closed ? "answered" : "not answered", cycle - t_evict,
           cp_req_q[0].size(), WRITES);
  if (rsv_probe_wbb == 0) sb_fail("test setup: no half of the evict waited for a write-back entry");
  if (cp_req_q[0].size() == 0) sb_fail("test setup: the stream ended before the evict finished");
  if (rsv_probe_run_max > 1) sb_fail("a half was sent back WBB_RES twice in a row");
  if (rsv_probe_commit[0] < 0 || rsv_probe_commit[1] < 0 || !access.closed)
    sb_fail($sformatf("the evict and the read behind it did not finish within %0d cycles of the evict", BOUND));

  // The stream drains, and x reads back as the host wrote it
  drain();
  host_quiesce();
  cp_read(1, {x, 7'b0}, 1'b1, '1, 3'(1));
  cp_read(2, {x, 7'h40}, 1'b1, '1, 3'(1));
  drain();

  // Partition 2's dirty lines, cleaned under partition 0's quota while partition 0 streams
  if (NUM_PARTS > 2) begin
    bit [47:0] lines[$];
    bit [31:0] quota2, st;
    longint t_clean;
    int missing = 0;
    bit [40:0] z = hline(312, 71);
    for (int i = 0; i < CLEAN_LINES; i++) lines.push_back(line_addr(8400, 260 + i));

    // The host holds z exclusive and dirty, and z then leaves the slice
    host_cmd(HCMD_RU, z);
    host_cmd(HCMD_STORE, z);
    host_quiesce();
    drain();
    mnt_command(MNT_INVAL, MNT_RANGE, 0, '0, {z, 7'b0}, 1);
    mnt_wait();
    mem_ready_pct = 100;
    foreach (lines[i]) mnt_write_line(1 + i % (NUM_PORTS - 1), lines[i], 2);
    drain();
    reg_read(reg_part(2, 2), quota2);
    reg_write(reg_part(2, 2), quota2 & 32'hFF00_FFFF);
    mem_ready_pct = 25;
    for (int i = 0; i < WRITES; i++)
      cp_write(0, line_addr(8200 + i / SETS_USED, 200 + i % SETS_USED), 1'b1, '1, 3'(0));
    wait_cycles(600);
    rsv_probe_mnt_wbb = 0;
    t_clean = cycle;
    mnt_command(MNT_CLEAN, MNT_RANGE, 0, '0, lines[0], CLEAN_LINES);

    // The host evicts z while the steps compete for partition 0's entry
    wait_cycles(100);
    rsv_probe_line = z;
    rsv_probe_wbb = 0;
    rsv_probe_run = 0;
    rsv_probe_run_max = 0;
    rsv_probe_commit[0] = -1;
    rsv_probe_commit[1] = -1;
    t_evict = cycle;
    host_cmd(HCMD_EVICT, z);
    while ((rsv_probe_commit[0] < 0 || rsv_probe_commit[1] < 0) && cycle - t_evict < BOUND) @(posedge clk);
    $display("evict of an absent line under the clean's steps: halves written at +%0d and +%0d, %0d WBB_RES records (at most %0d in a row)",
             rsv_probe_commit[0] - t_evict, rsv_probe_commit[1] - t_evict, rsv_probe_wbb, rsv_probe_run_max);
    if (rsv_probe_run_max > 1) sb_fail("a half was sent back WBB_RES twice in a row under the clean's steps");
    if (rsv_probe_commit[0] < 0 || rsv_probe_commit[1] < 0)
      sb_fail($sformatf("the evict under the clean's steps did not finish within %0d cycles", BOUND));
    do begin
      wait_cycles(16);
      reg_read(REG_MNT_STATUS, st);
    end while ((st & MNT_DONE) == 0 && cycle - t_clean < CLEAN_BOUND);
    foreach (lines[i]) if (hang_wb_records(lines[i][47:7], t_clean) == 0) missing++;
    $display("range clean of %0d lines charged to partition 0 under its eviction stream: %0s at +%0d, %0d step WBB_RES records, %0d lines not written back, %0d of %0d stream writes still queued",
             CLEAN_LINES, (st & MNT_DONE) ? "done" : "not done", cycle - t_clean, rsv_probe_mnt_wbb,
             missing, cp_req_q[0].size(), WRITES);
    if (rsv_probe_mnt_wbb == 0) sb_fail("test setup: no step waited for a write-back entry");
    if ((st & MNT_DONE) == 0)
      sb_fail($sformatf("the range clean was not done within %0d cycles under partition 0's stream", CLEAN_BOUND));
    if (cp_req_q[0].size() == 0) sb_fail("test setup: the second stream ended before the clean was done");
    if (missing != 0) sb_fail($sformatf("%0d lines were not written back", missing));
    mnt_wait();
    drain();
    reg_write(reg_part(2, 2), quota2);
  end
  mem_ready_pct = 100;
  restore_partitions();
  mnt_wait_shrink();
endtask

`DSY_TEST("hang_wbb_quota_zero", t_hang_wbb_quota_zero())
`DSY_TEST("hang_host_wb_stall", t_hang_host_wb_stall())
`DSY_TEST("hang_host_wb_reserve", t_hang_host_wb_reserve())
