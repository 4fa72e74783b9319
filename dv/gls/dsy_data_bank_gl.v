// Data bank from the routed tile netlist, with the bank number patched into the event address
module dsy_data_bank (
    clk,
    rst_n,
    bank_ready,
    in_valid,
    in_row,
    in_vic,
    in_vic_check,
    in_vic_idx,
    in_vic_line,
    in_rd,
    in_wr,
    in_rmw,
    in_at,
    in_aop,
    in_atype,
    in_mask,
    in_check,
    in_poison,
    in_vic_poison,
    in_data,
    in_slot,
    in_line,
    mop_cand_valid,
    mop_cand_idx,
    mop_cand_read,
    mop_cand_row,
    mop_cand_line,
    mop_cand_data,
    mop_cand_keep,
    mop_cand_poison,
    mop_take,
    mop_block,
    rsp_wr_valid,
    rsp_wr_slot,
    rsp_wr_data,
    rsp_wr_poison,
    mop_wr_valid,
    mop_wr_idx,
    mop_wr_data,
    mop_wr_poison,
    vic_avail,
    vic_pop,
    vic_idx,
    vic_data,
    vic_poison,
    ev_valid,
    ev_uncorr,
    ev_addr,
    ev_syn
);

  parameter CAPACITY_KIB = 1024;
  parameter NUM_WAYS = 16;
  parameter NUM_PORTS = 8;
  parameter NUM_MSHRS = 128;
  parameter BANK = 0;
  parameter QUEUE_DEPTH = 4;
  parameter RSP_SLOT_W = 3;
  parameter MOP_W = 3;
  parameter VIC_DEPTH = 2;
  parameter SCRUB_WAIT = 64;
  parameter SCRUB_DEPTH = 4;
  parameter [7:0] POISON_CHECK = 8'h7f;

  `include "dsy_params.vh"
  `include "dsy_defs.vh"

  // Clock and reset
  input clk;
  input rst_n;

  // Commit-stage work
  output bank_ready;
  input in_valid;
  input [BANK_ROW_W-1:0] in_row;
  input in_vic;
  input [4-1:0] in_vic_check;
  input [VIC_ID_W-1:0] in_vic_idx;
  input [LINE_W-1:0] in_vic_line;
  input in_rd;
  input in_wr;
  input in_rmw;
  input in_at;
  input [AOP_W-1:0] in_aop;
  input [ATYPE_W-1:0] in_atype;
  input [SECTOR_BYTES-1:0] in_mask;
  input [4-1:0] in_check;
  input [4-1:0] in_poison;
  input [4-1:0] in_vic_poison;
  input [SECTOR_W-1:0] in_data;
  input [RSP_SLOT_W-1:0] in_slot;
  input [LINE_W-1:0] in_line;

  // MSHR work offered by the fill table
  input mop_cand_valid;
  input [MOP_W-1:0] mop_cand_idx;
  input mop_cand_read;
  input [BANK_ROW_W-1:0] mop_cand_row;
  input [LINE_W-1:0] mop_cand_line;
  input [SECTOR_W-1:0] mop_cand_data;
  input [SECTOR_BYTES-1:0] mop_cand_keep;
  input [4-1:0] mop_cand_poison;
  output mop_take;
  input mop_block;

  // Results
  output rsp_wr_valid;
  output [RSP_SLOT_W-1:0] rsp_wr_slot;
  output [SECTOR_W-1:0] rsp_wr_data;
  output [4-1:0] rsp_wr_poison;
  output mop_wr_valid;
  output [MOP_W-1:0] mop_wr_idx;
  output [SECTOR_W-1:0] mop_wr_data;
  output [4-1:0] mop_wr_poison;
  output vic_avail;
  input vic_pop;
  output [VIC_ID_W-1:0] vic_idx;
  output [SECTOR_W-1:0] vic_data;
  output [4-1:0] vic_poison;

  // ECC event
  output ev_valid;
  output ev_uncorr;
  output [ADDR_W-1:0] ev_addr;
  output [ERR_SYN_W-1:0] ev_syn;

  wire [ADDR_W-1:0] netlist_ev_addr;

  // The tile is laid out as bank 0, and the bank number only reaches the event address
  assign ev_addr = {netlist_ev_addr[ADDR_W-1:7], BANK[2], BANK[1], netlist_ev_addr[4:0]};

  dsy_data_bank_netlist u_netlist (
      .clk(clk),
      .rst_n(rst_n),
      .bank_ready(bank_ready),
      .in_valid(in_valid),
      .in_row(in_row),
      .in_vic(in_vic),
      .in_vic_check(in_vic_check),
      .in_vic_idx(in_vic_idx),
      .in_vic_line(in_vic_line),
      .in_rd(in_rd),
      .in_wr(in_wr),
      .in_rmw(in_rmw),
      .in_at(in_at),
      .in_aop(in_aop),
      .in_atype(in_atype),
      .in_mask(in_mask),
      .in_check(in_check),
      .in_poison(in_poison),
      .in_vic_poison(in_vic_poison),
      .in_data(in_data),
      .in_slot(in_slot),
      .in_line(in_line),
      .mop_cand_valid(mop_cand_valid),
      .mop_cand_idx(mop_cand_idx),
      .mop_cand_read(mop_cand_read),
      .mop_cand_row(mop_cand_row),
      .mop_cand_line(mop_cand_line),
      .mop_cand_data(mop_cand_data),
      .mop_cand_keep(mop_cand_keep),
      .mop_cand_poison(mop_cand_poison),
      .mop_take(mop_take),
      .mop_block(mop_block),
      .rsp_wr_valid(rsp_wr_valid),
      .rsp_wr_slot(rsp_wr_slot),
      .rsp_wr_data(rsp_wr_data),
      .rsp_wr_poison(rsp_wr_poison),
      .mop_wr_valid(mop_wr_valid),
      .mop_wr_idx(mop_wr_idx),
      .mop_wr_data(mop_wr_data),
      .mop_wr_poison(mop_wr_poison),
      .vic_avail(vic_avail),
      .vic_pop(vic_pop),
      .vic_idx(vic_idx),
      .vic_data(vic_data),
      .vic_poison(vic_poison),
      .ev_valid(ev_valid),
      .ev_uncorr(ev_uncorr),
      .ev_addr(netlist_ev_addr),
      .ev_syn(ev_syn)
  );

endmodule
