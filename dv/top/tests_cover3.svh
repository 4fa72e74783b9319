// Directed tests for send-back bins left empty by the rest of the suite

localparam longint COV3_HIO_TAG = 8700;
localparam int COV3_HIO_SET = 420;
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
// busy. Partition 1 holds the even ways of the set, so sector 0 of every one of its
// lines is in one bank. Atomics go to half of those lines and host I/O bursts to the
// other half, so the host I/O operations are not queued behind the atomics by line.
// A host I/O operation issued while the bank has no credit must be sent back NONE.
task automatic t_fcov_hio_bank_none();
  int bank = -1;
  int read_none = 0;
  int write_none = 0;
  bit [47:0] hot[$];
  bit [47:0] hio[$];
  longint since;
  wait_ready();
  cs_log.delete();
  cs_log_on = 1'b1;

  // Lines of partition 1 on the even ways of one set
  set_ways(0, 16'hAAAA);
  set_ways(1, 16'h5555);
  for (int k = 0; k < 8; k++)
    cp_write(k % NUM_PORTS, line_addr(COV3_HIO_TAG + 4 * k, COV3_HIO_SET), 1'b1, '1, 3'(1));
  for (int k = 0; k < 8; k++)
    cp_write((k + 1) % NUM_PORTS, line_addr(COV3_HIO_TAG + 4 * k, COV3_HIO_SET) + 48'd64, 1'b1,
             '1, 3'(1));
  drain();
  for (int k = 0; k < 8; k++) begin
    bit [47:0] a = line_addr(COV3_HIO_TAG + 4 * k, COV3_HIO_SET);
    dloc_t loc;
    data_loc(a, loc);
    if (bank < 0) bank = loc.bank;
    if (loc.bank != bank) continue;
    if (hot.size() <= hio.size()) hot.push_back(a);
    else hio.push_back(a);
  end
  if (hot.size() < 2 || hio.size() < 2)
    sb_fail($sformatf("%0d lines of set %0d in bank %0d", hot.size() + hio.size(), COV3_HIO_SET,
                      bank));

  // Atomics of every port with host I/O bursts among them
  since = cycle;
  for (int round = 0; round < COV3_HIO_ROUNDS; round++) begin
    for (int n = 0; n < 40; n++)
    for (int p = 0; p < NUM_PORTS; p++)
    cp_atomic(p, hot[$urandom%hot.size()] + 48'(($urandom % 4) * 8), AOP_ADD, ATYPE_I64, {
              $urandom, $urandom}, 0, 3'(1));
    wait_cycles(20);
    for (int n = 0; n < 16; n++) begin
      bit [47:0] a = hio[$urandom%hio.size()];
      if (n % 2 == 0) begin
        axi_wr_q[AXI_HIO].push_back(axi_burst(AXI_HIO, 1'b1, 8'(n % 4), a, 1, 3'(1)));
      end else begin
        axi_rd_q[AXI_HIO].push_back(axi_burst(AXI_HIO, 1'b0, 8'(n % 4), a, 1 + 2 * (n % 4 == 1),
                                              3'(1)));
      end
      wait_cycles(2);
    end
    drain();
  end
  cs_log_on = 1'b0;
  read_none = cov3_hio_none(1'b0, since);
  write_none = cov3_hio_none(1'b1, since);

  // Every line read back, then evicted and compared in memory
  foreach (hot[i]) cp_read(i % NUM_PORTS, hot[i], 1'b1, '1, 3'(1));
  foreach (hio[i]) cp_read((i + 1) % NUM_PORTS, hio[i], 1'b1, '1, 3'(1));
  drain();
  restore_partitions();
  flush_and_compare(COV3_HIO_SET, 1, 20000);
  $display("bank %0d: host I/O send-backs NONE, %0d read chunks and %0d writes", bank,
           read_none, write_none);
  if (read_none == 0) sb_fail("no host I/O read chunk was sent back NONE");
  if (write_none == 0) sb_fail("no host I/O write was sent back NONE");
endtask

`DSY_TEST("fcov_hio_bank_none", t_fcov_hio_bank_none())
