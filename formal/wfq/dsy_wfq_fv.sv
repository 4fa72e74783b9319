// Proof harness of the fair scheduler: grant shape, spread and bounded wait
module dsy_wfq_fv #(
    parameter int N = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [N-1:0] req,
    input logic [N*2-1:0] cost,
    input logic [N*8-1:0] weight,
    input logic take
);

`include "dsy_defs.vh"
`include "dsy_wfq_recip.vh"

  localparam int VT_W = 19;
  localparam int SPREAD = 1 << 17;
  localparam int MIN_INC = 257;
  localparam int WAIT_BOUND = 511;

  logic [N-1:0] gnt;

  dsy_wfq #(
      .N(N),
      .COST_W(2)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .req(req),
      .cost(cost),
      .weight(weight),
      .gnt(gnt),
      .take(take)
  );

  // Reset once at the start, then inputs are free
  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;
  always_comb if (init) assume (!rst_n);
  always_comb if (!init) assume (rst_n);


  // Grant shape
  always_comb begin
    if (rst_n) begin
      assert ((gnt & (gnt - 1'b1)) == '0);
      assert ((gnt & ~req) == '0);
      if (req != '0) assert (gnt != '0);
    end
  end

  // Shared lookup
  always_comb begin
    if (rst_n) begin
      assert (u_dut.wfq_lut_weight_q != 0);
      assert ({u_dut.wfq_lut_quot_q, u_dut.wfq_lut_rem_q} == wfq_recip(u_dut.wfq_lut_weight_q));
    end
  end

  // Charge registers stay within the table
  for (genvar gp = 0; gp < N; gp++) begin : g_part
    always_comb begin
      if (rst_n) begin
        assert (u_dut.g_part[gp].weight_q != 0);
        assert ({u_dut.g_part[gp].quot_q, u_dut.g_part[gp].rem_q} == wfq_recip(u_dut.g_part[gp].weight_q));
        assert (u_dut.g_part[gp].res_q < u_dut.g_part[gp].weight_q);
        assert (u_dut.g_part[gp].res1_q < u_dut.g_part[gp].weight_q);
        assert (u_dut.g_part[gp].res2_q < u_dut.g_part[gp].weight_q);
        assert (u_dut.g_part[gp].inc1_q >= MIN_INC && u_dut.g_part[gp].inc1_q <= SPREAD / 2);
        assert (u_dut.g_part[gp].inc2_q >= 2 * MIN_INC && u_dut.g_part[gp].inc2_q <= SPREAD);
      end
    end
  end

  // Every pair: spread, and grants to j while i waits
  for (genvar gi = 0; gi < N; gi++) begin : g_wait
    for (genvar gj = 0; gj < N; gj++) begin : g_other
      if (gi != gj) begin : g_pair
        logic [9:0] wait_cnt;
        logic signed [VT_W-1:0] diff;
        logic signed [21:0] diff_ext;
        assign diff = $signed(u_dut.wfq_vt[gj*VT_W+:VT_W] - u_dut.wfq_vt[gi*VT_W+:VT_W]);
        assign diff_ext = 22'(diff);

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) wait_cnt <= '0;
          else if (!req[gi] || gnt[gi]) wait_cnt <= '0;
          else if (gnt[gj] && take) wait_cnt <= wait_cnt + 1'b1;
        end

        always_comb begin
          if (rst_n) begin
            assert (diff_ext <= SPREAD && diff_ext >= -SPREAD);
            // While i waits, j has gained at least one smallest charge per grant
            assert (diff_ext >= $signed(22'(MIN_INC) * $signed({12'd0, wait_cnt})) - SPREAD);
            assert (wait_cnt <= WAIT_BOUND);
          end
        end
      end
    end
  end

endmodule
