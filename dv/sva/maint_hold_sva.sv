// Maintenance set hold in the ordering queue, bound into dsy_hnq
module dsy_maint_hold_sva #(
    parameter int SET_W = 9,
    parameter int HNQ_W = 7,
    parameter int XT_SLOTS = 8
) (
    input logic clk,
    input logic rst_n,
    input logic hold_valid,
    input logic cap_hold,
    input logic [SET_W-1:0] cap_set,
    input logic [XT_SLOTS-1:0] hold_slots,
    input logic iss_valid,
    input logic [1:0] iss_cls,
    input logic [HNQ_W-1:0] iss_idx,
    input logic [SET_W-1:0] iss_set,
    input logic cmt_valid,
    input logic [1:0] cmt_cls,
    input logic [HNQ_W-1:0] cmt_idx
);

  localparam logic [1:0] CLS_QUEUE = 2'd0;
  localparam logic [1:0] CLS_MAINT = 2'd2;
  localparam int ENTRIES = 1 << HNQ_W;

  // Held set as the table captured it
  logic held;
  logic [SET_W-1:0] held_set;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= 1'b0;
      held_set <= '0;
    end else if (cap_hold) begin
      held <= 1'b1;
      held_set <= cap_set;
    end else if (!hold_valid) begin
      held <= 1'b0;
    end
  end

  // Queue operations between issue and commit, by entry, with their sets
  logic [ENTRIES-1:0] live;
  logic [SET_W-1:0] live_set[ENTRIES];
  logic live_in_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= '0;
    end else begin
      if (cmt_valid && cmt_cls == CLS_QUEUE) live[cmt_idx] <= 1'b0;
      if (iss_valid && iss_cls == CLS_QUEUE) begin
        live[iss_idx] <= 1'b1;
        live_set[iss_idx] <= iss_set;
      end
    end
  end

  always_comb begin
    live_in_held = 1'b0;
    for (int i = 0; i < ENTRIES; i++) if (live[i] && live_set[i] == held_set) live_in_held = 1'b1;
  end

  // The table keeps one hold at a time, and the hold tracks the engine's request
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(hold_slots))
  else $error("maint hold: two hold slots");
  assert property (@(posedge clk) disable iff (!rst_n) (|hold_slots) == held)
  else $error("maint hold: hold slot and captured hold disagree");
  assert property (@(posedge clk) disable iff (!rst_n) cap_hold |-> hold_valid && !held)
  else $error("maint hold: hold captured twice");

  // Once the hold is in the table, no queue operation of its set issues
  assert property (@(posedge clk) disable iff (!rst_n)
      held && iss_valid && iss_cls == CLS_QUEUE |-> $past(
      !held
  ) || iss_set != held_set)
  else $error("maint hold: queue operation of held set %0h issued", held_set);

  // A step of the held set issues only once the queue operations of that set have committed.
  // A step already chosen when the hold came in may still leave in the next cycle. The hold
  // must have been up for the whole two cycles, because a hold that ends can be followed by
  // another one on a different set after a single idle cycle.
  assert property (@(posedge clk) disable iff (!rst_n)
      held && $past(held) && $past(held, 2) && iss_valid && iss_cls == CLS_MAINT && iss_set == held_set |->
      !live_in_held)
  else $error("maint hold: step issued with an operation of held set %0h in flight", held_set);

endmodule

bind dsy_hnq dsy_maint_hold_sva #(
    .SET_W(SET_W),
    .HNQ_W(HNQ_W),
    .XT_SLOTS(XT_SLOTS)
) u_maint_hold_sva (
    .clk(clk),
    .rst_n(rst_n),
    .hold_valid(mnt_hold_valid),
    .cap_hold(hnq_cap_hold),
    .cap_set(hnq_cap_line[SET_W-1:0]),
    .hold_slots(u_xt.xt_hold_q),
    .iss_valid(iss_valid),
    .iss_cls(iss_cls),
    .iss_idx(iss_idx),
    .iss_set(iss_op[OP_LINE_LO+:SET_W]),
    .cmt_valid(cmt_valid),
    .cmt_cls(cmt_cls),
    .cmt_idx(cmt_idx)
);
