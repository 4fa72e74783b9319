// Tag pipeline checker, bound into every dsy_tag_pipe
module dsy_tag_pipe_sva #(
    parameter int NUM_WAYS = 16,
    parameter int SET_W = 9,
    parameter int LINE_W = 41,
    parameter int OP_W = 719,
    parameter int OP_LINE_LO = 641,
    parameter int HNQ_W = 7,
    parameter int NUM_SRCS = 10,
    parameter int WAIT_W = 4,
    parameter int WAY_W = 4
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic iss_valid,
    input logic [1:0] iss_cls,
    input logic [HNQ_W-1:0] iss_idx,
    input logic [OP_W-1:0] iss_op,
    input logic cmt_valid,
    input logic [1:0] cmt_cls,
    input logic [HNQ_W-1:0] cmt_idx,
    input logic cmt_done,
    input logic [WAIT_W-1:0] cmt_reason,
    input logic [NUM_SRCS-1:0] cmt_rel,
    input logic ev_hseq_valid,
    input logic cm_rsp_valid,
    input logic lk_valid,
    input logic ms_free_valid,
    input logic [7:0] ms_part_avail,
    input logic rcl_room,
    input logic rcl_room_gated,
    input logic rcl_wake_s4,
    input logic rcl_push,
    input logic ma_valid,
    input logic ma_new,
    input logic [2:0] ma_part,
    input logic wb_free_valid,
    input logic [7:0] wb_part_avail,
    input logic wa_valid,
    input logic [2:0] wa_part,
    input logic wa_direct,
    input logic wb_host_avail,
    input logic [7:0] wb_mnt_avail,
    input logic wb_rsv_mnt,
    input logic rv_host_hold,
    input logic rv_host_end,
    input logic rv_mnt_hold,
    input logic rv_mnt_end,
    input logic dop_valid,
    input logic [1:0] dop_kind,
    input logic [SET_W-1:0] dop_set,
    input logic [WAY_W-1:0] dop_way,
    input logic dop_half,
    input logic [63:0] dop_mask,
    input logic dop_vic_valid,
    input logic [3:0] dop_vic_sectors,
    input logic dop_vic_grant,
    input logic ma_rd_valid,
    input logic tp_commit_s4,
    input logic [7:0] da_bank_ready,
    input logic cs_valid,
    input logic cs_sb_valid,
    input logic [WAIT_W-1:0] cs_sb_reason,
    input logic [3:0] cs_opc,
    input logic tp_alloc_s3,
    input logic tp_valid_s3,
    input logic [WAY_W-1:0] tp_vic_way_s3,
    input logic [NUM_WAYS-1:0] tp_eligible_s3,
    input logic [NUM_WAYS-1:0] tp_way_lock_s3,
    input logic [NUM_WAYS-1:0] tp_excl_eff_s3,
    input logic tp_tag_we_s4,
    input logic tp_walk_busy_q,
    input logic [NUM_WAYS-1:0] tp_mask_we,
    input logic [SET_W-1:0] tp_wr_set_next,
    input logic [127:0] tp_mask_wdata,
    input logic [127:0] tp_mask_rdata,
    input logic tp_has_way_s4,
    input logic [SET_W-1:0] tp_set_s4,
    input logic [WAY_W-1:0] tp_way_s4
);

  // Issue history, used as the expected commit order
  logic [4:1] hist_valid;
  logic [LINE_W-1:0] hist_line[1:4];
  logic [HNQ_W-1:0] hist_idx[1:4];
  logic [1:0] hist_cls[1:4];
  wire [LINE_W-1:0] iss_line = iss_op[OP_LINE_LO+:LINE_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_valid <= '0;
    end else begin
      hist_valid <= {hist_valid[3:1], iss_valid};
    end
  end

  always_ff @(posedge clk) begin
    hist_line[1] <= iss_line;
    hist_idx[1]  <= iss_idx;
    hist_cls[1]  <= iss_cls;
    for (int k = 2; k <= 4; k++) begin
      hist_line[k] <= hist_line[k-1];
      hist_idx[k]  <= hist_idx[k-1];
      hist_cls[k]  <= hist_cls[k-1];
    end
  end

  // Banks used by a data-array operation and its victim reads
  logic [7:0] dop_banks;
  always_comb begin
    dop_banks = '0;
    for (int s = 0; s < 4; s++) begin
      if ((s / 2 == int'(dop_half)) && (dop_kind != 2'd0) && (|dop_mask[32*(s%2)+:32]))
        dop_banks[2*s+(dop_way[0]^dop_set[0])] = 1'b1;
      if (dop_vic_valid && dop_vic_sectors[s]) dop_banks[2*s+(dop_way[0]^dop_set[0])] = 1'b1;
    end
  end

  // One operation per line between issue and commit
  for (genvar k = 1; k <= 4; k++) begin : g_line
    a_one_per_line :
    assert property (@(posedge clk) disable iff (!rst_n)
        iss_valid && hist_valid[k] |-> hist_line[k] != iss_line)
    else $error("two operations of line %h in the tag pipeline", iss_line);
  end

  // Exactly one commit feedback per issue, in issue order
  a_cmt_per_issue :
  assert property (@(posedge clk) disable iff (!rst_n) cmt_valid == hist_valid[4])
  else $error("commit feedback does not match the issue four cycles earlier");

  a_cmt_idx :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmt_valid |-> cmt_idx == hist_idx[4] && cmt_cls == hist_cls[4])
  else $error("commit feedback names another entry");

  a_done_reason :
  assert property (@(posedge clk) disable iff (!rst_n) cmt_done |-> cmt_valid && cmt_reason == 0)
  else $error("committed operation carries a wait reason");

  // A wait for recall room only while there is none for this operation, so the level
  // wake-up cannot miss it
  a_rcl_full_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmt_valid && cmt_reason == 4'd8 |-> !rcl_room_gated)
  else $error("sent back for recall room while there is room");

  // Queue entries whose latest feedback was WAIT_RCL_FULL, from the feedback alone
  logic [(1<<HNQ_W)-1:0] rcl_waiting;
  wire cmt_queue = cmt_valid && cmt_cls == 2'd0;
  wire rcl_waiter_now = cmt_queue && rcl_waiting[cmt_idx];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcl_waiting <= '0;
    end else if (cmt_queue) begin
      rcl_waiting[cmt_idx] <= !cmt_done && cmt_reason == 4'd8;
    end
  end

  // The issue of a waiter is marked as woken for room
  a_rcl_wake_mark :
  assert property (@(posedge clk) disable iff (!rst_n) cmt_queue |-> rcl_wake_s4 == rcl_waiter_now)
  else $error("woken recall-room waiter mark %0b on entry %0d", rcl_wake_s4, cmt_idx);

  // Room goes to the recall-room waiters first: a new recall only from a waiter, or from
  // any operation while none waits, and the waiter woken for room always finds it
  a_rcl_push_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcl_push |-> rcl_waiter_now || rcl_waiting == '0)
  else $error("recall sent by entry %0d ahead of a recall-room waiter", cmt_idx);

  a_rcl_room_kept :
  assert property (@(posedge clk) disable iff (!rst_n) rcl_waiter_now |-> cmt_reason != 4'd8)
  else $error("recall-room waiter %0d woken for room sent back for room again", cmt_idx);

  // Unit requests only from a committing operation, or from an atomic or a host request
  // that fetches its line and goes back to wait for that MSHR
  wire park = cmt_valid && !cmt_done && cmt_reason == 4'd1 &&
      (cs_opc == 4'd2 || cs_opc == 4'd3 || cs_opc == 4'd4);

  a_req_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ma_valid || wa_valid || dop_valid) |-> tp_commit_s4 && (cmt_done || park))
  else $error("unit request without a commit");

  a_rsp_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cm_rsp_valid || ev_hseq_valid || ma_rd_valid) |-> cmt_done)
  else $error("response or sequence step without a commit");

  a_fetch_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      park && (ma_valid || wa_valid || dop_valid) |-> ma_valid && !ma_rd_valid && dop_kind == 2'd0)
  else $error("parked fetch with an access or without an MSHR request");

  a_ma_new_avail :
  assert property (@(posedge clk) disable iff (!rst_n)
      ma_valid && ma_new |-> ms_free_valid && ms_part_avail[ma_part])
  else $error("MSHR allocated without a free entry under quota");

  // Only a host half and the step that holds the maintenance reservation may take an entry
  // that is kept for a waiter
  a_wa_avail :
  assert property (@(posedge clk) disable iff (!rst_n)
      wa_valid |-> wb_free_valid && (wb_part_avail[wa_part] || (wa_direct && wb_host_avail) ||
      (cmt_cls == 2'd2 && wb_rsv_mnt && wb_mnt_avail[wa_part])))
  else $error("write-back entry allocated without a free entry under quota");

  // Reservations follow the records of write-back channel halves and maintenance steps
  a_rv_host :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rv_host_hold || rv_host_end) |-> cmt_valid && cmt_cls == 2'd1 && cs_opc == 4'd5 &&
      (rv_host_hold == (!cmt_done && cmt_reason == 4'd6)))
  else $error("write-back channel reservation without a record of a half");
  a_rv_mnt :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rv_mnt_hold || rv_mnt_end) |-> cmt_valid && cmt_cls == 2'd2 &&
      (rv_mnt_hold == (!cmt_done && cmt_reason == 4'd6)))
  else $error("maintenance reservation without a record of a step");
  a_rv_host_all :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmt_valid && cmt_cls == 2'd1 && cs_opc == 4'd5 |->
      rv_host_hold || rv_host_end || (!cmt_done && cmt_reason == 4'd0))
  else $error("record of a write-back channel half that leaves the reservation alone");
  a_rv_host_none :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmt_valid && !cmt_done && cmt_reason == 4'd0 |-> !rv_host_hold && !rv_host_end)
  else $error("NONE send-back of a write-back channel half that changes its reservation");

  a_vic_with_wa :
  assert property (@(posedge clk) disable iff (!rst_n)
      dop_vic_valid == ((wa_valid && !wa_direct) ||
                        (dop_vic_grant && dop_vic_sectors == 4'hf && cmt_done)))
  else $error("victim reads and write-back allocation disagree");

  // A host half for memory commits a write-back channel record of partition 0 with no
  // data-array work
  a_direct_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      wa_valid && wa_direct |-> cmt_done && cmt_cls == 2'd1 && cs_opc == 4'd5 && wa_part == '0 &&
      wb_host_avail && !dop_valid)
  else $error("host half for memory outside a completion commit");

  // Write-back channel messages never wait for a way or for a write-back of their line
  a_cpl_no_way :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmt_valid && !cmt_done && cmt_cls == 2'd1 && cs_opc == 4'd5 |->
      cmt_reason != 4'd7 && cmt_reason != 4'd3)
  else $error("write-back channel message sent back to wait for a way or a write-back");

  a_vic_with_dop :
  assert property (@(posedge clk) disable iff (!rst_n) dop_vic_valid |-> dop_valid)
  else $error("victim reads without a data-array operation");

  a_bank_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      dop_valid |-> (dop_banks & ~da_bank_ready) == '0)
  else $error("data-array operation without bank credits");

  a_rel_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmt_rel != '0 |-> cmt_valid && cmt_cls == 2'd0 && $onehot(
      cmt_rel
  ))
  else $error("response credit released outside a queue commit");

  // At most one tag write per cycle and only one allocation per commit
  a_one_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_tag_we_s4 |-> tp_commit_s4 && (cmt_done || park) && !tp_walk_busy_q)
  else $error("tag write without a commit");

  a_victim_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_valid_s3 && tp_alloc_s3 |-> tp_eligible_s3[tp_vic_way_s3] &&
      !tp_way_lock_s3[tp_vic_way_s3] && !tp_excl_eff_s3[tp_vic_way_s3])
  else $error("victim way is locked or outside the partition");

  // Lookups follow the RAM stage, and nothing issues before the reset walk ends
  a_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) lk_valid == hist_valid[1])
  else $error("lookup does not follow the RAM stage");

  a_init :
  assert property (@(posedge clk) disable iff (!rst_n) iss_valid |-> init_done)
  else $error("issue before the reset walk ended");

  a_init_stable :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done)
  else $error("init_done fell without a reset");

  // Commit stream matches the commit feedback
  a_cs_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      cs_valid == (cmt_valid && cmt_done) && cs_sb_valid == (cmt_valid && !cmt_done))
  else $error("commit stream disagrees with the commit feedback");

  a_cs_reason :
  assert property (@(posedge clk) disable iff (!rst_n) cs_sb_valid |-> cs_sb_reason == cmt_reason)
  else $error("commit stream reason disagrees with the commit feedback");

  // Copy of the mask RAMs, written as the RAMs are
  logic [SET_W-1:0] mask_wr_set;
  logic [127:0] mask_copy[(1<<SET_W)*NUM_WAYS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_wr_set <= '0;
    end else begin
      mask_wr_set <= tp_wr_set_next;
    end
  end

  always_ff @(posedge clk) begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (tp_mask_we[w]) mask_copy[int'(mask_wr_set)*NUM_WAYS+w] <= tp_mask_wdata;
    end
  end

  // The masks are read two stages before commit. A commit that acts on a way must still
  // see that way's mask as it stands at the start of the commit cycle, so no older
  // operation may have rewritten it since the read.
  wire [127:0] mask_now = mask_copy[int'(tp_set_s4)*NUM_WAYS+int'(tp_way_s4)];

  a_mask_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_commit_s4 && tp_has_way_s4 |-> tp_mask_rdata == mask_now)
  else $error("commit used a stale mask of set %0d way %0d", tp_set_s4, tp_way_s4);

endmodule

bind dsy_tag_pipe dsy_tag_pipe_sva #(
    .NUM_WAYS(NUM_WAYS),
    .SET_W(SET_W),
    .LINE_W(LINE_W),
    .OP_W(OP_W),
    .OP_LINE_LO(OP_LINE_LO),
    .HNQ_W(HNQ_W),
    .NUM_SRCS(NUM_SRCS),
    .WAIT_W(WAIT_W),
    .WAY_W(WAY_W)
) u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .iss_valid(iss_valid),
    .iss_cls(iss_cls),
    .iss_idx(iss_idx),
    .iss_op(iss_op),
    .cmt_valid(cmt_valid),
    .cmt_cls(cmt_cls),
    .cmt_idx(cmt_idx),
    .cmt_done(cmt_done),
    .cmt_reason(cmt_reason),
    .cmt_rel(cmt_rel),
    .ev_hseq_valid(ev_hseq_valid),
    .cm_rsp_valid(cm_rsp_valid),
    .lk_valid(lk_valid),
    .ms_free_valid(ms_free_valid),
    .ms_part_avail(ms_part_avail),
    .rcl_room(rcl_room),
    .rcl_room_gated(u_commit.tp_rcl_room),
    .rcl_wake_s4(u_commit.tp_rcl_wake_s4),
    .rcl_push(rcl_push),
    .ma_valid(ma_valid),
    .ma_new(ma_new),
    .ma_part(ma_part),
    .wb_free_valid(wb_free_valid),
    .wb_part_avail(wb_part_avail),
    .wa_valid(wa_valid),
    .wa_part(wa_part),
    .wa_direct(wa_direct),
    .wb_host_avail(wb_host_avail),
    .wb_mnt_avail(wb_mnt_avail),
    .wb_rsv_mnt(wb_rsv_mnt),
    .rv_host_hold(rv_host_hold),
    .rv_host_end(rv_host_end),
    .rv_mnt_hold(rv_mnt_hold),
    .rv_mnt_end(rv_mnt_end),
    .dop_valid(dop_valid),
    .dop_kind(dop_kind),
    .dop_set(dop_set),
    .dop_way(dop_way),
    .dop_half(dop_half),
    .dop_mask(dop_mask),
    .dop_vic_valid(dop_vic_valid),
    .dop_vic_sectors(dop_vic_sectors),
    .dop_vic_grant(dop_vic_idx[VIC_ID_W-1]),
    .ma_rd_valid(ma_rd_valid),
    .tp_commit_s4(tp_commit_s4),
    .da_bank_ready(da_bank_ready),
    .cs_valid(cs_valid),
    .cs_sb_valid(cs_sb_valid),
    .cs_sb_reason(cs_sb_reason),
    .cs_opc(cs_opc),
    .tp_alloc_s3(tp_alloc_s3),
    .tp_valid_s3(tp_valid_s3),
    .tp_vic_way_s3(tp_vic_way_s3),
    .tp_eligible_s3(tp_eligible_s3),
    .tp_way_lock_s3(tp_way_lock_s3),
    .tp_excl_eff_s3(tp_excl_eff_s3),
    .tp_tag_we_s4(tp_tag_we_s4),
    .tp_walk_busy_q(tp_walk_busy_q),
    .tp_mask_we(tp_mask_we),
    .tp_wr_set_next(tp_wr_set_next),
    .tp_mask_wdata(tp_mask_wdata),
    .tp_mask_rdata(tp_mask_rdata),
    .tp_has_way_s4(tp_has_way_s4),
    .tp_set_s4(tp_set_s4),
    .tp_way_s4(tp_way_s4)
);
