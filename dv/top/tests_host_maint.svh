// Maintenance over lines the host holds, included in tests_host.svh

// Directed rounds take consecutive directory sets. Their cache sets, like those
// of the host pool and the two special cases after them, stay clear of the
// background traffic in cache sets 0 to 31 at every build.
localparam int HM_DSET0 = 1952;
localparam int HM_LINES = 8;
localparam int HM_ROUNDS = 8;
localparam int HM_POOL_DSET = HM_DSET0 + HM_ROUNDS * HM_LINES;
localparam int HM_CASE_DSET = HM_POOL_DSET + 8;
localparam longint HM_BG_TAG = 50;
localparam int HM_BG_LINES = 32;

// One line of a directed round, as the test set it up
typedef struct {
  bit [40:0] line;
  bit [2:0] part;
  bit [3:0] dirty;
  bit read_half;
} hm_line_t;

hm_line_t hm[HM_LINES];
bit [1023:0] hm_host_data[HM_LINES];

// Background traffic
bit hm_traffic_on;
int hm_traffic_mode;
int hm_feeders;
bit [40:0] hm_pool_a[$];
bit [40:0] hm_pool_b[$];

// Recalls offered while hm_watch is set
bit hm_watch;
int hm_rcl_offered;
bit [40:0] hm_rcl_first;

always @(posedge clk)
  if (hm_watch && ho_rcl_valid === 1'b1) begin
    if (hm_rcl_offered == 0) hm_rcl_first = ho_rcl_addr[47:7];
    hm_rcl_offered++;
  end

function automatic bit [40:0] hm_line_of(int round, int i);
  return hline(HM_DSET0 + round * HM_LINES + i, 0);
endfunction

// Mode 0 touches only the background sets. Mode 1 also reads, writes and
// updates the host's lines: pool B only from partition 0, so that every line
// of it that is cached was allocated by partition 0.
function automatic void hm_request(int port);
  int r = $urandom % 100;
  if (hm_traffic_mode == 0 || r >= 45) begin
    longint tag = (hm_traffic_mode == 0) ? HM_BG_TAG : 40;
    int lines = (hm_traffic_mode == 0) ? HM_BG_LINES : 64;
    rand_client(port, tag, lines, 40, rand_part());
    last_req.scope = ($urandom % 3) == 0;
  end else if (r < 15) begin
    bit [40:0] l = hm_pool_b[$urandom%hm_pool_b.size()];
    case ($urandom % 4)
      0, 1: void'(gpu_read(port, l, $urandom % 2, $urandom % 2, 3'(0)));
      2: void'(gpu_write(port, l, $urandom % 2, {rand_mask32(), rand_mask32()}, 3'(0)));
      default: void'(gpu_atomic(port, l, 3'(0)));
    endcase
  end else begin
    bit [40:0] l = hm_pool_a[$urandom%hm_pool_a.size()];
    if ($urandom % 2) void'(gpu_read(port, l, $urandom % 2, $urandom % 2, rand_part()));
    else void'(gpu_write(port, l, $urandom % 2, {rand_mask32(), rand_mask32()}, rand_part()));
  end
endfunction

function automatic void hm_axi_request();
  int port = $urandom % 2;
  dsy_req r = axi_burst(port, $urandom % 2, 8'($urandom % 4), line_addr(40, $urandom % 64),
                        $urandom % 8, rand_part());
  r.user[3] = $urandom % 2;
  if (r.kind == KIND_AXI_WR) axi_wr_q[port].push_back(r);
  else axi_rd_q[port].push_back(r);
endfunction

task automatic hm_feed(int port);
  fork
    begin
      hm_feeders++;
      while (hm_traffic_on) begin
        if (cp_req_q[port].size() < 2) hm_request(port);
        if (port == 0 && hm_traffic_mode == 1 && $urandom % 40 == 0 &&
            axi_rd_q[0].size() + axi_wr_q[0].size() + axi_rd_q[1].size() + axi_wr_q[1].size() < 2)
          hm_axi_request();
        repeat (1 + $urandom % 4) @(posedge clk);
      end
      hm_feeders--;
    end
  join_none
endtask

task automatic hm_traffic_start(int mode);
  hm_traffic_mode = mode;
  hm_traffic_on = 1'b1;
  host_active = 1'b1;
  for (int p = 0; p < NUM_PORTS; p++) hm_feed(p);
endtask

task automatic hm_traffic_stop();
  hm_traffic_on = 1'b0;
  host_active = 1'b0;
  while (hm_feeders > 0) @(posedge clk);
  drain();
  host_quiesce();
endtask

// Wait for the running command with a limit of our own, because the host
// watchdog would otherwise report a held channel first
task automatic hm_wait_done(longint limit, string who);
  longint t0 = cycle;
  while (mnt_finished != mnt_accepted) begin
    @(posedge clk);
    if (cycle - t0 > limit) sb_fail($sformatf("maintenance not done %0d cycles %s", limit, who));
  end
endtask

// Lines of a round: who allocated each one, which sectors the slice holds dirty
// and what the host holds. The host's RU brings its line in for partition 0.
task automatic hm_setup_round(int round, bit [2:0] gp);
  for (int i = 0; i < HM_LINES; i++) begin
    hm[i].line = hm_line_of(round, i);
    hm[i].part = 3'(0);
    hm[i].dirty = 4'h0;
    hm[i].read_half = 1'b0;
  end

  // GPU data: two whole lines and one line with sector 1 never written
  foreach (hm[i])
  if (i == 1 || i == 4) begin
    void'(gpu_write(i % NUM_PORTS, hm[i].line, 1'b0, '1, gp));
    void'(gpu_write(i % NUM_PORTS, hm[i].line, 1'b1, '1, gp));
    hm[i].part = gp;
    hm[i].dirty = 4'hF;
  end
  void'(gpu_write(6 % NUM_PORTS, hm[6].line, 1'b0, {32'h0, 32'hFFFF_FFFF}, gp));
  void'(gpu_write(6 % NUM_PORTS, hm[6].line, 1'b1, '1, gp));
  hm[6].part = gp;
  hm[6].dirty = 4'b1101;
  hm[6].read_half = 1'b1;
  drain();

  // Host copies: shared, exclusive clean, exclusive dirty, and two given back
  host_cmd(HCMD_RS, hm[0].line);
  host_cmd(HCMD_RS, hm[1].line);
  host_cmd(HCMD_RU, hm[2].line);
  host_cmd(HCMD_RU, hm[3].line);
  host_cmd(HCMD_STORE, hm[3].line);
  host_cmd(HCMD_RU, hm[4].line);
  host_cmd(HCMD_STORE, hm[4].line);
  host_cmd(HCMD_RU, hm[5].line);
  host_cmd(HCMD_STORE, hm[5].line);
  host_cmd(HCMD_EVICT, hm[5].line);
  host_cmd(HCMD_RS, hm[7].line);
  host_cmd(HCMD_EVICT, hm[7].line);
  host_quiesce();
  hm[5].dirty = 4'hF;
endtask

function automatic bit hm_in_scope(int i, int scope, int part);
  return scope != MNT_PART || hm[i].part == 3'(part);
endfunction

// The walk's records of each line of the round
function automatic void hm_check_records(int kind, int scope, int part, bit line_walk);
  foreach (hm[i]) begin
    bit [3:0] sectors = 4'h0;
    int drops = 0;
    int work = 0;
    int steps = 0;
    bit in_scope = hm_in_scope(i, scope, part);
    for (int n = mnt_first_rec; n < mnt_recs.size(); n++) begin
      mnt_rec_t m = mnt_recs[n];
      if (m.line != hm[i].line || m.cyc < mnt_accept || m.cyc > mnt_done_cycle) continue;
      steps++;
      if (m.mask == 0) continue;
      work++;
      sectors |= m.mask[3:0];
      if (m.mask[4]) drops++;
      if (m.part != hm[i].part)
        host_fail(hm[i].line, $sformatf("MAINT record with partition %0d, the line was allocated by %0d",
                                        m.part, hm[i].part));
    end
    if (line_walk && steps != 1)
      host_fail(hm[i].line, $sformatf("%0d MAINT records for one line of a line walk", steps));
    if (!in_scope && work != 0)
      host_fail(hm[i].line, "maintenance acted on a line out of its scope");
    if (in_scope && sectors != hm[i].dirty)
      host_fail(hm[i].line, $sformatf("sectors %b written back, the slice held %b dirty", sectors,
                                      hm[i].dirty));
    if (in_scope && drops != ((kind == MNT_CLEAN) ? 0 : 1))
      host_fail(hm[i].line, $sformatf("dropped %0d times by maintenance kind %0d", drops, kind));
  end
endfunction

// One directed round: a command over held lines, then everything the host left
// in its cache must still be known to the directory
task automatic hm_round(int round, int kind, int scope, bit [2:0] gp);
  int part = (scope == MNT_PART && round == 3) ? gp : 0;
  bit [47:0] base = {hm_line_of(round, 0), 7'b0};
  longint lines = 0;
  bit line_walk;
  int recalls0;
  longint t0;
  bit shared;
  hm_setup_round(round, gp);

  // Range walks go line by line up to NUM_SETS lines, and set by set beyond
  if (scope == MNT_RANGE) begin
    if (round >= 2) begin
      base = base - 48'(8 * 128);
      lines = SETS + 24;
    end else lines = HM_LINES + 2;
  end
  line_walk = scope == MNT_RANGE && lines <= SETS;
  if (scope == MNT_PART) begin
    mnt_snap.delete();
    mnt_snap_skip.delete();
    mnt_rewritten.delete();
    foreach (hm[i])
    if (hm_in_scope(i, scope, part)) begin
      mnt_snapshot_half({hm[i].line, 1'b0});
      mnt_snapshot_half({hm[i].line, 1'b1});
    end
  end

  // The command runs under traffic elsewhere, and the host must not be asked for anything
  host_hold_recalls = 1'b1;
  hm_rcl_offered = 0;
  hm_traffic_start(0);
  wait_cycles(200 + $urandom % 400);
  hm_watch = 1'b1;
  mnt_command(kind, scope, part, '0, base, lines, scope == MNT_PART);
  hm_wait_done(100000, "over lines the host holds");
  hm_watch = 1'b0;
  hm_traffic_stop();
  $display("round %0d: kind %0d scope %0d partition %0d, done %0d cycles after acceptance", round,
           kind, scope, part, mnt_done_cycle - mnt_accept);
  if (hm_rcl_offered != 0)
    host_fail(hm_rcl_first, "recall offered while maintenance ran with no GPU access to host lines");
  host_hold_recalls = 1'b0;
  hm_check_records(kind, scope, part, line_walk);

  // Dropped lines miss, every other line still hits, and gpu-scope reads recall nothing
  recalls0 = st_host_recall;
  foreach (hm[i]) begin
    dsy_req r = gpu_read(i % NUM_PORTS, hm[i].line, hm[i].read_half, 1'b0, 3'(0));
    bit dropped = hm_in_scope(i, scope, part) && kind != MNT_CLEAN;
    wait_closed(r);
    if (r.chunks[0].outcome != (dropped ? CS_MISS : CS_HIT))
      host_fail(hm[i].line, $sformatf("gpu-scope read committed as %0d after maintenance kind %0d",
                                      r.chunks[0].outcome, kind));
  end
  if (st_host_recall != recalls0) sb_fail("a gpu-scope read recalled a line");

  // sys-scope reads of the exclusive lines bring the host's data back
  t0 = cycle;
  for (int i = 2; i <= 4; i++) begin
    hm_host_data[i] = host_line(hm[i].line).data;
    void'(gpu_read(i % NUM_PORTS, hm[i].line, 1'b0, 1'b1, 3'(0)));
    void'(gpu_read((i + 1) % NUM_PORTS, hm[i].line, 1'b1, 1'b1, 3'(0)));
  end
  drain();
  host_quiesce();
  foreach (hm[i])
  if (host_recalls_since(hm[i].line, t0, shared) != ((i >= 2 && i <= 4) ? 1 : 0) ||
      (i >= 2 && i <= 4 && !shared))
    host_fail(hm[i].line, "sys-scope read after maintenance did not recall exactly the exclusive lines to shared");

  // A clean of the round puts the host's data in memory
  mnt_command(MNT_CLEAN, MNT_RANGE, 0, '0, {hm[0].line, 7'b0}, HM_LINES);
  mnt_wait();
  for (int i = 2; i <= 4; i++)
  for (int h = 0; h < 2; h++)
  if (mem_get({hm[i].line, 1'(h)}) != hm_host_data[i][h*512+:512])
    host_fail(hm[i].line, $sformatf("half %0d in memory is not the data the host held", h));

  // A write recalls every line the host still holds, and no other
  t0 = cycle;
  foreach (hm[i])
    void'(gpu_write(i % NUM_PORTS, hm[i].line, 1'(i % 2), {rand_mask32(), rand_mask32()}, gp));
  drain();
  host_quiesce();
  foreach (hm[i]) begin
    int want = (i <= 4) ? 1 : 0;
    if (host_recalls_since(hm[i].line, t0, shared) != want || (want == 1 && shared))
      host_fail(hm[i].line, $sformatf("GPU write after maintenance made %0d recalls, expected %0d to invalid",
                                      host_recalls_since(hm[i].line, t0, shared), want));
    if (host_line(hm[i].line).state != HS_I) host_fail(hm[i].line, "still held after a GPU write");
  end
endtask

// An exclusive grant whose GrantAck the host holds back: maintenance does not
// wait for it, and the directory still holds back a recall until it arrives
task automatic hm_case_grant_ack();
  bit [40:0] x = hline(HM_CASE_DSET, 0);
  dsy_req wr;
  longint t0;
  bit shared;
  host_hold_wb = 1'b1;
  host_cmd(HCMD_RU, x);
  host_cmd(HCMD_STORE, x);
  host_wait(x, HS_E);
  while (host_cmd_q.size() > 0) @(posedge clk);
  if (!host_line(x).ack_queued) host_fail(x, "GrantAck left the agent while the channel was held");
  mnt_command(MNT_INVAL, MNT_RANGE, 0, '0, {x, 7'b0}, 1);
  hm_wait_done(20000, "with a GrantAck held");
  if (!host_line(x).ack_queued) host_fail(x, "GrantAck taken before the command was done");
  if (mnt_recs[$].line != x || mnt_recs[$].mask != 5'b10000)
    host_fail(x, $sformatf("last MAINT record line %h mask %b, expected the clean line dropped",
                           mnt_recs[$].line, mnt_recs[$].mask));

  // The write needs a recall, and the recall needs the GrantAck
  t0 = cycle;
  wr = gpu_write(0, x, 1'b0, {rand_mask32(), rand_mask32()}, 3'(0));
  wait_cycles(600);
  if (wr.closed) host_fail(x, "GPU write finished while the host held the line exclusive");
  if (host_recalls_since(x, t0, shared) != 0) host_fail(x, "recall taken before the GrantAck");
  host_hold_wb = 1'b0;
  wait_closed(wr);
  host_quiesce();
  if (host_recalls_since(x, t0, shared) != 1 || shared || host_line(x).state != HS_I)
    host_fail(x, "the write after the drop did not recall the line to invalid");
  void'(gpu_read(1 % NUM_PORTS, x, 1'b0, 1'b1, 3'(0)));
  void'(gpu_read(1 % NUM_PORTS, x, 1'b1, 1'b1, 3'(0)));
  drain();
endtask

// A clean-invalidate over lines whose recalls are outstanding
task automatic hm_case_recall_open();
  bit [40:0] y = hline(HM_CASE_DSET + 1, 0);
  bit [40:0] z = hline(HM_CASE_DSET + 2, 0);
  dsy_req wr, rd;
  longint t0;
  longint answered;
  bit shared;
  host_cmd(HCMD_RU, y);
  host_cmd(HCMD_STORE, y);
  host_cmd(HCMD_RU, z);
  host_cmd(HCMD_STORE, z);
  host_quiesce();
  host_recall_delay = 3000;
  t0 = cycle;
  wr = gpu_write(2 % NUM_PORTS, y, 1'b1, {rand_mask32(), rand_mask32()}, 3'(0));
  rd = gpu_read(3 % NUM_PORTS, z, 1'b0, 1'b1, 3'(0));
  while (host_line(y).answers_open == 0 || host_line(z).answers_open == 0) begin
    @(posedge clk);
    if (cycle - t0 > 5000) sb_fail("recalls of the write and the sys-scope read not taken");
  end
  mnt_command(MNT_CLEAN_INVAL, MNT_RANGE, 0, '0, {y, 7'b0}, 2);
  mnt_wait();
  wait_closed(wr);
  wait_closed(rd);
  host_quiesce();
  answered = 0;
  foreach (host_ack_log_line[i])
  if ((host_ack_log_line[i] == y || host_ack_log_line[i] == z) && host_ack_log_cycle[i] > t0 &&
      (host_ack_log_op[i] == HWB_RECALL_ACK || host_ack_log_op[i] == HWB_RECALL_ACK_DATA))
    answered = host_ack_log_cycle[i];
  host_recall_delay = 0;
  $display("clean-invalidate over two lines with recalls outstanding: done at %0d, last answer sent at %0d",
           mnt_done_cycle - t0, answered - t0);
  if (host_recalls_since(y, t0, shared) != 1 || shared || host_line(y).state != HS_I)
    host_fail(y, "the write did not recall the line to invalid once");
  if (host_recalls_since(z, t0, shared) != 1 || !shared || host_line(z).state != HS_S)
    host_fail(z, "the sys-scope read did not recall the line to shared once");
endtask

// Whatever the host still holds is given back, then a quiet clean-invalidate
// must leave memory equal to the serialization order everywhere
task automatic hm_final_flush();
  int bad = 0;
  host_final_check();
  mnt_command(MNT_CLEAN_INVAL, MNT_ALL);
  mnt_wait();
  foreach (img_data[h])
  if (mem_compare(h) != 0) begin
    if (bad == 0) print_history(h, 0);
    bad++;
  end
  if (bad != 0) sb_fail($sformatf("%0d halves differ from memory after the final clean-invalidate", bad));
  $display("final clean-invalidate: memory matches the order in all %0d written halves", img_data.num());
endtask

task automatic t_host_maint_held();
  bit [2:0] gp = 3'((NUM_PARTS > 2) ? 2 : 0);
  int kinds[HM_ROUNDS] = '{MNT_CLEAN, MNT_INVAL, MNT_CLEAN_INVAL, MNT_CLEAN, MNT_INVAL,
                           MNT_CLEAN_INVAL, MNT_CLEAN, MNT_CLEAN};
  int scopes[HM_ROUNDS] = '{MNT_RANGE, MNT_RANGE, MNT_RANGE, MNT_PART, MNT_PART, MNT_ALL,
                            MNT_ALL, MNT_RANGE};
  mnt_setup(4);
  host_dir_evicts_exp = 0;
  host_op_pct = 10;
  host_pool.delete();
  for (int s = 0; s < 8; s++)
  for (int k = 0; k < 4; k++) host_pool.push_back(hline(HM_POOL_DSET + s, k));
  for (int round = 0; round < HM_ROUNDS; round++) hm_round(round, kinds[round], scopes[round], gp);
  hm_case_grant_ack();
  hm_case_recall_open();
  hm_final_flush();
  host_stats();
endtask

// Every kind and scope under GPU and host traffic on the same lines
task automatic t_host_maint_random();
  int kinds[$];
  int scopes[$];
  int commands = 12;
  mnt_setup(4);
  mem_b_delay_max = 40;
  if (!$test$plusargs("rsp_ready_pct="))
    for (int i = 0; i < NUM_PORTS; i++) cp_rsp_ready_pct[i] = 60 + $urandom % 41;

  // Pool A: GPU lines of every partition. Pool B: lines that crowd their directory sets
  host_pool.delete();
  for (int li = 0; li < 64; li++) begin
    hm_pool_a.push_back(line_addr(40 + li / SETS, li % SETS) >> 7);
    if (li % 2 == 0) host_pool.push_back(hm_pool_a[$]);
  end
  for (int s = 0; s < 3; s++)
  for (int k = 0; k < 12; k++) begin
    hm_pool_b.push_back(hline(dir_set_of(line_addr(40, s) >> 7), k));
    host_pool.push_back(hm_pool_b[$]);
  end
  host_op_pct = 20;

  // Commands in a random order, the second half with slow recall answers
  for (int kind = 0; kind < 3; kind++)
  for (int scope = 0; scope < 4; scope++) begin
    int at = $urandom % (kinds.size() + 1);
    kinds.insert(at, kind);
    scopes.insert(at, scope);
  end
  hm_traffic_start(1);
  fork
    begin
      bit told = 1'b0;
      while (!told) begin
        @(posedge clk);
        if (host_busy_lines() > 0 && cycle - host_last_progress > host_stall_limit / 2) begin
          $display("[%0d] no host progress since %0d: %0d commands accepted, %0d done, last accepted at %0d",
                   cycle, host_last_progress, mnt_accepted, mnt_finished, mnt_accept);
          told = 1'b1;
        end
      end
    end
  join_none
  // +hm_commands=0 runs the same traffic with no command
  void'($value$plusargs("hm_commands=%d", commands));
  foreach (kinds[n]) begin
    if (n >= commands) begin
      wait_cycles(3000);
      continue;
    end
    host_recall_delay = (n >= kinds.size() / 2) ? 400 : 0;
    wait_cycles(300 + $urandom % 1200);
    case (scopes[n])
      0: mnt_command(kinds[n], MNT_RANGE, 0, '0, line_addr(40, 0), 64);
      3: mnt_command(kinds[n], MNT_RANGE, 0, '0, line_addr(40, 0) - 48'(8 * 128), SETS + 72);
      1: begin
        mnt_snap.delete();
        mnt_snap_skip.delete();
        mnt_rewritten.delete();
        foreach (hm_pool_b[i])
        for (int h = 0; h < 2; h++)
        if (img_data.exists({hm_pool_b[i], 1'(h)})) mnt_snapshot_half({hm_pool_b[i], 1'(h)});
        mnt_command(kinds[n], MNT_PART, 0, '0, '0, 0, 1'b1);
      end
      default: mnt_command(kinds[n], MNT_ALL);
    endcase
    hm_wait_done(60000, "under host traffic");
  end
  hm_traffic_stop();
  host_recall_delay = 0;
  hm_final_flush();
  host_stats();
endtask

`DSY_TEST("host_maint_held", t_host_maint_held())
`DSY_TEST("host_maint_random", t_host_maint_random())
