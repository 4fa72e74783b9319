// Tag pipeline (8 or 16 ways) from X through reset and its tag clearing, with no issue
`timescale 1ns / 1ps
module tb_reset_tag_pipe;

  localparam RESET_CYCLES = 4;
  localparam RUN_CYCLES = 1000;

  `include "reset_check.vh"
  `include "tile_ports.vh"

  task hold_idle;
    begin
      cfg_way_mask = ~0;
    end
  endtask

  // Control: init done and every valid, push, hold and strobe toward the other units, and
  // the error flags. Data: the fields that go with them.
  task check_control;
    begin
      `RESET_KNOWN(init_done, "init_done")
      `RESET_KNOWN(cmt_valid, "cmt_valid")
      `RESET_KNOWN(ev_hseq_valid, "ev_hseq_valid")
      `RESET_KNOWN(rp_valid, "rp_valid")
      `RESET_KNOWN(cm_rsp_valid, "cm_rsp_valid")
      `RESET_KNOWN(lk_valid, "lk_valid")
      `RESET_KNOWN(dir_lk_valid, "dir_lk_valid")
      `RESET_KNOWN(dw_valid, "dw_valid")
      `RESET_KNOWN(rcl_push, "rcl_push")
      `RESET_KNOWN(gnt_push, "gnt_push")
      `RESET_KNOWN(eack_push, "eack_push")
      `RESET_KNOWN(ev_rcl_done_valid, "ev_rcl_done_valid")
      `RESET_KNOWN(derr_valid, "derr_valid")
      `RESET_KNOWN(ma_valid, "ma_valid")
      `RESET_KNOWN(ma_rd_valid, "ma_rd_valid")
      `RESET_KNOWN(rv_host_hold, "rv_host_hold")
      `RESET_KNOWN(rv_mnt_hold, "rv_mnt_hold")
      `RESET_KNOWN(wa_valid, "wa_valid")
      `RESET_KNOWN(dop_valid, "dop_valid")
      `RESET_KNOWN(dop_vic_valid, "dop_vic_valid")
      `RESET_KNOWN(st_slot_valid, "st_slot_valid")
      `RESET_KNOWN(st_hit, "st_hit")
      `RESET_KNOWN(st_miss, "st_miss")
      `RESET_KNOWN(err_valid, "err_valid")
    end
  endtask

endmodule
