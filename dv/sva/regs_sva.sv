// Checker bound into dsy_regs
module dsy_regs_sva #(
    parameter int CAPACITY_KIB = 1024,
    parameter int NUM_WAYS = 16,
    parameter int NUM_PORTS = 8,
    parameter int NUM_MSHRS = 128,
    parameter int NUM_PARTS = 8
) (
    clk,
    rst_n,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_pready,
    apb_pslverr,
    irq,
    irq_status,
    irq_enable,
    cfg_part_en,
    cfg_way_mask,
    cfg_hnq_quota,
    cfg_ms_quota,
    cfg_wb_quota,
    cfg_ing_weight,
    cfg_mem_weight,
    cfg_mnt_interval,
    cfg_mnt_base,
    cfg_mnt_lines,
    mnt_cmd_wr,
    mnt_ways_wr
);

`include "dsy_params.vh"
`include "dsy_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic apb_psel;
  input logic apb_penable;
  input logic apb_pwrite;
  input logic apb_pready;
  input logic apb_pslverr;
  input logic irq;
  input logic [3:0] irq_status;
  input logic [3:0] irq_enable;
  input logic [MAX_PARTS-1:0] cfg_part_en;
  input logic [MAX_PARTS*NUM_WAYS-1:0] cfg_way_mask;
  input logic [MAX_PARTS*QUOTA_W-1:0] cfg_hnq_quota;
  input logic [MAX_PARTS*QUOTA_W-1:0] cfg_ms_quota;
  input logic [MAX_PARTS*QUOTA_W-1:0] cfg_wb_quota;
  input logic [MAX_PARTS*WEIGHT_W-1:0] cfg_ing_weight;
  input logic [MAX_PARTS*WEIGHT_W-1:0] cfg_mem_weight;
  input logic [MNT_INTERVAL_W-1:0] cfg_mnt_interval;
  input logic [LINE_W-1:0] cfg_mnt_base;
  input logic [31:0] cfg_mnt_lines;
  input logic mnt_cmd_wr;
  input logic mnt_ways_wr;

  // The checks start once reset has been seen low at a clock edge, because the state
  // before the first reset is random
  logic armed = 1'b0;
  always @(posedge clk) if (!rst_n) armed <= 1'b1;

  wire [MAX_PARTS*(1+NUM_WAYS+3*QUOTA_W+2*WEIGHT_W)+MNT_INTERVAL_W+LINE_W+32-1:0] cfg_all = {
    cfg_mnt_base,
    cfg_mnt_lines,
    cfg_part_en,
    cfg_way_mask,
    cfg_hnq_quota,
    cfg_ms_quota,
    cfg_wb_quota,
    cfg_ing_weight,
    cfg_mem_weight,
    cfg_mnt_interval
  };

  // APB slave shape
  logic out_of_reset_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_of_reset_q <= 1'b0;
    else out_of_reset_q <= 1'b1;
  end

  assert property (@(posedge clk) disable iff (!armed) apb_pready == (rst_n && out_of_reset_q))
  else $error("regs: PREADY not high exactly from the cycle after reset");
  assert property (@(posedge clk) disable iff (!rst_n || !armed) apb_pslverr |-> apb_psel && apb_penable && apb_pready)
  else $error("regs: PSLVERR outside a completing access phase");

  // Configuration changes only in the cycle after an APB write
  logic write_q;
  logic [$bits(cfg_all)-1:0] cfg_q;
  logic past_valid;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= 1'b0;
      past_valid <= 1'b0;
    end else begin
      write_q <= apb_psel && apb_penable && apb_pwrite;
      past_valid <= 1'b1;
    end
  end
  always_ff @(posedge clk) cfg_q <= cfg_all;

  assert property (@(posedge clk) disable iff (!rst_n || !armed) past_valid && !write_q |-> cfg_all == cfg_q)
  else $error("regs: configuration changed without a write");

  // Maintenance command and way-mask strobes come only from APB writes
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      (mnt_cmd_wr || mnt_ways_wr) |-> apb_psel && apb_penable && apb_pwrite)
  else $error("regs: maintenance strobe outside an APB write");
  assert property (@(posedge clk) disable iff (!rst_n || !armed) !(mnt_cmd_wr && mnt_ways_wr))
  else $error("regs: command and way-mask strobes together");

  // Interrupt
  assert property (@(posedge clk) disable iff (!rst_n || !armed) irq == |(irq_status & irq_enable))
  else $error("regs: irq is not the OR of the enabled status bits");

  // Partition 0 always keeps a way and a write-back entry
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      cfg_way_mask[NUM_WAYS-1:0] != '0 && cfg_wb_quota[QUOTA_W-1:0] != '0)
  else $error("regs: partition 0 has no way or no write-back entry");

  // A refused write starts no way-mask walk
  assert property (@(posedge clk) disable iff (!rst_n || !armed) mnt_ways_wr |-> !apb_pslverr)
  else $error("regs: way-mask strobe of a refused write");

  // Partitions that are not built stay off
  for (genvar gp = NUM_PARTS; gp < MAX_PARTS; gp++) begin : g_absent
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        !cfg_part_en[gp] && cfg_way_mask[gp*NUM_WAYS+:NUM_WAYS] == '0
        && cfg_hnq_quota[gp*QUOTA_W+:QUOTA_W] == '0 && cfg_ms_quota[gp*QUOTA_W+:QUOTA_W] == '0
        && cfg_wb_quota[gp*QUOTA_W+:QUOTA_W] == '0)
    else $error("regs: partition %0d is not built but configured", gp);
  end

endmodule

bind dsy_regs dsy_regs_sva #(
    .CAPACITY_KIB(CAPACITY_KIB),
    .NUM_WAYS(NUM_WAYS),
    .NUM_PORTS(NUM_PORTS),
    .NUM_MSHRS(NUM_MSHRS),
    .NUM_PARTS(NUM_PARTS)
) u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .apb_psel(apb_psel),
    .apb_penable(apb_penable),
    .apb_pwrite(apb_pwrite),
    .apb_pready(apb_pready),
    .apb_pslverr(apb_pslverr),
    .irq(irq),
    .irq_status(reg_irq_status_q),
    .irq_enable(reg_irq_enable_q),
    .cfg_part_en(cfg_part_en),
    .cfg_way_mask(cfg_way_mask),
    .cfg_hnq_quota(cfg_hnq_quota),
    .cfg_ms_quota(cfg_ms_quota),
    .cfg_wb_quota(cfg_wb_quota),
    .cfg_ing_weight(cfg_ing_weight),
    .cfg_mem_weight(cfg_mem_weight),
    .cfg_mnt_interval(cfg_mnt_interval),
    .cfg_mnt_base(cfg_mnt_base),
    .cfg_mnt_lines(cfg_mnt_lines),
    .mnt_cmd_wr(mnt_cmd_wr),
    .mnt_ways_wr(mnt_ways_wr)
);
