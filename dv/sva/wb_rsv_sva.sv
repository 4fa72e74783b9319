// Checker bound into dsy_l2_slice: the wait of a write-back channel half that holds a
// write-back entry reservation. From the first cycle with room kept for it, its next record
// must come within RSV_BOUND cycles, counting only cycles in which its own EvictAck room
// lets it issue. A NONE record keeps the reservation and its room, so the half must not be
// sent back for an entry later either. A quota write starts the wait again.
module dsy_wb_rsv_sva #(
    parameter int WAIT_W = 4,
    parameter int CLS_W = 2,
    parameter int SRC_W = 4,
    parameter int QUOTA_BITS = 64,
    parameter logic [CLS_W-1:0] CLS_AUX = 1,
    parameter logic [SRC_W-1:0] SRC_HCPL = 14,
    parameter logic [WAIT_W-1:0] WAIT_NONE = 0,
    parameter logic [WAIT_W-1:0] WAIT_WBB_RES = 6,
    parameter int RSV_BOUND = 12
) (
    input logic clk,
    input logic rst_n,
    input logic cmt_valid,
    input logic [CLS_W-1:0] cmt_cls,
    input logic [SRC_W-1:0] cmt_src,
    input logic cmt_done,
    input logic [WAIT_W-1:0] cmt_reason,
    input logic wb_host_avail,
    input logic head_blocked,
    input logic [QUOTA_BITS-1:0] wb_quota
);

  logic own_record;
  logic own_wbb;
  logic own_none;
  logic holder_q;
  logic room_seen_q;
  logic retried_q;
  logic [QUOTA_BITS-1:0] quota_q;
  int unsigned wait_q;

  assign own_record = cmt_valid && (cmt_cls == CLS_AUX) && (cmt_src == SRC_HCPL);
  assign own_wbb = own_record && !cmt_done && (cmt_reason == WAIT_WBB_RES);
  assign own_none = own_record && !cmt_done && (cmt_reason == WAIT_NONE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      holder_q <= 1'b0;
      room_seen_q <= 1'b0;
      retried_q <= 1'b0;
      quota_q <= '0;
      wait_q <= 0;
    end else begin
      quota_q <= wb_quota;
      if (own_record && own_none && holder_q) begin
        retried_q <= 1'b1;
        wait_q <= 0;
      end else if (own_record) begin
        holder_q <= own_wbb;
        room_seen_q <= 1'b0;
        retried_q <= 1'b0;
        wait_q <= 0;
      end else if (wb_quota != quota_q) begin
        // The bound holds while no quota is lowered, so a quota write starts it again
        room_seen_q <= 1'b0;
        wait_q <= 0;
      end else if (holder_q && (room_seen_q || wb_host_avail)) begin
        room_seen_q <= 1'b1;
        if (!head_blocked) wait_q <= wait_q + 1;
      end
    end
  end

  // A holder is never sent back for an entry once room was kept for it
  assert property (@(posedge clk) disable iff (!rst_n) own_wbb && holder_q |-> !room_seen_q)
  else $error("hod: reserving half sent back for an entry after room was kept for it");
  assert property (@(posedge clk) disable iff (!rst_n) retried_q || wait_q <= RSV_BOUND)
  else $error("hod: reserving half has no record %0d cycles after its room", RSV_BOUND);

endmodule

bind dsy_l2_slice dsy_wb_rsv_sva #(
    .WAIT_W(WAIT_W),
    .CLS_W(CLS_W),
    .SRC_W(SRC_W),
    .CLS_AUX(CLS_AUX),
    .SRC_HCPL(SRC_HCPL),
    .QUOTA_BITS(MAX_PARTS * QUOTA_W),
    .WAIT_NONE(WAIT_NONE),
    .WAIT_WBB_RES(WAIT_WBB_RES)
) u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .cmt_valid(u_hod.u_wb.cmt_valid),
    .cmt_cls(u_hod.u_wb.cmt_cls),
    .cmt_src(u_hod.u_wb.cmt_src),
    .cmt_done(u_hod.u_wb.cmt_done),
    .cmt_reason(u_hod.u_wb.cmt_reason),
    .wb_host_avail(wb_host_avail),
    .head_blocked(u_hod.u_wb.hwb_head_evict & u_hod.u_wb.hwb_head_last & ~u_hod.u_wb.eack_room),
    .wb_quota(cfg_wb_quota)
);

// Checker bound into dsy_l2_slice: the maintenance step that holds the write-back entry
// reservation, followed from the commit stream. From the first cycle with room kept for it,
// and again from each NONE record after that, its next record must come within
// 2 x MNT_INTERVAL + RSV_SLACK cycles, not counting cycles in which another set is held
// for a step or a completion issues. It may be sent back WBB_RES again only when its
// write-back is charged to another partition.
module dsy_wb_rsv_mnt_sva #(
    parameter int WAIT_W = 4,
    parameter int SRC_W = 4,
    parameter int SET_W = 9,
    parameter int PART_W = 3,
    parameter int INTERVAL_W = 16,
    parameter int QUOTA_BITS = 64,
    parameter logic [SRC_W-1:0] SRC_MAINT = 13,
    parameter logic [WAIT_W-1:0] WAIT_NONE = 0,
    parameter logic [WAIT_W-1:0] WAIT_WBB_RES = 6,
    parameter int RSV_SLACK = 24
) (
    input logic clk,
    input logic rst_n,
    input logic cs_valid,
    input logic cs_sb_valid,
    input logic [SRC_W-1:0] cs_src,
    input logic [SET_W-1:0] cs_set,
    input logic [WAIT_W-1:0] cs_sb_reason,
    input logic rv_mnt_hold,
    input logic [PART_W-1:0] rv_mnt_part,
    input logic wb_rsv_mnt,
    input logic wb_rsv_room,
    input logic mnt_hold_valid,
    input logic [SET_W-1:0] mnt_hold_set,
    input logic aux_issue,
    input logic [INTERVAL_W-1:0] mnt_interval,
    input logic [QUOTA_BITS-1:0] wb_quota
);

  logic own;
  logic own_wbb;
  logic holder_rec;
  logic holder_end;
  logic excluded;
  logic rsv_q;
  logic [SET_W-1:0] rsv_set_q;
  logic [PART_W-1:0] rsv_part_q;
  logic room_seen_q;
  logic [QUOTA_BITS-1:0] quota_q;
  int unsigned wait_q;
  int unsigned bound_q;
  int unsigned interval;

  assign own = (cs_valid || cs_sb_valid) && cs_src == SRC_MAINT;
  assign own_wbb = own && cs_sb_valid && cs_sb_reason == WAIT_WBB_RES;
  assign holder_rec = own && rsv_q && cs_set == rsv_set_q;
  assign holder_end = holder_rec &&
      (cs_valid || (cs_sb_reason != WAIT_NONE && cs_sb_reason != WAIT_WBB_RES));
  assign excluded = (mnt_hold_valid && mnt_hold_set != rsv_set_q) || aux_issue;
  assign interval = (mnt_interval == '0) ? 1 : int'(mnt_interval);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsv_q <= 1'b0;
      rsv_set_q <= '0;
      rsv_part_q <= '0;
      room_seen_q <= 1'b0;
      quota_q <= '0;
      wait_q <= 0;
      bound_q <= 0;
    end else begin
      quota_q <= wb_quota;
      if (own_wbb && !rsv_q) begin
        rsv_q <= 1'b1;
        rsv_set_q <= cs_set;
        rsv_part_q <= rv_mnt_part;
        room_seen_q <= 1'b0;
        wait_q <= 0;
      end else if (holder_rec) begin
        if (holder_end) rsv_q <= 1'b0;
        if (own_wbb) begin
          rsv_part_q  <= rv_mnt_part;
          room_seen_q <= 1'b0;
        end
        wait_q  <= 0;
        bound_q <= 2 * interval + RSV_SLACK;
      end else if (wb_quota != quota_q) begin
        // The bound holds while no quota is lowered, so a quota write starts it again
        room_seen_q <= 1'b0;
        wait_q <= 0;
      end else if (rsv_q && (room_seen_q || wb_rsv_room)) begin
        if (!room_seen_q) bound_q <= 2 * interval + RSV_SLACK;
        else if (2 * interval + RSV_SLACK > bound_q) bound_q <= 2 * interval + RSV_SLACK;
        room_seen_q <= 1'b1;
        if (!excluded) wait_q <= wait_q + 1;
      end
    end
  end

  // Reach, printed at the end of a test that took a reservation
  int unsigned takes;
  int unsigned rooms;
  int unsigned longest;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      takes   <= 0;
      rooms   <= 0;
      longest <= 0;
    end else begin
      if (own_wbb && !rsv_q) takes <= takes + 1;
      if (holder_rec && room_seen_q) begin
        rooms <= rooms + 1;
        if (wait_q > longest) longest <= wait_q;
      end
    end
  end

  final begin
    if (takes != 0)
      $display(
          "wb_rsv: %0d step reservations, %0d records after room, longest wait %0d cycles",
          takes,
          rooms,
          longest
      );
  end

  // The records of the reservation are those that the write-back buffer keeps
  assert property (@(posedge clk) disable iff (!rst_n) rsv_q == wb_rsv_mnt)
  else $error("wb_rsv: reservation holder of the records differs from the write-back buffer");
  assert property (@(posedge clk) disable iff (!rst_n)
      own_wbb && (!rsv_q || holder_rec) |-> rv_mnt_hold)
  else $error("wb_rsv: step sent back WBB_RES without taking or keeping the reservation");

  // Once room is kept, the holder's next record is not WBB_RES in the same partition
  assert property (@(posedge clk) disable iff (!rst_n)
      holder_rec && own_wbb && room_seen_q |-> rv_mnt_part != rsv_part_q)
  else $error("wb_rsv: reserving step sent back for an entry after room was kept for it");
  assert property (@(posedge clk) disable iff (!rst_n)
      room_seen_q && !holder_rec |-> wait_q <= bound_q)
  else $error("wb_rsv: reserving step has no record %0d cycles after its room", bound_q);

endmodule

bind dsy_l2_slice dsy_wb_rsv_mnt_sva #(
    .WAIT_W(WAIT_W),
    .SRC_W(SRC_W),
    .SET_W(SET_W),
    .PART_W(PART_W),
    .INTERVAL_W(MNT_INTERVAL_W),
    .QUOTA_BITS(MAX_PARTS * QUOTA_W),
    .SRC_MAINT(SRC_MAINT),
    .WAIT_NONE(WAIT_NONE),
    .WAIT_WBB_RES(WAIT_WBB_RES)
) u_mnt_rsv_sva (
    .clk(clk),
    .rst_n(rst_sync_n),
    .cs_valid(u_tag_pipe.cs_valid),
    .cs_sb_valid(u_tag_pipe.cs_sb_valid),
    .cs_src(u_tag_pipe.cs_src),
    .cs_set(u_tag_pipe.cs_line[SET_W-1:0]),
    .cs_sb_reason(u_tag_pipe.cs_sb_reason),
    .rv_mnt_hold(rv_mnt_hold),
    .rv_mnt_part(rv_mnt_part),
    .wb_rsv_mnt(wb_rsv_mnt),
    .wb_rsv_room(wb_rsv_room),
    .mnt_hold_valid(mnt_hold_valid),
    .mnt_hold_set(mnt_hold_set),
    .aux_issue(u_hnq.hnq_aux_go),
    .mnt_interval(cfg_mnt_interval),
    .wb_quota(cfg_wb_quota)
);
