// Host ownership tests, included in dsy_top_tests.svh

localparam int DIR_SETS = 2048;
localparam int DIR_WAYS = 8;

// Line k of directory set dset, away from the lines of the GPU-only tests
function automatic bit [40:0] hline(int dset, int k);
  return 41'(longint'(3000 + k) * DIR_SETS + dset);
endfunction

function automatic int dir_set_of(bit [40:0] line);
  return int'(line[10:0]);
endfunction

function automatic void host_cmd(host_cmd_e kind, bit [40:0] line);
  host_cmd_t c;
  c.kind = kind;
  c.line = line;
  host_cmd_q.push_back(c);
endfunction

function automatic dsy_req gpu_read(int port, bit [40:0] line, bit half, bit sys, bit [2:0] part);
  cp_read(port, {line, half, 6'b0}, 1'b1, '1, part);
  last_req.scope = sys;
  return last_req;
endfunction

function automatic dsy_req gpu_write(int port, bit [40:0] line, bit half, bit [63:0] mask,
                                     bit [2:0] part);
  cp_write(port, {line, half, 6'b0}, 1'b1, mask, part);
  return last_req;
endfunction

function automatic dsy_req gpu_atomic(int port, bit [40:0] line, bit [2:0] part);
  dsy_req r = new_client(port, REQ_ATOMIC, 1'b0, {line, 7'b0} + 48'(($urandom % 16) * 8), part);
  r.aop = AOP_ADD;
  r.atype = ATYPE_I64;
  r.beat_data[0] = rand256();
  cp_req_q[port].push_back(r);
  last_req = r;
  return r;
endfunction

function automatic int host_recalls_since(bit [40:0] line, longint since, output bit shared);
  int n = 0;
  shared = 0;
  foreach (host_rcl_log_line[i])
  if (host_rcl_log_line[i] == line && host_rcl_log_cycle[i] >= since) begin
    n++;
    shared = host_rcl_log_shared[i];
  end
  return n;
endfunction

function automatic longint host_first_grant(bit [40:0] line, longint since);
  foreach (host_gnt_log_line[i])
  if (host_gnt_log_line[i] == line && host_gnt_log_cycle[i] >= since) return host_gnt_log_cycle[i];
  return -1;
endfunction

function automatic void host_dump();
  $display("  host: %0d requests pending, %0d evicts, %0d messages queued, %0d completions open",
           host_pending_count, host_evicting_count, host_wb_out.size(), host_compl_q.size());
  foreach (host_lines[l])
  if (host_lines[l].pending != HREQ_NONE || host_lines[l].evicting || host_lines[l].answers_open > 0)
    $display("  host line %h: %s pending %s evicting %0d answers open %0d since %0d", l,
             host_lines[l].state.name(), host_lines[l].pending.name(), host_lines[l].evicting,
             host_lines[l].answers_open, host_lines[l].t_request);
endfunction

// Wait until no host message or request is in flight
task automatic host_quiesce(longint limit = 100000);
  longint start = cycle;
  while (host_busy_lines() > 0 || host_grant_exp.num() > 0) begin
    @(posedge clk);
    if (cycle - start > limit) begin
      host_dump();
      sb_dump();
      sb_fail($sformatf("host work still in flight after %0d cycles", limit));
    end
  end
endtask

task automatic host_wait(bit [40:0] line, host_state_e st, longint limit = 20000);
  longint start = cycle;
  while (host_line(line).state != st || host_line(line).pending != HREQ_NONE) begin
    @(posedge clk);
    if (cycle - start > limit) begin
      host_dump();
      host_fail(line, $sformatf("line not %s after %0d cycles", st.name(), limit));
    end
  end
endtask

task automatic wait_closed(dsy_req r, longint limit = 50000);
  longint start = cycle;
  while (!r.closed) begin
    @(posedge clk);
    if (cycle - start > limit) begin
      sb_dump();
      sb_fail($sformatf("request to %h not answered after %0d cycles", r.addr, limit));
    end
  end
endtask

// Hold until a recall of the given line is offered on the recall channel
task automatic wait_recall_offered(bit [40:0] line, longint limit = 20000);
  longint start = cycle;
  while (!(ho_rcl_valid && ho_rcl_addr[47:7] == line)) begin
    @(posedge clk);
    if (cycle - start > limit) host_fail(line, "no recall offered");
  end
endtask

localparam bit [11:0] REG_DIR_GRANTS = 12'h080;
localparam bit [11:0] REG_DIR_RECALLS = 12'h084;
localparam bit [11:0] REG_DIR_EVICTS = 12'h088;

// Directory evictions a directed test expects since reset, or -1 when it cannot tell
int host_dir_evicts_exp = -1;

// Directory counters against the grants and recalls the agent saw
task automatic host_counters_check();
  bit [31:0] grants, recalls, evicts;
  reg_read(REG_DIR_GRANTS, grants);
  reg_read(REG_DIR_RECALLS, recalls);
  reg_read(REG_DIR_EVICTS, evicts);
  $display("directory counters: %0d grants, %0d recalls, %0d evictions; agent saw %0d grants, %0d recalls",
           grants, recalls, evicts, host_dir_grants, host_dir_recalls);
  if (grants != 32'(host_dir_grants))
    sb_fail($sformatf("DIR_GRANTS %0d, the commit stream granted %0d", grants, host_dir_grants));
  if (recalls != 32'(host_dir_recalls))
    sb_fail($sformatf("DIR_RECALLS %0d, the host took %0d recalls", recalls, host_dir_recalls));
  if (evicts > recalls) sb_fail("more directory evictions than recalls");
  if (host_dir_evicts_exp >= 0 && evicts != 32'(host_dir_evicts_exp))
    sb_fail($sformatf("DIR_EVICTS %0d, expected %0d", evicts, host_dir_evicts_exp));
endtask

// Every copy the host still holds must be known to the slice: a sys-scope read
// and a GPU write of each held line must recall it before they commit.
task automatic host_final_check();
  bit [40:0] held[$];
  bit active = host_active;
  host_active = 0;
  host_quiesce();
  if (host_held_lines() == 0 && !active) begin
    if (host_dir_grants + host_dir_recalls > 0) host_counters_check();
    return;
  end
  drain();
  foreach (host_lines[l]) if (host_lines[l].state != HS_I) held.push_back(l);
  foreach (held[i]) begin
    int port = i % NUM_PORTS;
    if (host_lines[held[i]].state == HS_E) void'(gpu_read(port, held[i], $urandom % 2, 1'b1, 3'(0)));
    void'(gpu_write(port, held[i], $urandom % 2, {rand_mask32(), rand_mask32()}, 3'(0)));
  end
  drain();
  host_quiesce();
  foreach (held[i])
  if (host_lines[held[i]].state != HS_I)
    host_fail(held[i], "a GPU write committed and the host still holds the line");
  if (host_held_lines() != 0) sb_fail("host holds lines after every held line was written");
  $display("host final check: %0d held lines, each recalled before a GPU write; %0d sys-scope and %0d write commits checked against the host",
           held.size(), st_host_sys_checked, st_host_wr_checked);
  host_counters_check();
endtask

// A counterexample case file is the script of its test; the test runs its steps in order
task automatic host_case_file(string name, int steps);
  int fd = $fopen({"dv/tests/cases/", name, ".txt"}, "r");
  string text;
  int n = 0;
  if (fd == 0) sb_fail($sformatf("case file %s.txt not found (run from the repository root)", name));
  while ($fgets(text, fd)) begin
    if (text.len() < 2 || text[0] == "#") continue;
    n++;
    $write("case %s step %0d: %s", name, n, text);
  end
  $fclose(fd);
  if (n != steps)
    sb_fail($sformatf("case file %s has %0d steps, the test runs %0d", name, n, steps));
endtask

function automatic void host_stats();
  $display("host: %0d requests, %0d grants, %0d recalls, %0d evicts, %0d data records, %0d completions",
           st_host_req, st_host_grant, st_host_recall, st_host_evict, st_host_data, st_host_compl);
endfunction

// Grants, stores, evicts and the plain recalls on a few lines
task automatic t_host_smoke();
  bit [40:0] a = hline(1, 0);
  bit [40:0] b = hline(2, 0);
  bit [40:0] c = hline(3, 0);
  bit [40:0] d = hline(4, 0);
  bit shared;
  longint t0;
  wait_ready();
  host_dir_evicts_exp = 0;

  // GPU data first, so the grants carry written bytes
  void'(gpu_write(0, a, 1'b0, {rand_mask32(), rand_mask32()}, 3'(1)));
  void'(gpu_write(1, b, 1'b1, '1, 3'(2)));
  drain();
  host_cmd(HCMD_RS, a);
  host_cmd(HCMD_RU, b);
  host_cmd(HCMD_RU, c);
  host_cmd(HCMD_RS, d);
  host_quiesce();
  if (host_line(a).state != HS_S || host_line(b).state != HS_E) sb_fail("grants not taken");
  host_cmd(HCMD_STORE, b);
  host_cmd(HCMD_STORE, c);
  host_quiesce();

  // gpu-scope read of an exclusive line: no recall
  t0 = cycle;
  void'(gpu_read(2, b, 1'b0, 1'b0, 3'(0)));
  void'(gpu_read(2, a, 1'b1, 1'b1, 3'(0)));
  drain();
  if (host_recalls_since(b, t0, shared) != 0 || host_recalls_since(a, t0, shared) != 0)
    sb_fail("a gpu-scope read or a read of a shared line recalled");

  // sys-scope read of an exclusive line: recall to shared
  void'(gpu_read(3, b, 1'b1, 1'b1, 3'(0)));
  drain();
  if (host_recalls_since(b, t0, shared) != 1 || !shared)
    sb_fail("sys-scope read of an exclusive line did not recall it to shared");
  if (host_line(b).state != HS_S) sb_fail("host does not hold the line shared after the recall");

  // Write to a shared line: recall to invalid
  void'(gpu_write(4 % NUM_PORTS, a, 1'b0, {32'h0, rand_mask32()}, 3'(0)));
  drain();
  if (host_recalls_since(a, t0, shared) != 1 || shared || host_line(a).state != HS_I)
    sb_fail("GPU write to a shared line did not recall it to invalid");

  // Dirty and clean evicts, then reads of what they left
  host_cmd(HCMD_EVICT, c);
  host_cmd(HCMD_EVICT, d);
  host_quiesce();
  void'(gpu_read(5 % NUM_PORTS, c, 1'b0, 1'b1, 3'(0)));
  void'(gpu_read(5 % NUM_PORTS, c, 1'b1, 1'b0, 3'(0)));
  void'(gpu_read(6 % NUM_PORTS, d, 1'b0, 1'b1, 3'(0)));
  drain();
  host_final_check();
  host_stats();
endtask

// Host protocol rule 2: a recall waits for the GrantAck of the latest grant
task automatic t_host_recall_before_grant_ack();
  bit [40:0] a = hline(10, 0);
  dsy_req rd;
  bit shared;
  longint t0;
  host_case_file("host_recall_before_grant_ack", 8);
  wait_ready();
  host_dir_evicts_exp = 0;
  void'(gpu_write(0, a, 1'b0, '1, 3'(0)));
  drain();

  host_hold_grants = 1;
  host_cmd(HCMD_RU, a);
  while (!host_grant_owed(a)) @(posedge clk);
  t0 = cycle;
  wait_cycles(20);
  rd = gpu_read(1, a, 1'b0, 1'b1, 3'(0));

  // The agent fails the test if a recall of a is offered before the GrantAck is taken
  wait_cycles(1500);
  if (rd.closed) sb_fail("sys-scope read finished while the exclusive grant was held");
  if (host_recalls_since(a, t0, shared) != 0) sb_fail("recall taken before the grant");
  host_hold_grants = 0;
  host_wait(a, HS_E);
  wait_closed(rd);
  if (host_recalls_since(a, t0, shared) != 1 || !shared)
    sb_fail("the sys-scope read did not recall the line to shared after the GrantAck");
  drain();
  host_final_check();
  host_stats();
endtask

// An upgrade that overtakes the GrantAck of the line's previous grant
task automatic t_host_request_before_grant_ack();
  bit [40:0] a = hline(20, 0);
  dsy_req wr;
  bit shared;
  longint t0;
  host_case_file("host_request_before_grant_ack", 11);
  wait_ready();
  host_dir_evicts_exp = 0;
  void'(gpu_write(0, a, 1'b1, '1, 3'(0)));
  drain();

  // GrantAck of the GrantShared held back, ReadUnique sent past it
  host_hold_wb = 1;
  host_cmd(HCMD_RS, a);
  host_wait(a, HS_S);
  host_hold_grants = 1;
  host_cmd(HCMD_RU, a);
  wait_cycles(300);
  host_hold_wb = 0;
  t0 = cycle;
  while (host_line(a).ack_queued || !host_grant_owed(a)) begin
    @(posedge clk);
    if (cycle - t0 > 5000) host_fail(a, "ReadUnique not granted after the GrantAck");
  end

  // A write while the exclusive grant is held in the slice
  t0 = cycle;
  wr = gpu_write(1, a, 1'b0, {rand_mask32(), rand_mask32()}, 3'(0));
  wait_cycles(1500);
  if (wr.closed) sb_fail("GPU write finished while the host had a request of the line open");
  if (host_recalls_since(a, t0, shared) != 0) sb_fail("recall taken while a grant of the line was held");
  host_hold_grants = 0;
  wait_closed(wr);
  host_quiesce();
  if (host_recalls_since(a, t0, shared) != 1 || shared || host_line(a).state != HS_I)
    sb_fail("the write did not recall the line to invalid once the upgrade was acknowledged");
  drain();
  host_final_check();
  host_stats();
endtask

// Host requests to one directory set in flight together (DR-5)
task automatic dir_pair(int dset, int preload, int round);
  bit [40:0] a = hline(dset, 20 + 2 * round);
  bit [40:0] b = hline(dset, 21 + 2 * round);
  longint t0;
  int held = 0;
  bit shared;
  for (int k = 0; k < preload; k++) host_cmd(HCMD_RS, hline(dset, k));
  host_quiesce();

  // Each request that finds the set full evicts one entry
  host_dir_evicts_exp += (preload + 2 > DIR_WAYS) ? preload + 2 - DIR_WAYS : 0;
  t0 = cycle;
  host_req_gap_max = 0;
  host_cmd(($urandom % 2) ? HCMD_RU : HCMD_RS, a);
  host_cmd(($urandom % 2) ? HCMD_RU : HCMD_RS, b);
  host_quiesce();
  host_req_gap_max = 3;
  if (host_line(a).state == HS_I || host_line(b).state == HS_I)
    sb_fail("one of the two requests was not granted");
  foreach (host_lines[l]) if (dir_set_of(l) == dset && host_lines[l].state != HS_I) held++;
  $display("directory set %0d, %0d lines before: %0d held after both grants", dset, preload, held);

  // A GPU write to each held line of the set must recall it
  t0 = cycle;
  foreach (host_lines[l])
  if (dir_set_of(l) == dset && host_lines[l].state != HS_I)
    void'(gpu_write(int'(l[2:0]) % NUM_PORTS, l, 1'b0, {32'h0, rand_mask32()}, 3'(0)));
  drain();
  host_quiesce();
  foreach (host_lines[l])
  if (dir_set_of(l) == dset && host_lines[l].state != HS_I)
    host_fail(l, "still held after a GPU write");
endtask

task automatic t_dr5_dir_set_pair();
  wait_ready();
  host_dir_evicts_exp = 0;
  for (int round = 0; round < 3; round++) begin
    dir_pair(100 + round, 0, round);
    dir_pair(200 + round, DIR_WAYS - 1, round);
    dir_pair(300 + round, DIR_WAYS, round);
  end
  host_final_check();
  host_stats();
endtask

// The counterexample case of the pipeline model (host protocol rule 8)
task automatic t_host_directory_set_race();
  int dset = 400;
  bit [40:0] a = hline(dset, 10);
  bit [40:0] b = hline(dset, 11);
  bit shared;
  longint t0;
  host_case_file("host_directory_set_race", 6);
  wait_ready();
  host_dir_evicts_exp = 1;
  for (int k = 0; k < DIR_WAYS - 1; k++) host_cmd(HCMD_RS, hline(dset, k));
  host_quiesce();
  host_req_gap_max = 0;
  host_cmd(HCMD_RS, a);
  host_cmd(HCMD_RS, b);
  host_quiesce();
  host_req_gap_max = 3;
  if (host_line(a).state != HS_S || host_line(b).state != HS_S) sb_fail("A and B not both granted");
  t0 = cycle;
  void'(gpu_write(0, a, 1'b1, '1, 3'(0)));
  void'(gpu_write(1, b, 1'b0, '1, 3'(0)));
  drain();
  host_quiesce();
  if (host_recalls_since(a, t0, shared) != 1 || host_recalls_since(b, t0, shared) != 1)
    sb_fail("a GPU write to A or B was not preceded by a recall");
  host_final_check();
  host_stats();
endtask

// Host protocol rule 6: a request for the victim of a directory eviction waits for its recall
task automatic t_host_request_under_recall();
  int dset = 500;
  bit [40:0] a;
  bit [40:0] b = hline(dset, 12);
  bit [40:0] victim;
  longint t0;
  host_case_file("host_request_under_recall", 7);
  wait_ready();

  // B evicts A, and A coming back finds the set full again
  host_dir_evicts_exp = 2;
  for (int k = 0; k < DIR_WAYS; k++) host_cmd(HCMD_RS, hline(dset, k));
  host_quiesce();

  // B needs an entry: the set is full, so the slice recalls a victim, which is A
  host_hold_recalls = 1;
  host_cmd(HCMD_RS, b);
  while (!(ho_rcl_valid && dir_set_of(ho_rcl_addr[47:7]) == dset)) @(posedge clk);
  a = ho_rcl_addr[47:7];
  if (ho_rcl_op != HRCL_TO_INVALID) host_fail(a, "directory eviction recall is not to invalid");
  $display("directory eviction picked line %h", a);

  // CleanEvict of A ahead of the answer, then a new request for A
  host_cmd(HCMD_EVICT, a);
  while (host_cmd_q.size() > 0 || host_line(a).evicting || host_wb_out.size() > 0) @(posedge clk);
  t0 = cycle;
  host_cmd(HCMD_RS, a);
  wait_cycles(1000);
  if (host_first_grant(a, t0) >= 0) host_fail(a, "granted while its recall is outstanding");
  if (host_line(b).state != HS_I) host_fail(b, "granted before the victim's recall was answered");
  host_hold_recalls = 0;
  host_quiesce();
  if (host_line(a).state != HS_S || host_line(b).state != HS_S) sb_fail("A and B not both granted");
  host_final_check();
  host_stats();
endtask

// A recall crossing a DirtyEvict in both orders
task automatic t_host_recall_cross_evict();
  wait_ready();
  host_dir_evicts_exp = 0;
  for (int round = 0; round < 8; round++) begin
    bit [40:0] a = hline(600 + round, 0);
    dsy_req wr, rd;
    host_cmd(HCMD_RU, a);
    host_cmd(HCMD_STORE, a);
    host_quiesce();
    if (round % 2 == 0) begin
      // Recall offered first, evict sent while it waits
      host_hold_recalls = 1;
      wr = gpu_write(round % NUM_PORTS, a, round[1], {rand_mask32(), rand_mask32()}, 3'(0));
      wait_recall_offered(a);
      host_cmd(HCMD_EVICT, a);
      while (host_wb_out.size() > 0 || host_cmd_q.size() > 0) @(posedge clk);
      wait_cycles($urandom % 20);
      host_hold_recalls = 0;
    end else begin
      // Evict first, the write right behind it
      host_cmd(HCMD_EVICT, a);
      while (host_cmd_q.size() > 0) @(posedge clk);
      wait_cycles($urandom % 6);
      wr = gpu_write(round % NUM_PORTS, a, round[1], {rand_mask32(), rand_mask32()}, 3'(0));
    end
    wait_closed(wr);
    rd = gpu_read((round + 1) % NUM_PORTS, a, 1'b0, 1'b1, 3'(0));
    void'(gpu_read((round + 1) % NUM_PORTS, a, 1'b1, 1'b0, 3'(0)));
    drain();
    host_quiesce();
  end
  host_final_check();
  host_stats();
endtask

// A full directory set: every new request evicts an entry with its recall
task automatic t_host_dir_evict();
  int dset = 700;
  wait_ready();
  for (int k = 0; k < DIR_WAYS; k++) begin
    host_cmd(HCMD_RU, hline(dset, k));
    host_cmd(HCMD_STORE, hline(dset, k));
  end
  host_quiesce();
  host_dir_evicts_exp = 2 * DIR_WAYS;
  for (int n = 0; n < 2 * DIR_WAYS; n++) begin
    bit [40:0] line = hline(dset, DIR_WAYS + n);
    int recalls0 = st_host_recall;
    int held = 0;
    longint t0 = cycle;
    longint tg;
    host_cmd((n % 3 == 0) ? HCMD_RS : HCMD_RU, line);
    host_quiesce();
    tg = host_first_grant(line, t0);
    if (st_host_recall - recalls0 != 1)
      sb_fail($sformatf("request into a full directory set made %0d recalls, expected one",
                        st_host_recall - recalls0));
    if (host_rcl_log_cycle[$] > tg || dir_set_of(host_rcl_log_line[$]) != dset ||
        host_rcl_log_shared[$])
      sb_fail("the directory eviction's recall is not a recall to invalid of the set before the grant");
    foreach (host_lines[l]) if (dir_set_of(l) == dset && host_lines[l].state != HS_I) held++;
    if (held != DIR_WAYS) sb_fail($sformatf("%0d lines of the set held, expected %0d", held, DIR_WAYS));
    if (n % 2 == 0 && host_line(line).state == HS_E) host_cmd(HCMD_STORE, line);

    // The victim's data must be in the slice: read it at sys scope
    void'(gpu_read(n % NUM_PORTS, host_rcl_log_line[$], 1'b0, 1'b1, 3'(0)));
    void'(gpu_read(n % NUM_PORTS, host_rcl_log_line[$], 1'b1, 1'b1, 3'(0)));
    drain();
  end
  host_final_check();
  host_stats();
endtask

// sys-scope and gpu-scope reads of an exclusive line, also from the AXI ports
task automatic t_host_sys_read();
  wait_ready();
  host_dir_evicts_exp = 0;
  for (int round = 0; round < 6; round++) begin
    bit [40:0] a = hline(800 + round, 0);
    bit shared;
    longint t0;
    dsy_req r;
    host_cmd(HCMD_RU, a);
    if (round % 3 != 2) host_cmd(HCMD_STORE, a);
    host_quiesce();
    t0 = cycle;
    void'(gpu_read(round % NUM_PORTS, a, 1'b0, 1'b0, 3'(round % NUM_PARTS)));
    void'(gpu_read(round % NUM_PORTS, a, 1'b1, 1'b0, 3'(round % NUM_PARTS)));
    drain();
    if (host_recalls_since(a, t0, shared) != 0) sb_fail("gpu-scope read recalled an exclusive line");
    if (round % 2 == 0) r = gpu_read((round + 1) % NUM_PORTS, a, round[1], 1'b1, 3'(0));
    else begin
      r = axi_burst(AXI_CE + round % 2, 1'b0, 8'(round), {a, 7'b0}, 3, 3'(0));
      r.user[3] = 1'b1;
      axi_rd_q[round % 2].push_back(r);
    end
    drain();
    if (host_recalls_since(a, t0, shared) != 1 || !shared)
      sb_fail("sys-scope read of an exclusive line did not recall it to shared");
    void'(gpu_read(round % NUM_PORTS, a, 1'b0, 1'b1, 3'(0)));
    drain();
    if (host_recalls_since(a, t0, shared) != 1) sb_fail("sys-scope read of a shared line recalled it");

    // Upgrade, store again, read at both scopes
    host_cmd(HCMD_RU, a);
    host_cmd(HCMD_STORE, a);
    host_quiesce();
    void'(gpu_read(round % NUM_PORTS, a, 1'b1, 1'b0, 3'(0)));
    void'(gpu_read(round % NUM_PORTS, a, 1'b1, 1'b1, 3'(0)));
    drain();
  end
  host_final_check();
  host_stats();
endtask

// A write and an atomic to a shared line
task automatic t_host_write_shared();
  wait_ready();
  host_dir_evicts_exp = 0;
  for (int round = 0; round < 6; round++) begin
    bit [40:0] a = hline(900 + round, 0);
    bit shared;
    longint t0;
    host_cmd(HCMD_RS, a);
    host_quiesce();
    t0 = cycle;
    if (round % 2) void'(gpu_atomic(round % NUM_PORTS, a, 3'(0)));
    void'(gpu_write(round % NUM_PORTS, a, round[1], {rand_mask32(), rand_mask32()}, 3'(0)));
    drain();
    if (host_recalls_since(a, t0, shared) != 1 || shared || host_line(a).state != HS_I)
      sb_fail("a write to a shared line did not recall it to invalid");

    // The next grant carries the write
    host_cmd(round % 3 ? HCMD_RU : HCMD_RS, a);
    host_quiesce();
  end
  host_final_check();
  host_stats();
endtask

// R2-5: sys-scope reads parked on a slow host do not slow the partition's hits
task automatic t_r2_5_recall_pool();
  localparam int N = 16;
  int part = (NUM_PARTS > 1) ? 1 : 0;
  longint base_worst = 0;
  longint worst = 0;
  longint sum = 0;
  dsy_req parked[$];
  wait_ready();
  for (int i = 0; i < N; i++) begin
    host_cmd(HCMD_RU, hline(1000 + i, 0));
    host_cmd(HCMD_STORE, hline(1000 + i, 0));
  end
  for (int i = 0; i < 8; i++) void'(gpu_write(0, hline(1100 + i, 0), 1'b0, '1, 3'(part)));
  host_quiesce();
  drain();

  // Unloaded hit latency of the partition
  for (int i = 0; i < 8; i++) begin
    dsy_req r = gpu_read(0, hline(1100 + i, 0), 1'b0, 1'b0, 3'(part));
    longint lat;
    wait_closed(r);
    lat = r.t_first_rsp - r.t_accept + 1;
    if (lat > base_worst) base_worst = lat;
  end

  // Park N sys-scope reads on recalls that the host answers after 5,000 cycles
  host_recall_delay = 5000;
  for (int i = 0; i < N; i++)
    parked.push_back(gpu_read(1 + i % (NUM_PORTS - 1), hline(1000 + i, 0), 1'b0, 1'b1, 3'(part)));
  while (st_host_recall < N) begin
    @(posedge clk);
    if (parked[0].closed) sb_fail("a parked sys-scope read finished before its recall");
  end
  wait_cycles(50);

  // gpu-scope hits of the same partition, one at a time
  for (int i = 0; i < 16; i++) begin
    dsy_req r = gpu_read(0, hline(1100 + i % 8, 0), 1'b0, 1'b0, 3'(part));
    longint lat;
    wait_closed(r);
    lat = r.t_first_rsp - r.t_accept + 1;
    sum += lat;
    if (lat > worst) worst = lat;
  end
  foreach (parked[i]) if (parked[i].closed) sb_fail("a parked read finished before the host answered");
  $display("R2-5: hit latency unloaded worst %0d; with %0d sys-scope reads parked: mean %0.2f worst %0d",
           base_worst, N, real'(sum) / 16.0, worst);
  if (worst > base_worst)
    sb_fail($sformatf("hits waited behind parked recalls: worst %0d cycles against %0d unloaded",
                      worst, base_worst));
  drain();
  host_recall_delay = 0;
  host_final_check();
  host_stats();
endtask

// A host that stops taking grants stops only its own requests
task automatic t_host_grant_stall();
  bit [40:0] shared_line = hline(1500, 0);
  bit [40:0] held_line = hline(1501, 0);
  bit [40:0] stalled[$];
  dsy_req others[$];
  dsy_req wr, rd;
  longint base_worst = 0;
  longint worst = 0;
  int owed;
  wait_ready();
  host_dir_evicts_exp = 0;

  // Host copies and GPU lines to hit
  host_cmd(HCMD_RS, shared_line);
  host_cmd(HCMD_RU, held_line);
  host_cmd(HCMD_STORE, held_line);
  for (int i = 0; i < 8; i++) begin
    void'(gpu_write(i % NUM_PORTS, hline(1600 + i, 0), 1'b0, '1, 3'(0)));
    void'(gpu_write(i % NUM_PORTS, hline(1600 + i, 0), 1'b1, '1, 3'(0)));
  end
  host_quiesce();
  drain();
  for (int i = 0; i < 8; i++) begin
    dsy_req r = gpu_read(0, hline(1600 + i, 0), 1'b0, 1'b0, 3'(0));
    longint lat;
    wait_closed(r);
    lat = r.t_first_rsp - r.t_accept + 1;
    if (lat > base_worst) base_worst = lat;
  end

  // Requests pile up behind the held grant channel
  host_hold_grants = 1;
  for (int i = 0; i < 12; i++) begin
    stalled.push_back(hline(1700 + i, 0));
    host_cmd((i % 2) ? HCMD_RU : HCMD_RS, stalled[i]);
  end
  while (!ho_gnt_valid) @(posedge clk);
  wait_cycles(500);
  owed = 0;
  foreach (host_grant_exp[l]) owed += host_grant_exp[l].size();
  $display("grant channel held: %0d grants decided and not delivered, %0d requests waiting", owed,
           host_pending_count - owed);
  if (owed > 4) sb_fail($sformatf("%0d grants decided with 4 grant buffers", owed));

  // Hits of partition 0, one at a time
  for (int i = 0; i < 16; i++) begin
    dsy_req r = gpu_read(0, hline(1600 + i % 8, 0), i[0], i[1], 3'(0));
    longint lat;
    wait_closed(r, 2000);
    lat = r.t_first_rsp - r.t_accept + 1;
    if (lat > worst) worst = lat;
  end
  $display("hit latency with the grant channel held: worst %0d, unloaded worst %0d", worst, base_worst);
  if (worst > base_worst)
    sb_fail($sformatf("hits slowed by a held grant channel: worst %0d against %0d unloaded", worst,
                      base_worst));

  // Misses, writes and atomics of every partition to lines the host does not hold
  for (int i = 0; i < 32; i++) begin
    int port = i % NUM_PORTS;
    bit [2:0] part = 3'(i % NUM_PARTS);
    case (i % 3)
      0: others.push_back(gpu_read(port, hline(1800 + i, 0), i[3], i[2], part));
      1: others.push_back(gpu_write(port, hline(1800 + i, 0), i[3], {rand_mask32(), rand_mask32()}, part));
      default: others.push_back(gpu_atomic(port, hline(1800 + i, 0), part));
    endcase
  end

  // Recalls and evicts go on without the grant channel
  wr = gpu_write(1 % NUM_PORTS, shared_line, 1'b0, {rand_mask32(), rand_mask32()}, 3'(0));
  rd = gpu_read(2 % NUM_PORTS, held_line, 1'b1, 1'b1, 3'(0));
  foreach (others[i]) wait_closed(others[i], 5000);
  wait_closed(wr, 5000);
  wait_closed(rd, 5000);
  if (host_line(shared_line).state != HS_I || host_line(held_line).state != HS_S)
    sb_fail("recalls did not complete while the grant channel was held");
  host_cmd(HCMD_EVICT, held_line);
  begin
    longint t0 = cycle;
    while (host_cmd_q.size() > 0 || host_wb_out.size() > 0 || host_compl_q.size() > 0) begin
      @(posedge clk);
      if (cycle - t0 > 5000) host_fail(held_line, "evict did not commit while the grant channel was held");
    end
  end
  foreach (stalled[i])
  if (host_line(stalled[i]).state != HS_I) host_fail(stalled[i], "granted through a held channel");

  // Release the channel and let every request finish
  host_hold_grants = 0;
  host_quiesce();
  foreach (stalled[i]) begin
    host_state_e want = (i % 2) ? HS_E : HS_S;
    if (host_line(stalled[i]).state != want) host_fail(stalled[i], "request not granted after the stall");
  end
  drain();
  host_final_check();
  host_stats();
endtask

// Reset with the host agent holding transactions, then a host request in the first ready cycle
task automatic t_host_reset();
  wait_ready();
  host_pool.delete();
  for (int i = 0; i < 48; i++) host_pool.push_back(hline(1200 + i % 12, i / 12));
  for (int round = 0; round < 3; round++) begin
    bit [40:0] first_line = hline(1300 + round, 0);
    bit [40:0] held_before[$];
    longint ready_at;
    longint walk = (SETS * NUM_WAYS > DIR_SETS) ? SETS * NUM_WAYS : DIR_SETS;
    host_recall_delay = (round == 1) ? 3000 : 0;
    host_op_pct = 30;
    host_active = 1;
    for (int n = 0; n < 30; n++)
    for (int p = 0; p < NUM_PORTS; p++) begin
      bit [40:0] l = host_pool[$urandom % host_pool.size()];
      if ($urandom % 2) void'(gpu_read(p, l, $urandom % 2, $urandom % 2, rand_part()));
      else void'(gpu_write(p, l, $urandom % 2, {rand_mask32(), rand_mask32()}, rand_part()));
    end
    wait_cycles(800 + $urandom % 800);
    foreach (host_lines[l]) if (host_lines[l].state != HS_I) held_before.push_back(l);
    $display("reset at cycle %0d: host holds %0d lines, %0d requests and %0d messages in flight",
             cycle, held_before.size(), host_pending_count, host_wb_out.size() + host_compl_q.size());
    host_active = 0;
    clear_stimulus();
    rst_n <= 1'b0;
    in_reset = 1'b1;
    wait_cycles(3);
    sb_reset();
    host_recall_delay = 0;
    host_cmd(HCMD_RU, first_line);
    void'(gpu_read(0, hline(1200, 0), 1'b0, 1'b1, 3'(0)));
    @(negedge clk);
    rst_n <= 1'b1;
    reset_cycle = cycle;
    @(posedge clk);
    in_reset = 1'b0;
    last_progress = cycle;
    host_last_progress = cycle;

    // The request is offered from the first cycle and must go in the first ready cycle
    while (ho_req_ready !== 1'b1) begin
      if (host_req_out.size() == 0 && host_cmd_q.size() == 0)
        sb_fail("host request taken before the ready rose");
      @(posedge clk);
      if (cycle - reset_cycle > walk + 24) sb_fail("host request channel not ready after the walk");
    end
    ready_at = cycle;
    @(negedge clk);
    if (host_req_out.size() != 0) sb_fail("host request not taken in the first ready cycle");
    $display("host request channel ready %0d cycles after reset, request taken in that cycle",
             ready_at - reset_cycle);
    if (ready_at - reset_cycle < walk) sb_fail("host request channel ready before the walk ended");
    wait_ready();
    drain();
    host_quiesce();
    if (host_line(first_line).state != HS_E) sb_fail("first request after reset not granted");

    // The slice forgot every line held before the reset, and so did the agent
    begin
      longint t0 = cycle;
      bit shared;
      foreach (held_before[i]) if (held_before[i] != first_line)
        void'(gpu_write(i % NUM_PORTS, held_before[i], 1'b0, {32'h0, rand_mask32()}, 3'(0)));
      drain();
      foreach (held_before[i])
      if (held_before[i] != first_line && host_recalls_since(held_before[i], t0, shared) != 0)
        host_fail(held_before[i], "recalled after reset although the directory was cleared");
    end
  end
  host_final_check();
  host_stats();
endtask

// Host agent on lines shared with GPU traffic of both scopes
task automatic t_host_random(int per_port);
  int nlines = 96;
  if (!$test$plusargs("rsp_ready_pct="))
    for (int i = 0; i < NUM_PORTS; i++) cp_rsp_ready_pct[i] = 60 + $urandom % 41;
  mem_b_delay_max = 40;
  wait_ready();

  // Pool: GPU lines of the first sets, plus lines crowding a few directory sets
  host_pool.delete();
  for (int li = 0; li < nlines; li += 2) host_pool.push_back(line_addr(40 + li / SETS, li % SETS) >> 7);
  for (int k = 0; k < 12; k++)
  for (int s = 0; s < 3; s++) host_pool.push_back(hline(dir_set_of(line_addr(40, s) >> 7), k));
  host_op_pct = 20;
  host_active = 1;

  // Second half with slow recall answers
  for (int phase = 0; phase < 2; phase++) begin
    host_recall_delay = phase ? 400 : 0;
    for (int n = 0; n < per_port / 2; n++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if ($urandom % 4 == 0) begin
          bit [40:0] l = host_pool[$urandom%host_pool.size()];
          if ($urandom % 2) void'(gpu_read(p, l, $urandom % 2, $urandom % 2, rand_part()));
          else void'(gpu_write(p, l, $urandom % 2, {rand_mask32(), rand_mask32()}, rand_part()));
        end else begin
          rand_client(p, 40, nlines, 40, rand_part());
          last_req.scope = $urandom % 3 == 0;
        end
      end
      if (n % 10 == 0) begin
        int port = $urandom % 2;
        dsy_req r = axi_burst(port, $urandom % 2, 8'($urandom % 4), line_addr(40, $urandom % 64),
                              $urandom % 8, rand_part());
        r.user[3] = $urandom % 2;
        if (r.kind == KIND_AXI_WR) axi_wr_q[port].push_back(r);
        else axi_rd_q[port].push_back(r);
      end
    end
    drain();
  end
  drain();
  host_recall_delay = 0;
  host_final_check();
  flush_and_compare(0, nlines < SETS ? nlines : SETS, 500);
  host_stats();
endtask

// Directory RAM access for error injection; generate blocks need constant indices
function automatic bit [35:0] dir_entry(int way, int set);
  case (way)
    0: return u_dut.u_hod.u_dir.g_way[0].u_ram.mem[set];
    1: return u_dut.u_hod.u_dir.g_way[1].u_ram.mem[set];
    2: return u_dut.u_hod.u_dir.g_way[2].u_ram.mem[set];
    3: return u_dut.u_hod.u_dir.g_way[3].u_ram.mem[set];
    4: return u_dut.u_hod.u_dir.g_way[4].u_ram.mem[set];
    5: return u_dut.u_hod.u_dir.g_way[5].u_ram.mem[set];
    6: return u_dut.u_hod.u_dir.g_way[6].u_ram.mem[set];
    default: return u_dut.u_hod.u_dir.g_way[7].u_ram.mem[set];
  endcase
endfunction

function automatic void dir_flip(int way, int set, int bit_index);
  dsy_fcov_pkg::dir_flipped_sets[set] = 1'b1;
  case (way)
    0: u_dut.u_hod.u_dir.g_way[0].u_ram.mem[set][bit_index] ^= 1'b1;
    1: u_dut.u_hod.u_dir.g_way[1].u_ram.mem[set][bit_index] ^= 1'b1;
    2: u_dut.u_hod.u_dir.g_way[2].u_ram.mem[set][bit_index] ^= 1'b1;
    3: u_dut.u_hod.u_dir.g_way[3].u_ram.mem[set][bit_index] ^= 1'b1;
    4: u_dut.u_hod.u_dir.g_way[4].u_ram.mem[set][bit_index] ^= 1'b1;
    5: u_dut.u_hod.u_dir.g_way[5].u_ram.mem[set][bit_index] ^= 1'b1;
    6: u_dut.u_hod.u_dir.g_way[6].u_ram.mem[set][bit_index] ^= 1'b1;
    default: u_dut.u_hod.u_dir.g_way[7].u_ram.mem[set][bit_index] ^= 1'b1;
  endcase
endfunction

// DR-13: a parity error in the entry of a held line, met by a GPU write or a sys-scope read
task automatic t_dr13_dir_parity();
  localparam bit [11:0] REG_ERR_ADDR_LO = 12'h040;
  localparam bit [11:0] REG_ERR_ADDR_HI = 12'h044;
  int flip_bits[4] = '{35, 3, 30, 32};
  wait_ready();
  reg_write(REG_ERR_CTRL, 32'h1);
  for (int round = 0; round < 8; round++) begin
    bit [40:0] a = hline(1400 + round, 0);
    int set = dir_set_of(a);
    int way = -1;
    bit shared;
    bit [31:0] uncorr0, uncorr, info, addr_lo, addr_hi, irq_status;
    longint t0;
    dsy_req r;
    host_cmd(round % 2 ? HCMD_RS : HCMD_RU, a);
    if (round % 2 == 0) host_cmd(HCMD_STORE, a);
    host_quiesce();
    for (int w = 0; w < DIR_WAYS; w++) begin
      bit [35:0] e = dir_entry(w, set);
      if (e[31:30] != 0 && e[29:0] == a[40:11]) way = w;
    end
    if (way < 0) host_fail(a, "no directory entry holds the line the host was granted");
    reg_read(REG_ERR_UNCORR, uncorr0);
    dir_flip(way, set, flip_bits[round%4]);
    $display("DR-13 round %0d: flipped bit %0d of directory set %0d way %0d (line %h, host %s)",
             round, flip_bits[round%4], set, way, a, host_line(a).state.name());

    // A write always recalls, a sys-scope read only because the entry is lost
    t0 = cycle;
    if (round % 4 == 2 && host_line(a).state == HS_E) r = gpu_read(round % NUM_PORTS, a, 1'b0, 1'b1, 3'(0));
    else r = gpu_write(round % NUM_PORTS, a, round[0], {rand_mask32(), rand_mask32()}, 3'(0));
    drain();
    host_quiesce();
    if (host_recalls_since(a, t0, shared) != 1 || shared || host_line(a).state != HS_I)
      host_fail(a, "the line of the bad directory entry was not recalled to invalid");

    // Error log and interrupt
    reg_read(REG_ERR_UNCORR, uncorr);
    reg_read(REG_ERR_INFO, info);
    reg_read(REG_ERR_ADDR_LO, addr_lo);
    reg_read(REG_ERR_ADDR_HI, addr_hi);
    reg_read(REG_IRQ_STATUS, irq_status);
    $display("  error log: uncorrectable %0d, info %h, address %h, irq status %h, irq %b", uncorr,
             info, {addr_hi[15:0], addr_lo}, irq_status, irq);
    if (uncorr != uncorr0 + 1) sb_fail("directory parity error not counted once as uncorrectable");
    if (!info[31] || !info[16] || info[10:8] != 3'd3)
      sb_fail("last error is not an uncorrectable directory error");
    if ({addr_hi[15:0], addr_lo} >> 7 != 48'(a))
      sb_fail("logged address is not the line of the operation");
    if (!irq_status[0] || irq !== 1'b1) sb_fail("no uncorrectable-error interrupt");
    reg_write(REG_IRQ_STATUS, 32'h1);
    reg_write(REG_ERR_CTRL, 32'h1);
    @(posedge clk);
    if (irq !== 1'b0) sb_fail("interrupt still raised after its status was cleared");

    // The line works normally afterwards
    host_cmd(HCMD_RU, a);
    host_quiesce();
  end
  host_final_check();
  host_stats();
endtask

// A directory parity error in the entry of a line whose recall is outstanding.
// The older recall stands: no second recall of the line, the error is logged
// once, and the operation waits for the older recall's answer. In the third
// variant a write to another line of the set meets the bad entry first.
task automatic t_host_parity_recall_open();
  localparam bit [11:0] REG_ERR_ADDR_LO = 12'h040;
  localparam bit [11:0] REG_ERR_ADDR_HI = 12'h044;
  int flip_bits[5] = '{33, 3, 30, 35, 32};
  wait_ready();
  host_dir_evicts_exp = 0;
  reg_write(REG_ERR_CTRL, 32'h1);
  for (int round = 0; round < 6; round++) begin
    int variant = round % 3;
    int dset = 1460 + round;
    bit [40:0] a = hline(dset, 0);
    bit [40:0] n = hline(dset, 1);
    bit [40:0] m = hline(dset, 2);
    bit [40:0] logged = (variant == 2) ? m : a;
    int way = -1;
    int recalls_a, recalls_m;
    bit shared, shared_a, shared_m;
    bit [31:0] uncorr0, uncorr, info, addr_lo, addr_hi, irq_status;
    longint t0;
    dsy_req first, meet;

    // The host holds a exclusive and n shared
    host_cmd(HCMD_RU, a);
    if (round % 2 == 0) host_cmd(HCMD_STORE, a);
    host_cmd(HCMD_RS, n);
    host_quiesce();
    reg_read(REG_ERR_UNCORR, uncorr0);

    // The evict of n waits in the channel ahead of the answer, which the host delays
    host_hold_wb = 1'b1;
    host_cmd(HCMD_EVICT, n);
    while (host_cmd_q.size() > 0) @(posedge clk);
    host_recall_delay = 3000;
    t0 = cycle;
    if (variant == 1) first = gpu_read(round % NUM_PORTS, a, round[1], 1'b1, 3'(0));
    else first = gpu_write(round % NUM_PORTS, a, round[1], {rand_mask32(), rand_mask32()}, 3'(0));
    while (host_line(a).answers_open == 0) begin
      @(posedge clk);
      if (cycle - t0 > 5000) host_fail(a, "recall not taken");
    end
    wait_cycles(100);

    // Flip a bit of a's entry while its only operation is parked
    for (int w = 0; w < DIR_WAYS; w++) begin
      bit [35:0] e = dir_entry(w, dset);
      if ((e[31:30] != 0 || e[33]) && e[29:0] == a[40:11]) way = w;
    end
    if (way < 0) host_fail(a, "no directory entry holds the line with the recall");
    dir_flip(way, dset, flip_bits[round%5]);
    $display("parity round %0d: flipped bit %0d of directory set %0d way %0d, recall of %h outstanding",
             round, flip_bits[round%5], dset, way, a);

    // The evict of n wakes the parked operation, or a write to m meets the entry first
    if (variant == 2) begin
      meet = gpu_write((round + 1) % NUM_PORTS, m, 1'b0, {rand_mask32(), rand_mask32()}, 3'(0));
      wait_cycles(200);
    end
    host_hold_wb = 1'b0;
    wait_closed(first, 20000);
    if (variant == 2) wait_closed(meet, 20000);
    drain();
    host_quiesce();
    host_recall_delay = 0;

    // One recall of a, and one error recall of m in the third variant
    recalls_a = host_recalls_since(a, t0, shared_a);
    recalls_m = host_recalls_since(m, t0, shared_m);
    if (recalls_a != 1)
      host_fail(a, $sformatf("%0d recalls of the line, expected the outstanding one only", recalls_a));
    if (shared_a != (variant == 1)) host_fail(a, "the recall changed kind");
    if (recalls_m != ((variant == 2) ? 1 : 0) || (recalls_m == 1 && shared_m))
      host_fail(m, $sformatf("%0d recalls of the line that met the bad entry", recalls_m));
    if (host_line(a).state != ((variant == 1) ? HS_S : HS_I))
      host_fail(a, "host state after the older recall's answer");

    // Logged once as uncorrectable from DIR, with the meeting operation's line
    reg_read(REG_ERR_UNCORR, uncorr);
    reg_read(REG_ERR_INFO, info);
    reg_read(REG_ERR_ADDR_LO, addr_lo);
    reg_read(REG_ERR_ADDR_HI, addr_hi);
    reg_read(REG_IRQ_STATUS, irq_status);
    $display("  error log: uncorrectable %0d, info %h, address %h, irq status %h", uncorr, info,
             {addr_hi[15:0], addr_lo}, irq_status);
    if (uncorr != uncorr0 + 1) sb_fail("directory parity error not counted once as uncorrectable");
    if (!info[31] || !info[16] || info[10:8] != 3'd3)
      sb_fail("last error is not an uncorrectable directory error");
    if ({addr_hi[15:0], addr_lo} >> 7 != 48'(logged))
      sb_fail("logged address is not the line of the operation that met the entry");
    if (!irq_status[0] || irq !== 1'b1) sb_fail("no uncorrectable-error interrupt");
    reg_write(REG_IRQ_STATUS, 32'h1);
    reg_write(REG_ERR_CTRL, 32'h1);

    // After a RecallToShared the directory holds a shared, so a write recalls it
    if (variant == 1) begin
      t0 = cycle;
      void'(gpu_write(round % NUM_PORTS, a, 1'b0, {rand_mask32(), rand_mask32()}, 3'(0)));
      drain();
      host_quiesce();
      if (host_recalls_since(a, t0, shared) != 1 || shared || host_line(a).state != HS_I)
        host_fail(a, "a write after the answer did not recall the shared line to invalid");
    end

    // Every line of the set works normally afterwards
    host_cmd(HCMD_RU, a);
    host_cmd(HCMD_RS, m);
    host_quiesce();
  end
  host_final_check();
  host_stats();
endtask

`DSY_TEST("host_parity_recall_open", t_host_parity_recall_open())

`include "tests_host_maint.svh"
