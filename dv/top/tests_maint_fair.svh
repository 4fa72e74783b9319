// Fair sharing, partition limits and maintenance tests, included in tb_top

// Address regions: every partition has one hot line per hot set and its own cold lines
localparam longint FAIR_HOT_TAG = 2000;
localparam longint FAIR_COLD_TAG = 10000;
localparam longint FAIR_COLD_SPAN = 4000;

// Memory beats per partition, index 8 for addresses outside the regions
longint fair_ar[9];
longint fair_rbeats[9];
longint fair_wbeats[9];
int fair_rid_part[256];
int fair_aw_part[$];
int fair_w_early;

// Traffic state, read by forked feeders, so it lives at module level
bit fair_on;
int fair_mix[4] = '{50, 15, 20, 15};  // hot read, hot write, cold read, cold write
int fair_depth = 4;
int fair_hot_sets = 64;
int fair_cold_base;
int fair_cold_sets;
longint fair_cold_next[8];
longint fair_idle_ports[8];
longint fair_mem_busy;
longint fair_cycles;

function automatic int fair_part_of(bit [47:0] addr);
  longint tag = longint'(addr[47:7]) / SETS;
  if (tag >= FAIR_HOT_TAG && tag < FAIR_HOT_TAG + 8) return int'(tag - FAIR_HOT_TAG);
  if (tag >= FAIR_COLD_TAG && tag < FAIR_COLD_TAG + 8 * FAIR_COLD_SPAN)
    return int'((tag - FAIR_COLD_TAG) / FAIR_COLD_SPAN);
  return 8;
endfunction

// Data-channel beats, attributed through the read ID and the write address order
always @(posedge clk) begin
  int p;
  if (m_arvalid && m_arready) begin
    p = fair_part_of(m_araddr);
    fair_rid_part[m_arid] = p;
    fair_ar[p]++;
  end
  if (m_rvalid && m_rready) fair_rbeats[fair_rid_part[m_rid]]++;
  if (m_awvalid && m_awready) begin
    p = fair_part_of(m_awaddr);
    for (int i = 0; i <= int'(m_awlen); i++) fair_aw_part.push_back(p);
  end
  if (m_wvalid && m_wready) fair_w_early++;
  while (fair_w_early > 0 && fair_aw_part.size() > 0) begin
    fair_wbeats[fair_aw_part.pop_front()]++;
    fair_w_early--;
  end
end

// Backlog monitors: a partition with no request offered on any of its ports,
// and the memory port with no command offered
always @(posedge clk) begin
  if (fair_on) begin
    bit offered[4];
    fair_cycles++;
    offered = '{default: 1'b0};
    for (int i = 0; i < NUM_PORTS; i++) if (cp_req_valid[i]) offered[i%4] = 1'b1;
    for (int p = 0; p < 4; p++) if (!offered[p]) fair_idle_ports[p]++;
    if (m_arvalid || m_awvalid) fair_mem_busy++;
  end
end

function automatic bit [47:0] fair_hot_addr(int p, int set);
  return line_addr(FAIR_HOT_TAG + p, set);
endfunction

function automatic bit [47:0] fair_cold_addr(int p);
  longint n = fair_cold_next[p]++;
  return line_addr(FAIR_COLD_TAG + p * FAIR_COLD_SPAN + n / fair_cold_sets,
                   fair_cold_base + int'(n % fair_cold_sets));
endfunction

// One request of region p, sent by partition p (folded onto the partitions
// built): hot lines hit, cold lines miss or allocate without a fill
function automatic void fair_request(int port, int p);
  int r = $urandom % 100;
  bit [2:0] part = 3'(p % NUM_PARTS);
  bit [47:0] a;
  if (r < fair_mix[0] + fair_mix[1]) begin
    a = fair_hot_addr(p, $urandom % fair_hot_sets) + 48'(($urandom % 4) * 32);
    if (r < fair_mix[0]) cp_read(port, a, 1'b0, 64'hFFFF_FFFF, part);
    else cp_write(port, a, 1'b0, 64'hFFFF_FFFF, part);
  end else if (r < fair_mix[0] + fair_mix[1] + fair_mix[2]) begin
    a = fair_cold_addr(p);
    a[6] = $urandom % 2;
    cp_read(port, a, 1'b1, '1, part);
  end else begin
    a = fair_cold_addr(p);
    a[6:5] = 2'($urandom);
    cp_write(port, a, 1'b0, 64'hFFFF_FFFF, part);
  end
endfunction

// Keep a port's queue topped up with partition p's traffic while fair_on is set
task automatic fair_feed(int port, int p);
  fork
    while (fair_on) begin
      while (cp_req_q[port].size() < fair_depth) fair_request(port, p);
      @(posedge clk);
    end
  join_none
endtask

// Port k carries region k mod 4, for the regions whose bit is set, on the
// first nports ports
task automatic fair_start(bit [3:0] parts, int nports = NUM_PORTS);
  fair_on = 1'b1;
  for (int i = 0; i < nports; i++) if (parts[i%4]) fair_feed(i, i % 4);
endtask

task automatic fair_stop();
  fair_on = 1'b0;
  @(posedge clk);
  clear_stimulus();
  drain();
endtask

// Weights, and quotas and way masks in proportion to them
task automatic fair_weights(int w[4], bit with_ways);
  int wsum = w[0] + w[1] + w[2] + w[3];
  int way_base = 0;
  for (int p = 0; p < 4; p++) begin
    int hq = 128 * w[p] / wsum;
    int mq = NUM_MSHRS * w[p] / wsum;
    int bq = 16 * w[p] / wsum;
    int nw = NUM_WAYS * w[p] / wsum;
    if (bq == 0) bq = 1;
    if (nw == 0) nw = 1;
    reg_write(reg_part(p, 2), {8'b0, 8'(bq), 8'(mq), 8'(hq)});
    reg_write(reg_part(p, 3), {16'b0, 8'(w[p]), 8'(w[p])});
    if (with_ways) begin
      set_ways(p, 16'(((32'h1 << nw) - 1) << way_base));
      way_base += nw;
      mnt_wait_shrink();
    end
    $display("partition %0d: weight %0d, quotas %0d queue, %0d MSHR, %0d write-back", p, w[p],
             hq, mq, bq);
  end
endtask

// Write every hot line whole, so later hot accesses hit
task automatic fair_preload(bit [3:0] parts);
  for (int s = 0; s < fair_hot_sets; s++)
  for (int p = 0; p < 4; p++)
  if (parts[p]) begin
    cp_write((s + p) % NUM_PORTS, fair_hot_addr(p, s), 1'b1, '1, 3'(p % NUM_PARTS));
    cp_write((s + p + 1) % NUM_PORTS, fair_hot_addr(p, s) + 48'h40, 1'b1, '1, 3'(p % NUM_PARTS));
  end
  drain();
endtask

// Tag slots and memory data beats of partitions 0 to 3 over a window
task automatic fair_window(int cycles, bit ports_backlogged, output longint slots[4],
                           output longint beats[4]);
  longint s0[8];
  longint r0[9];
  longint w0[9];
  longint idle0[8];
  longint busy0 = fair_mem_busy;
  longint cyc0 = fair_cycles;
  s0 = st_part_slots;
  r0 = fair_rbeats;
  w0 = fair_wbeats;
  idle0 = fair_idle_ports;
  wait_cycles(cycles);
  for (int p = 0; p < 4; p++) begin
    slots[p] = st_part_slots[p] - s0[p];
    beats[p] = fair_rbeats[p] - r0[p] + fair_wbeats[p] - w0[p];
    if (ports_backlogged && fair_idle_ports[p] - idle0[p] > longint'(cycles / 100))
      sb_fail($sformatf(
              "partition %0d had no request offered in %0d of %0d cycles, so it was not backlogged",
              p,
              fair_idle_ports[p] - idle0[p],
              cycles
              ));
  end
  $display("window of %0d cycles: memory port offered a command in %0.1f%% of them", cycles,
           100.0 * real'(fair_mem_busy - busy0) / real'(fair_cycles - cyc0));
endtask

function automatic real fair_mem_busy_since(longint busy0, longint cyc0);
  return real'(fair_mem_busy - busy0) / real'(fair_cycles - cyc0);
endfunction

// Each share within 2% of its weight's share; returns the number missed
function automatic int fair_check(string what, longint count[4], int w[4]);
  longint total = 0;
  int wsum = 0;
  int missed = 0;
  for (int p = 0; p < 4; p++) begin
    total += count[p];
    wsum += w[p];
  end
  if (total == 0) sb_fail($sformatf("no %s counted in the window", what));
  for (int p = 0; p < 4; p++) begin
    real share = real'(count[p]) / real'(total);
    real goal = real'(w[p]) / real'(wsum);
    real err = (share - goal) / goal;
    bit met = (err <= 0.02) && (err >= -0.02);
    string verdict = met ? "MET" : "MISSED";
    $display("TARGET fair_%s_share_p%0d %0.4f %0.4f %s (%0d of %0d, error %0.2f%%, limit 2%%)",
             what, p, share, goal, verdict, count[p], total, 100.0 * err);
    if (!met) missed++;
  end
  return missed;
endfunction

// Memory is the bottleneck: the port accepts a command in about one cycle in five
// at 128 MSHRs. Fewer MSHRs get a slower port, or a weight-1 partition with its
// few MSHRs could not keep enough reads waiting and would be held back by its quota.
task automatic fair_pace_memory(bit on);
  mem_ready_pct = on ? 20 * NUM_MSHRS / 128 : 100;
endtask

task automatic fair_common_setup();
  cp_max_outstanding = 128;
  mem_latency = 100;
  mem_b_delay_max = 60;
  fair_hot_sets = 64;
  fair_cold_base = SETS / 2;
  fair_cold_sets = SETS / 2;
  wait_ready();
  max_cycles = cycle + 600000;

  // Way-mask walks of the set-up run one step per cycle; none runs during a window
  reg_write(12'h018, 32'h1);
endtask

// Four backlogged partitions at 4:2:1:1: tag slots with the memory unpaced,
// then memory beats with the memory paced to be the bottleneck
task automatic t_fair_share();
  int w[4] = '{4, 2, 1, 1};
  longint slots[4], beats[4];
  longint busy0, cyc0;
  int missed = 0;
  if (NUM_PARTS < 4 || NUM_PORTS < 8) sb_fail("the fair-share test needs 4 partitions and 8 ports");
  fair_common_setup();
  fair_weights(w, 1'b1);
  fair_preload(4'hF);

  fair_mix = '{50, 15, 20, 15};
  fair_start(4'hF);
  wait_cycles(5000);
  fair_window(100000, 1'b1, slots, beats);
  missed += fair_check("slot", slots, w);

  fair_mix = '{20, 10, 55, 15};
  fair_pace_memory(1'b1);
  wait_cycles(10000);
  busy0 = fair_mem_busy;
  cyc0  = fair_cycles;
  fair_window(100000, 1'b0, slots, beats);
  if (fair_mem_busy_since(busy0, cyc0) < 0.95)
    sb_fail("the memory port was not the bottleneck in the memory-share window");
  missed += fair_check("memory", beats, w);
  fair_pace_memory(1'b0);
  fair_stop();
  restore_partitions();
  if (missed != 0) sb_fail($sformatf("%0d fair-share figures missed", missed));
endtask

// Shares follow a weight change made under traffic
task automatic t_fair_reweight();
  int w_a[4] = '{4, 2, 1, 1};
  int w_b[4] = '{1, 1, 2, 4};
  longint slots[4], beats[4];
  longint busy0, cyc0;
  int missed = 0;
  if (NUM_PARTS < 4 || NUM_PORTS < 8) sb_fail("the reweight test needs 4 partitions and 8 ports");
  fair_common_setup();
  fair_weights(w_a, 1'b1);
  fair_preload(4'hF);

  fair_mix = '{50, 15, 20, 15};
  fair_start(4'hF);
  wait_cycles(3000);
  fair_window(20000, 1'b1, slots, beats);
  missed += fair_check("slot_before", slots, w_a);
  fair_weights(w_b, 1'b0);
  wait_cycles(3000);
  fair_window(20000, 1'b1, slots, beats);
  missed += fair_check("slot_after", slots, w_b);

  fair_mix = '{20, 10, 55, 15};
  fair_pace_memory(1'b1);
  wait_cycles(8000);
  busy0 = fair_mem_busy;
  cyc0  = fair_cycles;
  fair_window(20000, 1'b0, slots, beats);
  missed += fair_check("memory_before", beats, w_b);
  fair_weights(w_a, 1'b0);
  wait_cycles(8000);
  fair_window(20000, 1'b0, slots, beats);
  missed += fair_check("memory_after", beats, w_a);
  if (fair_mem_busy_since(busy0, cyc0) < 0.95)
    sb_fail("the memory port was not the bottleneck in the memory-share windows");
  fair_pace_memory(1'b0);
  fair_stop();
  restore_partitions();
  if (missed != 0) sb_fail($sformatf("%0d shares did not follow the weights", missed));
endtask

// Cycles from a request's handshake to its commit, and the tag slots that other
// partitions used in between
task automatic fair_probe(dsy_req r, output longint cycles, output longint others);
  longint s0[8];
  while (r.t_accept == 0) @(posedge clk);
  s0 = st_part_slots;
  while (r.chunks.size() == 0 || !r.chunks[0].done) @(posedge clk);
  cycles = r.chunks[0].commit_cycle - r.t_accept;
  others = 0;
  for (int p = 0; p < 8; p++) if (p != int'(r.part)) others += st_part_slots[p] - s0[p];
endtask

// Memory reads of other partitions between a miss's commit and its own read
task automatic fair_probe_memory(dsy_req r, output longint cycles, output longint reads_before);
  longint a0[9];
  longint own0;
  int p = int'(r.part);
  while (r.chunks.size() == 0 || !r.chunks[0].done) @(posedge clk);
  if (r.chunks[0].outcome != CS_MISS) sb_fail("the probe read did not miss");
  a0 = fair_ar;
  own0 = fair_ar[p];
  while (fair_ar[p] == own0) @(posedge clk);
  cycles = cycle - r.chunks[0].commit_cycle;
  reads_before = 0;
  for (int i = 0; i < 9; i++) if (i != p) reads_before += fair_ar[i] - a0[i];
endtask

// DR-6: a partition returns after 300,000 idle cycles while the others keep
// the ingress, the queue issue and the memory port busy at weight 1
task automatic t_fair_idle_return();
  int port = NUM_PORTS - 1;
  longint base_cycles, base_others, cycles, others, mem_cycles, mem_base, mem_reads;
  longint slot_bound, mem_bound;
  if (NUM_PARTS < 4 || NUM_PORTS < 8) sb_fail("the idle-return test needs 4 partitions and 8 ports");
  fair_common_setup();
  max_cycles = cycle + 450000;
  fair_preload(4'hF);

  // Unloaded probes: a hit and a miss of partition 3
  cp_read(port, fair_hot_addr(3, 1), 1'b0, 64'hFFFF_FFFF, 3'(3));
  fair_probe(last_req, base_cycles, base_others);
  drain();
  cp_read(port, fair_cold_addr(3), 1'b1, '1, 3'(3));
  fair_probe_memory(last_req, mem_cycles, mem_reads);
  drain();
  mem_base = mem_cycles;
  $display("unloaded: hit commits %0d cycles after its handshake, miss reads memory %0d cycles after its commit",
           base_cycles, mem_base);

  // Partitions 0 and 1 hit, partition 2 misses against a paced memory
  fair_on = 1'b1;
  fair_mix = '{80, 20, 0, 0};
  for (int i = 0; i < NUM_PORTS - 1; i++) if (i % 4 < 2) fair_feed(i, i % 4);
  fork
    while (fair_on) begin
      for (int i = 2; i < NUM_PORTS - 1; i += 4)
      while (cp_req_q[i].size() < fair_depth) cp_read(i, fair_cold_addr(2), 1'b1, '1, 3'(2));
      @(posedge clk);
    end
  join_none
  mem_ready_pct = 10;
  wait_cycles(300000);

  // With equal weights a requester waits for at most two grants to each other
  // partition at each of the two slot schedulers and at the memory port. Every
  // cycle of the unloaded path can carry one more grant, and at the memory port
  // one read may already be on AR.
  slot_bound = base_cycles + 2 * 2 * 3;
  mem_bound = mem_base + 2 + 1;
  cp_read(port, fair_hot_addr(3, 2), 1'b0, 64'hFFFF_FFFF, 3'(3));
  fair_probe(last_req, cycles, others);
  $display("after 300000 idle cycles: hit commits %0d cycles after its handshake, %0d slots of other partitions in between (bound %0d)",
           cycles, others, slot_bound);
  if (others > slot_bound) sb_fail("the returning partition waited past the fair-sharing bound");
  cp_read(port, fair_cold_addr(3), 1'b1, '1, 3'(3));
  fair_probe_memory(last_req, mem_cycles, mem_reads);
  $display("after 300000 idle cycles: miss read memory %0d cycles after its commit, %0d reads of other partitions in between (bound %0d)",
           mem_cycles, mem_reads, mem_bound);
  if (mem_reads > mem_bound)
    sb_fail("the returning partition waited at the memory port past the fair-sharing bound");
  mem_ready_pct = 100;
  fair_stop();
endtask

// A partition whose only way in a set is locked by its own misses must park,
// not spin: its send-backs are counted on the commit stream
task automatic t_part_locked_ways();
  int p = NUM_PARTS - 1;
  int k = 4;
  longint total = 0;
  wait_ready();
  max_cycles = cycle + 200000;
  set_ways(p, 16'h1);
  mnt_wait_shrink();
  for (int round = 0; round < 6; round++) begin
    int set = (round * 37 + 5) % SETS;
    longint sb0[16];
    longint sent_back = 0;
    sb0 = st_part_sb[p];
    for (int i = 0; i < k; i++)
    cp_read(i % NUM_PORTS, line_addr(44000 + round * 8 + i, set), 1'b1, '1, 3'(p));
    drain();
    for (int r = 0; r < 16; r++) sent_back += st_part_sb[p][r] - sb0[r];
    $display("round %0d: %0d misses to one set of a one-way partition, %0d send-backs", round, k,
             sent_back);
    total += sent_back;

    // Read j retries once per MSHR freed in the set before it allocates, and may be
    // sent back once more while the allocation that won is still in flight
    if (sent_back > k * (k - 1))
      sb_fail($sformatf("%0d send-backs for %0d misses to one locked way, at most %0d expected",
                        sent_back, k, k * (k - 1)));
  end
  $display("send-backs by reason: %p", st_sb_reason);
  restore_partitions();
endtask

// DR-3: more reads of one missing half than an MSHR has waiting slots; the rest
// park on that MSHR and must all be answered
task automatic t_part_target_full();
  wait_ready();
  for (int round = 0; round < 4; round++) begin
    bit [47:0] a = line_addr(45000 + round, (round * 11) % SETS);
    for (int n = 0; n < 24; n++)
    for (int i = 0; i < NUM_PORTS; i++)
    cp_read(i, a + 48'(round % 2 * 64 + (n % 2) * 32), 1'b0, {32'b0, rand_mask32()}, rand_part());
    drain();
  end
  $display("send-backs by reason: %p", st_sb_reason);
endtask

// Copy-engine reads streaming misses: the port's R rate is printed
task automatic t_part_ce_stream();
  int beats0;
  longint t0;
  int window = 6000;
  wait_ready();
  max_cycles = cycle + 200000;
  reg_write(reg_part(0, 2), {8'b0, 8'd8, 8'(NUM_MSHRS), 8'd128});
  axi_max_bursts = 16;
  for (int i = 0; i < 48; i++)
  axi_rd_q[AXI_CE].push_back(axi_burst(AXI_CE, 1'b0, 8'(i % 16), 48'h6000_0000 + 48'(i * 4096), 127,
                                       3'(0)));
  while (st_axi_r == 0) @(posedge clk);
  wait_cycles(1000);
  beats0 = st_axi_r;
  t0 = cycle;
  wait_cycles(window);
  $display("copy-engine streaming misses: %0.3f R beats per cycle (32 bytes each) over %0d cycles",
           real'(st_axi_r - beats0) / real'(cycle - t0), cycle - t0);
  $display("memory reads in flight at the end of the window: %0d", u_mem.reads_in_flight());
  drain();
  restore_partitions();
endtask

// Quotas and weights change under traffic that leaves dirty lines; nothing may
// hang and no dirty byte may be lost
task automatic t_part_quota_churn();
  int nparts = NUM_PARTS < 4 ? NUM_PARTS : 4;
  wait_ready();
  max_cycles = cycle + 600000;
  cp_max_outstanding = 64;
  mem_b_delay_max = 200;
  fair_hot_sets = 32;
  fair_cold_base = 32;
  fair_cold_sets = 32;
  fair_preload(4'hF);
  fair_mix = '{20, 35, 20, 25};
  fair_start(4'hF);
  for (int round = 0; round < 16; round++) begin
    int p = $urandom % nparts;
    wait_cycles(300 + $urandom % 700);
    case (round % 4)
      0: begin
        // Every quota to its least, held, then back. Partition 0 keeps one write-back entry.
        reg_write(reg_part(p, 2), {8'b0, 8'(p == 0), 8'd0, 8'd1});
        wait_cycles(800);
        reg_write(reg_part(p, 2), {8'b0, 8'(16 / NUM_PARTS > 0 ? 16 / NUM_PARTS : 1), 8'(
                  NUM_MSHRS / NUM_PARTS), 8'(128 / NUM_PARTS)});
      end
      1: reg_write(reg_part(p, 2), {8'b0, 8'(1 + $urandom % 4), 8'(1 + $urandom % NUM_MSHRS), 8'(
                   1 + $urandom % 32)});
      2: reg_write(reg_part(p, 3), {16'b0, 8'(1 + $urandom % 255), 8'(1 + $urandom % 255)});
      default: begin
        // The write-back quota at its least while the partition evicts dirty lines
        reg_write(reg_part(p, 2), {8'b0, 8'(p == 0), 8'(NUM_MSHRS / NUM_PARTS), 8'(128 / NUM_PARTS)});
        wait_cycles(1500);
        reg_write(reg_part(p, 2), {8'b0, 8'd2, 8'(NUM_MSHRS / NUM_PARTS), 8'(128 / NUM_PARTS)});
      end
    endcase
  end
  fair_stop();
  restore_partitions();
  $display("send-backs by reason: %p", st_sb_reason);
  flush_and_compare(0, 64, 60000);
endtask

// Maintenance registers and commands
localparam bit [11:0] REG_MNT_INTERVAL = 12'h018;
localparam bit [11:0] REG_MNT_CMD = 12'h060;
localparam bit [11:0] REG_MNT_BASE_LO = 12'h064;
localparam bit [11:0] REG_MNT_BASE_HI = 12'h068;
localparam bit [11:0] REG_MNT_LINES = 12'h06C;
localparam bit [11:0] REG_MNT_STATUS = 12'h070;
localparam bit [11:0] REG_MNT_PROGRESS = 12'h074;
localparam bit [11:0] REG_MNT_WB = 12'h078;
localparam bit [11:0] REG_MNT_DROP = 12'h07C;
localparam int MNT_CLEAN = 0;
localparam int MNT_INVAL = 1;
localparam int MNT_CLEAN_INVAL = 2;
localparam int MNT_RANGE = 0;
localparam int MNT_PART = 1;
localparam int MNT_ALL = 2;
localparam bit [31:0] MNT_BUSY = 32'h01;
localparam bit [31:0] MNT_DONE = 32'h02;
localparam bit [31:0] MNT_ERROR = 32'h04;
localparam bit [31:0] MNT_REJECT = 32'h08;
localparam bit [31:0] MNT_SHRINK = 32'h10;
localparam bit [31:0] MNT_SETWALK = 32'h20;

// The command in progress as the testbench sees it
int mnt_kind;
int mnt_scope;
int mnt_part;
bit [15:0] mnt_ways;
bit [40:0] mnt_base;
longint mnt_lines;
longint mnt_accept;
longint mnt_done_cycle;
int mnt_first_rec;

// Rising edge of irq, with only the maintenance interrupt enabled
logic mnt_irq_q;
longint mnt_irq_rise;
always @(posedge clk) begin
  mnt_irq_q <= irq;
  if (irq === 1'b1 && mnt_irq_q !== 1'b1) mnt_irq_rise = cycle;
end

// Hit latency of a probe partition's reads, sampled while mnt_probe_on is set
bit mnt_probe_on;
longint mnt_probe_sum;
longint mnt_probe_hits;
longint mnt_probe_misses;

task automatic mnt_probe_start(int port, int region);
  mnt_probe_on = 1'b1;
  mnt_probe_sum = 0;
  mnt_probe_hits = 0;
  mnt_probe_misses = 0;
  fork
    while (mnt_probe_on) begin
      dsy_req r;
      cp_read(port, fair_hot_addr(region, $urandom % fair_hot_sets) + 48'(($urandom % 4) * 32),
              1'b0, 64'hFFFF_FFFF, 3'(region % NUM_PARTS));
      r = last_req;
      while (!r.closed) @(posedge clk);
      if (r.chunks[0].outcome == CS_HIT) begin
        mnt_probe_sum += r.t_first_rsp - r.t_accept + 1;
        mnt_probe_hits++;
      end else mnt_probe_misses++;
      repeat (8) @(posedge clk);
    end
  join_none
endtask

task automatic mnt_probe_stop(string what);
  mnt_probe_on = 1'b0;
  wait_cycles(40);
  if (mnt_probe_hits == 0) sb_fail($sformatf("no probe read hit %s", what));
  $display("hit latency %s: mean %0.2f cycles over %0d hits (%0d probe reads missed)", what,
           real'(mnt_probe_sum) / real'(mnt_probe_hits), mnt_probe_hits, mnt_probe_misses);
endtask

// Take the image of every written half in scope; bytes written later are skipped at done
function automatic bit mnt_line_in_scope(bit [40:0] line);
  case (mnt_scope)
    MNT_RANGE: return (longint'(line) - longint'(mnt_base)) >= 0 &&
        (longint'(line) - longint'(mnt_base)) < mnt_lines;
    MNT_PART: return fair_part_of({line, 7'b0}) == mnt_part;
    default: return 1'b1;
  endcase
endfunction

function automatic void mnt_snapshot_half(bit [41:0] h);
  mnt_snap[h] = img_get(h);
  mnt_snap_skip[h] = img_pget(h) | img_uget(h);
  mnt_rewritten[h] = '0;
endfunction

function automatic void mnt_snapshot_scope();
  mnt_snap.delete();
  mnt_snap_skip.delete();
  mnt_rewritten.delete();
  foreach (img_data[h]) if (mnt_line_in_scope(h[41:1])) mnt_snapshot_half(h);
endfunction

// Memory against the image taken at acceptance, except bytes written since
function automatic int mnt_first_diff(bit [41:0] h);
  bit [511:0] m = mem_get(h);
  for (int b = 0; b < 64; b++)
  if (!mnt_rewritten[h][b] && !mnt_snap_skip[h][b/8] && m[b*8+:8] != mnt_snap[h][b*8+:8])
    return b;
  return -1;
endfunction

function automatic int mnt_check_memory(string who);
  int bad = 0;
  foreach (mnt_snap[h]) begin
    int b = mnt_first_diff(h);
    if (b < 0) continue;
    if (bad == 0) begin
      print_history(h, b);
      $display("  %s: half %h byte %0d is %h in memory, %h when the command was accepted", who, h, b,
               mem_get(h) [b*8+:8], mnt_snap[h][b*8+:8]);
    end
    bad++;
  end
  $display("%s: %0d halves in scope checked against memory", who, mnt_snap.size());
  mnt_snap.delete();
  mnt_snap_skip.delete();
  mnt_rewritten.delete();
  return bad;
endfunction

// Write a command; the scope image is taken first unless the test has set one up
task automatic mnt_command_body(int kind, int scope, int part, bit [15:0] ways, bit [47:0] base,
                                longint lines, bit own_snapshot);
  bit [31:0] st;
  mnt_kind  = kind;
  mnt_scope = scope;
  mnt_part  = part;
  mnt_ways  = ways;
  mnt_base  = base[47:7];
  mnt_lines = lines;
  if (scope == MNT_RANGE) begin
    reg_write(REG_MNT_BASE_LO, base[31:0]);
    reg_write(REG_MNT_BASE_HI, {16'b0, base[47:32]});
    reg_write(REG_MNT_LINES, 32'(lines));
  end
  reg_write(REG_IRQ_STATUS, 32'h4);
  if (!own_snapshot) mnt_snapshot_scope();
  mnt_first_rec = mnt_recs.size();
  reg_write(REG_MNT_CMD, {ways, 9'b0, 3'(part), 2'(scope), 2'(kind)});
  mnt_accept = cycle;
  reg_read(REG_MNT_STATUS, st);
  if (st & MNT_REJECT) sb_fail($sformatf("maintenance command %0d scope %0d refused", kind, scope));
  if ((st & (MNT_BUSY | MNT_DONE)) == 0) sb_fail("maintenance command neither busy nor done");
endtask

function automatic longint mnt_expected_progress();
  if (mnt_scope == MNT_RANGE && mnt_lines <= SETS) return mnt_lines;
  return SETS;
endfunction

// Wait for DONE, then check the status, the walk's records and memory
task automatic mnt_wait_body();
  bit [31:0] st, progress, wb, drop;
  longint start = cycle;
  int n_wb = 0;
  int n_drop = 0;
  int n_err = 0;
  int n_err_own = 0;
  int bad;
  do begin
    @(posedge clk);
    if (mnt_abort) return;
    if (cycle - start > 400000)
      sb_fail($sformatf("maintenance command not done after %0d cycles", cycle - start));
  end while (mnt_irq_rise <= mnt_accept);
  mnt_done_cycle = mnt_irq_rise;
  reg_read(REG_MNT_STATUS, st);
  if (!(st & MNT_DONE)) sb_fail($sformatf("maintenance interrupt with status %h", st));
  if (st & MNT_BUSY || (st & MNT_REJECT) && !mnt_reject_seen)
    sb_fail($sformatf("maintenance status %h at done", st));

  // ERROR needs a failed write B in the command's time, and one of its own write-backs forces it
  foreach (mem_berr_log_cycle[i])
  if (mem_berr_log_cycle[i] >= mnt_accept - 2 && mem_berr_log_cycle[i] <= mnt_done_cycle) begin
    n_err++;
    if (mem_berr_log_cmd[i]) n_err_own++;
  end
  if ((st & MNT_ERROR) && n_err == 0)
    sb_fail($sformatf("maintenance status %h at done with no memory write error since acceptance",
                      st));
  if (!(st & MNT_ERROR) && n_err_own != 0)
    sb_fail($sformatf("maintenance status %h at done after %0d of its write-backs got an error", st,
                      n_err_own));
  if (((st & MNT_SETWALK) != 0) != (mnt_scope != MNT_RANGE || mnt_lines > SETS))
    sb_fail($sformatf("SETWALK is %0d", (st & MNT_SETWALK) != 0));

  // Records of this command: in scope, and an invalidation drops what it touches
  for (int i = mnt_first_rec; i < mnt_recs.size(); i++) begin
    mnt_rec_t m = mnt_recs[i];
    if (m.cyc < mnt_accept || m.cyc > mnt_done_cycle || m.rid) continue;
    if (m.mask[3:0] != 0) n_wb++;
    if (m.mask[4]) n_drop++;
    if (mnt_scope == MNT_RANGE && m.mask != 0 && !mnt_line_in_scope(m.line))
      sb_fail($sformatf("maintenance step on line %h outside the range", m.line));
    if (mnt_scope == MNT_PART && m.mask != 0 && m.part != 3'(mnt_part))
      sb_fail($sformatf("maintenance of partition %0d acted on a line of partition %0d", mnt_part,
                        m.part));
    if (mnt_kind == MNT_CLEAN && m.mask[4]) sb_fail("a clean dropped a line");
    if (mnt_kind != MNT_CLEAN && m.mask != 0 && !m.mask[4])
      sb_fail($sformatf("an invalidation wrote back line %h and kept it", m.line));
  end
  reg_read(REG_MNT_PROGRESS, progress);
  reg_read(REG_MNT_WB, wb);
  reg_read(REG_MNT_DROP, drop);
  if (longint'(progress) != mnt_expected_progress())
    sb_fail($sformatf("MNT_PROGRESS %0d, expected %0d", progress, mnt_expected_progress()));
  if (wb != 32'(n_wb) || drop != 32'(n_drop))
    sb_fail($sformatf("MNT_WB %0d and MNT_DROP %0d, the commit stream shows %0d and %0d", wb, drop,
                      n_wb, n_drop));
  $display("maintenance kind %0d scope %0d: done %0d cycles after acceptance, %0d lines written back, %0d dropped, %0d write errors (%0d own)",
           mnt_kind, mnt_scope, mnt_done_cycle - mnt_accept, n_wb, n_drop, n_err, n_err_own);
  bad = mnt_check_memory("at done");
  if (bad != 0) sb_fail($sformatf("%0d halves in scope lost dirty data at done", bad));
endtask

// One driver process writes every command and checks it, so the command and
// check code is elaborated once however many tests use it
int mnt_req_kind;
int mnt_req_scope;
int mnt_req_part;
bit [15:0] mnt_req_ways;
bit [47:0] mnt_req_base;
longint mnt_req_lines;
bit mnt_req_own;
int mnt_posted;
int mnt_accepted;
int mnt_finished;
bit mnt_abort;
bit mnt_reject_seen;

initial begin
  forever begin
    while (mnt_posted == mnt_accepted) @(posedge clk);
    mnt_command_body(mnt_req_kind, mnt_req_scope, mnt_req_part, mnt_req_ways, mnt_req_base,
                     mnt_req_lines, mnt_req_own);
    mnt_accepted++;
    mnt_wait_body();
    mnt_finished++;
  end
end

task automatic mnt_command(int kind, int scope, int part = 0, bit [15:0] ways = '0,
                           bit [47:0] base = '0, longint lines = 0, bit own_snapshot = 1'b0);
  mnt_req_kind = kind;
  mnt_req_scope = scope;
  mnt_req_part = part;
  mnt_req_ways = ways;
  mnt_req_base = base;
  mnt_req_lines = lines;
  mnt_req_own = own_snapshot;
  mnt_reject_seen = 1'b0;
  mnt_posted++;
  while (mnt_accepted != mnt_posted) @(posedge clk);
endtask

task automatic mnt_wait();
  while (mnt_finished != mnt_accepted) @(posedge clk);
endtask

task automatic mnt_setup(int interval);
  cp_max_outstanding = 128;
  fair_hot_sets = 32 < SETS / 4 ? 32 : SETS / 4;
  fair_cold_base = SETS / 2;
  fair_cold_sets = SETS / 2;
  wait_ready();
  max_cycles = cycle + 1000000;
  reg_write(REG_IRQ_ENABLE, 32'h4);
  reg_write(REG_MNT_INTERVAL, 32'(interval));
endtask

// Wait until no way-mask walk runs or waits
task automatic mnt_wait_shrink(longint limit = 200000);
  bit [31:0] st;
  longint t0 = cycle;
  do begin
    wait_cycles(16);
    reg_read(REG_MNT_STATUS, st);
    if (cycle - t0 > limit) sb_fail($sformatf("way-mask walk not done after %0d cycles", limit));
  end while (st & MNT_SHRINK);
endtask

// A whole line written, both halves, so that a later read of either half hits
function automatic void mnt_write_line(int port, bit [47:0] a, int part);
  cp_write(port, a, 1'b1, '1, 3'(part));
  cp_write(port, a + 48'h40, 1'b1, '1, 3'(part));
endfunction

// Outcome of a read of a whole line, both halves, from one port
task automatic mnt_read_line(int port, bit [47:0] a, int part, output bit [2:0] outcome[2]);
  dsy_req r[2];
  for (int i = 0; i < 2; i++) begin
    cp_read(port, a + 48'(i * 64), 1'b1, '1, 3'(part));
    r[i] = last_req;
  end
  for (int i = 0; i < 2; i++) begin
    while (!r[i].closed) @(posedge clk);
    outcome[i] = r[i].chunks[0].outcome;
  end
endtask

// Clean of the whole cache under random traffic, then twice more with none
task automatic t_mnt_clean_all();
  bit [2:0] outcome[2];
  int stale = 0;
  mnt_setup(4);
  fair_preload(4'hF);
  fair_mix = '{40, 25, 20, 15};
  fair_start(4'hF, NUM_PORTS - 1);
  wait_cycles(3000);
  mnt_probe_start(NUM_PORTS - 1, 0);
  wait_cycles(3000);
  mnt_probe_stop("before the walk");
  mnt_probe_start(NUM_PORTS - 1, 0);
  mnt_command(MNT_CLEAN, MNT_ALL);
  mnt_wait();
  mnt_probe_stop("during the clean walk");
  fair_stop();

  // Nothing runs now, so every dirty byte reaches memory and the lines stay valid
  mnt_command(MNT_CLEAN, MNT_ALL);
  mnt_wait();
  foreach (img_data[h]) if (mem_compare(h) != 0) stale++;
  if (stale != 0) sb_fail($sformatf("%0d halves differ from memory after a quiet clean", stale));
  mnt_command(MNT_CLEAN, MNT_ALL);
  mnt_wait();
  for (int i = mnt_first_rec; i < mnt_recs.size(); i++)
  if (mnt_recs[i].mask != 0) sb_fail("a clean of a clean cache did work");
  for (int s = 0; s < fair_hot_sets; s++)
  for (int p = 0; p < 4; p++) begin
    mnt_read_line(s % NUM_PORTS, fair_hot_addr(p, s), p % NUM_PARTS, outcome);
    if (outcome[0] != CS_HIT || outcome[1] != CS_HIT)
      sb_fail($sformatf("hot line of region %0d set %0d not valid after the clean", p, s));
  end
  drain();
endtask

// Region r's hot lines as a range: one line per hot set, consecutive
function automatic bit [47:0] mnt_region_base(int r);
  return fair_hot_addr(r, 0);
endfunction

// Reads of every hot line of a region must all miss (dropped) or all hit
task automatic mnt_expect_hot(int region, bit hit, string who);
  bit [2:0] outcome[2];
  for (int s = 0; s < fair_hot_sets; s++) begin
    mnt_read_line(NUM_PORTS - 1, fair_hot_addr(region, s), region % NUM_PARTS, outcome);
    if ((outcome[0] == CS_HIT) != hit || (outcome[1] == CS_HIT) != hit)
      sb_fail($sformatf("%s: hot line of region %0d set %0d read as %0d and %0d", who, region, s,
                        outcome[0], outcome[1]));
  end
endtask

// Invalidate and clean-invalidate by range, by partition and by partition with a way mask
task automatic t_mnt_scopes();
  int half_ways = NUM_WAYS / 2;
  bit [15:0] low = 16'((32'h1 << half_ways) - 1);
  bit [15:0] all = 16'((32'h1 << NUM_WAYS) - 1);
  int ab_set0 = fair_hot_sets;
  int part3 = 3 % NUM_PARTS;
  bit [2:0] outcome[2];
  if (NUM_PARTS < 4) sb_fail("the scope test needs four partitions");
  mnt_setup(4);

  // Partition 3 fills its low ways with lines A, then its high ways with lines B
  set_ways(part3, low);
  for (int s = ab_set0; s < ab_set0 + 8; s++)
  for (int k = 0; k < half_ways; k++)
  mnt_write_line(k % NUM_PORTS, line_addr(FAIR_COLD_TAG + 3 * FAIR_COLD_SPAN + 3000 + k, s), part3);
  drain();
  mnt_wait_shrink();
  set_ways(part3, all);
  for (int s = ab_set0; s < ab_set0 + 8; s++)
  for (int k = 0; k < half_ways; k++)
  mnt_write_line(k % NUM_PORTS, line_addr(FAIR_COLD_TAG + 3 * FAIR_COLD_SPAN + 3100 + k, s), part3);
  drain();
  fair_preload(4'hF);

  // Range clean with traffic on the same lines
  fair_mix = '{40, 30, 15, 15};
  fair_start(4'b0011, NUM_PORTS - 1);
  wait_cycles(2000);
  mnt_probe_start(NUM_PORTS - 1, 0);
  mnt_command(MNT_CLEAN, MNT_RANGE, 0, '0, mnt_region_base(1), fair_hot_sets);
  mnt_wait();
  mnt_probe_stop("during a range clean");
  fair_stop();

  // Range invalidate of region 2 while regions 0 and 1 run
  fair_start(4'b0011, NUM_PORTS - 1);
  mnt_probe_start(NUM_PORTS - 1, 0);
  mnt_command(MNT_INVAL, MNT_RANGE, 0, '0, mnt_region_base(2), fair_hot_sets);
  mnt_wait();
  mnt_probe_stop("during a range invalidate");
  fair_stop();
  mnt_expect_hot(2, 1'b0, "after the range invalidate");

  // Partition clean-invalidate of partition 1 while region 0 runs
  fair_preload(4'b0100);
  fair_start(4'b0001, NUM_PORTS - 1);
  mnt_probe_start(NUM_PORTS - 1, 0);
  mnt_command(MNT_CLEAN_INVAL, MNT_PART, 1);
  mnt_wait();
  mnt_probe_stop("during a partition clean-invalidate");
  fair_stop();
  mnt_expect_hot(1, 1'b0, "after the partition clean-invalidate");
  mnt_expect_hot(2, 1'b1, "other partitions after the partition clean-invalidate");

  // Partition 3 in its low ways only: lines A go, lines B stay
  mnt_snap.delete();
  mnt_snap_skip.delete();
  mnt_rewritten.delete();
  for (int s = ab_set0; s < ab_set0 + 8; s++)
  for (int k = 0; k < half_ways; k++) begin
    bit [47:0] a = line_addr(FAIR_COLD_TAG + 3 * FAIR_COLD_SPAN + 3000 + k, s);
    mnt_snapshot_half(a[47:6]);
    mnt_snapshot_half(a[47:6] + 1);
  end
  fair_start(4'b0011, NUM_PORTS - 1);
  mnt_probe_start(NUM_PORTS - 1, 0);
  mnt_command(MNT_INVAL, MNT_PART, part3, low, '0, 0, 1'b1);
  mnt_wait();
  mnt_probe_stop("during a way-masked invalidate");
  fair_stop();
  for (int s = ab_set0; s < ab_set0 + 8; s++)
  for (int k = 0; k < half_ways; k++) begin
    mnt_read_line(k % NUM_PORTS, line_addr(FAIR_COLD_TAG + 3 * FAIR_COLD_SPAN + 3000 + k, s), part3,
                  outcome);
    if (outcome[0] == CS_HIT || outcome[1] == CS_HIT)
      sb_fail($sformatf("line A %0d of set %0d still cached after its ways were invalidated", k, s));
    mnt_read_line(k % NUM_PORTS, line_addr(FAIR_COLD_TAG + 3 * FAIR_COLD_SPAN + 3100 + k, s), part3,
                  outcome);
    if (outcome[0] != CS_HIT || outcome[1] != CS_HIT)
      sb_fail($sformatf("line B %0d of set %0d lost though its ways were out of scope", k, s));
  end
  drain();
endtask

// A range invalidate over outstanding misses finishes after their fills and drops the lines
task automatic t_mnt_range_misses();
  bit [2:0] outcome[2];
  mnt_setup(2);
  for (int round = 0; round < 4; round++) begin
    bit [47:0] base = line_addr(40000 + round, 0);
    int n = 24;
    longint last_fill = 0;
    for (int i = 0; i < n; i++) cp_read(i % NUM_PORTS, base + 48'(i * 128 + (i % 2) * 64), 1'b1, '1,
                                        rand_part());
    wait_cycles(round * 40);
    mnt_command(round % 2 ? MNT_CLEAN_INVAL : MNT_INVAL, MNT_RANGE, 0, '0, base, n);
    mnt_wait();
    for (int i = 0; i < n; i++) begin
      bit [41:0] h = base[47:6] + 42'(i * 2 + i % 2);
      if (mem_r_last.exists(h) && mem_r_last[h] > last_fill) last_fill = mem_r_last[h];
    end
    if (last_fill == 0) sb_fail("no miss of the range reached memory");
    if (mnt_done_cycle <= last_fill)
      sb_fail($sformatf("range invalidate done at %0d, before the last fill at %0d", mnt_done_cycle,
                        last_fill));
    drain();
    for (int i = 0; i < n; i++) begin
      mnt_read_line(i % NUM_PORTS, base + 48'(i * 128), 0, outcome);
      if (outcome[0] == CS_HIT || outcome[1] == CS_HIT)
        sb_fail($sformatf("line %0d of the range still cached after the invalidate", i));
    end
  end
  drain();
endtask

// Shrinking a partition's way mask over its dirty lines under traffic, then growing it back
task automatic t_mnt_shrink_ways();
  int keep = NUM_WAYS / 4;
  int nsets = 16;
  int set0 = fair_hot_sets;
  bit [15:0] all = 16'((32'h1 << NUM_WAYS) - 1);
  int p = 3 % NUM_PARTS;
  bit [31:0] st;
  longint t0;
  int bad;
  if (NUM_PARTS < 4) sb_fail("the shrink test needs four partitions");
  mnt_setup(4);
  fair_preload(4'b0011);

  // Partition 3 fills sets with dirty lines in every way
  for (int s = set0; s < set0 + nsets; s++)
  for (int k = 0; k < NUM_WAYS; k++)
  mnt_write_line((s + k) % NUM_PORTS, line_addr(FAIR_COLD_TAG + 3 * FAIR_COLD_SPAN + 3200 + k, s), p);
  drain();

  // Shrink under traffic of partitions 0 and 1, and partition 0 writes into the sets
  // whose ways are being freed
  mnt_snap.delete();
  mnt_snap_skip.delete();
  mnt_rewritten.delete();
  for (int s = set0; s < set0 + nsets; s++)
  for (int k = 0; k < NUM_WAYS; k++) begin
    bit [47:0] a = line_addr(FAIR_COLD_TAG + 3 * FAIR_COLD_SPAN + 3200 + k, s);
    mnt_snapshot_half(a[47:6]);
    mnt_snapshot_half(a[47:6] + 1);
  end
  fair_start(4'b0011, NUM_PORTS - 1);
  t0 = cycle;
  mnt_first_rec = mnt_recs.size();
  set_ways(p, 16'((32'h1 << keep) - 1));
  for (int s = set0; s < set0 + nsets; s++)
  cp_write(s % (NUM_PORTS - 1), line_addr(FAIR_COLD_TAG + 3500, s), 1'b0, 64'hFFFF_FFFF, 3'(0));
  reg_read(REG_MNT_STATUS, st);
  if (!(st & MNT_SHRINK))
    $display("note: SHRINK already clear %0d cycles after the mask write", cycle - t0);
  mnt_wait_shrink();
  $display("way-mask walk done about %0d cycles after the mask write", cycle - t0);
  for (int i = mnt_first_rec; i < mnt_recs.size(); i++)
  if (mnt_recs[i].mask != 0 && (mnt_recs[i].part != 3'(p) || !mnt_recs[i].mask[4]))
    sb_fail($sformatf("way-mask walk acted on line %h of partition %0d without dropping it",
                      mnt_recs[i].line, mnt_recs[i].part));
  fair_stop();

  // At most the kept ways' worth of partition 3's lines may still hit in each set.
  // Those that miss were dropped, so memory must hold their bytes once the
  // write-backs of the re-reads have settled.
  for (int s = set0; s < set0 + nsets; s++) begin
    int n = 0;
    for (int k = 0; k < NUM_WAYS; k++) begin
      bit [2:0] outcome[2];
      bit [47:0] a = line_addr(FAIR_COLD_TAG + 3 * FAIR_COLD_SPAN + 3200 + k, s);
      mnt_read_line(k % NUM_PORTS, a, p, outcome);
      if (outcome[0] == CS_HIT || outcome[1] == CS_HIT) begin
        n++;
        mnt_snap.delete(a[47:6]);
        mnt_snap.delete(a[47:6] + 1);
      end
    end
    if (n > keep)
      sb_fail($sformatf("%0d lines of partition %0d still cached in set %0d with %0d ways", n, p, s,
                        keep));
  end
  drain();
  wait_cycles(600);
  bad = mnt_check_memory("after the way-mask walk");
  if (bad != 0) sb_fail($sformatf("%0d halves lost dirty data in the way-mask walk", bad));

  // Grown back, the partition fills every way of a set again
  set_ways(p, all);
  for (int k = 0; k < NUM_WAYS; k++)
  mnt_write_line(k % NUM_PORTS, line_addr(FAIR_COLD_TAG + 3 * FAIR_COLD_SPAN + 3400 + k, set0 + nsets),
                 p);
  drain();
  for (int k = 0; k < NUM_WAYS; k++) begin
    bit [2:0] outcome[2];
    mnt_read_line(k % NUM_PORTS, line_addr(FAIR_COLD_TAG + 3 * FAIR_COLD_SPAN + 3400 + k,
                                           set0 + nsets), p, outcome);
    if (outcome[0] != CS_HIT || outcome[1] != CS_HIT)
      sb_fail($sformatf("line %0d of a full set missed after the mask grew back", k));
  end
  reg_read(REG_MNT_STATUS, st);
  if (st & MNT_SHRINK) sb_fail("growing a way mask started a walk");
  drain();
  restore_partitions();
  flush_and_compare(set0, nsets + 1, 50000);
endtask

// R2-4: lines evicted just before a clean of their range wait behind a slow B,
// and DONE must not come before that B
task automatic t_mnt_r24_slow_b();
  int p = NUM_PARTS - 1;
  mnt_setup(2);
  mem_reorder = 1;
  for (int round = 0; round < 3; round++) begin
    bit [47:0] base = line_addr(41000 + round * 10, 0);
    int n = 8;
    int set = 0;
    int aw0;
    longint last_b = 0;
    int pending = 0;

    // Dirty lines in a one-way partition, then evicted by the same partition
    set_ways(p, 16'h1 << round);
    mnt_wait_shrink();
    for (int i = 0; i < n; i++)
    cp_write(i % NUM_PORTS, base + 48'(i * 128), 1'b1, {rand_mask32(), rand_mask32()}, 3'(p));
    drain();
    mem_b_delay_min = 1500 + round * 500;
    mem_b_delay_max = 2500 + round * 500;
    aw0 = mem_aw_log_cycle.size();
    for (int i = 0; i < n; i++)
    cp_write(i % NUM_PORTS, line_addr(41005 + round * 10, i), 1'b0, 64'hFFFF_FFFF, 3'(p));
    drain();
    while (mem_aw_log_cycle.size() < aw0 + n) @(posedge clk);
    mnt_command(MNT_CLEAN, MNT_RANGE, 0, '0, base, n);
    mnt_wait();
    foreach (mem_b_log_line[i])
    if (mem_b_log_line[i] - base[47:7] < 41'(n) && mem_b_log_cycle[i] > last_b)
      last_b = mem_b_log_cycle[i];
    for (int i = aw0; i < mem_aw_log_cycle.size(); i++)
    if (mem_aw_log_half[i][41:1] - base[47:7] < 41'(n)) pending++;
    if (pending < n) sb_fail($sformatf("only %0d of %0d evicted lines were written back", pending, n));
    if (last_b == 0 || mnt_done_cycle <= last_b)
      sb_fail($sformatf("clean done at %0d, the last B of its evicted lines at %0d", mnt_done_cycle,
                        last_b));
    $display("round %0d: clean done %0d cycles after the last B of its evicted lines", round,
             mnt_done_cycle - last_b);
    mem_b_delay_min = 1;
    mem_b_delay_max = 8;
    drain();
  end
  restore_partitions();
endtask

// Commands refused while one runs, malformed commands, an empty range, and
// a command issued in the cycle after the previous one is done
task automatic t_mnt_back_to_back();
  bit [31:0] st, cmd;
  bit [31:0] bad_cmd[3] = '{32'h3, 32'hC, 32'h0};
  mnt_setup(16);
  fair_preload(4'hF);
  fair_start(4'hF, NUM_PORTS - 1);
  mnt_command(MNT_CLEAN, MNT_ALL);
  mnt_reject_seen = 1'b1;
  reg_write(REG_MNT_CMD, 32'(MNT_INVAL | (MNT_ALL << 2)));
  reg_read(REG_MNT_STATUS, st);
  if (!(st & MNT_REJECT) || !(st & MNT_BUSY))
    sb_fail($sformatf("a command written while busy: status %h", st));
  reg_read(REG_MNT_CMD, cmd);
  if (cmd != 32'(MNT_CLEAN | (MNT_ALL << 2)))
    sb_fail($sformatf("MNT_CMD reads %h after a refused command", cmd));
  mnt_wait();
  fair_stop();

  // Malformed commands are refused while idle too
  bad_cmd[2] = (NUM_PARTS < 8) ? 32'(MNT_CLEAN | (MNT_PART << 2) | (NUM_PARTS << 4)) : 32'h3;
  foreach (bad_cmd[i]) begin
    reg_write(REG_MNT_CMD, bad_cmd[i]);
    reg_read(REG_MNT_STATUS, st);
    if (!(st & MNT_REJECT) || (st & MNT_BUSY))
      sb_fail($sformatf("malformed command %h: status %h", bad_cmd[i], st));
  end

  // An empty range, then commands back to back: the next range is written while
  // one runs, and its command as soon as the interrupt shows DONE
  mnt_command(MNT_CLEAN, MNT_RANGE, 0, '0, line_addr(42000, 0), 0);
  mnt_wait();
  fair_start(4'hF, NUM_PORTS - 1);
  for (int i = 0; i < 4; i++) begin
    bit [47:0] base = mnt_region_base(i);
    int bad;
    reg_write(REG_MNT_BASE_LO, base[31:0]);
    reg_write(REG_MNT_BASE_HI, {16'b0, base[47:32]});
    reg_write(REG_MNT_LINES, 32'(fair_hot_sets));
    if (i > 0) begin
      while (mnt_irq_rise <= mnt_accept) @(posedge clk);
      bad = mnt_check_memory("back to back");
      if (bad != 0) sb_fail($sformatf("%0d halves lost dirty data at done", bad));
    end
    mnt_kind = i % 3;
    mnt_scope = MNT_RANGE;
    mnt_base = base[47:7];
    mnt_lines = fair_hot_sets;
    mnt_snapshot_scope();
    reg_write(REG_MNT_CMD, 32'(mnt_kind));
    mnt_accept = cycle;
    if (i > 0)
      $display("command %0d accepted %0d cycles after the previous one was done", i,
               mnt_accept - mnt_irq_rise);
    reg_read(REG_MNT_STATUS, st);
    if (st & MNT_REJECT) sb_fail($sformatf("command written after DONE refused, status %h", st));
    reg_write(REG_IRQ_STATUS, 32'h4);
  end
  while (mnt_irq_rise <= mnt_accept) @(posedge clk);
  if (mnt_check_memory("back to back") != 0) sb_fail("the last command lost dirty data at done");
  reg_read(REG_MNT_STATUS, st);
  if ((st & (MNT_DONE | MNT_BUSY | MNT_ERROR)) != MNT_DONE)
    sb_fail($sformatf("maintenance status %h after the last command", st));
  fair_stop();
endtask

// Reset in the middle of a walk, then an access in the first cycle after the reset walk
task automatic t_mnt_reset_walk();
  bit [31:0] st;
  dsy_req first;
  mnt_setup(8);
  for (int round = 0; round < 2; round++) begin
    fair_preload(4'hF);
    fair_start(4'hF, NUM_PORTS - 1);
    wait_cycles(1000);
    mnt_command(round ? MNT_CLEAN : MNT_CLEAN_INVAL, MNT_ALL);
    wait_cycles(300 + $urandom % 400);
    reg_read(REG_MNT_STATUS, st);
    if (!(st & MNT_BUSY)) sb_fail("the walk ended before the reset");
    mnt_abort = 1'b1;
    while (mnt_finished != mnt_accepted) @(posedge clk);
    mnt_abort = 1'b0;
    $display("reset in the walk at cycle %0d, %0d requests outstanding", cycle, outstanding);
    fair_on = 1'b0;
    clear_stimulus();
    rst_n <= 1'b0;
    in_reset = 1'b1;
    wait_cycles(3);
    sb_reset();
    cp_read(0, fair_hot_addr(0, 1), 1'b1, '1, 3'(0));
    first = last_req;
    @(negedge clk);
    rst_n <= 1'b1;
    reset_cycle = cycle;
    @(posedge clk);
    in_reset = 1'b0;
    last_progress = cycle;
    wait_ready();
    @(negedge clk);
    if (first.t_accept != ready_cycle)
      sb_fail($sformatf("first request accepted at %0d, ports ready at %0d", first.t_accept,
                        ready_cycle));
    reg_read(REG_MNT_STATUS, st);
    if (st != 0) sb_fail($sformatf("MNT_STATUS reads %h after reset", st));
    drain();
    reg_write(REG_IRQ_ENABLE, 32'h4);
    reg_write(REG_MNT_INTERVAL, 32'h8);
    fair_preload(4'hF);
    mnt_command(MNT_CLEAN, MNT_ALL);
    mnt_wait();
  end
endtask

// DR-1 after maintenance: a clean-invalidate frees ways that writes take at once
task automatic t_mnt_dr1_freed_ways();
  int p = NUM_PARTS - 1;
  mnt_setup(1);
  set_ways(p, 16'h3);
  mnt_wait_shrink();
  for (int round = 0; round < 4; round++) begin
    bit [47:0] base = line_addr(43000 + round * 4, 0);
    int n = 16;
    for (int i = 0; i < n; i++) begin
      cp_write(i % NUM_PORTS, base + 48'(i * 128), 1'b1, {rand_mask32(), rand_mask32()}, 3'(p));
      cp_write((i + 1) % NUM_PORTS, base + 48'(i * 128 + 64), 1'b1, {rand_mask32(), rand_mask32()},
               3'(p));
      cp_write((i + 2) % NUM_PORTS, line_addr(43003 + round * 4, i), 1'b1, '1, 3'(p));
    end
    drain();
    mnt_command(MNT_CLEAN_INVAL, MNT_RANGE, 0, '0, base, n);
    for (int i = 0; i < n; i++) begin
      cp_write(i % NUM_PORTS, line_addr(43001 + round * 4, i), 1'b1, '1, 3'(p));
      cp_write(i % NUM_PORTS, line_addr(43002 + round * 4, i), 1'b1, '1, 3'(p));
    end
    mnt_wait();
    drain();
    for (int i = 0; i < n; i++) begin
      cp_read((i + 2) % NUM_PORTS, base + 48'(i * 128), 1'b1, '1, 3'(p));
      cp_read((i + 3) % NUM_PORTS, base + 48'(i * 128 + 64), 1'b1, '1, 3'(p));
    end
    drain();
  end
  restore_partitions();
endtask

// Tests of this file, each started by an initial block of its own
`DSY_TEST("fair_share", t_fair_share())
`DSY_TEST("fair_reweight", t_fair_reweight())
`DSY_TEST("fair_idle_return", t_fair_idle_return())
`DSY_TEST("part_locked_ways", t_part_locked_ways())
`DSY_TEST("part_ce_stream", t_part_ce_stream())
`DSY_TEST("part_target_full", t_part_target_full())
`DSY_TEST("part_quota_churn", t_part_quota_churn())
`DSY_TEST("mnt_clean_all", t_mnt_clean_all())
`DSY_TEST("mnt_scopes", t_mnt_scopes())
`DSY_TEST("mnt_range_misses", t_mnt_range_misses())
`DSY_TEST("mnt_shrink_ways", t_mnt_shrink_ways())
`DSY_TEST("mnt_r24_slow_b", t_mnt_r24_slow_b())
`DSY_TEST("mnt_back_to_back", t_mnt_back_to_back())
`DSY_TEST("mnt_reset_walk", t_mnt_reset_walk())
`DSY_TEST("mnt_dr1_freed_ways", t_mnt_dr1_freed_ways())
