// Proof harness of the ingress arbiter with abstract ports and ordering-queue occupancy
module dsy_ingress_fv #(
    parameter int NUM_PORTS = 1
) (
    input logic clk,
    input logic rst_n,
    input logic [7:0] quota_in[2],
    input logic [7:0] weight_in[2],
    input logic [NUM_PORTS+2:0] want_load,
    input logic [NUM_PORTS+2:0] want_part,
    input logic [NUM_PORTS+2:0] want_write,
    input logic [NUM_PORTS+2:0] two_beat,
    input logic [NUM_PORTS+2:0] second_beat,
    input logic [1:0] commit,
    input logic [1:0] to_pool,
    input logic [1:0] from_pool
);

  localparam int CAPACITY_KIB = 1024;
  localparam int NUM_WAYS = 16;
  localparam int NUM_MSHRS = 128;
  localparam int NUM_PARTS = 2;

`include "dsy_params.vh"
`include "dsy_defs.vh"

  // One bit per source: the ports, the copy engine, host I/O and host requests
  localparam int NS = NUM_SRCS;
  localparam int CAP = 3;
  localparam int COMMIT_WAIT = 3;

  // Mode: the liveness check runs with equal weights and quotas fixed to the queue
  // size, the safety check with any
  `ifdef INGRESS_LIVENESS
  localparam bit LIVENESS = 1'b1;
  `else
  localparam bit LIVENESS = 1'b0;
  `endif

  logic [MAX_PARTS*WEIGHT_W-1:0] cfg_ing_weight;
  logic [MAX_PARTS*QUOTA_W-1:0] cfg_hnq_quota;
  logic [NS-1:0] hold;
  logic [NS*PART_W-1:0] hold_part;
  logic [NS*MAX_PARTS-1:0] load_ok;
  logic [NS-1:0] chk_valid;
  logic [NS*OP_W-1:0] chk_op;
  logic [NS-1:0] chk_admit;
  logic [MAX_PARTS*HNQ_CNT_W-1:0] hnq_occ;
  logic [HNQ_CNT_W-1:0] hnq_free;
  logic adm_valid;
  logic [OP_W-1:0] adm_op;

  dsy_ingress #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS),
      .NUM_PARTS(NUM_PARTS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_ing_weight(cfg_ing_weight),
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

  // Reset once at the start
  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;
  always_comb if (init) assume (!rst_n);
  always_comb if (!init) assume (rst_n);

  // Configuration held constant after reset
  logic [7:0] quota_q[2];
  logic [7:0] weight_q[2];
  always_ff @(posedge clk) begin
    quota_q <= quota_in;
    weight_q <= weight_in;
  end
  always_comb begin
    if (!init) begin
      assume (quota_in == quota_q);
      assume (weight_in == weight_q);
    end
    cfg_hnq_quota = '0;
    cfg_ing_weight = '0;
    for (int p = 0; p < 2; p++) begin
      cfg_hnq_quota[p*QUOTA_W+:QUOTA_W] = LIVENESS ? QUOTA_W'(CAP) : quota_in[p];
      cfg_ing_weight[p*WEIGHT_W+:WEIGHT_W] = LIVENESS ? WEIGHT_W'(1) : weight_in[p];
    end
  end

  // Ports: one holding register each, loading only with load_ok
  logic [NS-1:0] full;
  logic [NS-1:0] part_q;
  logic [NS-1:0] write_q;
  for (genvar gs = 0; gs < NS; gs++) begin : g_src
    wire may_load = (!hold[gs] || chk_admit[gs]) && want_load[gs] && load_ok[gs*MAX_PARTS+want_part[gs]];
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold[gs] <= 1'b0;
        full[gs] <= 1'b0;
        part_q[gs] <= 1'b0;
        write_q[gs] <= 1'b0;
      end else if (may_load) begin
        hold[gs] <= 1'b1;
        full[gs] <= !two_beat[gs];
        part_q[gs] <= want_part[gs];
        write_q[gs] <= want_write[gs];
      end else if (chk_admit[gs]) begin
        hold[gs] <= 1'b0;
        full[gs] <= 1'b0;
      end else if (hold[gs] && second_beat[gs]) begin
        full[gs] <= 1'b1;
      end
    end
    always_comb begin
      chk_valid[gs] = hold[gs] && full[gs];
      hold_part[gs*PART_W+:PART_W] = PART_W'(part_q[gs]);
      chk_op[gs*OP_W+:OP_W] = '0;
      chk_op[gs*OP_W+OP_PART_LO+:PART_W] = PART_W'(part_q[gs]);
      chk_op[gs*OP_W+OP_SRC_LO+:SRC_W] = SRC_W'(gs);
      chk_op[gs*OP_W+OP_CODE_LO+:OPC_W] = write_q[gs] ? OPC_WRITE : OPC_READ;
    end
  end

  // Ordering queue: admissions count from the next cycle, commits are free but come
  // within COMMIT_WAIT cycles while a partition has entries. An entry may also move to the
  // recall-wait pool, up to the partition's share, and stays there until it leaves the
  // queue. The liveness check leaves the pool out.
  logic [HNQ_CNT_W-1:0] occ[2];
  logic [HNQ_CNT_W-1:0] pool[2];
  logic [HNQ_CNT_W-1:0] share[2];
  logic [3:0] idle_cnt[2];
  for (genvar gp = 0; gp < 2; gp++) begin : g_queue
    wire [QUOTA_W-1:0] quota = cfg_hnq_quota[gp*QUOTA_W+:QUOTA_W];
    wire add = adm_valid && adm_op[OP_PART_LO+:PART_W] == gp;
    wire sub = commit[gp] && occ[gp] != 0;
    wire enter = !LIVENESS && to_pool[gp] && !sub && occ[gp] != 0 && pool[gp] < share[gp];
    wire leave = !LIVENESS && from_pool[gp] && pool[gp] != 0;
    assign share[gp] = (quota < 8) ? HNQ_CNT_W'(1) : HNQ_CNT_W'(quota >> 2);
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        occ[gp] <= '0;
        pool[gp] <= '0;
        idle_cnt[gp] <= '0;
      end else begin
        occ[gp] <= occ[gp] + HNQ_CNT_W'(add) - HNQ_CNT_W'(sub) - HNQ_CNT_W'(enter);
        pool[gp] <= pool[gp] + HNQ_CNT_W'(enter) - HNQ_CNT_W'(leave);
        idle_cnt[gp] <= (occ[gp] == 0 || sub) ? '0 : idle_cnt[gp] + 1'b1;
      end
    end
    always_comb if (LIVENESS && idle_cnt[gp] >= COMMIT_WAIT) assume (commit[gp]);
  end
  always_comb begin
    hnq_occ = '0;
    hnq_occ[0+:HNQ_CNT_W] = occ[0];
    hnq_occ[HNQ_CNT_W+:HNQ_CNT_W] = occ[1];
    hnq_free = HNQ_CNT_W'(CAP) - occ[0] - occ[1] - pool[0] - pool[1];
  end

  // Quota: a partition holds at most its quota in occupancy, in flight and in the port
  // registers
  logic [NS-1:0] valid_q;
  int count[2];
  always_ff @(posedge clk) valid_q <= chk_valid;
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      count[p] = int'(occ[p]) + int'(adm_valid && adm_op[OP_PART_LO+:PART_W] == p);
      for (int s = 0; s < NS; s++) count[p] += int'(hold[s] && !chk_admit[s] && part_q[s] == p);
    end
  end

  // Safety: capacity, quota, one admission, admitted chunk was complete
  always_comb begin
    if (rst_n && !init) begin
      assert (occ[0] + occ[1] + pool[0] + pool[1] <= CAP);
      assert ((chk_admit & (chk_admit - 1'b1)) == '0);
      assert ((chk_admit & ~valid_q) == '0);
      assert (adm_valid == (chk_admit != '0));
      for (int p = 0; p < 2; p++) begin
        assert (count[p] <= int'(cfg_hnq_quota[p*QUOTA_W+:QUOTA_W]));

        // Induction aid
        assert (pool[p] <= share[p]);
      end
    end
  end

  // Work conserving: a complete chunk whose partition and queue have room is admitted
  logic any_ready;
  logic any_ready_q;
  always_comb begin
    any_ready = 1'b0;
    for (int s = 0; s < NS; s++) begin
      automatic int p = part_q[s];
      automatic int used = int'(occ[p]) + int'(adm_valid && adm_op[OP_PART_LO+:PART_W] == p);
      if (chk_valid[s] && !chk_admit[s] && used < cfg_hnq_quota[p*QUOTA_W+:QUOTA_W] &&
          int'(hnq_free) > int'(adm_valid)) begin
        any_ready = 1'b1;
      end
    end
  end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) any_ready_q <= 1'b0;
    else any_ready_q <= any_ready;
  end
  always_comb if (rst_n && !init) assert (!any_ready_q || adm_valid);

  // Liveness: while a complete chunk waits, at most WAIT_BOUND other chunks are admitted.
  // Its own partition is granted again after at most two grants to the other one, and
  // round robin reaches it within two grants of its partition.
  localparam int WAIT_BOUND = 8;
  logic [4:0] wait_cnt[NS];
  for (genvar gs = 0; gs < NS; gs++) begin : g_wait
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) wait_cnt[gs] <= '0;
      else if (!chk_valid[gs] || chk_admit[gs]) wait_cnt[gs] <= '0;
      else if (adm_valid) wait_cnt[gs] <= wait_cnt[gs] + 1'b1;
    end
    always_comb if (LIVENESS && rst_n) assert (wait_cnt[gs] <= WAIT_BOUND);
  end

endmodule
