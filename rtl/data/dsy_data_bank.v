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
    in_poison,
    in_vic_poison,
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
  localparam WORD_CW = 72;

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
  input [4-1:0] in_poison;
  input [4-1:0] in_vic_poison;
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
  wire [4-1:0] head_poison;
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
      .in_poison(in_poison),
      .in_vic_poison(in_vic_poison),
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
      .head_poison(head_poison),
      .head_data(head_data),
      .head_idx(head_idx),
      .head_line(head_line),
      .issue(q_issue)
  );

  // Issue select
  wire issue;
  wire scrub_take;
  wire sel_read;
  wire sel_rmw;
  wire sel_wdirect;
  wire sel_is_scrub;
  wire sel_at;
  wire [1:0] sel_dest;
  wire [BANK_ROW_W-1:0] sel_row;
  wire [SECTOR_BYTES-1:0] sel_mask;
  wire [4-1:0] sel_check;
  wire [4-1:0] sel_poison;
  wire [SECTOR_W-1:0] sel_data;
  wire [IDX_W-1:0] sel_idx;
  wire [LINE_W-1:0] sel_line;
  wire [1:0] q_at_word;
  wire [2:0] q_at_offset;
  wire [4-1:0] direct_wen;
  wire [4*WORD_CW-1:0] direct_cw;

  // Scrub queue head
  wire scrub_valid_q;
  wire scrub_aged;
  wire scrub_read_block;
  wire [BANK_ROW_W-1:0] scrub_row;
  wire [4-1:0] scrub_words;
  wire [LINE_W-1:0] scrub_line;

  // Read stages
  wire op_valid_s1;
  wire op_rmw_s1;
  wire op_at_s1;
  wire [BANK_ROW_W-1:0] op_row_s1;
  wire op_valid_s2;
  wire op_read_s2;
  wire op_rmw_s2;
  wire op_scrub_s2;
  wire op_at_s2;
  wire [AOP_W-1:0] op_aop_s2;
  wire [ATYPE_W-1:0] op_atype_s2;
  wire [1:0] op_word_s2;
  wire [2:0] op_offset_s2;
  wire [1:0] op_dest_s2;
  wire [BANK_ROW_W-1:0] op_row_s2;
  wire [SECTOR_BYTES-1:0] op_mask_s2;
  wire [4-1:0] op_check_s2;
  wire [4-1:0] op_poison_s2;
  wire [SECTOR_W-1:0] op_data_s2;
  wire [IDX_W-1:0] op_idx_s2;
  wire [LINE_W-1:0] op_line_s2;
  wire [SECTOR_W-1:0] raw_data_s2;
  wire [32-1:0] syndrome_s2;

  // Correct and write stages
  wire [SECTOR_W-1:0] out_data_s2;
  wire [4-1:0] out_poison_s2;
  wire [4-1:0] single_s2;
  wire [4-1:0] uncorr_s2;
  wire wr_valid_w;
  wire [BANK_ROW_W-1:0] wr_row_w;
  wire [4-1:0] wr_wen_w;
  wire [4*WORD_CW-1:0] wr_cw_w;

  // Atomics after the correct stage
  wire [2:0] at_stage_valid;
  wire [3*BANK_ROW_W-1:0] at_stage_rows;
  wire at_valid_w;
  wire [BANK_ROW_W-1:0] at_row_w;
  wire [1:0] at_word_w;
  wire [63:0] at_result_w;
  wire at_poison_w;
  wire [WORD_CW-1:0] at_cw_w;

  dsy_data_bank_issue #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS),
      .MOP_W(MOP_W),
      .IDX_W(IDX_W),
      .POISON_CHECK(POISON_CHECK)
  ) u_issue (
      .head_valid(head_valid),
      .head_vic_step(head_vic_step),
      .head_rd(head_rd),
      .head_wr(head_wr),
      .head_rmw(head_rmw),
      .head_at(head_at),
      .head_row(head_row),
      .head_mask(head_mask),
      .head_check(head_check),
      .head_poison(head_poison),
      .head_data(head_data),
      .head_idx(head_idx),
      .head_line(head_line),
      .mop_cand_valid(mop_cand_valid),
      .mop_cand_idx(mop_cand_idx),
      .mop_cand_read(mop_cand_read),
      .mop_cand_row(mop_cand_row),
      .mop_cand_line(mop_cand_line),
      .mop_cand_data(mop_cand_data),
      .mop_cand_keep(mop_cand_keep),
      .mop_cand_poison(mop_cand_poison),
      .scrub_valid_q(scrub_valid_q),
      .scrub_aged(scrub_aged),
      .scrub_read_block(scrub_read_block),
      .scrub_row(scrub_row),
      .scrub_words(scrub_words),
      .scrub_line(scrub_line),
      .op_valid_s1(op_valid_s1),
      .op_rmw_s1(op_rmw_s1),
      .op_at_s1(op_at_s1),
      .op_row_s1(op_row_s1),
      .op_valid_s2(op_valid_s2),
      .op_rmw_s2(op_rmw_s2),
      .op_at_s2(op_at_s2),
      .op_row_s2(op_row_s2),
      .wr_valid_w(wr_valid_w),
      .at_stage_valid(at_stage_valid),
      .at_stage_rows(at_stage_rows),
      .at_valid_w(at_valid_w),
      .issue(issue),
      .q_issue(q_issue),
      .mop_take(mop_take),
      .scrub_take(scrub_take),
      .sel_read(sel_read),
      .sel_rmw(sel_rmw),
      .sel_wdirect(sel_wdirect),
      .sel_is_scrub(sel_is_scrub),
      .sel_at(sel_at),
      .sel_dest(sel_dest),
      .sel_row(sel_row),
      .sel_mask(sel_mask),
      .sel_check(sel_check),
      .sel_poison(sel_poison),
      .sel_data(sel_data),
      .sel_idx(sel_idx),
      .sel_line(sel_line),
      .q_at_word(q_at_word),
      .q_at_offset(q_at_offset),
      .direct_wen(direct_wen),
      .direct_cw(direct_cw)
  );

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

  // RAM read and syndrome stages
  dsy_data_bank_read #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS),
      .IDX_W(IDX_W)
  ) u_read (
      .clk(clk),
      .rst_n(rst_n),
      .issue(issue),
      .sel_read(sel_read),
      .sel_rmw(sel_rmw),
      .sel_is_scrub(sel_is_scrub),
      .sel_at(sel_at),
      .sel_dest(sel_dest),
      .sel_row(sel_row),
      .sel_mask(sel_mask),
      .sel_check(sel_check),
      .sel_poison(sel_poison),
      .sel_data(sel_data),
      .sel_idx(sel_idx),
      .sel_line(sel_line),
      .head_aop(head_aop),
      .head_atype(head_atype),
      .q_at_word(q_at_word),
      .q_at_offset(q_at_offset),
      .ram_rdata(ram_rdata),
      .op_valid_s1(op_valid_s1),
      .op_rmw_s1(op_rmw_s1),
      .op_at_s1(op_at_s1),
      .op_row_s1(op_row_s1),
      .op_valid_s2(op_valid_s2),
      .op_read_s2(op_read_s2),
      .op_rmw_s2(op_rmw_s2),
      .op_scrub_s2(op_scrub_s2),
      .op_at_s2(op_at_s2),
      .op_aop_s2(op_aop_s2),
      .op_atype_s2(op_atype_s2),
      .op_word_s2(op_word_s2),
      .op_offset_s2(op_offset_s2),
      .op_dest_s2(op_dest_s2),
      .op_row_s2(op_row_s2),
      .op_mask_s2(op_mask_s2),
      .op_check_s2(op_check_s2),
      .op_poison_s2(op_poison_s2),
      .op_data_s2(op_data_s2),
      .op_idx_s2(op_idx_s2),
      .op_line_s2(op_line_s2),
      .raw_data_s2(raw_data_s2),
      .syndrome_s2(syndrome_s2)
  );

  // Correct, merge and read-modify-write
  dsy_data_bank_merge #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS),
      .POISON_CHECK(POISON_CHECK)
  ) u_merge (
      .clk(clk),
      .rst_n(rst_n),
      .op_valid_s2(op_valid_s2),
      .op_rmw_s2(op_rmw_s2),
      .op_row_s2(op_row_s2),
      .op_mask_s2(op_mask_s2),
      .op_check_s2(op_check_s2),
      .op_poison_s2(op_poison_s2),
      .op_data_s2(op_data_s2),
      .raw_data_s2(raw_data_s2),
      .syndrome_s2(syndrome_s2),
      .at_valid_w(at_valid_w),
      .at_row_w(at_row_w),
      .at_word_w(at_word_w),
      .at_result_w(at_result_w),
      .at_poison_w(at_poison_w),
      .out_data_s2(out_data_s2),
      .out_poison_s2(out_poison_s2),
      .single_s2(single_s2),
      .uncorr_s2(uncorr_s2),
      .wr_valid_w(wr_valid_w),
      .wr_row_w(wr_row_w),
      .wr_wen_w(wr_wen_w),
      .wr_cw_w(wr_cw_w)
  );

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
  assign rsp_wr_valid = op_valid_s2 && (op_dest_s2 == BANK_DEST_RSP);
  assign rsp_wr_slot = op_idx_s2[RSP_SLOT_W-1:0];
  assign rsp_wr_data = out_data_s2;
  assign rsp_wr_poison = out_poison_s2;
  assign mop_wr_valid = op_valid_s2 && (op_dest_s2 == BANK_DEST_MOP);
  assign mop_wr_idx = op_idx_s2[MOP_W-1:0];
  assign mop_wr_data = out_data_s2;
  assign mop_wr_poison = out_poison_s2;

  // Victim data, with the words a grant must mark poisoned
  wire vic_push;
  wire vic_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  wire vic_full;
  wire [VCNT_W-1:0] vic_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [VIC_ID_W+SECTOR_W+4-1:0] vic_head;
  reg [VCNT_W-1:0] vic_rsv_q;

  assign vic_push = op_valid_s2 && (op_dest_s2 == BANK_DEST_VIC);

  dsy_fifo #(
      .DEPTH(VIC_DEPTH),
      .WIDTH(VIC_ID_W + SECTOR_W + 4)
  ) u_vic (
      .clk(clk),
      .rst_n(rst_n),
      .push(vic_push),
      .push_data({op_idx_s2[VIC_ID_W-1:0], out_data_s2, out_poison_s2 | op_poison_s2}),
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

  // Scrub queue
  dsy_data_bank_scrub #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS),
      .SCRUB_WAIT(SCRUB_WAIT),
      .SCRUB_DEPTH(SCRUB_DEPTH)
  ) u_scrub (
      .clk(clk),
      .rst_n(rst_n),
      .op_valid_s2(op_valid_s2),
      .op_read_s2(op_read_s2),
      .op_rmw_s2(op_rmw_s2),
      .op_at_s2(op_at_s2),
      .op_row_s2(op_row_s2),
      .op_line_s2(op_line_s2),
      .single_s2(single_s2),
      .scrub_take(scrub_take),
      .scrub_valid_q(scrub_valid_q),
      .scrub_aged(scrub_aged),
      .scrub_read_block(scrub_read_block),
      .scrub_row(scrub_row),
      .scrub_words(scrub_words),
      .scrub_line(scrub_line)
  );

  // ECC event
  dsy_data_bank_event #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS),
      .BANK(BANK)
  ) u_event (
      .clk(clk),
      .rst_n(rst_n),
      .op_valid_s2(op_valid_s2),
      .op_scrub_s2(op_scrub_s2),
      .op_line_s2(op_line_s2),
      .single_s2(single_s2),
      .uncorr_s2(uncorr_s2),
      .syndrome_s2(syndrome_s2),
      .ev_valid(ev_valid),
      .ev_uncorr(ev_uncorr),
      .ev_addr(ev_addr),
      .ev_syn(ev_syn)
  );

  // Space for one more entry
  assign bank_ready = !queue_full && (vic_rsv_q < VIC_DEPTH[VCNT_W-1:0]) && !mop_block &&
      !scrub_aged;

endmodule
