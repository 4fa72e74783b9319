// Woken way waiters in sets that a maintenance walk holds, included in dsy_top_tests.svh

localparam int R8_LINES_PER_SET = 14;
localparam int R8_QUEUED = 4;
localparam longint R8_TRAFFIC_MIN = 8000;
localparam int R8_INTERVAL = 16;

// The test's own allowances, because the specification gives no figure for a
// request that waits behind held sets and a full ordering queue, or for a walk
// under such traffic
localparam longint R8_ANSWER_MAX = 20000;
localparam longint R8_WALK_MAX = 100000;

// A pass of a hot set counts as reached when its step held the set with this
// many WAY waiters of the set parked, and its holds spanned at least the queue
// checker's limit for a woken way waiter
localparam int R8_WAITERS_MIN = 3;
localparam longint R8_SPAN_MIN = 64;

bit r8_on;
bit r8_walking;
int r8_commands;
longint r8_accepts[$];
int r8_sets[2];
bit [47:0] r8_lines[$];
dsy_req r8_reqs[$];
longint r8_oldest_seen;
longint r8_traffic_start;

// Reach, read from the commit stream. A line whose last client record is a WAY
// send-back has a waiter parked on a way, since only the oldest operation of a
// line is issued. A set step takes the hold on its set at its second NONE
// send-back in a pass and before its issue after a WAY send-back (interface
// specification, Held sets). The engine works on several sets at once, so a
// pass of a set is every step record of that set under one command, and we
// take its held span from the first such send-back to the last record.
int r8_scanned;
int r8_record_cmd;
bit r8_way_parked[bit [40:0]];
int r8_way_records;
int r8_pass_cmd[2];
int r8_pass_nones[2];
bit r8_pass_held[2];
int r8_pass_waiters[2];
longint r8_span_start[2];
longint r8_span_last[2];
int r8_held_passes;
int r8_passes_reached;
int r8_most_waiters;
longint r8_longest_span;

function automatic int r8_set_of(bit [40:0] line);
  return int'(line % 41'(SETS));
endfunction

function automatic int r8_hot_index(int set);
  if (set == r8_sets[0]) return 0;
  if (set == r8_sets[1]) return 1;
  return -1;
endfunction

function automatic int r8_parked_in(int set);
  int n = 0;
  foreach (r8_way_parked[l]) if (r8_way_parked[l] && r8_set_of(l) == set) n++;
  return n;
endfunction

function automatic void r8_pass_end(int h);
  if (r8_pass_held[h]) begin
    longint span = r8_span_last[h] - r8_span_start[h];
    r8_held_passes++;
    if (r8_pass_waiters[h] >= R8_WAITERS_MIN) begin
      if (span >= R8_SPAN_MIN) r8_passes_reached++;
      if (span > r8_longest_span) r8_longest_span = span;
    end
  end
  r8_pass_nones[h] = 0;
  r8_pass_held[h] = 1'b0;
  r8_pass_waiters[h] = 0;
endfunction

function automatic void r8_scan();
  while (r8_scanned < cs_log.size()) begin
    cs_rec_t rec = cs_log[r8_scanned];
    int set = r8_set_of(rec.line);
    int h = r8_hot_index(set);
    r8_scanned++;
    while (r8_record_cmd < r8_accepts.size() && r8_accepts[r8_record_cmd] <= rec.cyc)
    r8_record_cmd++;
    if (h < 0) continue;

    // Way waiters of the hot sets
    if (int'(rec.src) < NUM_PORTS) begin
      bit way = rec.sb_valid && rec.sb_reason == WAIT_WAY;
      r8_way_parked[rec.line] = way;
      if (way) r8_way_records++;
    end
    if (rec.src != 4'(SRC_MAINT_TB)) continue;

    // Steps of the hot sets
    if (r8_record_cmd != r8_pass_cmd[h]) begin
      r8_pass_end(h);
      r8_pass_cmd[h] = r8_record_cmd;
    end
    r8_span_last[h] = rec.cyc;
    if (rec.sb_valid && rec.sb_reason == WAIT_NONE) r8_pass_nones[h]++;
    if (rec.sb_valid && (rec.sb_reason == WAIT_WAY || rec.sb_reason == WAIT_NONE && r8_pass_nones[h] >= 2)) begin
      int waiters = r8_parked_in(set);
      if (!r8_pass_held[h]) r8_span_start[h] = rec.cyc;
      r8_pass_held[h] = 1'b1;
      if (waiters > r8_pass_waiters[h]) r8_pass_waiters[h] = waiters;
      if (waiters > r8_most_waiters) r8_most_waiters = waiters;
    end
  end
endfunction

// Every accepted request is answered within the allowance
function automatic void r8_check_answers();
  for (int i = r8_reqs.size() - 1; i >= 0; i--) begin
    dsy_req r = r8_reqs[i];
    if (r.closed) begin
      r8_reqs.delete(i);
      continue;
    end
    if (r.t_accept == 0) continue;
    if (cycle - r.t_accept > r8_oldest_seen) r8_oldest_seen = cycle - r.t_accept;
    if (cycle - r.t_accept > R8_ANSWER_MAX)
      sb_fail($sformatf(
              "port %0d request to %h accepted at cycle %0d not answered after %0d cycles",
              r.src,
              r.addr,
              r.t_accept,
              R8_ANSWER_MAX
              ));
  end
endfunction

// Reads and writes of random halves and sectors of the hot lines
task automatic r8_feed(int port);
  fork
    while (r8_on) begin
      while (cp_req_q[port].size() < R8_QUEUED) begin
        bit [47:0] a = r8_lines[$urandom%r8_lines.size()];
        bit size = 1'($urandom % 2);
        a[6] = 1'($urandom % 2);
        if (!size) a[5] = 1'($urandom % 2);
        if ($urandom % 2) cp_write(port, a, size, {rand_mask32(), rand_mask32()}, 3'd0);
        else
          cp_read(port, a, size, size ? {rand_mask32(), rand_mask32()} : {32'b0, rand_mask32()},
                  3'd0);
        r8_reqs.push_back(last_req);
      end
      @(posedge clk);
    end
  join_none
endtask

// Whole-cache commands back to back while the traffic runs
task automatic r8_walks(int kind);
  r8_walking = 1'b1;
  fork
    begin
      while (r8_on) begin
        mnt_command(kind, MNT_ALL);
        r8_accepts.push_back(mnt_accept);
        mnt_wait();
        r8_commands++;
      end
      r8_walking = 1'b0;
    end
  join_none
endtask

// Every port reads and writes 14 lines in each of two sets, so misses wait for
// a way, while whole-cache commands run back to back at MNT_INTERVAL 16 and
// their set steps hold the two sets. A way freed under a hold wakes a waiter
// that cannot issue, which must give its wake-up back (interface specification,
// Send-back reasons), and the ordering queue's checker bounds how long it keeps
// it. The traffic lasts as long as three walks of one step per set, and at
// least 8,000 cycles. +r8_kind selects the command kind and +r8_cycles the
// traffic time.
task automatic t_r8_3_wake_through_hold();
  int kind = MNT_CLEAN;
  longint traffic = 3 * SETS * (R8_INTERVAL + 2);
  longint t0;
  int stale = 0;
  void'($value$plusargs("r8_kind=%d", kind));
  void'($value$plusargs("r8_cycles=%d", traffic));
  if (traffic < R8_TRAFFIC_MIN) traffic = R8_TRAFFIC_MIN;
  mnt_setup(1);

  // Partition 0 allocates in eight ways, with the quotas of a one-partition build
  if (NUM_WAYS > 8) begin
    set_ways(0, 16'h00FF);
    mnt_wait_shrink();
  end
  reg_write(reg_part(0, 2), {8'b0, 8'd16, 8'd32, 8'd128});
  reg_write(REG_MNT_INTERVAL, 32'(R8_INTERVAL));
  mem_latency = 100;
  mem_latency_max = 200;

  // The hot lines
  r8_sets = '{SETS / 4, 3 * SETS / 4};
  for (int s = 0; s < 2; s++)
    for (int k = 0; k < R8_LINES_PER_SET; k++) r8_lines.push_back(line_addr(9000 + k, r8_sets[s]));

  // Traffic and walks
  fp_log_start();
  r8_on = 1'b1;
  for (int p = 0; p < NUM_PORTS; p++) r8_feed(p);
  r8_walks(kind);
  r8_traffic_start = cycle;
  $display("r8_3: traffic from cycle %0d", r8_traffic_start);
  while (cycle - r8_traffic_start < traffic) begin
    wait_cycles(64);
    r8_scan();
    r8_check_answers();
  end
  r8_on = 1'b0;
  @(posedge clk);
  clear_stimulus();
  drain(R8_ANSWER_MAX);
  t0 = cycle;
  while (r8_walking) begin
    @(posedge clk);
    if (cycle - t0 > R8_WALK_MAX)
      sb_fail($sformatf(
              "the last command was not done %0d cycles after the traffic stopped", R8_WALK_MAX));
  end
  r8_scan();
  r8_pass_end(0);
  r8_pass_end(1);
  cs_log_on = 1'b0;
  $display(
      "r8_3: kind %0d, sets %0d and %0d, %0d commands done, %0d WAY records in the hot sets, %0d held passes of a hot set, %0d with %0d or more WAY waiters parked and a span of %0d cycles or more, most waiters at a hold %0d, longest span with enough waiters %0d cycles, oldest request open at a check %0d cycles",
      kind, r8_sets[0], r8_sets[1], r8_commands, r8_way_records, r8_held_passes, r8_passes_reached,
      R8_WAITERS_MIN, R8_SPAN_MIN, r8_most_waiters, r8_longest_span, r8_oldest_seen);

  // The case was reached
  if (r8_commands < 1) sb_fail("no command finished during the traffic");
  if (r8_passes_reached < 1)
    sb_fail($sformatf(
            "no held pass of a hot set had %0d WAY waiters parked and a span of %0d cycles",
            R8_WAITERS_MIN,
            R8_SPAN_MIN
            ));

  // Memory against the reference model once nothing is cached
  mnt_command(MNT_CLEAN_INVAL, MNT_ALL);
  mnt_wait();
  foreach (img_data[h]) if (mem_compare(h) != 0) stale++;
  if (stale != 0)
    sb_fail($sformatf("%0d halves differ from memory after the last clean-invalidate", stale));
  mem_latency = 200;
  mem_latency_max = 0;
  restore_partitions();
  mnt_wait_shrink();
endtask

`DSY_TEST("r8_3_wake_through_hold", t_r8_3_wake_through_hold())
