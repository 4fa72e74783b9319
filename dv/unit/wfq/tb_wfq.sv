// Unit testbench of the weighted fair scheduler
module tb_wfq;

  localparam int N = 8;
  localparam int COST_W = 2;
  localparam int VT_W = 19;
  localparam int SCALE = 1 << 16;
  localparam longint WATCHDOG = 2_000_000;

  logic clk;
  logic rst_n;
  logic [N-1:0] req;
  logic [N*COST_W-1:0] cost;
  logic [N*8-1:0] weight;
  logic take;
  wire [N-1:0] gnt;

  dsy_wfq #(
      .N(N),
      .COST_W(COST_W)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .req(req),
      .cost(cost),
      .weight(weight),
      .gnt(gnt),
      .take(take)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Reference model state
  int unsigned model_vt[N];
  int unsigned model_res[N];
  int unsigned model_wprev[N];
  longint served[N];
  longint grants_taken;
  longint cycles;
  bit counting;
  bit lut_valid;
  int lut_idx;
  int unsigned lut_weight;

  // Stimulus controls
  int take_pct;
  bit cost_random;
  int cost_fixed;

  function automatic int unsigned eff_weight(int p);
    int unsigned w = weight[p*8+:8];
    return (w == 0) ? 1 : w;
  endfunction

  // a goes ahead of b: smaller virtual time by signed difference
  function automatic bit earlier(int unsigned vt_a, int unsigned vt_b);
    logic [VT_W-1:0] diff = VT_W'(vt_a - vt_b);
    return diff[VT_W-1];
  endfunction

  function automatic bit ahead(int a, int b);
    if (model_vt[a] == model_vt[b]) return a < b;
    return earlier(model_vt[a], model_vt[b]);
  endfunction

  function automatic int model_grant();
    int best = -1;
    for (int p = 0; p < N; p++) begin
      if (req[p] && (best < 0 || ahead(p, best))) best = p;
    end
    return best;
  endfunction

  task automatic model_reset();
    for (int p = 0; p < N; p++) begin
      model_vt[p] = 0;
      model_res[p] = 0;
      model_wprev[p] = 1;
      served[p] = 0;
    end
    grants_taken = 0;
    lut_valid = 0;
    cycles = 0;
    counting = 0;
  endtask

  // Model step and grant check
  always @(posedge clk) begin
    if (rst_n) begin
      int g;
      logic [N-1:0] expect_gnt;
      int unsigned vt_min;
      int unsigned c;
      int unsigned w;
      int unsigned total;
      cycles++;
      if (cycles > WATCHDOG) $fatal(1, "watchdog: %0d cycles", cycles);

      g = model_grant();
      expect_gnt = (g < 0) ? '0 : (N'(1) << g);
      if (gnt !== expect_gnt) begin
        $fatal(1, "cycle %0d: gnt %b, model %b (req %b)", cycles, gnt, expect_gnt, req);
      end

      if (g >= 0) begin
        vt_min = model_vt[g];

        // Used grant, charged at the weight in force
        if (take) begin
          c = (cost[g*COST_W+:COST_W] >= 2) ? 2 : 1;
          w = model_wprev[g];
          total = model_res[g] + c * (SCALE % w);
          model_vt[g] = (model_vt[g] + c * (SCALE / w) + total / w) % (1 << VT_W);
          model_res[g] = total % w;
          grants_taken++;
          if (counting) served[g] += c;
        end

        // Idle requesters catch up
        for (int p = 0; p < N; p++) begin
          if (!req[p] && earlier(model_vt[p], vt_min)) model_vt[p] = vt_min;
        end
      end

      // The looked-up weight replaces the one in force, and a new weight clears the residue
      if (lut_valid) begin
        if (lut_weight != model_wprev[lut_idx]) model_res[lut_idx] = 0;
        model_wprev[lut_idx] = lut_weight;
      end
      lut_valid = 1;
      lut_idx = (cycles - 1) % N;
      lut_weight = eff_weight(lut_idx);
    end
  end

  // Stimulus for the next cycle
  always @(negedge clk) begin
    take <= ($urandom_range(99) < take_pct);
    for (int p = 0; p < N; p++) begin
      cost[p*COST_W+:COST_W] <= cost_random ? COST_W'($urandom_range(2, 1)) : COST_W'(cost_fixed);
    end
  end

  task automatic set_weights(input int unsigned w[N]);
    for (int p = 0; p < N; p++) weight[p*8+:8] = 8'(w[p]);
  endtask

  task automatic run(longint n);
    repeat (n) @(posedge clk);
  endtask

  // Share of every backlogged requester over the counting window. A requester is granted
  // only while it holds the smallest virtual time, so its exact virtual time (residue
  // included) stays within its own largest increment plus one above the smallest. Over the
  // window, S_i/w_i - S_j/w_j therefore moves by less than (inc_i + inc_j + 2) / 2^16,
  // which bounds every share error independently of the window length.
  function automatic real increment(int p, int cost_max);
    return cost_max * (real'(SCALE / eff_weight(p)) + 1.0);
  endfunction

  task automatic check_shares(input logic [N-1:0] backlogged, input int cost_max, input string tag);
    longint total;
    real wsum;
    bit failed;
    total = 0;
    wsum = 0.0;
    failed = 0;
    for (int p = 0; p < N; p++) begin
      if (backlogged[p]) begin
        total += served[p];
        wsum += eff_weight(p);
      end
    end
    if (total < 1000) $fatal(1, "%s: only %0d units served", tag, total);
    for (int p = 0; p < N; p++) begin
      if (backlogged[p]) begin
        real expect_units = total * eff_weight(p) / wsum;
        real error = served[p] - expect_units;
        real bound = 0.0;
        for (int j = 0; j < N; j++) begin
          if (backlogged[j] && j != p) begin
            bound += real'(eff_weight(p)) * eff_weight(j) *
                (increment(p, cost_max) + increment(j, cost_max) + 2.0) / (wsum * SCALE);
          end
        end
        $display("%s: partition %0d weight %0d served %0d expected %0.1f bound %0.2f", tag, p,
                 eff_weight(p), served[p], expect_units, bound);
        if (error > bound || -error > bound) failed = 1;
      end else if (served[p] != 0) begin
        $fatal(1, "%s: idle partition %0d served %0d", tag, p, served[p]);
      end
    end
    if (failed) $fatal(1, "%s: a share is outside its bound", tag);
  endtask

  task automatic open_window();
    for (int p = 0; p < N; p++) served[p] = 0;
    counting = 1;
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    req = '0;
    take = 1'b0;
    cost = '0;
    model_reset();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Long-run share with every requester backlogged
  task automatic test_share(input int unsigned w[N], input int cost_max, input longint length,
                            input string tag);
    set_weights(w);
    reset_dut();
    req = '1;

    // Until the first weight scan is done, grants are charged at weight 1
    run(5000);
    open_window();
    run(length);
    check_shares('1, cost_max, tag);
  endtask

  // A requester returns after a long idle time and must neither starve nor be starved
  task automatic test_idle_return(input int unsigned w_busy, input int unsigned w_back,
                                  input int idle_part, input string tag);
    int unsigned w[N];
    longint start;
    for (int p = 0; p < N; p++) w[p] = 1;
    w[0] = w_busy;
    w[idle_part] = w_back;
    set_weights(w);
    req = '0;
    req[0] = 1'b1;
    run(300_000);

    @(negedge clk);
    req[idle_part] = 1'b1;
    start = cycles;
    open_window();
    while (served[idle_part] == 0) begin
      @(posedge clk);
      if (cycles - start > 4) $fatal(1, "%s: returning partition not granted at once", tag);
    end
    run(4000);
    check_shares(N'(1) | (N'(1) << idle_part), cost_max_of_run(), tag);
    req = '0;
    @(negedge clk);
  endtask

  function automatic int cost_max_of_run();
    return cost_random ? 2 : cost_fixed;
  endfunction

  // Random requests, weights, costs and take, checked cycle by cycle against the model
  task automatic test_churn(longint length);
    int unsigned w[N];
    for (longint i = 0; i < length; i++) begin
      @(negedge clk);
      req = N'($urandom);
      if ($urandom_range(499) == 0) begin
        for (int p = 0; p < N; p++) w[p] = $urandom_range(255);
        set_weights(w);
      end
    end
    if (grants_taken < length / 4) $fatal(1, "churn: only %0d grants", grants_taken);
  endtask

  initial begin
    string test;
    int unsigned w[N];
    if (!$value$plusargs("test=%s", test)) test = "weights_low";
    take_pct = 100;
    cost_random = 0;
    cost_fixed = 1;
    weight = '0;

    case (test)
      "weights_low": begin
        w = '{1, 2, 1, 2, 0, 2, 1, 2};
        test_share(w, 1, 200_000, test);
      end
      "weights_high": begin
        take_pct = 90;
        w = '{254, 255, 254, 255, 255, 254, 255, 254};
        test_share(w, 1, 300_000, test);
      end
      "weights_mixed": begin
        take_pct = 80;
        cost_random = 1;
        w = '{1, 2, 254, 255, 7, 100, 33, 64};
        test_share(w, 2, 300_000, test);
      end
      "cost_two": begin
        cost_fixed = 2;
        w = '{1, 255, 3, 128, 1, 2, 254, 5};
        test_share(w, 2, 200_000, test);
      end
      "idle_return": begin
        cost_fixed = 2;
        reset_dut();
        test_idle_return(1, 1, 5, "idle_return equal");
        test_idle_return(1, 255, 3, "idle_return heavy");
        test_idle_return(255, 1, 7, "idle_return light");
      end
      "churn": begin
        reset_dut();
        take_pct = 70;
        cost_random = 1;
        test_churn(50_000);
      end
      default: $fatal(1, "unknown test %s", test);
    endcase

    $display("PASS %s", test);
    $finish;
  end

endmodule
