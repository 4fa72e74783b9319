// Write-back buffer. A dirty victim takes a data entry for its bytes and an in-flight
// table slot for its line, and the slot number is the write's AWID. The data entry frees
// once the scheduler has read its last W beat, and the slot stays until the B, so the
// lookup is one CAM over the table. Writes of one line are chained through a tail flag,
// and a write is offered only after the B of the one before it. A host half written
// straight to memory brings its data with the allocation, so it keeps them in one of two
// host slots of its own instead of waiting for victim reads. A write-back channel half and
// one maintenance step sent back for want of an entry reserve the next one, so the room
// each user sees counts the reservations ahead of it.
module dsy_wbb (
    clk,
    rst_n,
    cfg_wb_quota,
    lk_valid,
    lk_line,
    lk_wb_hit,
    wb_free_valid,
    wb_free_idx,
    wb_part_avail,
    wb_part_zero,
    wb_host_avail,
    wb_host_next,
    wb_mnt_avail,
    wb_rsv_mnt,
    wb_rsv_room,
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
    vd_valid,
    vd_idx,
    vd_sector,
    vd_data,
    vd_poison,
    wr_valid,
    wr_ready,
    wr_idx,
    wr_id,
    wr_line,
    wr_halves,
    wr_part,
    wd_rd_valid,
    wd_rd_idx,
    wd_rd_half,
    wd_data,
    wd_strb,
    wd_poison,
    wd_done_valid,
    wd_done_idx,
    b_valid,
    b_id,
    b_err,
    b_next_valid,
    b_next_id,
    ev_wb_done_valid,
    ev_wb_done_line,
    slot_busy,
    slot_next,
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
  input [MAX_PARTS*QUOTA_W-1:0] cfg_wb_quota;

  // Lookup
  input lk_valid;
  input [LINE_W-1:0] lk_line;
  output lk_wb_hit;

  // Allocate
  output wb_free_valid;
  output [WBB_W-1:0] wb_free_idx;
  output [MAX_PARTS-1:0] wb_part_avail;
  output [MAX_PARTS-1:0] wb_part_zero;
  output wb_host_avail;
  output wb_host_next;
  output [MAX_PARTS-1:0] wb_mnt_avail;
  output wb_rsv_mnt;
  output wb_rsv_room;

  // Reservations
  input rv_host_hold;
  input rv_host_end;
  input rv_mnt_hold;
  input [PART_W-1:0] rv_mnt_part;
  input rv_mnt_end;

  // Allocation request
  input wa_valid;
  input [WBB_W-1:0] wa_idx;
  input [LINE_W-1:0] wa_line;
  input [PART_W-1:0] wa_part;
  input [4-1:0] wa_sectors;
  input [128-1:0] wa_strb;
  input wa_direct;
  input [HALF_W-1:0] wa_data;
  input [POISON_W-1:0] wa_poison;

  // Victim data
  input vd_valid;
  input [WBB_W-1:0] vd_idx;
  input [2-1:0] vd_sector;
  input [SECTOR_W-1:0] vd_data;
  input [4-1:0] vd_poison;

  // Write commands to the memory scheduler
  output wr_valid;
  input wr_ready;
  output [WBB_W-1:0] wr_idx;
  output [MEM_ID_W-1:0] wr_id;
  output [LINE_W-1:0] wr_line;
  output [2-1:0] wr_halves;
  output [PART_W-1:0] wr_part;
  input wd_rd_valid;
  input [WBB_W-1:0] wd_rd_idx;
  input wd_rd_half;
  output [MEM_DATA_W-1:0] wd_data;
  output [64-1:0] wd_strb;
  output [POISON_W-1:0] wd_poison;
  input wd_done_valid;
  input [WBB_W-1:0] wd_done_idx;

  // Write responses
  input b_valid;
  // AWIDs are table slots, so only the low bits of a B's ID carry information
  /* verilator lint_off UNUSEDSIGNAL */
  input [MEM_ID_W-1:0] b_id;
  /* verilator lint_on UNUSEDSIGNAL */
  input b_err;
  // B handshake at the memory port, which the scheduler passes on in the next cycle
  input b_next_valid;
  // Only the table slot bits of the ID are looked at
  /* verilator lint_off UNUSEDSIGNAL */
  input [MEM_ID_W-1:0] b_next_id;
  /* verilator lint_on UNUSEDSIGNAL */
  output ev_wb_done_valid;
  output [LINE_W-1:0] ev_wb_done_line;

  // Table slots awaiting a B, and the slot the next allocation takes
  output [WBB_IFT_ENTRIES-1:0] slot_busy;
  output [WBB_IFT_W-1:0] slot_next;

  // Memory write error event
  output err_valid;
  output [ADDR_W-1:0] err_addr;


  localparam SECTOR_MASK_W = SECTOR_BYTES;
  localparam WORDS_PER_SECTOR = 4;


  // Lowest set bit, chosen by a tree of two-way picks to keep the depth logarithmic
  function [WBB_IFT_W-1:0] first_set;
    input [WBB_IFT_ENTRIES-1:0] bits;
    reg [WBB_IFT_ENTRIES-1:0] any;
    reg [WBB_IFT_ENTRIES*WBB_IFT_W-1:0] idx;
    integer level;
    integer n;
    begin
      any = bits;
      idx = {(WBB_IFT_ENTRIES * WBB_IFT_W) {1'b0}};
      for (level = 0; level < WBB_IFT_W; level = level + 1) begin
        for (n = 0; n < (WBB_IFT_ENTRIES >> (level + 1)); n = n + 1) begin
          idx[n*WBB_IFT_W+:WBB_IFT_W] = any[2*n] ? idx[2*n*WBB_IFT_W+:WBB_IFT_W]
              : (idx[(2*n+1)*WBB_IFT_W+:WBB_IFT_W] | ({{(WBB_IFT_W - 1) {1'b0}}, 1'b1} << level));
          any[n] = any[2*n] | any[2*n+1];
        end
      end
      first_set = idx[WBB_IFT_W-1:0];
    end
  endfunction

  // Data entries
  reg [WBB_ENTRIES-1:0] ent_valid_q;
  reg [WBB_ENTRIES-1:0] ent_offered_q;
  reg [WBB_ENTRIES-1:0] ent_dep_valid_q;
  reg [3:0] ent_need_q[0:WBB_ENTRIES-1];
  reg [WBB_IFT_W-1:0] ent_slot_q[0:WBB_ENTRIES-1];
  reg [WBB_IFT_W-1:0] ent_dep_slot_q[0:WBB_ENTRIES-1];
  reg [1:0] ent_halves_q[0:WBB_ENTRIES-1];
  reg [PART_W-1:0] ent_part_q[0:WBB_ENTRIES-1];
  reg [WBB_ENTRIES-1:0] ent_host_q;
  reg [WBB_HOST_W-1:0] ent_host_slot_q[0:WBB_ENTRIES-1];

  // Host slots
  reg [WBB_HOST_SLOTS-1:0] host_busy_q;
  reg [WBB_HOST_W-1:0] host_free_idx_q;
  reg wb_host_avail_q;
  reg wb_host_next_q;

  // In-flight table
  reg [WBB_IFT_ENTRIES-1:0] slot_valid_q;
  reg [WBB_IFT_ENTRIES-1:0] slot_tail_q;
  reg [LINE_W-1:0] slot_line_q[0:WBB_IFT_ENTRIES-1];
  reg [PART_W-1:0] slot_part_q[0:WBB_IFT_ENTRIES-1];

  // Allocation state
  reg wb_free_valid_q;
  reg [WBB_W-1:0] wb_free_idx_q;
  reg [WBB_IFT_W-1:0] slot_free_idx_q;
  reg [MAX_PARTS-1:0] wb_part_avail_q;
  reg [MAX_PARTS-1:0] wb_part_zero_q;
  reg [WBB_CNT_W-1:0] data_occ_q[0:MAX_PARTS-1];
  reg [WBB_IFT_W:0] slot_occ_q[0:MAX_PARTS-1];
  reg [WBB_CNT_W-1:0] ent_cnt_q;
  reg [WBB_IFT_W:0] slot_cnt_q;
  reg [MAX_PARTS-1:0] wb_mnt_avail_q;

  // Reservations
  reg rsv_host_q;
  reg rsv_mnt_q;
  reg [PART_W-1:0] rsv_mnt_part_q;
  reg rsv_host_first_q;

  // Write offer, W data and events
  reg wr_valid_q;
  reg [WBB_W-1:0] wr_ent_q;
  reg [WBB_W-1:0] rr_q;
  reg wd_half_q;
  reg wd_host_q;
  reg lk_wb_hit_q;
  reg ev_valid_q;
  reg [LINE_W-1:0] b_line_q;
  reg err_valid_q;

  // Write response slot
  wire [WBB_IFT_W-1:0] b_slot = b_id[WBB_IFT_W-1:0];
  wire [WBB_IFT_ENTRIES-1:0] b_free_vec = {{(WBB_IFT_ENTRIES - 1) {1'b0}}, b_valid} << b_slot;

  // Lookup and allocation CAMs
  reg [WBB_IFT_ENTRIES-1:0] lk_match;
  reg [WBB_IFT_ENTRIES-1:0] pred_match;
  reg [WBB_IFT_W-1:0] pred_slot;

  always @(*) begin : b_cam
    integer i;

    pred_slot = {WBB_IFT_W{1'b0}};
    for (i = 0; i < WBB_IFT_ENTRIES; i = i + 1) begin
      lk_match[i] = slot_valid_q[i] & ~b_free_vec[i] & (slot_line_q[i] == lk_line);
      pred_match[i] = slot_valid_q[i] & slot_tail_q[i] & (slot_line_q[i] == wa_line);
      pred_slot = pred_slot | ({WBB_IFT_W{pred_match[i]}} & i[WBB_IFT_W-1:0]);
    end
  end

  wire pred_hit = wa_valid & (|pred_match);
  wire wa_lk_same = wa_valid & (wa_line == lk_line);

  // A B that retires the youngest write of its line ends the line's wait, unless a new
  // write of the line takes over the tail in the same cycle.
  wire b_last_of_line = b_valid & slot_tail_q[b_slot] & ~(pred_hit & (pred_slot == b_slot));

  // Dirty bytes and beats of the new entry
  wire [LINE_BYTES-1:0] wa_strb_dirty = wa_strb & {
    {SECTOR_MASK_W{wa_sectors[3]}},
    {SECTOR_MASK_W{wa_sectors[2]}},
    {SECTOR_MASK_W{wa_sectors[1]}},
    {SECTOR_MASK_W{wa_sectors[0]}}
  };
  wire wa_low_any = |wa_strb_dirty[HALF_BYTES-1:0];
  wire wa_high_any = |wa_strb_dirty[LINE_BYTES-1:HALF_BYTES];

  // An entry with no strobe at all still sends one empty beat so that its slot gets a B.
  wire [1:0] wa_halves = {wa_high_any, wa_low_any | ~wa_high_any};

  // Entries ready to offer
  reg [WBB_ENTRIES-1:0] ent_ready;

  always @(*) begin : b_ready
    integer i;

    for (i = 0; i < WBB_ENTRIES; i = i + 1) begin
      ent_ready[i] = ent_valid_q[i] & ~ent_offered_q[i] & ~ent_dep_valid_q[i] & (ent_need_q[i] == 4'd0);
    end
  end

  // Round-robin pick
  wire pick_any = |ent_ready;
  wire wr_load = ~wr_valid_q | wr_ready;

  wire [WBB_ENTRIES-1:0] ready_from_rr = ent_ready & ({WBB_ENTRIES{1'b1}} << rr_q);

  // Entry picks use the table-width tree, so their top bit is always zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WBB_IFT_W-1:0] pick_wrapped = first_set(
      {{(WBB_IFT_ENTRIES - WBB_ENTRIES) {1'b0}}, ent_ready}
  );
  wire [WBB_IFT_W-1:0] pick_from_rr = first_set(
      {{(WBB_IFT_ENTRIES - WBB_ENTRIES) {1'b0}}, ready_from_rr}
  );
  /* verilator lint_on UNUSEDSIGNAL */

  wire [WBB_W-1:0] pick_idx = (|ready_from_rr) ? pick_from_rr[WBB_W-1:0] : pick_wrapped[WBB_W-1:0];

  // Next occupancy. Every result is worked out both with and without this cycle's
  // allocation, because wa_valid comes late from the commit stage and should only select.
  wire [WBB_ENTRIES-1:0] done_vec = {{(WBB_ENTRIES - 1) {1'b0}}, wd_done_valid} << wd_done_idx;
  wire [WBB_ENTRIES-1:0] ent_take_vec = {{(WBB_ENTRIES - 1) {1'b0}}, 1'b1} << wb_free_idx_q;
  wire [WBB_IFT_ENTRIES-1:0] slot_take_vec = {{(WBB_IFT_ENTRIES - 1) {1'b0}}, 1'b1} << slot_free_idx_q;
  wire [WBB_ENTRIES-1:0] ent_busy_keep = ent_valid_q & ~done_vec;
  wire [WBB_ENTRIES-1:0] ent_busy_take = ent_busy_keep | ent_take_vec;
  wire [WBB_IFT_ENTRIES-1:0] slot_busy_keep = slot_valid_q & ~b_free_vec;
  wire [WBB_IFT_ENTRIES-1:0] slot_busy_take = slot_busy_keep | slot_take_vec;
  wire free_keep = ~(&ent_busy_keep) & ~(&slot_busy_keep);
  wire free_take = ~(&ent_busy_take) & ~(&slot_busy_take);
  wire [PART_W-1:0] done_part = ent_part_q[wd_done_idx];
  wire [PART_W-1:0] b_part = slot_part_q[b_slot];

  // First free entry and slot; the entry picks have the same unused top bit as above
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WBB_IFT_W-1:0] ent_first_keep = first_set(
      {{(WBB_IFT_ENTRIES - WBB_ENTRIES) {1'b0}}, ~ent_busy_keep}
  );
  wire [WBB_IFT_W-1:0] ent_first_take = first_set(
      {{(WBB_IFT_ENTRIES - WBB_ENTRIES) {1'b0}}, ~ent_busy_take}
  );
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WBB_IFT_W-1:0] slot_first_keep = first_set(~slot_busy_keep);
  wire [WBB_IFT_W-1:0] slot_first_take = first_set(~slot_busy_take);

  // Host slots free with the W data of their entry
  wire wa_host = wa_valid & wa_direct;
  wire host_done = wd_done_valid & ent_host_q[wd_done_idx];
  wire [WBB_HOST_SLOTS-1:0] host_done_vec = {{(WBB_HOST_SLOTS - 1) {1'b0}}, host_done} <<
      ent_host_slot_q[wd_done_idx];
  wire [WBB_HOST_SLOTS-1:0] host_take_vec = {{(WBB_HOST_SLOTS - 1) {1'b0}}, 1'b1} << host_free_idx_q;
  wire [WBB_HOST_SLOTS-1:0] host_busy_keep = host_busy_q & ~host_done_vec;
  wire [WBB_HOST_SLOTS-1:0] host_busy_take = host_busy_keep | host_take_vec;
  wire host_free_keep = ~(&host_busy_keep);
  wire host_free_take = ~(&host_busy_take);
  reg [WBB_HOST_W-1:0] host_first_keep;
  reg [WBB_HOST_W-1:0] host_first_take;

  always @(*) begin : b_host_first
    integer i;

    host_first_keep = {WBB_HOST_W{1'b0}};
    host_first_take = {WBB_HOST_W{1'b0}};
    for (i = WBB_HOST_SLOTS - 1; i >= 0; i = i - 1) begin
      if (!host_busy_keep[i]) begin
        host_first_keep = i[WBB_HOST_W-1:0];
      end
      if (!host_busy_take[i]) begin
        host_first_take = i[WBB_HOST_W-1:0];
      end
    end
  end

  // Room for one to four more writes (ROOM_LEVELS), in each partition's quota and in the
  // whole buffer. A partition may hold its quota in data entries and twice that in table
  // slots, so a partition whose B responses are slow cannot fill the table for the others.
  localparam ROOM_LEVELS = 4;
  localparam [WBB_CNT_W-1:0] ENT_TOP = WBB_ENTRIES;
  localparam [WBB_IFT_W:0] SLOT_TOP = WBB_IFT_ENTRIES;

  reg [WBB_CNT_W-1:0] data_base;
  reg [WBB_IFT_W:0] slot_base;
  reg [QUOTA_W:0] quota;
  reg [WBB_CNT_W-1:0] data_occ_d[0:MAX_PARTS-1];
  reg [WBB_IFT_W:0] slot_occ_d[0:MAX_PARTS-1];
  reg [ROOM_LEVELS-1:0] part_room[0:MAX_PARTS-1];
  reg [ROOM_LEVELS-1:0] glob_room;

  wire [WBB_CNT_W-1:0] ent_cnt_base = ent_cnt_q - {{(WBB_CNT_W - 1) {1'b0}}, wd_done_valid};
  wire [WBB_IFT_W:0] slot_cnt_base = slot_cnt_q - {{WBB_IFT_W{1'b0}}, b_valid};

  always @(*) begin : b_quota
    integer p;
    integer j;

    for (j = 0; j < ROOM_LEVELS; j = j + 1) begin
      glob_room[j] = (ent_cnt_base + j[WBB_CNT_W-1:0] < ENT_TOP) &
          (slot_cnt_base + j[WBB_IFT_W:0] < SLOT_TOP);
    end
    for (p = 0; p < MAX_PARTS; p = p + 1) begin
      data_base = data_occ_q[p]
        - {{(WBB_CNT_W - 1) {1'b0}}, wd_done_valid && (done_part == p[PART_W-1:0])};
      slot_base = slot_occ_q[p] - {{WBB_IFT_W{1'b0}}, b_valid && (b_part == p[PART_W-1:0])};
      quota = {1'b0, cfg_wb_quota[p*QUOTA_W+:QUOTA_W]};
      for (j = 0; j < ROOM_LEVELS; j = j + 1) begin
        part_room[p][j] = (p < NUM_PARTS)
          & ({{(QUOTA_W + 1 - WBB_CNT_W) {1'b0}}, data_base + j[WBB_CNT_W-1:0]} < quota)
          & ({{(QUOTA_W - WBB_IFT_W) {1'b0}}, slot_base + j[WBB_IFT_W:0]} <
             {quota[QUOTA_W-1:0], 1'b0});
      end
      data_occ_d[p] = data_base + {{(WBB_CNT_W - 1) {1'b0}}, wa_valid && (wa_part == p[PART_W-1:0])};
      slot_occ_d[p] = slot_base + {{WBB_IFT_W{1'b0}}, wa_valid && (wa_part == p[PART_W-1:0])};
    end
  end

  // Reservations after this cycle's records. A half and a step never start one in the
  // same cycle, because each comes from its own commit record.
  wire rsv_host_d = rv_host_hold | (rsv_host_q & ~rv_host_end);
  wire rsv_mnt_d = rv_mnt_hold | (rsv_mnt_q & ~rv_mnt_end);
  wire [PART_W-1:0] rsv_mnt_part_d = rv_mnt_hold ? rv_mnt_part : rsv_mnt_part_q;
  // A step's reservation that moves to another partition queues behind a half's again
  wire rsv_mnt_new = rv_mnt_hold & (~rsv_mnt_q | (rv_mnt_part != rsv_mnt_part_q));
  wire rsv_host_first_d = (rv_host_hold & ~rsv_host_q) ? 1'b0 :
      (rsv_mnt_new ? rsv_host_q : rsv_host_first_q);

  // Reservations ahead of each kind of user
  wire host_ahead = rsv_host_d & rsv_host_first_d;
  wire mnt_ahead = rsv_mnt_d & ~host_ahead;
  wire [1:0] glob_extra = {1'b0, rsv_host_d} + {1'b0, rsv_mnt_d};

  // Room for the next cycle, with this cycle's allocation taken out
  reg [MAX_PARTS-1:0] part_avail_d;
  reg [MAX_PARTS-1:0] mnt_avail_d;
  reg [ROOM_LEVELS-1:0] glob_left;
  reg [ROOM_LEVELS-1:0] part_left;
  reg [1:0] part_extra;

  always @(*) begin : b_room
    integer p;

    glob_left = wa_valid ? {1'b0, glob_room[ROOM_LEVELS-1:1]} : glob_room;
    for (p = 0; p < MAX_PARTS; p = p + 1) begin
      part_left = (wa_valid && (wa_part == p[PART_W-1:0])) ?
          {1'b0, part_room[p][ROOM_LEVELS-1:1]} : part_room[p];
      part_extra = {1'b0, rsv_host_d && (p == 0)} +
          {1'b0, rsv_mnt_d && (rsv_mnt_part_d == p[PART_W-1:0])};
      part_avail_d[p] = part_left[part_extra] & glob_left[glob_extra];
      mnt_avail_d[p] = part_left[{1'b0, host_ahead&&(p==0)}] & glob_left[{1'b0, host_ahead}];
    end
  end

  wire host_left = wa_host ? host_free_take : host_free_keep;
  wire [ROOM_LEVELS-1:0] part0_left = (wa_valid && (wa_part == {PART_W{1'b0}})) ?
      {1'b0, part_room[0][ROOM_LEVELS-1:1]} : part_room[0];
  wire host_avail_d = host_left &
      part0_left[{1'b0, mnt_ahead && (rsv_mnt_part_d == {PART_W{1'b0}})}] &
      glob_left[{1'b0, mnt_ahead}];

  // Room for the reserving half one cycle ahead of wb_host_avail. The scheduler frees an
  // entry in the cycle after it reads the entry's last W beat, and a table slot in the cycle
  // after the B handshake, so next cycle's frees are known now. An allocation in the next
  // cycle cannot take the half's room, because other users count its reservation, so the
  // flag is raised only while no step holds a reservation that could be ahead of the half.
  wire next_done = wd_rd_valid & (wd_rd_half | (ent_halves_q[wd_rd_idx] != 2'b11));
  wire next_done0 = next_done & (ent_part_q[wd_rd_idx] == {PART_W{1'b0}});
  wire [WBB_IFT_W-1:0] next_b_slot = b_next_id[WBB_IFT_W-1:0];
  wire next_b0 = b_next_valid & (slot_part_q[next_b_slot] == {PART_W{1'b0}});
  wire [WBB_HOST_SLOTS-1:0] next_host_done = {{(WBB_HOST_SLOTS - 1) {1'b0}},
      next_done & ent_host_q[wd_rd_idx]} << ent_host_slot_q[wd_rd_idx];

  wire [WBB_CNT_W-1:0] next_data0 = data_occ_q[0]
      - {{(WBB_CNT_W - 1) {1'b0}}, wd_done_valid && (done_part == {PART_W{1'b0}})}
      - {{(WBB_CNT_W - 1) {1'b0}}, next_done0};
  wire [WBB_IFT_W:0] next_slot0 = slot_occ_q[0]
      - {{WBB_IFT_W{1'b0}}, b_valid && (b_part == {PART_W{1'b0}})}
      - {{WBB_IFT_W{1'b0}}, next_b0};
  wire [WBB_CNT_W-1:0] next_ent = ent_cnt_base - {{(WBB_CNT_W - 1) {1'b0}}, next_done};
  wire [WBB_IFT_W:0] next_slot = slot_cnt_base - {{WBB_IFT_W{1'b0}}, b_next_valid};
  wire [QUOTA_W:0] quota0 = {1'b0, cfg_wb_quota[QUOTA_W-1:0]};

  // Levels 0 and 1, the second for an allocation in this cycle
  reg [1:0] next_part0_room;
  reg [1:0] next_glob_room;

  always @(*) begin : b_next_room
    integer j;

    for (j = 0; j < 2; j = j + 1) begin
      next_part0_room[j] =
          ({{(QUOTA_W + 1 - WBB_CNT_W) {1'b0}}, next_data0 + j[WBB_CNT_W-1:0]} < quota0) &
          ({{(QUOTA_W - WBB_IFT_W) {1'b0}}, next_slot0 + j[WBB_IFT_W:0]} <
           {quota0[QUOTA_W-1:0], 1'b0});
      next_glob_room[j] = (next_ent + j[WBB_CNT_W-1:0] < ENT_TOP) &
          (next_slot + j[WBB_IFT_W:0] < SLOT_TOP);
    end
  end

  wire next_part0 = (wa_valid && (wa_part == {PART_W{1'b0}})) ?
      next_part0_room[1] : next_part0_room[0];
  wire next_glob = wa_valid ? next_glob_room[1] : next_glob_room[0];
  wire next_host = ~(&((wa_host ? host_busy_take : host_busy_keep) & ~next_host_done));
  wire host_next_d = rsv_host_d & ~rsv_mnt_d & next_host & next_part0 & next_glob;

  // Partitions without a quota, whose maintenance write-backs partition 0 takes
  reg [MAX_PARTS-1:0] part_zero;

  always @(*) begin : b_zero
    integer p;

    for (p = 0; p < MAX_PARTS; p = p + 1) begin
      part_zero[p] = cfg_wb_quota[p*QUOTA_W+:QUOTA_W] == {QUOTA_W{1'b0}};
    end
  end

  wire [WBB_ENTRIES-1:0] ent_valid_d = wa_valid ? ent_busy_take : ent_busy_keep;
  wire [WBB_IFT_ENTRIES-1:0] slot_valid_d = wa_valid ? slot_busy_take : slot_busy_keep;

  // Control state
  always @(posedge clk or negedge rst_n) begin : b_control
    integer i;
    integer p;

    if (!rst_n) begin
      ent_valid_q <= {WBB_ENTRIES{1'b0}};
      ent_offered_q <= {WBB_ENTRIES{1'b0}};
      ent_dep_valid_q <= {WBB_ENTRIES{1'b0}};
      for (i = 0; i < WBB_ENTRIES; i = i + 1) begin
        ent_need_q[i] <= 4'd0;
      end
      slot_valid_q <= {WBB_IFT_ENTRIES{1'b0}};
      slot_tail_q  <= {WBB_IFT_ENTRIES{1'b0}};
      for (p = 0; p < MAX_PARTS; p = p + 1) begin
        data_occ_q[p] <= {WBB_CNT_W{1'b0}};
        slot_occ_q[p] <= {(WBB_IFT_W + 1) {1'b0}};
      end
      ent_cnt_q <= {WBB_CNT_W{1'b0}};
      slot_cnt_q <= {(WBB_IFT_W + 1) {1'b0}};
      wb_mnt_avail_q <= {MAX_PARTS{1'b0}};
      rsv_host_q <= 1'b0;
      rsv_mnt_q <= 1'b0;
      rsv_mnt_part_q <= {PART_W{1'b0}};
      rsv_host_first_q <= 1'b0;
      wb_free_valid_q <= 1'b0;
      wb_free_idx_q <= {WBB_W{1'b0}};
      slot_free_idx_q <= {WBB_IFT_W{1'b0}};
      wb_part_avail_q <= {MAX_PARTS{1'b0}};
      wb_part_zero_q <= {MAX_PARTS{1'b0}};
      wr_valid_q <= 1'b0;
      wr_ent_q <= {WBB_W{1'b0}};
      rr_q <= {WBB_W{1'b0}};
      wd_half_q <= 1'b0;
      wd_host_q <= 1'b0;
      ent_host_q <= {WBB_ENTRIES{1'b0}};
      host_busy_q <= {WBB_HOST_SLOTS{1'b0}};
      host_free_idx_q <= {WBB_HOST_W{1'b0}};
      wb_host_avail_q <= 1'b0;
      wb_host_next_q <= 1'b0;
      lk_wb_hit_q <= 1'b0;
      ev_valid_q <= 1'b0;
      err_valid_q <= 1'b0;
    end else begin
      ent_valid_q  <= ent_valid_d;
      slot_valid_q <= slot_valid_d;
      for (p = 0; p < MAX_PARTS; p = p + 1) begin
        data_occ_q[p] <= data_occ_d[p];
        slot_occ_q[p] <= slot_occ_d[p];
      end
      ent_cnt_q <= ent_cnt_base + {{(WBB_CNT_W - 1) {1'b0}}, wa_valid};
      slot_cnt_q <= slot_cnt_base + {{WBB_IFT_W{1'b0}}, wa_valid};
      rsv_host_q <= rsv_host_d;
      rsv_mnt_q <= rsv_mnt_d;
      rsv_mnt_part_q <= rsv_mnt_part_d;
      rsv_host_first_q <= rsv_host_first_d;

      // Earlier write of the same line answered
      if (b_valid) begin
        for (i = 0; i < WBB_ENTRIES; i = i + 1) begin
          if (ent_dep_slot_q[i] == b_slot) begin
            ent_dep_valid_q[i] <= 1'b0;
          end
        end
      end

      // Allocate, after the B clears above so a new entry keeps its own dependency
      if (wa_valid) begin
        ent_offered_q[wa_idx] <= 1'b0;
        ent_need_q[wa_idx] <= wa_direct ? 4'd0 : wa_sectors;
        ent_host_q[wa_idx] <= wa_direct;
        ent_dep_valid_q[wa_idx] <= pred_hit & ~b_free_vec[pred_slot];
        slot_tail_q[slot_free_idx_q] <= 1'b1;
        if (pred_hit) begin
          slot_tail_q[pred_slot] <= 1'b0;
        end
      end

      // Victim data
      if (vd_valid) begin
        ent_need_q[vd_idx][vd_sector] <= 1'b0;
      end

      // Offer to the scheduler
      if (wr_load) begin
        wr_valid_q <= pick_any;
        if (pick_any) begin
          wr_ent_q <= pick_idx;
          rr_q <= pick_idx + 1'b1;
          ent_offered_q[pick_idx] <= 1'b1;
        end
      end

      if (wd_rd_valid) begin
        wd_half_q <= wd_rd_half;
        wd_host_q <= ent_host_q[wd_rd_idx];
      end

      wb_free_valid_q <= wa_valid ? free_take : free_keep;
      wb_free_idx_q <= wa_valid ? ent_first_take[WBB_W-1:0] : ent_first_keep[WBB_W-1:0];
      slot_free_idx_q <= wa_valid ? slot_first_take : slot_first_keep;
      wb_part_avail_q <= part_avail_d;
      wb_mnt_avail_q <= mnt_avail_d;
      wb_part_zero_q <= part_zero;
      host_busy_q <= wa_host ? host_busy_take : host_busy_keep;
      host_free_idx_q <= wa_host ? host_first_take : host_first_keep;
      wb_host_avail_q <= host_avail_d;
      wb_host_next_q <= host_next_d;
      lk_wb_hit_q <= lk_valid & ((|lk_match) | wa_lk_same);
      ev_valid_q <= b_last_of_line;
      err_valid_q <= b_valid & b_err;
    end
  end

  // Entry and slot payload
  always @(posedge clk) begin
    if (wa_valid) begin
      ent_slot_q[wa_idx] <= slot_free_idx_q;
      ent_dep_slot_q[wa_idx] <= pred_slot;
      ent_halves_q[wa_idx] <= wa_halves;
      ent_part_q[wa_idx] <= wa_part;
      ent_host_slot_q[wa_idx] <= host_free_idx_q;
      slot_line_q[slot_free_idx_q] <= wa_line;
      slot_part_q[slot_free_idx_q] <= wa_part;
    end
    if (b_valid) begin
      b_line_q <= slot_line_q[b_slot];
    end
  end

  // Victim bytes, one RAM per sector with the poison bits of its four words
  wire [SECTOR_W+WORDS_PER_SECTOR-1:0] sector_rdata[0:3];

  genvar gs;
  generate
    for (gs = 0; gs < 4; gs = gs + 1) begin : g_sector
      localparam [1:0] SECTOR = gs;
      localparam SECTOR_HALF = SECTOR[1];

      dsy_ram_1r1w #(
          .DEPTH(WBB_ENTRIES),
          .WIDTH(SECTOR_W + WORDS_PER_SECTOR)
      ) u_data_ram (
          .clk(clk),
          .we(vd_valid && (vd_sector == SECTOR)),
          .waddr(vd_idx),
          .wdata({vd_poison, vd_data}),
          .re(wd_rd_valid && (wd_rd_half == SECTOR_HALF)),
          .raddr(wd_rd_idx),
          .rdata(sector_rdata[gs])
      );
    end
  endgenerate

  // Byte strobes
  wire [LINE_BYTES-1:0] strb_rdata;

  dsy_ram_1r1w #(
      .DEPTH(WBB_ENTRIES),
      .WIDTH(LINE_BYTES)
  ) u_strb_ram (
      .clk(clk),
      .we(wa_valid),
      .waddr(wa_idx),
      .wdata(wa_strb_dirty),
      .re(wd_rd_valid),
      .raddr(wd_rd_idx),
      .rdata(strb_rdata)
  );

  // Host halves
  wire [HALF_W+POISON_W-1:0] host_rdata;

  dsy_ram_1r1w #(
      .DEPTH(WBB_HOST_SLOTS),
      .WIDTH(HALF_W + POISON_W)
  ) u_host_ram (
      .clk(clk),
      .we(wa_host),
      .waddr(host_free_idx_q),
      .wdata({wa_poison, wa_data}),
      .re(wd_rd_valid && ent_host_q[wd_rd_idx]),
      .raddr(ent_host_slot_q[wd_rd_idx]),
      .rdata(host_rdata)
  );

  // W beat of the half read last cycle
  wire [SECTOR_W+WORDS_PER_SECTOR-1:0] beat_low = wd_half_q ? sector_rdata[2] : sector_rdata[0];
  wire [SECTOR_W+WORDS_PER_SECTOR-1:0] beat_high = wd_half_q ? sector_rdata[3] : sector_rdata[1];
  wire [HALF_BYTES-1:0] beat_strb = wd_half_q ? strb_rdata[LINE_BYTES-1:HALF_BYTES] : strb_rdata[HALF_BYTES-1:0];
  reg [POISON_W-1:0] beat_word_strobed;

  always @(*) begin : b_word_strobed
    integer i;

    for (i = 0; i < POISON_W; i = i + 1) begin
      beat_word_strobed[i] = |beat_strb[i*8+:8];
    end
  end

  wire [POISON_W-1:0] beat_poison = wd_host_q ? host_rdata[HALF_W+:POISON_W] :
      {beat_high[SECTOR_W+:WORDS_PER_SECTOR], beat_low[SECTOR_W+:WORDS_PER_SECTOR]};

  assign wd_data = wd_host_q ? host_rdata[HALF_W-1:0] :
      {beat_high[SECTOR_W-1:0], beat_low[SECTOR_W-1:0]};
  assign wd_strb = beat_strb;
  assign wd_poison = beat_poison & beat_word_strobed;

  // Outputs
  assign lk_wb_hit = lk_wb_hit_q;
  assign wb_free_valid = wb_free_valid_q;
  assign wb_free_idx = wb_free_idx_q;
  assign wb_part_avail = wb_part_avail_q;
  assign wb_part_zero = wb_part_zero_q;
  assign wb_host_avail = wb_host_avail_q;
  assign wb_host_next = wb_host_next_q;
  assign wb_mnt_avail = wb_mnt_avail_q;
  assign wb_rsv_mnt = rsv_mnt_q;
  // A step whose reserved partition lost its quota is let go too, to be charged to partition 0
  assign wb_rsv_room = rsv_mnt_q &
      ((wb_free_valid_q & wb_mnt_avail_q[rsv_mnt_part_q]) | wb_part_zero_q[rsv_mnt_part_q]);
  assign wr_valid = wr_valid_q;
  assign wr_idx = wr_ent_q;
  assign wr_id = {{(MEM_ID_W - WBB_IFT_W) {1'b0}}, ent_slot_q[wr_ent_q]};
  assign wr_line = slot_line_q[ent_slot_q[wr_ent_q]];
  assign wr_halves = ent_halves_q[wr_ent_q];
  assign wr_part = ent_part_q[wr_ent_q];
  assign ev_wb_done_valid = ev_valid_q;
  assign ev_wb_done_line = b_line_q;
  assign slot_busy = slot_valid_q;
  assign slot_next = slot_free_idx_q;
  assign err_valid = err_valid_q;
  assign err_addr = {b_line_q, {(ADDR_W - LINE_W) {1'b0}}};

endmodule
