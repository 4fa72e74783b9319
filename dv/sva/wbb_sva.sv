// Checker bound into dsy_wbb
module dsy_wbb_sva #(
    parameter int ENTRIES = 16,
    parameter int ENTRY_W = 4,
    parameter int SLOTS = 32,
    parameter int SLOT_W = 5,
    parameter int PARTS = 8,
    parameter int PART_W = 3,
    parameter int LINE_W = 41,
    parameter int ID_W = 8,
    parameter int QUOTA_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic wb_free_valid,
    input logic [ENTRY_W-1:0] wb_free_idx,
    input logic [PARTS-1:0] wb_part_avail,
    input logic wb_host_avail,
    input logic wb_host_next,
    input logic [PARTS-1:0] wb_mnt_avail,
    input logic [PARTS*QUOTA_W-1:0] cfg_wb_quota,
    input logic rv_host_hold,
    input logic rv_host_end,
    input logic rv_mnt_hold,
    input logic [PART_W-1:0] rv_mnt_part,
    input logic rv_mnt_end,
    input logic rsv_host,
    input logic rsv_mnt,
    input logic [PART_W-1:0] rsv_mnt_part,
    input logic [$clog2(ENTRIES+1)-1:0] ent_cnt,
    input logic [$clog2(SLOTS+1)-1:0] slot_cnt,
    input logic wa_valid,
    input logic wa_direct,
    input logic [ENTRY_W-1:0] wa_idx,
    input logic [PART_W-1:0] wa_part,
    input logic [3:0] wa_sectors,
    input logic [127:0] wa_strb,
    input logic vd_valid,
    input logic [ENTRY_W-1:0] vd_idx,
    input logic wr_valid,
    input logic wr_ready,
    input logic [ENTRY_W-1:0] wr_idx,
    input logic [ID_W-1:0] wr_id,
    input logic [LINE_W-1:0] wr_line,
    input logic [1:0] wr_halves,
    input logic [PART_W-1:0] wr_part,
    input logic wd_rd_valid,
    input logic [ENTRY_W-1:0] wd_rd_idx,
    input logic wd_done_valid,
    input logic [ENTRY_W-1:0] wd_done_idx,
    input logic b_valid,
    input logic [ID_W-1:0] b_id,
    input logic ev_wb_done_valid,
    input logic err_valid,
    input logic [ENTRIES-1:0] ent_valid,
    input logic [ENTRIES-1:0] ent_offered,
    input logic [SLOTS-1:0] slot_valid,
    input logic [ENTRIES-1:0] ent_host,
    input logic [1:0] host_busy,
    input logic host_free_idx
);

  logic [127:0] wa_dirty_bytes;
  assign wa_dirty_bytes = wa_strb & {{32{wa_sectors[3]}}, {32{wa_sectors[2]}},
                                     {32{wa_sectors[1]}}, {32{wa_sectors[0]}}};

  // The early room of the reserving half comes true in the next cycle, unless a quota was
  // written or the half's reservation ends now
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_host_next && $stable(cfg_wb_quota) && !rv_host_end |=> wb_host_avail)
  else $error("wbb: early room of the reserving half did not come");

  // Allocation takes the offered entry of a partition with room for its user
  assert property (@(posedge clk) disable iff (!rst_n)
      wa_valid |-> wb_free_valid && (wa_idx == wb_free_idx) &&
      (wb_part_avail[wa_part] || (wa_direct && wb_host_avail) || (rsv_mnt && wb_mnt_avail[wa_part])))
  else $error("wbb: allocation without a free entry or partition room");
  assert property (@(posedge clk) disable iff (!rst_n) wa_valid |-> (wa_dirty_bytes != '0))
  else $error("wbb: allocation with no dirty byte");
  assert property (@(posedge clk) disable iff (!rst_n) wb_free_valid |-> !ent_valid[wb_free_idx])
  else $error("wbb: offered entry is in use");
  assert property (@(posedge clk) disable iff (!rst_n) (wb_part_avail != '0) |-> wb_free_valid)
  else $error("wbb: partition room without a free entry");

  // Victim data only for entries still filling
  assert property (@(posedge clk) disable iff (!rst_n)
      vd_valid |-> ent_valid[vd_idx] && !ent_offered[vd_idx] && !ent_host[vd_idx])
  else $error("wbb: victim data for an entry that is not filling");

  // Host halves take a free host slot under partition 0's room, and the slots in use
  // match the host entries
  assert property (@(posedge clk) disable iff (!rst_n)
      wa_valid && wa_direct |-> wb_host_avail && !host_busy[host_free_idx])
  else $error("wbb: host half without a free host slot");
  assert property (@(posedge clk) disable iff (!rst_n) wb_host_avail |-> !(&host_busy))
  else $error("wbb: host room without a free host slot");
  assert property (@(posedge clk) disable iff (!rst_n)
      $countones(host_busy) == $countones(ent_host & ent_valid))
  else $error("wbb: host slots and host entries disagree");

  // Reservations. A holder always sees at least the room that users without one see, is
  // sent back for an entry only while it has none, and once it has room keeps it until its
  // next record, whatever other users take. A quota write can take the room away.
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_part_avail[0] && !(&host_busy) |-> wb_host_avail)
  else $error("wbb: a half sees less room than users without a reservation");
  assert property (@(posedge clk) disable iff (!rst_n) (wb_part_avail & ~wb_mnt_avail) == '0)
  else $error("wbb: the reserving step sees less room than users without a reservation");
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({rv_host_hold, rv_host_end, rv_mnt_hold, rv_mnt_end}))
  else $error("wbb: two reservation records in one cycle");
  assert property (@(posedge clk) disable iff (!rst_n) rv_host_hold |-> !wb_host_avail)
  else $error("wbb: half sent back for an entry with room kept for it");
  assert property (@(posedge clk) disable iff (!rst_n)
      rv_mnt_hold && rsv_mnt |-> !wb_mnt_avail[rv_mnt_part])
  else $error("wbb: reserving step sent back for an entry with room kept for it");
  assert property (@(posedge clk) disable iff (!rst_n)
      rv_mnt_hold && !rsv_mnt |-> !wb_part_avail[rv_mnt_part])
  else $error("wbb: step sent back for an entry that was free");
  assert property (@(posedge clk) disable iff (!rst_n)
      rsv_host && wb_host_avail && !rv_host_end && $stable(cfg_wb_quota) |=> wb_host_avail)
  else $error("wbb: entry kept for a half was taken");
  assert property (@(posedge clk) disable iff (!rst_n)
      rsv_mnt && wb_mnt_avail[rsv_mnt_part] && !rv_mnt_end && !rv_mnt_hold && $stable(
      cfg_wb_quota
  ) |=> wb_mnt_avail[rsv_mnt_part])
  else $error("wbb: entry kept for a step was taken");
  assert property (@(posedge clk) disable iff (!rst_n)
      (ent_cnt == $countones(ent_valid)) && (slot_cnt == $countones(slot_valid)))
  else $error("wbb: busy counts disagree with the entries and slots in use");

  // Write offer handshake
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid && !wr_ready |=> wr_valid && $stable(
      {wr_idx, wr_id, wr_line, wr_halves, wr_part}
  ))
  else $error("wbb: write offer dropped or changed before it was taken");
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> (wr_halves != 2'b00))
  else $error("wbb: write offer with no beat");
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid |-> ent_valid[wr_idx] && ent_offered[wr_idx] && slot_valid[wr_id[SLOT_W-1:0]])
  else $error("wbb: write offer of an entry or slot that is not in use");

  // W data reads and completion of offered entries only
  assert property (@(posedge clk) disable iff (!rst_n)
      wd_rd_valid |-> ent_valid[wd_rd_idx] && ent_offered[wd_rd_idx])
  else $error("wbb: W data read of an entry that was not offered");
  assert property (@(posedge clk) disable iff (!rst_n)
      wd_done_valid |-> ent_valid[wd_done_idx] && ent_offered[wd_done_idx])
  else $error("wbb: completion of an entry that was not offered");

  // Write responses and events
  assert property (@(posedge clk) disable iff (!rst_n)
      b_valid |-> slot_valid[b_id[SLOT_W-1:0]] && (b_id >> SLOT_W) == '0)
  else $error("wbb: B for a slot that is not in flight");
  assert property (@(posedge clk) disable iff (!rst_n) ev_wb_done_valid |-> $past(b_valid))
  else $error("wbb: done event without a B");
  assert property (@(posedge clk) disable iff (!rst_n) err_valid |-> $past(b_valid))
  else $error("wbb: error event without a B");

  // Same-line writes never overtake: a write is taken only once every earlier write of its
  // line has its B
  logic [SLOTS-1:0] written;
  logic [LINE_W-1:0] written_line[SLOTS];
  logic line_busy;

  always_comb begin
    line_busy = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if (written[s] && (written_line[s] == wr_line)) line_busy = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written <= '0;
    end else begin
      if (b_valid) written[b_id[SLOT_W-1:0]] <= 1'b0;
      if (wr_valid && wr_ready) begin
        written[wr_id[SLOT_W-1:0]] <= 1'b1;
        written_line[wr_id[SLOT_W-1:0]] <= wr_line;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) wr_valid && wr_ready |-> !line_busy)
  else $error("wbb: write of a line whose earlier write has no B");
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid && wr_ready |-> !written[wr_id[SLOT_W-1:0]])
  else $error("wbb: AWID reused before its B");

endmodule

bind dsy_wbb dsy_wbb_sva #(
    .ENTRIES(WBB_ENTRIES),
    .ENTRY_W(WBB_W),
    .SLOTS(WBB_IFT_ENTRIES),
    .SLOT_W(WBB_IFT_W),
    .PARTS(MAX_PARTS),
    .PART_W(PART_W),
    .LINE_W(LINE_W),
    .ID_W(MEM_ID_W),
    .QUOTA_W(QUOTA_W)
) u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .wb_free_valid(wb_free_valid),
    .wb_free_idx(wb_free_idx),
    .wb_part_avail(wb_part_avail),
    .wb_host_avail(wb_host_avail),
    .wb_host_next(wb_host_next_q),
    .wb_mnt_avail(wb_mnt_avail),
    .cfg_wb_quota(cfg_wb_quota),
    .rv_host_hold(rv_host_hold),
    .rv_host_end(rv_host_end),
    .rv_mnt_hold(rv_mnt_hold),
    .rv_mnt_part(rv_mnt_part),
    .rv_mnt_end(rv_mnt_end),
    .rsv_host(rsv_host_q),
    .rsv_mnt(rsv_mnt_q),
    .rsv_mnt_part(rsv_mnt_part_q),
    .ent_cnt(ent_cnt_q),
    .slot_cnt(slot_cnt_q),
    .wa_valid(wa_valid),
    .wa_direct(wa_direct),
    .wa_idx(wa_idx),
    .wa_part(wa_part),
    .wa_sectors(wa_sectors),
    .wa_strb(wa_strb),
    .vd_valid(vd_valid),
    .vd_idx(vd_idx),
    .wr_valid(wr_valid),
    .wr_ready(wr_ready),
    .wr_idx(wr_idx),
    .wr_id(wr_id),
    .wr_line(wr_line),
    .wr_halves(wr_halves),
    .wr_part(wr_part),
    .wd_rd_valid(wd_rd_valid),
    .wd_rd_idx(wd_rd_idx),
    .wd_done_valid(wd_done_valid),
    .wd_done_idx(wd_done_idx),
    .b_valid(b_valid),
    .b_id(b_id),
    .ev_wb_done_valid(ev_wb_done_valid),
    .err_valid(err_valid),
    .ent_valid(ent_valid_q),
    .ent_offered(ent_offered_q),
    .slot_valid(slot_valid_q),
    .ent_host(ent_host_q),
    .host_busy(host_busy_q),
    .host_free_idx(host_free_idx_q)
);
