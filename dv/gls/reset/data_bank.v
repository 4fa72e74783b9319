// Data bank from X through reset with no operation offered
`timescale 1ns / 1ps
module tb_reset_data_bank;

  localparam RESET_CYCLES = 4;
  localparam RUN_CYCLES = 200;

  `include "reset_check.vh"
  `include "tile_ports.vh"

  task hold_idle;
    begin
    end
  endtask

  // Control: bank ready, the operation take strobe, the response and operation write
  // valids, the victim flag and the error event valid. Data: every payload beside them,
  // including the event's uncorrectable flag, which is read only with the event valid.
  task check_control;
    begin
      `RESET_KNOWN(bank_ready, "bank_ready")
      `RESET_KNOWN(mop_take, "mop_take")
      `RESET_KNOWN(rsp_wr_valid, "rsp_wr_valid")
      `RESET_KNOWN(mop_wr_valid, "mop_wr_valid")
      `RESET_KNOWN(vic_avail, "vic_avail")
      `RESET_KNOWN(ev_valid, "ev_valid")
    end
  endtask

endmodule
