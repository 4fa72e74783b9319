// RAM read and syndrome stages of one data bank
module dsy_data_bank_read (
    clk,
    rst_n,
    issue,
    sel_read,
    sel_rmw,
    sel_is_scrub,
    sel_at,
    sel_dest,
    sel_row,
    sel_mask,
    sel_check,
    sel_poison,
    sel_data,
    sel_idx,
    sel_line,
    head_aop,
    head_atype,
    q_at_word,
    q_at_offset,
    ram_rdata,
    op_valid_s1,
    op_rmw_s1,
    op_at_s1,
    op_row_s1,
    op_valid_s2,
    op_read_s2,
    op_rmw_s2,
    op_scrub_s2,
    op_at_s2,
    op_aop_s2,
    op_atype_s2,
    op_word_s2,
    op_offset_s2,
    op_dest_s2,
    op_row_s2,
    op_mask_s2,
    op_check_s2,
    op_poison_s2,
    op_data_s2,
    op_idx_s2,
    op_line_s2,
    raw_data_s2,
    syndrome_s2
);

  parameter CAPACITY_KIB = 1024;
  parameter NUM_WAYS = 16;
  parameter NUM_PORTS = 8;
  parameter NUM_MSHRS = 128;
  parameter IDX_W = 5;

  `include "dsy_params.vh"
  `include "dsy_defs.vh"

  localparam WORD_CW = 72;

  // Clock and reset
  input clk;
  input rst_n;

  // Issued operation
  input issue;
  input sel_read;
  input sel_rmw;
  input sel_is_scrub;
  input sel_at;
  input [1:0] sel_dest;
  input [BANK_ROW_W-1:0] sel_row;
  input [SECTOR_BYTES-1:0] sel_mask;
  input [4-1:0] sel_check;
  input [4-1:0] sel_poison;
  input [SECTOR_W-1:0] sel_data;
  input [IDX_W-1:0] sel_idx;
  input [LINE_W-1:0] sel_line;
  input [AOP_W-1:0] head_aop;
  input [ATYPE_W-1:0] head_atype;
  input [1:0] q_at_word;
  input [2:0] q_at_offset;

  // RAM read data
  input [4*WORD_CW-1:0] ram_rdata;

  // Syndrome stage
  output reg op_valid_s1;
  output reg op_rmw_s1;
  output reg op_at_s1;
  output reg [BANK_ROW_W-1:0] op_row_s1;

  // Correct stage
  output reg op_valid_s2;
  output reg op_read_s2;
  output reg op_rmw_s2;
  output reg op_scrub_s2;
  output reg op_at_s2;
  output reg [AOP_W-1:0] op_aop_s2;
  output reg [ATYPE_W-1:0] op_atype_s2;
  output reg [1:0] op_word_s2;
  output reg [2:0] op_offset_s2;
  output reg [1:0] op_dest_s2;
  output reg [BANK_ROW_W-1:0] op_row_s2;
  output reg [SECTOR_BYTES-1:0] op_mask_s2;
  output reg [4-1:0] op_check_s2;
  output reg [4-1:0] op_poison_s2;
  output reg [SECTOR_W-1:0] op_data_s2;
  output reg [IDX_W-1:0] op_idx_s2;
  output reg [LINE_W-1:0] op_line_s2;
  output reg [SECTOR_W-1:0] raw_data_s2;
  output reg [32-1:0] syndrome_s2;

  integer w;
  genvar gw;

  reg op_read_s1;
  reg op_scrub_s1;
  reg [AOP_W-1:0] op_aop_s1;
  reg [ATYPE_W-1:0] op_atype_s1;
  reg [1:0] op_word_s1;
  reg [2:0] op_offset_s1;
  reg [1:0] op_dest_s1;
  reg [SECTOR_BYTES-1:0] op_mask_s1;
  reg [4-1:0] op_check_s1;
  reg [4-1:0] op_poison_s1;
  reg [SECTOR_W-1:0] op_data_s1;
  reg [IDX_W-1:0] op_idx_s1;
  reg [LINE_W-1:0] op_line_s1;

  // Issue to syndrome stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_s1 <= 1'b0;
    end else begin
      op_valid_s1 <= issue;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      op_read_s1 <= sel_read;
      op_rmw_s1 <= sel_rmw;
      op_scrub_s1 <= sel_is_scrub;
      op_at_s1 <= sel_at;
      op_aop_s1 <= head_aop;
      op_atype_s1 <= head_atype;
      op_word_s1 <= q_at_word;
      op_offset_s1 <= q_at_offset;
      op_dest_s1 <= sel_dest;
      op_row_s1 <= sel_row;
      op_mask_s1 <= sel_mask;
      op_check_s1 <= sel_read ? sel_check : 4'd0;
      op_poison_s1 <= sel_poison;
      op_data_s1 <= sel_data;
      op_idx_s1 <= sel_idx;
      op_line_s1 <= sel_line;
    end
  end

  // Syndromes
  wire [32-1:0] syndrome_s1;

  generate
    for (gw = 0; gw < 4; gw = gw + 1) begin : gen_syn
      wire [7:0] check_calc;

      dsy_secded_enc u_enc (
          .data (ram_rdata[WORD_CW*gw+:64]),
          .check(check_calc)
      );

      assign syndrome_s1[8*gw+:8] = check_calc ^ ram_rdata[WORD_CW*gw+64+:8];
    end
  endgenerate

  // Syndrome to correct stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_s2 <= 1'b0;
    end else begin
      op_valid_s2 <= op_valid_s1;
    end
  end

  always @(posedge clk) begin
    if (op_valid_s1) begin
      op_read_s2 <= op_read_s1;
      op_rmw_s2 <= op_rmw_s1;
      op_scrub_s2 <= op_scrub_s1;
      op_at_s2 <= op_at_s1;
      op_aop_s2 <= op_aop_s1;
      op_atype_s2 <= op_atype_s1;
      op_word_s2 <= op_word_s1;
      op_offset_s2 <= op_offset_s1;
      op_dest_s2 <= op_dest_s1;
      op_row_s2 <= op_row_s1;
      op_mask_s2 <= op_mask_s1;
      op_check_s2 <= op_check_s1;
      op_poison_s2 <= op_poison_s1;
      op_data_s2 <= op_data_s1;
      op_idx_s2 <= op_idx_s1;
      op_line_s2 <= op_line_s1;
      for (w = 0; w < 4; w = w + 1) begin
        raw_data_s2[64*w+:64] <= ram_rdata[WORD_CW*w+:64];
      end
      syndrome_s2 <= syndrome_s1;
    end
  end

endmodule
