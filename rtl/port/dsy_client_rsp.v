// Client response path. Responses from the three internal buses go straight to
// the output register when the port is idle, and otherwise into one queue per
// bus. The output register takes one response at a time, reads its request's
// metadata by RID in the same cycle, and sends it as one or two beats. Queue
// space is what the response credit counts.
module dsy_client_rsp (
    clk,
    rst_n,
    meta_we,
    meta_rid,
    meta_cid,
    meta_tag,
    meta_opcode,
    meta_order,
    meta_size,
    meta_offset,
    meta_width,
    err_push,
    err_rid,
    err_space,
    rsv_iss,
    rsv_mshr,
    rel_cmt,
    rsp_credit,
    da_rsp_valid,
    da_rsp_src,
    da_rsp_rid,
    da_rsp_data,
    da_rsp_poison,
    ms_rsp_valid,
    ms_rsp_src,
    ms_rsp_rid,
    ms_rsp_data,
    ms_rsp_poison,
    ms_rsp_err,
    cm_rsp_valid,
    cm_rsp_src,
    cm_rsp_rid,
    cm_rsp_err,
    rsp_valid,
    rsp_ready,
    rsp_data,
    rsp_status,
    rsp_poison,
    rsp_last,
    rsp_opcode,
    rsp_cid,
    rsp_tag,
    rsp_order,
    rid_free_valid,
    rid_free
);

  parameter CAPACITY_KIB = 1024;
  parameter NUM_WAYS = 16;
  parameter NUM_PORTS = 8;
  parameter NUM_MSHRS = 128;
  // Part of the shared parameter set, unused here
  /* verilator lint_off UNUSEDPARAM */
  parameter NUM_PARTS = 8;
  /* verilator lint_on UNUSEDPARAM */
  parameter SRC_ID = 0;

  `include "dsy_params.vh"
  `include "dsy_defs.vh"

  // Response slots per bus queue, which is also the credit at reset
  localparam RSP_SLOTS = 16;
  localparam ERR_SLOTS = 2;
  localparam NUM_RIDS = 1 << RID_W;

  // Metadata record
  localparam META_CID_LO = 0;
  localparam META_TAG_LO = META_CID_LO + CID_W;
  localparam META_OPC_LO = META_TAG_LO + CTAG_W;
  localparam META_ORDER_LO = META_OPC_LO + REQ_OPC_W;
  localparam META_SIZE = META_ORDER_LO + ORDER_W;
  localparam META_OFS_LO = META_SIZE + 1;
  localparam META_WIDTH_LO = META_OFS_LO + 6;
  localparam META_W = META_WIDTH_LO + 2;

  // Atomic operand widths
  localparam WIDTH_2B = 2'd0;
  localparam WIDTH_4B = 2'd1;

  // Queue entries
  localparam ENTRY_W = 1 + RID_W + POISON_W + HALF_W;
  localparam CM_W = 1 + RID_W;

  // Heads in round-robin order
  localparam HEAD_DA = 2'd0;
  localparam HEAD_MS = 2'd1;
  localparam HEAD_CM = 2'd2;
  localparam HEAD_ERR = 2'd3;

  input clk;
  input rst_n;

  // Metadata written when a request is accepted
  input meta_we;
  input [RID_W-1:0] meta_rid;
  input [CID_W-1:0] meta_cid;
  input [CTAG_W-1:0] meta_tag;
  input [REQ_OPC_W-1:0] meta_opcode;
  input [ORDER_W-1:0] meta_order;
  input meta_size;
  input [5:0] meta_offset;
  input [1:0] meta_width;

  // Errors answered by the port
  input err_push;
  input [RID_W-1:0] err_rid;
  output err_space;

  // Response space
  input rsv_iss;
  input rsv_mshr;
  input rel_cmt;
  output [RSP_CREDIT_W-1:0] rsp_credit;

  // Internal responses
  input da_rsp_valid;
  input [SRC_W-1:0] da_rsp_src;
  input [RID_W-1:0] da_rsp_rid;
  input [HALF_W-1:0] da_rsp_data;
  input [POISON_W-1:0] da_rsp_poison;
  input ms_rsp_valid;
  input [SRC_W-1:0] ms_rsp_src;
  input [RID_W-1:0] ms_rsp_rid;
  input [HALF_W-1:0] ms_rsp_data;
  input [POISON_W-1:0] ms_rsp_poison;
  input ms_rsp_err;
  input cm_rsp_valid;
  input [SRC_W-1:0] cm_rsp_src;
  input [RID_W-1:0] cm_rsp_rid;
  input cm_rsp_err;

  // Client response channel
  output rsp_valid;
  input rsp_ready;
  output [BEAT_W-1:0] rsp_data;
  output [2-1:0] rsp_status;
  output [4-1:0] rsp_poison;
  output rsp_last;
  output [REQ_OPC_W-1:0] rsp_opcode;
  output [CID_W-1:0] rsp_cid;
  output [CTAG_W-1:0] rsp_tag;
  output [ORDER_W-1:0] rsp_order;

  // Identifier of a finished response
  output rid_free_valid;
  output [RID_W-1:0] rid_free;

  integer k;

  reg out_valid_q;
  reg out_beat_q;
  reg out_err_q;
  reg [RID_W-1:0] out_rid_q;
  reg [HALF_W-1:0] out_data_q;
  reg [POISON_W-1:0] out_poison_q;
  reg [1:0] rr_q;
  reg [RSP_CREDIT_W-1:0] credit_q;

  // Responses for this port
  wire da_in = da_rsp_valid && (da_rsp_src == SRC_ID[SRC_W-1:0]);
  wire ms_in = ms_rsp_valid && (ms_rsp_src == SRC_ID[SRC_W-1:0]);
  wire cm_in = cm_rsp_valid && (cm_rsp_src == SRC_ID[SRC_W-1:0]);

  // Queues
  wire da_head_valid;
  wire [ENTRY_W-1:0] da_head;
  wire ms_head_valid;
  wire [ENTRY_W-1:0] ms_head;
  wire cm_empty;
  wire [CM_W-1:0] cm_head;
  wire err_empty;
  wire err_full;
  wire [RID_W-1:0] err_head;

  // Occupancy and full flags are watched by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire cm_full;
  wire [$clog2(RSP_SLOTS+1)-1:0] cm_count;
  wire [$clog2(ERR_SLOTS+1)-1:0] err_count;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [3:0] heads = {!err_empty, !cm_empty, ms_head_valid, da_head_valid};
  wire any_head = (heads != 4'd0);
  wire out_last;
  wire out_free = !out_valid_q || (rsp_ready && out_last);

  // Round robin over the queue heads
  reg [1:0] pick;
  reg [1:0] slot;

  always @(*) begin
    pick = rr_q;
    for (k = 3; k >= 0; k = k - 1) begin
      slot = rr_q + k[1:0];
      if (heads[slot]) begin
        pick = slot;
      end
    end
  end

  // A response goes straight to the output only when no queue has a head ready
  wire from_head = out_free && any_head;
  wire bypass_da = out_free && !any_head && da_in;
  wire bypass_ms = out_free && !any_head && !da_in && ms_in;
  wire bypass_cm = out_free && !any_head && !da_in && !ms_in && cm_in;
  wire load = from_head || bypass_da || bypass_ms || bypass_cm;
  wire pop_da = from_head && (pick == HEAD_DA);
  wire pop_ms = from_head && (pick == HEAD_MS);
  wire pop_cm = from_head && (pick == HEAD_CM);
  wire pop_err = from_head && (pick == HEAD_ERR);

  dsy_client_rsp_queue #(
      .DEPTH(RSP_SLOTS),
      .WIDTH(ENTRY_W)
  ) u_da_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(da_in && !bypass_da),
      .push_data({1'b0, da_rsp_rid, da_rsp_poison, da_rsp_data}),
      .pop(pop_da),
      .head_valid(da_head_valid),
      .head_data(da_head)
  );

  dsy_client_rsp_queue #(
      .DEPTH(RSP_SLOTS),
      .WIDTH(ENTRY_W)
  ) u_ms_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(ms_in && !bypass_ms),
      .push_data({ms_rsp_err, ms_rsp_rid, ms_rsp_poison, ms_rsp_data}),
      .pop(pop_ms),
      .head_valid(ms_head_valid),
      .head_data(ms_head)
  );

  dsy_fifo #(
      .DEPTH(RSP_SLOTS),
      .WIDTH(CM_W)
  ) u_cm_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(cm_in && !bypass_cm),
      .push_data({cm_rsp_err, cm_rsp_rid}),
      .pop(pop_cm),
      .pop_data(cm_head),
      .empty(cm_empty),
      .full(cm_full),
      .count(cm_count)
  );

  dsy_fifo #(
      .DEPTH(ERR_SLOTS),
      .WIDTH(RID_W)
  ) u_err_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(err_push),
      .push_data(err_rid),
      .pop(pop_err),
      .pop_data(err_head),
      .empty(err_empty),
      .full(err_full),
      .count(err_count)
  );

  // Next response for the output register
  reg load_err;
  reg [RID_W-1:0] load_rid;
  reg [HALF_W-1:0] load_data;
  reg [POISON_W-1:0] load_poison;

  always @(*) begin
    load_err = 1'b0;
    load_rid = da_rsp_rid;
    load_data = da_rsp_data;
    load_poison = da_rsp_poison;
    if (from_head) begin
      case (pick)
        HEAD_DA: {load_err, load_rid, load_poison, load_data} = da_head;
        HEAD_MS: {load_err, load_rid, load_poison, load_data} = ms_head;
        HEAD_CM: begin
          {load_err, load_rid} = cm_head;
          load_data = {HALF_W{1'b0}};
          load_poison = {POISON_W{1'b0}};
        end
        default: begin
          load_err = 1'b1;
          load_rid = err_head;
          load_data = {HALF_W{1'b0}};
          load_poison = {POISON_W{1'b0}};
        end
      endcase
    end else if (bypass_ms) begin
      load_err = ms_rsp_err;
      load_rid = ms_rsp_rid;
      load_data = ms_rsp_data;
      load_poison = ms_rsp_poison;
    end else if (bypass_cm) begin
      load_err = cm_rsp_err;
      load_rid = cm_rsp_rid;
      load_data = {HALF_W{1'b0}};
      load_poison = {POISON_W{1'b0}};
    end
  end

  // Output register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_beat_q <= 1'b0;
      out_err_q <= 1'b0;
      out_rid_q <= {RID_W{1'b0}};
      rr_q <= HEAD_DA;
    end else begin
      if (load) begin
        out_valid_q <= 1'b1;
        out_beat_q  <= 1'b0;
        out_err_q   <= load_err;
        out_rid_q   <= load_rid;
      end else if (out_free) begin
        out_valid_q <= 1'b0;
      end else if (rsp_ready) begin
        out_beat_q <= 1'b1;
      end
      if (from_head) begin
        rr_q <= pick + 2'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (load) begin
      out_data_q   <= load_data;
      out_poison_q <= load_poison;
    end
  end

  // Request metadata, read in the cycle the output register loads
  wire [META_W-1:0] meta;

  dsy_ram_1r1w #(
      .DEPTH(NUM_RIDS),
      .WIDTH(META_W)
  ) u_meta_ram (
      .clk(clk),
      .we(meta_we),
      .waddr(meta_rid),
      .wdata({meta_width, meta_offset, meta_size, meta_order, meta_opcode, meta_tag, meta_cid}),
      .re(load),
      .raddr(load_rid),
      .rdata(meta)
  );

  wire [REQ_OPC_W-1:0] m_opcode = meta[META_OPC_LO+:REQ_OPC_W];
  wire [5:0] m_offset = meta[META_OFS_LO+:6];
  wire [1:0] m_width = meta[META_WIDTH_LO+:2];
  wire m_read = (m_opcode == REQ_READ);
  wire m_atomic = (m_opcode == REQ_ATOMIC);

  // Beat formatting
  wire two_beats = m_read && meta[META_SIZE] && !out_err_q;
  wire upper = two_beats ? out_beat_q : m_offset[5];
  wire [BEAT_W-1:0] read_data = upper ? out_data_q[HALF_W-1:BEAT_W] : out_data_q[BEAT_W-1:0];
  wire [3:0] read_poison = upper ? out_poison_q[7:4] : out_poison_q[3:0];
  wire [63:0] atomic_word = out_data_q[m_offset[5:3]*64+:64];
  wire [63:0] atomic_shifted = atomic_word >> {m_offset[2:0], 3'd0};
  reg [63:0] atomic_value;

  always @(*) begin
    case (m_width)
      WIDTH_2B: atomic_value = {48'd0, atomic_shifted[15:0]};
      WIDTH_4B: atomic_value = {32'd0, atomic_shifted[31:0]};
      default:  atomic_value = atomic_shifted;
    endcase
  end

  reg [BEAT_W-1:0] beat_data;
  reg [3:0] beat_poison;

  always @(*) begin
    beat_data   = {BEAT_W{1'b0}};
    beat_poison = 4'd0;
    if (!out_err_q && m_read) begin
      beat_data   = read_data;
      beat_poison = read_poison;
    end else if (!out_err_q && m_atomic) begin
      beat_data[63:0] = atomic_value;
      beat_poison[0]  = out_poison_q[m_offset[5:3]];
    end
  end

  assign out_last = !two_beats || out_beat_q;

  // Response credit: queue slots not reserved and not in use. A response that
  // bypasses the queues gives its slot back as it arrives.
  wire drain = load && !pop_err;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= RSP_SLOTS[RSP_CREDIT_W-1:0];
    end else begin
      credit_q <= credit_q + {{(RSP_CREDIT_W - 1) {1'b0}}, drain} +
          {{(RSP_CREDIT_W - 1) {1'b0}}, rel_cmt} - {{(RSP_CREDIT_W - 1) {1'b0}}, rsv_iss} -
          {{(RSP_CREDIT_W - 1) {1'b0}}, rsv_mshr};
    end
  end

  // Outputs
  assign err_space = !err_full;
  assign rsp_credit = credit_q;
  assign rsp_valid = out_valid_q;
  assign rsp_data = beat_data;
  assign rsp_poison = beat_poison;
  // Status and last are held at known values while idle, because their
  // metadata comes from a RAM that reset does not clear
  assign rsp_status = !out_valid_q ? RSP_OK : out_err_q ? RSP_ERR :
      (beat_poison != 4'd0) ? RSP_POISON : RSP_OK;
  assign rsp_last = out_valid_q && out_last;
  assign rsp_opcode = m_opcode;
  assign rsp_cid = meta[META_CID_LO+:CID_W];
  assign rsp_tag = meta[META_TAG_LO+:CTAG_W];
  assign rsp_order = meta[META_ORDER_LO+:ORDER_W];
  assign rid_free_valid = out_valid_q && rsp_ready && out_last;
  assign rid_free = out_rid_q;

endmodule
