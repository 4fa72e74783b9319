module dsy_ingress (
    clk,
    rst_n,
    cfg_ing_weight,
    cfg_hnq_quota,
    hold,
    hold_part,
    load_ok,
    chk_valid,
    chk_op,
    chk_admit,
    hnq_occ,
    hnq_free,
    adm_valid,
    adm_op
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
  input [MAX_PARTS*WEIGHT_W-1:0] cfg_ing_weight;
  input [MAX_PARTS*QUOTA_W-1:0] cfg_hnq_quota;

  // Port holding registers
  input [NUM_SRCS-1:0] hold;
  input [NUM_SRCS*PART_W-1:0] hold_part;
  output [NUM_SRCS*MAX_PARTS-1:0] load_ok;
  input [NUM_SRCS-1:0] chk_valid;
  input [NUM_SRCS*OP_W-1:0] chk_op;
  output [NUM_SRCS-1:0] chk_admit;

  // Ordering-queue occupancy
  input [MAX_PARTS*HNQ_CNT_W-1:0] hnq_occ;
  input [HNQ_CNT_W-1:0] hnq_free;

  // Admission
  output adm_valid;
  output [OP_W-1:0] adm_op;

endmodule
