// Tag pipeline of the slice: one lookup per cycle through issue, RAM read, compare,
// mask read with victim choice, and commit, which is the serialization point.
// Younger operations of a set track the ways that older operations in flight have
// touched or replaced, so a set conflict is resolved by forwarding and never stalls.
// Anything that cannot proceed at commit goes back to its ordering-queue entry.
module dsy_tag_pipe (
    clk,
    rst_n,
    init_done,
    cfg_way_mask,
    iss_valid,
    iss_cls,
    iss_idx,
    iss_op,
    iss_set,
    iss_retry,
    iss_fetch_err,
    iss_rcl_wake,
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
    mnt_ways,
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
    dir_entries,
    dir_match,
    dir_use,
    dir_rcl,
    dir_gpend,
    dir_bad,
    dir_rr_ptr,
    dir_line_rcl,
    dir_line_rcl_shared,
    dir_line_rcl_for,
    dir_line_rcl_for_tag,
    dir_line_victim_wait,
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
    ev_ms_fill_valid,
    ev_ms_fill_idx,
    ev_ms_fill_half,
    ev_ms_free_valid,
    ev_ms_free_idx,
    ev_ms_free_set,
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
    err_syn
);

  parameter CAPACITY_KIB = 1024;
  parameter NUM_WAYS = 16;
  parameter NUM_PORTS = 8;
  parameter NUM_MSHRS = 128;
  parameter NUM_PARTS = 8;

  `include "dsy_params.vh"
  `include "dsy_defs.vh"

  // Tag entry: tag, owner, sector states, dirty sectors, parity over each group
  localparam TE_STATE_LO = TAG_W + PART_W;
  localparam TE_DIRTY_LO = TE_STATE_LO + 8;
  localparam TE_PAR_MAIN = TE_DIRTY_LO + 4;
  localparam TE_PAR_DIRTY = TE_PAR_MAIN + 1;
  localparam TE_W = TE_PAR_DIRTY + 1;

  localparam SEC_ILLEGAL = 2'd3;

  localparam MASK_ADDR_W = SET_W + WAY_W;
  localparam MASK_GROUP_WAYS = 4;
  localparam MASK_GROUPS = NUM_WAYS / MASK_GROUP_WAYS;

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
  input [(NUM_WAYS+1)*SET_W-1:0] iss_set;
  // Retries need nothing that a new issue does not
  /* verilator lint_off UNUSEDSIGNAL */
  input iss_retry;
  /* verilator lint_on UNUSEDSIGNAL */
  input [1:0] iss_fetch_err;
  input iss_rcl_wake;

  // Commit feedback
  output cmt_valid;
  output [CLS_W-1:0] cmt_cls;
  output [HNQ_W-1:0] cmt_idx;
  output [SRC_W-1:0] cmt_src;
  output [RID_W-1:0] cmt_rid;
  output cmt_done;
  output [WAIT_W-1:0] cmt_reason;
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
  output [NUM_WAYS-1:0] mnt_ways;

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
  input [2-1:0] lk_ms_full;
  input [NUM_WAYS-1:0] lk_ms_way_lock;
  input lk_wb_hit;

  // Directory lookup, answered with the set as the mask-read stage sees it
  output dir_lk_valid;
  output [LINE_W-1:0] dir_lk_line;
  input [DIR_WAYS*DE_W-1:0] dir_entries;
  input [DIR_WAYS-1:0] dir_match;
  input [DIR_WAYS-1:0] dir_use;
  input [DIR_WAYS-1:0] dir_rcl;
  input [DIR_WAYS-1:0] dir_gpend;
  input [DIR_WAYS-1:0] dir_bad;

  // Host agent status and commit requests
  input [DIR_WAY_W-1:0] dir_rr_ptr;
  input dir_line_rcl;
  input dir_line_rcl_shared;
  input dir_line_rcl_for;
  input [DIR_TAG_W-1:0] dir_line_rcl_for_tag;
  input dir_line_victim_wait;
  input rcl_room;
  input [GNT_SLOT_W-1:0] gnt_free_slot;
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

  // Unit events
  input ev_ms_fill_valid;
  input [MSHR_W-1:0] ev_ms_fill_idx;
  input ev_ms_fill_half;
  input ev_ms_free_valid;
  input [MSHR_W-1:0] ev_ms_free_idx;
  input [SET_W-1:0] ev_ms_free_set;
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
  output [4-1:0] wa_sectors;
  output [128-1:0] wa_strb;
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
  output [VIC_ID_W-1:0] dop_vic_idx;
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

  // Commit stream, read only by the bound testbench monitor
  /* verilator lint_off UNUSEDSIGNAL */
  wire cs_valid;
  wire [OPC_W-1:0] cs_opc;
  wire [CS_OUT_W-1:0] cs_outcome;
  wire [SRC_W-1:0] cs_src;
  wire [RID_W-1:0] cs_rid;
  wire [PART_W-1:0] cs_part;
  wire [LINE_W-1:0] cs_line;
  wire cs_half;
  wire [64-1:0] cs_mask;
  wire [HALF_W-1:0] cs_data;
  wire cs_hwr;
  wire [HSEQ_W-1:0] cs_hseq;
  wire [AOP_W-1:0] cs_aop;
  wire [ATYPE_W-1:0] cs_atype;
  wire [OP_CMP_W-1:0] cs_cmp;
  wire cs_sb_valid;
  wire [WAIT_W-1:0] cs_sb_reason;
  /* verilator lint_on UNUSEDSIGNAL */

  // Commit-stage view for forwarding and RAM writes
  wire tp_valid_s4;
  wire [SET_W-1:0] tp_set_s4;
  wire [WAY_W-1:0] tp_way_s4;
  wire tp_has_way_s4;
  wire tp_twr_s4;
  wire tp_alloc_s4;
  wire tp_vic_wb_s4;
  wire tp_touch_s4;
  wire [PLRU_W-1:0] tp_plru_new_s4;
  wire tp_commit_s4;
  wire tp_tag_we_s4;
  wire [TE_W-1:0] tp_tag_wdata_s4;
  wire tp_mask_we_s4;
  wire [128-1:0] tp_mask_wdata_s4;

  // Reset walk over every mask entry, clearing tags and PLRU on the way
  reg tp_walk_busy_q;
  reg tp_init_done_q;
  reg [MASK_ADDR_W-1:0] tp_walk_idx_q;
  wire [MASK_ADDR_W-1:0] tp_walk_next = tp_walk_idx_q + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_walk_busy_q <= 1'b1;
      tp_init_done_q <= 1'b0;
      tp_walk_idx_q  <= {MASK_ADDR_W{1'b0}};
    end else if (tp_walk_busy_q) begin
      tp_walk_idx_q <= tp_walk_next;
      if (&tp_walk_idx_q) begin
        tp_walk_busy_q <= 1'b0;
        tp_init_done_q <= 1'b1;
      end
    end
  end

  assign init_done = tp_init_done_q;

  // RAM addresses that come from the stage registers, set in the stages below
  wire [SET_W-1:0] tp_wr_set_next;
  wire [SET_W-1:0] tp_set_s1;
  wire [NUM_WAYS-1:0] tp_way_sel_s3;

  // Issue stage. The set comes in one copy per way, and the last copy serves the PLRU
  // RAM and the compare.
  wire [SET_W-1:0] tp_set_s0 = iss_set[NUM_WAYS*SET_W+:SET_W];

  // A younger operation of the same set never picks the way of the operation in commit.
  // A replaced line and a PLRU update count only if the commit happens.
  wire [NUM_WAYS-1:0] tp_way_onehot_s4 = {{(NUM_WAYS - 1) {1'b0}}, 1'b1} << tp_way_s4;
  wire tp_fwd_excl_s4 = tp_valid_s4 & tp_has_way_s4;
  wire tp_fwd_repl_s4 = tp_commit_s4 & tp_alloc_s4;
  wire tp_fwd_plru_s4 = tp_commit_s4 & tp_touch_s4;

  // Ways whose tag entry an older operation may rewrite, for maintenance set steps, which
  // read every way of the set and cannot rely on per-line order
  wire tp_fwd_twr_s4 = tp_twr_s4;

  wire tp_same_s0 = tp_set_s0 == tp_set_s4;

  reg tp_valid_s1;
  reg [CLS_W-1:0] tp_cls_s1;
  reg [HNQ_W-1:0] tp_idx_s1;
  reg [1:0] tp_fetch_err_s1;
  reg tp_rcl_wake_s1;
  reg [OP_W-1:0] tp_op_s1;
  reg [NUM_WAYS-1:0] tp_excl_s1;
  reg [NUM_WAYS-1:0] tp_repl_s1;
  reg [NUM_WAYS-1:0] tp_repl_wb_s1;
  reg [NUM_WAYS-1:0] tp_clean_wb_s1;
  reg [NUM_WAYS-1:0] tp_twr_s1;
  reg tp_plru_fwd_s1;
  reg [PLRU_W-1:0] tp_plru_fwd_data_s1;
  reg [LINE_W-1:0] tp_dir_line_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_valid_s1 <= 1'b0;
    end else begin
      tp_valid_s1 <= iss_valid;
    end
  end

  always @(posedge clk) begin
    tp_cls_s1 <= iss_cls;
    tp_idx_s1 <= iss_idx;
    tp_fetch_err_s1 <= iss_fetch_err;
    tp_rcl_wake_s1 <= iss_rcl_wake;
    tp_op_s1 <= iss_op;
    tp_excl_s1 <= (tp_fwd_excl_s4 & tp_same_s0) ? tp_way_onehot_s4 : {NUM_WAYS{1'b0}};
    tp_repl_s1 <= (tp_fwd_repl_s4 & tp_same_s0) ? tp_way_onehot_s4 : {NUM_WAYS{1'b0}};
    tp_repl_wb_s1 <= (tp_fwd_repl_s4 & tp_vic_wb_s4 & tp_same_s0) ?
        tp_way_onehot_s4 : {NUM_WAYS{1'b0}};
    tp_clean_wb_s1 <= (mnt_wb & tp_same_s0) ? tp_way_onehot_s4 : {NUM_WAYS{1'b0}};
    tp_twr_s1 <= (tp_fwd_twr_s4 & tp_same_s0) ? tp_way_onehot_s4 : {NUM_WAYS{1'b0}};
    tp_plru_fwd_s1 <= tp_fwd_plru_s4 & tp_same_s0;
    tp_plru_fwd_data_s1 <= tp_plru_new_s4;
  end

  // The directory reads the set on every one of its macros in the next stage, so it gets
  // its own copy of the line, which synthesis must not merge with the stage register
  (* keep *)
  always @(posedge clk) begin
    tp_dir_line_s1 <= iss_op[OP_LINE_LO+:LINE_W];
  end

  // Tag and PLRU RAMs
  wire [NUM_WAYS*TE_W-1:0] tp_tag_rdata;
  wire [PLRU_W-1:0] tp_plru_rdata;
  wire [WAY_W-1:0] tp_walk_way = tp_walk_idx_q[WAY_W-1:0];

  genvar gw;
  generate
    for (gw = 0; gw < NUM_WAYS; gw = gw + 1) begin : g_way
      reg [SET_W-1:0] tp_wr_set_q;

      // Each way's RAMs get their own copy of the write and read sets, because one
      // register or gate cannot drive the address pins of every macro in the set.
      // The keep attribute stops synthesis from merging the copies back into one.
      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tp_wr_set_q <= {SET_W{1'b0}};
        end else begin
          tp_wr_set_q <= tp_wr_set_next;
        end
      end

      dsy_ram_1r1w #(
          .DEPTH(NUM_SETS),
          .WIDTH(TE_W)
      ) u_tag_ram (
          .clk(clk),
          .we(tp_walk_busy_q | (tp_tag_we_s4 & (tp_way_s4 == gw))),
          .waddr(tp_wr_set_q),
          .wdata(tp_walk_busy_q ? {TE_W{1'b0}} : tp_tag_wdata_s4),
          .re(iss_valid),
          .raddr(iss_set[gw*SET_W+:SET_W]),
          .rdata(tp_tag_rdata[gw*TE_W+:TE_W])
      );
    end
  endgenerate

  // Mask RAMs in groups of ways. Every way is read in the compare stage, the mask-read
  // stage registers one mask per group next to its macros, and the commit stage ORs the
  // group registers. A way whose mask an older operation in flight may still rewrite is
  // never picked (it is excluded, or the line is no longer present), so the early read
  // needs no forwarding.
  wire [NUM_WAYS-1:0] tp_mask_we;
  wire [128-1:0] tp_mask_wdata = tp_walk_busy_q ? 128'd0 : tp_mask_wdata_s4;
  wire [MASK_GROUPS*128-1:0] tp_mask_groups_s4;

  generate
    for (gw = 0; gw < NUM_WAYS; gw = gw + 1) begin : g_mask_we
      assign tp_mask_we[gw] = tp_walk_busy_q ? (tp_walk_way == gw) :
          (tp_mask_we_s4 & (tp_way_s4 == gw));
    end
  endgenerate

  genvar gg;
  generate
    for (gg = 0; gg < MASK_GROUPS; gg = gg + 1) begin : g_mask_group
      dsy_tag_mask_group #(
          .NUM_SETS  (NUM_SETS),
          .GROUP_WAYS(MASK_GROUP_WAYS)
      ) u_mask_group (
          .clk(clk),
          .rst_n(rst_n),
          .we(tp_mask_we[gg*MASK_GROUP_WAYS+:MASK_GROUP_WAYS]),
          .wr_set_next(tp_wr_set_next),
          .wdata(tp_mask_wdata),
          .rd_valid_next(tp_valid_s1),
          .rd_set_next(tp_set_s1),
          .way_sel(tp_way_sel_s3[gg*MASK_GROUP_WAYS+:MASK_GROUP_WAYS]),
          .mask(tp_mask_groups_s4[gg*128+:128])
      );
    end
  endgenerate

  reg [SET_W-1:0] tp_plru_wr_set_q;

  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_plru_wr_set_q <= {SET_W{1'b0}};
    end else begin
      tp_plru_wr_set_q <= tp_wr_set_next;
    end
  end

  dsy_ram_1r1w #(
      .DEPTH(NUM_SETS),
      .WIDTH(PLRU_W)
  ) u_plru_ram (
      .clk(clk),
      .we(tp_walk_busy_q | tp_fwd_plru_s4),
      .waddr(tp_plru_wr_set_q),
      .wdata(tp_walk_busy_q ? {PLRU_W{1'b0}} : tp_plru_new_s4),
      .re(iss_valid),
      .raddr(tp_set_s0),
      .rdata(tp_plru_rdata)
  );

  // RAM read stage
  wire [LINE_W-1:0] tp_line_s1 = tp_op_s1[OP_LINE_LO+:LINE_W];
  assign tp_set_s1 = tp_line_s1[SET_W-1:0];
  wire tp_same_s1 = tp_set_s1 == tp_set_s4;
  wire [PLRU_W-1:0] tp_plru_s1 = tp_plru_fwd_s1 ? tp_plru_fwd_data_s1 : tp_plru_rdata;

  assign lk_valid = tp_valid_s1;
  assign lk_line = tp_line_s1;
  assign dir_lk_valid = tp_valid_s1;
  assign dir_lk_line = tp_dir_line_s1;

  reg tp_valid_s2;
  reg [CLS_W-1:0] tp_cls_s2;
  reg [HNQ_W-1:0] tp_idx_s2;
  reg [1:0] tp_fetch_err_s2;
  reg tp_rcl_wake_s2;
  reg [OP_W-1:0] tp_op_s2;
  reg [NUM_WAYS-1:0] tp_excl_s2;
  reg [NUM_WAYS-1:0] tp_repl_s2;
  reg [NUM_WAYS-1:0] tp_repl_wb_s2;
  reg [NUM_WAYS-1:0] tp_clean_wb_s2;
  reg [NUM_WAYS-1:0] tp_twr_s2;
  reg [PLRU_W-1:0] tp_plru_s2;
  reg [NUM_WAYS*TE_W-1:0] tp_ways_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_valid_s2 <= 1'b0;
    end else begin
      tp_valid_s2 <= tp_valid_s1;
    end
  end

  always @(posedge clk) begin
    tp_cls_s2 <= tp_cls_s1;
    tp_idx_s2 <= tp_idx_s1;
    tp_fetch_err_s2 <= tp_fetch_err_s1;
    tp_rcl_wake_s2 <= tp_rcl_wake_s1;
    tp_op_s2 <= tp_op_s1;
    tp_excl_s2 <= tp_excl_s1 | ((tp_fwd_excl_s4 & tp_same_s1) ?
        tp_way_onehot_s4 : {NUM_WAYS{1'b0}});
    tp_repl_s2 <= tp_repl_s1 | ((tp_fwd_repl_s4 & tp_same_s1) ?
        tp_way_onehot_s4 : {NUM_WAYS{1'b0}});
    tp_repl_wb_s2 <= tp_repl_wb_s1 | ((tp_fwd_repl_s4 & tp_vic_wb_s4 & tp_same_s1) ?
        tp_way_onehot_s4 : {NUM_WAYS{1'b0}});
    tp_clean_wb_s2 <= tp_clean_wb_s1 | ((mnt_wb & tp_same_s1) ? tp_way_onehot_s4 :
        {NUM_WAYS{1'b0}});
    tp_twr_s2 <= tp_twr_s1 | ((tp_fwd_twr_s4 & tp_same_s1) ? tp_way_onehot_s4 : {NUM_WAYS{1'b0}});
    tp_plru_s2 <= (tp_fwd_plru_s4 & tp_same_s1) ? tp_plru_new_s4 : tp_plru_s1;
    tp_ways_s2 <= tp_tag_rdata;
  end

  // Compare and way select
  wire [LINE_W-1:0] tp_line_s2 = tp_op_s2[OP_LINE_LO+:LINE_W];
  wire [SET_W-1:0] tp_set_s2 = tp_line_s2[SET_W-1:0];
  wire [TAG_W-1:0] tp_tag_s2 = tp_line_s2[LINE_W-1:SET_W];
  wire tp_same_s2 = tp_set_s2 == tp_set_s4;

  // Parity, sector occupancy and tag match per way
  reg [NUM_WAYS-1:0] tp_way_valid_s2;
  reg [NUM_WAYS-1:0] tp_match_s2;
  reg [NUM_WAYS-1:0] tp_err_main_s2;
  reg [NUM_WAYS-1:0] tp_err_dirty_s2;
  reg [TE_W-1:0] tp_entry_s2;
  reg [7:0] tp_states_s2;
  reg tp_illegal_s2;
  integer wi;
  integer si;

  always @(*) begin
    tp_way_valid_s2 = {NUM_WAYS{1'b0}};
    tp_match_s2 = {NUM_WAYS{1'b0}};
    tp_err_main_s2 = {NUM_WAYS{1'b0}};
    tp_err_dirty_s2 = {NUM_WAYS{1'b0}};
    for (wi = 0; wi < NUM_WAYS; wi = wi + 1) begin
      tp_entry_s2   = tp_ways_s2[wi*TE_W+:TE_W];
      tp_states_s2  = tp_entry_s2[TE_STATE_LO+:8];
      tp_illegal_s2 = 1'b0;
      for (si = 0; si < 4; si = si + 1) begin
        tp_illegal_s2 = tp_illegal_s2 | (tp_states_s2[2*si+:2] == SEC_ILLEGAL);
      end
      tp_err_main_s2[wi] = (^tp_entry_s2[TE_DIRTY_LO-1:0]) ^ tp_entry_s2[TE_PAR_MAIN] |
          tp_illegal_s2;
      tp_err_dirty_s2[wi] = (^tp_entry_s2[TE_DIRTY_LO+:4]) ^ tp_entry_s2[TE_PAR_DIRTY];
      tp_way_valid_s2[wi] = ~tp_err_main_s2[wi] & ~tp_err_dirty_s2[wi] & (|tp_states_s2);
      tp_match_s2[wi] = tp_way_valid_s2[wi] & (tp_entry_s2[TAG_W-1:0] == tp_tag_s2);
    end
  end

  // Hit way, lowest if a corrupted set matches twice
  reg [WAY_W-1:0] tp_hit_way_s2;

  always @(*) begin
    tp_hit_way_s2 = {WAY_W{1'b0}};
    for (wi = NUM_WAYS - 1; wi >= 0; wi = wi - 1) begin
      if (tp_match_s2[wi]) begin
        tp_hit_way_s2 = wi[WAY_W-1:0];
      end
    end
  end

  // Lines of the set that a maintenance set step must handle
  wire [NUM_WAYS-1:0] tp_mnt_ways_s2 = tp_op_s2[MNT_WAYS_LO+:NUM_WAYS];
  wire [PART_W-1:0] tp_part_s2 = tp_op_s2[OP_PART_LO+:PART_W];
  wire [LINE_W-1:0] tp_mnt_lo_s2 = tp_op_s2[MNT_LO_LO+:LINE_W];
  wire [LINE_W-1:0] tp_mnt_hi_s2 = tp_op_s2[MNT_HI_LO+:LINE_W];
  reg [NUM_WAYS-1:0] tp_mnt_work_s2;
  reg [LINE_W-1:0] tp_mnt_line_s2;
  reg [PART_W-1:0] tp_mnt_owner_s2;
  reg [3:0] tp_mnt_dirty_s2;

  always @(*) begin
    for (wi = 0; wi < NUM_WAYS; wi = wi + 1) begin
      tp_mnt_line_s2 = {tp_ways_s2[wi*TE_W+:TAG_W], tp_set_s2};
      tp_mnt_owner_s2 = tp_ways_s2[wi*TE_W+TAG_W+:PART_W];
      tp_mnt_dirty_s2 = tp_ways_s2[wi*TE_W+TE_DIRTY_LO+:4];
      tp_mnt_work_s2[wi] = tp_way_valid_s2[wi] & tp_mnt_ways_s2[wi] &
          (~tp_op_s2[MNT_PART] | (tp_mnt_owner_s2 == tp_part_s2)) &
          (~tp_op_s2[MNT_RANGE] | ((tp_mnt_line_s2 >= tp_mnt_lo_s2) &
          (tp_mnt_line_s2 <= tp_mnt_hi_s2))) &
          (tp_op_s2[MNT_DROP] | (|tp_mnt_dirty_s2));
    end
  end

  // Lookup answers with the events of this cycle applied
  wire tp_ms_free_now_s2 = ev_ms_free_valid & (ev_ms_free_idx == lk_ms_idx);
  wire tp_ms_fill_now_s2 = ev_ms_fill_valid & (ev_ms_fill_idx == lk_ms_idx);
  wire tp_ms_hit_s2 = lk_ms_hit & ~tp_ms_free_now_s2;
  // A fill also closes the halves that could only add a fetch, because the entry may be
  // ending (after a memory read error it will not fetch again)
  wire [1:0] tp_add_only_s2 = ~{|lk_ms_pend[3:2], |lk_ms_pend[1:0]};
  wire [1:0] tp_fill_half_s2 = (ev_ms_fill_half ? 2'b10 : 2'b01) | tp_add_only_s2;
  wire tp_wb_done_now_s2 = ev_wb_done_valid & (ev_wb_done_line == tp_line_s2);

  reg tp_valid_s3;
  reg [CLS_W-1:0] tp_cls_s3;
  reg [HNQ_W-1:0] tp_idx_s3;
  reg [1:0] tp_fetch_err_s3;
  reg tp_rcl_wake_s3;
  reg [OP_W-1:0] tp_op_s3;
  reg [NUM_WAYS-1:0] tp_excl_s3;
  reg [NUM_WAYS-1:0] tp_repl_s3;
  reg [NUM_WAYS-1:0] tp_repl_wb_s3;
  reg [NUM_WAYS-1:0] tp_clean_wb_s3;
  reg [NUM_WAYS-1:0] tp_twr_s3;
  reg [NUM_WAYS-1:0] tp_mnt_work_s3;
  reg [PLRU_W-1:0] tp_plru_s3;
  reg [NUM_WAYS*TE_W-1:0] tp_ways_s3;
  reg [NUM_WAYS-1:0] tp_way_valid_s3;
  reg [NUM_WAYS-1:0] tp_err_main_s3;
  reg [NUM_WAYS-1:0] tp_err_dirty_s3;
  reg tp_hit_s3;
  reg [WAY_W-1:0] tp_hit_way_s3;
  reg tp_ms_hit_s3;
  reg [MSHR_W-1:0] tp_ms_idx_s3;
  reg [3:0] tp_ms_pend_s3;
  reg [1:0] tp_ms_merge_ok_s3;
  reg [1:0] tp_ms_full_s3;
  reg [NUM_WAYS-1:0] tp_way_lock_s3;
  reg tp_wb_hit_s3;
  reg tp_wb_done_s3;
  reg tp_set_free_s3;
  reg tp_same_set_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_valid_s3 <= 1'b0;
    end else begin
      tp_valid_s3 <= tp_valid_s2;
    end
  end

  always @(posedge clk) begin
    tp_cls_s3 <= tp_cls_s2;
    tp_idx_s3 <= tp_idx_s2;
    tp_fetch_err_s3 <= tp_fetch_err_s2;
    tp_rcl_wake_s3 <= tp_rcl_wake_s2;
    tp_op_s3 <= tp_op_s2;
    tp_excl_s3 <= tp_excl_s2 | ((tp_fwd_excl_s4 & tp_same_s2) ?
        tp_way_onehot_s4 : {NUM_WAYS{1'b0}});
    tp_repl_s3 <= tp_repl_s2 | ((tp_fwd_repl_s4 & tp_same_s2) ?
        tp_way_onehot_s4 : {NUM_WAYS{1'b0}});
    tp_repl_wb_s3 <= tp_repl_wb_s2 | ((tp_fwd_repl_s4 & tp_vic_wb_s4 & tp_same_s2) ?
        tp_way_onehot_s4 : {NUM_WAYS{1'b0}});
    tp_clean_wb_s3 <= tp_clean_wb_s2 | ((mnt_wb & tp_same_s2) ? tp_way_onehot_s4 :
        {NUM_WAYS{1'b0}});
    tp_twr_s3 <= tp_twr_s2 | ((tp_fwd_twr_s4 & tp_same_s2) ? tp_way_onehot_s4 : {NUM_WAYS{1'b0}});
    tp_mnt_work_s3 <= tp_mnt_work_s2;
    tp_plru_s3 <= (tp_fwd_plru_s4 & tp_same_s2) ? tp_plru_new_s4 : tp_plru_s2;
    tp_ways_s3 <= tp_ways_s2;
    tp_way_valid_s3 <= tp_way_valid_s2;
    tp_err_main_s3 <= tp_err_main_s2;
    tp_err_dirty_s3 <= tp_err_dirty_s2;
    tp_hit_s3 <= |tp_match_s2;
    tp_hit_way_s3 <= tp_hit_way_s2;
    tp_ms_hit_s3 <= tp_ms_hit_s2;
    tp_ms_idx_s3 <= lk_ms_idx;
    tp_ms_pend_s3 <= tp_ms_hit_s2 ? lk_ms_pend : 4'd0;
    tp_ms_merge_ok_s3 <= lk_ms_merge_ok & ~(tp_ms_fill_now_s2 ? tp_fill_half_s2 : 2'b00);
    tp_ms_full_s3 <= lk_ms_full;
    tp_way_lock_s3 <= lk_ms_way_lock;
    tp_wb_hit_s3 <= lk_wb_hit;
    tp_wb_done_s3 <= tp_wb_done_now_s2;
    tp_set_free_s3 <= ev_ms_free_valid & (ev_ms_free_set == tp_set_s2);
    tp_same_set_s3 <= tp_set_s2 == tp_op_s3[OP_LINE_LO+:SET_W];
  end

  // Mask read and victim choice
  wire [LINE_W-1:0] tp_line_s3 = tp_op_s3[OP_LINE_LO+:LINE_W];
  wire [SET_W-1:0] tp_set_s3 = tp_line_s3[SET_W-1:0];
  wire [OPC_W-1:0] tp_opc_s3 = tp_op_s3[OP_CODE_LO+:OPC_W];
  wire [PART_W-1:0] tp_part_s3 = tp_op_s3[OP_PART_LO+:PART_W];
  wire tp_half_s3 = tp_op_s3[OP_HALF];
  wire [63:0] tp_mask_s3 = tp_op_s3[OP_MASK_LO+:64];
  wire tp_queue_s3 = tp_cls_s3 == CLS_QUEUE;
  wire tp_cpl_data_s3 = (tp_cls_s3 == CLS_AUX) & (tp_opc_s3 == OPC_COMPL) & (|tp_mask_s3);
  wire tp_rw_s3 = (tp_queue_s3 & ((tp_opc_s3 == OPC_READ) | (tp_opc_s3 == OPC_WRITE) |
      (tp_opc_s3 == OPC_ATOMIC) | (tp_opc_s3 == OPC_HOST_RS) | (tp_opc_s3 == OPC_HOST_RU))) |
      tp_cpl_data_s3;

  // The operation in commit is assumed to go ahead. If it replaces our line and
  // is then sent back, we are sent back too (see the dependency flag below). The set
  // compare is done a stage early, because the commit stage holds what s3 held then.
  wire tp_same_s3 = tp_valid_s4 & tp_has_way_s4 & tp_same_set_s3;
  wire [NUM_WAYS-1:0] tp_excl_eff_s3 = tp_excl_s3 | (tp_same_s3 ? tp_way_onehot_s4 :
      {NUM_WAYS{1'b0}});
  wire tp_evict_tent_s3 = tp_same_s3 & tp_alloc_s4 & tp_hit_s3 & (tp_way_s4 == tp_hit_way_s3);
  wire tp_evict_done_s3 = tp_hit_s3 & tp_repl_s3[tp_hit_way_s3];
  wire tp_present_s3 = tp_hit_s3 & ~tp_evict_done_s3 & ~tp_evict_tent_s3;

  // A maintenance step that cleans a line leaves it present with its write-back
  // outstanding. Younger accesses in flight see that write-back as the buffer lookup
  // would, so a miss on the line waits for its B before fetching.
  wire tp_clean_now_s3 = tp_same_set_s3 & mnt_wb & tp_hit_s3 & (tp_way_s4 == tp_hit_way_s3);
  wire tp_clean_hit_s3 = tp_hit_s3 & (tp_clean_wb_s3[tp_hit_way_s3] | tp_clean_now_s3);
  wire tp_wb_eff_s3 = tp_wb_hit_s3 | (tp_evict_done_s3 & tp_repl_wb_s3[tp_hit_way_s3]) |
      (tp_evict_tent_s3 & tp_vic_wb_s4) | tp_clean_hit_s3;
  wire [PLRU_W-1:0] tp_plru_eff_s3 = (tp_same_s3 & tp_touch_s4) ? tp_plru_new_s4 : tp_plru_s3;

  // Eligible victims are own ways held by no MSHR and by no older operation
  wire tp_part_ok_s3 = {29'd0, tp_part_s3} < NUM_PARTS;
  wire [NUM_WAYS-1:0] tp_part_ways_s3 = tp_part_ok_s3 ?
      cfg_way_mask[tp_part_s3*NUM_WAYS+:NUM_WAYS] : {NUM_WAYS{1'b0}};
  wire [NUM_WAYS-1:0] tp_eligible_s3 = tp_part_ways_s3 & ~tp_way_lock_s3 & ~tp_excl_eff_s3;
  wire tp_vic_ok_s3;
  wire [NUM_WAYS-1:0] tp_vic_onehot_s3;
  wire [WAY_W-1:0] tp_vic_way_s3;

  dsy_tag_victim #(
      .NUM_WAYS(NUM_WAYS)
  ) u_victim (
      .eligible(tp_eligible_s3),
      .invalid(~tp_way_valid_s3),
      .plru(tp_plru_eff_s3),
      .victim_valid(tp_vic_ok_s3),
      .victim_onehot(tp_vic_onehot_s3),
      .victim_way(tp_vic_way_s3)
  );

  // Maintenance set step: the lowest way in scope whose entry no older operation may
  // have rewritten. Ways that are rewritten or held by an MSHR are left for a repeat.
  wire tp_mnt_s3 = (tp_cls_s3 == CLS_MAINT) & (tp_opc_s3 == OPC_MAINT);
  wire tp_mnt_set_s3 = tp_mnt_s3 & tp_op_s3[MNT_SET];
  wire [NUM_WAYS-1:0] tp_twr_eff_s3 = tp_twr_s3 | ((tp_same_s3 & tp_twr_s4) ? tp_way_onehot_s4 :
      {NUM_WAYS{1'b0}});
  wire [NUM_WAYS-1:0] tp_mnt_unknown_s3 = (tp_twr_eff_s3 | tp_way_lock_s3) &
      tp_op_s3[MNT_WAYS_LO+:NUM_WAYS];
  wire [NUM_WAYS-1:0] tp_mnt_avail_s3 = tp_mnt_work_s3 & ~tp_mnt_unknown_s3;
  wire [NUM_WAYS-1:0] tp_mnt_pick_s3 = tp_mnt_avail_s3 & ~(tp_mnt_avail_s3 - 1'b1);
  wire tp_mnt_act_s3 = |tp_mnt_avail_s3;
  wire tp_mnt_more_s3 = tp_mnt_set_s3 & ((|(tp_mnt_avail_s3 & ~tp_mnt_pick_s3)) |
      (|tp_mnt_unknown_s3));

  // Ways left for later only because an MSHR holds them, with none that an operation in
  // flight may rewrite
  wire tp_mnt_locked_s3 = ~|(tp_twr_eff_s3 & tp_op_s3[MNT_WAYS_LO+:NUM_WAYS]) &
      (|(tp_way_lock_s3 & tp_op_s3[MNT_WAYS_LO+:NUM_WAYS]));
  reg [WAY_W-1:0] tp_mnt_way_s3;

  // Ways this step settles for the rest of the set pass
  wire [NUM_WAYS-1:0] tp_mnt_seen_s3 = tp_mnt_pick_s3 |
      (tp_op_s3[MNT_WAYS_LO+:NUM_WAYS] & ~tp_mnt_work_s3 & ~tp_mnt_unknown_s3);
  reg [NUM_WAYS-1:0] tp_mnt_seen_s4;

  always @(posedge clk) begin
    tp_mnt_seen_s4 <= tp_mnt_seen_s3;
  end

  assign mnt_ways = tp_mnt_seen_s4;

  always @(*) begin
    tp_mnt_way_s3 = {WAY_W{1'b0}};
    for (wi = 0; wi < NUM_WAYS; wi = wi + 1) begin
      if (tp_mnt_pick_s3[wi]) begin
        tp_mnt_way_s3 = tp_mnt_way_s3 | wi[WAY_W-1:0];
      end
    end
  end

  // Ways as one-hot selects, so the field muxes below are one AND-OR level deep. A set
  // step with no way to act on selects way 0 as before.
  wire [NUM_WAYS-1:0] tp_hit_sel_s3 = {{(NUM_WAYS - 1) {1'b0}}, 1'b1} << tp_hit_way_s3;
  wire [NUM_WAYS-1:0] tp_mnt_sel_s3 = {
    tp_mnt_pick_s3[NUM_WAYS-1:1], tp_mnt_pick_s3[0] | ~tp_mnt_act_s3
  };

  // A maintenance step acts on its own line, so its victim fields name that line
  wire [NUM_WAYS-1:0] tp_sel_onehot_s3 = tp_mnt_set_s3 ? tp_mnt_sel_s3 : tp_hit_sel_s3;
  assign tp_way_sel_s3 = tp_mnt_set_s3 ? tp_mnt_sel_s3 :
      (tp_present_s3 ? tp_hit_sel_s3 : tp_vic_onehot_s3);
  wire tp_tgt_present_s3 = tp_mnt_set_s3 ? tp_mnt_act_s3 : tp_present_s3;
  wire [WAY_W-1:0] tp_way_s3 = tp_mnt_set_s3 ? tp_mnt_way_s3 :
      (tp_present_s3 ? tp_hit_way_s3 : tp_vic_way_s3);

  // Fields of the selected line and of the victim
  reg [7:0] tp_line_states_s3;
  reg [3:0] tp_line_dirty_s3;
  reg [PART_W-1:0] tp_line_part_s3;
  reg [TAG_W-1:0] tp_line_tag_s3;
  reg [TAG_W-1:0] tp_pick_tag_s3;
  reg [7:0] tp_pick_states_s3;
  reg [3:0] tp_pick_dirty_s3;
  reg tp_pick_valid_s3;

  always @(*) begin
    tp_line_states_s3 = 8'd0;
    tp_line_dirty_s3 = 4'd0;
    tp_line_part_s3 = {PART_W{1'b0}};
    tp_line_tag_s3 = {TAG_W{1'b0}};
    tp_pick_tag_s3 = {TAG_W{1'b0}};
    tp_pick_states_s3 = 8'd0;
    tp_pick_dirty_s3 = 4'd0;
    tp_pick_valid_s3 = 1'b0;
    for (wi = 0; wi < NUM_WAYS; wi = wi + 1) begin
      if (tp_sel_onehot_s3[wi]) begin
        tp_line_states_s3 = tp_line_states_s3 | tp_ways_s3[wi*TE_W+TE_STATE_LO+:8];
        tp_line_dirty_s3 = tp_line_dirty_s3 | tp_ways_s3[wi*TE_W+TE_DIRTY_LO+:4];
        tp_line_part_s3 = tp_line_part_s3 | tp_ways_s3[wi*TE_W+TAG_W+:PART_W];
        tp_line_tag_s3 = tp_line_tag_s3 | tp_ways_s3[wi*TE_W+:TAG_W];
      end
      if (tp_vic_onehot_s3[wi]) begin
        tp_pick_tag_s3 = tp_pick_tag_s3 | tp_ways_s3[wi*TE_W+:TAG_W];
        tp_pick_states_s3 = tp_pick_states_s3 | tp_ways_s3[wi*TE_W+TE_STATE_LO+:8];
        tp_pick_dirty_s3 = tp_pick_dirty_s3 | tp_ways_s3[wi*TE_W+TE_DIRTY_LO+:4];
        tp_pick_valid_s3 = tp_pick_valid_s3 | tp_way_valid_s3[wi];
      end
    end
  end

  wire [TAG_W-1:0] tp_vic_tag_s3 = tp_mnt_s3 ? tp_line_tag_s3 : tp_pick_tag_s3;
  wire [7:0] tp_vic_states_s3 = tp_mnt_s3 ? tp_line_states_s3 : tp_pick_states_s3;
  wire [3:0] tp_vic_dirty_raw_s3 = tp_mnt_s3 ? tp_line_dirty_s3 : tp_pick_dirty_s3;

  // Planned allocation and write-back
  wire tp_alloc_s3 = tp_rw_s3 & ~tp_present_s3 & tp_vic_ok_s3 & ~tp_ms_hit_s3 & ~tp_wb_eff_s3;
  wire tp_vic_valid_s3 = tp_mnt_s3 ? tp_tgt_present_s3 : tp_pick_valid_s3;
  wire [3:0] tp_vic_dirty_s3 = tp_vic_valid_s3 ? tp_vic_dirty_raw_s3 : 4'd0;
  wire tp_vic_wb_s3 = (tp_alloc_s3 | tp_mnt_s3) & (|tp_vic_dirty_s3);

  // Banks used by the access and by the victim reads
  wire [3:0] tp_sectors_s3 = tp_half_s3 ? {|tp_mask_s3[63:32], |tp_mask_s3[31:0], 2'b00} :
      {2'b00, |tp_mask_s3[63:32], |tp_mask_s3[31:0]};
  wire tp_bank_lsb_s3 = tp_way_s3[0] ^ tp_set_s3[0];

  // Lowest way with a tag parity error, ignoring ways that older operations rewrote
  wire [NUM_WAYS-1:0] tp_err_ways_s3 = (tp_err_main_s3 | tp_err_dirty_s3) & ~tp_excl_eff_s3;
  reg [WAY_W-1:0] tp_err_way_s3;

  always @(*) begin
    tp_err_way_s3 = {WAY_W{1'b0}};
    for (wi = NUM_WAYS - 1; wi >= 0; wi = wi - 1) begin
      if (tp_err_ways_s3[wi]) begin
        tp_err_way_s3 = wi[WAY_W-1:0];
      end
    end
  end

  // The line may have been dirty when its dirty bits are unreadable or show a dirty sector
  wire [TAG_W-1:0] tp_err_tag_s3 = tp_ways_s3[tp_err_way_s3*TE_W+:TAG_W];
  wire [3:0] tp_err_dirty_bits_s3 = tp_ways_s3[tp_err_way_s3*TE_W+TE_DIRTY_LO+:4];
  wire tp_err_uncorr_s3 = tp_err_dirty_s3[tp_err_way_s3] | (|tp_err_dirty_bits_s3);

  // Events of this cycle reach the commit decision through registered flags
  wire tp_late_free_s3 = tp_ms_hit_s3 & ev_ms_free_valid & (ev_ms_free_idx == tp_ms_idx_s3);
  wire tp_late_fill_s3 = tp_ms_hit_s3 & ev_ms_fill_valid & (ev_ms_fill_idx == tp_ms_idx_s3);
  wire tp_late_fill_half_s3 = ev_ms_fill_half;
  wire tp_wb_done_eff_s3 = tp_wb_done_s3 | (ev_wb_done_valid & (ev_wb_done_line == tp_line_s3));

  // RAM write sets for the commit stage, or the reset walk's next set
  wire tp_walk_more = tp_walk_busy_q & ~(&tp_walk_idx_q);

  assign tp_wr_set_next = tp_walk_more ? tp_walk_next[MASK_ADDR_W-1:WAY_W] : tp_set_s3;

  // Mask of the selected way, held by at most one group
  reg [128-1:0] tp_mask_rdata;
  integer gi;

  always @(*) begin
    tp_mask_rdata = 128'd0;
    for (gi = 0; gi < MASK_GROUPS; gi = gi + 1) begin
      tp_mask_rdata = tp_mask_rdata | tp_mask_groups_s4[gi*128+:128];
    end
  end

  // Own ways that no MSHR held at the lookup, and whether an MSHR of the set was freed
  // after the lookup
  wire [NUM_WAYS-1:0] tp_own_open_s3 = tp_part_ways_s3 & ~tp_way_lock_s3;
  wire tp_own_any_s3 = |tp_part_ways_s3;
  wire tp_way_freed_s3 = tp_set_free_s3 | (ev_ms_free_valid & (ev_ms_free_set == tp_set_s3));

  // Commit
  dsy_tag_commit #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS)
  ) u_commit (
      .clk(clk),
      .rst_n(rst_n),
      .valid_s3(tp_valid_s3),
      .cls_s3(tp_cls_s3),
      .idx_s3(tp_idx_s3),
      .fetch_err_s3(tp_fetch_err_s3),
      .rcl_wake_s3(tp_rcl_wake_s3),
      .op_s3(tp_op_s3),
      .present_s3(tp_tgt_present_s3),
      .alloc_s3(tp_alloc_s3),
      .way_s3(tp_way_s3),
      .vic_ok_s3(tp_vic_ok_s3),
      .line_states_s3(tp_line_states_s3),
      .line_dirty_s3(tp_line_dirty_s3),
      .line_part_s3(tp_line_part_s3),
      .vic_tag_s3(tp_vic_tag_s3),
      .vic_states_s3(tp_vic_states_s3),
      .vic_dirty_s3(tp_vic_wb_s3 ? tp_vic_dirty_s3 : 4'd0),
      .ms_hit_s3(tp_ms_hit_s3),
      .ms_idx_s3(tp_ms_idx_s3),
      .ms_pend_s3(tp_ms_pend_s3),
      .ms_merge_ok_s3(tp_ms_merge_ok_s3),
      .ms_full_s3(tp_ms_full_s3),
      .wb_hit_s3(tp_wb_eff_s3),
      .wb_done_s3(tp_wb_done_eff_s3),
      .late_free_s3(tp_late_free_s3),
      .own_any_s3(tp_own_any_s3),
      .own_open_s3(tp_own_open_s3),
      .way_freed_s3(tp_way_freed_s3),
      .late_fill_s3(tp_late_fill_s3),
      .late_fill_half_s3(tp_late_fill_half_s3),
      .depend_s3(tp_evict_tent_s3 & ~tp_mnt_set_s3),
      .mnt_more_s3(tp_mnt_more_s3),
      .mnt_locked_s3(tp_mnt_locked_s3),
      .plru_s3(tp_plru_s3),
      .sectors_s3(tp_sectors_s3),
      .bank_lsb_s3(tp_bank_lsb_s3),
      .err_s3(|tp_err_ways_s3),
      .err_uncorr_s3(tp_err_uncorr_s3),
      .err_way_s3(tp_err_way_s3),
      .err_tag_s3(tp_err_tag_s3),
      .mask_rdata(tp_mask_rdata),
      .dir_entries_s3(dir_entries),
      .dir_match_s3(dir_match),
      .dir_use_s3(dir_use),
      .dir_rcl_s3(dir_rcl),
      .dir_gpend_s3(dir_gpend),
      .dir_bad_s3(dir_bad),
      .dir_rr_ptr(dir_rr_ptr),
      .dir_line_rcl_s3(dir_line_rcl),
      .dir_line_rcl_shared_s3(dir_line_rcl_shared),
      .dir_line_rcl_for_s3(dir_line_rcl_for),
      .dir_line_rcl_for_tag_s3(dir_line_rcl_for_tag),
      .dir_line_victim_wait_s3(dir_line_victim_wait),
      .rcl_room(rcl_room),
      .gnt_free_slot(gnt_free_slot),
      .dw_valid(dw_valid),
      .dw_set(dw_set),
      .dw_way(dw_way),
      .dw_entry(dw_entry),
      .rcl_push(rcl_push),
      .rcl_to_shared(rcl_to_shared),
      .rcl_line(rcl_line),
      .rcl_dir_evict(rcl_dir_evict),
      .rcl_for_tag(rcl_for_tag),
      .gnt_push(gnt_push),
      .gnt_exclusive(gnt_exclusive),
      .gnt_line(gnt_line),
      .gnt_txn(gnt_txn),
      .eack_push(eack_push),
      .eack_line(eack_line),
      .eack_txn(eack_txn),
      .ev_rcl_done_valid(ev_rcl_done_valid),
      .ev_rcl_done_line(ev_rcl_done_line),
      .derr_valid(derr_valid),
      .derr_addr(derr_addr),
      .derr_syn(derr_syn),
      .valid_s4(tp_valid_s4),
      .set_s4(tp_set_s4),
      .way_s4(tp_way_s4),
      .has_way_s4(tp_has_way_s4),
      .twr_s4(tp_twr_s4),
      .alloc_s4(tp_alloc_s4),
      .vic_wb_s4(tp_vic_wb_s4),
      .touch_s4(tp_touch_s4),
      .plru_new_s4(tp_plru_new_s4),
      .commit_s4(tp_commit_s4),
      .tag_we_s4(tp_tag_we_s4),
      .tag_wdata_s4(tp_tag_wdata_s4),
      .mask_we_s4(tp_mask_we_s4),
      .mask_wdata_s4(tp_mask_wdata_s4),
      .cmt_valid(cmt_valid),
      .cmt_cls(cmt_cls),
      .cmt_idx(cmt_idx),
      .cmt_src(cmt_src),
      .cmt_rid(cmt_rid),
      .cmt_done(cmt_done),
      .cmt_reason(cmt_reason),
      .cmt_mshr(cmt_mshr),
      .cmt_fetch(cmt_fetch),
      .cmt_way_held(cmt_way_held),
      .ev_hseq_valid(ev_hseq_valid),
      .ev_hseq_next(ev_hseq_next),
      .cmt_rel(cmt_rel),
      .mnt_more(mnt_more),
      .mnt_wb(mnt_wb),
      .mnt_drop(mnt_drop),
      .rp_valid(rp_valid),
      .rp_line(rp_line),
      .cm_rsp_valid(cm_rsp_valid),
      .cm_rsp_src(cm_rsp_src),
      .cm_rsp_rid(cm_rsp_rid),
      .cm_rsp_err(cm_rsp_err),
      .ms_free_valid(ms_free_valid),
      .ms_free_idx(ms_free_idx),
      .ms_part_avail(ms_part_avail),
      .ma_valid(ma_valid),
      .ma_new(ma_new),
      .ma_idx(ma_idx),
      .ma_line(ma_line),
      .ma_way(ma_way),
      .ma_part(ma_part),
      .ma_pend(ma_pend),
      .ma_fetch(ma_fetch),
      .ma_keep(ma_keep),
      .ma_rd_valid(ma_rd_valid),
      .ma_rd_src(ma_rd_src),
      .ma_rd_rid(ma_rd_rid),
      .ma_rd_half(ma_rd_half),
      .wb_free_valid(wb_free_valid),
      .wb_free_idx(wb_free_idx),
      .wb_part_avail(wb_part_avail),
      .wb_part_zero(wb_part_zero),
      .wb_host_avail(wb_host_avail),
      .wb_mnt_avail(wb_mnt_avail),
      .wb_rsv_mnt(wb_rsv_mnt),
      .rv_host_hold(rv_host_hold),
      .rv_host_end(rv_host_end),
      .rv_mnt_hold(rv_mnt_hold),
      .rv_mnt_part(rv_mnt_part),
      .rv_mnt_end(rv_mnt_end),
      .wa_valid(wa_valid),
      .wa_idx(wa_idx),
      .wa_line(wa_line),
      .wa_part(wa_part),
      .wa_sectors(wa_sectors),
      .wa_strb(wa_strb),
      .wa_direct(wa_direct),
      .wa_data(wa_data),
      .wa_poison(wa_poison),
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
      .st_slot_valid(st_slot_valid),
      .st_slot_part(st_slot_part),
      .st_hit(st_hit),
      .st_miss(st_miss),
      .err_valid(err_valid),
      .err_uncorr(err_uncorr),
      .err_addr(err_addr),
      .err_syn(err_syn),
      .cs_valid(cs_valid),
      .cs_opc(cs_opc),
      .cs_outcome(cs_outcome),
      .cs_src(cs_src),
      .cs_rid(cs_rid),
      .cs_part(cs_part),
      .cs_line(cs_line),
      .cs_half(cs_half),
      .cs_mask(cs_mask),
      .cs_data(cs_data),
      .cs_hwr(cs_hwr),
      .cs_hseq(cs_hseq),
      .cs_aop(cs_aop),
      .cs_atype(cs_atype),
      .cs_cmp(cs_cmp),
      .cs_sb_valid(cs_sb_valid),
      .cs_sb_reason(cs_sb_reason)
  );

endmodule
