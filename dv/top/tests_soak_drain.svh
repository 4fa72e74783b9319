// Soak that stops its sources at +soak_stop_at and drains, to tell a hang from a long wait

// Nothing here draws a random number before the stop, so up to the stop the
// stimulus is that of the soak with the same seed
longint soak_stop_at;
longint soak_late_age = 2000;
bit soak_stopped;
bit soak_stop_mnt;
dsy_req soak_late[$];
bit [40:0] soak_late_host[$];

function automatic void soak_late_add(dsy_req r, string what);
  if (r.closed || cycle - r.t_accept <= soak_late_age) return;
  soak_late.push_back(r);
  $display("[%0d] soak stop: %s addr %h open %0d cycles", cycle, what, r.addr, cycle - r.t_accept);
endfunction

always @(posedge clk)
  if (test_name == "soak_drain" && soak_stop_at > 0 && !soak_stopped && !in_reset &&
      cycle >= soak_stop_at) begin
    soak_stopped = 1'b1;
    soak_on = 1'b0;
    soak_fp_on = 1'b0;
    host_active = 1'b0;
    soak_req_bound = 64'd1_000_000;
    soak_stop_mnt = mnt_finished != mnt_accepted;
    $display("[%0d] soak stop: sources stopped, %0d outstanding, command %s", cycle, outstanding,
             soak_stop_mnt ? $sformatf("running since %0d", mnt_accept) : "idle");
    foreach (cp_out[k])
    soak_late_add(cp_out[k], $sformatf("port %0d opcode %0d", cp_out[k].src, cp_out[k].opcode));
    foreach (axi_rd_out[k]) foreach (axi_rd_out[k][i]) soak_late_add(axi_rd_out[k][i], "AXI read");
    foreach (axi_wr_out[k]) foreach (axi_wr_out[k][i]) soak_late_add(axi_wr_out[k][i], "AXI write");
    foreach (host_lines[l])
    if (host_lines[l].pending != HREQ_NONE && cycle - host_lines[l].t_request > soak_late_age) begin
      soak_late_host.push_back(l);
      $display("[%0d] soak stop: host request of line %h open %0d cycles", cycle, l,
               cycle - host_lines[l].t_request);
    end
  end

// Closures after the stop
always @(posedge clk)
  if (soak_stopped) begin
    for (int i = soak_late.size() - 1; i >= 0; i--)
    if (soak_late[i].closed) begin
      $display("[%0d] soak stop: request to %h accepted at %0d closed %0d cycles after the stop",
               cycle, soak_late[i].addr, soak_late[i].t_accept, cycle - soak_stop_at);
      soak_late.delete(i);
    end
    for (int i = soak_late_host.size() - 1; i >= 0; i--)
    if (host_lines[soak_late_host[i]].pending == HREQ_NONE) begin
      $display("[%0d] soak stop: host request of line %h closed %0d cycles after the stop", cycle,
               soak_late_host[i], cycle - soak_stop_at);
      soak_late_host.delete(i);
    end
    if (soak_stop_mnt && mnt_finished == mnt_accepted) begin
      $display("[%0d] soak stop: command accepted at %0d done %0d cycles after the stop", cycle,
               mnt_accept, cycle - soak_stop_at);
      soak_stop_mnt = 1'b0;
    end
  end

// Commit records, maintenance engine and write-back buffer in the window
// +trace_from to +trace_to
longint soak_trace_from;
longint soak_trace_to;
string  soak_trace_state;
string  soak_trace_last;

always @(posedge clk)
  if (!in_reset && cycle >= soak_trace_from && cycle <= soak_trace_to && soak_trace_to > 0) begin
    if (u_dut.u_tag_pipe.cs_valid || u_dut.u_tag_pipe.cs_sb_valid)
      $display(
          "[%0d] rec %s src %0d rid %0d opc %0d out %0d part %0d line %h half %0d mask %h reason %0d",
          cycle,
          u_dut.u_tag_pipe.cs_valid ? "commit" : "back",
          u_dut.u_tag_pipe.cs_src,
          u_dut.u_tag_pipe.cs_rid,
          u_dut.u_tag_pipe.cs_opc,
          u_dut.u_tag_pipe.cs_outcome,
          u_dut.u_tag_pipe.cs_part,
          u_dut.u_tag_pipe.cs_line,
          u_dut.u_tag_pipe.cs_half,
          u_dut.u_tag_pipe.cs_mask,
          u_dut.u_tag_pipe.cs_sb_reason
      );
    if (m_awvalid && m_awready) $display("[%0d] mem AW id %h addr %h", cycle, m_awid, m_awaddr);
    if (m_bvalid && m_bready) $display("[%0d] mem B id %h", cycle, m_bid);
    if (u_dut.src_chk_valid[NUM_PORTS] && u_dut.src_chk_admit[NUM_PORTS])
      $display(
          "[%0d] ce admitted line %h half %0d",
          cycle,
          u_dut.src_chk_op[NUM_PORTS*OP_W+OP_LINE_LO+:41],
          u_dut.src_chk_op[NUM_PORTS*OP_W+OP_HALF]
      );
    soak_trace_state = $sformatf(
        "mnt rsv %0d/%0d wait %0d hold %0d/%0d set %0d slots %0d%0d%0d%0d held %b wbb occ %0d slots %0d rsv mnt %0d host %0d queue %0d ce %0d",
        u_dut.u_maint.mn_rsv_q,
        u_dut.u_maint.mn_rsv_slot_q,
        u_dut.u_maint.mn_room_wait_q,
        u_dut.u_maint.mn_hold_q,
        u_dut.u_maint.mn_hold_slot_q,
        u_dut.u_maint.mn_hold_set_q,
        u_dut.u_maint.mn_st_q[0],
        u_dut.u_maint.mn_st_q[1],
        u_dut.u_maint.mn_st_q[2],
        u_dut.u_maint.mn_st_q[3],
        u_dut.u_maint.mn_st_held_q,
        u_dut.u_wbb.data_occ_q[0],
        u_dut.u_wbb.slot_occ_q[0],
        u_dut.u_wbb.rsv_mnt_q,
        u_dut.u_wbb.rsv_host_q,
        u_dut.u_hnq.u_count.hnq_occ_q[0],
        u_dut.src_chk_valid[NUM_PORTS]
    );
    if (soak_trace_state != soak_trace_last) $display("[%0d] state %s", cycle, soak_trace_state);
    soak_trace_last = soak_trace_state;
  end

// Maintenance as in the soak, with no limit of its own on the command
task automatic soak_drain_maintenance();
  int kind = $urandom % 3;
  int scope = $urandom % 5;
  int part = $urandom % NUM_PARTS;
  longint limit = longint'(SETS) * (NUM_WAYS + 2) * ((soak_interval + 2 > 4) ? soak_interval + 2 : 4) + 10000;
  case (scope)
    0: mnt_command(kind, MNT_RANGE, 0, '0, line_addr(40, $urandom % soak_ns), 1 + $urandom % 64);
    1: mnt_command(kind, MNT_RANGE, 0, '0, line_addr(40, 0) - 48'(8 * 128), SETS + 72);
    2, 3: begin
      bit [15:0] ways = (scope == 3) ? 16'($urandom) & 16'((32'h1 << NUM_WAYS) - 1) : '0;
      mnt_snap.delete();
      mnt_snap_skip.delete();
      mnt_rewritten.delete();
      if (ways == 0)
        for (int li = part; li < soak_no; li += NUM_PARTS)
        for (int h = 0; h < 2; h++) begin
          bit [41:0] hh = soak_own_addr(li) >> 6;
          hh[0] = 1'(h);
          if (img_data.exists(hh)) mnt_snapshot_half(hh);
        end
      mnt_command(kind, MNT_PART, part, ways, '0, 0, 1'b1);
      scope = (ways == 0) ? 2 : 3;
    end
    default: mnt_command(kind, MNT_ALL);
  endcase
  soak_n_mnt[kind][scope]++;
  $display("[%0d] soak: command kind %0d scope %0d accepted at %0d, soak limit %0d", cycle, kind,
           scope, mnt_accept, limit);
  hm_wait_done(4 * 400000, "in the soak");
  $display("[%0d] soak: command done %0d cycles after acceptance", cycle, cycle - mnt_accept);
endtask

task automatic soak_drain_chaos(int extra);
  int kinds[$] = '{0, 0, 1, 1, 2, 3, 4, 5, 6};
  if (soak_wide) begin
    kinds.push_back(7);
    kinds.push_back(8);
  end
  for (int n = 0; n < extra; n++) kinds.push_back($urandom % (soak_wide ? 9 : 7));
  kinds.shuffle();
  foreach (kinds[n]) begin
    if (soak_stopped) break;
    wait_cycles(100 + $urandom % 300);
    if (soak_stopped) break;
    $display("[%0d] soak: action %0d", cycle, kinds[n]);
    case (kinds[n])
      0: soak_drain_maintenance();
      1: soak_config();
      2: soak_ecc();
      3: soak_tag_parity();
      4: soak_dir_parity();
      5: soak_mem_errors();
      6: soak_knobs();
      7: soak_write_errors();
      default: soak_part_off();
    endcase
  end
endtask

task automatic t_soak_drain();
  int extra = 2;
  void'($value$plusargs("soak_extra=%d", extra));
  void'($value$plusargs("soak_stop_at=%d", soak_stop_at));
  void'($value$plusargs("soak_late_age=%d", soak_late_age));
  void'($value$plusargs("trace_from=%d", soak_trace_from));
  void'($value$plusargs("trace_to=%d", soak_trace_to));
  soak_wide = $test$plusargs("soak_wide");
  soak_interval = 2 + $urandom % 3;
  mnt_setup(soak_interval);
  soak_cycle0 = cycle;
  soak_ns = (160 < SETS - 16) ? 160 : SETS - 16;
  soak_no = 2 * soak_ns;
  soak_fp_set = 7;
  soak_fp_setup();
  soak_bound_reset();

  host_pool.delete();
  for (int li = 0; li < soak_ns; li += 2) host_pool.push_back(line_addr(40, li) >> 7);
  for (int s = 0; s < 3; s++)
    for (int k = 0; k < 12; k++) host_pool.push_back(hline(dir_set_of(line_addr(40, s) >> 7), k));
  host_op_pct = 20;

  soak_watch  = 1'b1;
  for (soak_phase = 0; soak_phase < 2; soak_phase++) begin
    soak_fp_on = 1'b1;
    soak_knobs();
    soak_traffic_start();
    soak_drain_chaos(extra);
    if (soak_stopped) break;
    soak_fp_check();
    if (soak_phase == 0) soak_reset();
    else soak_traffic_stop();
  end

  // Everything left must drain with no source running
  if (soak_stopped) begin
    soak_traffic_stop();
    $display("[%0d] soak stop: drained %0d cycles after the stop", cycle, cycle - soak_stop_at);
    if (soak_late.size() != 0 || soak_late_host.size() != 0)
      sb_fail("a request open at the stop is still open after the drain");
    soak_fp_check();
  end
  soak_final();
  soak_watch = 1'b0;
  $display("soak: %0d cycles, interval %0d, oldest request %0d cycles, %s", cycle - soak_cycle0,
           soak_interval, soak_oldest, soak_oldest_what);
  $display("SOAK_CYCLES %0d", cycle);
endtask

`DSY_TEST("soak_drain", t_soak_drain())
