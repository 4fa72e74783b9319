module dsy_hnq (
    clk,
    rst_n,
    cfg_ing_weight,
    cfg_mnt_interval,
    adm_valid,
    adm_op,
    hnq_occ,
    hnq_free,
    rsp_credit,
    iss_rsv,
    aux_valid,
    aux_op,
    aux_ready,
    mnt_valid,
    mnt_op,
    mnt_ready,
    iss_valid,
    iss_cls,
    iss_idx,
    iss_op,
    iss_retry,
    cmt_valid,
    cmt_cls,
    cmt_idx,
    cmt_done,
    cmt_reason,
    cmt_mshr,
    ev_ms_free_valid,
    ev_ms_free_idx,
    ev_wb_done_valid,
    ev_wb_done_line,
    ev_rcl_done_valid,
    ev_rcl_done_line,
    ev_hseq_valid,
    ev_hseq_next,
    ms_part_avail,
    wb_part_avail
);

  parameter CAPACITY_KIB = 1024;
  parameter NUM_WAYS = 16;
  parameter NUM_PORTS = 8;
  parameter NUM_MSHRS = 128;
  parameter NUM_PARTS = 8;

`include "dsy_params.vh"
`include "dsy_defs.vh"

  // Clock and reset
  input clk;
  input rst_n;

  // Configuration
  input [MAX_PARTS*WEIGHT_W-1:0] cfg_ing_weight;
  input [MNT_INTERVAL_W-1:0] cfg_mnt_interval;

  // Admission
  input adm_valid;
  input [OP_W-1:0] adm_op;
  output [MAX_PARTS*HNQ_CNT_W-1:0] hnq_occ;
  output [HNQ_CNT_W-1:0] hnq_free;

  // Response space
  input [NUM_SRCS*RSP_CREDIT_W-1:0] rsp_credit;
  output [NUM_SRCS-1:0] iss_rsv;

  // Completion and maintenance classes
  input aux_valid;
  input [OP_W-1:0] aux_op;
  output aux_ready;
  input mnt_valid;
  input [OP_W-1:0] mnt_op;
  output mnt_ready;

  // Issue
  output iss_valid;
  output [CLS_W-1:0] iss_cls;
  output [HNQ_W-1:0] iss_idx;
  output [OP_W-1:0] iss_op;
  output iss_retry;

  // Commit feedback
  input cmt_valid;
  input [CLS_W-1:0] cmt_cls;
  input [HNQ_W-1:0] cmt_idx;
  input cmt_done;
  input [WAIT_W-1:0] cmt_reason;
  input [MSHR_W-1:0] cmt_mshr;

  // Events
  input ev_ms_free_valid;
  input [MSHR_W-1:0] ev_ms_free_idx;
  input ev_wb_done_valid;
  input [LINE_W-1:0] ev_wb_done_line;
  input ev_rcl_done_valid;
  input [LINE_W-1:0] ev_rcl_done_line;
  input ev_hseq_valid;
  input [HSEQ_W-1:0] ev_hseq_next;
  input [MAX_PARTS-1:0] ms_part_avail;
  input [MAX_PARTS-1:0] wb_part_avail;

endmodule
