// Host directory from X through reset and its clearing walk, with no lookup
`timescale 1ns / 1ps
module tb_reset_hod_dir;

  localparam RESET_CYCLES = 4;
  localparam RUN_CYCLES = 3000;

  `include "reset_check.vh"
  `include "tile_ports.vh"

  task hold_idle;
    begin
    end
  endtask

  // Control: the end of the clearing walk. Data: the entry views, which are read from the
  // directory RAMs and mean something only beside a lookup. The walk covers every set,
  // so the run is long enough for it to finish.
  task check_control;
    begin
      `RESET_KNOWN(walk_done, "walk_done")
    end
  endtask

endmodule
