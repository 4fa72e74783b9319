// Atomic back end of one data bank: the ALU, the row, word and poison of every atomic in
// its stages, and the codeword it writes. The bank reads the stage state to hold back
// work on a row whose atomic result cannot be forwarded yet.
module dsy_atomic_stage (
    clk,
    rst_n,
    in_valid,
    in_row,
    in_word,
    in_poison,
    in_aop,
    in_atype,
    in_offset,
    in_old,
    in_operand,
    in_cmp,
    stage_valid,
    stage_rows,
    wr_valid,
    wr_row,
    wr_word,
    wr_data,
    wr_poison,
    wr_cw
);

  parameter ROW_W = 12;
  parameter [7:0] POISON_CHECK = 8'h7f;

  `include "dsy_defs.vh"

  localparam STAGES = 3;

  input clk;
  input rst_n;

  // Atomic leaving the bank's correct stage
  input in_valid;
  input [ROW_W-1:0] in_row;
  input [1:0] in_word;
  input in_poison;
  input [AOP_W-1:0] in_aop;
  input [ATYPE_W-1:0] in_atype;
  input [2:0] in_offset;
  input [63:0] in_old;
  input [63:0] in_operand;
  input [63:0] in_cmp;

  // Atomics in ALU stages 1 to 3, stage 1 lowest
  output [STAGES-1:0] stage_valid;
  output [STAGES*ROW_W-1:0] stage_rows;

  // Write of this cycle
  output wr_valid;
  output [ROW_W-1:0] wr_row;
  output [1:0] wr_word;
  output [63:0] wr_data;
  output wr_poison;
  output [71:0] wr_cw;

  // ALU
  dsy_atomic_alu u_alu (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_aop(in_aop),
      .in_atype(in_atype),
      .in_offset(in_offset),
      .in_old(in_old),
      .in_operand(in_operand),
      .in_cmp(in_cmp),
      .out_valid(wr_valid),
      .out_word(wr_data)
  );

  // Row, word and poison alongside the ALU
  reg at_valid_a1;
  reg at_valid_a2;
  reg at_valid_a3;
  reg [ROW_W-1:0] at_row_a1;
  reg [ROW_W-1:0] at_row_a2;
  reg [ROW_W-1:0] at_row_a3;
  reg [ROW_W-1:0] at_row_w;
  reg [1:0] at_word_a1;
  reg [1:0] at_word_a2;
  reg [1:0] at_word_a3;
  reg [1:0] at_word_w;
  reg at_poison_a1;
  reg at_poison_a2;
  reg at_poison_a3;
  reg at_poison_w;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      at_valid_a1 <= 1'b0;
      at_valid_a2 <= 1'b0;
      at_valid_a3 <= 1'b0;
    end else begin
      at_valid_a1 <= in_valid;
      at_valid_a2 <= at_valid_a1;
      at_valid_a3 <= at_valid_a2;
    end
  end

  always @(posedge clk) begin
    at_row_a1 <= in_row;
    at_row_a2 <= at_row_a1;
    at_row_a3 <= at_row_a2;
    at_row_w <= at_row_a3;
    at_word_a1 <= in_word;
    at_word_a2 <= at_word_a1;
    at_word_a3 <= at_word_a2;
    at_word_w <= at_word_a3;
    at_poison_a1 <= in_poison;
    at_poison_a2 <= at_poison_a1;
    at_poison_a3 <= at_poison_a2;
    at_poison_w <= at_poison_a3;
  end

  assign stage_valid = {at_valid_a3, at_valid_a2, at_valid_a1};
  assign stage_rows  = {at_row_a3, at_row_a2, at_row_a1};

  // Codeword, with the poison check bits when the old word was uncorrectable
  wire [7:0] at_check_w;

  dsy_secded_enc u_enc (
      .data (wr_data),
      .check(at_check_w)
  );

  assign wr_row = at_row_w;
  assign wr_word = at_word_w;
  assign wr_poison = at_poison_w;
  assign wr_cw = {at_check_w ^ (at_poison_w ? POISON_CHECK : 8'h00), wr_data};

endmodule
