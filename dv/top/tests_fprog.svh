// Forward-progress bounds of write-back quota, recall room and way waits, included in dsy_top_tests.svh

// A woken waiter passes the tag pipeline at most twice after the event that
// frees its resource: the pass that was in flight at the event, and the pass
// it was woken for. Each is within the 14-cycle unloaded hit latency, and we
// add four cycles for the wake-up.
localparam longint FP_WAKE = 2 * 14 + 4;

// A write-back channel half with a reservation has its next record at most this
// many cycles after the entry free (interface specification, Write-back entry
// reservations)
localparam longint FP_RECORD = 12;

// Cycles from an operation's issue into the tag pipeline to its record in the
// commit stream (microarchitecture, Hit latency budget)
localparam longint FP_ISSUE_TO_RECORD = 4;

// NONE send-backs of an allocation whose own ways are held by operations in
// flight, plus one for each of its records with another reason (interface
// specification, Send-back reasons)
localparam int FP_NONE_MAX = 2;

task automatic fp_log_start();
  cs_log.delete();
  cs_log_on = 1'b1;
endtask

// Room for one more write of a partition whose writes are the only ones on the
// memory port (or on the given lines): an entry under its write-back quota and a
// slot under twice that quota for writes awaiting B. A write holds its slot from
// allocation to B and its entry until its last W beat. We take the cycle before
// the given one to have no room, so the busy entries follow from the writes
// awaiting B, and return the first cycle from the given one on with room. We
// cannot see a last beat enter the memory port's W queue, where its entry frees,
// and take its W handshake instead, which can be up to four beats later. With a
// partition 0 quota of one or two a free entry also leaves a host slot for a
// half, because a half keeps its host slot only as long as its entry.
function automatic longint fp_room_from(longint from, int quota, bit by_line, bit lines[bit [40:0]]);
  longint w_last[$];
  longint b[$];
  int awaiting = 0;
  int busy;
  foreach (mem_w_log[k])
    if (mem_w_log[k].last && (!by_line || lines.exists(mem_w_log[k].half[41:1]))) begin
      if (mem_w_log[k].cyc < from) awaiting++;
      else w_last.push_back(mem_w_log[k].cyc);
    end
  foreach (mem_b_log_cycle[k])
    if (!by_line || lines.exists(mem_b_log_line[k])) begin
      if (mem_b_log_cycle[k] < from) awaiting--;
      else b.push_back(mem_b_log_cycle[k]);
    end
  if (quota < 1 || awaiting < 0 || awaiting > 2 * quota) begin
    sb_fail($sformatf("write-back room: %0d writes await B before cycle %0d, against a quota of %0d",
                      awaiting, from, quota));
    return -1;
  end
  busy = awaiting > quota ? 2 * quota - awaiting : quota;

  // W beats and B responses a cycle at a time
  while (w_last.size() > 0 || b.size() > 0) begin
    longint t = (b.size() == 0 || (w_last.size() > 0 && w_last[0] < b[0])) ? w_last[0] : b[0];
    while (w_last.size() > 0 && w_last[0] == t) begin
      void'(w_last.pop_front());
      busy--;
      awaiting++;
    end
    while (b.size() > 0 && b[0] == t) begin
      void'(b.pop_front());
      awaiting--;
    end
    if (busy < 0) begin
      sb_fail($sformatf("write-back room: a write ended at cycle %0d that had no room after cycle %0d", t,
                        from - 1));
      return -1;
    end
    if (busy < quota && busy + awaiting < 2 * quota) return t;
  end
  return -1;
endfunction

// The specification's f of a WBB_RES record at the given cycle: the first cycle
// after it with room
function automatic longint fp_free_after(longint after, int quota);
  bit none[bit [40:0]];
  longint f = fp_room_from(after, quota, 1'b0, none);
  return f == after ? after + 1 : f;
endfunction

// Longest time from a cycle of the window to the next room, taking every room
// as used at once
function automatic longint fp_max_free_gap(longint first, longint last, int quota);
  bit none[bit [40:0]];
  longint gap = 0;
  longint t = first;
  while (t < last) begin
    longint f = fp_room_from(t + 1, quota, 1'b0, none);
    if (f < 0 || f > last) break;
    if (f - t > gap) gap = f - t;
    t = f;
  end
  return gap;
endfunction

// Reservations of one source's WBB_RES waiters (interface specification, Write-back
// entry reservations). A reservation starts at a WBB_RES record when the source
// holds none and ends at the holder's next record of another kind. Let f be the
// first cycle with room after its start. The holder's first record from f + offset
// on must not be WBB_RES, and with a limit it must come within limit cycles of f.
// For a step the offset leaves out records of issues up to f. A step may be sent
// back WBB_RES again before that and keep the reservation, and so may a half here,
// because our f can be later than the specification's.
int fp_waited;
int fp_contested;
int fp_late;
int fp_sb_total;
longint fp_worst;
longint fp_worst_after_free;

function automatic void fp_reservations(bit [3:0] src, longint since, int quota, longint offset, longint limit,
                                      string what, int part);
  bit holding = 1'b0;
  bit [40:0] holder;
  longint t_start, f;
  bit client_waits[bit [44:0]];
  fp_waited = 0;
  fp_contested = 0;
  fp_late = 0;
  fp_sb_total = 0;
  fp_worst = 0;
  fp_worst_after_free = 0;
  if (src == SRC_HCPL && quota > 2) sb_fail("host half reservations: host slots are not followed above a quota of 2");
  foreach (cs_log[i]) begin
    cs_rec_t r = cs_log[i];
    bit wbb;

    // Client operations of the partition that wait WBB_RES, to show that a
    // reservation had competition when it started
    if (int'(r.src) < NUM_PORTS && r.part == 3'(part)) begin
      if (r.sb_valid && r.sb_reason == WAIT_WBB_RES) client_waits[{r.src, r.line}] = 1'b1;
      else client_waits.delete({r.src, r.line});
    end
    if (r.src != src || r.cyc < since) continue;
    wbb = r.sb_valid && r.sb_reason == WAIT_WBB_RES;
    if (wbb) fp_sb_total++;
    if (!holding) begin
      if (wbb) begin
        holding = 1'b1;
        holder = r.line;
        t_start = r.cyc;
        f = fp_free_after(t_start, quota);
        fp_waited++;
        if (client_waits.num() > 0) fp_contested++;
      end
      continue;
    end
    if (r.line != holder) continue;
    if (f >= 0 && r.cyc >= f + offset) begin
      bit bad = wbb || (limit >= 0 && r.cyc > f + limit);
      if (r.cyc - f > fp_worst_after_free) fp_worst_after_free = r.cyc - f;
      if (bad) begin
        fp_late++;
        if (fp_late <= 4)
          $display("%s: line %h sent back WBB_RES at %0d, first entry free after it at %0d, next record at %0d (%s)",
                   what, holder, t_start, f, r.cyc, wbb ? "WBB_RES again" : "late");
      end
    end
    if (!wbb || (f >= 0 && r.cyc >= f + offset)) begin
      if (r.cyc - t_start > fp_worst) fp_worst = r.cyc - t_start;
      holding = 1'b0;
      if (wbb) begin
        holding = 1'b1;
        t_start = r.cyc;
        f = fp_free_after(t_start, quota);
        fp_waited++;
        if (client_waits.num() > 0) fp_contested++;
      end
    end
  end
endfunction

// Send-backs of one partition's client operations for a reason in a window
function automatic int fp_client_sb(int part, bit [3:0] reason, longint first, longint last);
  int n = 0;
  foreach (cs_log[i])
    if (cs_log[i].sb_valid && cs_log[i].sb_reason == reason && cs_log[i].part == 3'(part) &&
        int'(cs_log[i].src) < NUM_PORTS && cs_log[i].cyc >= first && cs_log[i].cyc <= last)
      n++;
  return n;
endfunction

// Dirty evictions of one partition: full-half writes from a few ports to random
// lines of a few sets, in which the partition has one or two ways
bit fp_evict_on;
longint fp_evict_writes;

task automatic fp_evict_feed(int port, int part, int first_set, int sets);
  fork
    while (fp_evict_on) begin
      while (cp_req_q[port].size() < 2) begin
        cp_write(port, line_addr(8400 + $urandom % 64, first_set + $urandom % sets) + 48'(($urandom % 2) * 64),
                 1'b1, '1, 3'(part));
        fp_evict_writes++;
      end
      @(posedge clk);
    end
  join_none
endtask

task automatic fp_evict_stop();
  fp_evict_on = 1'b0;
  @(posedge clk);
  for (int p = 0; p < NUM_PORTS; p++) cp_req_q[p].delete();
  drain();
endtask

// A write-back channel half of an absent line that waits for partition 0's
// write-back entry takes the next one freed, ahead of partition 0's dirty
// evictions. The host writes back twelve absent lines while a partition 0
// client evicts dirty lines through one write-back entry, and a partition 1
// sys-scope read waits for the recall answer behind them.
task automatic t_fprog_host_wb_quota();
  localparam int NX = 12;
  localparam longint STREAM_MAX = 20000;
  localparam int STREAM_PORTS = 6;
  bit [40:0] xs[$];
  bit [40:0] y;
  bit [40:0] lines[$];
  dsy_req access;
  longint t_stream, t_access, t_end, gap, bound, latency;
  int halves, client_wbb, missing;
  if (NUM_PARTS < 2 || NUM_PORTS < STREAM_PORTS + 2) sb_fail("the case needs two partitions and eight ports");
  mnt_setup(1);

  // Partition 0 keeps one way and one write-back entry
  set_ways(0, 16'h0001);
  mnt_wait_shrink();
  reg_write(reg_part(0, 2), {8'b0, 8'd1, 8'(NUM_MSHRS / NUM_PARTS), 8'd32});

  // The host holds X0 to X11 and Y exclusive and dirty, and the slice drops them
  for (int i = 0; i < NX; i++) xs.push_back(hline(1100 + 3 * i, 0));
  y = hline(1140, 0);
  lines = xs;
  lines.push_back(y);
  foreach (lines[i]) begin
    host_cmd(HCMD_RU, lines[i]);
    host_cmd(HCMD_STORE, lines[i]);
  end
  host_quiesce();
  drain();
  mnt_command(MNT_CLEAN_INVAL, MNT_ALL);
  mnt_wait();
  foreach (lines[i]) begin
    bit dropped = 1'b0;
    for (int k = mnt_first_rec; k < mnt_recs.size(); k++)
      if (mnt_recs[k].line == lines[i] && mnt_recs[k].mask[4]) dropped = 1'b1;
    if (!dropped) sb_fail($sformatf("the clean-invalidate did not drop host line %h", lines[i]));
  end

  // Partition 0's dirty evictions from six ports
  fp_log_start();
  fp_evict_on = 1'b1;
  fp_evict_writes = 0;
  for (int p = 0; p < STREAM_PORTS; p++) fp_evict_feed(p, 0, 200, 8);
  wait_cycles(500);
  t_stream = cycle;

  // DirtyEvicts of absent lines, then the read whose recall answer follows them
  foreach (xs[i]) host_cmd(HCMD_EVICT, xs[i]);
  wait_cycles(10);
  access = gpu_read(STREAM_PORTS + 1, y, 1'b0, 1'b1, 3'(1));
  t_access = cycle;
  while (!access.closed && cycle - t_access < STREAM_MAX) @(posedge clk);
  t_end = cycle;
  latency = access.closed ? access.t_first_rsp - access.t_accept : t_end - t_access;
  fp_evict_stop();
  host_quiesce();
  cs_log_on = 1'b0;

  // Every half of X and of the RecallAckData of Y, and the waits among them
  halves = 0;
  foreach (cs_log[i])
    if (cs_log[i].valid && cs_log[i].src == SRC_HCPL && cs_log[i].outcome == CS_WRITE && cs_log[i].cyc >= t_stream)
      halves++;
  fp_reservations(SRC_HCPL, t_stream, 1, 0, FP_RECORD, "host half", 0);
  client_wbb = fp_client_sb(0, WAIT_WBB_RES, t_stream, t_end);
  gap = fp_max_free_gap(t_stream, t_end, 1);
  $display("host halves: %0d partition 0 writes, %0d of their WBB_RES send-backs, %0d host halves committed, %0d reservations (%0d with a partition 0 write waiting WBB_RES at the start, %0d WBB_RES send-backs), longest reservation %0d cycles, longest from a free to the next record %0d, longest time to a free %0d",
           fp_evict_writes, client_wbb, halves, fp_waited, fp_contested, fp_sb_total, fp_worst, fp_worst_after_free, gap);

  // Bound on the read. Its recall is decided and taken within 100 cycles, and the
  // host answers at once, each message of the channel a few cycles apart. Each of
  // the 2 x (NX + 1) halves ahead of the read's commit waits at most until the
  // next free of the entry and then a wake-up. The line is then absent, so the
  // read waits for the B of the host's data and fetches it.
  bound = 100 + (NX + 1) * (host_wb_gap_max + 1) + 2 * (NX + 1) * (gap + FP_WAKE) + mem_b_delay_max +
          mem_latency + 100;
  $display("host halves: partition 1's sys-scope read %0s after %0d cycles, bound %0d",
           access.closed ? "answered" : "not answered", latency, bound);
  missing = 0;
  foreach (xs[i])
    for (int hf = 0; hf < 2; hf++) begin
      bit seen = 1'b0;
      foreach (mem_w_log[k]) if (mem_w_log[k].cyc >= t_stream && mem_w_log[k].half == {xs[i], 1'(hf)}) seen = 1'b1;
      if (!seen) missing++;
    end

  // The stress was reached
  if (halves != 2 * (NX + 1)) sb_fail($sformatf("%0d host halves committed, expected %0d", halves, 2 * (NX + 1)));
  if (fp_contested < NX / 2)
    sb_fail($sformatf("only %0d host half reservations started while a partition 0 write waited WBB_RES",
                      fp_contested));
  if (missing != 0) sb_fail($sformatf("%0d halves of absent lines did not reach memory", missing));

  // The bounds
  if (fp_late != 0)
    sb_fail($sformatf("%0d host half reservations did not end within %0d cycles of the first free of partition 0's entry after them",
                      fp_late, FP_RECORD));
  if (latency > bound)
    sb_fail($sformatf("partition 1's sys-scope read took %0d cycles behind the host's write-backs, bound %0d",
                      latency, bound));

  // The host's data read back
  foreach (lines[i]) begin
    cp_read(i % NUM_PORTS, {lines[i], 7'b0}, 1'b1, '1, 3'(2));
    cp_read((i + 1) % NUM_PORTS, {lines[i], 7'h40}, 1'b1, '1, 3'(2));
  end
  drain();
  restore_partitions();
  mnt_wait_shrink();
endtask

// A maintenance step that waits for a write-back entry takes the next one freed
// by the partition it is charged to. A range clean of 24 dirty lines of
// partition 1, whose write-back quota is 1, runs while partition 1's client
// evicts dirty lines.
task automatic t_fprog_maint_wb_quota();
  localparam int LINES = 24;
  localparam int INTERVAL = 2;
  localparam longint STREAM_MAX = 20000;
  localparam int STREAM_PORTS = 4;
  int part = 1;
  int spacing = INTERVAL + 2 > 4 ? INTERVAL + 2 : 4;
  bit [47:0] lines[$];
  bit [31:0] st;
  longint base_time, t_stream, t_done, t_end, gap, bound;
  int client_wbb, steps_written;
  if (NUM_PARTS < 2 || NUM_PORTS < STREAM_PORTS) sb_fail("the case needs two partitions and four ports");
  mnt_setup(INTERVAL);
  for (int i = 0; i < LINES; i++) lines.push_back(line_addr(8500, 300 + i));

  // The walk of the range with nothing in it
  mnt_command(MNT_CLEAN, MNT_RANGE, 0, '0, lines[0], LINES);
  mnt_wait();
  base_time = mnt_done_cycle - mnt_accept;

  // Partition 1 keeps two ways and one write-back entry, and its range lines are dirty
  set_ways(part, 16'h0003);
  mnt_wait_shrink();
  reg_write(reg_part(part, 2), {8'b0, 8'd1, 8'(NUM_MSHRS / NUM_PARTS), 8'd32});
  foreach (lines[i]) mnt_write_line(i % NUM_PORTS, lines[i], part);
  drain();

  // Partition 1's dirty evictions in other sets, then the clean
  fp_log_start();
  fp_evict_on = 1'b1;
  fp_evict_writes = 0;
  for (int p = 0; p < STREAM_PORTS; p++) fp_evict_feed(p, part, 400, 8);
  wait_cycles(500);
  t_stream = cycle;
  mnt_command(MNT_CLEAN, MNT_RANGE, 0, '0, lines[0], LINES);
  do begin
    wait_cycles(16);
    reg_read(REG_MNT_STATUS, st);
  end while ((st & MNT_DONE) == 0 && cycle - mnt_accept < STREAM_MAX);
  t_end = cycle;
  t_done = (st & MNT_DONE) ? mnt_irq_rise - mnt_accept : t_end - mnt_accept;
  fp_evict_stop();
  mnt_wait();
  cs_log_on = 1'b0;

  // Steps against the frees of partition 1's entries. Every write of the window is
  // partition 1's, so its frees can be read off the memory port.
  fp_reservations(4'(SRC_MAINT_TB), mnt_accept, 1, FP_ISSUE_TO_RECORD + 1, -1, "maintenance step", part);
  client_wbb = fp_client_sb(part, WAIT_WBB_RES, t_stream, t_end);
  gap = fp_max_free_gap(mnt_accept, t_end, 1);
  steps_written = 0;
  foreach (lines[i]) if (hang_wb_records(lines[i][47:7], mnt_accept) != 0) steps_written++;

  // Bound on the clean. It takes the walk with nothing to do, and then for each
  // line one reservation, which starts within a maintenance slot of the one
  // before, waits at most until the next free, and ends at the step's next issue
  // and record. The specification does not say at which slot after the free the
  // engine issues the step, and we allow one slot and a wake-up. The last
  // write-back needs its B.
  bound = base_time + LINES * (gap + FP_WAKE + 2 * spacing) + mem_b_delay_max + 100;
  $display("maintenance steps: %0d partition 1 writes, %0d of their WBB_RES send-backs, %0d of %0d lines written back, %0d reservations (%0d with a partition 1 write waiting WBB_RES at the start, %0d WBB_RES send-backs), longest reservation %0d cycles, longest from a free to the next record %0d, longest time to a free %0d",
           fp_evict_writes, client_wbb, steps_written, LINES, fp_waited, fp_contested, fp_sb_total, fp_worst, fp_worst_after_free, gap);
  $display("maintenance steps: range clean %0s %0d cycles after acceptance, bound %0d (%0d with nothing to do)",
           (st & MNT_DONE) ? "done" : "still running", t_done, bound, base_time);

  // The stress was reached
  if (steps_written != LINES) sb_fail($sformatf("%0d of %0d lines were written back", steps_written, LINES));
  if (fp_contested < LINES / 2)
    sb_fail($sformatf("only %0d step reservations started while a partition 1 write waited WBB_RES", fp_contested));

  // The bounds
  if (fp_late != 0)
    sb_fail($sformatf("%0d step reservations were sent back WBB_RES again after the first free of partition 1's entry",
                      fp_late));
  if (!(st & MNT_DONE) || t_done > bound)
    sb_fail($sformatf("the range clean took %0d cycles under partition 1's evictions, bound %0d", t_done, bound));

  foreach (lines[i]) begin
    cp_read(i % NUM_PORTS, lines[i], 1'b1, '1, 3'(2));
    cp_read((i + 1) % NUM_PORTS, lines[i] + 48'h40, 1'b1, '1, 3'(2));
  end
  drain();
  restore_partitions();
  mnt_wait_shrink();
endtask

// While an operation waits for recall room, a new operation that needs a recall
// waits behind it. The host answers slowly, 16 recalls fill the record, a write
// of port 1 parks, and ports 3 and up then keep writing lines the host holds.
bit fp_rcl_on;
int fp_rcl_next;
bit [40:0] fp_rcl_lines[$];

task automatic fp_rcl_feed(int port, int part);
  fork
    while (fp_rcl_on && fp_rcl_next < fp_rcl_lines.size()) begin
      if (cp_req_q[port].size() == 0) begin
        dsy_req w = gpu_write(port, fp_rcl_lines[fp_rcl_next], 1'b0, '1, 3'(part));
        w.scope = 1'b1;
        fp_rcl_next++;
      end
      @(posedge clk);
    end
  join_none
endtask

task automatic t_fprog_recall_room();
  localparam int RECALLS = 16;
  localparam int DELAY = 1000;
  localparam int STREAM_LINES = 160;
  localparam longint STREAM_MAX = 6 * DELAY;
  bit [40:0] held[$];
  bit [40:0] p_line;
  bit is_held[bit [40:0]];
  dsy_req parked;
  int recalls0, stream_full, overtaken, again;
  longint t0, t_park, t_room, t_decide, t_taken, t_end, latency, bound;
  longint t_fill;
  longint t_first_take = -1;
  if (NUM_PARTS < 4 || NUM_PORTS < 4) sb_fail("the case needs four partitions and four ports");
  wait_ready();
  cp_max_outstanding = 128;
  reg_write(reg_part(2, 2), {8'b0, 8'(16 / NUM_PARTS), 8'(NUM_MSHRS / NUM_PARTS), 8'd40});
  for (int p = 3; p < NUM_PARTS; p++) reg_write(reg_part(p, 2), {8'b0, 8'(16 / NUM_PARTS), 8'(NUM_MSHRS / NUM_PARTS), 8'd24});

  // The host holds every line exclusive and clean, so each recall is answered RecallAck
  for (int i = 0; i < RECALLS + 1 + STREAM_LINES; i++) begin
    held.push_back(hline(1300 + i, 0));
    is_held[held[i]] = 1'b1;
    host_cmd(HCMD_RU, held[i]);
  end
  host_quiesce();
  drain();
  p_line = held[RECALLS];
  fp_rcl_lines.delete();
  for (int i = RECALLS + 1; i < held.size(); i++) fp_rcl_lines.push_back(held[i]);

  // Port 2 fills the recall record
  host_recall_delay = DELAY;
  fp_log_start();
  recalls0 = st_host_recall;
  t0 = cycle;
  t_fill = cycle;
  for (int i = 0; i < RECALLS; i++) begin
    dsy_req w = gpu_write(2, held[i], 1'b0, '1, 3'(2));
    w.scope = 1'b1;
  end
  while (st_host_recall - recalls0 < RECALLS) begin
    @(posedge clk);
    if (cycle - t0 > DELAY / 2) sb_fail("the recall record did not fill");
  end

  // Port 1's write parks for recall room
  parked = gpu_write(1, p_line, 1'b0, '1, 3'(1));
  parked.scope = 1'b1;
  t_park = -1;
  t0 = cycle;
  while (t_park < 0) begin
    @(posedge clk);
    foreach (cs_log[i])
      if (cs_log[i].sb_valid && cs_log[i].sb_reason == WAIT_RCL_FULL && cs_log[i].line == p_line) t_park = cs_log[i].cyc;
    if (cycle - t0 > 300) sb_fail("port 1's write was not sent back WAIT_RCL_FULL");
  end

  // New writes that need recalls, from ports 3 and up, each in a partition of its
  // own. They start shortly before the first answers are due, so that new writes
  // reach the commit stage in the cycles in which room is freed.
  foreach (host_rcl_log_cycle[i]) if (host_rcl_log_cycle[i] >= t_fill && t_first_take < 0) t_first_take = host_rcl_log_cycle[i];
  while (cycle < t_first_take + DELAY - 40) @(posedge clk);
  fp_rcl_on = 1'b1;
  fp_rcl_next = 0;
  for (int p = 3; p < NUM_PORTS; p++) fp_rcl_feed(p, 3 + (p - 3) % (NUM_PARTS - 3));
  while (!parked.closed && cycle - t_park < STREAM_MAX) @(posedge clk);
  t_end = cycle;
  latency = parked.closed ? parked.t_first_rsp - parked.t_accept : t_end - parked.t_accept;
  fp_rcl_on = 1'b0;
  wait_cycles(2);
  drain();
  host_quiesce();
  host_recall_delay = 0;
  cs_log_on = 1'b0;
  restore_partitions();

  // The first room freed after the park is a recall answer's commit. The parked
  // write has no older waiter, so the next recall the host takes must be its own,
  // and its next record after the park must not be RCL_FULL.
  t_room = -1;
  t_decide = -1;
  again = 0;
  stream_full = 0;
  foreach (cs_log[i]) begin
    cs_rec_t r = cs_log[i];
    if (r.cyc <= t_park) continue;
    if (t_room < 0 && r.valid && r.src == SRC_HCPL && is_held.exists(r.line)) t_room = r.cyc;
    if (t_decide < 0 && r.line == p_line && r.sb_valid) begin
      if (r.sb_reason == WAIT_RECALL) t_decide = r.cyc;
      if (r.sb_reason == WAIT_RCL_FULL) again++;
    end
    if (int'(r.src) >= 3 && int'(r.src) < NUM_PORTS && r.sb_valid && r.sb_reason == WAIT_RCL_FULL) stream_full++;
  end
  overtaken = 0;
  t_taken = -1;
  foreach (host_rcl_log_cycle[i])
    if (host_rcl_log_cycle[i] > t_park && t_taken < 0) begin
      if (host_rcl_log_line[i] == p_line) t_taken = host_rcl_log_cycle[i];
      else overtaken++;
    end

  // Bound on the parked write. The first answer of the full record commits at
  // most DELAY cycles after the park, plus the answer's trip through the
  // write-back channel (200 cycles). The parked write is issued again for that
  // room and recorded within a wake-up, and its own recall is answered after
  // DELAY and the same trip. The write then commits and is acknowledged within
  // 200 cycles.
  bound = 2 * (DELAY + 200) + FP_WAKE + 200;
  $display("recall room: parked at %0d, first room freed at %0d, parked write's recall decided at %0d and taken at %0d, answered after %0d cycles (bound %0d)",
           t_park, t_room, t_decide, t_taken, latency, bound);
  $display("recall room: %0d stream writes issued, %0d WAIT_RCL_FULL send-backs of them, %0d recalls taken after the park ahead of the parked write's, %0d more RCL_FULL records of the parked write",
           fp_rcl_next, stream_full, overtaken, again);

  // The stress was reached
  if (t_room < 0) sb_fail("no recall answer committed after the park");
  if (stream_full < 8) sb_fail($sformatf("only %0d stream writes were sent back WAIT_RCL_FULL", stream_full));

  // The bounds
  if (overtaken != 0 || t_taken < 0)
    sb_fail($sformatf("%0d recalls of other lines were taken after the park and ahead of the parked write's", overtaken));
  if (again != 0) sb_fail($sformatf("the parked write was sent back WAIT_RCL_FULL %0d more times", again));
  if (t_decide < 0 || t_decide > t_room + FP_WAKE)
    sb_fail($sformatf("the parked write's recall was decided at %0d, more than %0d cycles after the first room freed at %0d",
                      t_decide, FP_WAKE, t_room));
  if (latency > bound)
    sb_fail($sformatf("the parked write was answered after %0d cycles, bound %0d", latency, bound));
endtask

// An allocation of a partition whose one way in the set holds a line that
// other partitions keep hitting from six ports. Round 0 allocates with a read miss and
// round 1 with a full-half write, each while the line in the way is hit.
bit fp_hit_on;
bit [47:0] fp_hit_line;

task automatic fp_hit_feed(int port, int part);
  fork
    while (fp_hit_on) begin
      while (cp_req_q[port].size() < 4)
        cp_read(port, fp_hit_line + 48'(($urandom % 2) * 64), 1'b1, '1, 3'(part));
      @(posedge clk);
    end
  join_none
endtask

task automatic t_fprog_way_hits();
  localparam int HIT_PORTS = 6;
  localparam longint STREAM_MAX = 6000;
  localparam bit [15:0] WAY = 16'h0010;
  bit [15:0] all = 16'((32'h1 << NUM_WAYS) - 1);
  int q = 3;
  int set = 250;
  localparam int ATTEMPTS = 8;
  longint base[2];
  bit [47:0] hot;
  int round, attempt;
  if (NUM_PARTS < 4 || NUM_PORTS < HIT_PORTS + 2) sb_fail("the case needs four partitions and eight ports");
  mnt_setup(1);

  // Way 4 is partition 3's only way, and no other partition's
  for (int p = 0; p < NUM_PARTS; p++) set_ways(p, p == q ? WAY : all & ~WAY);
  mnt_wait_shrink();

  // Unloaded allocations of partition 3 in other sets, a read miss and a write
  for (int round = 0; round < 2; round++) begin
    dsy_req r;
    bit [47:0] a = line_addr(8600 + round, set + 1 + round);
    if (round == 0) cp_read(6, a, 1'b1, '1, 3'(q));
    else cp_write(7, a, 1'b1, '1, 3'(q));
    r = last_req;
    wait_closed(r);
    base[round] = r.t_first_rsp - r.t_accept;
  end

  // The hot line, allocated by partition 3 in way 4
  hot = line_addr(8610, set);
  mnt_write_line(6, hot, q);
  drain();

  // Each kind is tried until one allocation finds its way held in flight, at
  // most ATTEMPTS times, each with the line the last one allocated as the hot
  // one. The hits are recorded every 8 cycles and only an allocation recorded 1
  // to 4 cycles after one meets the held way, so each attempt waits one cycle
  // longer to reach every phase of that period.
  round = 0;
  attempt = 0;
  for (int k = 0; round < 2; k++) begin
    dsy_req z;
    bit [47:0] za = line_addr(8620 + k, set);
    longint t0, t_z, t_end, latency, bound, hits;
    int nones, others;
    string what = round ? "write" : "read";

    // Hits to the line in way 4 from six ports of partitions 0 to 2, four queued on each
    fp_log_start();
    fp_hit_line = hot;
    fp_hit_on = 1'b1;
    for (int p = 0; p < HIT_PORTS; p++) fp_hit_feed(p, p % 3);
    wait_cycles(300 + attempt);
    t0 = cycle;

    // Partition 3's allocation in the set
    if (round == 0) cp_read(6, za, 1'b1, '1, 3'(q));
    else cp_write(7, za, 1'b1, '1, 3'(q));
    z = last_req;
    t_z = cycle;
    while (!z.closed && cycle - t_z < STREAM_MAX) @(posedge clk);
    t_end = cycle;
    latency = z.closed ? z.t_first_rsp - z.t_accept : t_end - t_z;
    fp_hit_on = 1'b0;
    @(posedge clk);
    for (int p = 0; p < NUM_PORTS; p++) cp_req_q[p].delete();
    drain();
    cs_log_on = 1'b0;

    // Hits of the line per cycle before the allocation, and the allocation's send-backs
    hits = 0;
    nones = 0;
    others = 0;
    foreach (cs_log[i]) begin
      cs_rec_t r = cs_log[i];
      if (r.valid && r.outcome == CS_HIT && r.line == hot[47:7] && r.cyc >= t0 - 200 && r.cyc < t0) hits++;
      if (r.sb_valid && int'(r.src) == 6 + round && r.line == za[47:7]) begin
        if (r.sb_reason == WAIT_NONE) nones++;
        else others++;
      end
    end

    // Bound. Each send-back costs a pass through the pipeline and a new issue
    // among the six hit ports, and the retry under the set's hold waits for the
    // hits already issued. We allow 64 cycles for each, on top of the same
    // allocation unloaded.
    bound = base[round] + (FP_NONE_MAX + others + 1) * 64;
    $display("way hits, %s attempt %0d: %0.2f hits of the line per cycle before the allocation, %0d NONE and %0d other send-backs of it, %0s after %0d cycles (bound %0d, %0d unloaded)",
             what, attempt, real'(hits) / 200.0, nones, others, z.closed ? "answered" : "not answered", latency, bound,
             base[round]);

    // The stress was reached. Same-line reads leave the ordering queue in order
    // and are recorded every 8 cycles, each holding the way for the four cycles
    // before its record, so one is in flight about half the time. We ask for at
    // least 16 in 200 cycles.
    if (hits < 16) sb_fail($sformatf("%s: the line in way 4 was hit %0d times in 200 cycles", what, hits));
    if (nones == 0 && attempt == ATTEMPTS - 1)
      sb_fail($sformatf("%s: none of %0d allocations was sent back NONE, so none found its way in flight", what,
                        ATTEMPTS));

    // The bounds
    if (nones > FP_NONE_MAX + others)
      sb_fail($sformatf("%s: the allocation was sent back NONE %0d times, at most %0d allowed", what, nones,
                        FP_NONE_MAX + others));
    if (latency > bound)
      sb_fail($sformatf("%s: the allocation was answered after %0d cycles under the hits, bound %0d", what, latency, bound));

    // The allocated line is now the one in way 4
    hot = za;
    mnt_write_line(6, hot, q);
    drain();
    attempt++;
    if (nones > 0 || attempt == ATTEMPTS) begin
      round++;
      attempt = 0;
    end
  end
  restore_partitions();
  mnt_wait_shrink();
endtask

`DSY_TEST("fprog_host_wb_quota", t_fprog_host_wb_quota())
`DSY_TEST("fprog_maint_wb_quota", t_fprog_maint_wb_quota())
`DSY_TEST("fprog_recall_room", t_fprog_recall_room())
`DSY_TEST("fprog_way_hits", t_fprog_way_hits())
