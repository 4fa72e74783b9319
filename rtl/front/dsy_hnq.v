// Home-node ordering queue. Entries sit in a collapsing array in admission order, so the
// oldest ready entry of a partition is the first one found from position 0. Each cycle the
// fair scheduler grants a partition with ready entries, and the next cycle the issue side
// picks the oldest of them. Completion and maintenance operations hold their line in a
// small table that blocks queue entries of that line.
module dsy_hnq (
    clk,
    rst_n,
    cfg_ing_weight,
    cfg_hnq_quota,
    cfg_mnt_interval,
    cfg_way_mask,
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
    mnt_hold_valid,
    mnt_hold_set,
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
    cmt_done,
    cmt_reason,
    cmt_mshr,
    cmt_fetch,
    cmt_way_held,
    ev_ms_free_valid,
    ev_ms_free_idx,
    ev_ms_free_set,
    ev_ms_free_way,
    ev_ms_free_err,
    ev_wb_done_valid,
    ev_wb_done_line,
    ev_rcl_done_valid,
    ev_rcl_done_line,
    ev_hseq_valid,
    ev_hseq_next,
    ev_rp_valid,
    ev_rp_line,
    ms_part_avail,
    wb_part_avail,
    rcl_room
);

  parameter CAPACITY_KIB = 1024;
  parameter NUM_WAYS = 16;
  parameter NUM_PORTS = 8;
  parameter NUM_MSHRS = 128;
  parameter NUM_PARTS = 8;

  `include "dsy_params.vh"
  `include "dsy_defs.vh"

  // Entries built, 8 in the proofs
  parameter HNQ_DEPTH = HNQ_ENTRIES;

  localparam DEPTH = HNQ_DEPTH;
  localparam POS_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam ID_W = HNQ_W;
  localparam XT_SLOTS = 8;
  localparam XT_W = 3;

  // Entry states
  localparam ST_W = 2;
  localparam ST_READY = 2'd0;
  localparam ST_ISSUED = 2'd1;
  localparam ST_PARK = 2'd2;

  // Owner of the next issue slot
  localparam SLOT_W = 2;
  localparam SLOT_NONE = 2'd0;
  localparam SLOT_QUEUE = 2'd1;
  localparam SLOT_AUX = 2'd2;
  localparam SLOT_MNT = 2'd3;

  // Clock and reset
  input clk;
  input rst_n;

  // Configuration
  /* verilator lint_off UNUSEDSIGNAL */
  // Weights of partitions past NUM_PARTS have no requester
  input [MAX_PARTS*WEIGHT_W-1:0] cfg_ing_weight;
  /* verilator lint_on UNUSEDSIGNAL */
  // Quotas set the recall-wait pool share of a partition
  input [MAX_PARTS*QUOTA_W-1:0] cfg_hnq_quota;
  input [MNT_INTERVAL_W-1:0] cfg_mnt_interval;
  input [MAX_PARTS*NUM_WAYS-1:0] cfg_way_mask;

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
  input mnt_hold_valid;
  input [SET_W-1:0] mnt_hold_set;

  // Issue
  output iss_valid;
  output [CLS_W-1:0] iss_cls;
  output [HNQ_W-1:0] iss_idx;
  output [OP_W-1:0] iss_op;
  output [(NUM_WAYS+1)*SET_W-1:0] iss_set;
  output iss_retry;
  output [1:0] iss_fetch_err;
  output iss_rcl_wake;

  // Commit feedback
  input cmt_valid;
  input [CLS_W-1:0] cmt_cls;
  input [HNQ_W-1:0] cmt_idx;
  input cmt_done;
  input [WAIT_W-1:0] cmt_reason;
  input [MSHR_W-1:0] cmt_mshr;
  input [1:0] cmt_fetch;
  input cmt_way_held;

  // Events
  input ev_ms_free_valid;
  input [MSHR_W-1:0] ev_ms_free_idx;
  input [SET_W-1:0] ev_ms_free_set;
  input [WAY_W-1:0] ev_ms_free_way;
  input [1:0] ev_ms_free_err;
  input ev_wb_done_valid;
  input [LINE_W-1:0] ev_wb_done_line;
  input ev_rcl_done_valid;
  // Recall waiters are woken by directory set
  /* verilator lint_off UNUSEDSIGNAL */
  input [LINE_W-1:0] ev_rcl_done_line;
  /* verilator lint_on UNUSEDSIGNAL */
  input ev_hseq_valid;
  input [HSEQ_W-1:0] ev_hseq_next;
  input ev_rp_valid;
  input [LINE_W-1:0] ev_rp_line;
  input [MAX_PARTS-1:0] ms_part_avail;
  input [MAX_PARTS-1:0] wb_part_avail;
  input rcl_room;

  // Inclusive prefix OR, log depth
  function [DEPTH-1:0] prefix_or;
    input [DEPTH-1:0] vec;
    integer step;
    begin
      prefix_or = vec;
      for (step = 1; step < DEPTH; step = step * 2) begin
        prefix_or = prefix_or | (prefix_or << step);
      end
    end
  endfunction

  // Lowest set bit as a one-hot vector
  function [DEPTH-1:0] first_one;
    input [DEPTH-1:0] vec;
    begin
      first_one = vec & ~(prefix_or(vec) << 1);
    end
  endfunction

  // More than one bit set
  function two_or_more;
    input [DEPTH-1:0] vec;
    begin
      two_or_more = |(vec & (prefix_or(vec) << 1));
    end
  endfunction

  genvar gk;
  genvar gp;
  genvar gs;

  // ---------------------------------------------------------------------------
  // Registered commit feedback and events

  // Commit feedback and events are taken into flops and applied one cycle later, all
  // together, so an event of the send-back cycle still meets the entry it concerns.
  reg hnq_cm_valid_q;
  reg [CLS_W-1:0] hnq_cm_cls_q;
  reg [HNQ_W-1:0] hnq_cm_idx_q;
  reg hnq_cm_done_q;
  reg [WAIT_W-1:0] hnq_cm_reason_q;
  reg [MSHR_W-1:0] hnq_cm_mshr_q;
  reg [1:0] hnq_cm_fetch_q;
  reg hnq_cm_held_q;
  reg hnq_ev_msf_valid_q;
  reg [MSHR_W-1:0] hnq_ev_msf_idx_q;
  reg [SET_W-1:0] hnq_ev_msf_set_q;
  reg [1:0] hnq_ev_msf_err_q;
  reg [MAX_PARTS-1:0] hnq_ev_msf_parts_q;
  reg [MAX_PARTS*NUM_WAYS-1:0] hnq_way_mask_q;
  reg [MAX_PARTS-1:0] hnq_mask_chg_q;
  reg hnq_ev_wbd_valid_q;
  reg [LINE_W-1:0] hnq_ev_wbd_line_q;
  reg hnq_ev_rcl_valid_q;
  reg [DIR_SET_W-1:0] hnq_ev_rcl_set_q;
  reg hnq_ev_hseq_valid_q;
  reg [HSEQ_W-1:0] hnq_ev_hseq_next_q;
  reg hnq_rcl_room_q;
  reg hnq_ev_rp_valid_q;
  reg [LINE_W-1:0] hnq_ev_rp_line_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hnq_ev_rp_valid_q <= 1'b0;
      hnq_ev_rp_line_q <= {LINE_W{1'b0}};
      hnq_cm_valid_q <= 1'b0;
      hnq_cm_cls_q <= CLS_QUEUE;
      hnq_cm_idx_q <= {HNQ_W{1'b0}};
      hnq_cm_done_q <= 1'b0;
      hnq_cm_reason_q <= WAIT_NONE;
      hnq_cm_mshr_q <= {MSHR_W{1'b0}};
      hnq_cm_fetch_q <= 2'b00;
      hnq_cm_held_q <= 1'b0;
      hnq_ev_msf_valid_q <= 1'b0;
      hnq_ev_msf_idx_q <= {MSHR_W{1'b0}};
      hnq_ev_msf_set_q <= {SET_W{1'b0}};
      hnq_ev_msf_err_q <= 2'b00;
      hnq_ev_wbd_valid_q <= 1'b0;
      hnq_ev_wbd_line_q <= {LINE_W{1'b0}};
      hnq_ev_rcl_valid_q <= 1'b0;
      hnq_ev_rcl_set_q <= {DIR_SET_W{1'b0}};
      hnq_ev_hseq_valid_q <= 1'b0;
      hnq_ev_hseq_next_q <= {HSEQ_W{1'b0}};
      hnq_rcl_room_q <= 1'b0;
    end else begin
      hnq_cm_valid_q <= cmt_valid;
      hnq_cm_cls_q <= cmt_cls;
      hnq_cm_idx_q <= cmt_idx;
      hnq_cm_done_q <= cmt_done;
      hnq_cm_reason_q <= cmt_reason;
      hnq_cm_mshr_q <= cmt_mshr;
      hnq_cm_fetch_q <= cmt_fetch;
      hnq_cm_held_q <= cmt_way_held;
      hnq_ev_msf_valid_q <= ev_ms_free_valid;
      hnq_ev_msf_idx_q <= ev_ms_free_idx;
      hnq_ev_msf_set_q <= ev_ms_free_set;
      hnq_ev_msf_err_q <= ev_ms_free_err;
      hnq_ev_wbd_valid_q <= ev_wb_done_valid;
      hnq_ev_wbd_line_q <= ev_wb_done_line;
      hnq_ev_rcl_valid_q <= ev_rcl_done_valid;
      hnq_ev_rcl_set_q <= ev_rcl_done_line[DIR_SET_W-1:0];
      hnq_ev_hseq_valid_q <= ev_hseq_valid;
      hnq_ev_hseq_next_q <= ev_hseq_next;
      hnq_rcl_room_q <= rcl_room;
      hnq_ev_rp_valid_q <= ev_rp_valid;
      hnq_ev_rp_line_q <= ev_rp_line;
    end
  end

  // Way waiters: the partitions whose mask holds the freed way, and the partitions whose
  // mask changed. A mask change wakes every way waiter of its partition, because the new
  // mask may hold a way that no MSHR will ever free. A free wakes one waiter, and the way
  // is passed on (below) when that waiter leaves without parking on WAIT_WAY again.
  reg [WAY_W-1:0] hnq_ev_msf_way_q;
  reg hnq_pass_valid_q;
  reg [SET_W-1:0] hnq_pass_set_q;
  reg [WAY_W-1:0] hnq_pass_way_q;
  reg [MAX_PARTS-1:0] hnq_pass_parts_q;
  wire hnq_pass_go;
  wire [SET_W-1:0] hnq_pass_set;
  wire [WAY_W-1:0] hnq_pass_way;

  reg [MAX_PARTS-1:0] hnq_free_parts;
  reg [MAX_PARTS-1:0] hnq_pass_parts;
  reg [MAX_PARTS-1:0] hnq_mask_chg;
  always @(*) begin : way_parts
    integer p;
    reg [NUM_WAYS-1:0] ways;
    for (p = 0; p < MAX_PARTS; p = p + 1) begin
      ways = cfg_way_mask[p*NUM_WAYS+:NUM_WAYS];
      hnq_free_parts[p] = ways[ev_ms_free_way];
      hnq_pass_parts[p] = ways[hnq_pass_way];
      hnq_mask_chg[p] = ways != hnq_way_mask_q[p*NUM_WAYS+:NUM_WAYS];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hnq_ev_msf_parts_q <= {MAX_PARTS{1'b0}};
      hnq_ev_msf_way_q <= {WAY_W{1'b0}};
      hnq_way_mask_q <= {MAX_PARTS * NUM_WAYS{1'b0}};
      hnq_mask_chg_q <= {MAX_PARTS{1'b0}};
      hnq_pass_valid_q <= 1'b0;
      hnq_pass_set_q <= {SET_W{1'b0}};
      hnq_pass_way_q <= {WAY_W{1'b0}};
      hnq_pass_parts_q <= {MAX_PARTS{1'b0}};
    end else begin
      hnq_ev_msf_parts_q <= hnq_free_parts;
      hnq_ev_msf_way_q <= ev_ms_free_way;
      hnq_way_mask_q <= cfg_way_mask;
      hnq_mask_chg_q <= hnq_mask_chg;
      hnq_pass_valid_q <= hnq_pass_go;
      hnq_pass_set_q <= hnq_pass_set;
      hnq_pass_way_q <= hnq_pass_way;
      hnq_pass_parts_q <= hnq_pass_parts;
    end
  end

  wire hnq_cm_queue = hnq_cm_valid_q && (hnq_cm_cls_q == CLS_QUEUE);
  wire hnq_cm_xop = hnq_cm_valid_q && (hnq_cm_cls_q != CLS_QUEUE);

  // ---------------------------------------------------------------------------
  // Entry array, position 0 oldest

  reg [DEPTH-1:0] hnq_vld_q;
  reg [ST_W-1:0] hnq_st_q[0:DEPTH-1];
  reg [WAIT_W-1:0] hnq_reason_q[0:DEPTH-1];
  reg [MSHR_W-1:0] hnq_mshr_q[0:DEPTH-1];
  reg [DEPTH-1:0] hnq_pred_vld_q;
  reg [ID_W-1:0] hnq_pred_id_q[0:DEPTH-1];
  reg [DEPTH-1:0] hnq_tail_q;
  reg [XT_SLOTS-1:0] hnq_blk_q[0:DEPTH-1];
  reg [DEPTH-1:0] hnq_retry_q;
  // Halves of the entry's own fetch, and whether that fetch failed
  reg [1:0] hnq_fetch_q[0:DEPTH-1];
  reg [1:0] hnq_ferr_q[0:DEPTH-1];
  reg [DEPTH-1:0] hnq_hreq_q;
  reg [DEPTH-1:0] hnq_pool_q;
  // Woken for a freed way, and which way
  reg [DEPTH-1:0] hnq_wkh_q;
  // Sent back once for own ways held in flight, asking for the allocation hold, and
  // holding it
  reg [DEPTH-1:0] hnq_held_once_q;
  reg [DEPTH-1:0] hnq_ah_want_q;
  reg [DEPTH-1:0] hnq_ah_own_q;
  reg [WAY_W-1:0] hnq_wkway_q[0:DEPTH-1];
  reg [ID_W-1:0] hnq_id_q[0:DEPTH-1];
  // The line field is one vector so that synthesis keeps it as flops; as an array
  // it would be inferred as a memory over the platform's limit
  reg [DEPTH*LINE_W-1:0] hnq_line_q;
  reg [PART_W-1:0] hnq_part_q[0:DEPTH-1];
  reg [SRC_W-1:0] hnq_src_q[0:DEPTH-1];
  reg [DEPTH-1:0] hnq_hwr_q;
  reg [HSEQ_W-1:0] hnq_hseq_q[0:DEPTH-1];


  // Admitted chunk fields
  wire [LINE_W-1:0] adm_line = adm_op[OP_LINE_LO+:LINE_W];
  wire [PART_W-1:0] adm_part = adm_op[OP_PART_LO+:PART_W];
  wire [SRC_W-1:0] adm_src = adm_op[OP_SRC_LO+:SRC_W];
  wire adm_hwr = adm_op[OP_HWR];
  wire adm_hreq = (adm_op[OP_CODE_LO+:OPC_W] == OPC_HOST_RS) ||
      (adm_op[OP_CODE_LO+:OPC_W] == OPC_HOST_RU);
  wire [HSEQ_W-1:0] adm_hseq = adm_op[OP_HSEQ_LO+:HSEQ_W];

  // Response space for an issue in the next cycle
  wire [NUM_SRCS-1:0] hnq_cred_ok;
  wire [NUM_SRCS-1:0] hnq_iss_rsv;
  generate
    for (gs = 0; gs < NUM_SRCS; gs = gs + 1) begin : g_cred
      wire [RSP_CREDIT_W-1:0] credit = rsp_credit[gs*RSP_CREDIT_W+:RSP_CREDIT_W];
      assign hnq_cred_ok[gs] = hnq_iss_rsv[gs] ? (credit >= 3) : (credit >= 2);
    end
  endgenerate

  // Source codes past the last port never carry a response
  localparam SRC_CODES = 1 << SRC_W;
  wire [SRC_CODES-1:0] hnq_cred_by_src = {{(SRC_CODES - NUM_SRCS) {1'b1}}, hnq_cred_ok};

  // Response space one cycle late, for taking a wake-up back off the issue path
  reg  [ NUM_SRCS-1:0] hnq_cred_ok_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hnq_cred_ok_q <= {NUM_SRCS{1'b0}};
    end else begin
      hnq_cred_ok_q <= hnq_cred_ok;
    end
  end
  wire [SRC_CODES-1:0] hnq_cred_q_by_src = {{(SRC_CODES - NUM_SRCS) {1'b1}}, hnq_cred_ok_q};

  // Host-write issue pointer
  wire [HSEQ_W-1:0] hnq_hptr;
  wire [HSEQ_W-1:0] hnq_hptr_inc = hnq_hptr + 1'b1;

  // In-flight table of completion and maintenance operations
  wire [XT_SLOTS-1:0] hnq_xt_free_oh;
  wire hnq_cap_go;
  wire hnq_cap_hold;
  wire [LINE_W-1:0] hnq_cap_line;
  wire [XT_SLOTS-1:0] hnq_cap_oh;
  wire [XT_SLOTS-1:0] hnq_new_blk;
  wire hnq_aux_elig;
  wire hnq_mnt_elig;
  wire [XT_W-1:0] hnq_aux_slot;
  wire [XT_W-1:0] hnq_mnt_slot;
  reg [XT_SLOTS-1:0] hnq_xt_line_busy;

  // Per-position decode
  wire [DEPTH-1:0] pos_free;
  wire [DEPTH-1:0] pos_sback;
  wire [DEPTH-1:0] pos_adm_match;
  wire [DEPTH-1:0] pos_cap_match;
  wire [DEPTH-1:0] pos_base_ready;
  wire [DEPTH-1:0] pos_cred;
  wire [DEPTH-1:0] pos_clear;
  wire [DEPTH-1:0] pos_can;
  wire [DEPTH-1:0] pos_can_q;
  wire [DEPTH-1:0] pos_woken_ms;
  wire [DEPTH-1:0] pos_woken_wb;
  wire [DEPTH-1:0] pos_woken_rcl;
  wire [DEPTH-1:0] pos_woken_way;
  wire [DEPTH-1:0] pos_hptr;
  wire [DEPTH-1:0] pos_hnext;
  wire [DEPTH-1:0] pos_issued;
  wire [DEPTH-1:0] pos_wait_ms;
  wire [DEPTH-1:0] pos_wait_wb;
  wire [DEPTH-1:0] pos_wait_rcl;
  wire [DEPTH-1:0] pos_ah_set;
  wire [DEPTH-1:0] pos_ah_block;
  reg hnq_ah_valid_q;
  reg [SET_W-1:0] hnq_ah_set_q;
  wire hnq_ah_busy;
  wire [DEPTH-1:0] pos_part_oh[0:MAX_PARTS-1];
  wire [MAX_PARTS*DEPTH-1:0] pos_part_flat;
  wire [DEPTH*ID_W-1:0] pos_id_flat;
  wire [DEPTH*SRC_W-1:0] pos_src_flat;
  wire [DEPTH*2-1:0] pos_ferr_flat;

  generate
    for (gk = 0; gk < DEPTH; gk = gk + 1) begin : g_dec
      wire id_hit = hnq_vld_q[gk] && (hnq_id_q[gk] == hnq_cm_idx_q) && hnq_cm_queue;
      assign pos_free[gk] = id_hit && hnq_cm_done_q;
      assign pos_sback[gk] = id_hit && !hnq_cm_done_q;
      assign pos_adm_match[gk] = hnq_vld_q[gk] && (hnq_line_q[gk*LINE_W+:LINE_W] == adm_line) && !pos_free[gk];
      // A set hold matches every line of its set
      assign pos_cap_match[gk] = hnq_vld_q[gk] &&
          (hnq_line_q[gk*LINE_W+:SET_W] == hnq_cap_line[SET_W-1:0]) && (hnq_cap_hold ||
          (hnq_line_q[gk*LINE_W+SET_W+:LINE_W-SET_W] == hnq_cap_line[LINE_W-1:SET_W]));
      assign pos_issued[gk] = hnq_vld_q[gk] && (hnq_st_q[gk] == ST_ISSUED);
      assign pos_ah_set[gk] = hnq_vld_q[gk] && hnq_ah_valid_q &&
          (hnq_line_q[gk*LINE_W+:SET_W] == hnq_ah_set_q);
      assign pos_ah_block[gk] = pos_ah_set[gk] && !hnq_ah_own_q[gk];
      assign pos_base_ready[gk] = hnq_vld_q[gk] && (hnq_st_q[gk] == ST_READY) &&
          !pos_ah_block[gk] && !(hnq_ah_want_q[gk] && !(hnq_ah_own_q[gk] && !hnq_ah_busy)) &&
          !hnq_pred_vld_q[gk] && !(|hnq_blk_q[gk]);
      assign pos_cred[gk] = hnq_cred_by_src[hnq_src_q[gk]];
      assign pos_hptr[gk] = !hnq_hwr_q[gk] || (hnq_hseq_q[gk] == hnq_hptr);
      assign pos_hnext[gk] = hnq_hwr_q[gk] && (hnq_hseq_q[gk] == hnq_hptr_inc);

      // Able to issue once woken: response space, line and set not blocked, and a host
      // write at the pointer. The late copy takes a wake-up back.
      assign pos_clear[gk] = !hnq_pred_vld_q[gk] && !(|hnq_blk_q[gk]) && pos_hptr[gk] &&
          !pos_ah_block[gk];
      assign pos_can[gk] = pos_cred[gk] && pos_clear[gk];
      assign pos_can_q[gk] = hnq_cred_q_by_src[hnq_src_q[gk]] && pos_clear[gk];

      assign pos_wait_ms[gk] = hnq_vld_q[gk] && (hnq_st_q[gk] == ST_PARK) &&
          (hnq_reason_q[gk] == WAIT_MSHR_RES) && pos_can[gk];
      assign pos_wait_wb[gk] = hnq_vld_q[gk] && (hnq_st_q[gk] == ST_PARK) &&
          (hnq_reason_q[gk] == WAIT_WBB_RES) && pos_can[gk];
      assign pos_wait_rcl[gk] = hnq_vld_q[gk] && (hnq_st_q[gk] == ST_PARK) &&
          (hnq_reason_q[gk] == WAIT_RCL_FULL) && pos_can[gk];

      // Woken by a single wake-up and not yet issued
      wire woken = hnq_vld_q[gk] && (hnq_st_q[gk] == ST_READY);
      assign pos_woken_ms[gk]  = woken && (hnq_reason_q[gk] == WAIT_MSHR_RES);
      assign pos_woken_wb[gk]  = woken && (hnq_reason_q[gk] == WAIT_WBB_RES);
      assign pos_woken_rcl[gk] = woken && (hnq_reason_q[gk] == WAIT_RCL_FULL);
      assign pos_woken_way[gk] = woken && (hnq_reason_q[gk] == WAIT_WAY) && hnq_wkh_q[gk];
    end
    for (gp = 0; gp < MAX_PARTS; gp = gp + 1) begin : g_part_oh
      for (gk = 0; gk < DEPTH; gk = gk + 1) begin : g_pos
        assign pos_part_oh[gp][gk] = (hnq_part_q[gk] == gp);
      end
      assign pos_part_flat[gp*DEPTH+:DEPTH] = pos_part_oh[gp];
    end
    for (gk = 0; gk < DEPTH; gk = gk + 1) begin : g_id_flat
      assign pos_id_flat[gk*ID_W+:ID_W] = hnq_id_q[gk];
      assign pos_src_flat[gk*SRC_W+:SRC_W] = hnq_src_q[gk];
      assign pos_ferr_flat[gk*2+:2] = hnq_ferr_q[gk];
    end
  endgenerate

  wire [DEPTH-1:0] pos_st_ready;
  generate
    for (gk = 0; gk < DEPTH; gk = gk + 1) begin : g_st_ready
      assign pos_st_ready[gk] = hnq_vld_q[gk] && (hnq_st_q[gk] == ST_READY);
    end
  endgenerate

  // Pickable now, and counted for the next grant
  wire [DEPTH-1:0] pos_ready = pos_base_ready & pos_cred & pos_hptr;
  wire hnq_hptr_ready = |(pos_ready & hnq_hwr_q);

  // The host write after the pointer is counted while the pointer's own write is ready,
  // so a run of host writes keeps its partition requesting and issues back to back.
  wire [DEPTH-1:0] pos_count = pos_ready | (pos_base_ready & pos_cred & pos_hnext &
      {DEPTH{hnq_hptr_ready}});
  wire hnq_any_ready = |pos_ready;

  // ---------------------------------------------------------------------------
  // Slot owner and pick

  reg [SLOT_W-1:0] hnq_slot_s2;
  reg [PART_W-1:0] hnq_part_s2;

  // Oldest ready entry of the granted partition, picked on the issue side
  wire [DEPTH-1:0] hnq_pick_oh;

  // ---------------------------------------------------------------------------
  // Admission

  wire hnq_free_any = |pos_free;
  wire [POS_W:0] hnq_count;
  wire [POS_W:0] hnq_new_pos = hnq_count - {{POS_W{1'b0}}, hnq_free_any};

  // Lowest unused identifier, from the occupancy counts
  wire [ID_W-1:0] hnq_new_id;

  // Link to the tail of the line's chain
  wire [DEPTH-1:0] hnq_link_oh = pos_adm_match & hnq_tail_q & {DEPTH{adm_valid}};
  wire hnq_link_go = |hnq_link_oh;
  reg [ID_W-1:0] hnq_link_id;
  always @(*) begin : link_gather
    integer i;
    hnq_link_id = {ID_W{1'b0}};
    for (i = 0; i < DEPTH; i = i + 1) begin
      hnq_link_id = hnq_link_id | ({ID_W{hnq_link_oh[i]}} & hnq_id_q[i]);
    end
  end

  // Bypass: a ready chunk goes straight to issue when nothing else is ready or owns
  // this slot. Its payload comes from the issue register, as the RAM write is not
  // readable yet.
  wire hnq_byp_try = adm_valid && (hnq_slot_s2 == SLOT_NONE) && !hnq_any_ready;
  wire hnq_adm_cred = hnq_cred_by_src[adm_src];
  wire hnq_byp_go = hnq_byp_try && !hnq_link_go && !(|hnq_new_blk) && hnq_adm_cred &&
      !(hnq_ah_valid_q && (adm_line[SET_W-1:0] == hnq_ah_set_q)) &&
      (!adm_hwr || (adm_hseq == hnq_hptr));

  // ---------------------------------------------------------------------------
  // Resource waiters

  wire [DEPTH-1:0] hnq_ms_wake_oh;
  wire [DEPTH-1:0] hnq_wb_wake_oh;
  wire [DEPTH-1:0] hnq_rcl_wake_oh;

  // A woken waiter that could not issue last cycle and cannot now parks again with its
  // reason, and its wake-up goes to another waiter. The check is a cycle late to keep it
  // off the issue select, and one that regains its space is simply woken again.
  wire [DEPTH-1:0] pos_lose = ~pos_can_q & ~pos_ready;
  wire [DEPTH-1:0] hnq_lose_ms = pos_woken_ms & pos_lose;
  wire [DEPTH-1:0] hnq_lose_wb = pos_woken_wb & pos_lose;
  wire [DEPTH-1:0] hnq_lose_rcl = pos_woken_rcl & pos_lose;
  wire [MAX_PARTS-1:0] hnq_drop_ms;
  wire [MAX_PARTS-1:0] hnq_drop_wb;
  wire [MAX_PARTS-1:0] hnq_drop_rcl;
  generate
    for (gp = 0; gp < MAX_PARTS; gp = gp + 1) begin : g_drop
      assign hnq_drop_ms[gp]  = |(hnq_lose_ms & pos_part_oh[gp]);
      assign hnq_drop_wb[gp]  = |(hnq_lose_wb & pos_part_oh[gp]);
      assign hnq_drop_rcl[gp] = |(hnq_lose_rcl & pos_part_oh[gp]);
    end
  endgenerate

  dsy_hnq_wake #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS),
      .HNQ_DEPTH(HNQ_DEPTH)
  ) u_wake_ms (
      .clk(clk),
      .rst_n(rst_n),
      .wait_vec(pos_wait_ms),
      .part_oh(pos_part_flat),
      .pos_id(pos_id_flat),
      .avail(ms_part_avail),
      .cm_queue(hnq_cm_queue),
      .cm_idx(hnq_cm_idx_q),
      .drop_part(hnq_drop_ms),
      .wake_oh(hnq_ms_wake_oh)
  );

  dsy_hnq_wake #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS),
      .HNQ_DEPTH(HNQ_DEPTH)
  ) u_wake_wb (
      .clk(clk),
      .rst_n(rst_n),
      .wait_vec(pos_wait_wb),
      .part_oh(pos_part_flat),
      .pos_id(pos_id_flat),
      .avail(wb_part_avail),
      .cm_queue(hnq_cm_queue),
      .cm_idx(hnq_cm_idx_q),
      .drop_part(hnq_drop_wb),
      .wake_oh(hnq_wb_wake_oh)
  );

  // Room for a new recall is one resource for all partitions, so one waiter is woken at a
  // time. A woken waiter that finds the room taken parks again and waits for the level.
  dsy_hnq_wake #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS),
      .HNQ_DEPTH(HNQ_DEPTH),
      .SHARED(1)
  ) u_wake_rcl (
      .clk(clk),
      .rst_n(rst_n),
      .wait_vec(pos_wait_rcl),
      .part_oh(pos_part_flat),
      .pos_id(pos_id_flat),
      .avail({MAX_PARTS{hnq_rcl_room_q}}),
      .cm_queue(hnq_cm_queue),
      .cm_idx(hnq_cm_idx_q),
      .drop_part(hnq_drop_rcl),
      .wake_oh(hnq_rcl_wake_oh)
  );

  // ---------------------------------------------------------------------------
  // Way wake-ups

  // Candidates are the way waiters of the set whose partition holds the way, parked or
  // being sent back now. The free and the pass each wake the oldest, never the same one.
  wire [DEPTH-1:0] pos_way_free;
  wire [DEPTH-1:0] pos_way_pass;
  generate
    for (gk = 0; gk < DEPTH; gk = gk + 1) begin : g_way_cand
      wire [SET_W-1:0] entry_set = hnq_line_q[gk*LINE_W+:SET_W];
      wire waiter = ((hnq_st_q[gk] == ST_PARK) && (hnq_reason_q[gk] == WAIT_WAY)) ||
          (pos_sback[gk] && (hnq_cm_reason_q == WAIT_WAY));
      assign pos_way_free[gk] = hnq_vld_q[gk] && waiter && hnq_ev_msf_valid_q &&
          hnq_ev_msf_parts_q[hnq_part_q[gk]] && (hnq_ev_msf_set_q == entry_set);
      assign pos_way_pass[gk] = hnq_vld_q[gk] && waiter && hnq_pass_valid_q &&
          hnq_pass_parts_q[hnq_part_q[gk]] && (hnq_pass_set_q == entry_set);
    end
  endgenerate

  // The oldest waiter that can issue is preferred. With none, the oldest is woken anyway
  // and soon gives the way back, so the pass keeps going round until one can issue and
  // is never dropped.
  wire [DEPTH-1:0] pos_way_free_can = pos_way_free & pos_can;
  wire [DEPTH-1:0] hnq_way_free_oh = first_one(
      (|pos_way_free_can) ? pos_way_free_can : pos_way_free
  );
  wire [DEPTH-1:0] pos_way_pass_left = pos_way_pass & ~hnq_way_free_oh;
  wire [DEPTH-1:0] pos_way_pass_can = pos_way_pass_left & pos_can;
  wire [DEPTH-1:0] hnq_way_pass_oh = first_one(
      (|pos_way_pass_can) ? pos_way_pass_can : pos_way_pass_left
  );
  wire [DEPTH-1:0] hnq_way_wake_oh = hnq_way_free_oh | hnq_way_pass_oh;

  // A woken way waiter that commits, or goes back for any reason but WAIT_WAY, may have
  // left the way free, so the way is passed to the next waiter. WAIT_WAY again means
  // every way of its mask is held by an MSHR whose free will come, but that covers the
  // passed way only if its mask still holds it, so a mask change keeps the pass going.
  wire [DEPTH-1:0] hnq_cm_leave_oh = hnq_wkh_q & (pos_free | pos_sback);
  wire hnq_cm_leave = |hnq_cm_leave_oh;

  // Woken way waiters that are not ready give their ways back one a cycle, never beside a
  // commit that passes a way, in turn by position from the one after the last to give back.
  // A waiter counts from its first cycle not ready, and the pointer moves down with the
  // array, so none gives back twice while another waits to.
  reg [POS_W-1:0] hnq_give_ptr_q;
  wire [DEPTH-1:0] hnq_give_cand = pos_woken_way & ~pos_ready;
  wire [DEPTH-1:0] hnq_give_upper = hnq_give_cand & ({DEPTH{1'b1}} << hnq_give_ptr_q);
  wire [DEPTH-1:0] hnq_lose_way_oh = first_one(
      (|hnq_give_upper) ? hnq_give_upper : hnq_give_cand
  ) & {DEPTH{!hnq_cm_leave}};

  reg [POS_W-1:0] hnq_give_pos;
  reg [POS_W-1:0] hnq_free_pos;
  always @(*) begin : give_enc
    integer i;
    hnq_give_pos = {POS_W{1'b0}};
    hnq_free_pos = {POS_W{1'b0}};
    for (i = 0; i < DEPTH; i = i + 1) begin
      hnq_give_pos = hnq_give_pos | ({POS_W{hnq_lose_way_oh[i]}} & i[POS_W-1:0]);
      hnq_free_pos = hnq_free_pos | ({POS_W{pos_free[i]}} & i[POS_W-1:0]);
    end
  end

  wire [POS_W:0] hnq_give_base = (|hnq_lose_way_oh) ? ({1'b0, hnq_give_pos} + 1'b1) :
      {1'b0, hnq_give_ptr_q};
  wire hnq_give_down = hnq_free_any && ({1'b0, hnq_free_pos} < hnq_give_base);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hnq_give_ptr_q <= {POS_W{1'b0}};
    end else begin
      hnq_give_ptr_q <= hnq_give_base[POS_W-1:0] - {{(POS_W - 1) {1'b0}}, hnq_give_down};
    end
  end

  wire [ DEPTH-1:0] hnq_leave_oh = hnq_cm_leave_oh | hnq_lose_way_oh;
  reg  [ SET_W-1:0] hnq_pass_set_or;
  reg  [ WAY_W-1:0] hnq_pass_way_or;
  reg  [PART_W-1:0] hnq_pass_part;
  always @(*) begin : pass_gather
    integer i;
    hnq_pass_set_or = {SET_W{1'b0}};
    hnq_pass_way_or = {WAY_W{1'b0}};
    hnq_pass_part   = {PART_W{1'b0}};
    for (i = 0; i < DEPTH; i = i + 1) begin
      hnq_pass_set_or = hnq_pass_set_or | ({SET_W{hnq_leave_oh[i]}} & hnq_line_q[i*LINE_W+:SET_W]);
      hnq_pass_way_or = hnq_pass_way_or | ({WAY_W{hnq_leave_oh[i]}} & hnq_wkway_q[i]);
      hnq_pass_part   = hnq_pass_part | ({PART_W{hnq_leave_oh[i]}} & hnq_part_q[i]);
    end
  end
  wire [NUM_WAYS-1:0] hnq_leave_mask = hnq_way_mask_q[hnq_pass_part*NUM_WAYS+:NUM_WAYS];
  wire hnq_leave_end = (hnq_cm_done_q || !hnq_cm_leave) ? 1'b0 : (hnq_cm_reason_q == WAIT_WAY) &&
      hnq_leave_mask[hnq_pass_way_or] && !hnq_mask_chg_q[hnq_pass_part] &&
      !hnq_mask_chg[hnq_pass_part];
  assign hnq_pass_go  = (|hnq_leave_oh) && !hnq_leave_end;
  assign hnq_pass_set = hnq_pass_set_or;
  assign hnq_pass_way = hnq_pass_way_or;

  // ---------------------------------------------------------------------------
  // Allocation hold

  // An allocation sent back a second time because older operations in flight held its own
  // ways asks for a hold on its set. One set is held at a time, and the hold goes to the
  // oldest asking entry that can issue. No other operation of the set issues meanwhile,
  // and the holder issues once the operations of the set in flight have committed.
  wire hnq_xt_ah_busy;
  assign hnq_ah_busy = (|(pos_issued & pos_ah_set)) || hnq_xt_ah_busy;

  wire [DEPTH-1:0] hnq_ah_cand = hnq_ah_want_q & pos_can & pos_st_ready;
  wire [DEPTH-1:0] hnq_ah_grant_oh = first_one(hnq_ah_cand) & {DEPTH{!hnq_ah_valid_q}};
  wire hnq_ah_grant = |hnq_ah_grant_oh;

  // The hold ends at the holder's next feedback, or when it can no longer issue
  wire [DEPTH-1:0] hnq_ah_end_oh = hnq_ah_own_q & (pos_free | pos_sback | (pos_st_ready & pos_lose));
  wire hnq_ah_end = |hnq_ah_end_oh;

  reg [SET_W-1:0] hnq_ah_grant_set;
  always @(*) begin : ah_gather
    integer i;
    hnq_ah_grant_set = {SET_W{1'b0}};
    for (i = 0; i < DEPTH; i = i + 1) begin
      hnq_ah_grant_set = hnq_ah_grant_set | ({SET_W{hnq_ah_grant_oh[i]}} & hnq_line_q[i*LINE_W+:SET_W]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hnq_ah_valid_q <= 1'b0;
      hnq_ah_set_q   <= {SET_W{1'b0}};
    end else if (hnq_ah_grant) begin
      hnq_ah_valid_q <= 1'b1;
      hnq_ah_set_q   <= hnq_ah_grant_set;
    end else if (hnq_ah_end) begin
      hnq_ah_valid_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Per-position update, shift and load

  // The freed position and everything above it move down by one
  wire [DEPTH-1:0] hnq_shift = prefix_or(pos_free);

  wire [DEPTH:0] upd_vld;
  wire [ST_W-1:0] upd_st[0:DEPTH];
  wire [WAIT_W-1:0] upd_reason[0:DEPTH];
  wire [MSHR_W-1:0] upd_mshr[0:DEPTH];
  wire [DEPTH:0] upd_pred_vld;
  wire [DEPTH:0] upd_tail;
  wire [XT_SLOTS-1:0] upd_blk[0:DEPTH];
  wire [DEPTH:0] upd_retry;
  wire [1:0] upd_fetch[0:DEPTH];
  wire [1:0] upd_ferr[0:DEPTH];
  wire [DEPTH:0] upd_pool;
  wire [DEPTH:0] upd_wkh;
  wire [DEPTH:0] upd_held_once;
  wire [DEPTH:0] upd_ah_want;
  wire [DEPTH:0] upd_ah_own;
  wire [WAY_W-1:0] upd_wkway[0:DEPTH];
  wire [DEPTH-1:0] pos_pool_enter;
  wire hnq_pool_room;

  generate
    for (gk = 0; gk < DEPTH; gk = gk + 1) begin : g_upd
      // Event matches, for the parked reason and for a send-back in progress
      wire line_wb = hnq_ev_wbd_valid_q && (hnq_ev_wbd_line_q == hnq_line_q[gk*LINE_W+:LINE_W]);
      // A recall answer or grant acknowledgement wakes every recall waiter of its directory
      // set, which covers requests waiting for a directory victim of that set
      wire line_rcl = hnq_ev_rcl_valid_q && (hnq_ev_rcl_set_q == hnq_line_q[gk*LINE_W+:DIR_SET_W]);
      wire seq_hit = hnq_ev_hseq_valid_q && (hnq_ev_hseq_next_q == hnq_hseq_q[gk]);
      wire ms_park = hnq_ev_msf_valid_q && (hnq_ev_msf_idx_q == hnq_mshr_q[gk]);
      wire ms_sback = hnq_ev_msf_valid_q && (hnq_ev_msf_idx_q == hnq_cm_mshr_q);

      // The free of the entry's own MSHR with an error on a half it fetched marks those
      // halves. A replacement of a host request's line clears its marks.
      wire [1:0] fetch_failed_park = hnq_ev_msf_err_q & hnq_fetch_q[gk] &
          {2{ms_park && (hnq_st_q[gk] == ST_PARK) && (hnq_reason_q[gk] == WAIT_MSHR)}};
      wire [1:0] fetch_failed_sback = hnq_ev_msf_err_q & hnq_cm_fetch_q &
          {2{ms_sback && (hnq_cm_reason_q == WAIT_MSHR)}};
      wire line_rp = hnq_ev_rp_valid_q && hnq_hreq_q[gk] &&
          (hnq_ev_rp_line_q == hnq_line_q[gk*LINE_W+:LINE_W]);
      wire way_wake = hnq_way_wake_oh[gk] || hnq_mask_chg_q[hnq_part_q[gk]];

      reg park_event;
      reg sback_ready;
      always @(*) begin
        case (hnq_reason_q[gk])
          WAIT_MSHR: park_event = ms_park;
          WAIT_RECALL: park_event = line_rcl;
          WAIT_WB: park_event = line_wb;
          WAIT_HSEQ: park_event = seq_hit;
          WAIT_MSHR_RES: park_event = hnq_ms_wake_oh[gk];
          WAIT_WBB_RES: park_event = hnq_wb_wake_oh[gk];
          WAIT_WAY: park_event = way_wake;
          WAIT_RCL_FULL: park_event = hnq_rcl_wake_oh[gk];
          default: park_event = 1'b1;
        endcase
        case (hnq_cm_reason_q)
          WAIT_MSHR: sback_ready = ms_sback;
          WAIT_RECALL: sback_ready = line_rcl;
          WAIT_WB: sback_ready = line_wb;
          WAIT_HSEQ: sback_ready = seq_hit;
          WAIT_MSHR_RES: sback_ready = 1'b0;
          WAIT_WBB_RES: sback_ready = 1'b0;
          WAIT_WAY: sback_ready = way_wake;
          WAIT_RCL_FULL: sback_ready = 1'b0;
          default: sback_ready = 1'b1;
        endcase
      end

      wire pred_done = hnq_cm_queue && hnq_cm_done_q && (hnq_pred_id_q[gk] == hnq_cm_idx_q);
      wire [XT_SLOTS-1:0] blk_set = (hnq_cap_go && pos_cap_match[gk]) ? hnq_cap_oh : {XT_SLOTS{1'b0}};

      assign upd_vld[gk] = hnq_vld_q[gk];
      assign upd_st[gk] = hnq_pick_oh[gk] ? ST_ISSUED :
          pos_sback[gk] ? (sback_ready ? ST_READY : ST_PARK) :
          ((hnq_st_q[gk] == ST_PARK) && park_event) ? ST_READY :
          (hnq_lose_ms[gk] || hnq_lose_wb[gk] || hnq_lose_rcl[gk] || hnq_lose_way_oh[gk]) ?
          ST_PARK : hnq_st_q[gk];
      assign upd_reason[gk] = pos_sback[gk] ? hnq_cm_reason_q : hnq_reason_q[gk];
      assign upd_mshr[gk] = pos_sback[gk] ? hnq_cm_mshr_q : hnq_mshr_q[gk];
      assign upd_pred_vld[gk] = hnq_pred_vld_q[gk] && !pred_done;
      assign upd_tail[gk] = hnq_tail_q[gk] && !hnq_link_oh[gk];
      assign upd_blk[gk] = (hnq_blk_q[gk] & ~hnq_xt_free_oh) | blk_set;
      assign upd_retry[gk] = hnq_retry_q[gk] || pos_sback[gk];
      assign upd_fetch[gk] = pos_sback[gk] ? hnq_cm_fetch_q : hnq_fetch_q[gk];
      assign upd_ferr[gk] = (hnq_ferr_q[gk] & {2{!line_rp}}) |
          (pos_sback[gk] ? fetch_failed_sback : fetch_failed_park);

      // A recall waiter, or a waiter for recall room, leaves its partition's quota for the
      // pool, and stays there until it leaves the queue so that the quota count only grows
      // by admission
      assign pos_pool_enter[gk] = pos_sback[gk] &&
          ((hnq_cm_reason_q == WAIT_RECALL) || (hnq_cm_reason_q == WAIT_RCL_FULL)) &&
          !sback_ready && !hnq_pool_q[gk] && hnq_pool_room;
      assign upd_pool[gk] = hnq_pool_q[gk] || pos_pool_enter[gk];

      // A held send-back after the first asks for the hold, and any other feedback ends the
      // asking
      wire held_sback = pos_sback[gk] && hnq_cm_held_q;
      assign upd_held_once[gk] = hnq_held_once_q[gk] || held_sback;
      assign upd_ah_want[gk] = (pos_free[gk] || pos_sback[gk]) ? (held_sback && hnq_held_once_q[gk]) :
          hnq_ah_want_q[gk];
      assign upd_ah_own[gk] = hnq_ah_grant_oh[gk] || (hnq_ah_own_q[gk] && !hnq_ah_end_oh[gk]);

      assign upd_wkh[gk] = hnq_way_wake_oh[gk] ||
          (hnq_wkh_q[gk] && !pos_free[gk] && !pos_sback[gk] && !hnq_lose_way_oh[gk]);
      assign upd_wkway[gk] = hnq_way_free_oh[gk] ? hnq_ev_msf_way_q :
          hnq_way_pass_oh[gk] ? hnq_pass_way_q : hnq_wkway_q[gk];
    end
  endgenerate

  assign upd_vld[DEPTH] = 1'b0;
  assign upd_st[DEPTH] = ST_READY;
  assign upd_reason[DEPTH] = WAIT_NONE;
  assign upd_mshr[DEPTH] = {MSHR_W{1'b0}};
  assign upd_pred_vld[DEPTH] = 1'b0;
  assign upd_tail[DEPTH] = 1'b0;
  assign upd_blk[DEPTH] = {XT_SLOTS{1'b0}};
  assign upd_retry[DEPTH] = 1'b0;
  assign upd_fetch[DEPTH] = 2'b00;
  assign upd_ferr[DEPTH] = 2'b00;
  assign upd_pool[DEPTH] = 1'b0;
  assign upd_wkh[DEPTH] = 1'b0;
  assign upd_held_once[DEPTH] = 1'b0;
  assign upd_ah_want[DEPTH] = 1'b0;
  assign upd_ah_own[DEPTH] = 1'b0;
  assign upd_wkway[DEPTH] = {WAY_W{1'b0}};

  // Control state
  always @(posedge clk or negedge rst_n) begin : ctrl_seq
    integer i;
    if (!rst_n) begin
      hnq_vld_q <= {DEPTH{1'b0}};
      hnq_pred_vld_q <= {DEPTH{1'b0}};
      hnq_tail_q <= {DEPTH{1'b0}};
      hnq_retry_q <= {DEPTH{1'b0}};
      hnq_pool_q <= {DEPTH{1'b0}};
      hnq_wkh_q <= {DEPTH{1'b0}};
      hnq_held_once_q <= {DEPTH{1'b0}};
      hnq_ah_want_q <= {DEPTH{1'b0}};
      hnq_ah_own_q <= {DEPTH{1'b0}};
      for (i = 0; i < DEPTH; i = i + 1) begin
        hnq_fetch_q[i] <= 2'b00;
        hnq_ferr_q[i] <= 2'b00;
        hnq_st_q[i] <= ST_READY;
        hnq_reason_q[i] <= WAIT_NONE;
        hnq_blk_q[i] <= {XT_SLOTS{1'b0}};
      end
    end else begin
      for (i = 0; i < DEPTH; i = i + 1) begin
        if (adm_valid && (hnq_new_pos == i[POS_W:0])) begin
          hnq_vld_q[i] <= 1'b1;
          hnq_st_q[i] <= hnq_byp_go ? ST_ISSUED : ST_READY;
          hnq_reason_q[i] <= WAIT_NONE;
          hnq_pred_vld_q[i] <= hnq_link_go;
          hnq_tail_q[i] <= 1'b1;
          hnq_blk_q[i] <= hnq_new_blk;
          hnq_retry_q[i] <= 1'b0;
          hnq_fetch_q[i] <= 2'b00;
          hnq_ferr_q[i] <= 2'b00;
          hnq_pool_q[i] <= 1'b0;
          hnq_wkh_q[i] <= 1'b0;
          hnq_held_once_q[i] <= 1'b0;
          hnq_ah_want_q[i] <= 1'b0;
          hnq_ah_own_q[i] <= 1'b0;
        end else if (hnq_shift[i]) begin
          hnq_vld_q[i] <= upd_vld[i+1];
          hnq_st_q[i] <= upd_st[i+1];
          hnq_reason_q[i] <= upd_reason[i+1];
          hnq_pred_vld_q[i] <= upd_pred_vld[i+1];
          hnq_tail_q[i] <= upd_tail[i+1];
          hnq_blk_q[i] <= upd_blk[i+1];
          hnq_retry_q[i] <= upd_retry[i+1];
          hnq_fetch_q[i] <= upd_fetch[i+1];
          hnq_ferr_q[i] <= upd_ferr[i+1];
          hnq_pool_q[i] <= upd_pool[i+1];
          hnq_wkh_q[i] <= upd_wkh[i+1];
          hnq_held_once_q[i] <= upd_held_once[i+1];
          hnq_ah_want_q[i] <= upd_ah_want[i+1];
          hnq_ah_own_q[i] <= upd_ah_own[i+1];
        end else begin
          hnq_vld_q[i] <= upd_vld[i];
          hnq_st_q[i] <= upd_st[i];
          hnq_reason_q[i] <= upd_reason[i];
          hnq_pred_vld_q[i] <= upd_pred_vld[i];
          hnq_tail_q[i] <= upd_tail[i];
          hnq_blk_q[i] <= upd_blk[i];
          hnq_retry_q[i] <= upd_retry[i];
          hnq_fetch_q[i] <= upd_fetch[i];
          hnq_ferr_q[i] <= upd_ferr[i];
          hnq_pool_q[i] <= upd_pool[i];
          hnq_wkh_q[i] <= upd_wkh[i];
          hnq_held_once_q[i] <= upd_held_once[i];
          hnq_ah_want_q[i] <= upd_ah_want[i];
          hnq_ah_own_q[i] <= upd_ah_own[i];
        end
      end
    end
  end

  // Entry fields that only move with the array
  always @(posedge clk) begin : field_seq
    integer i;
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (adm_valid && (hnq_new_pos == i[POS_W:0])) begin
        hnq_mshr_q[i] <= {MSHR_W{1'b0}};
        hnq_pred_id_q[i] <= hnq_link_id;
        hnq_id_q[i] <= hnq_new_id;
        hnq_line_q[i*LINE_W+:LINE_W] <= adm_line;
        hnq_part_q[i] <= adm_part;
        hnq_src_q[i] <= adm_src;
        hnq_hwr_q[i] <= adm_hwr;
        hnq_hreq_q[i] <= adm_hreq;
        hnq_hseq_q[i] <= adm_hseq;
        hnq_wkway_q[i] <= {WAY_W{1'b0}};
      end else if (hnq_shift[i] && (i < DEPTH - 1)) begin
        hnq_mshr_q[i] <= upd_mshr[i+1];
        hnq_wkway_q[i] <= upd_wkway[i+1];
        hnq_pred_id_q[i] <= hnq_pred_id_q[i+1];
        hnq_id_q[i] <= hnq_id_q[i+1];
        hnq_line_q[i*LINE_W+:LINE_W] <= hnq_line_q[(i+1)*LINE_W+:LINE_W];
        hnq_part_q[i] <= hnq_part_q[i+1];
        hnq_src_q[i] <= hnq_src_q[i+1];
        hnq_hwr_q[i] <= hnq_hwr_q[i+1];
        hnq_hreq_q[i] <= hnq_hreq_q[i+1];
        hnq_hseq_q[i] <= hnq_hseq_q[i+1];
      end else if (!hnq_shift[i]) begin
        hnq_mshr_q[i]  <= upd_mshr[i];
        hnq_wkway_q[i] <= upd_wkway[i];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Occupancy and recall-wait pool

  reg [PART_W-1:0] hnq_free_part;
  reg [PART_W-1:0] hnq_sback_part;
  reg [HSEQ_W-1:0] hnq_sback_hseq;
  reg hnq_sback_hwr;
  always @(*) begin : retire_gather
    integer i;
    hnq_free_part  = {PART_W{1'b0}};
    hnq_sback_part = {PART_W{1'b0}};
    hnq_sback_hseq = {HSEQ_W{1'b0}};
    hnq_sback_hwr  = 1'b0;
    for (i = 0; i < DEPTH; i = i + 1) begin
      hnq_free_part  = hnq_free_part | ({PART_W{pos_free[i]}} & hnq_part_q[i]);
      hnq_sback_part = hnq_sback_part | ({PART_W{pos_sback[i]}} & hnq_part_q[i]);
      hnq_sback_hseq = hnq_sback_hseq | ({HSEQ_W{pos_sback[i]}} & hnq_hseq_q[i]);
      hnq_sback_hwr  = hnq_sback_hwr | (pos_sback[i] & hnq_hwr_q[i]);
    end
  end

  dsy_hnq_count #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS),
      .HNQ_DEPTH(HNQ_DEPTH)
  ) u_count (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_hnq_quota(cfg_hnq_quota),
      .adm_valid(adm_valid),
      .adm_part(adm_part),
      .free_any(hnq_free_any),
      .free_idx(hnq_cm_idx_q),
      .free_part(hnq_free_part),
      .free_pool(|(pos_free & hnq_pool_q)),
      .pool_enter(|pos_pool_enter),
      .sback_part(hnq_sback_part),
      .new_id(hnq_new_id),
      .count(hnq_count),
      .pool_room(hnq_pool_room),
      .hnq_occ(hnq_occ),
      .hnq_free(hnq_free)
  );

  // ---------------------------------------------------------------------------
  // Completion and maintenance in-flight table

  wire hnq_aux_go;
  wire hnq_mnt_go;

  dsy_hnq_xt #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS),
      .XT_SLOTS(XT_SLOTS),
      .XT_W(XT_W)
  ) u_xt (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_mnt_interval(cfg_mnt_interval),
      .aux_valid(aux_valid),
      .aux_line(aux_op[OP_LINE_LO+:LINE_W]),
      .mnt_valid(mnt_valid),
      .mnt_line(mnt_op[OP_LINE_LO+:LINE_W]),
      .hold_valid(mnt_hold_valid),
      .hold_set(mnt_hold_set),
      .ah_valid(hnq_ah_valid_q),
      .ah_set(hnq_ah_set_q),
      .ah_busy(hnq_xt_ah_busy),
      .adm_line(adm_line),
      .slot_aux(hnq_slot_s2 == SLOT_AUX),
      .slot_mnt(hnq_slot_s2 == SLOT_MNT),
      .aux_go(hnq_aux_go),
      .mnt_go(hnq_mnt_go),
      .cm_xop(hnq_cm_xop),
      .line_busy(hnq_xt_line_busy),
      .cap_go(hnq_cap_go),
      .cap_line(hnq_cap_line),
      .cap_oh(hnq_cap_oh),
      .cap_hold(hnq_cap_hold),
      .free_oh(hnq_xt_free_oh),
      .adm_blk(hnq_new_blk),
      .aux_elig(hnq_aux_elig),
      .mnt_elig(hnq_mnt_elig),
      .aux_slot(hnq_aux_slot),
      .mnt_slot(hnq_mnt_slot)
  );

  // Slots whose line has a queue entry in flight
  always @(*) begin : busy_or
    integer i;
    hnq_xt_line_busy = {XT_SLOTS{1'b0}};
    for (i = 0; i < DEPTH; i = i + 1) begin
      hnq_xt_line_busy = hnq_xt_line_busy | (hnq_blk_q[i] & {XT_SLOTS{pos_issued[i]}});
    end
  end

  // ---------------------------------------------------------------------------
  // Partition grant for the next slot

  // A partition requests if it still has a ready entry after this cycle's pick
  wire [NUM_PARTS-1:0] hnq_queue_req;
  wire [NUM_PARTS-1:0] hnq_byp_req;
  generate
    for (gp = 0; gp < NUM_PARTS; gp = gp + 1) begin : g_part_req
      wire [DEPTH-1:0] vec = pos_count & pos_part_oh[gp];
      wire picked = (hnq_slot_s2 == SLOT_QUEUE) && (hnq_part_s2 == gp);
      assign hnq_queue_req[gp] = two_or_more(vec) || (|vec && !picked);
      assign hnq_byp_req[gp]   = hnq_byp_try && (adm_part == gp);
    end
  endgenerate

  wire hnq_xop_win = hnq_aux_elig || hnq_mnt_elig;
  wire [NUM_PARTS-1:0] hnq_wfq_req = hnq_byp_try ? hnq_byp_req :
      hnq_xop_win ? {NUM_PARTS{1'b0}} : hnq_queue_req;
  wire [NUM_PARTS-1:0] hnq_wfq_gnt;
  wire hnq_wfq_take = hnq_byp_try ? hnq_byp_go : 1'b1;

  dsy_wfq #(
      .N(NUM_PARTS),
      .COST_W(2)
  ) u_wfq (
      .clk(clk),
      .rst_n(rst_n),
      .req(hnq_wfq_req),
      .cost({NUM_PARTS{2'd1}}),
      .weight(cfg_ing_weight[NUM_PARTS*WEIGHT_W-1:0]),
      .gnt(hnq_wfq_gnt),
      .take(hnq_wfq_take)
  );

  reg [PART_W-1:0] hnq_gnt_part;
  always @(*) begin : gnt_enc
    integer i;
    hnq_gnt_part = {PART_W{1'b0}};
    for (i = 0; i < NUM_PARTS; i = i + 1) begin
      if (hnq_wfq_gnt[i]) begin
        hnq_gnt_part = hnq_gnt_part | i[PART_W-1:0];
      end
    end
  end

  wire hnq_queue_claim = !hnq_byp_try && !hnq_xop_win && (|hnq_wfq_gnt);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hnq_slot_s2 <= SLOT_NONE;
      hnq_part_s2 <= {PART_W{1'b0}};
    end else begin
      hnq_slot_s2 <= hnq_aux_elig ? SLOT_AUX : hnq_mnt_elig ? SLOT_MNT :
          hnq_queue_claim ? SLOT_QUEUE : SLOT_NONE;
      hnq_part_s2 <= hnq_gnt_part;
    end
  end

  // ---------------------------------------------------------------------------
  // Issue side

  assign hnq_aux_go = (hnq_slot_s2 == SLOT_AUX) && aux_valid;
  assign hnq_mnt_go = (hnq_slot_s2 == SLOT_MNT) && mnt_valid;
  assign aux_ready  = hnq_aux_go;
  assign mnt_ready  = hnq_mnt_go;

  dsy_hnq_issue #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS),
      .HNQ_DEPTH(HNQ_DEPTH),
      .XT_W(XT_W)
  ) u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .slot_queue(hnq_slot_s2 == SLOT_QUEUE),
      .slot_part(hnq_part_s2),
      .pos_ready(pos_ready),
      .part_oh(pos_part_flat),
      .pos_id(pos_id_flat),
      .pos_src(pos_src_flat),
      .pos_hwr(hnq_hwr_q),
      .pos_retry(hnq_retry_q),
      .pos_ferr(pos_ferr_flat),
      .pos_woken_rcl(pos_woken_rcl),
      .adm_valid(adm_valid),
      .adm_op(adm_op),
      .new_id(hnq_new_id),
      .byp_go(hnq_byp_go),
      .aux_go(hnq_aux_go),
      .aux_op(aux_op),
      .aux_slot(hnq_aux_slot),
      .mnt_go(hnq_mnt_go),
      .mnt_op(mnt_op),
      .mnt_slot(hnq_mnt_slot),
      .sback_hwr(hnq_sback_hwr),
      .sback_hseq(hnq_sback_hseq),
      .pick_oh(hnq_pick_oh),
      .hptr(hnq_hptr),
      .iss_valid(iss_valid),
      .iss_cls(iss_cls),
      .iss_idx(iss_idx),
      .iss_op(iss_op),
      .iss_set(iss_set),
      .iss_retry(iss_retry),
      .iss_fetch_err(iss_fetch_err),
      .iss_rcl_wake(iss_rcl_wake),
      .iss_rsv(hnq_iss_rsv)
  );

  assign iss_rsv = hnq_iss_rsv;

endmodule
