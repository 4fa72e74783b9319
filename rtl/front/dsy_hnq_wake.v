// Level-sensitive wake-up of the ordering-queue entries that wait for one resource
module dsy_hnq_wake (
    clk,
    rst_n,
    wait_vec,
    part_oh,
    pos_id,
    avail,
    cm_queue,
    cm_idx,
    drop_part,
    wake_oh
);

  parameter CAPACITY_KIB = 1024;
  parameter NUM_WAYS = 16;
  parameter NUM_PORTS = 8;
  parameter NUM_MSHRS = 128;

  `include "dsy_params.vh"
  `include "dsy_defs.vh"

  parameter HNQ_DEPTH = HNQ_ENTRIES;

  // One resource shared by every partition: one woken waiter in total
  parameter SHARED = 0;

  localparam DEPTH = HNQ_DEPTH;
  localparam ID_W = HNQ_W;

  // Clock and reset
  input clk;
  input rst_n;

  // Waiting entries by position
  input [DEPTH-1:0] wait_vec;
  input [MAX_PARTS*DEPTH-1:0] part_oh;
  input [DEPTH*ID_W-1:0] pos_id;
  input [MAX_PARTS-1:0] avail;

  // Commit feedback as the queue applies it
  input cm_queue;
  input [HNQ_W-1:0] cm_idx;

  // Partitions whose woken waiter went back to waiting without issuing
  input [MAX_PARTS-1:0] drop_part;

  // Waiter woken this cycle
  output [DEPTH-1:0] wake_oh;

  genvar gp;

  reg [MAX_PARTS-1:0] wk_out_q;
  reg [ID_W-1:0] wk_out_id_q[0:MAX_PARTS-1];
  reg wk_go_q;
  reg [PART_W-1:0] wk_part_q;

  // Partitions with waiters
  wire [MAX_PARTS-1:0] wk_has;
  generate
    for (gp = 0; gp < MAX_PARTS; gp = gp + 1) begin : g_has
      assign wk_has[gp] = |(wait_vec & part_oh[gp*DEPTH+:DEPTH]);
    end
  endgenerate

  // Oldest waiter of the partition chosen last cycle, lowest position first. A shared
  // resource goes to the oldest waiter of any partition.
  wire [DEPTH-1:0] wk_scope = (SHARED != 0) ? {DEPTH{1'b1}} : part_oh[wk_part_q*DEPTH+:DEPTH];
  wire [DEPTH-1:0] wk_vec = wait_vec & wk_scope & {DEPTH{wk_go_q && avail[wk_part_q]}};
  reg  [DEPTH-1:0] wk_before;
  always @(*) begin : before_or
    integer step;
    wk_before = wk_vec;
    for (step = 1; step < DEPTH; step = step * 2) begin
      wk_before = wk_before | (wk_before << step);
    end
  end
  assign wake_oh = wk_vec & ~(wk_before << 1);

  reg [ID_W-1:0] wk_id;
  always @(*) begin : id_gather
    integer i;
    wk_id = {ID_W{1'b0}};
    for (i = 0; i < DEPTH; i = i + 1) begin
      wk_id = wk_id | ({ID_W{wake_oh[i]}} & pos_id[i*ID_W+:ID_W]);
    end
  end

  // Round robin over partitions with waiters, the resource available and no woken
  // waiter outstanding. The partition chosen last cycle is skipped, as its wake is in
  // progress.
  wire [MAX_PARTS-1:0] wk_last = wk_go_q ?
      ({{(MAX_PARTS - 1) {1'b0}}, 1'b1} << wk_part_q) : {MAX_PARTS{1'b0}};
  wire wk_busy = (SHARED != 0) && (wk_go_q || (|wk_out_q));
  wire [MAX_PARTS-1:0] wk_elig = wk_has & avail & ~wk_out_q & ~wk_last & {MAX_PARTS{!wk_busy}};
  wire [PART_W-1:0] wk_start = wk_part_q + 1'b1;

  reg wk_found;
  reg [PART_W-1:0] wk_choice;
  reg [PART_W-1:0] wk_scan;
  always @(*) begin : rr_scan
    integer n;
    wk_found  = 1'b0;
    wk_choice = {PART_W{1'b0}};
    for (n = 0; n < MAX_PARTS; n = n + 1) begin
      wk_scan = wk_start + n[PART_W-1:0];
      if (!wk_found && wk_elig[wk_scan]) begin
        wk_found  = 1'b1;
        wk_choice = wk_scan;
      end
    end
  end

  wire wk_woken = |wake_oh;

  always @(posedge clk or negedge rst_n) begin : out_seq
    integer i;
    if (!rst_n) begin
      wk_go_q   <= 1'b0;
      wk_part_q <= {PART_W{1'b0}};
      wk_out_q  <= {MAX_PARTS{1'b0}};
      for (i = 0; i < MAX_PARTS; i = i + 1) begin
        wk_out_id_q[i] <= {ID_W{1'b0}};
      end
    end else begin
      wk_go_q <= wk_found;
      if (wk_found) begin
        wk_part_q <= wk_choice;
      end

      // The woken waiter stays outstanding until it commits, is sent back or loses its
      // chance to issue
      for (i = 0; i < MAX_PARTS; i = i + 1) begin
        if (wk_woken && (wk_part_q == i[PART_W-1:0])) begin
          wk_out_q[i] <= 1'b1;
          wk_out_id_q[i] <= wk_id;
        end else if (cm_queue && (wk_out_id_q[i] == cm_idx)) begin
          wk_out_q[i] <= 1'b0;
        end else if ((SHARED != 0) ? (|drop_part) : drop_part[i]) begin
          wk_out_q[i] <= 1'b0;
        end
      end
    end
  end

endmodule
