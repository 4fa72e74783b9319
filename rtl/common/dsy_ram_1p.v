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

`ifdef DSY_ASAP7_MACROS
  // Arrays over 4,096 bits become tiles of the platform's one-port macros; the
  // tile shape follows the depth so that few rows are wasted. From 256 to 2,047 rows
  // we use the 32-bit macro, so that a 72-bit codeword takes three narrow columns
  // where a 256-bit macro would leave most of its columns empty. The 8-bit macro of
  // 512 rows would waste none, but it is narrower than the power-strap pitch and the
  // power grid fails on it.
  localparam BITS = DEPTH * WIDTH;
  localparam USE_MACRO = (BITS > 4096);
  localparam TILE_DEPTH = (DEPTH >= 2048) ? 2048 : (DEPTH >= 256) ? 256 : (DEPTH >= 128) ? 128 : 64;
  localparam TILE_WIDTH = (TILE_DEPTH == 2048) ? 39 : (TILE_DEPTH == 256) ? 32 :
      (TILE_DEPTH == 128) ? 64 : 256;
  localparam TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  generate
    if (USE_MACRO) begin : g_macro
      wire [TILE_ADDR_W-1:0] tile_addr;
      wire [ROW_W-1:0] tile_row;
      wire [COLS*TILE_WIDTH-1:0] wdata_pad;
      wire [ROWS*COLS*TILE_WIDTH-1:0] rdata_tiles;
      reg [ROW_W-1:0] rd_row_q;
      genvar row;
      genvar col;

      if (ROWS > 1) begin : g_rows
        assign tile_row = addr[ADDR_W-1:TILE_ADDR_W];
        assign tile_addr = addr[TILE_ADDR_W-1:0];
      end else begin : g_one_row
        assign tile_row = 1'b0;
        assign tile_addr = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, addr};
      end
      assign wdata_pad = {{(COLS * TILE_WIDTH - WIDTH) {1'b0}}, wdata};

      always @(posedge clk) begin
        if (en && !we) begin
          rd_row_q <= tile_row;
        end
      end

      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          if (TILE_DEPTH == 2048) begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk(clk),
                .ce_in(en && (tile_row == row)),
                .we_in(we),
                .addr_in(tile_addr),
                .wd_in(wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out(rdata_tiles[(row*COLS+col)*TILE_WIDTH+:TILE_WIDTH])
            );
          end else if (TILE_DEPTH == 256) begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk(clk),
                .ce_in(en && (tile_row == row)),
                .we_in(we),
                .addr_in(tile_addr),
                .wd_in(wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out(rdata_tiles[(row*COLS+col)*TILE_WIDTH+:TILE_WIDTH])
            );
          end else if (TILE_DEPTH == 128) begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk(clk),
                .ce_in(en && (tile_row == row)),
                .we_in(we),
                .addr_in(tile_addr),
                .wd_in(wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out(rdata_tiles[(row*COLS+col)*TILE_WIDTH+:TILE_WIDTH])
            );
          end else begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk(clk),
                .ce_in(en && (tile_row == row)),
                .we_in(we),
                .addr_in(tile_addr),
                .wd_in(wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out(rdata_tiles[(row*COLS+col)*TILE_WIDTH+:TILE_WIDTH])
            );
          end
        end
      end

      assign rdata = rdata_tiles[rd_row_q*COLS*TILE_WIDTH+:WIDTH];
    end else begin : g_flops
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
    end
  endgenerate
`else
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
`endif

endmodule
