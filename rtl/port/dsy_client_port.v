module dsy_client_port (
    clk,
    rst_n,
    init_done,
    cfg_part_en,
    req_valid,
    req_ready,
    req_opcode,
    req_size,
    req_addr,
    req_mask,
    req_data,
    req_last,
    req_part,
    req_scope,
    req_order,
    req_cid,
    req_tag,
    req_aop,
    req_atype,
    rsp_valid,
    rsp_ready,
    rsp_data,
    rsp_status,
    rsp_poison,
    rsp_last,
    rsp_opcode,
    rsp_cid,
    rsp_tag,
    rsp_order,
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
  parameter SRC_ID = 0;

`include "dsy_params.vh"
`include "dsy_defs.vh"

  // Clock and reset
  input clk;
  input rst_n;
  input init_done;
  input [MAX_PARTS-1:0] cfg_part_en;

  // Client request channel
  input req_valid;
  output [MAX_PARTS-1:0] req_ready;
  input [REQ_OPC_W-1:0] req_opcode;
  input req_size;
  input [ADDR_W-1:0] req_addr;
  input [64-1:0] req_mask;
  input [BEAT_W-1:0] req_data;
  input req_last;
  input [PART_W-1:0] req_part;
  input req_scope;
  input [ORDER_W-1:0] req_order;
  input [CID_W-1:0] req_cid;
  input [CTAG_W-1:0] req_tag;
  input [AOP_W-1:0] req_aop;
  input [ATYPE_W-1:0] req_atype;

  // Client response channel
  output rsp_valid;
  input rsp_ready;
  output [BEAT_W-1:0] rsp_data;
  output [2-1:0] rsp_status;
  output [4-1:0] rsp_poison;
  output rsp_last;
  output [REQ_OPC_W-1:0] rsp_opcode;
  output [CID_W-1:0] rsp_cid;
  output [CTAG_W-1:0] rsp_tag;
  output [ORDER_W-1:0] rsp_order;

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

  // Malformed request event
  output err_valid;
  output [ADDR_W-1:0] err_addr;

endmodule
