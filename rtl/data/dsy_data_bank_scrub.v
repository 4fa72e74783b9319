// Scrub queue of one data bank. A plain read that corrects a word queues its row here,
// or adds the word to a waiting scrub of that row, and the issue stage later runs the
// row as a read-modify-write that rewrites the corrected words. The oldest scrub sits
// at position 0 and ages while it waits. Each scrub keeps the line of its latest read,
// so that an error the scrub itself finds is logged with an address.
module dsy_data_bank_scrub (
    clk,
    rst_n,
    op_valid_s2,
    op_read_s2,
    op_rmw_s2,
    op_at_s2,
    op_row_s2,
    op_line_s2,
    single_s2,
    scrub_take,
    scrub_valid_q,
    scrub_aged,
    scrub_read_block,
    scrub_row,
    scrub_words,
    scrub_line
);

  parameter CAPACITY_KIB = 1024;
  parameter NUM_WAYS = 16;
  parameter NUM_PORTS = 8;
  parameter NUM_MSHRS = 128;
  parameter SCRUB_WAIT = 64;
  parameter SCRUB_DEPTH = 4;

  `include "dsy_params.vh"

  localparam SCRUB_AGE_W = $clog2(SCRUB_WAIT + 1);
  localparam SCRUB_CNT_W = $clog2(SCRUB_DEPTH + 1);
  localparam [SCRUB_CNT_W-1:0] SCRUB_ROOM = SCRUB_DEPTH - 3;

  // Clock and reset
  input clk;
  input rst_n;

  // Correct stage
  input op_valid_s2;
  input op_read_s2;
  input op_rmw_s2;
  input op_at_s2;
  input [BANK_ROW_W-1:0] op_row_s2;
  input [LINE_W-1:0] op_line_s2;
  input [4-1:0] single_s2;

  // Oldest scrub, and its issue
  input scrub_take;
  output scrub_valid_q;
  output scrub_aged;
  output scrub_read_block;
  output [BANK_ROW_W-1:0] scrub_row;
  output [4-1:0] scrub_words;
  output [LINE_W-1:0] scrub_line;

  integer q;

  reg [SCRUB_CNT_W-1:0] scrub_count_q;
  reg [BANK_ROW_W-1:0] scrub_row_q[0:SCRUB_DEPTH-1];
  reg [4-1:0] scrub_words_q[0:SCRUB_DEPTH-1];
  reg [LINE_W-1:0] scrub_line_q[0:SCRUB_DEPTH-1];
  reg [SCRUB_AGE_W-1:0] scrub_age_q;

  assign scrub_valid_q = (scrub_count_q != {SCRUB_CNT_W{1'b0}});
  assign scrub_aged = scrub_valid_q && (scrub_age_q == SCRUB_WAIT[SCRUB_AGE_W-1:0]);
  assign scrub_row = scrub_row_q[0];
  assign scrub_words = scrub_words_q[0];
  assign scrub_line = scrub_line_q[0];

  // A plain read can find a correctable error and add a scrub three cycles later. It
  // issues only while the queue has room for itself and the two reads ahead of it, and
  // the scrubs drain while it waits, so no scrub is ever dropped.
  assign scrub_read_block = (scrub_count_q > SCRUB_ROOM);

  // Words corrected on a plain read
  wire scrub_new;

  assign scrub_new = op_valid_s2 && op_read_s2 && !op_rmw_s2 && !op_at_s2 && (|single_s2);

  // A row already queued takes the new words, except the head as it issues
  reg [SCRUB_DEPTH-1:0] scrub_hit;

  always @(*) begin
    for (q = 0; q < SCRUB_DEPTH; q = q + 1) begin
      scrub_hit[q] = (q < scrub_count_q) && (scrub_row_q[q] == op_row_s2) &&
          !(scrub_take && (q == 0));
    end
  end

  wire scrub_push = scrub_new && !(|scrub_hit);
  wire [SCRUB_CNT_W-1:0] scrub_slot = scrub_count_q - {{(SCRUB_CNT_W - 1) {1'b0}}, scrub_take};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_count_q <= {SCRUB_CNT_W{1'b0}};
      scrub_age_q   <= {SCRUB_AGE_W{1'b0}};
    end else begin
      scrub_count_q <= scrub_slot + {{(SCRUB_CNT_W - 1) {1'b0}}, scrub_push};
      if (scrub_take || !scrub_valid_q) begin
        scrub_age_q <= {SCRUB_AGE_W{1'b0}};
      end else if (!scrub_aged) begin
        scrub_age_q <= scrub_age_q + 1'b1;
      end
    end
  end

  // Entries move down by one as the head issues, and a new row goes in behind them
  reg [BANK_ROW_W-1:0] scrub_row_d[0:SCRUB_DEPTH];
  reg [4-1:0] scrub_words_d[0:SCRUB_DEPTH];
  reg [LINE_W-1:0] scrub_line_d[0:SCRUB_DEPTH];

  always @(*) begin
    for (q = 0; q < SCRUB_DEPTH; q = q + 1) begin
      scrub_row_d[q]   = scrub_row_q[q];
      scrub_words_d[q] = scrub_words_q[q] | ((scrub_new && scrub_hit[q]) ? single_s2 : 4'd0);
      scrub_line_d[q]  = (scrub_new && scrub_hit[q]) ? op_line_s2 : scrub_line_q[q];
    end
    scrub_row_d[SCRUB_DEPTH]   = op_row_s2;
    scrub_words_d[SCRUB_DEPTH] = single_s2;
    scrub_line_d[SCRUB_DEPTH]  = op_line_s2;
  end

  always @(posedge clk) begin
    for (q = 0; q < SCRUB_DEPTH; q = q + 1) begin
      if (scrub_push && (scrub_slot == q[SCRUB_CNT_W-1:0])) begin
        scrub_row_q[q]   <= op_row_s2;
        scrub_words_q[q] <= single_s2;
        scrub_line_q[q]  <= op_line_s2;
      end else if (scrub_take) begin
        scrub_row_q[q]   <= scrub_row_d[q+1];
        scrub_words_q[q] <= scrub_words_d[q+1];
        scrub_line_q[q]  <= scrub_line_d[q+1];
      end else begin
        scrub_row_q[q]   <= scrub_row_d[q];
        scrub_words_q[q] <= scrub_words_d[q];
        scrub_line_q[q]  <= scrub_line_d[q];
      end
    end
  end

endmodule
