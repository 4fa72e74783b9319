// In-order queue of one bank. An entry holds a sector's victim read and its own access
// from one commit, and the victim read is always stepped out first. An entry that
// arrives at an empty queue is offered to the bank in the same cycle.
module dsy_data_bank_queue (
    clk,
    rst_n,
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
    full,
    head_valid,
    head_vic_step,
    head_rd,
    head_wr,
    head_rmw,
    head_at,
    head_aop,
    head_atype,
    head_row,
    head_mask,
    head_check,
    head_poison,
    head_data,
    head_idx,
    head_line,
    issue
);

  parameter CAPACITY_KIB = 1024;
  parameter NUM_WAYS = 16;
  parameter NUM_PORTS = 8;
  parameter NUM_MSHRS = 128;
  parameter QUEUE_DEPTH = 4;
  parameter RSP_SLOT_W = 3;
  parameter IDX_W = 4;

  `include "dsy_params.vh"
  `include "dsy_defs.vh"

  localparam QCNT_W = $clog2(QUEUE_DEPTH + 1);

  // Entry fields
  localparam E_LINE = 0;
  localparam E_SLOT = E_LINE + LINE_W;
  localparam E_DATA = E_SLOT + RSP_SLOT_W;
  localparam E_CHECK = E_DATA + SECTOR_W;
  localparam E_POISON = E_CHECK + 4;
  localparam E_MASK = E_POISON + 4;
  localparam E_RMW = E_MASK + SECTOR_BYTES;
  localparam E_ATYPE = E_RMW + 1;
  localparam E_AOP = E_ATYPE + ATYPE_W;
  localparam E_AT = E_AOP + AOP_W;
  localparam E_WR = E_AT + 1;
  localparam E_RD = E_WR + 1;
  localparam E_VLINE = E_RD + 1;
  localparam E_VIDX = E_VLINE + LINE_W;
  localparam E_VCHECK = E_VIDX + VIC_ID_W;
  localparam E_VPOISON = E_VCHECK + 4;
  localparam E_VIC = E_VPOISON + 4;
  localparam E_ROW = E_VIC + 1;
  localparam ENTRY_W = E_ROW + BANK_ROW_W;

  // Clock and reset
  input clk;
  input rst_n;

  // Commit-stage work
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
  output full;

  // Step offered to the bank
  output head_valid;
  output head_vic_step;
  output head_rd;
  output head_wr;
  output head_rmw;
  output head_at;
  output [AOP_W-1:0] head_aop;
  output [ATYPE_W-1:0] head_atype;
  output [BANK_ROW_W-1:0] head_row;
  output [SECTOR_BYTES-1:0] head_mask;
  output [4-1:0] head_check;
  output [4-1:0] head_poison;
  output [SECTOR_W-1:0] head_data;
  output [IDX_W-1:0] head_idx;
  output [LINE_W-1:0] head_line;
  input issue;

  wire [ENTRY_W-1:0] in_entry;
  wire [ENTRY_W-1:0] fifo_head;
  wire fifo_empty;
  wire fifo_full;
  // The count is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [QCNT_W-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire fifo_push;
  wire fifo_pop;
  reg vic_done_q;

  assign in_entry = {
    in_row,
    in_vic,
    in_vic_poison,
    in_vic_check,
    in_vic_idx,
    in_vic_line,
    in_rd,
    in_wr,
    in_at,
    in_aop,
    in_atype,
    in_rmw,
    in_mask,
    in_poison,
    in_check,
    in_data,
    in_slot,
    in_line
  };

  dsy_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(fifo_push),
      .push_data(in_entry),
      .pop(fifo_pop),
      .pop_data(fifo_head),
      .empty(fifo_empty),
      .full(fifo_full),
      .count(fifo_count)
  );

  // Queue head, or the arriving entry when the queue is empty
  wire [ENTRY_W-1:0] head;
  wire last_step;
  wire consume;

  assign head = fifo_empty ? in_entry : fifo_head;
  assign head_valid = !fifo_empty || in_valid;
  assign head_vic_step = head[E_VIC] && !vic_done_q;
  assign head_rd = head[E_RD];
  assign head_wr = head[E_WR];
  assign head_rmw = head[E_RMW];
  assign head_at = head[E_AT];
  assign head_aop = head[E_AOP+:AOP_W];
  assign head_atype = head[E_ATYPE+:ATYPE_W];
  assign head_row = head[E_ROW+:BANK_ROW_W];
  assign head_mask = head[E_MASK+:SECTOR_BYTES];
  assign head_check = head_vic_step ? head[E_VCHECK+:4] : head[E_CHECK+:4];
  assign head_poison = head_vic_step ? head[E_VPOISON+:4] : head[E_POISON+:4];
  assign head_data = head[E_DATA+:SECTOR_W];
  assign head_idx = head_vic_step ? {{(IDX_W - VIC_ID_W) {1'b0}}, head[E_VIDX+:VIC_ID_W]} :
      {{(IDX_W - RSP_SLOT_W) {1'b0}}, head[E_SLOT+:RSP_SLOT_W]};
  assign head_line = head_vic_step ? head[E_VLINE+:LINE_W] : head[E_LINE+:LINE_W];

  // An issued entry leaves unless its own access still follows the victim read
  assign last_step = !head_vic_step || !(head_rd || head_wr || head_at);
  assign consume = issue && last_step;
  assign fifo_push = in_valid && !(fifo_empty && consume);
  assign fifo_pop = !fifo_empty && consume;
  assign full = fifo_full;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vic_done_q <= 1'b0;
    end else if (consume) begin
      vic_done_q <= 1'b0;
    end else if (issue && head_vic_step) begin
      vic_done_q <= 1'b1;
    end
  end

endmodule
