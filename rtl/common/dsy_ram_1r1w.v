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

`ifdef DSY_ASAP7_MACROS
  // Arrays over 4,096 bits become tiles of the platform's register-file macros. We map
  // arrays of 16 rows or more from 2,048 bits as well, because flops and a read mux
  // take about ten times the macro's area there.
  localparam BITS = DEPTH * WIDTH;
  localparam USE_MACRO = (BITS > 4096) || ((DEPTH >= 16) && (BITS >= 2048));
  localparam TILE_DEPTH = (DEPTH >= 128) ? 128 : (DEPTH >= 64) ? 64 : 32;
  localparam TILE_WIDTH = (TILE_DEPTH == 32) ? 46 : 64;
  localparam TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  generate
    if (USE_MACRO) begin : g_macro
      wire [ROW_W-1:0] wr_row;
      wire [ROW_W-1:0] rd_row;
      wire [COLS*TILE_WIDTH-1:0] wdata_pad;
      wire [ROWS*COLS*TILE_WIDTH-1:0] rdata_tiles;
      reg [ROW_W-1:0] rd_row_q;
      genvar row;
      genvar col;

      wire [TILE_ADDR_W-1:0] wr_tile_addr;
      wire [TILE_ADDR_W-1:0] rd_tile_addr;

      if (ROWS > 1) begin : g_rows
        assign wr_row = waddr[ADDR_W-1:TILE_ADDR_W];
        assign rd_row = raddr[ADDR_W-1:TILE_ADDR_W];
        assign wr_tile_addr = waddr[TILE_ADDR_W-1:0];
        assign rd_tile_addr = raddr[TILE_ADDR_W-1:0];
      end else begin : g_one_row
        assign wr_row = 1'b0;
        assign rd_row = 1'b0;
        assign wr_tile_addr = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, waddr};
        assign rd_tile_addr = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, raddr};
      end
      assign wdata_pad = {{(COLS * TILE_WIDTH - WIDTH) {1'b0}}, wdata};

      always @(posedge clk) begin
        if (re) begin
          rd_row_q <= rd_row;
        end
      end

      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          if (TILE_DEPTH == 128) begin : g_128x64
            fakeregfile_128x64 u_macro (
                .wclk(clk),
                .rclk(clk),
                .wen_in(we && (wr_row == row)),
                .waddr_in(wr_tile_addr),
                .wdata_in(wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in({TILE_WIDTH{1'b1}}),
                .ren_in(re && (rd_row == row)),
                .raddr_in(rd_tile_addr),
                .rdata_out(rdata_tiles[(row*COLS+col)*TILE_WIDTH+:TILE_WIDTH])
            );
          end else if (TILE_DEPTH == 64) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .wclk(clk),
                .rclk(clk),
                .wen_in(we && (wr_row == row)),
                .waddr_in(wr_tile_addr),
                .wdata_in(wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in({TILE_WIDTH{1'b1}}),
                .ren_in(re && (rd_row == row)),
                .raddr_in(rd_tile_addr),
                .rdata_out(rdata_tiles[(row*COLS+col)*TILE_WIDTH+:TILE_WIDTH])
            );
          end else begin : g_32x46
            fakeregfile_32x46 u_macro (
                .wclk(clk),
                .rclk(clk),
                .wen_in(we && (wr_row == row)),
                .waddr_in(wr_tile_addr),
                .wdata_in(wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in({TILE_WIDTH{1'b1}}),
                .ren_in(re && (rd_row == row)),
                .raddr_in(rd_tile_addr),
                .rdata_out(rdata_tiles[(row*COLS+col)*TILE_WIDTH+:TILE_WIDTH])
            );
          end
        end
      end

      assign rdata = rdata_tiles[rd_row_q*COLS*TILE_WIDTH+:WIDTH];
    end else begin : g_flops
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
    end
  endgenerate
`else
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
`endif

endmodule
