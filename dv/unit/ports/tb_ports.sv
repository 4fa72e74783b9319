// Port adapters against a behavioural slice stand-in

module tb_ports;

  localparam int CAPACITY_KIB = 1024;
  localparam int NUM_WAYS = 16;
  localparam int NUM_PORTS = 8;
  localparam int NUM_MSHRS = 128;
  localparam int NUM_PARTS = 6;

  `include "dsy_params.vh"
  `include "dsy_defs.vh"

  localparam int CP_SRC = 2;
  localparam int AXI_SRC = NUM_PORTS + 1;
  localparam int CP = 0;
  localparam int AX = 1;
  localparam int WATCHDOG = 400000;

  typedef class creq_c;
  typedef class axb_c;

  // One chunk as the slice should see it, and what the stand-in did with it
  class chunk_c;
    int dut;
    bit wr;
    bit atomic;
    logic [LINE_W-1:0] line;
    bit half;
    logic [63:0] mask;
    logic [511:0] data;
    int part;
    bit scope;
    logic [1:0] order;
    logic [3:0] aop;
    logic [2:0] atype;
    logic [63:0] operand;
    logic [63:0] cmp;
    creq_c creq;
    axb_c burst;
    int rid;
    int due;
    bit committed;
    bit err;
    bit acked;
    logic [511:0] snap;
    logic [7:0] pois;
  endclass

  class creq_c;
    logic [3:0] opcode;
    bit size;
    logic [47:0] addr;
    logic [63:0] mask;
    logic [255:0] data[2];
    logic [31:0] bmask[2];
    int part;
    bit scope;
    logic [1:0] order;
    logic [7:0] cid;
    logic [7:0] tag;
    logic [3:0] aop;
    logic [2:0] atype;
    bit malformed;
    chunk_c ch;
  endclass

  class axb_c;
    bit wr;
    logic [7:0] id;
    logic [47:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic [3:0] user;
    bit bad;
    logic [255:0] wdata[$];
    logic [31:0] wstrb[$];
    chunk_c chunks[$];
    int beat_chunk[$];
    int beats_seen;
  endclass

  // Response on one internal bus
  typedef struct {
    int due;
    int dut;
    int rid;
    logic [511:0] data;
    logic [7:0] pois;
    bit err;
    chunk_c ch;
  } bus_rsp_t;

  // Miss waiting for its fill
  typedef struct {
    int due;
    chunk_c ch;
  } fill_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic init_done = 1'b0;
  logic [MAX_PARTS-1:0] cfg_part_en;
  int cyc = 0;

  always #1 clk = ~clk;

  // Client port signals
  logic c_req_valid;
  logic [MAX_PARTS-1:0] c_req_ready;
  logic [3:0] c_req_opcode;
  logic c_req_size;
  logic [47:0] c_req_addr;
  logic [63:0] c_req_mask;
  logic [255:0] c_req_data;
  logic c_req_last;
  logic [2:0] c_req_part;
  logic c_req_scope;
  logic [1:0] c_req_order;
  logic [7:0] c_req_cid;
  logic [7:0] c_req_tag;
  logic [3:0] c_req_aop;
  logic [2:0] c_req_atype;
  logic c_rsp_valid;
  logic c_rsp_ready;
  logic [255:0] c_rsp_data;
  logic [1:0] c_rsp_status;
  logic [3:0] c_rsp_poison;
  logic c_rsp_last;
  logic [3:0] c_rsp_opcode;
  logic [7:0] c_rsp_cid;
  logic [7:0] c_rsp_tag;
  logic [1:0] c_rsp_order;

  // AXI port signals
  logic awvalid;
  logic awready;
  logic [7:0] awid;
  logic [47:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awuser;
  logic wvalid;
  logic wready;
  logic [255:0] wdata;
  logic [31:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [7:0] bid;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [7:0] arid;
  logic [47:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] aruser;
  logic rvalid;
  logic rready;
  logic [7:0] rid;
  logic [255:0] rdata;
  logic [1:0] rresp;
  logic rlast;

  // Slice side, one set per port
  logic [MAX_PARTS-1:0] load_ok[2];
  logic hold[2];
  logic [2:0] hold_part[2];
  logic chk_valid[2];
  logic [OP_W-1:0] chk_op[2];
  logic chk_admit[2];
  logic admit_en[2];
  logic rsv_iss[2];
  logic rsv_mshr[2];
  logic rel_cmt[2];
  logic [7:0] rsp_credit[2];
  logic err_valid[2];
  logic [47:0] err_addr[2];

  // Internal response buses, shared as in the slice
  logic da_valid;
  logic [3:0] da_src;
  logic [6:0] da_rid;
  logic [511:0] da_data;
  logic [7:0] da_poison;
  logic ms_valid;
  logic [3:0] ms_src;
  logic [6:0] ms_rid;
  logic [511:0] ms_data;
  logic [7:0] ms_poison;
  logic ms_err;
  logic cm_valid;
  logic [3:0] cm_src;
  logic [6:0] cm_rid;
  logic cm_err;

  assign chk_admit[CP] = chk_valid[CP] && admit_en[CP];
  assign chk_admit[AX] = chk_valid[AX] && admit_en[AX];

  dsy_client_port #(
      .NUM_PARTS(NUM_PARTS),
      .SRC_ID(CP_SRC)
  ) u_cp (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(init_done),
      .cfg_part_en(cfg_part_en),
      .req_valid(c_req_valid),
      .req_ready(c_req_ready),
      .req_opcode(c_req_opcode),
      .req_size(c_req_size),
      .req_addr(c_req_addr),
      .req_mask(c_req_mask),
      .req_data(c_req_data),
      .req_last(c_req_last),
      .req_part(c_req_part),
      .req_scope(c_req_scope),
      .req_order(c_req_order),
      .req_cid(c_req_cid),
      .req_tag(c_req_tag),
      .req_aop(c_req_aop),
      .req_atype(c_req_atype),
      .rsp_valid(c_rsp_valid),
      .rsp_ready(c_rsp_ready),
      .rsp_data(c_rsp_data),
      .rsp_status(c_rsp_status),
      .rsp_poison(c_rsp_poison),
      .rsp_last(c_rsp_last),
      .rsp_opcode(c_rsp_opcode),
      .rsp_cid(c_rsp_cid),
      .rsp_tag(c_rsp_tag),
      .rsp_order(c_rsp_order),
      .load_ok(load_ok[CP]),
      .hold(hold[CP]),
      .hold_part(hold_part[CP]),
      .chk_valid(chk_valid[CP]),
      .chk_op(chk_op[CP]),
      .chk_admit(chk_admit[CP]),
      .rsv_iss(rsv_iss[CP]),
      .rsv_mshr(rsv_mshr[CP]),
      .rel_cmt(rel_cmt[CP]),
      .rsp_credit(rsp_credit[CP]),
      .da_rsp_valid(da_valid),
      .da_rsp_src(da_src),
      .da_rsp_rid(da_rid),
      .da_rsp_data(da_data),
      .da_rsp_poison(da_poison),
      .ms_rsp_valid(ms_valid),
      .ms_rsp_src(ms_src),
      .ms_rsp_rid(ms_rid),
      .ms_rsp_data(ms_data),
      .ms_rsp_poison(ms_poison),
      .ms_rsp_err(ms_err),
      .cm_rsp_valid(cm_valid),
      .cm_rsp_src(cm_src),
      .cm_rsp_rid(cm_rid),
      .cm_rsp_err(cm_err),
      .err_valid(err_valid[CP]),
      .err_addr(err_addr[CP])
  );

  dsy_axi_port #(
      .NUM_PARTS(NUM_PARTS),
      .SRC_ID(AXI_SRC)
  ) u_axi (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(init_done),
      .cfg_part_en(cfg_part_en),
      .s_awvalid(awvalid),
      .s_awready(awready),
      .s_awid(awid),
      .s_awaddr(awaddr),
      .s_awlen(awlen),
      .s_awsize(awsize),
      .s_awburst(awburst),
      .s_awuser(awuser),
      .s_wvalid(wvalid),
      .s_wready(wready),
      .s_wdata(wdata),
      .s_wstrb(wstrb),
      .s_wlast(wlast),
      .s_bvalid(bvalid),
      .s_bready(bready),
      .s_bid(bid),
      .s_bresp(bresp),
      .s_arvalid(arvalid),
      .s_arready(arready),
      .s_arid(arid),
      .s_araddr(araddr),
      .s_arlen(arlen),
      .s_arsize(arsize),
      .s_arburst(arburst),
      .s_aruser(aruser),
      .s_rvalid(rvalid),
      .s_rready(rready),
      .s_rid(rid),
      .s_rdata(rdata),
      .s_rresp(rresp),
      .s_rlast(rlast),
      .load_ok(load_ok[AX]),
      .hold(hold[AX]),
      .hold_part(hold_part[AX]),
      .chk_valid(chk_valid[AX]),
      .chk_op(chk_op[AX]),
      .chk_admit(chk_admit[AX]),
      .rsv_iss(rsv_iss[AX]),
      .rsv_mshr(rsv_mshr[AX]),
      .rel_cmt(rel_cmt[AX]),
      .rsp_credit(rsp_credit[AX]),
      .da_rsp_valid(da_valid),
      .da_rsp_src(da_src),
      .da_rsp_rid(da_rid),
      .da_rsp_data(da_data),
      .da_rsp_poison(da_poison),
      .ms_rsp_valid(ms_valid),
      .ms_rsp_src(ms_src),
      .ms_rsp_rid(ms_rid),
      .ms_rsp_data(ms_data),
      .ms_rsp_poison(ms_poison),
      .ms_rsp_err(ms_err),
      .cm_rsp_valid(cm_valid),
      .cm_rsp_src(cm_src),
      .cm_rsp_rid(cm_rid),
      .cm_rsp_err(cm_err),
      .err_valid(err_valid[AX]),
      .err_addr(err_addr[AX])
  );

  // Test knobs
  string test_name;
  int n_client;
  int n_axi;
  int pct_load_ok;
  int pct_admit;
  int pct_rsp_ready;
  int pct_rready;
  int pct_bready;
  int pct_sendback;
  int pct_miss;
  int pct_poison_word;
  int pct_err;
  int pct_malformed;
  int pct_bad_burst;
  int stall_period;
  int reset_at[$];
  int idle_gap;

  // Reference memory of the stand-in, by half line
  logic [511:0] mem[logic [41:0]];

  function automatic logic [511:0] mem_get(logic [41:0] h);
    if (!mem.exists(h)) begin
      logic [511:0] v;
      for (int w = 0; w < 16; w++) v[w*32+:32] = 32'(h) * 32'h9e37_79b9 + 32'(w) * 32'h0101_0101;
      mem[h] = v;
    end
    return mem[h];
  endfunction

  function automatic void mem_write(logic [41:0] h, logic [63:0] m, logic [511:0] d);
    logic [511:0] v = mem_get(h);
    for (int b = 0; b < 64; b++) if (m[b]) v[b*8+:8] = d[b*8+:8];
    mem[h] = v;
  endfunction

  // Bench state
  int errors = 0;
  int checks = 0;
  int idle_hits = 0;
  int malformed_seen = 0;
  int err_events = 0;
  int err_expected = 0;
  chunk_c exp_cp_q[$];
  chunk_c exp_ar_q[$];
  chunk_c exp_aw_q[$];
  chunk_c pend_q[2][$];
  chunk_c fly_q[$];
  fill_t fill_q[$];
  bus_rsp_t da_q[$];
  bus_rsp_t ms_q[$];
  bus_rsp_t cm_q[$];
  creq_c cp_out[int];
  creq_c cp_todo[$];
  axb_c ar_todo[$];
  axb_c aw_todo[$];
  axb_c w_q[$];
  axb_c r_exp[int][$];
  axb_c b_exp[int][$];
  chunk_c by_rid[2][int];
  int cp_done = 0;
  int ax_done = 0;
  bit expect_rsp = 0;
  int last_progress = 0;

  task automatic fail(string msg);
    $display("ERROR cycle %0d: %s", cyc, msg);
    errors++;
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  // Client requests
  function automatic int pick_part();
    int p;
    do p = $urandom_range(0, NUM_PARTS - 1); while (!cfg_part_en[p]);
    return p;
  endfunction

  function automatic logic [47:0] client_addr();
    return 48'h10_0000 + 48'($urandom_range(0, 255)) * 64;
  endfunction

  function automatic creq_c make_client();
    creq_c r = new;
    int kind = $urandom_range(0, 99);
    r.part = pick_part();
    r.scope = 1'($urandom);
    r.order = 2'($urandom);
    r.size = 1'($urandom);
    r.addr = client_addr();
    r.data[0] = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    r.data[1] = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    r.bmask[0] = $urandom;
    r.bmask[1] = ($urandom_range(0, 3) == 0) ? 32'hffff_ffff : $urandom;
    r.aop = 4'($urandom_range(0, 12));
    r.atype = (r.aop >= AOP_FADD) ? 3'($urandom_range(2, 4)) : 3'($urandom_range(0, 1));
    if (kind < 45) begin
      r.opcode = REQ_READ;
      if (!r.size) r.addr[5] = 1'($urandom);
      r.mask = r.size ? {$urandom, $urandom} : {32'd0, $urandom};
      if (r.mask == 0) r.mask = 64'h1;
    end else if (kind < 85) begin
      r.opcode = REQ_WRITE;
      if (!r.size) r.addr[5] = 1'($urandom);
      r.mask = {32'd0, r.bmask[0]};
    end else begin
      int sz;
      r.opcode = REQ_ATOMIC;
      sz = (r.atype == ATYPE_I64) ? 8 : (r.atype == ATYPE_I32 || r.atype == ATYPE_F32) ? 4 : 2;
      r.addr[5:0] = 6'($urandom_range(0, 64 / sz - 1) * sz);
      r.mask = {$urandom, $urandom};
    end
    if ($urandom_range(0, 99) < pct_malformed) make_malformed(r);
    r.malformed = client_malformed(r);
    return r;
  endfunction

  function automatic void make_malformed(creq_c r);
    case ($urandom_range(
        0, 7
    ))
      0: r.opcode = 4'($urandom_range(3, 15));
      1:
      if (r.opcode == REQ_ATOMIC) r.addr[0] = 1'b1;
      else r.addr[4:0] = 5'($urandom_range(1, 31));
      2: begin
        r.opcode = REQ_READ;
        r.mask   = 64'd0;
      end
      3: begin
        r.opcode = REQ_READ;
        r.size = 1'b0;
        r.mask[63:32] = 32'h1 << $urandom_range(0, 31);
      end
      4: r.part = $urandom_range(NUM_PARTS, 7);
      5: begin
        int p = $urandom_range(0, NUM_PARTS - 1);
        if (!cfg_part_en[p]) r.part = p;
        else r.part = $urandom_range(NUM_PARTS, 7);
      end
      6: begin
        r.opcode = REQ_ATOMIC;
        r.aop = 4'($urandom_range(0, 12));
        r.atype = (r.aop >= AOP_FADD) ? 3'($urandom_range(0, 1)) : 3'($urandom_range(2, 7));
        r.addr[5:0] = 6'd0;
      end
      default: begin
        r.opcode = REQ_ATOMIC;
        r.aop = 4'($urandom_range(13, 15));
        r.atype = ATYPE_I32;
        r.addr[5:0] = 6'd0;
      end
    endcase
  endfunction

  // Malformed by the rules of the interface specification
  function automatic bit client_malformed(creq_c r);
    int sz;
    if (r.part >= NUM_PARTS || !cfg_part_en[r.part]) return 1;
    case (r.opcode)
      REQ_READ: begin
        if (r.size ? r.addr[5:0] != 0 : r.addr[4:0] != 0) return 1;
        if (r.mask == 0) return 1;
        if (!r.size && r.mask[63:32] != 0) return 1;
        return 0;
      end
      REQ_WRITE: return r.size ? r.addr[5:0] != 0 : r.addr[4:0] != 0;
      REQ_ATOMIC: begin
        if (r.aop <= AOP_CAS && !(r.atype inside {ATYPE_I32, ATYPE_I64})) return 1;
        if (r.aop inside {AOP_FADD, AOP_FMIN, AOP_FMAX} && !(r.atype inside {ATYPE_F32, ATYPE_F16, ATYPE_BF16}))
          return 1;
        if (r.aop > AOP_FMAX) return 1;
        sz = (r.atype == ATYPE_I64) ? 8 : (r.atype == ATYPE_I32 || r.atype == ATYPE_F32) ? 4 : 2;
        return (r.addr % sz) != 0;
      end
      default:   return 1;
    endcase
  endfunction

  // The chunk a well-formed client request becomes
  function automatic chunk_c client_chunk(creq_c r);
    chunk_c c = new;
    int sz;
    c.dut = CP;
    c.creq = r;
    c.line = r.addr[47:7];
    c.half = r.addr[6];
    c.part = r.part;
    c.scope = r.scope;
    c.order = r.order;
    c.wr = (r.opcode == REQ_WRITE);
    c.atomic = (r.opcode == REQ_ATOMIC);
    c.data = '0;
    case (r.opcode)
      REQ_READ: c.mask = r.size ? r.mask : (64'(r.mask[31:0]) << (r.addr[5] * 32));
      REQ_WRITE: begin
        if (r.size) begin
          c.mask = {r.bmask[1], r.bmask[0]};
          c.data = {r.data[1], r.data[0]};
        end else begin
          c.mask = 64'(r.bmask[0]) << (r.addr[5] * 32);
          c.data = 512'(r.data[0]) << (r.addr[5] * 256);
        end
      end
      default: begin
        sz = (r.atype == ATYPE_I64) ? 8 : (r.atype == ATYPE_I32 || r.atype == ATYPE_F32) ? 4 : 2;
        c.mask = ((64'd1 << sz) - 1) << r.addr[5:0];
        c.aop = r.aop;
        c.atype = r.atype;
        c.operand = r.data[0][63:0] & ((sz == 8) ? '1 : ((64'd1 << (sz * 8)) - 1));
        c.cmp = r.data[0][127:64] & ((sz == 8) ? '1 : ((64'd1 << (sz * 8)) - 1));
      end
    endcase
    return c;
  endfunction

  // AXI bursts
  function automatic axb_c make_burst(bit wr);
    axb_c b = new;
    int   beats;
    b.wr = wr;
    b.id = 8'($urandom_range(0, 3));
    case ($urandom_range(
        0, 9
    ))
      0, 1, 2, 3: b.len = 8'($urandom_range(0, 3));
      4, 5, 6, 7: b.len = 8'($urandom_range(4, 15));
      8: b.len = 8'($urandom_range(16, 63));
      default: b.len = 8'($urandom_range(64, 127));
    endcase
    beats = b.len + 1;
    b.addr = 48'h20_0000 + 48'($urandom_range(0, 7)) * 4096 +
        48'($urandom_range(0, 128 - beats)) * 32;
    b.size = 3'd5;
    b.burst = AXI_BURST_INCR;
    b.user = {1'($urandom), 3'(pick_part())};
    if ($urandom_range(0, 99) < pct_bad_burst) begin
      case ($urandom_range(
          0, 5
      ))
        0: b.burst = ($urandom_range(0, 1) == 0) ? AXI_BURST_FIXED : AXI_BURST_WRAP;
        1: b.size = 3'($urandom_range(0, 4));
        2: b.addr[4:0] = 5'($urandom_range(1, 31));
        3: begin
          b.len = 8'($urandom_range(8, 255));
          b.addr[11:0] = 12'(4096 - 32 * $urandom_range(1, b.len));
        end
        4: b.user[2:0] = 3'($urandom_range(NUM_PARTS, 7));
        default: b.size = 3'($urandom_range(6, 7));
      endcase
    end
    b.bad = axi_bad(b);
    for (int i = 0; i <= b.len; i++) begin
      b.wdata.push_back(
          {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
      case ($urandom_range(
          0, 5
      ))
        0: b.wstrb.push_back(32'd0);
        1, 2: b.wstrb.push_back($urandom);
        default: b.wstrb.push_back(32'hffff_ffff);
      endcase
    end
    return b;
  endfunction

  function automatic bit axi_bad(axb_c b);
    if (b.burst != AXI_BURST_INCR || b.size != 3'd5 || b.addr[4:0] != 0) return 1;
    if (int'(b.addr[11:0]) + (int'(b.len) + 1) * 32 > 4096) return 1;
    if (b.user[2:0] >= NUM_PARTS || !cfg_part_en[b.user[2:0]]) return 1;
    return 0;
  endfunction

  // Chunks of a burst: beats of one 64-byte half line go together
  function automatic void burst_chunks(axb_c b);
    chunk_c c = null;
    for (int i = 0; i <= b.len; i++) begin
      logic [47:0] a = b.addr + 48'(i * 32);
      if (c == null || a[47:6] != {c.line, c.half}) begin
        if (c != null && (!b.wr || c.mask != 0)) b.chunks.push_back(c);
        c = new;
        c.dut = AX;
        c.wr = b.wr;
        c.burst = b;
        c.line = a[47:7];
        c.half = a[6];
        c.part = b.user[2:0];
        c.scope = b.user[3];
        c.order = 2'd0;
        c.mask = '0;
        c.data = '0;
      end
      if (b.wr) begin
        c.mask[a[5]*32+:32]   = b.wstrb[i];
        c.data[a[5]*256+:256] = b.wdata[i];
      end else begin
        c.mask[a[5]*32+:32] = '1;
      end
      b.beat_chunk.push_back(b.chunks.size());
    end
    if (c != null && (!b.wr || c.mask != 0)) b.chunks.push_back(c);
  endfunction

  // Chunk at admission against the expected one
  task automatic check_chunk(int d, logic [OP_W-1:0] op);
    chunk_c c;
    logic [3:0] code = op[OP_CODE_LO+:OPC_W];
    logic [63:0] m = op[OP_MASK_LO+:64];
    logic [511:0] dat = op[OP_DATA_LO+:512];
    string who = (d == CP) ? "client" : "axi";
    checks++;
    if (d == CP) begin
      if (exp_cp_q.size() == 0) begin
        fail("client chunk admitted with none expected");
        return;
      end
      c = exp_cp_q.pop_front();
    end else if (code == OPC_WRITE) begin
      if (exp_aw_q.size() == 0) begin
        fail("AXI write chunk admitted with none expected");
        return;
      end
      c = exp_aw_q.pop_front();
    end else begin
      if (exp_ar_q.size() == 0) begin
        fail("AXI read chunk admitted with none expected");
        return;
      end
      c = exp_ar_q.pop_front();
    end
    if (code != (c.atomic ? OPC_ATOMIC : c.wr ? OPC_WRITE : OPC_READ))
      fail($sformatf("%s chunk opcode %0d", who, code));
    if (op[OP_LINE_LO+:LINE_W] != c.line || op[OP_HALF] != c.half)
      fail($sformatf(
           "%s chunk at line %h half %0d, expected %h %0d",
           who,
           op[OP_LINE_LO+:LINE_W],
           op[OP_HALF],
           c.line,
           c.half
           ));
    if (m != c.mask) fail($sformatf("%s chunk mask %h, expected %h", who, m, c.mask));
    if (op[OP_PART_LO+:3] != 3'(c.part) || op[OP_SCOPE] != c.scope || op[OP_ORDER_LO+:2] != c.order)
      fail($sformatf("%s chunk partition, scope or order wrong", who));
    if (op[OP_SRC_LO+:4] != 4'((d == CP) ? CP_SRC : AXI_SRC))
      fail($sformatf("%s chunk source", who));
    if (op[OP_HWR] || op[OP_HSEQ_LO+:HSEQ_W] != 0)
      fail($sformatf("%s chunk carries a sequence number", who));
    if (c.wr) begin
      for (int b = 0; b < 64; b++)
      if (m[b] && dat[b*8+:8] != c.data[b*8+:8]) begin
        fail($sformatf("%s chunk write data byte %0d", who, b));
        break;
      end
    end
    if (c.atomic) begin
      int o = c.creq.addr[5:0];
      int sz = (c.atype == ATYPE_I64) ? 8 : (c.atype == ATYPE_I32 || c.atype == ATYPE_F32) ? 4 : 2;
      logic [63:0] lane = dat[o*8+:64];
      logic [63:0] cmp = op[OP_CMP_LO+:64];
      logic [63:0] keep = (sz == 8) ? '1 : ((64'd1 << (sz * 8)) - 1);
      if (op[OP_AOP_LO+:4] != c.aop || op[OP_ATYPE_LO+:3] != c.atype)
        fail("atomic operation or type");
      if ((lane & keep) != c.operand)
        fail($sformatf("atomic operand %h, expected %h", lane & keep, c.operand));
      if ((cmp & keep) != c.cmp)
        fail($sformatf("atomic compare %h, expected %h", cmp & keep, c.cmp));
    end
    // AXI write chunks name their burst, so only reads hold a RID of their own
    c.rid = op[OP_RID_LO+:RID_W];
    if (d == CP || !c.wr) begin
      if (by_rid[d].exists(c.rid)) fail($sformatf("%s RID %0d used twice", who, c.rid));
      by_rid[d][c.rid] = c;
    end
    pend_q[d].push_back(c);
  endtask

  // Stand-in commit of one chunk
  task automatic commit(chunk_c c);
    bus_rsp_t r;
    logic [41:0] h = {c.line, c.half};
    r.dut = c.dut;
    r.rid = c.rid;
    r.data = '0;
    r.pois = '0;
    r.err = 0;
    r.ch = c;
    c.committed = 1;
    if (c.wr) begin
      mem_write(h, c.mask, c.data);
      r.err = ($urandom_range(0, 99) < pct_err);
      c.err = r.err;
      r.due = cyc + $urandom_range(1, 4);
      cm_q.push_back(r);
      return;
    end
    c.snap = mem_get(h);
    c.pois = '0;
    for (int w = 0; w < 8; w++) if ($urandom_range(0, 99) < pct_poison_word) c.pois[w] = 1'b1;
    if (c.atomic && $urandom_range(0, 1) == 0) begin
      c.err = 1;
      r.err = 1;
      r.due = cyc + $urandom_range(1, 4);
      cm_q.push_back(r);
      return;
    end
    if (c.dut == CP && !c.atomic && $urandom_range(0, 99) < pct_err / 2) begin
      c.err = 1;
      r.err = 1;
      r.due = cyc + $urandom_range(1, 4);
      cm_q.push_back(r);
      return;
    end
    if (!c.atomic && $urandom_range(0, 99) < pct_miss) begin
      fill_t f;
      f.due = cyc + $urandom_range(5, 60);
      f.ch  = c;
      c.err = ($urandom_range(0, 99) < pct_err);
      fill_q.push_back(f);
      if (c.dut == CP) rel_cmt[CP] <= 1'b1;
      return;
    end
    r.data = c.snap;
    r.pois = c.pois;
    r.due  = cyc + $urandom_range(2, 4);
    da_q.push_back(r);
  endtask

  function automatic int first_due(ref bus_rsp_t q[$]);
    foreach (q[i]) if (q[i].due <= cyc) return i;
    return -1;
  endfunction

  // Stand-in slice: admission, issue, commit, fills and responses
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int d = 0; d < 2; d++) begin
        rsv_iss[d]  <= 1'b0;
        rsv_mshr[d] <= 1'b0;
        rel_cmt[d]  <= 1'b0;
        admit_en[d] <= 1'b0;
        load_ok[d]  <= '0;
      end
      da_valid <= 1'b0;
      ms_valid <= 1'b0;
      cm_valid <= 1'b0;
    end else begin
      int avail[2];
      bit iss  [2];
      rel_cmt[CP] <= 1'b0;
      rel_cmt[AX] <= 1'b0;
      for (int d = 0; d < 2; d++) begin
        if (chk_admit[d]) check_chunk(d, chk_op[d]);
        avail[d] = (d == CP) ? int'(rsp_credit[d]) - rsv_iss[d] - rsv_mshr[d] : 1000;
        iss[d]   = (pend_q[d].size() > 0) && avail[d] >= 1 && $urandom_range(0, 3) != 0;
        rsv_iss[d] <= iss[d];
        if (iss[d]) begin
          automatic chunk_c c = pend_q[d].pop_front();
          c.due = cyc + $urandom_range(2, 8);
          fly_q.push_back(c);
        end
        admit_en[d] <= ($urandom_range(0, 99) < pct_admit);
        for (int p = 0; p < MAX_PARTS; p++) load_ok[d][p] <= ($urandom_range(0, 99) < pct_load_ok);
      end

      // One commit per cycle
      foreach (fly_q[i]) begin
        if (fly_q[i].due <= cyc) begin
          automatic chunk_c c = fly_q[i];
          fly_q.delete(i);
          if ($urandom_range(0, 99) < pct_sendback) begin
            if (c.dut == CP) rel_cmt[CP] <= 1'b1;
            pend_q[c.dut].push_back(c);
          end else begin
            commit(c);
          end
          break;
        end
      end

      // Fills take a fresh reservation at the port
      rsv_mshr[CP] <= 1'b0;
      rsv_mshr[AX] <= 1'b0;
      foreach (fill_q[i]) begin
        if (fill_q[i].due <= cyc) begin
          automatic chunk_c c = fill_q[i].ch;
          if (c.dut == CP && avail[CP] - iss[CP] < 1) continue;
          begin
            bus_rsp_t r;
            r.dut  = c.dut;
            r.rid  = c.rid;
            r.data = c.snap;
            r.pois = c.pois;
            r.err  = c.err;
            r.ch   = c;
            // The MSHR file may answer in the cycle it takes the credit
            if ($urandom_range(0, 1) == 0) begin
              r.due = cyc;
              ms_q.push_front(r);
            end else begin
              r.due = cyc + $urandom_range(2, 3);
              ms_q.push_back(r);
            end
            rsv_mshr[c.dut] <= 1'b1;
            fill_q.delete(i);
          end
          break;
        end
      end

      // Internal response buses, at most one response each
      begin
        int i;
        i = first_due(da_q);
        da_valid <= (i >= 0);
        if (i >= 0) begin
          drive_da(da_q[i]);
          da_q.delete(i);
        end
        i = first_due(ms_q);
        ms_valid <= (i >= 0);
        if (i >= 0) begin
          drive_ms(ms_q[i]);
          ms_q.delete(i);
        end
        i = first_due(cm_q);
        cm_valid <= (i >= 0);
        if (i >= 0) begin
          drive_cm(cm_q[i]);
          cm_q.delete(i);
        end
      end
    end
  end

  task automatic drive_da(bus_rsp_t r);
    da_src <= 4'((r.dut == CP) ? CP_SRC : AXI_SRC);
    da_rid <= 7'(r.rid);
    da_data <= r.data;
    da_poison <= r.pois;
  endtask

  task automatic drive_ms(bus_rsp_t r);
    ms_src <= 4'((r.dut == CP) ? CP_SRC : AXI_SRC);
    ms_rid <= 7'(r.rid);
    ms_data <= r.data;
    ms_poison <= r.pois;
    ms_err <= r.err;
  endtask

  // A write acknowledgement counts from the cycle it is on the bus
  task automatic drive_cm(bus_rsp_t r);
    cm_src <= 4'((r.dut == CP) ? CP_SRC : AXI_SRC);
    cm_rid <= 7'(r.rid);
    cm_err <= r.err;
    r.ch.acked = 1;
  endtask

  // Client responses handed to the port and finished, for the response budget
  int cp_given = 0;
  int cp_finished = 0;

  // Client driver
  creq_c c_cur;
  int c_beat;
  logic expect_chk_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      c_req_valid  <= 1'b0;
      expect_chk_q <= 1'b0;
      c_cur  = null;
      c_beat = 0;
    end else begin
      if (expect_chk_q && !chk_valid[CP]) fail("no chunk in the cycle after the request handshake");
      expect_chk_q <= 1'b0;
      if (c_req_valid && c_req_ready[c_req_part]) begin
        if (c_beat == 0) begin
          automatic int key = {c_cur.cid, c_cur.tag};
          cp_out[key] = c_cur;
          if (c_cur.malformed) begin
            cp_given++;
            err_expected++;
          end else begin
            c_cur.ch = client_chunk(c_cur);
            exp_cp_q.push_back(c_cur.ch);
          end
        end
        if (!c_cur.malformed && (c_beat == 1 || c_cur.opcode != REQ_WRITE || !c_cur.size))
          expect_chk_q <= 1'b1;
        if (c_cur.opcode == REQ_WRITE && c_cur.size && c_beat == 0) begin
          c_beat = 1;
          c_req_data   <= c_cur.data[1];
          c_req_mask   <= {32'd0, c_cur.bmask[1]};
          c_req_last   <= 1'b1;
          c_req_opcode <= 4'($urandom);
          c_req_addr   <= {$urandom, $urandom};
        end else begin
          c_cur  = null;
          c_beat = 0;
          c_req_valid <= 1'b0;
        end
      end
      if (c_cur == null && cp_todo.size() > 0 && cp_out.size() < 200 && $urandom_range(
              0, idle_gap
          ) == 0) begin
        c_cur = cp_todo[0];
        if (!cp_out.exists({c_cur.cid, c_cur.tag})) begin
          void'(cp_todo.pop_front());
          c_beat = 0;
          c_req_valid <= 1'b1;
          c_req_opcode <= c_cur.opcode;
          c_req_size <= c_cur.size;
          c_req_addr <= c_cur.addr;
          c_req_mask <= (c_cur.opcode == REQ_WRITE) ? {32'd0, c_cur.bmask[0]} : c_cur.mask;
          c_req_data <= c_cur.data[0];
          c_req_last <= !(c_cur.opcode == REQ_WRITE && c_cur.size);
          c_req_part <= 3'(c_cur.part);
          c_req_scope <= c_cur.scope;
          c_req_order <= c_cur.order;
          c_req_cid <= c_cur.cid;
          c_req_tag <= c_cur.tag;
          c_req_aop <= c_cur.aop;
          c_req_atype <= c_cur.atype;
        end else begin
          c_cur = null;
        end
      end
    end
  end

  // Budget: a response in the cycle after it reaches an idle port

  always @(posedge clk) begin
    if (!rst_n) begin
      expect_rsp = 0;
      cp_given = 0;
      cp_finished = 0;
    end else begin
      int arrivals;
      if (expect_rsp && !c_rsp_valid) fail("no response in the cycle after an idle arrival");
      arrivals = ((da_valid && da_src == CP_SRC) ? 1 : 0) + ((ms_valid && ms_src == CP_SRC) ? 1 : 0) +
          ((cm_valid && cm_src == CP_SRC) ? 1 : 0);
      expect_rsp = arrivals > 0 && !c_rsp_valid && cp_given == cp_finished;
      if (expect_rsp) idle_hits++;
      cp_given += arrivals;
      if (c_rsp_valid && c_rsp_ready && c_rsp_last) cp_finished++;
    end
  end

  // Client response monitor
  logic [255:0] c_beats[$];
  logic [  1:0] c_stat [$];
  logic [  3:0] c_pois [$];

  always @(posedge clk) begin
    if (!rst_n) begin
      c_rsp_ready <= 1'b0;
      c_beats.delete();
      c_stat.delete();
      c_pois.delete();
    end else begin
      if ($isunknown(c_rsp_valid)) fail("client response valid unknown");
      if (c_rsp_valid && c_rsp_ready) begin
        c_beats.push_back(c_rsp_data);
        c_stat.push_back(c_rsp_status);
        c_pois.push_back(c_rsp_poison);
        if (c_rsp_last) begin
          check_client_rsp();
          c_beats.delete();
          c_stat.delete();
          c_pois.delete();
          cp_done++;
          last_progress = cyc;
        end
      end
      c_rsp_ready <= in_stall(0) ? 1'b0 : ($urandom_range(0, 99) < pct_rsp_ready);
    end
  end

  function automatic bit in_stall(int salt);
    if (stall_period == 0) return 0;
    return ((cyc + salt * stall_period / 3) / stall_period) % 3 == 1;
  endfunction

  task automatic check_client_rsp();
    int key = {c_rsp_cid, c_rsp_tag};
    creq_c r;
    chunk_c c;
    int nb;
    checks++;
    if (!cp_out.exists(key)) begin
      fail($sformatf("client response for unknown cid %h tag %h", c_rsp_cid, c_rsp_tag));
      return;
    end
    r = cp_out[key];
    cp_out.delete(key);
    if (c_rsp_opcode != r.opcode || c_rsp_order != r.order) fail("client response opcode or order");
    if (r.malformed) begin
      malformed_seen++;
      if (c_beats.size() != 1 || c_stat[0] != RSP_ERR || c_beats[0] != 0)
        fail("malformed request not answered by one empty ERR beat");
      return;
    end
    c = r.ch;
    by_rid[CP].delete(c.rid);
    if (!c.committed) begin
      fail("client response before commit");
      return;
    end
    if (c.err) begin
      if (c_beats.size() != 1 || c_stat[0] != RSP_ERR || c_beats[0] != 0 || c_pois[0] != 0)
        fail("error not answered by one empty ERR beat");
      return;
    end
    if (r.opcode == REQ_WRITE) begin
      if (c_beats.size() != 1 || c_stat[0] != RSP_OK || c_beats[0] != 0 || c_pois[0] != 0)
        fail("write not acknowledged by one empty OK beat");
      return;
    end
    if (r.opcode == REQ_ATOMIC) begin
      int o = r.addr[5:0];
      int sz = (r.atype == ATYPE_I64) ? 8 : (r.atype == ATYPE_I32 || r.atype == ATYPE_F32) ? 4 : 2;
      logic [255:0] want = '0;
      bit p = c.pois[o/8];
      for (int b = 0; b < sz; b++) want[b*8+:8] = c.snap[(o+b)*8+:8];
      if (c_beats.size() != 1) fail("atomic answered with more than one beat");
      if (c_beats[0] != want)
        fail($sformatf("atomic old value %h, expected %h", c_beats[0][63:0], want[63:0]));
      if (c_pois[0] != {3'd0, p} || c_stat[0] != (p ? RSP_POISON : RSP_OK))
        fail("atomic poison or status");
      return;
    end
    nb = r.size ? 2 : 1;
    if (c_beats.size() != nb) begin
      fail($sformatf("read answered with %0d beats, expected %0d", c_beats.size(), nb));
      return;
    end
    for (int i = 0; i < nb; i++) begin
      int lane = r.size ? i : r.addr[5];
      logic [31:0] m = c.mask[lane*32+:32];
      logic [3:0] p = c.pois[lane*4+:4];
      for (int b = 0; b < 32; b++)
      if (m[b] && c_beats[i][b*8+:8] != c.snap[(lane*32+b)*8+:8]) begin
        fail($sformatf(
             "read beat %0d byte %0d: %h, expected %h",
             i,
             b,
             c_beats[i][b*8+:8],
             c.snap[(lane*32+b)*8+:8]
             ));
        break;
      end
      if (c_pois[i] != p) fail($sformatf("read beat %0d poison %b, expected %b", i, c_pois[i], p));
      if (c_stat[i] != ((p != 0) ? RSP_POISON : RSP_OK))
        fail($sformatf("read beat %0d status %0d", i, c_stat[i]));
    end
  endtask

  // Corners the stall tests must reach
  int seen_credit_zero = 0;
  int seen_rids_out = 0;
  int seen_rob_full = 0;
  int seen_burst_table_full = 0;

  always @(posedge clk) begin
    if (rst_n && init_done) begin
      if (rsp_credit[CP] == 0) seen_credit_zero++;
      if (!u_cp.rid_avail) seen_rids_out++;
      if (u_axi.u_rd.rob_full) seen_rob_full++;
      if (u_axi.u_wr.bt_full) seen_burst_table_full++;
    end
  end

  // Malformed events
  always @(posedge clk) begin
    if (rst_n) begin
      if (err_valid[CP]) err_events++;
      if (err_valid[AX]) err_events++;
    end
  end

  // AXI read address and write address
  axb_c ar_cur;
  axb_c aw_cur;

  always @(posedge clk) begin
    if (!rst_n) begin
      arvalid <= 1'b0;
      awvalid <= 1'b0;
      ar_cur = null;
      aw_cur = null;
    end else begin
      if (arvalid && arready) begin
        r_exp[ar_cur.id].push_back(ar_cur);
        if (ar_cur.bad) err_expected++;
        else foreach (ar_cur.chunks[i]) exp_ar_q.push_back(ar_cur.chunks[i]);
        ar_cur = null;
        arvalid <= 1'b0;
      end
      if (awvalid && awready) begin
        b_exp[aw_cur.id].push_back(aw_cur);
        if (aw_cur.bad) err_expected++;
        else foreach (aw_cur.chunks[i]) exp_aw_q.push_back(aw_cur.chunks[i]);
        w_q.push_back(aw_cur);
        aw_cur = null;
        awvalid <= 1'b0;
      end
      if (ar_cur == null && ar_todo.size() > 0 && $urandom_range(0, idle_gap) == 0) begin
        ar_cur = ar_todo.pop_front();
        ar_cur.bad = axi_bad(ar_cur);
        burst_chunks(ar_cur);
        arvalid <= 1'b1;
        arid <= ar_cur.id;
        araddr <= ar_cur.addr;
        arlen <= ar_cur.len;
        arsize <= ar_cur.size;
        arburst <= ar_cur.burst;
        aruser <= ar_cur.user;
      end
      if (aw_cur == null && aw_todo.size() > 0 && $urandom_range(0, idle_gap) == 0) begin
        aw_cur = aw_todo.pop_front();
        aw_cur.bad = axi_bad(aw_cur);
        burst_chunks(aw_cur);
        awvalid <= 1'b1;
        awid <= aw_cur.id;
        awaddr <= aw_cur.addr;
        awlen <= aw_cur.len;
        awsize <= aw_cur.size;
        awburst <= aw_cur.burst;
        awuser <= aw_cur.user;
      end
    end
  end

  // AXI write data, in AW order
  int w_beat;

  always @(posedge clk) begin
    if (!rst_n) begin
      wvalid <= 1'b0;
      w_beat = 0;
      w_q.delete();
    end else begin
      if (wvalid && wready) begin
        w_beat++;
        if (w_beat > w_q[0].len) begin
          void'(w_q.pop_front());
          w_beat = 0;
        end
      end
      if (w_q.size() > 0 && $urandom_range(0, 3) != 0) begin
        wvalid <= 1'b1;
        wdata  <= w_q[0].wdata[w_beat];
        wstrb  <= w_q[0].wstrb[w_beat];
        wlast  <= (w_beat == w_q[0].len);
      end else if (!(wvalid && !wready)) begin
        wvalid <= 1'b0;
      end
    end
  end

  // AXI read data and write responses
  always @(posedge clk) begin
    if (!rst_n) begin
      rready <= 1'b0;
      bready <= 1'b0;
    end else begin
      if ($isunknown(rvalid) || $isunknown(bvalid)) fail("AXI valid unknown");
      if (rvalid && rready) check_r();
      if (bvalid && bready) check_b();
      rready <= in_stall(1) ? 1'b0 : ($urandom_range(0, 99) < pct_rready);
      bready <= in_stall(2) ? 1'b0 : ($urandom_range(0, 99) < pct_bready);
    end
  end

  task automatic check_r();
    axb_c b;
    logic [47:0] a;
    bit want_err;
    checks++;
    if (r_exp[rid].size() == 0) begin
      fail($sformatf("R beat for ID %0d with no read outstanding", rid));
      return;
    end
    b = r_exp[rid][0];
    a = b.addr + 48'(b.beats_seen * 32);
    if (rlast != (b.beats_seen == b.len))
      fail($sformatf("RLAST %0d on beat %0d of %0d", rlast, b.beats_seen, b.len + 1));
    if (b.bad) begin
      if (rresp != AXI_RESP_SLVERR) fail("unsupported read burst not answered SLVERR");
    end else begin
      chunk_c c = b.chunks[b.beat_chunk[b.beats_seen]];
      logic [3:0] p;
      if (!c.committed) begin
        fail("R beat before its chunk committed");
      end else begin
        p = c.pois[a[5]*4+:4];
        want_err = c.err || (p != 0);
        if (rresp != (want_err ? AXI_RESP_SLVERR : AXI_RESP_OKAY))
          fail($sformatf("RRESP %0d, expected %0d (beat %0d)", rresp, want_err ? 2 : 0, b.beats_seen
               ));
        if (!want_err && rdata != c.snap[a[5]*256+:256])
          fail($sformatf("R data of beat %0d at %h", b.beats_seen, a));
        if (b.beats_seen == b.len || b.beat_chunk[b.beats_seen+1] != b.beat_chunk[b.beats_seen])
          by_rid[AX].delete(c.rid);
      end
    end
    b.beats_seen++;
    if (rlast) begin
      void'(r_exp[rid].pop_front());
      ax_done++;
      last_progress = cyc;
    end
  endtask

  task automatic check_b();
    axb_c b;
    bit   any_err = 0;
    checks++;
    if (b_exp[bid].size() == 0) begin
      fail($sformatf("B for ID %0d with no write outstanding", bid));
      return;
    end
    b = b_exp[bid].pop_front();
    foreach (b.chunks[i]) begin
      if (!b.bad && !b.chunks[i].acked) fail($sformatf("B before chunk %0d was acknowledged", i));
      any_err |= b.chunks[i].err;
    end
    if (bresp != ((b.bad || any_err) ? AXI_RESP_SLVERR : AXI_RESP_OKAY))
      fail($sformatf("BRESP %0d", bresp));
    ax_done++;
    last_progress = cyc;
  endtask

  // Reset of the slice stand-in and every bench model with the ports
  task automatic clear_models();
    exp_cp_q.delete();
    exp_ar_q.delete();
    exp_aw_q.delete();
    pend_q[0].delete();
    pend_q[1].delete();
    fly_q.delete();
    fill_q.delete();
    da_q.delete();
    ms_q.delete();
    cm_q.delete();
    cp_out.delete();
    r_exp.delete();
    b_exp.delete();
    by_rid[0].delete();
    by_rid[1].delete();
  endtask

  task automatic do_reset(int walk);
    rst_n <= 1'b0;
    init_done <= 1'b0;
    repeat (2) @(posedge clk);
    clear_models();
    repeat (3) begin
      @(posedge clk);
      if (c_req_ready != 0 || awready || arready || wready) fail("ready while in reset");
    end
    rst_n <= 1'b1;
    repeat (walk) begin
      @(posedge clk);
      if (c_req_ready != 0 || awready || arready || wready) fail("ready before init_done");
    end
    init_done <= 1'b1;
  endtask

  always @(posedge clk) cyc <= cyc + 1;

  task automatic set_knobs();
    n_client = 0;
    n_axi = 0;
    pct_load_ok = 100;
    pct_admit = 100;
    pct_rsp_ready = 100;
    pct_rready = 100;
    pct_bready = 100;
    pct_sendback = 0;
    pct_miss = 0;
    pct_poison_word = 0;
    pct_err = 0;
    pct_malformed = 0;
    pct_bad_burst = 0;
    stall_period = 0;
    idle_gap = 0;
    cfg_part_en = 8'hff;
    case (test_name)
      "client_basic": n_client = 600;
      "client_random": begin
        n_client = 3000;
        pct_load_ok = 70;
        pct_admit = 70;
        pct_rsp_ready = 70;
        pct_sendback = 10;
        pct_miss = 30;
        pct_poison_word = 3;
        pct_err = 5;
        pct_malformed = 12;
        cfg_part_en = 8'b1101_1011;
      end
      "client_stall": begin
        n_client = 2000;
        pct_miss = 40;
        pct_sendback = 5;
        stall_period = 900;
        pct_malformed = 5;
      end
      "latency": begin
        n_client = 300;
        idle_gap = 40;
        pct_miss = 30;
        pct_malformed = 10;
      end
      "axi_basic": n_axi = 200;
      "axi_random": begin
        n_axi = 600;
        pct_load_ok = 70;
        pct_admit = 70;
        pct_rready = 70;
        pct_bready = 70;
        pct_sendback = 10;
        pct_miss = 30;
        pct_poison_word = 3;
        pct_err = 5;
        pct_bad_burst = 15;
        cfg_part_en = 8'b1110_1111;
      end
      "axi_stall": begin
        n_axi = 600;
        pct_miss = 50;
        stall_period = 1800;
      end
      "mixed_reset": begin
        n_client = 2500;
        n_axi = 400;
        pct_load_ok = 80;
        pct_admit = 80;
        pct_rsp_ready = 80;
        pct_rready = 80;
        pct_bready = 80;
        pct_sendback = 5;
        pct_miss = 30;
        pct_err = 3;
        pct_malformed = 5;
        pct_bad_burst = 5;
        reset_at.push_back(2000);
        reset_at.push_back(4500);
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
  endtask

  task automatic queue_traffic();
    for (int i = 0; i < n_client; i++) begin
      creq_c r = make_client();
      r.cid = 8'($urandom);
      r.tag = 8'(i);
      cp_todo.push_back(r);
    end
    for (int i = 0; i < n_axi; i++) begin
      if ($urandom_range(0, 1)) ar_todo.push_back(make_burst(0));
      else aw_todo.push_back(make_burst(1));
    end
  endtask

  function automatic bit all_done();
    return cp_todo.size() == 0 && ar_todo.size() == 0 && aw_todo.size() == 0 && c_cur == null &&
        ar_cur == null && aw_cur == null && cp_out.size() == 0 && w_q.size() == 0 &&
        exp_cp_q.size() == 0 && exp_ar_q.size() == 0 && exp_aw_q.size() == 0 &&
        r_exp_empty() && b_exp_empty();
  endfunction

  function automatic bit r_exp_empty();
    foreach (r_exp[i]) if (r_exp[i].size() != 0) return 0;
    return 1;
  endfunction

  function automatic bit b_exp_empty();
    foreach (b_exp[i]) if (b_exp[i].size() != 0) return 0;
    return 1;
  endfunction

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "client_basic";
    set_knobs();
    queue_traffic();
    do_reset(20);
    while (!all_done()) begin
      @(posedge clk);
      if (reset_at.size() > 0 && cyc >= reset_at[0]) begin
        void'(reset_at.pop_front());
        $display("reset at cycle %0d", cyc);
        do_reset(5);
      end
      if (cyc - last_progress > 20000)
        $fatal(1, "no progress for 20000 cycles in test %s", test_name);
      if (cyc > WATCHDOG) $fatal(1, "watchdog: test %s still running", test_name);
    end
    repeat (20) @(posedge clk);
    if (test_name == "latency" && idle_hits < 50)
      fail($sformatf("only %0d idle arrivals seen", idle_hits));
    if (test_name == "client_stall" && (seen_credit_zero == 0 || seen_rids_out == 0))
      fail("stall did not use up the response credit and the RIDs");
    if (test_name == "axi_stall" && (seen_rob_full == 0 || seen_burst_table_full == 0))
      fail("stall did not fill the reorder buffer and the burst table");
    if (reset_at.size() == 0 && err_events != err_expected && test_name != "mixed_reset")
      fail($sformatf("%0d error events, expected %0d", err_events, err_expected));
    if (errors != 0) $fatal(1, "test %s failed with %0d errors", test_name, errors);
    $display(
        "PASS %s: %0d cycles, %0d checks, %0d client and %0d AXI responses, %0d malformed, %0d idle arrivals",
        test_name, cyc, checks, cp_done, ax_done, malformed_seen, idle_hits);
    $finish;
  end

endmodule
