// Forward progress of write-back reservations, recall room and woken waiters in held sets, included in dsy_top_tests.svh

// Maintenance records of one set since a cycle, oldest first
function automatic void fp2_set_records(int set, longint since, ref cs_rec_t recs[$]);
  recs.delete();
  foreach (cs_log[i])
    if (cs_log[i].src == 4'(SRC_MAINT_TB) && cs_log[i].cyc >= since && int'(cs_log[i].line % SETS) == set)
      recs.push_back(cs_log[i]);
endfunction

// Reservations of maintenance steps. The first step sent back WBB_RES while
// none holds the reservation takes it, and keeps it until it commits or is sent
// back WAY or MSHR. Let f be the first cycle with room for it after its WBB_RES
// record. Each next record of the holder after f must come within
// limit cycles of f or of the holder's NONE record before it, and an issue
// after f must not be sent back WBB_RES. The holder's line must be the next
// write of the partition on the memory port after the write that held the
// entry, so at most one write of another line ends between the WBB_RES record
// and the first W beat of the holder's line.
int fp2_rsv_waits;
int fp2_rsv_again;
int fp2_rsv_late;
int fp2_rsv_overtaken;
int fp2_rsv_nones;
longint fp2_rsv_worst;
longint fp2_rsv_worst_next;

function automatic int fp2_writes_between(bit [40:0] line, longint first, output longint t_line);
  int n = 0;
  t_line = -1;
  foreach (mem_w_log[k])
    if (mem_w_log[k].cyc > first && mem_w_log[k].half[41:1] == line) begin
      t_line = mem_w_log[k].cyc;
      break;
    end
  if (t_line < 0) return -1;
  foreach (mem_w_log[k])
    if (mem_w_log[k].last && mem_w_log[k].cyc > first && mem_w_log[k].cyc < t_line) n++;
  return n;
endfunction

function automatic void fp2_mnt_reservations(longint since, int quota, longint limit, bit [40:0] set_line[int]);
  int holder = -1;
  longint t_start, f, prev;
  fp2_rsv_waits = 0;
  fp2_rsv_again = 0;
  fp2_rsv_late = 0;
  fp2_rsv_overtaken = 0;
  fp2_rsv_nones = 0;
  fp2_rsv_worst = 0;
  fp2_rsv_worst_next = 0;
  foreach (cs_log[i]) begin
    cs_rec_t r = cs_log[i];
    int set = int'(r.line % SETS);
    bit wbb = r.sb_valid && r.sb_reason == WAIT_WBB_RES;
    if (r.src != 4'(SRC_MAINT_TB) || r.cyc < since) continue;
    if (r.sb_valid && r.sb_reason == WAIT_NONE && set_line.exists(set)) fp2_rsv_nones++;
    if (holder < 0) begin
      if (wbb) begin
        longint t_line;
        int others;
        holder = set;
        t_start = r.cyc;
        f = fp_free_after(t_start, quota);
        prev = f;
        fp2_rsv_waits++;
        if (set_line.exists(set)) begin
          others = fp2_writes_between(set_line[set], t_start, t_line);
          if (others > 1) begin
            fp2_rsv_overtaken++;
            $display("step reservation: set %0d sent back WBB_RES at %0d, %0d other writes ended before its line's first W beat at %0d",
                     set, t_start, others, t_line);
          end
        end
      end
      continue;
    end
    if (set != holder) continue;
    if (f >= 0 && r.cyc > f) begin
      if (r.cyc - prev > fp2_rsv_worst_next) fp2_rsv_worst_next = r.cyc - prev;
      if (r.cyc - prev > limit) begin
        fp2_rsv_late++;
        $display("step reservation: set %0d sent back WBB_RES at %0d, entry free at %0d, next record at %0d, %0d cycles after %0d",
                 set, t_start, f, r.cyc, r.cyc - prev, prev);
      end
      if (wbb && r.cyc > f + FP_ISSUE_TO_RECORD) begin
        fp2_rsv_again++;
        $display("step reservation: set %0d sent back WBB_RES at %0d, entry free at %0d, WBB_RES again at %0d",
                 set, t_start, f, r.cyc);
      end
      if (r.sb_valid && r.sb_reason == WAIT_NONE) prev = r.cyc;
    end
    if (r.valid || r.sb_reason == WAIT_WAY || r.sb_reason == WAIT_MSHR) begin
      if (r.cyc - t_start > fp2_rsv_worst) fp2_rsv_worst = r.cyc - t_start;
      holder = -1;
    end
  end
endfunction

// Back-to-back full-half writes of a few lines from one port, in turn
bit fp2_hot_on;

task automatic fp2_hot_feed(int port, bit [47:0] lines[$], int part);
  fork
    begin
      int next = 0;
      while (fp2_hot_on) begin
        while (cp_req_q[port].size() < 2) begin
          cp_write(port, lines[next] + 48'(($urandom % 2) * 64), 1'b1, '1, 3'(part));
          next = (next + 1) % lines.size();
        end
        @(posedge clk);
      end
    end
  join_none
endtask

// A whole-cache clean meets dirty lines of partition 1, whose write-back quota is
// 1, while four ports stream partition 1 writes that evict dirty lines and four
// other ports write eight of the dirty lines back to back, two each. They write in
// partition 2, which leaves the lines partition 1's but keeps the writers out of
// partition 1's queue quota, which the stream fills. The step of such a
// set is sent back WBB_RES for the entry and NONE for the write of its line in
// flight, and the NONE must not cost it the entry kept for it. Steps issue five
// cycles apart and the hot sets are 57 sets apart, so that each hot step meets
// the writes of its line at another phase of their period.
task automatic t_fprog_mnt_rsv_none();
  localparam int INTERVAL = 3;
  localparam int HOT = 8;
  localparam int WRITERS = 4;
  localparam int STREAM_PORTS = 4;
  localparam int STREAM_SETS = 8;
  localparam longint STREAM_MAX = 12000;
  int part = 1;
  int spacing = INTERVAL + 2 > 4 ? INTERVAL + 2 : 4;
  int hot_set[HOT] = '{64, 121, 178, 235, 292, 349, 406, 463};
  bit [47:0] hot[HOT];
  bit [31:0] st;
  longint base_time, t_stream, t_end, t_done, gap, per_line, bound;
  int hot_written, client_wbb, overlap, wbb_sets, busy_sets;
  bit [40:0] set_line[int];
  if (NUM_PARTS < 3 || NUM_PORTS < WRITERS + STREAM_PORTS || SETS <= hot_set[HOT-1])
    sb_fail("the case needs three partitions, eight ports and the default set count");
  mnt_setup(INTERVAL);

  // The walk with nothing to do
  mnt_command(MNT_CLEAN, MNT_ALL);
  mnt_wait();
  base_time = mnt_done_cycle - mnt_accept;

  // Partition 1 keeps two ways and one write-back entry, and holds a dirty line in each hot set
  set_ways(part, 16'h0003);
  mnt_wait_shrink();
  reg_write(reg_part(part, 2), {8'b0, 8'd1, 8'(NUM_MSHRS / NUM_PARTS), 8'd32});
  for (int i = 0; i < HOT; i++) begin
    hot[i] = line_addr(8700 + i, hot_set[i]);
    mnt_write_line(i % WRITERS, hot[i], part);
  end
  drain();

  // The hot writers, then the clean, and the eviction stream once the walk has
  // passed the stream's sets, so that only the hot sets meet it
  fp_log_start();
  fp2_hot_on = 1'b1;
  for (int p = 0; p < WRITERS; p++) begin
    bit [47:0] pair[$];
    pair.push_back(hot[p]);
    pair.push_back(hot[p+WRITERS]);
    fp2_hot_feed(p, pair, 2);
  end
  wait_cycles(50);
  mnt_command(MNT_CLEAN, MNT_ALL);
  while (mnt_recs.size() == mnt_first_rec || int'(mnt_recs[$].line % SETS) < STREAM_SETS) begin
    @(posedge clk);
    if (cycle - mnt_accept > base_time) sb_fail("the walk did not pass the stream's sets");
  end
  fp_evict_on = 1'b1;
  fp_evict_writes = 0;
  for (int p = 0; p < STREAM_PORTS; p++) fp_evict_feed(WRITERS + p, part, 0, STREAM_SETS);
  t_stream = cycle;

  // Both streams run until every hot line has been written back by the walk
  do begin
    @(posedge clk);
    hot_written = 0;
    foreach (hot[i]) if (hang_wb_records(hot[i][47:7], mnt_accept) != 0) hot_written++;
  end while (hot_written < HOT && cycle - t_stream < STREAM_MAX);
  t_end = cycle;
  fp2_hot_on = 1'b0;
  fp_evict_stop();
  do begin
    wait_cycles(16);
    reg_read(REG_MNT_STATUS, st);
  end while ((st & MNT_DONE) == 0 && cycle - mnt_accept < base_time + 2 * STREAM_MAX);
  t_done = (st & MNT_DONE) ? mnt_irq_rise - mnt_accept : cycle - mnt_accept;
  mnt_wait();
  cs_log_on = 1'b0;

  // Every write of the window is partition 1's, so its entry frees can be read
  // off the memory port
  gap = fp_max_free_gap(t_stream, t_end, 1);
  client_wbb = fp_client_sb(part, WAIT_WBB_RES, t_stream, t_end);
  foreach (hot_set[i]) set_line[hot_set[i]] = hot[i][47:7];
  fp2_mnt_reservations(mnt_accept, 1, 2 * INTERVAL + 24, set_line);

  wbb_sets = 0;
  busy_sets = 0;
  foreach (hot_set[i]) begin
    cs_rec_t recs[$];
    bit wbb = 1'b0;
    int writes = 0;
    fp2_set_records(hot_set[i], mnt_accept, recs);
    foreach (recs[k]) if (recs[k].sb_valid && recs[k].sb_reason == WAIT_WBB_RES) wbb = 1'b1;
    if (wbb) wbb_sets++;
    if (recs.size() > 0)
      foreach (cs_log[k])
        if (cs_log[k].valid && cs_log[k].outcome == CS_WRITE && cs_log[k].line == hot[i][47:7] &&
            cs_log[k].cyc >= recs[0].cyc - 32 && cs_log[k].cyc < recs[0].cyc)
          writes++;
    if (writes > 0) busy_sets++;
  end

  // Hot steps one at a time, so that no other set is held for a step while one
  // waits, which the bound would leave out
  overlap = 0;
  for (int i = 1; i < HOT; i++) begin
    cs_rec_t earlier[$], later[$];
    fp2_set_records(hot_set[i-1], mnt_accept, earlier);
    fp2_set_records(hot_set[i], mnt_accept, later);
    if (earlier.size() > 0 && later.size() > 0 && later[0].cyc <= earlier[$].cyc) overlap++;
  end

  // Bound on the clean. A hot step costs at most two NONE send-backs before its
  // hold and their issues (interface specification, Held sets), then the wait
  // for a free and 2N + 24 cycles to its next record (Write-back entry
  // reservations). We allow a maintenance slot, the pipeline and a wake-up for
  // each of the two issues, and the longest time to a free in the window for the
  // wait. The walk under eight ports of traffic is allowed twice its time with
  // nothing to do, since the specification bounds a step's issue only from below.
  per_line = 2 * (spacing + FP_ISSUE_TO_RECORD + FP_WAKE) + gap + 2 * INTERVAL + 24;
  bound = 2 * base_time + HOT * per_line + mem_b_delay_max + 100;
  $display("hot steps: %0d partition 1 stream writes, %0d of their WBB_RES send-backs, %0d of %0d hot lines written back, %0d of them sent back WBB_RES, %0d reservations, %0d NONE send-backs of hot steps, longest reservation %0d cycles, longest to a next record %0d (bound %0d), longest time to a free %0d",
           fp_evict_writes, client_wbb, hot_written, HOT, wbb_sets, fp2_rsv_waits, fp2_rsv_nones, fp2_rsv_worst,
           fp2_rsv_worst_next, 2 * INTERVAL + 24, gap);
  $display("hot steps: whole-cache clean %0s %0d cycles after acceptance, bound %0d (%0d with nothing to do)",
           (st & MNT_DONE) ? "done" : "still running", t_done, bound, base_time);

  // The bounds, ahead of the checks of the stress, whose shape a step that
  // never gets its entry would change
  if (fp2_rsv_again != 0)
    sb_fail($sformatf("%0d issues of the reservation's holder after its entry freed were sent back WBB_RES",
                      fp2_rsv_again));
  if (fp2_rsv_late != 0)
    sb_fail($sformatf("%0d records of the reservation's holder came more than %0d cycles after the free or its NONE record",
                      fp2_rsv_late, 2 * INTERVAL + 24));
  if (fp2_rsv_overtaken != 0)
    sb_fail($sformatf("%0d reservations let another partition 1 write take the kept entry", fp2_rsv_overtaken));
  if (!(st & MNT_DONE) || t_done > bound)
    sb_fail($sformatf("the whole-cache clean took %0d cycles under the hot writes, bound %0d", t_done, bound));

  // The stress was reached
  if (hot_written != HOT) sb_fail($sformatf("%0d of %0d hot lines were written back under the streams", hot_written, HOT));
  if (wbb_sets < HOT / 4) sb_fail($sformatf("only %0d hot steps were sent back WBB_RES", wbb_sets));
  if (busy_sets != HOT)
    sb_fail($sformatf("only %0d hot lines were written in the 32 cycles before their step's first record", busy_sets));
  if (client_wbb == 0) sb_fail("no partition 1 write waited for its write-back entry");
  if (overlap != 0) sb_fail($sformatf("test setup: %0d hot steps overlapped", overlap));

  foreach (hot[i]) begin
    cp_read(i % NUM_PORTS, hot[i], 1'b1, '1, 3'(2));
    cp_read(i % NUM_PORTS, hot[i] + 48'h40, 1'b1, '1, 3'(2));
  end
  drain();
  restore_partitions();
  mnt_wait_shrink();
endtask

// Write A is admitted before write B but meets the full recall record after B,
// because A is a host I/O write behind an older host I/O write that waits for a
// fill. A, as the older one, must get the first room freed and B the second.
task automatic t_fprog_rcl_late_waiter();
  localparam int RECALLS = 16;
  localparam int DELAY = 1000;
  localparam int FILL = 400;
  bit [40:0] held[$];
  bit [40:0] a_line, b_line;
  bit [47:0] w_addr;
  bit is_fill[bit [40:0]];
  dsy_req fetch, w0, a, b;
  int recalls0;
  longint t0, t_a_full, t_b_full, t_a_hseq, t_a_decide, t_b_decide, t_a_taken, t_b_taken;
  longint rooms[$];
  int a_room, b_room, a_bound_room, b_bound_room;
  if (NUM_PARTS < 4 || NUM_PORTS < 4) sb_fail("the case needs four partitions and four ports");
  wait_ready();
  cp_max_outstanding = 128;
  reg_write(reg_part(2, 2), {8'b0, 8'(16 / NUM_PARTS), 8'(NUM_MSHRS / NUM_PARTS), 8'd40});

  // The host holds the fill lines, A's line and B's line exclusive and clean
  for (int i = 0; i < RECALLS + 2; i++) begin
    held.push_back(hline(1500 + i, 0));
    host_cmd(HCMD_RU, held[i]);
  end
  host_quiesce();
  drain();
  for (int i = 0; i < RECALLS; i++) is_fill[held[i]] = 1'b1;
  a_line = held[RECALLS];
  b_line = held[RECALLS+1];

  // A read miss with a slow fill, then host I/O writes W0 to its half and A to
  // A's line. W0 waits for the fill and A for W0.
  fp_log_start();
  w_addr = line_addr(8800, 17);
  mem_latency = FILL;
  cp_read(3, w_addr, 1'b1, '1, 3'(3));
  fetch = last_req;
  t0 = cycle;
  while (fetch.chunks.size() == 0 || !fetch.chunks[0].done) begin
    @(posedge clk);
    if (cycle - t0 > 200) sb_fail("the read miss did not commit");
  end
  mem_latency = 200;
  w0 = axi_burst(AXI_HIO, 1'b1, 8'(1), w_addr, 1, 3'(3));
  a = axi_burst(AXI_HIO, 1'b1, 8'(2), {a_line, 7'b0}, 1, 3'(3));
  axi_wr_q[AXI_HIO].push_back(w0);
  axi_wr_q[AXI_HIO].push_back(a);
  t_a_hseq = -1;
  while (t_a_hseq < 0) begin
    @(posedge clk);
    foreach (cs_log[i])
      if (cs_log[i].sb_valid && cs_log[i].sb_reason == WAIT_HSEQ && cs_log[i].line == a_line) t_a_hseq = cs_log[i].cyc;
    if (cycle - t0 > 300) sb_fail("write A was not sent back WAIT_HSEQ behind W0");
  end

  // Port 2 fills the recall record, and port 1's write B then meets it
  host_recall_delay = DELAY;
  recalls0 = st_host_recall;
  for (int i = 0; i < RECALLS; i++) begin
    dsy_req w = gpu_write(2, held[i], 1'b0, '1, 3'(2));
    w.scope = 1'b1;
  end
  while (st_host_recall - recalls0 < RECALLS) begin
    @(posedge clk);
    if (cycle - t0 > FILL) sb_fail("the recall record did not fill before the fill returned");
  end
  b = gpu_write(1, b_line, 1'b0, '1, 3'(1));
  b.scope = 1'b1;

  // Both are answered once the host's slow answers come in
  wait_closed(b, 4 * DELAY);
  wait_closed(a, 4 * DELAY);
  drain();
  host_quiesce();
  host_recall_delay = 0;
  cs_log_on = 1'b0;

  // Records of A and B, and the rooms freed: commits of the fill lines' answers
  t_a_full = -1;
  t_b_full = -1;
  t_a_decide = -1;
  t_b_decide = -1;
  foreach (cs_log[i]) begin
    cs_rec_t r = cs_log[i];
    if (r.sb_valid && r.sb_reason == WAIT_RCL_FULL) begin
      if (r.line == a_line && t_a_full < 0) t_a_full = r.cyc;
      if (r.line == b_line && t_b_full < 0) t_b_full = r.cyc;
    end
    if (r.sb_valid && r.sb_reason == WAIT_RECALL) begin
      if (r.line == a_line && t_a_decide < 0) t_a_decide = r.cyc;
      if (r.line == b_line && t_b_decide < 0) t_b_decide = r.cyc;
    end
    if (r.valid && r.src == SRC_HCPL && is_fill.exists(r.line)) rooms.push_back(r.cyc);
  end
  t_a_taken = -1;
  t_b_taken = -1;
  foreach (host_rcl_log_line[i]) begin
    if (host_rcl_log_line[i] == a_line && t_a_taken < 0) t_a_taken = host_rcl_log_cycle[i];
    if (host_rcl_log_line[i] == b_line && t_b_taken < 0) t_b_taken = host_rcl_log_cycle[i];
  end

  // Each waiter's decision is matched to the last room freed before it
  a_room = 0;
  b_room = 0;
  foreach (rooms[i]) begin
    if (t_a_decide >= 0 && rooms[i] < t_a_decide) a_room = i + 1;
    if (t_b_decide >= 0 && rooms[i] < t_b_decide) b_room = i + 1;
  end

  // The bound (interface specification, Send-back reasons). A is admitted
  // before B and has no older waiter, so it is issued again for the first room.
  // B's count is one, for A's RCL_FULL record between B's record and B's issue,
  // so B is issued again for the second room at the latest.
  a_bound_room = 1;
  b_bound_room = 2;
  $display("late waiter: A sent back HSEQ at %0d and RCL_FULL at %0d, B sent back RCL_FULL at %0d, rooms freed at %0d and %0d",
           t_a_hseq, t_a_full, t_b_full, rooms.size() > 0 ? rooms[0] : -1, rooms.size() > 1 ? rooms[1] : -1);
  $display("late waiter: A's recall decided at %0d, %0d rooms freed before it (bound room %0d), and taken at %0d, B's decided at %0d, %0d rooms before it (bound room %0d), and taken at %0d",
           t_a_decide, a_room, a_bound_room, t_a_taken, t_b_decide, b_room, b_bound_room, t_b_taken);

  // The case was reached
  if (t_a_full < 0 || t_b_full < 0) sb_fail("A or B was not sent back WAIT_RCL_FULL");
  if (t_a_full <= t_b_full) sb_fail("A met the full record before B");
  if (rooms.size() < 2 || t_a_full >= rooms[0]) sb_fail("room was freed before A met the full record");
  if (t_a_decide < 0 || t_b_decide < 0 || t_a_taken < 0 || t_b_taken < 0) sb_fail("A or B sent no recall");
  if (t_b_taken < t_a_taken) sb_fail("B's recall was taken ahead of A's, although A was admitted first");

  // The bounds. Waiters are issued again one at a time, so the order of the
  // recalls is the order of the rooms, and each decision comes within a wake-up
  // of its room.
  if (t_b_decide > rooms[b_bound_room-1] + FP_WAKE)
    sb_fail($sformatf("B's recall was decided at %0d, more than %0d cycles after room %0d at %0d", t_b_decide,
                      FP_WAKE, b_bound_room, rooms[b_bound_room-1]));
  if (t_a_decide > rooms[a_bound_room-1] + FP_WAKE)
    sb_fail($sformatf("A's recall was decided at %0d, more than %0d cycles after room %0d at %0d", t_a_decide,
                      FP_WAKE, a_bound_room, rooms[a_bound_room-1]));
  restore_partitions();
endtask

// Allocation holds on one set. Partition 3 has one way, and ports 4 to 7 each
// write a line of the set of their own, so each write that finds another line in
// the way allocates it and meets the writes of that line in flight. We take a
// hold window from an allocation's second NONE record in a row to its next
// record.
localparam int FP2_HOLD_PART = 3;
localparam bit [15:0] FP2_HOLD_WAY = 16'h0010;
longint fp2_hold_first[$];
longint fp2_hold_last[$];

task automatic fp2_hold_ways();
  set_ways(FP2_HOLD_PART, FP2_HOLD_WAY);
  mnt_wait_shrink();
  reg_write(reg_part(FP2_HOLD_PART, 2), {8'b0, 8'd6, 8'(NUM_MSHRS / NUM_PARTS), 8'd24});
endtask

task automatic fp2_hold_start(int set, longint tag);
  fp2_hot_on = 1'b1;
  for (int p = 4; p < 8; p++) begin
    bit [47:0] one[$];
    one.push_back(line_addr(tag + p - 4, set));
    fp2_hot_feed(p, one, FP2_HOLD_PART);
  end
endtask

// Cycles of a window covered by hold windows
function automatic longint fp2_held_cycles(longint first, longint last);
  longint n = 0;
  for (longint t = first; t < last; t++) if (fp2_in_hold(t)) n++;
  return n;
endfunction

function automatic void fp2_hold_windows(int set, longint since);
  int nones[bit [44:0]];
  int window[bit [44:0]];
  fp2_hold_first.delete();
  fp2_hold_last.delete();
  foreach (cs_log[i]) begin
    cs_rec_t r = cs_log[i];
    bit [44:0] key = {r.src, r.line};
    if (r.cyc < since || int'(r.src) < 4 || int'(r.src) >= NUM_PORTS || int'(r.line % SETS) != set) continue;
    if (!nones.exists(key)) nones[key] = 0;
    if (window.exists(key)) begin
      fp2_hold_last[window[key]] = r.cyc;
      window.delete(key);
    end
    if (r.sb_valid && r.sb_reason == WAIT_NONE) begin
      nones[key]++;
      if (nones[key] >= 2) begin
        window[key] = fp2_hold_first.size();
        fp2_hold_first.push_back(r.cyc + 1);
        fp2_hold_last.push_back(-1);
      end
    end else nones[key] = 0;
  end
endfunction

function automatic bit fp2_in_hold(longint t);
  foreach (fp2_hold_first[i]) if (t >= fp2_hold_first[i] && fp2_hold_last[i] >= 0 && t < fp2_hold_last[i]) return 1'b1;
  return 1'b0;
endfunction

// The f of a WBB_RES record of a half, from partition 0's writes alone, which are those of the given lines
function automatic longint fp2_free_after_lines(longint after, int quota, bit lines[bit [40:0]]);
  longint f = fp_room_from(after, quota, 1'b1, lines);
  return f == after ? after + 1 : f;
endfunction

// A write-back channel half of an absent line in a set under allocation holds.
// Partition 0 keeps one write-back entry, so the host's twelve DirtyEvicts of
// absent lines of the set wait for it half by half, and the RecallAckData of a
// partition 1 sys-scope read follows them. Each half's entry frees while the set
// may be held for an allocation.
task automatic t_fprog_alloc_hold_compl();
  localparam int NX = 12;
  localparam int SET = 333;
  localparam longint RUN_MAX = 8000;
  bit [40:0] xs[$];
  bit [40:0] y;
  bit host_lines[bit [40:0]];
  dsy_req access;
  longint t_start, t_access, t_end, latency, bound, gap;
  int waits, late, again, in_hold, worst, halves, missing;
  if (NUM_PARTS < 4 || NUM_PORTS < 8 || SETS != 512) sb_fail("the case needs four partitions, eight ports and 512 sets");
  mnt_setup(1);
  host_gnt_ready_pct = 100;

  // Absent host lines of the set: partition 0 keeps one way, the host takes the
  // lines exclusive and dirty one after another, and the last one left is dropped
  set_ways(0, 16'h8000);
  mnt_wait_shrink();
  for (int i = 0; i <= NX; i++) begin
    bit [40:0] line = hline(SET + SETS * (i % 4), i / 4);
    if (i < NX) xs.push_back(line);
    else y = line;
    host_lines[line] = 1'b1;
    host_cmd(HCMD_RU, line);
    host_cmd(HCMD_STORE, line);
  end
  host_quiesce();
  drain();
  mnt_command(MNT_INVAL, MNT_RANGE, 0, '0, {y, 7'b0}, 1);
  mnt_wait();
  foreach (host_lines[l])
    if (int'(l % SETS) != SET) sb_fail($sformatf("host line %h is not in set %0d", l, SET));
  fp2_hold_ways();
  reg_write(reg_part(0, 2), {8'b0, 8'd1, 8'(NUM_MSHRS / NUM_PARTS), 8'd32});

  // Allocation holds on the set, then the evicts and the read behind them
  fp_log_start();
  fp2_hold_start(SET, 8900);
  wait_cycles(300);
  t_start = cycle;
  foreach (xs[i]) host_cmd(HCMD_EVICT, xs[i]);
  wait_cycles(10);
  access = gpu_read(0, y, 1'b0, 1'b1, 3'(1));
  t_access = cycle;
  while (!access.closed && cycle - t_access < RUN_MAX) @(posedge clk);
  t_end = cycle;
  latency = access.closed ? access.t_first_rsp - access.t_accept : t_end - t_access;
  fp2_hot_on = 1'b0;
  @(posedge clk);
  for (int p = 0; p < NUM_PORTS; p++) cp_req_q[p].delete();
  drain();
  host_quiesce();
  cs_log_on = 1'b0;

  // Reservations of the halves, each started at a WBB_RES record and checked at
  // the first record after the next free of partition 0's entry
  fp2_hold_windows(SET, t_start);
  waits = 0;
  late = 0;
  again = 0;
  in_hold = 0;
  worst = 0;
  halves = 0;
  gap = 0;
  begin
    bit holding = 1'b0;
    bit checked;
    bit [41:0] holder;
    longint f, t_wait;
    foreach (cs_log[i]) begin
      cs_rec_t r = cs_log[i];
      bit wbb = r.sb_valid && r.sb_reason == WAIT_WBB_RES;
      if (r.src != SRC_HCPL || r.cyc < t_start || !host_lines.exists(r.line)) continue;
      if (r.valid && r.outcome == CS_WRITE) halves++;
      if (!holding) begin
        if (wbb) begin
          holding = 1'b1;
          checked = 1'b0;
          holder = {r.line, r.half};
          t_wait = r.cyc;
          f = fp2_free_after_lines(t_wait, 1, host_lines);
          waits++;
          if (f >= 0 && f - t_wait > gap) gap = f - t_wait;
          if (f >= 0 && fp2_in_hold(f)) in_hold++;
        end
        continue;
      end
      if ({r.line, r.half} != holder || f < 0 || r.cyc <= f) continue;

      // The first record after the free is timed, and a NONE record there keeps
      // the reservation, so no later record of the half may be WBB_RES
      if (!checked && r.cyc - f > worst) worst = int'(r.cyc - f);
      if (wbb || (!checked && r.cyc - f > FP_RECORD)) begin
        if (wbb) again++;
        else late++;
        if (again + late <= 4)
          $display("host half %h.%0d: sent back WBB_RES at %0d, entry free at %0d (set %0s), next record at %0d (%s)",
                   r.line, r.half, t_wait, f, fp2_in_hold(f) ? "possibly held" : "not held", r.cyc,
                   wbb ? "WBB_RES again" : "late");
      end
      checked = 1'b1;
      if (r.valid || wbb || (r.sb_valid && r.sb_reason == WAIT_MSHR)) holding = 1'b0;
    end
  end
  missing = 0;
  foreach (xs[i])
    for (int hf = 0; hf < 2; hf++) begin
      bit seen = 1'b0;
      foreach (mem_w_log[k]) if (mem_w_log[k].cyc >= t_start && mem_w_log[k].half == {xs[i], 1'(hf)}) seen = 1'b1;
      if (!seen) missing++;
    end

  // Bound on the read, as in the partition 0 quota case: the recall and the
  // host's messages, each of the 2 x (NX + 1) halves ahead of the read's commit
  // waiting at most the longest time to a free and the 12 cycles of its
  // reservation, and the fetch behind the B of the host's data
  bound = 100 + (NX + 1) * (host_wb_gap_max + 1) + 2 * (NX + 1) * (gap + FP_RECORD) + mem_b_delay_max +
          mem_latency + 100;
  $display("allocation holds: %0d hold windows of set %0d, %0d host halves committed, %0d reservations, %0d with the free in a hold window, longest wait for a free %0d, longest from a free to the next record %0d (bound %0d)",
           fp2_hold_first.size(), SET, halves, waits, in_hold, gap, worst, FP_RECORD);
  $display("allocation holds: partition 1's sys-scope read %0s after %0d cycles, bound %0d",
           access.closed ? "answered" : "not answered", latency, bound);

  // The stress was reached
  if (fp2_hold_first.size() < 10) sb_fail($sformatf("only %0d allocation hold windows", fp2_hold_first.size()));
  if (halves != 2 * (NX + 1)) sb_fail($sformatf("%0d host halves committed, expected %0d", halves, 2 * (NX + 1)));
  if (waits < NX) sb_fail($sformatf("only %0d host half reservations", waits));
  if (in_hold == 0) sb_fail("no entry free fell in a hold window of the set");
  if (missing != 0) sb_fail($sformatf("%0d halves of absent lines did not reach memory", missing));

  // The bounds
  if (again != 0 || late != 0)
    sb_fail($sformatf("%0d host halves were sent back WBB_RES again and %0d recorded more than %0d cycles after their entry freed",
                      again, late, FP_RECORD));
  if (latency > bound)
    sb_fail($sformatf("partition 1's sys-scope read took %0d cycles behind the host's write-backs, bound %0d",
                      latency, bound));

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

// Waiters for recall room, the six oldest of them in a set under allocation
// holds and three younger ones in other sets. A woken waiter of a held set gives
// its wake-up back, so a room freed while the set is held goes to a waiter of
// another set and is never left unused for the length of the hold.
task automatic t_fprog_held_wakeup();
  localparam int RECALLS = 16;
  localparam int DELAY = 1000;
  localparam int SET = 333;
  localparam int NA = 6;
  localparam int NB = 3;
  bit [40:0] fills[$];
  bit [40:0] lines[NA+NB];
  bit is_fill[bit [40:0]];
  dsy_req w[NA+NB];
  int recalls0, held_rooms, idle;
  longint t0, t_first_take, t_hold, held;
  longint t_full[NA+NB];
  longint t_decide[NA+NB];
  longint rooms[$];
  longint decisions[$];
  if (NUM_PARTS < 4 || NUM_PORTS < 8 || SETS != 512) sb_fail("the case needs four partitions, eight ports and 512 sets");
  mnt_setup(1);
  fp2_hold_ways();
  reg_write(reg_part(2, 2), {8'b0, 8'(16 / NUM_PARTS), 8'(NUM_MSHRS / NUM_PARTS), 8'd40});

  // The host holds the fill lines, the A lines in the held set and the B lines
  // elsewhere, exclusive and clean
  for (int i = 0; i < RECALLS; i++) begin
    fills.push_back(hline(1600 + i, 0));
    is_fill[fills[i]] = 1'b1;
    host_cmd(HCMD_RU, fills[i]);
  end
  for (int i = 0; i < NA + NB; i++) begin
    lines[i] = i < NA ? hline(SET + SETS * (i % 4), 5 + i / 4) : hline(1640 + i, 0);
    host_cmd(HCMD_RU, lines[i]);
  end
  host_quiesce();
  drain();
  for (int i = 0; i < NA; i++) if (int'(lines[i] % SETS) != SET) sb_fail("an A line is not in the held set");

  // Port 2 fills the recall record, then the A writes and the B writes wait for
  // room, admitted in that order
  fp_log_start();
  host_recall_delay = DELAY;
  recalls0 = st_host_recall;
  t0 = cycle;
  for (int i = 0; i < RECALLS; i++) begin
    dsy_req f = gpu_write(2, fills[i], 1'b0, '1, 3'(2));
    f.scope = 1'b1;
  end
  while (st_host_recall - recalls0 < RECALLS) begin
    @(posedge clk);
    if (cycle - t0 > DELAY / 2) sb_fail("the recall record did not fill");
  end
  t_first_take = -1;
  foreach (host_rcl_log_cycle[i]) if (host_rcl_log_cycle[i] >= t0 && t_first_take < 0) t_first_take = host_rcl_log_cycle[i];
  for (int i = 0; i < NA + NB; i++) begin
    w[i] = gpu_write(i < NA ? 0 : 1 + 2 * (i % 2), lines[i], 1'b0, '1, 3'(i < NA ? 1 : 2));
    w[i].scope = 1'b1;
    wait_cycles(20);
  end

  // Allocation holds on the A lines' set from well before the first answer is due
  while (cycle < t_first_take + DELAY - 300) @(posedge clk);
  t_hold = cycle;
  fp2_hold_start(SET, 9000);
  foreach (w[i]) wait_closed(w[i], 4 * DELAY);
  fp2_hot_on = 1'b0;
  @(posedge clk);
  for (int p = 4; p < NUM_PORTS; p++) cp_req_q[p].delete();
  drain();
  host_quiesce();
  host_recall_delay = 0;
  cs_log_on = 1'b0;

  // Records of the waiters, their recalls in order, and the rooms freed
  fp2_hold_windows(SET, t0);
  foreach (lines[i]) begin
    t_full[i] = -1;
    t_decide[i] = -1;
  end
  foreach (cs_log[i]) begin
    cs_rec_t r = cs_log[i];
    if (r.valid && r.src == SRC_HCPL && is_fill.exists(r.line)) rooms.push_back(r.cyc);
    if (!r.sb_valid) continue;
    foreach (lines[k])
      if (r.line == lines[k]) begin
        if (r.sb_reason == WAIT_RCL_FULL && t_full[k] < 0) t_full[k] = r.cyc;
        if (r.sb_reason == WAIT_RECALL && t_decide[k] < 0) begin
          t_decide[k] = r.cyc;
          decisions.push_back(r.cyc);
        end
      end
  end

  // The j-th recall decided uses the j-th room, and the waiters are woken one at
  // a time, so while a B still waits the j-th decision must come within a
  // wake-up of its room or of the decision before it, whether or not the A
  // lines' set is held.
  held_rooms = 0;
  idle = 0;
  for (int j = 0; j < NA + NB && j < rooms.size(); j++) begin
    bit a_waits = 1'b0;
    bit b_waits = 1'b0;
    longint due = (j > 0 && j <= decisions.size() && decisions[j-1] > rooms[j] ? decisions[j-1] : rooms[j]) + FP_WAKE;
    for (int k = 0; k < NA + NB; k++)
      if (t_decide[k] < 0 || t_decide[k] > rooms[j]) begin
        if (k < NA) a_waits = 1'b1;
        else b_waits = 1'b1;
      end
    if (a_waits && fp2_in_hold(rooms[j])) held_rooms++;
    if (b_waits && (j >= decisions.size() || decisions[j] > due)) begin
      idle++;
      $display("held wake-up: room %0d freed at %0d (A lines' set %0s), a B still waiting, recall %0d decided at %0d, due by %0d",
               j + 1, rooms[j], fp2_in_hold(rooms[j]) ? "possibly held" : "not held", j + 1,
               j < decisions.size() ? decisions[j] : -1, due);
    end
  end
  held = fp2_held_cycles(rooms.size() > 0 ? rooms[0] : t_hold, rooms.size() > 0 ? rooms[$] : t_hold);
  $display("held wake-up: %0d hold windows of the A lines' set, %0d of the %0d cycles from the first room to the last in one, %0d rooms freed, %0d of them possibly held while an A waited",
           fp2_hold_first.size(), held, rooms.size() > 0 ? rooms[$] - rooms[0] : 0, rooms.size(), held_rooms);
  foreach (lines[i])
    $display("held wake-up: %s%0d sent back RCL_FULL at %0d and its recall decided at %0d, room %0d freed at %0d",
             i < NA ? "A" : "B", i < NA ? i : i - NA, t_full[i], t_decide[i], i + 1, rooms.size() > i ? rooms[i] : -1);

  // The case was reached: every waiter met the full record, in admission order
  foreach (lines[i])
    if (t_full[i] < 0 || (i > 0 && t_full[i] < t_full[i-1]))
      sb_fail($sformatf("waiter %0d did not wait RCL_FULL in admission order", i));
  if (rooms.size() < NA + NB) sb_fail("fewer rooms freed than waiters");
  if (fp2_hold_first.size() < 10) sb_fail($sformatf("only %0d allocation hold windows", fp2_hold_first.size()));
  if (held_rooms == 0) sb_fail("no room was freed in a hold window of the A lines' set while an A waited");

  // The bounds (interface specification, Send-back reasons)
  if (idle != 0) sb_fail($sformatf("%0d rooms were not taken within %0d cycles while a B waited", idle, FP_WAKE));
  foreach (lines[i]) if (t_decide[i] < 0) sb_fail($sformatf("waiter %0d sent no recall", i));
  restore_partitions();
  mnt_wait_shrink();
endtask

`DSY_TEST("fprog_mnt_rsv_none", t_fprog_mnt_rsv_none())
`DSY_TEST("fprog_rcl_late_waiter", t_fprog_rcl_late_waiter())
`DSY_TEST("fprog_alloc_hold_compl", t_fprog_alloc_hold_compl())
`DSY_TEST("fprog_held_wakeup", t_fprog_held_wakeup())
