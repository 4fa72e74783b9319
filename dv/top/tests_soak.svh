// Randomized soak of every source at once, included in dsy_top_tests.svh

// Address map. The traffic pools stay in cache sets below SETS - 16. Injected
// data and tag errors use lines of their own in the top eight sets, which no
// other source touches, so nothing evicts such a line between the probe of its
// way and the flip. Directory parity errors use directory sets 2032 to 2039,
// which no other line maps to.
localparam longint SOAK_OWN_TAG = 60;
localparam longint SOAK_COLD_TAG = 200;
localparam longint SOAK_FP_TAG = 2900;
localparam longint SOAK_ERR_TAG = 3500;
localparam int SOAK_DPAR_SET0 = 2032;

// Requests and host requests must be answered within soak_req_bound cycles of
// acceptance. The specification gives no end-to-end figure, so the base is an
// allowance of 50 memory round trips of 200 cycles. A quota write can add a
// drain allowance to it for the rest of the phase (soak_drain_allowance).
localparam longint SOAK_BASE_BOUND = 10000;
localparam int SOAK_PORT_CHUNKS = 50;
localparam int SOAK_HNQ_ENTRIES = 128;
longint soak_req_bound = SOAK_BASE_BOUND;
int soak_hnq_max[8];

int soak_ns;
int soak_no;
int soak_fp_set;
bit soak_on;
bit soak_fp_on;
bit soak_watch;
bit soak_wide;
int soak_feeders;
int soak_phase;
int soak_interval;
longint soak_oldest;
bit [47:0] soak_fp_words[$];
bit [2:0] soak_fp_types[$];
dsy_req soak_fp_reqs[$];
int soak_err_lines;
int soak_dpar_lines;
int soak_mem_lost;
longint soak_cycle0;

// Action counts, printed at the end
int soak_n_mnt[3][5];
int soak_n_ways, soak_n_quota, soak_n_weight, soak_n_mshr_zero;
int soak_n_ecc1, soak_n_ecc2, soak_n_tag, soak_n_dpar, soak_n_rerr, soak_n_knobs;
int soak_n_fp_checked;
int soak_n_werr, soak_n_off;

// Completion watchdog
string soak_oldest_what;
longint soak_ready_at;

always @(posedge clk)
  if (soak_watch && !in_reset && cycle[5:0] == 0) begin
    longint oldest;
    longint since;
    string what;
    oldest = 0;
    what = "";
    foreach (cp_out[k])
    if (cycle - cp_out[k].t_accept > oldest) begin
      oldest = cycle - cp_out[k].t_accept;
      what = $sformatf("port %0d opcode %0d addr %h part %0d scope %0d", cp_out[k].src,
                       cp_out[k].opcode, cp_out[k].addr, cp_out[k].part, cp_out[k].scope);
    end
    foreach (axi_rd_out[k])
    foreach (axi_rd_out[k][i])
    if (cycle - axi_rd_out[k][i].t_accept > oldest) begin
      oldest = cycle - axi_rd_out[k][i].t_accept;
      what = $sformatf("AXI %0d read addr %h", k / 256, axi_rd_out[k][i].addr);
    end
    foreach (axi_wr_out[k])
    foreach (axi_wr_out[k][i])
    if (cycle - axi_wr_out[k][i].t_accept > oldest) begin
      oldest = cycle - axi_wr_out[k][i].t_accept;
      what = $sformatf("AXI %0d write addr %h", k / 256, axi_wr_out[k][i].addr);
    end
    // The agent may queue a request during the reset walk, before its channel is ready
    foreach (host_lines[l])
    if (host_lines[l].pending != HREQ_NONE && cycle >= soak_ready_at) begin
      since = (host_lines[l].t_request > soak_ready_at) ? host_lines[l].t_request : soak_ready_at;
      if (cycle - since > oldest) begin
        oldest = cycle - since;
        what = $sformatf("host request of line %h", l);
      end
    end
    if (oldest > soak_oldest) begin
      soak_oldest = oldest;
      soak_oldest_what = $sformatf("%s at cycle %0d", what, cycle);
    end
    if (oldest > soak_req_bound) begin
      host_ref_dump();
      sb_fail($sformatf("watchdog: %s has waited %0d cycles, bound %0d", what, oldest,
                        soak_req_bound));
    end
  end

// A valid that the bench drives must not wait for its ready longer than the same bound
longint soak_wait_cp[16];
longint soak_wait_axi[2][3];
longint soak_wait_host[2];

always @(posedge clk) begin
  if (!soak_watch || in_reset) begin
    foreach (soak_wait_cp[i]) soak_wait_cp[i] = 0;
    foreach (soak_wait_axi[i, j]) soak_wait_axi[i][j] = 0;
    foreach (soak_wait_host[i]) soak_wait_host[i] = 0;
  end else begin
    for (int i = 0; i < NUM_PORTS; i++)
      soak_wait_cp[i] = (cp_req_valid[i] && !cp_req_ready[i*8+cp_req_part[i*3+:3]]) ?
          soak_wait_cp[i] + 1 : 0;
    for (int i = 0; i < 2; i++) begin
      soak_wait_axi[i][0] = (awvalid[i] && !awready[i]) ? soak_wait_axi[i][0] + 1 : 0;
      soak_wait_axi[i][1] = (wvalid[i] && !wready[i]) ? soak_wait_axi[i][1] + 1 : 0;
      soak_wait_axi[i][2] = (arvalid[i] && !arready[i]) ? soak_wait_axi[i][2] + 1 : 0;
    end
    soak_wait_host[0] = (ho_req_valid && !ho_req_ready) ? soak_wait_host[0] + 1 : 0;
    soak_wait_host[1] = (ho_wb_valid && !ho_wb_ready) ? soak_wait_host[1] + 1 : 0;
    foreach (soak_wait_cp[i])
    if (soak_wait_cp[i] > soak_req_bound)
      sb_fail($sformatf("port %0d request valid without ready for %0d cycles", i, soak_wait_cp[i]));
    foreach (soak_wait_axi[i, j])
    if (soak_wait_axi[i][j] > soak_req_bound)
      sb_fail($sformatf("AXI %0d channel %0d (AW, W, AR) valid without ready for %0d cycles", i, j,
                        soak_wait_axi[i][j]));
    foreach (soak_wait_host[i])
    if (soak_wait_host[i] > soak_req_bound)
      sb_fail($sformatf("host %s channel valid without ready for %0d cycles",
                        i ? "write-back" : "request", soak_wait_host[i]));
  end
end

// Memory writes of the traced line, as the slice offers them
always @(posedge clk)
  if (soak_watch && trace_on && m_awvalid && m_awready && m_awaddr[47:7] == trace_line)
    $display("[%0d] trace: memory AW id %h addr %h len %0d", cycle, m_awid, m_awaddr, m_awlen);

// Drain allowance of a quota write. A partition can hold as many queued
// operations as its largest queue quota of the phase, and the ports hold one
// chunk per source on top. An AXI read also waits for the chunks its port cuts
// before its last one: five bursts (four in the AR queue and its own) of up to
// five chunks, each chunk followed by a write chunk (SOAK_PORT_CHUNKS). Each of
// these may need an MSHR for a memory round trip, taken as twice the memory
// latency for the port backpressure, the fill and the answers, and they drain
// as many at a time as the MSHR quota allows.
function automatic void soak_drain_allowance(int part, int hnq_quota, int mshr_quota);
  longint entries;
  longint drain;
  if (hnq_quota > soak_hnq_max[part]) soak_hnq_max[part] = hnq_quota;
  entries = longint'(soak_hnq_max[part] + NUM_PORTS + 3 + SOAK_PORT_CHUNKS);
  drain = entries * 2 * mem_latency / ((mshr_quota > 0) ? mshr_quota : 1);
  if (SOAK_BASE_BOUND + drain > soak_req_bound) begin
    soak_req_bound = SOAK_BASE_BOUND + drain;
    $display("[%0d] soak: completion bound %0d for partition %0d (%0d operations, MSHR quota %0d)",
             cycle, soak_req_bound, part, entries, mshr_quota);
  end
endfunction

function automatic void soak_bound_reset();
  soak_req_bound = SOAK_BASE_BOUND;
  foreach (soak_hnq_max[p]) soak_hnq_max[p] = SOAK_HNQ_ENTRIES / NUM_PARTS;
endfunction

// Pools
function automatic bit [47:0] soak_own_addr(int li);
  return line_addr(SOAK_OWN_TAG + li / soak_ns, li % soak_ns);
endfunction

// Four lines of floating-point words. With one line, the atomics queued on it
// held a copy-engine read behind them for 7,000 cycles.
function automatic void soak_fp_setup();
  soak_fp_words.delete();
  soak_fp_types.delete();
  for (int l = 0; l < 4; l++) begin
    bit [47:0] base = line_addr(SOAK_FP_TAG, soak_fp_set + l);
    for (int k = 0; k < 8; k++) begin
      soak_fp_words.push_back(base + 48'(k * 4));
      soak_fp_types.push_back(ATYPE_F32);
    end
    for (int k = 0; k < 8; k++) begin
      soak_fp_words.push_back(base + 48'h40 + 48'(k * 2));
      soak_fp_types.push_back(ATYPE_F16);
      soak_fp_words.push_back(base + 48'h60 + 48'(k * 2));
      soak_fp_types.push_back(ATYPE_BF16);
    end
  end
endfunction

function automatic void soak_int_atomic(int port, bit [47:0] line, bit [2:0] part);
  bit [63:0] picks[6] = '{0, 1, 64'hFFFF_FFFF, 64'h8000_0000, 64'hFFFF_FFFF_FFFF_FFFF,
                          64'h8000_0000_0000_0000};
  bit [2:0] t = ($urandom % 2) ? ATYPE_I64 : ATYPE_I32;
  bit [47:0] a = line + 48'(($urandom % 16) * 8);
  bit [63:0] v = ($urandom % 3 == 0) ? {$urandom, $urandom} : picks[$urandom%6];
  dsy_req r;
  if (t == ATYPE_I32 && $urandom % 2) a = a + 48'h4;
  r = atomic_req(port, a, 4'($urandom % 10), t, v, picks[$urandom%6], part);
  r.scope = ($urandom % 3) == 0;
  cp_req_q[port].push_back(r);
  last_req = r;
endfunction

function automatic void soak_request(int port);
  int r = $urandom % 100;
  if (r < 36) begin
    rand_client(port, 40, soak_ns, 40, rand_part());
    last_req.scope = ($urandom % 3) == 0;
  end else if (r < 50) begin
    int li = $urandom % soak_no;
    bit [47:0] a;
    bit [2:0] part;
    bit size;
    while (li % NUM_PARTS == part_held) li = $urandom % soak_no;
    a = soak_own_addr(li);
    part = 3'(li % NUM_PARTS);
    size = $urandom % 2;
    a[6] = $urandom % 2;
    if (!size) a[5] = $urandom % 2;
    case ($urandom % 5)
      0, 1: cp_read(port, a, size, {rand_mask32(), rand_mask32()}, part);
      2, 3: cp_write(port, a, size, {rand_mask32(), rand_mask32()}, part);
      default: soak_int_atomic(port, {a[47:7], 7'b0}, part);
    endcase
  end else if (r < 60) begin
    soak_int_atomic(port, line_addr(40, $urandom % soak_ns), rand_part());
  end else if (r < 70 && soak_fp_on) begin
    int i = $urandom % soak_fp_words.size();
    if ($urandom % 5 == 0) cp_read(port, soak_fp_words[i] & ~48'h1F, 1'b0, '1, rand_part());
    else begin
      dsy_req a = atomic_req(port, soak_fp_words[i], 4'(AOP_FADD + $urandom % 3), soak_fp_types[i],
                             64'(fp_special(soak_fp_types[i])), 0, rand_part());
      cp_req_q[port].push_back(a);
      last_req = a;
      soak_fp_reqs.push_back(a);
    end
  end else if (r < 82 && host_pool.size() > 0) begin
    bit [40:0] l = host_pool[$urandom%host_pool.size()];
    case ($urandom % 5)
      0, 1: void'(gpu_read(port, l, $urandom % 2, $urandom % 2, rand_part()));
      2, 3: void'(gpu_write(port, l, $urandom % 2, {rand_mask32(), rand_mask32()}, rand_part()));
      default: soak_int_atomic(port, {l, 7'b0}, rand_part());
    endcase
  end else begin
    bit [47:0] a = line_addr(SOAK_COLD_TAG + $urandom % 32, $urandom % soak_ns);
    a[6] = $urandom % 2;
    if ($urandom % 2) cp_write(port, a, 1'b1, {rand_mask32(), rand_mask32()}, rand_part());
    else cp_read(port, a, 1'b1, '1, rand_part());
  end
endfunction

function automatic void soak_axi_request();
  int port = $urandom % 2;
  dsy_req r;
  if ($urandom % 8 == 0)
    r = axi_burst(port, 1'b0, 8'($urandom % 4), line_addr(SOAK_FP_TAG, soak_fp_set + $urandom % 4),
                  3, rand_part());
  else
    r = axi_burst(port, $urandom % 2, 8'($urandom % 4), line_addr(40, $urandom % (soak_ns / 2)),
                  $urandom % 8, rand_part());
  r.user[3] = $urandom % 2;
  if (r.kind == KIND_AXI_WR) axi_wr_q[port].push_back(r);
  else axi_rd_q[port].push_back(r);
endfunction

// Feeders: one per client port, and port 0's also feeds the two AXI ports
task automatic soak_feed(int port);
  fork
    begin
      soak_feeders++;
      while (soak_on) begin
        if (cp_req_q[port].size() < 2) soak_request(port);
        if (port == 0 && $urandom % 24 == 0 &&
            axi_rd_q[0].size() + axi_wr_q[0].size() + axi_rd_q[1].size() + axi_wr_q[1].size() < 3)
          soak_axi_request();
        repeat (1 + $urandom % 3) @(posedge clk);
      end
      soak_feeders--;
    end
  join_none
endtask

task automatic soak_traffic_start();
  soak_on = 1'b1;
  host_active = 1'b1;
  for (int p = 0; p < NUM_PORTS; p++) soak_feed(p);
endtask

task automatic soak_traffic_stop();
  soak_on = 1'b0;
  while (soak_feeders > 0) @(posedge clk);
  drain();
  host_active = 1'b0;
  host_quiesce();
  drain();
endtask

// Backpressure on every response channel and on the memory port. A ready
// probability never goes to zero, so no channel can be held for good.
task automatic soak_knobs();
  for (int i = 0; i < NUM_PORTS; i++) cp_rsp_ready_pct[i] = 30 + $urandom % 71;
  for (int i = 0; i < 2; i++) begin
    axi_rready_pct[i] = 30 + $urandom % 71;
    axi_bready_pct[i] = 30 + $urandom % 71;
  end
  host_gnt_ready_pct = 30 + $urandom % 71;
  host_rcl_ready_pct = 30 + $urandom % 71;
  mem_ready_pct = 40 + $urandom % 61;
  mem_b_delay_max = 8 + $urandom % 93;
  host_recall_delay = soak_n_knobs[0] ? 400 : 0;
  soak_n_knobs++;
endtask

// Maintenance, one command at a time. A partition command without a way mask
// is checked against the owned pool of its partition, the only lines it is
// known to have allocated. With a way mask the records are checked only.
task automatic soak_maintenance();
  int kind = $urandom % 3;
  int scope = $urandom % 5;
  int part = $urandom % NUM_PARTS;
  longint limit = longint'(SETS) * (NUM_WAYS + 2) * ((soak_interval + 2 > 4) ? soak_interval + 2 : 4) + 10000;
  case (scope)
    0: mnt_command(kind, MNT_RANGE, 0, '0, line_addr(40, $urandom % soak_ns), 1 + $urandom % 64);
    1: mnt_command(kind, MNT_RANGE, 0, '0, line_addr(40, 0) - 48'(8 * 128), SETS + 72);
    2, 3: begin
      bit [15:0] ways = (scope == 3) ? 16'($urandom) & 16'((32'h1 << NUM_WAYS) - 1) : '0;
      mnt_snap.delete();
      mnt_snap_skip.delete();
      mnt_rewritten.delete();
      if (ways == 0)
        for (int li = part; li < soak_no; li += NUM_PARTS)
        for (int h = 0; h < 2; h++) begin
          bit [41:0] hh = soak_own_addr(li) >> 6;
          hh[0] = 1'(h);
          if (img_data.exists(hh)) mnt_snapshot_half(hh);
        end
      mnt_command(kind, MNT_PART, part, ways, '0, 0, 1'b1);
      scope = (ways == 0) ? 2 : 3;
    end
    default: mnt_command(kind, MNT_ALL);
  endcase
  soak_n_mnt[kind][scope]++;
  hm_wait_done(limit, "in the soak");
endtask

// Partition configuration
task automatic soak_config();
  int p = $urandom % NUM_PARTS;
  case ($urandom % 4)
    0: begin
      bit [15:0] m = 16'($urandom) & 16'((32'h1 << NUM_WAYS) - 1);
      if (m == 0) m = 16'h1;
      if ($urandom % 3 == 0) m = 16'((32'h1 << NUM_WAYS) - 1);
      set_ways(p, m);
      $display("[%0d] soak: partition %0d ways %h", cycle, p, m);
      soak_n_ways++;
    end
    // A write-back or MSHR quota of zero stops the partition's misses until it is
    // raised again, which is specified, so a lasting quota is never zero here
    1: begin
      bit [31:0] quota = {8'b0, 8'(1 + $urandom % 3), 8'(1 + $urandom % (NUM_MSHRS / 2)),
                          8'(1 + $urandom % 32)};
      reg_write(reg_part(p, 2), quota);
      $display("[%0d] soak: partition %0d quotas %h", cycle, p, quota);
      soak_drain_allowance(p, quota[7:0], quota[15:8]);
      soak_n_quota++;
    end
    2: begin
      reg_write(reg_part(p, 3), {16'b0, 8'(1 + $urandom % 255), 8'(1 + $urandom % 255)});
      $display("[%0d] soak: partition %0d weights", cycle, p);
      soak_n_weight++;
    end
    default: begin
      reg_write(reg_part(p, 2), {8'b0, 8'd1, 8'd0, 8'd32});
      $display("[%0d] soak: partition %0d quotas 00010020", cycle, p);
      wait_cycles(200 + $urandom % 300);
      reg_write(reg_part(p, 2), {8'b0, 8'd2, 8'(NUM_MSHRS / NUM_PARTS), 8'd16});
      $display("[%0d] soak: partition %0d quotas %h", cycle, p,
               {8'b0, 8'd2, 8'(NUM_MSHRS / NUM_PARTS), 8'd16});
      soak_drain_allowance(p, 32, NUM_MSHRS / NUM_PARTS);
      soak_n_mshr_zero++;
    end
  endcase
endtask

// A fresh line of partition 0 in the error sets, written whole or read whole
task automatic soak_err_line(bit dirty, output bit [47:0] a, output int way);
  dsy_req r[2];
  bit [31:0] st;
  a = line_addr(SOAK_ERR_TAG + soak_err_lines, SETS - 8 + soak_err_lines % 8);
  soak_err_lines++;

  // A way-mask walk of partition 0 could drop the line under the probe
  mnt_wait_shrink();
  for (int h = 0; h < 2; h++) begin
    if (dirty) cp_write($urandom % NUM_PORTS, a + 48'(h * 64), 1'b1, '1, 3'(0));
    else cp_read($urandom % NUM_PORTS, a + 48'(h * 64), 1'b1, '1, 3'(0));
    r[h] = last_req;
  end
  wait_closed(r[0], soak_req_bound);
  wait_closed(r[1], soak_req_bound);
  find_way(a, way);
endtask

// A write's data can reach its bank after the write is acknowledged, and would
// then replace a flip made before it, so the flip waits until the word is stored
task automatic soak_wait_stored(bit [47:0] w);
  dloc_t loc;
  logic [71:0] cw;
  bit [511:0] half = img_get(w[47:6]);
  longint t0 = cycle;
  data_loc(w, loc);
  cw = dram_get(loc.bank, loc.word, loc.row);
  while (cw[63:0] !== half[w[5:3]*64+:64]) begin
    @(posedge clk);
    if (cycle - t0 > soak_req_bound)
      sb_fail($sformatf("word %h not stored %0d cycles after its write was acknowledged", w,
                        cycle - t0));
    cw = dram_get(loc.bank, loc.word, loc.row);
  end
  if (cycle != t0)
    $display("[%0d] soak: word %h stored %0d cycles after its write was acknowledged", cycle, w,
             cycle - t0);
endtask

// Single- and double-bit data errors, found by a read, an atomic, the copy
// engine, or left for a later write-back
task automatic soak_ecc();
  bit [47:0] a, w;
  int way;
  bit double = $urandom % 2;
  logic [71:0] flip, orig;
  dsy_req r;
  int b0 = $urandom % 72;
  int b1 = (b0 + 1 + $urandom % 71) % 72;
  soak_err_line(1'b1, a, way);
  if (way < 0) sb_fail($sformatf("line %h written whole is not cached", a));
  w = a + 48'(($urandom % 16) * 8);
  flip = double ? (one_bit(b0) | one_bit(b1)) : one_bit(b0);
  soak_wait_stored(w);
  inject_data(w, flip, orig);
  if (double) soak_n_ecc2++;
  else soak_n_ecc1++;
  case ($urandom % 4)
    0: begin
      cp_read($urandom % NUM_PORTS, {w[47:6], 6'b0}, 1'b1, '1, 3'(0));
      r = last_req;
    end
    1: begin
      cp_atomic($urandom % NUM_PORTS, w, AOP_ADD, ATYPE_I64, 64'd3, 0, 3'(0));
      r = last_req;
    end
    2: begin
      r = axi_burst(AXI_CE, 1'b0, 8'(8 + $urandom % 4), {w[47:6], 6'b0}, 1, 3'(0));
      axi_rd_q[AXI_CE].push_back(r);
    end
    default: r = null;
  endcase
  if (r != null) wait_closed(r, soak_req_bound);
endtask

// Tag parity on a clean or a dirty line. A dirty line's bytes are lost with
// its way, so the order holds what memory holds from here on.
task automatic soak_tag_parity();
  bit [47:0] a;
  int way;
  bit dirty = $urandom % 2;
  int bits[3] = '{0, TE_STATE_LO + 1, TB_TAG_W};
  int set;
  dsy_req r;
  soak_err_line(dirty, a, way);
  if (way < 0) return;
  set = int'(a[47:7] % SETS);
  @(negedge clk);
  tag_probe(set, way, 64'h1 << bits[$urandom%3]);
  if (dirty)
    for (int h = 0; h < 2; h++) begin
      bit [41:0] hh = a[47:6] + 42'(h);
      img_data[hh] = mem_get(hh);
      img_pois[hh] = mem_pget(hh);
      img_unk[hh]  = '0;
    end
  soak_n_tag++;
  cp_read($urandom % NUM_PORTS, a, 1'b1, '1, 3'(0));
  r = last_req;
  wait_closed(r, soak_req_bound);
  if (r.chunks[0].outcome != CS_MISS)
    sb_fail($sformatf("read after a tag parity error on line %h committed as outcome %0d", a[47:7],
                      r.chunks[0].outcome));
endtask

// Directory parity on the entry of a line the host holds, met by a GPU write
// or a sys-scope read. The line must be recalled to invalid exactly once.
task automatic soak_dir_parity();
  bit [40:0] a = hline(SOAK_DPAR_SET0 + soak_dpar_lines % 8, soak_dpar_lines / 8);
  int bits[4] = '{35, 3, 30, 32};
  int set = dir_set_of(a);
  int way = -1;
  longint t0 = cycle;
  bit shared;
  bit open;
  dsy_req r;
  soak_dpar_lines++;
  host_cmd(HCMD_RU, a);
  if ($urandom % 2) host_cmd(HCMD_STORE, a);
  do begin
    @(posedge clk);
    if (cycle - t0 > soak_req_bound) host_fail(a, "directory parity line not granted");
    open = 0;
    foreach (host_compl_q[i]) if (host_compl_q[i].line == a) open = 1;
    foreach (host_wb_out[i]) if (host_wb_out[i].line == a) open = 1;
  end while (host_cmd_q.size() > 0 || host_line(a).state != HS_E ||
             host_line(a).pending != HREQ_NONE || host_line(a).ack_queued ||
             host_grant_owed(a) || open);
  for (int w = 0; w < DIR_WAYS; w++) begin
    bit [35:0] e = dir_entry(w, set);
    if (e[31:30] != 0 && e[29:0] == a[40:11]) way = w;
  end
  if (way < 0) host_fail(a, "no directory entry holds the line the host was granted");
  @(negedge clk);
  dir_flip(way, set, bits[$urandom%4]);
  soak_n_dpar++;
  t0 = cycle;
  if ($urandom % 2) r = gpu_read($urandom % NUM_PORTS, a, $urandom % 2, 1'b1, rand_part());
  else r = gpu_write($urandom % NUM_PORTS, a, $urandom % 2, {rand_mask32(), rand_mask32()},
                     rand_part());
  wait_closed(r, soak_req_bound);
  while (host_line(a).state != HS_I || host_line(a).answers_open > 0) begin
    @(posedge clk);
    if (cycle - t0 > soak_req_bound) host_fail(a, "line of the bad directory entry not recalled");
  end
  if (host_recalls_since(a, t0, shared) != 1 || shared)
    host_fail(a, "the line of the bad directory entry was not recalled to invalid once");
endtask

// Memory read errors, at a rate for a while or on chosen halves
task automatic soak_mem_errors();
  soak_n_rerr++;
  if ($urandom % 2) begin
    mem_rerr_pct = 1 + $urandom % 3;
    wait_cycles(500 + $urandom % 1000);
    mem_rerr_pct = 0;
  end else
    for (int i = 0; i < 8; i++) begin
      bit [47:0] a = line_addr(($urandom % 2) ? 40 : SOAK_COLD_TAG + $urandom % 32,
                               $urandom % soak_ns);
      mem_rerr_once[a[47:6] + 42'($urandom % 2)] = 1;
    end
endtask

// Memory write errors, at a rate around one maintenance command, whose ERROR
// the command check then judges, or on chosen lines for whatever writes them next
task automatic soak_write_errors();
  soak_n_werr++;
  if ($urandom % 2) begin
    mem_berr_pct = 2 + $urandom % 9;
    soak_maintenance();
    mem_berr_pct = 0;
  end else
    for (int i = 0; i < 8; i++) begin
      int li = $urandom % soak_no;
      case ($urandom % 3)
        0: mem_berr_once[line_addr(40, $urandom % soak_ns) >> 7] = 1;
        1: mem_berr_once[soak_own_addr(li) >> 7] = 1;
        default: mem_berr_once[line_addr(SOAK_COLD_TAG + $urandom % 32, $urandom % soak_ns) >> 7] = 1;
      endcase
    end
endtask

// Requests of a partition are held back until none is queued or being offered,
// so each one is accepted wholly before or after its enable changes
function automatic bit soak_part_queued(int p);
  if (in_hand_part[p] != 0) return 1;
  foreach (cp_req_q[i]) foreach (cp_req_q[i][k]) if (cp_req_q[i][k].part == 3'(p)) return 1;
  foreach (axi_rd_q[i]) foreach (axi_rd_q[i][k]) if (axi_rd_q[i][k].user[2:0] == 3'(p)) return 1;
  foreach (axi_wr_q[i]) foreach (axi_wr_q[i][k]) if (axi_wr_q[i][k].user[2:0] == 3'(p)) return 1;
  return 0;
endfunction

task automatic soak_part_enable(int p, bit en);
  longint t0 = cycle;
  part_held = p;
  while (soak_part_queued(p)) begin
    @(posedge clk);
    if (cycle - t0 > soak_req_bound)
      sb_fail($sformatf("requests of partition %0d still queued after %0d cycles", p, cycle - t0));
  end
  set_enable(p, en);
  if (en) $display("[%0d] soak: partition %0d enabled", cycle, p);
  else $display("[%0d] soak: partition %0d disabled", cycle, p);
  part_held = -1;
endtask

// A partition other than the host's turned off under traffic for a while
task automatic soak_part_off();
  int p;
  if (NUM_PARTS < 2) return;
  p = 1 + $urandom % (NUM_PARTS - 1);
  soak_n_off++;
  soak_part_enable(p, 1'b0);
  wait_cycles(500 + $urandom % 2500);
  soak_part_enable(p, 1'b1);
endtask

// Every kind of action at least once a phase, in a random order
task automatic soak_chaos(int extra);
  int kinds[$] = '{0, 0, 1, 1, 2, 3, 4, 5, 6};
  if (soak_wide) begin
    kinds.push_back(7);
    kinds.push_back(8);
  end
  for (int n = 0; n < extra; n++) kinds.push_back($urandom % (soak_wide ? 9 : 7));
  kinds.shuffle();
  foreach (kinds[n]) begin
    wait_cycles(100 + $urandom % 300);
    $display("[%0d] soak: action %0d", cycle, kinds[n]);
    case (kinds[n])
      0: soak_maintenance();
      1: soak_config();
      2: soak_ecc();
      3: soak_tag_parity();
      4: soak_dir_parity();
      5: soak_mem_errors();
      6: soak_knobs();
      7: soak_write_errors();
      default: soak_part_off();
    endcase
  end
endtask

// Floating-point atomics of the phase: stop them, read every word back once
// they are answered, and replay the log in commit order
task automatic soak_fp_check();
  string prefix = "build/soak_fp";
  string path;
  int status;
  soak_fp_on = 1'b0;
  foreach (soak_fp_reqs[i]) wait_closed(soak_fp_reqs[i], soak_req_bound);
  soak_fp_reqs.delete();

  // Both halves of every line, read whole; a read can meet an injected memory
  // read error after a maintenance drop, so it is repeated then
  for (int l = 0; l < 4; l++)
  for (int half = 0; half < 2; half++) begin
    bit [47:0] a = line_addr(SOAK_FP_TAG, soak_fp_set + l) + 48'(half * 64);
    dsy_req r;
    for (int t = 0; t < 4; t++) begin
      cp_read((l * 2 + half) % NUM_PORTS, a, 1'b1, '1, 3'(0));
      r = last_req;
      wait_closed(r, soak_req_bound);
      if (r.rsp_status == RSP_OK) break;
    end
    if (r.rsp_status != RSP_OK) sb_fail($sformatf("final read of %h answered %0d", a, r.rsp_status));
    foreach (soak_fp_words[i])
    if (soak_fp_words[i][47:6] == a[47:6] && fp_words.exists(soak_fp_words[i])) begin
      int n = atomic_bytes(soak_fp_types[i]);
      bit [4:0] offset = soak_fp_words[i][4:0];
      fp_rec_t e;
      e = '{kind: "F", addr: soak_fp_words[i], atype: soak_fp_types[i], aop: 0, operand: 0,
            value: 64'(r.rsp_data[soak_fp_words[i][5]] >> (8 * offset)) & ((64'h1 << (8 * n)) - 1),
            filled: 1};
      fp_log.push_back(e);
    end
  end
  if (fp_lost.size() != 0) sb_fail("floating-point words lost track of their values");
  void'($value$plusargs("fp_log=%s", prefix));
  path = $sformatf("%s_%0d.txt", prefix, soak_phase);
  if (!fp_log_write(path)) sb_fail($sformatf("cannot write the atomic log %s", path));
  status = $system({"python3 scripts/check_fp_atomics.py ", path});
  if (status != 0) sb_fail($sformatf("floating-point replay of %s failed (status %0d)", path, status));
  soak_n_fp_checked += fp_log.size();
  fp_log.delete();
endtask

task automatic soak_registers();
  reg_write(REG_IRQ_ENABLE, 32'h4);
  reg_write(REG_MNT_INTERVAL, 32'(soak_interval));
endtask

// Reset in mid-traffic, sometimes in a maintenance walk, with the memory model
// and the host agent reset together with the slice
task automatic soak_reset();
  dsy_req first;
  if ($urandom % 2) begin
    int kind = $urandom % 3;
    mnt_command(kind, ($urandom % 2) ? MNT_ALL : MNT_PART, $urandom % NUM_PARTS);
    wait_cycles(200 + $urandom % 600);
  end else wait_cycles(100 + $urandom % 400);
  if (mnt_finished != mnt_accepted) begin
    mnt_abort = 1'b1;
    while (mnt_finished != mnt_accepted) @(posedge clk);
    mnt_abort = 1'b0;
  end
  $display("[%0d] soak: reset with %0d requests outstanding, host holding %0d lines", cycle,
           outstanding, host_held_lines());
  clear_stimulus();
  soak_ready_at = 64'h7FFF_FFFF_FFFF_FFFF;
  rst_n <= 1'b0;
  in_reset = 1'b1;
  wait_cycles(3);
  sb_reset();
  soak_bound_reset();
  soak_fp_reqs.delete();
  fp_log.delete();
  mem_rerr_pct = 0;
  soak_mem_lost = mem_aw_count - mem_b_count;
  // Ahead of whatever the feeders queue meanwhile, so it is offered from the first cycle
  cp_read(0, line_addr(40, 1), 1'b1, '1, 3'(0));
  first = last_req;
  void'(cp_req_q[0].pop_back());
  cp_req_q[0].push_front(first);
  @(negedge clk);
  rst_n <= 1'b1;
  reset_cycle = cycle;
  @(posedge clk);
  in_reset = 1'b0;
  last_progress = cycle;
  host_last_progress = cycle;
  wait_ready();
  soak_ready_at = ready_cycle;
  @(negedge clk);
  if (first.t_accept != ready_cycle)
    sb_fail($sformatf("first request accepted at %0d, ports ready at %0d", first.t_accept,
                      ready_cycle));
  soak_registers();
endtask

// Host copies that are clean must hold what the order holds
function automatic void soak_host_copies();
  int n = 0;
  foreach (host_lines[l]) begin
    dsy_host_line h = host_lines[l];
    bit [1023:0] d = img_line(l);
    bit [15:0] skip = img_line_pois(l) | img_line_unk(l) | h.pois;
    if (h.state == HS_I || h.dirty || h.pending != HREQ_NONE || host_data_owed(l)) continue;
    for (int w = 0; w < 16; w++)
    if (!skip[w] && h.data[w*64+:64] != d[w*64+:64])
      host_fail(l, $sformatf("host copy word %0d is %h, the order holds %h", w, h.data[w*64+:64],
                             d[w*64+:64]));
    n++;
  end
  $display("soak: %0d clean host copies match the order", n);
endfunction

task automatic soak_final();
  int bad = 0;
  soak_host_copies();
  reg_write(REG_MNT_INTERVAL, 32'd2);
  hm_final_flush();

  // Memory halves that the order never wrote must still hold their initial contents
  foreach (mem_data[h])
  if (!img_data.exists(h) && mem_compare(h) != 0) begin
    if (bad == 0) print_history(h, 0);
    bad++;
  end
  if (bad != 0) sb_fail($sformatf("%0d halves written in memory that the order never wrote", bad));
  wait_cycles(4 * mem_b_delay_max + 16);
  if (mem_aw_count - mem_b_count != soak_mem_lost)
    sb_fail($sformatf("%0d memory writes without a B (%0d lost at reset)",
                      mem_aw_count - mem_b_count - soak_mem_lost, soak_mem_lost));
  if (cp_req_valid != 0 || ho_req_valid || ho_wb_valid || awvalid[0] || awvalid[1] ||
      arvalid[0] || arvalid[1] || wvalid[0] || wvalid[1])
    sb_fail("a request valid is still high after the drain");
endtask

task automatic t_soak();
  int extra = 2;
  void'($value$plusargs("soak_extra=%d", extra));
  soak_wide = $test$plusargs("soak_wide");
  soak_interval = 2 + $urandom % 3;
  mnt_setup(soak_interval);
  soak_cycle0 = cycle;
  soak_ns = (160 < SETS - 16) ? 160 : SETS - 16;
  soak_no = 2 * soak_ns;
  soak_fp_set = 7;
  soak_fp_setup();
  soak_bound_reset();

  // Host pool: even lines of the shared pool, and lines crowding three directory sets
  host_pool.delete();
  for (int li = 0; li < soak_ns; li += 2) host_pool.push_back(line_addr(40, li) >> 7);
  for (int s = 0; s < 3; s++)
  for (int k = 0; k < 12; k++) host_pool.push_back(hline(dir_set_of(line_addr(40, s) >> 7), k));
  host_op_pct = 20;

  soak_watch = 1'b1;
  for (soak_phase = 0; soak_phase < 2; soak_phase++) begin
    soak_fp_on = 1'b1;
    soak_knobs();
    soak_traffic_start();
    soak_chaos(extra);
    soak_fp_check();
    if (soak_phase == 0) soak_reset();
    else soak_traffic_stop();
  end
  soak_final();
  soak_watch = 1'b0;

  $display("soak: %0d cycles, interval %0d, oldest request %0d cycles (bound %0d), %s",
           cycle - soak_cycle0, soak_interval, soak_oldest, soak_req_bound, soak_oldest_what);
  $display("soak: maintenance by kind and scope (range, long range, partition, partition with ways, all): %p",
           soak_n_mnt);
  $display("soak: %0d way masks, %0d quotas, %0d weights, %0d MSHR quota stalls, %0d knob changes",
           soak_n_ways, soak_n_quota, soak_n_weight, soak_n_mshr_zero, soak_n_knobs);
  $display("soak: %0d single and %0d double data errors, %0d tag and %0d directory parity errors, %0d memory error bursts",
           soak_n_ecc1, soak_n_ecc2, soak_n_tag, soak_n_dpar, soak_n_rerr);
  $display("soak: %0d write-backs carried a half's data from before a host half of its line",
           st_host_prior_wb);
  $display("soak: %0d int and %0d fp atomics, %0d fp log records replayed, %0d atomic fetch errors",
           st_int_atomic, st_fp_atomic, soak_n_fp_checked, st_atomic_fetch_err);
  if (soak_wide)
    $display("soak: %0d memory write error actions, %0d partitions disabled for a while, %0d client requests answered ERR as malformed",
             soak_n_werr, soak_n_off, st_malformed_err);
  host_stats();
  $display("SOAK_CYCLES %0d", cycle);
endtask

`DSY_TEST("soak", t_soak())
