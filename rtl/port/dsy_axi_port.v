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

endmodule
