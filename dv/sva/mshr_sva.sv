// Checker bound into every dsy_mshr instance
module dsy_mshr_sva #(
    parameter int NUM_WAYS = 16,
    parameter int NUM_PORTS = 8,
    parameter int NUM_MSHRS = 128,
    parameter int NUM_PARTS = 8,
    parameter int LINE_W = 41,
    parameter int SET_W = 9,
    parameter int WAY_W = 4,
    parameter int PART_W = 3,
    parameter int SRC_W = 4,
    parameter int RID_W = 7,
    parameter int MSHR_W = 7,
    parameter int MSHR_CNT_W = 8,
    parameter int QUOTA_W = 8,
    parameter int MAX_PARTS = 8,
    parameter int MEM_ID_W = 8,
    parameter int RSP_CREDIT_W = 8,
    parameter int OP_W = 719,
    parameter int LIST_SLOTS = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [MAX_PARTS*QUOTA_W-1:0] cfg_ms_quota,
    input logic ms_free_valid,
    input logic [MSHR_W-1:0] ms_free_idx,
    input logic [MAX_PARTS-1:0] ms_part_avail,
    input logic ma_valid,
    input logic ma_new,
    input logic [MSHR_W-1:0] ma_idx,
    input logic [LINE_W-1:0] ma_line,
    input logic [PART_W-1:0] ma_part,
    input logic [3:0] ma_pend,
    input logic [1:0] ma_fetch,
    input logic ma_rd_valid,
    input logic [SRC_W-1:0] ma_rd_src,
    input logic [RID_W-1:0] ma_rd_rid,
    input logic ma_rd_half,
    input logic ev_ms_fill_valid,
    input logic [MSHR_W-1:0] ev_ms_fill_idx,
    input logic ev_ms_fill_half,
    input logic ev_ms_free_valid,
    input logic [MSHR_W-1:0] ev_ms_free_idx,
    input logic [SET_W-1:0] ev_ms_free_set,
    input logic rd_valid,
    input logic rd_ready,
    input logic [MEM_ID_W-1:0] rd_id,
    input logic [LINE_W-1:0] rd_line,
    input logic rd_half,
    input logic [PART_W-1:0] rd_part,
    input logic mop_valid,
    input logic mop_ready,
    input logic mop_kind,
    input logic [MSHR_W-1:0] mop_tag,
    input logic mop_half,
    input logic [511:0] mop_data,
    input logic [63:0] mop_keep,
    input logic ms_rsp_valid,
    input logic [SRC_W-1:0] ms_rsp_src,
    input logic [RID_W-1:0] ms_rsp_rid,
    input logic [(NUM_PORTS+3)*RSP_CREDIT_W-1:0] rsp_credit,
    input logic [NUM_PORTS+2:0] iss_rsv,
    input logic [NUM_PORTS+2:0] ms_rsv,
    input logic aux_valid,
    input logic aux_ready,
    input logic [OP_W-1:0] aux_op,
    input logic cmt_valid,
    input logic [1:0] cmt_cls,
    input logic [SRC_W-1:0] cmt_src,
    input logic [RID_W-1:0] cmt_rid,
    input logic cmt_done,
    input logic [NUM_MSHRS-1:0] ent_valid,
    input logic [NUM_MSHRS*LINE_W-1:0] ent_line,
    input logic [NUM_MSHRS*WAY_W-1:0] ent_way,
    input logic [NUM_MSHRS*PART_W-1:0] ent_part,
    input logic [NUM_MSHRS*4-1:0] ent_pend,
    input logic [NUM_MSHRS*4-1:0] ent_fill,
    input logic [2*NUM_MSHRS-1:0] half_fetch,
    input logic [2*NUM_MSHRS-1:0] half_busy,
    input logic [2*NUM_MSHRS-1:0] half_err,
    input logic [2*NUM_MSHRS*LIST_SLOTS-1:0] half_occ,
    input logic [MAX_PARTS*MSHR_CNT_W-1:0] part_count,
    input logic ans_fire,
    input logic [MSHR_W:0] ans_half,
    input logic [1:0] ans_slot,
    input logic fetch_push,
    input logic fetch_full,
    input logic beat_push,
    input logic beat_full,
    input logic beat_waiting,
    input logic beat_pop,
    input logic rework_load,
    input logic job_free
);

  localparam int NUM_SRCS = NUM_PORTS + 3;
  localparam int NUM_RIDS = 1 << RID_W;
  localparam logic [1:0] CLS_AUX = 2'd1;
  localparam logic [3:0] SRC_REPAIR = 4'd15;
  localparam int OP_RID_LO = 697;
  localparam int OP_MASK_LO = 576;

  function automatic logic [LINE_W-1:0] line_of(int e);
    return ent_line[e*LINE_W+:LINE_W];
  endfunction

  // Entries sharing a line, or a set and a way, and the entries of each partition,
  // found once a cycle. Comparing every pair on the packed entry fields took more
  // simulation time than the rest of the slice.
  logic [LINE_W-1:0] ent_line_at[NUM_MSHRS];
  logic [SET_W+WAY_W-1:0] ent_slot_at[NUM_MSHRS];
  int line_twin;
  int way_twin;
  int owned[MAX_PARTS];

  always_comb begin
    for (int e = 0; e < NUM_MSHRS; e++) begin
      ent_line_at[e] = ent_line[e*LINE_W+:LINE_W];
      ent_slot_at[e] = {ent_line[e*LINE_W+:SET_W], ent_way[e*WAY_W+:WAY_W]};
    end
    line_twin = -1;
    way_twin  = -1;
    for (int p = 0; p < MAX_PARTS; p++) owned[p] = 0;
    for (int e = 0; e < NUM_MSHRS; e++) begin
      if (ent_valid[e]) begin
        owned[ent_part[e*PART_W+:PART_W]]++;
        for (int j = e + 1; j < NUM_MSHRS; j++) begin
          if (ent_valid[j] && line_twin < 0 && ent_line_at[j] == ent_line_at[e]) line_twin = e;
          if (ent_valid[j] && way_twin < 0 && ent_slot_at[j] == ent_slot_at[e]) way_twin = e;
        end
      end
    end
  end

  wire merge = ma_valid && !ma_new;
  wire alloc = ma_valid && ma_new;
  wire [MSHR_W:0] ma_hidx = {ma_idx, ma_rd_half};
  wire [LIST_SLOTS-1:0] ma_occ = half_occ[ma_hidx*LIST_SLOTS+:LIST_SLOTS];
  wire freeing = ev_ms_free_valid && !(merge && ma_idx == ev_ms_free_idx);

  // Handshakes hold
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && !rd_ready |=> rd_valid && $stable(
      {rd_id, rd_line, rd_half, rd_part}
  ))
  else $error("mshr: memory read dropped or changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n)
      mop_valid && !mop_ready |=> mop_valid && $stable(
      {mop_kind, mop_tag, mop_half, mop_data, mop_keep}
  ))
  else $error("mshr: data-array operation dropped or changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n)
      aux_valid && !aux_ready |=> aux_valid && $stable(
      aux_op
  ))
  else $error("mshr: repair dropped or changed while waiting");

  // Buffers never overflow
  assert property (@(posedge clk) disable iff (!rst_n) fetch_push |-> !fetch_full)
  else $error("mshr: fetch queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n) beat_push |-> !beat_full)
  else $error("mshr: read data buffer overflow");

  // A waiting beat gives way to at most one deferred answer, never to the answer slots
  logic rework_ahead_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rework_ahead_q <= 1'b0;
    else if (beat_pop) rework_ahead_q <= 1'b0;
    else if (rework_load && beat_waiting) rework_ahead_q <= 1'b1;
  end

  assert property (@(posedge clk) disable iff (!rst_n) !(rework_ahead_q && rework_load))
  else $error("mshr: a second deferred answer went ahead of a waiting read beat");
  assert property (@(posedge clk) disable iff (!rst_n) beat_waiting && job_free && !rework_load |-> beat_pop)
  else $error("mshr: read beat held with the fill job free");

  // Allocation and merge requests from the commit stage
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc |-> ms_free_valid && ma_idx == ms_free_idx && !ent_valid[ma_idx] && ma_fetch != 2'b00)
  else $error("mshr: allocation of an entry that was not offered");
  assert property (@(posedge clk) disable iff (!rst_n)
      merge |-> ent_valid[ma_idx] && ma_line == line_of(
      ma_idx
  ))
  else $error("mshr: merge into an idle entry or one of another line");
  assert property (@(posedge clk) disable iff (!rst_n)
      merge |-> (ma_fetch & half_fetch[2*ma_idx+:2]) == 2'b00)
  else $error("mshr: second fetch of a half");
  assert property (@(posedge clk) disable iff (!rst_n)
      merge && ma_fetch == 2'b00 |-> (ma_pend & ~ent_fill[ma_idx*4+:4]) == 4'b0000)
  else $error("mshr: merge adds sectors that no fill covers");
  assert property (@(posedge clk) disable iff (!rst_n)
      ma_valid && ma_rd_valid |-> ma_fetch[ma_rd_half] || (merge && half_fetch[ma_hidx]))
  else $error("mshr: waiting read on a half that is never fetched");

  // Every waiting read is kept, answered once and only while it waits
  assert property (@(posedge clk) disable iff (!rst_n) ma_valid && ma_rd_valid |-> ma_rd_src < NUM_SRCS)
  else $error("mshr: waiting read from source %0d, which has no response credit", ma_rd_src);
  assert property (@(posedge clk) disable iff (!rst_n) merge && ma_rd_valid |-> !(&ma_occ))
  else $error("mshr: read merged into a full list");
  assert property (@(posedge clk) disable iff (!rst_n)
      ans_fire |-> half_occ[ans_half*LIST_SLOTS+ans_slot])
  else $error("mshr: answer from an empty list slot");
  assert property (@(posedge clk) disable iff (!rst_n)
      freeing |-> half_occ[ev_ms_free_idx*2*LIST_SLOTS+:2*LIST_SLOTS] == '0 &&
                  half_busy[2*ev_ms_free_idx+:2] == 2'b00)
  else $error("mshr: entry freed with reads or answers outstanding");

  // A half with a read waiting or a fill job running keeps both its sectors pending, so
  // that no write commits before the read has its data
  int open_half;

  always_comb begin
    open_half = -1;
    for (int hh = 0; hh < 2 * NUM_MSHRS; hh++) begin
      if (open_half < 0 && ent_valid[hh/2] &&
          (half_occ[hh*LIST_SLOTS+:LIST_SLOTS] != '0 || half_busy[hh]) &&
          ent_pend[2*hh+:2] != 2'b11)
        open_half = hh;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) open_half < 0)
  else
    $error("mshr: half %0d has a read or fill outstanding and its sectors not pending", open_half);

  logic [NUM_SRCS*NUM_RIDS-1:0] waiting;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting <= '0;
    end else begin
      if (ms_rsp_valid) waiting[ms_rsp_src*NUM_RIDS+ms_rsp_rid] <= 1'b0;
      if (ma_valid && ma_rd_valid) waiting[ma_rd_src*NUM_RIDS+ma_rd_rid] <= 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      ma_valid && ma_rd_valid |-> !waiting[ma_rd_src*NUM_RIDS+ma_rd_rid])
  else $error("mshr: read identifier reused while its read waits");
  assert property (@(posedge clk) disable iff (!rst_n)
      ms_rsp_valid |-> waiting[ms_rsp_src*NUM_RIDS+ms_rsp_rid])
  else $error("mshr: response to a read that is not waiting");

  // Reads that join a half whose fill is in and answered, from the cycle of its fill
  // event on, counted for the top-level tests
  logic [2*NUM_MSHRS-1:0] half_closed_q;
  longint merges_after_close;
  logic [LINE_W-1:0] late_merge_line;
  logic late_merge_half;

  wire closing = ev_ms_fill_valid && {ev_ms_fill_idx, ev_ms_fill_half} == ma_hidx;
  wire late_merge = merge && ma_rd_valid && (half_closed_q[ma_hidx] || closing);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_closed_q <= '0;
      merges_after_close <= 0;
      late_merge_line <= '0;
      late_merge_half <= 1'b0;
    end else begin
      if (alloc) half_closed_q[2*ma_idx+:2] <= 2'b00;
      if (ev_ms_fill_valid) half_closed_q[{ev_ms_fill_idx, ev_ms_fill_half}] <= 1'b1;
      if (late_merge) begin
        merges_after_close <= merges_after_close + 1;
        late_merge_line <= ma_line;
        late_merge_half <= ma_rd_half;
      end
    end
  end

  // Events of one line's entry, printed with +mshr_trace_line=<line>
  logic [LINE_W-1:0] trace_line;
  bit trace_on;
  int trace_idx;

  initial trace_on = $value$plusargs("mshr_trace_line=%h", trace_line);

  always @(posedge clk)
    if (trace_on && rst_n) begin
      trace_idx = -1;
      for (int e = 0; e < NUM_MSHRS; e++)
      if (ent_valid[e] && line_of(e) == trace_line) trace_idx = e;
      if (ma_valid && ma_line == trace_line)
        $display(
            "[%0t] mshr trace: %s entry %0d fetch %b pend %b read %0d half %0d src %0d",
            $time,
            ma_new ? "alloc" : "merge",
            ma_idx,
            ma_fetch,
            ma_pend,
            ma_rd_valid,
            ma_rd_half,
            ma_rd_src
        );
      if (trace_idx >= 0) begin
        if (ev_ms_fill_valid && ev_ms_fill_idx == trace_idx)
          $display("[%0t] mshr trace: fill event half %0d", $time, ev_ms_fill_half);
        if (ev_ms_free_valid && ev_ms_free_idx == trace_idx)
          $display("[%0t] mshr trace: free", $time);
        if (ans_fire && ans_half[MSHR_W:1] == trace_idx)
          $display("[%0t] mshr trace: answer half %0d slot %0d", $time, ans_half[0], ans_slot);
        if (mop_valid && mop_ready && mop_tag == trace_idx)
          $display(
              "[%0t] mshr trace: data-array operation kind %0d half %0d", $time, mop_kind, mop_half
          );
        if (rework_load) $display("[%0t] mshr trace: deferred answer loaded", $time);
        $display("[%0t] mshr trace: entry %0d pend %b busy %b occ %b fetch %b err %b", $time,
                 trace_idx, ent_fill[trace_idx*4+:4], half_busy[2*trace_idx+:2],
                 half_occ[2*trace_idx*LIST_SLOTS+:2*LIST_SLOTS], half_fetch[2*trace_idx+:2],
                 half_err[2*trace_idx+:2]);
      end
    end

  // Response space
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      ms_rsv
  ) && ((ms_rsv != '0) == ms_rsp_valid))
  else $error("mshr: response space reservation does not match the response");
  for (genvar gs = 0; gs < NUM_SRCS; gs++) begin : g_src
    assert property (@(posedge clk) disable iff (!rst_n)
        ms_rsv[gs] |-> rsp_credit[gs*RSP_CREDIT_W+:RSP_CREDIT_W] > iss_rsv[gs])
    else $error("mshr: response space of source %0d taken without credit", gs);
  end

  // One MSHR per line, and MSHRs of one set hold different ways
  assert property (@(posedge clk) disable iff (!rst_n) line_twin < 0)
  else $error("mshr: two entries hold the line of entry %0d", line_twin);
  assert property (@(posedge clk) disable iff (!rst_n) way_twin < 0)
  else $error("mshr: two entries of one set hold the way of entry %0d", way_twin);
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> !ent_valid[ma_idx])
  else $error("mshr: allocation of a busy entry");

  // Partition quota: the offer and the count
  for (genvar gp = 0; gp < MAX_PARTS; gp++) begin : g_part
    wire [MSHR_CNT_W-1:0] count = part_count[gp*MSHR_CNT_W+:MSHR_CNT_W];
    wire [QUOTA_W-1:0] quota = cfg_ms_quota[gp*QUOTA_W+:QUOTA_W];
    assert property (@(posedge clk) disable iff (!rst_n) int'(count) == owned[gp])
    else $error("mshr: occupancy count of partition %0d is wrong", gp);
    assert property (@(posedge clk) disable iff (!rst_n)
        ms_part_avail[gp] |-> ms_free_valid && gp < NUM_PARTS && int'(count) < int'(quota))
    else $error("mshr: partition %0d offered an entry above its quota", gp);
    assert property (@(posedge clk) disable iff (!rst_n)
        alloc && ma_part == gp |-> int'(count) < int'(quota))
    else $error("mshr: partition %0d allocated above its quota", gp);
  end

  // Events
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_ms_fill_valid |-> ent_valid[ev_ms_fill_idx] && half_fetch[{ev_ms_fill_idx, ev_ms_fill_half}] &&
                           !half_err[{ev_ms_fill_idx, ev_ms_fill_half}])
  else $error("mshr: fill event for a half that is not fetched or failed");
  assert property (@(posedge clk) disable iff (!rst_n) ev_ms_free_valid |-> ent_valid[ev_ms_free_idx])
  else $error("mshr: free event for an idle entry");
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_ms_free_valid |-> ev_ms_free_set == ent_line[ev_ms_free_idx*LINE_W+:SET_W])
  else $error("mshr: free event names another set");
  assert property (@(posedge clk) disable iff (!rst_n) ms_free_valid |-> !ent_valid[ms_free_idx])
  else $error("mshr: offered entry is busy");

  // Memory reads name a fetched half of a live entry
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid |-> ent_valid[rd_id[MSHR_W:1]] && half_fetch[rd_id[MSHR_W:0]] &&
                   rd_line == line_of(
      rd_id[MSHR_W:1]
  ) && rd_half == rd_id[0])
  else $error("mshr: memory read does not match its entry");

  // Repairs. We follow the halves that each offered repair names (its failed halves
  // not named before) and credit them at its commit. An entry frees only once every
  // failed half has been credited, and its repair masks touch named halves only.
  wire [MSHR_W-1:0] aux_entry = aux_op[OP_RID_LO+:MSHR_W];
  wire [MSHR_W-1:0] cmt_entry = cmt_rid[MSHR_W-1:0];
  wire rep_commit = cmt_valid && cmt_done && cmt_cls == CLS_AUX && cmt_src == SRC_REPAIR;
  wire [3:0] aux_sectors = aux_op[OP_MASK_LO+:4] | aux_op[OP_MASK_LO+4+:4];
  logic aux_held_q;
  logic [2*NUM_MSHRS-1:0] rep_named_q;
  logic [2*NUM_MSHRS-1:0] rep_done_q;
  logic [NUM_MSHRS-1:0] rep_out_q;
  logic [1:0] aux_named;

  wire aux_new = aux_valid && !aux_held_q;
  assign aux_named = half_err[2*aux_entry+:2] & ~rep_named_q[2*aux_entry+:2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aux_held_q  <= 1'b0;
      rep_named_q <= '0;
      rep_done_q  <= '0;
      rep_out_q   <= '0;
    end else begin
      aux_held_q <= aux_valid && !aux_ready;
      if (rep_commit) begin
        rep_done_q[2*cmt_entry+:2] <= rep_named_q[2*cmt_entry+:2];
        rep_out_q[cmt_entry] <= 1'b0;
      end
      if (aux_new) begin
        rep_named_q[2*aux_entry+:2] <= rep_named_q[2*aux_entry+:2] | aux_named;
        rep_out_q[aux_entry] <= 1'b1;
      end
      if (alloc) begin
        rep_named_q[2*ma_idx+:2] <= 2'b00;
        rep_done_q[2*ma_idx+:2] <= 2'b00;
        rep_out_q[ma_idx] <= 1'b0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      aux_new |-> ent_valid[aux_entry] && aux_named != 2'b00 && !rep_out_q[aux_entry])
  else $error("mshr: repair of entry %0d names no new failed half or overlaps another", aux_entry);
  assert property (@(posedge clk) disable iff (!rst_n)
      aux_new |-> (aux_sectors & ~{{2{aux_named[1]}}, {2{aux_named[0]}}}) == 4'b0000)
  else $error("mshr: repair of entry %0d restores sectors of a half it does not name", aux_entry);
  assert property (@(posedge clk) disable iff (!rst_n)
      rep_commit |-> ent_valid[cmt_entry] && rep_out_q[cmt_entry] &&
      !(aux_new && aux_entry == cmt_entry))
  else $error("mshr: repair commit for entry %0d, which is not waiting for one", cmt_entry);
  assert property (@(posedge clk) disable iff (!rst_n)
      freeing |-> (half_err[2*ev_ms_free_idx+:2] & ~rep_done_q[2*ev_ms_free_idx+:2]) == 2'b00 &&
                  !rep_out_q[ev_ms_free_idx])
  else
    $error(
        "mshr: entry %0d freed before the repair of every failed half committed", ev_ms_free_idx
    );

endmodule

bind dsy_mshr dsy_mshr_sva #(
    .NUM_WAYS(NUM_WAYS),
    .NUM_PORTS(NUM_PORTS),
    .NUM_MSHRS(NUM_MSHRS),
    .NUM_PARTS(NUM_PARTS),
    .LINE_W(LINE_W),
    .SET_W(SET_W),
    .WAY_W(WAY_W),
    .PART_W(PART_W),
    .SRC_W(SRC_W),
    .RID_W(RID_W),
    .MSHR_W(MSHR_W),
    .MSHR_CNT_W(MSHR_CNT_W),
    .QUOTA_W(QUOTA_W),
    .MAX_PARTS(MAX_PARTS),
    .MEM_ID_W(MEM_ID_W),
    .RSP_CREDIT_W(RSP_CREDIT_W),
    .OP_W(OP_W),
    .LIST_SLOTS(LIST_SLOTS)
) u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_ms_quota(cfg_ms_quota),
    .ms_free_valid(ms_free_valid),
    .ms_free_idx(ms_free_idx),
    .ms_part_avail(ms_part_avail),
    .ma_valid(ma_valid),
    .ma_new(ma_new),
    .ma_idx(ma_idx),
    .ma_line(ma_line),
    .ma_part(ma_part),
    .ma_pend(ma_pend),
    .ma_fetch(ma_fetch),
    .ma_rd_valid(ma_rd_valid),
    .ma_rd_src(ma_rd_src),
    .ma_rd_rid(ma_rd_rid),
    .ma_rd_half(ma_rd_half),
    .ev_ms_fill_valid(ev_ms_fill_valid),
    .ev_ms_fill_idx(ev_ms_fill_idx),
    .ev_ms_fill_half(ev_ms_fill_half),
    .ev_ms_free_valid(ev_ms_free_valid),
    .ev_ms_free_set(ev_ms_free_set),
    .ev_ms_free_idx(ev_ms_free_idx),
    .rd_valid(rd_valid),
    .rd_ready(rd_ready),
    .rd_id(rd_id),
    .rd_line(rd_line),
    .rd_half(rd_half),
    .rd_part(rd_part),
    .mop_valid(mop_valid),
    .mop_ready(mop_ready),
    .mop_kind(mop_kind),
    .mop_tag(mop_tag),
    .mop_half(mop_half),
    .mop_data(mop_data),
    .mop_keep(mop_keep),
    .ms_rsp_valid(ms_rsp_valid),
    .ms_rsp_src(ms_rsp_src),
    .ms_rsp_rid(ms_rsp_rid),
    .rsp_credit(rsp_credit),
    .iss_rsv(iss_rsv),
    .ms_rsv(ms_rsv),
    .aux_valid(aux_valid),
    .aux_ready(aux_ready),
    .aux_op(aux_op),
    .cmt_valid(cmt_valid),
    .cmt_cls(cmt_cls),
    .cmt_src(cmt_src),
    .cmt_rid(cmt_rid),
    .cmt_done(cmt_done),
    .ent_valid(ent_valid_q),
    .ent_line(ent_line_q),
    .ent_way(ent_way_q),
    .ent_part(ent_part_q),
    .ent_pend(ent_pend_q),
    .ent_fill(ent_fill_q),
    .half_fetch(half_fetch_q),
    .half_busy(half_busy_q),
    .half_err(half_err_q),
    .half_occ(half_occ_q),
    .part_count(part_count_q),
    .ans_fire(ans_fire),
    .ans_half(ans_half),
    .ans_slot(ans_slot),
    .fetch_push(u_fetch.req_valid),
    .fetch_full(u_fetch.queue_full),
    .beat_push(mr_valid & mr_ready),
    .beat_full(u_fill.beat_full),
    .beat_waiting(~u_fill.beat_empty),
    .beat_pop(u_fill.beat_pop),
    .rework_load(rw_ready),
    .job_free(u_fill.job_free)
);
