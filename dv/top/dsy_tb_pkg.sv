// Top-level testbench: shared state, reference model and scoreboard
package dsy_tb_pkg;

  `include "dsy_defs.vh"

  // Build shape, set by tb_top at time zero
  int num_ports = 8;
  int num_parts = 8;
  int num_ways = 16;
  int num_sets = 512;
  int num_mshrs = 128;
  int src_ce = 8;
  int src_hio = 9;

  longint cycle;
  bit part_enabled[8] = '{default: 1'b1};
  bit in_reset = 1'b1;
  longint last_progress;

  // Request kinds
  localparam int KIND_CLIENT = 0;
  localparam int KIND_AXI_RD = 1;
  localparam int KIND_AXI_WR = 2;

  // AXI master index: 0 copy engine, 1 host I/O
  localparam int AXI_CE = 0;
  localparam int AXI_HIO = 1;

  // Traffic knobs
  int cp_rsp_ready_pct[16];
  int cp_max_outstanding = 64;
  int axi_rready_pct[2] = '{100, 100};
  int axi_bready_pct[2] = '{100, 100};
  int axi_max_bursts = 8;

  // Memory model knobs
  int mem_latency = 200;
  int mem_latency_max = 0;
  int mem_bank_busy = 2;
  int mem_reorder = 1;
  int mem_b_delay_min = 1;
  int mem_b_delay_max = 8;
  int mem_rerr_pct = 0;
  int mem_berr_pct = 0;
  int mem_ready_pct = 100;
  // No new B response is offered while set
  bit mem_b_stall = 1'b0;

  localparam int LINE_W_TB = 41;

  typedef class dsy_req;

  class dsy_chunk;
    int src;
    bit wr;
    bit atomic;
    bit [LINE_W_TB-1:0] line;
    bit half;
    bit [63:0] mask;
    bit [511:0] data;
    bit done;
    bit [2:0] outcome;
    longint commit_cycle;
    bit [511:0] snap;
    bit [7:0] snap_pois;
    bit [7:0] snap_unk;
    dsy_req req;

    // Atomic result in the reference model
    bit [63:0] old;
    bit old_known;
    bit old_pois;
    int fp_index = -1;
  endclass

  class dsy_req;
    int src;
    int kind;
    int serial;

    // Client fields
    bit [3:0] opcode;
    bit size;
    bit [47:0] addr;
    bit [63:0] mask;
    bit [255:0] beat_data[2];
    bit [31:0] beat_mask[2];
    bit [2:0] part;
    bit scope;
    bit [1:0] order;
    bit [7:0] cid;
    bit [7:0] tag;
    bit [3:0] aop;
    bit [2:0] atype;
    bit malformed;

    // AXI fields
    bit [7:0] id;
    bit [7:0] len;
    bit [2:0] axsize;
    bit [1:0] burst;
    bit [3:0] user;
    bit [255:0] wdata[$];
    bit [31:0] wstrb[$];
    bit bad;

    dsy_chunk chunks[$];
    longint t_accept;
    longint t_first_rsp;
    int beats_seen;
    bit [255:0] rsp_data[2];
    bit [1:0] rsp_status;
    bit [3:0] rsp_pois[2];
    bit closed;
    bit rsp_err;
    bit rsp_poison;
  endclass

  typedef struct {
    longint cyc;
    bit valid;
    bit [3:0] opc;
    bit [2:0] outcome;
    bit [3:0] src;
    bit [6:0] rid;
    bit [2:0] part;
    bit [40:0] line;
    bit half;
    bit [63:0] mask;
    bit [511:0] data;
    bit hwr;
    bit [7:0] hseq;
    bit sb_valid;
    bit [3:0] sb_reason;
    bit [3:0] aop;
    bit [2:0] atype;
    bit [63:0] cmp;
  } cs_rec_t;

  typedef struct {
    longint cyc;
    int port;
    bit [255:0] data;
    bit [1:0] status;
    bit [3:0] poison;
    bit last;
    bit [3:0] opcode;
    bit [7:0] cid;
    bit [7:0] tag;
    bit [1:0] order;
  } cp_rsp_t;

  typedef struct {
    longint cyc;
    int port;
    bit is_b;
    bit [7:0] id;
    bit [255:0] data;
    bit [1:0] resp;
    bit last;
  } axi_rsp_t;

  // Event queues, filled at the clock edge and drained by sb_process
  cs_rec_t cs_q[$];
  cp_rsp_t cp_rsp_q[$];

  // Commit records kept for the forward-progress tests while cs_log_on is set, data dropped
  bit cs_log_on;
  cs_rec_t cs_log[$];
  axi_rsp_t axi_rsp_q[$];

  // Stimulus queues read by the bus-functional models
  dsy_req cp_req_q[16][$];
  dsy_req axi_rd_q[2][$];
  dsy_req axi_wr_q[2][$];

  // Memory storage, shared by the memory model and the reference model
  bit [511:0] mem_data[bit [41:0]];
  bit [7:0] mem_pois[bit [41:0]];
  longint mem_rerr_at[bit [41:0]][$];
  bit mem_rerr_once[bit [41:0]];
  bit mem_r_hold[bit [41:0]];
  bit mem_berr_once[bit [40:0]];
  int mem_ar_count;
  int mem_aw_count;
  int mem_r_beats;
  int mem_b_count;
  bit wb_check_image = 1'b1;
  longint mem_r_last[bit [41:0]];
  longint mem_aw_log_cycle[$];
  bit [41:0] mem_aw_log_half[$];
  longint mem_ar_log_cycle[$];
  bit [41:0] mem_ar_log_half[$];
  bit [7:0] mem_ar_log_id[$];

  typedef struct {
    longint cyc;
    bit [41:0] half;
    bit [511:0] data;
    bit [63:0] strb;
    bit [7:0] user;
    bit last;
  } mem_w_t;
  mem_w_t mem_w_log[$];

  // Bytes a test allows the slice to write to memory, by half
  bit [63:0] mem_w_limit[bit [41:0]];

  // Reference image in serialization order, by half-line address
  bit [511:0] img_data[bit [41:0]];
  bit [7:0] img_pois[bit [41:0]];
  bit [7:0] img_unk[bit [41:0]];

  // Bytes written since the latest REPAIR of their sector, for the host grant check
  bit [63:0] host_rewritten[bit [41:0]];

  // A half's image before each host data half committed over it, oldest first.
  // An entry lasts 2,000 cycles, and a memory write of the half drops the
  // entries it may carry and those before them.
  typedef struct {
    longint cyc;
    bit [511:0] data;
    bit [7:0] pois;
    bit [7:0] unk;
  } host_prior_t;
  host_prior_t host_prior[bit [41:0]][$];
  int st_host_prior_wb;

  // Scoreboard state
  dsy_chunk pend[bit [47:0]][$];
  dsy_chunk hio_order[$];
  dsy_req cp_out[int];
  dsy_req axi_rd_out[int][$];
  dsy_req axi_wr_out[int][$];
  cp_rsp_t cp_cur_beats[16][$];
  int req_serial;
  int outstanding;
  int in_hand;
  int in_hand_part[8];
  bit [40:0] trace_line;
  bit trace_on;
  int trace_src = -1;
  string img_hist[bit [41:0]][$];
  int last_sb_reason[bit [47:0]];
  longint last_sb_cycle[bit [47:0]];
  int hseq_seen;
  bit [7:0] hseq_next;

  // Statistics
  int st_hit, st_miss, st_write, st_error, st_sb, st_atomic, st_repair, st_other;
  int st_sb_reason[16];
  int st_cp_rsp, st_axi_r, st_axi_b, st_malformed_err;
  int st_unpaired_err;

  // Partition whose operations must never wait for an MSHR or write-back entry
  int iso_part = -1;
  int iso_sent_back;

  // ERROR commits a test has caused on purpose, such as by disabling a partition
  int err_commit_allow;

  bit [40:0] malformed_lines[16][$];

  function automatic bit err_commit_explained(cs_rec_t rec);
    if (rec.src < 16)
      foreach (malformed_lines[rec.src][i])
        if (malformed_lines[rec.src][i] == rec.line) begin
          malformed_lines[rec.src].delete(i);
          st_unpaired_err++;
          return 1;
        end
    if (rec.part < 8 && !part_enabled[rec.part]) begin
      st_unpaired_err++;
      return 1;
    end
    if (err_commit_allow > 0) begin
      err_commit_allow--;
      st_unpaired_err++;
      return 1;
    end
    return 0;
  endfunction
  int st_wide_read;

  // Tag slots and send-backs per partition, read by the fair-sharing tests
  longint st_part_slots[8];
  longint st_part_sb[8][16];

  // Maintenance. A step that writes back takes the image of its line, because a
  // clean keeps the line and a later write may hit it before the write-back
  // reaches memory. The memory model checks that write-back against the copy.
  localparam int SRC_MAINT_TB = 13;
  typedef struct {
    longint cyc;
    bit [40:0] line;
    bit [2:0] part;
    bit [4:0] mask;
    bit rid;
  } mnt_rec_t;
  typedef struct {
    bit [3:0] sectors;
    bit [511:0] data[2];
    bit [7:0] pois[2];
    bit [7:0] unk[2];
    bit walk;
  } mnt_copy_t;
  mnt_rec_t mnt_recs[$];
  mnt_copy_t mnt_wb_copy[bit [40:0]][$];

  // Scope image taken when a command is accepted, and the bytes written since
  bit [511:0] mnt_snap[bit [41:0]];
  bit [7:0] mnt_snap_skip[bit [41:0]];
  bit [63:0] mnt_rewritten[bit [41:0]];
  longint mem_b_log_cycle[$];
  bit [40:0] mem_b_log_line[$];

  // Memory write errors by their B, and whether the write was a command's own write-back
  longint mem_berr_log_cycle[$];
  bit mem_berr_log_cmd[$];

  // Failures
  function automatic void sb_fail(string msg);
    $display("[%0d] ERROR %s", cycle, msg);
    $fatal(1, "top-level check failed at cycle %0d", cycle);
  endfunction

  // Initial memory contents, a fixed function of the address
  function automatic bit [63:0] mix64(bit [63:0] x);
    x = x + 64'h9E3779B97F4A7C15;
    x = (x ^ (x >> 30)) * 64'hBF58476D1CE4E5B9;
    x = (x ^ (x >> 27)) * 64'h94D049BB133111EB;
    return x ^ (x >> 31);
  endfunction

  function automatic bit [511:0] mem_init(bit [41:0] h);
    bit [511:0] r;
    for (int w = 0; w < 8; w++) r[w*64+:64] = mix64({19'h5D5, h, 3'(w)});
    return r;
  endfunction

  function automatic bit [511:0] mem_get(bit [41:0] h);
    return mem_data.exists(h) ? mem_data[h] : mem_init(h);
  endfunction

  function automatic bit [7:0] mem_pget(bit [41:0] h);
    return mem_pois.exists(h) ? mem_pois[h] : 8'h00;
  endfunction

  function automatic bit [511:0] img_get(bit [41:0] h);
    return img_data.exists(h) ? img_data[h] : mem_init(h);
  endfunction

  function automatic bit [7:0] img_pget(bit [41:0] h);
    return img_pois.exists(h) ? img_pois[h] : 8'h00;
  endfunction

  function automatic bit [7:0] img_uget(bit [41:0] h);
    return img_unk.exists(h) ? img_unk[h] : 8'h00;
  endfunction

  // Poison a word in memory before traffic; the image starts with it too
  function automatic void mem_poison_word(bit [41:0] h, int word);
    bit [7:0] p = mem_pget(h);
    p[word] = 1'b1;
    mem_pois[h] = p;
    p = img_pget(h);
    p[word] = 1'b1;
    img_pois[h] = p;
  endfunction

  // A write under its mask. A partial write to a poisoned word keeps the word
  // poisoned in the array but may also be served from valid bytes, so the
  // model marks that word unknown instead of guessing.
  function automatic void img_write(bit [41:0] h, bit [63:0] mask, bit [511:0] data);
    bit [511:0] d = img_get(h);
    bit [  7:0] p = img_pget(h);
    bit [  7:0] u = img_uget(h);
    for (int b = 0; b < 64; b++) if (mask[b]) d[b*8+:8] = data[b*8+:8];
    for (int w = 0; w < 8; w++) begin
      if (mask[w*8+:8] == 8'hFF) begin
        p[w] = 1'b0;
        u[w] = 1'b0;
      end else if (mask[w*8+:8] != 8'h00 && (p[w] || u[w])) begin
        p[w] = 1'b0;
        u[w] = 1'b1;
      end
    end
    img_data[h] = d;
    img_pois[h] = p;
    img_unk[h]  = u;
    if (host_rewritten.exists(h)) host_rewritten[h] |= mask;
    fp_touch(h, mask, 1'b1);
    if (mnt_snap.exists(h)) mnt_rewritten[h] |= mask;
  endfunction

  // Reset discards the cache, so the image becomes the memory contents
  function automatic void img_from_memory();
    img_data.delete();
    img_pois.delete();
    img_unk.delete();
    foreach (mem_data[h]) img_data[h] = mem_data[h];
    foreach (mem_pois[h]) img_pois[h] = mem_pois[h];
  endfunction

  function automatic bit [47:0] pend_key(int src, bit wr, bit [40:0] line);
    return {src[3:0], (src >= src_ce) ? wr : 1'b0, 2'b00, line};
  endfunction

  function automatic string chunk_str(dsy_chunk c);
    return $sformatf(
        "src %0d %s line %h half %0d mask %h",
        c.src,
        c.wr ? "write" : "read",
        c.line,
        c.half,
        c.mask
    );
  endfunction

  function automatic void add_chunk(dsy_req r, bit wr, bit [41:0] h, bit [63:0] mask,
                                    bit [511:0] data, bit atomic);
    dsy_chunk c = new;
    c.src = r.src;
    c.wr = wr;
    c.atomic = atomic;
    c.line = h[41:1];
    c.half = h[0];
    c.mask = mask;
    c.data = data;
    c.req = r;
    r.chunks.push_back(c);
    pend[pend_key(c.src, wr, c.line)].push_back(c);
    if (trace_on && c.line == trace_line)
      $display(
          "[%0d] trace: accepted %s cid %h tag %h id %h", cycle, chunk_str(c), r.cid, r.tag, r.id
      );
    if (wr && r.src == src_hio) hio_order.push_back(c);
  endfunction

  // Client request accepted by its port
  function automatic void sb_client_accept(dsy_req r);
    bit [41:0] h = r.addr[47:6];
    bit [63:0] m;
    bit [511:0] d;
    int key = r.src * 65536 + r.cid * 256 + r.tag;
    if (cp_out.exists(key))
      sb_fail($sformatf("port %0d reuses cid %h tag %h", r.src, r.cid, r.tag));
    r.t_accept = cycle;
    r.serial = req_serial++;
    cp_out[key] = r;
    outstanding++;
    in_hand--;
    in_hand_part[r.part]--;
    if (r.opcode == REQ_ATOMIC && atomic_malformed(r.aop, r.atype, r.addr)) r.malformed = 1;
    if (r.part >= num_parts || !part_enabled[r.part]) r.malformed = 1;
    if (r.malformed) begin
      malformed_lines[r.src].push_back(r.addr[47:7]);
      return;
    end
    case (r.opcode)
      REQ_READ: begin
        m = r.size ? r.mask : (64'(r.mask[31:0]) << (r.addr[5] * 32));
        add_chunk(r, 1'b0, h, m, '0, 1'b0);
      end
      REQ_WRITE: begin
        if (r.size) begin
          m = {r.beat_mask[1], r.beat_mask[0]};
          d = {r.beat_data[1], r.beat_data[0]};
        end else begin
          m = 64'(r.beat_mask[0]) << (r.addr[5] * 32);
          d = 512'(r.beat_data[0]) << (r.addr[5] * 256);
        end
        add_chunk(r, 1'b1, h, m, d, 1'b0);
      end
      default: atomic_accept(r);
    endcase
  endfunction

  // An AXI burst is legal when it is INCR, full width, aligned and stays in 4 KiB
  function automatic bit axi_is_bad(dsy_req r);
    if (r.burst != AXI_BURST_INCR) return 1;
    if (r.axsize != 3'd5) return 1;
    if (r.addr[4:0] != 0) return 1;
    if ({1'b0, r.addr[11:0]} + 13'((r.len + 1) * 32) > 13'd4096) return 1;
    if (r.user[2:0] >= num_parts || !part_enabled[r.user[2:0]]) return 1;
    return 0;
  endfunction

  // AXI burst accepted on AR or AW; chunks are cut at 64-byte boundaries
  function automatic void sb_axi_accept(dsy_req r);
    int port = (r.src == src_ce) ? AXI_CE : AXI_HIO;
    int key = port * 256 + r.id;
    r.t_accept = cycle;
    r.serial = req_serial++;
    r.bad = axi_is_bad(r);
    outstanding++;
    in_hand--;
    in_hand_part[r.user[2:0]]--;
    if (r.kind == KIND_AXI_RD) axi_rd_out[key].push_back(r);
    else axi_wr_out[key].push_back(r);
    if (r.bad) return;
    begin
      bit [ 41:0] h = r.addr[47:6];
      bit [ 63:0] m = '0;
      bit [511:0] d = '0;
      for (int i = 0; i <= r.len; i++) begin
        bit [47:0] a = r.addr + 48'(i * 32);
        if (a[47:6] != h) begin
          if (r.kind == KIND_AXI_RD || m != 0) add_chunk(r, r.kind == KIND_AXI_WR, h, m, d, 1'b0);
          h = a[47:6];
          m = '0;
          d = '0;
        end
        if (r.kind == KIND_AXI_RD) m[a[5]*32+:32] = '1;
        else begin
          m[a[5]*32+:32]   = r.wstrb[i];
          d[a[5]*256+:256] = r.wdata[i];
        end
      end
      if (r.kind == KIND_AXI_RD || m != 0) add_chunk(r, r.kind == KIND_AXI_WR, h, m, d, 1'b0);
    end
  endfunction

  // An AXI read chunk may read more of its half than its beats cover
  function automatic bit mask_ok(dsy_chunk c, bit [63:0] mask);
    if (c.mask == mask) return 1;
    if (!c.wr && c.src >= src_ce && (mask & c.mask) == c.mask) begin
      st_wide_read++;
      return 1;
    end
    return 0;
  endfunction

  `include "dsy_atomic_model.svh"
  // A maintenance step changes no data; one that writes back leaves a copy of its line
  function automatic void mnt_record(cs_rec_t rec);
    mnt_rec_t m;
    if (rec.outcome != CS_MAINT || rec.src != 4'(SRC_MAINT_TB) || rec.half != 0 || rec.data != 0 ||
        rec.mask[63:5] != 0)
      sb_fail($sformatf(
              "malformed MAINT record: outcome %0d src %0d half %0d mask %h",
              rec.outcome,
              rec.src,
              rec.half,
              rec.mask
              ));
    m.cyc  = rec.cyc;
    m.line = rec.line;
    m.part = rec.part;
    m.mask = rec.mask[4:0];
    m.rid  = rec.rid[0];
    mnt_recs.push_back(m);
    st_other++;
    if (rec.mask[3:0] != 0) begin
      mnt_copy_t c;
      c.sectors = rec.mask[3:0];
      c.walk = rec.rid[0];
      for (int i = 0; i < 2; i++) begin
        c.data[i] = img_get({rec.line, 1'(i)});
        c.pois[i] = img_pget({rec.line, 1'(i)});
        c.unk[i]  = img_uget({rec.line, 1'(i)});
      end
      mnt_wb_copy[rec.line].push_back(c);
    end
  endfunction
  `include "dsy_host_ref.svh"

  // Commit stream
  function automatic void sb_commit(cs_rec_t rec);
    bit [47:0] key;
    dsy_chunk c;
    bit [41:0] h = {rec.line, rec.half};
    bit is_wr;
    last_progress = cycle;
    if (trace_on && rec.line == trace_line || trace_src == int'(rec.src))
      $display(
          "[%0d] trace: %s src %0d opc %0d outcome %0d line %h half %0d part %0d mask %h reason %0d hwr %0d hseq %0d",
          rec.cyc,
          rec.sb_valid ? "sent back" : "commit",
          rec.src,
          rec.opc,
          rec.outcome,
          rec.line,
          rec.half,
          rec.part,
          rec.mask,
          rec.sb_reason,
          rec.hwr,
          rec.hseq
      );
    if (rec.src < 4'(num_ports + 2)) begin
      st_part_slots[rec.part]++;
      if (rec.sb_valid) st_part_sb[rec.part][rec.sb_reason]++;
    end
    if (rec.sb_valid) begin
      bit [47:0] k = pend_key(rec.src, rec.opc != OPC_READ, rec.line);
      if (rec.part == iso_part && (rec.sb_reason == WAIT_MSHR_RES || rec.sb_reason == WAIT_WBB_RES))
        iso_sent_back++;
      last_sb_reason[k] = rec.sb_reason;
      last_sb_cycle[k]  = rec.cyc;
      host_sendback(rec);
      st_sb++;
      st_sb_reason[rec.sb_reason]++;
      return;
    end
    if (rec.src == SRC_REPAIR || rec.opc == OPC_REPAIR || rec.outcome == CS_REPAIR) begin
      host_repair(rec);
      repair_log(rec);
      st_repair++;
      return;
    end
    if (host_commit(rec)) return;
    if (rec.opc == OPC_MAINT) begin
      mnt_record(rec);
      return;
    end
    if (rec.opc == OPC_COMPL) begin
      st_other++;
      return;
    end
    if (rec.src >= 4'(num_ports + 2)) sb_fail($sformatf("commit from unknown source %0d", rec.src));
    is_wr = (rec.opc != OPC_READ);
    key   = pend_key(rec.src, is_wr, rec.line);
    if (!pend.exists(key) || pend[key].size() == 0) begin
      if (rec.outcome == CS_ERROR && err_commit_explained(rec)) return;
      sb_fail($sformatf(
              "commit with no pending request: src %0d opc %0d outcome %0d line %h half %0d mask %h",
              rec.src,
              rec.opc,
              rec.outcome,
              rec.line,
              rec.half,
              rec.mask
              ));
    end
    c = pend[key][0];

    // The specification gives no mask for the ERROR record of an atomic whose fetch failed
    if (c.atomic != (rec.opc == OPC_ATOMIC) || c.half != rec.half ||
        (!mask_ok(c, rec.mask) && !(c.atomic && rec.outcome == CS_ERROR))) begin
      if (rec.outcome == CS_ERROR && err_commit_explained(rec)) return;
      sb_fail($sformatf(
              "commit out of arrival order: got opc %0d line %h half %0d mask %h, oldest pending is %s",
              rec.opc,
              rec.line,
              rec.half,
              rec.mask,
              chunk_str(
                  c
              )
              ));
    end
    void'(pend[key].pop_front());
    if (pend[key].size() == 0) pend.delete(key);
    c.done = 1;
    c.outcome = rec.outcome;
    c.commit_cycle = rec.cyc;
    host_check_gpu(c, rec.outcome);
    if (c.atomic) begin
      if (rec.outcome == CS_ERROR && mem_err_between(h, c.req.t_accept, rec.cyc)) begin
        st_atomic_fetch_err++;
        return;
      end
      if (rec.outcome != CS_ATOMIC)
        sb_fail($sformatf("well-formed atomic committed as outcome %0d: %s", rec.outcome,
                          chunk_str(c)));
      atomic_commit(c, rec);
      st_atomic++;
      return;
    end
    if (rec.outcome == CS_ERROR && !err_commit_explained(rec))
      sb_fail($sformatf("well-formed request committed as ERROR: %s", chunk_str(c)));
    case (rec.outcome)
      CS_HIT, CS_MISS: begin
        if (c.wr)
          sb_fail($sformatf("write committed as read outcome %0d: %s", rec.outcome, chunk_str(c)));
        c.snap = img_get(h);
        c.snap_pois = img_pget(h);
        c.snap_unk = img_uget(h);
        if (rec.outcome == CS_HIT) st_hit++;
        else st_miss++;
      end
      CS_WRITE: begin
        if (!c.wr) sb_fail($sformatf("read committed as WRITE: %s", chunk_str(c)));
        for (int b = 0; b < 64; b++)
        if (c.mask[b] && rec.data[b*8+:8] != c.data[b*8+:8])
          sb_fail($sformatf("commit data differs from request at byte %0d: %s", b, chunk_str(c)));
        img_write(h, c.mask, c.data);
        img_hist[h].push_back($sformatf("%0d: write src %0d mask %h", rec.cyc, c.src, c.mask));
        if (img_hist[h].size() > 12) void'(img_hist[h].pop_front());
        st_write++;
        if (c.src == src_hio) begin
          if (hio_order.size() == 0 || hio_order[0] != c)
            sb_fail($sformatf("host I/O write committed out of arrival order: %s", chunk_str(c)));
          void'(hio_order.pop_front());
          if (!rec.hwr) sb_fail("host I/O write commit without cs_hwr");
          if (hseq_seen > 0 && rec.hseq != hseq_next)
            sb_fail($sformatf("host write sequence %0d, expected %0d", rec.hseq, hseq_next));
          hseq_next = rec.hseq + 1;
          hseq_seen++;
        end
      end
      CS_ERROR: st_error++;
      default:  sb_fail($sformatf("unexpected outcome %0d for %s", rec.outcome, chunk_str(c)));
    endcase
  endfunction

  // An atomic whose fetch failed commits as ERROR, which needs a failed read of its half
  // while it was in the slice
  int st_atomic_fetch_err;

  function automatic bit mem_err_between(bit [41:0] h, longint first, longint last);
    if (!mem_rerr_at.exists(h)) return 0;
    foreach (mem_rerr_at[h][i]) if (mem_rerr_at[h][i] > first && mem_rerr_at[h][i] <= last) return 1;
    return 0;
  endfunction

  // REPAIR records by half, for the error rule below
  longint repair_at[bit [41:0]][$];

  function automatic void repair_log(cs_rec_t rec);
    for (int half = 0; half < 2; half++)
      if (rec.mask[half*2+:2] != 0) repair_at[{rec.line, 1'(half)}].push_back(rec.cyc);
  endfunction

  // A memory read error that reached the fill of this chunk makes an error
  // response legal. A read that commits as a miss after the failed beat came
  // back but before the REPAIR record of its half still joins that miss, so
  // the error may also lie between the last repair before the commit and the
  // first one after it.
  function automatic bit mem_err_covers(dsy_chunk c);
    bit [41:0] h = {c.line, c.half};
    longint last_repair = 0;
    longint next_repair = -1;
    if (c.outcome != CS_MISS || !mem_rerr_at.exists(h)) return 0;
    foreach (mem_rerr_at[h][i]) if (mem_rerr_at[h][i] > c.commit_cycle) return 1;
    if (repair_at.exists(h))
      foreach (repair_at[h][i]) begin
        if (repair_at[h][i] <= c.commit_cycle) last_repair = repair_at[h][i];
        else if (next_repair < 0) next_repair = repair_at[h][i];
      end
    // The REPAIR record can come after the reads of the miss are answered, so
    // with none recorded since the commit every later error counts
    foreach (mem_rerr_at[h][i])
      if (mem_rerr_at[h][i] > last_repair && (next_repair < 0 || mem_rerr_at[h][i] <= next_repair))
        return 1;
    return 0;
  endfunction

  // What is known about a half, printed with a data mismatch
  function automatic void print_history(bit [41:0] h, int byte_index);
    $display("  history of half %h (byte %0d, memory now %h, initial %h):", h, byte_index, mem_get(
             h) [byte_index*8+:8], mem_init(h) [byte_index*8+:8]);
    if (img_hist.exists(h)) foreach (img_hist[h][i]) $display("    commit %s", img_hist[h][i]);
    foreach (mem_w_log[i])
    if (mem_w_log[i].half == h)
      $display(
          "    memory write at %0d strobe %h byte %0d %h",
          mem_w_log[i].cyc,
          mem_w_log[i].strb,
          byte_index,
          mem_w_log[i].data[byte_index*8+:8]
      );
    foreach (mem_ar_log_half[i])
    if (mem_ar_log_half[i] == h) $display("    memory read at %0d", mem_ar_log_cycle[i]);
  endfunction

  // Check 32 bytes of read data against the snapshot of a committed chunk
  function automatic bit [1:0] check_beat(dsy_chunk c, int lane, bit [31:0] m32, bit [255:0] data,
                                          bit [3:0] pois, string who);
    bit [1:0] seen = 2'b00;  // bit 0 a masked word is poisoned
    for (int w = 0; w < 4; w++) begin
      int gw = lane * 4 + w;
      if (m32[w*8+:8] == 0) continue;
      if (c.snap_unk[gw]) continue;
      if (c.snap_pois[gw]) begin
        if (!pois[w])
          sb_fail($sformatf("%s: word %0d should be poisoned (%s)", who, gw, chunk_str(c)));
        seen[0] = 1;
        continue;
      end
      if (pois[w]) sb_fail($sformatf("%s: word %0d returned poisoned (%s)", who, gw, chunk_str(c)));
      for (int b = 0; b < 8; b++) begin
        int ib = w * 8 + b;
        if (m32[ib] && data[ib*8+:8] != c.snap[(lane*32+ib)*8+:8]) begin
          print_history({c.line, c.half}, lane * 32 + ib);
          sb_fail($sformatf(
                  "%s: byte %0d is %h, expected %h (%s, committed at %0d)",
                  who,
                  lane * 32 + ib,
                  data[ib*8+:8],
                  c.snap[(lane*32+ib)*8+:8],
                  chunk_str(
                      c
                  ),
                  c.commit_cycle
                  ));
        end
      end
    end
    return seen;
  endfunction

  function automatic void close_req(dsy_req r);
    if (r.closed) sb_fail("request answered twice");
    r.closed = 1;
    outstanding--;
    last_progress = cycle;
  endfunction

  // A whole client response, beats in order
  function automatic void sb_client_rsp(int port, cp_rsp_t beats[$]);
    int key = port * 65536 + beats[0].cid * 256 + beats[0].tag;
    dsy_req r;
    string who;
    if (!cp_out.exists(key))
      sb_fail($sformatf(
              "port %0d response for unknown cid %h tag %h", port, beats[0].cid, beats[0].tag));
    r = cp_out[key];
    cp_out.delete(key);
    who = $sformatf("port %0d cid %h tag %h addr %h", port, r.cid, r.tag, r.addr);
    r.t_first_rsp = beats[0].cyc;
    r.rsp_status = beats[0].status;
    foreach (beats[i]) begin
      if (beats[i].status != RSP_OK) r.rsp_status = beats[i].status;
      if (i < 2) begin
        r.rsp_data[i] = beats[i].data;
        r.rsp_pois[i] = beats[i].poison;
      end
    end
    if (beats[0].opcode != r.opcode || beats[0].order != r.order)
      sb_fail($sformatf(
              "%s: response opcode %0d order %0d, request had %0d and %0d",
              who,
              beats[0].opcode,
              beats[0].order,
              r.opcode,
              r.order
              ));
    if (r.malformed) begin
      if (beats.size() != 1 || beats[0].status != RSP_ERR)
        sb_fail($sformatf("%s: expected one ERR beat for a malformed request", who));
      st_malformed_err++;
      close_req(r);
      st_cp_rsp++;
      return;
    end
    if (r.opcode == REQ_ATOMIC) begin
      atomic_rsp(r, beats, who);
      close_req(r);
      st_cp_rsp++;
      return;
    end
    if (!r.chunks[0].done) sb_fail($sformatf("%s: response before the request committed", who));
    if (r.chunks[0].commit_cycle >= beats[0].cyc)
      sb_fail($sformatf("%s: response in the commit cycle", who));
    if (r.opcode == REQ_WRITE) begin
      if (beats.size() != 1)
        sb_fail($sformatf("%s: write response of %0d beats", who, beats.size()));
      if (r.chunks[0].outcome == CS_ERROR) begin
        if (beats[0].status != RSP_ERR)
          sb_fail($sformatf("%s: write committed as ERROR, answered OK", who));
      end else if (beats[0].status != RSP_OK)
        sb_fail($sformatf("%s: write acknowledged with status %0d", who, beats[0].status));
    end else begin
      dsy_chunk c = r.chunks[0];
      int nbeats = r.size ? 2 : 1;
      if (beats.size() != nbeats && !(beats.size() == 1 && beats[0].status == RSP_ERR))
        sb_fail($sformatf("%s: read response of %0d beats, expected %0d", who, beats.size(), nbeats
                ));
      if (beats[0].status == RSP_ERR) begin
        if (c.outcome == CS_ERROR) begin
        end else if (!mem_err_covers(c))
          sb_fail($sformatf("%s: read answered ERR with no memory error behind it", who));
      end else begin
        for (int i = 0; i < nbeats; i++) begin
          int lane = r.size ? i : r.addr[5];
          bit [31:0] m32 = c.mask[lane*32+:32];
          bit [1:0] seen;
          if (beats[i].status == RSP_ERR)
            if (!mem_err_covers(c))
              sb_fail($sformatf("%s: beat %0d ERR with no memory error", who, i));
            else continue;
          seen = check_beat(c, lane, m32, beats[i].data, beats[i].poison, who);
          if (seen[0] && beats[i].status != RSP_POISON)
            sb_fail($sformatf("%s: poisoned beat %0d with status %0d", who, i, beats[i].status));
          if (beats[i].status == RSP_POISON && beats[i].poison == 0)
            sb_fail($sformatf("%s: POISON status with no poisoned word", who));
          if (seen[0]) r.rsp_poison = 1;
        end
      end
    end
    if (beats[0].status == RSP_ERR) r.rsp_err = 1;
    close_req(r);
    st_cp_rsp++;
  endfunction

  // One AXI R beat or B
  function automatic void sb_axi_rsp(axi_rsp_t e);
    int key = e.port * 256 + e.id;
    dsy_req r;
    string who;
    if (e.is_b) begin
      if (!axi_wr_out.exists(key) || axi_wr_out[key].size() == 0)
        sb_fail($sformatf("AXI %0d: B for id %h with no write outstanding", e.port, e.id));
      r   = axi_wr_out[key].pop_front();
      who = $sformatf("AXI %0d write id %h addr %h len %0d", e.port, r.id, r.addr, r.len);
      if (r.bad) begin
        if (e.resp != AXI_RESP_SLVERR)
          sb_fail($sformatf("%s: unsupported burst answered %0d", who, e.resp));
      end else begin
        foreach (r.chunks[i])
        if (!r.chunks[i].done || r.chunks[i].commit_cycle >= e.cyc)
          sb_fail($sformatf("%s: B before chunk %0d committed", who, i));
        if (e.resp != AXI_RESP_OKAY) sb_fail($sformatf("%s: BRESP %0d", who, e.resp));
      end
      r.t_first_rsp = e.cyc;
      close_req(r);
      st_axi_b++;
      return;
    end
    if (!axi_rd_out.exists(key) || axi_rd_out[key].size() == 0)
      sb_fail($sformatf("AXI %0d: R for id %h with no read outstanding", e.port, e.id));
    r = axi_rd_out[key][0];
    who = $sformatf("AXI %0d read id %h addr %h len %0d beat %0d", e.port, r.id, r.addr, r.len,
                    r.beats_seen);
    if (r.beats_seen == 0) r.t_first_rsp = e.cyc;
    if (e.last != (r.beats_seen == r.len)) sb_fail($sformatf("%s: RLAST %0d", who, e.last));
    if (r.bad) begin
      if (e.resp != AXI_RESP_SLVERR)
        sb_fail($sformatf("%s: unsupported burst answered %0d", who, e.resp));
    end else begin
      bit [47:0] a = r.addr + 48'(r.beats_seen * 32);
      dsy_chunk c = null;
      foreach (r.chunks[i]) if ({r.chunks[i].line, r.chunks[i].half} == a[47:6]) c = r.chunks[i];
      if (c == null) sb_fail($sformatf("%s: no chunk for the beat", who));
      if (!c.done || c.commit_cycle >= e.cyc)
        sb_fail($sformatf("%s: data before the chunk committed", who));
      if (e.resp == AXI_RESP_SLVERR) begin
        bit [3:0] pw = c.snap_pois[a[5]*4+:4] | c.snap_unk[a[5]*4+:4];
        if (pw == 0 && !mem_err_covers(c))
          sb_fail($sformatf("%s: SLVERR with no poison or memory error", who));
        r.rsp_err = 1;
      end else begin
        if (c.snap_pois[a[5]*4+:4] != 0) sb_fail($sformatf("%s: poisoned data returned OKAY", who));
        void'(check_beat(c, a[5], '1, e.data, 4'b0, who));
      end
    end
    r.beats_seen++;
    if (e.last) begin
      void'(axi_rd_out[key].pop_front());
      close_req(r);
    end
    st_axi_r++;
  endfunction

  // Drain the event queues in a fixed order: commits first, then responses
  function automatic void sb_process();
    while (cs_q.size() > 0) begin
      cs_rec_t rec = cs_q.pop_front();
      if (cs_log_on) begin
        cs_rec_t kept = rec;
        kept.data = '0;
        cs_log.push_back(kept);
      end
      sb_commit(rec);
    end
    host_recall_audit();
    while (cp_rsp_q.size() > 0) begin
      cp_rsp_t b = cp_rsp_q.pop_front();
      if (cp_cur_beats[b.port].size() > 0 &&
          (cp_cur_beats[b.port][0].cid != b.cid || cp_cur_beats[b.port][0].tag != b.tag))
        sb_fail($sformatf("port %0d: beats of two responses interleaved", b.port));
      cp_cur_beats[b.port].push_back(b);
      if (b.last) begin
        sb_client_rsp(b.port, cp_cur_beats[b.port]);
        cp_cur_beats[b.port].delete();
      end
    end
    while (axi_rsp_q.size() > 0) sb_axi_rsp(axi_rsp_q.pop_front());
  endfunction

  // Everything in flight is lost at reset
  function automatic void sb_reset();
    cs_q.delete();
    cs_log.delete();
    cp_rsp_q.delete();
    axi_rsp_q.delete();
    pend.delete();
    hio_order.delete();
    cp_out.delete();
    axi_rd_out.delete();
    axi_wr_out.delete();
    foreach (cp_cur_beats[i]) cp_cur_beats[i].delete();
    foreach (malformed_lines[i]) malformed_lines[i].delete();
    fp_words.delete();
    fp_lost.delete();
    fp_taken.delete();
    outstanding = 0;
    in_hand = 0;
    foreach (in_hand_part[i]) in_hand_part[i] = 0;
    mem_berr_log_cycle.delete();
    mem_berr_log_cmd.delete();
    hseq_seen = 0;
    mnt_wb_copy.delete();
    mnt_snap.delete();
    mnt_rewritten.delete();
    host_prior.delete();
    foreach (part_enabled[i]) part_enabled[i] = 1'b1;
    img_from_memory();
    host_ref_reset();
  endfunction

  // Outstanding work, printed when a watchdog fires
  function automatic void sb_dump();
    int n = 0;
    foreach (cp_out[k])
    if (n++ < 12)
      $display(
          "  client port %0d cid %h tag %h opcode %0d addr %h accepted %0d committed %0d",
          cp_out[k].src,
          cp_out[k].cid,
          cp_out[k].tag,
          cp_out[k].opcode,
          cp_out[k].addr,
          cp_out[k].t_accept,
          cp_out[k].chunks.size() > 0 ? cp_out[k].chunks[0].done : -1
      );
    foreach (axi_rd_out[k])
    foreach (axi_rd_out[k][i])
    if (n++ < 24)
      $display(
          "  AXI %0d read id %h addr %h len %0d accepted %0d beats %0d",
          k / 256,
          axi_rd_out[k][i].id,
          axi_rd_out[k][i].addr,
          axi_rd_out[k][i].len,
          axi_rd_out[k][i].t_accept,
          axi_rd_out[k][i].beats_seen
      );
    foreach (axi_wr_out[k])
    foreach (axi_wr_out[k][i])
    if (n++ < 36)
      $display(
          "  AXI %0d write id %h addr %h len %0d accepted %0d",
          k / 256,
          axi_wr_out[k][i].id,
          axi_wr_out[k][i].addr,
          axi_wr_out[k][i].len,
          axi_wr_out[k][i].t_accept
      );
    n = 0;
    foreach (pend[k])
    foreach (pend[k][i])
    if (n++ < 12)
      $display(
          "  uncommitted %s, last sent back %0d at %0d",
          chunk_str(
              pend[k][i]
          ),
          last_sb_reason.exists(
              k
          ) ? last_sb_reason[k] : -1,
          last_sb_cycle.exists(
              k
          ) ? last_sb_cycle[k] : -1
      );
    $display("  sent back by reason: %p", st_sb_reason);
    $display("  memory: %0d reads, %0d writes, %0d B", mem_ar_count, mem_aw_count, mem_b_count);
  endfunction

  function automatic int pending_chunks();
    int n = 0;
    foreach (pend[k]) n += pend[k].size();
    return n;
  endfunction

  // Memory against the image, for halves known not to be cached
  function automatic int mem_compare(bit [41:0] h);
    bit [511:0] m = mem_get(h);
    bit [511:0] i = img_get(h);
    bit [7:0] u = img_uget(h) | img_pget(h);
    int bad = 0;
    for (int w = 0; w < 8; w++) if (!u[w] && m[w*64+:64] != i[w*64+:64]) bad++;
    return bad;
  endfunction

  // Stimulus helpers
  dsy_req last_req;

  function automatic dsy_req new_client(int port, bit [3:0] opcode, bit size, bit [47:0] addr,
                                        bit [2:0] part);
    dsy_req r = new;
    r.src = port;
    r.kind = KIND_CLIENT;
    r.opcode = opcode;
    r.size = size;
    r.addr = addr;
    r.part = part;
    r.order = 2'($urandom);
    r.scope = SCOPE_GPU;
    return r;
  endfunction

  function automatic bit [255:0] rand256();
    bit [255:0] d;
    for (int i = 0; i < 8; i++) d[i*32+:32] = $urandom;
    return d;
  endfunction

  function automatic void cp_read(int port, bit [47:0] addr, bit size, bit [63:0] mask,
                                  bit [2:0] part);
    dsy_req r = new_client(port, REQ_READ, size, addr, part);
    r.mask = size ? mask : {32'b0, mask[31:0]};
    cp_req_q[port].push_back(r);
    last_req = r;
  endfunction

  function automatic void cp_write(int port, bit [47:0] addr, bit size, bit [63:0] mask,
                                   bit [2:0] part);
    dsy_req r = new_client(port, REQ_WRITE, size, addr, part);
    r.beat_mask[0] = mask[31:0];
    r.beat_mask[1] = size ? mask[63:32] : 32'b0;
    r.beat_data[0] = rand256();
    r.beat_data[1] = rand256();
    cp_req_q[port].push_back(r);
    last_req = r;
  endfunction

  function automatic dsy_req axi_burst(int port, bit wr, bit [7:0] id, bit [47:0] addr, int len,
                                       bit [2:0] part);
    dsy_req r = new;
    r.src = (port == AXI_CE) ? src_ce : src_hio;
    r.kind = wr ? KIND_AXI_WR : KIND_AXI_RD;
    r.id = id;
    r.addr = addr;
    r.len = 8'(len);
    r.axsize = 3'd5;
    r.burst = AXI_BURST_INCR;
    r.user = {1'b0, part};
    if (wr)
      for (int i = 0; i <= len; i++) begin
        r.wdata.push_back(rand256());
        r.wstrb.push_back('1);
      end
    return r;
  endfunction

  function automatic int cp_queued();
    int n = 0;
    for (int i = 0; i < 16; i++) n += cp_req_q[i].size();
    for (int i = 0; i < 2; i++) n += axi_rd_q[i].size() + axi_wr_q[i].size();
    return n + in_hand;
  endfunction

endpackage
