// Checker bound into dsy_ingress
module dsy_ingress_sva #(
    parameter int CAPACITY_KIB = 1024,
    parameter int NUM_WAYS = 16,
    parameter int NUM_PORTS = 8,
    parameter int NUM_MSHRS = 128,
    parameter int NUM_PARTS = 8
) (
    clk,
    rst_n,
    cfg_hnq_quota,
    hold,
    hold_part,
    load_ok,
    chk_valid,
    chk_op,
    chk_admit,
    hnq_occ,
    hnq_free,
    adm_valid,
    adm_op
);

`include "dsy_params.vh"
`include "dsy_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [MAX_PARTS*QUOTA_W-1:0] cfg_hnq_quota;
  input logic [NUM_SRCS-1:0] hold;
  input logic [NUM_SRCS*PART_W-1:0] hold_part;
  input logic [NUM_SRCS*MAX_PARTS-1:0] load_ok;
  input logic [NUM_SRCS-1:0] chk_valid;
  input logic [NUM_SRCS*OP_W-1:0] chk_op;
  input logic [NUM_SRCS-1:0] chk_admit;
  input logic [MAX_PARTS*HNQ_CNT_W-1:0] hnq_occ;
  input logic [HNQ_CNT_W-1:0] hnq_free;
  input logic adm_valid;
  input logic [OP_W-1:0] adm_op;

  // The checks start once reset has been seen low at a clock edge, because the state
  // before the first reset is random
  logic armed = 1'b0;
  always @(posedge clk) if (!rst_n) armed <= 1'b1;

  logic past_valid;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) past_valid <= 1'b0;
    else past_valid <= 1'b1;
  end

  // One admission per cycle, of a complete chunk, into a free entry
  assert property (@(posedge clk) disable iff (!rst_n || !armed) $onehot0(chk_admit))
  else $error("ingress: more than one admission");
  assert property (@(posedge clk) disable iff (!rst_n || !armed) adm_valid == (chk_admit != '0))
  else $error("ingress: adm_valid and chk_admit disagree");
  logic room_q;
  always_ff @(posedge clk) room_q <= hnq_free > HNQ_CNT_W'(adm_valid);
  assert property (@(posedge clk) disable iff (!rst_n || !armed) past_valid && adm_valid |-> room_q)
  else $error("ingress: admission without a free queue entry");

  // Work conserving: a complete chunk whose partition and queue have room is admitted
  logic any_ready;
  logic any_ready_q;
  always_comb begin
    any_ready = 1'b0;
    for (int s = 0; s < NUM_SRCS; s++) begin
      automatic int p = hold_part[s*PART_W+:PART_W];
      automatic int used = int'(hnq_occ[p*HNQ_CNT_W+:HNQ_CNT_W]) +
          int'(adm_valid && adm_op[OP_PART_LO+:PART_W] == p);
      if (chk_valid[s] && !chk_admit[s] && p < NUM_PARTS &&
          used < int'(cfg_hnq_quota[p*QUOTA_W+:QUOTA_W]) && int'(hnq_free) > int'(adm_valid)) begin
        any_ready = 1'b1;
      end
    end
  end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) any_ready_q <= 1'b0;
    else any_ready_q <= any_ready;
  end
  assert property (@(posedge clk) disable iff (!rst_n || !armed) any_ready_q |-> adm_valid)
  else $error("ingress: a chunk could be admitted but none was");

  // Host-write sequence from zero in admission order
  logic [HSEQ_W-1:0] hseq_expect;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) hseq_expect <= '0;
    else if (adm_valid && adm_op[OP_HWR]) hseq_expect <= hseq_expect + 1'b1;
  end
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      adm_valid && adm_op[OP_HWR] |-> adm_op[OP_HSEQ_LO+:HSEQ_W] == hseq_expect)
  else $error("ingress: host-write sequence out of order");

  for (genvar gs = 0; gs < NUM_SRCS; gs++) begin : g_src
    wire [OP_W-1:0] op = chk_op[gs*OP_W+:OP_W];
    wire [PART_W-1:0] part = hold_part[gs*PART_W+:PART_W];

    // The admitted chunk is the one presented the cycle before
    logic valid_q;
    logic [OP_W-1:0] op_q;
    logic [PART_W-1:0] part_q;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) valid_q <= 1'b0;
      else valid_q <= chk_valid[gs];
    end
    always_ff @(posedge clk) begin
      op_q <= op;
      part_q <= part;
    end

    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        chk_admit[gs] |-> valid_q && chk_valid[gs] && hold[gs])
    else $error("ingress: source %0d admitted without a complete chunk", gs);
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        chk_admit[gs] |-> adm_op[OP_HSEQ_LO-1:0] == op_q[OP_HSEQ_LO-1:0]
        && adm_op[OP_W-1:OP_HWR+1] == op_q[OP_W-1:OP_HWR+1])
    else $error("ingress: source %0d chunk changed on admission", gs);
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        chk_admit[gs] |-> adm_op[OP_HWR] == (gs == SRC_HIO && adm_op[OP_CODE_LO+:OPC_W] == OPC_WRITE))
    else $error("ingress: host-write flag wrong on source %0d", gs);

    // Port side of the contract
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        chk_valid[gs] |-> hold[gs] && part == op[OP_PART_LO+:PART_W])
    else $error("ingress: source %0d presents a chunk it does not hold", gs);
    logic keep_q;
    logic keep_valid_q;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        keep_q <= 1'b0;
        keep_valid_q <= 1'b0;
      end else begin
        keep_q <= hold[gs] && !chk_admit[gs];
        keep_valid_q <= chk_valid[gs] && !chk_admit[gs];
      end
    end
    assert property (@(posedge clk) disable iff (!rst_n || !armed) keep_q |-> hold[gs] && part == part_q)
    else $error("ingress: source %0d dropped a held chunk", gs);
    assert property (@(posedge clk) disable iff (!rst_n || !armed) keep_valid_q |-> chk_valid[gs] && op == op_q)
    else $error("ingress: source %0d changed a presented chunk", gs);
    logic could_load_q;
    logic [MAX_PARTS-1:0] load_ok_q;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        could_load_q <= 1'b0;
        load_ok_q <= '0;
      end else begin
        could_load_q <= !hold[gs] || chk_admit[gs];
        load_ok_q <= load_ok[gs*MAX_PARTS+:MAX_PARTS];
      end
    end
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        past_valid && could_load_q && hold[gs] |-> load_ok_q[part])
    else $error("ingress: source %0d loaded without load_ok", gs);
  end

  // Queue quota. A partition whose quota was lowered below its count is exempt until the
  // count is back under the quota.
  for (genvar gp = 0; gp < MAX_PARTS; gp++) begin : g_part
    wire [QUOTA_W-1:0] quota = cfg_hnq_quota[gp*QUOTA_W+:QUOTA_W];
    wire [HNQ_CNT_W-1:0] occ = hnq_occ[gp*HNQ_CNT_W+:HNQ_CNT_W];
    int count;
    logic lowered;
    logic over;
    logic over_q;
    logic [QUOTA_W-1:0] quota_q;

    always_comb begin
      count = int'(occ) + int'(adm_valid && adm_op[OP_PART_LO+:PART_W] == gp);
      for (int s = 0; s < NUM_SRCS; s++) begin
        count += int'(hold[s] && !chk_admit[s] && hold_part[s*PART_W+:PART_W] == gp);
      end
      lowered = past_valid && (quota < quota_q);
      over = lowered || (over_q && count > quota);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        over_q <= 1'b0;
        quota_q <= '0;
      end else begin
        over_q <= over;
        quota_q <= quota;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n || !armed) !over |-> count <= quota)
    else $error("ingress: partition %0d holds %0d chunks over quota %0d", gp, count, quota);

    // Queue side: occupancy grows only by the admission of the cycle before
    int occ_limit;
    always_ff @(posedge clk) begin
      occ_limit <= int'(occ) + int'(adm_valid && adm_op[OP_PART_LO+:PART_W] == gp);
    end
    assert property (@(posedge clk) disable iff (!rst_n || !armed) past_valid |-> int'(occ) <= occ_limit)
    else $error("ingress: queue occupancy of partition %0d grew without an admission", gp);

    if (gp >= NUM_PARTS) begin : g_absent
      for (genvar gs = 0; gs < NUM_SRCS; gs++) begin : g_src
        assert property (@(posedge clk) disable iff (!rst_n || !armed) !load_ok[gs*MAX_PARTS+gp])
        else $error("ingress: load_ok for absent partition %0d", gp);
      end
    end
  end

endmodule

bind dsy_ingress dsy_ingress_sva #(
    .CAPACITY_KIB(CAPACITY_KIB),
    .NUM_WAYS(NUM_WAYS),
    .NUM_PORTS(NUM_PORTS),
    .NUM_MSHRS(NUM_MSHRS),
    .NUM_PARTS(NUM_PARTS)
) u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_hnq_quota(cfg_hnq_quota),
    .hold(hold),
    .hold_part(hold_part),
    .load_ok(load_ok),
    .chk_valid(chk_valid),
    .chk_op(chk_op),
    .chk_admit(chk_admit),
    .hnq_occ(hnq_occ),
    .hnq_free(hnq_free),
    .adm_valid(adm_valid),
    .adm_op(adm_op)
);
