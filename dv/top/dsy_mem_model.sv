// AXI4 512-bit memory with latency, bank conflicts and reordering
module dsy_mem_model (
    input logic clk,
    input logic rst_n,
    input logic awvalid,
    output logic awready,
    input logic [7:0] awid,
    input logic [47:0] awaddr,
    input logic [7:0] awlen,
    input logic [2:0] awsize,
    input logic [1:0] awburst,
    input logic wvalid,
    output logic wready,
    input logic [511:0] wdata,
    input logic [63:0] wstrb,
    input logic [7:0] wuser,
    input logic wlast,
    output logic bvalid,
    input logic bready,
    output logic [7:0] bid,
    output logic [1:0] bresp,
    input logic arvalid,
    output logic arready,
    input logic [7:0] arid,
    input logic [47:0] araddr,
    input logic [7:0] arlen,
    input logic [2:0] arsize,
    input logic [1:0] arburst,
    output logic rvalid,
    input logic rready,
    output logic [7:0] rid,
    output logic [511:0] rdata,
    output logic [1:0] rresp,
    output logic [7:0] ruser,
    output logic rlast
);
  import dsy_tb_pkg::*;

  localparam int NUM_MEM_BANKS = 8;

  typedef struct {
    bit [7:0] id;
    bit [41:0] half;
    longint due;
    bit err;
  } rd_t;

  typedef struct {
    bit [7:0] id;
    bit [47:0] addr;
    int beats;
    int got;
    longint due;
    bit err;
    bit from_maint;
    mnt_copy_t copy;
  } wr_t;

  rd_t rd_q[$];
  wr_t aw_q[$];
  wr_t b_q[$];
  bit [511:0] w_data_q[$];
  bit [63:0] w_strb_q[$];
  bit [7:0] w_user_q[$];
  bit w_last_q[$];
  longint bank_free[NUM_MEM_BANKS];
  int rd_line[bit [40:0]];
  int wr_line[bit [40:0]];
  bit [40:0] b_line;
  bit b_err;
  bit b_cmd;

  function automatic bit [2:0] bank_of(bit [41:0] h);
    return h[2:0] ^ h[5:3];
  endfunction

  function automatic void line_inc(ref int tbl[bit [40:0]], input bit [40:0] line);
    if (tbl.exists(line)) tbl[line]++;
    else tbl[line] = 1;
  endfunction

  function automatic void line_dec(ref int tbl[bit [40:0]], input bit [40:0] line);
    tbl[line]--;
    if (tbl[line] == 0) tbl.delete(line);
  endfunction

  function automatic bit writeback_matches(bit [511:0] wd, bit [63:0] ws, bit [7:0] wu,
                                           bit [511:0] img, bit [7:0] ip, bit [7:0] iu);
    for (int w = 0; w < 8; w++) begin
      if (ws[w*8+:8] == 0 || iu[w]) continue;
      if (ip[w] != wu[w]) return 0;
      if (ip[w]) continue;
      for (int b = w * 8; b < w * 8 + 8; b++) if (ws[b] && wd[b*8+:8] != img[b*8+:8]) return 0;
    end
    return 1;
  endfunction

  // Write-back data must equal the serialized image, because no write to
  // the line can commit until this write has its B. A host half of an absent
  // line is the exception: it commits without waiting, and its own write then
  // follows the B of one recorded before it, which may still carry the data
  // from before the half.
  function automatic void check_writeback(bit [41:0] h, bit [511:0] wd, bit [63:0] ws,
                                          bit [7:0] wu, wr_t e);
    bit [511:0] img = img_get(h);
    bit [  7:0] ip = img_pget(h);
    bit [  7:0] iu = img_uget(h);
    if (host_prior.exists(h))
      while (host_prior[h].size() > 0 && cycle - host_prior[h][0].cyc > 2000)
        void'(host_prior[h].pop_front());
    if (!e.from_maint && host_prior.exists(h) && !writeback_matches(wd, ws, wu, img, ip, iu))
      foreach (host_prior[h][k])
      if (writeback_matches(wd, ws, wu, host_prior[h][k].data, host_prior[h][k].pois,
                            host_prior[h][k].unk)) begin
        if (trace_on && h[41:1] == trace_line)
          $display("[%0d] trace: write-back of half %0d carries the data from before the host half of cycle %0d",
                   cycle, h[0], host_prior[h][k].cyc);
        st_host_prior_wb++;
        repeat (k + 1) void'(host_prior[h].pop_front());
        return;
      end
    host_prior.delete(h);
    if (e.from_maint) begin
      img = e.copy.data[h[0]];
      ip  = e.copy.pois[h[0]];
      iu  = e.copy.unk[h[0]];
      for (int b = 0; b < 64; b++)
      if (ws[b] && !e.copy.sectors[h[0]*2+b/32])
        sb_fail($sformatf("maintenance write-back of half %h strobes byte %0d outside its sectors",
                          h, b));
    end
    for (int w = 0; w < 8; w++) begin
      if (ws[w*8+:8] == 0 || iu[w]) continue;
      if (ip[w]) begin
        if (!wu[w])
          sb_fail($sformatf("poisoned word %0d of half %h written back without WUSER", w, h));
        continue;
      end
      if (wu[w]) sb_fail($sformatf("clean word %0d of half %h written back poisoned", w, h));
      for (int b = w * 8; b < w * 8 + 8; b++)
      if (ws[b] && wd[b*8+:8] != img[b*8+:8])
        sb_fail($sformatf(
                "write-back of half %h byte %0d is %h, serialized value %h",
                h,
                b,
                wd[b*8+:8],
                img[b*8+:8]
                ));
    end
  endfunction

  // Read address
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arready <= 1'b0;
      rd_q.delete();
      rd_line.delete();
      foreach (bank_free[i]) bank_free[i] = 0;
    end else begin
      if ($isunknown(arvalid)) sb_fail("memory ARVALID unknown");
      if (arvalid && arready) begin
        rd_t e;
        longint start;
        bit [2:0] bank;
        if (arlen != 0 || arsize != 3'd6 || arburst != AXI_BURST_INCR || araddr[5:0] != 0)
          sb_fail($sformatf(
                  "memory read not a single aligned 64-byte beat: addr %h len %0d size %0d",
                  araddr,
                  arlen,
                  arsize
                  ));
        e.id   = arid;
        e.half = araddr[47:6];
        bank   = bank_of(e.half);
        if (wr_line.exists(e.half[41:1]))
          sb_fail($sformatf("memory read of line %h while its write is outstanding", e.half[41:1]));
        foreach (rd_q[i])
        if (rd_q[i].id == arid)
          sb_fail($sformatf("memory read id %h reused while outstanding", arid));
        start = (bank_free[bank] > cycle) ? bank_free[bank] : cycle;
        bank_free[bank] = start + mem_bank_busy;
        e.due = start + mem_latency;

        // A latency range draws each read's latency from it
        if (mem_latency_max > mem_latency) e.due += $urandom % (mem_latency_max - mem_latency + 1);
        e.err = ($urandom % 1000) < mem_rerr_pct * 10;
        if (mem_rerr_once.exists(e.half)) begin
          e.err = 1;
          mem_rerr_once.delete(e.half);
        end
        rd_q.push_back(e);
        if (trace_on && e.half[41:1] == trace_line)
          $display("[%0d] trace: memory AR half %0d id %h", cycle, e.half[0], arid);
        line_inc(rd_line, e.half[41:1]);
        mem_ar_count++;
        mem_ar_log_cycle.push_back(cycle);
        mem_ar_log_half.push_back(e.half);
        mem_ar_log_id.push_back(arid);
      end
      arready <= ($urandom % 100) < mem_ready_pct;
    end
  end

  // Read data: any due read that is not held, oldest first per id
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rvalid <= 1'b0;
      rlast  <= 1'b0;
    end else begin
      if (rvalid && rready) rvalid <= 1'b0;
      if (!rvalid || rready) begin
        automatic int pick = -1;
        automatic int n = 0;
        foreach (rd_q[i])
        if (rd_q[i].due <= cycle && !mem_r_hold.exists(rd_q[i].half)) begin
          n++;
          if (pick < 0 || (mem_reorder != 0 && ($urandom % n) == 0)) pick = i;
        end
        if (pick >= 0) begin
          automatic rd_t e = rd_q[pick];
          rd_q.delete(pick);
          line_dec(rd_line, e.half[41:1]);
          rvalid <= 1'b1;
          rid <= e.id;
          rlast <= 1'b1;
          if (e.err) begin
            rdata <= ~mem_get(e.half);
            rresp <= AXI_RESP_SLVERR;
            ruser <= 8'h00;
            mem_rerr_at[e.half].push_back(cycle + 1);
          end else begin
            rdata <= mem_get(e.half);
            rresp <= AXI_RESP_OKAY;
            ruser <= mem_pget(e.half);
          end
          if (trace_on && e.half[41:1] == trace_line)
            $display("[%0d] trace: memory R half %0d id %h%s", cycle + 1, e.half[0], e.id,
                     e.err ? " error" : "");
          mem_r_beats++;
          mem_r_last[e.half] = cycle + 1;
        end
      end
    end
  end

  // Write address and data
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      aw_q.delete();
      b_q.delete();
      wr_line.delete();
      w_data_q.delete();
      w_strb_q.delete();
      w_user_q.delete();
      w_last_q.delete();
    end else begin
      if ($isunknown({awvalid, wvalid})) sb_fail("memory AWVALID or WVALID unknown");
      if (awvalid && awready) begin
        wr_t e;
        if (awlen > 1 || awsize != 3'd6 || awburst != AXI_BURST_INCR ||
            awaddr[5:0] != 0 || (awlen == 1 && awaddr[6] != 0))
          sb_fail(
              $sformatf(
              "memory write not one or two aligned 64-byte beats: addr %h len %0d", awaddr, awlen));
        if (wr_line.exists(awaddr[47:7]))
          sb_fail($sformatf("two writes of line %h outstanding", awaddr[47:7]));
        if (rd_line.exists(awaddr[47:7]))
          sb_fail($sformatf("write of line %h while its read is outstanding", awaddr[47:7]));
        e.id = awid;
        e.addr = awaddr;
        e.beats = awlen + 1;
        e.got = 0;
        e.err = 0;
        e.from_maint = mnt_wb_copy.exists(awaddr[47:7]);
        // A copy is used up once writes have covered all its sectors
        if (e.from_maint) begin
          bit [3:0] covered;
          covered = '0;
          e.copy = mnt_wb_copy[awaddr[47:7]][0];
          for (int i = 0; i <= int'(awlen); i++) covered[(int'(awaddr[6])+i)*2+:2] = 2'b11;
          mnt_wb_copy[awaddr[47:7]][0].sectors &= ~covered;
          if (mnt_wb_copy[awaddr[47:7]][0].sectors == 0) begin
            void'(mnt_wb_copy[awaddr[47:7]].pop_front());
            if (mnt_wb_copy[awaddr[47:7]].size() == 0) mnt_wb_copy.delete(awaddr[47:7]);
          end
        end
        aw_q.push_back(e);
        line_inc(wr_line, awaddr[47:7]);
        mem_aw_count++;
        mem_aw_log_cycle.push_back(cycle);
        mem_aw_log_half.push_back(awaddr[47:6]);
      end
      if (wvalid && wready) begin
        w_data_q.push_back(wdata);
        w_strb_q.push_back(wstrb);
        w_user_q.push_back(wuser);
        w_last_q.push_back(wlast);
      end

      // Apply W beats to the oldest address
      while (aw_q.size() > 0 && w_data_q.size() > 0) begin
        automatic bit [41:0] h = aw_q[0].addr[47:6] + 42'(aw_q[0].got);
        automatic bit [511:0] d = mem_get(h);
        automatic bit [7:0] p = mem_pget(h);
        automatic bit [511:0] wd = w_data_q.pop_front();
        automatic bit [63:0] ws = w_strb_q.pop_front();
        automatic bit [7:0] wu = w_user_q.pop_front();
        automatic bit wl = w_last_q.pop_front();
        mem_w_t log;
        if (mem_w_limit.exists(h) && (ws & ~mem_w_limit[h]) != 0)
          sb_fail($sformatf(
                  "memory write of half %h strobes %h, of which %h are bytes the cache cannot hold",
                  h,
                  ws,
                  ws & ~mem_w_limit[h]
                  ));
        if (wb_check_image) check_writeback(h, wd, ws, wu, aw_q[0]);
        else host_prior.delete(h);
        for (int b = 0; b < 64; b++) if (ws[b]) d[b*8+:8] = wd[b*8+:8];
        for (int w = 0; w < 8; w++)
        if (ws[w*8+:8] == 8'hFF) p[w] = wu[w];
        else if (ws[w*8+:8] != 0) p[w] = p[w] | wu[w];
        if (trace_on && h[41:1] == trace_line)
          $display("[%0d] trace: memory W half %0d strobe %h user %h", cycle, h[0], ws, wu);
        mem_data[h] = d;
        mem_pois[h] = p;
        log.cyc = cycle;
        log.half = h;
        log.data = wd;
        log.strb = ws;
        log.user = wu;
        log.last = wl;
        mem_w_log.push_back(log);
        aw_q[0].got++;
        if (wl != (aw_q[0].got == aw_q[0].beats))
          sb_fail($sformatf("memory WLAST %0d on beat %0d of %0d", wl, aw_q[0].got, aw_q[0].beats));
        if (aw_q[0].got == aw_q[0].beats) begin
          automatic wr_t e = aw_q.pop_front();
          e.due = cycle + mem_b_delay_min + ($urandom % (mem_b_delay_max - mem_b_delay_min + 1));
          e.err = ($urandom % 1000) < mem_berr_pct * 10;
          if (mem_berr_once.exists(e.addr[47:7])) begin
            e.err = 1;
            mem_berr_once.delete(e.addr[47:7]);
          end
          b_q.push_back(e);
        end
      end
      awready <= ($urandom % 100) < mem_ready_pct;
      wready  <= ($urandom % 100) < mem_ready_pct;
    end
  end

  // Write response, reordered across ids
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bvalid <= 1'b0;
    end else begin
      if (bvalid && bready) begin
        bvalid <= 1'b0;
        mem_b_count++;
        line_dec(wr_line, b_line);
        mem_b_log_cycle.push_back(cycle);
        mem_b_log_line.push_back(b_line);
        if (b_err) begin
          mem_berr_log_cycle.push_back(cycle);
          mem_berr_log_cmd.push_back(b_cmd);
        end
      end
      if ((!bvalid || bready) && !mem_b_stall) begin
        automatic int pick = -1;
        automatic int n = 0;
        foreach (b_q[i])
        if (b_q[i].due <= cycle) begin
          automatic bit older_same_id = 0;
          for (int j = 0; j < i; j++) if (b_q[j].id == b_q[i].id) older_same_id = 1;
          if (older_same_id) continue;
          n++;
          if (pick < 0 || (mem_reorder != 0 && ($urandom % n) == 0)) pick = i;
        end
        if (pick >= 0) begin
          automatic wr_t e = b_q[pick];
          b_q.delete(pick);
          b_line <= e.addr[47:7];
          b_err <= e.err;
          b_cmd <= e.from_maint && !e.copy.walk;
          bvalid <= 1'b1;
          bid <= e.id;
          bresp <= e.err ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        end
      end
    end
  end

  function automatic int reads_in_flight();
    return rd_q.size();
  endfunction

endmodule
