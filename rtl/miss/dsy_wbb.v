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
    wa_valid,
    wa_idx,
    wa_line,
    wa_part,
    wa_sectors,
    wa_strb,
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
    ev_wb_done_valid,
    ev_wb_done_line,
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
  input wa_valid;
  input [WBB_W-1:0] wa_idx;
  input [LINE_W-1:0] wa_line;
  input [PART_W-1:0] wa_part;
  input [4-1:0] wa_sectors;
  input [128-1:0] wa_strb;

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
  input [MEM_ID_W-1:0] b_id;
  input b_err;
  output ev_wb_done_valid;
  output [LINE_W-1:0] ev_wb_done_line;

  // Memory write error event
  output err_valid;
  output [ADDR_W-1:0] err_addr;

endmodule
