// Issue select of one data bank. Each cycle we pick the queue head, an aged scrub, MSHR
// work or a waiting scrub, and issue it unless the write stage owns the RAM port or an
// older read-modify-write or atomic of the same row is still in the way. A plain write
// is encoded here, because it writes the RAM in its issue cycle.
module dsy_data_bank_issue (
    head_valid,
    head_vic_step,
    head_rd,
    head_wr,
    head_rmw,
    head_at,
    head_row,
    head_mask,
    head_check,
    head_poison,
    head_data,
    head_idx,
    head_line,
    mop_cand_valid,
    mop_cand_idx,
    mop_cand_read,
    mop_cand_row,
    mop_cand_line,
    mop_cand_data,
    mop_cand_keep,
    mop_cand_poison,
    scrub_valid_q,
    scrub_aged,
    scrub_read_block,
    scrub_row,
    scrub_words,
    scrub_line,
    op_valid_s1,
    op_rmw_s1,
    op_at_s1,
    op_row_s1,
    op_valid_s2,
    op_rmw_s2,
    op_at_s2,
    op_row_s2,
    wr_valid_w,
    at_stage_valid,
    at_stage_rows,
    at_valid_w,
    issue,
    q_issue,
    mop_take,
    scrub_take,
    sel_read,
    sel_rmw,
    sel_wdirect,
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
    q_at_word,
    q_at_offset,
    direct_wen,
    direct_cw
);

  parameter CAPACITY_KIB = 1024;
  parameter NUM_WAYS = 16;
  parameter NUM_PORTS = 8;
  parameter NUM_MSHRS = 128;
  parameter MOP_W = 3;
  parameter IDX_W = 5;
  parameter [7:0] POISON_CHECK = 8'h7f;

  `include "dsy_params.vh"
  `include "dsy_defs.vh"

  localparam WORD_CW = 72;

  // Queue head
  input head_valid;
  input head_vic_step;
  input head_rd;
  input head_wr;
  input head_rmw;
  input head_at;
  input [BANK_ROW_W-1:0] head_row;
  input [SECTOR_BYTES-1:0] head_mask;
  input [4-1:0] head_check;
  input [4-1:0] head_poison;
  input [SECTOR_W-1:0] head_data;
  input [IDX_W-1:0] head_idx;
  input [LINE_W-1:0] head_line;

  // MSHR work offered by the fill table
  input mop_cand_valid;
  input [MOP_W-1:0] mop_cand_idx;
  input mop_cand_read;
  input [BANK_ROW_W-1:0] mop_cand_row;
  input [LINE_W-1:0] mop_cand_line;
  input [SECTOR_W-1:0] mop_cand_data;
  input [SECTOR_BYTES-1:0] mop_cand_keep;
  input [4-1:0] mop_cand_poison;

  // Oldest scrub
  input scrub_valid_q;
  input scrub_aged;
  input scrub_read_block;
  input [BANK_ROW_W-1:0] scrub_row;
  input [4-1:0] scrub_words;
  input [LINE_W-1:0] scrub_line;

  // Work in the read stages
  input op_valid_s1;
  input op_rmw_s1;
  input op_at_s1;
  input [BANK_ROW_W-1:0] op_row_s1;
  input op_valid_s2;
  input op_rmw_s2;
  input op_at_s2;
  input [BANK_ROW_W-1:0] op_row_s2;

  // Writes and atomics after the correct stage
  input wr_valid_w;
  input [2:0] at_stage_valid;
  input [3*BANK_ROW_W-1:0] at_stage_rows;
  input at_valid_w;

  // Issued operation
  output issue;
  output q_issue;
  output mop_take;
  output scrub_take;
  output reg sel_read;
  output reg sel_rmw;
  output reg sel_wdirect;
  output reg sel_is_scrub;
  output reg sel_at;
  output reg [1:0] sel_dest;
  output reg [BANK_ROW_W-1:0] sel_row;
  output reg [SECTOR_BYTES-1:0] sel_mask;
  output reg [4-1:0] sel_check;
  output reg [4-1:0] sel_poison;
  output reg [SECTOR_W-1:0] sel_data;
  output reg [IDX_W-1:0] sel_idx;
  output reg [LINE_W-1:0] sel_line;
  output reg [1:0] q_at_word;
  output reg [2:0] q_at_offset;

  // Plain write
  output [4-1:0] direct_wen;
  output [4*WORD_CW-1:0] direct_cw;

  integer w;
  genvar gw;

  // Victim read, then the entry's own access
  wire q_read;
  wire q_rmw;
  wire q_wdirect;
  wire q_at;
  wire [1:0] q_dest;

  assign q_read = head_vic_step || head_rd || head_at || (head_wr && head_rmw);
  assign q_rmw = !head_vic_step && head_wr && head_rmw;
  assign q_wdirect = !head_vic_step && head_wr && !head_rmw;
  assign q_at = !head_vic_step && head_at;
  assign q_dest = head_vic_step ? BANK_DEST_VIC : ((head_rd || head_at) ? BANK_DEST_RSP :
      BANK_DEST_NONE);

  // Word and byte offset of an atomic's operand within the sector
  always @(*) begin
    q_at_word   = 2'd0;
    q_at_offset = 3'd0;
    for (w = 3; w >= 0; w = w - 1) begin
      if (|head_mask[8*w+:8]) begin
        q_at_word = w[1:0];
      end
    end
    for (w = 7; w >= 0; w = w - 1) begin
      if (head_mask[8*q_at_word+w]) begin
        q_at_offset = w[2:0];
      end
    end
  end

  // MSHR operation
  wire [4-1:0] mop_keep_words;
  wire m_rmw;

  generate
    for (gw = 0; gw < 4; gw = gw + 1) begin : gen_keep
      assign mop_keep_words[gw] = |mop_cand_keep[8*gw+:8];
    end
  endgenerate

  assign m_rmw = !mop_cand_read && (|mop_cand_keep);

  // A read that may queue a scrub waits while the scrub queue is short of room
  wire head_ok = head_valid && !(q_read && !q_rmw && scrub_read_block);
  wire mop_ok = mop_cand_valid && !(mop_cand_read && scrub_read_block);

  // Select: queue, aged scrub, MSHR work, scrub
  wire sel_queue;
  wire sel_mop;
  wire sel_scrub;
  wire sel_valid;

  assign sel_queue = head_ok;
  assign sel_scrub = !head_ok && scrub_valid_q && (scrub_aged || !mop_ok || head_valid);
  assign sel_mop   = !head_ok && !head_valid && !sel_scrub && mop_ok;
  assign sel_valid = sel_queue || sel_scrub || sel_mop;

  always @(*) begin
    if (sel_queue) begin
      sel_read = q_read;
      sel_rmw = q_rmw;
      sel_wdirect = q_wdirect;
      sel_is_scrub = 1'b0;
      sel_at = q_at;
      sel_dest = q_dest;
      sel_row = head_row;
      sel_mask = q_wdirect || q_rmw ? head_mask : {SECTOR_BYTES{1'b0}};
      sel_check = head_check;
      sel_poison = head_poison;
      sel_data = head_data;
      sel_idx = head_idx;
      sel_line = head_line;
    end else if (sel_mop) begin
      sel_read = mop_cand_read || m_rmw;
      sel_rmw = m_rmw;
      sel_wdirect = !mop_cand_read && !m_rmw;
      sel_is_scrub = 1'b0;
      sel_at = 1'b0;
      sel_dest = BANK_DEST_MOP;
      sel_row = mop_cand_row;
      sel_mask = mop_cand_read ? {SECTOR_BYTES{1'b0}} : ~mop_cand_keep;
      sel_check = mop_cand_read ? 4'hf : mop_keep_words;
      sel_poison = mop_cand_poison;
      sel_data = mop_cand_data;
      sel_idx = {{(IDX_W - MOP_W) {1'b0}}, mop_cand_idx};
      sel_line = mop_cand_line;
    end else begin
      sel_read = 1'b1;
      sel_rmw = 1'b1;
      sel_wdirect = 1'b0;
      sel_is_scrub = 1'b1;
      sel_at = 1'b0;
      sel_dest = BANK_DEST_NONE;
      sel_row = scrub_row;
      sel_mask = {SECTOR_BYTES{1'b0}};
      sel_check = scrub_words;
      sel_poison = 4'd0;
      sel_data = {SECTOR_W{1'b0}};
      sel_idx = {IDX_W{1'b0}};
      sel_line = scrub_line;
    end
  end

  // Rows are compared per source, ahead of the select, to keep the issue path short
  wire hazard;
  wire hazard_queue;
  wire hazard_mop;
  wire hazard_scrub;
  wire rmw_queue;
  wire rmw_mop;

  assign rmw_queue = (op_valid_s1 && op_rmw_s1 && (op_row_s1 == head_row)) ||
      (op_valid_s2 && op_rmw_s2 && (op_row_s2 == head_row));
  assign rmw_mop = (op_valid_s1 && op_rmw_s1 && (op_row_s1 == mop_cand_row)) ||
      (op_valid_s2 && op_rmw_s2 && (op_row_s2 == mop_cand_row));

  // An atomic's new word is forwarded from the write stage to a read whose correct stage
  // is not earlier than that write, so a read of the row waits while the atomic is
  // between its read and the first ALU stage. A plain write of the row waits until the
  // atomic has written, and a read-modify-write never issues while an atomic is in the
  // first ALU stage, because both would write in the same cycle.
  localparam AT_STAGES = 5;
  localparam AT_READ_STAGES = 3;

  wire at_valid_a1 = at_stage_valid[0];
  wire [AT_STAGES-1:0] at_live;
  wire [AT_STAGES*BANK_ROW_W-1:0] at_rows;
  reg [AT_STAGES-1:0] at_hit_queue;
  reg [AT_STAGES-1:0] at_hit_mop;
  reg [AT_READ_STAGES-1:0] at_hit_scrub;
  integer st;

  assign at_live = {at_stage_valid, op_valid_s2 && op_at_s2, op_valid_s1 && op_at_s1};
  assign at_rows = {at_stage_rows, op_row_s2, op_row_s1};

  always @(*) begin
    for (st = 0; st < AT_STAGES; st = st + 1) begin
      at_hit_queue[st] = at_live[st] && (at_rows[BANK_ROW_W*st+:BANK_ROW_W] == head_row);
      at_hit_mop[st]   = at_live[st] && (at_rows[BANK_ROW_W*st+:BANK_ROW_W] == mop_cand_row);
    end
    for (st = 0; st < AT_READ_STAGES; st = st + 1) begin
      at_hit_scrub[st] = at_live[st] && (at_rows[BANK_ROW_W*st+:BANK_ROW_W] == scrub_row);
    end
  end

  assign hazard_queue = q_wdirect ? (rmw_queue || (|at_hit_queue)) :
      ((|at_hit_queue[AT_READ_STAGES-1:0]) || (q_rmw && at_valid_a1));
  assign hazard_mop = (!mop_cand_read && !m_rmw) ? (rmw_mop || (|at_hit_mop)) :
      ((|at_hit_mop[AT_READ_STAGES-1:0]) || (m_rmw && at_valid_a1));
  assign hazard_scrub = (|at_hit_scrub) || at_valid_a1;
  assign hazard = sel_queue ? hazard_queue : (sel_mop ? hazard_mop : (sel_scrub && hazard_scrub));

  // The port is the write stage's while it holds a write
  assign issue = sel_valid && !wr_valid_w && !at_valid_w && !hazard;

  assign q_issue = issue && sel_queue;
  assign mop_take = issue && sel_mop;
  assign scrub_take = issue && sel_scrub;

  // Plain write codewords
  generate
    for (gw = 0; gw < 4; gw = gw + 1) begin : gen_direct
      wire [63:0] word_data;
      wire [ 7:0] word_check;
      reg  [63:0] byte_keep;

      always @(*) begin : expand
        integer k;
        for (k = 0; k < 8; k = k + 1) begin
          byte_keep[8*k+:8] = {8{sel_mask[8*gw+k]}};
        end
      end

      assign word_data = sel_data[64*gw+:64] & byte_keep;

      dsy_secded_enc u_enc (
          .data (word_data),
          .check(word_check)
      );

      assign direct_wen[gw] = |sel_mask[8*gw+:8];
      assign direct_cw[WORD_CW*gw+:WORD_CW] = {
        word_check ^ (sel_poison[gw] ? POISON_CHECK : 8'h00), word_data
      };
    end
  endgenerate

endmodule
