// Checker bound into dsy_hod
module dsy_hod_sva #(
    parameter int LINE_W = 41,
    parameter int ADDR_W = 48,
    parameter int OP_W = 719,
    parameter int DATA_W = 512,
    parameter int GNT_SLOTS = 4,
    parameter int RCL_DEPTH = 8,
    parameter int RCL_SLOTS = 16,
    parameter int HREQ_MAX = 8,
    parameter int CREDIT_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic ho_req_valid,
    input logic ho_req_ready,
    input logic ho_wb_valid,
    input logic ho_wb_ready,
    input logic ho_wb_last,
    input logic ho_rcl_valid,
    input logic ho_rcl_ready,
    input logic ho_rcl_op,
    input logic [ADDR_W-1:0] ho_rcl_addr,
    input logic ho_gnt_valid,
    input logic ho_gnt_ready,
    input logic [1:0] ho_gnt_op,
    input logic [ADDR_W-1:0] ho_gnt_addr,
    input logic [7:0] ho_gnt_txn,
    input logic [DATA_W-1:0] ho_gnt_data,
    input logic [7:0] ho_gnt_poison,
    input logic ho_gnt_last,
    input logic aux_valid,
    input logic [OP_W-1:0] aux_op,
    input logic aux_ready,
    input logic iss_rsv,
    input logic [CREDIT_W-1:0] rsp_credit,
    input logic rcl_push,
    input logic rcl_room,
    input logic gnt_push,
    input logic eack_push,
    input logic [GNT_SLOTS-1:0] gnt_busy,
    input logic [$clog2(HREQ_MAX+1)-1:0] hreq_count,
    input logic [$clog2(RCL_DEPTH+1)-1:0] rcl_count,
    input logic [LINE_W-1:0] rcl_line,
    input logic rcl_done_valid,
    input logic [LINE_W-1:0] rcl_done_line,
    input logic [RCL_SLOTS-1:0] rcl_busy,
    input logic [LINE_W-1:0] rcl_slot_line[RCL_SLOTS]
);

  // Nothing is accepted or offered before the reset walk is over
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !ho_req_ready && !ho_wb_ready)
  else $error("hod: host channel ready during the reset walk");
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !ho_rcl_valid && !ho_gnt_valid)
  else $error("hod: host channel valid during the reset walk");

  // Outgoing channels hold their beat until it is taken
  assert property (@(posedge clk) disable iff (!rst_n)
      ho_rcl_valid && !ho_rcl_ready |=> ho_rcl_valid && $stable(ho_rcl_op) && $stable(ho_rcl_addr))
  else $error("hod: recall changed before it was taken");
  assert property (@(posedge clk) disable iff (!rst_n)
      ho_gnt_valid && !ho_gnt_ready |=>
      ho_gnt_valid && $stable(ho_gnt_op) && $stable(ho_gnt_addr) && $stable(ho_gnt_txn) &&
      $stable(ho_gnt_data) && $stable(ho_gnt_poison) && $stable(ho_gnt_last))
  else $error("hod: grant beat changed before it was taken");
  assert property (@(posedge clk) disable iff (!rst_n)
      ho_rcl_valid |-> ho_rcl_addr[6:0] == 7'd0)
  else $error("hod: recall address not line aligned");

  // Grants are two beats, evict acknowledgements one
  assert property (@(posedge clk) disable iff (!rst_n)
      ho_gnt_valid && ho_gnt_ready && !ho_gnt_last |-> ho_gnt_op != 2'd2 ##1 ho_gnt_valid && ho_gnt_last &&
      $stable(ho_gnt_addr) && $stable(ho_gnt_op))
  else $error("hod: grant without its second beat");
  assert property (@(posedge clk) disable iff (!rst_n) ho_gnt_valid |-> ho_gnt_op != 2'd3)
  else $error("hod: unknown grant channel op");
  assert property (@(posedge clk) disable iff (!rst_n)
      ho_gnt_valid && ho_gnt_op == 2'd2 |-> ho_gnt_data == '0 && ho_gnt_poison == 8'h00)
  else $error("hod: EvictAck with data or poison");

  // The completion class holds its operation until the queue takes it
  assert property (@(posedge clk) disable iff (!rst_n)
      aux_valid && !aux_ready |=> aux_valid && $stable(aux_op))
  else $error("hod: completion operation changed before it issued");
  assert property (@(posedge clk) disable iff (!rst_n) aux_ready |-> aux_valid)
  else $error("hod: completion taken while not offered");

  // Queues and buffers never overflow
  assert property (@(posedge clk) disable iff (!rst_n) rcl_push |-> rcl_room)
  else $error("hod: recall pushed into a full queue");
  assert property (@(posedge clk) disable iff (!rst_n) rcl_count <= RCL_DEPTH)
  else $error("hod: recall queue count out of range");
  assert property (@(posedge clk) disable iff (!rst_n) gnt_push |-> !(&gnt_busy))
  else $error("hod: grant without a free line buffer");
  assert property (@(posedge clk) disable iff (!rst_n) !(gnt_push && eack_push))
  else $error("hod: two grant channel messages from one commit");
  assert property (@(posedge clk) disable iff (!rst_n) rsp_credit <= GNT_SLOTS)
  else $error("hod: grant credit above the buffer count");
  assert property (@(posedge clk) disable iff (!rst_n) iss_rsv |-> rsp_credit != '0)
  else $error("hod: request issued without grant space");
  assert property (@(posedge clk) disable iff (!rst_n) hreq_count <= HREQ_MAX)
  else $error("hod: more host requests in the queue than allowed");

  // Record of outstanding recalls
  logic [RCL_SLOTS-1:0] push_twin;
  logic [RCL_SLOTS-1:0] done_hit;
  always_comb begin
    for (int i = 0; i < RCL_SLOTS; i++) begin
      push_twin[i] = rcl_busy[i] && rcl_slot_line[i] == rcl_line;
      done_hit[i] = rcl_busy[i] && rcl_slot_line[i] == rcl_done_line;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) rcl_push |-> push_twin == '0)
  else $error("hod: second recall of %h while one is outstanding", rcl_line);
  assert property (@(posedge clk) disable iff (!rst_n) rcl_done_valid |-> $onehot0(done_hit))
  else $error("hod: answer of %h matches two outstanding recalls", rcl_done_line);
  assert property (@(posedge clk) disable iff (!rst_n) rcl_count <= $countones(rcl_busy))
  else $error("hod: queued recall without its record");

endmodule

bind dsy_hod dsy_hod_sva #(
    .LINE_W(LINE_W),
    .ADDR_W(ADDR_W),
    .OP_W(OP_W),
    .DATA_W(MEM_DATA_W),
    .GNT_SLOTS(GNT_SLOTS),
    .RCL_DEPTH(RCL_DEPTH),
    .RCL_SLOTS(RCL_SLOTS),
    .HREQ_MAX(HREQ_MAX),
    .CREDIT_W(RSP_CREDIT_W)
) u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .ho_req_valid(ho_req_valid),
    .ho_req_ready(ho_req_ready),
    .ho_wb_valid(ho_wb_valid),
    .ho_wb_ready(ho_wb_ready),
    .ho_wb_last(ho_wb_last),
    .ho_rcl_valid(ho_rcl_valid),
    .ho_rcl_ready(ho_rcl_ready),
    .ho_rcl_op(ho_rcl_op),
    .ho_rcl_addr(ho_rcl_addr),
    .ho_gnt_valid(ho_gnt_valid),
    .ho_gnt_ready(ho_gnt_ready),
    .ho_gnt_op(ho_gnt_op),
    .ho_gnt_addr(ho_gnt_addr),
    .ho_gnt_txn(ho_gnt_txn),
    .ho_gnt_data(ho_gnt_data),
    .ho_gnt_poison(ho_gnt_poison),
    .ho_gnt_last(ho_gnt_last),
    .aux_valid(aux_valid),
    .aux_op(aux_op),
    .aux_ready(aux_ready),
    .iss_rsv(iss_rsv),
    .rsp_credit(rsp_credit),
    .rcl_push(rcl_push),
    .rcl_room(rcl_room),
    .gnt_push(gnt_push),
    .eack_push(eack_push),
    .gnt_busy(u_gnt.gnt_busy_q),
    .hreq_count(u_req.hrq_count_q),
    .rcl_count(u_rcl.rcl_count),
    .rcl_line(rcl_line),
    .rcl_done_valid(rcl_done_valid),
    .rcl_done_line(rcl_done_line),
    .rcl_busy(u_rcl.rcl_busy_q),
    .rcl_slot_line(u_rcl.rcl_line_q)
);
