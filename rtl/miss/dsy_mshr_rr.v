// Round-robin pick of one requester, starting after the last taken grant. The first
// requester above the last grant and the first one overall are found in parallel with
// prefix ORs, and the grant index is encoded from each in parallel, so the only serial
// step after the searches is one two-way select.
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
  reg [N-1:0] served_q;
  wire [N-1:0] upper = req & ~served_q;

  // Prefix ORs, lowest index first
  reg [N-1:0] upper_before;
  reg [N-1:0] req_before;
  integer step;

  always @(*) begin
    upper_before = upper;
    req_before   = req;
    for (step = 1; step < N; step = step * 2) begin
      upper_before = upper_before | (upper_before << step);
      req_before   = req_before | (req_before << step);
    end
  end

  wire [N-1:0] upper_first = upper & ~(upper_before << 1);
  wire [N-1:0] req_first = req & ~(req_before << 1);
  wire upper_any = upper_before[N-1];

  // Index of each candidate
  reg [IDX_W-1:0] upper_idx;
  reg [IDX_W-1:0] req_idx;
  integer i;

  always @(*) begin
    upper_idx = {IDX_W{1'b0}};
    req_idx   = {IDX_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (upper_first[i]) begin
        upper_idx = upper_idx | i[IDX_W-1:0];
      end
      if (req_first[i]) begin
        req_idx = req_idx | i[IDX_W-1:0];
      end
    end
  end

  assign gnt = upper_any ? upper_first : req_first;
  assign gnt_idx = upper_any ? upper_idx : req_idx;
  assign any = req_before[N-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      served_q <= {N{1'b0}};
    end else if (take && any) begin
      served_q <= upper_any ? ~(upper_before << 1) : ~(req_before << 1);
    end
  end

endmodule
