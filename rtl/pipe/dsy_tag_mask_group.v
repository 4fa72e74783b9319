// Byte-valid mask RAMs of a group of ways, with the group's registered pick of one mask
module dsy_tag_mask_group (
    clk,
    rst_n,
    we,
    wr_set_next,
    wdata,
    rd_valid_next,
    rd_set_next,
    way_sel,
    mask
);

  parameter NUM_SETS = 512;
  parameter GROUP_WAYS = 4;
  localparam SET_W = $clog2(NUM_SETS);
  localparam MASK_W = 128;

  input clk;
  input rst_n;
  input [GROUP_WAYS-1:0] we;
  input [SET_W-1:0] wr_set_next;
  input [MASK_W-1:0] wdata;
  input rd_valid_next;
  input [SET_W-1:0] rd_set_next;
  input [GROUP_WAYS-1:0] way_sel;
  output [MASK_W-1:0] mask;

  wire [GROUP_WAYS*MASK_W-1:0] rdata_ways;

  genvar gw;
  generate
    for (gw = 0; gw < GROUP_WAYS; gw = gw + 1) begin : g_way
      reg [SET_W-1:0] wr_set_q;
      reg [SET_W-1:0] rd_set_q;
      reg rd_valid_q;

      // Each way keeps its own copies of the RAM addresses and the read enable, because
      // one register cannot drive the pins of every macro in time. The keep attribute
      // stops synthesis from merging the copies.
      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wr_set_q   <= {SET_W{1'b0}};
          rd_valid_q <= 1'b0;
        end else begin
          wr_set_q   <= wr_set_next;
          rd_valid_q <= rd_valid_next;
        end
      end

      (* keep *)
      always @(posedge clk) begin
        rd_set_q <= rd_set_next;
      end

      dsy_ram_1r1w #(
          .DEPTH(NUM_SETS),
          .WIDTH(MASK_W)
      ) u_mask_ram (
          .clk(clk),
          .we(we[gw]),
          .waddr(wr_set_q),
          .wdata(wdata),
          .re(rd_valid_q),
          .raddr(rd_set_q),
          .rdata(rdata_ways[gw*MASK_W+:MASK_W])
      );
    end
  endgenerate

  // Pick the selected way's mask and register it here, so that one mask per group leaves
  // the group instead of every way's read data
  reg [MASK_W-1:0] pick;
  reg [MASK_W-1:0] mask_q;
  integer w;

  always @(*) begin
    pick = {MASK_W{1'b0}};
    for (w = 0; w < GROUP_WAYS; w = w + 1) begin
      if (way_sel[w]) begin
        pick = pick | rdata_ways[w*MASK_W+:MASK_W];
      end
    end
  end

  always @(posedge clk) begin
    mask_q <= pick;
  end

  assign mask = mask_q;

endmodule
