// Host error paths: poison on the host channels, persistent fetch errors and directory parity

localparam int ERRSRC_DIR_TB = 3;

// Directory way holding a line, or -1
function automatic int dir_way_of(bit [40:0] line);
  for (int w = 0; w < DIR_WAYS; w++) begin
    bit [35:0] e = dir_entry(w, dir_set_of(line));
    if ((e[31:30] != 0 || e[33]) && e[29:0] == line[40:11]) return w;
  end
  return -1;
endfunction

function automatic dsy_req axi_line_op(int port, bit wr, bit [7:0] id, bit [40:0] line, bit sys);
  dsy_req r = axi_burst(port, wr, id, {line, 7'b0}, 3, 3'(0));
  r.user[3] = sys;
  if (wr) axi_wr_q[port].push_back(r);
  else axi_rd_q[port].push_back(r);
  return r;
endfunction

// A directory parity error met by a copy-engine chunk, a host I/O chunk and a host request.
// Each operation names the line of the bad entry, so the line is recalled to invalid.
task automatic t_host_parity_sources();
  int flip_bits[6] = '{3, 35, 30, 32, 12, 7};
  string names[6] = '{
      "copy-engine write",
      "host I/O write",
      "copy-engine sys-scope read",
      "host I/O sys-scope read",
      "host ReadUnique",
      "host ReadUnique"
  };
  wait_ready();
  reg_write(REG_IRQ_ENABLE, 32'h1);
  for (int round = 0; round < 6; round++) begin
    bit [40:0] a = hline(1500 + round * 3, 0);
    bit exclusive = (round != 1 && round < 4);
    bit shared;
    int way;
    longint t0;
    dsy_req r;
    string what = $sformatf("round %0d, %s", round, names[round]);

    // The host holds the line, exclusive and dirty in some rounds
    host_cmd(exclusive ? HCMD_RU : HCMD_RS, a);
    if (exclusive && round % 2 == 1) host_cmd(HCMD_STORE, a);
    host_quiesce();
    way = dir_way_of(a);
    if (way < 0) host_fail(a, "no directory entry holds the line the host was granted");
    clear_err_log();
    dir_flip(way, dir_set_of(a), flip_bits[round]);
    $display("%s: flipped bit %0d of directory set %0d way %0d (line %h, host %s)", what,
             flip_bits[round], dir_set_of(a), way, a, host_line(a).state.name());

    // The operation that meets the bad entry
    t0 = cycle;
    case (round)
      0: r = axi_line_op(AXI_CE, 1'b1, 8'(20 + round), a, 1'b0);
      1: r = axi_line_op(AXI_HIO, 1'b1, 8'(20 + round), a, 1'b0);
      2: r = axi_line_op(AXI_CE, 1'b0, 8'(20 + round), a, 1'b1);
      3: r = axi_line_op(AXI_HIO, 1'b0, 8'(20 + round), a, 1'b1);
      default: host_cmd(HCMD_RU, a);
    endcase
    if (round < 4) wait_closed(r, 20000);
    drain();
    host_quiesce();

    // One recall, to invalid even where the operation alone would recall to shared
    if (host_recalls_since(a, t0, shared) != 1 || shared)
      host_fail(a, $sformatf("%s: expected one RecallToInvalid after the error", what));
    if (host_line(a).state != ((round >= 4) ? HS_E : HS_I))
      host_fail(a, $sformatf("%s: host holds the line %s", what, host_line(a).state.name()));
    if (round >= 4 && dir_way_of(a) < 0)
      host_fail(a, $sformatf("%s: the grant after the recall left no directory entry", what));
    expect_err_event(what, ERRSRC_DIR_TB, 1'b1, a);
    clear_err_log();

    // The line works normally afterwards
    if (round < 4) host_cmd(HCMD_RU, a);
    host_cmd(HCMD_STORE, a);
    host_quiesce();
  end
  host_final_check();
  host_stats();
endtask

// The case file host_parity_recall_over_grant: the grant of A is held in the grant
// channel, a bit of A's entry flips, and a sys-scope read of A meets the bad entry.
// The recall to invalid overtakes the grant, the host answers RecallAck and then
// keeps A shared with no directory entry.
task automatic t_host_parity_grant_overtaken();
  host_case_file("host_parity_recall_over_grant", 8);
  wait_ready();
  reg_write(REG_IRQ_ENABLE, 32'h1);
  for (int round = 0; round < 3; round++) begin
    bit [40:0] a = hline(1530 + round, 0);
    bit shared;
    int way;
    longint t0;
    dsy_req r;
    string what = $sformatf("overtaken grant, round %0d", round);

    // Grant of A held in the grant channel, after its HOST record
    host_hold_grants = 1'b1;
    host_cmd(HCMD_RS, a);
    t0 = cycle;
    while (!(ho_gnt_valid && ho_gnt_addr[47:7] == a && host_grant_owed(a))) begin
      @(posedge clk);
      if (cycle - t0 > 20000) host_fail(a, "grant not offered");
    end
    way = dir_way_of(a);
    if (way < 0) host_fail(a, "no directory entry for the line being granted");

    // Bad entry, then a sys-scope read of A
    host_parity_lines[a] = 1'b1;
    clear_err_log();
    dir_flip(way, dir_set_of(a), 3 + round);
    t0 = cycle;
    r = gpu_read(round % NUM_PORTS, a, 1'(round), 1'b1, 3'(0));
    wait_closed(r, 20000);
    if (host_recalls_since(a, t0, shared) != 1 || shared)
      host_fail(a, $sformatf("%s: expected one RecallToInvalid before the read", what));
    if (host_line(a).pending != HREQ_RS || !host_grant_owed(a))
      host_fail(a, $sformatf("%s: the grant was taken before the recall", what));

    // The grant arrives after the RecallAck
    host_hold_grants = 1'b0;
    host_quiesce();
    if (host_line(a).state != HS_S)
      host_fail(a, $sformatf("%s: host holds the line %s", what, host_line(a).state.name()));
    if (dir_way_of(a) >= 0)
      host_fail(a, $sformatf("%s: the directory has an entry for the overtaken grant", what));
    expect_err_event(what, ERRSRC_DIR_TB, 1'b1, a);
    clear_err_log();
    $display("%s: recall overtook the grant, host holds %h shared with no directory entry", what,
             a);

    // The host drops the untracked copy, and the line works normally again
    host_cmd(HCMD_EVICT, a);
    host_quiesce();
    host_parity_lines.delete(a);
    host_cmd(HCMD_RU, a);
    host_cmd(HCMD_STORE, a);
    host_quiesce();
  end
  host_final_check();
  host_stats();
endtask

// Persistent memory read errors under host requests and atomics. A host request
// that brought its line in is granted without a second fetch, and an atomic
// whose own fetch failed answers ERR and changes nothing.
task automatic t_host_fetch_persistent();
  localparam int LIMIT = 20000;
  string names[6] = '{
      "ReadShared alone",
      "ReadUnique, both halves failing",
      "ReadShared over a partly written sector",
      "atomic, then ReadShared of the same half",
      "ReadShared, then an atomic of the same half",
      "atomic alone"
  };
  wait_ready();
  reg_write(REG_IRQ_ENABLE, 32'h1);
  err_bg_start();
  for (int round = 0; round < 6; round++) begin
    bit [40:0] l = hline(1560 + round * 5, 0);
    bit [41:0] h = {l, 1'(round % 2)};
    bit [47:0] w = {h, 6'b0} + 48'((round % 8) * 8);
    bit host_req = (round != 5);
    bit use_atomic = (round >= 3);
    dsy_req atom;
    dsy_req r;
    longint t0;
    int fetches;
    string what = $sformatf("round %0d, %s", round, names[round]);
    clear_err_log();

    // Some GPU bytes in the failing sector before the miss
    if (round == 2) begin
      r = gpu_write(round % NUM_PORTS, l, h[0], 64'h0000_0000_0000_0FF0, 3'(0));
      wait_closed(r);
    end

    t0 = cycle;
    err_sticky.push_back(h);
    if (round == 1) err_sticky.push_back({l, ~h[0]});
    case (round)
      3: begin
        atom = err_atomic(round % NUM_PORTS, w, 3'(0));
        wait_cycles(4);
        host_cmd(HCMD_RS, l);
      end
      4: begin
        host_cmd(HCMD_RS, l);
        wait_cycles(4);
        atom = err_atomic(round % NUM_PORTS, w, 3'(0));
      end
      5: atom = err_atomic(round % NUM_PORTS, w, 3'(0));
      default: host_cmd(round == 1 ? HCMD_RU : HCMD_RS, l);
    endcase
    if (use_atomic) wait_closed(atom, LIMIT);
    if (host_req) host_quiesce(LIMIT);
    err_sticky.delete();
    mem_rerr_once.delete(h);
    mem_rerr_once.delete({l, ~h[0]});

    // Each operation fetched the failing half once at most
    fetches = 0;
    foreach (mem_ar_log_half[k]) if (mem_ar_log_cycle[k] >= t0 && mem_ar_log_half[k] == h) fetches++;
    $display("%s: %0d fetches of the failing half", what, fetches);
    if (fetches < 1 || fetches > (host_req ? 1 : 0) + (use_atomic ? 1 : 0))
      sb_fail($sformatf("%s: %0d fetches of the failing half", what, fetches));
    if (use_atomic)
      if (!atom.rsp_err) sb_fail($sformatf("%s: the atomic got data with every fetch failing", what));
    if (host_req) begin
      bit [15:0] expect_marks = (round == 1) ? 16'hFFFF : (16'hFF << (h[0] * 8));
      int k = -1;
      foreach (host_gnt_log_line[i])
        if (k < 0 && host_gnt_log_line[i] == l && host_gnt_log_cycle[i] >= t0) k = i;
      if (k < 0) sb_fail($sformatf("%s: no grant", what));

      // Every word of a failing half has an invalid byte, so all of them are poisoned
      if ((host_gnt_log_pois[k] & expect_marks) != expect_marks)
        sb_fail($sformatf("%s: grant poison %h, expected at least %h", what, host_gnt_log_pois[k],
                          expect_marks));
    end
    begin
      err_regs_t e;
      repeat (4) @(posedge clk);
      read_err_regs(e);
      if (e.uncorr == 0 || !e.info[31] || e.info[10:8] != ERRSRC_MEMRD_TB || !e.info[16] ||
          !e.irq_status[0] || irq !== 1'b1)
        sb_fail($sformatf("%s: ERR_UNCORR %0d ERR_INFO %h IRQ_STATUS %h irq %b", what, e.uncorr,
                          e.info, e.irq_status, irq));
    end
    clear_err_log();

    // The word reads its old value, and a GPU write takes the line back from the host
    cp_read((round + 1) % NUM_PORTS, {w[47:5], 5'b0}, 1'b0, 64'hFFFF_FFFF, 3'(0));
    r = last_req;
    wait_closed(r, LIMIT);
    if (r.rsp_err) sb_fail($sformatf("%s: read after the error answered ERR", what));
    r = gpu_write((round + 2) % NUM_PORTS, l, ~h[0], {rand_mask32(), rand_mask32()}, 3'(0));
    wait_closed(r, LIMIT);
    host_quiesce();
    if (host_line(l).state != HS_I) host_fail(l, $sformatf("%s: host still holds the line", what));
    expect_no_err_event({what, ", after"});
  end
  err_bg_stop();
  host_final_check();
  host_stats();
endtask

function automatic void host_poison_cmd(bit [40:0] line, bit [15:0] words);
  host_cmd_t c;
  c.kind = HCMD_POISON;
  c.line = line;
  c.words = words;
  host_cmd_q.push_back(c);
endfunction

// Two words of a line, one in each half
function automatic bit [15:0] poison_words(int round);
  return (16'h1 << (round * 3 % 8)) | (16'h100 << ((round * 5 + 2) % 8));
endfunction

// Sectors that hold a poisoned word, each logged once by a grant that reads them
function automatic int poison_sectors(bit [15:0] words);
  int n = 0;
  for (int sector = 0; sector < 4; sector++) if (words[sector*4+:4] != 0) n++;
  return n;
endfunction

// Reads of the whole line from a client port and the copy engine
task automatic poison_read_line(int port, bit [40:0] line, bit [7:0] id);
  dsy_req r;
  bit poisoned = img_line_pois(line) != 0;
  cp_read(port, {line, 7'b0}, 1'b1, '1, 3'(port % NUM_PARTS));
  cp_read((port + 1) % NUM_PORTS, {line, 7'h40}, 1'b1, '1, 3'((port + 1) % NUM_PARTS));
  r = axi_line_op(AXI_CE, 1'b0, id, line, 1'b0);
  drain();
  if (poisoned && !r.rsp_err)
    sb_fail($sformatf("copy-engine read of poisoned line %h answered OKAY", line));
endtask

// Evict a line to memory by reading fresh lines of its cache set, then check
// that memory holds every poisoned word as poison
task automatic poison_flush(bit [40:0] line, bit [15:0] words);
  int set = int'(line % SETS);
  for (int k = 0; k < 2 * NUM_WAYS; k++)
    cp_read(k % NUM_PORTS, line_addr(900 + k, set), 1'b0, 64'h1, 3'(k % NUM_PARTS));
  drain();
  for (int w = 0; w < 16; w++)
    if (words[w] && !mem_pget({line, 1'(w / 8)})[w%8])
      sb_fail($sformatf("line %h word %0d reached memory without its poison", line, w));
  for (int hf = 0; hf < 2; hf++)
    if (mem_compare({line, 1'(hf)}) != 0)
      sb_fail($sformatf("line %h half %0d: memory differs from the image", line, hf));
endtask

// Memory poison (RUSER) reaches a grant: from an absent line, a line filled by
// GPU reads, and a dirty line where a GPU write replaced one poisoned word
task automatic t_host_poison_grant();
  wait_ready();
  for (int round = 0; round < 6; round++) begin
    bit [40:0] l = hline(1600 + round * 3, 0);
    bit [15:0] words = poison_words(round);
    bit [15:0] left = words;
    bit unique_req = (round >= 3);
    int grants0 = st_host_gnt_pois;
    dsy_req r;
    string what = $sformatf("round %0d", round);
    for (int w = 0; w < 16; w++) if (words[w]) mem_poison_word({l, 1'(w / 8)}, w % 8);

    case (round % 3)
      1: begin
        what = {what, ", line filled by GPU reads"};
        poison_read_line(round % NUM_PORTS, l, 8'(40 + round));
      end
      2: begin
        int w = 0;
        while (!words[w]) w++;
        what = {what, ", one poisoned word overwritten by the GPU"};
        r = gpu_write(round % NUM_PORTS, l, 1'(w / 8), 64'hFF << ((w % 8) * 8), 3'(0));
        wait_closed(r);
        left[w] = 1'b0;
      end
      default: what = {what, ", absent line"};
    endcase

    // The grant marks exactly the poisoned words; the agent checks each one
    clear_err_log();
    host_cmd(unique_req ? HCMD_RU : HCMD_RS, l);
    host_quiesce();
    expect_err_event({what, ", grant"}, ERRSRC_DATA_TB, 1'b1, l, 0, poison_sectors(left));
    clear_err_log();
    if (st_host_gnt_pois != grants0 + 1)
      sb_fail($sformatf("%s: the grant carried no poison", what));
    if (host_line(l).pois != left)
      host_fail(l, $sformatf("%s: host marks %h, expected %h", what, host_line(l).pois, left));
    $display("%s: %s granted with words %h poisoned", what, unique_req ? "ReadUnique" :
             "ReadShared", left);

    // The host writes its copy back with the marks it was given
    if (unique_req) begin
      host_cmd(HCMD_STORE, l);
      host_cmd(HCMD_EVICT, l);
      host_quiesce();
    end
    poison_read_line((round + 2) % NUM_PORTS, l, 8'(50 + round));
    r = gpu_write((round + 3) % NUM_PORTS, l, 1'(round % 2), {rand_mask32(), rand_mask32()},
                  3'(0));
    wait_closed(r);
    host_quiesce();
  end
  host_final_check();
  host_stats();
endtask

// Host write-back poison (DirtyEvict, and RecallAckData after a recall to invalid
// and to shared) reaches a client read, an AXI read, a later grant and memory
task automatic t_host_poison_writeback();
  string names[3] = '{"DirtyEvict", "RecallAckData to invalid", "RecallAckData to shared"};
  wait_ready();
  for (int round = 0; round < 6; round++) begin
    bit [40:0] l = hline(1640 + round * 3, 0);
    bit [15:0] words = poison_words(round + 1);
    int kind = round % 3;
    int grants0;
    dsy_req r;
    string what = $sformatf("round %0d, %s", round, names[kind]);

    // The host owns the line and finds two words bad
    host_cmd(HCMD_RU, l);
    if (round >= 3) host_cmd(HCMD_STORE, l);
    host_poison_cmd(l, words);
    host_quiesce();

    clear_err_log();
    case (kind)
      0: host_cmd(HCMD_EVICT, l);
      1: begin
        int w = 0;
        while (words[w]) w++;
        r = gpu_write(round % NUM_PORTS, l, 1'(w / 8), 64'hFF << ((w % 8) * 8), 3'(0));
      end
      default: r = gpu_read(round % NUM_PORTS, l, 1'b0, 1'b1, 3'(0));
    endcase
    if (kind != 0) wait_closed(r);
    host_quiesce();
    if (host_line(l).state != (kind == 2 ? HS_S : HS_I))
      host_fail(l, $sformatf("%s: host holds the line %s", what, host_line(l).state.name()));
    if (img_line_pois(l) != words)
      sb_fail($sformatf("%s: the reference image has %h poisoned after the write-back, the host sent %h",
                        what, img_line_pois(l), words));

    // The write-back logs nothing, and the sys-scope read of half 0 logs its one sector
    if (kind == 2) expect_err_event({what, ", read after the write-back"}, ERRSRC_DATA_TB, 1'b1, l);
    else expect_no_err_event({what, ", write-back"});

    // GPU reads answer poison, and a grant from the array carries it
    poison_read_line((round + 1) % NUM_PORTS, l, 8'(60 + round));
    grants0 = st_host_gnt_pois;
    clear_err_log();
    host_cmd(HCMD_RU, l);
    host_cmd(HCMD_EVICT, l);
    host_quiesce();
    expect_err_event({what, ", later grant"}, ERRSRC_DATA_TB, 1'b1, l, 0, poison_sectors(words));
    clear_err_log();
    if (st_host_gnt_pois != grants0 + 1) sb_fail($sformatf("%s: the later grant carried no poison", what));

    // Eviction to memory carries it on WUSER, and a read from memory answers poison again
    poison_flush(l, words);
    poison_read_line((round + 3) % NUM_PORTS, l, 8'(70 + round));
    $display("%s: words %h poisoned through reads, a grant and memory", what, words);
  end
  host_final_check();
  host_stats();
endtask

`DSY_TEST("host_poison_grant", t_host_poison_grant())
`DSY_TEST("host_poison_writeback", t_host_poison_writeback())
`DSY_TEST("host_parity_sources", t_host_parity_sources())
`DSY_TEST("host_parity_grant_overtaken", t_host_parity_grant_overtaken())
`DSY_TEST("host_fetch_persistent", t_host_fetch_persistent())
