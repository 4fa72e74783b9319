// Top-level tests of atomics, error paths and partition isolation, included in tb_top

localparam int TB_SET_W = $clog2(SETS);
localparam int TB_TAG_W = 41 - TB_SET_W;
localparam int TB_WAY_W = $clog2(NUM_WAYS);
localparam int TE_STATE_LO = TB_TAG_W + 3;
localparam int TE_DIRTY_LO = TB_TAG_W + 11;

localparam bit [11:0] REG_ERR_CORR = 12'h034;
localparam bit [11:0] REG_ERR_ADDR_LO = 12'h040;
localparam bit [11:0] REG_ERR_ADDR_HI = 12'h044;
localparam bit [11:0] REG_STAT_CTRL = 12'h050;

localparam int ERRSRC_DATA_TB = 1;
localparam int ERRSRC_TAG_TB = 2;
localparam int ERRSRC_MEMRD_TB = 4;
localparam int ERRSRC_MEMWR_TB = 5;

// Tag RAM probe: every way of one set is copied out, and one way may be changed
int tag_probe_set;
int tag_probe_way = -1;
logic [63:0] tag_probe_flip;
int tag_probe_req;
int tag_probe_ack;
logic [63:0] tag_probe_entry[16];

for (genvar gw = 0; gw < NUM_WAYS; gw++) begin : g_tag_probe
  always @(tag_probe_req) begin
    if (tag_probe_way == gw)
      u_dut.u_tag_pipe.g_way[gw].u_tag_ram.mem[tag_probe_set] =
          u_dut.u_tag_pipe.g_way[gw].u_tag_ram.mem[tag_probe_set] ^ tag_probe_flip;
    tag_probe_entry[gw] = 64'(u_dut.u_tag_pipe.g_way[gw].u_tag_ram.mem[tag_probe_set]);
    tag_probe_ack = tag_probe_ack + 1;
  end
end

task automatic tag_probe(int set, int way = -1, logic [63:0] flip = '0);
  int target_ack = tag_probe_ack + NUM_WAYS;
  tag_probe_set = set;
  tag_probe_way = way;
  tag_probe_flip = flip;
  tag_probe_req++;
  wait (tag_probe_ack == target_ack);
  tag_probe_way = -1;
endtask

// Way holding a line, or -1
task automatic find_way(bit [47:0] addr, output int way);
  int set = int'(addr[47:7] % SETS);
  bit [40:0] tag = addr[47:7] / SETS;
  tag_probe(set);
  way = -1;
  for (int w = 0; w < NUM_WAYS; w++)
    if (tag_probe_entry[w][TB_TAG_W-1:0] == tag[TB_TAG_W-1:0] &&
        tag_probe_entry[w][TE_STATE_LO+:8] != 0)
      way = w;
endtask

// Data RAM of bank b, word w; eight banks of four words in every build
`define DSY_DRAM(b, w) u_dut.u_data_array.gen_bank[b].u_bank.gen_word[w].u_ram.mem

function automatic logic [71:0] dram_get(int b, int w, int row);
  case (b * 4 + w)
    0: return `DSY_DRAM(0, 0)[row];
    1: return `DSY_DRAM(0, 1)[row];
    2: return `DSY_DRAM(0, 2)[row];
    3: return `DSY_DRAM(0, 3)[row];
    4: return `DSY_DRAM(1, 0)[row];
    5: return `DSY_DRAM(1, 1)[row];
    6: return `DSY_DRAM(1, 2)[row];
    7: return `DSY_DRAM(1, 3)[row];
    8: return `DSY_DRAM(2, 0)[row];
    9: return `DSY_DRAM(2, 1)[row];
    10: return `DSY_DRAM(2, 2)[row];
    11: return `DSY_DRAM(2, 3)[row];
    12: return `DSY_DRAM(3, 0)[row];
    13: return `DSY_DRAM(3, 1)[row];
    14: return `DSY_DRAM(3, 2)[row];
    15: return `DSY_DRAM(3, 3)[row];
    16: return `DSY_DRAM(4, 0)[row];
    17: return `DSY_DRAM(4, 1)[row];
    18: return `DSY_DRAM(4, 2)[row];
    19: return `DSY_DRAM(4, 3)[row];
    20: return `DSY_DRAM(5, 0)[row];
    21: return `DSY_DRAM(5, 1)[row];
    22: return `DSY_DRAM(5, 2)[row];
    23: return `DSY_DRAM(5, 3)[row];
    24: return `DSY_DRAM(6, 0)[row];
    25: return `DSY_DRAM(6, 1)[row];
    26: return `DSY_DRAM(6, 2)[row];
    27: return `DSY_DRAM(6, 3)[row];
    28: return `DSY_DRAM(7, 0)[row];
    29: return `DSY_DRAM(7, 1)[row];
    30: return `DSY_DRAM(7, 2)[row];
    default: return `DSY_DRAM(7, 3)[row];
  endcase
endfunction

task automatic dram_flip(int b, int w, int row, logic [71:0] flip);
  case (b * 4 + w)
    0: `DSY_DRAM(0, 0)[row] ^= flip;
    1: `DSY_DRAM(0, 1)[row] ^= flip;
    2: `DSY_DRAM(0, 2)[row] ^= flip;
    3: `DSY_DRAM(0, 3)[row] ^= flip;
    4: `DSY_DRAM(1, 0)[row] ^= flip;
    5: `DSY_DRAM(1, 1)[row] ^= flip;
    6: `DSY_DRAM(1, 2)[row] ^= flip;
    7: `DSY_DRAM(1, 3)[row] ^= flip;
    8: `DSY_DRAM(2, 0)[row] ^= flip;
    9: `DSY_DRAM(2, 1)[row] ^= flip;
    10: `DSY_DRAM(2, 2)[row] ^= flip;
    11: `DSY_DRAM(2, 3)[row] ^= flip;
    12: `DSY_DRAM(3, 0)[row] ^= flip;
    13: `DSY_DRAM(3, 1)[row] ^= flip;
    14: `DSY_DRAM(3, 2)[row] ^= flip;
    15: `DSY_DRAM(3, 3)[row] ^= flip;
    16: `DSY_DRAM(4, 0)[row] ^= flip;
    17: `DSY_DRAM(4, 1)[row] ^= flip;
    18: `DSY_DRAM(4, 2)[row] ^= flip;
    19: `DSY_DRAM(4, 3)[row] ^= flip;
    20: `DSY_DRAM(5, 0)[row] ^= flip;
    21: `DSY_DRAM(5, 1)[row] ^= flip;
    22: `DSY_DRAM(5, 2)[row] ^= flip;
    23: `DSY_DRAM(5, 3)[row] ^= flip;
    24: `DSY_DRAM(6, 0)[row] ^= flip;
    25: `DSY_DRAM(6, 1)[row] ^= flip;
    26: `DSY_DRAM(6, 2)[row] ^= flip;
    27: `DSY_DRAM(6, 3)[row] ^= flip;
    28: `DSY_DRAM(7, 0)[row] ^= flip;
    29: `DSY_DRAM(7, 1)[row] ^= flip;
    30: `DSY_DRAM(7, 2)[row] ^= flip;
    default: `DSY_DRAM(7, 3)[row] ^= flip;
  endcase
endtask

// Where the 64-bit word of a cached byte address is stored
typedef struct {
  int way;
  int bank;
  int word;
  int row;
} dloc_t;

task automatic data_loc(bit [47:0] addr, output dloc_t loc);
  int set = int'(addr[47:7] % SETS);
  find_way(addr, loc.way);
  if (loc.way < 0) sb_fail($sformatf("address %h is not cached where an error was to go", addr));
  loc.bank = {addr[6:5], 1'(loc.way[0] ^ set[0])};
  loc.word = addr[4:3];
  loc.row = (set << (TB_WAY_W - 1)) | (loc.way >> 1);
endtask

// Flip bits of a stored word; returns the codeword as it was. A double flip
// makes the word poisoned in the reference image from here on.
task automatic inject_data(bit [47:0] addr, logic [71:0] flip, output logic [71:0] orig);
  dloc_t loc;
  data_loc(addr, loc);
  @(negedge clk);
  orig = dram_get(loc.bank, loc.word, loc.row);
  dram_flip(loc.bank, loc.word, loc.row, flip);
  if ($countones(flip) == 2) img_set_poison(addr[47:6], addr[5:3]);
  $display("[%0d] injected %0d-bit error at %h: way %0d bank %0d word %0d row %h", cycle,
           $countones(flip), addr, loc.way, loc.bank, loc.word, loc.row);
endtask

task automatic stored_word(bit [47:0] addr, output logic [71:0] cw);
  dloc_t loc;
  data_loc(addr, loc);
  cw = dram_get(loc.bank, loc.word, loc.row);
endtask

function automatic logic [71:0] one_bit(int pos);
  return 72'h1 << pos;
endfunction

// Error log and interrupt registers
typedef struct {
  bit [31:0] corr;
  bit [31:0] uncorr;
  bit [31:0] req;
  bit [47:0] addr;
  bit [31:0] info;
  bit [31:0] irq_status;
} err_regs_t;

task automatic read_err_regs(output err_regs_t e);
  bit [31:0] lo, hi;
  reg_read(REG_ERR_CORR, e.corr);
  reg_read(REG_ERR_UNCORR, e.uncorr);
  reg_read(REG_ERR_REQ, e.req);
  reg_read(REG_ERR_ADDR_LO, lo);
  reg_read(REG_ERR_ADDR_HI, hi);
  e.addr = {hi[15:0], lo};
  reg_read(REG_ERR_INFO, e.info);
  reg_read(REG_IRQ_STATUS, e.irq_status);
endtask

task automatic clear_err_log();
  reg_write(REG_ERR_CTRL, 32'h1);
  reg_write(REG_IRQ_STATUS, 32'h3);
endtask

// One logged event since the last clear: counters, last-error fields and the interrupt
task automatic expect_err_event(string what, int source, bit uncorr, bit [40:0] line,
                                int corr_count = -1, int uncorr_count = -1,
                                bit [40:0] line_mask = '1);
  err_regs_t e;
  bit [31:0] enable;
  repeat (4) @(posedge clk);
  read_err_regs(e);
  reg_read(REG_IRQ_ENABLE, enable);
  $display("%s: ERR_CORR %0d ERR_UNCORR %0d ERR_INFO %h ERR_ADDR %h IRQ_STATUS %h irq %0d", what,
           e.corr, e.uncorr, e.info, e.addr, e.irq_status, irq);
  if (corr_count < 0) corr_count = uncorr ? 0 : 1;
  if (uncorr_count < 0) uncorr_count = uncorr ? 1 : 0;
  if (e.corr != corr_count || e.uncorr != uncorr_count)
    sb_fail($sformatf("%s: counted %0d correctable and %0d uncorrectable, expected %0d and %0d",
                      what, e.corr, e.uncorr, corr_count, uncorr_count));
  if (!e.info[31]) sb_fail($sformatf("%s: ERR_INFO.VALID is clear", what));
  if (e.info[10:8] != source || e.info[16] != uncorr)
    sb_fail($sformatf("%s: logged source %0d uncorrectable %0d, expected %0d and %0d", what,
                      e.info[10:8], e.info[16], source, uncorr));
  if ((e.addr[47:7] & line_mask) != (line & line_mask))
    sb_fail($sformatf("%s: logged address %h is not in line %h", what, e.addr, line));
  if (e.irq_status[1:0] != {!uncorr, uncorr})
    sb_fail($sformatf("%s: IRQ_STATUS %b", what, e.irq_status[1:0]));
  if (irq !== |(e.irq_status[1:0] & enable[1:0]))
    sb_fail($sformatf("%s: irq is %b with status %b and enable %b", what, irq, e.irq_status[1:0],
                      enable[1:0]));
endtask

task automatic expect_no_err_event(string what);
  err_regs_t e;
  repeat (4) @(posedge clk);
  read_err_regs(e);
  if (e.corr != 0 || e.uncorr != 0 || e.info[31] || e.irq_status[1:0] != 0)
    sb_fail($sformatf("%s: error logged (ERR_CORR %0d ERR_UNCORR %0d ERR_INFO %h IRQ_STATUS %h)",
                      what, e.corr, e.uncorr, e.info, e.irq_status));
endtask

function automatic bit odd_weight(bit [7:0] s);
  return $countones(s) % 2 == 1;
endfunction

// Syndromes are checked where the code fixes them: a check-bit flip gives
// exactly that bit, a data-bit flip an odd-weight column, two flips a nonzero
// even weight (Hsiao)
task automatic expect_syndrome(string what, logic [71:0] flip);
  bit [31:0] info;
  reg_read(REG_ERR_INFO, info);
  if ($countones(flip) == 2) begin
    if (info[7:0] == 0 || odd_weight(info[7:0]))
      sb_fail($sformatf("%s: double-bit syndrome %h", what, info[7:0]));
  end else if (flip[71:64] != 0) begin
    if (info[7:0] != flip[71:64])
      sb_fail($sformatf("%s: syndrome %h for check bits %h", what, info[7:0], flip[71:64]));
  end else if (!odd_weight(info[7:0])) begin
    sb_fail($sformatf("%s: single-bit syndrome %h has even weight", what, info[7:0]));
  end
endtask

// A plain read whose response is checked by the scoreboard; returns the request
task automatic read_now(int port, bit [47:0] addr, bit size, bit [63:0] mask, bit [2:0] part,
                        output dsy_req r);
  cp_read(port, addr, size, mask, part);
  r = last_req;
  drain();
endtask

function automatic dsy_req atomic_req(int port, bit [47:0] addr, bit [3:0] aop, bit [2:0] atype,
                                      bit [63:0] operand, bit [63:0] cmp, bit [2:0] part);
  dsy_req r = new_client(port, REQ_ATOMIC, 1'b0, addr, part);
  r.aop = aop;
  r.atype = atype;
  r.beat_data[0] = rand256();
  r.beat_data[0][63:0] = operand;
  r.beat_data[0][127:64] = cmp;
  return r;
endfunction

task automatic cp_atomic(int port, bit [47:0] addr, bit [3:0] aop, bit [2:0] atype,
                         bit [63:0] operand, bit [63:0] cmp, bit [2:0] part);
  dsy_req r = atomic_req(port, addr, aop, atype, operand, cmp, part);
  cp_req_q[port].push_back(r);
  last_req = r;
endtask

// Single- and double-bit errors under plain reads of a hit, from a client and the copy engine
task automatic t_err_data_read();
  logic [71:0] flips[6] = '{one_bit(5), one_bit(66), one_bit(40), one_bit(64), one_bit(3) | one_bit(
      60), one_bit(10) | one_bit(70)};
  wait_ready();
  reg_write(REG_IRQ_ENABLE, 32'h1);
  foreach (flips[i]) begin
    bit [47:0] a = line_addr(2000 + i, 40 + i * 9) + 48'(i % 2 * 64);
    bit [47:0] w = a + 48'((i * 3 % 8) * 8);
    bit double = $countones(flips[i]) == 2;
    logic [71:0] orig, after;
    dsy_req r;
    string what = $sformatf("%0d-bit error on read %0d", double ? 2 : 1, i);
    cp_write(0, a, 1'b1, '1, 3'(0));
    drain();
    clear_err_log();
    inject_data(w, flips[i], orig);
    read_now(1 % NUM_PORTS, a, 1'b1, '1, 3'(0), r);
    if (double != (r.rsp_status == RSP_POISON))
      sb_fail($sformatf("%s: read answered with status %0d", what, r.rsp_status));
    expect_err_event(what, ERRSRC_DATA_TB, double, w[47:7]);
    expect_syndrome(what, flips[i]);
    if (!double) begin
      stored_word(w, after);
      if (after != orig)
        sb_fail($sformatf("%s: word not rewritten: %h, written as %h", what, after, orig));
      reg_write(REG_IRQ_ENABLE, 32'h3);
      repeat (2) @(posedge clk);
      if (irq !== 1'b1) sb_fail($sformatf("%s: irq low with CORR enabled", what));
      reg_write(REG_IRQ_ENABLE, 32'h1);
    end else if (irq !== 1'b1) sb_fail($sformatf("%s: irq low after an uncorrectable error", what));

    // A second read finds no new error; a poisoned word stays poisoned
    clear_err_log();
    repeat (2) @(posedge clk);
    if (irq !== 1'b0) sb_fail($sformatf("%s: irq stays high after the status is cleared", what));
    read_now(2 % NUM_PORTS, a, 1'b1, '1, 3'(0), r);
    axi_rd_q[AXI_CE].push_back(axi_burst(AXI_CE, 1'b0, 8'(i), {a[47:6], 6'b0}, 1, 3'(0)));
    drain();
    if (double) begin
      if (r.rsp_status != RSP_POISON) sb_fail($sformatf("%s: second read not poisoned", what));
      expect_err_event({what, ", read again"}, ERRSRC_DATA_TB, 1'b1, w[47:7], 0, 2);
    end else expect_no_err_event({what, ", read again"});
  end
  reg_write(REG_IRQ_ENABLE, 32'h1);
endtask

// A fill merged into a partial sector over a kept word with an error
task automatic t_err_fill_merge();
  wait_ready();
  for (int i = 0; i < 4; i++) begin
    bit double = i >= 2;
    bit [47:0] a = line_addr(2100 + i, 60 + i * 5) + 48'(i % 2 * 32);
    logic [71:0] flip = double ? (one_bit(i) | one_bit(30 + i)) : one_bit(7 + i * 20);
    logic [71:0] orig;
    dsy_req r;
    string what = $sformatf("%0d-bit error under a fill merge %0d", double ? 2 : 1, i);
    int ar0;
    cp_write(0, a, 1'b0, {32'b0, 32'h0000_0F0F}, 3'(0));
    drain();
    clear_err_log();
    inject_data(a, flip, orig);
    ar0 = mem_ar_count;
    read_now(1 % NUM_PORTS, a, 1'b0, 64'hFFFF_FFFF, 3'(0), r);
    if (mem_ar_count != ar0 + 1) sb_fail($sformatf("%s: read of missing bytes did not fill", what));
    if (double != (r.rsp_status == RSP_POISON))
      sb_fail($sformatf("%s: read answered with status %0d", what, r.rsp_status));
    expect_err_event(what, ERRSRC_DATA_TB, double, a[47:7], -1, -1);
    expect_syndrome(what, flip);
    clear_err_log();
    read_now(2 % NUM_PORTS, a, 1'b0, 64'hFFFF_FFFF, 3'(0), r);
    if (double) expect_err_event({what, ", read again"}, ERRSRC_DATA_TB, 1'b1, a[47:7]);
    else expect_no_err_event({what, ", read again"});
  end
endtask

// Dirty words with errors written back: corrected data, or poison on WUSER
task automatic t_err_writeback();
  int p = NUM_PARTS - 1;
  wait_ready();
  set_ways(p, 16'h1);
  for (int i = 0; i < 4; i++) begin
    bit double = i % 2;
    int set = 80 + i * 7;
    bit [47:0] a = line_addr(2200, set);
    bit [47:0] w = a + 48'(i * 16 + 8);
    logic [71:0] flip = double ? (one_bit(1 + i) | one_bit(50)) : one_bit(13 + i);
    logic [71:0] orig;
    dsy_req r;
    int aw0;
    string what = $sformatf("%0d-bit error under a write-back %0d", double ? 2 : 1, i);
    cp_write(0, a, 1'b1, '1, 3'(p));
    drain();
    clear_err_log();
    inject_data(w, flip, orig);
    aw0 = mem_aw_count;
    cp_write(1 % NUM_PORTS, line_addr(2201, set), 1'b1, '1, 3'(p));
    drain();
    wait_cycles(300);
    if (mem_aw_count == aw0) sb_fail($sformatf("%s: the victim was not written back", what));
    expect_err_event(what, ERRSRC_DATA_TB, double, w[47:7]);
    expect_syndrome(what, flip);
    if (double && mem_pget(w[47:6]) != (8'h1 << w[5:3]))
      sb_fail($sformatf("%s: memory poison bits %b", what, mem_pget(w[47:6])));
    clear_err_log();
    read_now(2 % NUM_PORTS, {w[47:6], 6'b0}, 1'b1, '1, 3'(p), r);
    if (double != (r.rsp_status == RSP_POISON))
      sb_fail($sformatf("%s: read from memory answered with status %0d", what, r.rsp_status));
    if (!double) expect_no_err_event({what, ", read from memory"});
  end
  restore_partitions();
endtask

// Tag parity on a clean and on a dirty line
task automatic t_err_tag_parity();
  wait_ready();
  for (int i = 0; i < 6; i++) begin
    bit dirty = i % 2;
    int set = 120 + i * 3;
    bit [47:0] a = line_addr(2300, set);
    int way;
    int flip_bit = (i < 2) ? 0 : (i < 4 ? TE_STATE_LO + 1 : TB_TAG_W);
    dsy_req r;
    string what = $sformatf("tag parity error on a %s line, bit %0d", dirty ? "dirty" : "clean",
                            flip_bit);
    if (dirty) begin
      cp_write(0, a, 1'b1, '1, 3'(0));
      cp_write(0, a + 48'h40, 1'b1, '1, 3'(0));
    end else begin
      cp_read(0, a, 1'b1, '1, 3'(0));
      cp_read(0, a + 48'h40, 1'b1, '1, 3'(0));
    end
    drain();
    find_way(a, way);
    if (way < 0) sb_fail($sformatf("%s: line not cached", what));
    clear_err_log();
    @(negedge clk);
    tag_probe(set, way, 64'h1 << flip_bit);

    // The way is now invalid: the line's dirty bytes are lost, memory is what remains
    if (dirty) begin
      img_data[a[47:6]] = mem_get(a[47:6]);
      img_data[a[47:6]+1] = mem_get(a[47:6] + 1);
      img_pois[a[47:6]] = mem_pget(a[47:6]);
      img_pois[a[47:6]+1] = mem_pget(a[47:6] + 1);
      img_unk[a[47:6]] = '0;
      img_unk[a[47:6]+1] = '0;
    end
    read_now(1 % NUM_PORTS, a, 1'b1, '1, 3'(0), r);
    if (r.chunks[0].outcome != CS_MISS)
      sb_fail($sformatf("%s: read of the line committed as outcome %0d", what,
                        r.chunks[0].outcome));
    // A flipped tag bit leaves only the set of the logged address known
    expect_err_event(what, ERRSRC_TAG_TB, dirty, a[47:7], -1, -1,
                     (flip_bit < TB_TAG_W) ? 41'(SETS - 1) : '1);
    clear_err_log();
    read_now(2 % NUM_PORTS, a + 48'h40, 1'b1, '1, 3'(0), r);
    expect_no_err_event({what, ", read again"});
  end
endtask

// Memory read and write errors in the log
task automatic t_err_memory();
  wait_ready();
  for (int i = 0; i < 3; i++) begin
    bit [47:0] a = line_addr(2400 + i, 10 + i);
    dsy_req r;
    string what = $sformatf("memory read error %0d", i);
    clear_err_log();
    mem_rerr_once[a[47:6]] = 1;
    read_now(0, a, 1'b1, '1, 3'(0), r);
    if (r.rsp_status != RSP_ERR) sb_fail($sformatf("%s: read answered %0d", what, r.rsp_status));
    expect_err_event(what, ERRSRC_MEMRD_TB, 1'b1, a[47:7]);
    read_now(1 % NUM_PORTS, a, 1'b1, '1, 3'(0), r);
    if (r.rsp_status != RSP_OK) sb_fail($sformatf("%s: read again answered %0d", what,
                                                  r.rsp_status));
  end
  for (int i = 0; i < 3; i++) begin
    int p = NUM_PARTS - 1;
    int set = 140 + i;
    bit [47:0] a = line_addr(2410, set);
    string what = $sformatf("memory write error %0d", i);
    set_ways(p, 16'h1);
    cp_write(0, a, 1'b1, '1, 3'(p));
    drain();
    clear_err_log();
    mem_berr_once[a[47:7]] = 1;
    cp_write(0, line_addr(2411, set), 1'b1, '1, 3'(p));
    drain();
    wait_cycles(200);
    expect_err_event(what, ERRSRC_MEMWR_TB, 1'b1, a[47:7]);
  end
  restore_partitions();
endtask

// Two errors on one bank in quick succession: every event is counted, every word repaired
task automatic t_err_two_events();
  int p = NUM_PARTS - 1;
  wait_ready();

  // Two even ways, so both lines of a set share a bank. Rounds 0 to 3 read
  // the two lines from two ports, rounds 4 and 5 from one port back to back,
  // and rounds 6 and 7 put both errors in one sector of one line, which one
  // read finds in one cycle and may count once.
  set_ways(p, 16'h5);
  for (int i = 0; i < 8; i++) begin
    bit [47:0] a0 = line_addr(2500, 200 + 2 * i);
    bit [47:0] a1 = line_addr(2501, 200 + 2 * i);
    bit [47:0] w0 = a0 + 48'(i % 4 * 8);
    bit [47:0] w1 = (i >= 6) ? a0 + 48'((i + 1) % 4 * 8) : a1 + 48'(i % 4 * 8);
    logic [71:0] b0, b1, c0, c1;
    dloc_t l0, l1;
    err_regs_t e;
    string what = $sformatf("two errors on one bank %0d", i);
    cp_write(0, a0, 1'b1, '1, 3'(p));
    cp_write(0, a1, 1'b1, '1, 3'(p));
    drain();
    data_loc(w0, l0);
    data_loc(w1, l1);
    if (l0.bank != l1.bank || l0.way % 2 != 0 || l1.way % 2 != 0)
      sb_fail($sformatf("%s: lines in ways %0d and %0d of a partition with ways 0 and 2", what,
                        l0.way, l1.way));
    clear_err_log();
    inject_data(w0, one_bit(9 + i), b0);
    inject_data(w1, one_bit(33 + i), b1);
    cp_read(1 % NUM_PORTS, a0, 1'b0, 64'hFFFF_FFFF, 3'(0));
    if (i < 6) cp_read((i < 4 ? 2 : 1) % NUM_PORTS, a1, 1'b0, 64'hFFFF_FFFF, 3'(0));
    drain();
    repeat (4) @(posedge clk);
    read_err_regs(e);
    $display("%s: ERR_CORR %0d ERR_UNCORR %0d", what, e.corr, e.uncorr);
    if (e.uncorr != 0 || e.corr > 2 || e.corr < ((i >= 6) ? 1 : 2))
      sb_fail($sformatf("%s: %0d correctable events counted", what, e.corr));
    stored_word(w0, c0);
    stored_word(w1, c1);
    if (c0 != b0 || c1 != b1)
      sb_fail($sformatf("%s: words not rewritten: %h for %h, %h for %h", what, c0, b0, c1, b1));
    clear_err_log();
    cp_read(3 % NUM_PORTS, a0, 1'b0, 64'hFFFF_FFFF, 3'(0));
    cp_read(3 % NUM_PORTS, a1, 1'b0, 64'hFFFF_FFFF, 3'(0));
    drain();
    expect_no_err_event({what, ", read again"});
  end
  restore_partitions();
endtask

// DR-11: a correctable error, then a write to the same word right behind the read
task automatic t_dr11_scrub_race();
  wait_ready();
  for (int d = 0; d < 8; d++) begin
    bit [47:0] a = line_addr(2600 + d, 30 + d * 3);
    logic [71:0] orig, after;
    dsy_req r;
    cp_write(0, a, 1'b1, '1, 3'(0));
    drain();
    clear_err_log();
    inject_data(a + 48'h10, one_bit(20 + d), orig);
    cp_read(1 % NUM_PORTS, a, 1'b0, 64'hFFFF_FFFF, 3'(0));
    if (d == 0) cp_write(1 % NUM_PORTS, a, 1'b0, 64'h000F_0000, 3'(0));
    else begin
      wait_cycles(d - 1);
      cp_write(2 % NUM_PORTS, a, 1'b0, 64'h00F0_0000, 3'(0));
    end
    drain();
    expect_err_event($sformatf("scrub race at offset %0d", d), ERRSRC_DATA_TB, 1'b0, a[47:7]);
    clear_err_log();
    read_now(3 % NUM_PORTS, a, 1'b0, 64'hFFFF_FFFF, 3'(0), r);
    expect_no_err_event($sformatf("scrub race at offset %0d, read again", d));
  end
endtask

// DR-11: partial writes over an uncorrectable word keep it poisoned
task automatic t_dr11_poison_write();
  wait_ready();
  for (int i = 0; i < 4; i++) begin
    bit [47:0] a = line_addr(2700 + i, 90 + i * 3);
    bit [47:0] w = a + 48'(i * 8);
    logic [71:0] orig;
    dsy_req r;
    cp_write(0, a, 1'b1, '1, 3'(0));
    drain();
    inject_data(w, one_bit(2) | one_bit(44 + i), orig);
    cp_write(1 % NUM_PORTS, w & ~48'h1F, 1'b0, 64'(32'h3 << (w[4:3] * 8 + i)), 3'(0));
    drain();
    read_now(2 % NUM_PORTS, a, 1'b1, '1, 3'(0), r);
    if (r.rsp_status != RSP_POISON || !r.rsp_pois[w[5]][w[4:3]])
      sb_fail($sformatf("partial write over a poisoned word %0d: read status %0d poison %b", i,
                        r.rsp_status, r.rsp_pois[w[5]]));
  end
endtask

// A poison codeword with one more flipped bit must still read as poison
task automatic t_err_poison_flip();
  wait_ready();
  for (int i = 0; i < 8; i++) begin
    bit [47:0] a = line_addr(2750 + i, 100 + i * 3);
    bit [47:0] w = a + 48'(i % 4 * 8);
    logic [71:0] orig, poisoned;
    dsy_req r;
    cp_write(0, a, 1'b1, '1, 3'(0));
    drain();
    inject_data(w, one_bit(5) | one_bit(40), orig);

    // The partial write reads the word as uncorrectable and stores the poison codeword
    cp_write(1 % NUM_PORTS, w & ~48'h1F, 1'b0, 64'(32'h1 << (w[4:3] * 8)), 3'(0));
    drain();
    stored_word(w, poisoned);
    inject_data(w, one_bit(i * 9), orig);
    img_set_poison(w[47:6], w[5:3]);
    read_now(2 % NUM_PORTS, w & ~48'h1F, 1'b0, 64'hFFFF_FFFF, 3'(0), r);
    if (r.rsp_status != RSP_POISON || !r.rsp_pois[0][w[4:3]])
      sb_fail($sformatf("poison codeword %h with bit %0d flipped read with status %0d poison %b",
                        poisoned, i * 9, r.rsp_status, r.rsp_pois[0]));
  end
endtask

function automatic void img_set_poison(bit [41:0] h, int word);
  bit [7:0] p = img_pget(h);
  bit [7:0] u = img_uget(h);
  p[word] = 1'b1;
  u[word] = 1'b0;
  img_pois[h] = p;
  img_unk[h] = u;
  fp_touch(h, 64'hFF << (8 * word), 1'b0);
  if (fp_taken.exists(h)) fp_taken[h][word] = 1'b0;
endfunction

// Integer atomics of every operation and both sizes on a few words from every
// port, with the copy engine reading and writing the same lines
task automatic t_atomic_int_hammer();
  bit [47:0] lines[4];
  bit [63:0] picks[8] = '{0, 1, 2, 64'hFFFF_FFFF, 64'h8000_0000, 64'hFFFF_FFFF_FFFF_FFFF,
                          64'h7FFF_FFFF_FFFF_FFFF, 64'h8000_0000_0000_0000};
  int missing = 0;
  axi_rready_pct = '{70, 100};
  axi_bready_pct = '{80, 100};
  wait_ready();
  foreach (lines[i]) lines[i] = line_addr(2800 + i, 300 + (i % 2));
  foreach (lines[i]) begin
    cp_write(0, lines[i], 1'b1, '1, 3'(0));
    cp_write(0, lines[i] + 48'h40, 1'b1, '1, 3'(0));
  end
  drain();
  for (int n = 0; n < 120; n++) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      bit [47:0] a = lines[$urandom % 4] + 48'(($urandom % 4) * 32 + ($urandom % 2) * 8);
      bit [2:0] t = ($urandom % 2) ? ATYPE_I64 : ATYPE_I32;
      bit [3:0] op = 4'($urandom % 10);
      bit [63:0] v = ($urandom % 3 == 0) ? {$urandom, $urandom} : picks[$urandom % 8];
      bit [63:0] cmp = picks[$urandom % 8];
      if (t == ATYPE_I32 && $urandom % 2) a = a + 48'h4;
      case ($urandom % 10)
        0: cp_read(p, a & ~48'h1F, 1'b0, {32'b0, rand_mask32()}, rand_part());
        1: cp_write(p, a & ~48'h1F, 1'b0, {32'b0, rand_mask32()}, rand_part());
        default: cp_atomic(p, a, op, t, v, cmp, rand_part());
      endcase
    end
    if (n % 6 == 0) begin
      bit [47:0] l = lines[$urandom % 4];
      if ($urandom % 2) axi_wr_q[AXI_CE].push_back(axi_burst(AXI_CE, 1'b1, 8'($urandom % 4), l,
                                                             3, rand_part()));
      else axi_rd_q[AXI_CE].push_back(axi_burst(AXI_CE, 1'b0, 8'($urandom % 4), l, 3,
                                                rand_part()));
    end
    if (n % 20 == 0) wait_cycles(40);
  end
  drain();
  foreach (lines[i]) begin
    cp_read(i % NUM_PORTS, lines[i], 1'b1, '1, 3'(0));
    cp_read((i + 1) % NUM_PORTS, lines[i] + 48'h40, 1'b1, '1, 3'(0));
  end
  drain();
  for (int op = 0; op < 10; op++)
    for (int t = 0; t < 2; t++)
      if (atomic_seen[op][t] == 0) begin
        $display("integer atomic %0d of type %0d never checked", op, t);
        missing++;
      end
  if (missing != 0) sb_fail($sformatf("%0d operation and size pairs not checked", missing));
  $display("integer atomics checked: %0d", st_int_atomic);
  flush_and_compare(300, 2, 600);
endtask

// Floating-point operands that exercise the rounding, NaN, infinity and zero rules
function automatic bit [31:0] fp_special(bit [2:0] t);
  bit [31:0] f32[12] = '{32'h7FC0_0000, 32'h7F80_0001, 32'hFFC1_2345, 32'h7F80_0000,
                         32'hFF80_0000, 32'h0000_0000, 32'h8000_0000, 32'h0000_0001,
                         32'h807F_FFFF, 32'h7F7F_FFFF, 32'h3F80_0000, 32'hBF80_0001};
  bit [15:0] f16[12] = '{16'h7E00, 16'h7C01, 16'hFE55, 16'h7C00, 16'hFC00, 16'h0000, 16'h8000,
                         16'h0001, 16'h83FF, 16'h7BFF, 16'h3C00, 16'hBC01};
  bit [15:0] b16[12] = '{16'h7FC0, 16'h7F81, 16'hFFC5, 16'h7F80, 16'hFF80, 16'h0000, 16'h8000,
                         16'h0001, 16'h807F, 16'h7F7F, 16'h3F80, 16'hBF81};
  int k = $urandom % 16;
  if (k >= 12) begin
    bit [31:0] r = $urandom;
    if (t == ATYPE_F32) return r;
    return {16'b0, r[15:0]};
  end
  case (t)
    ATYPE_F32: return f32[k];
    ATYPE_F16: return {16'b0, f16[k]};
    default: return {16'b0, b16[k]};
  endcase
endfunction

// Floating-point atomics, replayed in commit order against softfloatpy
task automatic t_atomic_fp();
  bit [47:0] words[$];
  bit [2:0] types[$];
  bit [47:0] base = line_addr(2900, 310);
  string path = "build/atomic_fp_log.txt";
  int status;
  void'($value$plusargs("fp_log=%s", path));
  wait_ready();

  // One 8-byte word per fp32 pair, four fp16 or bf16 lanes per word
  for (int k = 0; k < 4; k++) begin
    words.push_back(base + 48'(k * 8));
    types.push_back(ATYPE_F32);
    words.push_back(base + 48'(k * 8 + 4));
    types.push_back(ATYPE_F32);
  end
  for (int k = 0; k < 8; k++) begin
    words.push_back(base + 48'h40 + 48'(k * 2));
    types.push_back(ATYPE_F16);
    words.push_back(base + 48'h60 + 48'(k * 2));
    types.push_back(ATYPE_BF16);
  end

  // Initial values by plain writes
  foreach (words[i]) begin
    dsy_req r = new_client(0, REQ_WRITE, 1'b0, words[i] & ~48'h1F, 3'(0));
    int n = atomic_bytes(types[i]);
    bit [31:0] v = fp_special(types[i]);
    r.beat_mask[0] = ((32'h1 << n) - 1) << words[i][4:0];
    r.beat_data[0] = 256'(v) << (8 * words[i][4:0]);
    cp_req_q[0].push_back(r);
  end
  drain();

  for (int n = 0; n < 100; n++) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      int i = $urandom % words.size();
      bit [3:0] op = 4'(AOP_FADD + $urandom % 3);
      if (n % 10 == 9 && p == 0)
        axi_rd_q[AXI_CE].push_back(axi_burst(AXI_CE, 1'b0, 8'($urandom % 4), base, 3, 3'(0)));
      else cp_atomic(p, words[i], op, types[i], 64'(fp_special(types[i])), 0, rand_part());
    end
    if (n % 25 == 0) wait_cycles(30);
  end
  drain();

  // Final values, read back one word at a time
  foreach (words[i]) begin
    dsy_req r;
    fp_rec_t e;
    int n = atomic_bytes(types[i]);
    read_now(i % NUM_PORTS, words[i] & ~48'h1F, 1'b0, 64'hFFFF_FFFF, 3'(0), r);
    if (r.rsp_status != RSP_OK) sb_fail($sformatf("final read of %h answered %0d", words[i],
                                                  r.rsp_status));
    e = '{kind: "F", addr: words[i], atype: types[i], aop: 0, operand: 0,
          value: 64'(r.rsp_data[0] >> (8 * words[i][4:0])) & ((64'h1 << (8 * n)) - 1),
          filled: 1};
    if (fp_words.exists(words[i])) fp_log.push_back(e);
  end
  if (st_fp_atomic == 0) sb_fail("no floating-point atomic committed");
  if (fp_lost.size() != 0) sb_fail("floating-point words lost track of their values");
  if (!fp_log_write(path)) sb_fail($sformatf("cannot write the atomic log %s", path));
  status = $system({"python3 scripts/check_fp_atomics.py ", path});
  if (status != 0) sb_fail($sformatf("floating-point replay failed (status %0d)", status));
  $display("floating-point atomics: %0d committed, replay passed", st_fp_atomic);
endtask

// Atomics behind fills in flight, on missing bytes of partial sectors, and on cold lines
task automatic t_atomic_directed();
  mem_reorder = 0;
  mem_bank_busy = 0;
  wait_ready();
  for (int d = 0; d < 16; d++) begin
    bit [47:0] a = line_addr(3000 + d, 320 + d);
    cp_read(0, a, 1'b1, '1, 3'(0));
    wait_cycles(d * 15);
    cp_atomic(1 % NUM_PORTS, a + 48'(d % 8 * 8), 4'(d % 10), ATYPE_I64, {$urandom, $urandom},
              mem_init(a[47:6]) [(d%8)*64+:64], 3'(0));
    cp_atomic(2 % NUM_PORTS, a + 48'h44, AOP_ADD, ATYPE_I32, 64'(d), 0, 3'(0));
    cp_read(3 % NUM_PORTS, a, 1'b1, '1, 3'(0));
    drain();
  end

  // Cold atomics, then reads and more atomics right behind them
  for (int i = 0; i < 8; i++) begin
    bit [47:0] a = line_addr(3020 + i, 340 + i) + 48'(i * 8);
    cp_atomic(0, a, AOP_XOR, ATYPE_I64, {$urandom, $urandom}, 0, 3'(0));
    cp_atomic(1 % NUM_PORTS, a, AOP_UMAX, ATYPE_I32, 64'($urandom), 0, 3'(0));
    cp_read(2 % NUM_PORTS, a & ~48'h3F, 1'b1, '1, 3'(0));
    cp_atomic(0, a + 48'h4, AOP_ADD, ATYPE_I32, 64'h3F80_0000, 0, 3'(0));
  end
  drain();

  // Partial-sector writes, then atomics on the missing bytes
  for (int i = 0; i < 8; i++) begin
    bit [47:0] a = line_addr(3040 + i, 360 + i) + 48'(i % 4 * 32);
    int ar0;
    cp_write(0, a, 1'b0, {32'b0, 32'h0000_000F}, 3'(0));
    drain();
    ar0 = mem_ar_count;
    if (i % 2) cp_atomic(1 % NUM_PORTS, a + 48'h4, AOP_SMAX, ATYPE_I32, 64'h8000_0001, 0, 3'(0));
    else cp_atomic(1 % NUM_PORTS, a + 48'h8, AOP_CAS, ATYPE_I64, {$urandom, $urandom},
                   mem_init(a[47:6]) [(a[5:3]+1)*64+:64], 3'(0));
    cp_read(2 % NUM_PORTS, a, 1'b0, 64'hFFFF_FFFF, 3'(0));
    drain();
    if (mem_ar_count != ar0 + 1)
      sb_fail($sformatf("atomic on missing bytes made %0d memory reads", mem_ar_count - ar0));
  end
endtask

// Atomics on words with single- and double-bit errors, and DR-11's atomic over poison
task automatic t_atomic_ecc();
  wait_ready();
  for (int i = 0; i < 6; i++) begin
    bit double = i >= 3;
    bit [47:0] a = line_addr(3100 + i, 380 + i);
    bit [47:0] w = a + 48'(i * 8 + 8);
    logic [71:0] flip = double ? (one_bit(i) | one_bit(60 - i)) : one_bit(i * 11);
    logic [71:0] orig, after;
    dsy_req r;
    string what = $sformatf("%0d-bit error under an atomic %0d", double ? 2 : 1, i);
    cp_write(0, a, 1'b1, '1, 3'(0));
    cp_write(0, a + 48'h40, 1'b1, '1, 3'(0));
    drain();
    clear_err_log();
    inject_data(w, flip, orig);
    if (double && i == 5) begin
      cp_write(1 % NUM_PORTS, w & ~48'h1F, 1'b0, 64'(32'hF << (w[4:3] * 8)), 3'(0));
      drain();
    end
    cp_atomic(1 % NUM_PORTS, w, AOP_ADD, ATYPE_I64, 64'd5, 0, 3'(0));
    r = last_req;
    drain();
    if (double != (r.rsp_status == RSP_POISON))
      sb_fail($sformatf("%s: atomic answered with status %0d", what, r.rsp_status));
    if (!(double && i == 5)) begin
      expect_err_event(what, ERRSRC_DATA_TB, double, w[47:7]);
      expect_syndrome(what, flip);
    end
    clear_err_log();
    read_now(2 % NUM_PORTS, w & ~48'h1F, 1'b0, 64'hFFFF_FFFF, 3'(0), r);
    if (double) begin
      if (r.rsp_status != RSP_POISON || !r.rsp_pois[0][w[4:3]])
        sb_fail($sformatf("%s: plain read after the atomic: status %0d poison %b", what,
                          r.rsp_status, r.rsp_pois[0]));
    end else expect_no_err_event({what, ", read again"});
  end
endtask

// Malformed atomics of every kind get ERR and change nothing
task automatic t_atomic_err();
  bit [31:0] count;
  int expected = 0;
  bit [3:0] ops[$];
  bit [2:0] types[$];
  int offsets[$];
  wait_ready();
  reg_write(REG_ERR_CTRL, 32'h1);
  for (int t = 5; t < 8; t++) begin
    ops.push_back(AOP_FADD); types.push_back(3'(t)); offsets.push_back(0);
    ops.push_back(AOP_ADD); types.push_back(3'(t)); offsets.push_back(0);
  end
  for (int op = AOP_FADD; op <= AOP_FMAX; op++)
    for (int t = ATYPE_I32; t <= ATYPE_I64; t++) begin
      ops.push_back(4'(op)); types.push_back(3'(t)); offsets.push_back(0);
    end
  for (int op = AOP_ADD; op <= AOP_CAS; op++) begin
    ops.push_back(4'(op)); types.push_back(3'(ATYPE_F32 + op % 3)); offsets.push_back(0);
  end
  ops.push_back(AOP_ADD); types.push_back(ATYPE_I64); offsets.push_back(4);
  ops.push_back(AOP_CAS); types.push_back(ATYPE_I64); offsets.push_back(2);
  ops.push_back(AOP_XOR); types.push_back(ATYPE_I32); offsets.push_back(2);
  ops.push_back(AOP_FADD); types.push_back(ATYPE_F32); offsets.push_back(1);
  ops.push_back(AOP_FMIN); types.push_back(ATYPE_F16); offsets.push_back(1);
  ops.push_back(AOP_FMAX); types.push_back(ATYPE_BF16); offsets.push_back(3);
  for (int op = 13; op < 16; op++) begin
    ops.push_back(4'(op)); types.push_back(ATYPE_I32); offsets.push_back(0);
    ops.push_back(4'(op)); types.push_back(ATYPE_F32); offsets.push_back(0);
  end
  for (int round = 0; round < 2; round++)
    foreach (ops[i]) begin
      int port = (i + round) % NUM_PORTS;
      bit [47:0] a = line_addr(1200, i % 8) + 48'((i * 8 + offsets[i]) % 128);
      dsy_req r = atomic_req(port, a, ops[i], types[i], {$urandom, $urandom}, 0, rand_part());
      if (!atomic_malformed(ops[i], types[i], a)) sb_fail("a malformed case is legal in the model");
      r.malformed = 1;
      if (round == 0) cp_write(port, a & ~48'h3F, 1'b1, '1, 3'(0));
      cp_req_q[port].push_back(r);
      cp_read(port, a & ~48'h3F, 1'b1, '1, 3'(0));
      expected++;
    end
  drain();
  if (st_malformed_err != expected)
    sb_fail($sformatf("%0d malformed atomics answered ERR, expected %0d", st_malformed_err,
                      expected));
  reg_read(REG_ERR_REQ, count);
  if (count != expected) sb_fail($sformatf("ERR_REQ counts %0d, expected %0d", count, expected));
  $display("malformed atomics: %0d answered ERR and counted", expected);
endtask

// Isolation target: a busy partition hammers one line and thrashes its own
// ways beside a quiet partition whose hits are timed, alone and beside it
bit iso_busy;
bit iso_check;
int iso_quiet_port = -1;
int iso_quiet_quota;
longint iso_ready_low[2];
int iso_phase;

// The quiet partition's queue entries: ready whenever it offers a beat under its quota
always @(posedge clk)
  if (iso_check && iso_quiet_port >= 0 && cp_req_valid[iso_quiet_port] &&
      !cp_req_ready[iso_quiet_port*8+iso_part] &&
      g_cp[NUM_PORTS-1].u_bfm.num_out <= iso_quiet_quota)
    iso_ready_low[iso_phase]++;

task automatic t_target_isolation(bit use_atomics);
  int busy = 0;
  int quiet = (NUM_PARTS > 1) ? 1 : 0;
  int quiet_port = NUM_PORTS - 1;
  int samples = 300;
  real mean[2];
  int probes = 0;
  string kind = use_atomics ? "atomics" : "writes";
  wait_ready();
  if (NUM_PARTS < 2) begin
    $display("isolation needs two partitions; this build has one");
    return;
  end

  // Disjoint ways, quota sums within every resource
  for (int p = 0; p < NUM_PARTS; p++)
    if (p != busy && p != quiet) reg_write(reg_part(p, 2), 32'h0);
  set_ways(busy, 16'h5555 & 16'((32'h1 << NUM_WAYS) - 1));
  set_ways(quiet, 16'hAAAA & 16'((32'h1 << NUM_WAYS) - 1));
  reg_write(reg_part(busy, 2), {8'b0, 8'd12, 8'(NUM_MSHRS - 16), 8'd96});
  reg_write(reg_part(quiet, 2), {8'b0, 8'd4, 8'd16, 8'd32});
  iso_part = quiet;
  iso_sent_back = 0;
  iso_quiet_port = quiet_port;
  iso_quiet_quota = 32 - 1;

  for (int i = 0; i < 64; i++) begin
    cp_write(quiet_port, line_addr(3200, i * 4), 1'b1, '1, 3'(quiet));
    cp_write(quiet_port, line_addr(3200, i * 4) + 48'h40, 1'b1, '1, 3'(quiet));
  end
  drain();

  for (int phase = 0; phase < 2; phase++) begin
    longint sum = 0;
    bit [31:0] hits0, miss0, hits1, miss1, busy_miss0, busy_miss1, busy_wb0, busy_wb1;
    iso_phase = phase;
    iso_busy = (phase == 1);
    fork
      while (iso_busy) begin
        for (int p = 0; p < quiet_port; p++)
          if (cp_req_q[p].size() < 4) begin
            bit [47:0] hot = line_addr(3300, 7) + 48'(($urandom % 16) * 8);
            bit [47:0] cold = line_addr(3301 + $urandom % 64, ($urandom % 64) * 4 + $urandom % 4);
            case ($urandom % 4)
              0, 1:
              if (use_atomics) cp_atomic(p, hot, AOP_ADD, ATYPE_I64, 64'd1, 0, 3'(busy));
              else cp_write(p, hot & ~48'h1F, 1'b0, 64'hFFFF_FFFF, 3'(busy));
              2: cp_write(p, cold & ~48'h1F, 1'b0, {32'b0, rand_mask32()}, 3'(busy));
              default: cp_read(p, cold, 1'b1, '1, 3'(busy));
            endcase
          end
        @(posedge clk);
      end
    join_none
    wait_cycles(400);
    reg_read(12'(12'h204 + 32 * quiet), hits0);
    reg_read(12'(12'h208 + 32 * quiet), miss0);
    reg_read(12'(12'h208 + 32 * busy), busy_miss0);
    reg_read(12'(12'h210 + 32 * busy), busy_wb0);
    iso_check = 1;
    for (int i = 0; i < samples; i++) begin
      dsy_req r;
      cp_read(quiet_port, line_addr(3200, ($urandom % 64) * 4) + 48'(($urandom % 4) * 32), 1'b0,
              '1, 3'(quiet));
      r = last_req;
      while (!r.closed) @(posedge clk);
      sum += r.t_first_rsp - r.t_accept + 1;
      if (r.chunks[0].outcome != CS_HIT)
        sb_fail($sformatf("quiet read %0d committed as outcome %0d: a way was taken", i,
                          r.chunks[0].outcome));

      // A miss of the quiet partition's own must get an MSHR at once
      if (i % 10 == 5) begin
        cp_read(quiet_port, line_addr(3400 + probes, (probes % 64) * 4 + 2), 1'b1, '1,
                3'(quiet));
        r = last_req;
        probes++;
        while (!r.closed) @(posedge clk);
        if (r.chunks[0].outcome != CS_MISS)
          sb_fail($sformatf("quiet probe committed as outcome %0d", r.chunks[0].outcome));
      end
      wait_cycles(5);
    end
    iso_check = 0;
    reg_read(12'(12'h204 + 32 * quiet), hits1);
    reg_read(12'(12'h208 + 32 * quiet), miss1);
    reg_read(12'(12'h208 + 32 * busy), busy_miss1);
    reg_read(12'(12'h210 + 32 * busy), busy_wb1);
    iso_busy = 0;
    drain();
    mean[phase] = real'(sum) / real'(samples);
    $display("phase %0d: quiet mean hit latency %0.2f, %0d hits and %0d misses counted, %0d cycles not ready",
             phase, mean[phase], hits1 - hits0, miss1 - miss0, iso_ready_low[phase]);
    if (phase == 1) begin
      $display("busy partition: %0d read misses and %0d memory write beats in the window",
               busy_miss1 - busy_miss0, busy_wb1 - busy_wb0);
      if (busy_miss1 - busy_miss0 < 200 || busy_wb1 - busy_wb0 == 0)
        sb_fail("the busy partition did not thrash its ways");
    end
    if (hits1 - hits0 != samples || miss1 - miss0 != samples / 10)
      sb_fail($sformatf("quiet partition counters: %0d hits, %0d misses, expected %0d and %0d",
                        hits1 - hits0, miss1 - miss0, samples, samples / 10));
  end
  if (iso_sent_back != 0)
    sb_fail($sformatf("%0d quiet operations were sent back for a resource", iso_sent_back));
  if (iso_ready_low[0] != 0 || iso_ready_low[1] != 0)
    sb_fail($sformatf("quiet port not ready under its quota for %0d cycles alone, %0d beside",
                      iso_ready_low[0], iso_ready_low[1]));
  $display("quiet partition mean hit latency: %0.2f alone, %0.2f beside the busy partition's %s",
           mean[0], mean[1], kind);
  target("isolation_hit_latency_increase", mean[1] - mean[0], 4.0, 1'b0);
  if (mean[1] - mean[0] > 4.0) sb_fail("isolation target missed");
  iso_part = -1;
  restore_partitions();
endtask

// Dispatch of the tests in this file
// Tests of this file, each started by an initial block of its own
`DSY_TEST("err_data_read", t_err_data_read())
`DSY_TEST("err_fill_merge", t_err_fill_merge())
`DSY_TEST("err_writeback", t_err_writeback())
`DSY_TEST("err_tag_parity", t_err_tag_parity())
`DSY_TEST("err_memory", t_err_memory())
`DSY_TEST("err_two_events", t_err_two_events())
`DSY_TEST("dr11_scrub_race", t_dr11_scrub_race())
`DSY_TEST("dr11_poison_write", t_dr11_poison_write())
`DSY_TEST("err_poison_flip", t_err_poison_flip())
`DSY_TEST("atomic_int_hammer", t_atomic_int_hammer())
`DSY_TEST("atomic_fp", t_atomic_fp())
`DSY_TEST("atomic_directed", t_atomic_directed())
`DSY_TEST("atomic_ecc", t_atomic_ecc())
`DSY_TEST("target_isolation", t_target_isolation(1'b1))

`undef DSY_DRAM
