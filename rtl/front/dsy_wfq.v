// Weighted fair scheduler. Each requester has a 19-bit virtual time, and the eligible
// requester with the smallest one is granted (lowest index on a tie). A used grant of
// cost c adds c x 2^16 / w, with the remainder carried in a residue so the charge is
// exact, and requesters that are not eligible are pulled up to the granted virtual time.
// Both charges and their residues are prepared a cycle ahead, so the loop is compare,
// grant and select. One shared table gives the quotient and remainder of 2^16 / w.
module dsy_wfq (
    clk,
    rst_n,
    req,
    cost,
    weight,
    gnt,
    take
);

  parameter N = 8;
  parameter COST_W = 2;

  `include "dsy_defs.vh"
  `include "dsy_wfq_recip.vh"

  localparam VT_W = 19;
  localparam INC_W = 18;
  localparam QUOT_W = 17;
  localparam REM_W = WEIGHT_W;
  localparam SUM_W = REM_W + 2;
  localparam STEP_W = 2 * (INC_W + REM_W);
  localparam IDX_W = (N > 1) ? $clog2(N) : 1;
  localparam LAST = N - 1;
  localparam [IDX_W-1:0] LAST_IDX = LAST[IDX_W-1:0];

  // Clock and reset
  input clk;
  input rst_n;

  // Requests and grant
  input [N-1:0] req;
  input [N*COST_W-1:0] cost;
  input [N*WEIGHT_W-1:0] weight;
  output [N-1:0] gnt;
  input take;

  // Charge of one grant from a residue: {inc2, res2, inc1, res1}
  function [STEP_W-1:0] wfq_step;
    input [REM_W-1:0] residue;
    input [QUOT_W-1:0] quot;
    input [REM_W-1:0] rem;
    input [REM_W-1:0] wgt;
    reg [SUM_W-1:0] sum1;
    reg [SUM_W-1:0] sum2;
    reg [SUM_W-1:0] wgt_x1;
    reg [SUM_W-1:0] wgt_x2;
    reg carry1;
    reg ge1;
    reg ge2;
    reg [REM_W-1:0] res1;
    reg [REM_W-1:0] res2;
    begin
      wgt_x1 = {2'b00, wgt};
      wgt_x2 = {1'b0, wgt, 1'b0};

      sum1 = {2'b00, residue} + {2'b00, rem};
      carry1 = (sum1 >= wgt_x1);
      res1 = carry1 ? sum1[REM_W-1:0] - wgt : sum1[REM_W-1:0];

      sum2 = {2'b00, residue} + {1'b0, rem, 1'b0};
      ge2 = (sum2 >= wgt_x2);
      ge1 = (sum2 >= wgt_x1);
      res2 = ge2 ? sum2[REM_W-1:0] - wgt_x2[REM_W-1:0] : (ge1 ? sum2[REM_W-1:0] - wgt : sum2[REM_W-1:0]);

      wfq_step = {
        {quot, 1'b0} + {{(INC_W - 2) {1'b0}}, ge2, ge1 & ~ge2},
        res2,
        {1'b0, quot} + {{(INC_W - 1) {1'b0}}, carry1},
        res1
      };
    end
  endfunction

  wire [N*VT_W-1:0] wfq_vt;
  wire [N*N-1:0] wfq_before;
  wire [N-1:0] wfq_raise;
  reg [VT_W-1:0] wfq_vt_min;

  // Pairwise order by signed difference
  genvar gi;
  genvar gj;
  generate
    for (gi = 0; gi < N; gi = gi + 1) begin : g_row
      for (gj = 0; gj < N; gj = gj + 1) begin : g_col
        if (gi == gj) begin : g_self
          assign wfq_before[gi*N+gj] = 1'b1;
        end else if (gi < gj) begin : g_upper
          // vt_i + ~vt_j is vt_i - vt_j - 1, negative exactly when vt_i <= vt_j
          wire [VT_W-1:0] diff = wfq_vt[gi*VT_W+:VT_W] + ~wfq_vt[gj*VT_W+:VT_W];
          assign wfq_before[gi*N+gj] = diff[VT_W-1];
        end else begin : g_lower
          assign wfq_before[gi*N+gj] = ~wfq_before[gj*N+gi];
        end
      end

      // Grant and catch-up
      assign gnt[gi] = req[gi] & (&(~req | wfq_before[gi*N+:N]));
      assign wfq_raise[gi] = ~req[gi] & (|(gnt & wfq_before[gi*N+:N]));
    end
  endgenerate

  // Reciprocal lookup, one requester per cycle. The table is large next to the rest of
  // a requester's logic, so we share one and let a new weight take up to N cycles to
  // reach its requester.
  reg [IDX_W-1:0] wfq_scan_q;
  reg wfq_lut_valid_q;
  reg [IDX_W-1:0] wfq_lut_idx_q;
  reg [REM_W-1:0] wfq_lut_weight_q;
  reg [QUOT_W-1:0] wfq_lut_quot_q;
  reg [REM_W-1:0] wfq_lut_rem_q;

  wire [WEIGHT_W-1:0] wfq_scan_weight = weight[wfq_scan_q*WEIGHT_W+:WEIGHT_W];
  wire [QUOT_W+REM_W-1:0] wfq_scan_recip = wfq_recip(wfq_scan_weight);
  wire [REM_W-1:0] wfq_scan_eff = (wfq_scan_weight == {WEIGHT_W{1'b0}}) ? {{(REM_W - 1) {1'b0}}, 1'b1} : wfq_scan_weight;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wfq_scan_q <= {IDX_W{1'b0}};
      wfq_lut_valid_q <= 1'b0;
      wfq_lut_idx_q <= {IDX_W{1'b0}};
      wfq_lut_weight_q <= {{(REM_W - 1) {1'b0}}, 1'b1};
      wfq_lut_quot_q <= {1'b1, {(QUOT_W - 1) {1'b0}}};
      wfq_lut_rem_q <= {REM_W{1'b0}};
    end else begin
      wfq_scan_q <= (wfq_scan_q == LAST_IDX) ? {IDX_W{1'b0}} : wfq_scan_q + 1'b1;
      wfq_lut_valid_q <= 1'b1;
      wfq_lut_idx_q <= wfq_scan_q;
      wfq_lut_weight_q <= wfq_scan_eff;
      wfq_lut_quot_q <= wfq_scan_recip[REM_W+:QUOT_W];
      wfq_lut_rem_q <= wfq_scan_recip[0+:REM_W];
    end
  end

  // Granted virtual time
  integer k;
  always @(*) begin
    wfq_vt_min = {VT_W{1'b0}};
    for (k = 0; k < N; k = k + 1) begin
      wfq_vt_min = wfq_vt_min | ({VT_W{gnt[k]}} & wfq_vt[k*VT_W+:VT_W]);
    end
  end

  // Per-requester accounting
  genvar gp;
  generate
    for (gp = 0; gp < N; gp = gp + 1) begin : g_part
      reg [VT_W-1:0] vt_q;
      reg [REM_W-1:0] res_q;
      reg [REM_W-1:0] res1_q;
      reg [REM_W-1:0] res2_q;
      reg [INC_W-1:0] inc1_q;
      reg [INC_W-1:0] inc2_q;
      reg [REM_W-1:0] weight_q;
      reg [QUOT_W-1:0] quot_q;
      reg [REM_W-1:0] rem_q;

      // Weight in force, replaced when the lookup reaches this requester
      wire update = wfq_lut_valid_q & (wfq_lut_idx_q == gp[IDX_W-1:0]);
      wire weight_change = update & (wfq_lut_weight_q != weight_q);
      wire [REM_W-1:0] weight_use = update ? wfq_lut_weight_q : weight_q;
      wire [QUOT_W-1:0] quot = update ? wfq_lut_quot_q : quot_q;
      wire [REM_W-1:0] rem = update ? wfq_lut_rem_q : rem_q;
      wire cost_two = (cost[gp*COST_W+:COST_W] > {{(COST_W - 1) {1'b0}}, 1'b1});
      wire charge = gnt[gp] & take;

      // Both charges, in parallel with the compare
      wire [VT_W-1:0] vt_cost1 = vt_q + {{(VT_W - INC_W) {1'b0}}, inc1_q};
      wire [VT_W-1:0] vt_cost2 = vt_q + {{(VT_W - INC_W) {1'b0}}, inc2_q};

      // Next charges from every residue the next cycle can hold
      wire [REM_W-1:0] keep_base = weight_change ? {REM_W{1'b0}} : res_q;
      wire [REM_W-1:0] one_base = weight_change ? {REM_W{1'b0}} : res1_q;
      wire [REM_W-1:0] two_base = weight_change ? {REM_W{1'b0}} : res2_q;
      wire [STEP_W-1:0] keep_step = wfq_step(keep_base, quot, rem, weight_use);
      wire [STEP_W-1:0] one_step = wfq_step(one_base, quot, rem, weight_use);
      wire [STEP_W-1:0] two_step = wfq_step(two_base, quot, rem, weight_use);
      wire [STEP_W-1:0] next_step = charge ? (cost_two ? two_step : one_step) : keep_step;

      wire [VT_W-1:0] vt_d = charge ? (cost_two ? vt_cost2 : vt_cost1) : (wfq_raise[gp] ? wfq_vt_min : vt_q);
      wire [REM_W-1:0] res_d = charge ? (cost_two ? two_base : one_base) : keep_base;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          vt_q <= {VT_W{1'b0}};
          res_q <= {REM_W{1'b0}};
          res1_q <= {REM_W{1'b0}};
          res2_q <= {REM_W{1'b0}};
          inc1_q <= {{(INC_W - QUOT_W) {1'b0}}, 1'b1, {(QUOT_W - 1) {1'b0}}};
          inc2_q <= {1'b1, {(INC_W - 1) {1'b0}}};
          weight_q <= {{(REM_W - 1) {1'b0}}, 1'b1};
          quot_q <= {1'b1, {(QUOT_W - 1) {1'b0}}};
          rem_q <= {REM_W{1'b0}};
        end else begin
          vt_q <= vt_d;
          res_q <= res_d;
          res1_q <= next_step[0+:REM_W];
          inc1_q <= next_step[REM_W+:INC_W];
          res2_q <= next_step[INC_W+REM_W+:REM_W];
          inc2_q <= next_step[INC_W+2*REM_W+:INC_W];
          weight_q <= weight_use;
          quot_q <= quot;
          rem_q <= rem;
        end
      end

      assign wfq_vt[gp*VT_W+:VT_W] = vt_q;
    end
  endgenerate

endmodule
