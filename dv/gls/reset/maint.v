// Maintenance engine from X through reset with no command written
`timescale 1ns / 1ps
module tb_reset_maint;

  localparam RESET_CYCLES = 4;
  localparam RUN_CYCLES = 200;

  `include "reset_check.vh"
  `include "tile_ports.vh"

  task hold_idle;
    begin
      cfg_way_mask = ~0;
    end
  endtask

  // Control: the operation and set-hold valids, the status register and the done and error
  // events. Data: the operation, the held set, the progress and the counts.
  task check_control;
    begin
      `RESET_KNOWN(mnt_valid, "mnt_valid")
      `RESET_KNOWN(mnt_hold_valid, "mnt_hold_valid")
      `RESET_KNOWN(mnt_status, "mnt_status")
      `RESET_KNOWN(ev_mnt_done, "ev_mnt_done")
      `RESET_KNOWN(ev_mnt_err, "ev_mnt_err")
    end
  endtask

endmodule
