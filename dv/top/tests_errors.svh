// Error paths from every source under traffic, included in dsy_top_tests.svh

// Background traffic
// Client reads and writes on sets 0 to 63 run while the directed errors are
// injected on sets 300 and up, so the error log sees only the injected events.
bit err_bg_on;

task automatic err_bg_start();
  err_bg_on = 1'b1;
  fork
    while (err_bg_on) begin
      for (int p = 0; p < NUM_PORTS; p++)
        if (cp_req_q[p].size() < 2) rand_client(p, 4600, 64, 40, rand_part());
      repeat (2) @(posedge clk);
    end
  join_none
endtask

task automatic err_bg_stop();
  err_bg_on = 1'b0;
  drain();
endtask

// Random traffic from every source on the lines a test has used
task automatic err_traffic(bit [47:0] lines[$], int rounds);
  for (int n = 0; n < rounds; n++) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      bit [47:0] a = lines[$urandom % lines.size()] + 48'(($urandom % 4) * 32);
      case ($urandom % 3)
        0: cp_write(p, a, 1'b0, {32'b0, rand_mask32()}, rand_part());
        1: cp_read(p, a & ~48'h3F, 1'b1, {rand_mask32(), rand_mask32()}, rand_part());
        default: cp_read(p, a, 1'b0, {32'b0, rand_mask32()}, rand_part());
      endcase
    end
    if (n % 4 == 0) begin
      int port = $urandom % 2;
      bit wr = $urandom % 2;
      dsy_req r = axi_burst(port, wr, 8'(64 + $urandom % 4), lines[$urandom % lines.size()],
                            $urandom % 4, rand_part());
      if (wr) axi_wr_q[port].push_back(r);
      else axi_rd_q[port].push_back(r);
    end
  end
  drain();
endtask

function automatic dsy_req err_axi_read(int port, bit [7:0] id, bit [47:0] addr, int len,
                                        bit [2:0] part);
  dsy_req r = axi_burst(port, 1'b0, id, addr, len, part);
  axi_rd_q[port].push_back(r);
  return r;
endfunction

function automatic dsy_req err_axi_write(int port, bit [7:0] id, bit [47:0] addr, int len,
                                         bit [2:0] part);
  dsy_req r = axi_burst(port, 1'b1, id, addr, len, part);
  axi_wr_q[port].push_back(r);
  return r;
endfunction

// One read of a half from a client port, the copy engine or host I/O
function automatic dsy_req err_half_read(int source, int index, bit [47:0] a);
  case (source)
    0: begin
      cp_read(index % NUM_PORTS, a, 1'b1, '1, 3'(index % NUM_PARTS));
      return last_req;
    end
    1: return err_axi_read(AXI_CE, 8'(32 + index % 16), a, 1, 3'(index % NUM_PARTS));
    default: return err_axi_read(AXI_HIO, 8'(48 + index % 16), a, 1, 3'(index % NUM_PARTS));
  endcase
endfunction

// Wait for a request's chunk to commit
task automatic err_wait_commit(dsy_req r, string what, longint limit = 20000);
  longint start = cycle;
  while (r.chunks.size() == 0 || !r.chunks[0].done) begin
    @(posedge clk);
    if (cycle - start > limit)
      sb_fail($sformatf("%s: a read of source %0d did not commit within %0d cycles", what, r.src,
                        limit));
  end
endtask

// Wait for a write to be sent back behind the fill of its line
task automatic err_wait_fill_sendback(dsy_req w, string what, longint limit = 20000);
  bit [47:0] k = pend_key(w.src, 1'b1, w.addr[47:7]);
  longint start = cycle;
  while (!(w.chunks.size() > 0 && last_sb_cycle.exists(k) && last_sb_cycle[k] >= w.t_accept &&
           last_sb_reason[k] == WAIT_MSHR)) begin
    @(posedge clk);
    if (w.chunks.size() > 0 && w.chunks[0].done)
      sb_fail($sformatf("%s: the partial write committed while the fill was pending", what));
    if (cycle - start > limit)
      sb_fail($sformatf("%s: the partial write was not sent back within %0d cycles", what, limit));
  end
endtask

// Memory read errors on a fill that reads of all three sources wait for
task automatic t_err_fill_sources();
  bit [47:0] used[$];
  wait_ready();
  reg_write(REG_IRQ_ENABLE, 32'h1);
  err_bg_start();
  for (int i = 0; i < 6; i++) begin
    bit [47:0] a = line_addr(4700 + i, 300 + i * 5) + 48'(i % 2 * 64);
    bit [41:0] h = a[47:6];
    dsy_req reads[$];
    dsy_req w = null;
    longint t0;
    int waited = 0;
    string what = $sformatf("memory read error %0d", i);
    used.push_back({a[47:7], 7'b0});
    clear_err_log();
    mem_rerr_once[h] = 1;

    // Three reads in turn, then from round 3 on a partial write behind them.
    // The failing beat is held until all of them have met the pending fill.
    // The ports' order is free, and a read that arrived after the repair would
    // fetch the half again and leave it valid for the reads below.
    mem_r_hold[h] = 1;
    for (int k = 0; k < 3; k++) reads.push_back(err_half_read((i + k) % 3, i, a));
    foreach (reads[k]) err_wait_commit(reads[k], what);
    if (i >= 3) begin
      cp_write((i + 1) % NUM_PORTS, a + 48'h20, 1'b0, {32'b0, 32'h00FF_F00F}, 3'(0));
      w = last_req;
      err_wait_fill_sendback(w, what);
    end
    mem_r_hold.delete(h);
    foreach (reads[k]) wait_closed(reads[k]);
    if (w != null) wait_closed(w);
    if (!mem_rerr_at.exists(h)) sb_fail($sformatf("%s: the memory returned no error", what));

    // Every read that missed before the failed beat waited for it
    foreach (reads[k]) begin
      dsy_chunk c = reads[k].chunks[0];
      if (c.outcome != CS_MISS || c.commit_cycle >= mem_rerr_at[h][0]) continue;
      waited++;
      if (!reads[k].rsp_err)
        sb_fail($sformatf("%s: a read of source %0d waited for the failed fill and got no error",
                          what, reads[k].src));
    end
    if (waited < 3)
      sb_fail($sformatf("%s: only %0d of 3 reads waited for the failed fill", what, waited));
    expect_err_event(what, ERRSRC_MEMRD_TB, 1'b1, a[47:7]);

    // Sectors restored: each source reads the half again from memory
    clear_err_log();
    t0 = cycle;
    reads.delete();
    for (int k = 0; k < 3; k++) reads.push_back(err_half_read((i + k + 1) % 3, i + 1, a));
    foreach (reads[k]) wait_closed(reads[k]);
    foreach (reads[k])
      if (reads[k].rsp_err)
        sb_fail($sformatf("%s: read of source %0d after the error answered with an error", what,
                          reads[k].src));
    if (ar_count_line(a[47:7], t0) == 0)
      sb_fail($sformatf("%s: the half was not fetched again after the error", what));
    expect_no_err_event({what, ", read again"});
    $display("%s: %0d of 3 reads waited for the failed fill", what, waited);
  end
  err_bg_stop();
  err_traffic(used, 40);
endtask

// Correctable and uncorrectable data errors read by the copy engine and host I/O
task automatic t_err_data_axi();
  bit [47:0] used[$];
  wait_ready();
  reg_write(REG_IRQ_ENABLE, 32'h1);
  err_bg_start();
  for (int i = 0; i < 8; i++) begin
    bit double = i % 2;
    int port = (i / 2) % 2;
    bit [47:0] a = line_addr(4710 + i, 330 + i * 3);
    bit [47:0] w = a + 48'((i * 5 % 16) * 8);
    bit [47:0] half = {w[47:6], 6'b0};
    logic [71:0] flip = double ? (one_bit(4 + i) | one_bit(41 + i)) : one_bit(i * 9);
    logic [71:0] orig, after;
    dsy_req r;
    string what = $sformatf("%0d-bit error read by AXI port %0d, round %0d", double ? 2 : 1, port,
                            i);
    used.push_back(a);
    cp_write(i % NUM_PORTS, a, 1'b1, '1, 3'(0));
    r = last_req;
    cp_write(i % NUM_PORTS, a + 48'h40, 1'b1, '1, 3'(0));
    wait_closed(last_req);
    wait_closed(r);
    clear_err_log();
    inject_data(w, flip, orig);
    r = err_axi_read(port, 8'(80 + i), half, 1, 3'(0));
    wait_closed(r);
    if (r.rsp_err != double)
      sb_fail($sformatf("%s: SLVERR %0d on the read", what, r.rsp_err));
    expect_err_event(what, ERRSRC_DATA_TB, double, w[47:7]);
    expect_syndrome(what, flip);
    if (!double) begin
      stored_word(w, after);
      if (after != orig)
        sb_fail($sformatf("%s: word not rewritten: %h, written as %h", what, after, orig));
    end else begin
      // The other port sees the poison too, and a full write over it clears it
      clear_err_log();
      r = err_axi_read(1 - port, 8'(96 + i), half, 1, 3'(0));
      wait_closed(r);
      if (!r.rsp_err) sb_fail($sformatf("%s: second read of the poisoned word got OKAY", what));
      expect_err_event({what, ", other port"}, ERRSRC_DATA_TB, 1'b1, w[47:7]);
      r = err_axi_write(AXI_HIO, 8'(112 + i), half, 1, 3'(0));
      wait_closed(r);
    end
    clear_err_log();
    r = err_axi_read(1 - port, 8'(96 + i), half, 1, 3'(0));
    wait_closed(r);
    if (r.rsp_err) sb_fail($sformatf("%s: read after the repair got SLVERR", what));
    expect_no_err_event({what, ", read again"});
  end
  err_bg_stop();
  err_traffic(used, 40);
endtask

// Tag parity errors met by a copy-engine read and a host I/O write
task automatic t_err_tag_axi();
  bit [47:0] used[$];
  wait_ready();
  reg_write(REG_IRQ_ENABLE, 32'h1);
  err_bg_start();
  for (int i = 0; i < 6; i++) begin
    bit dirty = i % 2;
    int set = 360 + i * 3;
    bit [47:0] a = line_addr(4720, set);
    int way;
    int flip_bit = (i < 2) ? TB_TAG_W : (i < 4 ? 0 : TE_STATE_LO + 1);
    dsy_req r, r1;
    string what = $sformatf("tag parity error on a %s line met by %s, bit %0d",
                            dirty ? "dirty" : "clean", dirty ? "host I/O" : "the copy engine",
                            flip_bit);
    used.push_back(a);
    if (dirty) cp_write(i % NUM_PORTS, a, 1'b1, '1, 3'(0));
    else cp_read(i % NUM_PORTS, a, 1'b1, '1, 3'(0));
    r = last_req;
    if (dirty) cp_write(i % NUM_PORTS, a + 48'h40, 1'b1, '1, 3'(0));
    else cp_read(i % NUM_PORTS, a + 48'h40, 1'b1, '1, 3'(0));
    wait_closed(r);
    wait_closed(last_req);
    find_way(a, way);
    if (way < 0) sb_fail($sformatf("%s: line not cached", what));
    clear_err_log();
    @(negedge clk);
    tag_probe(set, way, 64'h1 << flip_bit);

    // Dirty bytes of the way are lost, so memory is what the line holds now
    if (dirty)
      for (int k = 0; k < 2; k++) begin
        img_data[a[47:6]+k] = mem_get(a[47:6] + k);
        img_pois[a[47:6]+k] = mem_pget(a[47:6] + k);
        img_unk[a[47:6]+k]  = '0;
      end

    // One single-chunk operation meets the bad way
    if (dirty) r = err_axi_write(AXI_HIO, 8'(120 + i), a, 1, 3'(0));
    else r = err_axi_read(AXI_CE, 8'(120 + i), a, 1, 3'(0));
    wait_closed(r);
    if (!dirty && r.chunks[0].outcome != CS_MISS)
      sb_fail($sformatf("%s: read committed as outcome %0d", what, r.chunks[0].outcome));
    if (r.rsp_err) sb_fail($sformatf("%s: the operation got SLVERR", what));
    expect_err_event(what, ERRSRC_TAG_TB, dirty, a[47:7], -1, -1,
                     (flip_bit < TB_TAG_W) ? 41'(SETS - 1) : '1);

    // Both halves from the other AXI port and a client
    clear_err_log();
    r = err_axi_read(dirty ? AXI_CE : AXI_HIO, 8'(120 + i), a, 3, 3'(0));
    cp_read((i + 1) % NUM_PORTS, a + 48'h40, 1'b1, '1, 3'(0));
    r1 = last_req;
    wait_closed(r);
    wait_closed(r1);
    if (r.rsp_err || r1.rsp_err) sb_fail($sformatf("%s: a read after the error failed", what));
    expect_no_err_event({what, ", read again"});
  end
  err_bg_stop();
  err_traffic(used, 40);
endtask

// Host requests over a correctable data error and over a failed fill
task automatic t_err_host_request();
  wait_ready();
  reg_write(REG_IRQ_ENABLE, 32'h1);
  err_bg_start();
  for (int i = 0; i < 6; i++) begin
    bit [40:0] l = hline(1600 + i * 7, 0);
    bit [47:0] a = {l, 7'b0};
    bit by_memory = i % 2;
    longint t0;
    dsy_req r;
    string what = $sformatf("host %s over a %s, round %0d", (i / 2 % 2) ? "ReadUnique" :
                            "ReadShared", by_memory ? "memory read error" : "correctable error", i);
    clear_err_log();
    if (by_memory) begin
      mem_rerr_once[{l, 1'(i / 2 % 2)}] = 1;
    end else begin
      bit [47:0] w = a + 48'((i * 3 % 16) * 8);
      logic [71:0] orig, after;
      r = gpu_write(i % NUM_PORTS, l, 1'b0, '1, 3'(0));
      void'(gpu_write(i % NUM_PORTS, l, 1'b1, '1, 3'(0)));
      wait_closed(r);
      wait_closed(last_req);
      inject_data(w, one_bit(11 + i), orig);
      host_cmd((i / 2 % 2) ? HCMD_RU : HCMD_RS, l);
      host_quiesce();
      stored_word(w, after);
      if (after != orig)
        sb_fail($sformatf("%s: word not rewritten: %h, written as %h", what, after, orig));
      expect_err_event(what, ERRSRC_DATA_TB, 1'b0, l);
    end
    if (by_memory) begin
      // The grant follows without a second fetch, and the bytes of the failed half are undefined
      bit [41:0] bad = {l, 1'(i / 2 % 2)};
      int fetches = 0;
      t0 = cycle;
      img_unk[bad] = '1;
      host_cmd((i / 2 % 2) ? HCMD_RU : HCMD_RS, l);
      host_quiesce();
      img_unk[bad] = '0;
      if (!mem_rerr_at.exists(bad)) sb_fail($sformatf("%s: the memory returned no error", what));
      if (host_first_grant(l, t0) < 0) sb_fail($sformatf("%s: no grant", what));
      foreach (mem_ar_log_half[k])
        if (mem_ar_log_cycle[k] >= t0 && mem_ar_log_half[k] == bad) fetches++;
      if (fetches != 1)
        sb_fail($sformatf("%s: the failed half was fetched %0d times before the grant", what,
                          fetches));
      expect_err_event(what, ERRSRC_MEMRD_TB, 1'b1, l);
    end

    // A GPU write takes the line back from the host
    clear_err_log();
    r = gpu_write((i + 1) % NUM_PORTS, l, 1'(i % 2), {rand_mask32(), rand_mask32()}, 3'(0));
    wait_closed(r);
    host_quiesce();
    if (host_line(l).state != HS_I) host_fail(l, $sformatf("%s: host still holds the line", what));
    expect_no_err_event({what, ", GPU write after"});
  end
  err_bg_stop();
endtask

// A maintenance write-back answered with an error ends the command with ERROR
task automatic t_err_mnt_write();
  localparam int LINES = 8;
  bit [47:0] used[$];
  bit [40:0] first = line_addr(4800, 400) >> 7;
  wait_ready();
  for (int k = 0; k < LINES; k++) used.push_back({first + 41'(k), 7'b0});
  err_bg_start();
  for (int round = 0; round < 4; round++) begin
    // Rounds 0 and 3 fail one write-back, round 1 none, round 2 two
    int bad[$];
    bit [31:0] st, progress, wb, uncorr, info, lo, hi, irq_status;
    longint t0;
    dsy_req writes[$];
    if (round == 0) bad.push_back(3);
    if (round == 2) begin
      bad.push_back(0);
      bad.push_back(LINES - 1);
    end
    if (round == 3) bad.push_back(5);
    foreach (used[k]) begin
      cp_write(k % NUM_PORTS, used[k], 1'b1, '1, 3'(k % NUM_PARTS));
      writes.push_back(last_req);
      cp_write((k + 1) % NUM_PORTS, used[k] + 48'h40, 1'b1, {rand_mask32(), rand_mask32()},
               3'(k % NUM_PARTS));
      writes.push_back(last_req);
    end
    foreach (writes[k]) wait_closed(writes[k]);
    wait_cycles(20);
    clear_err_log();
    reg_write(REG_IRQ_STATUS, 32'hF);
    reg_write(REG_IRQ_ENABLE, 32'hD);
    foreach (bad[j]) mem_berr_once[first+41'(bad[j])] = 1;
    reg_write(REG_MNT_BASE_LO, {first[24:0], 7'b0});
    reg_write(REG_MNT_BASE_HI, {16'b0, first[40:25]});
    reg_write(REG_MNT_LINES, 32'(LINES));
    reg_write(REG_MNT_CMD, 32'(MNT_CLEAN));
    t0 = cycle;
    do begin
      wait_cycles(8);
      reg_read(REG_MNT_STATUS, st);
      if (cycle - t0 > 100000) sb_fail($sformatf("round %0d: command not done", round));
    end while (!(st & MNT_DONE));
    reg_read(REG_MNT_PROGRESS, progress);
    reg_read(REG_MNT_WB, wb);
    reg_read(REG_ERR_UNCORR, uncorr);
    reg_read(REG_ERR_INFO, info);
    reg_read(REG_ERR_ADDR_LO, lo);
    reg_read(REG_ERR_ADDR_HI, hi);
    reg_read(REG_IRQ_STATUS, irq_status);
    $display("maintenance write errors round %0d: status %h, %0d lines written back, ERR_UNCORR %0d, ERR_INFO %h, ERR_ADDR %h, IRQ_STATUS %h",
             round, st, wb, uncorr, info, {hi[15:0], lo}, irq_status);
    if (((st & MNT_ERROR) != 0) != (bad.size() != 0) || (st & MNT_BUSY))
      sb_fail($sformatf("round %0d: MNT_STATUS %h with %0d failed write-backs", round, st,
                        bad.size()));
    if (progress != LINES || wb != LINES)
      sb_fail($sformatf("round %0d: MNT_PROGRESS %0d and MNT_WB %0d", round, progress, wb));
    if (uncorr != 32'(bad.size()))
      sb_fail($sformatf("round %0d: ERR_UNCORR %0d", round, uncorr));
    if (irq_status[3:0] != {bad.size() != 0, 1'b1, 1'b0, bad.size() != 0})
      sb_fail($sformatf("round %0d: IRQ_STATUS %b", round, irq_status[3:0]));
    if (irq !== 1'b1) sb_fail($sformatf("round %0d: irq low at done", round));
    if (bad.size() != 0) begin
      bit [40:0] logged = {hi[15:0], lo} >> 7;
      bit found = 0;
      foreach (bad[j]) if (logged == first + 41'(bad[j])) found = 1;
      if (!info[31] || !info[16] || info[10:8] != ERRSRC_MEMWR_TB || !found)
        sb_fail($sformatf("round %0d: ERR_INFO %h ERR_ADDR %h", round, info, {hi[15:0], lo}));
    end

    // Every line was cleaned, and memory holds the image
    foreach (used[k])
      for (int half = 0; half < 2; half++)
        if (mem_compare({used[k][47:7], 1'(half)}) != 0)
          sb_fail($sformatf("round %0d: memory differs from the image in half %0d of line %h",
                            round, half, used[k][47:7]));
    reg_write(REG_IRQ_STATUS, 32'hF);
    wait_cycles(2);
    if (irq !== 1'b0) sb_fail($sformatf("round %0d: irq high after the status is cleared", round));
  end
  err_bg_stop();
  reg_write(REG_IRQ_ENABLE, 32'h1);
  err_traffic(used, 40);
endtask

// Malformed requests and unsupported bursts in the log, and unmapped APB
// accesses that must leave every register alone, all under traffic
task automatic t_err_req_apb();
  bit [47:0] used[$];
  int count = 0;
  err_regs_t e;
  bit [31:0] d, earlier;
  bit err;
  bit [11:0] holes[6] = '{12'h08C, 12'h0FC, 12'h214, 12'h2FC, 12'h400, 12'hFF0};
  wait_ready();
  reg_write(REG_IRQ_ENABLE, 32'hF);
  clear_err_log();
  reg_write(REG_IRQ_STATUS, 32'hF);
  err_bg_start();
  for (int i = 0; i < 8; i++) begin
    dsy_req reqs[$];
    bit [47:0] a = line_addr(4900 + i, 420 + i);
    used.push_back(a);

    // Rounds 0 to 5 one kind at a time, 6 and 7 every kind at once
    for (int kind = 0; kind < 3; kind++) begin
      dsy_req r;
      if (i < 6 && kind != i % 3) continue;
      case (kind)
        0: begin
          r = new_client((i + kind) % NUM_PORTS, REQ_READ, 1'b0, a, 3'(0));
          r.mask = (i % 2) ? 64'h1_0000_0000 : '0;
          r.malformed = 1;
          cp_req_q[r.src].push_back(r);
        end
        1: begin
          r = axi_burst(AXI_CE, 1'b0, 8'(130 + i), a, 3, 3'(0));
          r.burst = AXI_BURST_WRAP;
          axi_rd_q[AXI_CE].push_back(r);
        end
        default: begin
          r = axi_burst(AXI_HIO, 1'b1, 8'(140 + i), a + 48'h10, 1, 3'(0));
          axi_wr_q[AXI_HIO].push_back(r);
        end
      endcase
      reqs.push_back(r);
      count++;
    end
    foreach (reqs[k]) wait_closed(reqs[k]);
    foreach (reqs[k]) if (!reqs[k].malformed && !reqs[k].bad) sb_fail("an error case was legal");
    repeat (4) @(posedge clk);
    read_err_regs(e);
    if (e.req != 32'(count) || e.corr != 0 || e.uncorr != 0)
      sb_fail($sformatf("round %0d: ERR_REQ %0d ERR_CORR %0d ERR_UNCORR %0d, expected %0d, 0, 0", i,
                        e.req, e.corr, e.uncorr, count));
    if (!e.info[31] || e.info[10:8] != 0 || e.info[16])
      sb_fail($sformatf("round %0d: ERR_INFO %h after a malformed request", i, e.info));
    if (e.irq_status[3:0] != 0 || irq !== 1'b0)
      sb_fail($sformatf("round %0d: IRQ_STATUS %h irq %b after a malformed request", i,
                        e.irq_status, irq));
  end

  // Unaligned writes into live registers
  reg_read(REG_MNT_INTERVAL, earlier);
  apb_write(12'h019, 32'hFFFF_FFFF, err);
  reg_read(REG_MNT_INTERVAL, d);
  if (!err || d != earlier) sb_fail($sformatf("unaligned MNT_INTERVAL write: PSLVERR %0d, %h", err, d));
  apb_write(12'h101, 32'h0, err);
  reg_read(reg_part(0, 0), d);
  if (!err || d != 1) sb_fail($sformatf("unaligned PART_CTRL write: PSLVERR %0d, %h", err, d));
  apb_write(12'h026, 32'h0, err);
  reg_read(REG_IRQ_ENABLE, d);
  if (!err || d != 32'hF) sb_fail($sformatf("unaligned IRQ_ENABLE write: PSLVERR %0d, %h", err, d));
  apb_write(12'h031, 32'h1, err);
  reg_read(REG_ERR_REQ, d);
  if (!err || d != 32'(count))
    sb_fail($sformatf("unaligned ERR_CTRL write: PSLVERR %0d, ERR_REQ %0d", err, d));
  apb_write(12'h061, 32'h0, err);
  reg_read(REG_MNT_STATUS, d);
  if (!err || d != 0) sb_fail($sformatf("unaligned MNT_CMD write: PSLVERR %0d, MNT_STATUS %h", err, d));
  reg_read(12'h200, earlier);
  apb_write(12'h052, 32'h1, err);
  reg_read(12'h200, d);
  if (!err || d < earlier)
    sb_fail($sformatf("unaligned STAT_CTRL write: PSLVERR %0d, STAT_SLOTS %0d then %0d", err, earlier,
                      d));

  // Holes in the map
  foreach (holes[k]) begin
    bit [11:0] hole = holes[k];
    apb_write(hole, 32'hFFFF_FFFF, err);
    if (!err) sb_fail($sformatf("write of unmapped %h without PSLVERR", hole));
    apb_read(hole, d, err);
    if (!err || d != 0) sb_fail($sformatf("read of unmapped %h: PSLVERR %0d data %h", hole, err, d));
  end

  // PSLVERR is no error event
  read_err_regs(e);
  if (e.req != 32'(count) || e.corr != 0 || e.uncorr != 0 || e.irq_status[3:0] != 0 || irq !== 1'b0)
    sb_fail($sformatf("unmapped accesses changed the error log: ERR_REQ %0d IRQ_STATUS %h", e.req,
                      e.irq_status));
  err_bg_stop();
  reg_write(REG_IRQ_ENABLE, 32'h1);
  err_traffic(used, 40);
endtask

// Halves whose every memory read fails until the test takes them off
bit [41:0] err_sticky[$];

always @(posedge clk)
  foreach (err_sticky[i]) if (!mem_rerr_once.exists(err_sticky[i])) mem_rerr_once[err_sticky[i]] = 1;

function automatic dsy_req err_atomic(int port, bit [47:0] addr, bit [2:0] part);
  dsy_req r = atomic_req(port, addr, AOP_ADD, ATYPE_I64, 64'(port + 1), 0, part);
  cp_req_q[port].push_back(r);
  return r;
endfunction

// Atomics whose fetch ends in a memory read error, once or on every attempt.
// Each request has a cycle limit, so an atomic that retries without end fails the test.
task automatic t_err_atomic_fetch();
  localparam int LIMIT = 20000;
  bit [47:0] used[$];
  wait_ready();
  reg_write(REG_IRQ_ENABLE, 32'h1);
  err_bg_start();
  for (int i = 0; i < 10; i++) begin
    bit [47:0] a = line_addr(4750 + i, 440 + i * 3);
    bit [47:0] w = a + 48'(i % 2 * 64 + (i % 8) * 8);
    bit [41:0] h = w[47:6];
    dsy_req atomics[$];
    dsy_req reads[$];
    dsy_req r;
    int errors = 0;
    int kind = i % 5;
    string what;
    used.push_back(a);
    clear_err_log();
    case (kind)
      // One atomic alone on an absent line, every fetch failing
      0: begin
        what = "one atomic, persistent error";
        err_sticky.push_back(h);
        atomics.push_back(err_atomic(i % NUM_PORTS, w, 3'(0)));
      end
      // Atomics from four ports and reads from a client and the copy engine, every fetch failing
      1: begin
        what = "atomics and reads of one half, persistent error";
        err_sticky.push_back(h);
        for (int k = 0; k < 4; k++)
          atomics.push_back(err_atomic((i + k) % NUM_PORTS, w + 48'((k % 2) * 8 * (1 - i % 2)),
                                       3'(k % NUM_PARTS)));
        cp_read((i + 4) % NUM_PORTS, {h, 6'b0}, 1'b1, '1, 3'(0));
        reads.push_back(last_req);
        reads.push_back(err_axi_read(AXI_CE, 8'(150 + i), {h, 6'b0}, 1, 3'(0)));
      end
      // One failed fetch under two atomics: the one that fetched fails, the other runs
      2: begin
        what = "two atomics, one failed fetch";
        mem_rerr_once[h] = 1;
        atomics.push_back(err_atomic(i % NUM_PORTS, w, 3'(0)));
        wait_cycles(4);
        atomics.push_back(err_atomic((i + 1) % NUM_PORTS, w, 3'(0)));
      end
      // The other half fails under a read, the atomic's own half is good
      3: begin
        what = "atomic beside a failed fetch of the other half";
        err_sticky.push_back({h[41:1], ~h[0]});
        cp_read((i + 1) % NUM_PORTS, {h[41:1], ~h[0], 6'b0}, 1'b1, '1, 3'(0));
        reads.push_back(last_req);
        atomics.push_back(err_atomic(i % NUM_PORTS, w, 3'(0)));
      end
      // A persistent error on a line that is cached with one sector written
      default: begin
        what = "atomic on a missing sector, persistent error";
        cp_write(i % NUM_PORTS, {w[47:5] ^ 43'h1, 5'b0}, 1'b0, {32'b0, 32'hFFFF_FFFF}, 3'(0));
        wait_closed(last_req);
        err_sticky.push_back(h);
        atomics.push_back(err_atomic((i + 2) % NUM_PORTS, w, 3'(0)));
      end
    endcase

    foreach (atomics[k]) wait_closed(atomics[k], LIMIT);
    foreach (reads[k]) wait_closed(reads[k], LIMIT);
    begin
      bit [41:0] gone[$] = err_sticky;
      err_sticky.delete();
      foreach (gone[k]) mem_rerr_once.delete(gone[k]);
    end
    foreach (atomics[k]) if (atomics[k].rsp_err) errors++;
    $display("%s: %0d of %0d atomics answered ERR", what, errors, atomics.size());
    case (kind)
      0, 1, 4: begin
        if (errors != atomics.size())
          sb_fail($sformatf("%s: %0d of %0d atomics answered ERR", what, errors, atomics.size()));
        foreach (reads[k])
          if (!reads[k].rsp_err) sb_fail($sformatf("%s: a read got data with every fetch failing", what));
      end
      2: if (errors != 1) sb_fail($sformatf("%s: %0d atomics answered ERR, expected 1", what, errors));
      default: begin
        if (errors != 0) sb_fail($sformatf("%s: the atomic answered ERR", what));
        if (!reads[0].rsp_err) sb_fail($sformatf("%s: the read of the failing half got data", what));
      end
    endcase
    begin
      err_regs_t e;
      repeat (4) @(posedge clk);
      read_err_regs(e);
      if (e.uncorr == 0 || !e.info[31] || e.info[10:8] != ERRSRC_MEMRD_TB || !e.info[16] ||
          !e.irq_status[0] || irq !== 1'b1)
        sb_fail($sformatf("%s: ERR_UNCORR %0d ERR_INFO %h IRQ_STATUS %h irq %b", what, e.uncorr,
                          e.info, e.irq_status, irq));
    end

    // The word holds what the atomics that ran left in it
    clear_err_log();
    r = err_atomic((i + 3) % NUM_PORTS, w, 3'(0));
    wait_closed(r, LIMIT);
    if (r.rsp_err) sb_fail($sformatf("%s: atomic after the error answered ERR", what));
    cp_read((i + 4) % NUM_PORTS, {w[47:5], 5'b0}, 1'b0, 64'hFFFF_FFFF, 3'(0));
    r = last_req;
    wait_closed(r, LIMIT);
    if (r.rsp_err) sb_fail($sformatf("%s: read after the error answered ERR", what));
  end
  err_bg_stop();
  $display("atomics committed as ERROR after a failed fetch: %0d", st_atomic_fetch_err);
  err_traffic(used, 40);
endtask

`DSY_TEST("err_fill_sources", t_err_fill_sources())
`DSY_TEST("err_data_axi", t_err_data_axi())
`DSY_TEST("err_tag_axi", t_err_tag_axi())
`DSY_TEST("err_host_request", t_err_host_request())
`DSY_TEST("err_mnt_write", t_err_mnt_write())
`DSY_TEST("err_req_apb", t_err_req_apb())
`DSY_TEST("err_atomic_fetch", t_err_atomic_fetch())
