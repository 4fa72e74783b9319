// Unit testbench of the atomic ALU against the generated vectors
module tb_atomic_alu;

  localparam int LATENCY = 4;

  typedef struct {
    logic [3:0]  aop;
    logic [2:0]  atype;
    logic [2:0]  offset;
    logic [63:0] old_word;
    logic [63:0] operand;
    logic [63:0] cmp;
    logic [63:0] expected;
    string       name;
  } vector_t;

  logic clk;
  logic rst_n;
  logic in_valid;
  logic [3:0] in_aop;
  logic [2:0] in_atype;
  logic [2:0] in_offset;
  logic [63:0] in_old;
  logic [63:0] in_operand;
  logic [63:0] in_cmp;
  wire out_valid;
  wire [63:0] out_word;

  dsy_atomic_alu u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_aop(in_aop),
      .in_atype(in_atype),
      .in_offset(in_offset),
      .in_old(in_old),
      .in_operand(in_operand),
      .in_cmp(in_cmp),
      .out_valid(out_valid),
      .out_word(out_word)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  vector_t vectors[$];
  vector_t pending[$];
  int errors;
  int checked;
  int issued;
  bit flushing;

  // Vector file
  task automatic load_vectors(string path);
    int fd;
    string line;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open vector file %s", path);
    while ($fgets(line, fd) > 0) begin
      vector_t v;
      int n;
      if (line.len() < 2 || line[0] == "#") continue;
      n = $sscanf(line, "%h %h %h %h %h %h %h %s", v.aop, v.atype, v.offset, v.old_word,
                  v.operand, v.cmp, v.expected, v.name);
      if (n != 8) $fatal(1, "unparsed vector line: %s", line);
      vectors.push_back(v);
    end
    $fclose(fd);
    if (vectors.size() == 0) $fatal(1, "no vectors in %s", path);
    $display("%0d vectors loaded from %s", vectors.size(), path);
  endtask

  // Result check
  always @(posedge clk) begin : check
    vector_t v;
    if (rst_n && out_valid) begin
      if (pending.size() == 0) begin
        $display("ERROR: result %h with no operation outstanding", out_word);
        errors++;
      end else begin
        v = pending.pop_front();
        checked++;
        if (out_word !== v.expected) begin
          errors++;
          if (errors <= 20)
            $display("ERROR: %s offset %0d: old %h operand %h cmp %h gave %h, expected %h", v.name,
                   v.offset, v.old_word, v.operand, v.cmp, out_word, v.expected);
        end
      end
    end
  end

  // Stimulus changes at the falling edge, so every operation is sampled exactly once
  task automatic idle_cycle();
    @(negedge clk);
    in_valid = 1'b0;
    in_aop = 'x;
    in_atype = 'x;
    in_offset = 'x;
    in_old = 'x;
    in_operand = 'x;
    in_cmp = 'x;
  endtask

  task automatic issue(vector_t v);
    @(negedge clk);
    in_valid = 1'b1;
    in_aop = v.aop;
    in_atype = v.atype;
    in_offset = v.offset;
    in_old = v.old_word;
    in_operand = v.operand;
    in_cmp = v.cmp;
    pending.push_back(v);
    issued++;
  endtask

  task automatic run_all(int max_gap);
    for (int i = 0; i < vectors.size(); i++) begin
      issue(vectors[i]);
      repeat ($urandom_range(0, max_gap)) idle_cycle();
    end
    repeat (LATENCY + 2) idle_cycle();
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  string test;
  string path;

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "vectors";
    if (!$value$plusargs("vectors=%s", path)) path = "dv/tests/cases/atomic_alu_vectors.txt";
    load_vectors(path);
    rst_n = 1'b0;
    idle_cycle();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    case (test)
      "vectors": run_all(0);
      "vectors_gaps": begin
        vectors.shuffle();
        run_all(3);
      end
      "reset": begin
        // Operations in flight at reset are dropped, and none may come out afterwards
        for (int i = 0; i < 3; i++) begin
          for (int k = 0; k < 2 + i; k++) issue(vectors[$urandom_range(0, vectors.size() - 1)]);
          idle_cycle();
          rst_n = 1'b0;
          pending.delete();
          @(negedge clk);
          rst_n = 1'b1;
          repeat (LATENCY + 2) idle_cycle();
        end
        // The first cycle after reset takes an operation
        run_all(1);
        do_reset();
        run_all(0);
      end
      default: $fatal(1, "unknown test %s", test);
    endcase

    if (pending.size() != 0) begin
      $display("ERROR: %0d operations never produced a result", pending.size());
      errors++;
    end
    if (checked == 0) $fatal(1, "no result was checked");
    $display("%0d results checked, %0d errors", checked, errors);
    if (errors == 0) $display("PASS %s", test);
    else $display("FAIL %s", test);
    $finish;
  end

  // Watchdog
  initial begin
    #50ms;
    $fatal(1, "watchdog");
  end

endmodule
