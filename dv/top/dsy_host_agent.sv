// Host agent: a coherent host cache on the four host ownership channels
module dsy_host_agent (
    input logic clk,
    input logic rst_n,
    output logic req_valid,
    input logic req_ready,
    output logic req_op,
    output logic [47:0] req_addr,
    output logic [7:0] req_txn,
    output logic wb_valid,
    input logic wb_ready,
    output logic [2:0] wb_op,
    output logic [47:0] wb_addr,
    output logic [7:0] wb_txn,
    output logic [511:0] wb_data,
    output logic [7:0] wb_poison,
    output logic wb_last,
    input logic rcl_valid,
    output logic rcl_ready,
    input logic rcl_op,
    input logic [47:0] rcl_addr,
    input logic gnt_valid,
    output logic gnt_ready,
    input logic [1:0] gnt_op,
    input logic [47:0] gnt_addr,
    input logic [7:0] gnt_txn,
    input logic [511:0] gnt_data,
    input logic [7:0] gnt_poison,
    input logic gnt_last
);
  import dsy_tb_pkg::*;

  int wb_beat;
  int gnt_beat;
  bit [511:0] gnt_first;
  bit [1:0] gnt_first_op;
  bit [47:0] gnt_first_addr;
  bit [7:0] gnt_first_txn;
  longint req_gap_until;
  longint wb_gap_until;
  bit req_free;
  bit wb_free;
  int reset_age;

  function automatic int free_txn();
    int t = $urandom % 256;
    for (int i = 0; i < 256; i++) if (!host_txn_busy[(t+i)%256]) return (t + i) % 256;
    return -1;
  endfunction

  function automatic bit [1023:0] rand_line();
    bit [1023:0] d;
    for (int i = 0; i < 32; i++) d[i*32+:32] = $urandom;
    return d;
  endfunction

  // Request of a line, legal only with nothing of the line in progress
  function automatic bit can_request(dsy_host_line h, bit unique_req);
    if (h.pending != HREQ_NONE || h.evicting) return 0;
    return unique_req ? (h.state != HS_E) : (h.state == HS_I);
  endfunction

  function automatic void send_request(dsy_host_line h, bit unique_req);
    host_msg_t m;
    int t = free_txn();
    if (t < 0) sb_fail("host agent ran out of transaction numbers");
    host_txn_busy[t] = 1;
    h.pending = unique_req ? HREQ_RU : HREQ_RS;
    h.txn = 8'(t);
    h.t_request = cycle;
    m.op = {2'b0, unique_req};
    m.line = h.line;
    m.txn = 8'(t);
    m.has_data = 0;
    m.not_before = cycle;
    host_req_out.push_back(m);
    host_pending_count++;
  endfunction

  function automatic void queue_wb(bit [2:0] op, bit [40:0] line, bit [7:0] txn,
                                   bit [1023:0] data, bit has_data, longint delay);
    host_msg_t m;
    m.op = op;
    m.line = line;
    m.txn = txn;
    m.data = data;
    m.has_data = has_data;
    m.not_before = cycle + delay;
    host_wb_out.push_back(m);

    // Data count as the host's until they commit in the slice
    if (has_data) begin
      host_data_t d;
      d.data = data;
      d.halves = 2'b00;
      d.op = op;
      host_data_exp[line].push_back(d);
    end
  endfunction

  function automatic void store(dsy_host_line h);
    bit [1023:0] d = rand_line();
    int lo = $urandom % 128;
    int n = 1 + $urandom % (128 - lo);
    for (int b = lo; b < lo + n; b++) h.data[b*8+:8] = d[b*8+:8];
    h.dirty = 1;
  endfunction

  function automatic void evict(dsy_host_line h);
    int t = free_txn();
    if (t < 0) sb_fail("host agent ran out of transaction numbers");
    host_txn_busy[t] = 1;
    h.evict_txn = 8'(t);
    queue_wb(h.dirty ? HWB_DIRTY_EVICT : HWB_CLEAN_EVICT, h.line, 8'(t), h.data, h.dirty, 0);
    h.state = HS_I;
    h.dirty = 0;
    h.evicting = 1;
    host_evicting_count++;
    st_host_evict++;
  endfunction

  // Directed commands run in order, each once its line allows it
  function automatic void run_command();
    host_cmd_t c;
    dsy_host_line h;
    if (host_cmd_q.size() == 0) return;
    c = host_cmd_q[0];
    h = host_line(c.line);
    case (c.kind)
      HCMD_RS, HCMD_RU: begin
        if (!can_request(h, c.kind == HCMD_RU)) return;
        send_request(h, c.kind == HCMD_RU);
      end
      HCMD_STORE: begin
        if (h.pending != HREQ_NONE) return;
        if (h.state != HS_E) host_fail(c.line, "test asks the host to store into a line it does not own");
        store(h);
      end
      default: begin
        if (h.pending != HREQ_NONE) return;
        if (h.state == HS_I) host_fail(c.line, "test asks the host to evict a line it does not hold");
        evict(h);
      end
    endcase
    void'(host_cmd_q.pop_front());
  endfunction

  // Random traffic over the pool
  function automatic void random_step();
    dsy_host_line h;
    if (!host_active || host_pool.size() == 0 || ($urandom % 100) >= host_op_pct) return;
    h = host_line(host_pool[$urandom%host_pool.size()]);
    if (h.pending != HREQ_NONE || h.evicting) return;
    case (h.state)
      HS_I: if (host_pending_count < host_max_pending) send_request(h, ($urandom % 100) < host_ru_pct);
      HS_S: begin
        if (($urandom % 100) < host_evict_pct) evict(h);
        else if (host_pending_count < host_max_pending && ($urandom % 100) < host_ru_pct)
          send_request(h, 1'b1);
      end
      default: begin
        if (($urandom % 100) < host_evict_pct) evict(h);
        else if (($urandom % 100) < host_store_pct) store(h);
      end
    endcase
  endfunction

  // A recall is answered at once, whatever the agent has pending
  function automatic void take_recall(bit to_shared, bit [40:0] line);
    dsy_host_line h = host_line(line);
    bit with_data = (h.state == HS_E) && h.dirty;
    queue_wb(with_data ? HWB_RECALL_ACK_DATA : HWB_RECALL_ACK, line, 8'h00, h.data, with_data,
             host_recall_delay);
    h.answers_queued++;
    h.answers_open++;
    if (h.state != HS_I) begin
      if (to_shared) h.state = HS_S;
      else h.state = HS_I;
      h.dirty = 0;
    end
    h.recalls++;
    host_rcl_audit_q.push_back(line);
    st_host_recall++;
    host_dir_recalls++;
    host_rcl_log_cycle.push_back(cycle);
    host_rcl_log_line.push_back(line);
    host_rcl_log_shared.push_back(to_shared);
  endfunction

  function automatic void take_grant(bit [1:0] op, bit [40:0] line, bit [7:0] txn,
                                     bit [1023:0] data);
    dsy_host_line h = host_line(line);
    if (op == HGNT_EVICT_ACK) begin
      if (!h.evicting) host_fail(line, "EvictAck with no evict outstanding");
      if (txn != h.evict_txn)
        host_fail(line, $sformatf("EvictAck transaction %h, evict had %h", txn, h.evict_txn));
      host_txn_busy[txn] = 0;
      h.evicting = 0;
      host_evicting_count--;
      return;
    end
    if (op != HGNT_SHARED && op != HGNT_EXCLUSIVE)
      host_fail(line, $sformatf("unknown grant operation %0d", op));
    if (h.pending == HREQ_NONE) host_fail(line, "grant with no request outstanding");
    if (txn != h.txn) host_fail(line, $sformatf("grant transaction %h, request had %h", txn, h.txn));
    if ((op == HGNT_EXCLUSIVE) != (h.pending == HREQ_RU))
      host_fail(line, $sformatf("%s grant for a %s", op == HGNT_EXCLUSIVE ? "exclusive" : "shared",
                                h.pending == HREQ_RU ? "ReadUnique" : "ReadShared"));
    if (!host_grant_owed(line)) host_fail(line, "grant with no HOST commit behind it");
    begin
      host_snap_t s = host_grant_exp[line].pop_front();
      if (host_grant_exp[line].size() == 0) host_grant_exp.delete(line);
      for (int w = 0; w < 16; w++)
      if (!s.skip[w] && data[w*64+:64] != s.data[w*64+:64])
        host_fail(line, $sformatf(
                  "grant word %0d is %h, the order had %h at the commit in cycle %0d", w,
                  data[w*64+:64], s.data[w*64+:64], s.cyc));
    end
    h.state = (op == HGNT_EXCLUSIVE) ? HS_E : HS_S;
    h.data = data;
    h.dirty = 0;
    h.pending = HREQ_NONE;
    h.grants++;
    host_txn_busy[txn] = 0;
    host_pending_count--;
    queue_wb(HWB_GRANT_ACK, line, txn, '0, 1'b0, 0);
    h.ack_queued = 1;
    st_host_grant++;
    host_gnt_log_cycle.push_back(cycle);
    host_gnt_log_line.push_back(line);
  endfunction

  // No poisoned write-back data yet
  assign wb_poison = 8'h00;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
      wb_valid <= 1'b0;
      wb_last <= 1'b0;
      rcl_ready <= 1'b0;
      gnt_ready <= 1'b0;
      wb_beat = 0;
      gnt_beat = 0;
      req_gap_until = 0;
      wb_gap_until = 0;
    end else begin
      if ($isunknown({req_ready, wb_ready, rcl_valid, gnt_valid}))
        sb_fail("host channel handshake signal unknown");

      // Rule 2: no recall offered before the latest grant of its line is acknowledged
      if (rcl_valid && host_lines.exists(rcl_addr[47:7]) && host_lines[rcl_addr[47:7]].ack_queued)
        host_fail(rcl_addr[47:7], "recall offered before the slice took the GrantAck of the line");
      if (rcl_valid && host_grant_owed(rcl_addr[47:7]))
        host_fail(rcl_addr[47:7], "recall offered while the grant of the line is on its way");

      // Rule 6: no grant while a recall of the line is outstanding
      if (gnt_valid && gnt_op != HGNT_EVICT_ACK && gnt_beat == 0) begin
        if (host_lines.exists(gnt_addr[47:7]) && host_lines[gnt_addr[47:7]].answers_queued > 0)
          host_fail(gnt_addr[47:7], "grant offered before the slice took the recall answer");
        if (rcl_valid && rcl_addr[47:7] == gnt_addr[47:7])
          host_fail(gnt_addr[47:7], "grant offered while a recall of the line is offered");
      end

      // Request channel, back to back when the gap comes out zero
      req_free = !req_valid;
      if (req_valid && req_ready) begin
        void'(host_req_out.pop_front());
        req_valid <= 1'b0;
        req_free = 1;
        req_gap_until = cycle + $urandom % (host_req_gap_max + 1);
        host_last_progress = cycle;
      end
      if (req_free && host_req_out.size() > 0 && cycle >= req_gap_until &&
          cycle >= host_req_out[0].not_before) begin
        req_valid <= 1'b1;
        req_op <= host_req_out[0].op[0];
        req_addr <= {host_req_out[0].line, 7'b0};
        req_txn <= host_req_out[0].txn;
      end

      // Write-back channel, two beats for a line of data
      wb_free = !wb_valid;
      if (wb_valid && wb_ready) begin
        host_msg_t m;
        m = host_wb_out[0];
        host_last_progress = cycle;

        // The slice may start on a message at its first beat
        if (wb_beat == 0) begin
          host_compl_t cm;
          cm.op = m.op;
          cm.line = m.line;
          cm.data = m.data;
          cm.has_data = m.has_data;
          cm.records = 0;
          host_compl_q.push_back(cm);
        end
        if (m.has_data && wb_beat == 0) begin
          wb_beat = 1;
          wb_data <= m.data[1023:512];
          wb_last <= 1'b1;
        end else begin
          dsy_host_line h;
          h = host_line(m.line);
          void'(host_wb_out.pop_front());
          wb_valid <= 1'b0;
          wb_free = 1;
          wb_beat = 0;
          wb_gap_until = cycle + $urandom % (host_wb_gap_max + 1);
          if (m.op == HWB_GRANT_ACK) h.ack_queued = 0;
          if (m.op == HWB_RECALL_ACK || m.op == HWB_RECALL_ACK_DATA) h.answers_queued--;
          host_ack_log_cycle.push_back(cycle);
          host_ack_log_line.push_back(m.line);
          host_ack_log_op.push_back(m.op);
        end
      end
      if (wb_free && !host_hold_wb && host_wb_out.size() > 0 && cycle >= wb_gap_until &&
          cycle >= host_wb_out[0].not_before) begin
        wb_valid <= 1'b1;
        wb_op <= host_wb_out[0].op;
        wb_addr <= {host_wb_out[0].line, 7'b0};
        wb_txn <= host_wb_out[0].txn;
        wb_data <= host_wb_out[0].has_data ? host_wb_out[0].data[511:0] : '0;
        wb_last <= !host_wb_out[0].has_data;
        wb_beat = 0;
      end

      // Recall channel
      if (rcl_valid && rcl_ready) begin
        if ($isunknown({rcl_op, rcl_addr})) sb_fail("recall fields unknown");
        if (rcl_addr[6:0] != 0) sb_fail($sformatf("recall address %h not line aligned", rcl_addr));
        take_recall(rcl_op == HRCL_TO_SHARED, rcl_addr[47:7]);
        host_last_progress = cycle;
      end
      rcl_ready <= !host_hold_recalls && ($urandom % 100) < host_rcl_ready_pct;

      // Grant channel
      if (gnt_valid && gnt_ready) begin
        if ($isunknown({gnt_op, gnt_addr, gnt_txn, gnt_last})) sb_fail("grant fields unknown");
        if (gnt_addr[6:0] != 0) sb_fail($sformatf("grant address %h not line aligned", gnt_addr));
        host_last_progress = cycle;
        if (gnt_beat == 0 && gnt_op != HGNT_EVICT_ACK) begin
          if (gnt_last) host_fail(gnt_addr[47:7], "grant data of one beat");
          gnt_first = gnt_data;
          gnt_first_op = gnt_op;
          gnt_first_addr = gnt_addr;
          gnt_first_txn = gnt_txn;
          gnt_beat = 1;
        end else if (gnt_beat == 0) begin
          if (!gnt_last) host_fail(gnt_addr[47:7], "EvictAck without last");
          take_grant(gnt_op, gnt_addr[47:7], gnt_txn, '0);
        end else begin
          if (!gnt_last) host_fail(gnt_addr[47:7], "grant of more than two beats");
          if (gnt_op != gnt_first_op || gnt_addr != gnt_first_addr || gnt_txn != gnt_first_txn)
            host_fail(gnt_addr[47:7], "grant fields changed between its beats");
          gnt_beat = 0;
          take_grant(gnt_op, gnt_addr[47:7], gnt_txn, {gnt_data, gnt_first});
        end
      end
      gnt_ready <= !host_hold_grants && ($urandom % 100) < host_gnt_ready_pct;

      // New work
      run_command();
      random_step();

      // Watchdog on host work
      if (host_busy_lines() == 0) host_last_progress = cycle;
      else if (cycle - host_last_progress > host_stall_limit) begin
        $display("host channels: request valid %b ready %b, write-back valid %b ready %b", req_valid,
                 req_ready, wb_valid, wb_ready);
        host_ref_dump();
        host_fail(host_req_out.size() > 0 ? host_req_out[0].line : 41'h0, $sformatf(
                  "host watchdog: no host progress for %0d cycles, %0d requests pending",
                  host_stall_limit, host_pending_count));
      end
    end
  end

  // Nothing is offered or taken while the slice is in reset
  always @(posedge clk) begin
    reset_age <= rst_n ? 0 : reset_age + 1;
    if (!rst_n && reset_age >= 2) begin
      if (req_ready !== 1'b0 || wb_ready !== 1'b0) sb_fail("host channel ready during reset");
      if (rcl_valid !== 1'b0 || gnt_valid !== 1'b0) sb_fail("host channel valid during reset");
    end
  end

endmodule
