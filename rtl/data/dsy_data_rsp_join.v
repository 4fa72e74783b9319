// Joins the two sectors of a read half and sends one response per cycle
module dsy_data_rsp_join (
    clk,
    rst_n,
    alloc_valid,
    alloc_need,
    alloc_src,
    alloc_rid,
    alloc_idx,
    slot_free,
    wr_valid,
    wr_slot,
    wr_data,
    wr_poison,
    da_rsp_valid,
    da_rsp_src,
    da_rsp_rid,
    da_rsp_data,
    da_rsp_poison
);

  parameter CAPACITY_KIB = 1024;
  parameter NUM_WAYS = 16;
  parameter NUM_PORTS = 8;
  parameter NUM_MSHRS = 128;
  parameter SLOTS = 8;
  parameter SLOT_W = 3;

  `include "dsy_params.vh"
  `include "dsy_defs.vh"

  // Clock and reset
  input clk;
  input rst_n;

  // Allocation at commit
  input alloc_valid;
  input [2-1:0] alloc_need;
  input [SRC_W-1:0] alloc_src;
  input [RID_W-1:0] alloc_rid;
  output [SLOT_W-1:0] alloc_idx;
  output slot_free;

  // Sector data from the banks
  input [NUM_BANKS-1:0] wr_valid;
  input [NUM_BANKS*SLOT_W-1:0] wr_slot;
  input [NUM_BANKS*SECTOR_W-1:0] wr_data;
  input [NUM_BANKS*4-1:0] wr_poison;

  // Response
  output da_rsp_valid;
  output [SRC_W-1:0] da_rsp_src;
  output [RID_W-1:0] da_rsp_rid;
  output [HALF_W-1:0] da_rsp_data;
  output [POISON_W-1:0] da_rsp_poison;

  integer s;
  integer b;

  reg [SLOTS-1:0] valid_q;
  reg [2*SLOTS-1:0] need_q;
  reg [2*SLOTS-1:0] got_q;
  reg [SRC_W-1:0] src_q[0:SLOTS-1];
  reg [RID_W-1:0] rid_q[0:SLOTS-1];
  reg [HALF_W-1:0] data_q[0:SLOTS-1];
  reg [POISON_W-1:0] poison_q[0:SLOTS-1];
  reg out_valid_q;
  reg [SLOT_W-1:0] out_slot_q;
  reg [SLOT_W-1:0] rr_q;

  // Lowest free slot
  reg [SLOT_W-1:0] free_idx;

  always @(*) begin
    free_idx = {SLOT_W{1'b0}};
    for (s = SLOTS - 1; s >= 0; s = s - 1) begin
      if (!valid_q[s]) begin
        free_idx = s[SLOT_W-1:0];
      end
    end
  end

  assign alloc_idx = free_idx;
  assign slot_free = !(&valid_q);

  // Slot state after this cycle. A slot is never complete in its allocation cycle, so
  // completion looks only at slots that were already held.
  reg [  SLOTS-1:0] valid_next;
  reg [2*SLOTS-1:0] need_next;
  reg [2*SLOTS-1:0] got_now;
  reg [2*SLOTS-1:0] got_next;
  reg [  SLOTS-1:0] done_next;

  always @(*) begin
    got_now = {2 * SLOTS{1'b0}};
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      if (wr_valid[b]) begin
        got_now[2*wr_slot[SLOT_W*b+:SLOT_W]+b[1]] = 1'b1;
      end
    end

    valid_next = valid_q;
    need_next  = need_q;
    got_next   = got_q | got_now;
    if (out_valid_q) begin
      valid_next[out_slot_q] = 1'b0;
    end
    if (alloc_valid) begin
      valid_next[free_idx] = 1'b1;
      need_next[2*free_idx+:2] = alloc_need;
      got_next[2*free_idx+:2] = 2'b00;
    end

    for (s = 0; s < SLOTS; s = s + 1) begin
      done_next[s] = valid_q[s] && !(out_valid_q && (out_slot_q == s[SLOT_W-1:0])) &&
          (((got_q[2*s+:2] | got_now[2*s+:2]) | ~need_q[2*s+:2]) == 2'b11);
    end
  end

  // Round-robin pick of the next response, starting after the last one granted
  reg grant_any;
  reg [SLOT_W-1:0] grant_idx;

  always @(*) begin : pick
    reg [SLOT_W-1:0] slot;
    grant_any = 1'b0;
    grant_idx = rr_q;
    slot = rr_q + 1'b1;
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (!grant_any && done_next[slot]) begin
        grant_any = 1'b1;
        grant_idx = slot;
      end
      slot = slot + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {SLOTS{1'b0}};
      got_q <= {2 * SLOTS{1'b0}};
      need_q <= {2 * SLOTS{1'b0}};
      out_valid_q <= 1'b0;
      out_slot_q <= {SLOT_W{1'b0}};
      rr_q <= {SLOT_W{1'b0}};
    end else begin
      valid_q <= valid_next;
      got_q <= got_next;
      need_q <= need_next;
      out_valid_q <= grant_any;
      out_slot_q <= grant_idx;
      if (grant_any) begin
        rr_q <= grant_idx;
      end
    end
  end

  // Payload
  always @(posedge clk) begin
    if (alloc_valid) begin
      src_q[free_idx] <= alloc_src;
      rid_q[free_idx] <= alloc_rid;
      data_q[free_idx] <= {HALF_W{1'b0}};
      poison_q[free_idx] <= {POISON_W{1'b0}};
    end
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      if (wr_valid[b]) begin
        data_q[wr_slot[SLOT_W*b+:SLOT_W]][SECTOR_W*b[1]+:SECTOR_W] <= wr_data[SECTOR_W*b+:SECTOR_W];
        poison_q[wr_slot[SLOT_W*b+:SLOT_W]][4*b[1]+:4] <= wr_poison[4*b+:4];
      end
    end
  end

  assign da_rsp_valid = out_valid_q;
  assign da_rsp_src = src_q[out_slot_q];
  assign da_rsp_rid = rid_q[out_slot_q];
  assign da_rsp_data = data_q[out_slot_q];
  assign da_rsp_poison = poison_q[out_slot_q];

endmodule
