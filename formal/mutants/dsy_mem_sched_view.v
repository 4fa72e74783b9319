// Memory scheduler as its consumers see it: b_err is read only with b_valid
module dsy_mem_sched_view (
    clk,
    rst_n,
    cfg_mem_weight,
    rd_valid,
    rd_id,
    rd_line,
    rd_half,
    rd_part,
    mr_ready,
    wr_valid,
    wr_idx,
    wr_id,
    wr_line,
    wr_halves,
    wr_part,
    wd_data,
    wd_strb,
    wd_poison,
    m_awready,
    m_wready,
    m_bvalid,
    m_bid,
    m_bresp,
    m_arready,
    m_rvalid,
    m_rid,
    m_rdata,
    m_rresp,
    m_ruser,
    m_rlast,
    rd_ready,
    mr_valid,
    mr_id,
    mr_data,
    mr_poison,
    mr_err,
    wr_ready,
    wd_rd_valid,
    wd_rd_idx,
    wd_rd_half,
    wd_done_valid,
    wd_done_idx,
    b_valid,
    b_id,
    b_err,
    m_awvalid,
    m_awid,
    m_awaddr,
    m_awlen,
    m_awsize,
    m_awburst,
    m_wvalid,
    m_wdata,
    m_wstrb,
    m_wuser,
    m_wlast,
    m_bready,
    m_arvalid,
    m_arid,
    m_araddr,
    m_arlen,
    m_arsize,
    m_arburst,
    m_rready,
    st_rbeat_valid,
    st_rbeat_part,
    st_wbeat_valid,
    st_wbeat_part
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
  input [MAX_PARTS*WEIGHT_W-1:0] cfg_mem_weight;
  input rd_valid;
  input [MEM_ID_W-1:0] rd_id;
  input [LINE_W-1:0] rd_line;
  input rd_half;
  input [PART_W-1:0] rd_part;
  input mr_ready;
  input wr_valid;
  input [WBB_W-1:0] wr_idx;
  input [MEM_ID_W-1:0] wr_id;
  input [LINE_W-1:0] wr_line;
  input [2-1:0] wr_halves;
  input [PART_W-1:0] wr_part;
  input [MEM_DATA_W-1:0] wd_data;
  input [64-1:0] wd_strb;
  input [POISON_W-1:0] wd_poison;
  input m_awready;
  input m_wready;
  input m_bvalid;
  input [MEM_ID_W-1:0] m_bid;
  input [2-1:0] m_bresp;
  input m_arready;
  input m_rvalid;
  input [MEM_ID_W-1:0] m_rid;
  input [MEM_DATA_W-1:0] m_rdata;
  input [2-1:0] m_rresp;
  input [POISON_W-1:0] m_ruser;
  input m_rlast;
  output rd_ready;
  output mr_valid;
  output [MEM_ID_W-1:0] mr_id;
  output [MEM_DATA_W-1:0] mr_data;
  output [POISON_W-1:0] mr_poison;
  output mr_err;
  output wr_ready;
  output wd_rd_valid;
  output [WBB_W-1:0] wd_rd_idx;
  output wd_rd_half;
  output wd_done_valid;
  output [WBB_W-1:0] wd_done_idx;
  output b_valid;
  output [MEM_ID_W-1:0] b_id;
  output b_err;
  output m_awvalid;
  output [MEM_ID_W-1:0] m_awid;
  output [ADDR_W-1:0] m_awaddr;
  output [8-1:0] m_awlen;
  output [3-1:0] m_awsize;
  output [2-1:0] m_awburst;
  output m_wvalid;
  output [MEM_DATA_W-1:0] m_wdata;
  output [64-1:0] m_wstrb;
  output [POISON_W-1:0] m_wuser;
  output m_wlast;
  output m_bready;
  output m_arvalid;
  output [MEM_ID_W-1:0] m_arid;
  output [ADDR_W-1:0] m_araddr;
  output [8-1:0] m_arlen;
  output [3-1:0] m_arsize;
  output [2-1:0] m_arburst;
  output m_rready;
  output st_rbeat_valid;
  output [PART_W-1:0] st_rbeat_part;
  output st_wbeat_valid;
  output [PART_W-1:0] st_wbeat_part;

  wire b_err_raw;

  dsy_mem_sched #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS),
      .NUM_PARTS(NUM_PARTS)
  ) u_sched (
      .*,
      .b_err(b_err_raw)
  );

  assign b_err = b_valid & b_err_raw;

endmodule
