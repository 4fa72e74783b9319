// Proof harness of the directory decision on one directory set of 8 entries and 16 lines
module dsy_hod_dir_fv (
    input logic clk,
    input logic rst_n,
    input logic [1:0] op_kind,
    input logic [3:0] op_tag,
    input logic op_write,
    input logic op_sys,
    input logic op_unique,
    input logic [2:0] op_cpl,
    input logic op_half,
    input logic op_commit,
    input logic op_fetch,
    input logic [2:0] rr_ptr,
    input logic rcl_room,
    input logic flip,
    input logic [2:0] flip_way,
    input logic [3:0] flip_bit,
    input logic pre_full,
    input logic [7:0] pre_excl,
    input logic [7:0] pre_rcl,
    input logic [7:0] pre_rcl_shared
);

  localparam int CAPACITY_KIB = 128;
  localparam int NUM_WAYS = 8;
  localparam int NUM_PORTS = 4;
  localparam int NUM_MSHRS = 32;

`include "dsy_params.vh"
`include "dsy_defs.vh"

  localparam int LINES = 16;
  localparam logic [1:0] KIND_IDLE = 2'd0;
  localparam logic [1:0] KIND_CHUNK = 2'd1;
  localparam logic [1:0] KIND_HREQ = 2'd2;
  localparam logic [1:0] KIND_CPL = 2'd3;

  // Reset once at the start
  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;
  always_comb if (init) assume (!rst_n);
  always_comb if (!init) assume (rst_n);

  // The run starts from the empty set or from a full one that the host filled earlier:
  // line w in way w, shared or exclusive, every grant acknowledged, and a recall of the
  // line outstanding where pre_rcl says so (to shared only for an exclusive line), so a
  // directory eviction is one request away and a lost recall one flip away
  logic pre_full_q;
  logic [7:0] pre_excl_q;
  logic [7:0] pre_rcl_q;
  logic [7:0] pre_rcl_shared_q;
  always_ff @(posedge clk) begin
    pre_full_q <= pre_full;
    pre_excl_q <= pre_excl;
    pre_rcl_q <= pre_rcl;
    pre_rcl_shared_q <= pre_rcl_shared;
  end
  always_comb begin
    assume ((pre_rcl_shared & ~(pre_rcl & pre_excl)) == 8'd0);
    if (!init) begin
      assume (pre_full == pre_full_q);
      assume (pre_excl == pre_excl_q);
      assume (pre_rcl == pre_rcl_q);
      assume (pre_rcl_shared == pre_rcl_shared_q);
    end
  end

  function automatic logic [9:0] preload(input int w);
    logic [8:0] body;
    body = {pre_rcl_shared[w], pre_rcl[w], 1'b0, pre_excl[w] ? DST_EXCL : DST_SHARED, 4'(w)};
    return pre_full ? {^body, body} : 10'd0;
  endfunction

  // The set as the commit stage sees it. Forwarding in the RAM shadow makes every write
  // visible to the next operation, so the harness applies writes at once. Tags above the
  // 16 harness lines are zero, so an entry is stored as its low tag bits, the state and
  // flag bits and the parity bit (10 bits), and every write is checked to fit.
  localparam int SE_W = 10;
  logic [SE_W-1:0] dir_q[DIR_WAYS];
  logic [DE_W-1:0] entry[DIR_WAYS];
  logic [DIR_WAYS*DE_W-1:0] dir_entries;
  logic [DIR_WAYS-1:0] dir_match;
  logic [DIR_WAYS-1:0] dir_use;
  logic [DIR_WAYS-1:0] dir_rcl;
  logic [DIR_WAYS-1:0] dir_gpend;
  logic [DIR_WAYS-1:0] dir_bad;
  wire [LINE_W-1:0] line = {26'd0, op_tag, 11'd0};

  always_comb begin
    for (int w = 0; w < DIR_WAYS; w++) begin
      entry[w] = {dir_q[w][SE_W-1:4], 26'd0, dir_q[w][3:0]};
      dir_entries[w*DE_W+:DE_W] = entry[w];
      dir_bad[w] = ^entry[w];
      dir_use[w] = (entry[w][DE_STATE_LO+:DST_W] != DST_NONE) | entry[w][DE_RCL] |
          entry[w][DE_GPEND];
      dir_match[w] = dir_use[w] & !dir_bad[w] & (entry[w][DIR_TAG_W-1:0] == {26'd0, op_tag});
      dir_rcl[w] = entry[w][DE_RCL];
      dir_gpend[w] = entry[w][DE_GPEND];
    end
  end

  // Host side of the protocol: grants not yet acknowledged, recalls outstanding, copies.
  // The recall channel's record is exactly the recalls outstanding, so the decision looks
  // the line up in rcl_out.
  logic [1:0] gack_due[LINES];
  logic [LINES-1:0] rcl_out;
  logic [LINES-1:0] rcl_shared;
  logic [LINES-1:0] held;
  logic [LINES-1:0] excl;
  logic flipped;
  logic [LINES-1:0] lost;
  logic [LINES-1:0] found;
  logic [LINES-1:0] overtaken;

  // Requests that have started a fetch without a host copy of their line, and so hold a
  // pending entry until their grant
  logic [LINES-1:0] pend;
  logic [LINES-1:0] pend_unique;

  // Directory evictions outstanding, by victim line, with the request each was sent for.
  // That request holds the victim's entry as pending from the commit of the answer.
  logic [LINES-1:0] evict_out;
  logic [3:0] evict_for[LINES];
  logic [LINES-1:0] evict_unique;
  logic [LINES-1:0] victim_wait;
  logic [LINES-1:0] has_entry;
  always_comb begin
    for (int l = 0; l < LINES; l++) begin
      victim_wait[l] = 1'b0;
      for (int v = 0; v < LINES; v++) if (evict_out[v] && evict_for[v] == 4'(l)) victim_wait[l] = 1'b1;
    end
  end

  // Decision
  logic wait_host;
  logic [WAIT_W-1:0] wait_reason;
  logic wait_write;
  logic wait_recall;
  logic wait_error;
  logic commit_write;
  logic [DIR_WAY_W-1:0] wr_way;
  logic [DE_W-1:0] wr_entry;
  logic rcl_to_shared;
  logic [LINE_W-1:0] rcl_line;
  logic rcl_dir_evict;
  logic [DIR_WAY_W-1:0] err_way;
  logic gnt_exclusive;
  logic cpl_last;
  logic cpl_evict;

  wire is_chunk = op_kind == KIND_CHUNK;
  wire is_hreq = op_kind == KIND_HREQ;
  wire is_cpl = op_kind == KIND_CPL;
  wire [OPC_W-1:0] opc = is_chunk ? (op_write ? OPC_WRITE : OPC_READ) :
      is_hreq ? (op_unique ? OPC_HOST_RU : OPC_HOST_RS) : OPC_COMPL;

  dsy_tag_host #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS)
  ) u_dut (
      .is_chunk(is_chunk),
      .is_hreq(is_hreq),
      .is_cpl(is_cpl),
      .hreq_fetch(op_fetch),
      .opc(opc),
      .scope(op_sys),
      .line(line),
      .half(op_half),
      .cpl_op(op_cpl),
      .dir_entries(dir_entries),
      .dir_match(dir_match),
      .dir_use(dir_use),
      .dir_rcl(dir_rcl),
      .dir_gpend(dir_gpend),
      .dir_bad(dir_bad),
      .dir_rr_ptr(rr_ptr),
      .line_rcl(rcl_out[op_tag]),
      .line_rcl_shared(rcl_shared[op_tag]),
      .line_rcl_for(evict_out[op_tag]),
      .line_rcl_for_tag({26'd0, evict_for[op_tag]}),
      .line_victim_wait(victim_wait[op_tag]),
      .rcl_room(rcl_room),
      .wait_host(wait_host),
      .wait_reason(wait_reason),
      .wait_write(wait_write),
      .wait_recall(wait_recall),
      .wait_error(wait_error),
      .commit_write(commit_write),
      .wr_way(wr_way),
      .wr_entry(wr_entry),
      .rcl_to_shared(rcl_to_shared),
      .rcl_line(rcl_line),
      .rcl_dir_evict(rcl_dir_evict),
      .err_way(err_way),
      .gnt_exclusive(gnt_exclusive),
      .cpl_last(cpl_last),
      .cpl_evict(cpl_evict)
  );

  // What the commit stage does with the decision. An operation that does not wait for the
  // host may still be sent back for another reason, which op_commit leaves free. A host
  // request that goes on either is granted or, with op_fetch, starts a fetch of its line.
  wire host_fx = (op_kind != KIND_IDLE) && wait_host;
  wire fires = (op_kind != KIND_IDLE) && !wait_host && op_commit;
  wire fetch = fires && is_hreq && op_fetch;
  wire commits = fires && !fetch;
  wire grant = commits && is_hreq;
  wire cpl_end = commits && is_cpl && cpl_last;
  wire dw_valid = (host_fx && wait_write) || (commit_write && ((commits && (is_hreq || is_cpl)) ||
      fetch));
  wire rcl_push = host_fx && wait_recall;
  wire [3:0] rcl_tag = rcl_line[DIR_SET_W+:4];

  // The operation that meets the bad entry, on its own line
  wire meets_own = host_fx && wait_error && (is_chunk || is_hreq) && dir_match == 0;

  wire cpl_gack = op_cpl == HWB_GRANT_ACK;
  wire cpl_recall = (op_cpl == HWB_RECALL_ACK) || (op_cpl == HWB_RECALL_ACK_DATA);
  wire cpl_evict_msg = (op_cpl == HWB_CLEAN_EVICT) || (op_cpl == HWB_DIRTY_EVICT);

  // The host acknowledges only grants it got, answers only recalls it got, evicts only
  // what it holds, and has acknowledged its grants of a line before it evicts that line
  always_comb begin
    if (rst_n && is_cpl) begin
      assume (op_cpl <= HWB_GRANT_ACK);
      if (cpl_gack) assume (gack_due[op_tag] != 0);
      if (cpl_recall) assume (rcl_out[op_tag]);
      if (cpl_evict_msg) assume (held[op_tag] && gack_due[op_tag] == 0);
    end
    if (rst_n && is_hreq) assume (gack_due[op_tag] != 2'd3);
    // The host keeps one request per line, so a request of a line that fetched is that one
    if (rst_n && is_hreq && pend[op_tag]) assume (op_unique == pend_unique[op_tag]);
    // The same holds for a request that waits for its victim. The ordering queue keeps every
    // other operation of its line behind it, so no chunk of that line issues meanwhile.
    for (int v = 0; v < LINES; v++) begin
      if (rst_n && is_hreq && evict_out[v] && evict_for[v] == op_tag)
        assume (op_unique == evict_unique[v]);
    end
    if (rst_n && is_chunk) assume (!victim_wait[op_tag]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int w = 0; w < DIR_WAYS; w++) dir_q[w] <= preload(w);
      for (int l = 0; l < LINES; l++) gack_due[l] <= '0;
      rcl_out <= '0;
      rcl_shared <= '0;
      held <= '0;
      excl <= '0;
      for (int w = 0; w < DIR_WAYS; w++) begin
        held[w] <= pre_full;
        excl[w] <= pre_full && pre_excl[w];
        rcl_out[w] <= pre_full && pre_rcl[w];
        rcl_shared[w] <= pre_full && pre_rcl_shared[w];
      end
      flipped <= 1'b0;
      lost <= '0;
      found <= '0;
      overtaken <= '0;
      pend <= '0;
      pend_unique <= '0;
      evict_out <= '0;
      evict_unique <= '0;
      for (int l = 0; l < LINES; l++) evict_for[l] <= '0;
    end else begin
      if (dw_valid) dir_q[wr_way] <= {wr_entry[DE_W-1:DIR_TAG_W], wr_entry[3:0]};
`ifdef DIR_FV_PARITY
      // One stored bit flips once in the run, and parity shows it. Two flips could pass
      // parity, which the directory does not claim to catch.
      if (flip && !flipped && !(dw_valid && wr_way == flip_way) && flip_bit < SE_W) begin
        dir_q[flip_way][flip_bit] <= !dir_q[flip_way][flip_bit];
        flipped <= 1'b1;
        if (dir_use[flip_way] && !dir_bad[flip_way]) lost[dir_q[flip_way][3:0]] <= 1'b1;
      end
      if (meets_own) begin
        found[op_tag] <= 1'b1;
        if (gack_due[op_tag] != 0) overtaken[op_tag] <= 1'b1;
      end
`endif

      if (fetch && !held[op_tag]) begin
        pend[op_tag] <= 1'b1;
        pend_unique[op_tag] <= op_unique;
      end
      if (grant) begin
        pend[op_tag] <= 1'b0;
        gack_due[op_tag] <= gack_due[op_tag] + 1'b1;
        held[op_tag] <= 1'b1;
        if (op_unique) excl[op_tag] <= 1'b1;
      end
      if (cpl_end && cpl_gack) gack_due[op_tag] <= gack_due[op_tag] - 1'b1;
      if (cpl_end && cpl_evict_msg) begin
        held[op_tag] <= 1'b0;
        excl[op_tag] <= 1'b0;
      end
      if (cpl_end && cpl_recall) begin
        rcl_out[op_tag] <= 1'b0;
        excl[op_tag] <= 1'b0;
        if (!rcl_shared[op_tag]) held[op_tag] <= 1'b0;
      end
      if (rcl_push) begin
        rcl_out[rcl_tag] <= 1'b1;
        rcl_shared[rcl_tag] <= rcl_to_shared;
      end

      // The answer of a directory eviction hands the victim's entry, where it still stands,
      // to the request it was sent for
      if (rcl_push && rcl_dir_evict) begin
        evict_out[rcl_tag] <= 1'b1;
        evict_for[rcl_tag] <= op_tag;
        evict_unique[rcl_tag] <= op_unique;
      end
      if (cpl_end && cpl_recall) begin
        evict_out[op_tag] <= 1'b0;
        if (evict_out[op_tag] && has_entry[op_tag]) begin
          pend[evict_for[op_tag]] <= 1'b1;
          pend_unique[evict_for[op_tag]] <= evict_unique[op_tag];
        end
      end
    end
  end

  // Properties
  logic dup_line;
  logic [LINES-1:0] tracked;
  logic [LINES-1:0] tracked_excl;
  logic [LINES-1:0] tracked_gpend;
  logic [LINES-1:0] tracked_rcl;
  logic [LINES-1:0] tracked_rcl_shared;
  logic [LINES-1:0] tracked_pend;
  logic pend_taken;
  always_comb begin
    dup_line = 1'b0;
    tracked = '0;
    tracked_excl = '0;
    tracked_gpend = '0;
    tracked_rcl = '0;
    tracked_rcl_shared = '0;
    has_entry = '0;
    tracked_pend = '0;
    pend_taken = 1'b0;
    for (int i = 0; i < DIR_WAYS; i++) begin
      if (dir_use[i] && !dir_bad[i]) begin
        has_entry[dir_q[i][3:0]] = 1'b1;
        if (entry[i][DE_STATE_LO+:DST_W] != DST_NONE) tracked[dir_q[i][3:0]] = 1'b1;
        if (entry[i][DE_STATE_LO+:DST_W] == DST_EXCL) tracked_excl[dir_q[i][3:0]] = 1'b1;
        if (entry[i][DE_GPEND] && entry[i][DE_STATE_LO+:DST_W] != DST_NONE)
          tracked_gpend[dir_q[i][3:0]] = 1'b1;
        if (entry[i][DE_GPEND] && entry[i][DE_STATE_LO+:DST_W] == DST_NONE && !entry[i][DE_RCL])
          tracked_pend[dir_q[i][3:0]] = 1'b1;
        // Only the request's own line may rewrite its pending entry
        if (entry[i][DE_GPEND] && entry[i][DE_STATE_LO+:DST_W] == DST_NONE && dw_valid &&
            wr_way == i && dir_q[i][3:0] != op_tag)
          pend_taken = 1'b1;
        if (entry[i][DE_RCL]) tracked_rcl[dir_q[i][3:0]] = 1'b1;
        if (entry[i][DE_RCL_SHARED]) tracked_rcl_shared[dir_q[i][3:0]] = 1'b1;
      end
      for (int j = i + 1; j < DIR_WAYS; j++) begin
        if (dir_use[i] && !dir_bad[i] && dir_use[j] && !dir_bad[j] &&
            dir_q[i][3:0] == dir_q[j][3:0])
          dup_line = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n && !init) begin
      // Every directory write names one of the harness lines
      if (dw_valid) assert (wr_entry[DIR_TAG_W-1:4] == 0);

      // A line has at most one good entry, so it is never exclusive in two entries or
      // exclusive in one and shared in another
      assert (!dup_line);

`ifndef DIR_FV_PARITY
      // Without a flip every entry has good parity
      for (int w = 0; w < DIR_WAYS; w++) assert (!dir_bad[w]);
`endif

      // A line has at most one unacknowledged grant, its entry's grant and recall bits
      // match the grants and recalls on the channels, and every host copy has its entry,
      // exclusive where the host may hold it exclusive. A line whose entry a flip hit is
      // left out until an operation of that line meets the bad entry, and for good when
      // an operation of another line meets it first (the error forgets the line) or when
      // the error recall went out over an unacknowledged grant of the line.
      for (int l = 0; l < LINES; l++) begin
        if (!lost[l] || (found[l] && !overtaken[l])) begin
          assert (gack_due[l] <= 2'd1);
          assert ((gack_due[l] != 0) == tracked_gpend[l]);
          assert (rcl_out[l] == tracked_rcl[l]);
          if (rcl_out[l]) assert (rcl_shared[l] == tracked_rcl_shared[l] && gack_due[l] == 0);
          if (held[l]) assert (tracked[l]);
          if (excl[l]) assert (tracked_excl[l]);
        end
      end

      // Whatever a flip did, a good entry with the recall bit stands for the line's
      // outstanding recall and its kind, and a line with a recall outstanding that has a
      // good entry has the bit in it
      for (int l = 0; l < LINES; l++) begin
        if (tracked_rcl[l]) assert (rcl_out[l] && rcl_shared[l] == tracked_rcl_shared[l]);
        if (rcl_out[l] && has_entry[l]) assert (tracked_rcl[l]);
      end

      // A request that started its fetch with no host copy of its line holds a pending
      // entry of that line until its grant, which no other operation takes, recalls or
      // clears. A pending entry belongs to such a request, and only a flip that hit the
      // entry can take it away.
      assert (!pend_taken);
      for (int l = 0; l < LINES; l++) begin
        if (!lost[l]) begin
          if (tracked_pend[l]) assert (pend[l] && !held[l] && gack_due[l] == 0 && !rcl_out[l]);
          if (pend[l]) assert (tracked_pend[l]);
        end
      end
      if (rcl_push) assert (!pend[rcl_tag] || lost[rcl_tag]);

      // A request sends one directory eviction and takes no other entry until its answer,
      // which makes the victim's entry the request's pending entry
      if (rcl_push && rcl_dir_evict) assert (is_hreq && !victim_wait[op_tag] && !has_entry[op_tag]);
      if (is_hreq && victim_wait[op_tag] && dir_match == 0) begin
        assert (wait_host && !rcl_push);
        if (dw_valid) assert (wr_entry == '0);
      end
      if (cpl_end && cpl_recall && evict_out[op_tag] && has_entry[op_tag]) begin
        assert (dw_valid && wr_entry[DIR_TAG_W-1:0] == {26'd0, evict_for[op_tag]} &&
                wr_entry[DE_STATE_LO+:DST_W] == DST_NONE && wr_entry[DE_GPEND] &&
                !wr_entry[DE_RCL] && !(^wr_entry));
      end

`ifdef DIR_FV_PARITY
      // An operation that meets a bad entry and has no good entry of its own line does not
      // go on. When its line has a recall outstanding, the entry is rebuilt with that
      // recall and no grant of the line can be unacknowledged. Otherwise the line is
      // recalled to invalid when the recall queue has room.
      if ((is_chunk || is_hreq) && (dir_bad != 0) && (dir_match == 0)) begin
        assert (wait_host);
        if (rcl_out[op_tag]) begin
          assert (!rcl_push && dw_valid && wait_error && gack_due[op_tag] == 0);
          assert (wr_entry[DIR_TAG_W-1:0] == {26'd0, op_tag} && wr_entry[DE_RCL] &&
                  wr_entry[DE_RCL_SHARED] == rcl_shared[op_tag] &&
                  wr_entry[DE_STATE_LO+:DST_W] == DST_EXCL && !(^wr_entry));
        end else if (is_hreq && victim_wait[op_tag]) begin
          // A request that waits for its victim only drops the bad entry
          assert (!rcl_push && dw_valid && wait_error && wr_entry == '0);
        end else if (rcl_room) begin
          assert (rcl_push && rcl_tag == op_tag && !rcl_to_shared);
        end
      end
`endif

      // No recall while a grant of the line is unacknowledged, and never a second recall
      // of a line while one is outstanding, whatever a flip did. The error recall of a
      // lost line is exempt from the grant rule only, because the grant bit that would
      // hold it back was in the lost entry.
      if (rcl_push) begin
        assert (gack_due[rcl_tag] == 0 || lost[rcl_tag]);
        assert (!rcl_out[rcl_tag]);
        assert (rcl_line[DIR_SET_W-1:0] == 0 && rcl_line[LINE_W-1:DIR_SET_W+4] == 0);
      end
    end
  end

endmodule
