// Client port. We check every request beat as it is accepted, build its chunk
// straight into the holding register for the ingress, and note what its
// response needs under a response identifier (RID). Malformed requests never
// reach the holding register and are answered here with ERR. Responses from
// the slice are buffered and formatted in dsy_client_rsp.
module dsy_client_port (
    clk,
    rst_n,
    init_done,
    cfg_part_en,
    req_valid,
    req_ready,
    req_opcode,
    req_size,
    req_addr,
    req_mask,
    req_data,
    req_last,
    req_part,
    req_scope,
    req_order,
    req_cid,
    req_tag,
    req_aop,
    req_atype,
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
    load_ok,
    hold,
    hold_part,
    chk_valid,
    chk_op,
    chk_admit,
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
    err_valid,
    err_addr
);

  parameter CAPACITY_KIB = 1024;
  parameter NUM_WAYS = 16;
  parameter NUM_PORTS = 8;
  parameter NUM_MSHRS = 128;
  parameter NUM_PARTS = 8;
  parameter SRC_ID = 0;

  `include "dsy_params.vh"
  `include "dsy_defs.vh"

  // Atomic operand widths
  localparam WIDTH_2B = 2'd0;
  localparam WIDTH_4B = 2'd1;
  localparam WIDTH_8B = 2'd2;

  localparam [MAX_PARTS-1:0] PARTS_BUILT = (1 << NUM_PARTS) - 1;

  // Clock and reset
  input clk;
  input rst_n;
  input init_done;
  input [MAX_PARTS-1:0] cfg_part_en;

  // Client request channel
  input req_valid;
  output [MAX_PARTS-1:0] req_ready;
  input [REQ_OPC_W-1:0] req_opcode;
  input req_size;
  input [ADDR_W-1:0] req_addr;
  input [64-1:0] req_mask;
  input [BEAT_W-1:0] req_data;
  // Beats are framed by the request size, so the last flag carries nothing new
  /* verilator lint_off UNUSEDSIGNAL */
  input req_last;
  /* verilator lint_on UNUSEDSIGNAL */
  input [PART_W-1:0] req_part;
  input req_scope;
  input [ORDER_W-1:0] req_order;
  input [CID_W-1:0] req_cid;
  input [CTAG_W-1:0] req_tag;
  input [AOP_W-1:0] req_aop;
  input [ATYPE_W-1:0] req_atype;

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

  // Ingress
  input [MAX_PARTS-1:0] load_ok;
  output hold;
  output [PART_W-1:0] hold_part;
  output chk_valid;
  output [OP_W-1:0] chk_op;
  input chk_admit;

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

  // Malformed request event
  output err_valid;
  output [ADDR_W-1:0] err_addr;

  integer i;

  // Holding register and second-beat state
  reg hold_q;
  reg full_q;
  reg [OP_W-1:0] op_q;
  reg beat2_q;
  reg beat2_bad_q;
  reg [PART_W-1:0] beat2_part_q;
  reg [RID_W-1:0] beat2_rid_q;
  reg err_valid_q;
  reg [ADDR_W-1:0] err_addr_q;

  wire rid_avail;
  wire [RID_W-1:0] rid_next;
  wire err_space;
  wire rid_free_valid;
  wire [RID_W-1:0] rid_free;

  // Request checks
  wire [MAX_PARTS-1:0] part_live = cfg_part_en & PARTS_BUILT;
  wire part_ok = part_live[req_part];
  wire is_read = (req_opcode == REQ_READ);
  wire is_write = (req_opcode == REQ_WRITE);
  wire is_atomic = (req_opcode == REQ_ATOMIC);
  wire size_aligned = req_size ? (req_addr[5:0] == 6'd0) : (req_addr[4:0] == 5'd0);
  wire read_mask_ok = req_size ? (req_mask != 64'd0) :
      ((req_mask[31:0] != 32'd0) && (req_mask[63:32] == 32'd0));

  wire aop_int = (req_aop <= AOP_CAS);
  wire aop_fp = (req_aop == AOP_FADD) || (req_aop == AOP_FMIN) || (req_aop == AOP_FMAX);
  wire type_int = (req_atype == ATYPE_I32) || (req_atype == ATYPE_I64);
  wire type_fp = (req_atype == ATYPE_F32) || (req_atype == ATYPE_F16) || (req_atype == ATYPE_BF16);
  reg [1:0] atomic_width;
  reg atomic_aligned;

  always @(*) begin
    case (req_atype)
      ATYPE_I64: atomic_width = WIDTH_8B;
      ATYPE_I32, ATYPE_F32: atomic_width = WIDTH_4B;
      default: atomic_width = WIDTH_2B;
    endcase
    case (atomic_width)
      WIDTH_8B: atomic_aligned = (req_addr[2:0] == 3'd0);
      WIDTH_4B: atomic_aligned = (req_addr[1:0] == 2'd0);
      default:  atomic_aligned = !req_addr[0];
    endcase
  end

  wire read_ok = is_read && size_aligned && read_mask_ok;
  wire write_ok = is_write && size_aligned;
  wire atomic_ok = is_atomic && atomic_aligned && ((aop_int && type_int) || (aop_fp && type_fp));
  wire malformed = !part_ok || !(read_ok || write_ok || atomic_ok);

  // Handshake
  wire reg_free = !hold_q || chk_admit;
  wire new_ok = init_done && rid_avail && err_space;
  reg [MAX_PARTS-1:0] ready;

  always @(*) begin
    for (i = 0; i < MAX_PARTS; i = i + 1) begin
      if (beat2_q) begin
        ready[i] = (beat2_part_q == i[PART_W-1:0]);
      end else if (part_live[i]) begin
        ready[i] = new_ok && load_ok[i] && reg_free;
      end else begin
        ready[i] = new_ok;
      end
    end
  end

  wire req_fire = req_valid && ready[req_part];
  wire first_fire = req_fire && !beat2_q;
  wire second_fire = req_fire && beat2_q;
  wire two_beat = is_write && req_size;
  wire load_first = first_fire && !malformed;
  wire load_second = second_fire && !beat2_bad_q;
  wire err_push = (first_fire && malformed && !two_beat) || (second_fire && beat2_bad_q);
  wire [RID_W-1:0] err_push_rid = beat2_q ? beat2_rid_q : rid_next;

  // Byte mask of the chunk within its half line
  reg [63:0] atomic_mask;

  always @(*) begin
    for (i = 0; i < 64; i = i + 1) begin
      case (atomic_width)
        WIDTH_8B: atomic_mask[i] = (i[5:3] == req_addr[5:3]);
        WIDTH_4B: atomic_mask[i] = (i[5:2] == req_addr[5:2]);
        default:  atomic_mask[i] = (i[5:1] == req_addr[5:1]);
      endcase
    end
  end

  wire [63:0] sector_mask = req_addr[5] ? {req_mask[31:0], 32'd0} : {32'd0, req_mask[31:0]};
  wire [63:0] chunk_mask = is_atomic ? atomic_mask : (is_read && req_size) ? req_mask : sector_mask;

  // Chunk data. The operand and compare value are repeated across the half so
  // that they sit in their own lanes whatever the offset, without a shifter.
  reg [HALF_W-1:0] chunk_data;
  wire [63:0] chunk_cmp = (atomic_width == WIDTH_8B) ? req_data[127:64] : {2{req_data[95:64]}};

  always @(*) begin
    if (!is_atomic) begin
      chunk_data = {2{req_data}};
    end else begin
      case (atomic_width)
        WIDTH_8B: chunk_data = {8{req_data[63:0]}};
        WIDTH_4B: chunk_data = {16{req_data[31:0]}};
        default:  chunk_data = {32{req_data[15:0]}};
      endcase
    end
  end

  reg [OP_W-1:0] chunk_op;

  always @(*) begin
    chunk_op = {OP_W{1'b0}};
    chunk_op[OP_DATA_LO+:OP_DATA_W] = chunk_data;
    chunk_op[OP_CMP_LO+:OP_CMP_W] = chunk_cmp;
    chunk_op[OP_MASK_LO+:OP_MASK_W] = chunk_mask;
    chunk_op[OP_HALF] = req_addr[6];
    chunk_op[OP_LINE_LO+:LINE_W] = req_addr[ADDR_W-1:7];
    chunk_op[OP_ORDER_LO+:ORDER_W] = req_order;
    chunk_op[OP_SCOPE] = req_scope;
    chunk_op[OP_PART_LO+:PART_W] = req_part;
    chunk_op[OP_RID_LO+:RID_W] = rid_next;
    chunk_op[OP_SRC_LO+:SRC_W] = SRC_ID[SRC_W-1:0];
    chunk_op[OP_ATYPE_LO+:ATYPE_W] = req_atype;
    chunk_op[OP_AOP_LO+:AOP_W] = req_aop;
    chunk_op[OP_CODE_LO+:OPC_W] = req_opcode;
  end

  // Holding register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
      full_q <= 1'b0;
    end else if (load_first) begin
      hold_q <= 1'b1;
      full_q <= !two_beat;
    end else if (load_second) begin
      full_q <= 1'b1;
    end else if (chk_admit) begin
      hold_q <= 1'b0;
      full_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load_first) begin
      op_q <= chunk_op;
    end else if (load_second) begin
      op_q[OP_DATA_LO+BEAT_W+:BEAT_W] <= req_data;
      op_q[OP_MASK_LO+32+:32] <= req_mask[31:0];
    end
  end

  // Second beat of a 64-byte write
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat2_q <= 1'b0;
      beat2_bad_q <= 1'b0;
      beat2_part_q <= {PART_W{1'b0}};
      beat2_rid_q <= {RID_W{1'b0}};
    end else if (first_fire && two_beat) begin
      beat2_q <= 1'b1;
      beat2_bad_q <= malformed;
      beat2_part_q <= req_part;
      beat2_rid_q <= rid_next;
    end else if (second_fire) begin
      beat2_q <= 1'b0;
      beat2_bad_q <= 1'b0;
    end
  end

  // Malformed request event
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
      err_addr_q  <= {ADDR_W{1'b0}};
    end else begin
      err_valid_q <= first_fire && malformed;
      if (first_fire && malformed) begin
        err_addr_q <= req_addr;
      end
    end
  end

  // Response identifiers
  dsy_client_rid_alloc #(
      .RID_W(RID_W)
  ) u_rid_alloc (
      .clk(clk),
      .rst_n(rst_n),
      .take(first_fire),
      .avail(rid_avail),
      .rid(rid_next),
      .free_valid(rid_free_valid),
      .free_rid(rid_free)
  );

  // Response buffering and output
  dsy_client_rsp #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS),
      .NUM_PARTS(NUM_PARTS),
      .SRC_ID(SRC_ID)
  ) u_rsp (
      .clk(clk),
      .rst_n(rst_n),
      .meta_we(first_fire),
      .meta_rid(rid_next),
      .meta_cid(req_cid),
      .meta_tag(req_tag),
      .meta_opcode(req_opcode),
      .meta_order(req_order),
      .meta_size(req_size),
      .meta_offset(req_addr[5:0]),
      .meta_width(atomic_width),
      .err_push(err_push),
      .err_rid(err_push_rid),
      .err_space(err_space),
      .rsv_iss(rsv_iss),
      .rsv_mshr(rsv_mshr),
      .rel_cmt(rel_cmt),
      .rsp_credit(rsp_credit),
      .da_rsp_valid(da_rsp_valid),
      .da_rsp_src(da_rsp_src),
      .da_rsp_rid(da_rsp_rid),
      .da_rsp_data(da_rsp_data),
      .da_rsp_poison(da_rsp_poison),
      .ms_rsp_valid(ms_rsp_valid),
      .ms_rsp_src(ms_rsp_src),
      .ms_rsp_rid(ms_rsp_rid),
      .ms_rsp_data(ms_rsp_data),
      .ms_rsp_poison(ms_rsp_poison),
      .ms_rsp_err(ms_rsp_err),
      .cm_rsp_valid(cm_rsp_valid),
      .cm_rsp_src(cm_rsp_src),
      .cm_rsp_rid(cm_rsp_rid),
      .cm_rsp_err(cm_rsp_err),
      .rsp_valid(rsp_valid),
      .rsp_ready(rsp_ready),
      .rsp_data(rsp_data),
      .rsp_status(rsp_status),
      .rsp_poison(rsp_poison),
      .rsp_last(rsp_last),
      .rsp_opcode(rsp_opcode),
      .rsp_cid(rsp_cid),
      .rsp_tag(rsp_tag),
      .rsp_order(rsp_order),
      .rid_free_valid(rid_free_valid),
      .rid_free(rid_free)
  );

  // Outputs
  assign req_ready = ready;
  assign hold = hold_q;
  assign hold_part = op_q[OP_PART_LO+:PART_W];
  assign chk_valid = hold_q && full_q;
  assign chk_op = op_q;
  assign err_valid = err_valid_q;
  assign err_addr = err_addr_q;

endmodule
