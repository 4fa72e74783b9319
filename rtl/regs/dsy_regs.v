module dsy_regs (
    clk,
    rst_n,
    init_done,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_prdata,
    apb_pready,
    apb_pslverr,
    irq,
    cfg_part_en,
    cfg_way_mask,
    cfg_hnq_quota,
    cfg_ms_quota,
    cfg_wb_quota,
    cfg_ing_weight,
    cfg_mem_weight,
    cfg_mnt_interval,
    ev_err_valid,
    ev_err_uncorr,
    ev_err_addr,
    ev_err_syn,
    ev_req_err_cnt,
    st_slot_valid,
    st_slot_part,
    st_hit,
    st_miss,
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

  // Clock and reset
  input clk;
  input rst_n;
  input init_done;

  // APB
  input apb_psel;
  input apb_penable;
  input apb_pwrite;
  input [12-1:0] apb_paddr;
  input [32-1:0] apb_pwdata;
  output [32-1:0] apb_prdata;
  output apb_pready;
  output apb_pslverr;
  output irq;

  // Configuration
  output [MAX_PARTS-1:0] cfg_part_en;
  output [MAX_PARTS*NUM_WAYS-1:0] cfg_way_mask;
  output [MAX_PARTS*QUOTA_W-1:0] cfg_hnq_quota;
  output [MAX_PARTS*QUOTA_W-1:0] cfg_ms_quota;
  output [MAX_PARTS*QUOTA_W-1:0] cfg_wb_quota;
  output [MAX_PARTS*WEIGHT_W-1:0] cfg_ing_weight;
  output [MAX_PARTS*WEIGHT_W-1:0] cfg_mem_weight;
  output [MNT_INTERVAL_W-1:0] cfg_mnt_interval;

  // Error events
  input [NUM_ERR_SRCS-1:0] ev_err_valid;
  input [NUM_ERR_SRCS-1:0] ev_err_uncorr;
  input [NUM_ERR_SRCS*ADDR_W-1:0] ev_err_addr;
  input [NUM_ERR_SRCS*ERR_SYN_W-1:0] ev_err_syn;
  input [4-1:0] ev_req_err_cnt;

  // Statistics
  input st_slot_valid;
  input [PART_W-1:0] st_slot_part;
  input st_hit;
  input st_miss;
  input st_rbeat_valid;
  input [PART_W-1:0] st_rbeat_part;
  input st_wbeat_valid;
  input [PART_W-1:0] st_wbeat_part;

endmodule
