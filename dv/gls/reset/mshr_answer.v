// MSHR answer unit from X through reset with no answer queued
`timescale 1ns / 1ps
module tb_reset_mshr_answer;

  localparam RESET_CYCLES = 4;
  localparam RUN_CYCLES = 200;

  `include "reset_check.vh"
  `include "tile_ports.vh"

  task hold_idle;
    begin
    end
  endtask

  // Control: the reservation space, the answer fire and defer strobes, the response valid
  // and the reservations. Data: the answer and response fields.
  task check_control;
    begin
      `RESET_KNOWN(rsv_space, "rsv_space")
      `RESET_KNOWN(ans_fire, "ans_fire")
      `RESET_KNOWN(ans_defer, "ans_defer")
      `RESET_KNOWN(ms_rsp_valid, "ms_rsp_valid")
      `RESET_KNOWN(ms_rsv, "ms_rsv")
    end
  endtask

endmodule
