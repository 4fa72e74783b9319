// Cases of the review of the later rules, worked at the ports

// Grant of a line after a cycle, or -1
function automatic int rv_grant_index(bit [40:0] line, longint since);
  foreach (host_gnt_log_line[i])
    if (host_gnt_log_line[i] == line && host_gnt_log_cycle[i] >= since) return i;
  return -1;
endfunction

// Hit reads on a port whose client holds its response channel, enough to fill
// the port's response space
task automatic rv_fill_port(int port, bit [47:0] lines[$], int part, int n);
  for (int i = 0; i < n; i++)
    cp_read(port, lines[i % lines.size()] + 48'((i / lines.size()) % 2 * 64), 1'b1, '1, 3'(part));
endtask

// Lines of one partition in sets away from the test sets, written so that reads hit
task automatic rv_hit_lines(int part, int tag, int first_set, int n, output bit [47:0] lines[$]);
  lines.delete();
  for (int i = 0; i < n; i++) begin
    lines.push_back(line_addr(tag, (first_set + i) % SETS));
    mnt_write_line(i % NUM_PORTS, lines[i], part);
  end
  drain();
endtask

// R3-1: a ReadUnique whose half 0 fetch failed loses its line while it waits for a
// recall, through a partition 0 miss (round 0) or a clean-invalidate step (round 1)
task automatic t_r3_1_fetch_err_evict();
  bit [15:0] all = 16'((32'h1 << NUM_WAYS) - 1);
  mnt_setup(1);
  for (int round = 0; round < 2; round++) begin
    int dset = 700 + round * 17;
    int set = dset % SETS;
    bit [40:0] a = hline(dset, 0);
    bit [40:0] b = hline(dset, 8);
    bit [47:0] c = line_addr(7800 + round, set);
    longint t0;
    int k;
    bit [1023:0] got;
    string what = round ? "clean-invalidate step" : "partition 0 miss";
    restore_partitions();
    mnt_wait_shrink();

    // Seven entries of directory set D taken, and line B cached by partition 1
    for (int i = 1; i < 8; i++) host_cmd(HCMD_RS, hline(dset, i));
    host_quiesce();
    set_ways(0, 16'h0004);
    set_ways(1, all & ~16'h0004);
    mnt_wait_shrink();
    mnt_write_line(1, {b, 7'b0}, 1);
    drain();

    // The ReadUnique of A fetches with half 0 failing, and B takes the last entry
    host_recall_delay = 2000;
    mem_rerr_once[{a, 1'b0}] = 1;
    t0 = cycle;
    host_cmd(HCMD_RU, a);
    wait_cycles(20);
    host_cmd(HCMD_RS, b);
    do begin
      @(posedge clk);
      if (cycle - t0 > 20000) sb_fail($sformatf("%s: no recall for the ReadUnique of A", what));
    end while (st_host_recall == 0 || host_rcl_log_cycle[$] < t0);
    wait_cycles(100);

    // A leaves its way while the ReadUnique waits for the recall
    if (round == 0) begin
      cp_read(0, c, 1'b0, 64'hFFFF_FFFF, 3'(0));
      drain();
    end else begin
      mnt_command(MNT_CLEAN_INVAL, MNT_RANGE, 0, '0, {a, 7'b0}, 1);
      mnt_wait();
    end
    host_quiesce(30000);
    host_recall_delay = 0;
    mem_rerr_once.delete({a, 1'b0});

    // The grant carries memory's half 1, and no word of a half whose fetch returned OKAY
    k = rv_grant_index(a, t0);
    if (k < 0) sb_fail($sformatf("%s: no grant of A", what));
    got = host_line(a).data;
    $display("%s: grant of A at %0d with poison %h", what, host_gnt_log_cycle[k], host_gnt_log_pois[k]);
    if (host_gnt_log_pois[k][15:8] != 0)
      sb_fail($sformatf("%s: grant poisons words %h of half 1, whose fetch returned OKAY", what,
                        host_gnt_log_pois[k][15:8]));
    if (got[1023:512] != mem_get({a, 1'b1}))
      sb_fail($sformatf("%s: half 1 of the grant differs from memory", what));

    // The host writes one word and evicts, and memory gets no poison in half 1
    host_cmd(HCMD_STORE, a);
    host_cmd(HCMD_EVICT, a);
    host_quiesce();
    poison_flush(a, 16'h0);
    if (mem_pget({a, 1'b1}) != 0)
      sb_fail($sformatf("%s: half 1 of A reached memory with poison %h", what, mem_pget({a, 1'b1})));
    for (int i = 1; i < 9; i++)
      if (host_line(hline(dset, i)).state != HS_I) host_cmd(HCMD_EVICT, hline(dset, i));
    host_quiesce();
  end
  restore_partitions();
  mnt_wait_shrink();
endtask

// R3-2: the recall-room wake-up goes to a write whose port has no response space
task automatic t_r3_2_rcl_room_stall();
  localparam int RECALLS = 16;
  bit [40:0] held[$];
  bit [47:0] hits[$];
  dsy_req l16, m;
  dsy_req fill[$];
  int recalls0, full0, uncommitted;
  longint t0;
  if (NUM_PARTS < 3 || NUM_PORTS < 3) sb_fail("the case needs three partitions and three ports");
  wait_ready();
  cp_max_outstanding = 128;
  reg_write(reg_part(2, 2), {8'b0, 8'(16 / NUM_PARTS), 8'(NUM_MSHRS / NUM_PARTS), 8'd40});
  rv_hit_lines(1, 7820, 40, 16, hits);

  // The host holds L0 to L16 and M exclusive
  for (int i = 0; i < RECALLS + 2; i++) begin
    held.push_back(hline(800 + i, 0));
    host_cmd(HCMD_RU, held[i]);
    host_cmd(HCMD_STORE, held[i]);
  end
  host_quiesce();

  // Port 2 fills the recall record, and port 1 parks the write of L16
  host_recall_delay = 2000;
  recalls0 = st_host_recall;
  full0 = st_sb_reason[WAIT_RCL_FULL];
  t0 = cycle;
  for (int i = 0; i < RECALLS; i++) begin
    dsy_req w = gpu_write(2, held[i], 1'b0, '1, 3'(2));
    w.scope = 1'b1;
  end
  while (st_host_recall - recalls0 < RECALLS) begin
    @(posedge clk);
    if (cycle - t0 > 1500) sb_fail("the recall record did not fill");
  end
  l16 = gpu_write(1, held[RECALLS], 1'b0, '1, 3'(1));
  l16.scope = 1'b1;
  wait_cycles(50);

  // Port 1's client stops taking responses, then port 2 writes M
  cp_rsp_ready_pct[1] = 0;
  for (int i = 0; i < 48; i++) begin
    cp_read(1, hits[i % hits.size()] + 48'((i / hits.size()) % 2 * 64), 1'b1, '1, 3'(1));
    fill.push_back(last_req);
  end
  wait_cycles(200);
  m = gpu_write(2, held[RECALLS+1], 1'b0, '1, 3'(2));
  m.scope = 1'b1;
  wait_closed(m, 12000);
  $display("write of M committed at %0d, %0d cycles after the first recall answers were due",
           m.chunks[0].commit_cycle, m.chunks[0].commit_cycle - (t0 + 2000));
  if (l16.closed) sb_fail("the write of L16 was answered while port 1 held its responses");

  // The case is reached only if L16 and M both parked and port 1 ran out of response space
  uncommitted = 0;
  foreach (fill[i]) if (fill[i].chunks.size() == 0 || fill[i].chunks[0].commit_cycle == 0) uncommitted++;
  $display("%0d WAIT_RCL_FULL send-backs, %0d of port 1's 48 reads not committed when M committed",
           st_sb_reason[WAIT_RCL_FULL] - full0, uncommitted);
  if (st_sb_reason[WAIT_RCL_FULL] - full0 < 2) sb_fail("L16 and M did not both park on WAIT_RCL_FULL");
  if (uncommitted == 0) sb_fail("port 1 never ran out of response space");

  // Port 1 takes its responses again
  cp_rsp_ready_pct[1] = 100;
  drain();
  host_quiesce();
  host_recall_delay = 0;
  restore_partitions();
endtask

// R3-2, way pass: a woken way waiter of a stalled port holds a free way
task automatic t_r3_2_way_pass_stall();
  bit [15:0] all = 16'((32'h1 << NUM_WAYS) - 1);
  int set = 300 % SETS;
  bit [47:0] hits[$];
  dsy_req r0, w1, w2;
  if (NUM_PARTS < 4 || NUM_PORTS < 3) sb_fail("the case needs four partitions and three ports");
  wait_ready();
  cp_max_outstanding = 128;
  reg_write(REG_IRQ_ENABLE, 32'h4);

  // Partitions 1 and 2 share way 3 alone, and partition 3's lines give port 1 its hits.
  // The other partitions keep every way, because they send nothing to the set.
  set_ways(1, 16'h0008);
  set_ways(2, 16'h0008);
  mnt_wait_shrink();
  rv_hit_lines(3 % NUM_PARTS, 7830, 41, 16, hits);

  // A partition 1 miss from port 0 holds way 3, and waiters of ports 1 and 2 park
  mem_latency = 1500;
  cp_read(0, line_addr(7840, set), 1'b0, 64'hFFFF_FFFF, 3'(1));
  r0 = last_req;
  wait_cycles(30);
  mem_latency = 200;
  cp_read(1, line_addr(7841, set), 1'b0, 64'hFFFF_FFFF, 3'(1));
  w1 = last_req;
  wait_cycles(30);
  cp_read(2, line_addr(7842, set), 1'b0, 64'hFFFF_FFFF, 3'(2));
  w2 = last_req;
  wait_cycles(30);

  // Port 1's client stops taking responses before way 3 is freed
  cp_rsp_ready_pct[1] = 0;
  rv_fill_port(1, hits, 1, 48);
  wait_closed(r0, 5000);
  wait_closed(w2, 6000);
  $display("way pass: first miss answered at %0d, port 2 waiter answered at %0d", r0.t_first_rsp,
           w2.t_first_rsp);
  if (w2.chunks[0].outcome == CS_HIT) sb_fail("the port 2 waiter hit, so it never waited for the way");
  cp_rsp_ready_pct[1] = 100;
  drain();
  restore_partitions();
  mnt_wait_shrink();
endtask

// R3-3: the woken way waiter loses its way to a PART_WAYS write before it commits.
// The write is placed at every cycle from the free of way 3 to the waiter's commit.
task automatic t_r3_3_way_pass_mask();
  localparam int SWEEP = 12;
  bit [15:0] all = 16'((32'h1 << NUM_WAYS) - 1);
  int set = 333 % SETS;
  if (NUM_PARTS < 3) sb_fail("the case needs three partitions");
  wait_ready();
  cp_max_outstanding = 128;
  reg_write(REG_IRQ_ENABLE, 32'h4);

  // Way-mask walks at the shortest interval, because every mask change starts one.
  // A walk then reaches this set about 1,300 cycles after the mask write.
  reg_write(REG_MNT_INTERVAL, 32'h1);
  for (int offset = 0; offset < SWEEP; offset++) begin
    bit [47:0] l0 = line_addr(7900 + offset * 5, set);
    bit [41:0] h0 = {l0[47:7], 1'b0};
    dsy_req m0, m2, r, q;
    longint t_fill, t0;

    // Partitions 0 and 1 have way 3 of every set, partition 2 way 5
    set_ways(0, 16'h0008);
    set_ways(1, 16'h0008);
    set_ways(2, 16'h0020);
    mnt_wait_shrink();

    // m0 in way 3 and m2 in way 5, then R and the younger Q park for way 3
    // m2 is given the longer memory latency, so it still holds way 5 at R's commit
    mem_latency = 400;
    cp_read(0, l0, 1'b0, 64'hFFFF_FFFF, 3'(0));
    m0 = last_req;
    wait_cycles(100);
    mem_latency = 800;
    cp_read(2, line_addr(7901 + offset * 5, set), 1'b0, 64'hFFFF_FFFF, 3'(2));
    m2 = last_req;
    wait_cycles(20);
    mem_latency = 200;
    cp_read(1 % NUM_PORTS, line_addr(7902 + offset * 5, set), 1'b0, 64'hFFFF_FFFF, 3'(0));
    r = last_req;
    wait_cycles(10);
    cp_read(3 % NUM_PORTS, line_addr(7903 + offset * 5, set), 1'b0, 64'hFFFF_FFFF, 3'(1));
    q = last_req;

    // The mask write, offset cycles after m0's fill reaches the port
    t0 = cycle;
    while (!mem_r_last.exists(h0) || mem_r_last[h0] < t0) begin
      @(posedge clk);
      if (cycle - t0 > 5000) sb_fail("the fill of m0 never came");
    end
    t_fill = cycle;
    wait_cycles(offset);
    set_ways(0, 16'h0020);

    // Q must take way 3 with no other traffic to the set
    wait_closed(q, 8000);
    wait_closed(m2, 8000);
    wait_closed(r, 8000);
    $display("mask write %0d cycles after the fill: R answered at %0d, Q at %0d (%s)", offset,
             r.t_first_rsp - t_fill, q.t_first_rsp - t_fill, q.chunks[0].outcome == CS_HIT ?
             "hit" : "miss");
    drain();
    mnt_wait_shrink();
  end
  restore_partitions();
  mnt_wait_shrink();
endtask

// R3-4: a whole-cache clean-invalidate meets an MSHR whose read cannot be answered
task automatic t_r3_4_mnt_hold_stall();
  localparam int INTERVAL = 2;
  int set = SETS - 40;
  bit [47:0] hits[$];
  bit [47:0] probe[$];
  bit [47:0] x = line_addr(7950, set);
  longint base_wr, base_rd, base_hio, worst_wr, worst_rd, worst_hio;
  longint t0;
  bit [31:0] progress;
  dsy_req r;
  if (NUM_PORTS < 3 || NUM_PARTS < 3) sb_fail("the case needs three partitions and three ports");
  mnt_setup(INTERVAL);
  rv_hit_lines(1, 7951, set + 1, 16, hits);
  for (int i = 0; i < 4; i++) probe.push_back(line_addr(7960 + i, set));

  // Unloaded latency of a port 2 write and read of set S and a host I/O write to it
  base_wr = 0;
  base_rd = 0;
  base_hio = 0;
  for (int i = 0; i < 4; i++) begin
    r = gpu_write(2, probe[i][47:7], 1'b0, '1, 3'(2));
    wait_closed(r);
    if (r.t_first_rsp - r.t_accept > base_wr) base_wr = r.t_first_rsp - r.t_accept;
    cp_read(2, probe[i], 1'b0, 64'hFFFF_FFFF, 3'(2));
    r = last_req;
    wait_closed(r);
    if (r.t_first_rsp - r.t_accept > base_rd) base_rd = r.t_first_rsp - r.t_accept;
    t0 = cycle;
    r = axi_line_op(AXI_HIO, 1'b1, 8'(i), probe[i][47:7] + 41'(SETS), 1'b0);
    wait_closed(r);
    if (cycle - t0 > base_hio) base_hio = cycle - t0;
  end
  drain();

  // The command starts, port 1 misses on X, and its client stops taking responses.
  // X's fill is made slow and partition 1's queue quota large, so the hits use up
  // the port's response space before the MSHR needs some for X.
  reg_write(reg_part(1, 2), {8'b0, 8'(16 / NUM_PARTS), 8'(NUM_MSHRS / NUM_PARTS), 8'd80});
  mnt_command(MNT_CLEAN_INVAL, MNT_ALL);
  mem_latency = 1000;
  cp_read(1, x, 1'b0, 64'hFFFF_FFFF, 3'(1));
  wait_cycles(4);
  mem_latency = 200;
  cp_rsp_ready_pct[1] = 0;
  rv_fill_port(1, hits, 1, 64);

  // Wait for the walk to reach set S
  t0 = cycle;
  do begin
    wait_cycles(16);
    reg_read(REG_MNT_PROGRESS, progress);
  end while (progress < 32'(set) && cycle - t0 < 20 * SETS * INTERVAL);
  wait_cycles(200);
  $display("walk progress %0d at %0d, set S is %0d", progress, cycle, set);
  if (mnt_finished == mnt_accepted)
    sb_fail("the walk finished while port 1 was stalled, so set S never met the MSHR of X");

  // Writes, reads and host I/O writes of set S while port 1 is stalled
  worst_wr = 0;
  worst_rd = 0;
  worst_hio = 0;
  for (int i = 0; i < 4; i++) begin
    dsy_req hio, younger;
    bit [47:0] other = line_addr(7970 + i, 3);
    r = gpu_write(2, probe[i][47:7], 1'b0, '1, 3'(2));
    wait_closed(r, 5000);
    if (r.t_first_rsp - r.t_accept > worst_wr) worst_wr = r.t_first_rsp - r.t_accept;
    cp_read(2, probe[i], 1'b0, 64'hFFFF_FFFF, 3'(2));
    r = last_req;
    wait_closed(r, 5000);
    if (r.t_first_rsp - r.t_accept > worst_rd) worst_rd = r.t_first_rsp - r.t_accept;
    t0 = cycle;
    hio = axi_line_op(AXI_HIO, 1'b1, 8'(8 + i), probe[i][47:7] + 41'(2 * SETS), 1'b0);
    younger = axi_line_op(AXI_HIO, 1'b1, 8'(16 + i), other[47:7], 1'b0);
    wait_closed(hio, 5000);
    wait_closed(younger, 5000);
    if (cycle - t0 > worst_hio) worst_hio = cycle - t0;
  end
  $display("set S under the stall: write %0d (unloaded %0d), read %0d (%0d), host I/O write pair %0d (single %0d)",
           worst_wr, base_wr, worst_rd, base_rd, worst_hio, base_hio);

  // Maintenance issues and the stalled port's reads may add a few cycles, no more
  if (worst_wr > 2 * base_wr + 16 || worst_rd > 2 * base_rd + 16 || worst_hio > 2 * base_hio + 32)
    sb_fail("set S traffic waited behind the stalled port");

  // The command finishes once port 1's client takes its responses
  cp_rsp_ready_pct[1] = 100;
  mnt_wait();
  drain();
  restore_partitions();
endtask

// R3-5: partition 0 can lose neither its last way (round 0) nor its last
// write-back entry (round 1), and host write-back data commit with one of each
task automatic t_r3_5_host_part0_empty();
  localparam int LINES = 8;
  localparam int EXTRA = 20;
  bit [15:0] all = 16'((32'h1 << NUM_WAYS) - 1);
  bit [31:0] quota = {8'b0, 8'(16 / NUM_PARTS > 0 ? 16 / NUM_PARTS : 1), 8'(NUM_MSHRS / NUM_PARTS),
                      8'(128 / NUM_PARTS)};
  if (NUM_PARTS < 2) sb_fail("the case needs two partitions");
  mnt_setup(1);
  for (int round = 0; round < 2; round++) begin
    bit [40:0] held[$];
    bit [40:0] extra[$];
    dsy_req writes[$];
    bit [31:0] old_value, new_value;
    bit err;
    string what = round ? "one write-back entry" : "one way";

    // The host holds dirty lines, and in round 1 partition 0's dirty lines fill their sets
    for (int i = 0; i < LINES; i++) begin
      held.push_back(hline(900 + round * 40 + i, 0));
      host_cmd(HCMD_RU, held[i]);
      host_cmd(HCMD_STORE, held[i]);
    end
    for (int i = 0; i < EXTRA; i++) begin
      extra.push_back(hline(950 + round * 40 + i, 0));
      host_cmd(HCMD_RU, extra[i]);
    end
    host_quiesce();

    // Only the sets of the lines that the host evicts are filled, so that the
    // recalling writes of partition 1 find a clean victim
    if (round == 1)
      for (int i = 0; i < LINES; i += 2)
        for (int k = 0; k < NUM_WAYS; k++)
          mnt_write_line(k % NUM_PORTS, line_addr(7980 + k, int'(held[i] % SETS)), 0);
    drain();

    // The zero write is refused and changes nothing, then partition 0 is left one
    reg_read(reg_part(0, round ? 2 : 1), old_value);
    if (round == 0) apb_write(reg_part(0, 1), 32'h0, err);
    else apb_write(reg_part(0, 2), quota & 32'hFF00_FFFF, err);
    reg_read(reg_part(0, round ? 2 : 1), new_value);
    $display("%s: zero write %s, register %h before and %h after", what, err ? "refused" : "taken",
             old_value, new_value);
    if (!err || new_value != old_value)
      sb_fail($sformatf("%s: the zero write to partition 0 got PSLVERR %0d and left %h (was %h)", what,
                        err, new_value, old_value));
    if (round == 0) begin
      set_ways(0, 16'h0001);
      mnt_wait_shrink();
    end else begin
      reg_write(reg_part(0, 2), (quota & 32'hFF00_FFFF) | 32'h0001_0000);
    end

    // DirtyEvicts of half the lines, recalls of the other half, then more recalls
    for (int i = 0; i < LINES; i++)
      if (i % 2 == 0) host_cmd(HCMD_EVICT, held[i]);
      else writes.push_back(gpu_write(1 % NUM_PORTS, held[i], 1'b1, 64'hFF, 3'(1)));
    host_quiesce(20000);
    foreach (extra[i]) writes.push_back(gpu_write(i % NUM_PORTS, extra[i], 1'b0, 64'hFF00, 3'(1)));
    foreach (writes[i]) wait_closed(writes[i], 20000);
    host_quiesce(20000);
    drain();
    $display("%s: %0d DirtyEvicts and %0d recalls committed", what, LINES / 2, LINES / 2 + EXTRA);

    // Every line reads back as the reference model has it, and the evicted
    // lines reach memory with the host's data once the cache lets them go
    foreach (held[i]) begin
      cp_read(i % NUM_PORTS, {held[i], 7'b0}, 1'b1, '1, 3'(1));
      cp_read((i + 1) % NUM_PORTS, {held[i], 7'h40}, 1'b1, '1, 3'(1));
    end
    drain();
    for (int i = 0; i < LINES; i += 2) poison_flush(held[i], 16'h0);
    restore_partitions();
    mnt_wait_shrink();
  end
endtask

`DSY_TEST("r3_1_fetch_err_evict", t_r3_1_fetch_err_evict())
`DSY_TEST("r3_2_rcl_room_stall", t_r3_2_rcl_room_stall())
`DSY_TEST("r3_2_way_pass_stall", t_r3_2_way_pass_stall())
`DSY_TEST("r3_3_way_pass_mask", t_r3_3_way_pass_mask())
`DSY_TEST("r3_4_mnt_hold_stall", t_r3_4_mnt_hold_stall())
`DSY_TEST("r3_5_host_part0_empty", t_r3_5_host_part0_empty())
