// Ingress arbiter. Every cycle it admits at most one complete chunk from the port holding
// registers into the ordering queue, choosing the partition with dsy_wfq under the ingress
// weights and the source round robin within that partition. It also hands out load_ok,
// one cycle ahead, so that chunks held, in flight and queued never exceed a partition's
// queue quota. Host I/O write chunks get their host-write sequence number here.
module dsy_ingress (
    clk,
    rst_n,
    cfg_ing_weight,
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

  parameter CAPACITY_KIB = 1024;
  parameter NUM_WAYS = 16;
  parameter NUM_PORTS = 8;
  parameter NUM_MSHRS = 128;
  parameter NUM_PARTS = 8;

  `include "dsy_params.vh"
  `include "dsy_defs.vh"

  localparam NS = NUM_SRCS;
  localparam NP = NUM_PARTS;
  localparam SIDX_W = $clog2(NUM_SRCS);
  localparam CNT_W = $clog2(NUM_SRCS + 2);
  localparam CRED_W = QUOTA_W + 3;
  localparam [CRED_W-2:0] BUDGET_MAX = NUM_SRCS[CRED_W-2:0] + 1'b1;

  // Clock and reset
  input clk;
  input rst_n;

  // Configuration, unused for partitions at or above NUM_PARTS since they are not built
  /* verilator lint_off UNUSEDSIGNAL */
  input [MAX_PARTS*WEIGHT_W-1:0] cfg_ing_weight;
  input [MAX_PARTS*QUOTA_W-1:0] cfg_hnq_quota;
  /* verilator lint_on UNUSEDSIGNAL */

  // Port holding registers
  input [NUM_SRCS-1:0] hold;
  input [NUM_SRCS*PART_W-1:0] hold_part;
  output [NUM_SRCS*MAX_PARTS-1:0] load_ok;
  input [NUM_SRCS-1:0] chk_valid;
  input [NUM_SRCS*OP_W-1:0] chk_op;
  output [NUM_SRCS-1:0] chk_admit;

  // Ordering-queue occupancy, waived for the same reason
  /* verilator lint_off UNUSEDSIGNAL */
  input [MAX_PARTS*HNQ_CNT_W-1:0] hnq_occ;
  /* verilator lint_on UNUSEDSIGNAL */
  input [HNQ_CNT_W-1:0] hnq_free;

  // Admission
  output adm_valid;
  output [OP_W-1:0] adm_op;

  function [CNT_W-1:0] popcount;
    input [NS-1:0] bits;
    integer b;
    begin
      popcount = {CNT_W{1'b0}};
      for (b = 0; b < NS; b = b + 1) begin
        popcount = popcount + {{(CNT_W - 1) {1'b0}}, bits[b]};
      end
    end
  endfunction

  // Next index in circular source order
  function [SIDX_W-1:0] next_src;
    input [SIDX_W-1:0] idx;
    begin
      next_src = (idx == NS[SIDX_W-1:0] - 1'b1) ? {SIDX_W{1'b0}} : idx + 1'b1;
    end
  endfunction

  reg ing_adm_valid_q;
  reg [OP_W-1:0] ing_adm_op_q;
  reg [PART_W-1:0] ing_adm_part_q;
  reg [NS-1:0] ing_admit_q;
  reg [NS*MAX_PARTS-1:0] ing_offer_q;
  reg [HSEQ_W-1:0] ing_hseq_q;

  wire [NS-1:0] ing_elig = chk_valid & ~ing_admit_q;
  wire ing_queue_room = (hnq_free > {{(HNQ_CNT_W - 1) {1'b0}}, ing_adm_valid_q});
  wire [NP-1:0] ing_part_req;
  wire [NP-1:0] ing_gnt;
  wire [NP*NS-1:0] ing_pick;
  wire [NS*MAX_PARTS-1:0] ing_offer_d;
  reg [NS-1:0] ing_sel;
  reg [SIDX_W-1:0] ing_sel_idx;
  reg [PART_W-1:0] ing_sel_part;
  reg [OP_W-1:0] ing_sel_op;

  // Sources that may load next cycle: empty now, just admitted, or about to be admitted.
  // Only one held source can be admitted per cycle, so the held ones together cost one
  // unit of credit however many of them are offered.
  wire [NS-1:0] ing_cand_empty = ~hold | ing_admit_q;
  wire [NS-1:0] ing_cand_held = ing_elig;

  // Per-partition credit, load offers and source choice
  genvar gp;
  genvar gs;
  generate
    for (gp = 0; gp < MAX_PARTS; gp = gp + 1) begin : g_part
      if (gp < NP) begin : g_on
        reg [SIDX_W-1:0] load_ptr_q;
        reg [SIDX_W-1:0] rr_ptr_q;
        reg [NS-1:0] member;
        reg [NS-1:0] offered;
        reg [NS-1:0] offer_now;
        reg [SIDX_W-1:0] load_ptr_d;
        reg [CNT_W:0] cost;
        reg any_held;
        reg any_left;
        integer r;
        integer s;

        wire [QUOTA_W-1:0] quota = cfg_hnq_quota[gp*QUOTA_W+:QUOTA_W];
        wire [HNQ_CNT_W-1:0] occ = hnq_occ[gp*HNQ_CNT_W+:HNQ_CNT_W];
        wire inflight = ing_adm_valid_q & (ing_adm_part_q == gp[PART_W-1:0]);
        wire [CRED_W-1:0] occ_eff = {{(CRED_W - HNQ_CNT_W) {1'b0}}, occ} + {{(CRED_W - 1) {1'b0}}, inflight};
        wire room = (occ_eff < {{(CRED_W - QUOTA_W) {1'b0}}, quota});

        always @(*) begin
          for (s = 0; s < NS; s = s + 1) begin
            member[s] = (hold_part[s*PART_W+:PART_W] == gp[PART_W-1:0]);
            offer_now[s] = ing_offer_q[s*MAX_PARTS+gp];
          end
        end

        // Credit left after the offers still open this cycle
        wire [CNT_W-1:0] held = popcount(hold & ~ing_admit_q & member);
        wire [CNT_W-1:0] open_offers = popcount(offer_now);
        wire [CRED_W-1:0] used = occ_eff + {{(CRED_W - CNT_W) {1'b0}}, held} + {{(CRED_W - CNT_W) {1'b0}}, open_offers};
        wire [CRED_W-1:0] credit = {{(CRED_W - QUOTA_W) {1'b0}}, quota} - used;
        wire credit_neg = credit[CRED_W-1];
        wire credit_big = (credit[CRED_W-2:0] > BUDGET_MAX);
        wire [CNT_W:0] budget = credit_neg ? {(CNT_W + 1) {1'b0}} : (credit_big ? BUDGET_MAX[CNT_W:0] : credit[CNT_W:0]);

        // Offers in rotating order from load_ptr_q
        always @(*) begin
          offered = {NS{1'b0}};
          cost = {(CNT_W + 1) {1'b0}};
          any_held = 1'b0;
          any_left = 1'b0;
          load_ptr_d = load_ptr_q;
          s = {{(32 - SIDX_W) {1'b0}}, load_ptr_q};
          for (r = 0; r < NS; r = r + 1) begin
            cost = cost + {{CNT_W{1'b0}}, ing_cand_empty[s]};
            if (ing_cand_held[s] && !ing_cand_empty[s] && !any_held) begin
              cost = cost + 1'b1;
              any_held = 1'b1;
            end
            if (ing_cand_empty[s] || ing_cand_held[s]) begin
              if (cost <= budget) begin
                offered[s] = 1'b1;
                load_ptr_d = next_src(s[SIDX_W-1:0]);
              end else begin
                any_left = 1'b1;
              end
            end
            s = (s == NS - 1) ? 0 : s + 1;
          end
          if (!any_left) begin
            load_ptr_d = load_ptr_q;
          end
        end

        // Admission request and round-robin source
        wire [NS-1:0] ready_src = ing_elig & member;
        wire [NS-1:0] upper = ready_src & ({NS{1'b1}} << rr_ptr_q);
        wire [NS-1:0] pool = (|upper) ? upper : ready_src;
        assign ing_pick[gp*NS+:NS] = pool & (~pool + 1'b1);
        assign ing_part_req[gp] = room & ing_queue_room & (|ready_src);

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            load_ptr_q <= {SIDX_W{1'b0}};
            rr_ptr_q   <= {SIDX_W{1'b0}};
          end else begin
            load_ptr_q <= load_ptr_d;
            if (ing_gnt[gp]) begin
              rr_ptr_q <= next_src(ing_sel_idx);
            end
          end
        end

        for (gs = 0; gs < NS; gs = gs + 1) begin : g_offer
          assign ing_offer_d[gs*MAX_PARTS+gp] = offered[gs];
        end
      end else begin : g_off
        for (gs = 0; gs < NS; gs = gs + 1) begin : g_offer
          assign ing_offer_d[gs*MAX_PARTS+gp] = 1'b0;
        end
      end
    end
  endgenerate

  // Partition choice
  dsy_wfq #(
      .N(NP),
      .COST_W(2)
  ) u_wfq (
      .clk(clk),
      .rst_n(rst_n),
      .req(ing_part_req),
      .cost({NP{2'd1}}),
      .weight(cfg_ing_weight[NP*WEIGHT_W-1:0]),
      .gnt(ing_gnt),
      .take(|ing_gnt)
  );

  // Chosen source and its chunk
  integer i;
  always @(*) begin
    ing_sel = {NS{1'b0}};
    for (i = 0; i < NP; i = i + 1) begin
      ing_sel = ing_sel | ({NS{ing_gnt[i]}} & ing_pick[i*NS+:NS]);
    end
    ing_sel_idx  = {SIDX_W{1'b0}};
    ing_sel_part = {PART_W{1'b0}};
    ing_sel_op   = {OP_W{1'b0}};
    for (i = 0; i < NS; i = i + 1) begin
      ing_sel_idx  = ing_sel_idx | ({SIDX_W{ing_sel[i]}} & i[SIDX_W-1:0]);
      ing_sel_part = ing_sel_part | ({PART_W{ing_sel[i]}} & hold_part[i*PART_W+:PART_W]);
      ing_sel_op   = ing_sel_op | ({OP_W{ing_sel[i]}} & chk_op[i*OP_W+:OP_W]);
    end
  end

  // Host-write sequence
  wire ing_hio_write = ing_sel[SRC_HIO] & (ing_sel_op[OP_CODE_LO+:OPC_W] == OPC_WRITE);
  reg [OP_W-1:0] ing_adm_op_d;
  always @(*) begin
    ing_adm_op_d = ing_sel_op;
    ing_adm_op_d[OP_HWR] = ing_hio_write;
    ing_adm_op_d[OP_HSEQ_LO+:HSEQ_W] = ing_hio_write ? ing_hseq_q : {HSEQ_W{1'b0}};
  end

  // Control state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_adm_valid_q <= 1'b0;
      ing_adm_part_q <= {PART_W{1'b0}};
      ing_admit_q <= {NS{1'b0}};
      ing_offer_q <= {(NS * MAX_PARTS) {1'b0}};
      ing_hseq_q <= {HSEQ_W{1'b0}};
    end else begin
      ing_adm_valid_q <= |ing_gnt;
      ing_adm_part_q <= ing_sel_part;
      ing_admit_q <= ing_sel;
      ing_offer_q <= ing_offer_d;
      if (ing_hio_write) begin
        ing_hseq_q <= ing_hseq_q + 1'b1;
      end
    end
  end

  // Admitted chunk
  always @(posedge clk) begin
    if (|ing_gnt) begin
      ing_adm_op_q <= ing_adm_op_d;
    end
  end

  assign load_ok = ing_offer_q;
  assign chk_admit = ing_admit_q;
  assign adm_valid = ing_adm_valid_q;
  assign adm_op = ing_adm_op_q;

endmodule
