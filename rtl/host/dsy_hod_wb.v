// Write-back channel: a buffer of whole messages that never waits for a request, issued
// one operation at a time as the completion class. A data message issues as two full-half
// writes, and the poison bits of the half ride above the tag in the compare field. When
// the commit stage sends one back, we wait here for the event it names.
module dsy_hod_wb (
    clk,
    rst_n,
    init_done,
    wb_valid,
    wb_ready,
    wb_op,
    wb_addr,
    wb_txn,
    wb_data,
    wb_poison,
    wb_last,
    eack_room,
    cpl_valid,
    cpl_op,
    cpl_ready,
    cmt_valid,
    cmt_cls,
    cmt_src,
    cmt_done,
    cmt_reason,
    cmt_mshr,
    ev_ms_free_valid,
    ev_ms_free_idx,
    ev_wb_done_valid,
    ev_wb_done_line,
    ms_part_avail,
    wb_host_avail,
    wb_host_next,
    rcl_done_valid,
    rcl_done_line
);

  parameter CAPACITY_KIB = 1024;
  parameter NUM_WAYS = 16;
  parameter NUM_PORTS = 8;
  parameter NUM_MSHRS = 128;

  `include "dsy_params.vh"
  `include "dsy_defs.vh"

  localparam CNT_W = HWB_SLOT_W + 1;

  input clk;
  input rst_n;
  input init_done;

  // Write-back channel
  input wb_valid;
  output wb_ready;
  input [HWB_OP_W-1:0] wb_op;
  // Byte offset within the line is ignored
  /* verilator lint_off UNUSEDSIGNAL */
  input [ADDR_W-1:0] wb_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input [HTXN_W-1:0] wb_txn;
  input [MEM_DATA_W-1:0] wb_data;
  input [POISON_W-1:0] wb_poison;
  input wb_last;

  // Room for the evict acknowledgement of the operation about to issue
  input eack_room;

  // Completion class
  output cpl_valid;
  output [OP_W-1:0] cpl_op;
  input cpl_ready;

  // Commit feedback and events
  input cmt_valid;
  input [CLS_W-1:0] cmt_cls;
  input [SRC_W-1:0] cmt_src;
  input cmt_done;
  input [WAIT_W-1:0] cmt_reason;
  input [MSHR_W-1:0] cmt_mshr;
  input ev_ms_free_valid;
  input [MSHR_W-1:0] ev_ms_free_idx;
  input ev_wb_done_valid;
  input [LINE_W-1:0] ev_wb_done_line;
  // Completions are charged to partition 0, and a half of an absent line also needs a
  // host slot of the write-back buffer
  /* verilator lint_off UNUSEDSIGNAL */
  input [MAX_PARTS-1:0] ms_part_avail;
  /* verilator lint_on UNUSEDSIGNAL */
  input wb_host_avail;
  // The same room one cycle ahead, for the half that holds the reservation
  input wb_host_next;

  // Recall answer committed
  output rcl_done_valid;
  output [LINE_W-1:0] rcl_done_line;

  // Message buffer
  reg [HWB_OP_W-1:0] hwb_op_q[0:HWB_SLOTS-1];
  reg [LINE_W-1:0] hwb_line_q[0:HWB_SLOTS-1];
  reg [HTXN_W-1:0] hwb_txn_q[0:HWB_SLOTS-1];
  reg [2*MEM_DATA_W-1:0] hwb_data_q[0:HWB_SLOTS-1];
  reg [2*POISON_W-1:0] hwb_poison_q[0:HWB_SLOTS-1];
  reg [HWB_SLOT_W-1:0] hwb_wr_q;
  reg [HWB_SLOT_W-1:0] hwb_rd_q;
  reg [CNT_W-1:0] hwb_count_q;
  reg hwb_mid_q;

  // Issue state of the head message
  reg hwb_half_q;
  reg hwb_busy_q;
  reg hwb_wait_q;
  reg [WAIT_W-1:0] hwb_reason_q;
  reg [MSHR_W-1:0] hwb_mshr_q;

  // Accept a whole message into one entry, the second beat into the entry already taken
  assign wb_ready = init_done & (hwb_mid_q | (hwb_count_q < HWB_SLOTS[CNT_W-1:0]));
  wire hwb_take = wb_valid & wb_ready;
  wire hwb_msg_end = hwb_take & wb_last;

  wire [HWB_OP_W-1:0] hwb_head_op = hwb_op_q[hwb_rd_q];
  wire [LINE_W-1:0] hwb_head_line = hwb_line_q[hwb_rd_q];
  wire hwb_head_data = (hwb_head_op == HWB_DIRTY_EVICT) | (hwb_head_op == HWB_RECALL_ACK_DATA);
  wire hwb_head_evict = (hwb_head_op == HWB_CLEAN_EVICT) | (hwb_head_op == HWB_DIRTY_EVICT);
  wire hwb_head_last = ~hwb_head_data | hwb_half_q;

  // Feedback of our own operation
  wire hwb_cmt = cmt_valid & (cmt_cls == CLS_AUX) & (cmt_src == SRC_HCPL);
  wire hwb_step = hwb_cmt & cmt_done;
  wire hwb_pop = hwb_step & hwb_head_last;

  assign rcl_done_valid = hwb_pop &
      ((hwb_head_op == HWB_RECALL_ACK) | (hwb_head_op == HWB_RECALL_ACK_DATA));
  assign rcl_done_line = hwb_head_line;

  // Events that end a wait, also in the cycle of the send-back
  reg hwb_event;
  wire [WAIT_W-1:0] hwb_reason_now = hwb_wait_q ? hwb_reason_q : cmt_reason;
  wire [MSHR_W-1:0] hwb_mshr_now = hwb_wait_q ? hwb_mshr_q : cmt_mshr;

  always @(*) begin
    case (hwb_reason_now)
      WAIT_MSHR: hwb_event = ev_ms_free_valid & (ev_ms_free_idx == hwb_mshr_now);
      WAIT_WB: hwb_event = ev_wb_done_valid & (ev_wb_done_line == hwb_head_line);
      WAIT_MSHR_RES: hwb_event = ms_part_avail[0];
      WAIT_WBB_RES: hwb_event = wb_host_avail | wb_host_next;
      default: hwb_event = 1'b1;
    endcase
  end

  wire hwb_park = hwb_cmt & ~cmt_done & ~hwb_event;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hwb_wr_q <= {HWB_SLOT_W{1'b0}};
      hwb_rd_q <= {HWB_SLOT_W{1'b0}};
      hwb_count_q <= {CNT_W{1'b0}};
      hwb_mid_q <= 1'b0;
      hwb_half_q <= 1'b0;
      hwb_busy_q <= 1'b0;
      hwb_wait_q <= 1'b0;
      hwb_reason_q <= WAIT_NONE;
    end else begin
      hwb_mid_q <= hwb_take & ~wb_last | (hwb_mid_q & ~hwb_msg_end);
      if (hwb_msg_end) begin
        hwb_wr_q <= hwb_wr_q + 1'b1;
      end
      if (hwb_pop) begin
        hwb_rd_q <= hwb_rd_q + 1'b1;
      end
      hwb_count_q <= hwb_count_q + {{(CNT_W - 1) {1'b0}}, hwb_msg_end} -
          {{(CNT_W - 1) {1'b0}}, hwb_pop};

      if (hwb_step) begin
        hwb_half_q <= ~hwb_head_last;
      end
      if (cpl_valid & cpl_ready) begin
        hwb_busy_q <= 1'b1;
      end else if (hwb_cmt) begin
        hwb_busy_q <= 1'b0;
      end
      if (hwb_park) begin
        hwb_wait_q   <= 1'b1;
        hwb_reason_q <= cmt_reason;
      end else if (hwb_wait_q & hwb_event) begin
        hwb_wait_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (hwb_park) begin
      hwb_mshr_q <= cmt_mshr;
    end
  end

  // Message storage, written beat by beat
  always @(posedge clk) begin
    if (hwb_take & ~hwb_mid_q) begin
      hwb_op_q[hwb_wr_q] <= wb_op;
      hwb_line_q[hwb_wr_q] <= wb_addr[ADDR_W-1:7];
      hwb_txn_q[hwb_wr_q] <= wb_txn;
      hwb_data_q[hwb_wr_q][MEM_DATA_W-1:0] <= wb_data;
      hwb_poison_q[hwb_wr_q][POISON_W-1:0] <= wb_poison;
    end
    if (hwb_take & hwb_mid_q) begin
      hwb_data_q[hwb_wr_q][2*MEM_DATA_W-1:MEM_DATA_W] <= wb_data;
      hwb_poison_q[hwb_wr_q][2*POISON_W-1:POISON_W]   <= wb_poison;
    end
  end

  // Head operation
  reg [OP_W-1:0] hwb_op_d;

  always @(*) begin
    hwb_op_d = {OP_W{1'b0}};
    hwb_op_d[OP_CODE_LO+:OPC_W] = OPC_COMPL;
    hwb_op_d[OP_SRC_LO+:SRC_W] = SRC_HCPL;
    hwb_op_d[OP_LINE_LO+:LINE_W] = hwb_head_line;
    hwb_op_d[OP_HALF] = hwb_half_q;
    hwb_op_d[OP_MASK_LO+:64] = {64{hwb_head_data}};
    hwb_op_d[OP_DATA_LO+:OP_DATA_W] = hwb_head_data ?
        hwb_data_q[hwb_rd_q][hwb_half_q*MEM_DATA_W+:MEM_DATA_W] : {OP_DATA_W{1'b0}};
    hwb_op_d[OP_AOP_LO+:HWB_OP_W] = hwb_head_op;
    hwb_op_d[OP_CMP_LO+:HTXN_W] = hwb_txn_q[hwb_rd_q];
    hwb_op_d[OP_HPOISON_LO+:POISON_W] = hwb_head_data ?
        hwb_poison_q[hwb_rd_q][hwb_half_q*POISON_W+:POISON_W] : {POISON_W{1'b0}};
  end

  // A half parked for a write-back entry is offered in the cycle before its room shows. The
  // in-flight table then blocks the queue entries of its line from the cycle of the room, so at
  // most one queue operation of the line, picked before the room, goes ahead of the half, and
  // the half still records within its reservation bound.
  wire hwb_room_now = hwb_wait_q & (hwb_reason_q == WAIT_WBB_RES) & hwb_event;

  assign cpl_valid = (hwb_count_q != {CNT_W{1'b0}}) & ~hwb_busy_q & (~hwb_wait_q | hwb_room_now) &
      ~(hwb_head_evict & hwb_head_last & ~eack_room);
  assign cpl_op = hwb_op_d;

endmodule
