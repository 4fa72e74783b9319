// Miss-operation table from X through reset with no operation offered
`timescale 1ns / 1ps
module tb_reset_data_mop;

  localparam RESET_CYCLES = 4;
  localparam RUN_CYCLES = 200;

  `include "reset_check.vh"
  `include "tile_ports.vh"

  task hold_idle;
    begin
    end
  endtask

  // Control: operation ready, every bank's candidate valid and block flag, and the fill
  // response valid. Data: the candidate and response fields.
  task check_control;
    begin
      `RESET_KNOWN(mop_ready, "mop_ready")
      `RESET_KNOWN(cand_valid, "cand_valid")
      `RESET_KNOWN(block, "block")
      `RESET_KNOWN(mrs_valid, "mrs_valid")
    end
  endtask

endmodule
