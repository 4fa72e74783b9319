// Top-level tests, included in tb_top

// Register access
localparam bit [11:0] REG_ID = 12'h000;
localparam bit [11:0] REG_VERSION = 12'h004;
localparam bit [11:0] REG_BUILD0 = 12'h008;
localparam bit [11:0] REG_BUILD1 = 12'h00C;
localparam bit [11:0] REG_BUILD2 = 12'h010;
localparam bit [11:0] REG_STATUS = 12'h014;
localparam bit [11:0] REG_ERR_CTRL = 12'h030;
localparam bit [11:0] REG_ERR_UNCORR = 12'h038;
localparam bit [11:0] REG_ERR_REQ = 12'h03C;
localparam bit [11:0] REG_ERR_INFO = 12'h048;
localparam bit [11:0] REG_IRQ_STATUS = 12'h020;
localparam bit [11:0] REG_IRQ_ENABLE = 12'h024;

function automatic bit [11:0] reg_part(int p, int index);
  return 12'(12'h100 + 16 * p + 4 * index);
endfunction

task automatic reg_write(bit [11:0] addr, bit [31:0] data);
  bit err;
  apb_write(addr, data, err);
  if (err) sb_fail($sformatf("APB write of %h to %h got PSLVERR", data, addr));
endtask

task automatic reg_read(bit [11:0] addr, output bit [31:0] data);
  bit err;
  apb_read(addr, data, err);
  if (err) sb_fail($sformatf("APB read of %h got PSLVERR", addr));
endtask

task automatic set_ways(int p, bit [15:0] mask);
  reg_write(reg_part(p, 1), 32'(mask));
endtask

task automatic set_enable(int p, bit en);
  reg_write(reg_part(p, 0), 32'(en));
  part_enabled[p] = en;
endtask

// Reset values of the partition registers
task automatic restore_partitions();
  for (int p = 0; p < NUM_PARTS; p++) begin
    int hq = 128 / NUM_PARTS;
    int mq = NUM_MSHRS / NUM_PARTS;
    int wq = 16 / NUM_PARTS;
    if (wq == 0) wq = 1;
    set_enable(p, 1'b1);
    set_ways(p, 16'((32'h1 << NUM_WAYS) - 1));
    reg_write(reg_part(p, 2), {8'b0, 8'(wq), 8'(mq), 8'(hq)});
    reg_write(reg_part(p, 3), 32'h0101);
  end
endtask

task automatic wait_cycles(int n);
  repeat (n) @(posedge clk);
endtask

function automatic int ar_count_line(bit [40:0] line, longint since);
  int n = 0;
  foreach (mem_ar_log_half[i])
  if (mem_ar_log_cycle[i] >= since && mem_ar_log_half[i][41:1] == line) n++;
  return n;
endfunction

function automatic void clear_stimulus();
  for (int i = 0; i < 16; i++) cp_req_q[i].delete();
  for (int i = 0; i < 2; i++) begin
    axi_rd_q[i].delete();
    axi_wr_q[i].delete();
  end
endfunction

// Lines of a set, for eviction tests
function automatic bit [47:0] set_line(int set, int k);
  return line_addr(1000 + k, set);
endfunction

// Evict every line of the used sets by reading fresh lines, then compare
// memory with the image wherever the image has been written
task automatic flush_and_compare(int first_set, int num, longint fresh_tag);
  int bad = 0;
  for (int s = first_set; s < first_set + num; s++)
    for (int k = 0; k < 2 * NUM_WAYS; k++)
      cp_read((s + k) % NUM_PORTS, line_addr(fresh_tag + k, s % SETS), 1'b0, 64'h1,
              3'(k % NUM_PARTS));
  drain();
  foreach (img_data[h]) begin
    int set = int'(h[41:1] % SETS);
    if (h[41:1] / SETS >= fresh_tag) continue;
    if (set < first_set || set >= first_set + num) continue;
    if (mem_compare(h) != 0) begin
      $display("half %h: memory differs from the image in %0d words", h, mem_compare(h));
      bad++;
    end
  end
  if (bad != 0) sb_fail($sformatf("%0d halves lost data across eviction", bad));
  $display("flush: memory matches the image for every written half of sets %0d..%0d", first_set,
           first_set + num - 1);
endtask

// Write, read back, then hit again from every port
task automatic t_smoke();
  wait_ready();
  for (int p = 0; p < NUM_PORTS; p++) begin
    bit [47:0] a = line_addr(p + 1, p * 3);
    cp_write(p, a, 1'b1, '1, 3'(p % NUM_PARTS));
    cp_read(p, a, 1'b1, '1, 3'(p % NUM_PARTS));
    cp_read(p, a + 48'h40, 1'b0, 64'hFFFF_FFFF, 3'(p % NUM_PARTS));
    cp_read(p, a + 48'h20, 1'b0, 64'h0000_FFFF, 3'(p % NUM_PARTS));
  end
  drain();
  if (st_write < NUM_PORTS || st_hit + st_miss < 3 * NUM_PORTS)
    sb_fail("smoke traffic did not commit");
endtask

// Cold misses, secondary misses from other ports, then hits
task automatic t_hits_misses();
  wait_ready();
  for (int i = 0; i < 64; i++) begin
    bit [47:0] a = line_addr(20, i * 7 % SETS);
    for (int p = 0; p < NUM_PORTS; p++) cp_read(p, a + 48'(p % 4 * 32), 1'b0, '1, rand_part());
  end
  drain();
  if (st_miss == 0) sb_fail("no read missed");
  for (int i = 0; i < 64; i++) begin
    bit [47:0] a = line_addr(20, i * 7 % SETS);
    cp_read(rand_port(), a, 1'b1, '1, rand_part());
    cp_read(rand_port(), a + 48'h40, 1'b1, '1, rand_part());
  end
  drain();
  if (st_hit == 0) sb_fail("no read hit");
endtask

// Random reads and writes from every client port over a small pool of lines
task automatic t_random_client(int per_port, int nlines, int wr_pct);
  wait_ready();
  for (int n = 0; n < per_port; n++)
    for (int p = 0; p < NUM_PORTS; p++) rand_client(p, 40, nlines, wr_pct, rand_part());
  drain();
  flush_and_compare(0, nlines < SETS ? nlines : SETS, 500);
endtask

// A partial-sector write, then reads of the written and of the missing bytes
task automatic t_partial_fill();
  wait_ready();
  for (int i = 0; i < 16; i++) begin
    bit [47:0] a = line_addr(60, (i * 5 + 1) % SETS);
    int port = i % NUM_PORTS;
    bit [31:0] wm = (i % 2) ? 32'h0000_FFFF : 32'h00FF_00F0 ^ (32'h1 << i);
    bit [2:0] part = rand_part();
    int ar0;
    a[6] = i[1];
    a[5] = i[2];
    cp_write(port, a, 1'b0, {32'b0, wm}, part);
    drain();
    ar0 = mem_ar_count;
    cp_read((port + 1) % NUM_PORTS, a, 1'b0, {32'b0, wm}, part);
    drain();
    if (mem_ar_count != ar0) sb_fail("a read of written bytes fetched from memory");
    cp_read((port + 2) % NUM_PORTS, a, 1'b0, {32'b0, ~wm}, part);
    drain();
    if (mem_ar_count != ar0 + 1)
      sb_fail($sformatf(
              "a read of missing bytes made %0d memory reads, expected one", mem_ar_count - ar0));
    cp_read(port, {a[47:6], 6'b0}, 1'b1, '1, part);
    drain();
    if (mem_ar_count != ar0 + 1) sb_fail("the filled half was fetched again");
  end

  // Read of the missing bytes right behind the write, and a write behind a pending fill
  for (int i = 0; i < 32; i++) begin
    bit [47:0] a = line_addr(61, (i * 3 + 2) % SETS);
    bit [31:0] wm = rand_mask32() & ~32'h8000_0000;
    int port = i % NUM_PORTS;
    a[5] = i[0];
    if (i % 2) begin
      cp_write(port, a, 1'b0, {32'b0, wm}, 3'(0));
      cp_read(port, a, 1'b0, '1, 3'(0));
      cp_read((port + 1) % NUM_PORTS, a, 1'b0, '1, 3'(0));
    end else begin
      cp_read(port, a, 1'b0, '1, 3'(0));
      cp_write((port + 1) % NUM_PORTS, a, 1'b0, {32'b0, wm}, 3'(0));
      cp_read((port + 1) % NUM_PORTS, a, 1'b0, '1, 3'(0));
    end
  end
  drain();
endtask

// Writes that cover whole sectors never fetch
task automatic t_full_sector_write();
  int ar0;
  wait_ready();
  ar0 = mem_ar_count;
  for (int i = 0; i < 64; i++) begin
    bit [47:0] a = line_addr(70, (i * 11) % SETS);
    int port = i % NUM_PORTS;
    if (i % 3 == 0) begin
      a[6] = i[2];
      cp_write(port, a, 1'b1, '1, rand_part());
      cp_read(port, a, 1'b1, '1, rand_part());
    end else begin
      a[6:5] = 2'(i);
      cp_write(port, a, 1'b0, 64'hFFFF_FFFF, rand_part());
      // Same port, so the read is ordered behind the write
      cp_read(port, a, 1'b0, 64'hFFFF_FFFF, rand_part());
    end
  end
  for (int i = 0; i < 8; i++) begin
    bit [47:0] a = line_addr(71, (i * 13) % SETS);
    axi_wr_q[i%2].push_back(axi_burst(i % 2, 1'b1, 8'(i), a, 3, 3'(0)));
  end
  drain();
  for (int i = 0; i < 8; i++)
    axi_rd_q[1-i%2].push_back(axi_burst(
                              1 - i % 2, 1'b0, 8'(i), line_addr(71, (i * 13) % SETS), 3, 3'(0)));
  drain();
  if (mem_ar_count != ar0)
    sb_fail($sformatf(
            "full-sector writes and reads of them made %0d memory reads", mem_ar_count - ar0));
endtask

// Dirty victims: write-back strobes cover exactly the bytes to write
task automatic t_dirty_evict();
  bit [63:0] wmask[bit [41:0]];
  int sector_of[bit [40:0]];
  int set_a = 5 % SETS;
  int set_b = 9 % SETS;
  int evicted_a = 0;
  int evicted_b = 0;
  bit [63:0] strb_union[bit [41:0]];
  longint t0;
  wait_ready();
  t0 = cycle;

  // Lines only ever written: valid bytes are the written bytes
  for (int k = 0; k < 2 * NUM_WAYS; k++) begin
    bit [47:0] a = set_line(set_a, k);
    bit [63:0] m = {rand_mask32(), rand_mask32()};
    a[6] = k % 2;
    cp_write(k % NUM_PORTS, a, 1'b1, m, 3'(0));
    wmask[a[47:6]] = m;
  end
  drain();

  // Lines filled first, then one sector partly written
  for (int k = 0; k < 2 * NUM_WAYS; k++) begin
    bit [47:0] a = set_line(set_b, k);
    cp_read(k % NUM_PORTS, a, 1'b1, '1, 3'(0));
    cp_read(k % NUM_PORTS, a + 48'h40, 1'b1, '1, 3'(0));
  end
  drain();
  for (int k = 0; k < 2 * NUM_WAYS; k++) begin
    bit [47:0] a = set_line(set_b, k);
    a[6:5] = 2'(k);
    sector_of[a[47:7]] = k % 4;
    cp_write(k % NUM_PORTS, a, 1'b0, {32'b0, 32'h0F0F_00FF}, 3'(0));
  end
  drain();
  wait_cycles(600);

  foreach (mem_w_log[i])
    if (mem_w_log[i].cyc >= t0) begin
      bit [41:0] h = mem_w_log[i].half;
      if (!strb_union.exists(h)) strb_union[h] = '0;
      strb_union[h] |= mem_w_log[i].strb;
      if (mem_w_log[i].user != 0) sb_fail($sformatf("half %h written back with poison", h));
    end
  foreach (strb_union[h]) begin
    if (wmask.exists(h)) begin
      evicted_a++;
      if (strb_union[h] != wmask[h])
        sb_fail($sformatf(
                "write-back of half %h has strobes %h, written bytes %h", h, strb_union[h], wmask[h]
                ));
    end else if (sector_of.exists(h[41:1])) begin
      // A filled sector may be written back whole or as its written bytes only
      bit [63:0] sector = '0;
      bit [63:0] written = '0;
      if (sector_of[h[41:1]] / 2 == h[0]) begin
        sector[(sector_of[h[41:1]]%2)*32+:32]  = '1;
        written[(sector_of[h[41:1]]%2)*32+:32] = 32'h0F0F_00FF;
      end
      if (sector != 0) evicted_b++;
      if ((strb_union[h] & ~sector) != 0 || (strb_union[h] & written) != written)
        sb_fail($sformatf(
                "write-back of half %h has strobes %h, dirty sector %h written bytes %h",
                h,
                strb_union[h],
                sector,
                written
                ));
      if (strb_union[h] != sector && strb_union[h] != written)
        $display("note: half %h written back with strobes %h", h, strb_union[h]);
    end
  end
  if (evicted_a < NUM_WAYS / 2 || evicted_b < NUM_WAYS / 2)
    sb_fail($sformatf(
            "too few write-backs: %0d written-only halves, %0d filled lines", evicted_a, evicted_b
            ));
  $display("write-backs checked: %0d written-only halves, %0d partly dirty lines", evicted_a,
           evicted_b);

  // Every victim reads back from memory
  for (int k = 0; k < 2 * NUM_WAYS; k++) begin
    cp_read(k % NUM_PORTS, set_line(set_a, k), 1'b1, '1, 3'(0));
    cp_read((k + 1) % NUM_PORTS, set_line(set_a, k) + 48'h40, 1'b1, '1, 3'(0));
    cp_read((k + 2) % NUM_PORTS, set_line(set_b, k), 1'b1, '1, 3'(0));
    cp_read((k + 3) % NUM_PORTS, set_line(set_b, k) + 48'h40, 1'b1, '1, 3'(0));
  end
  drain();
endtask

// DR-1: write streams larger than the ways over dirty lines, then every victim
task automatic t_dr1_victim_order();
  wait_ready();
  for (int round = 0; round < 2; round++) begin
    for (int k = 0; k < 2 * NUM_WAYS; k++)
    for (int s = 0; s < 4; s++) begin
      bit [47:0] a = set_line(s * 17 % SETS, k + round * NUM_WAYS);
      a[6] = $urandom % 2;
      cp_write((k + s) % NUM_PORTS, a, 1'b1, {rand_mask32(), rand_mask32()}, 3'(0));
    end
    drain();
    for (int k = 0; k < 3 * NUM_WAYS; k++)
    for (int s = 0; s < 4; s++) begin
      cp_read((k + s) % NUM_PORTS, set_line(s * 17 % SETS, k), 1'b1, '1, 3'(0));
      cp_read((k + s + 1) % NUM_PORTS, set_line(s * 17 % SETS, k) + 48'h40, 1'b1, '1, 3'(0));
    end
    drain();
  end
endtask

// R2-1: a read of the victim a few cycles behind the evicting write
task automatic t_r2_evict_then_read();
  wait_ready();
  for (int k = 0; k <= 6; k++) begin
    int set = (11 + k * 3) % SETS;
    longint base = 300 + k * 40;
    longint t_write;
    dsy_req wr;
    dsy_req rd[$];
    for (int j = 0; j < NUM_WAYS; j++)
    cp_write(j % NUM_PORTS, line_addr(base + j, set), 1'b0, {32'b0, rand_mask32()}, 3'(0));
    drain();
    wait_cycles(20);
    cp_write(0, line_addr(base + NUM_WAYS, set), 1'b1, '1, 3'(0));
    wr = last_req;
    wait_cycles(k);
    for (int j = 0; j < NUM_WAYS; j++) begin
      cp_read(1 + j % (NUM_PORTS - 1), line_addr(base + j, set), 1'b1, '1, 3'(0));
      rd.push_back(last_req);
    end
    drain();
    foreach (mem_w_log[i])
    if (mem_w_log[i].cyc > wr.t_accept && int'(mem_w_log[i].half[41:1] % SETS) == set)
      foreach (rd[j])
      if (rd[j].addr[47:7] == mem_w_log[i].half[41:1])
        $display(
            "offset %0d: victim %h read accepted %0d cycles after the evicting write",
            k,
            rd[j].addr[47:7],
            rd[j].t_accept - wr.t_accept
        );
  end
endtask

// DR-2: evict, rewrite from another partition and evict again, with B late and reordered
task automatic t_dr2_writeback_order();
  mem_b_delay_min = 150;
  mem_b_delay_max = 500;
  mem_reorder = 1;
  wait_ready();
  for (int i = 0; i < 6; i++) begin
    int set = (i * 29 + 3) % SETS;
    bit [47:0] x = line_addr(400, set);
    bit [2:0] pa = 3'(0);
    bit [2:0] pb = 3'(1 % NUM_PARTS);
    cp_write(0, x, 1'b1, '1, pa);
    for (int k = 0; k < NUM_WAYS + 2; k++) cp_write(0, set_line(set, k), 1'b0, 64'hFFFF_FFFF, pa);
    cp_write(1, x, 1'b1, {rand_mask32(), rand_mask32()}, pb);
    for (int k = 0; k < NUM_WAYS + 2; k++)
    cp_write(1 % NUM_PORTS, set_line(set, 40 + k), 1'b0, 64'h0000_FFFF, pb);
    cp_read(2 % NUM_PORTS, x, 1'b1, '1, pa);
    cp_read(2 % NUM_PORTS, x + 48'h40, 1'b1, '1, pb);
  end
  drain();
  for (int i = 0; i < 6; i++) begin
    int set = (i * 29 + 3) % SETS;
    for (int k = 0; k < NUM_WAYS + 2; k++)
    cp_write(3 % NUM_PORTS, set_line(set, 80 + k), 1'b0, '1, 3'(0));
    cp_read(3 % NUM_PORTS, line_addr(400, set), 1'b1, '1, 3'(0));
  end
  drain();
endtask

// DR-4: a read, a write and an atomic at every offset around a fill and a B
task automatic t_dr4_event_sweep();
  longint t0;
  int fill_delay;
  int b_delay;
  mem_reorder = 0;
  mem_bank_busy = 0;
  mem_b_delay_min = 40;
  mem_b_delay_max = 40;
  wait_ready();

  // Probe the fill delay seen from the port
  t0 = cycle;
  cp_read(0, line_addr(600, 1), 1'b1, '1, 3'(0));
  drain();
  fill_delay = int'(mem_r_last[line_addr(600, 1)>>6] - t0);
  $display("fill returns %0d cycles after the request is queued", fill_delay);

  for (int d = -8; d <= 8; d++) begin
    bit [47:0] a = line_addr(601 + d + 8, (d + 8) * 3 % SETS);
    dsy_req r;
    cp_read(0, a, 1'b1, '1, 3'(0));
    wait_cycles(fill_delay + d);
    cp_read(1 % NUM_PORTS, a, 1'b1, {rand_mask32(), rand_mask32()}, 3'(0));
    cp_write(2 % NUM_PORTS, a, 1'b1, {rand_mask32(), rand_mask32()}, 3'(0));
    r = new_client(3 % NUM_PORTS, REQ_ATOMIC, 1'b0, a + 48'h8, 3'(0));
    r.aop = AOP_ADD;
    r.atype = ATYPE_I64;
    r.beat_data[0] = rand256();
    cp_req_q[3%NUM_PORTS].push_back(r);
    cp_read(3 % NUM_PORTS, a, 1'b1, '1, 3'(0));
    drain();
  end

  // Around the B of a write-back: the victim is not known, so every line of the set follows
  for (int d = -8; d <= 8; d++) begin
    int set = (100 + d + 8) % SETS;
    longint base = 700 + (d + 8) * 40;
    longint tw;
    int aw0;
    for (int j = 0; j < NUM_WAYS; j++)
    cp_write(j % NUM_PORTS, line_addr(base + j, set), 1'b0, 64'h00FF_FFFF, 3'(0));
    drain();
    aw0 = mem_aw_log_cycle.size();
    cp_write(0, line_addr(base + NUM_WAYS, set), 1'b0, 64'hFFFF_FFFF, 3'(0));
    while (mem_aw_log_cycle.size() == aw0) @(posedge clk);
    wait_cycles(40 + d);
    for (int j = 0; j < NUM_WAYS; j++)
    if (j % 2) cp_read(j % NUM_PORTS, line_addr(base + j, set), 1'b1, '1, 3'(0));
    else cp_write(j % NUM_PORTS, line_addr(base + j, set) + 48'h40, 1'b0, 64'hFFFF_FFFF, 3'(0));
    drain();
  end
endtask

// DR-9: one response port held not ready during its fills, then writes to the same lines
task automatic t_dr9_blocked_port();
  wait_ready();
  cp_rsp_ready_pct[0] = 0;
  for (int i = 0; i < 48; i++) cp_read(0, line_addr(800, i * 5 % SETS), 1'b1, '1, 3'(0));
  wait_cycles(mem_latency + 300);
  for (int i = 0; i < 48; i++) begin
    cp_write(1 % NUM_PORTS, line_addr(800, i * 5 % SETS), 1'b1, {rand_mask32(), rand_mask32()},
             3'(0));
    cp_read(2 % NUM_PORTS, line_addr(800, i * 5 % SETS), 1'b1, '1, 3'(0));
  end
  for (int i = 0; i < 200; i++) rand_client(3 % NUM_PORTS, 820, 64, 30, 3'(0));
  wait_cycles(600);
  if (outstanding == 0) sb_fail("blocked port drained with ready low");
  cp_rsp_ready_pct[0] = 100;
  drain();
endtask

// Host I/O write behind a miss to another line: visible in arrival order, B after
task automatic t_hio_order();
  wait_ready();
  for (int i = 0; i < 4; i++) begin
    bit [47:0] a = line_addr(900 + i, 7 + i);
    bit [47:0] b = line_addr(910 + i, 8 + i);
    bit [47:0] c = line_addr(920 + i, 9 + i);
    dsy_req wa, wb, wc;
    cp_read(0, a, 1'b1, '1, 3'(0));
    wait_cycles(30);
    wa = axi_burst(AXI_HIO, 1'b1, 8'(1), a, 1, 3'(0));
    wb = axi_burst(AXI_HIO, 1'b1, 8'(2), b, 3, 3'(0));
    wc = axi_burst(AXI_HIO, 1'b1, 8'(1), c, 0, 3'(0));
    axi_wr_q[AXI_HIO].push_back(wa);
    axi_wr_q[AXI_HIO].push_back(wb);
    axi_wr_q[AXI_HIO].push_back(wc);
    for (int j = 0; j < 20; j++) begin
      cp_read(1 % NUM_PORTS, b, 1'b0, '1, 3'(0));
      cp_read(2 % NUM_PORTS, c + 48'h20, 1'b0, '1, 3'(0));
      wait_cycles(15);
    end
    drain();
    if (wa.chunks[0].commit_cycle <= mem_r_last[a[47:6]])
      sb_fail("host write to a line with a pending fill committed before the fill");
    $display("host writes: A committed at %0d (fill %0d), B at %0d, C at %0d",
             wa.chunks[0].commit_cycle, mem_r_last[a[47:6]], wb.chunks[0].commit_cycle,
             wc.chunks[0].commit_cycle);
  end

  // Long random host write stream mixed with misses
  axi_bready_pct[AXI_HIO] = 60;
  for (int i = 0; i < 60; i++) begin
    bit [47:0] a = 48'h2000_0000 + 48'(($urandom % 64) * 128);
    if (i % 3 == 0)
      cp_read(i % NUM_PORTS, 48'h2000_0000 + 48'(($urandom % 64) * 128), 1'b1, '1, 3'(0));
    axi_wr_q[AXI_HIO].push_back(axi_burst(AXI_HIO, 1'b1, 8'($urandom % 4), a, $urandom % 8, 3'(0)));
  end
  drain();
  axi_bready_pct[AXI_HIO] = 100;
endtask

// Random legal bursts on both AXI ports with client traffic on the same lines
function automatic dsy_req rand_axi(int port, bit wr, int max_len);
  int page = $urandom % 16;
  int start = $urandom % 128;
  int len = $urandom % (max_len + 1);
  dsy_req r;
  if (start + len > 127) len = 127 - start;
  r = axi_burst(port, wr, 8'($urandom % 4), 48'h1000_0000 + 48'(page * 4096 + start * 32), len,
                rand_part());
  if (wr)
    foreach (r.wstrb[i])
    case ($urandom % 10)
      0: r.wstrb[i] = $urandom;
      1: r.wstrb[i] = '0;
      default: ;
    endcase
  return r;
endfunction

task automatic t_axi_bursts();
  axi_rready_pct = '{70, 80};
  axi_bready_pct = '{70, 80};
  wait_ready();
  for (int i = 0; i < 120; i++) begin
    int port = $urandom % 2;
    if ($urandom % 2) axi_wr_q[port].push_back(rand_axi(port, 1'b1, (i % 10 == 0) ? 127 : 15));
    else axi_rd_q[port].push_back(rand_axi(port, 1'b0, (i % 10 == 0) ? 127 : 15));
    if (i % 2 == 0) begin
      bit [47:0] a = 48'h1000_0000 + 48'(($urandom % 16) * 4096 + ($urandom % 64) * 64);
      if ($urandom % 2) cp_write(rand_port(), a, 1'b1, {rand_mask32(), rand_mask32()}, rand_part());
      else cp_read(rand_port(), a, 1'b1, '1, rand_part());
    end
  end
  drain();
endtask

// Unsupported bursts get SLVERR and change nothing
task automatic t_axi_errors();
  bit [31:0] count;
  wait_ready();
  reg_write(REG_ERR_CTRL, 32'h1);
  if (NUM_PARTS == 8) set_enable(7, 1'b0);
  for (int i = 0; i < 12; i++) begin
    int port = i % 2;
    for (int wr = 0; wr < 2; wr++) begin
      bit [47:0] page = 48'h3000_0000 + 48'(i * 4096);
      dsy_req r = axi_burst(port, wr[0], 8'(i), page + 48'h40, 3, 3'(0));
      case (i % 6)
        0: r.burst = AXI_BURST_FIXED;
        1: r.burst = AXI_BURST_WRAP;
        2: begin
          r.addr = page + 48'hFC0;
          r.len  = 3;
        end
        3: r.axsize = 3'd4;
        4: r.addr = page + 48'h50;
        default:
        if (NUM_PARTS < 8) r.user = {1'b0, 3'(NUM_PARTS)};
        else r.user = {1'b0, 3'(NUM_PARTS - 1)};
      endcase
      if (wr) axi_wr_q[port].push_back(r);
      else axi_rd_q[port].push_back(r);
      r = axi_burst(port, wr[0], 8'(i + 16), page + 48'h80, 1, 3'(0));
      if (wr) axi_wr_q[port].push_back(r);
      else axi_rd_q[port].push_back(r);
    end
  end
  drain();
  for (int i = 0; i < 12; i++) begin
    bit [47:0] page = 48'h3000_0000 + 48'(i * 4096);
    cp_read(i % NUM_PORTS, page + 48'h40, 1'b1, '1, 3'(0));
    cp_read(i % NUM_PORTS, page + 48'hFC0, 1'b1, '1, 3'(0));
    cp_read(i % NUM_PORTS, page + 48'h1000, 1'b1, '1, 3'(0));
  end
  drain();
  reg_read(REG_ERR_REQ, count);
  if (count != 24) sb_fail($sformatf("ERR_REQ counts %0d unsupported bursts, expected 24", count));
  if (NUM_PARTS == 8) set_enable(7, 1'b1);
endtask

// Malformed client requests get ERR and change nothing
task automatic t_malformed();
  bit [31:0] count;
  int expected = 80;
  wait_ready();
  reg_write(REG_ERR_CTRL, 32'h1);
  for (int i = 0; i < 80; i++) begin
    int port = i % NUM_PORTS;
    bit [47:0] a = line_addr(1100, i % 16);
    dsy_req r;
    cp_write(port, a, 1'b1, '1, 3'(0));
    r = new_client(port, REQ_READ, 1'b0, a, 3'(0));
    r.mask = 64'hFFFF_FFFF;
    r.malformed = 1;
    case (i % 8)
      0: r.opcode = 4'(3 + $urandom % 13);
      1: r.addr = a + 48'h10;
      2: begin
        r.size = 1'b1;
        r.addr = a + 48'h20;
      end
      3: r.mask = '0;
      4: r.mask = 64'h1_0000_0001;
      5: begin
        r.opcode = REQ_ATOMIC;
        r.aop = AOP_FADD;
        r.atype = ATYPE_I32;
      end
      6: begin
        r.opcode = REQ_ATOMIC;
        r.aop = AOP_ADD;
        r.atype = ATYPE_F16;
      end
      default: begin
        r.opcode = REQ_ATOMIC;
        r.aop = AOP_XOR;
        r.atype = ATYPE_I64;
        r.addr = a + 48'h4;
      end
    endcase
    if (i % 8 == 7 && NUM_PARTS < 8) begin
      r.opcode = REQ_READ;
      r.addr   = a;
      r.part   = 3'(NUM_PARTS);
    end
    cp_req_q[port].push_back(r);
    cp_read(port, a, 1'b1, '1, 3'(0));
  end
  drain();

  // Requests of a disabled partition are answered with ERR too
  if (NUM_PARTS > 1) begin
    set_enable(NUM_PARTS - 1, 1'b0);
    for (int i = 0; i < 16; i++) begin
      dsy_req r = new_client(
          i % NUM_PORTS, (i % 2) ? REQ_WRITE : REQ_READ, 1'b0, line_addr(1100, i), 3'(NUM_PARTS - 1)
      );
      r.mask = 64'hFFFF_FFFF;
      r.beat_mask[0] = '1;
      r.beat_data[0] = rand256();
      r.malformed = 1;
      cp_req_q[i%NUM_PORTS].push_back(r);
      cp_read(i % NUM_PORTS, line_addr(1100, i), 1'b0, 64'hFFFF_FFFF, 3'(0));
    end
    expected += 16;
    drain();
    set_enable(NUM_PARTS - 1, 1'b1);
  end
  if (st_malformed_err != expected)
    sb_fail($sformatf(
            "%0d malformed requests answered ERR, expected %0d", st_malformed_err, expected));
  reg_read(REG_ERR_REQ, count);
  if (count != expected) sb_fail($sformatf("ERR_REQ counts %0d, expected %0d", count, expected));
endtask

// Random traffic on every port
task automatic t_random_mix(int per_port);
  for (int i = 0; i < NUM_PORTS; i++) cp_rsp_ready_pct[i] = 50 + $urandom % 51;
  axi_rready_pct  = '{60, 90};
  axi_bready_pct  = '{90, 60};
  mem_b_delay_max = 60;
  wait_ready();
  for (int n = 0; n < per_port; n++) begin
    for (int p = 0; p < NUM_PORTS; p++) rand_client(p, 40, 160, 40, rand_part());
    if (n % 8 == 0) begin
      int port = $urandom % 2;
      dsy_req r = axi_burst(
          port,
          $urandom % 2,
          8'($urandom % 4),
          line_addr(
              40 + $urandom % 2, $urandom % 80
          ),
          $urandom % 8,
          rand_part()
      );
      if (r.kind == KIND_AXI_WR) axi_wr_q[port].push_back(r);
      else axi_rd_q[port].push_back(r);
    end
  end
  drain();
  flush_and_compare(0, 160 < SETS ? 160 : SETS, 500);
endtask

// Memory read and write errors
task automatic t_mem_errors();
  wait_ready();
  for (int i = 0; i < 16; i++) begin
    bit [47:0] a = line_addr(1300, i * 3 % SETS);
    mem_rerr_once[a[47:6]] = 1;
    cp_read(i % NUM_PORTS, a, 1'b1, '1, 3'(0));
    cp_read((i + 1) % NUM_PORTS, a + 48'h20, 1'b0, '1, 3'(0));
    cp_write((i + 2) % NUM_PORTS, a + 48'h40, 1'b0, 64'h0000_FF00, 3'(0));
  end
  drain();
  for (int i = 0; i < 16; i++) begin
    bit [47:0] a = line_addr(1300, i * 3 % SETS);
    cp_read(i % NUM_PORTS, a, 1'b1, '1, 3'(0));
    cp_read(i % NUM_PORTS, a + 48'h40, 1'b1, '1, 3'(0));
  end
  drain();

  // Write errors are only logged; the data still reaches memory in this model
  for (int k = 0; k < NUM_WAYS + 4; k++) begin
    mem_berr_once[set_line(13%SETS, k)>>7] = 1;
    cp_write(k % NUM_PORTS, set_line(13 % SETS, k), 1'b1, '1, 3'(0));
  end
  drain();
  mem_rerr_pct = 5;
  for (int n = 0; n < 60; n++)
    for (int p = 0; p < NUM_PORTS; p++) rand_client(p, 1400, 64, 30, 3'(0));
  drain();
  mem_rerr_pct = 0;
endtask

// R2-2: a long copy-engine read whose first chunk misses and the rest hit
task automatic t_r2_axi_miss_then_hits();
  wait_ready();
  for (int round = 0; round < 3; round++) begin
    bit [47:0] page = 48'h4000_0000 + 48'(round * 4096);
    axi_rready_pct[AXI_CE] = (round == 0) ? 100 : (round == 1 ? 30 : 5);
    for (int l = 1; l < 32; l++) begin
      cp_read(l % NUM_PORTS, page + 48'(l * 128), 1'b1, '1, 3'(0));
      cp_read((l + 1) % NUM_PORTS, page + 48'(l * 128 + 64), 1'b1, '1, 3'(0));
    end
    drain();
    axi_rd_q[AXI_CE].push_back(axi_burst(AXI_CE, 1'b0, 8'(round), page, 127, 3'(0)));
    axi_rd_q[AXI_CE].push_back(axi_burst(AXI_CE, 1'b0, 8'(round + 1), page + 48'h800, 63, 3'(0)));
    axi_rd_q[AXI_CE].push_back(axi_burst(AXI_CE, 1'b0, 8'(round), page + 48'h40, 120, 3'(0)));
    drain();
  end
  axi_rready_pct[AXI_CE] = 100;
endtask

// R2-6: a poisoned word written back stays poisoned
task automatic t_r2_poison_writeback();
  int set = 21 % SETS;
  bit [47:0] l = set_line(set, 0);
  int found = 0;
  wait_ready();
  mem_poison_word(l[47:6], 1);
  mem_poison_word(l[47:6] + 1, 6);
  cp_read(0, l, 1'b1, '1, 3'(0));
  cp_read(1 % NUM_PORTS, l + 48'h40, 1'b1, '1, 3'(0));
  drain();
  cp_write(0, l, 1'b0, {32'b0, 32'h00FF_0000}, 3'(0));
  cp_write(0, l + 48'h60, 1'b0, {32'b0, 32'h0000_00FF}, 3'(0));
  drain();
  for (int k = 1; k <= 2 * NUM_WAYS; k++)
    cp_write(k % NUM_PORTS, set_line(set, k), 1'b0, 64'hFFFF_FFFF, 3'(0));
  drain();
  wait_cycles(600);
  foreach (mem_w_log[i])
    if (mem_w_log[i].half[41:1] == l[47:7]) begin
      found++;
      if (mem_w_log[i].half[0] == 0 && !mem_w_log[i].user[1])
        sb_fail("poisoned word 1 written back without WUSER");
      if (mem_w_log[i].half[0] == 1 && !mem_w_log[i].user[6])
        sb_fail("poisoned word 6 written back without WUSER");
    end
  if (found == 0) sb_fail("the poisoned line was not written back");
  cp_read(0, l, 1'b1, '1, 3'(0));
  cp_read(1 % NUM_PORTS, l + 48'h40, 1'b1, '1, 3'(0));
  cp_read(2 % NUM_PORTS, l, 1'b0, 64'h0000_FF00, 3'(0));
  drain();
endtask

// Reset in mid-traffic, then an access in the first cycle the ports are ready
task automatic t_reset_mid_traffic();
  wait_ready();
  for (int round = 0; round < 3; round++) begin
    dsy_req first, first_axi;
    for (int n = 0; n < 40; n++)
    for (int p = 0; p < NUM_PORTS; p++) rand_client(p, 40, 64, 50, rand_part());
    for (int n = 0; n < 6; n++) begin
      axi_wr_q[AXI_HIO].push_back(axi_burst(AXI_HIO, 1'b1, 8'(n), line_addr(41, n), 7, 3'(0)));
      axi_rd_q[AXI_CE].push_back(axi_burst(AXI_CE, 1'b0, 8'(n), line_addr(41, n + 8), 7, 3'(0)));
    end
    wait_cycles(150 + $urandom % 400);
    $display("reset at cycle %0d with %0d requests outstanding", cycle, outstanding);
    clear_stimulus();
    rst_n <= 1'b0;
    in_reset = 1'b1;
    wait_cycles(3);
    sb_reset();
    cp_read(0, line_addr(40, 1), 1'b1, '1, 3'(0));
    first = last_req;
    first_axi = axi_burst(AXI_CE, 1'b0, 8'(9), line_addr(40, 2), 1, 3'(0));
    axi_rd_q[AXI_CE].push_back(first_axi);
    @(negedge clk);
    rst_n <= 1'b1;
    reset_cycle = cycle;
    @(posedge clk);
    in_reset = 1'b0;
    last_progress = cycle;
    begin
      bit [31:0] st;
      reg_read(REG_STATUS, st);
      if (st[0]) sb_fail("INIT_DONE set during the reset walk");
    end
    wait_ready();
    @(negedge clk);
    if (first.t_accept != ready_cycle)
      sb_fail($sformatf(
              "first request accepted at %0d, ports ready at %0d", first.t_accept, ready_cycle));
    $display("ports ready %0d cycles after reset; first request taken in that cycle",
             ready_cycle - reset_cycle);
    for (int n = 0; n < 20; n++)
    for (int p = 0; p < NUM_PORTS; p++) rand_client(p, 40, 64, 50, rand_part());
    drain();
    if (first_axi.t_accept == 0) sb_fail("copy-engine read not accepted after reset");
  end
endtask

// Targets
task automatic t_target_hit_latency();
  int n = 0;
  longint sum = 0;
  longint worst = 0;
  // Keep every response channel ready even under a run-wide +rsp_ready_pct, because a
  // held channel adds its own cycles and the target is for unloaded reads
  for (int i = 0; i < NUM_PORTS; i++) cp_rsp_ready_pct[i] = 100;
  wait_ready();
  for (int i = 0; i < 16; i++) cp_write(0, line_addr(1500, i), 1'b1, '1, 3'(0));
  drain();
  for (int i = 0; i < 16; i++) begin
    cp_read(i % NUM_PORTS, line_addr(1500, i), 1'b0, '1, 3'(0));
    drain();
    sum += last_req.t_first_rsp - last_req.t_accept + 1;
    if (last_req.t_first_rsp - last_req.t_accept + 1 > worst)
      worst = last_req.t_first_rsp - last_req.t_accept + 1;
    n++;
  end
  $display(
      "hit latency, handshake cycle counted as cycle 0 and the first beat's cycle included: mean %0.2f worst %0d",
      real'(sum) / n, worst);
  target("hit_latency_cycles", real'(worst), 14.0, 1'b0);
endtask

task automatic t_target_lookups();
  int lines = 256;
  int c0, c1;
  longint t0, t1;
  int base_hits;
  wait_ready();
  cp_max_outstanding = 128;
  for (int i = 0; i < lines; i++) begin
    cp_write(i % NUM_PORTS, line_addr(1600, i % SETS) + 48'(i / SETS * SETS * 128), 1'b1, '1,
             3'(0));
    cp_write((i + 1) % NUM_PORTS, line_addr(1600, i % SETS) + 48'(i / SETS * SETS * 128) + 48'h40,
             1'b1, '1, 3'(0));
  end
  drain();
  for (int n = 0; n < 500; n++)
    for (int p = 0; p < NUM_PORTS; p++) begin
      int i = $urandom % lines;
      bit [47:0] a = line_addr(
          1600, i % SETS
      ) + 48'(i / SETS * SETS * 128) + 48'(($urandom % 4) * 32);
      cp_read(p, a, 1'b0, '1, 3'(p % NUM_PARTS));
    end
  wait_cycles(300);
  c0 = st_hit;
  t0 = cycle;
  wait_cycles(2000);
  c1 = st_hit;
  t1 = cycle;
  drain();
  if (st_miss != 0) sb_fail("lookup target traffic missed");
  target("lookups_per_cycle", real'(c1 - c0) / real'(t1 - t0), 0.95, 1'b1);
endtask

task automatic t_target_stream();
  longint in_flight = 0;
  int b0, b1;
  longint t0, t1;
  wait_ready();
  cp_max_outstanding = 128;
  for (int n = 0; n < 240; n++)
    for (int p = 0; p < NUM_PORTS; p++) begin
      int i = n * NUM_PORTS + p;
      cp_read(p, 48'h5000_0000 + 48'(i * 64), 1'b1, '1,
              3'((i / 2) % NUM_PARTS));  // both halves of a line in one partition
    end
  while (mem_r_beats == 0) @(posedge clk);
  wait_cycles(400);
  b0 = mem_r_beats;
  t0 = cycle;
  u_dut.u_miss_stats.clear();
  for (int i = 0; i < 1200; i++) begin
    @(posedge clk);
    in_flight += u_mem.reads_in_flight();
  end
  b1 = mem_r_beats;
  t1 = cycle;
  u_dut.u_miss_stats.report();
  drain();
  $display("memory reads in flight during the window: %0.1f on average", real'(in_flight) / 1200.0);
  target("stream_read_bandwidth", real'(b1 - b0) / real'(t1 - t0), 0.90, 1'b1);
endtask


// Register map: identification, reset values, unmapped offsets
task automatic t_apb_regs();
  bit [31:0] d;
  bit err;
  bit [11:0] unmapped[5] = '{12'h01C, 12'h02C, 12'hFFC, 12'h002, 12'h105};
  wait_ready();
  reg_read(REG_ID, d);
  if (d != 32'h4453_4C32) sb_fail($sformatf("ID reads %h", d));
  reg_read(REG_VERSION, d);
  if (d != 32'h0001_0000) sb_fail($sformatf("VERSION reads %h", d));
  reg_read(REG_BUILD0, d);
  if (d != {8'(NUM_PORTS), 8'(NUM_WAYS), 16'(CAPACITY_KIB)})
    sb_fail($sformatf("BUILD0 reads %h", d));
  reg_read(REG_BUILD1, d);
  if (d != {8'd16, 8'(NUM_PARTS), 16'(NUM_MSHRS)}) sb_fail($sformatf("BUILD1 reads %h", d));
  reg_read(REG_BUILD2, d);
  if (d[15:0] != 16'd128) sb_fail($sformatf("BUILD2 reads %h", d));
  reg_read(REG_STATUS, d);
  if (d[0] != 1'b1) sb_fail("INIT_DONE is 0 while the ports are ready");
  for (int p = 0; p < NUM_PARTS; p++) begin
    int wq = 16 / NUM_PARTS;
    if (wq == 0) wq = 1;
    reg_read(reg_part(p, 0), d);
    if (d != 1) sb_fail($sformatf("PART_CTRL %0d reads %h", p, d));
    reg_read(reg_part(p, 1), d);
    if (d != (32'h1 << NUM_WAYS) - 1) sb_fail($sformatf("PART_WAYS %0d reads %h", p, d));
    reg_read(reg_part(p, 2), d);
    if (d != {8'b0, 8'(wq), 8'(NUM_MSHRS / NUM_PARTS), 8'(128 / NUM_PARTS)})
      sb_fail($sformatf("PART_QUOTA %0d reads %h", p, d));
    reg_read(reg_part(p, 3), d);
    if (d != 32'h0101) sb_fail($sformatf("PART_WEIGHT %0d reads %h", p, d));
  end

  // Unmapped offsets, unaligned addresses and partitions that are not built
  foreach (unmapped[i]) begin
    bit [11:0] a = unmapped[i];
    apb_read(a, d, err);
    if (!err || d != 0) sb_fail($sformatf("read of unmapped %h: PSLVERR %0d data %h", a, err, d));
    apb_write(a, 32'hFFFF_FFFF, err);
    if (!err) sb_fail($sformatf("write of unmapped %h without PSLVERR", a));
  end
  if (NUM_PARTS < 8) begin
    apb_read(reg_part(NUM_PARTS, 1), d, err);
    if (!err || d != 0) sb_fail("partition register beyond NUM_PARTS is mapped");
  end

  // Read-only registers ignore writes, read-write ones read back
  apb_write(REG_ID, 32'h0, err);
  if (err) sb_fail("write to ID got PSLVERR");
  reg_read(REG_ID, d);
  if (d != 32'h4453_4C32) sb_fail("write to ID changed it");
  reg_write(reg_part(0, 1), 32'hFFFF_0003);
  reg_read(reg_part(0, 1), d);
  if (d != 32'h3) sb_fail($sformatf("PART_WAYS reads back %h after writing 0xFFFF0003", d));
  reg_write(reg_part(0, 3), 32'hFFFF_7F05);
  reg_read(reg_part(0, 3), d);
  if (d != 32'h7F05) sb_fail($sformatf("PART_WEIGHT reads back %h", d));
  restore_partitions();

  // Traffic still runs after the configuration round trip
  for (int p = 0; p < NUM_PORTS; p++) rand_client(p, 40, 32, 50, rand_part());
  drain();
endtask

// Way masks, quotas and weights change under traffic; nothing may hang or lose data
task automatic t_config_under_traffic();
  int nsets = 128 < SETS ? 128 : SETS;
  wait_ready();
  for (int round = 0; round < 12; round++) begin
    for (int n = 0; n < 25; n++)
    for (int p = 0; p < NUM_PORTS; p++) rand_client(p, 40, nsets, 50, rand_part());
    if (round % 3 == 0)
      axi_wr_q[AXI_HIO].push_back(axi_burst(
                                  AXI_HIO, 1'b1, 8'(round), line_addr(40, round), 7, rand_part()));
    for (int k = 0; k < 6; k++) begin
      int p = $urandom % NUM_PARTS;
      wait_cycles(20 + $urandom % 120);
      case ($urandom % 3)
        0: begin
          bit [15:0] m = 16'($urandom) & 16'((32'h1 << NUM_WAYS) - 1);
          if (m == 0) m = 16'h1;
          set_ways(p, m);
        end
        1:
        reg_write(reg_part(p, 2), {
                  8'b0, 8'(p == 0 ? 1 + $urandom % 3 : $urandom % 4), 8'($urandom % (NUM_MSHRS / 2 + 1)), 8'(1 + $urandom % 32)
                  });
        default: reg_write(reg_part(p, 3), {16'b0, 8'(1 + $urandom % 255), 8'(1 + $urandom % 255)});
      endcase
    end

    // DR-3: an MSHR quota of zero while waiters are parked, then raised again
    if (round == 5) begin
      int p = NUM_PARTS - 1;
      for (int n = 0; n < 40; n++)
      cp_read(n % NUM_PORTS, line_addr(60 + n, n % nsets), 1'b1, '1, 3'(p));
      wait_cycles(10);
      reg_write(reg_part(p, 2), {8'b0, 8'd1, 8'd0, 8'd32});
      wait_cycles(400);
      reg_write(reg_part(p, 2), {8'b0, 8'd2, 8'(NUM_MSHRS / NUM_PARTS), 8'd16});
    end
  end
  restore_partitions();
  drain();
  flush_and_compare(0, nsets, 500);
endtask

// The background writer reads this flag, so it must not be a task variable that fork copies
bit dr10_busy;

// DR-10: a busy partition on even ways must not slow a quiet partition's hits
task automatic t_dr10_bank_isolation();
  int quiet_port = NUM_PORTS - 1;
  bit [2:0] quiet = 3'(NUM_PARTS > 1 ? 1 : 0);
  real alone, busy;
  int misses;
  wait_ready();
  if (NUM_PARTS > 1) begin
    set_ways(0, 16'h5555 & 16'((32'h1 << NUM_WAYS) - 1));
    set_ways(1, 16'hAAAA & 16'((32'h1 << NUM_WAYS) - 1));
  end
  for (int i = 0; i < 32; i++) begin
    cp_write(quiet_port, line_addr(1700, i * 4), 1'b1, '1, quiet);
    cp_write(quiet_port, line_addr(1700, i * 4) + 48'h40, 1'b1, '1, quiet);
  end
  drain();

  for (int phase = 0; phase < 2; phase++) begin
    longint sum = 0;
    misses = 0;
    dr10_busy = (phase == 1);
    fork
      while (dr10_busy) begin
        for (int p = 0; p < quiet_port; p++)
        if (cp_req_q[p].size() < 4) begin
          if ($urandom % 2) cp_write(p, line_addr(1800, 0), 1'b0, 64'hFFFF_FFFF, 3'(0));
          else
            cp_write(p, line_addr(1801 + $urandom % 64, ($urandom % 32) * 4), 1'b0, 64'hFFFF_FFFF,
                     3'(0));
        end
        @(posedge clk);
      end
    join_none
    wait_cycles(200);
    for (int i = 0; i < 150; i++) begin
      dsy_req r;
      cp_read(quiet_port, line_addr(1700, ($urandom % 32) * 4) + 48'(($urandom % 4) * 32), 1'b0, '1,
              quiet);
      r = last_req;
      while (!r.closed) @(posedge clk);
      sum += r.t_first_rsp - r.t_accept + 1;
      if (r.chunks[0].outcome != CS_HIT) misses++;
      wait_cycles(5);
    end
    dr10_busy = 0;
    drain();
    if (phase == 0) alone = real'(sum) / 150.0;
    else busy = real'(sum) / 150.0;
    if (misses != 0 && NUM_PARTS > 1)
      sb_fail($sformatf("%0d quiet reads missed: the busy partition took its ways", misses));
  end
  $display("quiet partition mean hit latency: %0.2f alone, %0.2f beside the busy partition", alone,
           busy);
  target("isolation_hit_latency_increase", busy - alone, 4.0, 1'b0);
  restore_partitions();
endtask

// R2-1 with a one-way partition, so the victim is known
task automatic t_r2_evict_exact();
  int p = NUM_PARTS - 1;
  wait_ready();
  set_ways(p, 16'h1);
  for (int k = 0; k <= 6; k++) begin
    int set = (200 + k * 5) % SETS;
    bit [47:0] x = line_addr(1900, set);
    dsy_req wr, rd;
    int found = 0;
    cp_write(0, x, 1'b1, {rand_mask32(), rand_mask32()}, 3'(p));
    cp_write(0, x + 48'h40, 1'b0, 64'h00FF_FF00, 3'(p));
    drain();
    wait_cycles(10);
    cp_write(0, line_addr(1901, set), 1'b0, 64'hFFFF_FFFF, 3'(p));
    wr = last_req;
    wait_cycles(k);
    cp_read(1 % NUM_PORTS, x, 1'b1, '1, 3'(p));
    rd = last_req;
    cp_read(1 % NUM_PORTS, x + 48'h40, 1'b1, '1, 3'(p));
    drain();
    // The read may commit first and hold the way with its fill, so the eviction and its
    // write-back can come after the drain
    for (int t = 0; t < 1000 && found == 0; t++) begin
      foreach (mem_w_log[i])
      if (mem_w_log[i].half[41:1] == x[47:7] && mem_w_log[i].cyc > wr.t_accept) found++;
      if (found == 0) wait_cycles(1);
    end
    if (found == 0) sb_fail("the only line of a one-way partition was not written back");
    $display("offset %0d: victim read accepted %0d cycles after the evicting write, outcome %0d",
             k, rd.t_accept - wr.t_accept, rd.chunks[0].outcome);
  end
  restore_partitions();
endtask

// A partition limited to two ways streams writes over its own dirty lines
task automatic t_dr1_narrow();
  int p = NUM_PARTS - 1;
  wait_ready();
  set_ways(p, 16'h3);
  for (int round = 0; round < 3; round++) begin
    for (int k = 0; k < 8; k++)
    for (int s = 0; s < 4; s++)
    cp_write((k + s) % NUM_PORTS, set_line((s * 23 + 1) % SETS, k), 1'b1, {
             rand_mask32(), rand_mask32()}, 3'(p));
    for (int k = 0; k < 8; k++)
    for (int s = 0; s < 4; s++)
    cp_read((k + s + 1) % NUM_PORTS, set_line((s * 23 + 1) % SETS, k), 1'b1, '1, 3'(p));
  end
  drain();
  restore_partitions();
endtask

`include "tests_atomic_err.svh"
`include "tests_maint_fair.svh"
`include "tests_host.svh"
`include "tests_cover.svh"
`include "tests_errors.svh"
`include "tests_poison.svh"
`include "tests_progress.svh"
`include "tests_fcov.svh"
`include "tests_review.svh"
`include "tests_hang.svh"
`include "tests_fprog.svh"
`include "tests_rsp_hold.svh"
`include "tests_cover2.svh"
`include "tests_fprog2.svh"
`include "tests_r6.svh"
`include "tests_r7.svh"
`include "tests_r8.svh"
`include "tests_soak.svh"
`include "tests_cover3.svh"
`include "tests_r8_wake.svh"
`include "tests_soak_drain.svh"
`include "tests_r4_4.svh"
`include "tests_res_wake.svh"
`include "tests_wb_bound.svh"

// Tests of this file, each started by an initial block of its own
`DSY_TEST("smoke", t_smoke())
`DSY_TEST("hits_misses", t_hits_misses())
`DSY_TEST("random_client", t_random_client(200, 96, 40))
`DSY_TEST("partial_fill", t_partial_fill())
`DSY_TEST("full_sector_write", t_full_sector_write())
`DSY_TEST("dirty_evict", t_dirty_evict())
`DSY_TEST("dr1_victim_order", t_dr1_victim_order())
`DSY_TEST("r2_evict_then_read", t_r2_evict_then_read())
`DSY_TEST("dr2_writeback_order", t_dr2_writeback_order())
`DSY_TEST("dr4_event_sweep", t_dr4_event_sweep())
`DSY_TEST("dr9_blocked_port", t_dr9_blocked_port())
`DSY_TEST("hio_order", t_hio_order())
`DSY_TEST("axi_bursts", t_axi_bursts())
`DSY_TEST("axi_errors", t_axi_errors())
`DSY_TEST("malformed", t_malformed())
`DSY_TEST("atomic_err", t_atomic_err())
`DSY_TEST("random_mix", t_random_mix(150))
`DSY_TEST("mem_errors", t_mem_errors())
`DSY_TEST("r2_axi_miss_then_hits", t_r2_axi_miss_then_hits())
`DSY_TEST("r2_poison_writeback", t_r2_poison_writeback())
`DSY_TEST("reset_mid_traffic", t_reset_mid_traffic())
`DSY_TEST("target_hit_latency", t_target_hit_latency())
`DSY_TEST("target_lookups", t_target_lookups())
`DSY_TEST("target_stream", t_target_stream())
`DSY_TEST("apb_regs", t_apb_regs())
`DSY_TEST("config_under_traffic", t_config_under_traffic())
`DSY_TEST("dr10_bank_isolation", t_dr10_bank_isolation())
`DSY_TEST("r2_evict_exact", t_r2_evict_exact())
`DSY_TEST("dr1_narrow", t_dr1_narrow())
`DSY_TEST("host_smoke", t_host_smoke())
`DSY_TEST("host_recall_before_grant_ack", t_host_recall_before_grant_ack())
`DSY_TEST("host_directory_set_race", t_host_directory_set_race())
`DSY_TEST("host_request_under_recall", t_host_request_under_recall())
`DSY_TEST("host_recall_cross_evict", t_host_recall_cross_evict())
`DSY_TEST("host_dir_evict", t_host_dir_evict())
`DSY_TEST("host_sys_read", t_host_sys_read())
`DSY_TEST("host_write_shared", t_host_write_shared())
`DSY_TEST("dr5_dir_set_pair", t_dr5_dir_set_pair())
`DSY_TEST("r2_5_recall_pool", t_r2_5_recall_pool())
`DSY_TEST("host_reset", t_host_reset())
`DSY_TEST("host_random", t_host_random(120))
`DSY_TEST("dr13_dir_parity", t_dr13_dir_parity())
`DSY_TEST("host_grant_stall", t_host_grant_stall())
`DSY_TEST("host_request_before_grant_ack", t_host_request_before_grant_ack())
