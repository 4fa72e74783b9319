// AXI4 master for the copy-engine and host I/O ports
module dsy_axi_master #(
    parameter int PORT = 0
) (
    input logic clk,
    input logic rst_n,
    output logic awvalid,
    input logic awready,
    output logic [7:0] awid,
    output logic [47:0] awaddr,
    output logic [7:0] awlen,
    output logic [2:0] awsize,
    output logic [1:0] awburst,
    output logic [3:0] awuser,
    output logic wvalid,
    input logic wready,
    output logic [255:0] wdata,
    output logic [31:0] wstrb,
    output logic wlast,
    input logic bvalid,
    output logic bready,
    input logic [7:0] bid,
    input logic [1:0] bresp,
    output logic arvalid,
    input logic arready,
    output logic [7:0] arid,
    output logic [47:0] araddr,
    output logic [7:0] arlen,
    output logic [2:0] arsize,
    output logic [1:0] arburst,
    output logic [3:0] aruser,
    input logic rvalid,
    output logic rready,
    input logic [7:0] rid,
    input logic [255:0] rdata,
    input logic [1:0] rresp,
    input logic rlast
);
  import dsy_tb_pkg::*;

  int rd_out;
  int wr_out;
  dsy_req ar_cur;
  dsy_req aw_cur;
  dsy_req w_q[$];
  int w_beat;

  // Read address
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arvalid <= 1'b0;
      ar_cur = null;
      rd_out = 0;
    end else begin
      if (arvalid && arready) begin
        sb_axi_accept(ar_cur);
        ar_cur = null;
        arvalid <= 1'b0;
      end
      if (ar_cur == null && axi_rd_q[PORT].size() > 0 && rd_out < axi_max_bursts) begin
        ar_cur = axi_rd_q[PORT].pop_front();
        in_hand++;
        in_hand_part[ar_cur.user[2:0]]++;
        rd_out++;
        arvalid <= 1'b1;
        arid <= ar_cur.id;
        araddr <= ar_cur.addr;
        arlen <= ar_cur.len;
        arsize <= ar_cur.axsize;
        arburst <= ar_cur.burst;
        aruser <= ar_cur.user;
      end
    end
  end

  // Read data
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rready <= 1'b0;
    end else begin
      if ($isunknown(rvalid)) sb_fail($sformatf("AXI %0d RVALID unknown", PORT));
      if (rvalid && rready) begin
        axi_rsp_t e;
        e.cyc  = cycle;
        e.port = PORT;
        e.is_b = 1'b0;
        e.id   = rid;
        e.data = rdata;
        e.resp = rresp;
        e.last = rlast;
        axi_rsp_q.push_back(e);
        if (rlast) rd_out--;
      end
      rready <= ($urandom % 100) < axi_rready_pct[PORT];
    end
  end

  // Write address
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awvalid <= 1'b0;
      aw_cur = null;
      wr_out = 0;
    end else begin
      if (awvalid && awready) begin
        sb_axi_accept(aw_cur);
        w_q.push_back(aw_cur);
        aw_cur = null;
        awvalid <= 1'b0;
      end
      if (aw_cur == null && axi_wr_q[PORT].size() > 0 && wr_out < axi_max_bursts) begin
        aw_cur = axi_wr_q[PORT].pop_front();
        in_hand++;
        in_hand_part[aw_cur.user[2:0]]++;
        wr_out++;
        awvalid <= 1'b1;
        awid <= aw_cur.id;
        awaddr <= aw_cur.addr;
        awlen <= aw_cur.len;
        awsize <= aw_cur.axsize;
        awburst <= aw_cur.burst;
        awuser <= aw_cur.user;
      end
    end
  end

  // Write data, in address order
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wvalid <= 1'b0;
      w_q.delete();
      w_beat = 0;
    end else begin
      if (wvalid && wready) begin
        w_beat++;
        if (w_beat > w_q[0].len) begin
          void'(w_q.pop_front());
          w_beat = 0;
        end
      end
      if (w_q.size() > 0) begin
        wvalid <= 1'b1;
        wdata  <= w_q[0].wdata[w_beat];
        wstrb  <= w_q[0].wstrb[w_beat];
        wlast  <= (w_beat == w_q[0].len);
      end else begin
        wvalid <= 1'b0;
        wlast  <= 1'b0;
      end
    end
  end

  // Write response
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bready <= 1'b0;
    end else begin
      if ($isunknown(bvalid)) sb_fail($sformatf("AXI %0d BVALID unknown", PORT));
      if (bvalid && bready) begin
        axi_rsp_t e;
        e.cyc  = cycle;
        e.port = PORT;
        e.is_b = 1'b1;
        e.id   = bid;
        e.resp = bresp;
        e.last = 1'b1;
        axi_rsp_q.push_back(e);
        wr_out--;
      end
      bready <= ($urandom % 100) < axi_bready_pct[PORT];
    end
  end

endmodule
