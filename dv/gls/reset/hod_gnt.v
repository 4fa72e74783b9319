// Host grant channel from X through reset with no grant pushed
`timescale 1ns / 1ps
module tb_reset_hod_gnt;

  localparam RESET_CYCLES = 4;
  localparam RUN_CYCLES = 200;

  `include "reset_check.vh"
  `include "tile_ports.vh"

  task hold_idle;
    begin
    end
  endtask

  // Control: the response credit, the eviction-ack room and the grant valid. Data: the
  // free slot number and the grant fields.
  task check_control;
    begin
      `RESET_KNOWN(rsp_credit, "rsp_credit")
      `RESET_KNOWN(eack_room, "eack_room")
      `RESET_KNOWN(gnt_valid, "gnt_valid")
    end
  endtask

endmodule
