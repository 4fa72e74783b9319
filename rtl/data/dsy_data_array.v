module dsy_data_array (
    clk,
    rst_n,
    da_bank_ready,
    dop_valid,
    dop_kind,
    dop_set,
    dop_way,
    dop_line,
    dop_half,
    dop_mask,
    dop_vmask,
    dop_data,
    dop_src,
    dop_rid,
    dop_aop,
    dop_atype,
    dop_cmp,
    dop_part,
    dop_vic_valid,
    dop_vic_idx,
    dop_vic_line,
    dop_vic_sectors,
    dop_vic_vmask,
    da_rsp_valid,
    da_rsp_src,
    da_rsp_rid,
    da_rsp_data,
    da_rsp_poison,
    vd_valid,
    vd_idx,
    vd_sector,
    vd_data,
    vd_poison,
    mop_valid,
    mop_ready,
    mop_kind,
    mop_tag,
    mop_set,
    mop_way,
    mop_line,
    mop_half,
    mop_data,
    mop_poison,
    mop_keep,
    mrs_valid,
    mrs_tag,
    mrs_half,
    mrs_data,
    mrs_poison,
    err_valid,
    err_uncorr,
    err_addr,
    err_syn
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

  // Commit-stage operation
  output [NUM_BANKS-1:0] da_bank_ready;
  input dop_valid;
  input [DOP_W-1:0] dop_kind;
  input [SET_W-1:0] dop_set;
  input [WAY_W-1:0] dop_way;
  input [LINE_W-1:0] dop_line;
  input dop_half;
  input [64-1:0] dop_mask;
  input [64-1:0] dop_vmask;
  input [HALF_W-1:0] dop_data;
  input [SRC_W-1:0] dop_src;
  input [RID_W-1:0] dop_rid;
  input [AOP_W-1:0] dop_aop;
  input [ATYPE_W-1:0] dop_atype;
  input [64-1:0] dop_cmp;
  input [PART_W-1:0] dop_part;
  input dop_vic_valid;
  input [WBB_W-1:0] dop_vic_idx;
  input [LINE_W-1:0] dop_vic_line;
  input [4-1:0] dop_vic_sectors;
  input [128-1:0] dop_vic_vmask;

  // Read responses
  output da_rsp_valid;
  output [SRC_W-1:0] da_rsp_src;
  output [RID_W-1:0] da_rsp_rid;
  output [HALF_W-1:0] da_rsp_data;
  output [POISON_W-1:0] da_rsp_poison;

  // Victim data to the write-back buffer
  output vd_valid;
  output [WBB_W-1:0] vd_idx;
  output [2-1:0] vd_sector;
  output [SECTOR_W-1:0] vd_data;
  output [4-1:0] vd_poison;

  // MSHR fills and reads
  input mop_valid;
  output mop_ready;
  input mop_kind;
  input [MSHR_W-1:0] mop_tag;
  input [SET_W-1:0] mop_set;
  input [WAY_W-1:0] mop_way;
  input [LINE_W-1:0] mop_line;
  input mop_half;
  input [HALF_W-1:0] mop_data;
  input [POISON_W-1:0] mop_poison;
  input [64-1:0] mop_keep;
  output mrs_valid;
  output [MSHR_W-1:0] mrs_tag;
  output mrs_half;
  output [HALF_W-1:0] mrs_data;
  output [POISON_W-1:0] mrs_poison;

  // ECC event
  output err_valid;
  output err_uncorr;
  output [ADDR_W-1:0] err_addr;
  output [ERR_SYN_W-1:0] err_syn;

endmodule
