// One data bank: an in-order queue of commit-stage work, the RAM, and a three-stage
// read pipeline (RAM read, syndrome, correct and modify) with the write of a
// read-modify-write three cycles after its read. An atomic reads like a read, passes its
// corrected old word through the atomic ALU and writes six cycles after its read. MSHR
// work and scrubs use cycles in which the queue is empty. Reads issued before a pending
// write take its words from the write stage, and a plain write waits for it.
module dsy_data_bank (
    clk,
    rst_n,
    bank_ready,
    in_valid,
    in_row,
    in_vic,
    in_vic_check,
    in_vic_idx,
    in_vic_line,
    in_rd,
    in_wr,
    in_rmw,
    in_at,
    in_aop,
    in_atype,
    in_mask,
    in_check,
    in_data,
    in_slot,
    in_line,
    mop_cand_valid,
    mop_cand_idx,
    mop_cand_read,
    mop_cand_row,
    mop_cand_line,
    mop_cand_data,
    mop_cand_keep,
    mop_cand_poison,
    mop_take,
    mop_block,
    rsp_wr_valid,
    rsp_wr_slot,
    rsp_wr_data,
    rsp_wr_poison,
    mop_wr_valid,
    mop_wr_idx,
    mop_wr_data,
    mop_wr_poison,
    vic_avail,
    vic_pop,
    vic_idx,
    vic_data,
    vic_poison,
    ev_valid,
    ev_uncorr,
    ev_addr,
    ev_syn
);

  parameter CAPACITY_KIB = 1024;
  parameter NUM_WAYS = 16;
  parameter NUM_PORTS = 8;
  parameter NUM_MSHRS = 128;
  parameter BANK = 0;
  parameter QUEUE_DEPTH = 4;
  parameter RSP_SLOT_W = 3;
  parameter MOP_W = 3;
  parameter VIC_DEPTH = 2;
  parameter SCRUB_WAIT = 64;
  parameter SCRUB_DEPTH = 4;
  parameter [7:0] POISON_CHECK = 8'h7f;

  `include "dsy_params.vh"
  `include "dsy_defs.vh"

  localparam VCNT_W = $clog2(VIC_DEPTH + 1);
  localparam IDX_W = VIC_ID_W;
  localparam SCRUB_AGE_W = $clog2(SCRUB_WAIT + 1);
  localparam SCRUB_CNT_W = $clog2(SCRUB_DEPTH + 1);
  localparam [SCRUB_CNT_W-1:0] SCRUB_ROOM = SCRUB_DEPTH - 3;
  localparam WORD_CW = 72;

  // Result destinations
  localparam DEST_NONE = 2'd0;
  localparam DEST_RSP = 2'd1;
  localparam DEST_VIC = 2'd2;
  localparam DEST_MOP = 2'd3;

  // Clock and reset
  input clk;
  input rst_n;

  // Commit-stage work
  output bank_ready;
  input in_valid;
  input [BANK_ROW_W-1:0] in_row;
  input in_vic;
  input [4-1:0] in_vic_check;
  input [VIC_ID_W-1:0] in_vic_idx;
  input [LINE_W-1:0] in_vic_line;
  input in_rd;
  input in_wr;
  input in_rmw;
  input in_at;
  input [AOP_W-1:0] in_aop;
  input [ATYPE_W-1:0] in_atype;
  input [SECTOR_BYTES-1:0] in_mask;
  input [4-1:0] in_check;
  input [SECTOR_W-1:0] in_data;
  input [RSP_SLOT_W-1:0] in_slot;
  input [LINE_W-1:0] in_line;

  // MSHR work offered by the fill table
  input mop_cand_valid;
  input [MOP_W-1:0] mop_cand_idx;
  input mop_cand_read;
  input [BANK_ROW_W-1:0] mop_cand_row;
  input [LINE_W-1:0] mop_cand_line;
  input [SECTOR_W-1:0] mop_cand_data;
  input [SECTOR_BYTES-1:0] mop_cand_keep;
  input [4-1:0] mop_cand_poison;
  output mop_take;
  input mop_block;

  // Results
  output rsp_wr_valid;
  output [RSP_SLOT_W-1:0] rsp_wr_slot;
  output [SECTOR_W-1:0] rsp_wr_data;
  output [4-1:0] rsp_wr_poison;
  output mop_wr_valid;
  output [MOP_W-1:0] mop_wr_idx;
  output [SECTOR_W-1:0] mop_wr_data;
  output [4-1:0] mop_wr_poison;
  output vic_avail;
  input vic_pop;
  output [VIC_ID_W-1:0] vic_idx;
  output [SECTOR_W-1:0] vic_data;
  output [4-1:0] vic_poison;

  // ECC event
  output ev_valid;
  output ev_uncorr;
  output [ADDR_W-1:0] ev_addr;
  output [ERR_SYN_W-1:0] ev_syn;

  integer w;
  genvar gw;

  // Queue
  wire queue_full;
  wire head_valid;
  wire head_vic_step;
  wire head_rd;
  wire head_wr;
  wire head_rmw;
  wire head_at;
  wire [AOP_W-1:0] head_aop;
  wire [ATYPE_W-1:0] head_atype;
  wire [BANK_ROW_W-1:0] head_row;
  wire [SECTOR_BYTES-1:0] head_mask;
  wire [4-1:0] head_check;
  wire [SECTOR_W-1:0] head_data;
  wire [IDX_W-1:0] head_idx;
  wire [LINE_W-1:0] head_line;
  wire q_issue;

  dsy_data_bank_queue #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .RSP_SLOT_W(RSP_SLOT_W),
      .IDX_W(IDX_W)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_row(in_row),
      .in_vic(in_vic),
      .in_vic_check(in_vic_check),
      .in_vic_idx(in_vic_idx),
      .in_vic_line(in_vic_line),
      .in_rd(in_rd),
      .in_wr(in_wr),
      .in_rmw(in_rmw),
      .in_at(in_at),
      .in_aop(in_aop),
      .in_atype(in_atype),
      .in_mask(in_mask),
      .in_check(in_check),
      .in_data(in_data),
      .in_slot(in_slot),
      .in_line(in_line),
      .full(queue_full),
      .head_valid(head_valid),
      .head_vic_step(head_vic_step),
      .head_rd(head_rd),
      .head_wr(head_wr),
      .head_rmw(head_rmw),
      .head_at(head_at),
      .head_aop(head_aop),
      .head_atype(head_atype),
      .head_row(head_row),
      .head_mask(head_mask),
      .head_check(head_check),
      .head_data(head_data),
      .head_idx(head_idx),
      .head_line(head_line),
      .issue(q_issue)
  );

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
  assign q_dest = head_vic_step ? DEST_VIC : ((head_rd || head_at) ? DEST_RSP : DEST_NONE);

  // Word and byte offset of an atomic's operand within the sector
  reg [1:0] q_at_word;
  reg [2:0] q_at_offset;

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

  // Scrub queue, oldest at position 0
  reg [SCRUB_CNT_W-1:0] scrub_count_q;
  reg [BANK_ROW_W-1:0] scrub_row_q[0:SCRUB_DEPTH-1];
  reg [4-1:0] scrub_words_q[0:SCRUB_DEPTH-1];
  reg [SCRUB_AGE_W-1:0] scrub_age_q;
  wire scrub_valid_q;
  wire scrub_aged;

  assign scrub_valid_q = (scrub_count_q != {SCRUB_CNT_W{1'b0}});
  assign scrub_aged = scrub_valid_q && (scrub_age_q == SCRUB_WAIT[SCRUB_AGE_W-1:0]);

  // A plain read can find a correctable error and add a scrub three cycles later.
  // It issues only while the queue has room for itself and the two reads ahead of
  // it, so no scrub is ever dropped; while it waits the scrubs drain.
  wire scrub_read_block = (scrub_count_q > SCRUB_ROOM);
  wire head_ok = head_valid && !(q_read && !q_rmw && scrub_read_block);
  wire mop_ok = mop_cand_valid && !(mop_cand_read && scrub_read_block);

  // Select: queue, aged scrub, MSHR work, scrub
  wire sel_queue;
  wire sel_mop;
  wire sel_scrub;
  wire sel_valid;
  reg sel_read;
  reg sel_rmw;
  reg sel_wdirect;
  reg sel_is_scrub;
  reg sel_at;
  reg [1:0] sel_dest;
  reg [BANK_ROW_W-1:0] sel_row;
  reg [SECTOR_BYTES-1:0] sel_mask;
  reg [4-1:0] sel_check;
  reg [4-1:0] sel_poison;
  reg [SECTOR_W-1:0] sel_data;
  reg [IDX_W-1:0] sel_idx;
  reg [LINE_W-1:0] sel_line;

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
      sel_poison = 4'd0;
      sel_data = head_data;
      sel_idx = head_idx;
      sel_line = head_line;
    end else if (sel_mop) begin
      sel_read = mop_cand_read || m_rmw;
      sel_rmw = m_rmw;
      sel_wdirect = !mop_cand_read && !m_rmw;
      sel_is_scrub = 1'b0;
      sel_at = 1'b0;
      sel_dest = DEST_MOP;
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
      sel_dest = DEST_NONE;
      sel_row = scrub_row_q[0];
      sel_mask = {SECTOR_BYTES{1'b0}};
      sel_check = scrub_words_q[0];
      sel_poison = 4'd0;
      sel_data = {SECTOR_W{1'b0}};
      sel_idx = {IDX_W{1'b0}};
      sel_line = {LINE_W{1'b0}};
    end
  end

  // Pipeline registers
  reg op_valid_s1;
  reg op_read_s1;
  reg op_rmw_s1;
  reg op_scrub_s1;
  reg op_at_s1;
  reg [AOP_W-1:0] op_aop_s1;
  reg [ATYPE_W-1:0] op_atype_s1;
  reg [1:0] op_word_s1;
  reg [2:0] op_offset_s1;
  reg [1:0] op_dest_s1;
  reg [BANK_ROW_W-1:0] op_row_s1;
  reg [SECTOR_BYTES-1:0] op_mask_s1;
  reg [4-1:0] op_check_s1;
  reg [4-1:0] op_poison_s1;
  reg [SECTOR_W-1:0] op_data_s1;
  reg [IDX_W-1:0] op_idx_s1;
  reg [LINE_W-1:0] op_line_s1;

  reg op_valid_s2;
  reg op_read_s2;
  reg op_rmw_s2;
  reg op_scrub_s2;
  reg op_at_s2;
  reg [AOP_W-1:0] op_aop_s2;
  reg [ATYPE_W-1:0] op_atype_s2;
  reg [1:0] op_word_s2;
  reg [2:0] op_offset_s2;
  reg [1:0] op_dest_s2;
  reg [BANK_ROW_W-1:0] op_row_s2;
  reg [SECTOR_BYTES-1:0] op_mask_s2;
  reg [4-1:0] op_check_s2;
  reg [4-1:0] op_poison_s2;
  reg [SECTOR_W-1:0] op_data_s2;
  reg [IDX_W-1:0] op_idx_s2;
  reg [LINE_W-1:0] op_line_s2;
  reg [SECTOR_W-1:0] raw_data_s2;
  reg [32-1:0] syndrome_s2;

  reg wr_valid_w;
  reg [BANK_ROW_W-1:0] wr_row_w;
  reg [4-1:0] wr_wen_w;
  reg [4*WORD_CW-1:0] wr_cw_w;
  reg [SECTOR_W-1:0] wr_data_w;
  reg [4-1:0] wr_poison_w;

  reg last_valid_q;
  reg [BANK_ROW_W-1:0] last_row_q;
  reg [4-1:0] last_wen_q;
  reg [SECTOR_W-1:0] last_data_q;
  reg [4-1:0] last_poison_q;

  // Atomics after the correct stage
  wire [2:0] at_stage_valid;
  wire [3*BANK_ROW_W-1:0] at_stage_rows;
  wire at_valid_w;
  wire [BANK_ROW_W-1:0] at_row_w;
  wire [1:0] at_word_w;
  wire [63:0] at_result_w;
  wire at_poison_w;
  wire [WORD_CW-1:0] at_cw_w;
  wire at_valid_a1 = at_stage_valid[0];

  // Issue. The port is the write stage's while it holds a write, and a plain write
  // waits while an older read-modify-write of its row has not written.
  wire hazard;
  wire issue;

  // Rows are compared per source, ahead of the select, to keep the issue path short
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
      at_hit_scrub[st] = at_live[st] && (at_rows[BANK_ROW_W*st+:BANK_ROW_W] == scrub_row_q[0]);
    end
  end

  assign hazard_queue = q_wdirect ? (rmw_queue || (|at_hit_queue)) :
      ((|at_hit_queue[AT_READ_STAGES-1:0]) || (q_rmw && at_valid_a1));
  assign hazard_mop = (!mop_cand_read && !m_rmw) ? (rmw_mop || (|at_hit_mop)) :
      ((|at_hit_mop[AT_READ_STAGES-1:0]) || (m_rmw && at_valid_a1));
  assign hazard_scrub = (|at_hit_scrub) || at_valid_a1;
  assign hazard = sel_queue ? hazard_queue : (sel_mop ? hazard_mop : (sel_scrub && hazard_scrub));
  assign issue = sel_valid && !wr_valid_w && !at_valid_w && !hazard;

  assign q_issue = issue && sel_queue;
  assign mop_take = issue && sel_mop;

  // Plain write codewords
  wire [4*WORD_CW-1:0] direct_cw;
  wire [4-1:0] direct_wen;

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

  // RAM, one macro per word so that whole words are written without a read
  wire [4*WORD_CW-1:0] ram_rdata;
  wire ram_we;
  wire [BANK_ROW_W-1:0] ram_addr;

  // An atomic writes the same codeword under its one word enable
  assign ram_we   = wr_valid_w || at_valid_w || (issue && sel_wdirect);
  assign ram_addr = wr_valid_w ? wr_row_w : (at_valid_w ? at_row_w : sel_row);

  generate
    for (gw = 0; gw < 4; gw = gw + 1) begin : gen_word
      wire ram_en;
      wire [WORD_CW-1:0] ram_wdata;

      assign ram_en = wr_valid_w ? wr_wen_w[gw] : (at_valid_w ? (at_word_w == gw) :
          (issue && (sel_read || (sel_wdirect && direct_wen[gw]))));
      assign ram_wdata = wr_valid_w ? wr_cw_w[WORD_CW*gw+:WORD_CW] :
          (at_valid_w ? at_cw_w : direct_cw[WORD_CW*gw+:WORD_CW]);

      dsy_ram_1p #(
          .DEPTH(BANK_ROWS),
          .WIDTH(WORD_CW)
      ) u_ram (
          .clk(clk),
          .en(ram_en),
          .we(ram_we),
          .addr(ram_addr),
          .wdata(ram_wdata),
          .rdata(ram_rdata[WORD_CW*gw+:WORD_CW])
      );
    end
  endgenerate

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
  wire [SECTOR_W-1:0] out_data_s2;
  wire [4*WORD_CW-1:0] out_cw_s2;
  wire [4-1:0] out_poison_s2;
  wire [4-1:0] single_s2;
  wire [4-1:0] uncorr_s2;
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

  // Atomic ALU, fed with the corrected old word. For an atomic the sector data carries
  // the operand word in word 0 and the compare value in word 1.
  wire at_in_valid;

  assign at_in_valid = op_valid_s2 && op_at_s2;

  dsy_atomic_stage #(
      .ROW_W(BANK_ROW_W),
      .POISON_CHECK(POISON_CHECK)
  ) u_atomic (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(at_in_valid),
      .in_row(op_row_s2),
      .in_word(op_word_s2),
      .in_poison(out_poison_s2[op_word_s2]),
      .in_aop(op_aop_s2),
      .in_atype(op_atype_s2),
      .in_offset(op_offset_s2),
      .in_old(out_data_s2[64*op_word_s2+:64]),
      .in_operand(op_data_s2[63:0]),
      .in_cmp(op_data_s2[127:64]),
      .stage_valid(at_stage_valid),
      .stage_rows(at_stage_rows),
      .wr_valid(at_valid_w),
      .wr_row(at_row_w),
      .wr_word(at_word_w),
      .wr_data(at_result_w),
      .wr_poison(at_poison_w),
      .wr_cw(at_cw_w)
  );

  // Results
  assign rsp_wr_valid = op_valid_s2 && (op_dest_s2 == DEST_RSP);
  assign rsp_wr_slot = op_idx_s2[RSP_SLOT_W-1:0];
  assign rsp_wr_data = out_data_s2;
  assign rsp_wr_poison = out_poison_s2;
  assign mop_wr_valid = op_valid_s2 && (op_dest_s2 == DEST_MOP);
  assign mop_wr_idx = op_idx_s2[MOP_W-1:0];
  assign mop_wr_data = out_data_s2;
  assign mop_wr_poison = out_poison_s2;

  // Victim data
  wire vic_push;
  wire vic_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  wire vic_full;
  wire [VCNT_W-1:0] vic_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [VIC_ID_W+SECTOR_W+4-1:0] vic_head;
  reg [VCNT_W-1:0] vic_rsv_q;

  assign vic_push = op_valid_s2 && (op_dest_s2 == DEST_VIC);

  dsy_fifo #(
      .DEPTH(VIC_DEPTH),
      .WIDTH(VIC_ID_W + SECTOR_W + 4)
  ) u_vic (
      .clk(clk),
      .rst_n(rst_n),
      .push(vic_push),
      .push_data({op_idx_s2[VIC_ID_W-1:0], out_data_s2, out_poison_s2}),
      .pop(vic_pop),
      .pop_data(vic_head),
      .empty(vic_empty),
      .full(vic_full),
      .count(vic_count)
  );

  assign vic_avail = !vic_empty;
  assign vic_idx = vic_head[SECTOR_W+4+:VIC_ID_W];
  assign vic_data = vic_head[4+:SECTOR_W];
  assign vic_poison = vic_head[0+:4];

  // Victim buffer space is reserved when the entry is queued
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vic_rsv_q <= {VCNT_W{1'b0}};
    end else begin
      vic_rsv_q <= vic_rsv_q + {{(VCNT_W - 1) {1'b0}}, in_valid && in_vic} -
          {{(VCNT_W - 1) {1'b0}}, vic_pop};
    end
  end

  // Scrub of words corrected on a plain read
  wire scrub_new;
  wire scrub_take;

  assign scrub_new  = op_valid_s2 && op_read_s2 && !op_rmw_s2 && !op_at_s2 && (|single_s2);
  assign scrub_take = issue && sel_scrub;

  // A row already queued takes the new words, except the head as it issues
  reg [SCRUB_DEPTH-1:0] scrub_hit;
  integer q;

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

  always @(*) begin
    for (q = 0; q < SCRUB_DEPTH; q = q + 1) begin
      scrub_row_d[q]   = scrub_row_q[q];
      scrub_words_d[q] = scrub_words_q[q] | ((scrub_new && scrub_hit[q]) ? single_s2 : 4'd0);
    end
    scrub_row_d[SCRUB_DEPTH]   = op_row_s2;
    scrub_words_d[SCRUB_DEPTH] = single_s2;
  end

  always @(posedge clk) begin
    for (q = 0; q < SCRUB_DEPTH; q = q + 1) begin
      if (scrub_push && (scrub_slot == q[SCRUB_CNT_W-1:0])) begin
        scrub_row_q[q]   <= op_row_s2;
        scrub_words_q[q] <= single_s2;
      end else if (scrub_take) begin
        scrub_row_q[q]   <= scrub_row_d[q+1];
        scrub_words_q[q] <= scrub_words_d[q+1];
      end else begin
        scrub_row_q[q]   <= scrub_row_d[q];
        scrub_words_q[q] <= scrub_words_d[q];
      end
    end
  end

  // Error event, the first uncorrectable word or else the first corrected one
  reg ev_found;
  reg ev_found_uncorr;
  reg [1:0] ev_word;

  always @(*) begin
    ev_found = 1'b0;
    ev_found_uncorr = 1'b0;
    ev_word = 2'd0;
    for (w = 3; w >= 0; w = w - 1) begin
      if (single_s2[w] && !ev_found_uncorr) begin
        ev_found = 1'b1;
        ev_word  = w[1:0];
      end
    end
    for (w = 3; w >= 0; w = w - 1) begin
      if (uncorr_s2[w]) begin
        ev_found = 1'b1;
        ev_found_uncorr = 1'b1;
        ev_word = w[1:0];
      end
    end
  end

  wire ev_new;
  reg ev_valid_q;
  reg ev_uncorr_q;
  reg [ADDR_W-1:0] ev_addr_q;
  reg [ERR_SYN_W-1:0] ev_syn_q;

  assign ev_new = op_valid_s2 && !op_scrub_s2 && ev_found;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_valid_q <= 1'b0;
    end else begin
      ev_valid_q <= ev_new;
    end
  end

  always @(posedge clk) begin
    if (ev_new) begin
      ev_uncorr_q <= ev_found_uncorr;
      ev_addr_q <= {op_line_s2, BANK[2], BANK[1], ev_word, 3'b000};
      ev_syn_q <= syndrome_s2[8*ev_word+:8];
    end
  end

  assign ev_valid = ev_valid_q;
  assign ev_uncorr = ev_uncorr_q;
  assign ev_addr = ev_addr_q;
  assign ev_syn = ev_syn_q;

  // Space for one more entry
  assign bank_ready = !queue_full && (vic_rsv_q < VIC_DEPTH[VCNT_W-1:0]) && !mop_block &&
      !scrub_aged;

endmodule
