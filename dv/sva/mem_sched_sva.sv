// Checker bound into dsy_mem_sched
module dsy_mem_sched_sva #(
    parameter int PARTS = 8,
    parameter int PART_W = 3,
    parameter int SLOT_W = 8,
    parameter int ENTRIES = 16,
    parameter int ENTRY_W = 4,
    parameter int LINE_W = 41,
    parameter int ID_W = 8,
    parameter int ADDR_W = 48,
    parameter int DATA_W = 512,
    parameter int USER_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic rd_valid,
    input logic rd_ready,
    input logic [ID_W-1:0] rd_id,
    input logic [LINE_W-1:0] rd_line,
    input logic rd_half,
    input logic [PART_W-1:0] rd_part,
    input logic mr_valid,
    input logic mr_ready,
    input logic [ID_W-1:0] mr_id,
    input logic wr_valid,
    input logic wr_ready,
    input logic [ENTRY_W-1:0] wr_idx,
    input logic [1:0] wr_halves,
    input logic [PART_W-1:0] wr_part,
    input logic wd_rd_valid,
    input logic wd_done_valid,
    input logic m_awvalid,
    input logic m_awready,
    input logic [ID_W-1:0] m_awid,
    input logic [ADDR_W-1:0] m_awaddr,
    input logic [7:0] m_awlen,
    input logic [2:0] m_awsize,
    input logic [1:0] m_awburst,
    input logic m_wvalid,
    input logic m_wready,
    input logic [DATA_W-1:0] m_wdata,
    input logic [DATA_W/8-1:0] m_wstrb,
    input logic [USER_W-1:0] m_wuser,
    input logic m_wlast,
    input logic m_bvalid,
    input logic m_bready,
    input logic m_arvalid,
    input logic m_arready,
    input logic [ID_W-1:0] m_arid,
    input logic [ADDR_W-1:0] m_araddr,
    input logic [7:0] m_arlen,
    input logic [2:0] m_arsize,
    input logic [1:0] m_arburst,
    input logic m_rvalid,
    input logic m_rready,
    input logic [ID_W-1:0] m_rid,
    input logic [1:0] m_rresp,
    input logic m_rlast,
    input logic [ID_W-1:0] m_bid,
    input logic [1:0] m_bresp,
    input logic [PARTS-1:0] sched_req,
    input logic [PARTS-1:0] sched_gnt,
    input logic [PARTS-1:0] wq_empty,
    input logic [PARTS-1:0] wq_pop,
    input logic ar_push,
    input logic ar_full,
    input logic aw_push,
    input logic aw_full,
    input logic wjob_full,
    input logic wjob_pop,
    input logic wjob_empty,
    input logic wdat_push,
    input logic wdat_full,
    input logic pop_valid,
    input logic pop_list_empty
);

  // Command inputs hold until taken
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && !rd_ready |=> rd_valid && $stable(
      {rd_id, rd_line, rd_half, rd_part}
  ))
  else $error("mem_sched: read command dropped or changed before it was taken");
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid && !wr_ready |=> wr_valid && $stable(
      {wr_idx, wr_halves, wr_part}
  ))
  else $error("mem_sched: write command dropped or changed before it was taken");

  // AXI master stability
  assert property (@(posedge clk) disable iff (!rst_n)
      m_arvalid && !m_arready |=> m_arvalid && $stable(
      {m_arid, m_araddr, m_arlen, m_arsize, m_arburst}
  ))
  else $error("mem_sched: AR changed before ARREADY");
  assert property (@(posedge clk) disable iff (!rst_n)
      m_awvalid && !m_awready |=> m_awvalid && $stable(
      {m_awid, m_awaddr, m_awlen, m_awsize, m_awburst}
  ))
  else $error("mem_sched: AW changed before AWREADY");
  assert property (@(posedge clk) disable iff (!rst_n)
      m_wvalid && !m_wready |=> m_wvalid && $stable(
      {m_wdata, m_wstrb, m_wuser, m_wlast}
  ))
  else $error("mem_sched: W changed before WREADY");

  // The memory holds R and B until they are taken
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rvalid && !m_rready |=> m_rvalid && $stable(
      {m_rid, m_rresp, m_rlast}
  ))
  else $error("mem_sched: memory changed R before RREADY");
  assert property (@(posedge clk) disable iff (!rst_n)
      m_bvalid && !m_bready |=> m_bvalid && $stable(
      {m_bid, m_bresp}
  ))
  else $error("mem_sched: memory changed B before BREADY");

  // AXI command shapes
  assert property (@(posedge clk) disable iff (!rst_n)
      m_arvalid |-> (m_arlen == 8'd0) && (m_arsize == 3'd6) && (m_arburst == 2'b01) && (m_araddr[5:0] == '0))
  else $error("mem_sched: AR is not one aligned 64-byte INCR beat");
  assert property (@(posedge clk) disable iff (!rst_n)
      m_awvalid |-> (m_awlen <= 8'd1) && (m_awsize == 3'd6) && (m_awburst == 2'b01) && (m_awaddr[5:0] == '0)
                    && ((m_awlen == 8'd0) || (m_awaddr[6] == 1'b0)))
  else $error("mem_sched: AW is not one or two aligned 64-byte INCR beats");
  assert property (@(posedge clk) disable iff (!rst_n) m_rvalid |-> m_rlast)
  else $error("mem_sched: read data is not a single beat");
  assert property (@(posedge clk) !rst_n |-> !rd_ready && !wr_ready && !m_bready)
  else $error("mem_sched: ready in reset");
  assert property (@(posedge clk) !rst_n |-> !m_arvalid && !m_awvalid && !m_wvalid)
  else $error("mem_sched: AXI valid in reset");

  // Read IDs are unique while their read is outstanding
  logic [(1<<SLOT_W)-1:0] id_busy;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_busy <= '0;
    end else begin
      if (mr_valid && mr_ready) id_busy[mr_id[SLOT_W-1:0]] <= 1'b0;
      if (rd_valid && rd_ready) id_busy[rd_id[SLOT_W-1:0]] <= 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && rd_ready |-> !id_busy[rd_id[SLOT_W-1:0]] && ((rd_id >> SLOT_W) == '0))
  else $error("mem_sched: read ID %0d reused while outstanding", rd_id);
  assert property (@(posedge clk) disable iff (!rst_n) mr_valid && mr_ready |-> id_busy[mr_id[SLOT_W-1:0]])
  else $error("mem_sched: read data for ID %0d that is not outstanding", mr_id);

  // Scheduler and queues
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      sched_gnt
  ) && ((sched_gnt & ~sched_req) == '0))
  else $error("mem_sched: grant without request");
  assert property (@(posedge clk) disable iff (!rst_n) (wq_pop & wq_empty) == '0)
  else $error("mem_sched: pop of an empty write queue");
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> !pop_list_empty)
  else $error("mem_sched: pop of an empty read list");
  assert property (@(posedge clk) disable iff (!rst_n) !(ar_push && ar_full))
  else $error("mem_sched: push into a full AR queue");
  assert property (@(posedge clk) disable iff (!rst_n) !(aw_push && (aw_full || wjob_full)))
  else $error("mem_sched: push into a full AW or W job queue");
  assert property (@(posedge clk) disable iff (!rst_n) !(wdat_push && wdat_full))
  else $error("mem_sched: push into a full W queue");
  assert property (@(posedge clk) disable iff (!rst_n) !(wjob_pop && wjob_empty))
  else $error("mem_sched: pop of an empty W job queue");
  assert property (@(posedge clk) disable iff (!rst_n) wd_done_valid |-> $past(wd_rd_valid))
  else $error("mem_sched: completion without a W data read");

endmodule

bind dsy_mem_sched dsy_mem_sched_sva #(
    .PARTS(MAX_PARTS),
    .PART_W(PART_W),
    .SLOT_W(SLOT_W),
    .ENTRIES(WBB_ENTRIES),
    .ENTRY_W(WBB_W),
    .LINE_W(LINE_W),
    .ID_W(MEM_ID_W),
    .ADDR_W(ADDR_W),
    .DATA_W(MEM_DATA_W),
    .USER_W(POISON_W)
) u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .rd_valid(rd_valid),
    .rd_ready(rd_ready),
    .rd_id(rd_id),
    .rd_line(rd_line),
    .rd_half(rd_half),
    .rd_part(rd_part),
    .mr_valid(mr_valid),
    .mr_ready(mr_ready),
    .mr_id(mr_id),
    .wr_valid(wr_valid),
    .wr_ready(wr_ready),
    .wr_idx(wr_idx),
    .wr_halves(wr_halves),
    .wr_part(wr_part),
    .wd_rd_valid(wd_rd_valid),
    .wd_done_valid(wd_done_valid),
    .m_awvalid(m_awvalid),
    .m_awready(m_awready),
    .m_awid(m_awid),
    .m_awaddr(m_awaddr),
    .m_awlen(m_awlen),
    .m_awsize(m_awsize),
    .m_awburst(m_awburst),
    .m_wvalid(m_wvalid),
    .m_wready(m_wready),
    .m_wdata(m_wdata),
    .m_wstrb(m_wstrb),
    .m_wuser(m_wuser),
    .m_wlast(m_wlast),
    .m_bvalid(m_bvalid),
    .m_bready(m_bready),
    .m_arvalid(m_arvalid),
    .m_arready(m_arready),
    .m_arid(m_arid),
    .m_araddr(m_araddr),
    .m_arlen(m_arlen),
    .m_arsize(m_arsize),
    .m_arburst(m_arburst),
    .m_rvalid(m_rvalid),
    .m_rready(m_rready),
    .m_rid(m_rid),
    .m_rresp(m_rresp),
    .m_rlast(m_rlast),
    .m_bid(m_bid),
    .m_bresp(m_bresp),
    .sched_req(sched_req),
    .sched_gnt(sched_gnt),
    .wq_empty(wq_empty),
    .wq_pop(wq_pop),
    .ar_push(rq_out_valid),
    .ar_full(ar_full),
    .aw_push(wr_stage_q),
    .aw_full(aw_full),
    .wjob_full(wjob_full),
    .wjob_pop(wjob_pop),
    .wjob_empty(wjob_empty),
    .wdat_push(wrd_valid_q),
    .wdat_full(wdat_full),
    .pop_valid(pop_valid_q),
    .pop_list_empty(list_cnt_q[pop_part_q] == '0)
);
