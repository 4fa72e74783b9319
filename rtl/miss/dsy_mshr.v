module dsy_mshr (
    clk,
    rst_n,
    cfg_ms_quota,
    lk_valid,
    lk_line,
    lk_ms_hit,
    lk_ms_idx,
    lk_ms_pend,
    lk_ms_merge_ok,
    lk_ms_full,
    lk_ms_way_lock,
    ms_free_valid,
    ms_free_idx,
    ms_part_avail,
    ma_valid,
    ma_new,
    ma_idx,
    ma_line,
    ma_way,
    ma_part,
    ma_pend,
    ma_fetch,
    ma_keep,
    ma_rd_valid,
    ma_rd_src,
    ma_rd_rid,
    ma_rd_half,
    ev_ms_fill_valid,
    ev_ms_fill_idx,
    ev_ms_fill_half,
    ev_ms_free_valid,
    ev_ms_free_idx,
    rd_valid,
    rd_ready,
    rd_id,
    rd_line,
    rd_half,
    rd_part,
    mr_valid,
    mr_ready,
    mr_id,
    mr_data,
    mr_poison,
    mr_err,
    mop_valid,
    mop_ready,
    mop_kind,
    mop_tag,
    mop_set,
    mop_way,
    mop_line,
    mop_half,
    mop_data,
    mop_poison,
    mop_keep,
    mrs_valid,
    mrs_tag,
    mrs_half,
    mrs_data,
    mrs_poison,
    ms_rsp_valid,
    ms_rsp_src,
    ms_rsp_rid,
    ms_rsp_data,
    ms_rsp_poison,
    ms_rsp_err,
    rsp_credit,
    iss_rsv,
    ms_rsv,
    aux_valid,
    aux_op,
    aux_ready,
    cmt_valid,
    cmt_cls,
    cmt_src,
    cmt_rid,
    cmt_done,
    err_valid,
    err_addr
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
  input [MAX_PARTS*QUOTA_W-1:0] cfg_ms_quota;

  // Lookup
  input lk_valid;
  input [LINE_W-1:0] lk_line;
  output lk_ms_hit;
  output [MSHR_W-1:0] lk_ms_idx;
  output [4-1:0] lk_ms_pend;
  output [2-1:0] lk_ms_merge_ok;
  output lk_ms_full;
  output [NUM_WAYS-1:0] lk_ms_way_lock;

  // Allocate or merge
  output ms_free_valid;
  output [MSHR_W-1:0] ms_free_idx;
  output [MAX_PARTS-1:0] ms_part_avail;
  input ma_valid;
  input ma_new;
  input [MSHR_W-1:0] ma_idx;
  input [LINE_W-1:0] ma_line;
  input [WAY_W-1:0] ma_way;
  input [PART_W-1:0] ma_part;
  input [4-1:0] ma_pend;
  input [2-1:0] ma_fetch;
  input [128-1:0] ma_keep;
  input ma_rd_valid;
  input [SRC_W-1:0] ma_rd_src;
  input [RID_W-1:0] ma_rd_rid;
  input ma_rd_half;

  // Events
  output ev_ms_fill_valid;
  output [MSHR_W-1:0] ev_ms_fill_idx;
  output ev_ms_fill_half;
  output ev_ms_free_valid;
  output [MSHR_W-1:0] ev_ms_free_idx;

  // Memory reads
  output rd_valid;
  input rd_ready;
  output [MEM_ID_W-1:0] rd_id;
  output [LINE_W-1:0] rd_line;
  output rd_half;
  output [PART_W-1:0] rd_part;
  input mr_valid;
  output mr_ready;
  input [MEM_ID_W-1:0] mr_id;
  input [MEM_DATA_W-1:0] mr_data;
  input [POISON_W-1:0] mr_poison;
  input mr_err;

  // Data-array fills and reads
  output mop_valid;
  input mop_ready;
  output mop_kind;
  output [MSHR_W-1:0] mop_tag;
  output [SET_W-1:0] mop_set;
  output [WAY_W-1:0] mop_way;
  output [LINE_W-1:0] mop_line;
  output mop_half;
  output [HALF_W-1:0] mop_data;
  output [POISON_W-1:0] mop_poison;
  output [64-1:0] mop_keep;
  input mrs_valid;
  input [MSHR_W-1:0] mrs_tag;
  input mrs_half;
  input [HALF_W-1:0] mrs_data;
  input [POISON_W-1:0] mrs_poison;

  // Responses to waiting reads
  output ms_rsp_valid;
  output [SRC_W-1:0] ms_rsp_src;
  output [RID_W-1:0] ms_rsp_rid;
  output [HALF_W-1:0] ms_rsp_data;
  output [POISON_W-1:0] ms_rsp_poison;
  output ms_rsp_err;
  input [NUM_SRCS*RSP_CREDIT_W-1:0] rsp_credit;
  input [NUM_SRCS-1:0] iss_rsv;
  output [NUM_SRCS-1:0] ms_rsv;

  // Repair operations
  output aux_valid;
  output [OP_W-1:0] aux_op;
  input aux_ready;
  input cmt_valid;
  input [CLS_W-1:0] cmt_cls;
  input [SRC_W-1:0] cmt_src;
  input [RID_W-1:0] cmt_rid;
  input cmt_done;

  // Memory read error event
  output err_valid;
  output [ADDR_W-1:0] err_addr;

endmodule
