// Write-back buffer as the scheduler sees it: a W beat is taken only in the
// cycle after its read
module dsy_wbb_view (
    clk,
    rst_n,
    cfg_wb_quota,
    lk_valid,
    lk_line,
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
    wr_ready,
    wd_rd_valid,
    wd_rd_idx,
    wd_rd_half,
    wd_done_valid,
    wd_done_idx,
    b_valid,
    b_id,
    b_err,
    b_next_valid,
    b_next_id,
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
    wr_valid,
    wr_idx,
    wr_id,
    wr_line,
    wr_halves,
    wr_part,
    wd_data,
    wd_strb,
    wd_poison,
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

  input clk;
  input rst_n;
  input [MAX_PARTS*QUOTA_W-1:0] cfg_wb_quota;
  input lk_valid;
  input [LINE_W-1:0] lk_line;
  input rv_host_hold;
  input rv_host_end;
  input rv_mnt_hold;
  input [PART_W-1:0] rv_mnt_part;
  input rv_mnt_end;
  input wa_valid;
  input [WBB_W-1:0] wa_idx;
  input [LINE_W-1:0] wa_line;
  input [PART_W-1:0] wa_part;
  input [4-1:0] wa_sectors;
  input [128-1:0] wa_strb;
  input wa_direct;
  input [HALF_W-1:0] wa_data;
  input [POISON_W-1:0] wa_poison;
  input vd_valid;
  input [WBB_W-1:0] vd_idx;
  input [2-1:0] vd_sector;
  input [SECTOR_W-1:0] vd_data;
  input [4-1:0] vd_poison;
  input wr_ready;
  input wd_rd_valid;
  input [WBB_W-1:0] wd_rd_idx;
  input wd_rd_half;
  input wd_done_valid;
  input [WBB_W-1:0] wd_done_idx;
  input b_valid;
  input [MEM_ID_W-1:0] b_id;
  input b_err;
  input b_next_valid;
  input [MEM_ID_W-1:0] b_next_id;
  output lk_wb_hit;
  output wb_free_valid;
  output [WBB_W-1:0] wb_free_idx;
  output [MAX_PARTS-1:0] wb_part_avail;
  output [MAX_PARTS-1:0] wb_part_zero;
  output wb_host_avail;
  output wb_host_next;
  output [MAX_PARTS-1:0] wb_mnt_avail;
  output wb_rsv_mnt;
  output wb_rsv_room;
  output wr_valid;
  output [WBB_W-1:0] wr_idx;
  output [MEM_ID_W-1:0] wr_id;
  output [LINE_W-1:0] wr_line;
  output [2-1:0] wr_halves;
  output [PART_W-1:0] wr_part;
  output [MEM_DATA_W-1:0] wd_data;
  output [64-1:0] wd_strb;
  output [POISON_W-1:0] wd_poison;
  output ev_wb_done_valid;
  output [LINE_W-1:0] ev_wb_done_line;
  output [WBB_IFT_ENTRIES-1:0] slot_busy;
  output [WBB_IFT_W-1:0] slot_next;
  output err_valid;
  output [ADDR_W-1:0] err_addr;

  wire [MEM_DATA_W-1:0] wd_data_raw;
  wire [64-1:0] wd_strb_raw;
  wire [POISON_W-1:0] wd_poison_raw;
  reg view_beat_q;

  dsy_wbb #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS),
      .NUM_PARTS(NUM_PARTS)
  ) u_wbb (
      .*,
      .wd_data  (wd_data_raw),
      .wd_strb  (wd_strb_raw),
      .wd_poison(wd_poison_raw)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      view_beat_q <= 1'b0;
    end else begin
      view_beat_q <= wd_rd_valid;
    end
  end

  assign wd_data   = view_beat_q ? wd_data_raw : {MEM_DATA_W{1'b0}};
  assign wd_strb   = view_beat_q ? wd_strb_raw : 64'd0;
  assign wd_poison = view_beat_q ? wd_poison_raw : {POISON_W{1'b0}};

endmodule
