// Write-back buffer from X through reset with no victim offered
`timescale 1ns / 1ps
module tb_reset_wbb;

  localparam RESET_CYCLES = 4;
  localparam RUN_CYCLES = 200;

  `include "reset_check.vh"
  `include "tile_ports.vh"

  task hold_idle;
    begin
      cfg_wb_quota = {8{8'd16}};
    end
  endtask

  // Control: the lookup hit, the free-entry valid, every availability and reservation
  // flag, the write valid, the done event, the busy slots and the error flag. Data: entry
  // numbers, lines, data, strobes and the error address.
  task check_control;
    begin
      `RESET_KNOWN(lk_wb_hit, "lk_wb_hit")
      `RESET_KNOWN(wb_free_valid, "wb_free_valid")
      `RESET_KNOWN(wb_part_avail, "wb_part_avail")
      `RESET_KNOWN(wb_part_zero, "wb_part_zero")
      `RESET_KNOWN(wb_host_avail, "wb_host_avail")
      `RESET_KNOWN(wb_mnt_avail, "wb_mnt_avail")
      `RESET_KNOWN(wb_rsv_mnt, "wb_rsv_mnt")
      `RESET_KNOWN(wr_valid, "wr_valid")
      `RESET_KNOWN(ev_wb_done_valid, "ev_wb_done_valid")
      `RESET_KNOWN(slot_busy, "slot_busy")
      `RESET_KNOWN(err_valid, "err_valid")
    end
  endtask

endmodule
