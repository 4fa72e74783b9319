// Forward progress under recall floods and hot sets, maintenance order and scrub races

// Send-back and slot counts by partition, read straight off the commit stream
bit prog_count_on;
longint prog_slots[8];
longint prog_sb[8][16];

always @(posedge clk)
  if (prog_count_on && !in_reset &&
      (u_dut.u_tag_pipe.cs_valid || u_dut.u_tag_pipe.cs_sb_valid) &&
      int'(u_dut.u_tag_pipe.cs_src) < NUM_PORTS + 2) begin
    prog_slots[u_dut.u_tag_pipe.cs_part]++;
    if (u_dut.u_tag_pipe.cs_sb_valid)
      prog_sb[u_dut.u_tag_pipe.cs_part][int'(u_dut.u_tag_pipe.cs_sb_reason)]++;
  end

task automatic prog_count_start();
  for (int p = 0; p < 8; p++) begin
    prog_slots[p] = 0;
    for (int r = 0; r < 16; r++) prog_sb[p][r] = 0;
  end
  prog_count_on = 1'b1;
endtask

function automatic longint prog_sb_total(int p);
  longint n = 0;
  for (int r = 0; r < 16; r++) n += prog_sb[p][r];
  return n;
endfunction

// Hit reads of a partition from a few ports, kept backlogged while prog_stream_on is set
bit prog_stream_on;

task automatic prog_stream(int port, bit [47:0] lines[$], int part);
  fork
    while (prog_stream_on) begin
      while (cp_req_q[port].size() < 4)
        cp_read(port, lines[$urandom % lines.size()] + 48'(($urandom % 2) * 64), 1'b1, '1, 3'(part));
      @(posedge clk);
    end
  join_none
endtask

task automatic prog_stream_stop();
  prog_stream_on = 1'b0;
  @(posedge clk);
  for (int p = 0; p < NUM_PORTS; p++) cp_req_q[p].delete();
endtask

// Worst and mean latency of hit reads issued one at a time from port 0
task automatic prog_probe_hits(bit [47:0] lines[$], int part, int n, output longint worst,
                               output real mean);
  longint sum = 0;
  worst = 0;
  for (int i = 0; i < n; i++) begin
    dsy_req r;
    longint lat;
    cp_read(0, lines[i % lines.size()], 1'b0, 64'hFFFF_FFFF, 3'(part));
    r = last_req;
    while (!r.closed) @(posedge clk);
    if (r.chunks[0].outcome != CS_HIT) sb_fail($sformatf("probe read of %h missed", r.addr));
    lat = r.t_first_rsp - r.t_accept + 1;
    sum += lat;
    if (lat > worst) worst = lat;
  end
  mean = real'(sum) / real'(n);
endtask

// Tag slots per cycle of a partition over a window of backlogged hit reads
task automatic prog_lookup_rate(bit [47:0] lines[$], int part, int nports, int window,
                                output real rate);
  longint s0;
  prog_stream_on = 1'b1;
  for (int p = 0; p < nports; p++) prog_stream(p, lines, part);
  wait_cycles(200);
  s0 = prog_slots[part];
  wait_cycles(window);
  rate = real'(prog_slots[part] - s0) / real'(window);
  prog_stream_stop();
endtask

// One partition writes 40 host-held lines while the host answers recalls slowly,
// and a quiet partition reads lines that hit
task automatic t_prog_recall_flood();
  localparam int N = 40;
  localparam int RECALL_RECORD = 16;
  localparam int DELAY = 3000;
  int flood = 1;
  int quiet = 2;
  int flood_ports = NUM_PORTS / 2;
  bit [40:0] held[$];
  bit [47:0] quiet_lines[$];
  dsy_req writes[$];
  longint base_worst, flood_worst;
  real base_mean, flood_mean, base_rate, flood_rate;
  longint t0, t_full, t_end;
  longint sb_full, sb_bound;
  int done_in_window;
  int recalls0;
  if (NUM_PARTS < 3 || NUM_PORTS < 4) sb_fail("the recall flood needs three partitions and four ports");
  wait_ready();
  cp_max_outstanding = 128;

  // Queue quotas: the flooding partition can hold all its writes, the others fit in 112
  for (int p = 0; p < NUM_PARTS; p++) begin
    int hq = (p == flood) ? 48 : (p == quiet) ? 16 : 48 / (NUM_PARTS - 2);
    reg_write(reg_part(p, 2), {8'b0, 8'(16 / NUM_PARTS), 8'(NUM_MSHRS / NUM_PARTS), 8'(hq)});
  end

  // Host-held dirty lines, and lines of the quiet partition in other cache sets
  for (int i = 0; i < N; i++) begin
    held.push_back(hline(400 + i, 0));
    host_cmd(HCMD_RU, held[i]);
    host_cmd(HCMD_STORE, held[i]);
  end
  for (int i = 0; i < 32; i++) begin
    bit [47:0] a = line_addr(6100, 16 + i * 3);
    quiet_lines.push_back(a);
    cp_write(i % NUM_PORTS, a, 1'b1, '1, 3'(quiet));
    cp_write((i + 1) % NUM_PORTS, a + 48'h40, 1'b1, '1, 3'(quiet));
  end
  host_quiesce();
  drain();

  // Unloaded figures of the quiet partition
  prog_count_start();
  prog_probe_hits(quiet_lines, quiet, 16, base_worst, base_mean);
  prog_lookup_rate(quiet_lines, quiet, flood_ports, 1500, base_rate);
  drain();

  // The flood: sys-scope writes that each need a RecallToInvalid
  host_recall_delay = DELAY;
  prog_count_start();
  recalls0 = st_host_recall;
  t0 = cycle;
  for (int i = 0; i < N; i++) begin
    dsy_req r = gpu_write(flood_ports + i % (NUM_PORTS - flood_ports), held[i], 1'b0, '1,
                          3'(flood));
    r.scope = 1'b1;
    writes.push_back(r);
  end
  while (st_host_recall - recalls0 < RECALL_RECORD) begin
    @(posedge clk);
    if (cycle - t0 > DELAY / 2) sb_fail("the recall record did not fill");
  end
  t_full = cycle;
  wait_cycles(100);

  // Quiet partition while the record is full
  prog_probe_hits(quiet_lines, quiet, 16, flood_worst, flood_mean);
  prog_lookup_rate(quiet_lines, quiet, flood_ports, 1500, flood_rate);
  done_in_window = 0;
  foreach (writes[i]) if (writes[i].closed) done_in_window++;
  if (cycle - t_full >= DELAY)
    sb_fail($sformatf("the measurements took %0d cycles, past the first recall answers", cycle - t_full));
  if (done_in_window != 0)
    sb_fail($sformatf("%0d flooding writes finished before the host answered", done_in_window));

  drain(100000);
  host_quiesce();
  t_end = cycle;
  prog_count_on = 1'b0;
  host_recall_delay = 0;

  // A write parks on WAIT_RCL_FULL once when it finds no recall room, and again only
  // when a recall sent after its wake-up took the room, so the parks are at most the
  // writes plus the recalls sent. The flood's lines are alone in their sets, so it
  // has no reason to be sent back WAIT_NONE.
  sb_full = prog_sb[flood][0] + prog_sb[flood][8];
  sb_bound = N + (st_host_recall - recalls0);
  $display("recall flood: %0d writes, %0d recalls, %0d cycles", N, st_host_recall, t_end - t0);
  $display("recall flood: flooding partition sent back %0d times (reason 0: %0d, WAIT_RECALL: %0d, WAIT_RCL_FULL: %0d, other: %0d), bound on reasons 0 and 8 %0d",
           prog_sb_total(flood), prog_sb[flood][0], prog_sb[flood][2], prog_sb[flood][8],
           prog_sb_total(flood) - prog_sb[flood][0] - prog_sb[flood][2] - prog_sb[flood][8],
           sb_bound);
  $display("recall flood: quiet hit latency unloaded mean %0.2f worst %0d, record full mean %0.2f worst %0d",
           base_mean, base_worst, flood_mean, flood_worst);
  $display("recall flood: quiet lookups per cycle on %0d ports unloaded %0.3f, record full %0.3f",
           flood_ports, base_rate, flood_rate);
  if (flood_worst > base_worst)
    sb_fail($sformatf("quiet hits waited behind the recall flood: worst %0d against %0d unloaded",
                      flood_worst, base_worst));
  // The flooding partition may take the bounded send-backs and two slots per write
  // in the window at most, and the quiet partition loses no more than that
  if (flood_rate < base_rate - real'(sb_bound + 2 * N) / 1500.0)
    sb_fail($sformatf("quiet lookups fell from %0.3f to %0.3f per cycle under the recall flood",
                      base_rate, flood_rate));
  if (sb_full > sb_bound)
    sb_fail($sformatf("%0d send-backs for a full recall record, bound %0d", sb_full, sb_bound));
  if (prog_sb[flood][2] < N)
    sb_fail($sformatf("only %0d WAIT_RECALL send-backs for %0d recalls", prog_sb[flood][2], N));
  host_final_check();
  restore_partitions();
endtask

// Freed recall room goes to a parked waiter before new writes that need recalls.
// Partition 7's write of X parks on a full recall record, and partitions 3 to 6 keep
// writing new host-held lines from other ports while the first answers come back.
task automatic t_prog_rcl_priority();
  localparam int RECALLS = 16;
  localparam int STREAM = 24;
  localparam int DELAY = 1500;
  bit [40:0] held[$];
  bit [40:0] x_line;
  dsy_req x;
  dsy_req stream[$];
  int recalls0, log0, full0, x_rank;
  longint t0;
  if (NUM_PARTS < 8 || NUM_PORTS < 8) sb_fail("the case needs eight partitions and eight ports");
  wait_ready();
  cp_max_outstanding = 128;
  reg_write(reg_part(2, 2), {8'b0, 8'(16 / NUM_PARTS), 8'(NUM_MSHRS / NUM_PARTS), 8'd40});

  // The host holds the fill lines, X and the stream's lines exclusive and dirty
  for (int i = 0; i < RECALLS + 1 + STREAM; i++) begin
    held.push_back(hline(900 + i, 0));
    host_cmd(HCMD_RU, held[i]);
    host_cmd(HCMD_STORE, held[i]);
  end
  host_quiesce();
  x_line = held[RECALLS];

  // Port 2 fills the recall record, then port 1 writes X
  host_recall_delay = DELAY;
  recalls0 = st_host_recall;
  log0 = host_rcl_log_line.size();
  full0 = st_sb_reason[WAIT_RCL_FULL];
  t0 = cycle;
  for (int i = 0; i < RECALLS; i++) begin
    dsy_req w = gpu_write(2, held[i], 1'b0, '1, 3'(2));
    w.scope = 1'b1;
  end
  while (st_host_recall - recalls0 < RECALLS) begin
    @(posedge clk);
    if (cycle - t0 > DELAY / 2) sb_fail("the recall record did not fill");
  end
  x = gpu_write(1, x_line, 1'b0, '1, 3'(7));
  x.scope = 1'b1;
  wait_cycles(60);
  if (st_sb_reason[WAIT_RCL_FULL] - full0 < 1) sb_fail("the write of X did not park on WAIT_RCL_FULL");

  // New writes that need recalls, one every four cycles from 40 cycles before the first
  // answer is due until well after it
  while (cycle < t0 + DELAY - 40) @(posedge clk);
  for (int i = 0; i < STREAM; i++) begin
    dsy_req w = gpu_write(3 + i % 5, held[RECALLS+1+i], 1'b0, '1, 3'(3 + i % 4));
    w.scope = 1'b1;
    stream.push_back(w);
    wait_cycles(4);
  end
  wait_closed(x, 20000);
  foreach (stream[i]) wait_closed(stream[i], 20000);
  drain();
  host_quiesce();
  host_recall_delay = 0;

  // X was the only waiter when the first room was freed, so the next recall is X's
  x_rank = -1;
  for (int i = log0; i < host_rcl_log_line.size(); i++)
    if (host_rcl_log_line[i] == x_line && x_rank < 0) x_rank = i - log0;
  $display("recall priority: X's recall was recall %0d after the record filled, %0d WAIT_RCL_FULL send-backs",
           x_rank - RECALLS + 1, st_sb_reason[WAIT_RCL_FULL] - full0);
  if (x_rank != RECALLS)
    sb_fail($sformatf("X's recall was sent %0d recalls after the record filled, not first", x_rank - RECALLS + 1));
  if (st_sb_reason[WAIT_RCL_FULL] - full0 < 2)
    sb_fail("no stream write met the waiter, so the case was not reached");
  host_final_check();
  restore_partitions();
endtask

// Hot-set writers: full-half writes that hit lines already in a few sets, the
// ports shared out among the sets, so that each set is written in every cycle
localparam int HOT_SETS = 4;
bit prog_hot_on;
longint prog_hot_writes;
int prog_hot_set[HOT_SETS] = '{default: -1};
int prog_hot_lines = 1;

task automatic prog_hot_feed(int port, int set);
  fork
    while (prog_hot_on) begin
      while (cp_req_q[port].size() < 2) begin
        int k = $urandom % prog_hot_lines;
        cp_write(port, line_addr(7000 + k, set) + 48'(($urandom % 2) * 64), 1'b1, '1, 3'(0));
        prog_hot_writes++;
      end
      @(posedge clk);
    end
  join_none
endtask

task automatic prog_hot_stop();
  prog_hot_on = 1'b0;
  @(posedge clk);
  for (int p = 0; p < NUM_PORTS; p++) cp_req_q[p].delete();
  drain();
endtask

// Hot-set records of the commit stream in order: client writes and the command's steps
localparam int HOT_WRITE = 0;
localparam int HOT_COMMIT = 1;
localparam int HOT_NONE = 2;
localparam int HOT_WAY = 3;
localparam int HOT_WBB = 4;
localparam int HOT_OTHER = 5;
longint prog_hot_cyc[$];
int prog_hot_kind[$];
int prog_hot_index[$];

always @(posedge clk)
  if (!in_reset && (u_dut.u_tag_pipe.cs_valid || u_dut.u_tag_pipe.cs_sb_valid))
    for (int h = 0; h < HOT_SETS; h++)
      if (int'(u_dut.u_tag_pipe.cs_line % SETS) == prog_hot_set[h]) begin
        int kind = -1;
        if (int'(u_dut.u_tag_pipe.cs_src) < NUM_PORTS) begin
          if (u_dut.u_tag_pipe.cs_valid) kind = HOT_WRITE;
        end else if (int'(u_dut.u_tag_pipe.cs_src) == SRC_MAINT_TB && u_dut.u_tag_pipe.cs_rid[0] == 1'b0) begin
          if (!u_dut.u_tag_pipe.cs_sb_valid) kind = HOT_COMMIT;
          else if (u_dut.u_tag_pipe.cs_sb_reason == WAIT_NONE) kind = HOT_NONE;
          else if (u_dut.u_tag_pipe.cs_sb_reason == WAIT_WAY) kind = HOT_WAY;
          else if (u_dut.u_tag_pipe.cs_sb_reason == WAIT_WBB_RES) kind = HOT_WBB;
          else kind = HOT_OTHER;
        end
        if (kind >= 0) begin
          prog_hot_cyc.push_back(cycle);
          prog_hot_kind.push_back(kind);
          prog_hot_index.push_back(h);
        end
      end

// One hot set's step records in one command, and the hold they show. The hold is
// taken at the second NONE send-back and lasts until the step's last commit or
// a WAY or WBB_RES send-back, and client writes that commit in it must have
// issued before it.
localparam int HOLD_NONES = 2;
int prog_hot_count[6];
longint prog_hot_t_hold;
longint prog_hot_t_release;
int prog_hot_held_writes;

function automatic void prog_hot_scan(int h, longint first, longint last);
  int nones = 0;
  int last_commit = -1;
  for (int k = 0; k < 6; k++) prog_hot_count[k] = 0;
  prog_hot_t_hold = -1;
  prog_hot_t_release = -1;
  prog_hot_held_writes = 0;
  foreach (prog_hot_cyc[i])
    if (prog_hot_index[i] == h && prog_hot_cyc[i] >= first && prog_hot_cyc[i] <= last) begin
      prog_hot_count[prog_hot_kind[i]]++;
      if (prog_hot_kind[i] == HOT_COMMIT) last_commit = i;
    end
  foreach (prog_hot_cyc[i]) begin
    if (prog_hot_index[i] != h || prog_hot_cyc[i] < first || prog_hot_cyc[i] > last) continue;
    if (prog_hot_t_hold < 0) begin
      if (prog_hot_kind[i] == HOT_WBB) nones = 0;
      if (prog_hot_kind[i] == HOT_NONE) begin
        nones++;
        if (nones == HOLD_NONES) prog_hot_t_hold = prog_hot_cyc[i];
      end
    end else if (prog_hot_t_release < 0) begin
      if (prog_hot_kind[i] == HOT_WRITE) prog_hot_held_writes++;
      if (prog_hot_kind[i] == HOT_WAY || prog_hot_kind[i] == HOT_WBB || i == last_commit)
        prog_hot_t_release = prog_hot_cyc[i];
    end
  end
endfunction

// Whole-cache clean-invalidates while a few sets are written in every cycle,
// repeated until the step of a hot set has been held
task automatic t_prog_maint_hot_set();
  // One line's writes commit every 8 cycles. At an interval of 6 a step sent back NONE
  // is issued again 16 cycles after its last issue, so a step that once found the
  // line's write in flight finds the next one too and the hold is reached.
  int interval = 6;
  // Operations already between issue and commit when the hold is taken
  localparam int HOLD_LEAK = 8;
  int others = 64;
  int rounds = 8;
  int held = 0;
  longint bound, t_done, base_time, t0;
  longint writes0[HOT_SETS];
  bit [47:0] written[$];
  bit [31:0] st;
  void'($value$plusargs("hot_lines=%d", prog_hot_lines));
  void'($value$plusargs("hot_rounds=%d", rounds));
  void'($value$plusargs("hot_interval=%d", interval));
  mnt_setup(interval);
  for (int h = 0; h < HOT_SETS; h++) prog_hot_set[h] = (SETS / 2 + 3 + h * SETS / 8) % SETS;

  // Partition 0 may queue every write the ports offer
  reg_write(reg_part(0, 2), {8'b0, 8'(16 / NUM_PARTS > 0 ? 16 / NUM_PARTS : 1), 8'(NUM_MSHRS / NUM_PARTS), 8'd64});

  // The same walk with no traffic gives the time of one step per set
  mnt_command(MNT_CLEAN_INVAL, MNT_ALL);
  mnt_wait();
  base_time = mnt_done_cycle - mnt_accept;

  // Each hot set's step takes at most NUM_WAYS commits and HOLD_NONES send-backs
  // before the hold, and each line written before the command one more step.
  // Send-backs for bank credits and write-back room are covered by the factor of
  // two, and the last write-backs need a memory round trip.
  bound = 2 * base_time + 2 * (HOT_SETS * (HOLD_NONES + NUM_WAYS) + others) * interval + 2 * mem_latency;
  for (int round = 0; round < rounds && held == 0; round++) begin

    // Dirty lines in sets across the cache, and the hot lines, all resident
    for (int i = 0; i < others; i++) begin
      bit [47:0] a = line_addr(7100, (i * 7) % SETS);
      bit hot = 1'b0;
      for (int h = 0; h < HOT_SETS; h++) if ((i * 7) % SETS == prog_hot_set[h]) hot = 1'b1;
      if (hot) continue;
      if (round == 0) written.push_back(a);
      mnt_write_line(i % NUM_PORTS, a, 0);
    end
    for (int h = 0; h < HOT_SETS; h++)
      for (int k = 0; k < prog_hot_lines; k++) begin
        if (round == 0) written.push_back(line_addr(7000 + k, prog_hot_set[h]));
        mnt_write_line((h + k) % NUM_PORTS, line_addr(7000 + k, prog_hot_set[h]), 0);
      end
    drain();

    // Hit writes to the hot sets from every port
    prog_hot_on = 1'b1;
    prog_hot_writes = 0;
    for (int p = 0; p < NUM_PORTS; p++) prog_hot_feed(p, prog_hot_set[p % HOT_SETS]);
    wait_cycles(100);
    t0 = cycle;
    for (int h = 0; h < HOT_SETS; h++) writes0[h] = 0;
    wait_cycles(400);
    foreach (prog_hot_cyc[i])
      if (prog_hot_cyc[i] >= t0 && prog_hot_kind[i] == HOT_WRITE) writes0[prog_hot_index[i]]++;
    mnt_command(MNT_CLEAN_INVAL, MNT_ALL);

    do begin
      wait_cycles(16);
      reg_read(REG_MNT_STATUS, st);
    end while ((st & MNT_DONE) == 0 && cycle - mnt_accept < 4 * bound);
    t_done = (st & MNT_DONE) ? mnt_irq_rise - mnt_accept : cycle - mnt_accept;
    prog_hot_stop();
    mnt_wait();
    $display("hot sets round %0d: %0d lines per set, %0d hot writes in all; clean-invalidate of the whole cache %0s %0d cycles after acceptance (bound %0d, %0d with no traffic)",
             round, prog_hot_lines, prog_hot_writes, (st & MNT_DONE) ? "done" : "still running", t_done,
             bound, base_time);
    if (!(st & MNT_DONE) || t_done > bound)
      sb_fail($sformatf("whole-cache clean-invalidate took %0d cycles under hot sets, bound %0d",
                        t_done, bound));

    for (int h = 0; h < HOT_SETS; h++) begin
      prog_hot_scan(h, mnt_accept, mnt_done_cycle);
      $display("hot set %0d round %0d: %0.2f writes per cycle before the command; step commits %0d, sent back NONE %0d, WAY %0d, WBB_RES %0d, other %0d",
               prog_hot_set[h], round, real'(writes0[h]) / 400.0, prog_hot_count[HOT_COMMIT],
               prog_hot_count[HOT_NONE], prog_hot_count[HOT_WAY], prog_hot_count[HOT_WBB],
               prog_hot_count[HOT_OTHER]);
      if (prog_hot_count[HOT_COMMIT] > NUM_WAYS)
        sb_fail($sformatf("the step of hot set %0d committed %0d times in one set pass", prog_hot_set[h],
                          prog_hot_count[HOT_COMMIT]));
      if (prog_hot_count[HOT_WAY] > 1)
        sb_fail($sformatf("the step of hot set %0d was sent back WAY %0d times with no MSHR in the set",
                          prog_hot_set[h], prog_hot_count[HOT_WAY]));

      // While the set is held, only writes issued before the hold may commit
      if (prog_hot_t_hold >= 0) begin
        held++;
        $display("hot set %0d round %0d: held from cycle %0d to %0d, %0d client writes committed in the hold",
                 prog_hot_set[h], round, prog_hot_t_hold, prog_hot_t_release, prog_hot_held_writes);
        if (prog_hot_t_release < 0)
          sb_fail($sformatf("the hold of hot set %0d did not end with its step", prog_hot_set[h]));
        if (prog_hot_held_writes > HOLD_LEAK)
          sb_fail($sformatf("%0d client writes of hot set %0d committed while it was held",
                            prog_hot_held_writes, prog_hot_set[h]));
      end
    end
  end
  for (int h = 0; h < HOT_SETS; h++) prog_hot_set[h] = -1;
  if (held == 0)
    sb_fail($sformatf("no hot set's step was sent back NONE %0d times in a set pass in %0d commands, so no set was held",
                      HOLD_NONES, rounds));
  restore_partitions();

  // Every written line reads back as the reference model has it
  foreach (written[i]) begin
    cp_read(i % NUM_PORTS, written[i], 1'b1, '1, 3'(0));
    cp_read((i + 1) % NUM_PORTS, written[i] + 48'h40, 1'b1, '1, 3'(0));
  end
  drain();
endtask

// Records of the command (rid 0) and of way-mask walks (rid 1) after a cycle
function automatic longint prog_first_rec(bit rid, longint after);
  for (int i = 0; i < mnt_recs.size(); i++)
    if (mnt_recs[i].rid == rid && mnt_recs[i].cyc > after) return mnt_recs[i].cyc;
  return -1;
endfunction

function automatic int prog_recs_between(bit rid, longint first, longint last);
  int n = 0;
  foreach (mnt_recs[i]) if (mnt_recs[i].rid == rid && mnt_recs[i].cyc > first && mnt_recs[i].cyc < last) n++;
  return n;
endfunction

function automatic longint prog_last_rec(bit rid, longint stop);
  for (int i = mnt_recs.size() - 1; i >= 0; i--)
    if (mnt_recs[i].rid == rid && mnt_recs[i].cyc < stop) return mnt_recs[i].cyc;
  return -1;
endfunction

// Way-mask walks among the records of a window. A walk steps through the sets
// upwards from set 0, so a record at a lower set than the one before starts a
// new walk.
function automatic int prog_walk_count(longint first, longint last, output int first_set,
                                       output int last_set);
  int n = 0;
  first_set = -1;
  last_set = -1;
  foreach (mnt_recs[i]) begin
    int s = int'(mnt_recs[i].line % SETS);
    if (mnt_recs[i].rid != 1'b1 || mnt_recs[i].cyc <= first || mnt_recs[i].cyc >= last) continue;
    if (n == 0) first_set = s;
    if (n == 0 || s < last_set) n++;
    last_set = s;
  end
  return n;
endfunction

function automatic void prog_show_walks(longint first, longint last);
  longint t_start = -1;
  longint t_prev = -1;
  int s_prev = -1;
  int steps = 0;
  foreach (mnt_recs[i]) begin
    int s = int'(mnt_recs[i].line % SETS);
    if (mnt_recs[i].rid != 1'b1 || mnt_recs[i].cyc <= first || mnt_recs[i].cyc >= last) continue;
    if (t_start >= 0 && s < s_prev) begin
      $display("  way-mask walk: %0d steps from %0d to %0d", steps, t_start, t_prev);
      t_start = -1;
    end
    if (t_start < 0) begin
      t_start = mnt_recs[i].cyc;
      steps = 0;
    end
    steps++;
    t_prev = mnt_recs[i].cyc;
    s_prev = s;
  end
  if (t_start >= 0) $display("  way-mask walk: %0d steps from %0d to %0d", steps, t_start, t_prev);
endfunction

// Way-mask walks and a maintenance command in both orders
task automatic t_prog_mask_walk_order();
  localparam int INTERVAL = 2;
  localparam int LINES = 32;
  localparam int GAP = SETS * INTERVAL / 2;
  bit [15:0] all = 16'((32'h1 << NUM_WAYS) - 1);
  longint t_walk, t_walk_end, t_cmd, t_first_cmd, t_done, t_mask3, n_walk, bound;
  longint t_masks[$];
  int rounds, spacing, walks, first_set, last_set;
  int n_waiting = 0;
  int n_in_walk = 0;
  int n_running = 0;
  if (NUM_PARTS < 4) sb_fail("the walk-order test needs four partitions");
  mnt_setup(INTERVAL);
  for (int i = 0; i < LINES; i++) mnt_write_line(i % NUM_PORTS, line_addr(7300 + i % 4, i * 13 % SETS), i % 4);
  drain();

  // Case 1: a way-mask walk runs, a command waits behind it, and one more mask write
  // arrives. The waiting command runs before the walk that arrived after it.
  set_ways(1, all & ~16'h8000);
  wait_cycles(50);
  mnt_command(MNT_CLEAN, MNT_ALL);
  t_cmd = mnt_accept;
  wait_cycles(50);
  set_ways(2, all & ~16'h8000);
  t_walk = cycle;
  mnt_wait();
  mnt_wait_shrink();
  t_first_cmd = prog_first_rec(1'b0, t_cmd);
  n_walk = prog_recs_between(1'b1, t_first_cmd, mnt_done_cycle);
  $display("walk order 1: command accepted at %0d, first step at %0d, done at %0d, %0d way-mask steps in between",
           t_cmd, t_first_cmd, mnt_done_cycle, n_walk);
  if (prog_first_rec(1'b1, mnt_done_cycle) < 0)
    sb_fail("the second way-mask walk did not run after the command");
  if (n_walk != 0)
    sb_fail($sformatf("%0d steps of the later way-mask walk ran before the waiting command finished",
                      n_walk));

  // Case 2: software keeps removing ways while the command waits, one mask write
  // every GAP cycles. The command must start right after the walk of partition 3
  // that runs at its acceptance, although other walks wait by then.
  //
  // Bound. With no traffic the engine offers each step as soon as the queue has
  // issued the one before, so steps come at the specified spacing of
  // max(4, MNT_INTERVAL + 2) cycles. A set step is repeated only for lines that
  // need work, so a walk takes at most SETS steps plus one per line written here.
  // From its acceptance the command waits for the rest of one walk and then runs
  // its own, and each walk ends with the B of its last write-back, for which we
  // allow one memory latency. A third walk in between (walks first) does not fit.
  spacing = INTERVAL + 2 > 4 ? INTERVAL + 2 : 4;
  bound = 2 * ((SETS + LINES) * spacing + mem_latency);
  t_mask3 = cycle;
  set_ways(3, all & ~16'h8000);
  wait_cycles(50);
  mnt_command(MNT_CLEAN, MNT_ALL);
  t_cmd = mnt_accept;
  rounds = 0;
  t_masks.delete();
  forever begin
    wait_cycles(GAP);
    if (mnt_finished == mnt_accepted || cycle - t_cmd > bound) break;
    set_ways(rounds % 3 + 1, all & ~(16'h4000 >> (rounds / 3 % 8)));
    t_masks.push_back(cycle);
    rounds++;
  end
  mnt_wait();
  t_done = mnt_done_cycle;
  mnt_wait_shrink();
  t_first_cmd = prog_first_rec(1'b0, t_cmd);
  n_walk = prog_recs_between(1'b1, t_first_cmd, t_done);
  t_walk = prog_first_rec(1'b1, t_mask3);
  t_walk_end = prog_last_rec(1'b1, t_first_cmd);
  walks = prog_walk_count(t_mask3, t_first_cmd, first_set, last_set);
  foreach (t_masks[i]) begin
    if (t_masks[i] > t_cmd && t_masks[i] < t_first_cmd) n_waiting++;
    if (t_masks[i] > t_walk && t_masks[i] < t_walk_end) n_in_walk++;
    if (t_masks[i] > t_first_cmd && t_masks[i] < t_done) n_running++;
  end
  $display("walk order 2: walk of partition 3 from %0d to %0d, command accepted at %0d, first step at %0d, done at %0d (%0d cycles, bound %0d)",
           t_walk, t_walk_end, t_cmd, t_first_cmd, t_done, t_done - t_cmd, bound);
  $display("walk order 2: %0d mask writes, %0d while the command waited, %0d in that walk, %0d while the command ran; %0d way-mask walks before its first step, %0d way-mask steps in between",
           rounds, n_waiting, n_in_walk, n_running, walks, n_walk);
  prog_show_walks(t_mask3, cycle);
  if (t_walk < 0 || t_walk >= t_cmd) sb_fail("no way-mask walk was running when the command was accepted");
  if (walks != 1 || first_set != 0 || last_set != SETS - 1)
    sb_fail($sformatf("between the command's acceptance and its first step, %0d way-mask walks ran from set %0d to set %0d, expected the one walk of partition 3 over every set",
                      walks, first_set, last_set));
  if (n_walk != 0)
    sb_fail($sformatf("%0d way-mask steps ran between the waiting command's first step and its end",
                      n_walk));
  if (t_done - t_cmd > bound)
    sb_fail($sformatf("the waiting command finished %0d cycles after acceptance, bound %0d", t_done - t_cmd,
                      bound));
  if (n_waiting == 0 || n_in_walk == 0 || n_running == 0)
    sb_fail($sformatf("mask writes missed a phase: %0d while the command waited, %0d in the walk, %0d while it ran",
                      n_waiting, n_in_walk, n_running));
  if (prog_first_rec(1'b1, t_done) < 0) sb_fail("the way-mask walks that waited did not run after the command");

  // Case 3: a mask write while a command runs waits for the command
  mnt_command(MNT_CLEAN, MNT_ALL);
  wait_cycles(100);
  set_ways(1, all & ~16'h0001);
  t_walk = cycle;
  mnt_wait();
  $display("walk order 3: mask write at %0d, command done at %0d, first way-mask step at %0d", t_walk,
           mnt_done_cycle, prog_first_rec(1'b1, t_walk));
  if (prog_recs_between(1'b1, t_walk, mnt_done_cycle) != 0)
    sb_fail("a way-mask walk ran while the command was running");
  mnt_wait_shrink();
  if (prog_first_rec(1'b1, mnt_done_cycle) < 0) sb_fail("the way-mask walk written under the command did not run");
  restore_partitions();
  mnt_wait_shrink();
endtask

// Cycle of the first event of a line at or after a cycle in a log, or -1
function automatic longint prog_first_w(bit [40:0] line, longint since);
  foreach (mem_w_log[k]) if (mem_w_log[k].cyc >= since && mem_w_log[k].half[41:1] == line) return mem_w_log[k].cyc;
  return -1;
endfunction

function automatic longint prog_first_b(bit [40:0] line, longint since);
  foreach (mem_b_log_line[k]) if (mem_b_log_line[k] == line && mem_b_log_cycle[k] >= since) return mem_b_log_cycle[k];
  return -1;
endfunction

function automatic longint prog_first_ar(bit [40:0] line, longint since);
  foreach (mem_ar_log_half[k]) if (mem_ar_log_half[k][41:1] == line && mem_ar_log_cycle[k] >= since) return mem_ar_log_cycle[k];
  return -1;
endfunction

// A read, an atomic and a host request that miss right behind a maintenance step
// that wrote their line back; each must fetch only after the write-back's B
task automatic t_mnt_miss_behind_clean();
  string kinds[3] = '{"read", "atomic", "host request"};
  mnt_setup(1);
  mem_b_delay_min = 300;
  mem_b_delay_max = 400;
  for (int i = 0; i < 6; i++) begin
    int kind = i % 3;
    bit partial = i >= 3;
    bit [40:0] line = hline(600 + i, 1);
    bit [47:0] a = {line, 7'b0};
    longint t0, t_w, t_b, t_ar, t_issue, t_done_op;
    dsy_req r;

    // A dirty line, whole or one sector only; a clean keeps the partial line
    if (partial) cp_write(0, a, 1'b0, 64'hFFFF_FFFF, 3'(0));
    else mnt_write_line(0, a, 0);
    drain();
    t0 = cycle;
    mnt_command(partial ? MNT_CLEAN : MNT_CLEAN_INVAL, MNT_RANGE, 0, 0, a, 1);
    do begin
      @(posedge clk);
      t_w = prog_first_w(line, t0);
      if (cycle - t0 > 5000) sb_fail($sformatf("case %0d: the step wrote nothing back", i));
    end while (t_w < 0);

    // The miss, while the write-back waits for its B
    t_issue = cycle;
    case (kind)
      0: cp_read(1 % NUM_PORTS, a + 48'h40, 1'b1, '1, 3'(0));
      1: cp_atomic(2 % NUM_PORTS, a + 48'h48, AOP_ADD, ATYPE_I64, 64'(i + 1), 0, 3'(0));
      default: host_cmd(HCMD_RS, line);
    endcase
    r = (kind < 2) ? last_req : null;
    mnt_wait();
    drain();
    host_quiesce();
    t_b = prog_first_b(line, t0);
    t_ar = prog_first_ar(line, t_issue);
    t_done_op = (kind < 2) ? r.chunks[0].commit_cycle : host_first_grant(line, t_issue);
    $display("%s %s: write-back W at %0d, B at %0d, fetch AR at %0d, commit or grant at %0d",
             partial ? "clean" : "clean-invalidate", kinds[kind], t_w, t_b, t_ar, t_done_op);
    if (t_b < 0) sb_fail($sformatf("case %0d: no B for the step's write-back", i));
    if (t_b - t_w < 100) sb_fail($sformatf("case %0d: the B was not slow (%0d cycles)", i, t_b - t_w));
    if (t_ar < 0) sb_fail($sformatf("case %0d: the %s did not fetch its line", i, kinds[kind]));
    else if (t_ar <= t_b)
      sb_fail($sformatf("case %0d: the %s fetched at %0d before the write-back's B at %0d", i,
                        kinds[kind], t_ar, t_b));
    if (t_done_op <= t_b)
      sb_fail($sformatf("case %0d: the %s finished at %0d before the B at %0d", i, kinds[kind],
                        t_done_op, t_b));
    if (r != null && r.rsp_err) sb_fail($sformatf("case %0d: the %s answered an error", i, kinds[kind]));
  end
  mem_b_delay_min = 1;
  mem_b_delay_max = 8;
  host_final_check();
endtask

// Atomics to lines that an invalidating whole-cache walk keeps dropping
task automatic t_mnt_atomic_under_walk();
  localparam int LINES = 48;
  bit [47:0] lines[$];
  dsy_req ops[$];
  int missed = 0;
  int closed_during = 0;
  bit running;
  mnt_setup(2);
  for (int i = 0; i < LINES; i++) begin
    lines.push_back(line_addr(7500 + i % 3, (i * 11) % SETS));
    mnt_write_line(i % NUM_PORTS, lines[i], i % NUM_PARTS);
  end
  drain();

  mnt_command(MNT_INVAL, MNT_ALL);
  running = 1'b1;
  while (running) begin
    for (int p = 0; p < NUM_PORTS; p++)
      if (cp_req_q[p].size() == 0) begin
        bit [47:0] a = lines[$urandom % LINES];
        cp_atomic(p, a + 48'(($urandom % 16) * 8), ($urandom % 2) ? AOP_ADD : AOP_XOR, ATYPE_I64,
                  {$urandom, $urandom}, 0, 3'(p % NUM_PARTS));
        ops.push_back(last_req);
      end
    wait_cycles(12);
    running = mnt_finished != mnt_accepted;
  end
  mnt_wait();
  drain();
  foreach (ops[i]) begin
    longint ar = prog_first_ar(ops[i].addr[47:7], ops[i].t_accept);
    if (ops[i].chunks[0].commit_cycle <= mnt_done_cycle) closed_during++;
    if (ar >= 0 && ar < ops[i].chunks[0].commit_cycle && ops[i].t_accept >= mnt_accept &&
        ops[i].t_accept < mnt_done_cycle)
      missed++;
    if (ops[i].rsp_err) sb_fail($sformatf("atomic to %h answered an error", ops[i].addr));
  end
  $display("atomics under an invalidating walk: %0d issued, %0d committed before DONE, %0d fetched their line",
           ops.size(), closed_during, missed);
  if (missed < 8) sb_fail($sformatf("only %0d atomics missed under the walk", missed));
endtask

// A correctable word gains a second bad bit between the read that queued its scrub
// and the scrub; the scrub must log it as uncorrectable
task automatic t_err_scrub_second_flip();
  bit [47:0] hot[$];
  int bank = -1;
  int tries = 0;
  bit placed = 1'b0;
  wait_ready();
  reg_write(REG_IRQ_ENABLE, 32'h3);
  cp_max_outstanding = 128;
  for (int i = 0; i < 128; i++) cp_write(i % NUM_PORTS, line_addr(7700, 200 + i), 1'b0, '1, 3'(0));
  drain();
  for (int i = 0; i < 128; i++) begin
    dloc_t loc;
    data_loc(line_addr(7700, 200 + i), loc);
    if (bank < 0) bank = loc.bank;
    if (loc.bank == bank) hot.push_back(line_addr(7700, 200 + i));
  end
  if (hot.size() < 12) sb_fail($sformatf("only %0d lines in bank %0d", hot.size(), bank));

  while (!placed && tries < 4) begin
    bit [47:0] bad = hot.pop_back();
    bit [47:0] w = bad + 48'h8;
    logic [71:0] orig, now;
    dsy_req r;
    err_regs_t e;
    dloc_t loc;
    tries++;
    clear_err_log();
    inject_data(w, one_bit(9 + tries), orig);
    data_loc(w, loc);

    // The read corrects the word and queues the scrub, and hits of the same bank hold it off
    cp_read(0, bad, 1'b0, 64'hFFFF_FFFF, 3'(0));
    r = last_req;
    for (int n = 0; n < 300; n++)
      for (int p = 1; p < NUM_PORTS; p++)
        cp_read(p, hot[$urandom % hot.size()], 1'b0, 64'h0000_FFFF << (8 * ($urandom % 3)), 3'(0));

    // Look and flip at one falling edge, so the scrub cannot write in between
    while (!r.closed) @(posedge clk);
    @(negedge clk);
    now = dram_get(loc.bank, loc.word, loc.row);
    if (now != (orig ^ one_bit(9 + tries))) begin
      $display("try %0d: the scrub had already rewritten the word at the read's response", tries);
      drain();
      continue;
    end
    dram_flip(loc.bank, loc.word, loc.row, one_bit(40 + tries));
    img_set_poison(w[47:6], w[5:3]);
    $display("[%0d] second bit flipped at %h, %0d cycles after the read's first beat", cycle, w,
             cycle - r.t_first_rsp);
    placed = 1'b1;
    drain();

    // One correctable event from the read, one uncorrectable from the scrub
    read_err_regs(e);
    $display("try %0d: after the scrub ERR_CORR %0d ERR_UNCORR %0d ERR_INFO %h ERR_ADDR %h", tries, e.corr,
             e.uncorr, e.info, e.addr);
    if (e.corr != 1 || e.uncorr != 1)
      sb_fail($sformatf("scrub of a word with a second bad bit: counted %0d correctable and %0d uncorrectable, expected 1 and 1",
                        e.corr, e.uncorr));
    if (!e.info[31] || e.info[10:8] != ERRSRC_DATA_TB || !e.info[16] || e.addr[47:7] != w[47:7])
      sb_fail($sformatf("scrub of a word with a second bad bit: last error %h at %h, expected an uncorrectable DATA error in line %h",
                        e.info, e.addr, w[47:7]));

    // A later read answers poison
    clear_err_log();
    read_now(1 % NUM_PORTS, bad, 1'b0, 64'hFFFF_FFFF, 3'(0), r);
    if (r.rsp_status != RSP_POISON || !r.rsp_pois[0][w[4:3]])
      sb_fail($sformatf("read after the scrub: status %0d poison %b", r.rsp_status, r.rsp_pois[0]));
    expect_err_event("read after the scrub", ERRSRC_DATA_TB, 1'b1, w[47:7]);
  end
  if (!placed) sb_fail("the second flip could not be placed between the read and its scrub");
endtask

`DSY_TEST("prog_recall_flood", t_prog_recall_flood())
`DSY_TEST("prog_rcl_priority", t_prog_rcl_priority())
`DSY_TEST("prog_maint_hot_set", t_prog_maint_hot_set())
`DSY_TEST("prog_mask_walk_order", t_prog_mask_walk_order())
`DSY_TEST("mnt_miss_behind_clean", t_mnt_miss_behind_clean())
`DSY_TEST("mnt_atomic_under_walk", t_mnt_atomic_under_walk())
`DSY_TEST("err_scrub_second_flip", t_err_scrub_second_flip())
