// Checker bound into every dsy_axi_port instance
module dsy_axi_port_sva #(
    parameter int SRC_ID = 8,
    parameter int ROB_SLOTS = 128,
    parameter int BT_ENTRIES = 16
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic s_awvalid,
    input logic s_awready,
    input logic [7:0] s_awid,
    input logic [47:0] s_awaddr,
    input logic [7:0] s_awlen,
    input logic [2:0] s_awsize,
    input logic [1:0] s_awburst,
    input logic [3:0] s_awuser,
    input logic s_wvalid,
    input logic s_wready,
    input logic [255:0] s_wdata,
    input logic [31:0] s_wstrb,
    input logic s_wlast,
    input logic s_bvalid,
    input logic s_bready,
    input logic [7:0] s_bid,
    input logic [1:0] s_bresp,
    input logic s_arvalid,
    input logic s_arready,
    input logic [7:0] s_arid,
    input logic [47:0] s_araddr,
    input logic [7:0] s_arlen,
    input logic [2:0] s_arsize,
    input logic [1:0] s_arburst,
    input logic [3:0] s_aruser,
    input logic s_rvalid,
    input logic s_rready,
    input logic [7:0] s_rid,
    input logic [255:0] s_rdata,
    input logic [1:0] s_rresp,
    input logic s_rlast,
    input logic [7:0] load_ok,
    input logic hold,
    input logic [2:0] hold_part,
    input logic chk_valid,
    input logic [718:0] chk_op,
    input logic chk_admit,
    input logic [7:0] rsp_credit,
    input logic take,
    input logic [2:0] take_part,
    input logic rd_can,
    input logic wr_can,
    input logic rc_take,
    input logic wc_take,
    input logic da_valid,
    input logic [6:0] da_slot,
    input logic ms_valid,
    input logic [6:0] ms_slot,
    input logic [6:0] rob_head,
    input logic [7:0] rob_used,
    input logic [ROB_SLOTS-1:0] rob_done,
    input logic ack_valid,
    input logic [6:0] ack_count,
    input logic [4:0] bt_used,
    input logic aw_push,
    input logic aw_full,
    input logic ar_push,
    input logic ar_full,
    input logic r_push,
    input logic r_full,
    input logic chunk_push,
    input logic chunk_full
);

  logic [7:0] r_len_q[$];
  logic rd_skipped;
  logic wr_skipped;
  int r_beats;
  int aw_bursts;
  int b_count;

  function automatic bit slot_live(logic [6:0] slot);
    return 8'(7'(slot - rob_head)) < rob_used;
  endfunction

  // Bursts in flight and beats of the current read burst
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_skipped <= 1'b0;
      wr_skipped <= 1'b0;
      r_len_q.delete();
      r_beats   <= 0;
      aw_bursts <= 0;
      b_count   <= 0;
    end else begin
      if (s_arvalid && s_arready) r_len_q.push_back(s_arlen);
      if (s_rvalid && s_rready) begin
        if (s_rlast) begin
          void'(r_len_q.pop_front());
          r_beats <= 0;
        end else begin
          r_beats <= r_beats + 1;
        end
      end
      aw_bursts <= aw_bursts + (s_awvalid && s_awready) - (s_bvalid && s_bready);
      if (rc_take || wc_take) begin
        rd_skipped <= wc_take && rd_can;
        wr_skipped <= rc_take && wr_can;
      end
    end
  end

  // Nothing ready or valid in reset. The first edge is skipped: an
  // asynchronous reset that starts at time zero has no edge to act on.
  logic after_first_edge = 1'b0;

  always_ff @(posedge clk) after_first_edge <= 1'b1;

  assert property (@(posedge clk) after_first_edge && !rst_n |->
      !s_awready && !s_wready && !s_arready && !s_bvalid && !s_rvalid && !chk_valid && !hold)
  else $error("AXI port %0d: ready or valid in reset", SRC_ID);

  // Nothing is ready before the slice is initialized
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !s_awready && !s_arready && !s_wready)
  else $error("AXI port %0d: ready before init_done", SRC_ID);

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_awready, s_wready, s_arready, s_bvalid, s_rvalid, hold, chk_valid}
  ))
  else $error("AXI port %0d: control output unknown", SRC_ID);

  // Master side: valid held until ready, payload stable
  assert property (@(posedge clk) disable iff (!rst_n)
      s_awvalid && !s_awready |=> s_awvalid &&
          $stable(
      {s_awid, s_awaddr, s_awlen, s_awsize, s_awburst, s_awuser}
  ))
  else $error("AXI port %0d: AW changed while not taken", SRC_ID);

  assert property (@(posedge clk) disable iff (!rst_n)
      s_wvalid && !s_wready |=> s_wvalid && $stable(
      {s_wdata, s_wstrb, s_wlast}
  ))
  else $error("AXI port %0d: W changed while not taken", SRC_ID);

  assert property (@(posedge clk) disable iff (!rst_n)
      s_arvalid && !s_arready |=> s_arvalid &&
          $stable(
      {s_arid, s_araddr, s_arlen, s_arsize, s_arburst, s_aruser}
  ))
  else $error("AXI port %0d: AR changed while not taken", SRC_ID);

  // Slave side: B and R held until ready, payload stable
  assert property (@(posedge clk) disable iff (!rst_n)
      s_bvalid && !s_bready |=> s_bvalid && $stable(
      {s_bid, s_bresp}
  ))
  else $error("AXI port %0d: B changed while not taken", SRC_ID);

  assert property (@(posedge clk) disable iff (!rst_n)
      s_rvalid && !s_rready |=> s_rvalid && $stable(
      {s_rid, s_rdata, s_rresp, s_rlast}
  ))
  else $error("AXI port %0d: R changed while not taken", SRC_ID);

  // Response beats: RLAST on beat AxLEN of each burst, in AR order, and no B before its AW
  assert property (@(posedge clk) disable iff (!rst_n)
      s_rvalid |-> r_len_q.size() > 0 && s_rlast == (r_beats == r_len_q[0]))
  else $error("AXI port %0d: RLAST on the wrong beat", SRC_ID);

  assert property (@(posedge clk) disable iff (!rst_n) s_bvalid |-> aw_bursts > 0)
  else $error("AXI port %0d: B without a burst", SRC_ID);

  // Holding register and ingress handshake
  assert property (@(posedge clk) disable iff (!rst_n) take |-> load_ok[take_part] && init_done)
  else $error("AXI port %0d: chunk loaded without load_ok", SRC_ID);

  assert property (@(posedge clk) disable iff (!rst_n) chk_admit |-> chk_valid)
  else $error("AXI port %0d: admitted with no chunk", SRC_ID);

  assert property (@(posedge clk) disable iff (!rst_n) chk_valid == hold)
  else $error("AXI port %0d: held chunk not offered", SRC_ID);

  assert property (@(posedge clk) disable iff (!rst_n)
      chk_valid && !chk_admit |=> chk_valid && $stable(
      chk_op
  ) && $stable(
      hold_part
  ))
  else $error("AXI port %0d: chunk changed before admission", SRC_ID);

  // Read and write chunks alternate when both can load
  assert property (@(posedge clk) disable iff (!rst_n)
      !(rd_skipped && rd_can && wc_take) && !(wr_skipped && wr_can && rc_take))
  else $error("AXI port %0d: read and write chunks do not alternate", SRC_ID);

  // Reorder buffer: a response only for a cut chunk still waiting, one per slot
  assert property (@(posedge clk) disable iff (!rst_n) rob_used <= ROB_SLOTS)
  else $error("AXI port %0d: reorder buffer overflow", SRC_ID);

  assert property (@(posedge clk) disable iff (!rst_n) (!da_valid || (slot_live(
      da_slot
  ) && !rob_done[da_slot])) && (!ms_valid || (slot_live(
      ms_slot
  ) && !rob_done[ms_slot])))
  else $error("AXI port %0d: read response for a slot not waiting", SRC_ID);

  assert property (@(posedge clk) disable iff (!rst_n) !(da_valid && ms_valid && da_slot == ms_slot))
  else $error("AXI port %0d: two responses for one slot", SRC_ID);

  // Write acknowledgements only for chunks outstanding
  assert property (@(posedge clk) disable iff (!rst_n) ack_valid |-> ack_count != 0)
  else $error("AXI port %0d: write acknowledgement with no chunk outstanding", SRC_ID);

  assert property (@(posedge clk) disable iff (!rst_n) bt_used <= BT_ENTRIES)
  else $error("AXI port %0d: burst table overflow", SRC_ID);

  // Queues and credit
  assert property (@(posedge clk) disable iff (!rst_n)
      !(aw_push && aw_full) && !(ar_push && ar_full) && !(r_push && r_full) &&
      !(chunk_push && chunk_full))
  else $error("AXI port %0d: queue overflow", SRC_ID);

  assert property (@(posedge clk) disable iff (!rst_n) rsp_credit == 8'hff)
  else $error("AXI port %0d: credit is not the constant", SRC_ID);

endmodule

bind dsy_axi_port dsy_axi_port_sva #(
    .SRC_ID(SRC_ID)
) u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .s_awvalid(s_awvalid),
    .s_awready(s_awready),
    .s_awid(s_awid),
    .s_awaddr(s_awaddr),
    .s_awlen(s_awlen),
    .s_awsize(s_awsize),
    .s_awburst(s_awburst),
    .s_awuser(s_awuser),
    .s_wvalid(s_wvalid),
    .s_wready(s_wready),
    .s_wdata(s_wdata),
    .s_wstrb(s_wstrb),
    .s_wlast(s_wlast),
    .s_bvalid(s_bvalid),
    .s_bready(s_bready),
    .s_bid(s_bid),
    .s_bresp(s_bresp),
    .s_arvalid(s_arvalid),
    .s_arready(s_arready),
    .s_arid(s_arid),
    .s_araddr(s_araddr),
    .s_arlen(s_arlen),
    .s_arsize(s_arsize),
    .s_arburst(s_arburst),
    .s_aruser(s_aruser),
    .s_rvalid(s_rvalid),
    .s_rready(s_rready),
    .s_rid(s_rid),
    .s_rdata(s_rdata),
    .s_rresp(s_rresp),
    .s_rlast(s_rlast),
    .load_ok(load_ok),
    .hold(hold),
    .hold_part(hold_part),
    .chk_valid(chk_valid),
    .chk_op(chk_op),
    .chk_admit(chk_admit),
    .rsp_credit(rsp_credit),
    .take(wc_take || rc_take),
    .take_part(wc_take ? wc_part : rc_part),
    .rd_can(rd_can),
    .wr_can(wr_can),
    .rc_take(rc_take),
    .wc_take(wc_take),
    .da_valid(u_rd.da_valid),
    .da_slot(u_rd.da_slot),
    .ms_valid(u_rd.ms_valid),
    .ms_slot(u_rd.ms_slot),
    .rob_head(u_rd.rob_head_q),
    .rob_used(u_rd.rob_used_q),
    .rob_done(u_rd.done_q),
    .ack_valid(u_wr.ack_valid),
    .ack_count(u_wr.bt_cnt_q[u_wr.ack_burst]),
    .bt_used(u_wr.bt_used_q),
    .aw_push(u_wr.aw_fire),
    .aw_full(u_wr.awq_full),
    .ar_push(u_rd.ar_fire && u_rd.ar_ok),
    .ar_full(u_rd.arq_full),
    .r_push(u_rd.ar_fire),
    .r_full(u_rd.rq_full),
    .chunk_push(u_wr.chunk_push),
    .chunk_full(u_wr.chq_full)
);
