// Tests for functional coverage bins that the other tests leave empty, included in dsy_top_tests.svh

localparam longint FCOV_MNT_TAG = 7000;
localparam int FCOV_DSET = 1300;

// Lines of one maintenance round: dirty, clean, held by the host, then fetched while it runs
function automatic bit [47:0] fcov_mnt_line(int round, int i);
  return line_addr(FCOV_MNT_TAG + round, 0) + 48'(i * 128);
endfunction

task automatic fcov_mnt_prepare(int round, int lines);
  for (int i = 0; i < 8; i++) mnt_write_line(i % NUM_PORTS, fcov_mnt_line(round, i), 0);
  for (int i = 8; i < 16; i++) begin
    cp_read(i % NUM_PORTS, fcov_mnt_line(round, i), 1'b1, '1, 3'(0));
    cp_read((i + 1) % NUM_PORTS, fcov_mnt_line(round, i) + 48'h40, 1'b1, '1, 3'(0));
  end
  drain();

  // Shared with the host while the slice holds them dirty
  for (int i = 16; i < 20; i++) mnt_write_line(i % NUM_PORTS, fcov_mnt_line(round, i), 0);
  drain();
  for (int i = 16; i < 20; i++) begin
    bit [47:0] a = fcov_mnt_line(round, i);
    host_cmd(HCMD_RS, a[47:7]);
  end
  host_quiesce();

  // Slow fills, so that the walk meets lines whose fetch is still at the memory port
  mem_latency = 1200;
  for (int i = 20; i < lines; i++)
    cp_read(i % NUM_PORTS, fcov_mnt_line(round, i) + 48'((i % 2) * 64), 1'b1, '1, 3'(0));
  wait_cycles(40);
endtask

// Every command kind by every scope, and a way-mask walk, over dirty, clean,
// host-held and in-flight lines. The host holds its lines shared, so memory
// stays exact and the command's own checks apply.
task automatic t_fcov_maint_states();
  int lines = SETS / 2 < 128 ? SETS / 2 : 128;
  mnt_setup(2);
  for (int round = 0; round < 9; round++) begin
    int kind = round / 3;
    int scope = round % 3;
    fcov_mnt_prepare(round, lines);
    mnt_command(kind, scope, 0, '0, fcov_mnt_line(round, 0), lines);
    mnt_wait();
    mem_latency = 200;
    drain();
  end

  // Partition 0 gives up every way but the top one, with the same mix of lines in them
  fcov_mnt_prepare(9, lines);
  set_ways(0, 16'(32'h1 << (NUM_WAYS - 1)));
  mnt_wait_shrink();
  mem_latency = 200;
  drain();
  set_ways(0, 16'((32'h1 << NUM_WAYS) - 1));
  host_final_check();
  flush_and_compare(0, lines, FCOV_MNT_TAG + 100);
endtask

function automatic bit [40:0] fcov_dir_line(int state, int k);
  return hline(FCOV_DSET + state, k);
endfunction

// Four client accesses to one state: reads and writes at gpu and sys scope
task automatic fcov_dir_accesses(int state, int first);
  for (int k = 0; k < 4; k++) begin
    bit [40:0] l = fcov_dir_line(state, first + k);
    if (k < 2) begin
      void'(gpu_read(k % NUM_PORTS, l, 1'b0, 1'(k), 3'(0)));
    end else begin
      dsy_req w = gpu_write(k % NUM_PORTS, l, 1'b0, {rand_mask32(), rand_mask32()}, 3'(0));
      w.scope = 1'(k - 2);
    end
  end
endtask

// Client reads and writes at both scopes to lines the host holds shared, holds
// exclusive, holds with its GrantAck not yet sent, and has a recall outstanding on,
// and an upgrade request from shared
task automatic t_fcov_dir_access();
  wait_ready();

  // Not held, shared and exclusive
  fcov_dir_accesses(0, 0);
  for (int k = 0; k < 4; k++) host_cmd(HCMD_RS, fcov_dir_line(1, k));
  for (int k = 0; k < 4; k++) host_cmd(HCMD_RU, fcov_dir_line(2, k));
  host_quiesce();
  fcov_dir_accesses(1, 0);
  fcov_dir_accesses(2, 0);
  drain();
  host_quiesce();

  // Grants whose GrantAck the host holds back
  host_hold_wb = 1'b1;
  for (int k = 0; k < 4; k++) host_cmd(HCMD_RU, fcov_dir_line(3, k));
  for (int k = 0; k < 4; k++) host_wait(fcov_dir_line(3, k), HS_E);
  fcov_dir_accesses(3, 0);
  wait_cycles(300);
  host_hold_wb = 1'b0;
  drain();
  host_quiesce();

  // A recall answered late, with more accesses to the line while it is outstanding
  host_recall_delay = 1500;
  for (int k = 0; k < 4; k++) host_cmd(HCMD_RU, fcov_dir_line(4, k));
  host_quiesce();
  for (int k = 0; k < 4; k++) begin
    void'(gpu_write(k % NUM_PORTS, fcov_dir_line(4, k), 1'b1, '1, 3'(0)));
    wait_recall_offered(fcov_dir_line(4, k));
  end
  fcov_dir_accesses(4, 0);
  drain();
  host_recall_delay = 0;
  host_quiesce();

  // Upgrades from shared
  for (int k = 4; k < 8; k++) host_cmd(HCMD_RS, fcov_dir_line(1, k));
  host_quiesce();
  for (int k = 4; k < 8; k++) host_cmd(HCMD_RU, fcov_dir_line(1, k));
  host_quiesce();
  host_final_check();
endtask

// A directory parity error met by client accesses that the other parity tests leave
// out: gpu-scope reads and sys-scope writes. Each access names the line of the bad
// entry, so the line is recalled to invalid and then served.
task automatic t_fcov_dir_parity();
  int flip_bits[4] = '{3, 30, 35, 12};
  wait_ready();
  reg_write(REG_IRQ_ENABLE, 32'h1);
  for (int round = 0; round < 4; round++) begin
    bit [40:0] a = fcov_dir_line(6, round);
    bit write = round[0];
    bit dirty = round >= 2;
    bit shared;
    int way;
    longint t0;
    dsy_req r;
    string what = $sformatf("round %0d, %s-scope %s", round, write && round != 3 ? "sys" : "gpu",
                            write ? "write" : "read");

    // Held exclusive, dirty in the last two rounds
    host_cmd(HCMD_RU, a);
    if (dirty) host_cmd(HCMD_STORE, a);
    host_quiesce();
    way = dir_way_of(a);
    if (way < 0) host_fail(a, "no directory entry holds the line the host was granted");
    clear_err_log();
    dir_flip(way, dir_set_of(a), flip_bits[round]);

    t0 = cycle;
    if (write) begin
      r = gpu_write(round % NUM_PORTS, a, round[1], {rand_mask32(), rand_mask32()}, 3'(0));
      r.scope = round != 3;
    end else begin
      r = gpu_read(round % NUM_PORTS, a, round[1], 1'b0, 3'(0));
    end
    wait_closed(r, 20000);
    drain();
    host_quiesce();

    if (host_recalls_since(a, t0, shared) != 1 || shared)
      host_fail(a, $sformatf("%s: expected one RecallToInvalid after the error", what));
    if (host_line(a).state != HS_I)
      host_fail(a, $sformatf("%s: host holds the line %s", what, host_line(a).state.name()));
    expect_err_event(what, ERRSRC_DIR_TB, 1'b1, a);
    clear_err_log();

    // The line works normally afterwards
    host_cmd(HCMD_RU, a);
    host_cmd(HCMD_STORE, a);
    host_quiesce();
  end
  host_final_check();
  host_stats();
endtask

localparam longint FCOV_ATOMIC_TAG = 7200;

// Every atomic operation and type twice: once on a line that is not cached, so that
// it fetches the line itself, and once on a line whose fetch for a read is already at
// the memory port. Integer results are checked by the reference model, and the
// floating-point words are replayed against softfloatpy as in top/atomic_fp.
task automatic t_fcov_atomic_kinds();
  bit [3:0] aops[$];
  bit [2:0] types[$];
  bit [47:0] fp_addrs[$];
  bit [2:0] fp_types[$];
  string path = "build/fcov_atomic_fp_log.txt";
  int status;
  void'($value$plusargs("fp_log=%s", path));
  wait_ready();
  for (int op = AOP_ADD; op <= AOP_CAS; op++) begin
    aops.push_back(4'(op));
    types.push_back(ATYPE_I32);
    aops.push_back(4'(op));
    types.push_back(ATYPE_I64);
  end
  for (int op = AOP_FADD; op <= AOP_FMAX; op++)
    for (int t = ATYPE_F32; t <= ATYPE_BF16; t++) begin
      aops.push_back(4'(op));
      types.push_back(3'(t));
    end

  foreach (aops[k]) begin
    int port = k % NUM_PORTS;
    bit [47:0] cold = line_addr(FCOV_ATOMIC_TAG + k, 400 + k) + 48'((k % 8) * 8);
    bit [47:0] busy = line_addr(FCOV_ATOMIC_TAG + 100 + k, 440 + k) + 48'((k % 8) * 8);
    bit fp = atomic_is_fp(types[k]);
    longint since = cycle;

    // Its own fetch
    cp_atomic(port, cold, aops[k], types[k], fp ? 64'(fp_special(types[k])) : {$urandom, $urandom},
              mem_init(cold[47:6]) [cold[5:3]*64+:64], 3'(0));

    // A fill in flight
    cp_read((port + 1) % NUM_PORTS, busy & ~48'h3F, 1'b1, '1, 3'(0));
    while (ar_count_line(busy[47:7], since) == 0) begin
      if (cycle - since > 5000) sb_fail($sformatf("no fetch of %h for the read", busy));
      @(posedge clk);
    end
    cp_atomic(port, busy, aops[k], types[k], fp ? 64'(fp_special(types[k])) : {$urandom, $urandom},
              mem_init(busy[47:6]) [busy[5:3]*64+:64], 3'(0));
    if (fp) begin
      fp_addrs.push_back(cold);
      fp_addrs.push_back(busy);
      fp_types.push_back(types[k]);
      fp_types.push_back(types[k]);
    end
    drain();
  end

  // Final floating-point values, read back one word at a time
  foreach (fp_addrs[i]) begin
    dsy_req r;
    fp_rec_t e;
    int n = atomic_bytes(fp_types[i]);
    read_now(i % NUM_PORTS, fp_addrs[i] & ~48'h1F, 1'b0, 64'hFFFF_FFFF, 3'(0), r);
    if (r.rsp_status != RSP_OK) sb_fail($sformatf("final read of %h answered %0d", fp_addrs[i],
                                                  r.rsp_status));
    e = '{kind: "F", addr: fp_addrs[i], atype: fp_types[i], aop: 0, operand: 0,
          value: 64'(r.rsp_data[0] >> (8 * fp_addrs[i][4:0])) & ((64'h1 << (8 * n)) - 1),
          filled: 1};
    if (fp_words.exists(fp_addrs[i])) fp_log.push_back(e);
  end
  if (fp_lost.size() != 0) sb_fail("floating-point words lost track of their values");
  if (st_fp_atomic != fp_addrs.size()) sb_fail($sformatf(
      "%0d floating-point atomics committed, %0d sent", st_fp_atomic, fp_addrs.size()));
  if (!fp_log_write(path)) sb_fail($sformatf("cannot write the atomic log %s", path));
  status = $system({"python3 scripts/check_fp_atomics.py ", path});
  if (status != 0) sb_fail($sformatf("floating-point replay failed (status %0d)", status));
  flush_and_compare(400, 70, FCOV_ATOMIC_TAG + 300);
endtask

localparam longint FCOV_WAIT_TAG = 7600;
localparam int FCOV_WAIT_CLASSES = 11;
localparam int FCOV_WAIT_DSET = 1340;

// One operation of a class to half 0 of a line: 32- and 64-byte reads, full- and
// partial-sector writes, an atomic, copy-engine and host I/O reads and writes of one
// half, and the host's ReadShared and ReadUnique
task automatic fcov_issue(int kind, bit [40:0] line, bit sys);
  bit [47:0] a = {line, 7'b0};
  int port = kind % NUM_PORTS;
  dsy_req r;
  case (kind)
    0: cp_read(port, a, 1'b0, 64'hFFFF_FFFF, 3'(0));
    1: cp_read(port, a, 1'b1, '1, 3'(0));
    2: cp_write(port, a, 1'b1, '1, 3'(0));
    3: cp_write(port, a, 1'b0, {32'b0, rand_mask32() & 32'h0FFF_FFF0}, 3'(0));
    4: cp_atomic(port, a + 48'h8, AOP_ADD, ATYPE_I64, {$urandom, $urandom}, 0, 3'(0));
    5, 6, 7, 8: begin
      int axi = kind < 7 ? AXI_CE : AXI_HIO;
      bit wr = kind == 6 || kind == 8;
      r = axi_burst(axi, wr, 8'(kind), a, 1, 3'(0));
      r.user[3] = sys;
      if (wr) axi_wr_q[axi].push_back(r);
      else axi_rd_q[axi].push_back(r);
    end
    9: host_cmd(HCMD_RS, line);
    default: host_cmd(HCMD_RU, line);
  endcase
  if (kind <= 4) last_req.scope = sys;
endtask

function automatic bit [40:0] fcov_wait_line(int phase, int kind, int k);
  bit [47:0] a = line_addr(FCOV_WAIT_TAG + 16 * phase + k, 200 + 16 * (phase % 4) + kind);
  return a[47:7];
endfunction

task automatic fcov_wait_fetch(bit [40:0] line, longint since);
  while (ar_count_line(line, since) == 0) begin
    if (cycle - since > 5000) sb_fail($sformatf("no fetch of line %h", line));
    @(posedge clk);
  end
endtask

// Every operation class into every wait of partition 0 that its specification allows
task automatic t_fcov_wait_sweep();
  int ways = NUM_WAYS;
  int wq = 16 / NUM_PARTS > 0 ? 16 / NUM_PARTS : 1;
  wait_ready();

  // A fill of the line in flight
  mem_latency = 1500;
  for (int kind = 0; kind < FCOV_WAIT_CLASSES; kind++) begin
    bit [40:0] l = fcov_wait_line(0, kind, 0);
    longint since = cycle;
    cp_read((kind + 1) % NUM_PORTS, {l, 7'b0}, 1'b1, '1, 3'(0));
    fcov_wait_fetch(l, since);

    // Reads merge into the miss until its list of waiting reads is full
    if (kind <= 1 || kind == 5 || kind == 7)
      for (int k = 0; k < 40; k++) cp_read(k % NUM_PORTS, {l, 7'b0}, 1'b1, '1, 3'(0));
    fcov_issue(kind, l, 1'b0);
  end
  wait_cycles(200);
  mem_latency = 200;
  drain();
  host_quiesce();

  // Every way of partition 0 in the set held by a miss
  set_ways(0, 16'h1);
  mem_latency = 1500;
  for (int kind = 0; kind < FCOV_WAIT_CLASSES; kind++) begin
    bit [40:0] l = fcov_wait_line(1, kind, 0);
    longint since = cycle;
    cp_read((kind + 1) % NUM_PORTS, {l, 7'b0}, 1'b1, '1, 3'(0));
    fcov_wait_fetch(l, since);
    fcov_issue(kind, fcov_wait_line(1, kind, 1), 1'b0);

    // Right behind a sent-back operation of its set, and a host I/O write out of sequence
    fcov_issue(kind, fcov_wait_line(1, kind, 2), 1'b0);
    if (kind == 8) fcov_issue(1, fcov_wait_line(1, kind, 3), 1'b0);
    fcov_issue(kind, fcov_wait_line(1, kind, 4), 1'b0);
  end
  wait_cycles(200);
  mem_latency = 200;
  drain();
  host_quiesce();
  set_ways(0, 16'((32'h1 << ways) - 1));

  // Partition 0 with one MSHR, held by a slow miss
  reg_write(reg_part(0, 2), {8'b0, 8'(wq), 8'd1, 8'(128 / NUM_PARTS)});
  mem_latency = 1500;
  begin
    bit [40:0] l = fcov_wait_line(2, 15, 0);
    longint since = cycle;
    cp_read(0, {l, 7'b0}, 1'b1, '1, 3'(0));
    fcov_wait_fetch(l, since);
  end
  for (int kind = 0; kind < FCOV_WAIT_CLASSES; kind++) fcov_issue(kind, fcov_wait_line(2, kind, 0), 1'b0);
  wait_cycles(200);
  mem_latency = 200;
  drain();
  host_quiesce();
  restore_partitions();

  // Partition 0 with one way and one write-back entry, taken by an eviction that the
  // memory port does not accept, so every allocation over a dirty line waits for it
  set_ways(0, 16'h1);
  for (int kind = 0; kind < FCOV_WAIT_CLASSES; kind++) begin
    bit [47:0] a = {fcov_wait_line(3, kind, 0), 7'b0};
    cp_write(kind % NUM_PORTS, a, 1'b1, '1, 3'(0));
    cp_write(kind % NUM_PORTS, a + 48'h40, 1'b1, '1, 3'(0));
  end
  begin
    bit [47:0] a = {fcov_wait_line(3, 15, 0), 7'b0};
    cp_write(0, a, 1'b1, '1, 3'(0));
  end
  drain();
  reg_write(reg_part(0, 2), {8'b0, 8'd1, 8'(NUM_MSHRS / NUM_PARTS), 8'(128 / NUM_PARTS)});
  mem_ready_pct = 0;
  cp_write(0, {fcov_wait_line(3, 15, 1), 7'b0}, 1'b1, '1, 3'(0));
  wait_cycles(50);
  for (int kind = 0; kind < FCOV_WAIT_CLASSES; kind++) fcov_issue(kind, fcov_wait_line(3, kind, 1), 1'b0);
  wait_cycles(300);
  mem_ready_pct = 100;
  drain();
  host_quiesce();
  restore_partitions();

  // The write-back of the line still waiting for its B
  set_ways(0, 16'h1);
  for (int kind = 0; kind < FCOV_WAIT_CLASSES; kind++) begin
    bit [47:0] a = {fcov_wait_line(4, kind, 0), 7'b0};
    cp_write(kind % NUM_PORTS, a, 1'b1, '1, 3'(0));
    cp_write(kind % NUM_PORTS, a + 48'h40, 1'b1, '1, 3'(0));
  end
  drain();

  // Entries free only at the B, so partition 0 gets room for every eviction at once
  reg_write(reg_part(0, 2), {8'b0, 8'd12, 8'(NUM_MSHRS / NUM_PARTS), 8'(128 / NUM_PARTS)});
  mem_b_delay_min = 1500;
  mem_b_delay_max = 1500;
  begin
    longint since = cycle;
    int written = 0;
    for (int kind = 0; kind < FCOV_WAIT_CLASSES; kind++)
      cp_write(kind % NUM_PORTS, {fcov_wait_line(4, kind, 1), 7'b0}, 1'b1, '1, 3'(0));

    // Every evicted line on the memory port, its B still 1,500 cycles away
    while (written < FCOV_WAIT_CLASSES) begin
      if (cycle - since > 1200) sb_fail($sformatf("%0d of the evicted lines written", written));
      @(posedge clk);
      written = 0;
      for (int kind = 0; kind < FCOV_WAIT_CLASSES; kind++) begin
        bit seen = 0;
        foreach (mem_w_log[k])
        if (mem_w_log[k].cyc >= since && mem_w_log[k].half[41:1] == fcov_wait_line(4, kind, 0)) seen = 1;
        written += seen;
      end
    end
  end
  for (int kind = 0; kind < FCOV_WAIT_CLASSES; kind++) fcov_issue(kind, fcov_wait_line(4, kind, 0), 1'b0);
  wait_cycles(100);
  mem_b_delay_min = 1;
  mem_b_delay_max = 8;
  drain();
  host_quiesce();
  restore_partitions();

  // Recalls: sys-scope chunks to lines the host holds exclusive, and host requests
  // into a full directory set
  for (int kind = 0; kind < 9; kind++) host_cmd(HCMD_RU, fcov_wait_line(5, kind, 0));
  for (int k = 0; k < DIR_WAYS; k++) host_cmd(HCMD_RU, hline(FCOV_WAIT_DSET, k));
  host_quiesce();
  host_recall_delay = 1500;
  for (int kind = 0; kind < 9; kind++) fcov_issue(kind, fcov_wait_line(5, kind, 0), 1'b1);
  fcov_issue(9, hline(FCOV_WAIT_DSET, DIR_WAYS), 1'b0);
  fcov_issue(10, hline(FCOV_WAIT_DSET, DIR_WAYS + 1), 1'b0);

  // gpu-scope reads of the set, so that the directory victims are read under their recall
  wait_cycles(100);
  for (int k = 0; k < DIR_WAYS; k++) void'(gpu_read(k % NUM_PORTS, hline(FCOV_WAIT_DSET, k), 1'b0, 1'b0, 3'(0)));
  wait_cycles(300);
  host_recall_delay = 0;
  drain();
  host_quiesce();

  // No room for a recall: sixteen outstanding, answered late
  for (int k = 0; k < 16; k++) host_cmd(HCMD_RU, fcov_wait_line(6, k % 11, k / 11));
  for (int kind = 0; kind < 9; kind++) host_cmd(HCMD_RU, fcov_wait_line(6, kind, 2));
  for (int k = 0; k < DIR_WAYS; k++) host_cmd(HCMD_RU, hline(FCOV_WAIT_DSET + 1, k));
  host_quiesce();
  host_recall_delay = 3000;
  for (int k = 0; k < 16; k++) begin
    bit [40:0] l = fcov_wait_line(6, k % 11, k / 11);
    void'(gpu_write(k % NUM_PORTS, l, 1'b0, '1, 3'(k % NUM_PARTS)));
    wait_recall_offered(l);
  end
  wait_cycles(20);
  for (int kind = 0; kind < 9; kind++) fcov_issue(kind, fcov_wait_line(6, kind, 2), 1'b1);
  fcov_issue(9, hline(FCOV_WAIT_DSET + 1, DIR_WAYS), 1'b0);
  fcov_issue(10, hline(FCOV_WAIT_DSET + 1, DIR_WAYS + 1), 1'b0);
  wait_cycles(300);
  host_recall_delay = 0;
  drain();
  host_quiesce();
  host_final_check();
  $display("send-backs by reason: %p", st_sb_reason);
endtask

// Results that the other tests leave out: partial sectors met by every class that
// reads, a write-back half behind the fill of its own half, write-back halves of
// absent lines waiting for partition 0's write-back entry, and host requests that
// meet an unacknowledged grant or an outstanding recall of their own line
task automatic t_fcov_results();
  int kinds[7] = '{0, 1, 4, 5, 7, 9, 10};
  bit [40:0] w = fcov_wait_line(7, 11, 0);
  bit [40:0] v[2] = '{fcov_wait_line(7, 12, 0), fcov_wait_line(7, 13, 0)};
  bit [40:0] g = fcov_wait_line(7, 14, 0);
  mnt_setup(2);

  // Bytes 0 to 7 written, then every reading class over the rest of the half
  foreach (kinds[i]) cp_write(0, {fcov_wait_line(7, kinds[i], 0), 7'b0}, 1'b0, 64'hFF, 3'(0));
  drain();
  foreach (kinds[i]) fcov_issue(kinds[i], fcov_wait_line(7, kinds[i], 0), 1'b0);
  drain();
  host_quiesce();

  // Writes of every class behind the merge fill of a partial sector, while the memory
  // port has not taken the fill's read yet
  for (int kind = 2; kind <= 8; kind++)
    if (kind != 4 && kind != 5 && kind != 7)
      cp_write(0, {fcov_wait_line(7, kind, 1), 7'b0}, 1'b0, 64'hFF, 3'(0));
  drain();
  mem_ready_pct = 0;
  for (int kind = 2; kind <= 8; kind++)
    if (kind != 4 && kind != 5 && kind != 7) begin
      cp_read(1 % NUM_PORTS, {fcov_wait_line(7, kind, 1), 7'b0}, 1'b0, 64'hFFFF_FFFF, 3'(0));
      wait_cycles(30);
      fcov_issue(kind, fcov_wait_line(7, kind, 1), 1'b0);
    end
  wait_cycles(100);
  mem_ready_pct = 100;
  drain();

  // A DirtyEvict whose first half waits for a gpu-scope read's fill of that half
  host_cmd(HCMD_RU, w);
  host_quiesce();
  mnt_command(MNT_INVAL, MNT_RANGE, 0, '0, {w, 7'b0}, 1);
  mnt_wait();
  mem_latency = 1500;
  begin
    longint since = cycle;
    void'(gpu_read(1 % NUM_PORTS, w, 1'b0, 1'b0, 3'(0)));
    fcov_wait_fetch(w, since);
  end
  host_cmd(HCMD_STORE, w);
  host_cmd(HCMD_EVICT, w);
  wait_cycles(200);
  mem_latency = 200;
  drain();
  host_quiesce();

  // DirtyEvicts of lines the slice does not hold, while partition 0's only
  // write-back entry is taken by an eviction that the memory port does not accept
  foreach (v[i]) host_cmd(HCMD_RU, v[i]);
  host_quiesce();
  foreach (v[i]) begin
    mnt_command(MNT_INVAL, MNT_RANGE, 0, '0, {v[i], 7'b0}, 1);
    mnt_wait();
  end
  set_ways(0, 16'h1);
  cp_write(0, {fcov_wait_line(7, 12, 1), 7'b0}, 1'b1, '1, 3'(0));
  drain();
  reg_write(reg_part(0, 2), {8'b0, 8'd1, 8'(NUM_MSHRS / NUM_PARTS), 8'(128 / NUM_PARTS)});
  mem_ready_pct = 0;
  cp_write(0, {fcov_wait_line(7, 12, 2), 7'b0}, 1'b1, '1, 3'(0));
  wait_cycles(50);
  foreach (v[i]) begin
    host_cmd(HCMD_STORE, v[i]);
    host_cmd(HCMD_EVICT, v[i]);
  end
  wait_cycles(300);
  mem_ready_pct = 100;
  drain();
  host_quiesce();
  restore_partitions();

  // An upgrade sent while the GrantAck of its GrantShared is held back
  host_hold_wb = 1'b1;
  host_cmd(HCMD_RS, g);
  host_wait(g, HS_S);
  host_cmd(HCMD_RU, g);
  wait_cycles(300);
  host_hold_wb = 1'b0;
  host_quiesce();

  // An upgrade, and a new ReadShared, while a RecallToInvalid of the line is answered late
  for (int round = 0; round < 2; round++) begin
    bit [40:0] q = fcov_wait_line(7, 15, round);
    host_cmd(HCMD_RS, q);
    host_quiesce();
    host_recall_delay = 1500;
    void'(gpu_write(0, q, 1'b0, '1, 3'(0)));
    wait_recall_offered(q);
    wait_cycles(5);
    host_cmd(round == 0 ? HCMD_RU : HCMD_RS, q);
    wait_cycles(100);
    host_recall_delay = 0;
    drain();
    host_quiesce();
  end
  host_final_check();
endtask

`DSY_TEST("fcov_maint_states", t_fcov_maint_states())
`DSY_TEST("fcov_dir_access", t_fcov_dir_access())
`DSY_TEST("fcov_dir_parity", t_fcov_dir_parity())
`DSY_TEST("fcov_atomic_kinds", t_fcov_atomic_kinds())
`DSY_TEST("fcov_wait_sweep", t_fcov_wait_sweep())
`DSY_TEST("fcov_results", t_fcov_results())
