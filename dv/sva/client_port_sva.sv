// Checker bound into every dsy_client_port instance
module dsy_client_port_sva #(
    parameter int SRC_ID = 0,
    parameter int RSP_SLOTS = 16,
    parameter int RID_W = 7
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic req_valid,
    input logic [7:0] req_ready,
    input logic [2:0] req_part,
    input logic [3:0] req_opcode,
    input logic req_size,
    input logic [47:0] req_addr,
    input logic [63:0] req_mask,
    input logic [255:0] req_data,
    input logic rsp_valid,
    input logic rsp_ready,
    input logic [255:0] rsp_data,
    input logic [1:0] rsp_status,
    input logic [3:0] rsp_poison,
    input logic rsp_last,
    input logic [3:0] rsp_opcode,
    input logic [7:0] rsp_cid,
    input logic [7:0] rsp_tag,
    input logic [1:0] rsp_order,
    input logic [7:0] load_ok,
    input logic hold,
    input logic [2:0] hold_part,
    input logic chk_valid,
    input logic [718:0] chk_op,
    input logic chk_admit,
    input logic rsv_iss,
    input logic rsv_mshr,
    input logic rel_cmt,
    input logic [7:0] rsp_credit,
    input logic da_in,
    input logic [RID_W-1:0] da_rid,
    input logic ms_in,
    input logic [RID_W-1:0] ms_rid,
    input logic cm_in,
    input logic [RID_W-1:0] cm_rid,
    input logic load_first,
    input logic first_fire,
    input logic [RID_W-1:0] rid_next,
    input logic rid_free_valid,
    input logic [RID_W-1:0] rid_free,
    input logic [4:0] da_stored,
    input logic da_head,
    input logic da_push,
    input logic [4:0] ms_stored,
    input logic ms_head,
    input logic ms_push,
    input logic [4:0] cm_count,
    input logic cm_push,
    input logic err_full,
    input logic err_push
);

  localparam int NUM_RIDS = 1 << RID_W;

  logic [7:0] resv;
  logic [NUM_RIDS-1:0] busy;
  int queued;
  int arrivals;

  assign queued   = da_stored + da_head + ms_stored + ms_head + cm_count;
  assign arrivals = da_in + ms_in + cm_in;

  // Reservations not yet answered, and identifiers in use
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resv <= '0;
      busy <= '0;
    end else begin
      resv <= resv + rsv_iss + rsv_mshr - rel_cmt - 8'(arrivals);
      if (first_fire) busy[rid_next] <= 1'b1;
      if (rid_free_valid) busy[rid_free] <= 1'b0;
    end
  end

  // Nothing ready or valid in reset. The first edge is skipped: an
  // asynchronous reset that starts at time zero has no edge to act on.
  logic after_first_edge = 1'b0;

  always_ff @(posedge clk) after_first_edge <= 1'b1;

  assert property (@(posedge clk) after_first_edge && !rst_n |->
      req_ready == '0 && !rsp_valid && !chk_valid && !hold)
  else $error("client port %0d: ready or valid in reset", SRC_ID);

  // Nothing is ready before the slice is initialized
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> req_ready == '0)
  else $error("client port %0d: ready before init_done", SRC_ID);

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {req_ready, rsp_valid, hold, chk_valid, rsp_credit}
  ))
  else $error("client port %0d: control output unknown", SRC_ID);

  // Request beats are held until taken
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready[req_part] |=> req_valid &&
          $stable(
      {req_part, req_opcode, req_size, req_addr, req_mask, req_data}
  ))
  else $error("client port %0d: request beat changed while not taken", SRC_ID);

  // Response beats are held until taken, and a response's beats are consecutive
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && !rsp_ready |=> rsp_valid && $stable(
      {rsp_data, rsp_status, rsp_poison, rsp_last, rsp_opcode, rsp_cid, rsp_tag, rsp_order}
  ))
  else $error("client port %0d: response beat changed while not taken", SRC_ID);

  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && rsp_ready && !rsp_last |=> rsp_valid && $stable(
      {rsp_cid, rsp_tag, rsp_opcode}
  ))
  else $error("client port %0d: second beat does not follow the first", SRC_ID);

  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && rsp_status == 2'd1 |-> rsp_last && rsp_data == '0)
  else $error("client port %0d: error response is not a single empty beat", SRC_ID);

  // Holding register and ingress handshake
  assert property (@(posedge clk) disable iff (!rst_n) load_first |-> load_ok[req_part] && init_done)
  else $error("client port %0d: chunk loaded without load_ok", SRC_ID);

  assert property (@(posedge clk) disable iff (!rst_n) chk_admit |-> chk_valid)
  else $error("client port %0d: admitted with no chunk", SRC_ID);

  assert property (@(posedge clk) disable iff (!rst_n) chk_valid |-> hold)
  else $error("client port %0d: chunk offered but not held", SRC_ID);

  assert property (@(posedge clk) disable iff (!rst_n)
      chk_valid && !chk_admit |=> chk_valid && $stable(
      chk_op
  ))
  else $error("client port %0d: chunk changed before admission", SRC_ID);

  assert property (@(posedge clk) disable iff (!rst_n) hold && !chk_admit |=> hold && $stable(
      hold_part
  ))
  else $error("client port %0d: held chunk dropped", SRC_ID);

  // Response space
  assert property (@(posedge clk) disable iff (!rst_n) rsp_credit <= RSP_SLOTS)
  else $error("client port %0d: credit above the slot count", SRC_ID);

  assert property (@(posedge clk) disable iff (!rst_n) rsp_credit >= rsv_iss + rsv_mshr)
  else $error("client port %0d: credit taken below zero", SRC_ID);

  // The MSHR file may answer in the cycle it reserves
  assert property (@(posedge clk) disable iff (!rst_n) arrivals + rel_cmt <= resv + rsv_mshr)
  else
    $error(
        "client port %0d: response or release without a reservation (da %0d ms %0d cm %0d rel %0d, %0d reserved)",
        SRC_ID,
        da_in,
        ms_in,
        cm_in,
        rel_cmt,
        resv
    );

  assert property (@(posedge clk) disable iff (!rst_n) rsp_credit + resv + queued == RSP_SLOTS)
  else
    $error(
        "client port %0d: credit %0d, reserved %0d and queued %0d do not add up",
        SRC_ID,
        rsp_credit,
        resv,
        queued
    );

  // Queues
  assert property (@(posedge clk) disable iff (!rst_n) da_push |-> da_stored < RSP_SLOTS)
  else $error("client port %0d: data-array response queue overflow", SRC_ID);

  assert property (@(posedge clk) disable iff (!rst_n) ms_push |-> ms_stored < RSP_SLOTS)
  else $error("client port %0d: MSHR response queue overflow", SRC_ID);

  assert property (@(posedge clk) disable iff (!rst_n) cm_push |-> cm_count < RSP_SLOTS)
  else $error("client port %0d: commit response queue overflow", SRC_ID);

  assert property (@(posedge clk) disable iff (!rst_n) err_push |-> !err_full)
  else $error("client port %0d: error queue overflow", SRC_ID);

  // Response identifiers
  assert property (@(posedge clk) disable iff (!rst_n) first_fire |-> !busy[rid_next])
  else $error("client port %0d: RID %0d handed out twice", SRC_ID, rid_next);

  assert property (@(posedge clk) disable iff (!rst_n) rid_free_valid |-> busy[rid_free])
  else $error("client port %0d: RID %0d freed while free", SRC_ID, rid_free);

  assert property (@(posedge clk) disable iff (!rst_n)
      (!da_in || busy[da_rid]) && (!ms_in || busy[ms_rid]) && (!cm_in || busy[cm_rid]))
  else $error("client port %0d: response for an unknown RID", SRC_ID);

endmodule

bind dsy_client_port dsy_client_port_sva #(
    .SRC_ID(SRC_ID),
    .RID_W (RID_W)
) u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .req_valid(req_valid),
    .req_ready(req_ready),
    .req_part(req_part),
    .req_opcode(req_opcode),
    .req_size(req_size),
    .req_addr(req_addr),
    .req_mask(req_mask),
    .req_data(req_data),
    .rsp_valid(rsp_valid),
    .rsp_ready(rsp_ready),
    .rsp_data(rsp_data),
    .rsp_status(rsp_status),
    .rsp_poison(rsp_poison),
    .rsp_last(rsp_last),
    .rsp_opcode(rsp_opcode),
    .rsp_cid(rsp_cid),
    .rsp_tag(rsp_tag),
    .rsp_order(rsp_order),
    .load_ok(load_ok),
    .hold(hold),
    .hold_part(hold_part),
    .chk_valid(chk_valid),
    .chk_op(chk_op),
    .chk_admit(chk_admit),
    .rsv_iss(rsv_iss),
    .rsv_mshr(rsv_mshr),
    .rel_cmt(rel_cmt),
    .rsp_credit(rsp_credit),
    .da_in(u_rsp.da_in),
    .da_rid(da_rsp_rid),
    .ms_in(u_rsp.ms_in),
    .ms_rid(ms_rsp_rid),
    .cm_in(u_rsp.cm_in),
    .cm_rid(cm_rsp_rid),
    .load_first(load_first),
    .first_fire(first_fire),
    .rid_next(rid_next),
    .rid_free_valid(rid_free_valid),
    .rid_free(rid_free),
    .da_stored(u_rsp.u_da_queue.stored_q),
    .da_head(u_rsp.u_da_queue.head_valid_q),
    .da_push(u_rsp.u_da_queue.push),
    .ms_stored(u_rsp.u_ms_queue.stored_q),
    .ms_head(u_rsp.u_ms_queue.head_valid_q),
    .ms_push(u_rsp.u_ms_queue.push),
    .cm_count(u_rsp.cm_count),
    .cm_push(u_rsp.u_cm_fifo.push),
    .err_full(u_rsp.err_full),
    .err_push(err_push)
);
