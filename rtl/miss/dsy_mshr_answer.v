// Answer slots of the MSHR file. Every data-array return or error job that reserved a
// slot holds it while we walk the waiting reads of its half, one per cycle. A read
// whose port has no response space, or whose fill found no slot, stays on its list and
// is answered by a later data-array read.
module dsy_mshr_answer (
    clk,
    rst_n,
    rsv_take,
    rsv_space,
    mrs_valid,
    mrs_quiet,
    mrs_tag,
    mrs_half,
    mrs_data,
    mrs_poison,
    loc_valid,
    loc_entry,
    loc_half,
    lw_valid,
    lw_addr,
    lw_src,
    lw_rid,
    half_occ,
    ans_half,
    ans_slot,
    ans_fire,
    ans_defer,
    ans_src,
    ans_end,
    ms_rsp_valid,
    ms_rsp_src,
    ms_rsp_rid,
    ms_rsp_data,
    ms_rsp_poison,
    ms_rsp_err,
    rsp_credit,
    iss_rsv,
    ms_rsv
);

  parameter CAPACITY_KIB = 1024;
  parameter NUM_WAYS = 16;
  parameter NUM_PORTS = 8;
  parameter NUM_MSHRS = 128;
  parameter ANSWER_SLOTS = 8;
  parameter LIST_SLOTS = 4;

  `include "dsy_params.vh"
  `include "dsy_defs.vh"

  localparam NUM_HALVES = 2 * NUM_MSHRS;
  localparam HALF_IDX_W = MSHR_W + 1;
  localparam LIST_W = $clog2(LIST_SLOTS);
  localparam LIST_ADDR_W = HALF_IDX_W + LIST_W;
  localparam READER_W = SRC_W + RID_W;
  localparam SLOT_W = $clog2(ANSWER_SLOTS);
  localparam SLOT_CNT_W = $clog2(ANSWER_SLOTS + 1);
  localparam DATA_REC_W = POISON_W + HALF_W;

  input clk;
  input rst_n;

  // Slot reservation
  input rsv_take;
  output rsv_space;

  // Data-array returns and error jobs
  input mrs_valid;
  input mrs_quiet;
  input [MSHR_W-1:0] mrs_tag;
  input mrs_half;
  input [HALF_W-1:0] mrs_data;
  input [POISON_W-1:0] mrs_poison;
  input loc_valid;
  input [MSHR_W-1:0] loc_entry;
  input loc_half;

  // Waiting-read lists
  input lw_valid;
  input [LIST_ADDR_W-1:0] lw_addr;
  input [SRC_W-1:0] lw_src;
  input [RID_W-1:0] lw_rid;
  input [NUM_HALVES*LIST_SLOTS-1:0] half_occ;

  // Answer results
  output [HALF_IDX_W-1:0] ans_half;
  output [LIST_W-1:0] ans_slot;
  output ans_fire;
  output ans_defer;
  output [SRC_W-1:0] ans_src;
  output ans_end;

  // Responses
  output ms_rsp_valid;
  output [SRC_W-1:0] ms_rsp_src;
  output [RID_W-1:0] ms_rsp_rid;
  output [HALF_W-1:0] ms_rsp_data;
  output [POISON_W-1:0] ms_rsp_poison;
  output ms_rsp_err;
  input [NUM_SRCS*RSP_CREDIT_W-1:0] rsp_credit;
  input [NUM_SRCS-1:0] iss_rsv;
  output [NUM_SRCS-1:0] ms_rsv;

  // Slot table
  reg [ANSWER_SLOTS-1:0] slot_valid_q;
  reg [ANSWER_SLOTS*HALF_IDX_W-1:0] slot_half_q;
  reg [ANSWER_SLOTS-1:0] slot_err_q;
  reg [SLOT_CNT_W-1:0] rsv_count_q;

  // Walk position
  reg walk_valid_q;
  reg [SLOT_W-1:0] walk_slot_q;
  reg [LIST_SLOTS-1:0] walk_seen_q;

  // Answer stage
  reg out_valid_q;
  reg out_reader_q;
  reg out_last_q;
  reg out_err_q;
  reg [HALF_IDX_W-1:0] out_half_q;
  reg [LIST_W-1:0] out_slot_q;

  // Slot insert; a quiet fill's return reserved no slot
  wire mrs_take = mrs_valid & ~mrs_quiet;
  wire ins_valid = mrs_take | loc_valid;
  wire [HALF_IDX_W-1:0] ins_half = mrs_take ? {mrs_tag, mrs_half} : {loc_entry, loc_half};
  wire [ANSWER_SLOTS-1:0] slot_free = ~slot_valid_q;
  wire [ANSWER_SLOTS-1:0] ins_onehot = slot_free & (~slot_free + {{(ANSWER_SLOTS - 1) {1'b0}}, 1'b1});
  reg [SLOT_W-1:0] ins_slot;
  integer i;

  always @(*) begin
    ins_slot = {SLOT_W{1'b0}};
    for (i = 0; i < ANSWER_SLOTS; i = i + 1) begin
      if (ins_onehot[i]) begin
        ins_slot = ins_slot | i[SLOT_W-1:0];
      end
    end
  end

  // Next slot to walk
  wire pick_any;
  wire [ANSWER_SLOTS-1:0] pick_gnt;
  wire [SLOT_W-1:0] pick_slot;

  dsy_mshr_rr #(
      .N(ANSWER_SLOTS)
  ) u_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(slot_valid_q),
      .take(~walk_valid_q),
      .any(pick_any),
      .gnt(pick_gnt),
      .gnt_idx(pick_slot)
  );

  // Walk one waiting read per cycle
  wire sel_valid = walk_valid_q | pick_any;
  wire [SLOT_W-1:0] sel_slot = walk_valid_q ? walk_slot_q : pick_slot;
  wire [HALF_IDX_W-1:0] sel_half = slot_half_q[sel_slot*HALF_IDX_W+:HALF_IDX_W];
  wire sel_err = slot_err_q[sel_slot];
  wire [LIST_SLOTS-1:0] sel_seen = walk_valid_q ? walk_seen_q : {LIST_SLOTS{1'b0}};
  wire [LIST_SLOTS-1:0] sel_left = half_occ[sel_half*LIST_SLOTS+:LIST_SLOTS] & ~sel_seen;
  wire [LIST_SLOTS-1:0] sel_onehot = sel_left & (~sel_left + {{(LIST_SLOTS - 1) {1'b0}}, 1'b1});
  wire sel_more = |(sel_left & ~sel_onehot);
  wire slot_done = sel_valid & ~sel_more;
  reg [LIST_W-1:0] sel_reader;

  always @(*) begin
    sel_reader = {LIST_W{1'b0}};
    for (i = 0; i < LIST_SLOTS; i = i + 1) begin
      if (sel_onehot[i]) begin
        sel_reader = sel_reader | i[LIST_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= {ANSWER_SLOTS{1'b0}};
      rsv_count_q  <= {SLOT_CNT_W{1'b0}};
      walk_valid_q <= 1'b0;
      walk_seen_q  <= {LIST_SLOTS{1'b0}};
      out_valid_q  <= 1'b0;
      out_reader_q <= 1'b0;
      out_last_q   <= 1'b0;
    end else begin
      slot_valid_q <= (slot_valid_q | ({ANSWER_SLOTS{ins_valid}} & ins_onehot)) &
          ~({ANSWER_SLOTS{slot_done}} & (walk_valid_q ? ({{(ANSWER_SLOTS - 1) {1'b0}}, 1'b1} << walk_slot_q) : pick_gnt));
      rsv_count_q <= rsv_count_q + {{(SLOT_CNT_W - 1) {1'b0}}, rsv_take} -
          {{(SLOT_CNT_W - 1) {1'b0}}, slot_done};
      walk_valid_q <= sel_valid & sel_more;
      walk_seen_q <= sel_seen | sel_onehot;
      out_valid_q <= sel_valid;
      out_reader_q <= |sel_left;
      out_last_q <= ~sel_more;
    end
  end

  always @(posedge clk) begin
    if (ins_valid) begin
      slot_half_q[ins_slot*HALF_IDX_W+:HALF_IDX_W] <= ins_half;
      slot_err_q[ins_slot] <= ~mrs_take;
    end
    if (sel_valid) begin
      walk_slot_q <= sel_slot;
      out_err_q   <= sel_err;
      out_half_q  <= sel_half;
      out_slot_q  <= sel_reader;
    end
  end

  assign rsv_space = (rsv_count_q != ANSWER_SLOTS[SLOT_CNT_W-1:0]);

  // Half data of every slot
  wire [DATA_REC_W-1:0] data_rdata;

  dsy_ram_1r1w #(
      .DEPTH(ANSWER_SLOTS),
      .WIDTH(DATA_REC_W)
  ) u_data (
      .clk(clk),
      .we(mrs_take),
      .waddr(ins_slot),
      .wdata({mrs_poison, mrs_data}),
      .re(sel_valid),
      .raddr(sel_slot),
      .rdata(data_rdata)
  );

  // Waiting reads, LIST_SLOTS per half
  wire [READER_W-1:0] list_rdata;

  dsy_ram_1r1w #(
      .DEPTH(NUM_HALVES * LIST_SLOTS),
      .WIDTH(READER_W)
  ) u_list (
      .clk(clk),
      .we(lw_valid),
      .waddr(lw_addr),
      .wdata({lw_src, lw_rid}),
      .re(sel_valid & (|sel_left)),
      .raddr({sel_half, sel_reader}),
      .rdata(list_rdata)
  );

  // Response space check: a credit the ordering queue takes in this cycle is not ours
  wire [SRC_W-1:0] out_src = list_rdata[READER_W-1:RID_W];
  reg [16-1:0] credit_ok;
  integer s;

  always @(*) begin
    credit_ok = 16'h0000;
    for (s = 0; s < NUM_SRCS; s = s + 1) begin
      credit_ok[s] = rsp_credit[s*RSP_CREDIT_W+:RSP_CREDIT_W] >
          {{(RSP_CREDIT_W - 1) {1'b0}}, iss_rsv[s]};
    end
  end

  wire src_ok = credit_ok[out_src];
  wire fire = out_valid_q & out_reader_q & src_ok;

  assign ans_half = out_half_q;
  assign ans_slot = out_slot_q;
  assign ans_fire = fire;
  assign ans_defer = out_valid_q & out_reader_q & ~src_ok;
  assign ans_src = out_src;
  assign ans_end = out_valid_q & out_last_q;

  assign ms_rsp_valid = fire;
  assign ms_rsp_src = out_src;
  assign ms_rsp_rid = list_rdata[RID_W-1:0];
  assign ms_rsp_data = out_err_q ? {HALF_W{1'b0}} : data_rdata[HALF_W-1:0];
  assign ms_rsp_poison = out_err_q ? {POISON_W{1'b0}} : data_rdata[DATA_REC_W-1:HALF_W];
  assign ms_rsp_err = out_err_q;
  assign ms_rsv = fire ? ({{(NUM_SRCS - 1) {1'b0}}, 1'b1} << out_src) : {NUM_SRCS{1'b0}};

endmodule
