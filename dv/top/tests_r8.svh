// Failed fetches and late readers of an MSHR, included in dsy_top_tests.svh

localparam bit [31:0] R8_WRITE_MASK = 32'h0304_E5E0;

// First memory read of a half since a cycle, as an index into the read log, or -1
function automatic int r8_first_ar(bit [41:0] h, longint since);
  foreach (mem_ar_log_half[i])
  if (mem_ar_log_half[i] == h && mem_ar_log_cycle[i] >= since) return i;
  return -1;
endfunction

// First REPAIR record naming a sector of a half since a cycle, or -1
function automatic longint r8_first_repair(bit [41:0] h, longint since);
  if (repair_at.exists(h))
    foreach (repair_at[h][i]) if (repair_at[h][i] >= since) return repair_at[h][i];
  return -1;
endfunction

// One case of a line L that is absent, in partition 0 with one way. Port 0 reads
// half 0 (64 bytes), port 1 reads half 1 (64 bytes) read_at cycles later, and port
// 2 writes 11 bytes of half 1's first sector write_at cycles after that read. The
// halves whose bit is set in fail get SLVERR on their first fetch. Then port 3 reads
// the 11 bytes and port 0 reads another line of the set, which evicts L. The case
// of interest is a fetch of half 1 added to the MSHR of half 0 after half 0's read
// data came back, which reached reports.
task automatic r8_1_case(int index, int read_at, int write_at, bit [1:0] fail, output bit reached,
                         output bit split);
  localparam longint SETTLE = 40;
  localparam longint WB_LIMIT = 3000;
  int set = (700 + index) % SETS;
  bit [47:0] la = line_addr(2000 + index, set);
  bit [40:0] l = la[47:7];
  bit [63:0] wmask = {32'b0, R8_WRITE_MASK};
  bit [63:0] valid[2];
  bit [63:0] strobed[2];
  dsy_req rd_half0, rd_half1, wr, rd_bytes, rd_evict;
  longint t0, t_evict, beat0, rep0, rep1, err1;
  int ar0, ar1, last, beats;
  bit [41:0] h1;
  string what;

  valid[0] = fail[0] ? 64'h0 : '1;
  valid[1] = fail[1] ? wmask : '1;
  if (fail[0]) mem_rerr_once[{l, 1'b0}] = 1;
  if (fail[1]) mem_rerr_once[{l, 1'b1}] = 1;
  mem_w_limit[{l, 1'b0}] = valid[0];
  mem_w_limit[{l, 1'b1}] = valid[1];

  // The three requests at their offsets
  last = read_at > read_at + write_at ? read_at : read_at + write_at;
  @(posedge clk);
  t0 = cycle;
  for (int c = 0; c <= last; c++) begin
    if (c == 0) begin
      cp_read(0, la, 1'b1, '1, 3'(0));
      rd_half0 = last_req;
    end
    if (c == read_at) begin
      cp_read(1, la + 48'h40, 1'b1, '1, 3'(0));
      rd_half1 = last_req;
    end
    if (c == read_at + write_at) begin
      cp_write(2, la + 48'h40, 1'b0, wmask, 3'(0));
      wr = last_req;
    end
    @(posedge clk);
  end
  wait_closed(rd_half0, 5000);
  wait_closed(rd_half1, 5000);
  wait_closed(wr, 5000);
  what = $sformatf(
      "case %0d (line %h, fetches failing %b, read of half 1 at +%0d, write %0d cycles after it, accepted at +%0d and +%0d)",
      index,
      l,
      fail,
      read_at,
      write_at,
      rd_half1.t_accept - rd_half0.t_accept,
      wr.t_accept - rd_half0.t_accept
  );

  // Each read gets ERR exactly when its own half's fetch failed
  if (rd_half0.rsp_err != fail[0])
    sb_fail($sformatf(
            "%s: the read of half 0 answered %s", what, rd_half0.rsp_err ? "ERR" : "without ERR"));
  if (rd_half1.rsp_err != fail[1])
    sb_fail($sformatf(
            "%s: the read of half 1 answered %s", what, rd_half1.rsp_err ? "ERR" : "without ERR"));

  // Where the fetch of half 1 came from
  ar0 = r8_first_ar({l, 1'b0}, t0);
  ar1 = r8_first_ar({l, 1'b1}, t0);
  if (ar0 < 0 || ar1 < 0) sb_fail($sformatf("%s: a half was never fetched", what));
  beat0 = mem_r_last.exists({l, 1'b0}) ? mem_r_last[{l, 1'b0}] : -1;
  wait_cycles(SETTLE);
  rep0 = r8_first_repair({l, 1'b0}, t0);
  reached = mem_ar_log_id[ar1][7:1] == mem_ar_log_id[ar0][7:1] && beat0 >= 0 &&
            mem_ar_log_cycle[ar1] >= beat0 && rd_half1.chunks[0].outcome == CS_MISS &&
            (rep0 < 0 || rd_half1.chunks[0].commit_cycle < rep0);

  // The 11 written bytes read back with status OK
  cp_read(3, la + 48'h40, 1'b0, wmask, 3'(0));
  rd_bytes = last_req;
  wait_closed(rd_bytes, 5000);
  if (rd_bytes.rsp_status != RSP_OK || rd_bytes.rsp_err || rd_bytes.rsp_poison)
    sb_fail($sformatf(
            "%s: the read of the written bytes answered status %0d", what, rd_bytes.rsp_status));

  // Another line of the set evicts L, whose write-back carries only bytes the cache holds
  cp_read(0, line_addr(5000 + index, set), 1'b0, 64'hFFFF_FFFF, 3'(0));
  rd_evict = last_req;
  wait_closed(rd_evict, 5000);
  t_evict = rd_evict.chunks[0].commit_cycle;
  begin
    bit acked = 1'b0;
    while (!acked) begin
      foreach (mem_b_log_line[i])
      if (mem_b_log_line[i] == l && mem_b_log_cycle[i] >= t_evict) acked = 1'b1;
      if (cycle - t_evict > WB_LIMIT)
        sb_fail($sformatf("%s: no write-back of L within %0d cycles of the eviction", what, WB_LIMIT
                ));
      @(posedge clk);
    end
  end
  strobed[0] = '0;
  strobed[1] = '0;
  beats = 0;
  foreach (mem_w_log[i]) begin
    bit hf;
    if (mem_w_log[i].cyc < t0 || mem_w_log[i].half[41:1] != l) continue;
    hf = mem_w_log[i].half[0];
    beats++;
    strobed[hf] |= mem_w_log[i].strb;
    if (mem_w_log[i].user != 8'h00)
      sb_fail($sformatf(
              "%s: write-back of half %0d at cycle %0d has WUSER %h, strobe %h",
              what,
              hf,
              mem_w_log[i].cyc,
              mem_w_log[i].user,
              mem_w_log[i].strb
              ));
    if ((mem_w_log[i].strb & ~valid[hf]) != 0)
      sb_fail($sformatf(
              "%s: write-back of half %0d at cycle %0d strobes %h, bytes no write or good fill gave %h",
              what,
              hf,
              mem_w_log[i].cyc,
              mem_w_log[i].strb,
              mem_w_log[i].strb & ~valid[hf]
              ));
  end
  if ((strobed[1] & wmask) != wmask)
    sb_fail($sformatf(
            "%s: the write-back of half 1 strobes %h, which misses written bytes %h",
            what,
            strobed[1],
            wmask & ~strobed[1]
            ));
  if (fail[1] && strobed[1] != wmask)
    sb_fail($sformatf(
            "%s: the write-back of half 1 strobes %h, expected exactly %h", what, strobed[1], wmask
            ));
  for (int hf = 0; hf < 2; hf++)
    if (mem_compare({l, 1'(hf)}) != 0)
      sb_fail($sformatf(
              "%s: memory of half %0d differs from the serialized image in %0d words",
              what,
              hf,
              mem_compare(
                  {l, 1'(hf)}
              )
              ));

  // Every failed fetch was repaired
  err1 = -1;
  h1   = {l, 1'b1};
  if (mem_rerr_at.exists(h1))
    foreach (mem_rerr_at[h1][i]) if (mem_rerr_at[h1][i] >= t0) err1 = mem_rerr_at[h1][i];
  rep1 = r8_first_repair({l, 1'b1}, t0);
  if (fail[0] && rep0 < 0)
    sb_fail($sformatf("%s: no REPAIR record names half 0 after its failed fetch", what));
  if (fail[1] && (err1 < 0 || rep1 < err1))
    sb_fail($sformatf(
            "%s: no REPAIR record names half 1 after its failed fetch at cycle %0d", what, err1));
  split = reached && fail == 2'b11 && rep0 >= 0 && rep0 < err1;

  $display(
      "r8_1: %s: read of half 1 committed %s at +%0d, half 0 data at +%0d, half 1 fetched at +%0d by MSHR %0d (half 0 by %0d), REPAIR +%0d and +%0d, %0d write-back beats, half 1 strobe %h%s",
      what, rd_half1.chunks[0].outcome == CS_MISS ? "MISS" : "HIT",
      rd_half1.chunks[0].commit_cycle - t0, beat0 - t0, mem_ar_log_cycle[ar1] - t0,
      mem_ar_log_id[ar1][7:1], mem_ar_log_id[ar0][7:1], rep0 < 0 ? -1 : rep0 - t0,
      rep1 < 0 ? -1 : rep1 - t0, beats, strobed[1], reached ? ", late fetch" : "");
  mem_rerr_once.delete({l, 1'b0});
  mem_rerr_once.delete({l, 1'b1});
  mem_w_limit.delete({l, 1'b0});
  mem_w_limit.delete({l, 1'b1});
endtask

// Partition 0 with one way and a memory latency of 40 cycles, swept over the offsets
// of the second read and of the write around those of the failing case
task automatic t_r8_1_repair(bit both);
  localparam int READ_FIRST = 42;
  localparam int READ_LAST = 60;
  localparam int WRITE_FIRST = -2;
  localparam int WRITE_LAST = 10;
  int index = 0;
  int read_first = READ_FIRST;
  int read_last = READ_LAST;
  int write_first = WRITE_FIRST;
  int write_last = WRITE_LAST;
  bit [1:0] fail_sets[$];

  // One placement alone, with +r8_read_at=N and +r8_write_at=N
  if ($value$plusargs("r8_read_at=%d", read_first)) read_last = read_first;
  if ($value$plusargs("r8_write_at=%d", write_first)) write_last = write_first;
  if (both) fail_sets.push_back(2'b11);
  else begin
    fail_sets.push_back(2'b01);
    fail_sets.push_back(2'b10);
  end
  mnt_setup(1);
  max_cycles = cycle + 2000000;
  set_ways(0, 16'h0001);
  mnt_wait_shrink();
  mem_latency = 40;
  foreach (fail_sets[f]) begin
    int cases = 0;
    int late = 0;
    int apart = 0;
    for (int d = read_first; d <= read_last; d++)
    for (int k = write_first; k <= write_last; k++) begin
      bit reached, split;
      r8_1_case(index++, d, k, fail_sets[f], reached, split);
      cases++;
      if (reached) late++;
      if (split) apart++;
    end
    $display(
        "r8_1: fetches failing %b: %0d of %0d offsets fetched half 1 in the MSHR of half 0 after half 0's data came back, %0d of them with half 0's REPAIR record before half 1's data",
        fail_sets[f], late, cases, apart);
    if (late == 0)
      sb_fail($sformatf(
              "fetches failing %b: no offset added the fetch of half 1 after half 0's data came back",
              fail_sets[f]
              ));
  end
  mem_latency = 200;
  drain();
  restore_partitions();
  mnt_wait_shrink();
endtask

// A 64-byte read of half 1 of a line that misses, and a 32-byte read of sector 3
// from port 1 at an offset around the half's close, so that some commit just after
// the close and join the MSHR with nothing left to fetch. In modes 1 to 3 a read of
// half 0 from port 3 keeps the MSHR busy past that close. In mode 2 a read of sector 2
// from port 3 also joins the pending fill, and in mode 3 atomics of the ports from 3
// up keep the bank of the line's sector 3 busy around the close, so that an answer
// the MSHR has to read back from the array waits in that bank. A write of sector 3 from port 2 follows
// write_at cycles behind the late read, which must still return the data before that
// write. The MSHR checker counts the reads that joined a closed half.
localparam int R8_JOIN_AT = 30;
localparam int R8_OTHER_AT = 60;
localparam int R8_ATOMIC_AT = 96;
localparam int R8_ATOMICS = 24;
bit [47:0] r8_bank_lines[$];
int r8_bank_of[$];

task automatic r8_2_case(int index, int mode, int read_at, int write_at, output int outcome,
                         output int answer_at);
  int set = (300 + index) % SETS;
  bit [47:0] la = line_addr(3000 + index, set) + 48'h40;
  bit [40:0] l = la[47:7];
  dsy_req first, late, wr;
  longint t0, merged_before;
  int fetches;
  bit [47:0] hot[$];
  string how;

  merged_before = u_dut.u_mshr.u_sva.merges_after_close;
  @(posedge clk);
  t0 = cycle;
  for (int c = 0; c <= read_at + write_at; c++) begin
    while (cycle < t0 + c) @(posedge clk);
    if (c == 0) begin
      cp_read(0, la, 1'b1, '1, 3'(0));
      first = last_req;
    end
    if (c == R8_JOIN_AT && mode == 2) cp_read(3, la, 1'b0, 64'hFFFF_FFFF, 3'(0));
    if (c == R8_OTHER_AT && mode != 0) cp_read(3, la - 48'h40, 1'b1, '1, 3'(0));

    // The bank that holds sector 3 of the line, found once the miss has its way
    if (c == R8_JOIN_AT && mode == 3) begin
      dloc_t loc;
      data_loc(la + 48'h20, loc);
      hot.delete();
      foreach (r8_bank_lines[i]) if (r8_bank_of[i] == loc.bank) hot.push_back(r8_bank_lines[i]);
      if (hot.size() == 0)
        sb_fail($sformatf(
                "case %0d: no line of the test's set of hits is in bank %0d", index, loc.bank));
    end
    if (c == R8_ATOMIC_AT && mode == 3)
      for (int p = 3; p < NUM_PORTS; p++)
      for (int n = 0; n < R8_ATOMICS; n++)
      cp_atomic(p, hot[$urandom%hot.size()] + 48'h60 + 48'(($urandom % 4) * 8), AOP_ADD, ATYPE_I64,
                {$urandom, $urandom}, 0, 3'(NUM_PARTS > 2 ? 2 : 0));
    if (c == read_at) begin
      cp_read(1, la + 48'h20, 1'b0, 64'hFFFF_FFFF, 3'(0));
      late = last_req;
    end
    if (c == read_at + write_at) begin
      cp_write(2, la + 48'h20, 1'b0, 64'hFFFF_FFFF, 3'(0));
      wr = last_req;
    end
  end
  @(posedge clk);
  wait_closed(first, 5000);
  wait_closed(late, 5000);
  wait_closed(wr, 5000);
  drain(5000);

  answer_at = int'(first.t_first_rsp - t0);

  // 0 hit, 1 joined the pending fill, 2 joined after the close, 3 fetched again
  fetches   = 0;
  foreach (mem_ar_log_half[i])
    if (mem_ar_log_half[i] == {l, 1'b1} && mem_ar_log_cycle[i] >= t0) fetches++;
  if (u_dut.u_mshr.u_sva.merges_after_close != merged_before && u_dut.u_mshr.u_sva.late_merge_line == l &&
      late.chunks[0].commit_cycle < wr.chunks[0].commit_cycle) begin
    outcome = 2;
    how = "joined after the close";
  end else if (late.chunks[0].outcome == CS_HIT) begin
    outcome = 0;
    how = "hit";
  end else if (fetches > 1) begin
    outcome = 3;
    how = "fetched again";
  end else begin
    outcome = 1;
    how = "joined the pending fill";
  end
  $display(
      "r8_2: case %0d line %h, mode %0d: read at +%0d recorded %s at +%0d, write at +%0d recorded at +%0d, first read answered at +%0d, %s",
      index, l, mode, late.t_accept - first.t_accept,
      late.chunks[0].outcome == CS_MISS ? "MISS" : "HIT", late.chunks[0].commit_cycle - t0,
      wr.t_accept - first.t_accept, wr.chunks[0].commit_cycle - t0, first.t_first_rsp - t0, how);
endtask

// The same with port 0's client holding its responses. A miss of another line and
// 48 hits of port 0 take its response space, so the fill of half 1 finds no room
// and its read is answered later from the data array. The hold ends release cycles
// after that fill, and the late read and the write are placed from the end of the
// hold. Returns the case's outcome and the cycle of the first read's answer counted
// from the end of the hold.
bit [47:0] r8_hits[$];

task automatic r8_2_held_case(int index, int read_at, int write_at, output int outcome,
                              output int answer_after);
  localparam longint RELEASE = 30;
  int set = (300 + index) % SETS;
  bit [47:0] la = line_addr(3000 + index, set) + 48'h40;
  bit [40:0] l = la[47:7];
  dsy_req other, first, late, wr;
  longint t0, t_release, merged_before;
  string how;

  merged_before = u_dut.u_mshr.u_sva.merges_after_close;
  cp_rsp_ready_pct[0] = 0;
  t0 = cycle;
  cp_read(0, line_addr(3500 + index, (set + 1) % SETS), 1'b1, '1, 3'(0));
  other = last_req;
  cp_read(0, la, 1'b1, '1, 3'(0));
  first = last_req;
  while (first.chunks.size() == 0 || !first.chunks[0].done) begin
    @(posedge clk);
    if (cycle - t0 > 2000)
      sb_fail($sformatf("held case %0d: the read of line %h did not commit", index, l));
  end
  rv_fill_port(0, r8_hits, 0, 48);
  while (!mem_r_last.exists(
      {l, 1'b1}
  ) || mem_r_last[{l, 1'b1}] < t0) begin
    @(posedge clk);
    if (cycle - t0 > 3000)
      sb_fail($sformatf("held case %0d: the fill of line %h did not come", index, l));
  end
  wait_cycles(RELEASE);
  if (first.closed)
    sb_fail($sformatf("held case %0d: the read of line %h was answered during the hold", index, l));

  // Release, then the late read and the write
  t_release = cycle;
  cp_rsp_ready_pct[0] = 100;
  for (int c = 0; c <= read_at + write_at; c++) begin
    if (c == read_at) begin
      cp_read(1, la + 48'h20, 1'b0, 64'hFFFF_FFFF, 3'(NUM_PARTS > 1 ? 1 : 0));
      late = last_req;
    end
    if (c == read_at + write_at) begin
      cp_write(2, la + 48'h20, 1'b0, 64'hFFFF_FFFF, 3'(NUM_PARTS > 1 ? 1 : 0));
      wr = last_req;
    end
    @(posedge clk);
  end
  wait_closed(first, 5000);
  wait_closed(late, 5000);
  wait_closed(wr, 5000);
  drain(5000);
  answer_after = int'(first.t_first_rsp - t_release);

  if (u_dut.u_mshr.u_sva.merges_after_close != merged_before && u_dut.u_mshr.u_sva.late_merge_line == l &&
      late.chunks[0].commit_cycle < wr.chunks[0].commit_cycle) begin
    outcome = 2;
    how = "joined after the close";
  end else if (late.chunks[0].outcome == CS_HIT) begin
    outcome = 0;
    how = "hit";
  end else begin
    outcome = 1;
    how = "joined the pending fill";
  end
  $display(
      "r8_2: held case %0d line %h: read at +%0d recorded %s at +%0d, write at +%0d recorded at +%0d, first read answered at +%0d, all from the end of the hold, %s",
      index, l, late.t_accept - t_release, late.chunks[0].outcome == CS_MISS ? "MISS" : "HIT",
      late.chunks[0].commit_cycle - t_release, wr.t_accept - t_release,
      wr.chunks[0].commit_cycle - t_release, answer_after, how);
endtask

task automatic t_r8_2_read_after_close();
  localparam int LATENCY = 100;
  localparam int BEFORE = 16;
  localparam int AFTER = 8;
  localparam int WRITE_LAST = 3;
  localparam int CAL_LATE = 400;
  bit [47:0] la = line_addr(2990, 299 % SETS) + 48'h40;
  dsy_req cal;
  int answer_at, commit_at, held_answer;
  int count[4];
  int late_by_mode[4];
  int held_count[3];
  int index = 0;
  int outcome;
  mnt_setup(1);
  max_cycles  = cycle + 2000000;
  mem_latency = LATENCY;

  // Accept to commit and accept to answer of a lone 64-byte miss
  cp_read(0, la, 1'b1, '1, 3'(0));
  cal = last_req;
  wait_closed(cal, 5000);
  commit_at = int'(cal.chunks[0].commit_cycle - cal.t_accept);
  answer_at = int'(cal.t_first_rsp - cal.t_accept);
  $display("r8_2: a lone miss commits %0d and is answered %0d cycles after its acceptance",
           commit_at, answer_at);

  rv_hit_lines(0, 7800, 200, 32, r8_bank_lines);
  foreach (r8_bank_lines[i]) begin
    dloc_t loc;
    data_loc(r8_bank_lines[i] + 48'h60, loc);
    r8_bank_of.push_back(loc.bank);
  end
  foreach (count[i]) count[i] = 0;
  foreach (late_by_mode[i]) late_by_mode[i] = 0;
  for (int mode = 0; mode <= 3; mode++) begin
    int mode_answer;

    // The first read's answer in this mode, with the late read well after it
    r8_2_case(index++, mode, CAL_LATE, 1, outcome, mode_answer);
    $display("r8_2: mode %0d: the first read is answered %0d cycles after its case starts", mode,
             mode_answer);
    for (int d = mode_answer - commit_at - BEFORE; d <= mode_answer - commit_at + AFTER; d++)
    for (int k = 1; k <= WRITE_LAST; k++) begin
      int answer;
      r8_2_case(index++, mode, d, k, outcome, answer);
      count[outcome]++;
      if (outcome == 2) late_by_mode[mode]++;
    end
  end
  $display(
      "r8_2: %0d offsets with the ports ready: %0d reads joined the half after its close (%0d, %0d, %0d and %0d in modes 0 to 3), %0d joined the pending fill, %0d hit, %0d fetched again",
      index, count[2], late_by_mode[0], late_by_mode[1], late_by_mode[2], late_by_mode[3],
      count[1], count[0], count[3]);

  // With port 0 held, the first read's answer comes from the data array after the hold
  rv_hit_lines(0, 7900, 40, 16, r8_hits);
  r8_2_held_case(index++, CAL_LATE, 1, outcome, held_answer);
  $display(
      "r8_2: with port 0 held, the first read is answered %0d cycles after the end of the hold",
      held_answer);
  foreach (held_count[i]) held_count[i] = 0;
  for (int d = held_answer - commit_at - BEFORE; d <= held_answer - commit_at + AFTER; d++)
    for (int k = 1; k <= WRITE_LAST; k++) begin
      int answer_after;
      r8_2_held_case(index++, d < 0 ? 0 : d, k, outcome, answer_after);
      held_count[outcome]++;
    end
  mem_latency = 200;
  $display(
      "r8_2: offsets with port 0 held: %0d reads joined the half after its close, %0d joined the pending fill, %0d hit",
      held_count[2], held_count[1], held_count[0]);
  if (count[2] + held_count[2] == 0) sb_fail("no read joined a half after its close");
endtask

`DSY_TEST("r8_1_repair_late_half", t_r8_1_repair(1'b1))
`DSY_TEST("r8_1_repair_one_half", t_r8_1_repair(1'b0))
`DSY_TEST("r8_2_read_after_close", t_r8_2_read_after_close())
