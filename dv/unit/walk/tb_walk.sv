module tb_walk;

  localparam int CASES = 8;
  localparam int WATCHDOG_CYCLES = 4000000;

  logic clk = 1'b0;
  int seed = 1;
  int scale = 1;
  int only_case = -1;
  logic start = 1'b0;
  logic [CASES-1:0] done;
  int errors[CASES];

  always #5 clk = ~clk;

  // walker and walk-cache sizes: 2, 6 and 8 walkers with 8 and 64 entries,
  // then the minimum and mixed build points
  tb_walk_case #(.NWALKERS(2), .NDOMAINS(16), .PWC_ENTRIES(8),  .CASE_ID(0)) u_w2_p8  (.clk(clk), .seed(seed), .scale(scale), .only_case(only_case), .start(start), .done(done[0]), .errors(errors[0]));
  tb_walk_case #(.NWALKERS(2), .NDOMAINS(16), .PWC_ENTRIES(64), .CASE_ID(1)) u_w2_p64 (.clk(clk), .seed(seed), .scale(scale), .only_case(only_case), .start(start), .done(done[1]), .errors(errors[1]));
  tb_walk_case #(.NWALKERS(6), .NDOMAINS(16), .PWC_ENTRIES(8),  .CASE_ID(2)) u_w6_p8  (.clk(clk), .seed(seed), .scale(scale), .only_case(only_case), .start(start), .done(done[2]), .errors(errors[2]));
  tb_walk_case #(.NWALKERS(6), .NDOMAINS(16), .PWC_ENTRIES(64), .CASE_ID(3)) u_w6_p64 (.clk(clk), .seed(seed), .scale(scale), .only_case(only_case), .start(start), .done(done[3]), .errors(errors[3]));
  tb_walk_case #(.NWALKERS(8), .NDOMAINS(16), .PWC_ENTRIES(8),  .CASE_ID(4)) u_w8_p8  (.clk(clk), .seed(seed), .scale(scale), .only_case(only_case), .start(start), .done(done[4]), .errors(errors[4]));
  tb_walk_case #(.NWALKERS(8), .NDOMAINS(16), .PWC_ENTRIES(64), .CASE_ID(5)) u_w8_p64 (.clk(clk), .seed(seed), .scale(scale), .only_case(only_case), .start(start), .done(done[5]), .errors(errors[5]));
  tb_walk_case #(.NWALKERS(2), .NDOMAINS(2),  .PWC_ENTRIES(8),  .CASE_ID(6)) u_min    (.clk(clk), .seed(seed), .scale(scale), .only_case(only_case), .start(start), .done(done[6]), .errors(errors[6]));
  tb_walk_case #(.NWALKERS(3), .NDOMAINS(5),  .PWC_ENTRIES(16), .CASE_ID(7)) u_mixed  (.clk(clk), .seed(seed), .scale(scale), .only_case(only_case), .start(start), .done(done[7]), .errors(errors[7]));

  initial begin
    int total_errors;
    total_errors = 0;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("scale=%d", scale));
    void'($value$plusargs("case=%d", only_case));
    $display("tb_walk seed %0d scale %0d", seed, scale);
    repeat (2) @(posedge clk);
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
