// Register tile from X through reset with the APB bus idle
`timescale 1ns / 1ps
module tb_reset_regs;

  localparam RESET_CYCLES = 4;
  localparam RUN_CYCLES = 200;

  `include "reset_check.vh"
  `include "tile_ports.vh"

  task hold_idle;
    begin
    end
  endtask

  // Control: the APB handshake and error, the interrupt, the command strobes and every
  // configuration register. Data: read data and the command and way-mask payloads.
  task check_control;
    begin
      `RESET_KNOWN(apb_pready, "apb_pready")
      `RESET_KNOWN(apb_pslverr, "apb_pslverr")
      `RESET_KNOWN(irq, "irq")
      `RESET_KNOWN(mnt_cmd_wr, "mnt_cmd_wr")
      `RESET_KNOWN(mnt_ways_wr, "mnt_ways_wr")
      `RESET_KNOWN(cfg_part_en, "cfg_part_en")
      `RESET_KNOWN(cfg_way_mask, "cfg_way_mask")
      `RESET_KNOWN(cfg_hnq_quota, "cfg_hnq_quota")
      `RESET_KNOWN(cfg_ms_quota, "cfg_ms_quota")
      `RESET_KNOWN(cfg_wb_quota, "cfg_wb_quota")
      `RESET_KNOWN(cfg_ing_weight, "cfg_ing_weight")
      `RESET_KNOWN(cfg_mem_weight, "cfg_mem_weight")
      `RESET_KNOWN(cfg_mnt_interval, "cfg_mnt_interval")
      `RESET_KNOWN(cfg_mnt_base, "cfg_mnt_base")
      `RESET_KNOWN(cfg_mnt_lines, "cfg_mnt_lines")
    end
  endtask

endmodule
