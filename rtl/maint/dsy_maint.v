// Maintenance and reconfiguration engine. A command from the registers, or a way-mask
// write that removes ways, becomes a walk of steps, each one operation on the
// maintenance issue class of the ordering queue. Up to four steps are live: they issue in
// order, and a step that the commit stage sends back, or that must repeat on its set, is
// issued again from its slot. A set step sent back twice gets its set held in the
// ordering queue until it finishes, or until it must wait for an MSHR or for write-back
// room, and the step that holds the write-back entry reservation waits for its entry and
// then always issues under the hold. Once every step has committed, the walk waits for
// the B of every write-back then outstanding, and only then reports done.
module dsy_maint (
    clk,
    rst_n,
    cfg_way_mask,
    cfg_mnt_base,
    cfg_mnt_lines,
    cmd_wr,
    cmd_data,
    ways_wr,
    ways_part,
    ways_data,
    mnt_valid,
    mnt_op,
    mnt_ready,
    mnt_hold_valid,
    mnt_hold_set,
    cmt_valid,
    cmt_cls,
    cmt_done,
    cmt_reason,
    cmt_mshr,
    cm_mnt_more,
    cm_mnt_wb,
    cm_mnt_drop,
    cm_mnt_ways,
    ev_ms_free_valid,
    ev_ms_free_idx,
    ev_ms_free_set,
    wb_slot_busy,
    wb_slot_next,
    wb_rsv_room,
    b_valid,
    b_id,
    b_err,
    mnt_cmd,
    mnt_status,
    mnt_progress,
    mnt_wb_count,
    mnt_drop_count,
    ev_mnt_done,
    ev_mnt_err
);

  parameter CAPACITY_KIB = 1024;
  parameter NUM_WAYS = 16;
  parameter NUM_PORTS = 8;
  parameter NUM_MSHRS = 128;
  parameter NUM_PARTS = 8;

  `include "dsy_params.vh"
  `include "dsy_defs.vh"

  localparam CNT_W = 32;
  localparam SLOTS = 4;
  localparam SLOT_W = 2;
  localparam REPEATS = 2;
  localparam REP_W = 2;
  localparam [REP_W-1:0] REP_LAST = REPEATS - 1;
  localparam [REP_W-1:0] REP_FULL = REPEATS;
  localparam LEFT_W = SET_W + 1;
  localparam SPAN_W = LINE_W + 1;
  localparam [SPAN_W-1:0] SPAN_TOP = {1'b1, {LINE_W{1'b0}}};
  localparam [LEFT_W-1:0] SETS_LEFT = NUM_SETS[LEFT_W-1:0];
  localparam [SPAN_W-1:0] SETS_SPAN = {{(SPAN_W - LEFT_W) {1'b0}}, SETS_LEFT};

  // Step slot states
  localparam ST_W = 2;
  localparam ST_FREE = 2'd0;
  localparam ST_READY = 2'd1;
  localparam ST_ISSUED = 2'd2;
  localparam ST_WAIT = 2'd3;

  // Walk phases
  localparam PH_W = 2;
  localparam PH_IDLE = 2'd0;
  localparam PH_SETUP = 2'd1;
  localparam PH_WALK = 2'd2;
  localparam PH_DRAIN = 2'd3;

  // Command fields
  localparam CMD_KIND_LO = 0;
  localparam CMD_SCOPE_LO = 2;
  localparam CMD_PART_LO = 4;
  localparam CMD_WAYS_LO = 16;

  // Clock and reset
  input clk;
  input rst_n;

  // Configuration
  /* verilator lint_off UNUSEDSIGNAL */
  // Masks of partitions past NUM_PARTS never shrink
  input [MAX_PARTS*NUM_WAYS-1:0] cfg_way_mask;
  /* verilator lint_on UNUSEDSIGNAL */
  input [LINE_W-1:0] cfg_mnt_base;
  input [32-1:0] cfg_mnt_lines;

  // Register writes
  input cmd_wr;
  // Reserved command bits are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  input [32-1:0] cmd_data;
  /* verilator lint_on UNUSEDSIGNAL */
  input ways_wr;
  input [PART_W-1:0] ways_part;
  input [NUM_WAYS-1:0] ways_data;

  // Maintenance issue class
  output mnt_valid;
  output [OP_W-1:0] mnt_op;
  input mnt_ready;

  // Set held in the ordering queue
  output mnt_hold_valid;
  output [SET_W-1:0] mnt_hold_set;

  // Commit feedback
  input cmt_valid;
  input [CLS_W-1:0] cmt_cls;
  input cmt_done;
  input [WAIT_W-1:0] cmt_reason;
  input [MSHR_W-1:0] cmt_mshr;
  input cm_mnt_more;
  input cm_mnt_wb;
  input cm_mnt_drop;
  input [NUM_WAYS-1:0] cm_mnt_ways;

  // MSHR and write-back events
  input ev_ms_free_valid;
  input [MSHR_W-1:0] ev_ms_free_idx;
  input [SET_W-1:0] ev_ms_free_set;
  input [WBB_IFT_ENTRIES-1:0] wb_slot_busy;
  input [WBB_IFT_W-1:0] wb_slot_next;
  input wb_rsv_room;
  input b_valid;
  // B IDs are table slots, so only their low bits matter here
  /* verilator lint_off UNUSEDSIGNAL */
  input [MEM_ID_W-1:0] b_id;
  /* verilator lint_on UNUSEDSIGNAL */
  input b_err;

  // Status
  output [32-1:0] mnt_cmd;
  output [32-1:0] mnt_status;
  output [32-1:0] mnt_progress;
  output [32-1:0] mnt_wb_count;
  output [32-1:0] mnt_drop_count;
  output ev_mnt_done;
  output ev_mnt_err;

  genvar gp;
  integer i;

  // ---------------------------------------------------------------------------
  // Software command

  reg mn_busy_q;
  reg mn_done_q;
  reg mn_err_q;
  reg mn_reject_q;
  reg mn_setwalk_q;
  reg [MNT_KIND_W-1:0] mn_kind_q;
  reg [MNT_SCOPE_W-1:0] mn_scope_q;
  reg [PART_W-1:0] mn_part_q;
  reg [NUM_WAYS-1:0] mn_ways_q;
  reg [LINE_W-1:0] mn_base_q;
  reg [32-1:0] mn_lines_q;
  reg [CNT_W-1:0] mn_progress_q;
  reg [CNT_W-1:0] mn_wb_q;
  reg [CNT_W-1:0] mn_drop_q;

  wire [MNT_KIND_W-1:0] mn_cmd_kind = cmd_data[CMD_KIND_LO+:MNT_KIND_W];
  wire [MNT_SCOPE_W-1:0] mn_cmd_scope = cmd_data[CMD_SCOPE_LO+:MNT_SCOPE_W];
  wire [PART_W-1:0] mn_cmd_part = cmd_data[CMD_PART_LO+:PART_W];
  wire mn_cmd_ok = (mn_cmd_kind != 2'd3) & (mn_cmd_scope != 2'd3) &
      ({1'b0, mn_cmd_part} < NUM_PARTS[PART_W:0]);
  wire mn_accept = cmd_wr & ~mn_busy_q & mn_cmd_ok;
  wire mn_refuse = cmd_wr & ~mn_accept;

  // Range end and the room left above the base, computed ahead of the walk
  reg [SPAN_W-1:0] mn_span_q;
  reg [LINE_W-1:0] mn_end_q;

  always @(posedge clk) begin
    mn_span_q <= SPAN_TOP - {1'b0, mn_base_q};
    mn_end_q  <= mn_base_q + {{(LINE_W - 32) {1'b0}}, mn_lines_q} - 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Way-mask shrink requests

  wire [NUM_PARTS*NUM_WAYS-1:0] mn_shrink_q;
  reg [NUM_PARTS-1:0] mn_shrink_any;
  wire mn_shrink_start;
  reg [PART_W-1:0] mn_shrink_part;

  always @(*) begin
    for (i = 0; i < NUM_PARTS; i = i + 1) begin
      mn_shrink_any[i] = |mn_shrink_q[i*NUM_WAYS+:NUM_WAYS];
    end
    mn_shrink_part = {PART_W{1'b0}};
    for (i = NUM_PARTS - 1; i >= 0; i = i - 1) begin
      if (mn_shrink_any[i]) begin
        mn_shrink_part = i[PART_W-1:0];
      end
    end
  end

  // Removed ways join the waiting set, and ways given back leave it
  generate
    for (gp = 0; gp < NUM_PARTS; gp = gp + 1) begin : g_shrink
      reg [NUM_WAYS-1:0] pend_q;
      wire [NUM_WAYS-1:0] old_ways = cfg_way_mask[gp*NUM_WAYS+:NUM_WAYS];
      wire wr = ways_wr & (ways_part == gp);
      wire take = mn_shrink_start & (mn_shrink_part == gp);
      wire [NUM_WAYS-1:0] kept = take ? {NUM_WAYS{1'b0}} : pend_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pend_q <= {NUM_WAYS{1'b0}};
        end else if (wr) begin
          pend_q <= (kept | old_ways) & ~ways_data;
        end else begin
          pend_q <= kept;
        end
      end

      assign mn_shrink_q[gp*NUM_WAYS+:NUM_WAYS] = pend_q;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Walk

  reg [PH_W-1:0] mn_phase_q;
  reg mn_walk_sw_q;
  reg mn_drop_walk_q;
  reg mn_set_walk_q;
  reg mn_range_q;
  reg mn_part_filter_q;
  reg [PART_W-1:0] mn_walk_part_q;
  reg [NUM_WAYS-1:0] mn_walk_ways_q;
  reg [LINE_W-1:0] mn_lo_q;
  reg [LINE_W-1:0] mn_hi_q;
  reg [LINE_W-1:0] mn_ptr_q;
  reg [LEFT_W-1:0] mn_left_q;
  reg [WBB_IFT_ENTRIES-1:0] mn_watch_q;

  // Step slots
  reg [ST_W-1:0] mn_st_q[0:SLOTS-1];
  reg [LINE_W-1:0] mn_st_line_q[0:SLOTS-1];
  reg [MSHR_W-1:0] mn_st_mshr_q[0:SLOTS-1];
  reg [SLOTS-1:0] mn_st_way_q;
  reg [NUM_WAYS-1:0] mn_st_done_q[0:SLOTS-1];
  reg mn_pres_q;
  reg [SLOT_W-1:0] mn_pres_slot_q;

  // Set hold, its owner slot, and the slots that wait for it
  reg mn_hold_q;
  reg [SLOT_W-1:0] mn_hold_slot_q;
  reg [SET_W-1:0] mn_hold_set_q;
  reg [SLOTS-1:0] mn_st_held_q;
  reg [REP_W-1:0] mn_st_rep_q[0:SLOTS-1];

  // Write-back entry reservation: the slot that holds it, and whether it waits for its entry
  reg mn_rsv_q;
  reg [SLOT_W-1:0] mn_rsv_slot_q;
  reg [WAY_W-1:0] mn_rsv_way_q;
  reg mn_room_wait_q;

  // Registered commit feedback and MSHR free event, applied together
  reg mn_fb_valid_q;
  reg mn_fb_done_q;
  reg [WAIT_W-1:0] mn_fb_reason_q;
  reg [MSHR_W-1:0] mn_fb_mshr_q;
  reg mn_fb_more_q;
  reg mn_fb_wb_q;
  reg mn_fb_drop_q;
  reg [NUM_WAYS-1:0] mn_fb_ways_q;
  reg [WBB_IFT_W-1:0] mn_fb_slot_q;
  reg mn_msf_valid_q;
  reg [MSHR_W-1:0] mn_msf_idx_q;
  reg [SET_W-1:0] mn_msf_set_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mn_fb_valid_q <= 1'b0;
      mn_fb_done_q <= 1'b0;
      mn_fb_reason_q <= WAIT_NONE;
      mn_fb_mshr_q <= {MSHR_W{1'b0}};
      mn_fb_more_q <= 1'b0;
      mn_fb_wb_q <= 1'b0;
      mn_fb_drop_q <= 1'b0;
      mn_fb_ways_q <= {NUM_WAYS{1'b0}};
      mn_fb_slot_q <= {WBB_IFT_W{1'b0}};
      mn_msf_valid_q <= 1'b0;
      mn_msf_idx_q <= {MSHR_W{1'b0}};
      mn_msf_set_q <= {SET_W{1'b0}};
    end else begin
      mn_fb_valid_q <= cmt_valid & (cmt_cls == CLS_MAINT);
      mn_fb_done_q <= cmt_done;
      mn_fb_reason_q <= cmt_reason;
      mn_fb_mshr_q <= cmt_mshr;
      mn_fb_more_q <= cm_mnt_more;
      mn_fb_wb_q <= cm_mnt_wb;
      mn_fb_drop_q <= cm_mnt_drop;
      mn_fb_ways_q <= cm_mnt_ways;
      mn_fb_slot_q <= wb_slot_next;
      mn_msf_valid_q <= ev_ms_free_valid;
      mn_msf_idx_q <= ev_ms_free_idx;
      mn_msf_set_q <= ev_ms_free_set;
    end
  end

  // Steps commit in issue order, so a FIFO of slot numbers names the one that answered
  wire [SLOT_W-1:0] mn_fb_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  // FIFO status is only looked at by the bound checker and the walk-end test
  wire mn_order_empty;
  wire mn_order_full;
  wire [SLOT_W:0] mn_order_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire mn_issue = mn_pres_q & mnt_ready;

  dsy_fifo #(
      .DEPTH(SLOTS),
      .WIDTH(SLOT_W)
  ) u_order (
      .clk(clk),
      .rst_n(rst_n),
      .push(mn_issue),
      .push_data(mn_pres_slot_q),
      .pop(mn_fb_valid_q),
      .pop_data(mn_fb_slot),
      .empty(mn_order_empty),
      .full(mn_order_full),
      .count(mn_order_count)
  );

  // Slot summary
  reg [ SLOTS-1:0] mn_ready_vec;
  reg [ SLOTS-1:0] mn_free_vec;
  reg [SLOT_W-1:0] mn_ready_slot;
  reg [SLOT_W-1:0] mn_free_slot;
  reg [SLOT_W-1:0] mn_grant_slot;
  // Ready slots issue again in turn from the one after the last. With the lowest first, a
  // slot that keeps being sent back WBB_RES could pass over for good the slot that holds
  // the write-back reservation, and with it the partition's kept entry.
  reg [SLOT_W-1:0] mn_turn_slot;
  reg [SLOT_W-1:0] mn_turn_q;

  always @(*) begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      mn_ready_vec[i] = mn_st_q[i] == ST_READY;
      mn_free_vec[i]  = mn_st_q[i] == ST_FREE;
    end
    mn_ready_slot = {SLOT_W{1'b0}};
    mn_free_slot  = {SLOT_W{1'b0}};
    mn_grant_slot = {SLOT_W{1'b0}};
    mn_turn_slot  = {SLOT_W{1'b0}};
    for (i = SLOTS - 1; i >= 0; i = i - 1) begin
      mn_turn_slot = i[SLOT_W-1:0] + mn_turn_q;
      if (mn_ready_vec[mn_turn_slot]) begin
        mn_ready_slot = mn_turn_slot;
      end
      if (mn_free_vec[i]) begin
        mn_free_slot = i[SLOT_W-1:0];
      end
      if (mn_st_held_q[i]) begin
        mn_grant_slot = i[SLOT_W-1:0];
      end
    end
  end

  // Next step: a slot to issue again first, then the next line or set of the walk
  wire mn_walking = mn_phase_q == PH_WALK;
  wire mn_left_any = mn_left_q != {LEFT_W{1'b0}};
  wire mn_pick_again = mn_walking & ~mn_pres_q & (|mn_ready_vec);

  // The reservation holder, once ready, goes ahead of the turn, so it is issued at the
  // next maintenance slot while the entry kept for it waits. The turn does not move.
  wire mn_pick_rsv = mn_pick_again & mn_rsv_q & mn_ready_vec[mn_rsv_slot_q];
  wire mn_pick_new = mn_walking & ~mn_pres_q & ~(|mn_ready_vec) & mn_left_any & (|mn_free_vec);
  wire [SLOT_W-1:0] mn_pick_slot = mn_pick_rsv ? mn_rsv_slot_q :
      (mn_pick_again ? mn_ready_slot : mn_free_slot);

  // The walk is over once every step has committed for good
  wire mn_walk_end = mn_walking & ~mn_left_any & (&mn_free_vec) & ~mn_pres_q & mn_order_empty &
      ~mn_fb_valid_q;

  // Commit feedback for the oldest issued step. A set step that found only ways held by
  // MSHRs parks until an MSHR of its set is freed, and a free in the feedback cycle
  // makes it ready at once, as for a line step.
  wire [SET_W-1:0] mn_fb_set = mn_st_line_q[mn_fb_slot][SET_W-1:0];
  wire mn_fb_on_mshr = mn_fb_reason_q == WAIT_MSHR;
  wire mn_fb_on_way = mn_fb_reason_q == WAIT_WAY;
  wire mn_fb_freed = mn_msf_valid_q &
      (mn_fb_on_way ? (mn_msf_set_q == mn_fb_set) : (mn_msf_idx_q == mn_fb_mshr_q));
  // The commit stage gives the reservation to the first step sent back WBB_RES while no
  // step holds it, and ends it at the holder's commit or at a send-back that waits for an
  // MSHR or a way. We follow the same records here, one cycle later.
  wire mn_fb_on_wbb = mn_fb_reason_q == WAIT_WBB_RES;
  wire mn_fb_on_none = mn_fb_reason_q == WAIT_NONE;
  wire mn_fb_rsv_had = mn_rsv_q & (mn_rsv_slot_q == mn_fb_slot);
  wire mn_fb_rsv_take = mn_fb_valid_q & ~mn_fb_done_q & mn_fb_on_wbb & (~mn_rsv_q | mn_fb_rsv_had);
  wire mn_fb_rsv_end = mn_fb_valid_q & mn_fb_rsv_had &
      (mn_fb_done_q | ~(mn_fb_on_wbb | mn_fb_on_none));

  // The holder of a set walk is issued on the way it was charged for only, so a commit of
  // it is never the last one of its set, and the set is issued again with every way
  wire mn_fb_narrow = mn_fb_rsv_had & mn_set_walk_q;
  wire mn_fb_final = mn_fb_valid_q & mn_fb_done_q & ~mn_fb_more_q & ~mn_fb_narrow;
  wire mn_fb_park = mn_fb_valid_q & ~mn_fb_done_q & (mn_fb_on_mshr | mn_fb_on_way);
  wire mn_fb_wait = mn_fb_park & ~mn_fb_freed;
  wire [ST_W-1:0] mn_fb_state = mn_fb_final ? ST_FREE : (mn_fb_wait ? ST_WAIT : ST_READY);

  // The holder issues only once its entry is free, and then only under its set hold, so
  // no write of its line in flight can send it back
  wire mn_rsv_owner = mn_hold_q & (mn_hold_slot_q == mn_rsv_slot_q);
  wire mn_room_wake = mn_room_wait_q & wb_rsv_room;

  // A set step sent back without acting counts a repeat, unless its set is already held.
  // The slot that reaches the limit waits until no other slot holds a set, so a step
  // issues no more while it waits. The count stays at the limit, so a step that gave its
  // hold up takes it again before its next issue after an MSHR wait, and at its next
  // send-back without acting after a write-back room wait.
  wire mn_fb_owner = mn_hold_q & (mn_hold_slot_q == mn_fb_slot);
  wire mn_fb_idle = mn_fb_valid_q & ~mn_fb_done_q & (mn_fb_reason_q == WAIT_NONE) &
      mn_set_walk_q & ~mn_fb_owner;
  wire mn_fb_full = mn_st_rep_q[mn_fb_slot] == REP_FULL;
  wire mn_fb_limit = mn_fb_idle & (mn_st_rep_q[mn_fb_slot] >= REP_LAST);
  wire mn_fb_rehold = mn_fb_park & mn_fb_on_way & mn_fb_freed & mn_fb_full;
  wire mn_grant = ~mn_hold_q & (|mn_st_held_q);
  wire mn_grant_rsv = mn_rsv_q & mn_st_held_q[mn_rsv_slot_q];
  wire [SLOT_W-1:0] mn_grant_pick = mn_grant_rsv ? mn_rsv_slot_q : mn_grant_slot;

  // The owner gives the hold up when it must wait for an MSHR or for write-back room,
  // because neither ends sooner for the set's traffic being held. The reservation holder
  // keeps it at a WBB_RES send-back, which comes only when the line it acted on is charged
  // to another partition than before, so that no line of the set changes owner meanwhile.
  wire mn_fb_release = mn_fb_owner & mn_fb_valid_q & ~mn_fb_done_q &
      (mn_fb_on_way | mn_fb_on_mshr | (mn_fb_on_wbb & ~mn_fb_rsv_had));

  // MSHR frees that end a slot's wait, and the parked set steps that retake the hold
  reg [SLOTS-1:0] mn_wake_vec;
  reg [SLOTS-1:0] mn_rehold_vec;

  always @(*) begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      mn_wake_vec[i] = (mn_st_q[i] == ST_WAIT) & ~mn_st_held_q[i] & mn_msf_valid_q &
          ~(mn_room_wait_q & (mn_rsv_slot_q == i[SLOT_W-1:0])) &
          (mn_st_way_q[i] ? (mn_msf_set_q == mn_st_line_q[i][SET_W-1:0]) :
          (mn_msf_idx_q == mn_st_mshr_q[i]));
      mn_rehold_vec[i] = mn_wake_vec[i] & mn_st_way_q[i] & (mn_st_rep_q[i] == REP_FULL);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < SLOTS; i = i + 1) begin
        mn_st_q[i] <= ST_FREE;
        mn_st_mshr_q[i] <= {MSHR_W{1'b0}};
      end
      mn_st_way_q <= {SLOTS{1'b0}};
      mn_pres_q <= 1'b0;
      mn_pres_slot_q <= {SLOT_W{1'b0}};
      mn_turn_q <= {SLOT_W{1'b0}};
    end else begin
      for (i = 0; i < SLOTS; i = i + 1) begin
        if (mn_wake_vec[i] && !mn_rehold_vec[i]) begin
          mn_st_q[i] <= ST_READY;
        end
      end
      if (mn_fb_valid_q) begin
        mn_st_q[mn_fb_slot] <= (mn_fb_limit || mn_fb_rehold || mn_fb_rsv_take) ? ST_WAIT :
            mn_fb_state;
        mn_st_mshr_q[mn_fb_slot] <= mn_fb_mshr_q;
        mn_st_way_q[mn_fb_slot] <= mn_fb_on_way;
      end
      if (mn_room_wake && mn_rsv_owner) begin
        mn_st_q[mn_rsv_slot_q] <= ST_READY;
      end
      if (mn_grant) begin
        mn_st_q[mn_grant_pick] <= ST_READY;
      end
      if (mn_pick_again && !mn_pick_rsv) begin
        mn_turn_q <= mn_pick_slot + 1'b1;
      end
      if (mn_pick_again || mn_pick_new) begin
        mn_st_q[mn_pick_slot] <= ST_ISSUED;
        mn_pres_q <= 1'b1;
        mn_pres_slot_q <= mn_pick_slot;
      end else if (mn_issue) begin
        mn_pres_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (mn_pick_new) begin
      mn_st_line_q[mn_free_slot] <= mn_ptr_q;
    end
  end

  // The hold is dropped for at least one cycle before another slot takes it, which is
  // how the ordering queue tells one hold from the next
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mn_hold_q <= 1'b0;
      mn_hold_slot_q <= {SLOT_W{1'b0}};
      mn_hold_set_q <= {SET_W{1'b0}};
      mn_st_held_q <= {SLOTS{1'b0}};
      for (i = 0; i < SLOTS; i = i + 1) begin
        mn_st_rep_q[i] <= {REP_W{1'b0}};
      end
    end else begin
      if (mn_fb_idle && !mn_fb_full) begin
        mn_st_rep_q[mn_fb_slot] <= mn_st_rep_q[mn_fb_slot] + 1'b1;
      end
      mn_st_held_q <= (mn_st_held_q | mn_rehold_vec |
          ({{(SLOTS - 1) {1'b0}}, mn_fb_limit | mn_fb_rehold} << mn_fb_slot) |
          ({{(SLOTS - 1) {1'b0}}, mn_room_wake & ~mn_rsv_owner} << mn_rsv_slot_q)) &
          ~({{(SLOTS - 1) {1'b0}}, mn_grant} << mn_grant_pick);
      if (mn_grant) begin
        mn_hold_q <= 1'b1;
        mn_hold_slot_q <= mn_grant_pick;
        mn_hold_set_q <= mn_st_line_q[mn_grant_pick][SET_W-1:0];
      end else if ((mn_fb_final && mn_fb_owner) || mn_fb_release) begin
        mn_hold_q <= 1'b0;
      end
      if (mn_pick_new) begin
        mn_st_rep_q[mn_free_slot] <= {REP_W{1'b0}};
      end
    end
  end

  // Reservation holder
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mn_rsv_q <= 1'b0;
      mn_rsv_slot_q <= {SLOT_W{1'b0}};
      mn_rsv_way_q <= {WAY_W{1'b0}};
      mn_room_wait_q <= 1'b0;
    end else begin
      if (mn_fb_rsv_take) begin
        mn_rsv_q <= 1'b1;
        mn_rsv_slot_q <= mn_fb_slot;
        mn_rsv_way_q <= mn_fb_mshr_q[WAY_W-1:0];
        mn_room_wait_q <= 1'b1;
      end else begin
        if (mn_fb_rsv_end) begin
          mn_rsv_q <= 1'b0;
        end
        if (mn_room_wake) begin
          mn_room_wait_q <= 1'b0;
        end
      end
    end
  end

  // Ways of each set already handled in this pass. A set step that commits and repeats
  // adds the ways it acted on or found with nothing to do, and the repeats leave them out.
  // A line refilled there since was fetched or written after the command was accepted,
  // and without this a fill that keeps coming back would hold the walk on its set.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < SLOTS; i = i + 1) begin
        mn_st_done_q[i] <= {NUM_WAYS{1'b0}};
      end
    end else begin
      if (mn_fb_valid_q && mn_fb_done_q && (mn_fb_more_q || mn_fb_narrow)) begin
        mn_st_done_q[mn_fb_slot] <= mn_st_done_q[mn_fb_slot] | mn_fb_ways_q;
      end
      if (mn_pick_new) begin
        mn_st_done_q[mn_free_slot] <= {NUM_WAYS{1'b0}};
      end
    end
  end

  // Phases, walk parameters and the walk pointer
  // With a way-mask walk and a command both waiting, the kind that did not run last goes
  // first, so neither can hold the other back for more than one walk
  reg  mn_last_shrink_q;
  wire mn_idle = mn_phase_q == PH_IDLE;
  assign mn_shrink_start = mn_idle & (|mn_shrink_any) & ~(mn_busy_q & mn_last_shrink_q);
  wire mn_sw_start = mn_idle & mn_busy_q & ~((|mn_shrink_any) & ~mn_last_shrink_q);

  wire mn_over = {{(SPAN_W - 32) {1'b0}}, mn_lines_q} > mn_span_q;
  wire [SPAN_W-1:0] mn_eff_lines = mn_over ? mn_span_q : {{(SPAN_W - 32) {1'b0}}, mn_lines_q};
  wire mn_line_walk = (mn_scope_q == MNT_SCOPE_RANGE) & (mn_eff_lines <= SETS_SPAN);
  wire mn_drain_end = (mn_phase_q == PH_DRAIN) & (mn_watch_q == {WBB_IFT_ENTRIES{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mn_phase_q <= PH_IDLE;
      mn_last_shrink_q <= 1'b0;
      mn_walk_sw_q <= 1'b0;
      mn_drop_walk_q <= 1'b0;
      mn_set_walk_q <= 1'b0;
      mn_range_q <= 1'b0;
      mn_part_filter_q <= 1'b0;
      mn_walk_part_q <= {PART_W{1'b0}};
      mn_walk_ways_q <= {NUM_WAYS{1'b0}};
      mn_lo_q <= {LINE_W{1'b0}};
      mn_hi_q <= {LINE_W{1'b0}};
      mn_ptr_q <= {LINE_W{1'b0}};
      mn_left_q <= {LEFT_W{1'b0}};
    end else begin
      case (mn_phase_q)
        PH_IDLE: begin
          if (mn_shrink_start) begin
            mn_phase_q <= PH_WALK;
            mn_last_shrink_q <= 1'b1;
            mn_walk_sw_q <= 1'b0;
            mn_drop_walk_q <= 1'b1;
            mn_set_walk_q <= 1'b1;
            mn_range_q <= 1'b0;
            mn_part_filter_q <= 1'b1;
            mn_walk_part_q <= mn_shrink_part;
            mn_walk_ways_q <= mn_shrink_q[mn_shrink_part*NUM_WAYS+:NUM_WAYS];
            mn_ptr_q <= {LINE_W{1'b0}};
            mn_left_q <= SETS_LEFT;
          end else if (mn_sw_start) begin
            mn_phase_q <= PH_SETUP;
            mn_last_shrink_q <= 1'b0;
            mn_walk_sw_q <= 1'b1;
          end
        end
        PH_SETUP: begin
          mn_phase_q <= PH_WALK;
          mn_drop_walk_q <= mn_kind_q != MNT_CLEAN;
          mn_set_walk_q <= ~mn_line_walk;
          mn_range_q <= mn_scope_q == MNT_SCOPE_RANGE;
          mn_part_filter_q <= mn_scope_q == MNT_SCOPE_PART;
          mn_walk_part_q <= mn_part_q;
          mn_walk_ways_q <= ((mn_scope_q == MNT_SCOPE_PART) && (mn_ways_q != {NUM_WAYS{1'b0}})) ?
              mn_ways_q : {NUM_WAYS{1'b1}};
          mn_lo_q <= mn_base_q;
          mn_hi_q <= mn_over ? {LINE_W{1'b1}} : mn_end_q;
          mn_ptr_q <= mn_line_walk ? mn_base_q : {LINE_W{1'b0}};
          mn_left_q <= mn_line_walk ? mn_eff_lines[LEFT_W-1:0] : SETS_LEFT;
        end
        PH_WALK: begin
          if (mn_pick_new) begin
            mn_ptr_q  <= mn_ptr_q + 1'b1;
            mn_left_q <= mn_left_q - 1'b1;
          end
          if (mn_walk_end) begin
            mn_phase_q <= PH_DRAIN;
          end
        end
        default: begin
          if (mn_drain_end) begin
            mn_phase_q   <= PH_IDLE;
            mn_walk_sw_q <= 1'b0;
          end
        end
      endcase
    end
  end

  // Write-backs the walk waits for: its own while it runs, and at its end every one that
  // is outstanding, whatever caused it
  wire [WBB_IFT_ENTRIES-1:0] mn_b_vec = {{(WBB_IFT_ENTRIES - 1) {1'b0}}, b_valid} <<
      b_id[WBB_IFT_W-1:0];
  wire [WBB_IFT_ENTRIES-1:0] mn_own_vec = {{(WBB_IFT_ENTRIES - 1) {1'b0}},
      mn_fb_valid_q & mn_fb_done_q & mn_fb_wb_q} << mn_fb_slot_q;
  wire mn_b_bad = b_valid & b_err & (|(mn_watch_q & mn_b_vec));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mn_watch_q <= {WBB_IFT_ENTRIES{1'b0}};
    end else if (mn_walk_end) begin
      mn_watch_q <= (mn_watch_q | wb_slot_busy) & ~mn_b_vec;
    end else if (mn_idle) begin
      mn_watch_q <= {WBB_IFT_ENTRIES{1'b0}};
    end else begin
      mn_watch_q <= (mn_watch_q | mn_own_vec) & ~mn_b_vec;
    end
  end

  // ---------------------------------------------------------------------------
  // Command status and counters

  wire mn_finish = mn_drain_end & mn_walk_sw_q;
  wire mn_count = mn_walk_sw_q & mn_fb_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mn_busy_q <= 1'b0;
      mn_done_q <= 1'b0;
      mn_err_q <= 1'b0;
      mn_reject_q <= 1'b0;
      mn_setwalk_q <= 1'b0;
      mn_kind_q <= MNT_CLEAN;
      mn_scope_q <= MNT_SCOPE_RANGE;
      mn_part_q <= {PART_W{1'b0}};
      mn_ways_q <= {NUM_WAYS{1'b0}};
      mn_base_q <= {LINE_W{1'b0}};
      mn_lines_q <= 32'd0;
      mn_progress_q <= {CNT_W{1'b0}};
      mn_wb_q <= {CNT_W{1'b0}};
      mn_drop_q <= {CNT_W{1'b0}};
    end else if (mn_accept) begin
      mn_busy_q <= 1'b1;
      mn_done_q <= 1'b0;
      mn_err_q <= 1'b0;
      mn_reject_q <= 1'b0;
      mn_setwalk_q <= 1'b0;
      mn_kind_q <= mn_cmd_kind;
      mn_scope_q <= mn_cmd_scope;
      mn_part_q <= mn_cmd_part;
      mn_ways_q <= cmd_data[CMD_WAYS_LO+:NUM_WAYS];
      mn_base_q <= cfg_mnt_base;
      mn_lines_q <= cfg_mnt_lines;
      mn_progress_q <= {CNT_W{1'b0}};
      mn_wb_q <= {CNT_W{1'b0}};
      mn_drop_q <= {CNT_W{1'b0}};
    end else begin
      if (mn_refuse) begin
        mn_reject_q <= 1'b1;
      end
      if ((mn_phase_q == PH_SETUP) && mn_walk_sw_q) begin
        mn_setwalk_q <= ~mn_line_walk;
      end
      if (mn_count && mn_fb_final) begin
        mn_progress_q <= mn_progress_q + 1'b1;
      end
      if (mn_count && mn_fb_done_q && mn_fb_wb_q) begin
        mn_wb_q <= mn_wb_q + 1'b1;
      end
      if (mn_count && mn_fb_done_q && mn_fb_drop_q) begin
        mn_drop_q <= mn_drop_q + 1'b1;
      end
      if (mn_walk_sw_q && mn_b_bad) begin
        mn_err_q <= 1'b1;
      end
      if (mn_finish) begin
        mn_busy_q <= 1'b0;
        mn_done_q <= 1'b1;
      end
    end
  end

  // Done and its interrupts. No watched B can arrive in the finishing cycle, because the
  // watch is empty by then, so the error flag is already final.
  reg mn_ev_done_q;
  reg mn_ev_err_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mn_ev_done_q <= 1'b0;
      mn_ev_err_q  <= 1'b0;
    end else begin
      mn_ev_done_q <= mn_finish;
      mn_ev_err_q  <= mn_finish & mn_err_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Step operation, built from the presented slot and the walk parameters

  reg [OP_W-1:0] mn_op;

  // The holder's set step acts first on the way that it was charged for, whose line no
  // operation can give to another owner under the hold. A way that an MSHR frees or a
  // write-back channel half dirties under the hold waits for the next issue.
  wire mn_pres_narrow = mn_rsv_q & (mn_pres_slot_q == mn_rsv_slot_q) & mn_set_walk_q;

  always @(*) begin
    mn_op = {OP_W{1'b0}};
    mn_op[OP_CODE_LO+:OPC_W] = OPC_MAINT;
    mn_op[OP_SRC_LO+:SRC_W] = SRC_MAINT;
    mn_op[OP_RID_LO] = ~mn_walk_sw_q;
    mn_op[OP_PART_LO+:PART_W] = mn_walk_part_q;
    mn_op[OP_LINE_LO+:LINE_W] = mn_st_line_q[mn_pres_slot_q];
    mn_op[MNT_WAYS_LO+:NUM_WAYS] = mn_walk_ways_q & ~mn_st_done_q[mn_pres_slot_q] &
        (mn_pres_narrow ? ({{(NUM_WAYS - 1) {1'b0}}, 1'b1} << mn_rsv_way_q) : {NUM_WAYS{1'b1}});
    mn_op[MNT_SET] = mn_set_walk_q;
    mn_op[MNT_PART] = mn_part_filter_q;
    mn_op[MNT_RANGE] = mn_range_q;
    mn_op[MNT_DROP] = mn_drop_walk_q;
    mn_op[MNT_LO_LO+:LINE_W] = mn_lo_q;
    mn_op[MNT_HI_LO+:LINE_W] = mn_hi_q;
  end

  assign mnt_valid = mn_pres_q;
  assign mnt_op = mn_op;
  assign mnt_hold_valid = mn_hold_q;
  assign mnt_hold_set = mn_hold_set_q;

  // Status registers
  wire mn_shrink_busy = (|mn_shrink_any) | (~mn_idle & ~mn_walk_sw_q);

  assign mnt_cmd = {
    {(32 - CMD_WAYS_LO - NUM_WAYS) {1'b0}},
    mn_ways_q,
    {(CMD_WAYS_LO - CMD_PART_LO - PART_W) {1'b0}},
    mn_part_q,
    mn_scope_q,
    mn_kind_q
  };
  assign mnt_status = {
    26'd0, mn_setwalk_q, mn_shrink_busy, mn_reject_q, mn_err_q, mn_done_q, mn_busy_q
  };
  assign mnt_progress = mn_progress_q;
  assign mnt_wb_count = mn_wb_q;
  assign mnt_drop_count = mn_drop_q;
  assign ev_mnt_done = mn_ev_done_q;
  assign ev_mnt_err = mn_ev_err_q;

endmodule
