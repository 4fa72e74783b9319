// Round-robin pick of one requester, starting after the last taken grant
module dsy_mshr_rr (
    clk,
    rst_n,
    req,
    take,
    any,
    gnt,
    gnt_idx
);

  parameter N = 8;
  localparam IDX_W = (N > 1) ? $clog2(N) : 1;

  input clk;
  input rst_n;
  input [N-1:0] req;
  input take;
  output any;
  output [N-1:0] gnt;
  output [IDX_W-1:0] gnt_idx;

  // Requesters at or below the last grant wait for the others
  reg  [N-1:0] served_q;
  wire [N-1:0] upper = req & ~served_q;
  wire [N-1:0] pool = (|upper) ? upper : req;

  assign gnt = pool & (~pool + {{(N - 1) {1'b0}}, 1'b1});
  assign any = |req;

  reg [IDX_W-1:0] idx;
  integer i;

  always @(*) begin
    idx = {IDX_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (gnt[i]) begin
        idx = idx | i[IDX_W-1:0];
      end
    end
  end

  assign gnt_idx = idx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      served_q <= {N{1'b0}};
    end else if (take && any) begin
      served_q <= gnt | (gnt - {{(N - 1) {1'b0}}, 1'b1});
    end
  end

endmodule
