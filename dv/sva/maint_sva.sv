// Checker bound into dsy_maint
module dsy_maint_sva #(
    parameter int OP_W = 719,
    parameter int SLOTS = 4,
    parameter int SLOT_W = 2,
    parameter int IFT = 32,
    parameter int SET_W = 9,
    parameter int REPEATS = 2,
    parameter int REP_W = 2
) (
    input logic clk,
    input logic rst_n,
    input logic mnt_valid,
    input logic [OP_W-1:0] mnt_op,
    input logic mnt_ready,
    input logic cmd_wr,
    input logic accept,
    input logic busy,
    input logic done,
    input logic finish,
    input logic walk_end,
    input logic walking,
    input logic idle,
    input logic fb_valid,
    input logic order_empty,
    input logic order_full,
    input logic [SLOT_W:0] order_count,
    input logic [SLOT_W-1:0] pres_slot,
    input logic [2*SLOTS-1:0] slot_state,
    input logic [IFT-1:0] watch,
    input logic ev_done,
    input logic fb_final,
    input logic fb_done,
    input logic [3:0] fb_reason,
    input logic fb_blank,
    input logic [SLOT_W-1:0] fb_slot,
    input logic hold,
    input logic [SLOT_W-1:0] hold_slot,
    input logic [SET_W-1:0] hold_set,
    input logic [SLOTS-1:0] held,
    input logic [REP_W*SLOTS-1:0] repeats,
    input logic wb_rsv_room,
    input logic rsv_q,
    input logic [SLOT_W-1:0] rsv_slot_q,
    input logic room_wait_q
);

  // The checks start once reset has been seen low at a clock edge, because the state
  // before the first reset is random
  logic armed = 1'b0;
  always @(posedge clk) if (!rst_n) armed <= 1'b1;

  localparam logic [1:0] ST_FREE = 2'd0;
  localparam logic [1:0] ST_ISSUED = 2'd2;
  localparam logic [1:0] ST_WAIT = 2'd3;
  localparam logic [3:0] WAIT_NONE = 4'd0;
  localparam logic [3:0] WAIT_MSHR = 4'd1;
  localparam logic [3:0] WAIT_WBB_RES = 4'd6;
  localparam logic [3:0] WAIT_WAY = 4'd7;

  function automatic int live_slots(logic [2*SLOTS-1:0] st);
    int n = 0;
    for (int i = 0; i < SLOTS; i++) if (st[2*i+:2] == ST_ISSUED) n++;
    return n;
  endfunction

  // Issue handshake: a presented step holds until taken
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      mnt_valid && !mnt_ready |=> mnt_valid && $stable(
      mnt_op
  ))
  else $error("maint: step withdrawn or changed before it was taken");
  assert property (@(posedge clk) disable iff (!rst_n || !armed) mnt_ready |-> mnt_valid)
  else $error("maint: ready without a step");
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      mnt_valid |-> slot_state[2*pres_slot+:2] == ST_ISSUED)
  else $error("maint: presented slot is not marked issued");

  // Order FIFO: one entry per issued step that has not answered
  assert property (@(posedge clk) disable iff (!rst_n || !armed) !(mnt_valid && mnt_ready && order_full))
  else $error("maint: order FIFO overflow");
  assert property (@(posedge clk) disable iff (!rst_n || !armed) fb_valid |-> !order_empty)
  else $error("maint: commit feedback with no step in flight");
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      int'(order_count) + int'(mnt_valid) == live_slots(
      slot_state
  ))
  else $error("maint: issued slots and FIFO entries disagree");

  // Steps only while walking, and the walk ends with every slot free
  assert property (@(posedge clk) disable iff (!rst_n || !armed) mnt_valid |-> walking)
  else $error("maint: step outside a walk");
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      walk_end |-> slot_state == '0 && order_empty && !mnt_valid)
  else $error("maint: walk ended with steps live");
  assert property (@(posedge clk) disable iff (!rst_n || !armed) idle |-> slot_state == '0 && watch == '0)
  else $error("maint: idle with live steps or write-backs watched");

  // Done only after every watched write-back has its B
  assert property (@(posedge clk) disable iff (!rst_n || !armed) finish |-> watch == '0)
  else $error("maint: done with a write-back outstanding");
  assert property (@(posedge clk) disable iff (!rst_n || !armed) finish |-> busy ##1 !busy && done)
  else $error("maint: finish does not end the command");
  assert property (@(posedge clk) disable iff (!rst_n || !armed) finish |=> ev_done)
  else $error("maint: done without its interrupt event");

  // Write-back entry reservation, followed from the records: the first step sent back
  // WBB_RES while none holds it takes it, and it ends at the holder's commit or at a
  // send-back for an MSHR or a way. The holder waits for its entry before it issues.
  logic rsv;
  logic [SLOT_W-1:0] rsv_slot;
  logic rsv_room_wait;
  wire fb_wbb = fb_valid && !fb_done && fb_reason == WAIT_WBB_RES;
  wire fb_had = rsv && rsv_slot == fb_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsv <= 1'b0;
      rsv_slot <= '0;
      rsv_room_wait <= 1'b0;
    end else if (fb_wbb && (!rsv || fb_had)) begin
      rsv <= 1'b1;
      rsv_slot <= fb_slot;
      rsv_room_wait <= 1'b1;
    end else begin
      if (fb_valid && fb_had && (fb_done || (fb_reason != WAIT_NONE && fb_reason != WAIT_WBB_RES)))
        rsv <= 1'b0;
      if (wb_rsv_room) rsv_room_wait <= 1'b0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      rsv_q == rsv && (!rsv || rsv_slot_q == rsv_slot) && room_wait_q == (rsv && rsv_room_wait))
  else $error("maint: reservation holder differs from the records");
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      mnt_valid && mnt_ready && rsv && pres_slot == rsv_slot |->
      !rsv_room_wait && hold && hold_slot == pres_slot)
  else $error("maint: reservation holder issued before its entry or without its set held");
  assert property (@(posedge clk) disable iff (!rst_n || !armed) walk_end || idle |-> !rsv)
  else $error("maint: reservation held past the walk");

  // Set hold. A set step that does not hold its set is sent back without acting at most
  // REPEATS times, then waits for the hold. The owner gives the hold up only at its final
  // commit or when it must wait for an MSHR, a way or write-back room, except that the
  // reservation holder keeps it through WBB_RES send-backs.
  wire fb_owner = hold && hold_slot == fb_slot;
  wire fb_release = fb_valid && !fb_done &&
      (fb_reason == WAIT_WAY || fb_reason == WAIT_MSHR || (fb_reason == WAIT_WBB_RES && !fb_had));
  logic [SLOT_W-1:0] fb_slot_prev;
  always_ff @(posedge clk) fb_slot_prev <= fb_slot;

  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      fb_blank && !fb_owner && int'(repeats[REP_W*fb_slot+:REP_W]) >= REPEATS - 1 |=>
      held[fb_slot_prev] && slot_state[2*fb_slot_prev+:2] == ST_WAIT)
  else $error("maint: set step at the repeat limit did not wait for the hold");
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      hold |-> slot_state[2*hold_slot+:2] != ST_FREE && !held[hold_slot] &&
      (slot_state[2*hold_slot+:2] != ST_WAIT || (rsv && rsv_slot == hold_slot && rsv_room_wait)))
  else $error("maint: hold owned by a free, parked or waiting slot");
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      $fell(hold) |-> $past((fb_final || fb_release) && fb_owner))
  else $error("maint: hold dropped before its step finished or parked");
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      hold && $past(hold) |-> $stable(hold_set) && $stable(hold_slot))
  else $error("maint: hold moved to another set without dropping");
  assert property (@(posedge clk) disable iff (!rst_n || !armed) idle |-> !hold && held == '0)
  else $error("maint: hold outside a walk");

  // A step at the limit issues without its hold only after it gave the hold up for
  // write-back room, and until it waits for the hold again
  logic [SLOTS-1:0] room_wait;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_wait <= '0;
    end else begin
      for (int i = 0; i < SLOTS; i++) begin
        if (held[i] || slot_state[2*i+:2] == ST_FREE) room_wait[i] <= 1'b0;
      end
      if (fb_valid && fb_owner && !fb_done && fb_reason == WAIT_WBB_RES && !fb_had)
        room_wait[fb_slot] <= 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      mnt_valid && mnt_ready && int'(repeats[REP_W*pres_slot+:REP_W]) >= REPEATS |->
      (hold && hold_slot == pres_slot) || room_wait[pres_slot])
  else $error("maint: step at the repeat limit issued without its set held");

  // A command is taken only when none is busy
  assert property (@(posedge clk) disable iff (!rst_n || !armed) accept |-> cmd_wr && !busy)
  else $error("maint: command accepted while busy");
  assert property (@(posedge clk) disable iff (!rst_n || !armed) cmd_wr && busy && !finish |=> busy)
  else $error("maint: refused command ended the running one");

endmodule

bind dsy_maint dsy_maint_sva #(
    .OP_W(OP_W),
    .SLOTS(SLOTS),
    .SLOT_W(SLOT_W),
    .IFT(WBB_IFT_ENTRIES),
    .SET_W(SET_W),
    .REPEATS(REPEATS),
    .REP_W(REP_W)
) u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .mnt_valid(mnt_valid),
    .mnt_op(mnt_op),
    .mnt_ready(mnt_ready),
    .cmd_wr(cmd_wr),
    .accept(mn_accept),
    .busy(mn_busy_q),
    .done(mn_done_q),
    .finish(mn_finish),
    .walk_end(mn_walk_end),
    .walking(mn_walking),
    .idle(mn_idle),
    .fb_valid(mn_fb_valid_q),
    .order_empty(mn_order_empty),
    .order_full(mn_order_full),
    .order_count(mn_order_count),
    .pres_slot(mn_pres_slot_q),
    .slot_state({mn_st_q[3], mn_st_q[2], mn_st_q[1], mn_st_q[0]}),
    .watch(mn_watch_q),
    .ev_done(mn_ev_done_q),
    .fb_final(mn_fb_final),
    .fb_done(mn_fb_done_q),
    .fb_reason(mn_fb_reason_q),
    .fb_blank(mn_fb_valid_q && !mn_fb_done_q && mn_fb_reason_q == WAIT_NONE && mn_set_walk_q),
    .fb_slot(mn_fb_slot),
    .hold(mn_hold_q),
    .hold_slot(mn_hold_slot_q),
    .hold_set(mn_hold_set_q),
    .held(mn_st_held_q),
    .repeats({mn_st_rep_q[3], mn_st_rep_q[2], mn_st_rep_q[1], mn_st_rep_q[0]}),
    .wb_rsv_room(wb_rsv_room),
    .rsv_q(mn_rsv_q),
    .rsv_slot_q(mn_rsv_slot_q),
    .room_wait_q(mn_room_wait_q)
);
