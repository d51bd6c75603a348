module tb_repl;

  localparam int CASES = 4;
  localparam int WATCHDOG_CYCLES = 2000000;

  logic clk = 1'b0;
  int seed = 1;
  logic start = 1'b0;
  logic [CASES-1:0] done;
  int errors[CASES];
  int checks[CASES];

  // only paces the watchdog, the unit is combinational
  always #5 clk = ~clk;

  tb_repl_case #(
      .WAYS(4)
  ) u_ways4 (
      .seed  (seed),
      .start (start),
      .done  (done[0]),
      .errors(errors[0]),
      .checks(checks[0])
  );
  tb_repl_case #(
      .WAYS(5)
  ) u_ways5 (
      .seed  (seed),
      .start (start),
      .done  (done[1]),
      .errors(errors[1]),
      .checks(checks[1])
  );
  tb_repl_case #(
      .WAYS(8)
  ) u_ways8 (
      .seed  (seed),
      .start (start),
      .done  (done[2]),
      .errors(errors[2]),
      .checks(checks[2])
  );
  tb_repl_case #(
      .WAYS(16)
  ) u_ways16 (
      .seed  (seed),
      .start (start),
      .done  (done[3]),
      .errors(errors[3]),
      .checks(checks[3])
  );

  initial begin
    int total_errors;
    total_errors = 0;
    void'($value$plusargs("seed=%d", seed));
    $display("tb_repl seed %0d", seed);
    start = 1'b1;
    wait (&done);
    for (int i = 0; i < CASES; i++) begin
      $display("case %0d: %0d vectors checked, %0d errors", i, checks[i], errors[i]);
      total_errors += errors[i];
    end
    if (total_errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED: %0d errors", total_errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: testbench did not finish in %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
