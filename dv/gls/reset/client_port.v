// One client port from X through reset with no request offered
`timescale 1ns / 1ps
module tb_reset_client_port;

  localparam RESET_CYCLES = 4;
  localparam RUN_CYCLES = 200;

  `include "reset_check.vh"
  `include "tile_ports.vh"

  task hold_idle;
    begin
      cfg_part_en = 8'h01;
    end
  endtask

  // Control: request ready, response valid, the hold and check strobes, the response
  // credit and the error flag. Data: the response fields, the held partition, the checked
  // operation and the error address.
  task check_control;
    begin
      `RESET_KNOWN(req_ready, "req_ready")
      `RESET_KNOWN(rsp_valid, "rsp_valid")
      `RESET_KNOWN(hold, "hold")
      `RESET_KNOWN(chk_valid, "chk_valid")
      `RESET_KNOWN(rsp_credit, "rsp_credit")
      `RESET_KNOWN(err_valid, "err_valid")
    end
  endtask

endmodule
