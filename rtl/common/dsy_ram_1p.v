// One-port RAM wrapper: read data the cycle after a read enable, no read during a write
module dsy_ram_1p (
    clk,
    en,
    we,
    addr,
    wdata,
    rdata
);

  parameter DEPTH = 256;
  parameter WIDTH = 32;
  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  input clk;
  input en;
  input we;
  input [ADDR_W-1:0] addr;
  input [WIDTH-1:0] wdata;
  output [WIDTH-1:0] rdata;

  // Simulation model
  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_q;

  always @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem[addr] <= wdata;
      end else begin
        rdata_q <= mem[addr];
      end
    end
  end

  assign rdata = rdata_q;

endmodule
