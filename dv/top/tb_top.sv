// Top-level testbench of the slice

module tb_top;
  import dsy_tb_pkg::*;

  parameter CAPACITY_KIB = 1024;
  parameter NUM_WAYS = 16;
  parameter NUM_PORTS = 8;
  parameter NUM_MSHRS = 128;
  parameter NUM_PARTS = 8;

  localparam P = NUM_PORTS;
  localparam SETS = (CAPACITY_KIB * 1024) / (128 * NUM_WAYS);

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1 clk = ~clk;

  // Client ports
  logic [P-1:0] cp_req_valid;
  logic [P*8-1:0] cp_req_ready;
  logic [P*4-1:0] cp_req_opcode;
  logic [P-1:0] cp_req_size;
  logic [P*48-1:0] cp_req_addr;
  logic [P*64-1:0] cp_req_mask;
  logic [P*256-1:0] cp_req_data;
  logic [P-1:0] cp_req_last;
  logic [P*3-1:0] cp_req_part;
  logic [P-1:0] cp_req_scope;
  logic [P*2-1:0] cp_req_order;
  logic [P*8-1:0] cp_req_cid;
  logic [P*8-1:0] cp_req_tag;
  logic [P*4-1:0] cp_req_aop;
  logic [P*3-1:0] cp_req_atype;
  logic [P-1:0] cp_rsp_valid;
  logic [P-1:0] cp_rsp_ready;
  logic [P*256-1:0] cp_rsp_data;
  logic [P*2-1:0] cp_rsp_status;
  logic [P*4-1:0] cp_rsp_poison;
  logic [P-1:0] cp_rsp_last;
  logic [P*4-1:0] cp_rsp_opcode;
  logic [P*8-1:0] cp_rsp_cid;
  logic [P*8-1:0] cp_rsp_tag;
  logic [P*2-1:0] cp_rsp_order;

  // AXI slaves, index 0 copy engine and 1 host I/O
  logic awvalid[2], awready[2], wvalid[2], wready[2], wlast[2], bvalid[2], bready[2];
  logic arvalid[2], arready[2], rvalid[2], rready[2], rlast[2];
  logic [7:0] awid[2], awlen[2], bid[2], arid[2], arlen[2], rid[2];
  logic [47:0] awaddr[2], araddr[2];
  logic [2:0] awsize[2], arsize[2];
  logic [1:0] awburst[2], arburst[2], bresp[2], rresp[2];
  logic [3:0] awuser[2], aruser[2];
  logic [255:0] wdata[2], rdata[2];
  logic [31:0] wstrb[2];

  // Memory
  logic m_awvalid, m_awready, m_wvalid, m_wready, m_wlast, m_bvalid, m_bready;
  logic m_arvalid, m_arready, m_rvalid, m_rready, m_rlast;
  logic [7:0] m_awid, m_awlen, m_bid, m_arid, m_arlen, m_rid, m_wuser, m_ruser;
  logic [47:0] m_awaddr, m_araddr;
  logic [2:0] m_awsize, m_arsize;
  logic [1:0] m_awburst, m_arburst, m_bresp, m_rresp;
  logic [511:0] m_wdata, m_rdata;
  logic [63:0] m_wstrb;

  // Host ownership
  logic ho_req_valid, ho_req_ready, ho_req_op, ho_wb_valid, ho_wb_ready, ho_wb_last;
  logic ho_rcl_valid, ho_rcl_ready, ho_rcl_op, ho_gnt_valid, ho_gnt_ready, ho_gnt_last;
  logic [47:0] ho_req_addr, ho_wb_addr, ho_rcl_addr, ho_gnt_addr;
  logic [7:0] ho_req_txn, ho_wb_txn, ho_gnt_txn;
  logic [2:0] ho_wb_op;
  logic [1:0] ho_gnt_op;
  logic [511:0] ho_wb_data, ho_gnt_data;
  logic [7:0] ho_wb_poison, ho_gnt_poison;

  // APB
  logic apb_psel = 1'b0;
  logic apb_penable = 1'b0;
  logic apb_pwrite = 1'b0;
  logic [11:0] apb_paddr = '0;
  logic [31:0] apb_pwdata = '0;
  logic [31:0] apb_prdata;
  logic apb_pready, apb_pslverr, irq;

  dsy_l2_slice #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS),
      .NUM_PARTS(NUM_PARTS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cp_req_valid(cp_req_valid),
      .cp_req_ready(cp_req_ready),
      .cp_req_opcode(cp_req_opcode),
      .cp_req_size(cp_req_size),
      .cp_req_addr(cp_req_addr),
      .cp_req_mask(cp_req_mask),
      .cp_req_data(cp_req_data),
      .cp_req_last(cp_req_last),
      .cp_req_part(cp_req_part),
      .cp_req_scope(cp_req_scope),
      .cp_req_order(cp_req_order),
      .cp_req_cid(cp_req_cid),
      .cp_req_tag(cp_req_tag),
      .cp_req_aop(cp_req_aop),
      .cp_req_atype(cp_req_atype),
      .cp_rsp_valid(cp_rsp_valid),
      .cp_rsp_ready(cp_rsp_ready),
      .cp_rsp_data(cp_rsp_data),
      .cp_rsp_status(cp_rsp_status),
      .cp_rsp_poison(cp_rsp_poison),
      .cp_rsp_last(cp_rsp_last),
      .cp_rsp_opcode(cp_rsp_opcode),
      .cp_rsp_cid(cp_rsp_cid),
      .cp_rsp_tag(cp_rsp_tag),
      .cp_rsp_order(cp_rsp_order),
      .ce_awvalid(awvalid[0]),
      .ce_awready(awready[0]),
      .ce_awid(awid[0]),
      .ce_awaddr(awaddr[0]),
      .ce_awlen(awlen[0]),
      .ce_awsize(awsize[0]),
      .ce_awburst(awburst[0]),
      .ce_awuser(awuser[0]),
      .ce_wvalid(wvalid[0]),
      .ce_wready(wready[0]),
      .ce_wdata(wdata[0]),
      .ce_wstrb(wstrb[0]),
      .ce_wlast(wlast[0]),
      .ce_bvalid(bvalid[0]),
      .ce_bready(bready[0]),
      .ce_bid(bid[0]),
      .ce_bresp(bresp[0]),
      .ce_arvalid(arvalid[0]),
      .ce_arready(arready[0]),
      .ce_arid(arid[0]),
      .ce_araddr(araddr[0]),
      .ce_arlen(arlen[0]),
      .ce_arsize(arsize[0]),
      .ce_arburst(arburst[0]),
      .ce_aruser(aruser[0]),
      .ce_rvalid(rvalid[0]),
      .ce_rready(rready[0]),
      .ce_rid(rid[0]),
      .ce_rdata(rdata[0]),
      .ce_rresp(rresp[0]),
      .ce_rlast(rlast[0]),
      .hio_awvalid(awvalid[1]),
      .hio_awready(awready[1]),
      .hio_awid(awid[1]),
      .hio_awaddr(awaddr[1]),
      .hio_awlen(awlen[1]),
      .hio_awsize(awsize[1]),
      .hio_awburst(awburst[1]),
      .hio_awuser(awuser[1]),
      .hio_wvalid(wvalid[1]),
      .hio_wready(wready[1]),
      .hio_wdata(wdata[1]),
      .hio_wstrb(wstrb[1]),
      .hio_wlast(wlast[1]),
      .hio_bvalid(bvalid[1]),
      .hio_bready(bready[1]),
      .hio_bid(bid[1]),
      .hio_bresp(bresp[1]),
      .hio_arvalid(arvalid[1]),
      .hio_arready(arready[1]),
      .hio_arid(arid[1]),
      .hio_araddr(araddr[1]),
      .hio_arlen(arlen[1]),
      .hio_arsize(arsize[1]),
      .hio_arburst(arburst[1]),
      .hio_aruser(aruser[1]),
      .hio_rvalid(rvalid[1]),
      .hio_rready(rready[1]),
      .hio_rid(rid[1]),
      .hio_rdata(rdata[1]),
      .hio_rresp(rresp[1]),
      .hio_rlast(rlast[1]),
      .m_awvalid(m_awvalid),
      .m_awready(m_awready),
      .m_awid(m_awid),
      .m_awaddr(m_awaddr),
      .m_awlen(m_awlen),
      .m_awsize(m_awsize),
      .m_awburst(m_awburst),
      .m_wvalid(m_wvalid),
      .m_wready(m_wready),
      .m_wdata(m_wdata),
      .m_wstrb(m_wstrb),
      .m_wuser(m_wuser),
      .m_wlast(m_wlast),
      .m_bvalid(m_bvalid),
      .m_bready(m_bready),
      .m_bid(m_bid),
      .m_bresp(m_bresp),
      .m_arvalid(m_arvalid),
      .m_arready(m_arready),
      .m_arid(m_arid),
      .m_araddr(m_araddr),
      .m_arlen(m_arlen),
      .m_arsize(m_arsize),
      .m_arburst(m_arburst),
      .m_rvalid(m_rvalid),
      .m_rready(m_rready),
      .m_rid(m_rid),
      .m_rdata(m_rdata),
      .m_rresp(m_rresp),
      .m_ruser(m_ruser),
      .m_rlast(m_rlast),
      .ho_req_valid(ho_req_valid),
      .ho_req_ready(ho_req_ready),
      .ho_req_op(ho_req_op),
      .ho_req_addr(ho_req_addr),
      .ho_req_txn(ho_req_txn),
      .ho_wb_valid(ho_wb_valid),
      .ho_wb_ready(ho_wb_ready),
      .ho_wb_op(ho_wb_op),
      .ho_wb_addr(ho_wb_addr),
      .ho_wb_txn(ho_wb_txn),
      .ho_wb_data(ho_wb_data),
      .ho_wb_poison(ho_wb_poison),
      .ho_wb_last(ho_wb_last),
      .ho_rcl_valid(ho_rcl_valid),
      .ho_rcl_ready(ho_rcl_ready),
      .ho_rcl_op(ho_rcl_op),
      .ho_rcl_addr(ho_rcl_addr),
      .ho_gnt_valid(ho_gnt_valid),
      .ho_gnt_ready(ho_gnt_ready),
      .ho_gnt_op(ho_gnt_op),
      .ho_gnt_addr(ho_gnt_addr),
      .ho_gnt_txn(ho_gnt_txn),
      .ho_gnt_data(ho_gnt_data),
      .ho_gnt_poison(ho_gnt_poison),
      .ho_gnt_last(ho_gnt_last),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .irq(irq)
  );

  // Client bus-functional models
  for (genvar i = 0; i < P; i++) begin : g_cp
    dsy_client_bfm #(
        .PORT(i)
    ) u_bfm (
        .clk(clk),
        .rst_n(rst_n),
        .req_valid(cp_req_valid[i]),
        .req_ready(cp_req_ready[i*8+:8]),
        .req_opcode(cp_req_opcode[i*4+:4]),
        .req_size(cp_req_size[i]),
        .req_addr(cp_req_addr[i*48+:48]),
        .req_mask(cp_req_mask[i*64+:64]),
        .req_data(cp_req_data[i*256+:256]),
        .req_last(cp_req_last[i]),
        .req_part(cp_req_part[i*3+:3]),
        .req_scope(cp_req_scope[i]),
        .req_order(cp_req_order[i*2+:2]),
        .req_cid(cp_req_cid[i*8+:8]),
        .req_tag(cp_req_tag[i*8+:8]),
        .req_aop(cp_req_aop[i*4+:4]),
        .req_atype(cp_req_atype[i*3+:3]),
        .rsp_valid(cp_rsp_valid[i]),
        .rsp_ready(cp_rsp_ready[i]),
        .rsp_data(cp_rsp_data[i*256+:256]),
        .rsp_status(cp_rsp_status[i*2+:2]),
        .rsp_poison(cp_rsp_poison[i*4+:4]),
        .rsp_last(cp_rsp_last[i]),
        .rsp_opcode(cp_rsp_opcode[i*4+:4]),
        .rsp_cid(cp_rsp_cid[i*8+:8]),
        .rsp_tag(cp_rsp_tag[i*8+:8]),
        .rsp_order(cp_rsp_order[i*2+:2])
    );
  end

  // AXI masters
  for (genvar i = 0; i < 2; i++) begin : g_axi
    dsy_axi_master #(
        .PORT(i)
    ) u_master (
        .clk(clk),
        .rst_n(rst_n),
        .awvalid(awvalid[i]),
        .awready(awready[i]),
        .awid(awid[i]),
        .awaddr(awaddr[i]),
        .awlen(awlen[i]),
        .awsize(awsize[i]),
        .awburst(awburst[i]),
        .awuser(awuser[i]),
        .wvalid(wvalid[i]),
        .wready(wready[i]),
        .wdata(wdata[i]),
        .wstrb(wstrb[i]),
        .wlast(wlast[i]),
        .bvalid(bvalid[i]),
        .bready(bready[i]),
        .bid(bid[i]),
        .bresp(bresp[i]),
        .arvalid(arvalid[i]),
        .arready(arready[i]),
        .arid(arid[i]),
        .araddr(araddr[i]),
        .arlen(arlen[i]),
        .arsize(arsize[i]),
        .arburst(arburst[i]),
        .aruser(aruser[i]),
        .rvalid(rvalid[i]),
        .rready(rready[i]),
        .rid(rid[i]),
        .rdata(rdata[i]),
        .rresp(rresp[i]),
        .rlast(rlast[i])
    );
  end

  // Host agent, reset together with the slice
  dsy_host_agent u_host (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(ho_req_valid),
      .req_ready(ho_req_ready),
      .req_op(ho_req_op),
      .req_addr(ho_req_addr),
      .req_txn(ho_req_txn),
      .wb_valid(ho_wb_valid),
      .wb_ready(ho_wb_ready),
      .wb_op(ho_wb_op),
      .wb_addr(ho_wb_addr),
      .wb_txn(ho_wb_txn),
      .wb_data(ho_wb_data),
      .wb_poison(ho_wb_poison),
      .wb_last(ho_wb_last),
      .rcl_valid(ho_rcl_valid),
      .rcl_ready(ho_rcl_ready),
      .rcl_op(ho_rcl_op),
      .rcl_addr(ho_rcl_addr),
      .gnt_valid(ho_gnt_valid),
      .gnt_ready(ho_gnt_ready),
      .gnt_op(ho_gnt_op),
      .gnt_addr(ho_gnt_addr),
      .gnt_txn(ho_gnt_txn),
      .gnt_data(ho_gnt_data),
      .gnt_poison(ho_gnt_poison),
      .gnt_last(ho_gnt_last)
  );

  // Memory, reset together with the slice
  dsy_mem_model u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .awvalid(m_awvalid),
      .awready(m_awready),
      .awid(m_awid),
      .awaddr(m_awaddr),
      .awlen(m_awlen),
      .awsize(m_awsize),
      .awburst(m_awburst),
      .wvalid(m_wvalid),
      .wready(m_wready),
      .wdata(m_wdata),
      .wstrb(m_wstrb),
      .wuser(m_wuser),
      .wlast(m_wlast),
      .bvalid(m_bvalid),
      .bready(m_bready),
      .bid(m_bid),
      .bresp(m_bresp),
      .arvalid(m_arvalid),
      .arready(m_arready),
      .arid(m_arid),
      .araddr(m_araddr),
      .arlen(m_arlen),
      .arsize(m_arsize),
      .arburst(m_arburst),
      .rvalid(m_rvalid),
      .rready(m_rready),
      .rid(m_rid),
      .rdata(m_rdata),
      .rresp(m_rresp),
      .ruser(m_ruser),
      .rlast(m_rlast)
  );

  // Cycle count, scoreboard and watchdogs
  longint max_cycles = 400000;
  longint stall_limit = 30000;
  longint reset_cycle;
  longint ready_cycle;
  int commits_this_cycle;
  int r_beats_this_cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) $fatal(1, "watchdog: test ran past %0d cycles", max_cycles);
    if (!in_reset && outstanding > 0 && cycle - last_progress > stall_limit) begin
      sb_dump();
      $fatal(
          1,
          "watchdog: no progress for %0d cycles with %0d requests outstanding, %0d chunks uncommitted",
          stall_limit, outstanding, pending_chunks());
    end
  end

  always @(negedge clk) sb_process();

  // No port may be ready or valid while reset is asserted
  int reset_age;
  always @(posedge clk) begin
    reset_age <= rst_n ? 0 : reset_age + 1;
    if (!rst_n && reset_age >= 2) begin
      if (cp_req_ready !== '0 || cp_rsp_valid !== '0)
        sb_fail("client port ready or valid during reset");
      if (awready[0] !== 0 || arready[0] !== 0 || wready[0] !== 0 || awready[1] !== 0 ||
          arready[1] !== 0 || wready[1] !== 0)
        sb_fail("AXI port ready during reset");
      if (rvalid[0] !== 0 || bvalid[0] !== 0 || rvalid[1] !== 0 || bvalid[1] !== 0 ||
          m_arvalid !== 0 || m_awvalid !== 0 || m_wvalid !== 0)
        sb_fail("valid output during reset");
    end
  end

  // APB, shared by the test and its background processes: the check and the set
  // of the lock have no time step between them, so one process wins. The tasks
  // hand their bus values to one process that assigns them in the same time step,
  // because Verilator copies a task into every call site and would check each
  // copy's nonblocking assignments in every cycle.
  bit apb_lock;
  event apb_drive;
  bit apb_next_sel;
  bit apb_next_enable;
  bit apb_next_write;
  bit [11:0] apb_next_addr;
  bit [31:0] apb_next_wdata;

  always @(apb_drive) begin
    apb_psel <= apb_next_sel;
    apb_penable <= apb_next_enable;
    apb_pwrite <= apb_next_write;
    apb_paddr <= apb_next_addr;
    apb_pwdata <= apb_next_wdata;
  end

  task automatic apb_write(input bit [11:0] addr, input bit [31:0] data, output bit err);
    while (apb_lock) @(posedge clk);
    apb_lock = 1'b1;
    @(posedge clk);
    apb_next_sel = 1'b1;
    apb_next_enable = 1'b0;
    apb_next_write = 1'b1;
    apb_next_addr = addr;
    apb_next_wdata = data;
    ->apb_drive;
    @(posedge clk);
    apb_next_enable = 1'b1;
    ->apb_drive;
    do @(posedge clk); while (!apb_pready);
    err = apb_pslverr;
    apb_next_sel = 1'b0;
    apb_next_enable = 1'b0;
    ->apb_drive;
    apb_lock = 1'b0;
  endtask

  task automatic apb_read(input bit [11:0] addr, output bit [31:0] data, output bit err);
    while (apb_lock) @(posedge clk);
    apb_lock = 1'b1;
    @(posedge clk);
    apb_next_sel = 1'b1;
    apb_next_enable = 1'b0;
    apb_next_write = 1'b0;
    apb_next_addr = addr;
    ->apb_drive;
    @(posedge clk);
    apb_next_enable = 1'b1;
    ->apb_drive;
    do @(posedge clk); while (!apb_pready);
    data = apb_prdata;
    err  = apb_pslverr;
    apb_next_sel = 1'b0;
    apb_next_enable = 1'b0;
    ->apb_drive;
    apb_lock = 1'b0;
  endtask

  // Reset of the slice together with the memory model
  task automatic do_reset(int cycles);
    rst_n <= 1'b0;
    in_reset = 1'b1;
    repeat (cycles) @(posedge clk);
    sb_reset();
    @(negedge clk);
    rst_n <= 1'b1;
    reset_cycle = cycle;
    @(posedge clk);
    in_reset = 1'b0;
    last_progress = cycle;
  endtask

  task automatic wait_ready();
    while (cp_req_ready[7:0] == 0) begin
      @(posedge clk);
      if (cycle - reset_cycle > ((SETS * NUM_WAYS > 2048) ? SETS * NUM_WAYS : 2048) + 16 + 8) begin
        $display(
            "client ready %h, copy engine ready ar %b aw %b w %b, host I/O ready ar %b aw %b w %b",
            cp_req_ready, arready[0], awready[0], wready[0], arready[1], awready[1], wready[1]);
        $fatal(1, "ports not ready %0d cycles after reset", cycle - reset_cycle);
      end
    end
    ready_cycle = cycle;
  endtask

  // Wait until every queued request has been answered. The time-out is checked
  // by one process because Verilator copies a task into every call site.
  longint drain_give_up;

  always @(posedge clk)
    if (drain_give_up != 0 && cycle > drain_give_up) begin
      sb_dump();
      $fatal(1, "drain: %0d queued, %0d outstanding, %0d chunks uncommitted at the time limit",
             cp_queued(), outstanding, pending_chunks());
    end

  task automatic drain(longint limit = 200000);
    drain_give_up = cycle + limit;
    while (cp_queued() > 0 || outstanding > 0) @(posedge clk);
    drain_give_up = 0;
    repeat (4) @(posedge clk);
    if (pending_chunks() != 0) sb_fail("chunks left uncommitted after every response");
    if (hio_order.size() != 0) sb_fail("host I/O writes left uncommitted");
  endtask

  // Addressing helpers
  function automatic bit [47:0] line_addr(longint tag, int set);
    return 48'((tag * SETS + set) * 128);
  endfunction

  function automatic int rand_port();
    return $urandom % NUM_PORTS;
  endfunction

  // A partition whose enable is about to change gets no new requests
  int part_held = -1;

  function automatic bit [2:0] rand_part();
    bit [2:0] p = 3'($urandom % NUM_PARTS);
    while (int'(p) == part_held) p = 3'($urandom % NUM_PARTS);
    return p;
  endfunction

  // Random mask within 32 bytes: full, partial runs, or scattered bytes
  function automatic bit [31:0] rand_mask32();
    case ($urandom % 4)
      0, 1: return '1;
      2: return $urandom | 32'h1;
      default: begin
        int lo = $urandom % 32;
        int n = 1 + $urandom % (32 - lo);
        return ((33'h1 << n) - 1) << lo;
      end
    endcase
  endfunction

  // One random client request to a line from the pool
  function automatic void rand_client(int port, longint base_tag, int nlines, int wr_pct,
                                      bit [2:0] part);
    int li = $urandom % nlines;
    bit [47:0] a = line_addr(base_tag + li / SETS, li % SETS);
    bit size = $urandom % 2;
    bit wr = ($urandom % 100) < wr_pct;
    a[6] = $urandom % 2;
    if (!size) a[5] = $urandom % 2;
    if (wr) cp_write(port, a, size, {rand_mask32(), rand_mask32()}, part);
    else
      cp_read(port, a, size, size ? {rand_mask32(), rand_mask32()} : {32'b0, rand_mask32()}, part);
  endfunction

  function automatic void print_stats();
    $display("stats: hit %0d miss %0d write %0d error %0d sent-back %0d repair %0d", st_hit,
             st_miss, st_write, st_error, st_sb, st_repair);
    $display("stats: client responses %0d, AXI R beats %0d, B %0d, memory AR %0d AW %0d",
             st_cp_rsp, st_axi_r, st_axi_b, mem_ar_count, mem_aw_count);
  endfunction

  function automatic void target(string name, real value, real goal, bit at_least);
    bit met = at_least ? (value >= goal) : (value <= goal);
    $display("TARGET %s %0.3f %0.3f %s", name, value, goal, met ? "MET" : "MISSED");
    if (!met) sb_fail($sformatf("target %s missed: %0.3f against %0.3f", name, value, goal));
  endfunction

  // Test selection. Every test starts from an initial block of its own, so each one
  // becomes a separate coroutine; one block calling them all makes a single C++
  // function too large to compile in reasonable time.
  string test_name;
  bit test_go;
  bit test_found;
  bit test_over;

`define DSY_TEST(NAME, CALL) \
  initial begin \
    wait (test_go); \
    if (test_name == NAME) begin \
      test_found = 1'b1; \
      CALL; \
      test_over = 1'b1; \
    end \
  end

  `include "dsy_top_tests.svh"

  initial begin
    num_ports = NUM_PORTS;
    num_parts = NUM_PARTS;
    num_ways = NUM_WAYS;
    num_sets = SETS;
    num_mshrs = NUM_MSHRS;
    src_ce = NUM_PORTS;
    src_hio = NUM_PORTS + 1;
    for (int i = 0; i < 16; i++) cp_rsp_ready_pct[i] = 100;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("mem_latency=%d", mem_latency));
    void'($value$plusargs("mem_b_delay_min=%d", mem_b_delay_min));
    void'($value$plusargs("mem_b_delay_max=%d", mem_b_delay_max));
    trace_on = $value$plusargs("trace_line=%h", trace_line);
    void'($value$plusargs("trace_src=%d", trace_src));
    void'($value$plusargs("rsp_ready_pct=%d", cp_rsp_ready_pct[0]));
    for (int i = 1; i < 16; i++) cp_rsp_ready_pct[i] = cp_rsp_ready_pct[0];
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test=<name> given");
    $display("test %s: %0d KiB, %0d ways, %0d ports, %0d MSHRs, %0d partitions", test_name,
             CAPACITY_KIB, NUM_WAYS, NUM_PORTS, NUM_MSHRS, NUM_PARTS);
    do_reset(5);
    test_go = 1'b1;
    @(posedge clk);
    if (!test_found) $fatal(1, "unknown test %s", test_name);
    wait (test_over);
    host_final_check();
    print_stats();
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
