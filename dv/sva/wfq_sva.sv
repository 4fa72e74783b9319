// Checker bound into every dsy_wfq instance
module dsy_wfq_sva #(
    parameter int N = 8,
    parameter int COST_W = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [N-1:0] req,
    input logic [N*COST_W-1:0] cost,
    input logic [N-1:0] gnt,
    input logic take,
    input logic [N*19-1:0] vt
);

  // The checks start once reset has been seen low at a clock edge, because the state
  // before the first reset is random
  logic armed = 1'b0;
  always @(posedge clk) if (!rst_n) armed <= 1'b1;

  localparam int VT_W = 19;
  localparam int SPREAD = 1 << 17;

  // A requester that waits sees at most this many used grants go to any one other
  // requester, because each of them adds at least 2^16 / 255 rounded down (257) to its
  // virtual time and it starts at most 2^17 behind.
  localparam int WAIT_BOUND = 511;

  function automatic logic signed [VT_W-1:0] vt_diff(int a, int b);
    return $signed(vt[a*VT_W+:VT_W] - vt[b*VT_W+:VT_W]);
  endfunction

  // Grant shape
  assert property (@(posedge clk) disable iff (!rst_n || !armed) $onehot0(gnt))
  else $error("wfq: more than one grant");
  assert property (@(posedge clk) disable iff (!rst_n || !armed) (gnt & ~req) == '0)
  else $error("wfq: grant without request");
  assert property (@(posedge clk) disable iff (!rst_n || !armed) (req != '0) |-> (gnt != '0))
  else $error("wfq: requests but no grant");

  // Shared lookup and charge registers hold the quotient and remainder of 2^16 by the
  // weight, computed here by division, and the residues and increments stay in range
  localparam int MIN_INC = 257;

  wire [7:0] lut_weight = dsy_wfq.wfq_lut_weight_q;
  wire [16:0] lut_quot = dsy_wfq.wfq_lut_quot_q;
  wire [7:0] lut_rem = dsy_wfq.wfq_lut_rem_q;
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      lut_weight != 0 && int'(lut_quot) == 65536 / int'(lut_weight) &&
      int'(lut_rem) == 65536 % int'(lut_weight))
  else $error("wfq: lookup of weight %0d holds %0d rest %0d", lut_weight, lut_quot, lut_rem);

  for (genvar gp = 0; gp < N; gp++) begin : g_charge
    wire [7:0] weight = dsy_wfq.g_part[gp].weight_q;
    wire [16:0] quot = dsy_wfq.g_part[gp].quot_q;
    wire [7:0] rem = dsy_wfq.g_part[gp].rem_q;
    wire [7:0] res = dsy_wfq.g_part[gp].res_q;
    wire [7:0] res1 = dsy_wfq.g_part[gp].res1_q;
    wire [7:0] res2 = dsy_wfq.g_part[gp].res2_q;
    wire [17:0] inc1 = dsy_wfq.g_part[gp].inc1_q;
    wire [17:0] inc2 = dsy_wfq.g_part[gp].inc2_q;

    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        weight != 0 && int'(quot) == 65536 / int'(weight) && int'(rem) == 65536 % int'(weight))
    else $error("wfq: charge of %0d holds %0d rest %0d for weight %0d", gp, quot, rem, weight);
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        res < weight && res1 < weight && res2 < weight)
    else $error("wfq: residue of %0d not below its weight", gp);
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        int'(inc1) >= MIN_INC && int'(inc1) <= SPREAD / 2 && int'(inc2) >= 2 * MIN_INC &&
        int'(inc2) <= SPREAD)
    else $error("wfq: increments of %0d out of range", gp);
  end

  // Costs in range
  for (genvar gp = 0; gp < N; gp++) begin : g_cost
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        req[gp] |-> (cost[gp*COST_W+:COST_W] inside {1, 2}))
    else $error("wfq: cost of requester %0d is not 1 or 2", gp);
  end

  // Spread and wait bound for every ordered pair
  for (genvar gi = 0; gi < N; gi++) begin : g_wait
    for (genvar gj = 0; gj < N; gj++) begin : g_other
      if (gi != gj) begin : g_pair
        logic [9:0] wait_cnt;

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) wait_cnt <= '0;
          else if (!req[gi] || gnt[gi]) wait_cnt <= '0;
          else if (gnt[gj] && take) wait_cnt <= wait_cnt + 1'b1;
        end

        assert property (@(posedge clk) disable iff (!rst_n || !armed)
            vt_diff(gi, gj) <= SPREAD && vt_diff(gi, gj) >= -SPREAD)
        else $error("wfq: virtual times of %0d and %0d too far apart", gi, gj);

        // While gi waits, gj gains at least one smallest charge per used grant
        assert property (@(posedge clk) disable iff (!rst_n || !armed)
            int'(vt_diff(gj, gi)) >= MIN_INC * int'(wait_cnt) - SPREAD)
        else $error("wfq: requester %0d gained too little while %0d waited", gj, gi);

        assert property (@(posedge clk) disable iff (!rst_n || !armed) wait_cnt <= WAIT_BOUND)
        else $error("wfq: requester %0d waited past %0d grants to %0d", gi, WAIT_BOUND, gj);
      end
    end
  end

endmodule

bind dsy_wfq dsy_wfq_sva #(
    .N(N),
    .COST_W(COST_W)
) u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .req(req),
    .cost(cost),
    .gnt(gnt),
    .take(take),
    .vt(wfq_vt)
);
