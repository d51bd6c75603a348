module tb_l2sp;

  localparam int CASES = 5;
  localparam int WATCHDOG_CYCLES = 100000;

  logic clk = 1'b0;
  int seed = 1;
  logic start = 1'b0;
  logic [CASES-1:0] done;
  int errors[CASES];

  always #5 clk = ~clk;

  // default, minimum, maximum, mixed and an odd group count
  tb_l2sp_case #(
      .SP_ENTRIES(128),
      .L2_WAYS(8),
      .NDOMAINS(16),
      .CASE_ID(0)
  ) u_default (
      .clk(clk),
      .seed(seed),
      .start(start),
      .done(done[0]),
      .errors(errors[0])
  );
  tb_l2sp_case #(
      .SP_ENTRIES(16),
      .L2_WAYS(4),
      .NDOMAINS(2),
      .CASE_ID(1)
  ) u_minimum (
      .clk(clk),
      .seed(seed),
      .start(start),
      .done(done[1]),
      .errors(errors[1])
  );
  tb_l2sp_case #(
      .SP_ENTRIES(128),
      .L2_WAYS(16),
      .NDOMAINS(16),
      .CASE_ID(2)
  ) u_maximum (
      .clk(clk),
      .seed(seed),
      .start(start),
      .done(done[2]),
      .errors(errors[2])
  );
  tb_l2sp_case #(
      .SP_ENTRIES(32),
      .L2_WAYS(4),
      .NDOMAINS(5),
      .CASE_ID(3)
  ) u_mixed (
      .clk(clk),
      .seed(seed),
      .start(start),
      .done(done[3]),
      .errors(errors[3])
  );
  tb_l2sp_case #(
      .SP_ENTRIES(60),
      .L2_WAYS(5),
      .NDOMAINS(3),
      .CASE_ID(4)
  ) u_odd (
      .clk(clk),
      .seed(seed),
      .start(start),
      .done(done[4]),
      .errors(errors[4])
  );

  initial begin
    int total_errors;
    total_errors = 0;
    void'($value$plusargs("seed=%d", seed));
    $display("tb_l2sp seed %0d", seed);
    start = 1'b1;
    wait (&done);
    for (int i = 0; i < CASES; i++) total_errors += errors[i];
    if (total_errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED: %0d errors", total_errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: testbench did not finish in %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
