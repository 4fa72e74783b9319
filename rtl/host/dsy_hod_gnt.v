// Grant channel: line buffers filled by the whole-line reads of granting commits, and one
// queue of grants and evict acknowledgements in commit order. A request issues only with a
// buffer reserved, so the host stalling this channel holds back only its own requests.
module dsy_hod_gnt (
    clk,
    rst_n,
    iss_rsv,
    cmt_valid,
    cmt_cls,
    cmt_src,
    rsp_credit,
    free_slot,
    gnt_push,
    gnt_exclusive,
    gnt_line,
    gnt_txn,
    eack_push,
    eack_line,
    eack_txn,
    eack_room,
    vd_valid,
    vd_idx,
    vd_sector,
    vd_data,
    vd_poison,
    gnt_valid,
    gnt_ready,
    gnt_op,
    gnt_addr,
    gnt_txn_out,
    gnt_data,
    gnt_poison,
    gnt_last
);

  parameter CAPACITY_KIB = 1024;
  parameter NUM_WAYS = 16;
  parameter NUM_PORTS = 8;
  parameter NUM_MSHRS = 128;

  `include "dsy_params.vh"
  `include "dsy_defs.vh"

  localparam EACK_MAX = 4;
  localparam MSG_DEPTH = GNT_SLOTS + EACK_MAX;
  localparam MSG_W = HGNT_OP_W + LINE_W + HTXN_W + GNT_SLOT_W;
  localparam RSV_W = GNT_SLOT_W + 2;
  localparam EACK_W = 3;

  input clk;
  input rst_n;

  // Grant buffer reservations, as for response space
  input iss_rsv;
  input cmt_valid;
  input [CLS_W-1:0] cmt_cls;
  input [SRC_W-1:0] cmt_src;
  output [RSP_CREDIT_W-1:0] rsp_credit;
  output [GNT_SLOT_W-1:0] free_slot;

  // Commit requests
  input gnt_push;
  input gnt_exclusive;
  input [LINE_W-1:0] gnt_line;
  input [HTXN_W-1:0] gnt_txn;
  input eack_push;
  input [LINE_W-1:0] eack_line;
  input [HTXN_W-1:0] eack_txn;
  output eack_room;

  // Line data from the data array
  input vd_valid;
  input [VIC_ID_W-1:0] vd_idx;
  input [1:0] vd_sector;
  input [SECTOR_W-1:0] vd_data;
  input [4-1:0] vd_poison;

  // Grant channel
  output gnt_valid;
  input gnt_ready;
  output [HGNT_OP_W-1:0] gnt_op;
  output [ADDR_W-1:0] gnt_addr;
  output [HTXN_W-1:0] gnt_txn_out;
  output [MEM_DATA_W-1:0] gnt_data;
  output [POISON_W-1:0] gnt_poison;
  output gnt_last;

  integer i;

  // Line buffers
  reg [GNT_SLOTS-1:0] gnt_busy_q;
  reg [4*GNT_SLOTS-1:0] gnt_have_q;
  reg [4*SECTOR_W-1:0] gnt_line_q[0:GNT_SLOTS-1];
  reg [4*4-1:0] gnt_poison_q[0:GNT_SLOTS-1];
  reg [RSV_W-1:0] gnt_rsv_q;
  reg [RSP_CREDIT_W-1:0] gnt_credit_q;
  reg [EACK_W-1:0] gnt_eack_q;
  reg gnt_beat_q;

  reg [GNT_SLOT_W-1:0] gnt_free;

  always @(*) begin
    gnt_free = {GNT_SLOT_W{1'b0}};
    for (i = GNT_SLOTS - 1; i >= 0; i = i - 1) begin
      if (!gnt_busy_q[i]) begin
        gnt_free = i[GNT_SLOT_W-1:0];
      end
    end
  end

  assign free_slot = gnt_free;

  // Message queue in commit order
  wire gnt_msg_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  // Space follows from the reservations and the evict acknowledgement count
  wire gnt_msg_full;
  wire [$clog2(MSG_DEPTH+1)-1:0] gnt_msg_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MSG_W-1:0] gnt_msg_head;
  wire gnt_msg_pop;
  wire [MSG_W-1:0] gnt_msg_in = gnt_push ?
      {(gnt_exclusive ? HGNT_EXCLUSIVE : HGNT_SHARED), gnt_line, gnt_txn, gnt_free} :
      {HGNT_EVICT_ACK, eack_line, eack_txn, {GNT_SLOT_W{1'b0}}};

  dsy_fifo #(
      .DEPTH(MSG_DEPTH),
      .WIDTH(MSG_W)
  ) u_msg (
      .clk(clk),
      .rst_n(rst_n),
      .push(gnt_push | eack_push),
      .push_data(gnt_msg_in),
      .pop(gnt_msg_pop),
      .pop_data(gnt_msg_head),
      .empty(gnt_msg_empty),
      .full(gnt_msg_full),
      .count(gnt_msg_count)
  );

  wire [GNT_SLOT_W-1:0] gnt_head_slot = gnt_msg_head[GNT_SLOT_W-1:0];
  wire [HTXN_W-1:0] gnt_head_txn = gnt_msg_head[GNT_SLOT_W+:HTXN_W];
  wire [LINE_W-1:0] gnt_head_line = gnt_msg_head[GNT_SLOT_W+HTXN_W+:LINE_W];
  wire [HGNT_OP_W-1:0] gnt_head_op = gnt_msg_head[GNT_SLOT_W+HTXN_W+LINE_W+:HGNT_OP_W];
  wire gnt_head_eack = gnt_head_op == HGNT_EVICT_ACK;
  wire gnt_head_full = &gnt_have_q[4*gnt_head_slot+:4];

  assign gnt_valid = ~gnt_msg_empty & (gnt_head_eack | gnt_head_full);
  assign gnt_op = gnt_valid ? gnt_head_op : {HGNT_OP_W{1'b0}};
  assign gnt_addr = gnt_valid ? {gnt_head_line, 7'd0} : {ADDR_W{1'b0}};
  assign gnt_txn_out = gnt_valid ? gnt_head_txn : {HTXN_W{1'b0}};
  assign gnt_last = gnt_valid & (gnt_head_eack | gnt_beat_q);
  assign gnt_data = (gnt_valid & ~gnt_head_eack) ?
      gnt_line_q[gnt_head_slot][gnt_beat_q*MEM_DATA_W+:MEM_DATA_W] : {MEM_DATA_W{1'b0}};
  assign gnt_poison = (gnt_valid & ~gnt_head_eack) ?
      gnt_poison_q[gnt_head_slot][gnt_beat_q*POISON_W+:POISON_W] : {POISON_W{1'b0}};

  wire gnt_fire = gnt_valid & gnt_ready;
  assign gnt_msg_pop = gnt_fire & gnt_last;
  wire gnt_slot_done = gnt_msg_pop & ~gnt_head_eack;
  wire gnt_eack_done = gnt_msg_pop & gnt_head_eack;

  // Reservations: taken at issue, given back by every commit-stage answer
  wire gnt_rsv_back = cmt_valid & (cmt_cls == CLS_QUEUE) & (cmt_src == SRC_HREQ[SRC_W-1:0]);
  wire [RSV_W-1:0] gnt_rsv_d = gnt_rsv_q + {{(RSV_W - 1) {1'b0}}, iss_rsv} -
      {{(RSV_W - 1) {1'b0}}, gnt_rsv_back};
  wire [GNT_SLOTS-1:0] gnt_one = {{(GNT_SLOTS - 1) {1'b0}}, 1'b1};
  wire [GNT_SLOTS-1:0] gnt_busy_d = (gnt_busy_q | (gnt_push ? (gnt_one << gnt_free) : {GNT_SLOTS{1'b0}})) &
      ~(gnt_slot_done ? (gnt_one << gnt_head_slot) : {GNT_SLOTS{1'b0}});
  reg [RSV_W-1:0] gnt_busy_cnt_d;

  always @(*) begin
    gnt_busy_cnt_d = {RSV_W{1'b0}};
    for (i = 0; i < GNT_SLOTS; i = i + 1) begin
      gnt_busy_cnt_d = gnt_busy_cnt_d + {{(RSV_W - 1) {1'b0}}, gnt_busy_d[i]};
    end
  end

  wire [RSV_W-1:0] gnt_credit_d = GNT_SLOTS[RSV_W-1:0] - gnt_busy_cnt_d - gnt_rsv_d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gnt_busy_q <= {GNT_SLOTS{1'b0}};
      gnt_have_q <= {4 * GNT_SLOTS{1'b0}};
      gnt_rsv_q <= {RSV_W{1'b0}};
      gnt_credit_q <= GNT_SLOTS[RSP_CREDIT_W-1:0];
      gnt_eack_q <= {EACK_W{1'b0}};
      gnt_beat_q <= 1'b0;
    end else begin
      gnt_busy_q <= gnt_busy_d;
      gnt_rsv_q <= gnt_rsv_d;
      gnt_credit_q <= {{(RSP_CREDIT_W - RSV_W) {1'b0}}, gnt_credit_d};
      gnt_eack_q <= gnt_eack_q + {{(EACK_W - 1) {1'b0}}, eack_push} -
          {{(EACK_W - 1) {1'b0}}, gnt_eack_done};
      if (gnt_fire & ~gnt_head_eack) begin
        gnt_beat_q <= ~gnt_beat_q;
      end
      for (i = 0; i < GNT_SLOTS; i = i + 1) begin
        if (gnt_push && (gnt_free == i[GNT_SLOT_W-1:0])) begin
          gnt_have_q[4*i+:4] <= 4'd0;
        end else if (vd_valid && vd_idx[VIC_ID_W-1] && (vd_idx[GNT_SLOT_W-1:0] == i[GNT_SLOT_W-1:0])) begin
          gnt_have_q[{i[GNT_SLOT_W-1:0], vd_sector}] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (vd_valid && vd_idx[VIC_ID_W-1]) begin
      gnt_line_q[vd_idx[GNT_SLOT_W-1:0]][vd_sector*SECTOR_W+:SECTOR_W] <= vd_data;
      gnt_poison_q[vd_idx[GNT_SLOT_W-1:0]][vd_sector*4+:4] <= vd_poison;
    end
  end

  assign rsp_credit = gnt_credit_q;
  assign eack_room  = gnt_eack_q < EACK_MAX[EACK_W-1:0];

endmodule
