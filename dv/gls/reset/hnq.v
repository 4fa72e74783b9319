// Ordering queue from X through reset with no admission
`timescale 1ns / 1ps
module tb_reset_hnq;

  localparam RESET_CYCLES = 4;
  localparam RUN_CYCLES = 300;

  `include "reset_check.vh"
  `include "tile_ports.vh"

  task hold_idle;
    begin
      cfg_ing_weight = {8{8'd1}};
      cfg_hnq_quota = {8{8'd16}};
      cfg_mnt_interval = 16;
      cfg_way_mask = ~0;
    end
  endtask

  // Control: the occupancy and free counts, the reservations, the auxiliary and
  // maintenance readies and the issue valid. Data: the issue fields, among them the retry,
  // fetch-error and wake flags that are read only with the issue valid.
  task check_control;
    begin
      `RESET_KNOWN(hnq_occ, "hnq_occ")
      `RESET_KNOWN(hnq_free, "hnq_free")
      `RESET_KNOWN(iss_rsv, "iss_rsv")
      `RESET_KNOWN(aux_ready, "aux_ready")
      `RESET_KNOWN(mnt_ready, "mnt_ready")
      `RESET_KNOWN(iss_valid, "iss_valid")
    end
  endtask

endmodule
