// Checker bound into dsy_l2_slice: the wait of a write-back channel half that holds a
// write-back entry reservation. From the first cycle with room kept for it, its next record
// must come within RSV_BOUND cycles, counting only cycles in which its own EvictAck room
// lets it issue.
module dsy_wb_rsv_sva #(
    parameter int WAIT_W = 4,
    parameter int CLS_W = 2,
    parameter int SRC_W = 4,
    parameter logic [CLS_W-1:0] CLS_AUX = 1,
    parameter logic [SRC_W-1:0] SRC_HCPL = 14,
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
    input logic head_blocked
);

  logic own_record;
  logic own_wbb;
  logic holder_q;
  logic room_seen_q;
  int unsigned wait_q;

  assign own_record = cmt_valid && (cmt_cls == CLS_AUX) && (cmt_src == SRC_HCPL);
  assign own_wbb = own_record && !cmt_done && (cmt_reason == WAIT_WBB_RES);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      holder_q <= 1'b0;
      room_seen_q <= 1'b0;
      wait_q <= 0;
    end else begin
      if (own_record) begin
        holder_q <= own_wbb;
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
  assert property (@(posedge clk) disable iff (!rst_n) wait_q <= RSV_BOUND)
  else $error("hod: reserving half has no record %0d cycles after its room", RSV_BOUND);

endmodule

bind dsy_l2_slice dsy_wb_rsv_sva #(
    .WAIT_W(WAIT_W),
    .CLS_W(CLS_W),
    .SRC_W(SRC_W),
    .CLS_AUX(CLS_AUX),
    .SRC_HCPL(SRC_HCPL),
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
    .head_blocked(u_hod.u_wb.hwb_head_evict & u_hod.u_wb.hwb_head_last & ~u_hod.u_wb.eack_room)
);
