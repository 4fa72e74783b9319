// AXI port (copy engine or host I/O) from X through reset with the AXI channels idle
`timescale 1ns / 1ps
module tb_reset_axi_port;

  localparam RESET_CYCLES = 4;
  localparam RUN_CYCLES = 200;

  `include "reset_check.vh"
  `include "tile_ports.vh"

  task hold_idle;
    begin
      cfg_part_en = 8'h01;
    end
  endtask

  // Control: every AXI valid and ready, the hold and check strobes, the response credit
  // and the error flag. Data: IDs, responses, read data, the held partition, the checked
  // operation and the error address.
  task check_control;
    begin
      `RESET_KNOWN(s_awready, "s_awready")
      `RESET_KNOWN(s_wready, "s_wready")
      `RESET_KNOWN(s_bvalid, "s_bvalid")
      `RESET_KNOWN(s_arready, "s_arready")
      `RESET_KNOWN(s_rvalid, "s_rvalid")
      `RESET_KNOWN(hold, "hold")
      `RESET_KNOWN(chk_valid, "chk_valid")
      `RESET_KNOWN(rsp_credit, "rsp_credit")
      `RESET_KNOWN(err_valid, "err_valid")
    end
  endtask

endmodule
