// Reset synchronizer: asynchronous assertion, synchronous release
module dsy_reset_sync (
    clk,
    rst_n,
    rst_sync_n
);

  parameter STAGES = 2;

  input clk;
  input rst_n;
  output rst_sync_n;

  // The last stage drives asynchronous resets by design
  /* verilator lint_off SYNCASYNCNET */
  reg [STAGES-1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_q <= {STAGES{1'b0}};
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_sync_n = sync_q[STAGES-1];

endmodule
