// MSHR fetch unit from X through reset with no fetch queued
`timescale 1ns / 1ps
module tb_reset_mshr_fetch;

  localparam RESET_CYCLES = 4;
  localparam RUN_CYCLES = 200;

  `include "reset_check.vh"
  `include "tile_ports.vh"

  task hold_idle;
    begin
    end
  endtask

  // Control: the read valid. Data: the read ID, line, half and partition.
  task check_control;
    begin
      `RESET_KNOWN(rd_valid, "rd_valid")
    end
  endtask

endmodule
