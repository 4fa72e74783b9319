// Directed tests for coverage bins and branches left empty by the rest of the suite

localparam longint COV2_CTL_TAG = 8000;
localparam longint COV2_HIO_TAG = 8300;
localparam longint COV2_WAY_TAG = 8400;
localparam longint COV2_SCRUB_TAG = 8500;
localparam int COV2_CTL_DSET = 200;
localparam int COV2_CTL_ROUNDS = 12;
localparam int COV2_CTL_STEPS = 24;

function automatic int cov2_records(bit [40:0] line, int src_lo, int src_hi, bit sent_back,
                                    int reason, longint since);
  int n = 0;
  foreach (cs_log[i]) begin
    cs_rec_t r = cs_log[i];
    if (r.cyc < since || r.line != line || r.src < src_lo || r.src > src_hi) continue;
    if (sent_back ? (r.sb_valid && r.sb_reason == reason) : r.valid) n++;
  end
  return n;
endfunction

task automatic cov2_wait_fetch(bit [40:0] line, longint since, output longint ar_cycle);
  while (ar_count_line(
      line, since
  ) == 0) begin
    if (cycle - since > 2000) sb_fail($sformatf("no fetch of line %h", line));
    @(posedge clk);
  end
  ar_cycle = cycle;
endtask

// Control messages of the given lines (the host's GrantAcks and CleanEvicts), judged by
// the record one cycle ahead of each, which is the operation issued right before it. A
// message right behind a sent-back allocation that was to replace its line (one of
// `replacing`) must be sent back NONE. Behind a send-back of a line that stays present
// (one of `present`) it must commit.
function automatic void cov2_ctl_tally(bit [40:0] lines[$], bit [40:0] present[$],
                                       bit [40:0] replacing[$], longint since, inout int commits,
                                       inout int sent_back, inout int behind);
  bit mine[bit [40:0]];
  bit kept[bit [40:0]];
  bit taken[bit [40:0]];
  int sb_at[longint][$];
  int shown = 0;
  foreach (lines[k]) mine[lines[k]] = 1'b1;
  foreach (present[k]) kept[present[k]] = 1'b1;
  foreach (replacing[k]) taken[replacing[k]] = 1'b1;
  foreach (cs_log[i])
  if (cs_log[i].sb_valid && cs_log[i].cyc >= since) sb_at[cs_log[i].cyc].push_back(i);

  foreach (cs_log[i]) begin
    cs_rec_t r = cs_log[i];
    bit ahead_kept = 1'b0;
    bit ahead_taken = 1'b0;
    if (!mine.exists(r.line) || r.src != 4'd14 || r.cyc < since) continue;

    // Send-back of the operation issued right before, in the same cache set
    if (sb_at.exists(r.cyc - 1)) begin
      int ahead[$] = sb_at[r.cyc-1];
      foreach (ahead[k]) begin
        cs_rec_t a = cs_log[ahead[k]];
        if (longint'(a.line) % SETS != longint'(r.line) % SETS) continue;
        ahead_kept  = kept.exists(a.line);
        ahead_taken = taken.exists(a.line);
        if (shown++ < 2)
          $display(
              "[%0d] message of %h %s behind a send-back of %h (source %0d, reason %0d)",
              r.cyc,
              r.line,
              r.sb_valid ? "sent back" : "committed",
              a.line,
              a.src,
              a.sb_reason
          );
      end
    end

    if (r.sb_valid) begin
      if (r.sb_reason != 4'd0)
        sb_fail($sformatf("control message of %h sent back with reason %0d", r.line, r.sb_reason));
      if (ahead_kept)
        sb_fail($sformatf("[%0d] message of %h sent back behind a kept line", r.cyc, r.line));
      sent_back++;
      continue;
    end
    commits++;
    if (ahead_taken)
      sb_fail($sformatf(
              "[%0d] control message of %h committed behind a sent-back miss", r.cyc, r.line));
    if (ahead_kept) behind++;
  end
endfunction

// MSHR quota of partition 0, with its other quotas at their reset values
task automatic cov2_mshr_quota(int quota);
  int wq = 16 / NUM_PARTS;
  if (wq == 0) wq = 1;
  reg_write(reg_part(0, 2), {8'b0, 8'(wq), 8'(quota), 8'(128 / NUM_PARTS)});
endtask

// Write-back channel control messages issued right behind sent-back operations of their
// set. The host takes lines shared and sends CleanEvicts of them among atomics that a
// busy bank sends back, and then at offsets that move by one cycle against eight writes
// that meet fills in flight. Neither of these replaces the host's line, so every message
// commits. Last, partition 0 keeps one way, which holds the host's line, and has no
// MSHR left, so its miss in that set is sent back MSHR_RES with the way still planned
// for it. A CleanEvict issued right behind that miss must be sent back NONE.
task automatic t_fcov_wb_ctl_behind();
  int set = COV2_CTL_DSET % SETS;
  int hot_set = (COV2_CTL_DSET + 50) % SETS;
  int bank = -1;
  int atomic_none = 0;
  int commits = 0;
  int sent_back = 0;
  int behind = 0;
  int evict_sent_back = 0;
  bit [40:0] evicts[$];
  bit [40:0] kept[$];
  bit [40:0] taking[$];
  bit [47:0] hot[$];
  longint since;
  wait_ready();
  cs_log.delete();
  cs_log_on = 1'b1;

  // Partition 1 on the even ways of the set, so that the first sectors of its lines
  // share a bank, and the host's lines on the odd ways
  set_ways(0, 16'hAAAA);
  set_ways(1, 16'h5555);
  for (int k = 0; k < 8; k++)
    cp_write(k % NUM_PORTS, line_addr(COV2_CTL_TAG + 400 + 4 * k, hot_set), 1'b0, '1, 3'(1));
  drain();
  for (int k = 0; k < 8; k++) begin
    dloc_t loc;
    data_loc(line_addr(COV2_CTL_TAG + 400 + 4 * k, hot_set), loc);
    if (bank < 0) bank = loc.bank;
    if (loc.bank == bank) hot.push_back(line_addr(COV2_CTL_TAG + 400 + 4 * k, hot_set));
  end
  if (hot.size() < 4)
    sb_fail($sformatf("only %0d lines of set %0d in bank %0d", hot.size(), hot_set, bank));

  // Atomics of a busy bank
  since = cycle;
  for (int round = 0; round < 3; round++) begin
    for (int i = 0; i < DIR_WAYS; i++) host_cmd(HCMD_RS, hline(hot_set, i));
    host_quiesce();
    for (int n = 0; n < 40; n++)
    for (int p = 0; p < NUM_PORTS; p++)
    cp_atomic(p, hot[$urandom%hot.size()] + 48'(($urandom % 4) * 8), AOP_ADD, ATYPE_I64, {
              $urandom, $urandom}, 0, 3'(1));
    wait_cycles(40);
    for (int i = 0; i < DIR_WAYS; i++) host_cmd(HCMD_EVICT, hline(hot_set, i));
    drain();
    host_quiesce();
  end
  foreach (cs_log[i]) begin
    cs_rec_t r = cs_log[i];
    if (r.cyc >= since && r.opc == 4'd2 && r.sb_valid && r.sb_reason == 0) atomic_none++;
  end
  if (atomic_none == 0) sb_fail("no atomic of the busy bank was sent back NONE");
  for (int i = 0; i < DIR_WAYS; i++) evicts.push_back(hline(hot_set, i));
  foreach (hot[i]) kept.push_back(hot[i][47:7]);
  cov2_ctl_tally(evicts, kept, taking, since, commits, sent_back, behind);
  if (commits != 2 * 3 * DIR_WAYS)
    sb_fail($sformatf(
            "%0d control message commits among the atomics, %0d sent", commits, 2 * 3 * DIR_WAYS));
  foreach (hot[i]) cp_read(i % NUM_PORTS, hot[i], 1'b0, 64'hFFFF_FFFF, 3'(1));
  drain();
  restore_partitions();

  // Writes behind fills in flight, two lines the host holds shared per round
  mem_latency = 400;
  since = cycle;
  kept.delete();
  for (int round = 0; round < COV2_CTL_ROUNDS; round++) begin
    int offset = round - 4;
    bit [40:0] held[2] = '{hline(set, 2 * (round % 4)), hline(set, 2 * (round % 4) + 1)};
    bit [47:0] w[8];
    longint start;

    foreach (held[i]) host_cmd(HCMD_RS, held[i]);
    host_quiesce();
    start = cycle;
    for (int k = 0; k < 8; k++) begin
      w[k] = line_addr(COV2_CTL_TAG + 4 * (8 * round + k), set);
      kept.push_back(w[k][47:7]);
      cp_read(k % NUM_PORTS, w[k], 1'b1, '1, 3'(0));
    end
    for (int k = 0; k < 8; k++) begin
      longint ar_cycle;
      cov2_wait_fetch(w[k][47:7], start, ar_cycle);
    end

    if (offset < 0) begin
      foreach (held[i]) host_cmd(HCMD_EVICT, held[i]);
      wait_cycles(-offset);
    end
    for (int k = 0; k < 8; k++)
    cp_write(k % NUM_PORTS, w[k], 1'b1, {rand_mask32(), 32'hFFFF_FFFF}, 3'(0));
    if (offset >= 0) begin
      wait_cycles(offset);
      foreach (held[i]) host_cmd(HCMD_EVICT, held[i]);
    end
    drain();
    host_quiesce();
  end
  mem_latency = 200;
  evicts.delete();
  for (int i = 0; i < DIR_WAYS; i++) evicts.push_back(hline(set, i));
  commits = 0;
  cov2_ctl_tally(evicts, kept, taking, since, commits, sent_back, behind);
  if (commits != 4 * COV2_CTL_ROUNDS)
    sb_fail($sformatf(
            "%0d control message commits behind the writes, %0d sent", commits, 4 * COV2_CTL_ROUNDS
            ));

  // Misses of partition 0 that were to take the way of the host's line. A CleanEvict
  // issued up to four cycles ahead holds that way and delays the miss by about ten
  // cycles, so only offsets near zero put the message right behind it. They are repeated
  // to get past the one-cycle jitter of the two paths.
  set_ways(0, 16'h0002);
  since = cycle;
  evicts.delete();
  kept.delete();
  commits = 0;
  for (int round = 0; round < COV2_CTL_STEPS; round++) begin
    int dset = COV2_CTL_DSET + 8 + round;
    int offset = round % 4 - 2;
    int port = round % NUM_PORTS;
    bit [40:0] held = hline(dset, 0);
    bit [47:0] miss = line_addr(COV2_CTL_TAG + 600 + round, dset % SETS);
    longint start;
    longint miss_sb = -1;
    int records = 0;

    evicts.push_back(held);
    taking.push_back(miss[47:7]);
    host_cmd(HCMD_RS, held);
    host_quiesce();
    cov2_mshr_quota(0);
    start = cycle;
    if (offset < 0) begin
      host_cmd(HCMD_EVICT, held);
      wait_cycles(-offset);
    end
    cp_read(port, miss, 1'b1, '1, 3'(0));
    if (offset >= 0) begin
      wait_cycles(offset);
      host_cmd(HCMD_EVICT, held);
    end
    wait_cycles(60);
    cov2_mshr_quota(NUM_MSHRS / NUM_PARTS);
    drain();
    host_quiesce();

    // The miss waits for an MSHR of its partition. Before that it can be sent back NONE
    // while the message ahead holds the way.
    foreach (cs_log[i])
    if (cs_log[i].cyc >= start && cs_log[i].line == miss[47:7] && cs_log[i].src == 4'(port)) begin
      if (cs_log[i].sb_valid && cs_log[i].sb_reason == 4'd5) begin
        miss_sb = cs_log[i].cyc;
        break;
      end
      if (!cs_log[i].sb_valid || cs_log[i].sb_reason != 4'd0)
        sb_fail($sformatf("miss of %h not sent back MSHR_RES or NONE", miss[47:7]));
    end
    if (miss_sb < 0) sb_fail($sformatf("miss of %h never sent back MSHR_RES", miss[47:7]));
    foreach (cs_log[i])
    if (cs_log[i].cyc >= start && cs_log[i].line == held && cs_log[i].src == 4'd14) begin
      if (records++ == 0 && cs_log[i].cyc == miss_sb + 1) evict_sent_back++;
    end
  end
  cs_log_on = 1'b0;
  restore_partitions();
  sent_back = 0;
  cov2_ctl_tally(evicts, kept, taking, since, commits, sent_back, behind);
  if (commits != 2 * COV2_CTL_STEPS)
    sb_fail($sformatf(
            "%0d control message commits among the misses, %0d sent", commits, 2 * COV2_CTL_STEPS));
  if (sent_back != evict_sent_back)
    sb_fail($sformatf(
            "%0d CleanEvicts sent back, %0d recorded right behind a sent-back miss",
            sent_back,
            evict_sent_back
            ));

  // Every written line read back, then evicted and compared in memory
  for (int round = 0; round < COV2_CTL_ROUNDS; round++)
    for (int k = 0; k < 8; k++)
      cp_read((k + 1) % NUM_PORTS, line_addr(COV2_CTL_TAG + 4 * (8 * round + k), set), 1'b1, '1,
              3'(0));
  drain();
  flush_and_compare(set, 1, 20000);
  flush_and_compare(hot_set, 1, 20000);
  $display("%0d atomics sent back NONE", atomic_none);
  $display("control messages: %0d committed behind kept lines, %0d sent back NONE behind misses",
           behind, sent_back);
  if (behind == 0) sb_fail("no control message was issued right behind a send-back of its set");
  if (sent_back == 0)
    sb_fail("no CleanEvict was issued right behind a sent-back miss that was to take its way");
endtask

// Reads of a half that joined its miss, counted from the commit stream
function automatic int cov2_merged(bit [40:0] line, bit half, longint since);
  int n = 0;
  foreach (cs_log[i])
  if (cs_log[i].cyc >= since && cs_log[i].line == line && cs_log[i].half == half &&
        cs_log[i].src < NUM_PORTS && cs_log[i].valid && cs_log[i].outcome == 3'd1)
    n++;
  return n;
endfunction

// Host I/O reads of a half whose miss already holds four client reads. Each is sent back
// MSHR while the fetch is at the memory port. Same-line operations leave the queue in
// arrival order, so the host I/O read must be the fifth read of the half to be issued
// at all before the miss ends.
task automatic t_fcov_hio_read_full();
  int hio_sent_back = 0;
  wait_ready();
  mem_latency = 1200;
  cs_log.delete();
  cs_log_on = 1'b1;
  for (int round = 0; round < 4; round++) begin
    bit half = round % 2;
    bit [2:0] part = 3'(round % NUM_PARTS);
    bit [47:0] a = line_addr(COV2_HIO_TAG + round, 300 + round) + 48'(half * 64);
    bit [40:0] l = a[47:7];
    longint since = cycle;
    longint ar_cycle;
    int merged;
    dsy_req r;

    cp_read(0, a, 1'b1, '1, part);
    cov2_wait_fetch(l, since, ar_cycle);
    for (int k = 0; k < 3; k++) cp_read((k + 1) % NUM_PORTS, a, 1'b1, '1, part);
    while (cov2_merged(
        l, half, since
    ) < 4) begin
      if (cycle - ar_cycle > 300) sb_fail($sformatf("client reads of %h did not join the miss", a));
      @(posedge clk);
    end

    r = axi_burst(AXI_HIO, 1'b0, 8'(round), a + 48'(round / 2 * 32), 1 - round / 2, part);
    axi_rd_q[AXI_HIO].push_back(r);
    while (cov2_records(
        l, src_hio, src_hio, 1'b1, 1, since
    ) == 0) begin
      if (cycle - ar_cycle > 600) sb_fail($sformatf("host I/O read of %h not sent back MSHR", a));
      @(posedge clk);
    end
    if (ar_count_line(l, since) != 1) sb_fail($sformatf("line %h fetched again", l));
    if (cycle >= ar_cycle + mem_latency) sb_fail("host I/O read sent back after the fill returned");

    // A client write and another read of the half queue up behind it
    cp_write(4 % NUM_PORTS, a, 1'b1, {32'hFFFF_FFFF, rand_mask32()}, part);
    cp_read(5 % NUM_PORTS, a, 1'b1, '1, part);
    drain();
    merged = cov2_merged(l, half, since);
    if (merged != 4)
      sb_fail($sformatf("%0d client reads of %h joined the miss, expected 4", merged, a));
    hio_sent_back += cov2_records(l, src_hio, src_hio, 1'b1, 1, since);
  end
  cs_log_on   = 1'b0;
  mem_latency = 200;
  $display("%0d host I/O send-backs MSHR with the fetch of their half in flight", hio_sent_back);
endtask

// A way mask grown under traffic. Reads and then writes of a partition with one way wait
// WAY behind a slow miss in that way, and the mask write that adds ways wakes them.
task automatic t_fcov_ways_grow();
  int p = NUM_PARTS - 1;
  bit [15:0] grown[2] = '{16'h000F, 16'h0051};
  wait_ready();
  mem_latency = 800;
  cs_log.delete();
  cs_log_on = 1'b1;
  for (int round = 0; round < 2; round++) begin
    int set = 350 + round;
    bit [47:0] held = line_addr(COV2_WAY_TAG, set);
    bit [47:0] waiter[4];
    longint since, ar_cycle, changed;
    int woken;

    set_ways(p, 16'h1);
    since = cycle;
    cp_read(0, held, 1'b1, '1, 3'(p));
    cov2_wait_fetch(held[47:7], since, ar_cycle);
    for (int k = 0; k < 4; k++) begin
      waiter[k] = line_addr(COV2_WAY_TAG + 1 + k, set);
      if (round == 0) cp_read((k + 1) % NUM_PORTS, waiter[k], 1'b1, '1, 3'(p));
      else cp_write((k + 1) % NUM_PORTS, waiter[k], 1'b1, '1, 3'(p));
    end
    for (int k = 0; k < 4; k++)
    while (cov2_records(
        waiter[k][47:7], 0, NUM_PORTS - 1, 1'b1, 7, since
    ) == 0) begin
      if (cycle - ar_cycle > 300) sb_fail($sformatf("%h not sent back WAY", waiter[k]));
      @(posedge clk);
    end
    if (outstanding == 0) sb_fail("nothing outstanding at the mask write");

    // The new ways go to three waiters long before the held way's fill returns
    changed = cycle;
    set_ways(p, grown[round]);
    while (1) begin
      woken = 0;
      for (int k = 0; k < 4; k++)
      woken += cov2_records(waiter[k][47:7], 0, NUM_PORTS - 1, 1'b0, 0, changed) > 0;
      if (woken >= 3) break;
      if (cycle - changed > 200)
        sb_fail($sformatf("%0d of 4 WAY waiters committed 200 cycles after the mask grew", woken));
      @(posedge clk);
    end
    if (cycle >= ar_cycle + mem_latency)
      sb_fail("waiters committed only after the held way's fill");
    drain();

    // Each waiter still cached sits in a way of the new mask
    for (int k = 0; k < 4; k++) begin
      int way;
      find_way(waiter[k], way);
      if (way >= 0 && !grown[round][way])
        sb_fail($sformatf("%h allocated in way %0d outside mask %h", waiter[k], way, grown[round]));
    end
    for (int k = 0; k < 4; k++) cp_read((k + 2) % NUM_PORTS, waiter[k], 1'b1, '1, 3'(p));
    drain();
  end
  cs_log_on   = 1'b0;
  mem_latency = 200;
  restore_partitions();
  flush_and_compare(350, 2, 20000);
endtask

// A corrected word whose scrub waits its full age. Atomics of every port to other rows of
// the bank keep its queue busy, because each one holds the bank for its write as well as
// its read, so the scrub ages and closes the bank before it runs.
task automatic t_cov_scrub_aged();
  bit [47:0] hot [$];
  bit [47:0] bad;
  logic [71:0] orig, after;
  err_regs_t e;
  int bank = -1;
  wait_ready();
  cp_max_outstanding = 128;

  for (int i = 0; i < 96; i++)
    cp_write(i % NUM_PORTS, line_addr(COV2_SCRUB_TAG, 100 + i), 1'b0, '1, 3'(0));
  drain();
  for (int i = 0; i < 96; i++) begin
    dloc_t loc;
    data_loc(line_addr(COV2_SCRUB_TAG, 100 + i), loc);
    if (bank < 0) bank = loc.bank;
    if (loc.bank == bank) hot.push_back(line_addr(COV2_SCRUB_TAG, 100 + i));
  end
  if (hot.size() < 16) sb_fail($sformatf("only %0d lines in bank %0d", hot.size(), bank));
  bad = hot.pop_back();
  clear_err_log();
  inject_data(bad + 48'h8, one_bit(29), orig);

  cp_read(0, bad, 1'b0, 64'hFFFF_FFFF, 3'(0));
  for (int n = 0; n < 40; n++)
    for (int p = 0; p < NUM_PORTS; p++) begin
      bit [47:0] a = hot[$urandom%hot.size()] + 48'(($urandom % 4) * 8);
      if ((n + p) % 2 == 0) cp_atomic(p, a, AOP_ADD, ATYPE_I64, {$urandom, $urandom}, 0, 3'(0));
      else cp_atomic(p, a + 48'(($urandom % 2) * 4), AOP_XOR, ATYPE_I32, 64'($urandom), 0, 3'(0));
    end
  drain();

  stored_word(bad + 48'h8, after);
  if (after != orig)
    sb_fail($sformatf("word not rewritten after the atomics: %h, written as %h", after, orig));
  read_err_regs(e);
  if (e.corr != 1 || e.uncorr != 0)
    sb_fail(
        $sformatf(
        "%0d correctable and %0d uncorrectable events, expected one correctable", e.corr, e.uncorr
        ));
  clear_err_log();
  cp_read(1 % NUM_PORTS, bad, 1'b0, 64'hFFFF_FFFF, 3'(0));
  foreach (hot[i]) cp_read(i % NUM_PORTS, hot[i], 1'b0, 64'hFFFF_FFFF, 3'(0));
  drain();
  expect_no_err_event("reads after the atomics");
  $display("bank %0d: %0d hot lines, one corrected word rewritten under %0d atomics", bank,
           hot.size(), 40 * NUM_PORTS);
endtask

`DSY_TEST("fcov_wb_ctl_behind", t_fcov_wb_ctl_behind())
`DSY_TEST("fcov_hio_read_full", t_fcov_hio_read_full())
`DSY_TEST("fcov_ways_grow", t_fcov_ways_grow())
`DSY_TEST("cov_scrub_aged", t_cov_scrub_aged())
