// Ordering-queue identifiers, occupancy counts and the recall-wait pool
module dsy_hnq_count (
    clk,
    rst_n,
    cfg_hnq_quota,
    adm_valid,
    adm_part,
    free_any,
    free_idx,
    free_part,
    free_pool,
    pool_enter,
    sback_part,
    new_id,
    count,
    pool_room,
    hnq_occ,
    hnq_free
);

  parameter CAPACITY_KIB = 1024;
  parameter NUM_WAYS = 16;
  parameter NUM_PORTS = 8;
  parameter NUM_MSHRS = 128;

  `include "dsy_params.vh"
  `include "dsy_defs.vh"

  parameter HNQ_DEPTH = HNQ_ENTRIES;

  localparam DEPTH = HNQ_DEPTH;
  localparam POS_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam ID_W = HNQ_W;

  // Recall-wait pool
  localparam POOL_ENTRIES = 16;
  localparam POOL_CNT_W = 5;

  // Clock and reset
  input clk;
  input rst_n;

  // Configuration
  input [MAX_PARTS*QUOTA_W-1:0] cfg_hnq_quota;

  // Admission
  input adm_valid;
  input [PART_W-1:0] adm_part;

  // Entry freed by a done commit, and whether it was in the pool
  input free_any;
  input [HNQ_W-1:0] free_idx;
  input [PART_W-1:0] free_part;
  input free_pool;

  // Entry sent back into the pool, and the partition of the send-back
  input pool_enter;
  input [PART_W-1:0] sback_part;

  // Identifier for the next admission, entries held and room in the pool
  output [ID_W-1:0] new_id;
  output [POS_W:0] count;
  output pool_room;

  // Occupancy by partition, pool entries left out, and free entries
  output [MAX_PARTS*HNQ_CNT_W-1:0] hnq_occ;
  output [HNQ_CNT_W-1:0] hnq_free;

  genvar gk;
  genvar gp;

  reg [POS_W:0] hnq_count_q;
  reg [DEPTH-1:0] hnq_id_used_q;
  reg [HNQ_CNT_W-1:0] hnq_occ_q[0:MAX_PARTS-1];
  reg [HNQ_CNT_W-1:0] hnq_free_q;
  reg [POOL_CNT_W-1:0] hnq_pool_cnt_q;
  reg [POOL_CNT_W-1:0] hnq_pool_part_q[0:MAX_PARTS-1];

  // Lowest unused identifier
  reg [DEPTH-1:0] id_before;
  always @(*) begin : before_or
    integer step;
    id_before = ~hnq_id_used_q;
    for (step = 1; step < DEPTH; step = step * 2) begin
      id_before = id_before | (id_before << step);
    end
  end
  wire [DEPTH-1:0] new_id_oh = ~hnq_id_used_q & ~(id_before << 1);

  reg [ID_W-1:0] new_id_enc;
  always @(*) begin : id_enc
    integer i;
    new_id_enc = {ID_W{1'b0}};
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (new_id_oh[i]) begin
        new_id_enc = new_id_enc | i[ID_W-1:0];
      end
    end
  end
  assign new_id = new_id_enc;

  wire [DEPTH-1:0] adm_id_oh = new_id_oh & {DEPTH{adm_valid}};
  wire [DEPTH-1:0] free_id_oh;
  generate
    for (gk = 0; gk < DEPTH; gk = gk + 1) begin : g_id_free
      assign free_id_oh[gk] = free_any && (free_idx == gk);
    end
  endgenerate

  // Recall-wait pool: at most POOL_ENTRIES entries, and a quarter of its queue quota (at
  // least one) for each partition. Entries enter one per cycle but many can wake together.
  wire [QUOTA_W-1:0] sback_quota = cfg_hnq_quota[sback_part*QUOTA_W+:QUOTA_W];
  wire [QUOTA_W-1:0] sback_share = (sback_quota < 8) ? 1 : (sback_quota >> 2);
  assign pool_room = (hnq_pool_cnt_q < POOL_ENTRIES[POOL_CNT_W-1:0]) &&
      ({{(QUOTA_W - POOL_CNT_W) {1'b0}}, hnq_pool_part_q[sback_part]} < sback_share);

  // A pooled entry leaves the pool when it is freed, and the occupancy counts only the
  // entries outside it
  always @(posedge clk or negedge rst_n) begin : count_seq
    integer i;
    if (!rst_n) begin
      hnq_count_q <= {(POS_W + 1) {1'b0}};
      hnq_id_used_q <= {DEPTH{1'b0}};
      hnq_free_q <= DEPTH[HNQ_CNT_W-1:0];
      hnq_pool_cnt_q <= {POOL_CNT_W{1'b0}};
      for (i = 0; i < MAX_PARTS; i = i + 1) begin
        hnq_occ_q[i] <= {HNQ_CNT_W{1'b0}};
        hnq_pool_part_q[i] <= {POOL_CNT_W{1'b0}};
      end
    end else begin
      hnq_pool_cnt_q <= hnq_pool_cnt_q + {{(POOL_CNT_W - 1) {1'b0}}, pool_enter} -
          {{(POOL_CNT_W - 1) {1'b0}}, free_pool};
      hnq_count_q <= hnq_count_q - {{POS_W{1'b0}}, free_any} + {{POS_W{1'b0}}, adm_valid};
      hnq_id_used_q <= (hnq_id_used_q & ~free_id_oh) | adm_id_oh;
      hnq_free_q <= hnq_free_q + {{(HNQ_CNT_W - 1) {1'b0}}, free_any} -
          {{(HNQ_CNT_W - 1) {1'b0}}, adm_valid};
      for (i = 0; i < MAX_PARTS; i = i + 1) begin
        hnq_occ_q[i] <= hnq_occ_q[i] +
            {{(HNQ_CNT_W - 1) {1'b0}}, adm_valid && (adm_part == i[PART_W-1:0])} -
            {{(HNQ_CNT_W - 1) {1'b0}}, free_any && !free_pool && (free_part == i[PART_W-1:0])} -
            {{(HNQ_CNT_W - 1) {1'b0}}, pool_enter && (sback_part == i[PART_W-1:0])};
        hnq_pool_part_q[i] <= hnq_pool_part_q[i] +
            {{(POOL_CNT_W - 1) {1'b0}}, pool_enter && (sback_part == i[PART_W-1:0])} -
            {{(POOL_CNT_W - 1) {1'b0}}, free_pool && (free_part == i[PART_W-1:0])};
      end
    end
  end

  generate
    for (gp = 0; gp < MAX_PARTS; gp = gp + 1) begin : g_occ
      assign hnq_occ[gp*HNQ_CNT_W+:HNQ_CNT_W] = hnq_occ_q[gp];
    end
  endgenerate
  assign hnq_free = hnq_free_q;
  assign count = hnq_count_q;

endmodule
