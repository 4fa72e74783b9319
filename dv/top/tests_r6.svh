// Review cases of the changed forward-progress rules, included in dsy_top_tests.svh

// Memory R beats by the half that each ARID names: the first cycle each was offered
// (RVALID) and its handshake
bit r6_r_on;
bit r6_r_offered;
bit [41:0] r6_ar_half[256];
longint r6_r_cycle[bit [41:0]];
longint r6_r_offer[bit [41:0]];
longint r6_r_offer_cycle;
longint r6_r_stalls;
longint r6_r_wait_max;
int r6_r_count;

always @(posedge clk)
  if (!in_reset) begin
    if (m_arvalid && m_arready) r6_ar_half[m_arid] = m_araddr[47:6];
    if (r6_r_on && m_rvalid) begin
      if (!r6_r_offered) r6_r_offer_cycle = cycle;
      r6_r_offered = !m_rready;
      if (m_rready) begin
        r6_r_cycle[r6_ar_half[m_rid]] = cycle;
        r6_r_offer[r6_ar_half[m_rid]] = r6_r_offer_cycle;
        if (cycle - r6_r_offer_cycle > r6_r_wait_max) r6_r_wait_max = cycle - r6_r_offer_cycle;
        r6_r_count++;
      end else r6_r_stalls++;
    end else r6_r_offered = 1'b0;
  end

// Commit records of one line and source since a cycle
function automatic longint r6_first_record(bit [3:0] src, bit [40:0] line, longint since, bit sent_back,
                                           bit [3:0] reason);
  foreach (cs_log[i]) begin
    cs_rec_t r = cs_log[i];
    if (r.cyc < since || r.src != src || r.line != line) continue;
    if (sent_back ? (r.sb_valid && r.sb_reason == reason) : r.valid) return r.cyc;
  end
  return -1;
endfunction

// The MSHR file answers its waiting reads one per cycle. Eight ports each read
// the same 128 absent lines, four reads to each half, and memory holds every
// fetch until the reads have joined their misses. The host holds the first line
// (Z) dirty and evicts it, so the DirtyEvict waits for Z's MSHR. Memory then
// returns the other fetches back to back and Z's last. R must not wait for the
// answers, so most reads still wait when Z's data arrive, and Z's halves are
// checked against the free bound counted from the cycle memory offered the data.
task automatic t_r6_4_answer_backlog();
  localparam int LINES = 128;
  localparam int READS = 8;
  localparam int PER_HALF = 4;
  localparam longint LIMIT = 60000;
  localparam longint QUIET = 300;
  // Response acceptance and Memory port figures of the interface specification
  localparam longint FREE_SLACK = 512;
  localparam longint R_WAIT = 128;
  bit [40:0] lines[$];
  bit [40:0] z;
  dsy_req reads[$];
  longint t0, t_quiet, t_release, t_z, arrival, offered, joined, bound, bound_offer, worst_lag, first_r;
  longint half_rec[2];
  int backlog, worst_line, ar_base, ar_held, z_fetches, r_base, sent_back, with_room, prev_ar, prev_log;
  if (NUM_PORTS < 8 || NUM_PARTS < 2 || NUM_MSHRS < LINES) sb_fail("the case needs eight ports, two partitions and 128 MSHRs");
  mnt_setup(1);
  max_cycles = cycle + LIMIT;

  // Partition 1 may use every MSHR and most of the queue
  reg_write(reg_part(1, 2), {8'b0, 8'd2, 8'(NUM_MSHRS), 8'd96});

  // Z is held dirty by the host and absent from the slice
  z = hline(1900, 0);
  host_cmd(HCMD_RU, z);
  host_cmd(HCMD_STORE, z);
  host_quiesce();
  drain();
  mnt_command(MNT_CLEAN_INVAL, MNT_RANGE, 0, '0, {z, 7'b0}, 1);
  mnt_wait();
  lines.push_back(z);
  for (int i = 1; i < LINES; i++) begin
    bit [47:0] a = line_addr(9100, i);
    lines.push_back(a[47:7]);
  end

  // Every fetch is held until the reads have joined their misses and nothing moves
  mem_reorder = 0;
  mem_latency = 20;
  foreach (lines[i]) begin
    mem_r_hold[{lines[i], 1'b0}] = 1'b1;
    mem_r_hold[{lines[i], 1'b1}] = 1'b1;
  end
  fp_log_start();
  r6_r_cycle.delete();
  r6_r_offer.delete();
  r6_r_offered = 1'b0;
  r6_r_stalls = 0;
  r6_r_wait_max = 0;
  r6_r_count = 0;
  r6_r_on = 1'b1;
  cp_max_outstanding = 128;
  ar_base = mem_ar_count;
  foreach (lines[i])
    for (int p = 0; p < READS; p++) reads.push_back(gpu_read(p, lines[i], 1'(p % 2), 1'b0, 3'(1)));
  t0 = cycle;
  t_quiet = cycle;
  prev_ar = mem_ar_count;
  prev_log = cs_log.size();
  while (cycle - t_quiet < QUIET) begin
    @(posedge clk);
    if (mem_ar_count != prev_ar || cs_log.size() != prev_log) t_quiet = cycle;
    prev_ar = mem_ar_count;
    prev_log = cs_log.size();
    if (cycle - t0 > 20000) sb_fail("reads still moving 20,000 cycles after they were queued");
  end
  ar_held = mem_ar_count - ar_base;

  // The DirtyEvict of Z waits for Z's MSHR
  host_cmd(HCMD_EVICT, z);
  t0 = cycle;
  while (r6_first_record(SRC_HCPL, z, t0, 1'b1, WAIT_MSHR) < 0) begin
    @(posedge clk);
    if (cycle - t0 > 2000) sb_fail("the DirtyEvict of Z was not sent back for its MSHR");
  end

  // Memory returns the other fetches back to back, then Z's
  wait_cycles(4);
  z_fetches = 0;
  foreach (mem_ar_log_half[i]) if (mem_ar_log_half[i][41:1] == z) z_fetches++;
  t_release = cycle;
  r_base = r6_r_count;
  for (int i = 1; i < LINES; i++) begin
    mem_r_hold.delete({lines[i], 1'b0});
    mem_r_hold.delete({lines[i], 1'b1});
  end
  while (r6_r_count - r_base < ar_held - z_fetches && cycle - t_release < 2000) @(posedge clk);
  t_z = cycle;
  mem_r_hold.delete();
  drain(LIMIT / 2);
  host_quiesce();
  r6_r_on = 1'b0;
  cs_log_on = 1'b0;
  mem_reorder = 1;
  mem_latency = 200;

  // Z's records, and the data and reads of the MSHR that the first half waited for
  half_rec[0] = -1;
  half_rec[1] = -1;
  foreach (cs_log[i])
    if (cs_log[i].valid && cs_log[i].src == SRC_HCPL && cs_log[i].line == z && cs_log[i].outcome == CS_WRITE &&
        half_rec[cs_log[i].half] < 0)
      half_rec[cs_log[i].half] = cs_log[i].cyc;
  arrival = -1;
  offered = -1;
  for (int h = 0; h < 2; h++)
    if (r6_r_cycle.exists({z, 1'(h)}) && r6_r_cycle[{z, 1'(h)}] > arrival &&
        (half_rec[0] < 0 || r6_r_cycle[{z, 1'(h)}] < half_rec[0])) begin
      arrival = r6_r_cycle[{z, 1'(h)}];
      offered = r6_r_offer[{z, 1'(h)}];
    end
  joined = 0;
  foreach (reads[i])
    if (reads[i].chunks[0].line == z && reads[i].chunks[0].outcome == CS_MISS &&
        reads[i].chunks[0].commit_cycle > joined && reads[i].chunks[0].commit_cycle < t_release)
      joined = reads[i].chunks[0].commit_cycle;

  // Reads waiting at Z's arrival. A read counts from its commit until its first
  // response beat, which can only add the few reads whose answers are on their
  // way to the port.
  backlog = 0;
  foreach (reads[i])
    if (reads[i].chunks[0].outcome == CS_MISS && reads[i].chunks[0].commit_cycle <= arrival &&
        (!reads[i].closed || reads[i].t_first_rsp > arrival))
      backlog++;

  // Reads sent back MSHR while fewer than four reads of their half waited in the miss
  sent_back = 0;
  with_room = 0;
  foreach (cs_log[i])
    if (cs_log[i].sb_valid && cs_log[i].sb_reason == WAIT_MSHR && int'(cs_log[i].src) < READS &&
        cs_log[i].cyc < t_release) begin
      int waiting = 0;
      sent_back++;
      foreach (reads[k])
        if (reads[k].chunks[0].line == cs_log[i].line && reads[k].chunks[0].half == cs_log[i].half &&
            reads[k].chunks[0].outcome == CS_MISS && reads[k].chunks[0].commit_cycle < cs_log[i].cyc &&
            reads[k].t_first_rsp > cs_log[i].cyc)
          waiting++;
      if (waiting < PER_HALF) begin
        with_room++;
        if (with_room <= 2)
          $display("answer backlog: read of line %h half %0d from port %0d sent back MSHR at %0d with %0d reads of its half waiting",
                   cs_log[i].line, cs_log[i].half, cs_log[i].src, cs_log[i].cyc, waiting);
      end
    end

  // Each line's last answer against its own data
  worst_lag = 0;
  worst_line = -1;
  first_r = -1;
  foreach (lines[i]) begin
    longint a = -1;
    longint last = 0;
    for (int h = 0; h < 2; h++)
      if (r6_r_cycle.exists({lines[i], 1'(h)})) begin
        if (r6_r_cycle[{lines[i], 1'(h)}] > a) a = r6_r_cycle[{lines[i], 1'(h)}];
        if (first_r < 0 || r6_r_cycle[{lines[i], 1'(h)}] < first_r) first_r = r6_r_cycle[{lines[i], 1'(h)}];
      end
    for (int p = 0; p < READS; p++)
      if (reads[READS * i + p].t_first_rsp + 1 > last) last = reads[READS * i + p].t_first_rsp + 1;
    if (a >= 0 && last - a > worst_lag) begin
      worst_lag = last - a;
      worst_line = i;
    end
  end

  // T_RSP is zero, because every client takes its responses at once. The first bound
  // runs from the R handshake, the second from RVALID with the longest R wait added.
  bound = (arrival > joined ? arrival : joined) + FREE_SLACK + backlog;
  bound_offer = (offered + R_WAIT > joined ? offered + R_WAIT : joined) + FREE_SLACK + backlog;
  $display("answer backlog: %0d fetches sent before the release, %0d read send-backs for an MSHR (%0d with room in their half)",
           ar_held, sent_back, with_room);
  $display("answer backlog: R released at %0d, first R at %0d, Z's released at %0d, Z's data at %0d, last read of Z joined at %0d, %0d reads waiting then",
           t_release, first_r, t_z, arrival, joined, backlog);
  $display("answer backlog: Z's halves recorded at %0d and %0d, bound %0d (%0d cycles after the data), %0d from RVALID at %0d",
           half_rec[0], half_rec[1], bound, bound - arrival, bound_offer, offered);
  $display("answer backlog: %0d R cycles not taken, longest R wait %0d cycles (bound %0d)", r6_r_stalls,
           r6_r_wait_max, R_WAIT);
  $display("answer backlog: longest from a line's data to its last answer %0d cycles (line %0d of %0d)", worst_lag,
           worst_line, LINES);

  // The stress was reached
  if (with_room != 0)
    sb_fail($sformatf("%0d reads were sent back MSHR while fewer than %0d reads of their half waited in the miss",
                      with_room, PER_HALF));
  if (ar_held != 2 * LINES) sb_fail($sformatf("%0d of %0d fetches were sent before the release", ar_held, 2 * LINES));
  if (arrival < 0) sb_fail("Z's fetches were not seen on R");
  if (backlog < 512) sb_fail($sformatf("only %0d reads waited when Z's data arrived", backlog));

  // The bounds, from the R handshake and end to end from RVALID
  if (r6_r_wait_max > R_WAIT) sb_fail($sformatf("a read beat waited %0d cycles for RREADY", r6_r_wait_max));
  if (half_rec[0] < 0 || half_rec[1] < 0) sb_fail("a half of Z's DirtyEvict did not commit");
  else if (half_rec[0] > bound || half_rec[1] > bound)
    sb_fail($sformatf("Z's halves recorded %0d and %0d cycles after its data, bound %0d", half_rec[0] - arrival,
                      half_rec[1] - arrival, bound - arrival));
  else if (half_rec[0] > bound_offer || half_rec[1] > bound_offer)
    sb_fail($sformatf("Z's halves recorded %0d and %0d cycles after RVALID, bound %0d", half_rec[0] - offered,
                      half_rec[1] - offered, bound_offer - offered));

  // The host's data read back
  reads[0] = gpu_read(0, z, 1'b0, 1'b0, 3'(2));
  reads[1] = gpu_read(1, z, 1'b1, 1'b0, 3'(2));
  drain();
  restore_partitions();
endtask

// Records of one set step from a cycle on
function automatic void r6_step_records(int set, longint since, ref cs_rec_t recs[$]);
  recs.delete();
  foreach (cs_log[i])
    if (cs_log[i].src == 4'(SRC_MAINT_TB) && int'(cs_log[i].line) % SETS == set && cs_log[i].cyc >= since &&
        (cs_log[i].valid || cs_log[i].sb_valid))
      recs.push_back(cs_log[i]);
endfunction

// A set step that holds the reservation acts on the way it was charged for.
// In set X, way 2 holds a dirty partition 1 line, and ways 0 and 1 hold lines
// of partitions 3 and 2 with a partly written sector whose missing bytes are
// being fetched. Partitions 1 to 3 each own one of these ways and have a
// write-back quota of 1, which their clients keep busy with dirty evictions
// while memory takes W slowly. A whole-cache clean runs at MNT_INTERVAL 16. The
// fetch of way 1 returns once the step of X has been sent back WBB_RES, and the
// fetch of way 0 once the step has a second record.
task automatic t_r6_1_rsv_lower_way();
  localparam int INTERVAL = 16;
  localparam int SET_X = 20;
  localparam int RSV_MAX = 2;
  localparam longint LIMIT = 30000;
  bit [47:0] line_of_way[3];
  cs_rec_t recs[$];
  dsy_req reads[2];
  longint t0, t_first, t_second, t_done;
  int written, ar_base, rsv_records, rsv_worst, rsv_count;
  bit holding;
  if (NUM_PARTS < 4 || NUM_PORTS < 8 || NUM_WAYS < 4) sb_fail("the case needs four partitions, eight ports and four ways");
  mnt_setup(INTERVAL);
  max_cycles = cycle + 3 * LIMIT;

  // Partitions 3, 2 and 1 own ways 0, 1 and 2, each with one write-back entry
  for (int p = 1; p <= 3; p++) begin
    set_ways(p, 16'(1 << (3 - p)));
    reg_write(reg_part(p, 2), {8'b0, 8'd1, 8'(NUM_MSHRS / NUM_PARTS), 8'd24});
  end
  mnt_wait_shrink();

  // Way 2 dirty, ways 0 and 1 partly written, then their reads of the missing bytes
  for (int w = 0; w < 3; w++) line_of_way[w] = line_addr(8900 + w, SET_X);
  mnt_write_line(5, line_of_way[2], 1);
  cp_write(6, line_of_way[1], 1'b1, 64'hff, 3'(2));
  cp_write(7, line_of_way[0], 1'b1, 64'hff, 3'(3));
  drain();
  mem_r_hold[line_of_way[1][47:6]] = 1'b1;
  mem_r_hold[line_of_way[0][47:6]] = 1'b1;
  ar_base = mem_ar_count;
  cp_read(6, line_of_way[1], 1'b1, '1, 3'(2));
  reads[1] = last_req;
  cp_read(7, line_of_way[0], 1'b1, '1, 3'(3));
  reads[0] = last_req;
  t0 = cycle;
  while (mem_ar_count - ar_base < 2 || pending_chunks() != 0) begin
    @(posedge clk);
    if (cycle - t0 > 2000) sb_fail("the reads of ways 0 and 1 did not fetch");
  end

  // Evictions of partitions 1, 2 and 3 elsewhere, with memory W slow
  fp_log_start();
  fp_evict_on = 1'b1;
  fp_evict_writes = 0;
  fp_evict_feed(0, 1, 400, 4);
  fp_evict_feed(1, 1, 400, 4);
  fp_evict_feed(2, 2, 410, 4);
  fp_evict_feed(3, 3, 420, 4);
  wait_cycles(200);
  mem_ready_pct = 3;
  wait_cycles(200);
  mnt_command(MNT_CLEAN, MNT_ALL);

  // Release the fetch of way 1 at the first WBB_RES of the step, and of way 0 at its next record
  t0 = cycle;
  t_first = -1;
  t_second = -1;
  while (t_second < 0 && cycle - t0 < LIMIT) begin
    @(posedge clk);
    r6_step_records(SET_X, mnt_accept, recs);
    if (t_first < 0) begin
      foreach (recs[i])
        if (recs[i].sb_valid && recs[i].sb_reason == WAIT_WBB_RES && t_first < 0) t_first = recs[i].cyc;
      if (t_first >= 0) mem_r_hold.delete(line_of_way[1][47:6]);
    end else
      foreach (recs[i]) if (recs[i].cyc > t_first && t_second < 0) t_second = recs[i].cyc;
  end
  mem_r_hold.delete();

  // Every line of X written back
  t0 = cycle;
  do begin
    wait_cycles(16);
    written = 0;
    foreach (line_of_way[w]) if (hang_wb_records(line_of_way[w][47:7], mnt_accept) != 0) written++;
  end while (written < 3 && cycle - t0 < LIMIT);
  t_done = cycle;
  mem_ready_pct = 100;
  fp_evict_stop();
  reg_write(REG_MNT_INTERVAL, 32'd1);
  mnt_wait();
  cs_log_on = 1'b0;

  // WBB_RES records of each reservation of the step
  r6_step_records(SET_X, mnt_accept, recs);
  holding = 1'b0;
  rsv_records = 0;
  rsv_worst = 0;
  rsv_count = 0;
  foreach (recs[i]) begin
    bit wbb = recs[i].sb_valid && recs[i].sb_reason == WAIT_WBB_RES;
    $display("set step of X: %0d %s line %h mask %h", recs[i].cyc,
             recs[i].valid ? "commit" : $sformatf("sent back %0d", recs[i].sb_reason), recs[i].line, recs[i].mask);
    if (wbb) begin
      if (!holding) rsv_count++;
      holding = 1'b1;
      rsv_records++;
      if (rsv_records > rsv_worst) rsv_worst = rsv_records;
    end
    if (recs[i].valid || (recs[i].sb_valid && (recs[i].sb_reason == WAIT_WAY || recs[i].sb_reason == WAIT_MSHR))) begin
      holding = 1'b0;
      rsv_records = 0;
    end
  end
  $display("lower way: %0d partition writes, first WBB_RES of X at %0d, next record at %0d, %0d of 3 lines written back by %0d, %0d reservations, at most %0d WBB_RES records in one (bound %0d)",
           fp_evict_writes, t_first, t_second, written, t_done, rsv_count, rsv_worst, RSV_MAX);

  // The stress was reached
  if (t_first < 0) sb_fail("the step of X was not sent back WBB_RES");
  if (t_second < 0) sb_fail("the step of X had no record after its first WBB_RES");
  if (reads[0].closed && reads[0].t_first_rsp < t_first)
    sb_fail("way 0's fetch was answered before the step of X waited");

  // The bounds
  if (written != 3) sb_fail($sformatf("%0d of the 3 lines of X were written back", written));
  if (rsv_worst > RSV_MAX)
    sb_fail($sformatf("a reservation of the step of X saw %0d WBB_RES records, at most %0d allowed", rsv_worst, RSV_MAX));
  restore_partitions();
  mnt_wait_shrink();
endtask

// Cycles in which the buffer gets room back, read as the last W handshake of a
// write (its entry frees when that beat enters the W queue, up to four beats
// earlier), or a B while the table of writes awaiting B is full. This round fills one of the two,
// so we take the events of that one.
function automatic longint r6_room_after(longint after, bit by_b, int skip);
  if (by_b) begin
    foreach (mem_b_log_cycle[k])
      if (mem_b_log_cycle[k] > after) begin
        if (skip == 0) return mem_b_log_cycle[k];
        skip--;
      end
  end else begin
    foreach (mem_w_log[k])
      if (mem_w_log[k].last && mem_w_log[k].cyc > after) begin
        if (skip == 0) return mem_w_log[k].cyc;
        skip--;
      end
  end
  return -1;
endfunction

// First record of one source and set after a cycle, and whether it is WBB_RES
function automatic longint r6_next_record(bit [3:0] src, int set, longint after, output bit wbb);
  wbb = 1'b0;
  foreach (cs_log[i])
    if (cs_log[i].src == src && int'(cs_log[i].line) % SETS == set && cs_log[i].cyc > after &&
        (cs_log[i].valid || cs_log[i].sb_valid)) begin
      wbb = cs_log[i].sb_valid && cs_log[i].sb_reason == WAIT_WBB_RES;
      return cs_log[i].cyc;
    end
  return -1;
endfunction

// A waiter whose own partition holds no write, in a full buffer or table.
// Partition 1 has a write-back quota of 16 and partition 2 of 2, so the quotas
// add up to more than the 16 entries. Partition 1 evicts dirty lines until the
// buffer is full (first round, memory W slow) or the table of writes awaiting B
// is (second round, B slow). A line clean of a dirty partition 2 line, and then
// a DirtyEvict of a line that is not cached, meet the full buffer or table.
task automatic t_r6_3_rsv_full_buffer();
  localparam int INTERVAL = 2;
  localparam int STREAM_PORTS = 4;
  localparam longint LIMIT = 30000;
  localparam longint WAIT_MAX = 8000;
  bit [47:0] p_line[2];
  bit [40:0] h_line[2];
  longint limit_step;
  if (NUM_PARTS < 3 || NUM_PORTS < STREAM_PORTS + 1) sb_fail("the case needs three partitions and five ports");
  mnt_setup(INTERVAL);
  max_cycles = cycle + 2 * LIMIT;
  limit_step = 2 * INTERVAL + 24;

  // Quotas above the buffer's 16 entries, and partition 1 evicts in two ways
  set_ways(1, 16'h0003);
  mnt_wait_shrink();
  reg_write(reg_part(1, 2), {8'b0, 8'd16, 8'(NUM_MSHRS / NUM_PARTS), 8'd32});
  reg_write(reg_part(2, 2), {8'b0, 8'd2, 8'(NUM_MSHRS / NUM_PARTS), 8'd16});

  // One dirty partition 2 line and one host line, dirty and not cached, for each round
  for (int round = 0; round < 2; round++) begin
    p_line[round] = line_addr(8800 + round, 60 + round);
    mnt_write_line(STREAM_PORTS, p_line[round], 2);
    h_line[round] = hline(1700 + round, 0);
    host_cmd(HCMD_RU, h_line[round]);
    host_cmd(HCMD_STORE, h_line[round]);
  end
  host_quiesce();
  drain();
  for (int round = 0; round < 2; round++) begin
    mnt_command(MNT_CLEAN_INVAL, MNT_RANGE, 0, '0, {h_line[round], 7'b0}, 1);
    mnt_wait();
  end

  for (int round = 0; round < 2; round++) begin
    bit by_b = round == 1;
    string what = by_b ? "table" : "buffer";
    int step_set = int'(p_line[round][47:7]) % SETS;
    int half_set = int'(h_line[round]) % SETS;
    longint t0, t_step, t_half, f_step, f_half, r_step, r_half, t_end;
    bit wbb_step, wbb_half, done, committed;
    bit [31:0] st;
    int scan;

    // Partition 1 fills the buffer or the table
    if (by_b) begin
      mem_b_delay_min = 1500;
      mem_b_delay_max = 1500;
    end else mem_ready_pct = 4;
    fp_log_start();
    fp_evict_on = 1'b1;
    fp_evict_writes = 0;
    for (int p = 0; p < STREAM_PORTS; p++) fp_evict_feed(p, 1, 400, 8);
    wait_cycles(by_b ? 800 : 1500);

    // The clean step, and once it has waited, the DirtyEvict
    mnt_command(MNT_CLEAN, MNT_RANGE, 0, '0, p_line[round], 1);
    t0 = cycle;
    t_step = -1;
    committed = 1'b0;
    scan = 0;
    while (t_step < 0 && !committed && cycle - t0 < 400) begin
      @(posedge clk);
      for (; scan < cs_log.size(); scan++)
        if (cs_log[scan].src == 4'(SRC_MAINT_TB) && cs_log[scan].line == p_line[round][47:7] &&
            cs_log[scan].cyc >= t0) begin
          if (cs_log[scan].sb_valid && cs_log[scan].sb_reason == WAIT_WBB_RES) t_step = cs_log[scan].cyc;
          if (cs_log[scan].valid) committed = 1'b1;
        end
    end
    host_cmd(HCMD_EVICT, h_line[round]);
    t0 = cycle;
    t_half = -1;
    while (t_half < 0 && cycle - t0 < 400) begin
      @(posedge clk);
      t_half = r6_first_record(SRC_HCPL, h_line[round], t0, 1'b1, WAIT_WBB_RES);
      if (r6_first_record(SRC_HCPL, h_line[round], t0, 1'b0, 0) >= 0) break;
    end

    // Both are left to finish while partition 1 keeps writing, then the stream stops
    wait_cycles(by_b ? 4000 : 2000);
    mem_ready_pct = 100;
    mem_b_delay_min = 1;
    mem_b_delay_max = 8;
    t0 = cycle;
    fp_evict_stop();
    do begin
      wait_cycles(16);
      reg_read(REG_MNT_STATUS, st);
      done = (st & MNT_DONE) != 0;
    end while (!done && cycle - t0 < WAIT_MAX);
    t_end = cycle;
    host_quiesce();
    if (done) mnt_wait();
    cs_log_on = 1'b0;

    // Room for the older waiter first, then for the younger
    f_step = t_step >= 0 ? r6_room_after(t_step, by_b, 0) : -1;
    f_half = -1;
    if (t_half >= 0) f_half = r6_room_after(t_half, by_b, (t_step >= 0 && f_step > t_half) ? 1 : 0);
    r_step = f_step >= 0 ? r6_next_record(4'(SRC_MAINT_TB), step_set, f_step + FP_ISSUE_TO_RECORD, wbb_step) : -1;
    r_half = f_half >= 0 ? r6_next_record(SRC_HCPL, half_set, f_half, wbb_half) : -1;
    $display("full %s: %0d partition 1 writes, step sent back WBB_RES at %0d, room at %0d, next record at %0d%0s (bound %0d)",
             what, fp_evict_writes, t_step, f_step, r_step, wbb_step ? " WBB_RES again" : "", limit_step);
    $display("full %s: DirtyEvict half sent back WBB_RES at %0d, room at %0d, next record at %0d%0s (bound %0d), clean %0s %0d cycles after the stream stopped",
             what, t_half, f_half, r_half, wbb_half ? " WBB_RES again" : "", FP_RECORD,
             done ? "done" : "still running", t_end - t0);

    // The stress was reached in the buffer round
    if (!by_b && t_step < 0) sb_fail("full buffer: the clean step was not sent back WBB_RES");
    if (!by_b && t_half < 0) sb_fail("full buffer: the DirtyEvict half was not sent back WBB_RES");

    // The bounds
    if (t_step >= 0 && (r_step < 0 || wbb_step || r_step > f_step + limit_step))
      sb_fail($sformatf("full %s: the step's next record came %0d cycles after room at %0d%0s, bound %0d", what,
                        r_step - f_step, f_step, wbb_step ? " and was WBB_RES" : "", limit_step));
    if (t_half >= 0 && (r_half < 0 || wbb_half || r_half > f_half + FP_RECORD))
      sb_fail($sformatf("full %s: the half's next record came %0d cycles after room at %0d%0s, bound %0d", what,
                        r_half - f_half, f_half, wbb_half ? " and was WBB_RES" : "", FP_RECORD));
    if (!done) sb_fail($sformatf("full %s: the clean was not done %0d cycles after the stream stopped", what, WAIT_MAX));
  end
  restore_partitions();
  mnt_wait_shrink();
endtask

// Host requests taken at the port
bit r6_req_on;
longint r6_req_cycle[$];
bit [40:0] r6_req_line[$];

always @(posedge clk)
  if (!in_reset && r6_req_on && ho_req_valid && ho_req_ready) begin
    r6_req_cycle.push_back(cycle);
    r6_req_line.push_back(ho_req_addr[47:7]);
  end

bit r6_miss_on;
int r6_miss_count;

// Partition 0 misses in one cache set, one read at a time, each to a new line.
// Each read waits for the one before, so that the reads that wait for the way
// do not fill partition 0's queue quota, which the host's requests share.
task automatic r6_miss_feed(int port, int set);
  fork
    begin
      dsy_req r;
      while (r6_miss_on) begin
        cp_read(port, line_addr(9300 + r6_miss_count, set), 1'b1, '1, 3'(0));
        r = last_req;
        r6_miss_count++;
        while (!r.closed) @(posedge clk);
      end
    end
  join_none
endtask

// A host request keeps the directory entry that its recall freed. Directory set
// D holds eight lines that the host holds shared. The host asks for A, which is
// not cached, and answers every recall after 1,000 cycles. During every fetch of
// A it asks for another line of D that is cached, while partition 0, which has
// one way in A's cache set, keeps missing in that set.
task automatic t_r6_5_dir_entry_steal();
  localparam int DSET = 1500;
  localparam int DELAY = 1000;
  localparam int STEALS = 4;
  localparam int RECALLS_MAX = 2;
  localparam longint LIMIT = 6 * (DELAY + 1000);
  int host_src = NUM_PORTS + 2;
  bit [15:0] all = 16'((32'h1 << NUM_WAYS) - 1);
  bit [40:0] a;
  bit [40:0] steal[$];
  longint t0, t_grant, t_fetch;
  int set, ar_seen, fetches, steals_sent, recalls, stolen;
  if (NUM_PARTS < 2 || NUM_PORTS < 2) sb_fail("the case needs two partitions and two ports");
  host_case_file("host_entry_steal_at_fetch", 8);
  mnt_setup(1);
  max_cycles = cycle + 4 * LIMIT;
  a = hline(DSET, 8);
  set = int'(a) % SETS;

  // Partition 0 has way 0 of every set, partition 1 the others
  set_ways(0, 16'h0001);
  set_ways(1, all & ~16'h0001);
  mnt_wait_shrink();

  // The lines the host will ask for during A's fetches, cached and fully valid
  for (int k = 0; k < STEALS; k++) begin
    steal.push_back(hline(DSET, 9 + k));
    mnt_write_line(1, {steal[k], 7'b0}, 1);
  end
  drain();

  // D full of lines held shared, every grant acknowledged
  for (int k = 0; k < DIR_WAYS; k++) host_cmd(HCMD_RS, hline(DSET, k));
  host_quiesce();
  drain();

  // Partition 0's misses in A's cache set, then the request of A
  fp_log_start();
  host_recall_delay = DELAY;
  r6_miss_on = 1'b1;
  r6_miss_count = 0;
  r6_miss_feed(0, set);
  wait_cycles(300);
  t0 = cycle;
  ar_seen = mem_ar_log_half.size();
  r6_req_cycle.delete();
  r6_req_line.delete();
  r6_req_on = 1'b1;
  host_cmd(HCMD_RS, a);

  // A new line of D asked for during each fetch of A
  fetches = 0;
  steals_sent = 0;
  t_grant = -1;
  while (t_grant < 0 && cycle - t0 < LIMIT) begin
    @(posedge clk);
    while (ar_seen < mem_ar_log_half.size()) begin
      if (mem_ar_log_half[ar_seen] == {a, 1'b0}) begin
        fetches++;
        if (steals_sent < STEALS) begin
          host_cmd(HCMD_RS, steal[steals_sent]);
          steals_sent++;
        end
      end
      ar_seen++;
    end
    t_grant = host_first_grant(a, t0);
  end
  r6_miss_on = 1'b0;
  wait_cycles(2);
  host_recall_delay = 0;
  drain();
  host_quiesce();
  cs_log_on = 1'b0;

  r6_req_on = 1'b0;

  // Records of A's request, and the recalls of the set
  foreach (r6_req_line[i])
    $display("directory entry: %0d request of %0s taken at the port", r6_req_cycle[i],
             r6_req_line[i] == a ? "A" : "another line");
  t_fetch = -1;
  stolen = 0;
  recalls = 0;
  foreach (cs_log[i])
    if (int'(cs_log[i].src) == host_src && dir_set_of(cs_log[i].line) == DSET && cs_log[i].cyc >= t0) begin
      $display("directory entry: %0d request of %0s %0s", cs_log[i].cyc, cs_log[i].line == a ? "A" : "another line",
               cs_log[i].valid ? "granted" : $sformatf("sent back %0d", cs_log[i].sb_reason));
      if (cs_log[i].line == a && cs_log[i].sb_valid && cs_log[i].sb_reason == WAIT_RECALL) recalls++;
      if (cs_log[i].line == a && cs_log[i].sb_valid && cs_log[i].sb_reason == WAIT_MSHR && t_fetch < 0)
        t_fetch = cs_log[i].cyc;
      if (cs_log[i].line != a && cs_log[i].valid && t_fetch >= 0 && (t_grant < 0 || cs_log[i].cyc < t_grant))
        stolen++;
    end
  foreach (host_rcl_log_line[i])
    if (host_rcl_log_cycle[i] >= t0 && dir_set_of(host_rcl_log_line[i]) == DSET)
      $display("directory entry: %0d recall of line %h taken by the host", host_rcl_log_cycle[i], host_rcl_log_line[i]);
  foreach (mem_ar_log_half[i])
    if (mem_ar_log_cycle[i] >= t0 && mem_ar_log_half[i][41:1] == a)
      $display("directory entry: %0d fetch of A half %0d", mem_ar_log_cycle[i], mem_ar_log_half[i][0]);
  $display("directory entry: A %0s after %0d cycles, %0d fetches of A, %0d other lines asked for during them and %0d granted between A's first fetch and its grant, %0d RECALL records of A's request, %0d partition 0 misses in its set",
           t_grant >= 0 ? "granted" : "not granted", (t_grant >= 0 ? t_grant : cycle) - t0, fetches, steals_sent,
           stolen, recalls, r6_miss_count);

  // The stress was reached
  if (fetches == 0) sb_fail("A was never fetched");
  if (steals_sent == 0) sb_fail("no other line of D was asked for during a fetch of A");

  // The bound
  if (t_grant < 0) sb_fail($sformatf("A was not granted within %0d cycles", LIMIT));
  if (recalls > RECALLS_MAX)
    sb_fail($sformatf("A's request was sent back RECALL %0d times, at most %0d allowed", recalls, RECALLS_MAX));
  restore_partitions();
  mnt_wait_shrink();
endtask

// Way of the good pending entry of a line, or -1. A pending entry has GPEND set,
// state none and no recall.
function automatic int r6_pending_way(bit [40:0] line);
  for (int w = 0; w < DIR_WAYS; w++) begin
    bit [35:0] e = dir_entry(w, dir_set_of(line));
    if (!(^e) && e[32] && e[31:30] == 2'd0 && !e[33] && e[29:0] == line[40:11]) return w;
  end
  return -1;
endfunction

task automatic r6_wait_pending(bit [40:0] line, output int way);
  longint t0 = cycle;
  do begin
    @(posedge clk);
    way = r6_pending_way(line);
    if (cycle - t0 > 2000) host_fail(line, "no pending directory entry taken at the fetch");
  end while (way < 0);
endtask

// RECALL records of the host request of a line since a cycle
function automatic int r6_req_recalls(bit [40:0] line, longint since);
  int n = 0;
  foreach (cs_log[i])
    if (int'(cs_log[i].src) == NUM_PORTS + 2 && cs_log[i].line == line && cs_log[i].cyc >= since &&
        cs_log[i].sb_valid && cs_log[i].sb_reason == WAIT_RECALL)
      n++;
  return n;
endfunction

function automatic int r6_fetches(bit [40:0] line, longint since);
  int n = 0;
  foreach (mem_ar_log_half[i]) if (mem_ar_log_cycle[i] >= since && mem_ar_log_half[i] == {line, 1'b0}) n++;
  return n;
endfunction

// A directory set falls in one cache set. Where that cache set has fewer ways
// than the lines that a round keeps cached (the small build), the lines that the
// host holds are dropped from the cache with a clean-invalidate each, which
// sends no recall and leaves the directory as it is.
task automatic r6_drop_held(bit [40:0] lines[$], int round_lines);
  if (NUM_WAYS >= round_lines) return;
  foreach (lines[i]) begin
    mnt_command(MNT_CLEAN_INVAL, MNT_RANGE, 0, '0, {lines[i], 7'b0}, 1);
    mnt_wait();
  end
endtask

// The pending entry of a host request that fetches its line, met by another
// request of its full directory set, by a clean-invalidate of the line before
// the grant, and by a parity error that the request itself or a GPU write of
// another line meets first. Set D of each round holds seven lines that the host
// holds shared and A's pending entry, and memory answers in 1,500 cycles so that
// each step happens while A's fetch is in flight.
task automatic t_r6_5_pending_entry();
  localparam int LATENCY = 1500;
  localparam bit [11:0] REG_ERR_ADDR_LO = 12'h040;
  localparam bit [11:0] REG_ERR_ADDR_HI = 12'h044;
  int flip_bits[2] = '{3, 32};
  mnt_setup(1);
  max_cycles = cycle + 200000;
  host_dir_evicts_exp = -1;
  reg_write(REG_ERR_CTRL, 32'h1);
  fp_log_start();

  for (int round = 0; round < 3; round++) begin
    int dset = 1530 + round;
    bit [40:0] a = hline(dset, 8);
    bit [40:0] b = hline(dset, 9);
    bit [40:0] e = hline(dset, 10);
    bit [40:0] held[$];
    bit [40:0] buffered[$];
    bit [31:0] uncorr0, uncorr, info, addr_lo, addr_hi;
    longint t0, t_grant;
    int way, way_after, recalls_a, fetches;
    bit shared;

    // Seven lines of D held shared, B and four lines of other sets cached
    for (int k = 0; k < DIR_WAYS - 1; k++) begin
      held.push_back(hline(dset, k));
      host_cmd(HCMD_RS, held[k]);
    end
    mnt_write_line(0, {b, 7'b0}, 0);
    for (int k = 0; k < 4; k++) begin
      buffered.push_back(hline(1540 + 4 * round + k, 0));
      mnt_write_line(1 % NUM_PORTS, {buffered[k], 7'b0}, 0);
    end
    drain();
    host_quiesce();
    r6_drop_held(held, DIR_WAYS + 2);
    reg_read(REG_ERR_UNCORR, uncorr0);

    // A's request takes the last entry of D as pending at its fetch
    mem_latency = LATENCY;
    t0 = cycle;
    if (round > 0) host_parity_lines[a] = 1'b1;
    host_cmd(HCMD_RS, a);
    r6_wait_pending(a, way);
    $display("pending entry round %0d: A's entry taken as pending in way %0d at %0d", round, way, cycle);

    case (round)
      0: begin
        // B finds D full and recalls one of the seven, never A's entry
        host_cmd(HCMD_RS, b);
        host_wait(b, HS_S, LATENCY);
        if (host_recalls_since(a, t0, shared) != 0) host_fail(a, "the pending entry was recalled");
        if (r6_pending_way(a) != way) host_fail(a, "B took or moved A's pending entry");
        begin
          int victims = 0;
          foreach (held[k]) victims += host_recalls_since(held[k], t0, shared);
          if (victims != 1) sb_fail($sformatf("B recalled %0d of the seven held lines, expected 1", victims));
        end

        // With the grant buffers full, A cannot issue after its fill, and a
        // clean-invalidate drops A before the grant
        host_hold_grants = 1'b1;
        foreach (buffered[k]) host_cmd(HCMD_RS, buffered[k]);
        while (cycle - t0 < LATENCY + 300) @(posedge clk);
        if (host_first_grant(a, t0) >= 0) sb_fail("A was granted before the clean-invalidate");
        mnt_command(MNT_CLEAN_INVAL, MNT_RANGE, 0, '0, {a, 7'b0}, 1);
        mnt_wait();
        if (r6_pending_way(a) != way) host_fail(a, "the clean-invalidate changed A's pending entry");
        host_hold_grants = 1'b0;
      end
      1: begin
        // A bit of the pending entry flips, and A's retry meets it: A is recalled
        // to invalid once and answers RecallAck, holding nothing
        dir_flip(way, dset, flip_bits[0]);
      end
      default: begin
        // A bit flips, and a GPU write of E meets the bad entry first. E is recalled
        // and A's request takes an entry again at its retry.
        host_parity_lines[e] = 1'b1;
        dir_flip(way, dset, flip_bits[1]);
        wait_closed(gpu_write(0, e, 1'b0, '1, 3'(0)), LATENCY);
        if (host_recalls_since(e, t0, shared) != 1 || shared)
          host_fail(e, "the line of the write that met the bad entry was not recalled to invalid");
      end
    endcase

    host_wait(a, HS_S, 4 * LATENCY);
    t_grant = host_first_grant(a, t0);
    drain();
    host_quiesce();
    mem_latency = 200;

    // Outcome of the round
    recalls_a = host_recalls_since(a, t0, shared);
    fetches = r6_fetches(a, t0);
    way_after = -1;
    for (int w = 0; w < DIR_WAYS; w++) begin
      bit [35:0] d = dir_entry(w, dset);
      if (!(^d) && d[31:30] == 2'd1 && d[29:0] == a[40:11]) way_after = w;
    end
    reg_read(REG_ERR_UNCORR, uncorr);
    reg_read(REG_ERR_INFO, info);
    reg_read(REG_ERR_ADDR_LO, addr_lo);
    reg_read(REG_ERR_ADDR_HI, addr_hi);
    $display("pending entry round %0d: A granted %0d cycles after its request, %0d fetches of half 0, %0d RECALL records of A's request, %0d recalls of A, entry in way %0d after the grant, %0d uncorrectable errors logged",
             round, t_grant - t0, fetches, r6_req_recalls(a, t0), recalls_a, way_after, uncorr - uncorr0);
    if (way_after < 0) host_fail(a, "no shared entry of A after its grant");
    case (round)
      0: begin
        if (fetches != 2) sb_fail($sformatf("A fetched %0d times, expected 2 around the clean-invalidate", fetches));
        if (r6_req_recalls(a, t0) != 0) sb_fail("A's request waited for a recall while it held its entry");
        if (way_after != way) sb_fail("A was not granted in the entry it took at its first fetch");
        if (uncorr != uncorr0) sb_fail("an error was logged");
      end
      default: begin
        bit [40:0] logged = (round == 1) ? a : e;
        if (recalls_a != (round == 1 ? 1 : 0))
          sb_fail($sformatf("%0d recalls of A, expected %0d", recalls_a, round == 1 ? 1 : 0));
        if (recalls_a == 1 && shared) sb_fail("the error recall of A was not to invalid");
        if (uncorr != uncorr0 + 1) sb_fail("the parity error was not logged once as uncorrectable");
        if (!info[31] || !info[16] || info[10:8] != 3'd3)
          sb_fail("last error is not an uncorrectable directory error");
        if ({addr_hi[15:0], addr_lo} >> 7 != 48'(logged))
          sb_fail("the logged address is not the line of the operation that met the bad entry");
        reg_write(REG_IRQ_STATUS, 32'h1);
        reg_write(REG_ERR_CTRL, 32'h1);
      end
    endcase

    // The host gives the set back before the next round
    foreach (held[k]) if (host_line(held[k]).state != HS_I) host_cmd(HCMD_EVICT, held[k]);
    host_cmd(HCMD_EVICT, a);
    if (host_line(b).state != HS_I) host_cmd(HCMD_EVICT, b);
    foreach (buffered[k]) if (host_line(buffered[k]).state != HS_I) host_cmd(HCMD_EVICT, buffered[k]);
    host_quiesce();
  end
  cs_log_on = 1'b0;
  host_final_check();
  host_stats();
endtask

// Set steps of a whole-cache clean that wait for a write-back entry, by set.
// A reservation starts at a WBB_RES record while no set step holds one, and
// ends at the holder's commit or at a WAY or MSHR send-back. Its next record
// after the first cycle with room for it must come within the bound of
// the interface specification (Write-back entry reservations), less the cycles
// in which another set is held for a step. We take a holder's set as held from
// its free to the last commit of its set, when it has nothing left to do.
int r6_rsv_count;
int r6_rsv_late;
int r6_rsv_contested;
int r6_rsv_passed_max;
longint r6_rsv_worst;

function automatic longint r6_set_last_commit(int set, longint since);
  longint last = -1;
  foreach (cs_log[i])
    if (cs_log[i].src == 4'(SRC_MAINT_TB) && cs_log[i].valid && int'(cs_log[i].line) % SETS == set &&
        cs_log[i].cyc >= since)
      last = cs_log[i].cyc;
  return last;
endfunction

function automatic void r6_set_reservations(longint since, int quota, longint limit);
  bit holding = 1'b0;
  int holder;
  longint t_start, f;
  bit others[int];
  int passed;
  bit judged;
  int held_set[$];
  longint held_from[$];
  longint held_to[$];

  // Every reservation and the time its set stays held
  foreach (cs_log[i]) begin
    cs_rec_t r = cs_log[i];
    int s = int'(r.line) % SETS;
    if (r.src != 4'(SRC_MAINT_TB) || r.cyc < since) continue;
    if (!holding && r.sb_valid && r.sb_reason == WAIT_WBB_RES) begin
      holding = 1'b1;
      holder = s;
      f = fp_free_after(r.cyc, quota);
      if (f >= 0) begin
        held_set.push_back(s);
        held_from.push_back(f);
        held_to.push_back(r6_set_last_commit(s, f));
      end
    end else if (holding && s == holder &&
                 (r.valid || (r.sb_valid && (r.sb_reason == WAIT_WAY || r.sb_reason == WAIT_MSHR))))
      holding = 1'b0;
  end

  // Each holder's record against the bound
  holding = 1'b0;
  r6_rsv_count = 0;
  r6_rsv_late = 0;
  r6_rsv_contested = 0;
  r6_rsv_passed_max = 0;
  r6_rsv_worst = 0;
  foreach (cs_log[i]) begin
    cs_rec_t r = cs_log[i];
    int s = int'(r.line) % SETS;
    bit wbb = r.sb_valid && r.sb_reason == WAIT_WBB_RES;
    if (r.src != 4'(SRC_MAINT_TB) || r.cyc < since) continue;
    if (!holding) begin
      if (wbb) begin
        holding = 1'b1;
        holder = s;
        t_start = r.cyc;
        f = fp_free_after(t_start, quota);
        others.delete();
        passed = 0;
        judged = 1'b0;
        r6_rsv_count++;
      end
      continue;
    end
    if (s != holder) begin
      if (wbb) others[s] = 1'b1;
      if (f >= 0 && r.cyc >= f + FP_ISSUE_TO_RECORD + 1 && !judged) passed++;
      continue;
    end
    if (f >= 0 && r.cyc >= f + FP_ISSUE_TO_RECORD + 1 && !judged) begin
      longint held_other = 0;
      longint counted;
      foreach (held_set[k])
        if (held_set[k] != holder && held_to[k] > f && held_from[k] < r.cyc)
          held_other += (held_to[k] < r.cyc ? held_to[k] : r.cyc) - (held_from[k] > f ? held_from[k] : f);
      counted = r.cyc - f - held_other;
      judged = 1'b1;
      if (counted > r6_rsv_worst) r6_rsv_worst = counted;
      if (passed > r6_rsv_passed_max) r6_rsv_passed_max = passed;
      if (others.num() >= 2) r6_rsv_contested++;
      if (wbb || counted > limit) begin
        r6_rsv_late++;
        if (r6_rsv_late <= 4)
          $display("reservation of set %0d: WBB_RES at %0d, entry free at %0d, next record at %0d (%s), %0d cycles with another set held, %0d other steps recorded in between",
                   holder, t_start, f, r.cyc, wbb ? "WBB_RES again" : "late", held_other, passed);
      end
    end
    if (r.valid || (r.sb_valid && (r.sb_reason == WAIT_WAY || r.sb_reason == WAIT_MSHR))) holding = 1'b0;
  end
endfunction

// The step that holds the reservation issues once its entry is kept and its set
// held, while the other slots of the walk keep being sent back WBB_RES. Sets 8
// to 11 each hold a dirty line of partition 1, whose write-back quota is 1 and
// whose client keeps evicting dirty lines elsewhere, and the whole cache is
// cleaned at MNT_INTERVAL 64.
task automatic t_r6_2_rsv_turn();
  localparam int INTERVAL = 64;
  localparam int FIRST_SET = 8;
  localparam int HOT_SETS = 4;
  localparam int STREAM_PORTS = 4;
  localparam longint LIMIT = 40000;
  int part = 1;
  bit [47:0] lines[$];
  longint t0, limit;
  int written;
  if (NUM_PARTS < 2 || NUM_PORTS < STREAM_PORTS + 1) sb_fail("the case needs two partitions and five ports");
  mnt_setup(INTERVAL);
  max_cycles = cycle + 2 * LIMIT;
  limit = 2 * INTERVAL + 24;

  // Partition 1 keeps two ways and one write-back entry, and has one dirty line in each hot set
  set_ways(part, 16'h0003);
  mnt_wait_shrink();
  reg_write(reg_part(part, 2), {8'b0, 8'd1, 8'(NUM_MSHRS / NUM_PARTS), 8'd32});
  for (int i = 0; i < HOT_SETS; i++) begin
    lines.push_back(line_addr(8700, FIRST_SET + i));
    mnt_write_line(STREAM_PORTS, lines[i], part);
  end
  drain();

  // Partition 1's evictions in other sets keep its entry busy during the clean
  fp_log_start();
  fp_evict_on = 1'b1;
  fp_evict_writes = 0;
  for (int p = 0; p < STREAM_PORTS; p++) fp_evict_feed(p, part, 400, 8);
  wait_cycles(200);
  mnt_command(MNT_CLEAN, MNT_ALL);

  // Once the hot sets are written back, the stream stops and the rest of the walk runs fast
  t0 = cycle;
  do begin
    wait_cycles(16);
    written = 0;
    foreach (lines[i]) if (hang_wb_records(lines[i][47:7], mnt_accept) != 0) written++;
  end while (written < HOT_SETS && cycle - t0 < LIMIT);
  fp_evict_stop();
  reg_write(REG_MNT_INTERVAL, 32'd1);
  mnt_wait();
  cs_log_on = 1'b0;

  r6_set_reservations(mnt_accept, 1, limit);
  $display("reservation turn: %0d partition 1 writes, %0d of %0d hot lines written back, %0d reservations, %0d of them with two or more other sets sent back WBB_RES while waiting, longest from a free to the holder's record %0d cycles without those with another set held (bound %0d), at most %0d other steps recorded in between",
           fp_evict_writes, written, HOT_SETS, r6_rsv_count, r6_rsv_contested, r6_rsv_worst, limit,
           r6_rsv_passed_max);

  // The stress was reached
  if (written != HOT_SETS) sb_fail($sformatf("%0d of %0d hot lines were written back", written, HOT_SETS));
  if (r6_rsv_contested == 0) sb_fail("no reservation was held while two other slots were sent back WBB_RES");

  // The bound
  if (r6_rsv_late != 0)
    sb_fail($sformatf("%0d reservations missed the bound of %0d cycles from the entry free", r6_rsv_late, limit));
  restore_partitions();
  mnt_wait_shrink();
endtask

// First record of a line from one source after a cycle, or -1
function automatic longint r7_record_after(int src, bit [40:0] line, longint after, bit compl_only);
  foreach (cs_log[i])
    if (cs_log[i].cyc > after && int'(cs_log[i].src) == src && cs_log[i].line == line &&
        (!compl_only || cs_log[i].opc == OPC_COMPL))
      return cs_log[i].cyc;
  return -1;
endfunction

// The entry that a directory eviction frees goes to the request that sent it.
// In each round directory set D holds eight lines that the host holds shared,
// and the host asks for A, which is cached. A recalls a victim, and the host
// answers after DELAY cycles. Right after each answer of a victim of D the host
// asks for C, another cached line of D, timed so that C issues between the
// answer's COMPL record and A's retry. The rounds move C one cycle later each,
// from the port and commit latencies that the first round measures.
task automatic t_r7_3_answer_window();
  localparam int ROUNDS = 6;
  localparam int STEALS = 3;
  localparam int DELAY = 300;
  localparam int WB_SRC = 14;
  localparam longint LIMIT = (STEALS + 2) * (DELAY + 500);
  int host_src = NUM_PORTS + 2;
  int lat_req, lat_wb, hits, stolen_all;
  mnt_setup(1);
  max_cycles = cycle + ROUNDS * 6 * LIMIT;
  host_dir_evicts_exp = -1;
  host_req_gap_max = 0;
  host_wb_gap_max = 0;
  host_rcl_ready_pct = 100;
  host_gnt_ready_pct = 100;
  fp_log_start();
  r6_req_cycle.delete();
  r6_req_line.delete();
  r6_req_on = 1'b1;
  lat_req = -1;
  lat_wb = -1;
  hits = 0;
  stolen_all = 0;

  for (int round = 0; round < ROUNDS; round++) begin
    int dset = 1560 + round;
    bit [40:0] a = hline(dset, 8);
    bit [40:0] c[STEALS];
    bit [40:0] held[$];
    longint due[$];
    longint t_fill, t0, t_grant, t_ans, t_c, t_retry;
    int rcl_seen, sent, stolen, recalls_a;

    // D full of lines held shared, then A and the lines C cached and fully valid
    t_fill = cycle;
    for (int k = 0; k < DIR_WAYS; k++) begin
      held.push_back(hline(dset, k));
      host_cmd(HCMD_RS, held[k]);
    end
    host_quiesce();
    r6_drop_held(held, DIR_WAYS + 1 + STEALS);
    for (int k = 0; k < STEALS; k++) c[k] = hline(dset, 9 + k);
    mnt_write_line(0, {a, 7'b0}, 0);
    foreach (c[k]) mnt_write_line(0, {c[k], 7'b0}, 0);
    drain();

    // Latencies of the idle slice, from the requests and GrantAcks of the fill
    if (round == 0) begin
      foreach (r6_req_line[i]) begin
        longint r = r7_record_after(host_src, r6_req_line[i], r6_req_cycle[i] - 1, 1'b0);
        if (r6_req_cycle[i] >= t_fill && r >= 0 && (lat_req < 0 || r - r6_req_cycle[i] < lat_req))
          lat_req = int'(r - r6_req_cycle[i]);
      end
      foreach (host_ack_log_line[i]) begin
        longint r = r7_record_after(WB_SRC, host_ack_log_line[i], host_ack_log_cycle[i] - 1, 1'b1);
        if (host_ack_log_cycle[i] >= t_fill && host_ack_log_op[i] == HWB_GRANT_ACK && r >= 0 &&
            (lat_wb < 0 || r - host_ack_log_cycle[i] < lat_wb))
          lat_wb = int'(r - host_ack_log_cycle[i]);
      end
      $display("answer window: a request takes %0d cycles from the port to its first record, a write-back channel message %0d to its COMPL record",
               lat_req, lat_wb);
      if (lat_req < 0 || lat_wb < 0) sb_fail("the latencies of the idle slice were not measured");
    end

    // A recalls a victim, and C is asked for right after each answer of a victim of D
    host_recall_delay = DELAY;
    t0 = cycle;
    rcl_seen = host_rcl_log_line.size();
    sent = 0;
    t_grant = -1;
    host_cmd(HCMD_RS, a);
    while (t_grant < 0 && cycle - t0 < LIMIT) begin
      @(posedge clk);
      while (rcl_seen < host_rcl_log_line.size()) begin
        if (dir_set_of(host_rcl_log_line[rcl_seen]) == dset)
          due.push_back(host_rcl_log_cycle[rcl_seen] + DELAY + lat_wb - lat_req + round);
        rcl_seen++;
      end
      if (due.size() > 0 && cycle >= due[0] && sent < STEALS) begin
        host_cmd(HCMD_RS, c[sent]);
        sent++;
        void'(due.pop_front());
      end
      t_grant = host_first_grant(a, t0);
    end
    host_quiesce();
    host_recall_delay = 0;

    // Where C's first record fell, and what A's request met
    t_ans = -1;
    foreach (cs_log[i])
      if (t_ans < 0 && cs_log[i].cyc > t0 && int'(cs_log[i].src) == WB_SRC && cs_log[i].opc == OPC_COMPL &&
          dir_set_of(cs_log[i].line) == dset && cs_log[i].line != a)
        t_ans = cs_log[i].cyc;
    t_c = r7_record_after(host_src, c[0], t0, 1'b0);
    t_retry = r7_record_after(host_src, a, t_ans, 1'b0);
    if (t_ans >= 0 && t_c > t_ans && t_retry > t_c) hits++;
    stolen = 0;
    recalls_a = 0;
    foreach (cs_log[i]) begin
      cs_rec_t r = cs_log[i];
      if (int'(r.src) != host_src || r.cyc < t0 || dir_set_of(r.line) != dset) continue;
      if (r.line == a && r.sb_valid && r.sb_reason == WAIT_RECALL && (t_grant < 0 || r.cyc < t_grant)) recalls_a++;
      if (r.line != a && r.valid && (t_grant < 0 || r.cyc < t_grant)) stolen++;
    end
    stolen_all += stolen;
    $display("answer window round %0d: first answer's COMPL record at %0d, C's first record at %0d, A's retry at %0d (C %0s the window), A %0s after %0d cycles with %0d RECALL records, %0d C requests sent, %0d other lines of D granted before A",
             round, t_ans, t_c, t_retry, (t_ans >= 0 && t_c > t_ans && t_retry > t_c) ? "inside" : "outside",
             t_grant >= 0 ? "granted" : "not granted", (t_grant >= 0 ? t_grant : cycle) - t0, recalls_a, sent, stolen);

    // The bound: one directory eviction, and the entry it frees is A's
    if (t_grant < 0) sb_fail($sformatf("round %0d: A was not granted within %0d cycles", round, LIMIT));
    if (stolen != 0)
      sb_fail($sformatf("round %0d: %0d other lines of D took an entry before A's grant", round, stolen));
    if (recalls_a != 1)
      sb_fail($sformatf("round %0d: A's request was sent back RECALL %0d times, expected 1", round, recalls_a));

    // The host gives the set back before the next round
    for (int k = 0; k < 9 + STEALS; k++)
      if (host_line(hline(dset, k)).state != HS_I) host_cmd(HCMD_EVICT, hline(dset, k));
    host_quiesce();
  end
  r6_req_on = 1'b0;
  cs_log_on = 1'b0;
  $display("answer window: C issued inside the window in %0d of %0d rounds, %0d lines took an entry before A's grant",
           hits, ROUNDS, stolen_all);

  // The stress was reached
  if (hits < 2) sb_fail($sformatf("C issued inside the window in %0d of %0d rounds, at least 2 needed", hits, ROUNDS));
  host_final_check();
  host_stats();
endtask

`DSY_TEST("r6_1_rsv_lower_way", t_r6_1_rsv_lower_way())
`DSY_TEST("r6_2_rsv_turn", t_r6_2_rsv_turn())
`DSY_TEST("r6_3_rsv_full_buffer", t_r6_3_rsv_full_buffer())
`DSY_TEST("r6_4_answer_backlog", t_r6_4_answer_backlog())
`DSY_TEST("r6_5_dir_entry_steal", t_r6_5_dir_entry_steal())
`DSY_TEST("r6_5_pending_entry", t_r6_5_pending_entry())
`DSY_TEST("r7_3_answer_window", t_r7_3_answer_window())
