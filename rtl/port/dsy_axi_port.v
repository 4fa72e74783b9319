// AXI slave port of the copy engine or the host I/O port. Bursts are checked as
// they arrive, and the write and read paths cut them into 64-byte chunks that
// take turns in the one holding register for the ingress. Unsupported bursts
// are answered here with SLVERR and never reach the slice.
module dsy_axi_port (
    clk,
    rst_n,
    init_done,
    cfg_part_en,
    s_awvalid,
    s_awready,
    s_awid,
    s_awaddr,
    s_awlen,
    s_awsize,
    s_awburst,
    s_awuser,
    s_wvalid,
    s_wready,
    s_wdata,
    s_wstrb,
    s_wlast,
    s_bvalid,
    s_bready,
    s_bid,
    s_bresp,
    s_arvalid,
    s_arready,
    s_arid,
    s_araddr,
    s_arlen,
    s_arsize,
    s_arburst,
    s_aruser,
    s_rvalid,
    s_rready,
    s_rid,
    s_rdata,
    s_rresp,
    s_rlast,
    load_ok,
    hold,
    hold_part,
    chk_valid,
    chk_op,
    chk_admit,
    rsv_iss,
    rsv_mshr,
    rel_cmt,
    rsp_credit,
    da_rsp_valid,
    da_rsp_src,
    da_rsp_rid,
    da_rsp_data,
    da_rsp_poison,
    ms_rsp_valid,
    ms_rsp_src,
    ms_rsp_rid,
    ms_rsp_data,
    ms_rsp_poison,
    ms_rsp_err,
    cm_rsp_valid,
    cm_rsp_src,
    cm_rsp_rid,
    cm_rsp_err,
    err_valid,
    err_addr
);

  parameter CAPACITY_KIB = 1024;
  parameter NUM_WAYS = 16;
  parameter NUM_PORTS = 8;
  parameter NUM_MSHRS = 128;
  parameter NUM_PARTS = 8;
  parameter SRC_ID = 8;

  `include "dsy_params.vh"
  `include "dsy_defs.vh"

  // Clock and reset
  input clk;
  input rst_n;
  input init_done;
  input [MAX_PARTS-1:0] cfg_part_en;

  // AXI write address
  input s_awvalid;
  output s_awready;
  input [AXI_ID_W-1:0] s_awid;
  input [ADDR_W-1:0] s_awaddr;
  input [8-1:0] s_awlen;
  input [3-1:0] s_awsize;
  input [2-1:0] s_awburst;
  input [AXI_USER_W-1:0] s_awuser;

  // AXI write data
  input s_wvalid;
  output s_wready;
  input [BEAT_W-1:0] s_wdata;
  input [BEAT_BYTES-1:0] s_wstrb;
  input s_wlast;

  // AXI write response
  output s_bvalid;
  input s_bready;
  output [AXI_ID_W-1:0] s_bid;
  output [2-1:0] s_bresp;

  // AXI read address
  input s_arvalid;
  output s_arready;
  input [AXI_ID_W-1:0] s_arid;
  input [ADDR_W-1:0] s_araddr;
  input [8-1:0] s_arlen;
  input [3-1:0] s_arsize;
  input [2-1:0] s_arburst;
  input [AXI_USER_W-1:0] s_aruser;

  // AXI read data
  output s_rvalid;
  input s_rready;
  output [AXI_ID_W-1:0] s_rid;
  output [BEAT_W-1:0] s_rdata;
  output [2-1:0] s_rresp;
  output s_rlast;

  // Ingress
  input [MAX_PARTS-1:0] load_ok;
  output hold;
  output [PART_W-1:0] hold_part;
  output chk_valid;
  output [OP_W-1:0] chk_op;
  input chk_admit;

  // Response space
  input rsv_iss;
  input rsv_mshr;
  input rel_cmt;
  output [RSP_CREDIT_W-1:0] rsp_credit;

  // Internal responses
  input da_rsp_valid;
  input [SRC_W-1:0] da_rsp_src;
  input [RID_W-1:0] da_rsp_rid;
  input [HALF_W-1:0] da_rsp_data;
  input [POISON_W-1:0] da_rsp_poison;
  input ms_rsp_valid;
  input [SRC_W-1:0] ms_rsp_src;
  input [RID_W-1:0] ms_rsp_rid;
  input [HALF_W-1:0] ms_rsp_data;
  input [POISON_W-1:0] ms_rsp_poison;
  input ms_rsp_err;
  input cm_rsp_valid;
  input [SRC_W-1:0] cm_rsp_src;
  input [RID_W-1:0] cm_rsp_rid;
  input cm_rsp_err;

  // Unsupported burst event
  output err_valid;
  output [ADDR_W-1:0] err_addr;

  localparam [MAX_PARTS-1:0] PARTS_BUILT = (1 << NUM_PARTS) - 1;
  localparam BT_W = 4;
  localparam SLOT_W = 7;

  reg hold_q;
  reg [OP_W-1:0] op_q;
  reg prefer_wr_q;
  reg err_valid_q;
  reg [ADDR_W-1:0] err_addr_q;
  reg err_pend_q;
  reg [ADDR_W-1:0] err_pend_addr_q;

  // A second unsupported burst in one cycle waits in err_pend_q, and both
  // address channels stall meanwhile so that no event is lost.
  wire [MAX_PARTS-1:0] part_live = cfg_part_en & PARTS_BUILT;
  wire intake_ok = init_done && !err_pend_q;

  // Responses for this port. Read data come only from the data array and the
  // MSHR file, so a commit-stage response is always a write acknowledgement and
  // reads can use every RID as a reorder slot.
  wire da_in = da_rsp_valid && (da_rsp_src == SRC_ID[SRC_W-1:0]);
  wire ms_in = ms_rsp_valid && (ms_rsp_src == SRC_ID[SRC_W-1:0]);
  wire cm_in = cm_rsp_valid && (cm_rsp_src == SRC_ID[SRC_W-1:0]);

  // Write path
  wire wc_valid;
  wire wc_take;
  wire [LINE_W-1:0] wc_line;
  wire wc_half;
  wire [63:0] wc_mask;
  wire [HALF_W-1:0] wc_data;
  wire [PART_W-1:0] wc_part;
  wire wc_scope;
  wire [BT_W-1:0] wc_burst;
  wire aw_bad;
  wire [ADDR_W-1:0] aw_bad_addr;

  dsy_axi_wr #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS),
      .NUM_PARTS(NUM_PARTS)
  ) u_wr (
      .clk(clk),
      .rst_n(rst_n),
      .intake_ok(intake_ok),
      .part_live(part_live),
      .s_awvalid(s_awvalid),
      .s_awready(s_awready),
      .s_awid(s_awid),
      .s_awaddr(s_awaddr),
      .s_awlen(s_awlen),
      .s_awsize(s_awsize),
      .s_awburst(s_awburst),
      .s_awuser(s_awuser),
      .s_wvalid(s_wvalid),
      .s_wready(s_wready),
      .s_wdata(s_wdata),
      .s_wstrb(s_wstrb),
      .s_wlast(s_wlast),
      .s_bvalid(s_bvalid),
      .s_bready(s_bready),
      .s_bid(s_bid),
      .s_bresp(s_bresp),
      .wc_valid(wc_valid),
      .wc_take(wc_take),
      .wc_line(wc_line),
      .wc_half(wc_half),
      .wc_mask(wc_mask),
      .wc_data(wc_data),
      .wc_part(wc_part),
      .wc_scope(wc_scope),
      .wc_burst(wc_burst),
      .ack_valid(cm_in),
      .ack_burst(cm_rsp_rid[BT_W-1:0]),
      .ack_err(cm_rsp_err),
      .bad_valid(aw_bad),
      .bad_addr(aw_bad_addr)
  );

  // Read path
  wire rc_valid;
  wire rc_take;
  wire [LINE_W-1:0] rc_line;
  wire rc_half;
  wire [63:0] rc_mask;
  wire [PART_W-1:0] rc_part;
  wire rc_scope;
  wire [SLOT_W-1:0] rc_slot;
  wire ar_bad;
  wire [ADDR_W-1:0] ar_bad_addr;

  dsy_axi_rd #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS),
      .NUM_PARTS(NUM_PARTS)
  ) u_rd (
      .clk(clk),
      .rst_n(rst_n),
      .intake_ok(intake_ok),
      .part_live(part_live),
      .s_arvalid(s_arvalid),
      .s_arready(s_arready),
      .s_arid(s_arid),
      .s_araddr(s_araddr),
      .s_arlen(s_arlen),
      .s_arsize(s_arsize),
      .s_arburst(s_arburst),
      .s_aruser(s_aruser),
      .s_rvalid(s_rvalid),
      .s_rready(s_rready),
      .s_rid(s_rid),
      .s_rdata(s_rdata),
      .s_rresp(s_rresp),
      .s_rlast(s_rlast),
      .rc_valid(rc_valid),
      .rc_take(rc_take),
      .rc_line(rc_line),
      .rc_half(rc_half),
      .rc_mask(rc_mask),
      .rc_part(rc_part),
      .rc_scope(rc_scope),
      .rc_slot(rc_slot),
      .da_valid(da_in),
      .da_slot(da_rsp_rid[SLOT_W-1:0]),
      .da_data(da_rsp_data),
      .da_poison(da_rsp_poison),
      .ms_valid(ms_in),
      .ms_slot(ms_rsp_rid[SLOT_W-1:0]),
      .ms_data(ms_rsp_data),
      .ms_poison(ms_rsp_poison),
      .ms_err(ms_rsp_err),
      .bad_valid(ar_bad),
      .bad_addr(ar_bad_addr)
  );

  // Holding register, shared by read and write chunks in turn
  wire reg_free = !hold_q || chk_admit;
  wire rd_can = rc_valid && load_ok[rc_part] && init_done && reg_free;
  wire wr_can = wc_valid && load_ok[wc_part] && init_done && reg_free;
  assign wc_take = wr_can && (!rd_can || prefer_wr_q);
  assign rc_take = rd_can && !wc_take;

  reg [OP_W-1:0] chunk_op;

  always @(*) begin
    chunk_op = {OP_W{1'b0}};
    chunk_op[OP_SRC_LO+:SRC_W] = SRC_ID[SRC_W-1:0];
    if (wc_take) begin
      chunk_op[OP_DATA_LO+:OP_DATA_W] = wc_data;
      chunk_op[OP_MASK_LO+:OP_MASK_W] = wc_mask;
      chunk_op[OP_HALF] = wc_half;
      chunk_op[OP_LINE_LO+:LINE_W] = wc_line;
      chunk_op[OP_SCOPE] = wc_scope;
      chunk_op[OP_PART_LO+:PART_W] = wc_part;
      chunk_op[OP_RID_LO+:RID_W] = {{(RID_W - BT_W) {1'b0}}, wc_burst};
      chunk_op[OP_CODE_LO+:OPC_W] = OPC_WRITE;
    end else begin
      chunk_op[OP_MASK_LO+:OP_MASK_W] = rc_mask;
      chunk_op[OP_HALF] = rc_half;
      chunk_op[OP_LINE_LO+:LINE_W] = rc_line;
      chunk_op[OP_SCOPE] = rc_scope;
      chunk_op[OP_PART_LO+:PART_W] = rc_part;
      chunk_op[OP_RID_LO+:RID_W] = rc_slot;
      chunk_op[OP_CODE_LO+:OPC_W] = OPC_READ;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
      prefer_wr_q <= 1'b0;
    end else begin
      if (wc_take || rc_take) begin
        hold_q <= 1'b1;
        prefer_wr_q <= rc_take;
      end else if (chk_admit) begin
        hold_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (wc_take || rc_take) begin
      op_q <= chunk_op;
    end
  end

  // Unsupported-burst events, one per cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
      err_addr_q <= {ADDR_W{1'b0}};
      err_pend_q <= 1'b0;
      err_pend_addr_q <= {ADDR_W{1'b0}};
    end else begin
      err_valid_q <= aw_bad || ar_bad || err_pend_q;
      err_pend_q  <= aw_bad && ar_bad;
      if (err_pend_q) begin
        err_addr_q <= err_pend_addr_q;
      end else if (aw_bad) begin
        err_addr_q <= aw_bad_addr;
      end else if (ar_bad) begin
        err_addr_q <= ar_bad_addr;
      end
      if (aw_bad && ar_bad) begin
        err_pend_addr_q <= ar_bad_addr;
      end
    end
  end

  // Reorder space is allocated as chunks are cut, so the reservation inputs
  // carry nothing for this port and the credit never runs out.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_rsv = rsv_iss ^ rsv_mshr ^ rel_cmt;
  /* verilator lint_on UNUSEDSIGNAL */

  // Write acknowledgements name the burst in the low RID bits only
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_cm_rid = &{1'b0, cm_rsp_rid[RID_W-1:BT_W]};
  /* verilator lint_on UNUSEDSIGNAL */

  // Outputs
  assign hold = hold_q;
  assign hold_part = op_q[OP_PART_LO+:PART_W];
  assign chk_valid = hold_q;
  assign chk_op = op_q;
  assign rsp_credit = {RSP_CREDIT_W{1'b1}};
  assign err_valid = err_valid_q;
  assign err_addr = err_addr_q;

endmodule
