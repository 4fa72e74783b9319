// A client port that holds its responses, and the host write-back channel behind it

// Write-back channel records of one line
bit [40:0] rh_line;
longint rh_first_mshr;
int rh_mshr_sb;
longint rh_record[2];

always @(posedge clk)
  if (!in_reset && int'(u_dut.u_tag_pipe.cs_src) == 14 && u_dut.u_tag_pipe.cs_line == rh_line) begin
    if (u_dut.u_tag_pipe.cs_sb_valid && u_dut.u_tag_pipe.cs_sb_reason == WAIT_MSHR) begin
      rh_mshr_sb++;
      if (rh_first_mshr < 0) rh_first_mshr = cycle;
    end
    if (u_dut.u_tag_pipe.cs_valid && rh_record[u_dut.u_tag_pipe.cs_half] < 0)
      rh_record[u_dut.u_tag_pipe.cs_half] = cycle;
  end

// Cycle in which each watched request was answered
dsy_req rh_watch[$];
longint rh_closed_at[$];

always @(posedge clk)
  foreach (rh_watch[i]) if (rh_closed_at[i] < 0 && rh_watch[i].closed) rh_closed_at[i] = cycle;

// Cycles in which the held port offers a beat that its client does not take
int rh_port = -1;
longint rh_stalls;

always @(posedge clk)
  if (!in_reset && rh_port >= 0 && cp_rsp_valid[rh_port] && !cp_rsp_ready[rh_port]) rh_stalls++;

// gpu-scope reads of port 0, one at a time, while the flag is set. The flags are
// module variables because fork copies the task's own.
localparam longint RH_GPU_BOUND = 1000;
bit rh_probe_on;
int rh_probe_reads;
longint rh_probe_worst;

task automatic rh_probe(bit [2:0] part, string what);
  while (rh_probe_on) begin
    dsy_req r;
    longint t_read = cycle;
    cp_read(0, line_addr(7970 + rh_probe_reads / 16 % 4, 80 + rh_probe_reads % 16), 1'b1, '1, part);
    r = last_req;
    while (!r.closed && cycle - t_read <= RH_GPU_BOUND) @(posedge clk);
    if (!r.closed)
      sb_fail($sformatf("%s: a gpu-scope read was not answered within %0d cycles while a port held its responses",
                        what, RH_GPU_BOUND));
    if (cycle - t_read > rh_probe_worst) rh_probe_worst = cycle - t_read;
    rh_probe_reads++;
    repeat (64) @(posedge clk);
  end
endtask

function automatic int rh_watch_add(dsy_req r);
  rh_watch.push_back(r);
  rh_closed_at.push_back(-1);
  return rh_watch.size() - 1;
endfunction

// The last port holds its response channel for HOLD cycles while the MSHR of line x,
// which the host holds dirty, and the MSHRs of other misses wait to answer that port.
// The host then writes x back (round 0 a DirtyEvict, round 1 the RecallAckData of a
// recall by another partition), and its halves wait for the MSHR. With lost_tag, x's
// tag is flipped after the fill, so x is absent and only the MSHR holds it. Two other
// partitions then make sys-scope accesses to host-held lines y and z, whose recall
// answers queue behind x's halves. Both halves of x must commit within the
// specification's bound, T_RSP + 512 cycles from the fill, with T_RSP taken as the
// cycles in which the held port offered a beat that was not taken. The accesses get
// TRIP cycles more of the test's own, for the answers' trip through the write-back
// channel and the accesses themselves. Another partition's gpu-scope reads of other
// lines go on meanwhile, and everything drains after the release.
task automatic t_rsp_hold(bit lost_tag);
  localparam longint HOLD = 20000;
  localparam longint FREE_BOUND = 512;
  localparam longint TRIP = 200;
  localparam int SLOW_FILL = 1500;
  localparam int OTHER_MISSES = 12;
  int held = NUM_PORTS - 1;
  bit [2:0] held_part = 3'(NUM_PARTS > 2 ? 2 : 0);
  bit [2:0] part_y = 3'(1 % NUM_PARTS);
  bit [2:0] part_z = 3'(3 % NUM_PARTS);
  bit [47:0] hits[$];
  if (NUM_PORTS < 4) sb_fail("the case needs four ports");
  mnt_setup(1);
  rv_hit_lines(int'(held_part), 7840, 41, 16, hits);

  for (int round = 0; round < 2; round++) begin
    int dset = 120 + round * 37 + (lost_tag ? 300 : 0);
    bit [40:0] x = hline(dset, 60 + round);
    bit [40:0] y = hline(dset + 1, 60 + round);
    bit [40:0] z = hline(dset + 2, 60 + round);
    int set = int'(x % SETS);
    string what;
    dsy_req fills[4];
    dsy_req others[OTHER_MISSES];
    dsy_req recaller, read_y, write_z;
    int w_y, w_z;
    longint t_hold, t_fill, t_release, t0;
    longint bound;
    bit dropped = 1'b0;
    if (lost_tag) what = "tag lost under an MSHR";
    else what = "fill in flight";
    if (round == 0) what = {what, ", DirtyEvict"};
    else what = {what, ", RecallAckData"};

    // The host holds x, y and z exclusive and dirty, and x then leaves the slice
    host_cmd(HCMD_RU, x);
    host_cmd(HCMD_STORE, x);
    host_cmd(HCMD_RU, y);
    host_cmd(HCMD_STORE, y);
    host_cmd(HCMD_RU, z);
    host_cmd(HCMD_STORE, z);
    host_quiesce();
    drain();
    mnt_command(MNT_INVAL, MNT_RANGE, 0, '0, {x, 7'b0}, 1);
    mnt_wait();
    for (int i = mnt_first_rec; i < mnt_recs.size(); i++)
      if (mnt_recs[i].line == x && mnt_recs[i].mask[4]) dropped = 1'b1;
    if (!dropped) sb_fail($sformatf("%s: the invalidate did not drop line %h", what, x));

    // The held port's misses of other lines and its gpu-scope reads of every sector of x
    // miss, and hits then take its response space, so the fills return to a port with no
    // room for their answers, and x's answers are not the only ones waiting for room
    t_hold = cycle;
    cp_rsp_ready_pct[held] = 0;
    rh_port = held;
    rh_stalls = 0;
    mem_latency = SLOW_FILL;
    for (int k = 0; k < OTHER_MISSES; k++) begin
      cp_read(held, line_addr(7880 + round, 100 + k), 1'b1, '1, held_part);
      others[k] = last_req;
    end
    for (int k = 0; k < 4; k++) begin
      cp_read(held, {x, 7'b0} + 48'(k * 32), 1'b0, 64'hFFFF_FFFF, held_part);
      fills[k] = last_req;
    end
    foreach (fills[k])
      while (fills[k].chunks.size() == 0 || !fills[k].chunks[0].done) begin
        @(posedge clk);
        if (cycle - t_hold > 1000) sb_fail($sformatf("%s: the held port's reads of x did not commit", what));
      end
    mem_latency = 200;
    foreach (fills[k])
      if (fills[k].chunks[0].outcome != CS_MISS)
        sb_fail($sformatf("%s: the held port's read of sector %0d of x did not miss", what, k));
    rv_fill_port(held, hits, int'(held_part), 48);
    while (!mem_r_last.exists({x, 1'b0}) || !mem_r_last.exists({x, 1'b1}) ||
           mem_r_last[{x, 1'b0}] < t_hold || mem_r_last[{x, 1'b1}] < t_hold) begin
      @(posedge clk);
      if (cycle - t_hold > SLOW_FILL + 1000) sb_fail($sformatf("%s: the fill of x did not return", what));
    end
    t_fill = mem_r_last[{x, 1'b0}] > mem_r_last[{x, 1'b1}] ? mem_r_last[{x, 1'b0}] : mem_r_last[{x, 1'b1}];
    wait_cycles(50);

    // A flipped tag bit leaves x absent, with its MSHR still open
    if (lost_tag) begin
      int way;
      find_way({x, 7'b0}, way);
      if (way < 0) sb_fail($sformatf("%s: line x is not cached after its fill", what));
      clear_err_log();
      @(negedge clk);
      tag_probe(set, way, 64'h1);
    end

    // The host's write-back of x waits for the MSHR
    rh_line = x;
    rh_first_mshr = -1;
    rh_mshr_sb = 0;
    rh_record[0] = -1;
    rh_record[1] = -1;
    t0 = cycle;
    if (round == 0) host_cmd(HCMD_EVICT, x);
    else recaller = gpu_read(2, x, 1'b0, 1'b1, part_z);
    while (rh_first_mshr < 0 && cycle - t0 < 1000) @(posedge clk);
    if (rh_first_mshr < 0) sb_fail($sformatf("%s: test setup: no half of x waited for the MSHR", what));

    // Sys-scope accesses of two other partitions need recalls
    read_y = gpu_read(1, y, 1'b0, 1'b1, part_y);
    write_z = gpu_write(2, z, 1'b1, '1, part_z);
    w_y = rh_watch_add(read_y);
    w_z = rh_watch_add(write_z);

    // gpu-scope reads of other lines while the port is held
    rh_probe_on = 1'b1;
    rh_probe_reads = 0;
    rh_probe_worst = 0;
    fork
      rh_probe(part_y, what);
    join_none

    // Release, and the halves and the accesses behind them finish
    while (cycle - t_hold < HOLD) @(posedge clk);
    rh_probe_on = 1'b0;
    foreach (fills[k])
      if (fills[k].closed) sb_fail($sformatf("%s: the held port's client took a response during the hold", what));
    foreach (others[k])
      if (others[k].closed) sb_fail($sformatf("%s: the held port's client took a response during the hold", what));
    t_release = cycle;
    cp_rsp_ready_pct[held] = 100;
    bound = t_fill + rh_stalls + FREE_BOUND;
    while ((rh_closed_at[w_y] < 0 || rh_closed_at[w_z] < 0 || rh_record[0] < 0 || rh_record[1] < 0) &&
           cycle <= bound + TRIP)
      @(posedge clk);
    $display("%s: port %0d held for %0d cycles (%0d beats offered and not taken), fill of x in at %0d, released at %0d",
             what, held, t_release - t_hold, rh_stalls, t_fill, t_release);
    $display("%s: halves of x sent back MSHR %0d times from cycle %0d, recorded %0d and %0d cycles after the release",
             what, rh_mshr_sb, rh_first_mshr, rh_record[0] - t_release, rh_record[1] - t_release);
    $display("%s: sys-scope read of y (partition %0d) answered %0d cycles after the release, write of z (partition %0d) %0d cycles after it",
             what, part_y, rh_closed_at[w_y] - t_release, part_z, rh_closed_at[w_z] - t_release);
    $display("%s: %0d gpu-scope reads of partition %0d during the hold, worst latency %0d cycles", what,
             rh_probe_reads, part_y, rh_probe_worst);
    $display("%s: bound for the halves of x at %0d (fill + %0d + %0d), for the accesses at %0d", what, bound, rh_stalls,
             FREE_BOUND, bound + TRIP);
    if (rh_record[0] < 0 || rh_record[1] < 0 || rh_record[0] > bound || rh_record[1] > bound)
      sb_fail($sformatf("%s: the halves of x were not recorded by cycle %0d, %0d cycles after the fill with %0d stalled",
                        what, bound, FREE_BOUND, rh_stalls));
    if (rh_closed_at[w_y] < 0 || rh_closed_at[w_z] < 0 || rh_closed_at[w_y] > bound + TRIP ||
        rh_closed_at[w_z] > bound + TRIP)
      sb_fail($sformatf("%s: the sys-scope accesses were not answered by cycle %0d", what, bound + TRIP));

    // Everything drains, and x, y and z read back as the host left them
    drain();
    host_quiesce();
    if (round == 1) wait_closed(recaller);
    if (lost_tag) begin
      err_regs_t e;
      int written = 0;
      foreach (mem_w_log[k]) if (mem_w_log[k].cyc >= t_release && mem_w_log[k].half[41:1] == x) written++;
      $display("%s: %0d memory writes of x after the release", what, written);
      if (written < 2) sb_fail($sformatf("%s: the halves of x did not go to memory, so x was not absent", what));
      read_err_regs(e);
      $display("%s: ERR_CORR %0d ERR_UNCORR %0d ERR_INFO %h ERR_ADDR %h", what, e.corr, e.uncorr, e.info, e.addr);
      if (e.corr == 0 || e.uncorr != 0 || e.info[10:8] != ERRSRC_TAG_TB || e.info[16] ||
          e.addr[47:7] != (x ^ (41'h1 << TB_SET_W)))
        sb_fail($sformatf("%s: no correctable TAG event of the flipped way of x was logged", what));
    end
    cp_read(0, {x, 7'b0}, 1'b1, '1, part_y);
    cp_read(1, {x, 7'h40}, 1'b1, '1, part_y);
    cp_read(0, {y, 7'b0}, 1'b1, '1, part_y);
    cp_read(1, {z, 7'h40}, 1'b1, '1, part_y);
    drain();
    rh_watch.delete();
    rh_closed_at.delete();
    rh_port = -1;
  end
endtask

`DSY_TEST("rsp_hold_fill", t_rsp_hold(1'b0))
`DSY_TEST("rsp_hold_parity", t_rsp_hold(1'b1))
