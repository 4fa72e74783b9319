// Unit testbench of the ingress arbiter with port and ordering-queue models
module tb_ingress;

  localparam int CAPACITY_KIB = 1024;
  localparam int NUM_WAYS = 16;
  localparam int NUM_PORTS = 8;
  localparam int NUM_MSHRS = 128;
  localparam int NUM_PARTS = 8;

`include "dsy_params.vh"
`include "dsy_defs.vh"

  localparam int NS = NUM_SRCS;
  localparam int WAIT_LIMIT = 2000;

  logic clk;
  logic rst_n;
  logic [MAX_PARTS*WEIGHT_W-1:0] cfg_ing_weight;
  logic [MAX_PARTS*QUOTA_W-1:0] cfg_hnq_quota;
  logic [NS-1:0] hold;
  logic [NS*PART_W-1:0] hold_part;
  wire [NS*MAX_PARTS-1:0] load_ok;
  logic [NS-1:0] chk_valid;
  logic [NS*OP_W-1:0] chk_op;
  wire [NS-1:0] chk_admit;
  logic [MAX_PARTS*HNQ_CNT_W-1:0] hnq_occ;
  logic [HNQ_CNT_W-1:0] hnq_free;
  wire adm_valid;
  wire [OP_W-1:0] adm_op;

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

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Test knobs
  int load_pct;
  int two_beat_pct;
  int write_pct;
  int commit_min;
  int commit_max;
  int capacity;
  int part_of_src[NS];
  bit fixed_parts;
  int parts_used;

  // Port model
  bit src_hold[NS];
  bit src_complete[NS];
  int src_part[NS];
  logic [OP_W-1:0] src_op[NS];
  int src_rid[NS];
  int src_wait[NS];
  logic [OP_W-1:0] loaded[NS][$];
  longint loads[NS];

  // Queue model: commit cycle of every entry by partition
  longint entry_due[MAX_PARTS][$];
  int occ[MAX_PARTS];
  int next_part[NS];

  // Scoreboard
  longint cycles;
  longint admitted[MAX_PARTS];
  longint total_admitted;
  int hseq_next;
  bit settled[MAX_PARTS];
  int quota_prev[MAX_PARTS];

  function automatic int quota_of(int p);
    return cfg_hnq_quota[p*QUOTA_W+:QUOTA_W];
  endfunction

  function automatic logic [OP_W-1:0] make_op(int s, int p);
    logic [OP_W-1:0] op;
    op = '0;
    for (int w = 0; w < OP_W / 32 + 1; w++) op[w*32+:32] = $urandom;
    op[OP_CODE_LO+:OPC_W] = ($urandom_range(99) < write_pct) ? OPC_WRITE : OPC_READ;
    op[OP_SRC_LO+:SRC_W] = SRC_W'(s);
    op[OP_PART_LO+:PART_W] = PART_W'(p);
    op[OP_RID_LO+:RID_W] = RID_W'(src_rid[s]);
    return op;
  endfunction

  task automatic model_reset();
    for (int s = 0; s < NS; s++) begin
      src_hold[s] = 0;
      src_complete[s] = 0;
      src_part[s] = 0;
      src_rid[s] = 0;
      src_wait[s] = 0;
      loaded[s].delete();
      loads[s] = 0;
      next_part[s] = fixed_parts ? part_of_src[s] : $urandom_range(parts_used - 1);
    end
    for (int p = 0; p < MAX_PARTS; p++) begin
      entry_due[p].delete();
      occ[p] = 0;
      admitted[p] = 0;
      settled[p] = 1;
      quota_prev[p] = quota_of(p);
    end
    total_admitted = 0;
    hseq_next = 0;
    cycles = 0;
  endtask

  task automatic drive_outputs();
    int total;
    total = 0;
    for (int s = 0; s < NS; s++) begin
      hold[s] <= src_hold[s];
      hold_part[s*PART_W+:PART_W] <= PART_W'(src_part[s]);
      chk_valid[s] <= src_hold[s] && src_complete[s];
      chk_op[s*OP_W+:OP_W] <= src_op[s];
    end
    for (int p = 0; p < MAX_PARTS; p++) begin
      hnq_occ[p*HNQ_CNT_W+:HNQ_CNT_W] <= HNQ_CNT_W'(occ[p]);
      total += occ[p];
    end
    hnq_free <= HNQ_CNT_W'(capacity - total);
  endtask

  // Chunks counted against partition p: held in ports (in flight included) and queued
  function automatic int charged(int p);
    int n = occ[p];
    for (int s = 0; s < NS; s++) if (src_hold[s] && src_part[s] == p) n++;
    return n;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      int total_occ;
      cycles++;

      // Queue: due entries commit
      for (int p = 0; p < MAX_PARTS; p++) begin
        while (entry_due[p].size() > 0 && entry_due[p][0] <= cycles) begin
          void'(entry_due[p].pop_front());
          occ[p]--;
        end
      end

      // Admission against the scoreboard
      if (adm_valid) begin
        automatic int s = adm_op[OP_SRC_LO+:SRC_W];
        logic [OP_W-1:0] expect_op;
        bit host_write;
        if (s >= NS || !chk_admit[s]) $fatal(1, "cycle %0d: admission from source %0d not signalled", cycles, s);
        if (loaded[s].size() == 0) $fatal(1, "cycle %0d: source %0d admitted with nothing loaded", cycles, s);
        expect_op = loaded[s].pop_front();
        host_write = (s == SRC_HIO) && (expect_op[OP_CODE_LO+:OPC_W] == OPC_WRITE);
        expect_op[OP_HWR] = host_write;
        expect_op[OP_HSEQ_LO+:HSEQ_W] = host_write ? HSEQ_W'(hseq_next) : '0;
        if (host_write) hseq_next = (hseq_next + 1) % (1 << HSEQ_W);
        if (adm_op !== expect_op) $fatal(1, "cycle %0d: source %0d admitted the wrong chunk", cycles, s);
        if (!src_hold[s] || !src_complete[s]) $fatal(1, "cycle %0d: source %0d admitted while not holding", cycles, s);
        begin
          automatic int p = expect_op[OP_PART_LO+:PART_W];
          occ[p]++;
          entry_due[p].push_back(cycles + $urandom_range(commit_max, commit_min));
          entry_due[p].sort();
          admitted[p]++;
        end
        total_admitted++;
        src_hold[s] = 0;
        total_occ = 0;
        for (int p = 0; p < MAX_PARTS; p++) total_occ += occ[p];
        if (total_occ > capacity) $fatal(1, "cycle %0d: queue holds %0d of %0d", cycles, total_occ, capacity);
      end else if (chk_admit != '0) begin
        $fatal(1, "cycle %0d: chk_admit without adm_valid", cycles);
      end

      // Ports: finish second beats, then load where load_ok allows
      for (int s = 0; s < NS; s++) begin
        if (src_hold[s]) begin
          src_wait[s]++;
          if (src_wait[s] > WAIT_LIMIT) $fatal(1, "cycle %0d: source %0d held a chunk for %0d cycles", cycles, s, WAIT_LIMIT);
          if (!src_complete[s] && $urandom_range(1) == 0) src_complete[s] = 1;
        end
        if ((!src_hold[s] || chk_admit[s]) && $urandom_range(99) < load_pct) begin
          automatic int p = next_part[s];
          if (load_ok[s*MAX_PARTS+p]) begin
            next_part[s] = fixed_parts ? part_of_src[s] : $urandom_range(parts_used - 1);
            src_hold[s] = 1;
            src_complete[s] = ($urandom_range(99) >= two_beat_pct);
            src_part[s] = p;
            src_op[s] = make_op(s, p);
            src_rid[s] = (src_rid[s] + 1) % (1 << RID_W);
            src_wait[s] = 0;
            loaded[s].push_back(src_op[s]);
            loads[s]++;
          end
        end
      end

      drive_outputs();
    end
  end

  // Quota check on the state the ingress sees this cycle; exact unless a lowered quota
  // has not yet been drained
  always @(negedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < MAX_PARTS; p++) begin
        automatic int n = charged(p);
        if (quota_of(p) < quota_prev[p]) settled[p] = 0;
        quota_prev[p] = quota_of(p);
        if (settled[p] && n > quota_of(p)) begin
          $fatal(1, "cycle %0d: partition %0d has %0d chunks against quota %0d", cycles, p, n, quota_of(p));
        end
        if (!settled[p] && n <= quota_of(p)) settled[p] = 1;
      end
    end
  end

  task automatic set_weights(input int w[MAX_PARTS]);
    for (int p = 0; p < MAX_PARTS; p++) cfg_ing_weight[p*WEIGHT_W+:WEIGHT_W] = WEIGHT_W'(w[p]);
  endtask

  task automatic set_quotas(input int q[MAX_PARTS]);
    for (int p = 0; p < MAX_PARTS; p++) cfg_hnq_quota[p*QUOTA_W+:QUOTA_W] = QUOTA_W'(q[p]);
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    model_reset();
    drive_outputs();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Every loaded chunk must leave once the ports stop loading
  task automatic drain();
    int pending;
    load_pct = 0;
    repeat (WAIT_LIMIT) begin
      @(posedge clk);
      pending = 0;
      for (int s = 0; s < NS; s++) pending += loaded[s].size();
      if (pending == 0) break;
    end
    if (pending != 0) $fatal(1, "%0d chunks never admitted", pending);
  endtask

  task automatic check_shares(input int w[MAX_PARTS], input int parts, input real tolerance);
    real wsum = 0.0;
    for (int p = 0; p < parts; p++) wsum += w[p];
    for (int p = 0; p < parts; p++) begin
      real share = real'(admitted[p]) / total_admitted;
      real expect_share = w[p] / wsum;
      $display("partition %0d weight %0d admitted %0d share %0.4f expected %0.4f", p, w[p],
               admitted[p], share, expect_share);
      if (share > expect_share * (1.0 + tolerance) || share < expect_share * (1.0 - tolerance)) begin
        $fatal(1, "partition %0d share %0.4f, expected %0.4f", p, share, expect_share);
      end
    end
  endtask

  initial begin
    string test;
    int w[MAX_PARTS];
    int q[MAX_PARTS];
    if (!$value$plusargs("test=%s", test)) test = "basic";

    load_pct = 60;
    two_beat_pct = 20;
    write_pct = 50;
    commit_min = 2;
    commit_max = 12;
    capacity = HNQ_ENTRIES;
    fixed_parts = 0;
    parts_used = NUM_PARTS;
    for (int s = 0; s < NS; s++) part_of_src[s] = s % 4;
    w = '{default: 1};
    q = '{default: HNQ_ENTRIES / NUM_PARTS};
    set_weights(w);
    set_quotas(q);

    case (test)
      // Random traffic with ample credit
      "basic": begin
        reset_dut();
        repeat (20000) @(posedge clk);
        drain();
        if (total_admitted < 8000) $fatal(1, "only %0d admissions", total_admitted);
      end

      // Weighted admission, 4:2:1:1 with every partition backlogged
      "shares": begin
        w = '{4, 2, 1, 1, 1, 1, 1, 1};
        q = '{40, 40, 40, 40, 0, 0, 0, 0};
        set_weights(w);
        set_quotas(q);
        load_pct = 100;
        two_beat_pct = 0;
        fixed_parts = 1;
        foreach (part_of_src[s]) part_of_src[s] = s % 4;
        reset_dut();
        repeat (500) @(posedge clk);
        for (int p = 0; p < MAX_PARTS; p++) admitted[p] = 0;
        total_admitted = 0;
        repeat (40000) @(posedge clk);
        check_shares(w, 4, 0.02);
        drain();
      end

      // Scarce credit: small quotas shared by many sources, and no source may starve
      "scarce": begin
        q = '{1, 2, 3, 1, 2, 3, 1, 2};
        set_quotas(q);
        load_pct = 100;
        commit_min = 4;
        commit_max = 20;
        reset_dut();
        repeat (30000) @(posedge clk);
        begin
          automatic longint mean = 0;
          for (int s = 0; s < NS; s++) mean += loads[s];
          mean /= NS;
          for (int s = 0; s < NS; s++) begin
            $display("source %0d loads %0d (mean %0d)", s, loads[s], mean);
            if (loads[s] < mean / 2) $fatal(1, "source %0d starved: %0d loads", s, loads[s]);
          end
        end
        drain();
      end

      // A small queue that fills: admission must wait for free entries
      "queue_full": begin
        capacity = 6;
        q = '{default: 20};
        set_quotas(q);
        load_pct = 100;
        commit_min = 10;
        commit_max = 30;
        reset_dut();
        repeat (20000) @(posedge clk);
        drain();
      end

      // Quotas rewritten under traffic, including below the current count
      "quota_change": begin
        load_pct = 90;
        commit_min = 5;
        commit_max = 25;
        reset_dut();
        repeat (40) begin
          repeat ($urandom_range(800, 100)) @(posedge clk);
          @(negedge clk);
          for (int p = 0; p < NUM_PARTS; p++) q[p] = $urandom_range(24);
          set_quotas(q);
        end
        q = '{default: 4};
        set_quotas(q);
        drain();
      end

      // Reset in mid-traffic, then a load in the first cycle it is allowed
      "reset": begin
        load_pct = 90;
        reset_dut();
        repeat (3000) @(posedge clk);
        @(negedge clk);
        reset_dut();
        @(posedge clk);
        if (load_ok != '0) $fatal(1, "load_ok in the first cycle after reset");
        load_pct = 100;
        repeat (3000) @(posedge clk);
        if (total_admitted < 1000) $fatal(1, "only %0d admissions after reset", total_admitted);
        drain();
      end

      default: $fatal(1, "unknown test %s", test);
    endcase

    $display("PASS %s (%0d admissions)", test, total_admitted);
    $finish;
  end

endmodule
