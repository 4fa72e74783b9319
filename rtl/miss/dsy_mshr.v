// MSHR file. Each entry tracks one missing line (way, owner partition, pending sectors
// and up to four waiting reads per half) and fetches each half with one 64-byte memory
// read. Read data goes to the data array as a fill, and the merged half answers the
// waiting reads. A read whose port has no response space, or whose fill found every
// answer slot taken, is answered later by a data-array read while its sectors stay
// pending. A half closes (ev_ms_fill) once its fill is in the array and all its reads
// are answered, and the entry frees (ev_ms_free) once every fetched half has closed
// or, after a read error, once the repair of every failed half has committed.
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
    ev_ms_free_set,
    ev_ms_free_way,
    ev_ms_free_err,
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
  output [2-1:0] lk_ms_full;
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
  output [SET_W-1:0] ev_ms_free_set;
  output [WAY_W-1:0] ev_ms_free_way;
  output [2-1:0] ev_ms_free_err;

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

  localparam NUM_HALVES = 2 * NUM_MSHRS;
  localparam HALF_IDX_W = MSHR_W + 1;
  localparam LIST_SLOTS = 4;
  localparam LIST_W = 2;
  localparam ANSWER_SLOTS = 16;
  localparam FILL_DEPTH = 4;
  localparam PART_CNT_W = 16;

  // Entry state
  reg [NUM_MSHRS-1:0] ent_valid_q;
  reg [NUM_MSHRS*LINE_W-1:0] ent_line_q;
  reg [NUM_MSHRS*WAY_W-1:0] ent_way_q;
  reg [NUM_MSHRS*PART_W-1:0] ent_part_q;
  reg [NUM_MSHRS*4-1:0] ent_pend_q;
  reg [NUM_MSHRS*4-1:0] ent_fill_q;
  reg [NUM_MSHRS*4-1:0] ent_restore_q;
  reg [NUM_MSHRS*4-1:0] ent_partial_q;
  reg [NUM_MSHRS-1:0] ent_retire_q;

  // Half state, indexed by {entry, half}
  reg [NUM_HALVES-1:0] half_fetch_q;
  reg [NUM_HALVES-1:0] half_landed_q;
  reg [NUM_HALVES-1:0] half_err_q;
  reg [NUM_HALVES-1:0] half_busy_q;
  reg [NUM_HALVES-1:0] half_closed_q;
  reg [NUM_HALVES-1:0] half_wait_q;
  reg [NUM_HALVES-1:0] half_quiet_q;
  reg [NUM_HALVES-1:0] half_rep_sent_q;
  reg [NUM_HALVES-1:0] half_rep_done_q;
  reg [NUM_HALVES*LIST_SLOTS-1:0] half_occ_q;
  reg [NUM_HALVES*SRC_W-1:0] half_dsrc_q;

  wire [NUM_MSHRS-1:0] ent_valid_d;
  wire [NUM_MSHRS*LINE_W-1:0] ent_line_d;
  wire [NUM_MSHRS*WAY_W-1:0] ent_way_d;
  wire [NUM_MSHRS*PART_W-1:0] ent_part_d;
  wire [NUM_MSHRS*4-1:0] ent_pend_d;
  wire [NUM_MSHRS*4-1:0] ent_fill_d;
  wire [NUM_MSHRS*4-1:0] ent_restore_d;
  wire [NUM_MSHRS*4-1:0] ent_partial_d;
  wire [NUM_MSHRS-1:0] lk_valid_x;
  wire [NUM_MSHRS*4-1:0] lk_pend_x;
  wire [NUM_MSHRS*2-1:0] lk_merge_ok_x;
  wire [NUM_MSHRS*2-1:0] lk_full_x;
  wire [NUM_MSHRS-1:0] ent_merge;
  wire [NUM_MSHRS-1:0] retire_req;
  wire [NUM_MSHRS-1:0] repair_req;
  wire [NUM_MSHRS-1:0] rep_commit;

  wire [NUM_HALVES-1:0] half_fetch_d;
  wire [NUM_HALVES-1:0] half_landed_d;
  wire [NUM_HALVES-1:0] half_err_d;
  wire [NUM_HALVES-1:0] half_busy_d;
  wire [NUM_HALVES-1:0] half_closed_d;
  wire [NUM_HALVES-1:0] half_wait_d;
  wire [NUM_HALVES-1:0] half_quiet_d;
  wire [NUM_HALVES-1:0] half_rep_sent_d;
  wire [NUM_HALVES-1:0] half_rep_done_d;
  wire [NUM_HALVES*LIST_SLOTS-1:0] half_occ_d;
  wire [NUM_HALVES*SRC_W-1:0] half_dsrc_d;
  wire [NUM_HALVES-1:0] half_ok;
  wire [NUM_HALVES-1:0] rework_req;
  wire [NUM_HALVES-1:0] close_req;

  // Commit-side requests
  wire ma_alloc = ma_valid & ma_new;
  wire ma_merge = ma_valid & ~ma_new;
  wire [LIST_SLOTS-1:0] ma_list_occ = half_occ_q[{ma_idx, ma_rd_half}*LIST_SLOTS+:LIST_SLOTS];
  wire [LIST_SLOTS-1:0] ma_list_free = ~ma_list_occ;
  wire [LIST_SLOTS-1:0] ma_list_pick = ma_alloc ? {{(LIST_SLOTS - 1) {1'b0}}, 1'b1} :
      ma_list_free & (~ma_list_free + {{(LIST_SLOTS - 1) {1'b0}}, 1'b1});
  reg [LIST_W-1:0] ma_list_slot;
  wire [4-1:0] ma_fill = ma_pend & {{2{ma_fetch[1]}}, {2{ma_fetch[0]}}};
  reg [4-1:0] ma_keep_any;
  reg [4-1:0] ma_keep_all;
  reg [128-1:0] ma_keep_forced;
  integer i;

  always @(*) begin
    ma_list_slot = {LIST_W{1'b0}};
    for (i = 0; i < LIST_SLOTS; i = i + 1) begin
      if (ma_list_pick[i]) begin
        ma_list_slot = ma_list_slot | i[LIST_W-1:0];
      end
    end
    for (i = 0; i < 4; i = i + 1) begin
      ma_keep_any[i] = |ma_keep[i*32+:32];
      ma_keep_all[i] = &ma_keep[i*32+:32];
      ma_keep_forced[i*32+:32] = ma_pend[i] ? ma_keep[i*32+:32] : 32'hffff_ffff;
    end
  end

  // Answer, job and fetch interfaces
  wire [HALF_IDX_W-1:0] ans_half;
  wire [LIST_W-1:0] ans_slot;
  wire ans_fire;
  wire ans_defer;
  wire [SRC_W-1:0] ans_src;
  wire ans_end;
  wire rsv_space;
  wire ld_valid;
  wire [MSHR_W-1:0] ld_entry;
  wire ld_half;
  wire ld_err;
  wire ld_quiet;
  wire loc_valid;
  wire [MSHR_W-1:0] loc_entry;
  wire loc_half;
  wire rw_valid;
  wire [NUM_HALVES-1:0] rw_gnt;
  wire [HALF_IDX_W-1:0] rw_idx;
  wire rw_ready;

  // Pickers
  wire close_any;
  wire [NUM_HALVES-1:0] close_gnt;
  wire [HALF_IDX_W-1:0] close_idx;
  wire retire_any;
  wire [NUM_MSHRS-1:0] retire_gnt;
  wire [MSHR_W-1:0] retire_idx;
  wire repair_any;
  wire [NUM_MSHRS-1:0] repair_gnt;
  wire [MSHR_W-1:0] repair_idx;
  wire aux_load;

  // Ports whose response space suggests a deferred answer can go now
  wire [16-1:0] credit_seen;
  genvar gs;

  generate
    for (gs = 0; gs < 16; gs = gs + 1) begin : g_credit
      if (gs < NUM_SRCS) begin : g_src
        assign credit_seen[gs] = |rsp_credit[gs*RSP_CREDIT_W+:RSP_CREDIT_W];
      end else begin : g_none
        assign credit_seen[gs] = 1'b0;
      end
    end
  endgenerate

  // Per-entry and per-half next state
  genvar ge;
  genvar gh;

  generate
    for (ge = 0; ge < NUM_MSHRS; ge = ge + 1) begin : g_ent
      localparam [MSHR_W-1:0] IDX = ge;

      wire alloc = ma_alloc & (ma_idx == IDX);
      wire merge = ma_merge & (ma_idx == IDX);
      wire [2-1:0] reopen;
      wire [4-1:0] close_clear = {
        {2{close_gnt[2*ge+1] & ~reopen[1]}}, {2{close_gnt[2*ge] & ~reopen[0]}}
      };
      wire [4-1:0] reopen_pend = {{2{reopen[1]}}, {2{reopen[0]}}};
      wire [2-1:0] err_q = half_err_q[2*ge+:2];
      wire [2-1:0] rep_sent_q = half_rep_sent_q[2*ge+:2];
      wire [2-1:0] rep_done_q = half_rep_done_q[2*ge+:2];
      wire rep_busy = |(rep_sent_q & ~rep_done_q);

      for (gh = 0; gh < 2; gh = gh + 1) begin : g_half
        localparam HI = 2 * ge + gh;
        localparam [HALF_IDX_W-1:0] HIDX = HI;

        wire ld_hit = ld_valid & ({ld_entry, ld_half} == HIDX);
        wire mrs_hit = mrs_valid & ({mrs_tag, mrs_half} == HIDX);
        wire end_hit = (ans_end & (ans_half == HIDX)) | (mrs_hit & half_quiet_q[HI]);
        wire fire_hit = ans_fire & (ans_half == HIDX);
        wire defer_hit = ans_defer & (ans_half == HIDX);
        wire rd_here = ma_rd_valid & (ma_rd_half == gh);
        wire [LIST_SLOTS-1:0] occ_q = half_occ_q[HI*LIST_SLOTS+:LIST_SLOTS];
        wire [LIST_SLOTS-1:0] occ_clear = fire_hit ? ({{(LIST_SLOTS - 1) {1'b0}}, 1'b1} << ans_slot) : {LIST_SLOTS{1'b0}};
        wire [LIST_SLOTS-1:0] occ_add = rd_here ? ma_list_pick : {LIST_SLOTS{1'b0}};
        wire [SRC_W-1:0] dsrc_q = half_dsrc_q[HI*SRC_W+:SRC_W];
        wire idle = ~half_busy_q[HI] & ~|occ_q;

        assign reopen[gh] = merge & (rd_here | ma_fetch[gh] | |ma_pend[2*gh+:2]);

        assign half_fetch_d[HI] = alloc ? ma_fetch[gh] : (half_fetch_q[HI] | (merge & ma_fetch[gh]));
        assign half_landed_d[HI] = ~alloc & (half_landed_q[HI] | ld_hit);
        assign half_err_d[HI] = ~alloc & (half_err_q[HI] | (ld_hit & ld_err));
        assign half_busy_d[HI] = ~alloc & (half_busy_q[HI] | (ld_hit & ~(ld_quiet & ld_err))) & ~end_hit;
        assign half_quiet_d[HI] = ~alloc & ((half_quiet_q[HI] & ~mrs_hit) | (ld_hit & ld_quiet & ~ld_err));
        assign half_closed_d[HI] = ~alloc & ~reopen[gh] & (half_closed_q[HI] | close_gnt[HI]);
        assign half_rep_sent_d[HI] = ~alloc & (half_rep_sent_q[HI] |
            (repair_gnt[ge] & aux_load & half_err_q[HI]));
        assign half_rep_done_d[HI] = ~alloc & (half_rep_done_q[HI] |
            (rep_commit[ge] & half_rep_sent_q[HI]));
        assign half_wait_d[HI] = ~alloc & (defer_hit | (half_wait_q[HI] & ~ld_hit));
        assign half_dsrc_d[HI*SRC_W+:SRC_W] = defer_hit ? ans_src : dsrc_q;
        assign half_occ_d[HI*LIST_SLOTS+:LIST_SLOTS] = alloc ? occ_add :
            ((occ_q & ~occ_clear) | ((merge & rd_here) ? occ_add : {LIST_SLOTS{1'b0}}));

        // Lookup view: this cycle's own events, but not the commit stage's request
        assign lk_merge_ok_x[HI] = ~half_fetch_q[HI] |
            (~half_closed_q[HI] & ~close_gnt[HI] & ~half_err_q[HI] & ~(ld_hit & ld_err));
        assign lk_full_x[HI] = &(occ_q & ~occ_clear);

        // Fetched halves finish by closing, or by answering every read with an error
        assign half_ok[HI] = ~half_fetch_q[HI] | half_closed_q[HI] | (half_err_q[HI] & idle);
        assign rework_req[HI] = ent_valid_q[ge] & half_fetch_q[HI] & half_landed_q[HI] &
            ~half_busy_q[HI] & (|occ_q) & (~half_wait_q[HI] | credit_seen[dsrc_q]);
        assign close_req[HI] = ent_valid_q[ge] & half_fetch_q[HI] & half_landed_q[HI] &
            ~half_err_q[HI] & idle & ~half_closed_q[HI];
      end

      assign ent_merge[ge] = merge;

      // A merge in the cycle of the free event keeps the entry alive, because the
      // commit stage could not see that event yet
      assign ent_valid_d[ge] = alloc | (ent_valid_q[ge] & ~(ent_retire_q[ge] & ~merge));
      assign ent_line_d[ge*LINE_W+:LINE_W] = alloc ? ma_line : ent_line_q[ge*LINE_W+:LINE_W];
      assign ent_way_d[ge*WAY_W+:WAY_W] = alloc ? ma_way : ent_way_q[ge*WAY_W+:WAY_W];
      assign ent_part_d[ge*PART_W+:PART_W] = alloc ? ma_part : ent_part_q[ge*PART_W+:PART_W];
      // A read that joins a half closed since its lookup makes the half pending again,
      // so that writes wait until the read has its data
      assign ent_pend_d[ge*4+:4] = alloc ? ma_pend : ((ent_pend_q[ge*4+:4] & ~close_clear) |
          (merge ? ma_pend : 4'b0000) | reopen_pend);
      assign ent_fill_d[ge*4+:4] = alloc ? ma_fill :
          (ent_fill_q[ge*4+:4] | (merge ? ma_fill : 4'b0000));
      // A repair puts back only sectors that were not already valid at the fetch
      assign ent_restore_d[ge*4+:4] = alloc ? (ma_fill & ~ma_keep_all) :
          (ent_restore_q[ge*4+:4] | (merge ? (ma_fill & ~ma_keep_all) : 4'b0000));
      assign ent_partial_d[ge*4+:4] = alloc ? (ma_fill & ma_keep_any & ~ma_keep_all) :
          (ent_partial_q[ge*4+:4] | (merge ? (ma_fill & ma_keep_any & ~ma_keep_all) : 4'b0000));

      assign lk_valid_x[ge] = ent_valid_q[ge] & ~ent_retire_q[ge];
      assign lk_pend_x[ge*4+:4] = ent_pend_q[ge*4+:4] &
          ~{{2{close_gnt[2*ge+1]}}, {2{close_gnt[2*ge]}}};

      assign rep_commit[ge] = cmt_valid & cmt_done & (cmt_cls == CLS_AUX) & (cmt_src == SRC_REPAIR) &
          (cmt_rid == {{(RID_W - MSHR_W) {1'b0}}, IDX});

      // A repair waits for every fetched half, so it restores both at once when both
      // fail. A fetch added later gets a repair of its own if it fails too, once the
      // earlier one has committed, because a commit names only the entry.
      assign repair_req[ge] = ent_valid_q[ge] & |(err_q & ~rep_sent_q) & ~rep_busy &
          (~half_fetch_q[2*ge] | half_landed_q[2*ge]) &
          (~half_fetch_q[2*ge+1] | half_landed_q[2*ge+1]);
      assign retire_req[ge] = ent_valid_q[ge] & ~ent_retire_q[ge] & ~merge &
          half_ok[2*ge] & half_ok[2*ge+1] & ~|(err_q & ~rep_done_q);
    end
  endgenerate

  // Entry and half registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_valid_q <= {NUM_MSHRS{1'b0}};
      ent_pend_q <= {NUM_MSHRS * 4{1'b0}};
      ent_retire_q <= {NUM_MSHRS{1'b0}};
      half_fetch_q <= {NUM_HALVES{1'b0}};
      half_landed_q <= {NUM_HALVES{1'b0}};
      half_err_q <= {NUM_HALVES{1'b0}};
      half_busy_q <= {NUM_HALVES{1'b0}};
      half_closed_q <= {NUM_HALVES{1'b0}};
      half_wait_q <= {NUM_HALVES{1'b0}};
      half_quiet_q <= {NUM_HALVES{1'b0}};
      half_rep_sent_q <= {NUM_HALVES{1'b0}};
      half_rep_done_q <= {NUM_HALVES{1'b0}};
      half_occ_q <= {NUM_HALVES * LIST_SLOTS{1'b0}};
    end else begin
      ent_valid_q <= ent_valid_d;
      ent_pend_q <= ent_pend_d;
      ent_retire_q <= retire_any ? retire_gnt : {NUM_MSHRS{1'b0}};
      half_fetch_q <= half_fetch_d;
      half_landed_q <= half_landed_d;
      half_err_q <= half_err_d;
      half_busy_q <= half_busy_d;
      half_closed_q <= half_closed_d;
      half_wait_q <= half_wait_d;
      half_quiet_q <= half_quiet_d;
      half_rep_sent_q <= half_rep_sent_d;
      half_rep_done_q <= half_rep_done_d;
      half_occ_q <= half_occ_d;
    end
  end

  always @(posedge clk) begin
    ent_line_q <= ent_line_d;
    ent_way_q <= ent_way_d;
    ent_part_q <= ent_part_d;
    ent_fill_q <= ent_fill_d;
    ent_restore_q <= ent_restore_d;
    ent_partial_q <= ent_partial_d;
    half_dsrc_q <= half_dsrc_d;
  end

  // Lookup against the state after this cycle's own events. The allocation or merge
  // of the commit stage in the same cycle is left out to keep it off the lookup's
  // wide reductions. It never concerns the looked-up line, because the ordering
  // queue keeps one operation per line between issue and commit, and the tag
  // pipeline already keeps that operation's way from younger operations of the set.
  wire [SET_W-1:0] lk_set = lk_line[SET_W-1:0];
  reg [NUM_MSHRS-1:0] lk_match;
  reg [MSHR_W-1:0] lk_idx_d;
  reg [4-1:0] lk_pend_d;
  reg [2-1:0] lk_merge_ok_d;
  reg [2-1:0] lk_full_d;
  reg [NUM_WAYS-1:0] lk_lock_d;
  integer e;

  always @(*) begin
    lk_idx_d = {MSHR_W{1'b0}};
    lk_pend_d = 4'b0000;
    lk_merge_ok_d = 2'b00;
    lk_full_d = 2'b00;
    lk_lock_d = {NUM_WAYS{1'b0}};
    for (e = 0; e < NUM_MSHRS; e = e + 1) begin
      lk_match[e] = lk_valid_x[e] & (ent_line_q[e*LINE_W+:LINE_W] == lk_line);
      if (lk_match[e]) begin
        lk_idx_d = lk_idx_d | e[MSHR_W-1:0];
        lk_pend_d = lk_pend_d | lk_pend_x[e*4+:4];
        lk_merge_ok_d = lk_merge_ok_d | lk_merge_ok_x[2*e+:2];
        lk_full_d = lk_full_d | lk_full_x[2*e+:2];
      end
      if (lk_valid_x[e] && (ent_line_q[e*LINE_W+:SET_W] == lk_set)) begin
        lk_lock_d[ent_way_q[e*WAY_W+:WAY_W]] = 1'b1;
      end
    end
  end

  reg lk_hit_q;
  reg [MSHR_W-1:0] lk_idx_q;
  reg [4-1:0] lk_pend_q;
  reg [2-1:0] lk_merge_ok_q;
  reg [2-1:0] lk_full_q;
  reg [NUM_WAYS-1:0] lk_lock_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_hit_q <= 1'b0;
    end else begin
      lk_hit_q <= lk_valid & (|lk_match);
    end
  end

  always @(posedge clk) begin
    lk_idx_q <= lk_idx_d;
    lk_pend_q <= lk_pend_d;
    lk_merge_ok_q <= lk_merge_ok_d;
    lk_full_q <= lk_full_d;
    lk_lock_q <= lk_lock_d;
  end

  assign lk_ms_hit = lk_hit_q;
  assign lk_ms_idx = lk_idx_q;
  assign lk_ms_pend = lk_pend_q;
  assign lk_ms_merge_ok = lk_merge_ok_q;
  assign lk_ms_full = lk_full_q;
  assign lk_ms_way_lock = lk_lock_q;

  // Free entry for the next allocation. The search runs on registered state and
  // leaves out the entry shown now, so the allocation of this cycle only selects
  // between keeping that entry and the search result. An entry freed this cycle is
  // found one cycle later.
  reg free_valid_q;
  reg [MSHR_W-1:0] free_idx_q;
  wire [NUM_MSHRS-1:0] free_shown = {{(NUM_MSHRS - 1) {1'b0}}, free_valid_q} << free_idx_q;
  wire [NUM_MSHRS-1:0] free_vec = ~ent_valid_q & ~free_shown;
  reg [NUM_MSHRS-1:0] free_before;
  reg [MSHR_W-1:0] free_idx_d;
  wire [NUM_MSHRS-1:0] free_first = free_vec & ~(free_before << 1);

  always @(*) begin
    free_before = free_vec;
    for (e = 1; e < NUM_MSHRS; e = e * 2) begin
      free_before = free_before | (free_before << e);
    end
  end

  always @(*) begin
    free_idx_d = {MSHR_W{1'b0}};
    for (e = 0; e < NUM_MSHRS; e = e + 1) begin
      if (free_first[e]) begin
        free_idx_d = free_idx_d | e[MSHR_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid_q <= 1'b1;
      free_idx_q   <= {MSHR_W{1'b0}};
    end else if (ma_alloc || !free_valid_q) begin
      free_valid_q <= |free_vec;
      free_idx_q   <= free_idx_d;
    end
  end

  assign ms_free_valid = free_valid_q;
  assign ms_free_idx   = free_idx_q;

  // Retirement, one entry per cycle
  dsy_mshr_rr #(
      .N(NUM_MSHRS)
  ) u_retire_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(retire_req),
      .take(1'b1),
      .any(retire_any),
      .gnt(retire_gnt),
      .gnt_idx(retire_idx)
  );

  reg ev_free_valid_q;
  reg [MSHR_W-1:0] ev_free_idx_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_free_valid_q <= 1'b0;
      ev_free_idx_q   <= {MSHR_W{1'b0}};
    end else begin
      ev_free_valid_q <= retire_any;
      ev_free_idx_q   <= retire_idx;
    end
  end

  assign ev_ms_free_valid = ev_free_valid_q;
  assign ev_ms_free_idx   = ev_free_idx_q;

  // Set and way of the freed entry, for operations waiting on a locked way, and the
  // halves whose fetch failed, for operations that waited on their own fetch. The
  // one-hot retire register selects them, so the outputs are AND-ORs of flops.
  reg [SET_W-1:0] free_set;
  reg [WAY_W-1:0] free_way;
  reg [2-1:0] free_err;

  always @(*) begin
    free_set = {SET_W{1'b0}};
    free_way = {WAY_W{1'b0}};
    free_err = 2'b00;
    for (e = 0; e < NUM_MSHRS; e = e + 1) begin
      free_set = free_set | ({SET_W{ent_retire_q[e]}} & ent_line_q[e*LINE_W+:SET_W]);
      free_way = free_way | ({WAY_W{ent_retire_q[e]}} & ent_way_q[e*WAY_W+:WAY_W]);
      free_err = free_err | ({2{ent_retire_q[e]}} & half_err_q[2*e+:2]);
    end
  end

  assign ev_ms_free_set = free_set;
  assign ev_ms_free_way = free_way;
  assign ev_ms_free_err = free_err;

  // Partition occupancy
  wire freed = ev_free_valid_q & ~ent_merge[ev_free_idx_q];
  wire [PART_W-1:0] freed_part = ent_part_q[ev_free_idx_q*PART_W+:PART_W];
  reg [MAX_PARTS*MSHR_CNT_W-1:0] part_count_q;
  reg [MAX_PARTS-1:0] part_avail;
  integer p;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_count_q <= {MAX_PARTS * MSHR_CNT_W{1'b0}};
    end else begin
      for (p = 0; p < MAX_PARTS; p = p + 1) begin
        part_count_q[p*MSHR_CNT_W+:MSHR_CNT_W] <= part_count_q[p*MSHR_CNT_W+:MSHR_CNT_W] +
            {{(MSHR_CNT_W - 1) {1'b0}}, ma_alloc && ma_part == p[PART_W-1:0]} -
            {{(MSHR_CNT_W - 1) {1'b0}}, freed && freed_part == p[PART_W-1:0]};
      end
    end
  end

  // Quota writes apply at once, so the compare is not registered
  always @(*) begin
    for (p = 0; p < MAX_PARTS; p = p + 1) begin
      part_avail[p] = (p < NUM_PARTS) && free_valid_q &&
          ({{(PART_CNT_W - MSHR_CNT_W) {1'b0}}, part_count_q[p*MSHR_CNT_W+:MSHR_CNT_W]} <
           {{(PART_CNT_W - QUOTA_W) {1'b0}}, cfg_ms_quota[p*QUOTA_W+:QUOTA_W]});
    end
  end

  assign ms_part_avail = part_avail;

  // Half closing: sectors no longer pending
  dsy_mshr_rr #(
      .N(NUM_HALVES)
  ) u_close_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(close_req),
      .take(1'b1),
      .any(close_any),
      .gnt(close_gnt),
      .gnt_idx(close_idx)
  );

  reg ev_fill_valid_q;
  reg [HALF_IDX_W-1:0] ev_fill_idx_q;

  // A merge into the half in the same cycle keeps it open, so no event goes out
  wire close_half = close_idx[0];
  wire close_cancel = ma_merge & (ma_idx == close_idx[HALF_IDX_W-1:1]) &
      ((ma_rd_valid & (ma_rd_half == close_half)) | ma_fetch[close_half] |
       (|ma_pend[2*close_half+:2]));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_fill_valid_q <= 1'b0;
      ev_fill_idx_q   <= {HALF_IDX_W{1'b0}};
    end else begin
      ev_fill_valid_q <= close_any & ~close_cancel;
      ev_fill_idx_q   <= close_idx;
    end
  end

  assign ev_ms_fill_valid = ev_fill_valid_q;
  assign ev_ms_fill_idx   = ev_fill_idx_q[HALF_IDX_W-1:1];
  assign ev_ms_fill_half  = ev_fill_idx_q[0];

  // Deferred answers
  dsy_mshr_rr #(
      .N(NUM_HALVES)
  ) u_rework_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(rework_req),
      .take(rw_ready),
      .any(rw_valid),
      .gnt(rw_gnt),
      .gnt_idx(rw_idx)
  );

  // Memory reads
  dsy_mshr_fetch #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS)
  ) u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(ma_valid & (|ma_fetch)),
      .req_entry(ma_idx),
      .req_halves(ma_fetch),
      .ent_line(ent_line_q),
      .ent_part(ent_part_q),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_id(rd_id),
      .rd_line(rd_line),
      .rd_half(rd_half),
      .rd_part(rd_part)
  );

  // Fills and data-array reads
  dsy_mshr_fill #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS),
      .FILL_DEPTH(FILL_DEPTH)
  ) u_fill (
      .clk(clk),
      .rst_n(rst_n),
      .mr_valid(mr_valid),
      .mr_ready(mr_ready),
      .mr_id(mr_id),
      .mr_data(mr_data),
      .mr_poison(mr_poison),
      .mr_err(mr_err),
      .rw_valid(rw_valid),
      .rw_entry(rw_idx[HALF_IDX_W-1:1]),
      .rw_half(rw_idx[0]),
      .rw_err(half_err_q[rw_idx]),
      .rw_ready(rw_ready),
      .ans_space(rsv_space),
      .ld_valid(ld_valid),
      .ld_entry(ld_entry),
      .ld_half(ld_half),
      .ld_err(ld_err),
      .ld_quiet(ld_quiet),
      .mrs_valid(mrs_valid),
      .loc_valid(loc_valid),
      .loc_entry(loc_entry),
      .loc_half(loc_half),
      .ent_line(ent_line_q),
      .ent_way(ent_way_q),
      .kp_we({{2{ma_valid & ma_fetch[1]}}, {2{ma_valid & ma_fetch[0]}}}),
      .kp_entry(ma_idx),
      .kp_data(ma_keep_forced),
      .mop_valid(mop_valid),
      .mop_ready(mop_ready),
      .mop_kind(mop_kind),
      .mop_tag(mop_tag),
      .mop_set(mop_set),
      .mop_way(mop_way),
      .mop_line(mop_line),
      .mop_half(mop_half),
      .mop_data(mop_data),
      .mop_poison(mop_poison),
      .mop_keep(mop_keep),
      .err_valid(err_valid),
      .err_addr(err_addr)
  );

  // Answers to waiting reads
  dsy_mshr_answer #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS),
      .ANSWER_SLOTS(ANSWER_SLOTS),
      .LIST_SLOTS(LIST_SLOTS)
  ) u_answer (
      .clk(clk),
      .rst_n(rst_n),
      .rsv_take(ld_valid & ~ld_quiet),
      .rsv_space(rsv_space),
      .mrs_valid(mrs_valid),
      .mrs_quiet(half_quiet_q[{mrs_tag, mrs_half}]),
      .mrs_tag(mrs_tag),
      .mrs_half(mrs_half),
      .mrs_data(mrs_data),
      .mrs_poison(mrs_poison),
      .loc_valid(loc_valid),
      .loc_entry(loc_entry),
      .loc_half(loc_half),
      .lw_valid(ma_valid & ma_rd_valid),
      .lw_addr({ma_idx, ma_rd_half, ma_list_slot}),
      .lw_src(ma_rd_src),
      .lw_rid(ma_rd_rid),
      .half_occ(half_occ_q),
      .ans_half(ans_half),
      .ans_slot(ans_slot),
      .ans_fire(ans_fire),
      .ans_defer(ans_defer),
      .ans_src(ans_src),
      .ans_end(ans_end),
      .ms_rsp_valid(ms_rsp_valid),
      .ms_rsp_src(ms_rsp_src),
      .ms_rsp_rid(ms_rsp_rid),
      .ms_rsp_data(ms_rsp_data),
      .ms_rsp_poison(ms_rsp_poison),
      .ms_rsp_err(ms_rsp_err),
      .rsp_credit(rsp_credit),
      .iss_rsv(iss_rsv),
      .ms_rsv(ms_rsv)
  );

  // Repair operations
  dsy_mshr_rr #(
      .N(NUM_MSHRS)
  ) u_repair_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(repair_req),
      .take(aux_load),
      .any(repair_any),
      .gnt(repair_gnt),
      .gnt_idx(repair_idx)
  );

  reg aux_valid_q;
  reg [MSHR_W-1:0] aux_entry_q;
  reg [LINE_W-1:0] aux_line_q;
  reg [PART_W-1:0] aux_part_q;
  reg aux_half_q;
  reg [8-1:0] aux_mask_q;
  wire [2-1:0] rep_err = half_err_q[2*repair_idx+:2] & ~half_rep_sent_q[2*repair_idx+:2];
  wire [4-1:0] rep_sectors = {{2{rep_err[1]}}, {2{rep_err[0]}}};

  assign aux_load = repair_any & (~aux_valid_q | aux_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aux_valid_q <= 1'b0;
    end else if (aux_load) begin
      aux_valid_q <= 1'b1;
    end else if (aux_ready) begin
      aux_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (aux_load) begin
      aux_entry_q <= repair_idx;
      aux_line_q <= ent_line_q[repair_idx*LINE_W+:LINE_W];
      aux_part_q <= ent_part_q[repair_idx*PART_W+:PART_W];
      aux_half_q <= ~rep_err[0];
      aux_mask_q <= {
        ent_partial_q[repair_idx*4+:4] & rep_sectors, ent_restore_q[repair_idx*4+:4] & rep_sectors
      };
    end
  end

  assign aux_valid = aux_valid_q;
  assign aux_op = {
    OPC_REPAIR,
    {AOP_W{1'b0}},
    {ATYPE_W{1'b0}},
    SRC_REPAIR,
    {{(RID_W - MSHR_W) {1'b0}}, aux_entry_q},
    aux_part_q,
    SCOPE_GPU,
    {ORDER_W{1'b0}},
    1'b0,
    {HSEQ_W{1'b0}},
    aux_line_q,
    aux_half_q,
    {{(OP_MASK_W - 8) {1'b0}}, aux_mask_q},
    {OP_CMP_W{1'b0}},
    {OP_DATA_W{1'b0}}
  };

  // The rework grant goes by index
  wire unused_rework = &{1'b0, rw_gnt};

endmodule
