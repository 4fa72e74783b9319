// Unit testbench of the data array against a byte-level model with ECC state
`define DSY_RAM(b, w) dut.gen_bank[b].u_bank.gen_word[w].u_ram.mem

module tb_data_array;

  parameter CAPACITY_KIB = 1024;
  parameter NUM_WAYS = 16;
  parameter NUM_PORTS = 8;
  parameter NUM_MSHRS = 128;
  parameter NUM_PARTS = 8;

`include "dsy_params.vh"
`include "dsy_defs.vh"

  localparam NUM_LINES = NUM_SETS * NUM_WAYS;
  localparam [7:0] POISON_SYN = 8'h7f;
  localparam int READ_LATENCY = 3;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Commit-stage operation
  wire [NUM_BANKS-1:0] da_bank_ready;
  logic dop_valid = 1'b0;
  logic [DOP_W-1:0] dop_kind;
  logic [SET_W-1:0] dop_set;
  logic [WAY_W-1:0] dop_way;
  logic [LINE_W-1:0] dop_line;
  logic dop_half;
  logic [63:0] dop_mask;
  logic [63:0] dop_vmask;
  logic [HALF_W-1:0] dop_data;
  logic [SRC_W-1:0] dop_src;
  logic [RID_W-1:0] dop_rid;
  logic [AOP_W-1:0] dop_aop;
  logic [ATYPE_W-1:0] dop_atype;
  logic [63:0] dop_cmp;
  logic [PART_W-1:0] dop_part;
  logic dop_vic_valid;
  logic [VIC_ID_W-1:0] dop_vic_idx;
  logic [LINE_W-1:0] dop_vic_line;
  logic [3:0] dop_vic_sectors;
  logic [127:0] dop_vic_vmask;

  // Outputs
  wire da_rsp_valid;
  wire [SRC_W-1:0] da_rsp_src;
  wire [RID_W-1:0] da_rsp_rid;
  wire [HALF_W-1:0] da_rsp_data;
  wire [POISON_W-1:0] da_rsp_poison;
  wire vd_valid;
  wire [VIC_ID_W-1:0] vd_idx;
  wire [1:0] vd_sector;
  wire [SECTOR_W-1:0] vd_data;
  wire [3:0] vd_poison;

  // MSHR work
  logic mop_valid = 1'b0;
  wire mop_ready;
  logic mop_kind;
  logic [MSHR_W-1:0] mop_tag;
  logic [SET_W-1:0] mop_set;
  logic [WAY_W-1:0] mop_way;
  logic [LINE_W-1:0] mop_line;
  logic mop_half;
  logic [HALF_W-1:0] mop_data;
  logic [POISON_W-1:0] mop_poison;
  logic [63:0] mop_keep;
  wire mrs_valid;
  wire [MSHR_W-1:0] mrs_tag;
  wire mrs_half;
  wire [HALF_W-1:0] mrs_data;
  wire [POISON_W-1:0] mrs_poison;

  wire err_valid;
  wire err_uncorr;
  wire [ADDR_W-1:0] err_addr;
  wire [ERR_SYN_W-1:0] err_syn;
  wire [3:0] err_corr_cnt;
  wire [3:0] err_uncorr_cnt;

  dsy_data_array #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS),
      .NUM_PARTS(NUM_PARTS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .da_bank_ready(da_bank_ready),
      .dop_valid(dop_valid),
      .dop_kind(dop_kind),
      .dop_set(dop_set),
      .dop_way(dop_way),
      .dop_line(dop_line),
      .dop_half(dop_half),
      .dop_mask(dop_mask),
      .dop_vmask(dop_vmask),
      .dop_data(dop_data),
      .dop_src(dop_src),
      .dop_rid(dop_rid),
      .dop_aop(dop_aop),
      .dop_atype(dop_atype),
      .dop_cmp(dop_cmp),
      .dop_part(dop_part),
      .dop_vic_valid(dop_vic_valid),
      .dop_vic_idx(dop_vic_idx),
      .dop_vic_line(dop_vic_line),
      .dop_vic_sectors(dop_vic_sectors),
      .dop_vic_vmask(dop_vic_vmask),
      .da_rsp_valid(da_rsp_valid),
      .da_rsp_src(da_rsp_src),
      .da_rsp_rid(da_rsp_rid),
      .da_rsp_data(da_rsp_data),
      .da_rsp_poison(da_rsp_poison),
      .vd_valid(vd_valid),
      .vd_idx(vd_idx),
      .vd_sector(vd_sector),
      .vd_data(vd_data),
      .vd_poison(vd_poison),
      .mop_valid(mop_valid),
      .mop_ready(mop_ready),
      .mop_kind(mop_kind),
      .mop_tag(mop_tag),
      .mop_set(mop_set),
      .mop_way(mop_way),
      .mop_line(mop_line),
      .mop_half(mop_half),
      .mop_data(mop_data),
      .mop_poison(mop_poison),
      .mop_keep(mop_keep),
      .mrs_valid(mrs_valid),
      .mrs_tag(mrs_tag),
      .mrs_half(mrs_half),
      .mrs_data(mrs_data),
      .mrs_poison(mrs_poison),
      .err_valid(err_valid),
      .err_uncorr(err_uncorr),
      .err_addr(err_addr),
      .err_syn(err_syn),
      .err_corr_cnt(err_corr_cnt),
      .err_uncorr_cnt(err_uncorr_cnt)
  );

  // Reference ECC. Data columns 0 to 55 are the weight-3 patterns in
  // lexicographic order, columns 56 to 63 are 8'h1f rotated left by 0 to 7.
  logic [7:0] hcol[64];

  function automatic void build_matrix();
    int n = 0;
    for (int a = 0; a < 8; a++)
    for (int b = a + 1; b < 8; b++)
    for (int c = b + 1; c < 8; c++) begin
      hcol[n] = 8'(1 << a) | 8'(1 << b) | 8'(1 << c);
      n++;
    end
    for (int k = 0; k < 8; k++) hcol[56+k] = 8'((8'h1f << k) | (8'h1f >> (8 - k)));
  endfunction

  function automatic bit is_column(logic [7:0] syn);
    for (int i = 0; i < 64; i++) if (hcol[i] == syn) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic [7:0] ref_check(logic [63:0] d);
    logic [7:0] c = 8'h00;
    for (int i = 0; i < 64; i++) if (d[i]) c ^= hcol[i];
    return c;
  endfunction

  // Model: bytes, valid bits and a poison bit per word of every way, in commit order
  logic [1023:0] m_data[NUM_LINES];
  logic [127:0] m_valid[NUM_LINES];
  logic [15:0] m_poison[NUM_LINES];
  logic [LINE_W-1:0] m_line[NUM_LINES];
  int m_busy[NUM_LINES][2];
  bit m_touched[NUM_LINES];
  bit m_injected[NUM_LINES][16];

  function automatic int lidx(int set, int way);
    return set * NUM_WAYS + way;
  endfunction

  function automatic int bank_of(int set, int way, int sector);
    return sector * 2 + ((way ^ set) & 1);
  endfunction

  function automatic int row_of(int set, int way);
    return set * (NUM_WAYS / 2) + way / 2;
  endfunction

  function automatic logic [63:0] bytes_to_bits(logic [7:0] m);
    logic [63:0] r;
    for (int i = 0; i < 8; i++) r[8*i+:8] = {8{m[i]}};
    return r;
  endfunction

  function automatic logic [ADDR_W-1:0] word_addr(logic [LINE_W-1:0] line, int sector, int word);
    return {line, 2'(sector), 2'(word), 3'b000};
  endfunction

  // Scoreboards
  typedef struct {
    logic [511:0] data;
    logic [511:0] care;
    logic [7:0] poison;
    int issued;
  } half_exp_t;

  typedef struct {
    logic [255:0] data;
    logic [255:0] care;
    logic [3:0] poison;
  } vic_exp_t;

  typedef struct {
    int tag;
    int li;
    int half;
    logic [511:0] data;
    logic [511:0] care;
    logic [7:0] poison;
  } mrs_exp_t;

  half_exp_t exp_rsp[int];
  vic_exp_t exp_vd[int];
  mrs_exp_t exp_mrs[$];
  int rsp_seen = 0;
  int vd_seen = 0;
  int mrs_seen = 0;
  int err_seen = 0;
  int check_latency = 0;
  bit trace = 1'b0;

  // Error events: exact in directed tests, membership otherwise
  typedef struct {
    logic uncorr;
    logic [ADDR_W-1:0] addr;
    logic [7:0] syn;
  } err_exp_t;

  bit ev_strict = 1'b1;
  err_exp_t ev_exp[$];
  logic [7:0] ev_single_syn[logic [ADDR_W-1:0]];
  bit ev_uncorr_ok[logic [ADDR_W-1:0]];

  // Operations
  typedef struct {
    int kind;
    int set;
    int way;
    int half;
    logic [63:0] mask;
    logic [511:0] data;
    bit vic;
    logic [3:0] vic_sectors;
    bit realloc;
    logic [LINE_W-1:0] new_line;
    bit miss;
    int miss_half;
    logic [63:0] miss_keep;
    logic [AOP_W-1:0] aop;
    logic [ATYPE_W-1:0] atype;
    logic [63:0] cmp;
    bit fixed;
    logic [63:0] result;
    bit host;
    logic [7:0] poison;
    bit grant;
    bit grant_err;
  } op_t;

  typedef struct {
    bit read;
    int tag;
    int set;
    int way;
    int half;
    logic [511:0] data;
    logic [7:0] poison;
    int not_before;
  } mop_t;

  op_t dir_q[$];
  mop_t mop_q[$];
  bit random_on = 1'b0;
  int dop_rate = 70;
  int mop_rate = 50;
  int set_lo = 0;
  int set_n = NUM_SETS;
  int way_lo = 0;
  int way_n = NUM_WAYS;
  int cycle = 0;
  int attempts = 0;
  int stalls = 0;
  logic [15:0] rid_busy[NUM_SRCS];
  bit vic_busy[32];
  bit tag_busy[NUM_MSHRS];
  bit random_reads_only = 1'b0;
  int read64_pct = 30;
  int atomic_pct = 0;
  int atomics_seen = 0;

  // Integer atomics, the reference for the array path; floating point is covered by the
  // ALU's own testbench against SoftFloat
  function automatic logic [63:0] atomic_ref(logic [AOP_W-1:0] aop, logic [ATYPE_W-1:0] atype,
                                             logic [63:0] a, logic [63:0] b, logic [63:0] cmp);
    bit wide = (atype == ATYPE_I64);
    longint sa = wide ? longint'(a) : longint'(int'(a[31:0]));
    longint sb = wide ? longint'(b) : longint'(int'(b[31:0]));
    logic [63:0] ua = wide ? a : {32'd0, a[31:0]};
    logic [63:0] ub = wide ? b : {32'd0, b[31:0]};
    logic [63:0] r;
    case (aop)
      AOP_ADD: r = ua + ub;
      AOP_SMIN: r = (sa < sb) ? ua : ub;
      AOP_SMAX: r = (sa > sb) ? ua : ub;
      AOP_UMIN: r = (ua < ub) ? ua : ub;
      AOP_UMAX: r = (ua > ub) ? ua : ub;
      AOP_AND: r = ua & ub;
      AOP_OR: r = ua | ub;
      AOP_XOR: r = ua ^ ub;
      AOP_XCHG: r = ub;
      default: r = (ua == (wide ? cmp : {32'd0, cmp[31:0]})) ? ub : ua;
    endcase
    return wide ? r : {32'd0, r[31:0]};
  endfunction

  // An integer atomic on a random word whose operand bytes are all valid
  function automatic bit gen_atomic(int set, int way, int half, output op_t o);
    int li = lidx(set, way);
    int w = $urandom % 8;
    int size;
    int offset;
    logic [63:0] m;
    o = '{default: 0};
    o.kind = DOP_ATOMIC;
    o.set = set;
    o.way = way;
    o.half = half;
    o.atype = ($urandom % 2) ? ATYPE_I64 : ATYPE_I32;
    o.aop = AOP_W'($urandom % 10);
    size = (o.atype == ATYPE_I64) ? 8 : 4;
    offset = (size == 8) ? 0 : 4 * ($urandom % 2);
    m = 64'(((1 << size) - 1) << (8 * w + offset));
    if ((m_valid[li][64*half+:64] & m) != m) return 1'b0;
    o.mask = m;
    for (int k = 0; k < 16; k++) o.data[32*k+:32] = $urandom;
    o.cmp = {$urandom, $urandom};
    // A compare-swap often finds its compare value
    if (o.aop == AOP_CAS && $urandom % 2 == 0) begin
      logic [63:0] cur = m_data[li][64*(8*half+w)+:64] >> (8 * offset);
      o.cmp = (size == 8) ? cur : {$urandom, cur[31:0]};
    end
    return 1'b1;
  endfunction

  function automatic logic [3:0] used_sectors(op_t o);
    logic [3:0] s = 4'b0000;
    if (o.kind != DOP_NONE) begin
      if (o.mask[31:0] != 0) s[2*o.half] = 1'b1;
      if (o.mask[63:32] != 0) s[2*o.half+1] = 1'b1;
    end
    if (o.vic) s |= o.vic_sectors;
    return s;
  endfunction

  function automatic bit banks_ready(op_t o);
    logic [3:0] s = used_sectors(o);
    for (int k = 0; k < 4; k++) if (s[k] && !da_bank_ready[bank_of(o.set, o.way, k)]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int free_vic_idx();
    for (int k = 0; k < 16; k++) begin
      int i = $urandom % 16;
      if (!vic_busy[i]) return i;
    end
    return -1;
  endfunction

  // Grant reads use victim indices 16 to 19, one per grant buffer
  function automatic int free_grant_idx();
    for (int i = 16; i < 20; i++) if (!vic_busy[i]) return i;
    return -1;
  endfunction

  function automatic int free_tag();
    for (int k = 0; k < 16; k++) begin
      int i = $urandom % NUM_MSHRS;
      if (!tag_busy[i]) return i;
    end
    return -1;
  endfunction

  // Drive one commit and apply it to the model
  function automatic void issue_op(op_t o);
    int li = lidx(o.set, o.way);
    int vi;
    int src;
    int rid;
    logic [127:0] valid_before = m_valid[li];

    m_touched[li] = 1'b1;
    if (trace)
      $display("%0d: commit kind %0d set %0d way %0d half %0d mask %h vmask %h vic %0d/%b realloc %0d",
               cycle, o.kind, o.set, o.way, o.half, o.mask, m_valid[li][64*o.half+:64], o.vic,
               o.vic_sectors, o.realloc);
    dop_valid = 1'b1;
    dop_kind = DOP_W'(o.kind);
    dop_set = SET_W'(o.set);
    dop_way = WAY_W'(o.way);
    dop_line = o.realloc ? o.new_line : m_line[li];
    dop_half = o.half[0];
    dop_mask = o.mask;
    dop_vmask = o.realloc ? 64'h0 : m_valid[li][64*o.half+:64];
    dop_data = o.data;
    dop_vic_valid = o.vic;
    dop_vic_line = m_line[li];
    dop_vic_sectors = o.vic ? o.vic_sectors : 4'($urandom);
    dop_vic_vmask = m_valid[li];
    dop_vic_idx = 'x;

    // A grant reads the whole line under a full mask, or under the valid bytes after its own
    // fetch failed
    if (o.vic && o.grant) begin
      if (!o.grant_err && valid_before != '1) $fatal(1, "testbench: grant of a line that is not whole");
      dop_vic_vmask = o.grant_err ? valid_before : '1;
    end

    // Victim sectors, read before the access
    if (o.vic) begin
      vi = o.grant ? free_grant_idx() : free_vic_idx();
      if (vi < 0) $fatal(1, "testbench ran out of victim indices");
      vic_busy[vi] = 1'b1;
      dop_vic_idx = VIC_ID_W'(vi);
      for (int s = 0; s < 4; s++) begin
        if (o.vic_sectors[s]) begin
          vic_exp_t e;
          e.data = m_data[li][256*s+:256];
          e.care = '0;
          e.poison = '0;
          for (int w = 0; w < 4; w++) begin
            logic [7:0] v = valid_before[32*s+8*w+:8];
            logic [7:0] g = dop_vic_vmask[32*s+8*w+:8];
            if (g != 0) begin
              e.poison[w] = m_poison[li][4*s+w];
              if (!e.poison[w]) e.care[64*w+:64] = bytes_to_bits(v);
            end
            // A grant word with an undefined byte is poisoned
            if (o.grant && g != 8'hff) begin
              e.poison[w] = 1'b1;
              e.care[64*w+:64] = '0;
            end
          end
          exp_vd[vi*4+s] = e;
        end
      end
    end

    if (o.realloc) begin
      m_valid[li] = '0;
      m_poison[li] = '0;
      m_line[li] = o.new_line;
      for (int w = 0; w < 16; w++) m_injected[li][w] = 1'b0;
    end

    if (o.kind == DOP_READ || o.kind == DOP_ATOMIC) begin
      half_exp_t e;
      do begin
        src = $urandom % NUM_SRCS;
        rid = $urandom % 16;
      end while (rid_busy[src][rid]);
      rid_busy[src][rid] = 1'b1;
      dop_src = SRC_W'(src);
      dop_rid = RID_W'(rid);
      e.data = '0;
      e.care = '1;
      e.poison = '0;
      e.issued = cycle;
      for (int p = 0; p < 2; p++) begin
        if (o.mask[32*p+:32] != 0) begin
          for (int w = 0; w < 4; w++) begin
            int mw = 4 * (2 * o.half + p) + w;
            logic [7:0] v = m_valid[li][8*mw+:8];
            e.care[256*p+64*w+:64] = '0;
            if (v != 0) begin
              e.poison[4*p+w] = m_poison[li][mw];
              if (!e.poison[4*p+w]) begin
                e.care[256*p+64*w+:64] = bytes_to_bits(v);
                e.data[256*p+64*w+:64] = m_data[li][64*mw+:64];
              end
            end
          end
        end
      end
      // An atomic answers with its old value, in the lanes of its word
      if (o.kind == DOP_ATOMIC) begin
        for (int w = 0; w < 8; w++) begin
          logic [7:0] m = o.mask[8*w+:8];
          int mw = 8 * o.half + w;
          e.care[64*w+:64] = '0;
          e.poison[w] = 1'b0;
          if (m != 0) begin
            e.poison[w] = m_poison[li][mw];
            if (!e.poison[w]) e.care[64*w+:64] = bytes_to_bits(m);
            e.data[64*w+:64] = m_data[li][64*mw+:64];
          end
        end
      end
      exp_rsp[src*128+rid] = e;
    end else begin
      // Only a host write-back takes its poison from the compare field, which is noise otherwise
      do dop_src = SRC_W'($urandom); while (dop_src == SRC_HCPL);
      dop_rid = RID_W'($urandom);
      if (o.host) begin
        dop_src = SRC_HCPL;
        dop_cmp[OP_HPOISON_LO-OP_CMP_LO+:POISON_W] = o.poison;
      end
    end

    if (o.kind == DOP_ATOMIC) begin
      int w = 0;
      int offset = 0;
      int size = (o.atype == ATYPE_I64) ? 8 : 4;
      int mw;
      logic [63:0] lanes;
      for (int k = 7; k >= 0; k--) if (o.mask[8*k+:8] != 0) w = k;
      for (int k = 7; k >= 0; k--) if (o.mask[8*w+k]) offset = k;
      mw = 8 * o.half + w;
      lanes = bytes_to_bits(o.mask[8*w+:8]);
      dop_aop = o.aop;
      dop_atype = o.atype;
      dop_cmp = o.cmp;
      atomics_seen++;
      if (o.fixed) begin
        // A generated vector: the whole new word comes with it
        m_data[li][64*mw+:64] = o.result;
      end else if (!m_poison[li][mw]) begin
        logic [63:0] old_word = m_data[li][64*mw+:64];
        logic [63:0] res = atomic_ref(o.aop, o.atype, old_word >> (8 * offset),
                                      o.data[64*w+:64] >> (8 * offset), o.cmp);
        m_data[li][64*mw+:64] = (old_word & ~lanes) | ((res << (8 * offset)) & lanes);
      end
      // The word is rewritten whole, as the poison codeword if it was uncorrectable
      m_injected[li][mw] = 1'b0;
    end

    if (o.kind == DOP_WRITE) begin
      for (int w = 0; w < 8; w++) begin
        int mw = 8 * o.half + w;
        logic [7:0] m = o.mask[8*w+:8];
        logic [7:0] v = m_valid[li][8*mw+:8];
        bit p = o.host && o.poison[w];
        if (m != 0) begin
          if (m == 8'hff || (v & ~m) == 0) begin
            m_poison[li][mw] = p;
            m_injected[li][mw] = 1'b0;
          end else begin
            if (!m_poison[li][mw]) m_injected[li][mw] = 1'b0;
            m_poison[li][mw] |= p;
          end
          if (m_poison[li][mw]) ev_uncorr_ok[word_addr(m_line[li], 2 * o.half + w / 4, w % 4)] = 1'b1;
          for (int k = 0; k < 8; k++) begin
            if (m[k]) begin
              m_data[li][64*mw+8*k+:8] = o.data[64*w+8*k+:8];
              m_valid[li][8*mw+k] = 1'b1;
            end
          end
        end
      end
    end

    // A miss waits for its fill from here on
    if (o.miss) begin
      mop_t f;
      m_busy[li][o.miss_half]++;
      f.read = 1'b0;
      f.tag = -1;
      f.set = o.set;
      f.way = o.way;
      f.half = o.miss_half;
      f.data = {16{$urandom}};
      for (int k = 0; k < 16; k++) f.data[32*k+:32] = $urandom;
      f.poison = ($urandom % 8 == 0) ? 8'(1 << ($urandom % 8)) : 8'h00;
      f.not_before = cycle + 1 + $urandom % 12;
      mop_q.push_back(f);
    end
  endfunction

  // Accept one MSHR operation into the model
  function automatic void accept_mop(mop_t f);
    int li = lidx(f.set, f.way);
    mrs_exp_t e;
    logic [63:0] keep = m_valid[li][64*f.half+:64];

    m_touched[li] = 1'b1;
    e.tag = f.tag;
    e.li = li;
    e.half = f.half;
    e.data = '0;
    e.care = '1;
    e.poison = '0;
    for (int w = 0; w < 8; w++) begin
      int mw = 8 * f.half + w;
      logic [7:0] kw = keep[8*w+:8];
      logic p;
      logic [63:0] merged;
      if (f.read) begin
        merged = m_data[li][64*mw+:64];
        p = m_poison[li][mw];
      end else begin
        merged = (m_data[li][64*mw+:64] & bytes_to_bits(kw)) |
            (f.data[64*w+:64] & ~bytes_to_bits(kw));
        p = (f.poison[w] && kw != 8'hff) || (m_poison[li][mw] && kw != 8'h00);
        m_data[li][64*mw+:64] = merged;
        m_poison[li][mw] = p;
        if (kw != 8'hff) m_injected[li][mw] = 1'b0;
        if (p) ev_uncorr_ok[word_addr(m_line[li], 2 * f.half + w / 4, w % 4)] = 1'b1;
      end
      e.poison[w] = p;
      e.data[64*w+:64] = merged;
      if (p) e.care[64*w+:64] = '0;
    end
    if (!f.read) m_valid[li][64*f.half+:64] = '1;
    exp_mrs.push_back(e);
  endfunction

  // Present one MSHR operation; the half is quiet until its answer
  function automatic void present_mop(mop_t f);
    int li = lidx(f.set, f.way);
    mop_valid = 1'b1;
    mop_kind = f.read ? MOP_READ : MOP_FILL;
    mop_tag = MSHR_W'(f.tag);
    mop_set = SET_W'(f.set);
    mop_way = WAY_W'(f.way);
    mop_line = m_line[li];
    mop_half = f.half[0];
    mop_data = f.data;
    mop_poison = f.read ? 8'($urandom) : f.poison;
    mop_keep = f.read ? 64'($urandom) : m_valid[li][64*f.half+:64];
  endfunction

  // Random operations
  function automatic logic [63:0] random_write_mask();
    logic [63:0] m;
    case ($urandom % 6)
      0: m = 64'h0000_0000_ffff_ffff;
      1: m = 64'hffff_ffff_0000_0000;
      2: m = '1;
      3: begin
        m = '0;
        for (int w = 0; w < 8; w++) if ($urandom % 2) m[8*w+:8] = 8'hff;
      end
      4: begin
        m = '0;
        for (int k = 0; k < 4; k++) m[$urandom%64] = 1'b1;
      end
      default: m = {$urandom, $urandom};
    endcase
    if (m == 0) m[$urandom%64] = 1'b1;
    return m;
  endfunction

  function automatic bit gen_random_op(output op_t o);
    int li;
    int pick = $urandom % 100;
    o = '{default: 0};
    o.set = set_lo + $urandom % set_n;
    o.way = way_lo + $urandom % way_n;
    o.half = $urandom % 2;
    o.data = '0;
    for (int k = 0; k < 16; k++) o.data[32*k+:32] = $urandom;
    li = lidx(o.set, o.way);
    if (random_reads_only) pick = 0;
    if ($urandom % 100 < atomic_pct) begin
      if (m_busy[li][o.half] != 0) return 1'b0;
      return gen_atomic(o.set, o.way, o.half, o);
    end

    if (pick < 40) begin
      logic [63:0] v = m_valid[li][64*o.half+:64];
      if (m_busy[li][o.half] != 0) return 1'b0;
      o.kind = DOP_READ;
      if ($urandom % 100 < read64_pct) o.mask = '1;
      else o.mask = ($urandom % 2) ? 64'hffff_ffff_0000_0000 : 64'h0000_0000_ffff_ffff;
      if (!random_reads_only) o.mask &= v;
      return o.mask != 0;
    end
    if (pick < 72) begin
      if (m_busy[li][o.half] != 0) return 1'b0;
      o.kind = DOP_WRITE;
      o.mask = random_write_mask();
      // A host write-back half, now and then with poisoned words
      if (pick >= 68) begin
        o.host = 1'b1;
        o.mask = '1;
        o.poison = ($urandom % 3 == 0) ? 8'(1 << ($urandom % 8)) | 8'(1 << ($urandom % 8)) : 8'h00;
      end
      return 1'b1;
    end
    if (m_busy[li][0] != 0 || m_busy[li][1] != 0) return 1'b0;
    if (pick < 82) begin
      // Write allocation over a victim
      o.kind = DOP_WRITE;
      o.mask = random_write_mask();
      o.realloc = 1'b1;
      o.new_line = {$urandom, $urandom};
      o.new_line[SET_W-1:0] = SET_W'(o.set);
      for (int s = 0; s < 4; s++)
        if (m_valid[li][32*s+:32] != 0 && $urandom % 4 != 0) o.vic_sectors[s] = 1'b1;
      o.vic = (o.vic_sectors != 0);
      return 1'b1;
    end
    if (pick < 85) begin
      // Clean: victim reads only, the line stays
      o.kind = DOP_NONE;
      for (int s = 0; s < 4; s++) if (m_valid[li][32*s+:32] != 0) o.vic_sectors[s] = 1'b1;
      o.vic = (o.vic_sectors != 0);
      return o.vic;
    end
    if (pick < 87) begin
      // Grant of the whole line, or of what the line holds after a failed fetch
      if (free_grant_idx() < 0) return 1'b0;
      o.kind = DOP_NONE;
      o.vic = 1'b1;
      o.vic_sectors = 4'hf;
      o.grant = 1'b1;
      o.grant_err = (m_valid[li] != '1) || ($urandom % 4 == 0);
      return 1'b1;
    end
    if (pick < 94) begin
      // Read miss that allocates, with the dirty victim read out first
      if (mop_q.size() > 6) return 1'b0;
      o.kind = DOP_NONE;
      o.realloc = 1'b1;
      o.new_line = {$urandom, $urandom};
      o.new_line[SET_W-1:0] = SET_W'(o.set);
      for (int s = 0; s < 4; s++) if (m_valid[li][32*s+:32] != 0) o.vic_sectors[s] = 1'b1;
      o.vic = (o.vic_sectors != 0);
      o.miss = 1'b1;
      o.miss_half = o.half;
      return 1'b1;
    end
    // Read of missing bytes in a partial half: fill merge under the mask
    if (mop_q.size() > 6) return 1'b0;
    if (m_valid[li][64*o.half+:64] == '1) begin
      // Or an MSHR read of a half that is already whole
      mop_t f;
      f.read = 1'b1;
      f.tag = -1;
      f.set = o.set;
      f.way = o.way;
      f.half = o.half;
      f.data = '0;
      f.poison = '0;
      f.not_before = cycle;
      m_busy[li][o.half]++;
      mop_q.push_back(f);
      return 1'b0;
    end
    o.kind = DOP_NONE;
    o.miss = 1'b1;
    o.miss_half = o.half;
    issue_miss_only(o);
    return 1'b0;
  endfunction

  function automatic void issue_miss_only(op_t o);
    int li = lidx(o.set, o.way);
    mop_t f;
    m_busy[li][o.miss_half]++;
    f.read = 1'b0;
    f.tag = -1;
    f.set = o.set;
    f.way = o.way;
    f.half = o.miss_half;
    for (int k = 0; k < 16; k++) f.data[32*k+:32] = $urandom;
    f.poison = ($urandom % 8 == 0) ? 8'(1 << ($urandom % 8)) : 8'h00;
    f.not_before = cycle + $urandom % 8;
    mop_q.push_back(f);
  endfunction

  // RAM access for error injection and the final audit
`ifdef DSY_GLS
  `include "ram_access.svh"
`else
  function automatic logic [71:0] ram_get(int b, int w, int row);
    case (b * 4 + w)
      0: return `DSY_RAM(0, 0)[row];
      1: return `DSY_RAM(0, 1)[row];
      2: return `DSY_RAM(0, 2)[row];
      3: return `DSY_RAM(0, 3)[row];
      4: return `DSY_RAM(1, 0)[row];
      5: return `DSY_RAM(1, 1)[row];
      6: return `DSY_RAM(1, 2)[row];
      7: return `DSY_RAM(1, 3)[row];
      8: return `DSY_RAM(2, 0)[row];
      9: return `DSY_RAM(2, 1)[row];
      10: return `DSY_RAM(2, 2)[row];
      11: return `DSY_RAM(2, 3)[row];
      12: return `DSY_RAM(3, 0)[row];
      13: return `DSY_RAM(3, 1)[row];
      14: return `DSY_RAM(3, 2)[row];
      15: return `DSY_RAM(3, 3)[row];
      16: return `DSY_RAM(4, 0)[row];
      17: return `DSY_RAM(4, 1)[row];
      18: return `DSY_RAM(4, 2)[row];
      19: return `DSY_RAM(4, 3)[row];
      20: return `DSY_RAM(5, 0)[row];
      21: return `DSY_RAM(5, 1)[row];
      22: return `DSY_RAM(5, 2)[row];
      23: return `DSY_RAM(5, 3)[row];
      24: return `DSY_RAM(6, 0)[row];
      25: return `DSY_RAM(6, 1)[row];
      26: return `DSY_RAM(6, 2)[row];
      27: return `DSY_RAM(6, 3)[row];
      28: return `DSY_RAM(7, 0)[row];
      29: return `DSY_RAM(7, 1)[row];
      30: return `DSY_RAM(7, 2)[row];
      default: return `DSY_RAM(7, 3)[row];
    endcase
  endfunction

  task automatic ram_flip(int b, int w, int row, logic [71:0] flip);
    case (b * 4 + w)
      0: `DSY_RAM(0, 0)[row] ^= flip;
      1: `DSY_RAM(0, 1)[row] ^= flip;
      2: `DSY_RAM(0, 2)[row] ^= flip;
      3: `DSY_RAM(0, 3)[row] ^= flip;
      4: `DSY_RAM(1, 0)[row] ^= flip;
      5: `DSY_RAM(1, 1)[row] ^= flip;
      6: `DSY_RAM(1, 2)[row] ^= flip;
      7: `DSY_RAM(1, 3)[row] ^= flip;
      8: `DSY_RAM(2, 0)[row] ^= flip;
      9: `DSY_RAM(2, 1)[row] ^= flip;
      10: `DSY_RAM(2, 2)[row] ^= flip;
      11: `DSY_RAM(2, 3)[row] ^= flip;
      12: `DSY_RAM(3, 0)[row] ^= flip;
      13: `DSY_RAM(3, 1)[row] ^= flip;
      14: `DSY_RAM(3, 2)[row] ^= flip;
      15: `DSY_RAM(3, 3)[row] ^= flip;
      16: `DSY_RAM(4, 0)[row] ^= flip;
      17: `DSY_RAM(4, 1)[row] ^= flip;
      18: `DSY_RAM(4, 2)[row] ^= flip;
      19: `DSY_RAM(4, 3)[row] ^= flip;
      20: `DSY_RAM(5, 0)[row] ^= flip;
      21: `DSY_RAM(5, 1)[row] ^= flip;
      22: `DSY_RAM(5, 2)[row] ^= flip;
      23: `DSY_RAM(5, 3)[row] ^= flip;
      24: `DSY_RAM(6, 0)[row] ^= flip;
      25: `DSY_RAM(6, 1)[row] ^= flip;
      26: `DSY_RAM(6, 2)[row] ^= flip;
      27: `DSY_RAM(6, 3)[row] ^= flip;
      28: `DSY_RAM(7, 0)[row] ^= flip;
      29: `DSY_RAM(7, 1)[row] ^= flip;
      30: `DSY_RAM(7, 2)[row] ^= flip;
      default: `DSY_RAM(7, 3)[row] ^= flip;
    endcase
  endtask
`endif

  // Stored word of the model's word mw (0 to 15) of a way
  function automatic logic [71:0] stored_word(int set, int way, int mw);
    return ram_get(bank_of(set, way, mw / 4), mw % 4, row_of(set, way));
  endfunction

  // Flip one or two bits of a stored word; bits 64 to 71 are check bits
  task automatic inject(int set, int way, int mw, int bit_a, int bit_b);
    int li = lidx(set, way);
    logic [71:0] flip = '0;
    logic [ADDR_W-1:0] a = word_addr(m_line[li], mw / 4, mw % 4);
    flip[bit_a] = 1'b1;
    if (bit_b >= 0) flip[bit_b] = 1'b1;
    ram_flip(bank_of(set, way, mw / 4), mw % 4, row_of(set, way), flip);
    if (trace)
      $display("%0d: inject set %0d way %0d word %0d bits %0d %0d valid %h", cycle, set, way, mw, bit_a,
               bit_b, m_valid[li][8*mw+:8]);
    m_injected[li][mw] = 1'b1;
    if (bit_b >= 0) begin
      if (m_valid[li][8*mw+:8] != 0) m_poison[li][mw] = 1'b1;
      ev_uncorr_ok[a] = 1'b1;
    end else begin
      ev_single_syn[a] = (bit_a < 64) ? hcol[bit_a] : 8'(1 << (bit_a - 64));
    end
  endtask

  // Driver: commit operations and MSHR work, at the falling edge
  bit mop_holding = 1'b0;
  mop_t mop_cur;

  always @(posedge clk) begin
    if (rst_n) cycle++;
  end

  always @(negedge clk) begin
    if (rst_n) begin
      op_t o;

      // Idle lanes carry noise, which the array must ignore
      dop_valid = 1'b0;
      dop_kind = DOP_W'($urandom);
      dop_set = SET_W'($urandom);
      dop_way = WAY_W'($urandom);
      dop_half = 1'($urandom);
      dop_mask = {$urandom, $urandom};
      dop_vic_valid = 1'($urandom);
      dop_aop = AOP_W'($urandom);
      dop_atype = ATYPE_W'($urandom);
      dop_cmp = {$urandom, $urandom};
      dop_part = PART_W'($urandom);

      if (dir_q.size() > 0) begin
        if (banks_ready(dir_q[0])) begin
          issue_op(dir_q.pop_front());
        end
      end else if (random_on && ($urandom % 100 < dop_rate)) begin
        if (gen_random_op(o)) begin
          attempts++;
          if (banks_ready(o)) begin
            issue_op(o);
          end else begin
            stalls++;
          end
        end
      end

      // MSHR operations, held until taken
      if (!mop_holding && mop_q.size() > 0 && mop_q[0].not_before <= cycle &&
          ($urandom % 100 < mop_rate)) begin
        mop_cur = mop_q.pop_front();
        if (mop_cur.tag < 0) mop_cur.tag = free_tag();
        if (mop_cur.tag < 0) $fatal(1, "testbench ran out of MSHR tags");
        tag_busy[mop_cur.tag] = 1'b1;
        mop_holding = 1'b1;
        present_mop(mop_cur);
      end
      if (mop_holding && mop_ready) begin
        accept_mop(mop_cur);
        mop_holding = 1'b0;
      end else if (!mop_holding) begin
        mop_valid = 1'b0;
      end
    end else begin
      dop_valid = 1'b0;
      mop_valid = 1'b0;
      mop_holding = 1'b0;
    end
  end

  // Monitors
  always @(negedge clk) begin
    if (rst_n) begin
      if (trace && da_rsp_valid) $display("%0d: response src %0d rid %0d", cycle, da_rsp_src, da_rsp_rid);
      if (trace && vd_valid) $display("%0d: victim idx %0d sector %0d", cycle, vd_idx, vd_sector);
      if (trace && mrs_valid) $display("%0d: mshr response tag %0d", cycle, mrs_tag);
      if (trace && mop_valid && mop_ready)
        $display("%0d: mshr op kind %0d tag %0d set %0d way %0d half %0d keep %h poison %b", cycle,
                 mop_kind, mop_tag, mop_set, mop_way, mop_half, mop_keep, mop_poison);
      if (trace && err_valid) $display("%0d: event %h %0d %h", cycle, err_addr, err_uncorr, err_syn);
      if (da_rsp_valid) begin
        int key;
        half_exp_t e;
        key = int'(da_rsp_src) * 128 + int'(da_rsp_rid);
        if (!exp_rsp.exists(key)) $fatal(1, "unexpected response src %0d rid %0d", da_rsp_src, da_rsp_rid);
        e = exp_rsp[key];
        if (((da_rsp_data ^ e.data) & e.care) != 0)
          $fatal(1, "response src %0d rid %0d data %h, expected %h under %h", da_rsp_src, da_rsp_rid,
                 da_rsp_data, e.data, e.care);
        if (da_rsp_poison !== e.poison)
          $fatal(1, "response src %0d rid %0d poison %b, expected %b", da_rsp_src, da_rsp_rid,
                 da_rsp_poison, e.poison);
        if (check_latency != 0 && cycle - e.issued != check_latency)
          $fatal(1, "read latency %0d cycles, expected %0d", cycle - e.issued, check_latency);
        exp_rsp.delete(key);
        rid_busy[da_rsp_src][da_rsp_rid] = 1'b0;
        rsp_seen++;
      end
      if (vd_valid) begin
        int key;
        vic_exp_t e;
        key = int'(vd_idx) * 4 + int'(vd_sector);
        if (!exp_vd.exists(key)) $fatal(1, "unexpected victim sector idx %0d sector %0d", vd_idx, vd_sector);
        e = exp_vd[key];
        if (((vd_data ^ e.data) & e.care) != 0)
          $fatal(1, "victim idx %0d sector %0d data %h, expected %h under %h", vd_idx, vd_sector,
                 vd_data, e.data, e.care);
        if (vd_poison !== e.poison)
          $fatal(1, "victim idx %0d sector %0d poison %b, expected %b", vd_idx, vd_sector,
                 vd_poison, e.poison);
        exp_vd.delete(key);
        begin
          bit more;
          more = 1'b0;
          for (int s = 0; s < 4; s++) if (exp_vd.exists(int'(vd_idx) * 4 + s)) more = 1'b1;
          if (!more) vic_busy[vd_idx] = 1'b0;
        end
        vd_seen++;
      end
      if (mrs_valid) begin
        mrs_exp_t e;
        if (exp_mrs.size() == 0) $fatal(1, "unexpected MSHR response tag %0d", mrs_tag);
        e = exp_mrs.pop_front();
        if (int'(mrs_tag) != e.tag || int'(mrs_half) != e.half)
          $fatal(1, "MSHR response tag %0d half %0d, expected tag %0d half %0d", mrs_tag, mrs_half,
                 e.tag, e.half);
        if (((mrs_data ^ e.data) & e.care) != 0)
          $fatal(1, "MSHR response tag %0d data %h, expected %h under %h", mrs_tag, mrs_data,
                 e.data, e.care);
        if (mrs_poison !== e.poison)
          $fatal(1, "MSHR response tag %0d poison %b, expected %b", mrs_tag, mrs_poison, e.poison);
        m_busy[e.li][e.half]--;
        tag_busy[e.tag] = 1'b0;
        mrs_seen++;
      end
      // Every event is counted; the logged one is an uncorrectable one if any
      if (err_valid !== (err_corr_cnt + err_uncorr_cnt != 0))
        $fatal(1, "ECC event log %0d with counts %0d and %0d", err_valid, err_corr_cnt, err_uncorr_cnt);
      if (err_valid && (err_uncorr ? err_uncorr_cnt == 0 : (err_corr_cnt == 0 || err_uncorr_cnt != 0)))
        $fatal(1, "ECC event logged uncorr %0d against counts %0d and %0d", err_uncorr, err_corr_cnt,
               err_uncorr_cnt);
      if (err_valid) begin
        err_seen += err_corr_cnt + err_uncorr_cnt;
        if (ev_strict) begin
          int hit = -1;
          int left[2];
          foreach (ev_exp[k])
          if (hit < 0 && err_addr === ev_exp[k].addr && err_uncorr === ev_exp[k].uncorr &&
              (err_uncorr || err_syn === ev_exp[k].syn))
            hit = k;
          if (hit < 0)
            $fatal(1, "unexpected ECC event addr %h uncorr %0d syn %h", err_addr, err_uncorr, err_syn);
          ev_exp.delete(hit);
          // The events counted but not logged in this cycle
          left[0] = err_corr_cnt - !err_uncorr;
          left[1] = err_uncorr_cnt - err_uncorr;
          for (int k = 0; k < ev_exp.size() && left[0] + left[1] > 0; k++) begin
            if (left[ev_exp[k].uncorr] > 0) begin
              left[ev_exp[k].uncorr]--;
              ev_exp.delete(k);
              k--;
            end
          end
          if (left[0] + left[1] != 0) $fatal(1, "%0d ECC events counted and not expected", left[0] + left[1]);
        end else if (err_uncorr) begin
          if (!ev_uncorr_ok.exists(err_addr)) $fatal(1, "uncorrectable event at clean word %h", err_addr);
        end else begin
          if (!ev_single_syn.exists(err_addr)) $fatal(1, "corrected event at clean word %h", err_addr);
          if (err_syn !== ev_single_syn[err_addr])
            $fatal(1, "corrected event at %h syndrome %h, expected %h", err_addr, err_syn,
                   ev_single_syn[err_addr]);
        end
      end
    end
  end

  // Nothing leaves, and nothing is accepted, while in reset
  bit held_in_reset = 1'b0;

  always @(posedge clk) held_in_reset <= !rst_n;

  always @(negedge clk) begin
    if (held_in_reset && !rst_n && (da_bank_ready != 0 || mop_ready || da_rsp_valid || vd_valid ||
                                    mrs_valid || err_valid))
      $fatal(1, "array ready or answering while in reset");
  end

  // Test control
  int watchdog_limit = 200000;

  always @(negedge clk) begin
    if (cycle > watchdog_limit) $fatal(1, "watchdog: test still running after %0d cycles", cycle);
  end

  function automatic bit idle();
    return dir_q.size() == 0 && mop_q.size() == 0 && !mop_holding && exp_rsp.size() == 0 &&
        exp_vd.size() == 0 && exp_mrs.size() == 0;
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  // Everything in flight has come back, and scrubs have had free cycles
  task automatic drain(int limit = 2000);
    int t = 0;
    random_on = 1'b0;
    while (!idle()) begin
      @(negedge clk);
      t++;
      if (t > limit) $fatal(1, "drain: %0d responses, %0d victim sectors, %0d MSHR responses outstanding",
                             exp_rsp.size(), exp_vd.size(), exp_mrs.size());
    end
    wait_cycles(80);
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    wait_cycles(3);
    @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  function automatic void clear_model();
    for (int i = 0; i < NUM_LINES; i++) begin
      m_valid[i] = '0;
      m_poison[i] = '0;
      m_line[i] = LINE_W'(i / NUM_WAYS);
      m_busy[i][0] = 0;
      m_busy[i][1] = 0;
      m_touched[i] = 1'b0;
      for (int w = 0; w < 16; w++) m_injected[i][w] = 1'b0;
    end
    exp_rsp.delete();
    exp_vd.delete();
    exp_mrs.delete();
    dir_q.delete();
    mop_q.delete();
    for (int s = 0; s < NUM_SRCS; s++) rid_busy[s] = '0;
    for (int i = 0; i < 32; i++) vic_busy[i] = 1'b0;
    for (int i = 0; i < NUM_MSHRS; i++) tag_busy[i] = 1'b0;
  endfunction

  // Every stored word with a valid byte decodes to the model
  task automatic audit();
    int checked = 0;
    for (int li = 0; li < NUM_LINES; li++) begin
      if (m_touched[li]) begin
        int set = li / NUM_WAYS;
        int way = li % NUM_WAYS;
        for (int mw = 0; mw < 16; mw++) begin
          logic [7:0] v = m_valid[li][8*mw+:8];
          if (v != 0 && m_busy[li][mw/8] == 0) begin
            logic [71:0] cw = stored_word(set, way, mw);
            logic [7:0] syn = ref_check(cw[63:0]) ^ cw[71:64];
            checked++;
            if (m_poison[li][mw]) begin
              if (!m_injected[li][mw] && syn !== POISON_SYN)
                $fatal(1, "audit: set %0d way %0d word %0d poisoned but syndrome %h", set, way, mw, syn);
            end else if (m_injected[li][mw]) begin
              if (syn != 0 && !is_column(syn) && ($countones(syn) != 1))
                $fatal(1, "audit: set %0d way %0d word %0d syndrome %h after a single error", set, way,
                       mw, syn);
            end else begin
              if (syn != 0)
                $fatal(1, "audit: set %0d way %0d word %0d syndrome %h", set, way, mw, syn);
              if (((cw[63:0] ^ m_data[li][64*mw+:64]) & bytes_to_bits(v)) != 0)
                $fatal(1, "audit: set %0d way %0d word %0d holds %h, expected %h under %h", set, way,
                       mw, cw[63:0], m_data[li][64*mw+:64], bytes_to_bits(v));
            end
          end
        end
      end
    end
    $display("audit: %0d stored words match the model", checked);
  endtask

  // Directed helpers
  function automatic op_t mk(int kind, int set, int way, int half, logic [63:0] mask);
    op_t o = '{default: 0};
    o.kind = kind;
    o.set = set;
    o.way = way;
    o.half = half;
    o.mask = mask;
    for (int k = 0; k < 16; k++) o.data[32*k+:32] = $urandom;
    return o;
  endfunction

  task automatic push_op(op_t o);
    dir_q.push_back(o);
  endtask

  task automatic wait_dir();
    while (dir_q.size() > 0) @(negedge clk);
  endtask

  function automatic void expect_event(int set, int way, int mw, bit uncorr, logic [7:0] syn);
    err_exp_t e;
    e.uncorr = uncorr;
    e.addr = word_addr(m_line[lidx(set, way)], mw / 4, mw % 4);
    e.syn = syn;
    ev_exp.push_back(e);
  endfunction

  task automatic fill_line(int set, int way);
    push_op(mk(DOP_WRITE, set, way, 0, '1));
    push_op(mk(DOP_WRITE, set, way, 1, '1));
    wait_dir();
  endtask

  // Tests
  task automatic test_smoke();
    op_t o;
    fill_line(3, 5);
    drain();
    // Unloaded latency of a lone 64-byte and 32-byte read
    check_latency = READ_LATENCY;
    push_op(mk(DOP_READ, 3, 5, 0, '1));
    drain();
    push_op(mk(DOP_READ, 3, 5, 1, 64'hffff_ffff_0000_0000));
    drain();
    check_latency = 0;
    // Partial words with and without valid neighbours
    push_op(mk(DOP_WRITE, 3, 5, 0, 64'h0000_0000_0000_00f0));
    push_op(mk(DOP_WRITE, 7, 2, 1, 64'h0000_0f00_0000_0001));
    push_op(mk(DOP_READ, 3, 5, 0, '1));
    push_op(mk(DOP_READ, 7, 2, 1, 64'h0000_0f00_0000_0001));
    drain();
    // Several reads in flight to different banks
    fill_line(9, 0);
    fill_line(9, 1);
    for (int i = 0; i < 8; i++) push_op(mk(DOP_READ, 9, i % 2, (i / 2) % 2, '1));
    drain();
    o = mk(DOP_READ, 9, 1, 1, 64'h0000_0001_0000_0000);
    push_op(o);
    drain();
  endtask

  // Back-to-back read-modify-writes of one word, with reads between them
  task automatic test_forward();
    fill_line(20, 4);
    drain();
    for (int r = 0; r < 20; r++) begin
      int n = 1 + $urandom % 5;
      for (int i = 0; i < n; i++) begin
        logic [63:0] m = '0;
        m[8*($urandom%2)+:8] = 8'(1 << ($urandom % 8)) | 8'(1 << ($urandom % 8));
        push_op(mk(DOP_WRITE, 20, 4, 0, m));
        if ($urandom % 3 == 0) push_op(mk(DOP_READ, 20, 4, 0, 64'hff));
        if ($urandom % 4 == 0) push_op(mk(DOP_WRITE, 20, 4, 0, 64'hff00));
      end
      push_op(mk(DOP_READ, 20, 4, 0, '1));
      wait_dir();
      if (r % 5 == 0) drain();
    end
    drain();
  endtask

  // Victim reads are served ahead of a write into the same row
  task automatic test_victim_order();
    for (int r = 0; r < 16; r++) begin
      int set = 40 + r;
      int way = r % NUM_WAYS;
      op_t o;
      fill_line(set, way);
      // Eviction and the new line's write in one commit
      o = mk(DOP_WRITE, set, way, r % 2, (r % 3 == 0) ? 64'h0000_0000_0000_0f0f : '1);
      o.vic = 1'b1;
      o.vic_sectors = 4'hf;
      o.realloc = 1'b1;
      o.new_line = LINE_W'(1000 + r);
      o.new_line[SET_W-1:0] = SET_W'(set);
      push_op(o);
      push_op(mk(DOP_READ, set, way, r % 2, (r % 3 == 0) ? 64'h0000_0000_0000_0f0f : '1));
      // Victim only, then a write into the freed way in the next cycle
      o = mk(DOP_NONE, set, way, 0, '0);
      o.vic = 1'b1;
      o.vic_sectors = 4'b0011 << (2 * (r % 2));
      o.realloc = 1'b1;
      o.new_line = LINE_W'(2000 + r);
      o.new_line[SET_W-1:0] = SET_W'(set);
      push_op(o);
      push_op(mk(DOP_WRITE, set, way, r % 2, '1));
      push_op(mk(DOP_READ, set, way, r % 2, '1));
      wait_dir();
    end
    drain();
  endtask

  // Fills merge under the keep mask; poisoned fill words stay poisoned
  task automatic test_fill_merge();
    ev_strict = 1'b0;
    for (int r = 0; r < 24; r++) begin
      int set = 60 + r;
      int way = (r * 5) % NUM_WAYS;
      int half = r % 2;
      op_t o;
      mop_t f;
      logic [63:0] m = random_write_mask();
      if (r % 4 == 0) m = '0;
      if (r % 4 == 1) m = 64'h00ff_0000_0000_ff00;
      if (m != 0) push_op(mk(DOP_WRITE, set, way, half, m));
      wait_dir();
      o = mk(DOP_NONE, set, way, half, '0);
      o.miss = 1'b1;
      o.miss_half = half;
      issue_miss_only(o);
      mop_q[mop_q.size()-1].poison = (r % 3 == 0) ? 8'(1 << (r % 8)) : 8'h00;
      // An MSHR read of the same half after its fill
      f.read = 1'b1;
      f.tag = -1;
      f.set = set;
      f.way = way;
      f.half = half;
      f.data = '0;
      f.poison = '0;
      f.not_before = 0;
      mop_q.push_back(f);
      m_busy[lidx(set, way)][half]++;
      while (m_busy[lidx(set, way)][half] != 0) @(negedge clk);
      push_op(mk(DOP_READ, set, way, half, '1));
      push_op(mk(DOP_WRITE, set, way, half, 64'h0000_0000_0000_0001 << (r * 2)));
      push_op(mk(DOP_READ, set, way, half, '1));
      wait_dir();
    end
    drain();
  endtask

  task automatic test_random(int cycles);
    ev_strict = 1'b0;
    random_on = 1'b1;
    wait_cycles(cycles);
    drain(4000);
  endtask

  // Single-bit errors: corrected data, one event, and the word is rewritten
  task automatic test_ecc_single();
    int bits[6] = '{0, 17, 63, 64, 70, 35};
    for (int r = 0; r < 6; r++) begin
      int set = 100 + r;
      int way = r + 2;
      int mw = (r * 3) % 16;
      logic [71:0] cw;
      fill_line(set, way);
      drain();
      inject(set, way, mw, bits[r], -1);
      expect_event(set, way, mw, 1'b0, (bits[r] < 64) ? hcol[bits[r]] : 8'(1 << (bits[r] - 64)));
      if (r % 3 == 2) begin
        // Victim read of a clean, then the scrub
        op_t o = mk(DOP_NONE, set, way, 0, '0);
        o.vic = 1'b1;
        o.vic_sectors = 4'(1 << (mw / 4));
        push_op(o);
      end else begin
        push_op(mk(DOP_READ, set, way, mw / 8, (r % 3 == 0) ? '1 : (64'hff << (8 * (mw % 8)))));
      end
      drain();
      if (ev_exp.size() != 0) $fatal(1, "ECC event missing for set %0d way %0d word %0d", set, way, mw);
      cw = stored_word(set, way, mw);
      if ((ref_check(cw[63:0]) ^ cw[71:64]) != 0) $fatal(1, "scrub did not repair set %0d way %0d", set, way);
      m_injected[lidx(set, way)][mw] = 1'b0;
      push_op(mk(DOP_READ, set, way, mw / 8, '1));
      drain();
    end
    // A single error found by a fill's kept word is corrected in the fill's own write
    begin
      op_t o;
      push_op(mk(DOP_WRITE, 120, 3, 1, 64'h0000_00ff_0000_0000));
      drain();
      inject(120, 3, 12, 5, -1);
      expect_event(120, 3, 12, 1'b0, hcol[5]);
      o = mk(DOP_NONE, 120, 3, 1, '0);
      o.miss_half = 1;
      issue_miss_only(o);
      drain();
      m_injected[lidx(120, 3)][12] = 1'b0;
    end
    if (ev_exp.size() != 0) $fatal(1, "ECC event missing after the fill");
  endtask

  // A scrub whose bank never goes quiet still gets in
  task automatic test_scrub_wait();
    int start;
    logic [71:0] cw;
    fill_line(50, 6);
    fill_line(50, 4);
    drain();
    inject(50, 6, 2, 9, -1);
    expect_event(50, 6, 2, 1'b0, hcol[9]);
    push_op(mk(DOP_READ, 50, 6, 0, '1));
    start = cycle;
    // Way 4 of the same set shares the banks of way 6
    while (cycle - start < 150) begin
      if (dir_q.size() < 2) push_op(mk(DOP_READ, 50, 4, 0, 64'h0000_0000_ffff_ffff));
      @(negedge clk);
    end
    cw = stored_word(50, 6, 2);
    if ((ref_check(cw[63:0]) ^ cw[71:64]) != 0) $fatal(1, "scrub starved behind commit-stage reads");
    m_injected[lidx(50, 6)][2] = 1'b0;
    drain();
  endtask

  // Correctable errors in six rows of one bank, read back to back: every event is
  // counted, and every word is scrubbed although the scrubs queue up
  task automatic test_scrub_burst();
    int set = 200;
    for (int r = 0; r < 6; r++) begin
      fill_line(set, 2 * r);
      drain();
    end
    for (int r = 0; r < 6; r++) begin
      inject(set, 2 * r, 0, 7 + r, -1);
      expect_event(set, 2 * r, 0, 1'b0, hcol[7+r]);
    end
    for (int round = 0; round < 3; round++) begin
      for (int r = 0; r < 6; r++) push_op(mk(DOP_READ, set, 2 * r, 0, 64'h0000_0000_ffff_ffff));
      drain();
      if (round == 0 && ev_exp.size() != 0) $fatal(1, "%0d ECC events missing", ev_exp.size());
    end
    for (int r = 0; r < 6; r++) begin
      logic [71:0] cw = stored_word(set, 2 * r, 0);
      if ((ref_check(cw[63:0]) ^ cw[71:64]) != 0) $fatal(1, "way %0d was not scrubbed", 2 * r);
      m_injected[lidx(set, 2 * r)][0] = 1'b0;
    end
    if (err_seen != 6) $fatal(1, "%0d ECC events counted, expected 6", err_seen);
  endtask

  // A poison codeword with one more flipped bit, in data or check bits, is still uncorrectable
  task automatic test_poison_flip();
    int bits[8] = '{64, 65, 66, 71, 0, 33, 63, 20};
    for (int r = 0; r < 8; r++) begin
      int set = 190 + r;
      int way = 5;
      int mw = (3 * r) % 16;
      logic [71:0] cw;
      fill_line(set, way);
      drain();
      inject(set, way, mw, 12, 41);
      expect_event(set, way, mw, 1'b1, 8'h00);
      push_op(mk(DOP_WRITE, set, way, mw / 8, 64'h02 << (8 * (mw % 8))));
      drain();
      cw = stored_word(set, way, mw);
      if ((ref_check(cw[63:0]) ^ cw[71:64]) !== POISON_SYN)
        $fatal(1, "round %0d: stored word is not the poison codeword", r);
      inject(set, way, mw, bits[r], -1);
      expect_event(set, way, mw, 1'b1, 8'h00);
      push_op(mk(DOP_READ, set, way, mw / 8, '1));
      drain();
      if (ev_exp.size() != 0) $fatal(1, "round %0d: poisoned word with a flipped bit not uncorrectable", r);
    end
  endtask

  // Double-bit errors return poison and log an uncorrectable event
  task automatic test_ecc_double();
    for (int r = 0; r < 4; r++) begin
      int set = 130 + r;
      int way = r;
      int mw = r * 5;
      op_t o;
      fill_line(set, way);
      drain();
      inject(set, way, mw, r, 40 + r);
      expect_event(set, way, mw, 1'b1, 8'h00);
      push_op(mk(DOP_READ, set, way, mw / 8, '1));
      drain();
      expect_event(set, way, mw, 1'b1, 8'h00);
      o = mk(DOP_NONE, set, way, 0, '0);
      o.vic = 1'b1;
      o.vic_sectors = 4'hf;
      push_op(o);
      drain();
      // A byte write to a neighbour in the sector rewrites the word as the poison codeword
      begin
        int nw = (mw % 4 == 3) ? mw - 1 : mw + 1;
        logic [71:0] cw;
        expect_event(set, way, mw, 1'b1, 8'h00);
        push_op(mk(DOP_WRITE, set, way, nw / 8, 64'h04 << (8 * (nw % 8))));
        drain();
        cw = stored_word(set, way, mw);
        if ((ref_check(cw[63:0]) ^ cw[71:64]) !== POISON_SYN)
          $fatal(1, "round %0d: uncorrectable neighbour not rewritten as the poison codeword", r);
      end
      // A whole-word write clears it
      push_op(mk(DOP_WRITE, set, way, mw / 8, 64'hff << (8 * (mw % 8))));
      push_op(mk(DOP_READ, set, way, mw / 8, '1));
      drain();
      m_injected[lidx(set, way)][mw] = 1'b0;
    end
    if (ev_exp.size() != 0) $fatal(1, "ECC event missing");
  endtask

  // A correctable word is read, and the next cycle's write to it must survive the scrub
  task automatic test_dr11_corr_write();
    for (int r = 0; r < 8; r++) begin
      int set = 150 + r;
      int way = 7;
      int mw = r;
      logic [63:0] wm;
      fill_line(set, way);
      drain();
      inject(set, way, mw, 3 + r, -1);
      expect_event(set, way, mw, 1'b0, hcol[3+r]);
      // Whole word in even rounds, one byte in odd ones
      wm = (r % 2 == 0) ? (64'hff << (8 * (mw % 8))) : (64'h01 << (8 * (mw % 8)));
      // The byte write reads the word as well and finds the same error
      if (r % 2 == 1) expect_event(set, way, mw, 1'b0, hcol[3+r]);
      push_op(mk(DOP_READ, set, way, mw / 8, '1));
      push_op(mk(DOP_WRITE, set, way, mw / 8, wm));
      if (r >= 4) push_op(mk(DOP_READ, set, way, mw / 8, '1));
      drain();
      if (ev_exp.size() != 0) $fatal(1, "ECC event missing in round %0d", r);
      m_injected[lidx(set, way)][mw] = 1'b0;
      begin
        logic [71:0] cw = stored_word(set, way, mw);
        if ((ref_check(cw[63:0]) ^ cw[71:64]) != 0 || cw[63:0] !== m_data[lidx(set, way)][64*mw+:64])
          $fatal(1, "round %0d: stored %h, expected %h", r, cw, m_data[lidx(set, way)][64*mw+:64]);
      end
    end
  endtask

  // An uncorrectable word under a partial write stays poisoned for every later read
  task automatic test_dr11_uncorr_partial();
    for (int r = 0; r < 6; r++) begin
      int set = 170 + r;
      int way = 11;
      int mw = 2 * r + 1;
      logic [71:0] cw;
      fill_line(set, way);
      drain();
      inject(set, way, mw, 8 + r, 50);
      expect_event(set, way, mw, 1'b1, 8'h00);
      push_op(mk(DOP_WRITE, set, way, mw / 8, 64'h0f << (8 * (mw % 8))));
      if (r % 2 == 1) push_op(mk(DOP_WRITE, set, way, mw / 8, 64'h30 << (8 * (mw % 8))));
      drain();
      m_injected[lidx(set, way)][mw] = 1'b0;
      cw = stored_word(set, way, mw);
      if ((ref_check(cw[63:0]) ^ cw[71:64]) !== POISON_SYN)
        $fatal(1, "round %0d: stored word is not the poison codeword", r);
      expect_event(set, way, mw, 1'b1, 8'h00);
      push_op(mk(DOP_READ, set, way, mw / 8, '1));
      drain();
      if (ev_exp.size() != 0) $fatal(1, "ECC event missing in round %0d", r);
    end
  endtask

  // Random traffic with errors injected between bursts
  task automatic test_ecc_random();
    ev_strict = 1'b0;
    set_lo = 200;
    set_n = 8;
    for (int burst = 0; burst < 12; burst++) begin
      random_on = 1'b1;
      wait_cycles(300);
      drain(4000);
      for (int k = 0; k < 6; k++) begin
        int set = set_lo + $urandom % set_n;
        int way = $urandom % NUM_WAYS;
        int mw = $urandom % 16;
        int li = lidx(set, way);
        if (m_valid[li][8*mw+:8] != 0 && !m_injected[li][mw] && !m_poison[li][mw] &&
            !ev_single_syn.exists(word_addr(m_line[li], mw / 4, mw % 4)) &&
            !ev_uncorr_ok.exists(word_addr(m_line[li], mw / 4, mw % 4))) begin
          if ($urandom % 3 == 0) inject(set, way, mw, $urandom % 72, -1);
          else if ($urandom % 2 == 0) inject(set, way, mw, $urandom % 64, 64 + $urandom % 8);
          else inject(set, way, mw, $urandom % 72, -1);
        end
      end
    end
  endtask

  // Reset in the middle of traffic, then an access in the first cycle after it
  task automatic test_reset();
    ev_strict = 1'b0;
    set_lo = 16;
    set_n = 12;
    random_on = 1'b1;
    wait_cycles(400);
    random_on = 1'b0;
    rst_n = 1'b0;
    clear_model();
    wait_cycles(4);
    @(posedge clk);
    #1 rst_n = 1'b1;
    fill_line(3, 3);
    push_op(mk(DOP_READ, 3, 3, 0, '1));
    drain();
    random_on = 1'b1;
    wait_cycles(400);
    drain(4000);
  endtask

  // Random read hits at full rate: the banks take nearly every one
  task automatic test_perf();
    ev_strict = 1'b0;
    for (int s = 0; s < 32; s++) for (int w = 0; w < NUM_WAYS; w++) fill_line(s, w);
    drain();
    set_lo = 0;
    set_n = 32;
    dop_rate = 100;
    random_reads_only = 1'b1;
    read64_pct = 0;
    attempts = 0;
    stalls = 0;
    random_on = 1'b1;
    wait_cycles(4000);
    drain();
    $display("perf: 32-byte reads %0d attempted, %0d taken (%0.3f)", attempts, attempts - stalls,
             real'(attempts - stalls) / attempts);
    if (real'(attempts - stalls) / attempts < 0.95) $fatal(1, "32-byte read acceptance below 0.95");
    read64_pct = 100;
    attempts = 0;
    stalls = 0;
    random_on = 1'b1;
    wait_cycles(4000);
    drain();
    $display("perf: 64-byte reads %0d attempted, %0d taken (%0.3f)", attempts, attempts - stalls,
             real'(attempts - stalls) / attempts);
    if (real'(attempts - stalls) / attempts < 0.95) $fatal(1, "64-byte read acceptance below 0.95");
  endtask

  // Mixed traffic at one commit per cycle; the acceptance is reported
  task automatic test_perf_mix();
    ev_strict = 1'b0;
    for (int st = 0; st < 32; st++) for (int w = 0; w < NUM_WAYS; w++) fill_line(st, w);
    drain();
    set_lo = 0;
    set_n = 32;
    dop_rate = 100;
    attempts = 0;
    stalls = 0;
    random_on = 1'b1;
    wait_cycles(8000);
    drain(4000);
    $display("perf_mix: %0d commits attempted, %0d taken (%0.3f)", attempts, attempts - stalls,
             real'(attempts - stalls) / attempts);
  endtask

  // A fill whose banks never go quiet still gets in
  task automatic test_fill_wait();
    op_t o;
    int start;
    fill_line(30, 0);
    fill_line(30, 2);
    drain();
    o = mk(DOP_NONE, 30, 2, 0, '0);
    o.miss_half = 0;
    issue_miss_only(o);
    mop_q[0].not_before = cycle + 10;
    start = cycle;
    // Reads of the same banks every cycle
    while (m_busy[lidx(30, 2)][0] != 0) begin
      if (dir_q.size() < 2) push_op(mk(DOP_READ, 30, 0, 0, '1));
      @(negedge clk);
      if (cycle - start > 200) $fatal(1, "fill starved behind commit-stage reads");
    end
    $display("fill_wait: fill done %0d cycles after the start", cycle - start);
    drain();
  endtask

  // Atomics to one word back to back and at every spacing, mixed with reads and writes
  // of the word and of its row, forwarded from the ALU's write
  task automatic test_atomic_forward();
    op_t o;
    fill_line(22, 6);
    fill_line(22, 7);
    drain();
    // A lone atomic answers with the read latency
    check_latency = READ_LATENCY;
    void'(gen_atomic(22, 6, 0, o));
    push_op(o);
    drain();
    check_latency = 0;
    for (int r = 0; r < 60; r++) begin
      int n = 2 + $urandom % 6;
      int w = $urandom % 2;
      for (int i = 0; i < n; i++) begin
        int pick = $urandom % 10;
        int half = (pick == 9) ? 1 : 0;
        if (pick < 5) begin
          // The same word, or its neighbour in the row
          while (!gen_atomic(22, 6, 0, o) || ((o.mask[8*w+:8] == 0) != (pick == 4))) begin
          end
          push_op(o);
        end else if (pick == 5) begin
          push_op(mk(DOP_READ, 22, 6, 0, (r % 2) ? '1 : 64'hffff));
        end else if (pick == 6) begin
          push_op(mk(DOP_WRITE, 22, 6, 0, 64'h1 << (8 * w + $urandom % 8)));
        end else if (pick == 7) begin
          push_op(mk(DOP_WRITE, 22, 6, 0, 64'hff << (8 * w)));
        end else if (pick == 8) begin
          // Same bank, another row
          while (!gen_atomic(22, 7, 1, o)) begin
          end
          push_op(o);
        end else begin
          void'(gen_atomic(22, 6, half, o));
          push_op(o);
        end
        if ($urandom % 3 == 0) begin
          wait_dir();
          wait_cycles($urandom % 8);
        end
      end
      push_op(mk(DOP_READ, 22, 6, 0, '1));
      wait_dir();
      if (r % 10 == 0) drain();
    end
    drain();
    if (atomics_seen < 100) $fatal(1, "only %0d atomics issued", atomics_seen);
  endtask

  // An atomic on an uncorrectable word writes the poison codeword and answers poison, and
  // one on a correctable word uses and stores the corrected value
  task automatic test_dr11_atomic();
    op_t o;
    for (int r = 0; r < 8; r++) begin
      int set = 180 + r;
      int way = 5;
      int w = r % 8;
      int mw;
      logic [71:0] cw;
      fill_line(set, way);
      drain();
      do void'(gen_atomic(set, way, r / 4, o)); while (o.mask[8*w+:8] == 0);
      mw = 8 * (r / 4) + w;
      if (r % 2 == 0) begin
        inject(set, way, mw, 2 + r, 60 - r);
        expect_event(set, way, mw, 1'b1, 8'h00);
      end else begin
        inject(set, way, mw, 5 * r, -1);
        expect_event(set, way, mw, 1'b0, hcol[5*r]);
      end
      push_op(o);
      drain();
      if (ev_exp.size() != 0) $fatal(1, "ECC event missing in round %0d", r);
      cw = stored_word(set, way, mw);
      if (r % 2 == 0) begin
        if ((ref_check(cw[63:0]) ^ cw[71:64]) !== POISON_SYN)
          $fatal(1, "round %0d: atomic did not leave the poison codeword", r);
        expect_event(set, way, mw, 1'b1, 8'h00);
      end else if ((ref_check(cw[63:0]) ^ cw[71:64]) != 0) begin
        $fatal(1, "round %0d: atomic did not store a clean codeword", r);
      end
      push_op(mk(DOP_READ, set, way, r / 4, '1));
      drain();
      if (ev_exp.size() != 0) $fatal(1, "ECC event missing after the read in round %0d", r);
    end
  endtask

  // One uncorrectable event for every sector access that meets a poisoned word, logged at
  // the lowest such word
  function automatic void expect_poison_events(int set, int way, logic [3:0] sectors,
                                               logic [127:0] checked);
    int li = lidx(set, way);
    for (int s = 0; s < 4; s++) begin
      if (sectors[s]) begin
        for (int w = 0; w < 4; w++) begin
          int mw = 4 * s + w;
          if (checked[8*mw+:8] != 0 && m_poison[li][mw]) begin
            expect_event(set, way, mw, 1'b1, 8'h00);
            break;
          end
        end
      end
    end
  endfunction

  function automatic void expect_syndrome(int set, int way, int mw, logic [7:0] syn, string what);
    logic [71:0] cw = stored_word(set, way, mw);
    if ((ref_check(cw[63:0]) ^ cw[71:64]) !== syn)
      $fatal(1, "%s: set %0d way %0d word %0d syndrome %h, expected %h", what, set, way, mw,
             ref_check(cw[63:0]) ^ cw[71:64], syn);
  endfunction

  // Host write-back halves with poisoned words: the words are stored as the poison codeword,
  // read back as poison by reads, victim reads and grants, stay poisoned under a partial
  // write, and are cleared by a later write-back without poison
  task automatic test_host_poison();
    for (int r = 0; r < 8; r++) begin
      int set = 210 + r;
      int way = (5 * r) % NUM_WAYS;
      int half = r % 2;
      int w0;
      op_t o;
      fill_line(set, way);
      drain();
      o = mk(DOP_WRITE, set, way, half, '1);
      o.host = 1'b1;
      o.poison = 8'(1 << r) | ((r % 3 == 0) ? 8'h81 : 8'h00);
      push_op(o);
      drain();
      w0 = -1;
      for (int w = 7; w >= 0; w--) begin
        expect_syndrome(set, way, 8 * half + w, o.poison[w] ? POISON_SYN : 8'h00, "host write-back");
        if (o.poison[w]) w0 = w;
      end

      // Read, victim read and grant of the line
      expect_poison_events(set, way, 4'b0011 << (2 * half), '1);
      push_op(mk(DOP_READ, set, way, half, '1));
      drain();
      o = mk(DOP_NONE, set, way, 0, '0);
      o.vic = 1'b1;
      o.vic_sectors = 4'hf;
      expect_poison_events(set, way, 4'hf, '1);
      push_op(o);
      drain();
      o.grant = 1'b1;
      expect_poison_events(set, way, 4'hf, '1);
      push_op(o);
      drain();

      // A byte written into a poisoned word reads the word first and keeps the poison
      expect_event(set, way, 8 * half + w0, 1'b1, 8'h00);
      push_op(mk(DOP_WRITE, set, way, half, 64'h01 << (8 * w0 + r % 8)));
      drain();
      expect_syndrome(set, way, 8 * half + w0, POISON_SYN, "partial write over poison");
      expect_poison_events(set, way, 4'b0011 << (2 * half), '1);
      push_op(mk(DOP_READ, set, way, half, '1));
      drain();

      // A clean host write-back half replaces every word
      o = mk(DOP_WRITE, set, way, half, '1);
      o.host = 1'b1;
      o.poison = 8'h00;
      push_op(o);
      push_op(mk(DOP_READ, set, way, half, '1));
      drain();
      if (ev_exp.size() != 0) $fatal(1, "round %0d: %0d ECC events missing", r, ev_exp.size());
    end
  endtask

  // Grants carry the array's poison, and after a failed fetch every word with a byte that
  // is not valid is poisoned as well
  task automatic test_grant_poison();
    for (int r = 0; r < 12; r++) begin
      int set = 240 + r;
      int way = (7 * r) % NUM_WAYS;
      int li = lidx(set, way);
      op_t o;
      if (r < 4) begin
        // Whole line with an uncorrectable word and a host-poisoned word
        fill_line(set, way);
        drain();
        inject(set, way, (3 * r + 1) % 16, r, 40 + r);
        o = mk(DOP_WRITE, set, way, 1 - r % 2, '1);
        o.host = 1'b1;
        o.poison = 8'(1 << (2 * r));
        push_op(o);
        drain();
      end else begin
        // Partial line: random bytes in one or both halves, or nothing at all
        if (r % 4 != 3) push_op(mk(DOP_WRITE, set, way, 0, random_write_mask()));
        if (r % 2 == 0) push_op(mk(DOP_WRITE, set, way, 1, random_write_mask()));
        if (r == 5) push_op(mk(DOP_WRITE, set, way, 1, 64'h0000_00ff_ff00_0000));
        drain();
        if (r == 5) inject(set, way, 12, 3, 33);
      end
      o = mk(DOP_NONE, set, way, 0, '0);
      o.vic = 1'b1;
      o.vic_sectors = 4'hf;
      o.grant = 1'b1;
      o.grant_err = (r >= 4);
      expect_poison_events(set, way, 4'hf, m_valid[li]);
      push_op(o);
      drain();
      // The grant changes nothing in the array
      if (m_valid[li][63:0] != 0) begin
        expect_poison_events(set, way, 4'b0011, m_valid[li]);
        push_op(mk(DOP_READ, set, way, 0, m_valid[li][63:0]));
      end
      if (m_valid[li][127:64] != 0) begin
        expect_poison_events(set, way, 4'b1100, m_valid[li]);
        push_op(mk(DOP_READ, set, way, 1, m_valid[li][127:64]));
      end
      drain();
      if (ev_exp.size() != 0) $fatal(1, "round %0d: %0d ECC events missing", r, ev_exp.size());
    end
  endtask

`ifdef DSY_GLS
  // The netlist keeps no scrub register by name, so the scrub tests run on the RTL banks only
  function automatic bit scrub_waiting(int b);
    $fatal(1, "bank %0d: the scrub state cannot be read in a gate-level run", b);
    return 1'b0;
  endfunction
`else
  function automatic bit scrub_waiting(int b);
    case (b)
      0: return dut.gen_bank[0].u_bank.u_scrub.scrub_valid_q;
      1: return dut.gen_bank[1].u_bank.u_scrub.scrub_valid_q;
      2: return dut.gen_bank[2].u_bank.u_scrub.scrub_valid_q;
      3: return dut.gen_bank[3].u_bank.u_scrub.scrub_valid_q;
      4: return dut.gen_bank[4].u_bank.u_scrub.scrub_valid_q;
      5: return dut.gen_bank[5].u_bank.u_scrub.scrub_valid_q;
      6: return dut.gen_bank[6].u_bank.u_scrub.scrub_valid_q;
      default: return dut.gen_bank[7].u_bank.u_scrub.scrub_valid_q;
    endcase
  endfunction
`endif

  // One more flipped bit in a word that already holds an error
  task automatic inject_more(int set, int way, int mw, int bit_b);
    int li = lidx(set, way);
    logic [71:0] flip = '0;
    flip[bit_b] = 1'b1;
    ram_flip(bank_of(set, way, mw / 4), mw % 4, row_of(set, way), flip);
    m_injected[li][mw] = 1'b1;
    m_poison[li][mw] = 1'b1;
    ev_uncorr_ok[word_addr(m_line[li], mw / 4, mw % 4)] = 1'b1;
  endtask

  // A word gains a second flipped bit between the read that queued its scrub and the scrub
  // itself. The scrub logs the uncorrectable word with the line's address and rewrites it as
  // the poison codeword, but does not count the corrected word again. In odd rounds the
  // bank is kept busy so that the scrub waits, and in round 3 the second error lands in a
  // word the scrub does not check.
  task automatic test_scrub_double();
    for (int r = 0; r < 6; r++) begin
      int set = 260 + r;
      int way = 6;
      int other = 4;
      int mw = r % 4;
      int bw = (r == 3) ? (mw + 2) % 4 : mw;
      int b = bank_of(set, way, 0);
      int start;
      int bit_a = 5 + 9 * r;
      fill_line(set, way);
      fill_line(set, other);
      drain();
      inject(set, way, mw, bit_a, -1);
      expect_event(set, way, mw, 1'b0, hcol[bit_a]);
      push_op(mk(DOP_READ, set, way, 0, 64'h0000_0000_ffff_ffff));
      start = cycle;
      while (!scrub_waiting(b)) begin
        if (r % 2 == 1 && dir_q.size() < 2) push_op(mk(DOP_READ, set, other, 0, 64'h0000_0000_ffff_ffff));
        @(negedge clk);
        if (cycle - start > 40) $fatal(1, "round %0d: no scrub queued", r);
      end
      if (r % 2 == 1) begin
        repeat (20) begin
          if (dir_q.size() < 2) push_op(mk(DOP_READ, set, other, 0, 64'h0000_0000_ffff_ffff));
          @(negedge clk);
        end
        if (!scrub_waiting(b)) $fatal(1, "round %0d: the scrub ran while the bank was busy", r);
      end
      if (bw == mw) begin
        inject_more(set, way, mw, (bit_a + 30) % 64);
        expect_event(set, way, mw, 1'b1, 8'h00);
      end else begin
        inject(set, way, bw, 1, 2);
      end
      drain();
      if (ev_exp.size() != 0) $fatal(1, "round %0d: the scrub's event is missing", r);
      if (bw == mw) begin
        expect_syndrome(set, way, mw, POISON_SYN, "scrub over a second error");
        m_injected[lidx(set, way)][mw] = 1'b0;
      end else begin
        expect_syndrome(set, way, mw, 8'h00, "scrub of the corrected word");
        m_injected[lidx(set, way)][mw] = 1'b0;
      end
      // Every later read still finds the poison
      expect_poison_events(set, way, 4'b0001, m_valid[lidx(set, way)]);
      push_op(mk(DOP_READ, set, way, 0, 64'h0000_0000_ffff_ffff));
      drain();
      if (ev_exp.size() != 0) $fatal(1, "round %0d: %0d ECC events missing", r, ev_exp.size());
    end
  endtask

  // Every vector of the ALU's SoftFloat set through the bank: a whole-word write of the old
  // word, the atomic, and a read of the result, over words, rows and banks
  task automatic test_atomic_vectors();
    int fd;
    int n = 0;
    string line;
    fill_line(26, 3);
    fill_line(27, 4);
    drain();
    fd = $fopen("dv/tests/cases/atomic_alu_vectors.txt", "r");
    if (fd == 0) $fatal(1, "cannot open the atomic vectors");
    while ($fgets(line, fd) > 0) begin
      op_t o;
      logic [3:0] aop;
      logic [2:0] atype;
      logic [2:0] offset;
      logic [63:0] old_word, operand, cmp, expected;
      string name;
      int size;
      int set, way, half, w;
      if (line.len() < 2 || line[0] == "#") continue;
      if ($sscanf(line, "%h %h %h %h %h %h %h %s", aop, atype, offset, old_word, operand, cmp,
                  expected, name) != 8)
        $fatal(1, "unparsed vector line: %s", line);
      n++;
      set = (n % 2) ? 26 : 27;
      way = (n % 2) ? 3 : 4;
      half = (n / 2) % 2;
      w = (n / 4) % 8;
      size = (atype == ATYPE_I64) ? 8 : ((atype == ATYPE_I32 || atype == ATYPE_F32) ? 4 : 2);
      o = mk(DOP_WRITE, set, way, half, 64'hff << (8 * w));
      o.data[64*w+:64] = old_word;
      push_op(o);
      o = mk(DOP_ATOMIC, set, way, half, 64'(((1 << size) - 1) << (8 * w + offset)));
      o.data[64*w+:64] = operand;
      o.aop = aop;
      o.atype = atype;
      o.cmp = cmp;
      o.fixed = 1'b1;
      o.result = expected;
      push_op(o);
      if (n % 3 == 0) push_op(mk(DOP_READ, set, way, half, '1));
      if (n % 64 == 0) wait_dir();
    end
    $fclose(fd);
    wait_dir();
    if (n < 1000) $fatal(1, "only %0d vectors run", n);
  endtask

  initial begin
    string test;
    build_matrix();
    clear_model();
    dop_src = '0;
    dop_rid = '0;
    if (!$value$plusargs("test=%s", test)) test = "smoke";
    trace = $test$plusargs("trace");
    do_reset();
    case (test)
      "smoke": test_smoke();
      "forward": test_forward();
      "victim_order": test_victim_order();
      "fill_merge": test_fill_merge();
      "random": begin
        set_lo = 64;
        set_n = 48;
        test_random(20000);
      end
      "random_conflict": begin
        set_lo = 300;
        set_n = 2;
        way_lo = 0;
        way_n = 4;
        test_random(20000);
      end
      "ecc_single": test_ecc_single();
      "ecc_double": test_ecc_double();
      "scrub_burst": test_scrub_burst();
      "poison_flip": test_poison_flip();
      "scrub_wait": test_scrub_wait();
      "dr11_corr_write": test_dr11_corr_write();
      "dr11_uncorr_partial": test_dr11_uncorr_partial();
      "ecc_random": test_ecc_random();
      "reset": test_reset();
      "perf": test_perf();
      "perf_mix": test_perf_mix();
      "fill_wait": test_fill_wait();
      "atomic_forward": test_atomic_forward();
      "atomic_vectors": test_atomic_vectors();
      "dr11_atomic": test_dr11_atomic();
      "host_poison": test_host_poison();
      "grant_poison": test_grant_poison();
      "scrub_double": test_scrub_double();
      "atomic_random": begin
        atomic_pct = 30;
        set_lo = 64;
        set_n = 48;
        for (int st = 64; st < 112; st++) for (int w = 0; w < NUM_WAYS; w++) fill_line(st, w);
        test_random(20000);
      end
      "atomic_conflict": begin
        atomic_pct = 40;
        set_lo = 300;
        set_n = 2;
        way_lo = 0;
        way_n = 4;
        for (int st = 300; st < 302; st++) for (int w = 0; w < 4; w++) fill_line(st, w);
        test_random(20000);
      end
      "atomic_ecc": begin
        atomic_pct = 30;
        for (int st = 200; st < 208; st++) for (int w = 0; w < NUM_WAYS; w++) fill_line(st, w);
        test_ecc_random();
      end
      default: $fatal(1, "unknown test %s", test);
    endcase
    drain();
    audit();
    $display("PASS %s: %0d responses (%0d atomics), %0d victim sectors, %0d MSHR responses, %0d ECC events, %0d cycles",
             test, rsp_seen, atomics_seen, vd_seen, mrs_seen, err_seen, cycle);
    $finish;
  end

endmodule
