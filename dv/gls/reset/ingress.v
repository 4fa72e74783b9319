// Ingress arbiter from X through reset with no source requesting
`timescale 1ns / 1ps
module tb_reset_ingress;

  localparam RESET_CYCLES = 4;
  localparam RUN_CYCLES = 200;

  `include "reset_check.vh"
  `include "tile_ports.vh"

  task hold_idle;
    begin
      cfg_ing_weight = {8{8'd1}};
      cfg_hnq_quota = {8{8'd16}};
    end
  endtask

  // Control: the per-source load and admit strobes and the admission valid. Data: the
  // admitted operation.
  task check_control;
    begin
      `RESET_KNOWN(load_ok, "load_ok")
      `RESET_KNOWN(chk_admit, "chk_admit")
      `RESET_KNOWN(adm_valid, "adm_valid")
    end
  endtask

endmodule
