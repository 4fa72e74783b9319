// Tests for cover points and code that the other tests leave unreached, included in dsy_top_tests.svh

// Host lines of partition p, one directory set each
function automatic bit [40:0] backlog_line(int p, int j);
  return hline(1400 + p * 32 + j, 0);
endfunction

// A backlog of writes behind slow recalls: the host request limit, the recall queue, the
// recall-wait pool, every partition's queue quota and the whole queue fill up in turn
task automatic t_cov_recall_backlog();
  localparam int PER_PART = 24;
  int parts = NUM_PARTS;
  dsy_req writes[$];
  wait_ready();

  // Host takes every line exclusive, with grants held so that requests pile up
  host_max_pending = 16;
  host_hold_grants = 1;
  for (int p = 0; p < parts; p++)
  for (int j = 0; j < PER_PART; j++) host_cmd(HCMD_RU, backlog_line(p, j));
  wait_cycles(1500);
  host_hold_grants = 0;
  host_quiesce();
  host_max_pending = 8;
  if (host_held_lines() != parts * PER_PART)
    sb_fail($sformatf("host holds %0d lines, expected %0d", host_held_lines(), parts * PER_PART));

  // Recalls not taken: the recall queue fills, and later writes retry
  host_hold_recalls = 1;
  for (int j = 0; j < 12; j++)
    writes.push_back(gpu_write(j % NUM_PORTS, backlog_line(0, j), j % 2, {rand_mask32(), rand_mask32()},
                               3'(0)));
  wait_cycles(600);

  // Recalls taken but answered late: waiters fill the pool, the quotas and the queue
  host_recall_delay = 4000;
  host_hold_recalls = 0;
  for (int j = 0; j < PER_PART; j++)
  for (int p = (j < 12) ? 1 : 0; p < parts; p++)
    writes.push_back(gpu_write((p + j) % NUM_PORTS, backlog_line(p, j), j % 2,
                               {rand_mask32(), rand_mask32()}, 3'(p)));
  wait_cycles(3000);
  foreach (writes[i])
  if (writes[i].closed) sb_fail("a write to a held line finished before the host answered its recall");
  host_recall_delay = 0;
  drain();
  host_quiesce();

  // Every line is back in the slice alone; read it at both scopes
  for (int p = 0; p < parts; p++)
  for (int j = 0; j < PER_PART; j++) begin
    void'(gpu_read(j % NUM_PORTS, backlog_line(p, j), 1'b0, j % 2, 3'(p)));
    void'(gpu_read((j + 1) % NUM_PORTS, backlog_line(p, j), 1'b1, 1'b1, 3'(p)));
  end
  drain();
  if (host_held_lines() != 0) sb_fail("host still holds lines after a GPU write to each");
  host_stats();
endtask

// A range that runs past the top of the address space, walked line by line and set by set
task automatic t_cov_mnt_range_top();
  bit [40:0] top_line = '1;
  bit [40:0] base = top_line - 41'd3;
  wait_ready();
  reg_write(REG_IRQ_ENABLE, 32'h1);
  for (int round = 0; round < 2; round++) begin
    bit [31:0] st, progress, wb, drop;
    bit [31:0] lines = round ? 32'hFFFF_FFFF : 32'd16;
    longint t0;

    // Two lines below the range and the four up to the top, all dirty
    for (int k = 0; k < 6; k++) begin
      bit [40:0] l = base - 41'd2 + 41'(k);
      cp_write(k % NUM_PORTS, {l, 7'b0}, 1'b1, '1, 3'(0));
      cp_write((k + 1) % NUM_PORTS, {l, 7'b1000000}, 1'b1, {rand_mask32(), rand_mask32()}, 3'(0));
    end
    drain();

    reg_write(REG_MNT_BASE_LO, {base[24:0], 7'b0});
    reg_write(REG_MNT_BASE_HI, {16'b0, base[40:25]});
    reg_write(REG_MNT_LINES, lines);
    reg_write(REG_MNT_CMD, 32'(round ? MNT_CLEAN_INVAL : MNT_CLEAN));
    t0 = cycle;
    do begin
      wait_cycles(8);
      reg_read(REG_MNT_STATUS, st);
      if (cycle - t0 > 200000) sb_fail($sformatf("range past the top, round %0d: not done", round));
    end while (!(st & MNT_DONE));
    reg_read(REG_MNT_PROGRESS, progress);
    reg_read(REG_MNT_WB, wb);
    reg_read(REG_MNT_DROP, drop);
    $display("range of %0d lines from line %h: status %h, progress %0d, %0d written back, %0d dropped",
             lines, base, st, progress, wb, drop);
    if (st & (MNT_BUSY | MNT_ERROR | MNT_REJECT))
      sb_fail($sformatf("range past the top, round %0d: MNT_STATUS %h", round, st));
    // The specification does not say whether the lines past the top count toward
    // the set-walk threshold, so the long range may be walked either way
    if (round == 0 && (st & MNT_SETWALK))
      sb_fail("range past the top: a 16-line range walked set by set");
    if (progress != ((st & MNT_SETWALK) ? SETS : 4) || wb != 4 || drop != (round ? 4 : 0))
      sb_fail($sformatf("range past the top, round %0d: MNT_PROGRESS %0d MNT_WB %0d MNT_DROP %0d",
                        round, progress, wb, drop));

    // The four lines in range are in memory, the two below it are not written back
    for (int k = 0; k < 6; k++)
      for (int half = 0; half < 2; half++) begin
        bit [41:0] h = {base - 41'd2 + 41'(k), 1'(half)};
        if (k >= 2 && mem_compare(h) != 0)
          sb_fail($sformatf("range past the top, round %0d: half %h differs in memory", round, h));
        if (k < 2 && mem_data.exists(h))
          sb_fail($sformatf("range past the top, round %0d: half %h below the range written back",
                            round, h));
      end

    // Dropped lines miss, the lines below the range still hit
    if (round) begin
      for (int k = 0; k < 6; k++) begin
        bit [2:0] outcome[2];
        mnt_read_line(k % NUM_PORTS, {base - 41'd2 + 41'(k), 7'b0}, 0, outcome);
        if (outcome[0] != ((k < 2) ? CS_HIT : CS_MISS))
          sb_fail($sformatf("range past the top: line %0d read as outcome %0d after the walk", k,
                            outcome[0]));
      end
    end
  end
endtask

// Two error events that the slice can find in one cycle. The test sweeps the
// delay between them, so some step puts both in one cycle. The counters must
// be exact at every step, and the log must hold one of the two events. Which
// one it holds depends on cycles that the ports do not show, so only the
// sweep as a whole is checked to have logged each of them.
task automatic t_cov_err_same_cycle();
  localparam int STEPS = 48;
  int logged[2][2];
  wait_ready();
  reg_write(REG_IRQ_ENABLE, 32'h3);
  for (int pair = 0; pair < 2; pair++)
    for (int d = 0; d < STEPS; d++) begin
      bit [47:0] a = line_addr(5000 + pair * 64 + d, 200 + d);
      bit [47:0] m = line_addr(5200 + d, 260 + d);
      logic [71:0] orig;
      err_regs_t e;
      int later_source = pair ? ERRSRC_DATA_TB : 0;
      cp_write(0, a, 1'b1, '1, 3'(0));
      drain();
      clear_err_log();
      inject_data(a + 48'(d % 8 * 8), one_bit(3 + d), orig);
      if (pair == 0) begin
        // A read that finds a correctable error, and a malformed request d cycles after the start
        fork
          begin
            wait_cycles(20);
            cp_read(1 % NUM_PORTS, a, 1'b1, '1, 3'(0));
          end
          begin
            dsy_req r;
            wait_cycles(d);
            r = new_client(2 % NUM_PORTS, REQ_READ, 1'b0, m, 3'(0));
            r.mask = '0;
            r.malformed = 1;
            cp_req_q[r.src].push_back(r);
          end
        join
      end else begin
        // A fill that fails, and a read that finds a correctable error around its return
        mem_rerr_once[m[47:6]] = 1;
        cp_read(2 % NUM_PORTS, m, 1'b1, '1, 3'(0));
        wait_cycles(mem_latency - STEPS / 2 + d);
        cp_read(1 % NUM_PORTS, a, 1'b1, '1, 3'(0));
      end
      drain();
      repeat (4) @(posedge clk);
      read_err_regs(e);
      if (e.corr != 1 || e.uncorr != pair || e.req != 1 - pair)
        sb_fail($sformatf("events %0d at step %0d: ERR_CORR %0d ERR_UNCORR %0d ERR_REQ %0d", pair, d,
                          e.corr, e.uncorr, e.req));
      if (!e.info[31] || (e.info[10:8] != later_source && e.info[10:8] !=
                          (pair ? ERRSRC_MEMRD_TB : ERRSRC_DATA_TB)))
        sb_fail($sformatf("events %0d at step %0d: ERR_INFO %h", pair, d, e.info));
      logged[pair][e.info[10:8] == later_source]++;
      if (e.irq_status[1:0] != {1'b1, 1'(pair)})
        sb_fail($sformatf("events %0d at step %0d: IRQ_STATUS %b", pair, d, e.irq_status[1:0]));
    end
  $display("malformed request against a data error: %0d steps logged the data error, %0d the request",
           logged[0][0], logged[0][1]);
  $display("data error against a memory read error: %0d steps logged the memory error, %0d the data error",
           logged[1][0], logged[1][1]);
  if (logged[0][0] == 0 || logged[0][1] == 0 || logged[1][0] == 0 || logged[1][1] == 0)
    sb_fail("a sweep did not cross from one logged event to the other");
  reg_write(REG_IRQ_ENABLE, 32'h1);
endtask

// A corrected word whose rewrite waits while every port keeps reading other rows of its bank
task automatic t_cov_scrub_starve();
  bit [47:0] hot[$];
  bit [47:0] bad;
  logic [71:0] orig, after;
  err_regs_t e;
  int bank = -1;
  wait_ready();
  cp_max_outstanding = 128;

  // Lines whose sector 0 sits in one bank
  for (int i = 0; i < 96; i++) cp_write(i % NUM_PORTS, line_addr(5400, 100 + i), 1'b0, '1, 3'(0));
  drain();
  for (int i = 0; i < 96; i++) begin
    dloc_t loc;
    data_loc(line_addr(5400, 100 + i), loc);
    if (bank < 0) bank = loc.bank;
    if (loc.bank == bank) hot.push_back(line_addr(5400, 100 + i));
  end
  if (hot.size() < 16) sb_fail($sformatf("only %0d lines in bank %0d", hot.size(), bank));
  bad = hot.pop_back();
  clear_err_log();
  inject_data(bad + 48'h8, one_bit(17), orig);

  // One read finds the error, then a flood of hits on the same bank
  cp_read(0, bad, 1'b0, 64'hFFFF_FFFF, 3'(0));
  for (int n = 0; n < 400; n++)
    for (int p = 0; p < NUM_PORTS; p++)
      cp_read(p, hot[$urandom % hot.size()], 1'b0, 64'h0000_FFFF << (8 * ($urandom % 3)), 3'(0));
  drain();
  stored_word(bad + 48'h8, after);
  if (after != orig) sb_fail($sformatf("word not rewritten after the flood: %h, written as %h", after, orig));
  read_err_regs(e);
  if (e.corr != 1 || e.uncorr != 0)
    sb_fail($sformatf("%0d correctable and %0d uncorrectable events, expected one correctable", e.corr,
                      e.uncorr));
  clear_err_log();
  cp_read(1 % NUM_PORTS, bad, 1'b0, 64'hFFFF_FFFF, 3'(0));
  drain();
  expect_no_err_event("read after the flood");
  $display("bank %0d: %0d hot lines, one corrected word rewritten under the flood", bank, hot.size());
endtask

// Dirty evictions while the memory write channels are rarely ready
task automatic t_cov_wb_backpressure();
  int p = NUM_PARTS - 1;
  bit [47:0] evicted[$];
  wait_ready();
  set_ways(p, 16'h1);
  mem_ready_pct = 3;
  for (int round = 0; round < 3; round++)
    for (int s = 0; s < 48; s++) begin
      bit [47:0] a = line_addr(5500 + round, 150 + s);
      cp_write(s % NUM_PORTS, a, 1'b1, {rand_mask32(), rand_mask32()}, 3'(p));
      cp_write((s + 1) % NUM_PORTS, a + 48'h40, 1'b1, '1, 3'(p));
      if (round < 2) evicted.push_back(a);
    end
  drain(400000);
  mem_ready_pct = 100;
  wait_cycles(500);
  foreach (evicted[i])
    for (int half = 0; half < 2; half++)
      if (mem_compare({evicted[i][47:7], 1'(half)}) != 0)
        sb_fail($sformatf("evicted half %h differs in memory", {evicted[i][47:7], 1'(half)}));
  restore_partitions();
  $display("%0d evicted lines checked in memory", evicted.size());
endtask

// Atomics, reads and host requests to a line whose dirty write-back waits for a slow B
task automatic t_cov_miss_behind_wb();
  int p = NUM_PARTS - 1;
  wait_ready();
  set_ways(p, 16'h1);
  mem_b_delay_min = 300;
  mem_b_delay_max = 400;
  for (int i = 0; i < 12; i++) begin
    int set = 170 + i;
    bit [47:0] a = line_addr(5600, set);
    bit [47:0] b = line_addr(5601, set);
    dsy_req r;
    cp_write(0, a, 1'b1, '1, 3'(p));
    cp_write(0, a + 48'h40, 1'b1, '1, 3'(p));
    drain();

    // The victim's write-back is outstanding while the next operation on it misses
    cp_write(1 % NUM_PORTS, b, 1'b1, '1, 3'(p));
    wait_cycles(30 + i);
    case (i % 3)
      0: cp_atomic(2 % NUM_PORTS, a + 48'((i % 8) * 8), AOP_ADD, ATYPE_I64, 64'(i + 1), 0, 3'(p));
      1: cp_read(2 % NUM_PORTS, a + 48'h40, 1'b1, '1, 3'(p));
      default: cp_atomic(2 % NUM_PORTS, a + 48'h44, AOP_CAS, ATYPE_I32, 64'(i), '0, 3'(p));
    endcase
    r = last_req;
    drain();
    begin
      longint b_cycle = -1;
      foreach (mem_b_log_line[k]) if (mem_b_log_line[k] == a[47:7]) b_cycle = mem_b_log_cycle[k];
      if (b_cycle < r.t_accept)
        sb_fail($sformatf("operation %0d: no write-back B of its line after it was accepted", i));
      if (r.rsp_err || r.chunks[0].commit_cycle <= b_cycle)
        sb_fail($sformatf("operation %0d: status %0d, committed at %0d, write-back B at %0d", i,
                          r.rsp_status, r.chunks[0].commit_cycle, b_cycle));
    end
  end
  mem_b_delay_min = 1;
  mem_b_delay_max = 8;
  restore_partitions();
endtask

// A read of missing bytes on a present line whose clean write-back waits for a slow B
task automatic t_cov_read_behind_clean();
  wait_ready();
  mem_b_delay_min = 300;
  mem_b_delay_max = 400;
  for (int i = 0; i < 8; i++) begin
    bit [47:0] a = line_addr(5700 + i, 190 + i);
    dsy_req r;
    bit [31:0] st;
    longint t0;
    longint b_cycle = -1;
    bit written = 0;
    cp_write(0, a, 1'b0, {32'b0, 32'h0000_FFFF}, 3'(0));
    drain();

    // Clean the line, and read it as soon as its write-back is on the memory port
    reg_write(REG_MNT_BASE_LO, {a[31:7], 7'b0});
    reg_write(REG_MNT_BASE_HI, {16'b0, a[47:32]});
    reg_write(REG_MNT_LINES, 32'd1);
    reg_write(REG_MNT_CMD, 32'(MNT_CLEAN));
    t0 = cycle;
    while (!written) begin
      @(posedge clk);
      foreach (mem_w_log[k]) if (mem_w_log[k].cyc >= t0 && mem_w_log[k].half[41:1] == a[47:7]) written = 1;
      if (cycle - t0 > 5000) sb_fail($sformatf("line %0d: the clean wrote nothing back", i));
    end
    cp_read(1 % NUM_PORTS, a, 1'b0, 64'hFFFF_FFFF, 3'(0));
    r = last_req;
    drain();
    do begin
      wait_cycles(8);
      reg_read(REG_MNT_STATUS, st);
      if (cycle - t0 > 20000) sb_fail($sformatf("line %0d: clean not done", i));
    end while (!(st & MNT_DONE));
    foreach (mem_b_log_line[k]) if (mem_b_log_line[k] == a[47:7] && mem_b_log_cycle[k] >= t0) b_cycle = mem_b_log_cycle[k];
    if (b_cycle < 0 || r.rsp_err || r.chunks[0].commit_cycle <= b_cycle)
      sb_fail($sformatf("line %0d: read status %0d committed at %0d, write-back B at %0d", i,
                        r.rsp_status, r.chunks[0].commit_cycle, b_cycle));
  end
  mem_b_delay_min = 1;
  mem_b_delay_max = 8;
endtask

`DSY_TEST("cov_recall_backlog", t_cov_recall_backlog())
`DSY_TEST("cov_mnt_range_top", t_cov_mnt_range_top())
`DSY_TEST("cov_err_same_cycle", t_cov_err_same_cycle())
`DSY_TEST("cov_scrub_starve", t_cov_scrub_starve())
`DSY_TEST("cov_wb_backpressure", t_cov_wb_backpressure())
`DSY_TEST("cov_miss_behind_wb", t_cov_miss_behind_wb())
`DSY_TEST("cov_read_behind_clean", t_cov_read_behind_clean())
