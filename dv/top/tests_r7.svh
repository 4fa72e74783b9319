// A write-back channel half against a queue operation of its own line, included in dsy_top_tests.svh

// Halves of one host line that met a client record of their line between their
// room and their next record. Room comes in the first cycle after the half's
// WBB_RES record in which partition 0 has room for it.
function automatic int r7_halves_met(bit [40:0] line, longint since);
  int met = 0;
  foreach (cs_log[i]) begin
    longint f, next;
    bit seen;
    if (cs_log[i].src != SRC_HCPL || cs_log[i].line != line || cs_log[i].cyc < since ||
        !cs_log[i].sb_valid || cs_log[i].sb_reason != WAIT_WBB_RES)
      continue;
    f = fp_free_after(cs_log[i].cyc, 1);
    if (f < 0) continue;
    next = -1;
    for (int k = i + 1; k < cs_log.size() && next < 0; k++)
      if (cs_log[k].src == SRC_HCPL) next = cs_log[k].cyc;
    if (next < 0) continue;
    seen = 1'b0;
    foreach (cs_log[k])
      if (int'(cs_log[k].src) < NUM_PORTS && cs_log[k].line == line && cs_log[k].cyc >= f &&
          cs_log[k].cyc < next)
        seen = 1'b1;
    if (seen) met++;
  end
  return met;
endfunction

// The host writes back absent lines through partition 0's one write-back entry,
// which a partition 0 client keeps busy with dirty evictions. Each line also has
// a gpu-scope read from a partition with an empty way mask, which is sent back
// NONE and issued again at once for as long as the mask stays empty. So when a
// half's room comes, a read of its line is often just being issued, and the half
// must wait for that read's record and still meet the 12-cycle bound of its
// reservation (interface specification, Write-back entry reservations).
task automatic t_r7_1_half_line_busy();
  localparam int BATCHES = 3;
  localparam int STREAM_PORTS = 4;
  localparam longint RUN_MAX = 20000;
  localparam int MET_MIN = 4;
  int readers = NUM_PARTS - 1;
  bit [40:0] xs[$];
  dsy_req reads[$];
  longint t_stream;
  int halves, nones, met, missing;
  if (NUM_PARTS < 8 || NUM_PORTS < 8) sb_fail("the case needs eight partitions and eight ports");
  mnt_setup(1);

  // Partition 0 keeps one way and one write-back entry
  set_ways(0, 16'h0001);
  mnt_wait_shrink();
  reg_write(reg_part(0, 2), {8'b0, 8'd1, 8'(NUM_MSHRS / NUM_PARTS), 8'd32});

  // The host holds every line exclusive and dirty, and the slice drops its copies
  for (int i = 0; i < BATCHES * readers; i++) xs.push_back(hline(1300 + 5 * i, 0));
  foreach (xs[i]) begin
    host_cmd(HCMD_RU, xs[i]);
    host_cmd(HCMD_STORE, xs[i]);
  end
  host_quiesce();
  drain();
  mnt_command(MNT_CLEAN_INVAL, MNT_ALL);
  mnt_wait();

  // Partition 0's dirty evictions
  fp_log_start();
  fp_evict_on = 1'b1;
  fp_evict_writes = 0;
  for (int p = 0; p < STREAM_PORTS; p++) fp_evict_feed(p, 0, 200, 8);
  wait_cycles(500);
  t_stream = cycle;

  for (int b = 0; b < BATCHES; b++) begin
    longint t0;
    int done;

    // One looping read per reader partition, then the DirtyEvicts
    for (int p = 1; p <= readers; p++) set_ways(p, 16'h0000);
    mnt_wait_shrink();
    reads.delete();
    for (int p = 1; p <= readers; p++)
      reads.push_back(gpu_read(STREAM_PORTS + p % (NUM_PORTS - STREAM_PORTS), xs[b * readers + p - 1],
                               1'(p), 1'b0, 3'(p)));
    wait_cycles(50);
    for (int p = 0; p < readers; p++) host_cmd(HCMD_EVICT, xs[b * readers + p]);

    // Both halves of every line of the batch
    t0 = cycle;
    do begin
      wait_cycles(16);
      done = 0;
      foreach (cs_log[i])
        if (cs_log[i].valid && cs_log[i].src == SRC_HCPL && cs_log[i].cyc >= t_stream)
          for (int p = 0; p < readers; p++) if (cs_log[i].line == xs[b * readers + p]) done++;
    end while (done < 2 * readers && cycle - t0 < RUN_MAX);
    if (done < 2 * readers)
      sb_fail($sformatf("batch %0d: %0d of %0d halves committed after %0d cycles", b, done, 2 * readers, RUN_MAX));

    // The reads allocate once their partitions have ways again
    for (int p = 1; p <= readers; p++) set_ways(p, 16'((32'h1 << NUM_WAYS) - 1));
    foreach (reads[i]) wait_closed(reads[i]);
  end
  fp_evict_stop();
  host_quiesce();
  cs_log_on = 1'b0;

  // Reach and the bound
  halves = 0;
  nones = 0;
  met = 0;
  foreach (cs_log[i]) begin
    if (cs_log[i].valid && cs_log[i].src == SRC_HCPL && cs_log[i].outcome == CS_WRITE && cs_log[i].cyc >= t_stream)
      halves++;
    if (cs_log[i].sb_valid && cs_log[i].sb_reason == WAIT_NONE && int'(cs_log[i].src) < NUM_PORTS &&
        cs_log[i].part != 3'd0)
      nones++;
  end
  foreach (xs[i]) met += r7_halves_met(xs[i], t_stream);
  fp_reservations(SRC_HCPL, t_stream, 1, 0, FP_RECORD, "host half", 0);
  $display("r7_1: %0d partition 0 writes, %0d host halves, %0d NONE records of the reads, %0d reservations (%0d with a partition 0 write waiting), %0d halves met a read of their line after room, longest from a free to the next record %0d (bound %0d)",
           fp_evict_writes, halves, nones, fp_waited, fp_contested, met, fp_worst_after_free, FP_RECORD);
  missing = 0;
  foreach (xs[i])
    for (int hf = 0; hf < 2; hf++) begin
      bit seen = 1'b0;
      foreach (mem_w_log[k]) if (mem_w_log[k].cyc >= t_stream && mem_w_log[k].half == {xs[i], 1'(hf)}) seen = 1'b1;
      if (!seen) missing++;
    end

  // The stress was reached
  if (halves != 2 * xs.size()) sb_fail($sformatf("%0d host halves committed, expected %0d", halves, 2 * xs.size()));
  if (met < MET_MIN)
    sb_fail($sformatf("only %0d halves met a read of their line between room and record, %0d needed", met, MET_MIN));
  if (missing != 0) sb_fail($sformatf("%0d halves of absent lines did not reach memory", missing));

  // The bound
  if (fp_late != 0)
    sb_fail($sformatf("%0d host half reservations did not end within %0d cycles of the first free of partition 0's entry after them",
                      fp_late, FP_RECORD));

  // The host's data read back
  foreach (xs[i]) begin
    cp_read(i % NUM_PORTS, {xs[i], 7'b0}, 1'b1, '1, 3'(2));
    cp_read((i + 1) % NUM_PORTS, {xs[i], 7'h40}, 1'b1, '1, 3'(2));
  end
  drain();
  restore_partitions();
  mnt_wait_shrink();
endtask

`DSY_TEST("r7_1_half_line_busy", t_r7_1_half_line_busy())
