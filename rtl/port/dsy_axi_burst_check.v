// Supported AXI burst: INCR, full-width beats, 32-byte aligned start, inside 4 KiB, live partition
module dsy_axi_burst_check (
    addr,
    len,
    size,
    burst,
    part,
    part_live,
    ok
);

  parameter CAPACITY_KIB = 1024;
  parameter NUM_WAYS = 16;
  parameter NUM_PORTS = 8;
  parameter NUM_MSHRS = 128;
  // Part of the shared parameter set, unused here
  /* verilator lint_off UNUSEDPARAM */
  parameter NUM_PARTS = 8;
  /* verilator lint_on UNUSEDPARAM */

  `include "dsy_params.vh"
  `include "dsy_defs.vh"

  localparam BEAT_SIZE = 3'd5;

  input [12-1:0] addr;
  input [8-1:0] len;
  input [3-1:0] size;
  input [2-1:0] burst;
  input [PART_W-1:0] part;
  input [MAX_PARTS-1:0] part_live;
  output ok;

  // The last beat must stay in the 4 KiB page of the first
  wire [8:0] last_beat = {2'b00, addr[11:5]} + {1'b0, len};

  assign ok = (burst == AXI_BURST_INCR) && (size == BEAT_SIZE) && (addr[4:0] == 5'd0) &&
      (last_beat <= 9'd127) && part_live[part];

endmodule
