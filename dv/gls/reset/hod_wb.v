// Host write-back channel from X through reset with no host write-back
`timescale 1ns / 1ps
module tb_reset_hod_wb;

  localparam RESET_CYCLES = 4;
  localparam RUN_CYCLES = 200;

  `include "reset_check.vh"
  `include "tile_ports.vh"

  task hold_idle;
    begin
    end
  endtask

  // Control: write-back ready, the completion valid and the recall-done valid. Data: the
  // completion operation and the recalled line.
  task check_control;
    begin
      `RESET_KNOWN(wb_ready, "wb_ready")
      `RESET_KNOWN(cpl_valid, "cpl_valid")
      `RESET_KNOWN(rcl_done_valid, "rcl_done_valid")
    end
  endtask

endmodule
