// Stand-in for the fair scheduler in queue proofs: grants any requester
module dsy_wfq #(
    parameter int N = 8,
    parameter int COST_W = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [N-1:0] req,
    input logic [N*COST_W-1:0] cost,
    input logic [N*8-1:0] weight,
    output logic [N-1:0] gnt,
    input logic take
);
  (* anyseq *)logic [N-1:0] choice;
  logic [N-1:0] pick;
  always_comb begin
    pick = req & choice;
    if (pick == '0) pick = req;
    gnt = pick & ~(pick - 1'b1);
  end
endmodule
