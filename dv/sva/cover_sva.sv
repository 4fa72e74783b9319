// Test plan cover points of the commit stage, the ordering queue and the host request path

module dsy_commit_cover #(
    parameter int LINE_W = 41
) (
    input logic clk,
    input logic rst_n,
    input logic cmt_valid,
    input logic cmt_done,
    input logic [3:0] cmt_reason,
    input logic is_read,
    input logic is_write,
    input logic is_atomic,
    input logic is_mnt,
    input logic is_cpl,
    input logic is_hreq,
    input logic present,
    input logic [7:0] states,
    input logic [3:0] need,
    input logic [3:0] ms_pend,
    input logic act_new,
    input logic act_add,
    input logic act_write,
    input logic hwr,
    input logic [LINE_W-1:0] line,
    input logic [6:0] rid,
    input logic mnt_set,
    input logic mnt_drop,
    input logic mnt_wb,
    input logic [2:0] cpl_op,
    input logic [7:0] dir_match,
    input logic [7:0] dir_rcl,
    input logic rcl_push,
    input logic rcl_to_shared,
    input logic rcl_dir_evict,
    input logic wait_host,
    input logic [3:0] wait_reason
);
  localparam logic [3:0] WaitNone = 4'd0;
  localparam logic [3:0] WaitMshr = 4'd1;
  localparam logic [3:0] WaitRecall = 4'd2;
  localparam logic [3:0] WaitWb = 4'd3;
  localparam logic [3:0] WaitHseq = 4'd4;
  localparam logic [3:0] WaitMshrRes = 4'd5;
  localparam logic [3:0] WaitWbbRes = 4'd6;
  localparam logic [3:0] WaitWay = 4'd7;
  localparam logic [3:0] WaitRclFull = 4'd8;
  localparam logic [2:0] DirtyEvict = 3'd1;

  wire sent_back = cmt_valid && !cmt_done;
  wire committed = cmt_valid && cmt_done;

  logic [3:0] partial;
  always_comb begin
    for (int s = 0; s < 4; s++) partial[s] = states[2*s+:2] == 2'd2;
  end

  // Oldest host write held on a miss, to tell a younger one held behind it
  logic held_valid;
  logic [LINE_W-1:0] held_line;
  wire hwr_held = sent_back && is_write && hwr && cmt_reason != WaitHseq &&
      cmt_reason != WaitNone && cmt_reason != WaitRecall;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
      held_line <= '0;
    end else if (hwr_held && !held_valid) begin
      held_valid <= 1'b1;
      held_line <= line;
    end else if (committed && is_write && hwr && line == held_line) begin
      held_valid <= 1'b0;
    end
  end

  // Every wait reason
  c_wait_none: cover property (@(posedge clk) disable iff (!rst_n) sent_back && cmt_reason == WaitNone);
  c_wait_mshr: cover property (@(posedge clk) disable iff (!rst_n) sent_back && cmt_reason == WaitMshr);
  c_wait_recall: cover property (@(posedge clk) disable iff (!rst_n) sent_back && cmt_reason == WaitRecall);
  c_wait_wb: cover property (@(posedge clk) disable iff (!rst_n) sent_back && cmt_reason == WaitWb);
  c_wait_hseq: cover property (@(posedge clk) disable iff (!rst_n) sent_back && cmt_reason == WaitHseq);
  c_wait_mshr_res: cover property (@(posedge clk) disable iff (!rst_n)
      sent_back && cmt_reason == WaitMshrRes);
  c_wait_wbb_res: cover property (@(posedge clk) disable iff (!rst_n)
      sent_back && cmt_reason == WaitWbbRes);
  c_wait_way: cover property (@(posedge clk) disable iff (!rst_n) sent_back && cmt_reason == WaitWay);

  // Write allocation and fills
  c_write_allocate: cover property (@(posedge clk) disable iff (!rst_n)
      committed && is_write && !present && act_write);
  c_partial_read_fill: cover property (@(posedge clk) disable iff (!rst_n)
      committed && is_read && present && |(need & partial) && (act_new || act_add));
  c_atomic_fill_in_flight: cover property (@(posedge clk) disable iff (!rst_n)
      sent_back && is_atomic && cmt_reason == WaitMshr && |(need & ms_pend));
  c_atomic_fetch: cover property (@(posedge clk) disable iff (!rst_n)
      cmt_valid && is_atomic && act_new);

  // Host I/O write order
  c_hio_write_behind_miss: cover property (@(posedge clk) disable iff (!rst_n)
      sent_back && is_write && hwr && cmt_reason == WaitHseq && held_valid && line != held_line);

  // Maintenance
  c_range_inval_over_miss: cover property (@(posedge clk) disable iff (!rst_n)
      sent_back && is_mnt && !mnt_set && mnt_drop && cmt_reason == WaitMshr);
  c_shrink_dirty_line: cover property (@(posedge clk) disable iff (!rst_n)
      committed && is_mnt && rid == 7'd1 && mnt_wb);

  // Host ownership
  c_recall_cross_dirty_evict: cover property (@(posedge clk) disable iff (!rst_n)
      committed && is_cpl && cpl_op == DirtyEvict && |(dir_match & dir_rcl));
  c_recall_to_shared: cover property (@(posedge clk) disable iff (!rst_n) rcl_push && rcl_to_shared);
  c_dir_evict: cover property (@(posedge clk) disable iff (!rst_n) rcl_push && rcl_dir_evict);
  c_recall_queue_full: cover property (@(posedge clk) disable iff (!rst_n)
      cmt_valid && wait_host && wait_reason == WaitRclFull);

endmodule

module dsy_hnq_cover #(
    parameter int DEPTH = 128,
    parameter int MAX_PARTS = 8,
    parameter int CNT_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [$clog2(DEPTH):0] count,
    input logic [MAX_PARTS*CNT_W-1:0] occ,
    input logic [MAX_PARTS*8-1:0] quota,
    input logic [4:0] pool_count,
    input logic pool_room,
    input logic pool_enter_try
);
  logic quota_full;
  always_comb begin
    quota_full = 1'b0;
    for (int p = 0; p < MAX_PARTS; p++)
      if (quota[8*p+:8] != 0 && occ[CNT_W*p+:CNT_W] >= quota[8*p+:8]) quota_full = 1'b1;
  end

  // Every ordering-queue full case
  c_hnq_full: cover property (@(posedge clk) disable iff (!rst_n) count == DEPTH);
  c_hnq_quota_full: cover property (@(posedge clk) disable iff (!rst_n) quota_full);
  c_pool_full: cover property (@(posedge clk) disable iff (!rst_n) pool_count == 5'd16);
  c_pool_share_full: cover property (@(posedge clk) disable iff (!rst_n)
      pool_enter_try && !pool_room && pool_count < 5'd16);

endmodule

module dsy_hreq_cover #(
    parameter int CNT_W = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [CNT_W-1:0] count
);
  c_host_requests_full: cover property (@(posedge clk) disable iff (!rst_n) count == 8);
endmodule

bind dsy_tag_commit dsy_commit_cover #(
    .LINE_W(LINE_W)
) u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .cmt_valid(cmt_valid),
    .cmt_done(cmt_done),
    .cmt_reason(cmt_reason),
    .is_read(tp_is_read),
    .is_write(tp_is_write),
    .is_atomic(tp_is_atomic),
    .is_mnt(tp_is_mnt),
    .is_cpl(tp_is_cpl),
    .is_hreq(tp_is_hreq),
    .present(tp_present_s4),
    .states(tp_states),
    .need(tp_need),
    .ms_pend(tp_ms_pend),
    .act_new(tp_act_new),
    .act_add(tp_act_add),
    .act_write(tp_act_write),
    .hwr(tp_hwr),
    .line(tp_line),
    .rid(tp_rid),
    .mnt_set(tp_mnt_set),
    .mnt_drop(tp_mnt_drop),
    .mnt_wb(mnt_wb),
    .cpl_op(tp_op_s4[OP_AOP_LO+:HWB_OP_W]),
    .dir_match(tp_dir_match_s4),
    .dir_rcl(tp_dir_rcl_s4),
    .rcl_push(rcl_push),
    .rcl_to_shared(rcl_to_shared),
    .rcl_dir_evict(rcl_dir_evict),
    .wait_host(dh_wait_host),
    .wait_reason(dh_wait_reason)
);

bind dsy_hnq dsy_hnq_cover #(
    .DEPTH(DEPTH),
    .MAX_PARTS(MAX_PARTS),
    .CNT_W(HNQ_CNT_W)
) u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .count(u_count.hnq_count_q),
    .occ(hnq_occ),
    .quota(cfg_hnq_quota),
    .pool_count(u_count.hnq_pool_cnt_q),
    .pool_room(hnq_pool_room),
    .pool_enter_try(|pos_sback && (hnq_cm_reason_q == WAIT_RECALL || hnq_cm_reason_q == WAIT_RCL_FULL))
);

bind dsy_hod_req dsy_hreq_cover #(
    .CNT_W(CNT_W)
) u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .count(hrq_count_q)
);
