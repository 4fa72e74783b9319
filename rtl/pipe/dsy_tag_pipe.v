module dsy_tag_pipe (
    clk,
    rst_n,
    init_done,
    cfg_way_mask,
    iss_valid,
    iss_cls,
    iss_idx,
    iss_op,
    iss_retry,
    cmt_valid,
    cmt_cls,
    cmt_idx,
    cmt_src,
    cmt_rid,
    cmt_done,
    cmt_reason,
    cmt_mshr,
    ev_hseq_valid,
    ev_hseq_next,
    cmt_rel,
    cm_rsp_valid,
    cm_rsp_src,
    cm_rsp_rid,
    cm_rsp_err,
    lk_valid,
    lk_line,
    lk_ms_hit,
    lk_ms_idx,
    lk_ms_pend,
    lk_ms_merge_ok,
    lk_ms_full,
    lk_ms_way_lock,
    lk_wb_hit,
    dir_lk_valid,
    dir_lk_line,
    dir_lk_state,
    ev_ms_fill_valid,
    ev_ms_fill_idx,
    ev_ms_fill_half,
    ev_ms_free_valid,
    ev_ms_free_idx,
    ev_wb_done_valid,
    ev_wb_done_line,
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
    wb_free_valid,
    wb_free_idx,
    wb_part_avail,
    wa_valid,
    wa_idx,
    wa_line,
    wa_part,
    wa_sectors,
    wa_strb,
    da_bank_ready,
    dop_valid,
    dop_kind,
    dop_set,
    dop_way,
    dop_line,
    dop_half,
    dop_mask,
    dop_vmask,
    dop_data,
    dop_src,
    dop_rid,
    dop_aop,
    dop_atype,
    dop_cmp,
    dop_part,
    dop_vic_valid,
    dop_vic_idx,
    dop_vic_line,
    dop_vic_sectors,
    dop_vic_vmask,
    st_slot_valid,
    st_slot_part,
    st_hit,
    st_miss,
    err_valid,
    err_uncorr,
    err_addr,
    err_syn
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
  output init_done;

  // Configuration
  input [MAX_PARTS*NUM_WAYS-1:0] cfg_way_mask;

  // Issue
  input iss_valid;
  input [CLS_W-1:0] iss_cls;
  input [HNQ_W-1:0] iss_idx;
  input [OP_W-1:0] iss_op;
  input iss_retry;

  // Commit feedback
  output cmt_valid;
  output [CLS_W-1:0] cmt_cls;
  output [HNQ_W-1:0] cmt_idx;
  output [SRC_W-1:0] cmt_src;
  output [RID_W-1:0] cmt_rid;
  output cmt_done;
  output [WAIT_W-1:0] cmt_reason;
  output [MSHR_W-1:0] cmt_mshr;
  output ev_hseq_valid;
  output [HSEQ_W-1:0] ev_hseq_next;
  output [NUM_SRCS-1:0] cmt_rel;

  // Commit responses
  output cm_rsp_valid;
  output [SRC_W-1:0] cm_rsp_src;
  output [RID_W-1:0] cm_rsp_rid;
  output cm_rsp_err;

  // Lookups in the RAM stage
  output lk_valid;
  output [LINE_W-1:0] lk_line;
  input lk_ms_hit;
  input [MSHR_W-1:0] lk_ms_idx;
  input [4-1:0] lk_ms_pend;
  input [2-1:0] lk_ms_merge_ok;
  input lk_ms_full;
  input [NUM_WAYS-1:0] lk_ms_way_lock;
  input lk_wb_hit;

  // Directory lookup
  output dir_lk_valid;
  output [LINE_W-1:0] dir_lk_line;
  input [2-1:0] dir_lk_state;

  // Unit events
  input ev_ms_fill_valid;
  input [MSHR_W-1:0] ev_ms_fill_idx;
  input ev_ms_fill_half;
  input ev_ms_free_valid;
  input [MSHR_W-1:0] ev_ms_free_idx;
  input ev_wb_done_valid;
  input [LINE_W-1:0] ev_wb_done_line;

  // MSHR allocate or merge
  input ms_free_valid;
  input [MSHR_W-1:0] ms_free_idx;
  input [MAX_PARTS-1:0] ms_part_avail;
  output ma_valid;
  output ma_new;
  output [MSHR_W-1:0] ma_idx;
  output [LINE_W-1:0] ma_line;
  output [WAY_W-1:0] ma_way;
  output [PART_W-1:0] ma_part;
  output [4-1:0] ma_pend;
  output [2-1:0] ma_fetch;
  output [128-1:0] ma_keep;
  output ma_rd_valid;
  output [SRC_W-1:0] ma_rd_src;
  output [RID_W-1:0] ma_rd_rid;
  output ma_rd_half;

  // Write-back allocate
  input wb_free_valid;
  input [WBB_W-1:0] wb_free_idx;
  input [MAX_PARTS-1:0] wb_part_avail;
  output wa_valid;
  output [WBB_W-1:0] wa_idx;
  output [LINE_W-1:0] wa_line;
  output [PART_W-1:0] wa_part;
  output [4-1:0] wa_sectors;
  output [128-1:0] wa_strb;

  // Data-array operation
  input [NUM_BANKS-1:0] da_bank_ready;
  output dop_valid;
  output [DOP_W-1:0] dop_kind;
  output [SET_W-1:0] dop_set;
  output [WAY_W-1:0] dop_way;
  output [LINE_W-1:0] dop_line;
  output dop_half;
  output [64-1:0] dop_mask;
  output [64-1:0] dop_vmask;
  output [HALF_W-1:0] dop_data;
  output [SRC_W-1:0] dop_src;
  output [RID_W-1:0] dop_rid;
  output [AOP_W-1:0] dop_aop;
  output [ATYPE_W-1:0] dop_atype;
  output [64-1:0] dop_cmp;
  output [PART_W-1:0] dop_part;
  output dop_vic_valid;
  output [WBB_W-1:0] dop_vic_idx;
  output [LINE_W-1:0] dop_vic_line;
  output [4-1:0] dop_vic_sectors;
  output [128-1:0] dop_vic_vmask;

  // Statistics
  output st_slot_valid;
  output [PART_W-1:0] st_slot_part;
  output st_hit;
  output st_miss;

  // Tag parity event
  output err_valid;
  output err_uncorr;
  output [ADDR_W-1:0] err_addr;
  output [ERR_SYN_W-1:0] err_syn;

endmodule
