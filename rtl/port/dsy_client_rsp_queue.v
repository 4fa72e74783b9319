// Response queue in a 1R1W RAM whose read register serves as the head entry
module dsy_client_rsp_queue (
    clk,
    rst_n,
    push,
    push_data,
    pop,
    head_valid,
    head_data
);

  parameter DEPTH = 16;
  parameter WIDTH = 8;
  localparam PTR_W = $clog2(DEPTH);
  localparam CNT_W = $clog2(DEPTH + 1);

  input clk;
  input rst_n;
  input push;
  input [WIDTH-1:0] push_data;
  input pop;
  output head_valid;
  output [WIDTH-1:0] head_data;

  reg [PTR_W-1:0] wr_ptr_q;
  reg [PTR_W-1:0] rd_ptr_q;
  reg [CNT_W-1:0] stored_q;
  reg head_valid_q;

  // An entry becomes readable the cycle after its write, since stored_q counts it from then
  wire read = (stored_q != {CNT_W{1'b0}}) && (!head_valid_q || pop);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {PTR_W{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
      stored_q <= {CNT_W{1'b0}};
      head_valid_q <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (read) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      stored_q <= stored_q + {{(CNT_W - 1) {1'b0}}, push} - {{(CNT_W - 1) {1'b0}}, read};
      if (read) begin
        head_valid_q <= 1'b1;
      end else if (pop) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  dsy_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk(clk),
      .we(push),
      .waddr(wr_ptr_q),
      .wdata(push_data),
      .re(read),
      .raddr(rd_ptr_q),
      .rdata(head_data)
  );

  assign head_valid = head_valid_q;

endmodule
