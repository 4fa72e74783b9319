// Behavioural models of the ASAP7 memory macros that the RAM wrappers map to

// One-port macro: a read returns data the next cycle, and the output is unknown after a
// write, so that a caller relying on a held read word fails in simulation
module dsy_fakeram_model (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  parameter DEPTH = 256;
  parameter WIDTH = 32;
  localparam ADDR_W = $clog2(DEPTH);

  input clk;
  input ce_in;
  input we_in;
  input [ADDR_W-1:0] addr_in;
  input [WIDTH-1:0] wd_in;
  output reg [WIDTH-1:0] rd_out;

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out <= {WIDTH{1'bx}};
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule

// Register-file macro: one write and one read port, bit write mask, a read of the
// address written in the same cycle returns the old word
module dsy_fakeregfile_model (
    wclk,
    rclk,
    wen_in,
    waddr_in,
    wdata_in,
    wmask_in,
    ren_in,
    raddr_in,
    rdata_out
);

  parameter DEPTH = 128;
  parameter WIDTH = 64;
  localparam ADDR_W = $clog2(DEPTH);

  input wclk;
  input rclk;
  input wen_in;
  input [ADDR_W-1:0] waddr_in;
  input [WIDTH-1:0] wdata_in;
  input [WIDTH-1:0] wmask_in;
  input ren_in;
  input [ADDR_W-1:0] raddr_in;
  output reg [WIDTH-1:0] rdata_out;

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule

`define DSY_FAKERAM(name, depth, width) \
module name ( \
    clk, \
    ce_in, \
    we_in, \
    addr_in, \
    wd_in, \
    rd_out \
); \
  input clk; \
  input ce_in; \
  input we_in; \
  input [$clog2(depth)-1:0] addr_in; \
  input [width-1:0] wd_in; \
  output [width-1:0] rd_out; \
  dsy_fakeram_model #( \
      .DEPTH(depth), \
      .WIDTH(width) \
  ) u_model ( \
      .clk(clk), \
      .ce_in(ce_in), \
      .we_in(we_in), \
      .addr_in(addr_in), \
      .wd_in(wd_in), \
      .rd_out(rd_out) \
  ); \
endmodule

`define DSY_FAKEREGFILE(name, depth, width) \
module name ( \
    wclk, \
    rclk, \
    wen_in, \
    waddr_in, \
    wdata_in, \
    wmask_in, \
    ren_in, \
    raddr_in, \
    rdata_out \
); \
  input wclk; \
  input rclk; \
  input wen_in; \
  input [$clog2(depth)-1:0] waddr_in; \
  input [width-1:0] wdata_in; \
  input [width-1:0] wmask_in; \
  input ren_in; \
  input [$clog2(depth)-1:0] raddr_in; \
  output [width-1:0] rdata_out; \
  dsy_fakeregfile_model #( \
      .DEPTH(depth), \
      .WIDTH(width) \
  ) u_model ( \
      .wclk(wclk), \
      .rclk(rclk), \
      .wen_in(wen_in), \
      .waddr_in(waddr_in), \
      .wdata_in(wdata_in), \
      .wmask_in(wmask_in), \
      .ren_in(ren_in), \
      .raddr_in(raddr_in), \
      .rdata_out(rdata_out) \
  ); \
endmodule

`DSY_FAKERAM(fakeram7_2048x39, 2048, 39)
`DSY_FAKERAM(fakeram7_256x32, 256, 32)
`DSY_FAKERAM(fakeram7_128x64, 128, 64)
`DSY_FAKERAM(fakeram7_64x256, 64, 256)
`DSY_FAKEREGFILE(fakeregfile_128x64, 128, 64)
`DSY_FAKEREGFILE(fakeregfile_64x64, 64, 64)
`DSY_FAKEREGFILE(fakeregfile_32x46, 32, 46)
