// Host recall channel from X through reset with no recall pushed
`timescale 1ns / 1ps
module tb_reset_hod_rcl;

  localparam RESET_CYCLES = 4;
  localparam RUN_CYCLES = 200;

  `include "reset_check.vh"
  `include "tile_ports.vh"

  task hold_idle;
    begin
    end
  endtask

  // Control: the recall-pending lookups, the room flag and the recall valid. Data: the
  // recall opcode and address.
  task check_control;
    begin
      `RESET_KNOWN(line_rcl, "line_rcl")
      `RESET_KNOWN(line_rcl_shared, "line_rcl_shared")
      `RESET_KNOWN(room, "room")
      `RESET_KNOWN(rcl_valid, "rcl_valid")
    end
  endtask

endmodule
