// Memory read issue for the MSHR file: half-line fetches in request order
module dsy_mshr_fetch (
    clk,
    rst_n,
    req_valid,
    req_entry,
    req_halves,
    ent_line,
    ent_part,
    rd_valid,
    rd_ready,
    rd_id,
    rd_line,
    rd_half,
    rd_part
);

  parameter CAPACITY_KIB = 1024;
  parameter NUM_WAYS = 16;
  parameter NUM_PORTS = 8;
  parameter NUM_MSHRS = 128;

  `include "dsy_params.vh"
  `include "dsy_defs.vh"

  // An entry asks at most twice in its life (allocation, then the other half), so
  // the queue never overflows.
  localparam QUEUE_DEPTH = 2 * NUM_MSHRS;
  localparam QUEUE_W = MSHR_W + 2;
  localparam QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);

  input clk;
  input rst_n;

  // Fetch requests from allocations and merges
  input req_valid;
  input [MSHR_W-1:0] req_entry;
  input [2-1:0] req_halves;

  // Entry fields
  input [NUM_MSHRS*LINE_W-1:0] ent_line;
  input [NUM_MSHRS*PART_W-1:0] ent_part;

  // Memory reads
  output rd_valid;
  input rd_ready;
  output [MEM_ID_W-1:0] rd_id;
  output [LINE_W-1:0] rd_line;
  output rd_half;
  output [PART_W-1:0] rd_part;

  wire queue_empty;
  wire queue_full;
  wire [QUEUE_CNT_W-1:0] queue_count;
  wire [QUEUE_W-1:0] queue_head;
  wire queue_pop;

  dsy_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(QUEUE_W)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(req_valid),
      .push_data({req_entry, req_halves}),
      .pop(queue_pop),
      .pop_data(queue_head),
      .empty(queue_empty),
      .full(queue_full),
      .count(queue_count)
  );

  // Head request, one half per read
  reg [2-1:0] issued_q;
  wire [MSHR_W-1:0] head_entry = queue_head[QUEUE_W-1:2];
  wire [2-1:0] head_left = queue_head[1:0] & ~issued_q;
  wire head_half = ~head_left[0];
  wire head_last = ~(head_left[0] & head_left[1]);

  // Output register
  reg out_valid_q;
  reg [MSHR_W-1:0] out_entry_q;
  reg out_half_q;
  reg [LINE_W-1:0] out_line_q;
  reg [PART_W-1:0] out_part_q;

  wire out_load = ~queue_empty & (~out_valid_q | rd_ready);
  assign queue_pop = out_load & head_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= 2'b00;
      out_valid_q <= 1'b0;
    end else begin
      if (out_load) begin
        issued_q <= head_last ? 2'b00 : (issued_q | 2'b01);
      end
      if (out_load) begin
        out_valid_q <= 1'b1;
      end else if (rd_ready) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (out_load) begin
      out_entry_q <= head_entry;
      out_half_q  <= head_half;
      out_line_q  <= ent_line[head_entry*LINE_W+:LINE_W];
      out_part_q  <= ent_part[head_entry*PART_W+:PART_W];
    end
  end

  assign rd_valid = out_valid_q;
  assign rd_id = {{(MEM_ID_W - MSHR_W - 1) {1'b0}}, out_entry_q, out_half_q};
  assign rd_line = out_line_q;
  assign rd_half = out_half_q;
  assign rd_part = out_part_q;

  // Queue status not needed here
  wire unused_status = &{1'b0, queue_full, queue_count};

endmodule
