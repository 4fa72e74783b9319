// Allocation set hold in the ordering queue, bound into dsy_hnq
module dsy_alloc_hold_sva #(
    parameter int DEPTH = 128,
    parameter int SET_W = 9,
    parameter int HNQ_W = 7,
    parameter int XT_W = 3
) (
    input logic clk,
    input logic rst_n,
    input logic ah_valid,
    input logic [SET_W-1:0] ah_set,
    input logic [DEPTH-1:0] ah_own,
    input logic [DEPTH-1:0] entry_valid,
    input logic [HNQ_W*DEPTH-1:0] entry_id,
    input logic [DEPTH-1:0] entry_lose,
    input logic adm_valid,
    input logic [HNQ_W-1:0] adm_id,
    input logic iss_valid,
    input logic [1:0] iss_cls,
    input logic [HNQ_W-1:0] iss_idx,
    input logic [SET_W-1:0] iss_set,
    input logic cmt_valid,
    input logic [1:0] cmt_cls,
    input logic [HNQ_W-1:0] cmt_idx,
    input logic cmt_done,
    input logic cmt_way_held
);

  localparam logic [1:0] CLS_QUEUE = 2'd0;
  localparam logic [1:0] CLS_AUX = 2'd1;
  localparam int IDS = 1 << HNQ_W;
  localparam int XIDS = 1 << XT_W;

  // Holder's identifier
  logic [HNQ_W-1:0] holder;
  always_comb begin
    holder = '0;
    for (int i = 0; i < DEPTH; i++) if (ah_own[i]) holder |= entry_id[i*HNQ_W+:HNQ_W];
  end

  // Operations between issue and commit, queue entries by identifier and completion and
  // maintenance operations by slot, with their sets. Each records whether another
  // operation of its set was in flight when it issued, and the holder whether a
  // completion of its set was.
  logic [IDS-1:0] live_q;
  logic [SET_W-1:0] set_q[IDS];
  logic [IDS-1:0] crowded_q;
  logic [IDS-1:0] cpl_ahead_q;
  logic [XIDS-1:0] live_x;
  logic [XIDS-1:0] cpl_x;
  logic [SET_W-1:0] set_x[XIDS];
  logic others_live;
  logic cpl_live;

  always_comb begin
    others_live = 1'b0;
    cpl_live = 1'b0;
    for (int i = 0; i < IDS; i++)
      if (live_q[i] && set_q[i] == iss_set && !(iss_cls == CLS_QUEUE && i == int'(iss_idx)))
        others_live = 1'b1;
    for (int i = 0; i < XIDS; i++) begin
      if (live_x[i] && set_x[i] == iss_set && !(iss_cls != CLS_QUEUE && i == int'(iss_idx))) begin
        if (cpl_x[i]) cpl_live = 1'b1;
        else others_live = 1'b1;
      end
    end
  end

  logic ah_valid_q;
  logic [HNQ_W-1:0] holder_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ah_valid_q <= 1'b0;
      holder_q <= '0;
    end else begin
      ah_valid_q <= ah_valid;
      holder_q <= holder;
    end
  end
  wire holder_issue = iss_valid && iss_cls == CLS_QUEUE && ah_valid_q && iss_idx == holder_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
      live_x <= '0;
      cpl_x <= '0;
      crowded_q <= '0;
      cpl_ahead_q <= '0;
    end else begin
      if (cmt_valid && cmt_cls == CLS_QUEUE) live_q[cmt_idx] <= 1'b0;
      if (cmt_valid && cmt_cls != CLS_QUEUE) live_x[cmt_idx[XT_W-1:0]] <= 1'b0;
      if (iss_valid && iss_cls == CLS_QUEUE) begin
        live_q[iss_idx] <= 1'b1;
        set_q[iss_idx] <= iss_set;
        crowded_q[iss_idx] <= others_live || cpl_live;
        cpl_ahead_q[iss_idx] <= holder_issue && cpl_live;
      end
      if (iss_valid && iss_cls != CLS_QUEUE) begin
        live_x[iss_idx[XT_W-1:0]] <= 1'b1;
        cpl_x[iss_idx[XT_W-1:0]] <= iss_cls == CLS_AUX;
        set_x[iss_idx[XT_W-1:0]] <= iss_set;
      end
    end
  end

  // One holder, and the hold register agrees with it
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ah_own))
  else $error("allocation hold: two holders");
  assert property (@(posedge clk) disable iff (!rst_n) (|ah_own) == ah_valid)
  else $error("allocation hold: holder and hold register disagree");
  assert property (@(posedge clk) disable iff (!rst_n) ((ah_own & ~entry_valid) == '0))
  else $error("allocation hold: held by an empty entry");

  // Once the set has been held for two cycles, only the holder and completions of its
  // operations issue. A maintenance operation takes its issue slot a cycle before it issues.
  assert property (@(posedge clk) disable iff (!rst_n)
      iss_valid && iss_cls != CLS_AUX && $past(ah_valid, 2) && $past(ah_valid) && ah_valid &&
      $past(ah_set, 2) == $past(ah_set) && iss_set == $past(ah_set) |->
      iss_cls == CLS_QUEUE && iss_idx == $past(holder))
  else $error("allocation hold: another operation of held set %0h issued", $past(ah_set));

  // The holder issues with no other queue entry or maintenance step of its set in flight
  assert property (@(posedge clk) disable iff (!rst_n) holder_issue |-> !others_live)
  else $error("allocation hold: holder %0d issued with its set in flight", iss_idx);

  // Send-backs for held ways: two, one more for each record with another reason and each
  // loss of the ability to issue while asking or holding, and one more for each retry
  // under the hold with a completion of its set ahead of it. Losses are taken by position
  // and counted once per run of cycles.
  logic [IDS-1:0] lose_id;
  always_comb begin
    lose_id = '0;
    for (int i = 0; i < DEPTH; i++) if (entry_lose[i]) lose_id[entry_id[i*HNQ_W+:HNQ_W]] = 1'b1;
  end

  int unsigned held_cnt_q[IDS];
  int unsigned held_allow_q[IDS];
  logic [IDS-1:0] lose_q;
  wire held_record = cmt_valid && cmt_cls == CLS_QUEUE && !cmt_done && cmt_way_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lose_q <= '0;
      for (int i = 0; i < IDS; i++) begin
        held_cnt_q[i] <= 0;
        held_allow_q[i] <= 2;
      end
    end else begin
      lose_q <= lose_id;
      for (int i = 0; i < IDS; i++) begin
        if (adm_valid && i == int'(adm_id)) begin
          held_cnt_q[i] <= 0;
          held_allow_q[i] <= 2;
        end else if (cmt_valid && cmt_cls == CLS_QUEUE && i == int'(cmt_idx)) begin
          if (held_record) begin
            held_cnt_q[i] <= held_cnt_q[i] + 1;
            held_allow_q[i] <= held_allow_q[i] + (cpl_ahead_q[i] ? 1 : 0) +
                ((lose_id[i] && !lose_q[i]) ? 1 : 0);
          end else begin
            held_allow_q[i] <= held_allow_q[i] + 1 + ((lose_id[i] && !lose_q[i]) ? 1 : 0);
          end
        end else if (lose_id[i] && !lose_q[i]) begin
          held_allow_q[i] <= held_allow_q[i] + 1;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      held_record |-> held_cnt_q[cmt_idx] + 1 <= held_allow_q[cmt_idx] + (cpl_ahead_q[cmt_idx] ? 1 : 0))
  else $error("allocation hold: entry %0d sent back for held ways %0d times against %0d allowed",
              cmt_idx, held_cnt_q[cmt_idx] + 1, held_allow_q[cmt_idx]);

  // Own ways are held in flight only by an operation of the set in flight at the issue,
  // so the retry under the hold never meets them
  assert property (@(posedge clk) disable iff (!rst_n)
      cmt_valid && cmt_cls == CLS_QUEUE && cmt_way_held |-> !cmt_done && crowded_q[cmt_idx])
  else $error("allocation hold: entry %0d sent back for held ways with its set empty at issue",
              cmt_idx);

endmodule

bind dsy_hnq dsy_alloc_hold_sva #(
    .DEPTH(DEPTH),
    .SET_W(SET_W),
    .HNQ_W(HNQ_W),
    .XT_W(XT_W)
) u_alloc_hold_sva (
    .clk(clk),
    .rst_n(rst_n),
    .ah_valid(hnq_ah_valid_q),
    .ah_set(hnq_ah_set_q),
    .ah_own(hnq_ah_own_q),
    .entry_valid(hnq_vld_q),
    .entry_id(pos_id_flat),
    .entry_lose((hnq_ah_want_q | hnq_ah_own_q) & pos_st_ready & pos_lose),
    .adm_valid(adm_valid),
    .adm_id(hnq_new_id),
    .iss_valid(iss_valid),
    .iss_cls(iss_cls),
    .iss_idx(iss_idx),
    .iss_set(iss_op[OP_LINE_LO+:SET_W]),
    .cmt_valid(cmt_valid),
    .cmt_cls(cmt_cls),
    .cmt_idx(cmt_idx),
    .cmt_done(cmt_done),
    .cmt_way_held(cmt_way_held)
);
