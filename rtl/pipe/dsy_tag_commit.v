// Commit stage of the tag pipeline: final outcome, unit requests and RAM updates.
// Everything that depends only on the line is settled one stage earlier. Here we add the
// byte masks, the status inputs of this cycle and the host-write sequence, then either
// commit the operation or send it back with the reason it waits on.
module dsy_tag_commit (
    clk,
    rst_n,
    valid_s3,
    cls_s3,
    idx_s3,
    op_s3,
    fetch_err_s3,
    rcl_wake_s3,
    present_s3,
    alloc_s3,
    way_s3,
    vic_ok_s3,
    line_states_s3,
    line_dirty_s3,
    line_part_s3,
    vic_tag_s3,
    vic_states_s3,
    vic_dirty_s3,
    ms_hit_s3,
    ms_idx_s3,
    ms_pend_s3,
    ms_merge_ok_s3,
    ms_full_s3,
    wb_hit_s3,
    wb_done_s3,
    late_free_s3,
    own_any_s3,
    own_open_s3,
    way_freed_s3,
    late_fill_s3,
    late_fill_half_s3,
    depend_s3,
    mnt_more_s3,
    mnt_locked_s3,
    plru_s3,
    sectors_s3,
    bank_lsb_s3,
    err_s3,
    err_uncorr_s3,
    err_way_s3,
    err_tag_s3,
    mask_rdata,
    dir_entries_s3,
    dir_match_s3,
    dir_use_s3,
    dir_rcl_s3,
    dir_gpend_s3,
    dir_bad_s3,
    dir_rr_ptr,
    dir_line_rcl_s3,
    dir_line_rcl_shared_s3,
    dir_line_rcl_for_s3,
    dir_line_rcl_for_tag_s3,
    dir_line_victim_wait_s3,
    rcl_room,
    gnt_free_slot,
    dw_valid,
    dw_set,
    dw_way,
    dw_entry,
    rcl_push,
    rcl_to_shared,
    rcl_line,
    rcl_dir_evict,
    rcl_for_tag,
    gnt_push,
    gnt_exclusive,
    gnt_line,
    gnt_txn,
    eack_push,
    eack_line,
    eack_txn,
    ev_rcl_done_valid,
    ev_rcl_done_line,
    derr_valid,
    derr_addr,
    derr_syn,
    valid_s4,
    set_s4,
    way_s4,
    has_way_s4,
    twr_s4,
    alloc_s4,
    vic_wb_s4,
    touch_s4,
    plru_new_s4,
    commit_s4,
    tag_we_s4,
    tag_wdata_s4,
    mask_we_s4,
    mask_wdata_s4,
    cmt_valid,
    cmt_cls,
    cmt_idx,
    cmt_src,
    cmt_rid,
    cmt_done,
    cmt_reason,
    cmt_mshr,
    cmt_fetch,
    cmt_way_held,
    ev_hseq_valid,
    ev_hseq_next,
    cmt_rel,
    mnt_more,
    mnt_wb,
    mnt_drop,
    rp_valid,
    rp_line,
    cm_rsp_valid,
    cm_rsp_src,
    cm_rsp_rid,
    cm_rsp_err,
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
    wb_part_zero,
    wb_host_avail,
    wb_mnt_avail,
    wb_rsv_mnt,
    rv_host_hold,
    rv_host_end,
    rv_mnt_hold,
    rv_mnt_part,
    rv_mnt_end,
    wa_valid,
    wa_idx,
    wa_line,
    wa_part,
    wa_sectors,
    wa_strb,
    wa_direct,
    wa_data,
    wa_poison,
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
    err_syn,
    cs_valid,
    cs_opc,
    cs_outcome,
    cs_src,
    cs_rid,
    cs_part,
    cs_line,
    cs_half,
    cs_mask,
    cs_data,
    cs_hwr,
    cs_hseq,
    cs_aop,
    cs_atype,
    cs_cmp,
    cs_sb_valid,
    cs_sb_reason
);

  parameter CAPACITY_KIB = 1024;
  parameter NUM_WAYS = 16;
  parameter NUM_PORTS = 8;
  parameter NUM_MSHRS = 128;

  `include "dsy_params.vh"
  `include "dsy_defs.vh"

  // Tag entry as in the tag RAM
  localparam TE_MAIN_W = TAG_W + PART_W + 8;
  localparam TE_W = TE_MAIN_W + 4 + 2;

  localparam SEC_INVALID = 2'd0;
  localparam SEC_VALID = 2'd1;
  localparam SEC_PARTIAL = 2'd2;

  input clk;
  input rst_n;

  // From the mask-read stage
  input valid_s3;
  input [CLS_W-1:0] cls_s3;
  input [HNQ_W-1:0] idx_s3;
  input [OP_W-1:0] op_s3;
  input [1:0] fetch_err_s3;
  input rcl_wake_s3;
  input present_s3;
  input alloc_s3;
  input [WAY_W-1:0] way_s3;
  input vic_ok_s3;
  input [7:0] line_states_s3;
  input [3:0] line_dirty_s3;
  input [PART_W-1:0] line_part_s3;
  input [TAG_W-1:0] vic_tag_s3;
  input [7:0] vic_states_s3;
  input [3:0] vic_dirty_s3;
  input ms_hit_s3;
  input [MSHR_W-1:0] ms_idx_s3;
  input [3:0] ms_pend_s3;
  input [1:0] ms_merge_ok_s3;
  input [1:0] ms_full_s3;
  input wb_hit_s3;
  input wb_done_s3;
  input late_free_s3;
  input own_any_s3;
  input [NUM_WAYS-1:0] own_open_s3;
  input way_freed_s3;
  input late_fill_s3;
  input late_fill_half_s3;
  input depend_s3;
  input mnt_more_s3;
  input mnt_locked_s3;
  input [PLRU_W-1:0] plru_s3;
  input [3:0] sectors_s3;
  input bank_lsb_s3;
  input err_s3;
  input err_uncorr_s3;
  input [WAY_W-1:0] err_way_s3;
  input [TAG_W-1:0] err_tag_s3;
  input [127:0] mask_rdata;

  // Directory set and the banks of a whole-line read, from the mask-read stage
  input [DIR_WAYS*DE_W-1:0] dir_entries_s3;
  input [DIR_WAYS-1:0] dir_match_s3;
  input [DIR_WAYS-1:0] dir_use_s3;
  input [DIR_WAYS-1:0] dir_rcl_s3;
  input [DIR_WAYS-1:0] dir_gpend_s3;
  input [DIR_WAYS-1:0] dir_bad_s3;

  // Host agent status of this cycle
  input [DIR_WAY_W-1:0] dir_rr_ptr;
  input dir_line_rcl_s3;
  input dir_line_rcl_shared_s3;
  input dir_line_rcl_for_s3;
  input [DIR_TAG_W-1:0] dir_line_rcl_for_tag_s3;
  input dir_line_victim_wait_s3;
  input rcl_room;
  input [GNT_SLOT_W-1:0] gnt_free_slot;

  // Directory write, recall, grant and evict acknowledgement
  output dw_valid;
  output [DIR_SET_W-1:0] dw_set;
  output [DIR_WAY_W-1:0] dw_way;
  output [DE_W-1:0] dw_entry;
  output rcl_push;
  output rcl_to_shared;
  output [LINE_W-1:0] rcl_line;
  output rcl_dir_evict;
  output [DIR_TAG_W-1:0] rcl_for_tag;
  output gnt_push;
  output gnt_exclusive;
  output [LINE_W-1:0] gnt_line;
  output [HTXN_W-1:0] gnt_txn;
  output eack_push;
  output [LINE_W-1:0] eack_line;
  output [HTXN_W-1:0] eack_txn;
  output ev_rcl_done_valid;
  output [LINE_W-1:0] ev_rcl_done_line;
  output derr_valid;
  output [ADDR_W-1:0] derr_addr;
  output [ERR_SYN_W-1:0] derr_syn;

  // Commit-stage view for forwarding and RAM writes
  output valid_s4;
  output [SET_W-1:0] set_s4;
  output [WAY_W-1:0] way_s4;
  output has_way_s4;
  output twr_s4;
  output alloc_s4;
  output vic_wb_s4;
  output touch_s4;
  output [PLRU_W-1:0] plru_new_s4;
  output commit_s4;
  output tag_we_s4;
  output [TE_W-1:0] tag_wdata_s4;
  output mask_we_s4;
  output [127:0] mask_wdata_s4;

  // Commit feedback
  output cmt_valid;
  output [CLS_W-1:0] cmt_cls;
  output [HNQ_W-1:0] cmt_idx;
  output [SRC_W-1:0] cmt_src;
  output [RID_W-1:0] cmt_rid;
  output cmt_done;
  output reg [WAIT_W-1:0] cmt_reason;
  output [MSHR_W-1:0] cmt_mshr;
  output [1:0] cmt_fetch;
  output cmt_way_held;
  output ev_hseq_valid;
  output [HSEQ_W-1:0] ev_hseq_next;
  output [NUM_SRCS-1:0] cmt_rel;

  // Maintenance step result
  output mnt_more;
  output mnt_wb;
  output mnt_drop;

  // Replacement of a valid line
  output rp_valid;
  output [LINE_W-1:0] rp_line;
  output cm_rsp_valid;
  output [SRC_W-1:0] cm_rsp_src;
  output [RID_W-1:0] cm_rsp_rid;
  output cm_rsp_err;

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
  output [3:0] ma_pend;
  output [1:0] ma_fetch;
  output [127:0] ma_keep;
  output ma_rd_valid;
  output [SRC_W-1:0] ma_rd_src;
  output [RID_W-1:0] ma_rd_rid;
  output ma_rd_half;

  // Write-back allocate
  input wb_free_valid;
  input [WBB_W-1:0] wb_free_idx;
  input [MAX_PARTS-1:0] wb_part_avail;
  input [MAX_PARTS-1:0] wb_part_zero;
  input wb_host_avail;
  input [MAX_PARTS-1:0] wb_mnt_avail;
  input wb_rsv_mnt;
  output rv_host_hold;
  output rv_host_end;
  output rv_mnt_hold;
  output [PART_W-1:0] rv_mnt_part;
  output rv_mnt_end;
  output wa_valid;
  output [WBB_W-1:0] wa_idx;
  output [LINE_W-1:0] wa_line;
  output [PART_W-1:0] wa_part;
  output [3:0] wa_sectors;
  output [127:0] wa_strb;
  output wa_direct;
  output [HALF_W-1:0] wa_data;
  output [POISON_W-1:0] wa_poison;

  // Data-array operation
  input [NUM_BANKS-1:0] da_bank_ready;
  output dop_valid;
  output [DOP_W-1:0] dop_kind;
  output [SET_W-1:0] dop_set;
  output [WAY_W-1:0] dop_way;
  output [LINE_W-1:0] dop_line;
  output dop_half;
  output [63:0] dop_mask;
  output [63:0] dop_vmask;
  output [HALF_W-1:0] dop_data;
  output [SRC_W-1:0] dop_src;
  output [RID_W-1:0] dop_rid;
  output [AOP_W-1:0] dop_aop;
  output [ATYPE_W-1:0] dop_atype;
  output [63:0] dop_cmp;
  output [PART_W-1:0] dop_part;
  output dop_vic_valid;
  output [VIC_ID_W-1:0] dop_vic_idx;
  output [LINE_W-1:0] dop_vic_line;
  output [3:0] dop_vic_sectors;
  output [127:0] dop_vic_vmask;

  // Statistics and tag parity event
  output st_slot_valid;
  output [PART_W-1:0] st_slot_part;
  output st_hit;
  output st_miss;
  output err_valid;
  output err_uncorr;
  output [ADDR_W-1:0] err_addr;
  output [ERR_SYN_W-1:0] err_syn;

  // Commit stream
  output cs_valid;
  output [OPC_W-1:0] cs_opc;
  output [CS_OUT_W-1:0] cs_outcome;
  output [SRC_W-1:0] cs_src;
  output [RID_W-1:0] cs_rid;
  output [PART_W-1:0] cs_part;
  output [LINE_W-1:0] cs_line;
  output cs_half;
  output [63:0] cs_mask;
  output [HALF_W-1:0] cs_data;
  output cs_hwr;
  output [HSEQ_W-1:0] cs_hseq;
  output [AOP_W-1:0] cs_aop;
  output [ATYPE_W-1:0] cs_atype;
  output [OP_CMP_W-1:0] cs_cmp;
  output cs_sb_valid;
  output [WAIT_W-1:0] cs_sb_reason;

  // Stage register
  reg tp_valid_s4;
  reg [CLS_W-1:0] tp_cls_s4;
  reg [HNQ_W-1:0] tp_idx_s4;
  reg [OP_W-1:0] tp_op_s4;
  reg [1:0] tp_fetch_err_s4;
  reg tp_rcl_wake_s4;
  reg tp_present_s4;
  reg tp_alloc_s4;
  reg [WAY_W-1:0] tp_way_s4;
  reg tp_vic_ok_s4;
  reg [7:0] tp_line_states_s4;
  reg [3:0] tp_line_dirty_s4;
  reg [PART_W-1:0] tp_line_part_s4;
  reg [TAG_W-1:0] tp_vic_tag_s4;
  reg [7:0] tp_vic_states_s4;
  reg [3:0] tp_vic_dirty_s4;
  reg tp_ms_hit_s4;
  reg [MSHR_W-1:0] tp_ms_idx_s4;
  reg [3:0] tp_ms_pend_s4;
  reg [1:0] tp_ms_merge_ok_s4;
  reg [1:0] tp_ms_full_s4;
  reg tp_wb_hit_s4;
  reg tp_wb_done_s4;
  reg tp_late_free_s4;
  reg tp_own_any_s4;
  reg [NUM_WAYS-1:0] tp_own_open_s4;
  reg tp_way_freed_s4;
  reg tp_late_fill_s4;
  reg tp_late_fill_half_s4;
  reg tp_dep_fail_s4;
  reg tp_mnt_more_s4;
  reg tp_mnt_locked_s4;
  reg tp_quiet_s4;
  reg [PLRU_W-1:0] tp_plru_s4;
  reg [3:0] tp_sectors_s4;
  reg tp_bank_lsb_s4;
  reg tp_err_s4;
  reg tp_err_uncorr_s4;
  reg [WAY_W-1:0] tp_err_way_s4;
  reg [TAG_W-1:0] tp_err_tag_s4;
  reg [HSEQ_W-1:0] tp_hseq_exp_q;
  reg [DIR_WAYS*DE_W-1:0] tp_dir_entries_s4;
  reg [DIR_WAYS-1:0] tp_dir_match_s4;
  reg [DIR_WAYS-1:0] tp_dir_use_s4;
  reg [DIR_WAYS-1:0] tp_dir_rcl_s4;
  reg [DIR_WAYS-1:0] tp_dir_gpend_s4;
  reg [DIR_WAYS-1:0] tp_dir_bad_s4;
  reg tp_dir_line_rcl_s4;
  reg tp_dir_line_rcl_shared_s4;
  reg tp_dir_line_rcl_for_s4;
  reg [DIR_TAG_W-1:0] tp_dir_line_rcl_for_tag_s4;
  reg tp_dir_line_victim_wait_s4;

  wire [SET_W-1:0] tp_set_s3 = op_s3[OP_LINE_LO+:SET_W];
  wire tp_fire;
  wire tp_commit;
  wire tp_touch;

  // A read that is sure to hit writes no tag, so a maintenance set step behind it may
  // still trust the way's entry
  wire [OPC_W-1:0] tp_opc_s3 = op_s3[OP_CODE_LO+:OPC_W];
  wire [63:0] tp_mask_s3 = op_s3[OP_MASK_LO+:64];
  wire [1:0] tp_need_half_s3 = {|tp_mask_s3[63:32], |tp_mask_s3[31:0]};
  wire [3:0] tp_need_s3 = op_s3[OP_HALF] ? {tp_need_half_s3, 2'b00} : {2'b00, tp_need_half_s3};
  reg [3:0] tp_full_s3;

  always @(*) begin : full_sectors
    integer k;
    for (k = 0; k < 4; k = k + 1) begin
      tp_full_s3[k] = line_states_s3[2*k+:2] == SEC_VALID;
    end
  end

  wire tp_quiet_s3 = (cls_s3 == CLS_QUEUE) & (tp_opc_s3 == OPC_READ) & present_s3 &
      ~|(tp_need_s3 & ms_pend_s3) & ~|(tp_need_s3 & ~tp_full_s3);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_valid_s4 <= 1'b0;
      tp_dep_fail_s4 <= 1'b0;
    end else begin
      tp_valid_s4 <= valid_s3;
      tp_dep_fail_s4 <= depend_s3 & ~tp_fire;
    end
  end

  always @(posedge clk) begin
    tp_cls_s4 <= cls_s3;
    tp_idx_s4 <= idx_s3;
    tp_op_s4 <= op_s3;
    tp_fetch_err_s4 <= fetch_err_s3;
    tp_rcl_wake_s4 <= rcl_wake_s3;
    tp_present_s4 <= present_s3;
    tp_alloc_s4 <= alloc_s3;
    tp_way_s4 <= way_s3;
    tp_vic_ok_s4 <= vic_ok_s3;
    tp_line_states_s4 <= line_states_s3;
    tp_line_dirty_s4 <= line_dirty_s3;
    tp_line_part_s4 <= line_part_s3;
    tp_vic_tag_s4 <= vic_tag_s3;
    tp_vic_states_s4 <= vic_states_s3;
    tp_vic_dirty_s4 <= vic_dirty_s3;
    tp_ms_hit_s4 <= ms_hit_s3;
    tp_ms_idx_s4 <= ms_idx_s3;
    tp_ms_pend_s4 <= ms_pend_s3;
    tp_ms_merge_ok_s4 <= ms_merge_ok_s3;
    tp_ms_full_s4 <= ms_full_s3;
    tp_wb_hit_s4 <= wb_hit_s3;
    tp_wb_done_s4 <= wb_done_s3;
    tp_late_free_s4 <= late_free_s3;
    tp_own_any_s4 <= own_any_s3;
    tp_own_open_s4 <= own_open_s3;
    tp_way_freed_s4 <= way_freed_s3;
    tp_late_fill_s4 <= late_fill_s3;
    tp_late_fill_half_s4 <= late_fill_half_s3;
    tp_mnt_more_s4 <= mnt_more_s3;
    tp_mnt_locked_s4 <= mnt_locked_s3;
    tp_quiet_s4 <= tp_quiet_s3;
    tp_plru_s4 <= (tp_fire & tp_touch & (tp_set_s3 == set_s4)) ? plru_new_s4 : plru_s3;
    tp_sectors_s4 <= sectors_s3;
    tp_bank_lsb_s4 <= bank_lsb_s3;
    tp_err_s4 <= err_s3;
    tp_err_uncorr_s4 <= err_uncorr_s3;
    tp_err_way_s4 <= err_way_s3;
    tp_err_tag_s4 <= err_tag_s3;
    tp_dir_entries_s4 <= dir_entries_s3;
    tp_dir_match_s4 <= dir_match_s3;
    tp_dir_use_s4 <= dir_use_s3;
    tp_dir_rcl_s4 <= dir_rcl_s3;
    tp_dir_gpend_s4 <= dir_gpend_s3;
    tp_dir_bad_s4 <= dir_bad_s3;
    tp_dir_line_rcl_s4 <= dir_line_rcl_s3;
    tp_dir_line_rcl_shared_s4 <= dir_line_rcl_shared_s3;
    tp_dir_line_rcl_for_s4 <= dir_line_rcl_for_s3;
    tp_dir_line_rcl_for_tag_s4 <= dir_line_rcl_for_tag_s3;
    tp_dir_line_victim_wait_s4 <= dir_line_victim_wait_s3;
  end

  // Operation fields
  wire [LINE_W-1:0] tp_line = tp_op_s4[OP_LINE_LO+:LINE_W];
  wire [SET_W-1:0] tp_set = tp_line[SET_W-1:0];
  wire [TAG_W-1:0] tp_tag = tp_line[LINE_W-1:SET_W];
  wire [OPC_W-1:0] tp_opc = tp_op_s4[OP_CODE_LO+:OPC_W];
  wire [PART_W-1:0] tp_part = tp_op_s4[OP_PART_LO+:PART_W];
  wire [SRC_W-1:0] tp_src = tp_op_s4[OP_SRC_LO+:SRC_W];
  wire [RID_W-1:0] tp_rid = tp_op_s4[OP_RID_LO+:RID_W];
  wire tp_half = tp_op_s4[OP_HALF];
  wire [63:0] tp_mask = tp_op_s4[OP_MASK_LO+:64];
  wire tp_hwr = tp_op_s4[OP_HWR];
  wire [HSEQ_W-1:0] tp_hseq = tp_op_s4[OP_HSEQ_LO+:HSEQ_W];

  wire tp_queue = tp_cls_s4 == CLS_QUEUE;
  wire tp_is_read = tp_queue & (tp_opc == OPC_READ);
  wire tp_is_write = tp_queue & (tp_opc == OPC_WRITE);

  // An atomic or host request whose own fetch failed is not fetched again. The atomic
  // commits as an error, and the host request is granted with the line as it stands.
  wire tp_at_err = tp_queue & (tp_opc == OPC_ATOMIC) & (|tp_fetch_err_s4);
  wire tp_is_atomic = tp_queue & (tp_opc == OPC_ATOMIC) & ~(|tp_fetch_err_s4);
  wire tp_is_repair = (tp_cls_s4 == CLS_AUX) & (tp_opc == OPC_REPAIR);
  wire tp_is_mnt = (tp_cls_s4 == CLS_MAINT) & (tp_opc == OPC_MAINT);
  wire tp_is_hreq = tp_queue & ((tp_opc == OPC_HOST_RS) | (tp_opc == OPC_HOST_RU));
  wire tp_is_cpl = (tp_cls_s4 == CLS_AUX) & (tp_opc == OPC_COMPL);
  wire tp_is_chunk = tp_is_read | tp_is_write | tp_is_atomic;
  // The failed-fetch mark names the failed halves, and a replacement of the line since
  // the mark was read clears it, so the request fetches again
  wire tp_rp_seen;
  wire [1:0] tp_hreq_mark = tp_fetch_err_s4 & {2{~tp_rp_seen}};
  wire tp_hreq_err = tp_is_hreq & (|tp_hreq_mark);

  // Neither kind takes the way planned for it, and nor does a write-back channel half of
  // an absent line, which goes straight to memory
  wire tp_cpl_absent = tp_is_cpl & (|tp_mask) & ~tp_present_s4;
  wire tp_alloc = tp_alloc_s4 & ~tp_at_err & ~tp_hreq_err & ~tp_cpl_absent;
  wire tp_is_error = ~tp_is_read & ~tp_is_write & ~tp_is_atomic & ~tp_is_repair & ~tp_is_mnt &
      ~tp_is_hreq & ~tp_is_cpl;
  wire tp_mnt_set = tp_op_s4[MNT_SET];
  wire tp_mnt_drop = tp_op_s4[MNT_DROP];

  // Write-back channel data are full-half writes
  wire tp_cpl_data = tp_is_cpl & (|tp_mask);
  wire tp_wlike = tp_is_write | tp_cpl_data;

  // Line state before the access (empty for an allocation)
  wire [7:0] tp_states = tp_present_s4 ? tp_line_states_s4 : 8'd0;
  wire [3:0] tp_dirty = tp_present_s4 ? tp_line_dirty_s4 : 4'd0;
  wire [PART_W-1:0] tp_owner = tp_present_s4 ? tp_line_part_s4 : tp_part;

  // Byte-valid masks of the line and of the victim
  reg [127:0] tp_line_bytes;
  reg [127:0] tp_vic_bytes;
  integer si;

  always @(*) begin
    for (si = 0; si < 4; si = si + 1) begin
      case (tp_states[2*si+:2])
        SEC_VALID: tp_line_bytes[32*si+:32] = {32{1'b1}};
        SEC_PARTIAL: tp_line_bytes[32*si+:32] = mask_rdata[32*si+:32];
        default: tp_line_bytes[32*si+:32] = 32'd0;
      endcase
      case (tp_vic_states_s4[2*si+:2])
        SEC_VALID: tp_vic_bytes[32*si+:32] = {32{tp_vic_dirty_s4[si]}};
        SEC_PARTIAL: tp_vic_bytes[32*si+:32] = mask_rdata[32*si+:32] & {32{tp_vic_dirty_s4[si]}};
        default: tp_vic_bytes[32*si+:32] = 32'd0;
      endcase
    end
  end

  // An MSHR freed in the last cycle has its sectors in the array, so it no longer counts
  wire tp_ms_hit = tp_ms_hit_s4 & ~tp_late_free_s4;
  wire [3:0] tp_ms_pend = tp_late_free_s4 ? 4'd0 : tp_ms_pend_s4;

  wire [63:0] tp_half_bytes = tp_half ? tp_line_bytes[127:64] : tp_line_bytes[63:0];
  wire [1:0] tp_half_pend = tp_half ? tp_ms_pend[3:2] : tp_ms_pend[1:0];
  wire [1:0] tp_half_need = {|tp_mask[63:32], |tp_mask[31:0]};
  wire [3:0] tp_need = tp_half ? {tp_half_need, 2'b00} : {2'b00, tp_half_need};
  wire tp_merge_ok = tp_half ? tp_ms_merge_ok_s4[1] : tp_ms_merge_ok_s4[0];
  wire tp_can_merge = tp_merge_ok & ~(tp_half ? tp_ms_full_s4[1] : tp_ms_full_s4[0]);
  wire tp_bytes_ok = &(tp_half_bytes | ~tp_mask);

  // A host request reads the whole line, so every sector must be valid
  wire tp_line_full = tp_states == {4{SEC_VALID}};
  wire [1:0] tp_hf_halves = {tp_states[7:4] != {2{SEC_VALID}}, tp_states[3:0] != {2{SEC_VALID}}};
  wire [3:0] tp_hf_sectors = {{2{tp_hf_halves[1]}}, {2{tp_hf_halves[0]}}};
  wire [WAIT_W-1:0] tp_wb_reason = tp_wb_done_s4 ? WAIT_NONE : WAIT_WB;

  // Ways that the last three commits gave to new MSHRs. The lookup of the operation now
  // in commit was made before them, so it shows these ways as held by operations in
  // flight, but they are MSHR locks now and their frees will come as events.
  localparam LOCK_HIST = 3;
  reg [LOCK_HIST-1:0] tp_lock_valid_q;
  reg [LOCK_HIST*SET_W-1:0] tp_lock_set_q;
  reg [LOCK_HIST*WAY_W-1:0] tp_lock_way_q;
  reg [NUM_WAYS-1:0] tp_new_locks;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_lock_valid_q <= {LOCK_HIST{1'b0}};
    end else begin
      tp_lock_valid_q <= {tp_lock_valid_q[LOCK_HIST-2:0], ma_valid & ma_new};
    end
  end

  always @(posedge clk) begin
    tp_lock_set_q <= {tp_lock_set_q[(LOCK_HIST-1)*SET_W-1:0], tp_set};
    tp_lock_way_q <= {tp_lock_way_q[(LOCK_HIST-1)*WAY_W-1:0], ma_way};
  end

  always @(*) begin : new_locks
    integer k;
    tp_new_locks = {NUM_WAYS{1'b0}};
    for (k = 0; k < LOCK_HIST; k = k + 1) begin
      if (tp_lock_valid_q[k] && (tp_lock_set_q[k*SET_W+:SET_W] == tp_set)) begin
        tp_new_locks[tp_lock_way_q[k*WAY_W+:WAY_W]] = 1'b1;
      end
    end
  end

  // Every own way is held by an MSHR
  wire tp_way_locked = tp_own_any_s4 & ~|(tp_own_open_s4 & ~tp_new_locks);

  // Outcome from the line state
  reg tp_pre_sb;
  reg [WAIT_W-1:0] tp_pre_reason;
  reg tp_pre_held;
  reg tp_act_hit;
  reg tp_act_merge;
  reg tp_act_add;
  reg tp_act_new;
  reg tp_act_write;
  reg tp_act_atomic;
  reg tp_act_mnt;
  reg tp_act_grant;
  reg tp_act_hfetch;
  reg tp_act_direct;

  always @(*) begin
    tp_pre_sb = 1'b0;
    tp_pre_reason = WAIT_NONE;
    tp_pre_held = 1'b0;
    tp_act_hit = 1'b0;
    tp_act_merge = 1'b0;
    tp_act_add = 1'b0;
    tp_act_new = 1'b0;
    tp_act_write = 1'b0;
    tp_act_atomic = 1'b0;
    tp_act_mnt = 1'b0;
    tp_act_grant = 1'b0;
    tp_act_hfetch = 1'b0;
    tp_act_direct = 1'b0;

    if (tp_hreq_err) begin
      if (tp_ms_hit) begin
        tp_pre_sb = 1'b1;
        tp_pre_reason = WAIT_MSHR;
      end else begin
        tp_act_grant = 1'b1;
      end
    end else if ((tp_is_read | tp_wlike | tp_is_atomic | tp_is_hreq) & ~tp_present_s4) begin
      // An MSHR on an absent line only follows a tag parity error
      if (tp_ms_hit) begin
        tp_pre_sb = 1'b1;
        tp_pre_reason = WAIT_MSHR;
      end else if (tp_cpl_absent) begin
        // The buffer orders it behind any earlier write of the line
        tp_act_direct = 1'b1;
      end else if (tp_wb_hit_s4) begin
        tp_pre_sb = 1'b1;
        tp_pre_reason = tp_wb_reason;
      end else if (~tp_vic_ok_s4) begin
        // Parks when MSHRs hold every own way, unless one of the set was freed since
        // the lookup. Ways held by operations in flight are free within a few cycles.
        tp_pre_sb = 1'b1;
        tp_pre_reason = (tp_way_locked & ~tp_way_freed_s4) ? WAIT_WAY : WAIT_NONE;
        tp_pre_held = tp_own_any_s4 & ~tp_way_locked;
      end else begin
        tp_act_new = tp_is_read | tp_is_atomic;
        tp_act_write = tp_wlike;
        tp_act_hfetch = tp_is_hreq;
      end
    end else if (tp_is_read) begin
      if (|(tp_half_need & tp_half_pend)) begin
        tp_act_merge = tp_can_merge;
        tp_pre_sb = ~tp_can_merge;
        tp_pre_reason = WAIT_MSHR;
      end else if (tp_bytes_ok) begin
        tp_act_hit = 1'b1;
      end else if (tp_wb_hit_s4) begin
        tp_pre_sb = 1'b1;
        tp_pre_reason = tp_wb_reason;
      end else if (tp_ms_hit) begin
        tp_act_add = tp_can_merge;
        tp_pre_sb = ~tp_can_merge;
        tp_pre_reason = WAIT_MSHR;
      end else begin
        tp_act_new = 1'b1;
      end
    end else if (tp_wlike) begin
      if (|(tp_half_need & tp_half_pend)) begin
        tp_pre_sb = 1'b1;
        tp_pre_reason = WAIT_MSHR;
      end else begin
        tp_act_write = 1'b1;
      end
    end else if (tp_is_atomic) begin
      // An atomic waits for a fill in flight like a write. Missing bytes fetch their half
      // without a waiting read, and the atomic waits for that MSHR and runs on its retry.
      if (|(tp_half_need & tp_half_pend)) begin
        tp_pre_sb = 1'b1;
        tp_pre_reason = WAIT_MSHR;
      end else if (tp_bytes_ok) begin
        tp_act_atomic = 1'b1;
      end else if (tp_wb_hit_s4) begin
        tp_pre_sb = 1'b1;
        tp_pre_reason = tp_wb_reason;
      end else if (tp_ms_hit) begin
        tp_act_add = tp_merge_ok;
        tp_pre_sb = ~tp_merge_ok;
        tp_pre_reason = WAIT_MSHR;
      end else begin
        tp_act_new = 1'b1;
      end
    end else if (tp_is_mnt) begin
      // A line step waits for any MSHR of its line. A set step that found no way it
      // could trust, while some may still need work, goes back to try again, or waits for
      // an MSHR of the set when MSHRs hold every such way.
      if (~tp_mnt_set & tp_ms_hit) begin
        tp_pre_sb = 1'b1;
        tp_pre_reason = WAIT_MSHR;
      end else if (tp_mnt_set & ~tp_present_s4 & tp_mnt_more_s4) begin
        tp_pre_sb = 1'b1;
        tp_pre_reason = (tp_mnt_locked_s4 & ~tp_way_freed_s4) ? WAIT_WAY : WAIT_NONE;
      end else begin
        tp_act_mnt = tp_present_s4 & (tp_mnt_drop | (|tp_dirty));
      end
    end else if (tp_is_hreq) begin
      // The grant is read from the array, so a missing byte is fetched first
      if (tp_ms_hit) begin
        tp_pre_sb = 1'b1;
        tp_pre_reason = WAIT_MSHR;
      end else if (tp_line_full) begin
        tp_act_grant = 1'b1;
      end else if (tp_wb_hit_s4) begin
        tp_pre_sb = 1'b1;
        tp_pre_reason = tp_wb_reason;
      end else begin
        tp_act_hfetch = 1'b1;
      end
    end

    // A fill of the entry last cycle is too late for a merge into that half or for an
    // added fetch
    if (tp_late_fill_s4 & ((tp_act_merge & (tp_late_fill_half_s4 == tp_half)) | tp_act_add)) begin
      tp_pre_sb = 1'b1;
      tp_pre_reason = WAIT_MSHR;
      tp_act_merge = 1'b0;
      tp_act_add = 1'b0;
    end
  end

  // Recall-room waiters. Room goes to them first: while one waits, only the waiter woken
  // for the room may take it.
  reg [HNQ_CNT_W-1:0] tp_rcl_wait_q;
  reg tp_rcl_none_q;
  wire tp_rcl_room = rcl_room & (tp_rcl_none_q | tp_rcl_wake_s4);

  // Directory
  wire dh_wait_host;
  wire [WAIT_W-1:0] dh_wait_reason;
  wire dh_wait_write;
  wire dh_wait_recall;
  wire dh_wait_error;
  wire dh_commit_write;
  wire [DIR_WAY_W-1:0] dh_wr_way;
  wire [DE_W-1:0] dh_wr_entry;
  wire dh_rcl_to_shared;
  wire [LINE_W-1:0] dh_rcl_line;
  wire dh_rcl_dir_evict;
  wire [DIR_WAY_W-1:0] dh_err_way;
  wire dh_gnt_exclusive;
  wire dh_cpl_last;
  wire dh_cpl_evict;

  dsy_tag_host #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS)
  ) u_host (
      .is_chunk(tp_is_chunk),
      .is_hreq(tp_is_hreq),
      .is_cpl(tp_is_cpl),
      .hreq_fetch(tp_act_hfetch),
      .opc(tp_opc),
      .scope(tp_op_s4[OP_SCOPE]),
      .line(tp_line),
      .half(tp_half),
      .cpl_op(tp_op_s4[OP_AOP_LO+:HWB_OP_W]),
      .dir_entries(tp_dir_entries_s4),
      .dir_match(tp_dir_match_s4),
      .dir_use(tp_dir_use_s4),
      .dir_rcl(tp_dir_rcl_s4),
      .dir_gpend(tp_dir_gpend_s4),
      .dir_bad(tp_dir_bad_s4),
      .dir_rr_ptr(dir_rr_ptr),
      .line_rcl(tp_dir_line_rcl_s4),
      .line_rcl_shared(tp_dir_line_rcl_shared_s4),
      .line_rcl_for(tp_dir_line_rcl_for_s4),
      .line_rcl_for_tag(tp_dir_line_rcl_for_tag_s4),
      .line_victim_wait(tp_dir_line_victim_wait_s4),
      .rcl_room(tp_rcl_room),
      .wait_host(dh_wait_host),
      .wait_reason(dh_wait_reason),
      .wait_write(dh_wait_write),
      .wait_recall(dh_wait_recall),
      .wait_error(dh_wait_error),
      .commit_write(dh_commit_write),
      .wr_way(dh_wr_way),
      .wr_entry(dh_wr_entry),
      .rcl_to_shared(dh_rcl_to_shared),
      .rcl_line(dh_rcl_line),
      .rcl_dir_evict(dh_rcl_dir_evict),
      .err_way(dh_err_way),
      .gnt_exclusive(dh_gnt_exclusive),
      .cpl_last(dh_cpl_last),
      .cpl_evict(dh_cpl_evict)
  );

  // Resources of this cycle
  wire tp_need_wb = (tp_alloc | tp_act_mnt) & (|tp_vic_dirty_s4);
  wire tp_hseq_bad = tp_hwr & (tp_hseq != tp_hseq_exp_q);
  wire tp_ms_ok = ms_free_valid & ms_part_avail[tp_part];

  // Maintenance write-backs count against the quota of the partition that owns the line.
  // An owner whose quota is zero would never get an entry, so partition 0, which always
  // keeps one, takes its write-backs instead.
  wire [PART_W-1:0] tp_mnt_part = wb_part_zero[tp_owner] ? {PART_W{1'b0}} : tp_owner;
  wire [PART_W-1:0] tp_wb_part = tp_is_mnt ? tp_mnt_part : tp_part;

  // The step that holds the maintenance reservation is known by its set, because the
  // steps of a walk in flight never share one
  reg [SET_W-1:0] tp_rsv_set_q;
  wire tp_mnt_rsv = tp_is_mnt & wb_rsv_mnt & (tp_set == tp_rsv_set_q);
  wire [MAX_PARTS-1:0] tp_wb_avail = tp_mnt_rsv ? wb_mnt_avail : wb_part_avail;
  wire tp_wb_ok = wb_free_valid & tp_wb_avail[tp_wb_part];
  wire tp_wb_short = (tp_need_wb & ~tp_wb_ok) | (tp_act_direct & ~(wb_free_valid & wb_host_avail));
  // Banks are picked here from the registered way parity, because the way is only known
  // late in the mask-read stage
  wire [NUM_BANKS-1:0] tp_bank_all = {4{tp_bank_lsb_s4, ~tp_bank_lsb_s4}};
  wire [NUM_BANKS-1:0] tp_bank_op = tp_bank_all & {{2{tp_sectors_s4[3]}}, {2{tp_sectors_s4[2]}},
      {2{tp_sectors_s4[1]}}, {2{tp_sectors_s4[0]}}};
  wire [NUM_BANKS-1:0] tp_bank_vic = tp_bank_all & {{2{tp_vic_dirty_s4[3]}},
      {2{tp_vic_dirty_s4[2]}}, {2{tp_vic_dirty_s4[1]}}, {2{tp_vic_dirty_s4[0]}}};
  wire [NUM_BANKS-1:0] tp_banks = ((tp_act_hit | tp_act_write | tp_act_atomic) ? tp_bank_op :
      {NUM_BANKS{1'b0}}) |
      (tp_need_wb ? tp_bank_vic : {NUM_BANKS{1'b0}}) |
      (tp_act_grant ? tp_bank_all : {NUM_BANKS{1'b0}});
  wire tp_banks_ok = ~|(tp_banks & ~da_bank_ready);
  wire tp_early_sb = tp_hseq_bad | tp_dep_fail_s4;
  wire tp_host_sb = ~tp_early_sb & dh_wait_host;
  wire tp_ms_need = tp_act_new | tp_act_hfetch;

  wire tp_read_miss = ~tp_is_atomic & (tp_act_merge | tp_act_add | tp_act_new);
  wire tp_fetch = tp_act_add | tp_act_new;

  // An atomic that fetches, and a host request that brings its line in, change the line
  // and the MSHR file as a miss does but go back to wait for that MSHR instead of committing
  wire tp_at_fetch = tp_is_atomic & tp_fetch;
  wire tp_park = tp_at_fetch | tp_act_hfetch;

  always @(*) begin
    if (tp_hseq_bad) begin
      cmt_reason = WAIT_HSEQ;
    end else if (tp_dep_fail_s4) begin
      cmt_reason = WAIT_NONE;
    end else if (dh_wait_host) begin
      cmt_reason = dh_wait_reason;
    end else if (tp_pre_sb) begin
      cmt_reason = tp_pre_reason;
    end else if (tp_ms_need & ~tp_ms_ok) begin
      cmt_reason = WAIT_MSHR_RES;
    end else if (tp_wb_short) begin
      cmt_reason = WAIT_WBB_RES;
    end else if (tp_park & tp_banks_ok) begin
      cmt_reason = WAIT_MSHR;
    end else begin
      cmt_reason = WAIT_NONE;
    end
  end

  wire tp_send_back = tp_early_sb | dh_wait_host | tp_pre_sb | (tp_ms_need & ~tp_ms_ok) |
      tp_wb_short | ~tp_banks_ok;
  wire [MSHR_W-1:0] tp_park_mshr = tp_ms_need ? ms_free_idx : tp_ms_idx_s4;
  wire tp_wait = tp_send_back | tp_park;

  assign tp_fire   = tp_valid_s4 & ~tp_send_back;
  assign tp_commit = tp_fire & ~tp_park;

  // Write-back entry reservations. A half or a step sent back for an entry keeps the next
  // one until it commits or waits for something else. A NONE send-back must not end it,
  // or the kept entry goes back to the partition's traffic at every retry.
  wire tp_sb_wbb = tp_send_back & (cmt_reason == WAIT_WBB_RES);
  wire tp_sb_retry = tp_send_back & ((cmt_reason == WAIT_WBB_RES) | (cmt_reason == WAIT_NONE));

  assign rv_host_hold = tp_valid_s4 & tp_is_cpl & tp_sb_wbb;
  assign rv_host_end  = tp_valid_s4 & tp_is_cpl & ~tp_sb_retry;
  assign rv_mnt_hold  = tp_valid_s4 & tp_is_mnt & tp_sb_wbb & (~wb_rsv_mnt | tp_mnt_rsv);
  assign rv_mnt_part  = tp_wb_part;
  assign rv_mnt_end   = tp_valid_s4 & tp_mnt_rsv & ~tp_sb_retry;

  always @(posedge clk) begin
    if (rv_mnt_hold) begin
      tp_rsv_set_q <= tp_set;
    end
  end

  assign cmt_valid = tp_valid_s4;
  assign cmt_cls = tp_cls_s4;
  assign cmt_idx = tp_idx_s4;
  assign cmt_src = tp_src;
  assign cmt_rid = tp_rid;
  assign cmt_done = tp_commit;
  // A step sent back WBB_RES names the way it acted on in the MSHR field, which the engine
  // keeps with the reservation
  assign cmt_mshr  = (tp_fire & tp_park) ? tp_park_mshr :
      ((tp_send_back & (cmt_reason == WAIT_MSHR)) ? tp_ms_idx_s4 :
      ((tp_is_mnt & tp_sb_wbb) ? {{(MSHR_W - WAY_W) {1'b0}}, tp_way_s4} : {MSHR_W{1'b0}}));

  // Own ways held by operations in flight, which the queue counts toward a set hold
  assign cmt_way_held = tp_valid_s4 & tp_queue & ~tp_early_sb & ~dh_wait_host & tp_pre_held;

  // Halves fetched for an operation that now waits for its own MSHR
  assign cmt_fetch = (tp_fire & tp_park) ? ma_fetch : 2'b00;

  // Response credit back for a send-back or a read that now waits in an MSHR
  wire tp_release = tp_valid_s4 & tp_queue & (tp_wait | tp_read_miss);
  wire [NUM_SRCS-1:0] tp_src_onehot = {{(NUM_SRCS - 1) {1'b0}}, 1'b1} << tp_src;
  assign cmt_rel = tp_release ? tp_src_onehot : {NUM_SRCS{1'b0}};

  assign cm_rsp_valid = tp_commit & tp_queue & (tp_is_write | tp_is_error);
  assign cm_rsp_src = tp_src;
  assign cm_rsp_rid = tp_rid;
  assign cm_rsp_err = tp_is_error;

  // Host-write sequence
  wire tp_hseq_step = tp_commit & tp_is_write & tp_hwr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_hseq_exp_q <= {HSEQ_W{1'b0}};
    end else if (tp_hseq_step) begin
      tp_hseq_exp_q <= tp_hseq_exp_q + 1'b1;
    end
  end

  assign ev_hseq_valid = tp_hseq_step;
  assign ev_hseq_next  = tp_hseq_exp_q + 1'b1;

  // Count of operations whose latest feedback was WAIT_RCL_FULL
  wire tp_rcl_enter = tp_valid_s4 & tp_host_sb & (dh_wait_reason == WAIT_RCL_FULL);
  wire tp_rcl_leave = tp_valid_s4 & tp_queue & tp_rcl_wake_s4;
  wire [HNQ_CNT_W-1:0] tp_rcl_wait_next = tp_rcl_wait_q +
      {{(HNQ_CNT_W - 1) {1'b0}}, tp_rcl_enter} - {{(HNQ_CNT_W - 1) {1'b0}}, tp_rcl_leave};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_rcl_wait_q <= {HNQ_CNT_W{1'b0}};
      tp_rcl_none_q <= 1'b1;
    end else begin
      tp_rcl_wait_q <= tp_rcl_wait_next;
      tp_rcl_none_q <= tp_rcl_wait_next == {HNQ_CNT_W{1'b0}};
    end
  end

  // MSHR request: a new entry, a merge into a pending half, or a fetch added to the other half.
  // Both sectors of a fetched half stay pending, also one that is already valid, because
  // the waiting read is answered from the half as the fill leaves it.
  wire [3:0] tp_half_sectors = tp_half ? 4'b1100 : 4'b0011;

  // A parked fetch has no waiting read
  assign ma_valid = tp_fire & (tp_read_miss | tp_park);
  assign ma_new = tp_ms_need;
  assign ma_idx = tp_ms_need ? ms_free_idx : tp_ms_idx_s4;
  assign ma_line = tp_line;
  assign ma_way = tp_way_s4;
  assign ma_part = tp_part;
  assign ma_pend = tp_act_hfetch ? tp_hf_sectors : (tp_fetch ? tp_half_sectors : 4'd0);
  assign ma_fetch = tp_act_hfetch ? tp_hf_halves : (tp_fetch ? (tp_half ? 2'b10 : 2'b01) : 2'b00);
  assign ma_keep = tp_act_hfetch ? (tp_line_bytes & {{64{tp_hf_halves[1]}}, {64{tp_hf_halves[0]}}}) :
      tp_fetch ? (tp_half ? {tp_half_bytes, 64'd0} : {64'd0, tp_half_bytes}) : 128'd0;
  assign ma_rd_valid = tp_fire & tp_read_miss;
  assign ma_rd_src = tp_src;
  assign ma_rd_rid = tp_rid;
  assign ma_rd_half = tp_half;

  // Dirty victim
  wire [LINE_W-1:0] tp_vic_line = {tp_vic_tag_s4, tp_set};

  // Replacement of a valid line, by a victim choice or a dropping step. The queue clears
  // the failed-fetch marks of the line, and the marks read before that reached it are
  // checked here against the last RP_HIST replacements.
  localparam RP_HIST = 8;
  assign rp_valid = tp_fire & ((tp_alloc & (|tp_vic_states_s4)) | (tp_act_mnt & tp_mnt_drop));
  assign rp_line  = tp_vic_line;

  reg [RP_HIST-1:0] tp_rp_valid_q;
  reg [RP_HIST*LINE_W-1:0] tp_rp_line_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_rp_valid_q <= {RP_HIST{1'b0}};
    end else begin
      tp_rp_valid_q <= {tp_rp_valid_q[RP_HIST-2:0], rp_valid};
    end
  end

  always @(posedge clk) begin
    tp_rp_line_q <= {tp_rp_line_q[(RP_HIST-1)*LINE_W-1:0], rp_line};
  end

  reg tp_rp_match;
  always @(*) begin : rp_match
    integer k;
    tp_rp_match = 1'b0;
    for (k = 0; k < RP_HIST; k = k + 1) begin
      if (tp_rp_valid_q[k] && (tp_rp_line_q[k*LINE_W+:LINE_W] == tp_line)) begin
        tp_rp_match = 1'b1;
      end
    end
  end
  assign tp_rp_seen = tp_rp_match;

  // Dirty victim, or a host half for memory with its data and poison
  assign wa_valid = tp_fire & (tp_need_wb | tp_act_direct);
  assign wa_idx = wb_free_idx;
  assign wa_line = tp_act_direct ? tp_line : tp_vic_line;
  assign wa_part = tp_wb_part;
  assign wa_sectors = tp_act_direct ? tp_half_sectors : tp_vic_dirty_s4;
  assign wa_strb = tp_act_direct ? (tp_half ? {tp_mask, 64'd0} : {64'd0, tp_mask}) : tp_vic_bytes;
  assign wa_direct = tp_act_direct;
  assign wa_data = tp_op_s4[OP_DATA_LO+:OP_DATA_W];
  assign wa_poison = tp_op_s4[OP_HPOISON_LO+:POISON_W];

  // Data-array operation. A miss with a dirty victim sends only the victim reads, and
  // a grant reads its whole line through the victim path into a grant buffer.
  wire tp_gnt_read = tp_fire & tp_act_grant;

  assign dop_valid = tp_fire & (tp_act_hit | tp_act_write | tp_act_atomic | tp_need_wb |
      tp_act_grant);
  assign dop_kind = tp_act_hit ? DOP_READ : (tp_act_write ? DOP_WRITE :
      (tp_act_atomic ? DOP_ATOMIC : DOP_NONE));
  assign dop_set = tp_set;
  assign dop_way = tp_way_s4;
  assign dop_line = tp_line;
  assign dop_half = tp_half;
  assign dop_mask = tp_mask;
  assign dop_vmask = tp_half_bytes & ~{{32{tp_half_pend[1]}}, {32{tp_half_pend[0]}}};
  assign dop_data = tp_op_s4[OP_DATA_LO+:OP_DATA_W];
  assign dop_src = tp_src;
  assign dop_rid = tp_rid;
  assign dop_aop = tp_op_s4[OP_AOP_LO+:AOP_W];
  assign dop_atype = tp_op_s4[OP_ATYPE_LO+:ATYPE_W];
  assign dop_cmp = tp_op_s4[OP_CMP_LO+:OP_CMP_W];
  assign dop_part = tp_part;
  assign dop_vic_valid = (tp_fire & tp_need_wb) | tp_gnt_read;
  assign dop_vic_idx = tp_act_grant ? {1'b1, {(WBB_W - GNT_SLOT_W) {1'b0}}, gnt_free_slot} :
      {1'b0, wb_free_idx};
  assign dop_vic_line = tp_act_grant ? tp_line : tp_vic_line;
  assign dop_vic_sectors = tp_act_grant ? 4'b1111 : tp_vic_dirty_s4;
  // Only the bytes the line holds are checked in a grant after a failed fetch, because
  // the rest of the way may never have been written
  assign dop_vic_vmask = tp_act_grant ? (tp_hreq_err ? (tp_line_bytes |
      {{64{~tp_hreq_mark[1]}}, {64{~tp_hreq_mark[0]}}}) : {128{1'b1}}) : tp_vic_bytes;

  // Host agent
  wire tp_host_fx = tp_valid_s4 & tp_host_sb;
  wire tp_cpl_end = tp_commit & tp_is_cpl & dh_cpl_last;
  // A host request takes its entry at the grant, or as pending at the record that starts
  // its fetch
  wire tp_dir_commit = dh_commit_write & ((tp_commit & (tp_act_grant | tp_is_cpl)) |
      (tp_fire & tp_act_hfetch));

  assign dw_valid = (tp_host_fx & dh_wait_write) | tp_dir_commit;
  assign dw_set = tp_line[DIR_SET_W-1:0];
  assign dw_way = dh_wr_way;
  assign dw_entry = dh_wr_entry;
  assign rcl_push = tp_host_fx & dh_wait_recall;
  assign rcl_to_shared = dh_rcl_to_shared;
  assign rcl_line = dh_rcl_line;
  assign rcl_dir_evict = dh_rcl_dir_evict;
  assign rcl_for_tag = tp_line[LINE_W-1:DIR_SET_W];
  assign gnt_push = tp_gnt_read;
  assign gnt_exclusive = dh_gnt_exclusive;
  assign gnt_line = tp_line;
  assign gnt_txn = tp_op_s4[OP_CMP_LO+:HTXN_W];
  assign eack_push = tp_cpl_end & dh_cpl_evict;
  assign eack_line = tp_line;
  assign eack_txn = tp_op_s4[OP_CMP_LO+:HTXN_W];

  // Recall answers and grant acknowledgements wake the waiters of the directory set
  assign ev_rcl_done_valid = tp_cpl_end;
  assign ev_rcl_done_line = tp_line;

  assign derr_valid = tp_host_fx & dh_wait_error;
  assign derr_addr = {tp_line, 7'd0};
  assign derr_syn = {{(ERR_SYN_W - DIR_WAY_W) {1'b0}}, dh_err_way};

  // New sector states, dirty bits and byte masks
  wire [63:0] tp_new_half_bytes = tp_half_bytes | tp_mask;
  wire [127:0] tp_new_bytes = tp_half ? {tp_new_half_bytes, tp_line_bytes[63:0]} :
      {tp_line_bytes[127:64], tp_new_half_bytes};
  wire [3:0] tp_repair_sectors = tp_op_s4[OP_MASK_LO+:4];
  wire [3:0] tp_repair_partial = tp_op_s4[OP_MASK_LO+4+:4];
  reg [7:0] tp_new_states;
  reg [3:0] tp_new_dirty;
  reg [127:0] tp_new_mask;

  always @(*) begin
    tp_new_states = tp_states;
    tp_new_dirty  = tp_dirty;
    for (si = 0; si < 4; si = si + 1) begin
      if ((tp_act_write | tp_act_atomic) & tp_need[si]) begin
        tp_new_states[2*si+:2] = (&tp_new_bytes[32*si+:32]) ? SEC_VALID : SEC_PARTIAL;
        tp_new_dirty[si] = 1'b1;
      end
      if ((tp_fetch & tp_half_sectors[si]) | (tp_act_hfetch & tp_hf_sectors[si])) begin
        tp_new_states[2*si+:2] = SEC_VALID;
      end
      if (tp_is_repair & tp_repair_sectors[si]) begin
        tp_new_states[2*si+:2] = tp_repair_partial[si] ? SEC_PARTIAL : SEC_INVALID;
        tp_new_dirty[si] = tp_dirty[si] & tp_repair_partial[si];
      end
      tp_new_mask[32*si+:32] = (tp_new_states[2*si+:2] == SEC_PARTIAL) ?
          tp_new_bytes[32*si+:32] : mask_rdata[32*si+:32];
    end
    if (tp_act_mnt) begin
      tp_new_dirty = 4'd0;
      if (tp_mnt_drop) begin
        tp_new_states = 8'd0;
      end
    end
  end

  // Repairs keep the stored partial masks, which no access has rewritten since the miss
  // A set step names its set only, so the tag comes from the way it acts on
  wire [TAG_W-1:0] tp_tag_eff = tp_is_mnt ? tp_vic_tag_s4 : tp_tag;
  wire [TE_MAIN_W-1:0] tp_new_main = {tp_new_states, tp_owner, tp_tag_eff};

  assign tag_we_s4 = tp_fire & (tp_act_write | tp_act_atomic | tp_fetch | tp_act_hfetch |
      (tp_is_repair & tp_present_s4) | tp_act_mnt);
  assign tag_wdata_s4 = {^tp_new_dirty, ^tp_new_main, tp_new_dirty, tp_new_main};
  assign mask_we_s4 = tp_fire & tp_act_write;
  assign mask_wdata_s4 = tp_new_mask;

  // Forwarding view
  assign tp_touch = (tp_is_read | tp_wlike | tp_is_atomic | tp_is_hreq) &
      (tp_present_s4 | tp_alloc);
  assign valid_s4 = tp_valid_s4;
  assign set_s4 = tp_set;
  assign way_s4 = tp_way_s4;
  assign has_way_s4 = tp_present_s4 | tp_alloc;
  assign twr_s4 = tp_valid_s4 & (tp_present_s4 | tp_alloc_s4) & ~tp_quiet_s4;

  // An invalidating step is forwarded like a replacement, so a younger access to the
  // dropped line sees it absent and, if it was dirty, in the write-back buffer
  assign alloc_s4 = tp_alloc | (tp_act_mnt & tp_mnt_drop);
  assign vic_wb_s4 = tp_need_wb;
  assign touch_s4 = tp_touch;
  assign commit_s4 = tp_fire;

  dsy_tag_plru_touch #(
      .NUM_WAYS(NUM_WAYS)
  ) u_plru_touch (
      .plru_in(tp_plru_s4),
      .way(tp_way_s4),
      .plru_out(plru_new_s4)
  );

  // Maintenance step result
  assign mnt_more = tp_is_mnt & tp_mnt_set & tp_mnt_more_s4;
  assign mnt_wb = tp_commit & tp_is_mnt & tp_need_wb;
  assign mnt_drop = tp_commit & tp_act_mnt & tp_mnt_drop;

  // Statistics
  assign st_slot_valid = tp_valid_s4 & tp_queue;
  assign st_slot_part = tp_part;
  assign st_hit = tp_commit & tp_act_hit;
  assign st_miss = tp_commit & tp_read_miss;

  // Tag parity event, logged by a committing operation that saw it
  assign err_valid = tp_fire & tp_err_s4;
  assign err_uncorr = tp_err_uncorr_s4;
  assign err_addr = {tp_err_tag_s4, tp_set, 7'd0};
  assign err_syn = {{(ERR_SYN_W - WAY_W) {1'b0}}, tp_err_way_s4};

  // Commit stream
  reg [CS_OUT_W-1:0] tp_outcome;

  always @(*) begin
    if (tp_is_repair) begin
      tp_outcome = CS_REPAIR;
    end else if (tp_is_mnt) begin
      tp_outcome = CS_MAINT;
    end else if (tp_is_error) begin
      tp_outcome = CS_ERROR;
    end else if (tp_wlike) begin
      tp_outcome = CS_WRITE;
    end else if (tp_is_atomic) begin
      tp_outcome = CS_ATOMIC;
    end else if (tp_is_hreq | tp_is_cpl) begin
      tp_outcome = CS_HOST;
    end else if (tp_act_hit) begin
      tp_outcome = CS_HIT;
    end else begin
      tp_outcome = CS_MISS;
    end
  end

  wire tp_rec = tp_valid_s4;
  wire tp_has_data = tp_wlike | (tp_opc == OPC_ATOMIC);

  // A maintenance record names the line acted on and what was done to it
  wire [LINE_W-1:0] tp_rec_line = (tp_is_mnt & tp_act_mnt) ? {tp_vic_tag_s4, tp_set} : tp_line;
  wire [PART_W-1:0] tp_rec_part = (tp_is_mnt & tp_commit) ? tp_owner : tp_part;
  wire [63:0] tp_mnt_mask = tp_commit ? {59'd0, mnt_drop, (tp_need_wb ? tp_vic_dirty_s4 : 4'd0)} :
      64'd0;
  wire [63:0] tp_rec_mask = tp_is_mnt ? tp_mnt_mask : tp_mask;

  assign cs_valid = tp_commit;
  assign cs_sb_valid = tp_valid_s4 & tp_wait;
  assign cs_sb_reason = cs_sb_valid ? cmt_reason : {WAIT_W{1'b0}};
  assign cs_opc = tp_rec ? tp_opc : {OPC_W{1'b0}};
  assign cs_outcome = tp_commit ? tp_outcome : {CS_OUT_W{1'b0}};
  assign cs_src = tp_rec ? tp_src : {SRC_W{1'b0}};
  assign cs_rid = tp_rec ? tp_rid : {RID_W{1'b0}};
  assign cs_part = tp_rec ? tp_rec_part : {PART_W{1'b0}};
  assign cs_line = tp_rec ? tp_rec_line : {LINE_W{1'b0}};
  assign cs_half = tp_rec & tp_half;
  assign cs_mask = tp_rec ? tp_rec_mask : 64'd0;
  assign cs_data = (tp_rec & tp_has_data) ? dop_data : {HALF_W{1'b0}};
  assign cs_hwr = tp_rec & tp_hwr;
  assign cs_hseq = tp_rec ? tp_hseq : {HSEQ_W{1'b0}};

  // Atomic fields, only on a committed ATOMIC record
  wire tp_atomic_rec = tp_commit & (tp_outcome == CS_ATOMIC);
  wire tp_cas_rec = tp_atomic_rec & (dop_aop == AOP_CAS);
  wire tp_cas_wide = (dop_atype == ATYPE_I64);

  // The compare value is low-aligned, zero above a 32-bit operand
  assign cs_aop = tp_atomic_rec ? dop_aop : {AOP_W{1'b0}};
  assign cs_atype = tp_atomic_rec ? dop_atype : {ATYPE_W{1'b0}};
  assign cs_cmp = tp_cas_rec ? {tp_cas_wide ? dop_cmp[63:32] : 32'd0, dop_cmp[31:0]} :
      {OP_CMP_W{1'b0}};

endmodule
