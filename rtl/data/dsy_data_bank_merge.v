// Correct stage and write stage of one data bank. We correct the four words, take any
// word that a write of this cycle or the cycle before has changed since the RAM read,
// merge the new bytes of a read-modify-write and register its write for the next cycle.
module dsy_data_bank_merge (
    clk,
    rst_n,
    op_valid_s2,
    op_rmw_s2,
    op_row_s2,
    op_mask_s2,
    op_check_s2,
    op_poison_s2,
    op_data_s2,
    raw_data_s2,
    syndrome_s2,
    at_valid_w,
    at_row_w,
    at_word_w,
    at_result_w,
    at_poison_w,
    out_data_s2,
    out_poison_s2,
    single_s2,
    uncorr_s2,
    wr_valid_w,
    wr_row_w,
    wr_wen_w,
    wr_cw_w
);

  parameter CAPACITY_KIB = 1024;
  parameter NUM_WAYS = 16;
  parameter NUM_PORTS = 8;
  parameter NUM_MSHRS = 128;
  parameter [7:0] POISON_CHECK = 8'h7f;

  `include "dsy_params.vh"
  `include "dsy_defs.vh"

  localparam WORD_CW = 72;

  // Clock and reset
  input clk;
  input rst_n;

  // Correct stage
  input op_valid_s2;
  input op_rmw_s2;
  input [BANK_ROW_W-1:0] op_row_s2;
  input [SECTOR_BYTES-1:0] op_mask_s2;
  input [4-1:0] op_check_s2;
  input [4-1:0] op_poison_s2;
  input [SECTOR_W-1:0] op_data_s2;
  input [SECTOR_W-1:0] raw_data_s2;
  input [32-1:0] syndrome_s2;

  // Atomic write of this cycle
  input at_valid_w;
  input [BANK_ROW_W-1:0] at_row_w;
  input [1:0] at_word_w;
  input [63:0] at_result_w;
  input at_poison_w;

  // Corrected and merged sector
  output [SECTOR_W-1:0] out_data_s2;
  output [4-1:0] out_poison_s2;
  output [4-1:0] single_s2;
  output [4-1:0] uncorr_s2;

  // Read-modify-write write stage
  output reg wr_valid_w;
  output reg [BANK_ROW_W-1:0] wr_row_w;
  output reg [4-1:0] wr_wen_w;
  output reg [4*WORD_CW-1:0] wr_cw_w;

  genvar gw;

  reg [SECTOR_W-1:0] wr_data_w;
  reg [4-1:0] wr_poison_w;

  reg last_valid_q;
  reg [BANK_ROW_W-1:0] last_row_q;
  reg [4-1:0] last_wen_q;
  reg [SECTOR_W-1:0] last_data_q;
  reg [4-1:0] last_poison_q;

  // The write of this cycle, from a read-modify-write or an atomic
  wire wv_valid;
  wire [BANK_ROW_W-1:0] wv_row;
  wire [4-1:0] wv_wen;
  wire [SECTOR_W-1:0] wv_data;
  wire [4-1:0] wv_poison;

  assign wv_valid = wr_valid_w || at_valid_w;
  assign wv_row = wr_valid_w ? wr_row_w : at_row_w;
  assign wv_wen = wr_valid_w ? wr_wen_w : (4'b0001 << at_word_w);
  assign wv_data = wr_valid_w ? wr_data_w : {4{at_result_w}};
  assign wv_poison = wr_valid_w ? wr_poison_w : {4{at_poison_w}};

  // Correct and modify, with forwarding from the two writes this operation's read missed.
  // A read-modify-write rewrites every word it corrected, and every uncorrectable word
  // it checked as the poison codeword, so the poison no longer depends on the flipped bits.
  wire [4*WORD_CW-1:0] out_cw_s2;
  wire [4-1:0] wen_s2;
  wire fwd_w_row;
  wire fwd_l_row;

  assign fwd_w_row = wv_valid && (wv_row == op_row_s2);
  assign fwd_l_row = last_valid_q && (last_row_q == op_row_s2);

  generate
    for (gw = 0; gw < 4; gw = gw + 1) begin : gen_fix
      wire fwd_w;
      wire fwd_l;
      wire [7:0] check_out;

      assign fwd_w = fwd_w_row && wv_wen[gw];
      assign fwd_l = fwd_l_row && last_wen_q[gw];

      dsy_data_word #(
          .POISON_CHECK(POISON_CHECK)
      ) u_word (
          .raw_data(raw_data_s2[64*gw+:64]),
          .syndrome(syndrome_s2[8*gw+:8]),
          .check_en(op_check_s2[gw]),
          .fwd_hit(fwd_w || fwd_l),
          .fwd_data(fwd_w ? wv_data[64*gw+:64] : last_data_q[64*gw+:64]),
          .fwd_poison(fwd_w ? wv_poison[gw] : last_poison_q[gw]),
          .new_data(op_data_s2[64*gw+:64]),
          .new_poison(op_poison_s2[gw]),
          .byte_mask(op_mask_s2[8*gw+:8]),
          .data_out(out_data_s2[64*gw+:64]),
          .check_out(check_out),
          .poison(out_poison_s2[gw]),
          .err_single(single_s2[gw]),
          .err_uncorr(uncorr_s2[gw])
      );

      assign out_cw_s2[WORD_CW*gw+:WORD_CW] = {check_out, out_data_s2[64*gw+:64]};
      assign wen_s2[gw] = op_rmw_s2 && ((|op_mask_s2[8*gw+:8]) || single_s2[gw] || uncorr_s2[gw]);
    end
  endgenerate

  // Write stage and the write before it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_w   <= 1'b0;
      last_valid_q <= 1'b0;
    end else begin
      wr_valid_w   <= op_valid_s2 && (|wen_s2);
      last_valid_q <= wv_valid;
    end
  end

  always @(posedge clk) begin
    wr_row_w <= op_row_s2;
    wr_wen_w <= wen_s2;
    wr_cw_w <= out_cw_s2;
    wr_data_w <= out_data_s2;
    wr_poison_w <= out_poison_s2;
    last_row_q <= wv_row;
    last_wen_q <= wv_wen;
    last_data_q <= wv_data;
    last_poison_q <= wv_poison;
  end

endmodule
