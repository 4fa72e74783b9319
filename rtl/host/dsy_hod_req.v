// Host request channel: one holding register that feeds the ingress as its own source,
// charged to partition 0, with at most HREQ_MAX requests between here and commit
module dsy_hod_req (
    clk,
    rst_n,
    init_done,
    req_valid,
    req_ready,
    req_op,
    req_addr,
    req_txn,
    load_ok,
    hold,
    hold_part,
    chk_valid,
    chk_op,
    chk_admit,
    cmt_valid,
    cmt_cls,
    cmt_src,
    cmt_done
);

  parameter CAPACITY_KIB = 1024;
  parameter NUM_WAYS = 16;
  parameter NUM_PORTS = 8;
  parameter NUM_MSHRS = 128;

  `include "dsy_params.vh"
  `include "dsy_defs.vh"

  localparam CNT_W = $clog2(HREQ_MAX + 1);

  input clk;
  input rst_n;
  input init_done;

  // Request channel
  input req_valid;
  output req_ready;
  input req_op;
  // Byte offset within the line is ignored
  /* verilator lint_off UNUSEDSIGNAL */
  input [ADDR_W-1:0] req_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input [HTXN_W-1:0] req_txn;

  // Ingress
  // Only partition 0 carries host requests
  /* verilator lint_off UNUSEDSIGNAL */
  input [MAX_PARTS-1:0] load_ok;
  /* verilator lint_on UNUSEDSIGNAL */
  output hold;
  output [PART_W-1:0] hold_part;
  output chk_valid;
  output [OP_W-1:0] chk_op;
  input chk_admit;

  // Commit feedback
  input cmt_valid;
  input [CLS_W-1:0] cmt_cls;
  input [SRC_W-1:0] cmt_src;
  input cmt_done;

  reg hrq_hold_q;
  reg [CNT_W-1:0] hrq_count_q;
  reg [OP_W-1:0] hrq_op_q;

  wire hrq_room = hrq_count_q < HREQ_MAX[CNT_W-1:0];
  wire hrq_empty_next = ~hrq_hold_q | chk_admit;
  assign req_ready = init_done & load_ok[0] & hrq_empty_next & hrq_room;
  wire hrq_load = req_valid & req_ready;
  wire hrq_retire = cmt_valid & cmt_done & (cmt_cls == CLS_QUEUE) &
      (cmt_src == SRC_HREQ[SRC_W-1:0]);

  // Requests counted from the load to their commit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hrq_hold_q  <= 1'b0;
      hrq_count_q <= {CNT_W{1'b0}};
    end else begin
      hrq_hold_q <= hrq_load | (hrq_hold_q & ~chk_admit);
      hrq_count_q <= hrq_count_q + {{(CNT_W - 1) {1'b0}}, hrq_load} -
          {{(CNT_W - 1) {1'b0}}, hrq_retire};
    end
  end

  // Operation: the whole line, sys scope, the host tag in the compare field
  reg [OP_W-1:0] hrq_op_d;

  always @(*) begin
    hrq_op_d = {OP_W{1'b0}};
    hrq_op_d[OP_CODE_LO+:OPC_W] = req_op ? OPC_HOST_RU : OPC_HOST_RS;
    hrq_op_d[OP_SRC_LO+:SRC_W] = SRC_HREQ[SRC_W-1:0];
    hrq_op_d[OP_SCOPE] = SCOPE_SYS;
    hrq_op_d[OP_LINE_LO+:LINE_W] = req_addr[ADDR_W-1:7];
    hrq_op_d[OP_CMP_LO+:HTXN_W] = req_txn;
  end

  always @(posedge clk) begin
    if (hrq_load) begin
      hrq_op_q <= hrq_op_d;
    end
  end

  assign hold = hrq_hold_q;
  assign hold_part = {PART_W{1'b0}};
  assign chk_valid = hrq_hold_q;
  assign chk_op = hrq_op_q;

endmodule
