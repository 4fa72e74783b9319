// Host request channel from X through reset with no host request
`timescale 1ns / 1ps
module tb_reset_hod_req;

  localparam RESET_CYCLES = 4;
  localparam RUN_CYCLES = 200;

  `include "reset_check.vh"
  `include "tile_ports.vh"

  task hold_idle;
    begin
    end
  endtask

  // Control: request ready and the hold and check strobes. Data: the held partition and
  // the checked operation.
  task check_control;
    begin
      `RESET_KNOWN(req_ready, "req_ready")
      `RESET_KNOWN(hold, "hold")
      `RESET_KNOWN(chk_valid, "chk_valid")
    end
  endtask

endmodule
