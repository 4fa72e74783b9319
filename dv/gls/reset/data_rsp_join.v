// Response join from X through reset with no bank or MSHR response
`timescale 1ns / 1ps
module tb_reset_data_rsp_join;

  localparam RESET_CYCLES = 4;
  localparam RUN_CYCLES = 200;

  `include "reset_check.vh"
  `include "tile_ports.vh"

  task hold_idle;
    begin
    end
  endtask

  // Control: the free-slot flag and the response valid. Data: the allocated slot number
  // and the response fields.
  task check_control;
    begin
      `RESET_KNOWN(slot_free, "slot_free")
      `RESET_KNOWN(da_rsp_valid, "da_rsp_valid")
    end
  endtask

endmodule
