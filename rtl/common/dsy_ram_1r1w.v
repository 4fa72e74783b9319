// One-read one-write RAM wrapper: read data the cycle after a read enable; a read of the
// address written in the same cycle returns the old contents, so callers forward
module dsy_ram_1r1w (
    clk,
    we,
    waddr,
    wdata,
    re,
    raddr,
    rdata
);

  parameter DEPTH = 256;
  parameter WIDTH = 32;
  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  input clk;
  input we;
  input [ADDR_W-1:0] waddr;
  input [WIDTH-1:0] wdata;
  input re;
  input [ADDR_W-1:0] raddr;
  output [WIDTH-1:0] rdata;

  // Simulation model
  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_q;

  always @(posedge clk) begin
    if (we) begin
      mem[waddr] <= wdata;
    end
    if (re) begin
      rdata_q <= mem[raddr];
    end
  end

  assign rdata = rdata_q;

endmodule
