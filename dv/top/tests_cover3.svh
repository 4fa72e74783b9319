// Directed tests for send-back bins left empty by the rest of the suite

localparam longint COV3_HIO_TAG = 8700;
localparam int COV3_HIO_SET = 420;
localparam int COV3_HIO_SETS = 4;
localparam int COV3_HIO_ROUNDS = 4;

// Host I/O send-backs NONE of the given direction since a cycle, from the commit stream
function automatic int cov3_hio_none(bit write, longint since);
  int n = 0;
  foreach (cs_log[i]) begin
    cs_rec_t r = cs_log[i];
    if (r.cyc < since || r.src != 4'(src_hio) || !r.sb_valid || r.sb_reason != 4'd0) continue;
    if ((r.opc == 4'd1) == write) n++;
  end
  return n;
endfunction

// Host I/O reads and writes that hit lines of a bank that atomics of every port keep
// busy. Partition 1 holds the even ways of four even sets, so sector 0 of every one of
// its lines there is in one bank. Atomics go to most of those lines and host I/O bursts
// to four others, so the host I/O operations are not queued behind the atomics by line.
// The client ports take responses in only a fifth of the cycles to keep the atomics
// backed up in the data array. A host I/O operation issued while a bank it needs has no
// credit must be sent back NONE.
task automatic t_fcov_hio_bank_none();
  int bank = -1;
  int read_none = 0;
  int write_none = 0;
  int reasons[2][int];
  bit [47:0] hot[$];
  bit [47:0] hio[$];
  longint since;
  wait_ready();
  cs_log.delete();
  cs_log_on = 1'b1;

  // Lines of partition 1 on the even ways of four sets
  set_ways(0, 16'hAAAA);
  set_ways(1, 16'h5555);
  for (int s = 0; s < COV3_HIO_SETS; s++)
    for (int k = 0; k < 8; k++) begin
      bit [47:0] a = line_addr(COV3_HIO_TAG + 4 * k, COV3_HIO_SET + 2 * s);
      cp_write(k % NUM_PORTS, a, 1'b1, '1, 3'(1));
      cp_write((k + 1) % NUM_PORTS, a + 48'd64, 1'b1, '1, 3'(1));
    end
  drain();
  for (int s = 0; s < COV3_HIO_SETS; s++)
    for (int k = 0; k < 8; k++) begin
      bit [47:0] a = line_addr(COV3_HIO_TAG + 4 * k, COV3_HIO_SET + 2 * s);
      dloc_t loc;
      data_loc(a, loc);
      if (bank < 0) bank = loc.bank;
      if (loc.bank != bank) continue;
      if (s == 0 && k >= 4) hio.push_back(a);
      else hot.push_back(a);
    end
  if (hot.size() < 8 || hio.size() < 2)
    sb_fail($sformatf(
            "%0d lines for atomics and %0d for host I/O in bank %0d", hot.size(), hio.size(), bank
            ));

  // Atomics of every port with host I/O bursts among them
  since = cycle;
  for (int p = 0; p < NUM_PORTS; p++) cp_rsp_ready_pct[p] = 20;
  for (int round = 0; round < COV3_HIO_ROUNDS; round++) begin
    for (int n = 0; n < 40; n++)
    for (int p = 0; p < NUM_PORTS; p++)
    cp_atomic(p, hot[$urandom%hot.size()] + 48'(($urandom % 4) * 8), AOP_ADD, ATYPE_I64, {
              $urandom, $urandom}, 0, 3'(1));
    wait_cycles(10);
    for (int n = 0; n < 24; n++) begin
      bit [47:0] a = hio[$urandom%hio.size()];
      if (n % 2 == 0) begin
        axi_wr_q[AXI_HIO].push_back(axi_burst(
                                    AXI_HIO, 1'b1, 8'(n % 4), a, 1 + 2 * (n % 8 == 0), 3'(1)));
      end else begin
        axi_rd_q[AXI_HIO].push_back(axi_burst(
                                    AXI_HIO, 1'b0, 8'(n % 4), a, 1 + 2 * (n % 8 == 1), 3'(1)));
      end
      wait_cycles(4);
    end
    drain();
  end
  for (int p = 0; p < NUM_PORTS; p++) cp_rsp_ready_pct[p] = 100;
  cs_log_on = 1'b0;

  // Send-backs of host I/O operations by direction and reason
  foreach (cs_log[i]) begin
    cs_rec_t r = cs_log[i];
    int write = r.opc == 4'd1;
    if (r.cyc < since || r.src != 4'(src_hio) || !r.sb_valid) continue;
    if (!reasons[write].exists(r.sb_reason)) reasons[write][r.sb_reason] = 0;
    reasons[write][r.sb_reason]++;
  end
  for (int w = 0; w < 2; w++) begin
    string kind = w ? "writes" : "read chunks";
    foreach (reasons[w][reason])
    $display("host I/O %s sent back with reason %0d: %0d", kind, reason, reasons[w][reason]);
  end
  read_none  = cov3_hio_none(1'b0, since);
  write_none = cov3_hio_none(1'b1, since);

  // Every line read back, then evicted and compared in memory
  foreach (hot[i]) cp_read(i % NUM_PORTS, hot[i], 1'b1, '1, 3'(1));
  foreach (hio[i]) cp_read((i + 1) % NUM_PORTS, hio[i], 1'b1, '1, 3'(1));
  drain();
  restore_partitions();
  flush_and_compare(COV3_HIO_SET, 2 * COV3_HIO_SETS - 1, 20000);
  $display("bank %0d, %0d lines of atomics and %0d of host I/O", bank, hot.size(), hio.size());
  $display("host I/O send-backs NONE: %0d read chunks, %0d writes", read_none, write_none);
  if (read_none == 0) sb_fail("no host I/O read chunk was sent back NONE");
  if (write_none == 0) sb_fail("no host I/O write was sent back NONE");
endtask

`DSY_TEST("fcov_hio_bank_none", t_fcov_hio_bank_none())
