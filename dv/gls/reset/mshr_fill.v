// MSHR fill unit from X through reset with no memory response
`timescale 1ns / 1ps
module tb_reset_mshr_fill;

  localparam RESET_CYCLES = 4;
  localparam RUN_CYCLES = 200;

  `include "reset_check.vh"
  `include "tile_ports.vh"

  task hold_idle;
    begin
    end
  endtask

  // Control: both readies and the load, locate, operation and error valids. Data: entry
  // numbers and the operation fields.
  task check_control;
    begin
      `RESET_KNOWN(mr_ready, "mr_ready")
      `RESET_KNOWN(rw_ready, "rw_ready")
      `RESET_KNOWN(ld_valid, "ld_valid")
      `RESET_KNOWN(loc_valid, "loc_valid")
      `RESET_KNOWN(mop_valid, "mop_valid")
      `RESET_KNOWN(err_valid, "err_valid")
    end
  endtask

endmodule
