// Tag pipeline unit tests, included in tb_tag_pipe

localparam logic [63:0] FULL_HALF = '1;

// Writes allocate without a fill, then reads of the written bytes hit and reads of the
// other half miss once and hit after the fill
task automatic test_smoke();
  int id[16];
  for (int i = 0; i < 8; i++)
    id[i] = add_op(OPC_WRITE, mk_line(100 + i, 5), 1'b0, FULL_HALF, 0, i % 8, 0);
  wait_idle(500);
  for (int i = 0; i < 8; i++) expect_outcome(id[i], CS_WRITE);
  for (int i = 0; i < 8; i++)
    id[i] = add_op(OPC_READ, mk_line(100 + i, 5), 1'b0, FULL_HALF, 0, i % 8, 0);
  wait_idle(500);
  for (int i = 0; i < 8; i++) expect_outcome(id[i], CS_HIT);
  for (int i = 0; i < 8; i++)
    id[i] = add_op(OPC_READ, mk_line(100 + i, 5), 1'b1, FULL_HALF, 0, i % 8, 0);
  wait_idle(500);
  for (int i = 0; i < 8; i++) expect_outcome(id[i], CS_MISS);
  wait_units(2000);
  for (int i = 0; i < 8; i++)
    id[i] = add_op(OPC_READ, mk_line(100 + i, 5), 1'b1, 64'hff, 0, i % 8, 0);
  wait_idle(500);
  for (int i = 0; i < 8; i++) expect_outcome(id[i], CS_HIT);
  if (n_hit != 16 || n_miss != 8 || n_write != 8) fail("smoke counts");
endtask

// Partial-sector writes, then reads of written bytes (hit) and of missing bytes (fill
// merged under the mask); a whole-sector write never fetches
task automatic test_partial();
  int a, b, c, d, e, f;
  logic [LINE_W-1:0] l = mk_line(7, 9);
  a = add_op(OPC_WRITE, l, 1'b0, 64'h0000_0000_0000_00ff, 1, 0, 0);
  b = add_op(OPC_READ, l, 1'b0, 64'h0000_0000_0000_000f, 1, 1, 0);
  c = add_op(OPC_READ, l, 1'b0, 64'h0000_0000_0000_ffff, 1, 2, 0);
  wait_idle(500);
  expect_outcome(a, CS_WRITE);
  expect_outcome(b, CS_HIT);
  expect_outcome(c, CS_MISS);
  wait_units(2000);
  d = add_op(OPC_READ, l, 1'b0, 64'h0000_0000_ffff_0000, 1, 3, 0);
  e = add_op(OPC_WRITE, l, 1'b1, sector_mask(1), 1, 4, 0);
  f = add_op(OPC_READ, l, 1'b1, sector_mask(1), 1, 5, 0);
  wait_idle(500);
  expect_outcome(d, CS_HIT);
  expect_outcome(e, CS_WRITE);
  expect_outcome(f, CS_HIT);

  // Byte by byte until the sector turns valid, never fetching
  for (int i = 0; i < 32; i++) begin
    a = add_op(OPC_WRITE, mk_line(8, 9), 1'b1, 64'h1 << i, 1, 0, 0);
  end
  a = add_op(OPC_READ, mk_line(8, 9), 1'b1, 64'hffff_ffff, 1, 0, 0);
  wait_idle(2000);
  expect_outcome(a, CS_HIT);
  if (n_miss != 1) fail("a full-sector write fetched");
endtask

// Sector 0 partial and sector 1 valid: a 64-byte read misses and fetches the half, so a
// later write of the valid sector must wait for the MSHR to finish
task automatic test_pending_half();
  int r, w, q;
  logic [LINE_W-1:0] l = mk_line(31, 150);
  void'(add_op(OPC_WRITE, l, 1'b0, 64'h0000_0000_0000_00f0, 0, 0, 0));
  void'(add_op(OPC_WRITE, l, 1'b0, sector_mask(1), 0, 1, 0));
  wait_idle(500);
  r = add_op(OPC_READ, l, 1'b0, FULL_HALF, 0, 2, 0);
  w = add_op(OPC_WRITE, l, 1'b0, 64'h0000_00ff_0000_0000, 0, 3, 0);
  q = add_op(OPC_READ, l, 1'b0, sector_mask(1), 0, 4, 0);
  wait_idle(1000);
  expect_outcome(r, CS_MISS);
  expect_outcome(w, CS_WRITE);
  expect_outcome(q, CS_HIT);
  if (n_wait_mshr == 0) fail("the write of the valid sector did not wait for the fill");
  wait_units(2000);

  // A read of only the valid sector of a fetched half joins the miss
  void'(add_op(OPC_WRITE, mk_line(32, 150), 1'b1, 64'h0000_0001_0000_0000, 0, 0, 0));
  void'(add_op(OPC_WRITE, mk_line(32, 150), 1'b1, sector_mask(0), 0, 0, 0));
  wait_idle(500);
  r = add_op(OPC_READ, mk_line(32, 150), 1'b1, FULL_HALF, 0, 1, 0);
  q = add_op(OPC_READ, mk_line(32, 150), 1'b1, sector_mask(0), 0, 2, 0);
  wait_idle(1000);
  expect_outcome(r, CS_MISS);
  expect_outcome(q, CS_MISS);
  wait_units(2000);
endtask

// Dirty lines evicted from a partition's few ways go to the write-back buffer with their
// strobes; reads of the victims wait for their B, then miss
task automatic test_dirty_evict();
  int r[8];
  way_mask[2] = 16'h000f;
  wb_lat_min  = 150;
  wb_lat_max  = 200;
  for (int i = 0; i < 8; i++) begin
    void'(add_op(OPC_WRITE, mk_line(40 + i, 17), i % 2, 64'h0000_ffff_0000_00ff << i, 2, 0, 0));
  end
  wait_idle(1000);
  for (int i = 0; i < 4; i++) r[i] = add_op(OPC_READ, mk_line(40 + i, 17), i % 2, 64'h1, 2, 1, 0);
  wait_idle(3000);
  for (int i = 0; i < 4; i++) expect_outcome(r[i], CS_MISS);
  if (n_wait_wb == 0) fail("no read waited for its write-back");
endtask

// Partitions allocate only in their own ways and hit in any way
task automatic test_way_mask();
  int r;
  way_mask[0] = {(NUM_WAYS / 2) {1'b1}};
  way_mask[1] = ~way_mask[0];
  for (int i = 0; i < NUM_WAYS; i++)
    void'(add_op(OPC_WRITE, mk_line(200 + i, 33), 1'b0, 64'hff, 0, 0, 0));
  for (int i = 0; i < NUM_WAYS; i++)
    void'(add_op(OPC_WRITE, mk_line(300 + i, 33), 1'b0, 64'hff, 1, 1, 0));
  wait_idle(2000);
  for (int w = 0; w < NUM_WAYS; w++) begin
    if (r_part[33][w] != (w < NUM_WAYS / 2 ? 0 : 1))
      fail("line allocated outside its partition's ways");
  end
  r = add_op(OPC_READ, mk_line(200 + NUM_WAYS - 1, 33), 1'b0, 64'hff, 1, 2, 0);
  wait_idle(500);
  expect_outcome(r, CS_HIT);
endtask

// Victims follow the tree PLRU among valid ways, with operations spaced so that every
// choice is checked exactly
task automatic test_plru();
  for (int i = 0; i < NUM_WAYS; i++)
    void'(add_op(OPC_WRITE, mk_line(500 + i, 3), 1'b0, 64'h1, 0, 0, 6 * i));
  wait_idle(1000);
  for (int i = 0; i < 40; i++) begin
    int t = (i % 3 == 0) ? 600 + i : 500 + $urandom_range(NUM_WAYS - 1);
    void'(add_op((i % 2) ? OPC_WRITE : OPC_READ, mk_line(t, 3), 1'b0, 64'h1, 0, 0, 6 * i));
  end
  wait_idle(3000);
  wait_units(3000);
  if (n_exact_victim < 25) fail("too few victim choices checked exactly");
endtask

// Tag parity errors make a way invalid and are logged, uncorrectable when the line may
// have been dirty
task automatic test_parity();
  int r;
  for (int i = 0; i < 6; i++)
    void'(add_op(i < 3 ? OPC_READ : OPC_WRITE, mk_line(700 + i, 11), 1'b0, 64'h3, 0, 0, 0));
  wait_idle(1000);
  wait_units(2000);
  inject(11, 1, 0, 1);
  inject(11, 4, TE_DIRTY_LO + 1, 2);
  r = add_op(OPC_READ, mk_line(701, 11), 1'b0, 64'h3, 0, 0, 0);
  wait_idle(500);
  expect_outcome(r, CS_MISS);
  r = add_op(OPC_READ, mk_line(704, 11), 1'b0, 64'h3, 0, 0, 0);
  wait_idle(500);
  expect_outcome(r, CS_MISS);
  inject(11, 5, 3, 1);
  r = add_op(OPC_READ, mk_line(703, 11), 1'b0, 64'h3, 0, 0, 0);
  wait_idle(500);
  wait_units(2000);
  if (n_err_ev < 3) fail("tag parity errors were not logged");
endtask

// A write to an absent line evicts dirty X while a read of X follows it by a few cycles.
// The read must see X absent and waiting for its B, whatever its distance.
task automatic test_evict_race();
  int w, r;
  way_mask[0] = 16'h0003;
  wb_lat_min  = 60;
  wb_lat_max  = 60;
  for (int d = 1; d <= 6; d++) begin
    int set = 40 + d;
    void'(add_op(OPC_WRITE, mk_line(1, set), 1'b0, 64'hf, 0, 0, 0));
    void'(add_op(OPC_WRITE, mk_line(2, set), 1'b0, 64'hf, 0, 0, 6));
    void'(add_op(OPC_READ, mk_line(2, set), 1'b0, 64'h1, 0, 0, 12));
    wait_idle(500);
    w = add_op(OPC_WRITE, mk_line(3, set), 1'b0, 64'hf, 0, 1, 5);
    r = add_op(OPC_READ, mk_line(1, set), 1'b0, 64'h1, 0, 2, 5 + d);
    wait_idle(1000);
    expect_outcome(w, CS_WRITE);
    expect_outcome(r, CS_MISS);
    wait_units(2000);
  end
  if (n_wait_wb < 6) fail("a read of an evicted line did not wait for its write-back");

  // The evicting write is sent back for write-back space: the read right behind it must retry
  for (int d = 1; d <= 3; d++) begin
    int set = 60 + d;
    void'(add_op(OPC_WRITE, mk_line(1, set), 1'b0, 64'hf, 0, 0, 0));
    void'(add_op(OPC_WRITE, mk_line(2, set), 1'b0, 64'hf, 0, 0, 6));
    void'(add_op(OPC_READ, mk_line(2, set), 1'b0, 64'h1, 0, 0, 12));
    wait_idle(500);
    wb_quota[0] = 0;
    w = add_op(OPC_WRITE, mk_line(3, set), 1'b0, 64'hf, 0, 1, 5);
    r = add_op(OPC_READ, mk_line(1, set), 1'b0, 64'h1, 0, 2, 5 + d);
    repeat (40) @(posedge clk);
    expect_outcome(r, CS_HIT);
    wb_quota[0] = WBB_ENTRIES;
    wait_idle(1000);
    expect_outcome(w, CS_WRITE);
    wait_units(2000);
  end
endtask

// Host writes commit in sequence order; early ones go back and wake in turn
task automatic test_hseq();
  int id[8];
  for (int i = 0; i < 8; i++)
    id[i] = add_op(OPC_WRITE, mk_line(800 + i, 20 + i), 1'b0, 64'hff, 0, SRC_HIO, 3 * (7 - i));
  wait_idle(2000);
  for (int i = 0; i < 8; i++) expect_outcome(id[i], CS_WRITE);

  // A host write parked on a pending fill holds back the younger ones
  void'(add_op(OPC_READ, mk_line(900, 30), 1'b0, 64'hff, 0, 0, 0));
  for (int i = 0; i < 4; i++)
    id[i] = add_op(OPC_WRITE, mk_line(900 + i, 30), 1'b0, 64'hff00, 0, SRC_HIO, 8 + i);
  wait_idle(3000);
  for (int i = 0; i < 4; i++) expect_outcome(id[i], CS_WRITE);
  if (hseq_exp != 8'd12) fail("host-write sequence did not advance");
endtask

// Reads and writes of a line issued at every offset around its fill and its B
task automatic test_events();
  ms_lat_min = 30;
  ms_lat_max = 30;
  wb_lat_min = 30;
  wb_lat_max = 30;
  for (int d = 20; d <= 44; d++) begin
    int set = 100 + d;
    void'(add_op(OPC_READ, mk_line(1, set), 1'b0, 64'hffff, 0, 0, 0));
    void'(add_op(d % 2 ? OPC_READ : OPC_WRITE, mk_line(1, set), d % 3 == 0, 64'hff, 0, 1, d));
    wait_idle(500);
    wait_units(1000);
  end
  way_mask[0] = 16'h0001;
  for (int d = 20; d <= 44; d++) begin
    int set = 200 + d;
    void'(add_op(OPC_WRITE, mk_line(1, set), 1'b0, 64'hff, 0, 0, 0));
    wait_idle(500);
    void'(add_op(OPC_WRITE, mk_line(2, set), 1'b0, 64'hff, 0, 1, 0));
    void'(add_op(d % 2 ? OPC_READ : OPC_WRITE, mk_line(1, set), 1'b0, 64'hff, 0, 2, d));
    wait_idle(500);
    wait_units(1000);
  end
endtask

// A memory read error sends a repair that puts the sectors back as they were
task automatic test_repair();
  int r;
  logic [LINE_W-1:0] l = mk_line(55, 77);
  ms_err_pct = 100;
  void'(add_op(OPC_WRITE, l, 1'b0, 64'h0f, 0, 0, 0));
  r = add_op(OPC_READ, l, 1'b0, 64'hff, 0, 1, 0);
  void'(add_op(OPC_READ, mk_line(56, 77), 1'b1, 64'hff, 0, 2, 0));
  wait_idle(1000);
  expect_outcome(r, CS_MISS);
  wait_units(2000);
  if (r_state[77][r_find(l)][0] != SP) fail("repair did not restore the partial sector");
  ms_err_pct = 0;
  r = add_op(OPC_READ, l, 1'b0, 64'hff, 0, 1, 0);
  wait_idle(1000);
  expect_outcome(r, CS_MISS);
  wait_units(2000);
  r = add_op(OPC_READ, l, 1'b0, 64'hff, 0, 1, 0);
  wait_idle(1000);
  expect_outcome(r, CS_HIT);
endtask

// Quotas at zero park misses and evictions until they rise again
task automatic test_resources();
  int r, w;
  ms_quota[3] = 0;
  r = add_op(OPC_READ, mk_line(5, 90), 1'b0, 64'hff, 3, 0, 0);
  repeat (50) @(posedge clk);
  if (ops[r].st != ST_PARKED || ops[r].reason != WAIT_MSHR_RES)
    fail("miss did not wait for an MSHR");
  ms_quota[3] = 4;
  wait_idle(500);
  expect_outcome(r, CS_MISS);
  way_mask[3] = 16'h0001;
  void'(add_op(OPC_WRITE, mk_line(6, 91), 1'b0, 64'hff, 3, 0, 0));
  wait_idle(500);
  wb_quota[3] = 0;
  w = add_op(OPC_WRITE, mk_line(7, 91), 1'b0, 64'hff, 3, 0, 0);
  repeat (50) @(posedge clk);
  if (ops[w].st != ST_PARKED || ops[w].reason != WAIT_WBB_RES)
    fail("eviction did not wait for a write-back entry");
  wb_quota[3] = 2;
  wait_idle(500);
  expect_outcome(w, CS_WRITE);
  wait_units(2000);
endtask

// A miss whose partition has every way of the set held by MSHRs parks on the set and
// retries once an MSHR of the set is freed
task automatic test_way_wait();
  int r[5];
  ms_lat_min = 150;
  ms_lat_max = 150;
  way_mask[2] = 16'h0006;
  r[0] = add_op(OPC_READ, mk_line(40, 77), 1'b0, 64'hff, 2, 0, 0);
  r[1] = add_op(OPC_READ, mk_line(41, 77), 1'b1, 64'hff, 2, 1, 0);
  repeat (20) @(posedge clk);
  r[2] = add_op(OPC_READ, mk_line(42, 77), 1'b0, 64'hff, 2, 2, 0);
  r[3] = add_op(OPC_WRITE, mk_line(43, 77), 1'b0, 64'hff, 2, 3, 0);
  repeat (40) @(posedge clk);
  if (ops[r[2]].st != ST_PARKED || ops[r[2]].reason != WAIT_WAY)
    fail("miss with every own way locked did not park on the set");
  if (ops[r[3]].st != ST_PARKED || ops[r[3]].reason != WAIT_WAY)
    fail("write with every own way locked did not park on the set");
  if (n_wait_way != 2) fail("a parked operation retried before any MSHR of the set was freed");

  // Another partition still allocates in the set meanwhile
  r[4] = add_op(OPC_READ, mk_line(44, 77), 1'b0, 64'hff, 1, 4, 0);
  wait_idle(2000);
  expect_outcome(r[2], CS_MISS);
  expect_outcome(r[3], CS_WRITE);
  expect_outcome(r[4], CS_MISS);

  // Frees at random offsets around the lookup
  ms_lat_min = 10;
  ms_lat_max = 40;
  way_mask[2] = 16'h0001;
  for (int i = 0; i < 40; i++)
    void'(add_op(OPC_READ, mk_line(50 + i, 78), 1'b0, 64'hff, 2, i % 4, $urandom_range(0, 20)));
  wait_idle(20000);
  wait_units(3000);
  if (n_wait_way < 20) fail("too few operations parked on a locked way");
endtask

// Random traffic on a few crowded sets from four partitions
task automatic test_random();
  int n_ops;
  if (!$value$plusargs("ops=%d", n_ops)) n_ops = 3000;
  bank_ready_pct = 85;
  ms_max_reads = 2;
  ms_err_pct = 3;
  ms_lat_min = 10;
  ms_lat_max = 80;
  wb_lat_min = 5;
  wb_lat_max = 60;
  for (int p = 0; p < 4; p++) begin
    ms_quota[p] = 6;
    wb_quota[p] = 3;
    way_mask[p] = NUM_WAYS'($urandom() | (1 << (p * NUM_WAYS / 4)));
  end
  for (int i = 0; i < n_ops; i++) begin
    int kind = $urandom_range(99);
    int set = 400 + $urandom_range(2);
    int t = $urandom_range(23);
    int part = $urandom_range(3);
    logic half = $urandom_range(1);
    logic [63:0] mask;
    case ($urandom_range(
        3
    ))
      0: mask = FULL_HALF;
      1: mask = sector_mask($urandom_range(1));
      2: mask = {$urandom(), $urandom()};
      default: mask = 64'hff << (8 * $urandom_range(7));
    endcase
    if (mask == 0) mask = 64'h1;
    while (outstanding() > 40) @(posedge clk);
    if (kind < 50) void'(add_op(OPC_READ, mk_line(t, set), half, mask, part, $urandom_range(7), 0));
    else if (kind < 88)
      void'(add_op(OPC_WRITE, mk_line(t, set), half, mask, part, $urandom_range(7), 0));
    else if (kind < 92) void'(add_op(OPC_WRITE, mk_line(t, set), half, mask, part, SRC_HIO, 0));
    else if (kind < 95) void'(add_cpl(mk_line(t, set), half, 8'($urandom)));
    else void'(add_op(OPC_ATOMIC, mk_line(t, set), half, 64'hf, part, SRC_CE, 0));
    if ($urandom_range(3) == 0) @(posedge clk);
  end
  wait_idle(20000);
  wait_units(5000);
  if (n_miss == 0 || n_hit == 0 || n_wait_wb == 0 || n_wait_mshr == 0 || n_atomic == 0 ||
      n_afetch == 0 || n_direct == 0)
    fail("random run missed a basic case");
endtask

// Reset in the middle of traffic clears every line, and an operation waiting at the end of
// the walk issues in the first cycle after it
task automatic test_reset();
  int id;
  for (int round = 0; round < 3; round++) begin
    for (int i = 0; i < 60; i++) begin
      void'(add_op(
          i % 3 ? OPC_WRITE : OPC_READ,
          mk_line(
              i % 20, 300 + i % 3
          ),
          i % 2,
          64'hffff,
          0,
          i % NUM_PORTS,
          0
      ));
      if (i % 2) @(posedge clk);
    end
    repeat (5 + 7 * round) @(posedge clk);
    reset_dut();
    id = add_op(OPC_READ, mk_line(1, 301), 1'b1, 64'hffff, 0, 0, 0);
    @(posedge clk);
    if (ops[id].st == ST_READY) fail("first operation after the reset walk did not issue at once");
    wait_idle(1000);
    expect_outcome(id, CS_MISS);
    wait_units(2000);
  end
endtask

// Atomics: one on valid bytes runs, one on missing bytes fetches its half with no waiting
// read and runs on its retry, and one on a sector whose fill is in flight waits for it
task automatic test_atomic();
  int a, b, c, d, e, r;
  logic [LINE_W-1:0] l = mk_line(40, 77);
  logic [LINE_W-1:0] m = mk_line(41, 77);
  a = add_op(OPC_ATOMIC, l, 1'b0, 64'hf, 0, 0, 0);
  wait_idle(3000);
  expect_outcome(a, CS_ATOMIC);
  if (n_afetch != 1 || n_atomic != 1) fail("atomic on an absent line did not fetch once and run");
  b = add_op(OPC_ATOMIC, l, 1'b0, 64'hf0, 0, 1, 0);
  wait_idle(500);
  expect_outcome(b, CS_ATOMIC);
  if (n_afetch != 1) fail("atomic on valid bytes fetched");

  // Sector 0 partial, then an atomic on its missing bytes while the other half is in flight
  void'(add_op(OPC_WRITE, m, 1'b0, 64'h0000_0000_0000_00ff, 0, 2, 0));
  r = add_op(OPC_READ, m, 1'b1, FULL_HALF, 0, 3, 0);
  c = add_op(OPC_ATOMIC, m, 1'b0, 64'h0000_0000_0000_ff00, 0, 4, 0);
  d = add_op(OPC_ATOMIC, m, 1'b1, 64'h0000_0000_00ff_0000, 0, 5, 0);
  e = add_op(OPC_ATOMIC, m, 1'b0, 64'h0000_0000_0000_000f, 0, 6, 0);
  wait_idle(3000);
  expect_outcome(r, CS_MISS);
  expect_outcome(c, CS_ATOMIC);
  expect_outcome(d, CS_ATOMIC);
  expect_outcome(e, CS_ATOMIC);
  if (n_afetch != 2 || n_atomic != 5) fail("atomic fetch counts");
  wait_units(2000);
endtask

// A memory read error on the fetch of an atomic's own half answers the atomic with an
// error and leaves the line as before. An error on the other half of the line, or on a
// fetch that a write only waited for, changes nothing for them.
task automatic test_atomic_err();
  int a, b, c, d, r, w;
  logic [LINE_W-1:0] l = mk_line(60, 33);
  logic [LINE_W-1:0] m = mk_line(61, 33);
  logic [LINE_W-1:0] n = mk_line(62, 33);
  logic [LINE_W-1:0] k = mk_line(63, 33);
  int way;

  // Absent line: fetch, failed read, repair, then the error commit
  err_line = l;
  err_half = 0;
  a = add_op(OPC_ATOMIC, l, 1'b0, 64'hf, 0, 0, 0);
  wait_idle(3000);
  expect_outcome(a, CS_ERROR);
  wait_units(2000);
  if (n_afetch != 1 || n_ferr_commit != 1) fail("atomic fetched again after its read failed");
  way = r_find(l);
  if (way >= 0 && (r_state[33][way][0] != SI || r_state[33][way][1] != SI))
    fail("failed fetch left its sectors valid");

  // The same atomic without an error fetches and runs
  err_half = -1;
  b = add_op(OPC_ATOMIC, l, 1'b0, 64'hf, 0, 1, 0);
  wait_idle(3000);
  expect_outcome(b, CS_ATOMIC);
  wait_units(2000);

  // Error on the half of a read that the atomic did not fetch
  err_line = m;
  err_half = 1;
  r = add_op(OPC_READ, m, 1'b1, FULL_HALF, 0, 2, 0);
  c = add_op(OPC_ATOMIC, m, 1'b0, 64'hf, 0, 3, 0);
  wait_idle(3000);
  expect_outcome(r, CS_MISS);
  expect_outcome(c, CS_ATOMIC);
  wait_units(2000);

  // Error on the atomic's own half, added to a read's MSHR
  err_line = n;
  err_half = 0;
  r = add_op(OPC_READ, n, 1'b1, FULL_HALF, 0, 4, 0);
  d = add_op(OPC_ATOMIC, n, 1'b0, 64'hf00, 0, 5, 0);
  wait_idle(3000);
  expect_outcome(r, CS_MISS);
  expect_outcome(d, CS_ERROR);
  wait_units(2000);

  // A write that waited for a failed fetch of its sectors writes over the restored ones
  err_line = k;
  err_half = 0;
  r = add_op(OPC_READ, k, 1'b0, FULL_HALF, 0, 6, 0);
  w = add_op(OPC_WRITE, k, 1'b0, 64'hff, 0, 7, 0);
  wait_idle(3000);
  expect_outcome(r, CS_MISS);
  expect_outcome(w, CS_WRITE);
  wait_units(2000);
  err_half = -1;
  if (n_ferr_commit != 2) fail($sformatf("%0d error commits after failed fetches, expected 2", n_ferr_commit));
endtask

// Reads of one set on a one-way partition, issued back to back: each one after the first
// sees the way held by the read ahead of it in the pipeline, which has taken an MSHR by
// the time it commits, so it parks on the way at once instead of retrying first
task automatic test_way_inflight();
  int r[6];
  ms_lat_min = 200;
  ms_lat_max = 200;
  way_mask[2] = 16'h0001;
  for (int i = 0; i < 6; i++) r[i] = add_op(OPC_READ, mk_line(70 + i, 79), 1'b0, 64'hff, 2, i, 0);
  wait_idle(3000);
  for (int i = 0; i < 6; i++) expect_outcome(r[i], CS_MISS);
  if (n_none != 0) fail($sformatf("%0d send-backs with WAIT_NONE", n_none));
  if (n_wait_way < 5) fail($sformatf("only %0d parked on the way", n_wait_way));
  wait_units(3000);
endtask

// An allocation whose only own way is held by an older operation in flight, without an
// MSHR, goes back WAIT_NONE. That holder has committed before the send-back reaches the
// queue, so the retry fails again only behind another commit that holds the way. We check
// one retry behind a write that allocates the way and behind a hit on the line in it,
// and that under a stream of hits to that line the retries never outnumber those hits.
task automatic test_way_retry();
  int w, r, h, x;
  int hits[$];
  way_mask[2] = 16'h0001;

  // Behind a write that allocates the way
  w = add_op(OPC_WRITE, mk_line(90, 81), 1'b0, FULL_HALF, 2, 0, 0);
  r = add_op(OPC_READ, mk_line(91, 81), 1'b0, FULL_HALF, 2, 1, 0);
  wait_idle(3000);
  expect_outcome(w, CS_WRITE);
  expect_outcome(r, CS_MISS);
  if (ops[r].none_count != 1)
    fail($sformatf("read behind an allocating write went back %0d times", ops[r].none_count));
  wait_units(3000);

  // Behind a hit on the line in the way, from another partition
  h = add_op(OPC_READ, mk_line(91, 81), 1'b0, 64'hff, 0, 2, 0);
  x = add_op(OPC_READ, mk_line(92, 81), 1'b0, FULL_HALF, 2, 3, 0);
  wait_idle(3000);
  expect_outcome(h, CS_HIT);
  expect_outcome(x, CS_MISS);
  if (ops[x].none_count != 1)
    fail($sformatf("read behind a hit went back %0d times", ops[x].none_count));
  wait_units(3000);

  // Under a stream of hits to the line in the way
  for (int i = 0; i < 40; i++) hits.push_back(add_op(OPC_READ, mk_line(92, 81), 1'b0, 64'hff, 3, 4, 0));
  x = add_op(OPC_READ, mk_line(93, 81), 1'b0, FULL_HALF, 2, 5, 6);
  wait_idle(6000);
  expect_outcome(x, CS_MISS);
  $display("allocation under %0d hits to its only own way went back %0d times, %0d for held ways",
           hits.size(), ops[x].none_count, ops[x].held_count);
  if (ops[x].none_count > hits.size())
    fail("allocation retried more often than the way was held");
  // The bound of the specification: twice for held ways, then the set is held for it
  if (ops[x].none_count > 2)
    fail($sformatf("allocation sent back %0d times for held ways, bound 2", ops[x].none_count));
  if (ops[x].held_count != ops[x].none_count) fail("a send-back for held ways was not reported");
  wait_units(3000);
endtask

// The same for a full-half write, which allocates without a fill. A hit on the line in
// its only own way holds the way from its issue to its commit four cycles later, so a
// write issued one to four cycles after the hit goes back once, and one issued five or
// six cycles after it takes the way at once. Under a stream of hits to that line the
// write meets the way held at least once and at most twice.
task automatic test_way_retry_write();
  int a, h, x;
  int hits[$];
  logic [LINE_W-1:0] line;
  way_mask[2] = 16'h0001;

  // The line in the way
  line = mk_line(94, 82);
  a = add_op(OPC_WRITE, line, 1'b0, FULL_HALF, 2, 0, 0);
  wait_idle(3000);
  expect_outcome(a, CS_WRITE);
  wait_units(3000);

  // A hit from another partition, then the write at each issue distance
  for (int k = 1; k <= 6; k++) begin
    h = add_op(OPC_READ, line, 1'b0, 64'hff, 0, 1, 0);
    line = mk_line(95 + k, 82);
    x = add_op(OPC_WRITE, line, 1'b0, FULL_HALF, 2, 2, k);
    wait_idle(3000);
    expect_outcome(h, CS_HIT);
    expect_outcome(x, CS_WRITE);
    $display("write issued %0d cycles after a hit on its only own way went back %0d times, %0d for held ways",
             ops[x].first_issue - ops[h].first_issue, ops[x].none_count, ops[x].held_count);
    if (ops[x].first_issue - ops[h].first_issue != k) fail("write not issued at the planned distance");
    if (ops[x].none_count != (k <= 4) || ops[x].held_count != (k <= 4))
      fail($sformatf("write issued %0d cycles after a hit went back %0d times, %0d for held ways", k,
                     ops[x].none_count, ops[x].held_count));
    wait_units(3000);
  end

  // Under a stream of hits to the line in the way
  for (int i = 0; i < 40; i++) hits.push_back(add_op(OPC_READ, line, 1'b0, 64'hff, 3, 3, 0));
  x = add_op(OPC_WRITE, mk_line(110, 82), 1'b0, FULL_HALF, 2, 4, 6);
  wait_idle(6000);
  expect_outcome(x, CS_WRITE);
  $display("write allocation under %0d hits to its only own way went back %0d times, %0d for held ways",
           hits.size(), ops[x].none_count, ops[x].held_count);
  if (ops[x].held_count == 0) fail("write allocation never met its way held");
  if (ops[x].none_count > 2)
    fail($sformatf("write allocation sent back %0d times for held ways, bound 2", ops[x].none_count));
  if (ops[x].held_count != ops[x].none_count) fail("a send-back for held ways was not reported");
  wait_units(3000);
endtask

// Host write-back halves: an absent line goes to memory with its data and poison, also
// when MSHRs hold every way of partition 0 in the set, and a present line is written in
// place. Later reads of the line wait for the B before they fetch.
task automatic test_host_direct();
  int c[8];
  int r[4];
  ms_lat_min = 400;
  ms_lat_max = 400;
  wb_lat_min = 60;
  wb_lat_max = 60;
  way_mask[0] = 16'h0003;

  // MSHRs hold both own ways of set 60 for a long time
  r[0] = add_op(OPC_READ, mk_line(10, 60), 1'b0, 64'hff, 0, 0, 0);
  r[1] = add_op(OPC_READ, mk_line(11, 60), 1'b0, 64'hff, 0, 1, 0);
  repeat (20) @(posedge clk);
  r[2] = add_op(OPC_READ, mk_line(12, 60), 1'b0, 64'hff, 0, 2, 0);
  repeat (20) @(posedge clk);
  if (ops[r[2]].st != ST_PARKED || ops[r[2]].reason != WAIT_WAY)
    fail("read did not park with every own way held");

  // A DirtyEvict of another line of the set does not wait for a way
  c[0] = add_cpl(mk_line(13, 60), 1'b0, 8'h21);
  c[1] = add_cpl(mk_line(13, 60), 1'b1, 8'h80);
  repeat (30) @(posedge clk);
  expect_outcome(c[0], CS_WRITE);
  expect_outcome(c[1], CS_WRITE);
  if (ops[r[2]].st != ST_PARKED) fail("test setup: the ways were freed before the host halves");

  // A read of that line waits for the write-back and then fetches
  r[3] = add_op(OPC_READ, mk_line(13, 60), 1'b1, 64'hff, 1, 3, 0);
  repeat (20) @(posedge clk);
  if (ops[r[3]].st != ST_PARKED || ops[r[3]].reason != WAIT_WB)
    fail("read of a line written to memory did not wait for its B");
  wait_idle(3000);
  expect_outcome(r[2], CS_MISS);
  expect_outcome(r[3], CS_MISS);
  wait_units(3000);

  // A present line is written in place
  r[0] = add_op(OPC_WRITE, mk_line(20, 61), 1'b0, 64'h0f, 0, 0, 0);
  wait_idle(500);
  c[2] = add_cpl(mk_line(20, 61), 1'b0, 8'h00);
  c[3] = add_cpl(mk_line(20, 61), 1'b1, 8'h03);
  wait_idle(500);
  expect_outcome(c[2], CS_WRITE);
  expect_outcome(c[3], CS_WRITE);
  if (n_direct != 2) fail("a host half of a present line went to memory");

  // Two host slots: a third half waits for room and then goes
  wb_lat_min = 300;
  wb_lat_max = 300;
  for (int i = 0; i < 3; i++) c[4+i] = add_cpl(mk_line(30 + i, 62), 1'b0, 8'(i));
  repeat (40) @(posedge clk);
  if (ops[c[6]].st != ST_PARKED || ops[c[6]].reason != WAIT_WBB_RES)
    fail("third host half did not wait for a host slot");
  wait_idle(3000);
  for (int i = 0; i < 3; i++) expect_outcome(c[4+i], CS_WRITE);
  wait_units(3000);
endtask

// Partition 0 keeps one write-back entry and a client of partition 0 streams writes that
// each evict a dirty line. Host halves of absent lines sent back for the entry reserve it,
// so no partition 0 write takes it before they commit.
task automatic test_host_reserve();
  int c[$];
  int w[$];
  int n_writes;
  wb_lat_min = 40;
  wb_lat_max = 40;
  way_mask[0] = 16'h0001;
  wb_quota[0] = 1;

  // A dirty line in the one own way of each of four sets
  for (int s = 0; s < 4; s++) void'(add_op(OPC_WRITE, mk_line(1, 100 + s), 1'b0, 64'hf, 0, s, 0));
  wait_idle(1000);

  // Each later write to those sets evicts the dirty line before it, while one host half at
  // a time arrives for an absent line
  n_writes = 0;
  fork
    begin
      while (n_writes < 240) begin
        if (outstanding() < 24) begin
          w.push_back(add_op(OPC_WRITE, mk_line(2 + n_writes, 100 + n_writes % 4), 1'b0, 64'hf,
                             0, n_writes % 4, 0));
          n_writes++;
        end
        @(posedge clk);
      end
    end
    begin
      repeat (100) @(posedge clk);
      for (int i = 0; i < 16; i++) begin
        int id = add_cpl(mk_line(600 + i, 120 + i), 1'(i % 2), 8'h00);
        c.push_back(id);
        while (ops[id].st != ST_DONE) @(posedge clk);
        // Let the writes take the entry back before the next half
        repeat ($urandom_range(120, 300)) @(posedge clk);
      end
    end
  join
  wait_idle(20000);
  foreach (c[i]) expect_outcome(c[i], CS_WRITE);
  foreach (w[i]) expect_outcome(w[i], CS_WRITE);
  $display("host halves sent back for an entry %0d, partition 0 writes that took a kept entry %0d, longest wait from room to record %0d cycles",
           n_half_wbb, n_steal, max_half_wait);
  if (n_half_wbb < 8) fail("test setup: too few host halves waited for an entry");
  if (n_steal != 0) fail("a partition 0 write took the entry kept for a host half");
  wait_units(3000);
endtask

task automatic run_test(string name);
  case (name)
    "smoke": test_smoke();
    "partial": test_partial();
    "pending_half": test_pending_half();
    "dirty_evict": test_dirty_evict();
    "way_mask": test_way_mask();
    "plru": test_plru();
    "parity": test_parity();
    "evict_race": test_evict_race();
    "hseq": test_hseq();
    "events": test_events();
    "repair": test_repair();
    "resources": test_resources();
    "random": test_random();
    "atomic": test_atomic();
    "atomic_err": test_atomic_err();
    "way_inflight": test_way_inflight();
    "way_retry": test_way_retry();
    "way_retry_write": test_way_retry_write();
    "reset": test_reset();
    "way_wait": test_way_wait();
    "host_direct": test_host_direct();
    "host_reserve": test_host_reserve();
    default: fail({"unknown test ", name});
  endcase
endtask
