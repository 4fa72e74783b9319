// Directory decision of the commit stage. From the directory set as older operations left
// it, we decide whether the operation must wait for the host (and start the recall it
// needs), and which directory entry a grant or a write-back channel message rewrites.
module dsy_tag_host (
    is_chunk,
    is_hreq,
    is_cpl,
    hreq_fetch,
    opc,
    scope,
    line,
    half,
    cpl_op,
    dir_entries,
    dir_match,
    dir_use,
    dir_rcl,
    dir_gpend,
    dir_bad,
    dir_rr_ptr,
    line_rcl,
    line_rcl_shared,
    line_rcl_for,
    line_rcl_for_tag,
    line_victim_wait,
    rcl_room,
    wait_host,
    wait_reason,
    wait_write,
    wait_recall,
    wait_error,
    commit_write,
    wr_way,
    wr_entry,
    rcl_to_shared,
    rcl_line,
    rcl_dir_evict,
    err_way,
    gnt_exclusive,
    cpl_last,
    cpl_evict
);

  parameter CAPACITY_KIB = 1024;
  parameter NUM_WAYS = 16;
  parameter NUM_PORTS = 8;
  parameter NUM_MSHRS = 128;

  `include "dsy_params.vh"
  `include "dsy_defs.vh"

  // Operation
  input is_chunk;
  input is_hreq;
  input is_cpl;
  input hreq_fetch;
  input [OPC_W-1:0] opc;
  input scope;
  input [LINE_W-1:0] line;
  input half;
  input [HWB_OP_W-1:0] cpl_op;

  // Directory set
  input [DIR_WAYS*DE_W-1:0] dir_entries;
  input [DIR_WAYS-1:0] dir_match;
  input [DIR_WAYS-1:0] dir_use;
  input [DIR_WAYS-1:0] dir_rcl;
  input [DIR_WAYS-1:0] dir_gpend;
  input [DIR_WAYS-1:0] dir_bad;
  input [DIR_WAY_W-1:0] dir_rr_ptr;

  // The recall channel's record of the line, which a parity error cannot lose
  input line_rcl;
  input line_rcl_shared;
  input rcl_room;

  // A directory eviction names the request it was sent for. The recall of this line may
  // have been sent for such a request, and this line's own request may wait for one.
  input line_rcl_for;
  input [DIR_TAG_W-1:0] line_rcl_for_tag;
  input line_victim_wait;

  // Wait for the host, and what the waiting operation changes
  output reg wait_host;
  output reg [WAIT_W-1:0] wait_reason;
  output reg wait_write;
  output reg wait_recall;
  output reg wait_error;

  // Directory write of an operation that commits
  output reg commit_write;
  output reg [DIR_WAY_W-1:0] wr_way;
  output reg [DE_W-1:0] wr_entry;

  // Recall to send
  output reg rcl_to_shared;
  output reg [LINE_W-1:0] rcl_line;
  output reg rcl_dir_evict;

  output [DIR_WAY_W-1:0] err_way;
  output gnt_exclusive;
  output cpl_last;
  output cpl_evict;

  function [DIR_WAY_W-1:0] lowest;
    input [DIR_WAYS-1:0] vec;
    integer i;
    begin
      lowest = {DIR_WAY_W{1'b0}};
      for (i = DIR_WAYS - 1; i >= 0; i = i - 1) begin
        if (vec[i]) begin
          lowest = i[DIR_WAY_W-1:0];
        end
      end
    end
  endfunction

  function [DE_W-1:0] make_entry;
    input [DIR_TAG_W-1:0] tag;
    input [DST_W-1:0] state;
    input gpend;
    input rcl;
    input rcl_shared;
    reg [DE_W-2:0] body;
    begin
      body = {rcl_shared, rcl, gpend, state, tag};
      make_entry = {^body, body};
    end
  endfunction

  wire [DIR_SET_W-1:0] dh_set = line[DIR_SET_W-1:0];
  wire [DIR_TAG_W-1:0] dh_tag = line[LINE_W-1:DIR_SET_W];

  // The line's own entry
  wire dh_hit = |dir_match;
  wire [DIR_WAY_W-1:0] dh_hit_way = lowest(dir_match);
  wire [DE_W-1:0] dh_hit_entry = dir_entries[dh_hit_way*DE_W+:DE_W];
  wire [DST_W-1:0] dh_state = dh_hit_entry[DE_STATE_LO+:DST_W];
  wire dh_gpend = dh_hit_entry[DE_GPEND];
  wire dh_rcl = dh_hit_entry[DE_RCL];
  wire dh_rcl_shared = dh_hit_entry[DE_RCL_SHARED];

  // A pending entry is held by the line's own request while it fetches. The host has no
  // copy yet, so it is never recalled, and no other request may take it.
  wire dh_pend = dh_gpend & (dh_state == DST_NONE);

  // Free entry, parity error and directory victim, round robin from the shared pointer
  wire [DIR_WAYS-1:0] dh_free_vec = ~dir_use & ~dir_bad;
  wire dh_free = |dh_free_vec;
  wire [DIR_WAY_W-1:0] dh_free_way = lowest(dh_free_vec);
  wire dh_err = |dir_bad;
  assign err_way = lowest(dir_bad);

  wire [DIR_WAYS-1:0] dh_vic_vec = dir_use & ~dir_rcl & ~dir_gpend & ~dir_bad;
  reg [DIR_WAYS-1:0] dh_vic_rot;
  reg [DIR_WAY_W-1:0] dh_rot_idx;
  integer wi;

  always @(*) begin
    for (wi = 0; wi < DIR_WAYS; wi = wi + 1) begin
      dh_rot_idx = wi[DIR_WAY_W-1:0] + dir_rr_ptr;
      dh_vic_rot[wi] = dh_vic_vec[dh_rot_idx];
    end
  end

  wire dh_vic = |dh_vic_vec;
  wire [DIR_WAY_W-1:0] dh_vic_way = lowest(dh_vic_rot) + dir_rr_ptr;
  wire [DIR_TAG_W-1:0] dh_vic_tag = dir_entries[dh_vic_way*DE_W+:DIR_TAG_W];
  wire [DST_W-1:0] dh_vic_state = dir_entries[dh_vic_way*DE_W+DE_STATE_LO+:DST_W];

  // What the chunk needs of the host copy
  wire dh_read = opc == OPC_READ;
  wire dh_to_shared = is_chunk & dh_hit & dh_read & (scope == SCOPE_SYS) & (dh_state == DST_EXCL);
  wire dh_to_invalid = is_chunk & dh_hit & ~dh_read & (dh_state != DST_NONE);

  // Grant entry: ReadUnique makes it exclusive, ReadShared keeps an exclusive entry
  assign gnt_exclusive = opc == OPC_HOST_RU;
  wire [DST_W-1:0] dh_gnt_state = (gnt_exclusive | (dh_hit & (dh_state == DST_EXCL))) ?
      DST_EXCL : DST_SHARED;

  // A data message changes the directory with its second half
  wire dh_data_msg = (cpl_op == HWB_DIRTY_EVICT) | (cpl_op == HWB_RECALL_ACK_DATA);
  assign cpl_last  = ~dh_data_msg | half;
  assign cpl_evict = (cpl_op == HWB_CLEAN_EVICT) | (cpl_op == HWB_DIRTY_EVICT);
  wire dh_cpl_recall = (cpl_op == HWB_RECALL_ACK) | (cpl_op == HWB_RECALL_ACK_DATA);
  wire dh_cpl_gack = cpl_op == HWB_GRANT_ACK;

  always @(*) begin
    wait_host = 1'b0;
    wait_reason = WAIT_NONE;
    wait_write = 1'b0;
    wait_recall = 1'b0;
    wait_error = 1'b0;
    commit_write = 1'b0;
    wr_way = dh_hit_way;
    wr_entry = dh_hit_entry;
    rcl_to_shared = 1'b0;
    rcl_line = line;
    rcl_dir_evict = 1'b0;

    if ((is_chunk | is_hreq) & dh_err) begin
      // A lost entry may have tracked this line, so recall it unless it has its own entry
      wait_host = 1'b1;
      wr_way = err_way;
      if (dh_hit) begin
        wait_write = 1'b1;
        wait_error = 1'b1;
        wr_entry   = {DE_W{1'b0}};
      end else if (is_hreq & line_victim_wait) begin
        // A request that waits for its victim has had no grant since it found no entry of
        // its line, so the lost entry was another line's. It is dropped, and the request
        // keeps waiting for its victim, whose answer gives it the entry.
        wait_reason = WAIT_RECALL;
        wait_write = 1'b1;
        wait_error = 1'b1;
        wr_entry = {DE_W{1'b0}};
      end else if (line_rcl) begin
        // The lost entry held this line's recall. Rebuild the entry from the recall record
        // and wait for that recall, so a second one never goes out for the line.
        wait_reason = WAIT_RECALL;
        wait_write = 1'b1;
        wait_error = 1'b1;
        wr_entry = make_entry(dh_tag, DST_EXCL, 1'b0, 1'b1, line_rcl_shared);
      end else if (rcl_room) begin
        wait_reason = WAIT_RECALL;
        wait_write = 1'b1;
        wait_recall = 1'b1;
        wait_error = 1'b1;
        wr_entry = make_entry(dh_tag, DST_EXCL, 1'b0, 1'b1, 1'b0);
      end else begin
        wait_reason = WAIT_RCL_FULL;
      end
    end else if ((is_chunk | is_hreq) & ((dh_hit & dh_rcl) | line_rcl)) begin
      wait_host   = 1'b1;
      wait_reason = WAIT_RECALL;
    end else if (dh_to_shared | dh_to_invalid) begin
      // No recall overtakes an unacknowledged grant of the line
      wait_host = 1'b1;
      if (dh_gpend) begin
        wait_reason = WAIT_RECALL;
      end else if (rcl_room) begin
        wait_reason = WAIT_RECALL;
        wait_write = 1'b1;
        wait_recall = 1'b1;
        rcl_to_shared = dh_to_shared;
        wr_entry = make_entry(dh_tag, dh_state, 1'b0, 1'b1, dh_to_shared);
      end else begin
        wait_reason = WAIT_RCL_FULL;
      end
    end else if (is_hreq & dh_hit & dh_gpend & ~dh_pend) begin
      // The request channel can overtake the GrantAck of the previous grant. Serving it now
      // would leave two grants unacknowledged behind one pending bit, so it waits for the ack.
      wait_host   = 1'b1;
      wait_reason = WAIT_RECALL;
    end else if (is_hreq & ~dh_hit & line_victim_wait) begin
      // The entry that the victim's answer frees is written as this request's pending
      // entry at that answer, so the request takes no other entry meanwhile
      wait_host   = 1'b1;
      wait_reason = WAIT_RECALL;
    end else if (is_hreq & ~dh_hit & ~dh_free) begin
      // Directory eviction, or wait for the set to change
      wait_host = 1'b1;
      if (~dh_vic) begin
        wait_reason = WAIT_RECALL;
      end else if (rcl_room) begin
        wait_reason = WAIT_RECALL;
        wait_write = 1'b1;
        wait_recall = 1'b1;
        rcl_dir_evict = 1'b1;
        rcl_line = {dh_vic_tag, dh_set};
        wr_way = dh_vic_way;
        wr_entry = make_entry(dh_vic_tag, dh_vic_state, 1'b0, 1'b1, 1'b0);
      end else begin
        wait_reason = WAIT_RCL_FULL;
      end
    end else if (is_hreq) begin
      // The entry is taken as pending at the record that starts the fetch. A line that
      // already has an entry keeps it as it is until the grant.
      commit_write = ~(hreq_fetch & dh_hit);
      wr_way = dh_hit ? dh_hit_way : dh_free_way;
      wr_entry = make_entry(dh_tag, hreq_fetch ? DST_NONE : dh_gnt_state, 1'b1, 1'b0, 1'b0);
    end else if (is_cpl & cpl_last & dh_hit) begin
      // A message of a line whose request holds a pending entry can only follow a parity
      // error, and it must not free the entry under the request
      commit_write = ~dh_pend & (dh_cpl_gack | cpl_evict | (dh_cpl_recall & dh_rcl));
      if (dh_cpl_gack) begin
        wr_entry = make_entry(dh_tag, dh_state, 1'b0, dh_rcl, dh_rcl_shared);
      end else if (cpl_evict) begin
        // An evict that crossed a recall keeps the entry until the recall answer
        wr_entry = dh_rcl ? make_entry(dh_tag, DST_NONE, 1'b0, 1'b1, dh_rcl_shared) : {DE_W{1'b0}};
      end else if (dh_rcl_shared & (dh_state != DST_NONE)) begin
        wr_entry = make_entry(dh_tag, DST_SHARED, dh_gpend, 1'b0, 1'b0);
      end else if (line_rcl_for) begin
        // The answer to a directory eviction hands the entry to the request that sent it,
        // so no request that issues before that one's retry can take it
        wr_entry = make_entry(line_rcl_for_tag, DST_NONE, 1'b1, 1'b0, 1'b0);
      end else begin
        wr_entry = {DE_W{1'b0}};
      end
    end
  end

endmodule
