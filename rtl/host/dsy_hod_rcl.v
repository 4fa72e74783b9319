// Recall channel: the queue of recalls the host has not taken yet, and a record of every
// recall that is outstanding until the commit of its answer. The record is kept in flops
// apart from the directory, so a parity error in a directory entry cannot lose it. The
// commit stage looks the operation's line up in it, which keeps one recall per line even
// when the line's entry is gone. A directory eviction also records the line of the host
// request that sent it, whose entry the answer's commit writes as pending.
module dsy_hod_rcl (
    clk,
    rst_n,
    push,
    push_to_shared,
    push_line,
    push_for,
    push_for_tag,
    done_valid,
    done_line,
    lk_line,
    line_rcl,
    line_rcl_shared,
    line_rcl_for,
    line_rcl_for_tag,
    line_victim_wait,
    room,
    rcl_valid,
    rcl_ready,
    rcl_op,
    rcl_addr
);

  parameter CAPACITY_KIB = 1024;
  parameter NUM_WAYS = 16;
  parameter NUM_PORTS = 8;
  parameter NUM_MSHRS = 128;

  `include "dsy_params.vh"
  `include "dsy_defs.vh"

  input clk;
  input rst_n;

  // Recall decided by the commit stage
  input push;
  input push_to_shared;
  input [LINE_W-1:0] push_line;
  input push_for;
  input [DIR_TAG_W-1:0] push_for_tag;

  // Last record of a recall answer committed
  input done_valid;
  input [LINE_W-1:0] done_line;

  // Lookup beside the directory: line of the RAM stage, result in the mask-read stage
  input [LINE_W-1:0] lk_line;
  output line_rcl;
  output line_rcl_shared;
  output line_rcl_for;
  output [DIR_TAG_W-1:0] line_rcl_for_tag;
  output line_victim_wait;
  output room;

  // Recall channel
  output rcl_valid;
  input rcl_ready;
  output rcl_op;
  output [ADDR_W-1:0] rcl_addr;

  genvar gs;

  function [RCL_SLOT_W-1:0] lowest;
    input [RCL_SLOTS-1:0] vec;
    integer i;
    begin
      lowest = {RCL_SLOT_W{1'b0}};
      for (i = RCL_SLOTS - 1; i >= 0; i = i - 1) begin
        if (vec[i]) begin
          lowest = i[RCL_SLOT_W-1:0];
        end
      end
    end
  endfunction

  // Queue of recalls not taken yet
  wire rcl_empty;
  wire rcl_full;
  /* verilator lint_off UNUSEDSIGNAL */
  // Every queued recall also holds a record slot, so the count is for the checker only
  wire [$clog2(RCL_DEPTH+1)-1:0] rcl_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LINE_W:0] rcl_head;

  dsy_fifo #(
      .DEPTH(RCL_DEPTH),
      .WIDTH(LINE_W + 1)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(push),
      .push_data({push_to_shared, push_line}),
      .pop(rcl_valid & rcl_ready),
      .pop_data(rcl_head),
      .empty(rcl_empty),
      .full(rcl_full),
      .count(rcl_count)
  );

  assign rcl_valid = ~rcl_empty;
  assign rcl_op = rcl_valid & rcl_head[LINE_W];
  assign rcl_addr = rcl_valid ? {rcl_head[LINE_W-1:0], 7'd0} : {ADDR_W{1'b0}};

  // Outstanding recalls
  reg [RCL_SLOTS-1:0] rcl_busy_q;
  reg [RCL_SLOTS-1:0] rcl_shared_q;
  reg [LINE_W-1:0] rcl_line_q[0:RCL_SLOTS-1];
  reg [RCL_SLOTS-1:0] rcl_for_q;
  reg [DIR_TAG_W-1:0] rcl_for_tag_q[0:RCL_SLOTS-1];

  wire [RCL_SLOTS-1:0] rcl_done_vec;
  wire [RCL_SLOT_W-1:0] rcl_free_slot = lowest(~rcl_busy_q);
  wire [RCL_SLOTS-1:0] rcl_take_vec = push ? ({{(RCL_SLOTS - 1) {1'b0}}, 1'b1} << rcl_free_slot) :
      {RCL_SLOTS{1'b0}};

  generate
    for (gs = 0; gs < RCL_SLOTS; gs = gs + 1) begin : g_done
      assign rcl_done_vec[gs] = done_valid & rcl_busy_q[gs] & (rcl_line_q[gs] == done_line);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcl_busy_q <= {RCL_SLOTS{1'b0}};
      rcl_for_q  <= {RCL_SLOTS{1'b0}};
    end else begin
      rcl_busy_q <= (rcl_busy_q & ~rcl_done_vec) | rcl_take_vec;
      if (push) begin
        rcl_for_q[rcl_free_slot] <= push_for;
      end
    end
  end

  always @(posedge clk) begin
    if (push) begin
      rcl_line_q[rcl_free_slot] <= push_line;
      rcl_shared_q[rcl_free_slot] <= push_to_shared;
      rcl_for_tag_q[rcl_free_slot] <= push_for_tag;
    end
  end

  assign room = ~rcl_full & ~&rcl_busy_q;

  // Lookup. A slot is compared in the compare stage, and an answer committed in either of
  // the next two cycles takes it out again. A recall pushed after the compare is not
  // looked for here, because its push writes the line's directory entry with the recall
  // bit and the directory forwards that write to the operation. A request that pushed a
  // directory eviction is back in the queue long before its next compare.
  reg [LINE_W-1:0] rcl_lk_line_s2;
  reg [RCL_SLOTS-1:0] rcl_hit_s3;
  reg [RCL_SLOTS-1:0] rcl_wait_s3;
  wire [RCL_SLOTS-1:0] rcl_hit_s2;
  wire [RCL_SLOTS-1:0] rcl_wait_s2;

  always @(posedge clk) begin
    rcl_lk_line_s2 <= lk_line;
  end

  generate
    for (gs = 0; gs < RCL_SLOTS; gs = gs + 1) begin : g_hit
      assign rcl_hit_s2[gs] = rcl_busy_q[gs] & (rcl_line_q[gs] == rcl_lk_line_s2);
      assign rcl_wait_s2[gs] = rcl_busy_q[gs] & rcl_for_q[gs] &
          ({rcl_for_tag_q[gs], rcl_line_q[gs][DIR_SET_W-1:0]} == rcl_lk_line_s2);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcl_hit_s3  <= {RCL_SLOTS{1'b0}};
      rcl_wait_s3 <= {RCL_SLOTS{1'b0}};
    end else begin
      rcl_hit_s3  <= rcl_hit_s2 & ~rcl_done_vec;
      rcl_wait_s3 <= rcl_wait_s2 & ~rcl_done_vec;
    end
  end

  wire [RCL_SLOTS-1:0] rcl_live_s3 = rcl_hit_s3 & ~rcl_done_vec;
  assign line_rcl = |rcl_live_s3;
  assign line_rcl_shared = |(rcl_live_s3 & rcl_shared_q);
  assign line_victim_wait = |(rcl_wait_s3 & ~rcl_done_vec);

  // Request that the line's recall was sent for. One slot at most is live.
  reg [DIR_TAG_W-1:0] rcl_for_tag_s3;
  integer si;

  always @(*) begin
    rcl_for_tag_s3 = {DIR_TAG_W{1'b0}};
    for (si = 0; si < RCL_SLOTS; si = si + 1) begin
      rcl_for_tag_s3 = rcl_for_tag_s3 | ({DIR_TAG_W{rcl_live_s3[si]}} & rcl_for_tag_q[si]);
    end
  end

  assign line_rcl_for = |(rcl_live_s3 & rcl_for_q);
  assign line_rcl_for_tag = rcl_for_tag_s3;

endmodule
