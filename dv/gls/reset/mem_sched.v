// Memory-port scheduler from X through reset with the memory channels idle
`timescale 1ns / 1ps
module tb_reset_mem_sched;

  localparam RESET_CYCLES = 4;
  localparam RUN_CYCLES = 200;

  `include "reset_check.vh"
  `include "tile_ports.vh"

  task hold_idle;
    begin
      cfg_mem_weight = {8{8'd1}};
    end
  endtask

  // Control: every valid and ready on both sides, the error flags and the statistics
  // strobes. Data: IDs, addresses, burst fields, data, strobes and the beat partitions.
  task check_control;
    begin
      `RESET_KNOWN(rd_ready, "rd_ready")
      `RESET_KNOWN(mr_valid, "mr_valid")
      `RESET_KNOWN(mr_err, "mr_err")
      `RESET_KNOWN(wr_ready, "wr_ready")
      `RESET_KNOWN(wd_rd_valid, "wd_rd_valid")
      `RESET_KNOWN(wd_done_valid, "wd_done_valid")
      `RESET_KNOWN(b_valid, "b_valid")
      `RESET_KNOWN(b_err, "b_err")
      `RESET_KNOWN(m_awvalid, "m_awvalid")
      `RESET_KNOWN(m_wvalid, "m_wvalid")
      `RESET_KNOWN(m_bready, "m_bready")
      `RESET_KNOWN(m_arvalid, "m_arvalid")
      `RESET_KNOWN(m_rready, "m_rready")
      `RESET_KNOWN(st_rbeat_valid, "st_rbeat_valid")
      `RESET_KNOWN(st_wbeat_valid, "st_wbeat_valid")
    end
  endtask

endmodule
