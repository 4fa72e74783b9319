// Checker bound into dsy_l2_slice: read data back-pressure on the memory port
module dsy_mem_r_sva #(
    parameter int R_WAIT = 128
) (
    input logic clk,
    input logic rst_n,
    input logic m_rvalid,
    input logic m_rready
);

  int unsigned wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wait_q <= 0;
    else if (m_rvalid && !m_rready) wait_q <= wait_q + 1;
    else wait_q <= 0;
  end

  // Reach, printed at the end of a test that saw R held back
  int unsigned longest = 0;
  longint unsigned beats = 0;

  always @(posedge clk)
    if (rst_n) begin
      if (wait_q > longest) longest <= wait_q;
      if (m_rvalid && m_rready) beats <= beats + 1;
    end

  final begin
    if (longest != 0) $display("mem_r: %0d read beats, longest wait for RREADY %0d cycles", beats, longest);
  end

  // A beat that memory offers is taken within R_WAIT cycles, whatever the answers behind it
  assert property (@(posedge clk) disable iff (!rst_n) wait_q < R_WAIT)
  else $error("mem_r: read beat offered and not taken for %0d cycles", R_WAIT);

endmodule

bind dsy_l2_slice dsy_mem_r_sva u_mem_r_sva (
    .clk(clk),
    .rst_n(rst_sync_n),
    .m_rvalid(m_rvalid),
    .m_rready(m_rready)
);
