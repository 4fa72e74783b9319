// Synchronous FIFO in flops with registered count; push when full or pop when empty is an error
module dsy_fifo (
    clk,
    rst_n,
    push,
    push_data,
    pop,
    pop_data,
    empty,
    full,
    count
);

  parameter DEPTH = 4;
  parameter WIDTH = 8;
  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam CNT_W = $clog2(DEPTH + 1);

  input clk;
  input rst_n;
  input push;
  input [WIDTH-1:0] push_data;
  input pop;
  output [WIDTH-1:0] pop_data;
  output empty;
  output full;
  output [CNT_W-1:0] count;

  reg [WIDTH-1:0] slot_q[0:DEPTH-1];
  reg [PTR_W-1:0] rd_ptr_q;
  reg [PTR_W-1:0] wr_ptr_q;
  reg [CNT_W-1:0] count_q;

  // Pointers and count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= {PTR_W{1'b0}};
      wr_ptr_q <= {PTR_W{1'b0}};
      count_q <= {CNT_W{1'b0}};
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : rd_ptr_q + 1'b1;
      end
      count_q <= count_q + {{(CNT_W - 1) {1'b0}}, push} - {{(CNT_W - 1) {1'b0}}, pop};
    end
  end

  // Storage
  always @(posedge clk) begin
    if (push) begin
      slot_q[wr_ptr_q] <= push_data;
    end
  end

  assign pop_data = slot_q[rd_ptr_q];
  assign empty = (count_q == {CNT_W{1'b0}});
  assign full = (count_q == DEPTH[CNT_W-1:0]);
  assign count = count_q;

endmodule
