// Checker of the directory decision, bound into every dsy_tag_commit instance
module dsy_tag_host_sva #(
    parameter int LINE_W = 41,
    parameter int OP_W = 719,
    parameter int OP_AOP_LO = 711,
    parameter int OP_LINE_LO = 641,
    parameter int DIR_WAYS = 8,
    parameter int DIR_WAY_W = 3,
    parameter int DIR_SET_W = 11,
    parameter int DE_W = 36
) (
    input logic clk,
    input logic rst_n,
    input logic tp_valid_s4,
    input logic tp_is_chunk,
    input logic tp_is_hreq,
    input logic tp_is_cpl,
    input logic [OP_W-1:0] tp_op_s4,
    input logic [DIR_WAYS*DE_W-1:0] tp_dir_entries_s4,
    input logic [DIR_WAYS-1:0] tp_dir_match_s4,
    input logic [DIR_WAYS-1:0] tp_dir_bad_s4,
    input logic tp_cpl_end,
    input logic dw_valid,
    input logic [DIR_WAY_W-1:0] dw_way,
    input logic [DE_W-1:0] dw_entry,
    input logic rcl_push,
    input logic rcl_to_shared,
    input logic [LINE_W-1:0] rcl_line,
    input logic rcl_dir_evict,
    input logic gnt_push,
    input logic gnt_exclusive,
    input logic [LINE_W-1:0] gnt_line
);

  localparam int TAG_W = LINE_W - DIR_SET_W;
  localparam int STATE_LO = TAG_W;
  localparam int GPEND = TAG_W + 2;
  localparam int RCL = TAG_W + 3;
  localparam logic [1:0] ST_NONE = 2'd0;
  localparam logic [1:0] ST_EXCL = 2'd2;
  localparam logic [2:0] CPL_CLEAN_EVICT = 3'd0;
  localparam logic [2:0] CPL_DIRTY_EVICT = 3'd1;
  localparam logic [2:0] CPL_RECALL_ACK = 3'd2;
  localparam logic [2:0] CPL_RECALL_ACK_DATA = 3'd3;
  localparam logic [2:0] CPL_GRANT_ACK = 3'd4;

  wire [LINE_W-1:0] line = tp_op_s4[OP_LINE_LO+:LINE_W];
  wire [2:0] cpl_op = tp_op_s4[OP_AOP_LO+:3];
  wire dir_op = tp_valid_s4 && (tp_is_chunk || tp_is_hreq || tp_is_cpl);

  function automatic logic in_use(input logic [DE_W-1:0] entry);
    return (entry[STATE_LO+:2] != ST_NONE) || entry[RCL] || entry[GPEND];
  endfunction

  // Grant-pending with no host copy: the entry of a request that fetches its line
  function automatic logic is_pending(input logic [DE_W-1:0] entry);
    return entry[GPEND] && entry[STATE_LO+:2] == ST_NONE && !entry[RCL] && !(^entry);
  endfunction

  // Two good entries of one line in a set
  function automatic logic has_twin(input logic [DIR_WAYS*DE_W-1:0] set);
    logic found = 1'b0;
    for (int i = 0; i < DIR_WAYS; i++) begin
      for (int j = i + 1; j < DIR_WAYS; j++) begin
        if (in_use(set[i*DE_W+:DE_W]) && !(^set[i*DE_W+:DE_W]) && in_use(set[j*DE_W+:DE_W]) &&
            !(^set[j*DE_W+:DE_W]) && set[i*DE_W+:TAG_W] == set[j*DE_W+:TAG_W])
          found = 1'b1;
      end
    end
    return found;
  endfunction

  logic [DIR_WAYS*DE_W-1:0] set_after;
  always_comb begin
    set_after = tp_dir_entries_s4;
    if (dw_valid) set_after[dw_way*DE_W+:DE_W] = dw_entry;
  end

  // A line has at most one good entry, before and after the commit's write
  assert property (@(posedge clk) disable iff (!rst_n) dir_op |-> !has_twin(tp_dir_entries_s4))
  else $error("tag_host: two directory entries of one line in the set of %h", line);
  assert property (@(posedge clk) disable iff (!rst_n) dw_valid |-> !has_twin(set_after))
  else $error("tag_host: directory write makes two entries of one line in the set of %h", line);

  // Host side as the channels show it: grants not yet acknowledged, recalls outstanding,
  // and the copies the host may hold
  int unsigned gack_due[logic [LINE_W-1:0]];
  bit rcl_out[logic [LINE_W-1:0]];
  bit rcl_shared[logic [LINE_W-1:0]];
  bit held[logic [LINE_W-1:0]];
  bit excl[logic [LINE_W-1:0]];
  bit forgiven[logic [LINE_W-1:0]];

  // Directory evictions outstanding by victim, with the request each was sent for, and
  // the evictions each request has sent since its last grant
  logic [LINE_W-1:0] evict_for[logic [LINE_W-1:0]];
  int unsigned evicts_sent[logic [LINE_W-1:0]];

  function automatic logic has_pending(input logic [DIR_WAYS*DE_W-1:0] set, input logic [LINE_W-1:0] l);
    logic found = 1'b0;
    for (int i = 0; i < DIR_WAYS; i++) begin
      if (is_pending(set[i*DE_W+:DE_W]) && set[i*DE_W+:TAG_W] == l[LINE_W-1:DIR_SET_W]) found = 1'b1;
    end
    return found;
  endfunction

  wire cpl_gack = tp_cpl_end && cpl_op == CPL_GRANT_ACK;
  wire cpl_evict = tp_cpl_end && (cpl_op == CPL_CLEAN_EVICT || cpl_op == CPL_DIRTY_EVICT);
  wire cpl_recall = tp_cpl_end && (cpl_op == CPL_RECALL_ACK || cpl_op == CPL_RECALL_ACK_DATA);

  logic [DE_W-1:0] own_entry;
  always_comb begin
    own_entry = '0;
    for (int w = 0; w < DIR_WAYS; w++) begin
      if (tp_dir_match_s4[w]) own_entry = tp_dir_entries_s4[w*DE_W+:DE_W];
    end
  end

  // The checks against the host side are worked out in the middle of the cycle, before
  // the commit of this cycle enters the host side, and asserted at the next edge. The
  // host side cannot be updated at the edge, because it is kept in associative arrays.
  logic gack_fail;
  logic twice_fail;
  logic held_fail;
  logic excl_fail;
  logic regrant_fail;
  logic bits_fail;
  logic pend_fail;
  logic evict_fail;
  logic handoff_fail;

  always @(negedge clk) begin
    if (!rst_n) begin
      gack_due.delete();
      rcl_out.delete();
      rcl_shared.delete();
      held.delete();
      excl.delete();
      forgiven.delete();
      evict_for.delete();
      evicts_sent.delete();
      evict_fail = 1'b0;
      handoff_fail = 1'b0;
      gack_fail = 1'b0;
      twice_fail = 1'b0;
      held_fail = 1'b0;
      excl_fail = 1'b0;
      regrant_fail = 1'b0;
      bits_fail = 1'b0;
      pend_fail = 1'b0;
    end else begin
      // A set with a parity error is left out of the copy checks, because its entry may
      // be lost. A recall pushed there is the error recall, which may overtake a grant of
      // the lost entry. Only the second-recall check holds for every line at every time.
      gack_fail = rcl_push && tp_dir_bad_s4 == '0 && gack_due.exists(rcl_line) &&
          gack_due[rcl_line] != 0;
      twice_fail = rcl_push && rcl_out.exists(rcl_line) && rcl_out[rcl_line];
      held_fail = dir_op && tp_dir_bad_s4 == '0 && !forgiven.exists(line) && held.exists(line) &&
          held[line] && tp_dir_match_s4 == '0;
      excl_fail = dir_op && tp_dir_bad_s4 == '0 && !forgiven.exists(line) && excl.exists(line) &&
          excl[line] && own_entry[STATE_LO+:2] != ST_EXCL;
      regrant_fail = gnt_push && !forgiven.exists(gnt_line) && gack_due.exists(gnt_line) &&
          gack_due[gnt_line] != 0;
      bits_fail = dir_op && tp_dir_bad_s4 == '0 && !forgiven.exists(line) &&
          tp_dir_match_s4 != '0 &&
          ((own_entry[GPEND] && !is_pending(own_entry)) !=
           (gack_due.exists(line) && gack_due[line] != 0) ||
           own_entry[RCL] != (rcl_out.exists(line) && rcl_out[line]));

      // A pending entry is rewritten only by an operation of its own line
      pend_fail = dw_valid && is_pending(tp_dir_entries_s4[dw_way*DE_W+:DE_W]) &&
          tp_dir_entries_s4[dw_way*DE_W+:TAG_W] != line[LINE_W-1:DIR_SET_W];

      // A request sends at most one directory eviction before its grant, and the answer of
      // its victim makes the victim's entry the request's pending entry. A set whose bad
      // entry was dropped is left out, because a lost entry can take that entry away.
      evict_fail = rcl_push && rcl_dir_evict && !forgiven.exists(line) && evicts_sent.exists(line) &&
          evicts_sent[line] != 0;
      handoff_fail = cpl_recall && evict_for.exists(line) && tp_dir_match_s4 != '0 &&
          tp_dir_bad_s4 == '0 && !forgiven.exists(evict_for[line]) &&
          !has_pending(set_after, evict_for[line]);

      // When an operation drops a bad entry, the other lines of its set that the host side
      // knows may have lost their entry, and its own line its grant bit if a grant is
      // unacknowledged. Those lines stay out of the copy and bit checks from then on.
      if (dw_valid && (tp_is_chunk || tp_is_hreq) && tp_dir_bad_s4 != '0) begin
        foreach (held[l]) if (l[DIR_SET_W-1:0] == line[DIR_SET_W-1:0] && l != line) forgiven[l] = 1'b1;
        foreach (gack_due[l]) if (l[DIR_SET_W-1:0] == line[DIR_SET_W-1:0] && l != line) forgiven[l] = 1'b1;
        foreach (rcl_out[l]) if (l[DIR_SET_W-1:0] == line[DIR_SET_W-1:0] && l != line) forgiven[l] = 1'b1;
        if (gack_due.exists(line) && gack_due[line] != 0) forgiven[line] = 1'b1;
        foreach (evicts_sent[l]) if (l[DIR_SET_W-1:0] == line[DIR_SET_W-1:0]) forgiven[l] = 1'b1;
      end

      // One operation commits per cycle, so at most one of these applies
      if (rcl_push && rcl_dir_evict) begin
        evict_for[rcl_line] = line;
        evicts_sent[line] = (evicts_sent.exists(line) ? evicts_sent[line] : 0) + 1;
      end
      if (cpl_recall && evict_for.exists(line)) evict_for.delete(line);
      if (gnt_push) begin
        evicts_sent.delete(gnt_line);
        gack_due[gnt_line] = (gack_due.exists(gnt_line) ? gack_due[gnt_line] : 0) + 1;
        held[gnt_line] = 1'b1;
        excl[gnt_line] = gnt_exclusive;
      end
      if (cpl_gack && gack_due.exists(line) && gack_due[line] != 0) gack_due[line]--;
      if (cpl_evict) begin
        held[line] = 1'b0;
        excl[line] = 1'b0;
      end
      if (cpl_recall) begin
        excl[line] = 1'b0;
        if (!(rcl_shared.exists(line) && rcl_shared[line])) held[line] = 1'b0;
        rcl_out[line] = 1'b0;
      end
      if (rcl_push) begin
        rcl_out[rcl_line] = 1'b1;
        rcl_shared[rcl_line] = rcl_to_shared;
      end
    end
  end

  // No recall over an unacknowledged grant of the line, and one recall per line at a time
  assert property (@(posedge clk) disable iff (!rst_n) !gack_fail)
  else $error("tag_host: recall of %h while a grant of it is unacknowledged", rcl_line);
  assert property (@(posedge clk) disable iff (!rst_n) !twice_fail)
  else $error("tag_host: second recall of %h while one is outstanding", rcl_line);

  // At most one unacknowledged grant per line, and the entry's grant-pending and recall
  // bits match the grants and recalls on the channels
  assert property (@(posedge clk) disable iff (!rst_n) !regrant_fail)
  else $error("tag_host: grant of %h while its previous grant is unacknowledged", gnt_line);
  assert property (@(posedge clk) disable iff (!rst_n) !bits_fail)
  else $error("tag_host: grant or recall bit of the entry of %h disagrees with the channels", line);

  assert property (@(posedge clk) disable iff (!rst_n) !pend_fail)
  else $error("tag_host: an operation of %h took or recalled another line's pending entry", line);

  assert property (@(posedge clk) disable iff (!rst_n) !evict_fail)
  else $error("tag_host: the request of %h sent a second directory eviction before its grant", line);
  assert property (@(posedge clk) disable iff (!rst_n) !handoff_fail)
  else $error("tag_host: the answer of victim %h did not leave its entry pending for the request", line);

  // Every host copy of the line in hand has its entry, exclusive where the host may hold
  // it exclusive
  assert property (@(posedge clk) disable iff (!rst_n) !held_fail)
  else $error("tag_host: the host may hold %h but the directory has no entry", line);
  assert property (@(posedge clk) disable iff (!rst_n) !excl_fail)
  else $error("tag_host: the host may hold %h exclusive but its entry is not", line);

endmodule

bind dsy_tag_commit dsy_tag_host_sva #(
    .LINE_W(LINE_W),
    .OP_W(OP_W),
    .OP_AOP_LO(OP_AOP_LO),
    .OP_LINE_LO(OP_LINE_LO),
    .DIR_WAYS(DIR_WAYS),
    .DIR_WAY_W(DIR_WAY_W),
    .DIR_SET_W(DIR_SET_W),
    .DE_W(DE_W)
) u_host_sva (
    .clk(clk),
    .rst_n(rst_n),
    .tp_valid_s4(tp_valid_s4),
    .tp_is_chunk(tp_is_chunk),
    .tp_is_hreq(tp_is_hreq),
    .tp_is_cpl(tp_is_cpl),
    .tp_op_s4(tp_op_s4),
    .tp_dir_entries_s4(tp_dir_entries_s4),
    .tp_dir_match_s4(tp_dir_match_s4),
    .tp_dir_bad_s4(tp_dir_bad_s4),
    .tp_cpl_end(tp_cpl_end),
    .dw_valid(dw_valid),
    .dw_way(dw_way),
    .dw_entry(dw_entry),
    .rcl_push(rcl_push),
    .rcl_to_shared(rcl_to_shared),
    .rcl_line(rcl_line),
    .rcl_dir_evict(rcl_dir_evict),
    .gnt_push(gnt_push),
    .gnt_exclusive(gnt_exclusive),
    .gnt_line(gnt_line)
);
