// Checker bound into every dsy_hnq instance
module dsy_hnq_sva #(
    parameter int DEPTH = 128,
    parameter int XT_SLOTS = 8,
    parameter int NUM_SRCS = 10,
    parameter int MAX_PARTS = 8,
    parameter int OP_W = 719,
    parameter int LINE_W = 41,
    parameter int OP_LINE_LO = 641,
    parameter int HNQ_W = 7,
    parameter int CNT_W = 8,
    parameter int CLS_W = 2,
    parameter int PART_W = 3,
    parameter int QUOTA_W = 8,
    parameter int SET_COPIES = 17,
    parameter int SET_W = 11
) (
    input logic clk,
    input logic rst_n,
    input logic adm_valid,
    input logic [OP_W-1:0] adm_op,
    input logic [HNQ_W-1:0] hnq_new_id,
    input logic [MAX_PARTS*QUOTA_W-1:0] cfg_hnq_quota,
    input logic [MAX_PARTS*CNT_W-1:0] hnq_occ,
    input logic [CNT_W-1:0] hnq_free,
    input logic [NUM_SRCS-1:0] iss_rsv,
    input logic aux_valid,
    input logic [OP_W-1:0] aux_op,
    input logic aux_ready,
    input logic mnt_valid,
    input logic [OP_W-1:0] mnt_op,
    input logic mnt_ready,
    input logic iss_valid,
    input logic [CLS_W-1:0] iss_cls,
    input logic [HNQ_W-1:0] iss_idx,
    input logic [OP_W-1:0] iss_op,
    input logic [SET_COPIES*SET_W-1:0] iss_set,
    input logic cmt_valid,
    input logic [CLS_W-1:0] cmt_cls,
    input logic [HNQ_W-1:0] cmt_idx,
    input logic cmt_done,
    input logic [3:0] cmt_reason,
    input logic iss_rcl_wake,
    input logic [DEPTH-1:0] rcl_wait,
    input logic [DEPTH-1:0] rcl_wake,
    input logic [DEPTH-1:0] hnq_vld_q,
    input logic [DEPTH-1:0] hnq_pred_vld_q,
    input logic [DEPTH-1:0] hnq_id_used_q,
    input logic [$clog2(DEPTH):0] hnq_count_q,
    input logic [4:0] hnq_pool_cnt_q,
    input logic [DEPTH-1:0] hnq_pool_q,
    input logic [4:0] hnq_pool_part_q[MAX_PARTS],
    input logic [PART_W-1:0] hnq_part_q[DEPTH],
    input logic [1:0] hnq_st_q[DEPTH],
    input logic [3:0] hnq_reason_q[DEPTH],
    input logic [DEPTH-1:0] pos_ready,
    input logic [DEPTH-1:0] pos_issued,
    input logic [DEPTH*LINE_W-1:0] hnq_line_q,
    input logic [HNQ_W-1:0] hnq_id_q[DEPTH],
    input logic rcl_waiting,
    input logic rcl_room_q,
    input logic rcl_wake_busy,
    input logic [DEPTH-1:0] woken_res,
    input logic [DEPTH-1:0] woken_way,
    input logic [DEPTH-1:0] way_given_back,
    input logic [DEPTH-1:0] way_give,
    input logic [DEPTH-1:0] way_lose
);

  localparam int CLS_QUEUE = 0;

  // Shadow of what is between issue and commit
  logic [DEPTH-1:0] sh_queue_busy;
  logic [LINE_W-1:0] sh_queue_line[DEPTH];
  logic [LINE_W-1:0] sh_xop_line[$];
  logic sh_line_clash;
  logic sh_cmt_unknown;

  wire [LINE_W-1:0] iss_line = iss_op[OP_LINE_LO+:LINE_W];

  // Read set copies
  a_iss_set_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
    iss_valid |-> iss_set == {SET_COPIES{iss_op[OP_LINE_LO+:SET_W]}})
  else $error("hnq: a read set copy differs from the issued set");

  always_comb begin
    sh_line_clash = 1'b0;
    for (int k = 0; k < DEPTH; k++) begin
      if (sh_queue_busy[k] && sh_queue_line[k] == iss_line) sh_line_clash = 1'b1;
    end
    foreach (sh_xop_line[k]) begin
      if (sh_xop_line[k] == iss_line) sh_line_clash = 1'b1;
    end
    sh_cmt_unknown = cmt_valid && ((cmt_cls == CLS_QUEUE) ? !sh_queue_busy[cmt_idx] : (sh_xop_line.size() == 0));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sh_queue_busy <= '0;
      sh_xop_line.delete();
    end else begin
      if (cmt_valid && cmt_cls == CLS_QUEUE) sh_queue_busy[cmt_idx] <= 1'b0;
      if (cmt_valid && cmt_cls != CLS_QUEUE && sh_xop_line.size() > 0)
        void'(sh_xop_line.pop_front());
      if (iss_valid && iss_cls == CLS_QUEUE) begin
        sh_queue_busy[iss_idx] <= 1'b1;
        sh_queue_line[iss_idx] <= iss_line;
      end
      if (iss_valid && iss_cls != CLS_QUEUE) sh_xop_line.push_back(iss_line);
    end
  end

  // One operation per line and per entry between issue and commit
  assert property (@(posedge clk) disable iff (!rst_n) iss_valid |-> !sh_line_clash)
  else $error("hnq: issue of a line that is already in flight");
  assert property (@(posedge clk) disable iff (!rst_n)
      iss_valid && iss_cls == CLS_QUEUE |-> !sh_queue_busy[iss_idx])
  else $error("hnq: entry issued twice");
  assert property (@(posedge clk) disable iff (!rst_n) !sh_cmt_unknown)
  else $error("hnq: commit of an entry that is not in flight");

  // The ingress admits only into a free entry
  assert property (@(posedge clk) disable iff (!rst_n) adm_valid |-> hnq_free != '0)
  else $error("hnq: admission into a full queue");

  // Response space is reserved by queue issues only, one source each
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      iss_rsv
  ) && ((iss_rsv != '0) == (iss_valid && iss_cls == CLS_QUEUE)))
  else $error("hnq: iss_rsv does not match the issue");

  // Completion and maintenance handshakes
  assert property (@(posedge clk) disable iff (!rst_n) !(aux_ready && mnt_ready))
  else $error("hnq: both side classes taken in one cycle");
  assert property (@(posedge clk) disable iff (!rst_n) aux_ready |-> aux_valid)
  else $error("hnq: aux_ready without aux_valid");
  assert property (@(posedge clk) disable iff (!rst_n) mnt_ready |-> mnt_valid)
  else $error("hnq: mnt_ready without mnt_valid");
  assert property (@(posedge clk) disable iff (!rst_n) aux_ready |=> iss_valid && iss_cls == 1)
  else $error("hnq: completion taken but not issued");
  assert property (@(posedge clk) disable iff (!rst_n) mnt_ready |=> iss_valid && iss_cls == 2)
  else $error("hnq: maintenance taken but not issued");

  // The sources hold a request until it is taken
  assert property (@(posedge clk) disable iff (!rst_n)
      aux_valid && !aux_ready |=> aux_valid && $stable(
      aux_op
  ))
  else $error("hnq: aux request changed before it was taken");
  assert property (@(posedge clk) disable iff (!rst_n)
      mnt_valid && !mnt_ready |=> mnt_valid && $stable(
      mnt_op
  ))
  else $error("hnq: maintenance request changed before it was taken");

  // Nothing lost or duplicated: entries fill positions from 0, every entry has its own
  // identifier, and the counts agree
  logic [CNT_W+3:0] occ_sum;
  logic id_clash;
  logic order_broken;
  logic [LINE_W-1:0] line_at[DEPTH];
  always_comb begin
    occ_sum = '0;
    for (int p = 0; p < MAX_PARTS; p++) occ_sum += hnq_occ[p*CNT_W+:CNT_W];
    for (int k = 0; k < DEPTH; k++) line_at[k] = hnq_line_q[k*LINE_W+:LINE_W];
    id_clash = 1'b0;
    order_broken = 1'b0;
    for (int k = 0; k < DEPTH; k++) begin
      if (hnq_vld_q[k] && !hnq_id_used_q[hnq_id_q[k]]) id_clash = 1'b1;
      for (int j = k + 1; j < DEPTH; j++) begin
        if (hnq_vld_q[k] && hnq_vld_q[j]) begin
          if (hnq_id_q[k] == hnq_id_q[j]) id_clash = 1'b1;
          // A younger entry of a line waits for its predecessor
          if (line_at[k] == line_at[j] && !hnq_pred_vld_q[j]) order_broken = 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      hnq_vld_q == ((DEPTH + 1)'(1) << hnq_count_q) - 1'b1)
  else $error("hnq: entry array has a hole");
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      hnq_id_used_q
  ) == hnq_count_q && hnq_free == DEPTH - hnq_count_q)
  else $error("hnq: identifiers or free count disagree with the array");
  assert property (@(posedge clk) disable iff (!rst_n) occ_sum + hnq_pool_cnt_q == DEPTH - hnq_free)
  else $error("hnq: partition occupancies and the recall-wait pool do not add up");

  // The recall-wait pool holds queued entries only, at most 16
  logic [7:0] pool_seen;
  logic pool_stray;
  always_comb begin
    pool_seen = '0;
    pool_stray = 1'b0;
    for (int k = 0; k < DEPTH; k++) begin
      if (hnq_pool_q[k]) begin
        pool_seen++;
        if (!hnq_vld_q[k]) pool_stray = 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      pool_seen == 8'(hnq_pool_cnt_q) && hnq_pool_cnt_q <= 16 && !pool_stray)
  else $error("hnq: recall-wait pool count or membership wrong");
  assert property (@(posedge clk) disable iff (!rst_n) !id_clash)
  else $error("hnq: identifier held twice or not marked used");
  assert property (@(posedge clk) disable iff (!rst_n) !order_broken)
  else $error("hnq: younger entry of a line not linked behind an older one");
  assert property (@(posedge clk) disable iff (!rst_n) (pos_ready & pos_issued) == '0)
  else $error("hnq: entry ready and in flight at once");

  // Same-line order: a queue issue is the oldest entry of its line not yet done
  logic [DEPTH-1:0] sh_live;
  int unsigned sh_seq[DEPTH];
  logic [LINE_W-1:0] sh_line[DEPTH];
  int unsigned sh_adm_count;
  logic sh_overtake;
  wire [LINE_W-1:0] adm_line = adm_op[OP_LINE_LO+:LINE_W];

  always_comb begin
    sh_overtake = 1'b0;
    for (int k = 0; k < DEPTH; k++) begin
      if (sh_live[k] && k != int'(iss_idx) && sh_line[k] == iss_line && sh_seq[k] < sh_seq[iss_idx])
        sh_overtake = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sh_live <= '0;
      sh_adm_count <= 0;
    end else begin
      if (cmt_valid && cmt_cls == CLS_QUEUE && cmt_done) sh_live[cmt_idx] <= 1'b0;
      if (adm_valid) begin
        sh_live[hnq_new_id] <= 1'b1;
        sh_seq[hnq_new_id] <= sh_adm_count;
        sh_line[hnq_new_id] <= adm_line;
        sh_adm_count <= sh_adm_count + 1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      iss_valid && iss_cls == CLS_QUEUE |-> !sh_overtake)
  else $error("hnq: issue overtakes an older entry of its line");

  // Nothing lost: the free count follows admissions and done commits, which take effect
  // one cycle after the commit
  int unsigned sh_done_count;
  int unsigned sh_done_count_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sh_done_count <= 0;
      sh_done_count_q <= 0;
    end else begin
      if (cmt_valid && cmt_cls == CLS_QUEUE && cmt_done) sh_done_count <= sh_done_count + 1;
      sh_done_count_q <= sh_done_count;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      int'(hnq_free) == DEPTH - int'(sh_adm_count - sh_done_count_q))
  else $error("hnq: free count does not follow admissions and done commits");

  // Each partition's entries are in its occupancy or in the recall-wait pool, and a
  // partition enters the pool only below its share (a quarter of its quota, at least 1)
  for (genvar gp = 0; gp < MAX_PARTS; gp++) begin : g_part
    wire [QUOTA_W-1:0] quota = cfg_hnq_quota[gp*QUOTA_W+:QUOTA_W];
    wire [QUOTA_W-1:0] share = (quota < 8) ? QUOTA_W'(1) : (quota >> 2);
    wire [QUOTA_W-1:0] pooled = QUOTA_W'(hnq_pool_part_q[gp]);
    int held;
    always_comb begin
      held = 0;
      for (int k = 0; k < DEPTH; k++) held += int'(hnq_vld_q[k] && hnq_part_q[k] == gp);
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        int'(hnq_occ[gp*CNT_W+:CNT_W]) + int'(pooled) == held)
    else $error("hnq: occupancy and pool of partition %0d do not match its entries", gp);
    // Registered history rather than $past of an expression, so the simulation samples
    // the count and the share in the same cycle as the proof does
    logic [QUOTA_W-1:0] pooled_q;
    logic room_q;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pooled_q <= '0;
        room_q <= 1'b1;
      end else begin
        pooled_q <= pooled;
        room_q <= pooled < share;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n) pooled > pooled_q |-> room_q)
    else $error("hnq: partition %0d entered the recall-wait pool past its share", gp);
  end

  // Work conserving: ready entries never wait more than a few cycles for some issue
  logic [3:0] idle_ready;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) idle_ready <= '0;
    else if (pos_ready == '0 || iss_valid) idle_ready <= '0;
    else if (idle_ready != 4'hf) idle_ready <= idle_ready + 1'b1;
  end
  assert property (@(posedge clk) disable iff (!rst_n) idle_ready <= 4'd5)
  else $error("hnq: ready entries but no issue for six cycles");

  // Recall room wakes a waiter within two cycles, unless a woken one is still out
  wire rcl_idle = rcl_waiting && rcl_room_q && !rcl_wake_busy;
  assert property (@(posedge clk) disable iff (!rst_n) rcl_idle |=> !rcl_idle)
  else $error("hnq: recall-room waiters left parked with room and no wake-up");

  // A waiter woken by a single wake-up that cannot issue gives it back, tracked by
  // entry identifier because positions shift
  logic [DEPTH-1:0] stuck_res;
  logic [DEPTH-1:0] stuck_way;
  always_comb begin
    stuck_res = '0;
    stuck_way = '0;
    for (int p = 0; p < DEPTH; p++) begin
      if (woken_res[p] && !pos_ready[p]) stuck_res[hnq_id_q[p]] = 1'b1;
      if (woken_way[p] && !pos_ready[p]) stuck_way[hnq_id_q[p]] = 1'b1;
    end
  end
  for (genvar k = 0; k < DEPTH; k++) begin : g_stuck
    assert property (@(posedge clk) disable iff (!rst_n) stuck_res[k] [* 3] |=> !stuck_res[k])
    else $error("hnq: woken resource waiter %0d kept its wake-up without being able to issue", k);
  end

  // Way waiters give their ways back one a cycle in turn, so every cycle with one that
  // should give its way back gives one back or passes one at a commit, and none gives back
  // twice while another stays woken without being able to issue
  assert property (@(posedge clk) disable iff (!rst_n) (|way_lose) |-> (|way_given_back))
  else $error("hnq: a woken way waiter that cannot issue did not give its way back");

  logic [DEPTH-1:0] give_id;
  logic [DEPTH-1:0] gave_while_stuck[DEPTH];
  logic [DEPTH-1:0] new_id_oh;
  always_comb begin
    give_id = '0;
    for (int p = 0; p < DEPTH; p++) if (way_give[p]) give_id[hnq_id_q[p]] = 1'b1;
    new_id_oh = '0;
    if (adm_valid) new_id_oh[hnq_new_id] = 1'b1;
  end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < DEPTH; k++) gave_while_stuck[k] <= '0;
    end else begin
      for (int k = 0; k < DEPTH; k++) begin
        gave_while_stuck[k] <= stuck_way[k] ? ((gave_while_stuck[k] | give_id) & ~new_id_oh) : '0;
      end
    end
  end
  for (genvar k = 0; k < DEPTH; k++) begin : g_way_turn
    assert property (@(posedge clk) disable iff (!rst_n)
        !(stuck_way[k] && (|(gave_while_stuck[k] & give_id))))
    else
      $error("hnq: woken way waiter %0d passed over by a waiter that gave its way back twice", k);
  end

  // Recall room by admission order. Every admission gets a stamp, kept by identifier. A
  // waiter counts, from its RCL_FULL record, the older operations waiting then and every
  // later RCL_FULL record of an older one, and the older waiters issued for room since.
  localparam logic [3:0] WAIT_RCL_FULL = 4'd8;
  longint unsigned adm_stamp_q[DEPTH];
  longint unsigned adm_next_q;
  logic [DEPTH-1:0] rcl_wait_id_q;
  int unsigned rcl_allow_q[DEPTH];
  int unsigned rcl_used_q[DEPTH];

  wire rcl_record = cmt_valid && cmt_cls == CLS_QUEUE && !cmt_done && cmt_reason == WAIT_RCL_FULL;
  wire cmt_queue = cmt_valid && cmt_cls == CLS_QUEUE;
  wire rcl_issue = iss_valid && iss_cls == CLS_QUEUE && iss_rcl_wake;

  int unsigned older_waiting;
  logic rcl_overused;
  always_comb begin
    older_waiting = 0;
    for (int k = 0; k < DEPTH; k++)
      if (rcl_wait_id_q[k] && k != int'(cmt_idx) && adm_stamp_q[k] < adm_stamp_q[cmt_idx])
        older_waiting++;
    rcl_overused = 1'b0;
    for (int k = 0; k < DEPTH; k++)
      if (rcl_issue && rcl_wait_id_q[k] && k != int'(iss_idx) &&
          adm_stamp_q[iss_idx] < adm_stamp_q[k] && rcl_used_q[k] + 1 > rcl_allow_q[k])
        rcl_overused = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_next_q <= 0;
      rcl_wait_id_q <= '0;
      for (int k = 0; k < DEPTH; k++) begin
        adm_stamp_q[k] <= 0;
        rcl_allow_q[k] <= 0;
        rcl_used_q[k] <= 0;
      end
    end else begin
      if (adm_valid) begin
        adm_stamp_q[hnq_new_id] <= adm_next_q;
        adm_next_q <= adm_next_q + 1;
      end
      for (int k = 0; k < DEPTH; k++) begin
        if (cmt_queue && k == int'(cmt_idx)) begin
          rcl_wait_id_q[k] <= rcl_record;
          rcl_allow_q[k] <= older_waiting;
          rcl_used_q[k] <= 0;
        end else if (rcl_wait_id_q[k]) begin
          if (rcl_record && adm_stamp_q[cmt_idx] < adm_stamp_q[k])
            rcl_allow_q[k] <= rcl_allow_q[k] + 1;
          if (rcl_issue && k != int'(iss_idx) && adm_stamp_q[iss_idx] < adm_stamp_q[k])
            rcl_used_q[k] <= rcl_used_q[k] + 1;
        end
      end
    end
  end

  // The wake-up goes to the oldest waiter that can issue
  logic rcl_wake_young;
  longint unsigned rcl_wake_stamp;
  always_comb begin
    rcl_wake_young = 1'b0;
    rcl_wake_stamp = 0;
    for (int p = 0; p < DEPTH; p++) if (rcl_wake[p]) rcl_wake_stamp = adm_stamp_q[hnq_id_q[p]];
    for (int q = 0; q < DEPTH; q++)
      if ((|rcl_wake) && rcl_wait[q] && !rcl_wake[q] && adm_stamp_q[hnq_id_q[q]] < rcl_wake_stamp)
        rcl_wake_young = 1'b1;
  end
  a_rcl_wake_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) !rcl_wake_young)
  else $error("hnq: recall room given to a waiter admitted after another that can issue");

  a_rcl_room_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !rcl_overused)
  else $error("hnq: more older waiters issued for room ahead of a waiter than its bound allows");

endmodule

bind dsy_hnq dsy_hnq_sva #(
    .DEPTH(HNQ_DEPTH),
    .NUM_SRCS(NUM_SRCS),
    .MAX_PARTS(MAX_PARTS),
    .OP_W(OP_W),
    .LINE_W(LINE_W),
    .OP_LINE_LO(OP_LINE_LO),
    .HNQ_W(HNQ_W),
    .CNT_W(HNQ_CNT_W),
    .CLS_W(CLS_W),
    .PART_W(PART_W),
    .QUOTA_W(QUOTA_W),
    .SET_COPIES(NUM_WAYS + 1),
    .SET_W(SET_W)
) u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .adm_valid(adm_valid),
    .adm_op(adm_op),
    .hnq_new_id(hnq_new_id),
    .cfg_hnq_quota(cfg_hnq_quota),
    .hnq_occ(hnq_occ),
    .hnq_free(hnq_free),
    .iss_rsv(iss_rsv),
    .aux_valid(aux_valid),
    .aux_op(aux_op),
    .aux_ready(aux_ready),
    .mnt_valid(mnt_valid),
    .mnt_op(mnt_op),
    .mnt_ready(mnt_ready),
    .iss_valid(iss_valid),
    .iss_cls(iss_cls),
    .iss_idx(iss_idx),
    .iss_op(iss_op),
    .iss_set(iss_set),
    .cmt_valid(cmt_valid),
    .cmt_cls(cmt_cls),
    .cmt_idx(cmt_idx),
    .cmt_done(cmt_done),
    .cmt_reason(cmt_reason),
    .iss_rcl_wake(iss_rcl_wake),
    .rcl_wait(pos_wait_rcl),
    .rcl_wake(hnq_rcl_wake_oh),
    .hnq_vld_q(hnq_vld_q),
    .hnq_pred_vld_q(hnq_pred_vld_q),
    .hnq_id_used_q(u_count.hnq_id_used_q),
    .hnq_count_q(u_count.hnq_count_q),
    .hnq_pool_cnt_q(u_count.hnq_pool_cnt_q),
    .hnq_pool_q(hnq_pool_q),
    .hnq_pool_part_q(u_count.hnq_pool_part_q),
    .hnq_part_q(hnq_part_q),
    .hnq_st_q(hnq_st_q),
    .hnq_reason_q(hnq_reason_q),
    .pos_ready(pos_ready),
    .pos_issued(pos_issued),
    .hnq_line_q(hnq_line_q),
    .hnq_id_q(hnq_id_q),
    .rcl_waiting(|pos_wait_rcl),
    .rcl_room_q(hnq_rcl_room_q),
    .rcl_wake_busy(u_wake_rcl.wk_go_q || (|u_wake_rcl.wk_out_q)),
    .woken_res(pos_woken_ms | pos_woken_wb | pos_woken_rcl),
    .woken_way(pos_woken_way),
    .way_given_back(hnq_leave_oh),
    .way_give(hnq_lose_way_oh),
    .way_lose(pos_woken_way & ~pos_ready)
);
