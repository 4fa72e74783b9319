// Clock, reset and the per-cycle check of the tile reset harnesses

  reg clk;
  reg rst_n;
  integer reset_errors;
  integer reset_cycle;
  integer unknown_bits;

  initial clk = 1'b0;
  always #5 clk = ~clk;

`define RESET_KNOWN(signal, label) \
  if (^(signal) === 1'bx) begin \
    reset_errors = reset_errors + 1; \
    if (reset_errors <= 20) $display("FAIL cycle %0d: %0s unknown (%b)", reset_cycle, label, signal); \
  end

  // The netlist starts from X. Every input is held at zero, the idle value of each valid,
  // ready and request field, and the harness then gives its configuration inputs legal
  // values. Control outputs must be known in the last reset cycle and every cycle after.
  initial begin
    reset_errors = 0;
    rst_n = 1'b0;
    idle_inputs;
    hold_idle;
    for (reset_cycle = -RESET_CYCLES; reset_cycle < RUN_CYCLES; reset_cycle = reset_cycle + 1) begin
      @(negedge clk);
      if (reset_cycle == 0) rst_n = 1'b1;
      if (reset_cycle >= -1) check_control;
    end
    count_unknown_outputs(unknown_bits);
    $display("%0d output bits unknown after %0d cycles out of reset (data outputs are not checked)",
             unknown_bits, RUN_CYCLES);
    if (reset_errors == 0) $display("PASS");
    else $display("FAIL: %0d unknown control outputs", reset_errors);
    $finish;
  end
