// ECC event of one data bank, registered from the correct stage. A scrub reports only the
// uncorrectable words it finds, because the read that queued it counted the corrected ones.
module dsy_data_bank_event (
    clk,
    rst_n,
    op_valid_s2,
    op_scrub_s2,
    op_line_s2,
    single_s2,
    uncorr_s2,
    syndrome_s2,
    ev_valid,
    ev_uncorr,
    ev_addr,
    ev_syn
);

  parameter CAPACITY_KIB = 1024;
  parameter NUM_WAYS = 16;
  parameter NUM_PORTS = 8;
  parameter NUM_MSHRS = 128;
  parameter BANK = 0;

  `include "dsy_params.vh"
  `include "dsy_defs.vh"

  // Clock and reset
  input clk;
  input rst_n;

  // Correct stage
  input op_valid_s2;
  input op_scrub_s2;
  input [LINE_W-1:0] op_line_s2;
  input [4-1:0] single_s2;
  input [4-1:0] uncorr_s2;
  input [32-1:0] syndrome_s2;

  // Event
  output reg ev_valid;
  output reg ev_uncorr;
  output reg [ADDR_W-1:0] ev_addr;
  output reg [ERR_SYN_W-1:0] ev_syn;

  integer w;

  // The first uncorrectable word, or else the first corrected one
  wire [4-1:0] ev_single;
  reg ev_found;
  reg ev_found_uncorr;
  reg [1:0] ev_word;

  assign ev_single = op_scrub_s2 ? 4'd0 : single_s2;

  always @(*) begin
    ev_found = 1'b0;
    ev_found_uncorr = 1'b0;
    ev_word = 2'd0;
    for (w = 3; w >= 0; w = w - 1) begin
      if (ev_single[w] && !ev_found_uncorr) begin
        ev_found = 1'b1;
        ev_word  = w[1:0];
      end
    end
    for (w = 3; w >= 0; w = w - 1) begin
      if (uncorr_s2[w]) begin
        ev_found = 1'b1;
        ev_found_uncorr = 1'b1;
        ev_word = w[1:0];
      end
    end
  end

  wire ev_new;

  assign ev_new = op_valid_s2 && ev_found;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_valid <= 1'b0;
    end else begin
      ev_valid <= ev_new;
    end
  end

  always @(posedge clk) begin
    if (ev_new) begin
      ev_uncorr <= ev_found_uncorr;
      ev_addr <= {op_line_s2, BANK[2], BANK[1], ev_word, 3'b000};
      ev_syn <= syndrome_s2[8*ev_word+:8];
    end
  end

endmodule
