// Proof harness of the ordering queue at 8 entries, 2 partitions and 4 lines
module dsy_hnq_fv #(
    parameter int PIPE = 4
) (
    input logic clk,
    input logic rst_n,
    input logic adm_want,
    input logic [1:0] adm_line,
    input logic adm_part,
    input logic [2:0] adm_src,
    input logic adm_hwr,
    input logic aux_want,
    input logic [1:0] aux_line,
    input logic mnt_want,
    input logic [1:0] mnt_line,
    input logic [2:0] mnt_interval,
    input logic [13:0] credit_lo,
    input logic cmt_done,
    input logic [3:0] cmt_reason,
    input logic [1:0] cmt_mshr_lo,
    input logic [1:0] cmt_fetch,
    input logic cmt_way_held,
    input logic ev_ms_free_valid,
    input logic [1:0] ev_ms_free_lo,
    input logic [1:0] ev_ms_free_line,
    input logic [2:0] ev_ms_free_way,
    input logic [1:0] ev_ms_free_err,
    input logic [15:0] way_mask,
    input logic ev_wb_done_valid,
    input logic [1:0] ev_wb_done_line,
    input logic ev_rcl_done_valid,
    input logic [1:0] ev_rcl_done_line,
    input logic ev_hseq_valid,
    input logic [2:0] ev_hseq_lo,
    input logic ev_rp_valid,
    input logic [1:0] ev_rp_line,
    input logic [7:0] ms_part_avail,
    input logic [7:0] wb_part_avail,
    input logic rcl_room
);

  localparam int DEPTH = 8;
  localparam int NUM_SRCS = 7;
  localparam int SRC_HIO = 5;
  localparam int OP_W = 719;
  localparam int OP_DATA_LO = 0;
  localparam int OP_LINE_LO = 641;
  localparam int OP_HSEQ_LO = 682;
  localparam int OP_HWR = 690;
  localparam int OP_PART_LO = 694;
  localparam int OP_SRC_LO = 704;
  localparam int LINE_W = 41;
  localparam int CLS_QUEUE = 0;

  // Reset once at the start
  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;
  always_comb if (init) assume (!rst_n);
  always_comb if (!init) assume (rst_n);

  // Configuration holds still. Weights are fixed because the scheduler has its own
  // proofs and any grant order must keep these properties.
  localparam logic [15:0] WEIGHT = {8'd1, 8'd1};
  logic [2:0] mnt_interval_q;
  always_ff @(posedge clk) mnt_interval_q <= mnt_interval;
  always_comb if (!init) assume (mnt_interval == mnt_interval_q);

  // Queue quotas 8 and 4 give recall-wait pool shares of 2 and 1
  logic [7:0] quota_in[2];
  assign quota_in[0] = 8'd8;
  assign quota_in[1] = 8'd4;

  // Harness line l is line {l[1], 10'd0, l[0]}, so lines 0 and 2 (and 1 and 3) share a
  // cache set and a directory set, and a set event can wake a waiter of another line
  function automatic logic [40:0] full_line(input logic [1:0] l);
    return {29'd0, l[1], 10'd0, l[0]};
  endfunction

`ifdef HNQ_FV_PROGRESS
  // Every port but source 1 has room for responses. Source 1 may stall once, at any
  // cycle, and then keeps its credit.
  logic [1:0] stall_credit_q;
  always_ff @(posedge clk) stall_credit_q <= credit_lo[3:2];
  always_comb assume ({credit_lo[13:4], credit_lo[1:0]} == '1);
  always_comb if (init) assume (credit_lo[3:2] == 2'd3);
  always_comb if (!init && stall_credit_q != 2'd3) assume (credit_lo[3:2] == stall_credit_q);
`endif

  // Narrow stimulus: credits 0 to 3 cover both issue thresholds, and four MSHRs and
  // eight sequence numbers are more than 8 entries can tell apart
  logic [55:0] credit;
  logic [ 4:0] cmt_mshr;
  logic [ 4:0] ev_ms_free_idx;
  logic [ 7:0] ev_hseq_next;
  always_comb begin
    for (int s = 0; s < NUM_SRCS; s++) credit[s*8+:8] = {6'd0, credit_lo[s*2+:2]};
  end
  assign cmt_mshr = {3'd0, cmt_mshr_lo};
  assign ev_ms_free_idx = {3'd0, ev_ms_free_lo};
  assign ev_hseq_next = {5'd0, ev_hseq_lo};

  // DUT
  logic [15:0] hnq_occ_lo;
  logic [7:0] hnq_free;
  logic [NUM_SRCS-1:0] iss_rsv;
  logic aux_ready;
  logic mnt_ready;
  logic iss_valid;
  logic [1:0] iss_cls;
  logic [6:0] iss_idx;
  logic [OP_W-1:0] iss_op;
  logic iss_retry;
  logic [1:0] iss_fetch_err;
  logic iss_rcl_wake;
  logic [63:0] hnq_occ;
  logic adm_valid;
  logic [OP_W-1:0] adm_op;
  logic aux_valid;
  logic [OP_W-1:0] aux_op;
  logic mnt_valid;
  logic [OP_W-1:0] mnt_op;
  logic cmt_valid;
  logic [1:0] cmt_cls;
  logic [6:0] cmt_idx;

  dsy_hnq #(
      .CAPACITY_KIB(128),
      .NUM_WAYS(8),
      .NUM_PORTS(4),
      .NUM_MSHRS(32),
      .NUM_PARTS(2),
      .HNQ_DEPTH(DEPTH)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_ing_weight({48'd0, WEIGHT}),
      .cfg_hnq_quota({48'd0, quota_in[1], quota_in[0]}),
      .cfg_mnt_interval({13'd0, mnt_interval}),
      .cfg_way_mask({48'd0, way_mask}),
      .adm_valid(adm_valid),
      .adm_op(adm_op),
      .hnq_occ(hnq_occ),
      .hnq_free(hnq_free),
      .rsp_credit(credit),
      .iss_rsv(iss_rsv),
      .aux_valid(aux_valid),
      .aux_op(aux_op),
      .aux_ready(aux_ready),
      .mnt_valid(mnt_valid),
      .mnt_op(mnt_op),
      .mnt_ready(mnt_ready),
      .mnt_hold_valid(1'b0),
      .mnt_hold_set('0),
      .iss_valid(iss_valid),
      .iss_cls(iss_cls),
      .iss_idx(iss_idx),
      .iss_op(iss_op),
      .iss_set(),
      .iss_retry(iss_retry),
      .iss_fetch_err(iss_fetch_err),
      .iss_rcl_wake(iss_rcl_wake),
      .cmt_valid(cmt_valid),
      .cmt_cls(cmt_cls),
      .cmt_idx(cmt_idx),
      .cmt_done(cmt_done),
      .cmt_reason(cmt_reason),
      .cmt_mshr(cmt_mshr),
      .cmt_fetch(cmt_fetch),
      .cmt_way_held(cmt_way_held),
      .ev_ms_free_valid(ev_ms_free_valid),
      .ev_ms_free_idx(ev_ms_free_idx),
      .ev_ms_free_set(7'(full_line(ev_ms_free_line))),
      .ev_ms_free_way(ev_ms_free_way),
      .ev_ms_free_err(ev_ms_free_err),
      .ev_wb_done_valid(ev_wb_done_valid),
      .ev_wb_done_line(full_line(ev_wb_done_line)),
      .ev_rcl_done_valid(ev_rcl_done_valid),
      .ev_rcl_done_line(full_line(ev_rcl_done_line)),
      .ev_hseq_valid(ev_hseq_valid),
      .ev_hseq_next(ev_hseq_next),
      .ev_rp_valid(ev_rp_valid),
      .ev_rp_line(full_line(ev_rp_line)),
      .ms_part_avail(ms_part_avail),
      .wb_part_avail(wb_part_avail),
      .rcl_room(rcl_room)
  );

  // Ghost counts per line: admissions and done commits
  logic [3:0] adm_cnt[4];
  logic [3:0] done_cnt[4];
  logic [7:0] hseq_cnt;
  logic [7:0] adm_total;
  logic [7:0] done_total;
  logic [7:0] done_total_q;
  logic [7:0] adm_part_cnt[2];
  logic [7:0] done_part_cnt[2];
  logic [7:0] done_part_cnt_q[2];

  // Admission as the ingress would: only into a free entry, sequence numbers in order,
  // and the line's admission count in the data field
  assign adm_valid = adm_want && (hnq_free != 0) && rst_n;
  always_comb begin
    adm_op = '0;
    adm_op[OP_DATA_LO+:4] = adm_cnt[adm_line];
    adm_op[OP_DATA_LO+4+:2] = adm_line;
    adm_op[OP_LINE_LO+:LINE_W] = full_line(adm_line);
    adm_op[OP_PART_LO] = adm_part;
    adm_op[OP_SRC_LO+:3] = adm_hwr ? 3'(SRC_HIO) : adm_src;
    adm_op[OP_HWR] = adm_hwr;
    adm_op[OP_HSEQ_LO+:8] = adm_hwr ? hseq_cnt : 8'd0;
  end
  always_comb assume (adm_src < NUM_SRCS);

  // Held ways are reported only with a send-back without a reason
  always_comb assume (!cmt_way_held || (!cmt_done && cmt_reason == 4'd0));

  // Completion and maintenance requests held until taken
  logic [1:0] aux_line_q;
  logic [1:0] mnt_line_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aux_valid  <= 1'b0;
      mnt_valid  <= 1'b0;
      aux_line_q <= '0;
      mnt_line_q <= '0;
    end else begin
      if (!aux_valid || aux_ready) begin
        aux_valid  <= aux_want;
        aux_line_q <= aux_line;
      end
      if (!mnt_valid || mnt_ready) begin
        mnt_valid  <= mnt_want;
        mnt_line_q <= mnt_line;
      end
    end
  end
  always_comb begin
    aux_op = '0;
    aux_op[OP_LINE_LO+:LINE_W] = full_line(aux_line_q);
    aux_op[OP_DATA_LO+:8] = 8'hff;
    mnt_op = '0;
    mnt_op[OP_LINE_LO+:LINE_W] = full_line(mnt_line_q);
    mnt_op[OP_DATA_LO+:8] = 8'hff;
  end

  // Tag pipeline: commit a fixed number of cycles after issue, in order
  logic p_vld[PIPE];
  logic [1:0] p_cls[PIPE];
  logic [6:0] p_idx[PIPE];
  logic [1:0] p_line[PIPE];
  logic [3:0] p_tag[PIPE];
  logic p_part[PIPE];

  wire [1:0] iss_line = {iss_op[OP_LINE_LO+11], iss_op[OP_LINE_LO]};
  wire [3:0] iss_tag = iss_op[OP_DATA_LO+:4];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < PIPE; k++) p_vld[k] <= 1'b0;
    end else begin
      p_vld[0]  <= iss_valid;
      p_cls[0]  <= iss_cls;
      p_idx[0]  <= iss_idx;
      p_line[0] <= iss_line;
      p_tag[0]  <= iss_tag;
      p_part[0] <= iss_op[OP_PART_LO];
      for (int k = 1; k < PIPE; k++) begin
        p_vld[k]  <= p_vld[k-1];
        p_cls[k]  <= p_cls[k-1];
        p_idx[k]  <= p_idx[k-1];
        p_line[k] <= p_line[k-1];
        p_tag[k]  <= p_tag[k-1];
        p_part[k] <= p_part[k-1];
      end
    end
  end

  assign cmt_valid = p_vld[PIPE-1];
  assign cmt_cls   = p_cls[PIPE-1];
  assign cmt_idx   = p_idx[PIPE-1];
  wire cmt_queue_done = cmt_valid && (cmt_cls == CLS_QUEUE) && cmt_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int l = 0; l < 4; l++) begin
        adm_cnt[l]  <= '0;
        done_cnt[l] <= '0;
      end
      hseq_cnt <= '0;
      adm_total <= '0;
      done_total <= '0;
      done_total_q <= '0;
      for (int p = 0; p < 2; p++) begin
        adm_part_cnt[p] <= '0;
        done_part_cnt[p] <= '0;
        done_part_cnt_q[p] <= '0;
      end
    end else begin
      if (adm_valid) begin
        adm_cnt[adm_line] <= adm_cnt[adm_line] + 1'b1;
        adm_total <= adm_total + 1'b1;
        adm_part_cnt[adm_part] <= adm_part_cnt[adm_part] + 1'b1;
        if (adm_hwr) hseq_cnt <= hseq_cnt + 1'b1;
      end
      if (cmt_queue_done) begin
        done_cnt[p_line[PIPE-1]] <= done_cnt[p_line[PIPE-1]] + 1'b1;
        done_total <= done_total + 1'b1;
        done_part_cnt[p_part[PIPE-1]] <= done_part_cnt[p_part[PIPE-1]] + 1'b1;
      end
      done_total_q <= done_total;
      done_part_cnt_q <= done_part_cnt;
    end
  end

  // Properties
  logic line_busy;
  logic idx_busy;
  always_comb begin
    line_busy = 1'b0;
    idx_busy  = 1'b0;
    for (int k = 0; k < PIPE; k++) begin
      if (p_vld[k] && p_line[k] == iss_line) line_busy = 1'b1;
      if (p_vld[k] && p_cls[k] == CLS_QUEUE && p_idx[k] == iss_idx) idx_busy = 1'b1;
    end
  end

`ifdef HNQ_FV_ORDER
  always_comb begin
    if (rst_n && !init) begin
      // One operation per line between issue and commit, whatever its class
      if (iss_valid) assert (!line_busy);

      // Same-line order: a queue issue is always the oldest op of its line not yet done,
      // so nothing younger overtakes a parked op and nothing done comes back
      if (iss_valid && iss_cls == CLS_QUEUE) assert (iss_tag == done_cnt[iss_line]);
    end
  end
`endif

`ifdef HNQ_FV_COUNT
  always_comb begin
    if (rst_n && !init) begin
      // Nothing duplicated: an entry is never issued while it is in flight
      if (iss_valid && iss_cls == CLS_QUEUE) assert (!idx_busy);

      // Nothing lost: the free count follows admissions and done commits
      assert (hnq_free == 8'(DEPTH) - (adm_total - done_total_q));

      // Quota accounting: a partition's entries are in its occupancy or in the
      // recall-wait pool, and the pool holds at most its share of each partition
      for (int p = 0; p < 2; p++) begin
        assert (hnq_occ[p*8+:8] + 8'(u_dut.u_count.hnq_pool_part_q[p]) ==
                adm_part_cnt[p] - done_part_cnt_q[p]);
        assert (8'(u_dut.u_count.hnq_pool_part_q[p]) <= ((quota_in[p] < 8) ? 8'd1 : (quota_in[p] >> 2)));
      end
      assert (u_dut.u_count.hnq_pool_cnt_q <= 5'd16);

      // Reached within the depth: an entry in the pool
      cover (u_dut.u_count.hnq_pool_cnt_q != 0);
    end
  end
`endif

`ifdef HNQ_FV_CPL_PASS
  // Completions pass an allocation hold: a pending completion whose line has no queue entry
  // in flight and no older slot of its line always claims the next issue slot, or owns this
  // one, so a write-back channel half never waits for a hold of its set
  wire [2:0] cpl_slot = u_dut.u_xt.xt_aux_slot_q;
  wire cpl_free = u_dut.u_xt.xt_aux_pend_q && aux_valid && !u_dut.hnq_xt_line_busy[cpl_slot] &&
      !(|(u_dut.u_xt.xt_dep_q[cpl_slot] & u_dut.u_xt.xt_vld_q));
  always_comb begin
    if (rst_n && !init) begin
      assert (!cpl_free || u_dut.hnq_aux_elig || aux_ready);
      cover (cpl_free && u_dut.hnq_ah_valid_q &&
             u_dut.u_xt.xt_line_q[cpl_slot][6:0] == u_dut.hnq_ah_set_q[6:0]);
    end
  end
`endif

`ifdef HNQ_FV_RCL_ORDER
  // Recall room by admission order: each admission is stamped by its identifier, and a
  // recall-room wake-up never passes a waiter that can issue and was admitted earlier,
  // whatever order their RCL_FULL records came in
  logic [7:0] stamp_q[DEPTH];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < DEPTH; k++) stamp_q[k] <= '0;
    end else if (adm_valid) begin
      stamp_q[u_dut.hnq_new_id[2:0]] <= adm_total;
    end
  end

  logic [7:0] wake_stamp;
  logic wake_young;
  always_comb begin
    wake_stamp = '0;
    wake_young = 1'b0;
    for (int p = 0; p < DEPTH; p++)
      if (u_dut.hnq_rcl_wake_oh[p]) wake_stamp = stamp_q[u_dut.hnq_id_q[p][2:0]];
    for (int q = 0; q < DEPTH; q++)
      if ((|u_dut.hnq_rcl_wake_oh) && u_dut.pos_wait_rcl[q] && !u_dut.hnq_rcl_wake_oh[q] &&
          stamp_q[u_dut.hnq_id_q[q][2:0]] < wake_stamp)
        wake_young = 1'b1;
  end

  // Reached within the depth: a wake-up with a younger waiter recorded first
  logic [7:0] rcl_rec_q[DEPTH];
  logic [7:0] rec_count;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_count <= '0;
      for (int k = 0; k < DEPTH; k++) rcl_rec_q[k] <= '0;
    end else if (cmt_valid && cmt_cls == CLS_QUEUE && !cmt_done && cmt_reason == 4'd8) begin
      rec_count <= rec_count + 1'b1;
      rcl_rec_q[cmt_idx[2:0]] <= rec_count;
    end
  end
  logic wake_reordered;
  always_comb begin
    wake_reordered = 1'b0;
    for (int p = 0; p < DEPTH; p++)
      for (int q = 0; q < DEPTH; q++)
        if (u_dut.hnq_rcl_wake_oh[p] && u_dut.pos_wait_rcl[q] && q != p &&
            stamp_q[u_dut.hnq_id_q[q][2:0]] > stamp_q[u_dut.hnq_id_q[p][2:0]] &&
            rcl_rec_q[u_dut.hnq_id_q[q][2:0]] < rcl_rec_q[u_dut.hnq_id_q[p][2:0]])
          wake_reordered = 1'b1;
  end

  always_comb begin
    if (rst_n && !init) begin
      assert (!wake_young);
      cover (wake_reordered);
    end
  end
`endif

`ifdef HNQ_FV_PROGRESS
  // Work conserving: while any entry is ready, an issue follows within six cycles. A
  // grant can be lost to a host write counted ahead of its turn or to an entry blocked
  // by a new completion, and a completion or maintenance issue takes its own slots.
  logic [2:0] idle_ready;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) idle_ready <= '0;
    else if (u_dut.pos_ready == '0 || iss_valid) idle_ready <= '0;
    else if (idle_ready != 3'd7) idle_ready <= idle_ready + 1'b1;
  end
  always_comb if (rst_n && !init) assert (idle_ready <= 3'd5);

  // No lost wake-up for recall room: a waiter parked while room is seen never spends two
  // cycles in a row with no wake in progress and no woken waiter outstanding
  wire rcl_idle = (|u_dut.pos_wait_rcl) && u_dut.hnq_rcl_room_q && !u_dut.u_wake_rcl.wk_go_q &&
      !(|u_dut.u_wake_rcl.wk_out_q);
  logic rcl_idle_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rcl_idle_q <= 1'b0;
    else rcl_idle_q <= rcl_idle;
  end
  always_comb if (rst_n && !init) assert (!(rcl_idle_q && rcl_idle));

  // A waiter woken by a single wake-up that cannot issue gives it back. A resource waiter
  // stays woken and not ready for at most three cycles in a row. Way waiters give their
  // ways back one a cycle in turn, so while one is stuck a way is given back or passed at
  // a commit in every cycle, and none gives back twice while another stays stuck.
  logic [DEPTH-1:0] stuck_res;
  logic [DEPTH-1:0] stuck_way;
  logic [DEPTH-1:0] give_id;
  logic [DEPTH-1:0] new_id_oh;
  logic [2:0] res_run[DEPTH];
  logic [DEPTH-1:0] gave_q[DEPTH];
  always_comb begin
    stuck_res = '0;
    stuck_way = '0;
    give_id = '0;
    new_id_oh = '0;
    for (int p = 0; p < DEPTH; p++) begin
      if ((u_dut.pos_woken_ms[p] || u_dut.pos_woken_wb[p] || u_dut.pos_woken_rcl[p]) &&
          !u_dut.pos_ready[p])
        stuck_res[u_dut.hnq_id_q[p][2:0]] = 1'b1;
      if (u_dut.pos_woken_way[p] && !u_dut.pos_ready[p]) stuck_way[u_dut.hnq_id_q[p][2:0]] = 1'b1;
      if (u_dut.hnq_lose_way_oh[p]) give_id[u_dut.hnq_id_q[p][2:0]] = 1'b1;
    end
    if (adm_valid) new_id_oh[u_dut.hnq_new_id[2:0]] = 1'b1;
  end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < DEPTH; k++) begin
        res_run[k] <= '0;
        gave_q[k]  <= '0;
      end
    end else begin
      for (int k = 0; k < DEPTH; k++) begin
        res_run[k] <= !stuck_res[k] ? 3'd0 : (res_run[k] == 3'd7) ? 3'd7 : res_run[k] + 1'b1;
        gave_q[k]  <= stuck_way[k] ? ((gave_q[k] | give_id) & ~new_id_oh) : '0;
      end
    end
  end
  always_comb begin
    if (rst_n && !init) begin
      if (|stuck_way) assert (|u_dut.hnq_leave_oh);
      for (int k = 0; k < DEPTH; k++) begin
        assert (res_run[k] <= 3'd3);
        if (stuck_way[k]) assert (!(|(gave_q[k] & give_id)));
      end
    end
  end

  // Reached within the depth: a woken waiter of the stalled port
  always_comb if (rst_n && !init) cover (|stuck_res);
`endif

endmodule
