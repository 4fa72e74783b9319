module dsy_wfq (
    clk,
    rst_n,
    req,
    cost,
    weight,
    gnt,
    take
);

  parameter N = 8;
  parameter COST_W = 2;

`include "dsy_defs.vh"

  // Clock and reset
  input clk;
  input rst_n;

  // Requests and grant
  input [N-1:0] req;
  input [N*COST_W-1:0] cost;
  input [N*WEIGHT_W-1:0] weight;
  output [N-1:0] gnt;
  input take;

endmodule
