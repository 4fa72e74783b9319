// Issue side of the ordering queue. In a queue slot the oldest ready entry of the granted
// partition is picked and its payload read from the RAM. Completion, maintenance and bypassed
// operations come from the issue register instead, and the set leaves in one registered copy
// per way. The host-write pointer moves with every host write issued.
module dsy_hnq_issue (
    clk,
    rst_n,
    slot_queue,
    slot_part,
    pos_ready,
    part_oh,
    pos_id,
    pos_src,
    pos_hwr,
    pos_retry,
    pos_ferr,
    pos_woken_rcl,
    adm_valid,
    adm_op,
    new_id,
    byp_go,
    aux_go,
    aux_op,
    aux_slot,
    mnt_go,
    mnt_op,
    mnt_slot,
    sback_hwr,
    sback_hseq,
    pick_oh,
    hptr,
    iss_valid,
    iss_cls,
    iss_idx,
    iss_op,
    iss_set,
    iss_retry,
    iss_fetch_err,
    iss_rcl_wake,
    iss_rsv
);

  parameter CAPACITY_KIB = 1024;
  parameter NUM_WAYS = 16;
  parameter NUM_PORTS = 8;
  parameter NUM_MSHRS = 128;

  `include "dsy_params.vh"
  `include "dsy_defs.vh"

  parameter HNQ_DEPTH = HNQ_ENTRIES;
  parameter XT_W = 3;

  localparam DEPTH = HNQ_DEPTH;
  localparam POS_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam ID_W = HNQ_W;

  // Clock and reset
  input clk;
  input rst_n;

  // Slot owner and granted partition
  input slot_queue;
  input [PART_W-1:0] slot_part;

  // Entries by position
  input [DEPTH-1:0] pos_ready;
  input [MAX_PARTS*DEPTH-1:0] part_oh;
  input [DEPTH*ID_W-1:0] pos_id;
  input [DEPTH*SRC_W-1:0] pos_src;
  input [DEPTH-1:0] pos_hwr;
  input [DEPTH-1:0] pos_retry;
  input [DEPTH*2-1:0] pos_ferr;
  input [DEPTH-1:0] pos_woken_rcl;

  // Admission and bypass
  input adm_valid;
  input [OP_W-1:0] adm_op;
  input [ID_W-1:0] new_id;
  input byp_go;

  // Completion and maintenance operations taken in this slot
  input aux_go;
  input [OP_W-1:0] aux_op;
  input [XT_W-1:0] aux_slot;
  input mnt_go;
  input [OP_W-1:0] mnt_op;
  input [XT_W-1:0] mnt_slot;

  // Host write sent back by the commit stage
  input sback_hwr;
  input [HSEQ_W-1:0] sback_hseq;

  // Pick
  output [DEPTH-1:0] pick_oh;

  // Host-write pointer
  output [HSEQ_W-1:0] hptr;

  // Issue
  output iss_valid;
  output [CLS_W-1:0] iss_cls;
  output [HNQ_W-1:0] iss_idx;
  output [OP_W-1:0] iss_op;
  output [(NUM_WAYS+1)*SET_W-1:0] iss_set;
  output iss_retry;
  output [1:0] iss_fetch_err;
  output iss_rcl_wake;
  output [NUM_SRCS-1:0] iss_rsv;

  // Oldest ready entry of the granted partition
  wire [DEPTH-1:0] pick_vec = pos_ready & part_oh[slot_part*DEPTH+:DEPTH] & {DEPTH{slot_queue}};
  reg [DEPTH-1:0] pick_before;
  always @(*) begin : before_or
    integer step;
    pick_before = pick_vec;
    for (step = 1; step < DEPTH; step = step * 2) begin
      pick_before = pick_before | (pick_before << step);
    end
  end
  assign pick_oh = pick_vec & ~(pick_before << 1);
  wire pick_go = |pick_vec;

  reg [ID_W-1:0] pick_id;
  reg [SRC_W-1:0] pick_src;
  reg pick_hwr;
  reg pick_retry;
  reg [1:0] pick_ferr;
  reg pick_rcl;
  always @(*) begin : pick_gather
    integer i;
    pick_id = {ID_W{1'b0}};
    pick_src = {SRC_W{1'b0}};
    pick_hwr = 1'b0;
    pick_retry = 1'b0;
    pick_ferr = 2'b00;
    pick_rcl = 1'b0;
    for (i = 0; i < DEPTH; i = i + 1) begin
      pick_id = pick_id | ({ID_W{pick_oh[i]}} & pos_id[i*ID_W+:ID_W]);
      pick_src = pick_src | ({SRC_W{pick_oh[i]}} & pos_src[i*SRC_W+:SRC_W]);
      pick_hwr = pick_hwr | (pick_oh[i] & pos_hwr[i]);
      pick_retry = pick_retry | (pick_oh[i] & pos_retry[i]);
      pick_ferr = pick_ferr | ({2{pick_oh[i]}} & pos_ferr[i*2+:2]);
      pick_rcl = pick_rcl | (pick_oh[i] & pos_woken_rcl[i]);
    end
  end

  // Payload RAM, written at admission and read at the pick
  wire [OP_W-1:0] pay_rdata;

  dsy_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(OP_W)
  ) u_payload (
      .clk(clk),
      .we(adm_valid),
      .waddr(new_id[POS_W-1:0]),
      .wdata(adm_op),
      .re(pick_go),
      .raddr(pick_id[POS_W-1:0]),
      .rdata(pay_rdata)
  );

  // Issue register
  wire [SRC_W-1:0] adm_src = adm_op[OP_SRC_LO+:SRC_W];
  wire adm_hwr = adm_op[OP_HWR];
  wire [NUM_SRCS-1:0] pick_rsv = {{(NUM_SRCS - 1) {1'b0}}, 1'b1} << pick_src;
  wire [NUM_SRCS-1:0] byp_rsv = {{(NUM_SRCS - 1) {1'b0}}, 1'b1} << adm_src;

  reg iss_valid_q;
  reg [CLS_W-1:0] iss_cls_q;
  reg [HNQ_W-1:0] iss_idx_q;
  reg iss_retry_q;
  reg [1:0] iss_ferr_q;
  reg iss_rcl_q;
  reg iss_ram_q;
  reg [NUM_SRCS-1:0] iss_rsv_q;
  reg [OP_W-1:0] iss_op_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_valid_q <= 1'b0;
      iss_cls_q   <= CLS_QUEUE;
      iss_idx_q   <= {HNQ_W{1'b0}};
      iss_retry_q <= 1'b0;
      iss_ferr_q  <= 2'b00;
      iss_rcl_q   <= 1'b0;
      iss_ram_q   <= 1'b0;
      iss_rsv_q   <= {NUM_SRCS{1'b0}};
    end else begin
      iss_valid_q <= aux_go || mnt_go || pick_go || byp_go;
      iss_cls_q <= aux_go ? CLS_AUX : mnt_go ? CLS_MAINT : CLS_QUEUE;
      iss_idx_q <= aux_go ? {{(HNQ_W - XT_W) {1'b0}}, aux_slot} :
          mnt_go ? {{(HNQ_W - XT_W) {1'b0}}, mnt_slot} :
          pick_go ? pick_id : new_id;
      iss_retry_q <= pick_go && pick_retry;
      iss_ferr_q <= pick_ferr & {2{pick_go}};
      iss_rcl_q <= pick_go && pick_rcl;
      iss_ram_q <= pick_go;
      iss_rsv_q <= pick_go ? pick_rsv : byp_go ? byp_rsv : {NUM_SRCS{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (aux_go) begin
      iss_op_q <= aux_op;
    end else if (mnt_go) begin
      iss_op_q <= mnt_op;
    end else if (byp_go) begin
      iss_op_q <= adm_op;
    end
  end

  assign iss_valid = iss_valid_q;
  assign iss_cls = iss_cls_q;
  assign iss_idx = iss_idx_q;
  assign iss_retry = iss_retry_q;
  assign iss_fetch_err = iss_ferr_q;
  assign iss_rcl_wake = iss_rcl_q;
  assign iss_rsv = iss_rsv_q;
  assign iss_op = iss_ram_q ? pay_rdata : iss_op_q;

  // Read set copies
  // The tag pipeline reads the set on every way's macros in the issue cycle, so the
  // set leaves in one copy per way and one for the PLRU RAM and the forwarding compare.
  // Each copy has its own select register, because a single payload mux cannot drive
  // the address pins of every macro. Keep stops synthesis from merging the registers.
  genvar gc;
  generate
    for (gc = 0; gc <= NUM_WAYS; gc = gc + 1) begin : g_set_copy
      reg set_ram_q;

      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          set_ram_q <= 1'b0;
        end else begin
          set_ram_q <= pick_go;
        end
      end

      assign iss_set[gc*SET_W+:SET_W] = set_ram_q ? pay_rdata[OP_LINE_LO+:SET_W] :
          iss_op_q[OP_LINE_LO+:SET_W];
    end
  endgenerate

  // Host-write pointer
  // A sent-back host write older than the pointer pulls it back, and that wins over an
  // issue in the same cycle, whose write will then be sent back by the commit stage.
  reg [HSEQ_W-1:0] hptr_q;
  wire [HSEQ_W-1:0] hptr_gap = sback_hseq - hptr_q;
  wire hptr_rewind = sback_hwr && hptr_gap[HSEQ_W-1];
  wire host_issue = (pick_go && pick_hwr) || (byp_go && adm_hwr);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hptr_q <= {HSEQ_W{1'b0}};
    end else if (hptr_rewind) begin
      hptr_q <= sback_hseq;
    end else if (host_issue) begin
      hptr_q <= hptr_q + 1'b1;
    end
  end

  assign hptr = hptr_q;

endmodule
