module tb_walk;

  localparam int CASES = 9;
  localparam int DIRECTED = 7;
  localparam int WATCHDOG_CYCLES = 4000000;

  logic clk = 1'b0;
  int seed = 1;
  int scale = 1;
  int only_case = -1;
  logic start = 1'b0;
  logic [CASES-1:0] done;
  int errors[CASES];
  logic [DIRECTED-1:0] dir_done;
  int dir_errors[DIRECTED];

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
  // a walk-cache size that is not a power of two
  tb_walk_case #(.NWALKERS(3), .NDOMAINS(2),  .PWC_ENTRIES(12), .CASE_ID(8)) u_w3_p12 (.clk(clk), .seed(seed), .scale(scale), .only_case(only_case), .start(start), .done(done[8]), .errors(errors[8]));

  // directed cases on hand-built tables
  tb_walk_dir #(.NWALKERS(2), .NDOMAINS(16), .PWC_ENTRIES(12), .CASE_ID(20)) u_dir_w2_p12 (.clk(clk), .only_case(only_case), .start(start), .done(dir_done[0]), .errors(dir_errors[0]));
  tb_walk_dir #(.NWALKERS(3), .NDOMAINS(2),  .PWC_ENTRIES(12), .CASE_ID(21)) u_dir_w3_p12 (.clk(clk), .only_case(only_case), .start(start), .done(dir_done[1]), .errors(dir_errors[1]));
  tb_walk_dir #(.NWALKERS(6), .NDOMAINS(16), .PWC_ENTRIES(64), .CASE_ID(22)) u_dir_w6_p64 (.clk(clk), .only_case(only_case), .start(start), .done(dir_done[2]), .errors(dir_errors[2]));
  tb_walk_dir #(.NWALKERS(2), .NDOMAINS(2),  .PWC_ENTRIES(8),  .CASE_ID(23)) u_dir_w2_p8  (.clk(clk), .only_case(only_case), .start(start), .done(dir_done[3]), .errors(dir_errors[3]));
  // g-stage mxr history of the l2 entries filled by walks
  tb_walk_l2mxr u_l2mxr (.clk(clk), .only_case(only_case), .start(start), .done(dir_done[4]), .errors(dir_errors[4]));
  // hardware a/d updates of one walker against an exclusive-access memory
  tb_walk_ad #(.CASE_ID(30)) u_ad (.clk(clk), .seed(seed), .scale(scale), .only_case(only_case), .start(start), .done(dir_done[5]), .errors(dir_errors[5]));
  // the same through the walker pool and its axi master, several walkers at once
  tb_walk_adbus #(.NWALKERS(4), .CASE_ID(31)) u_adbus (.clk(clk), .seed(seed), .scale(scale), .only_case(only_case), .start(start), .done(dir_done[6]), .errors(dir_errors[6]));

  initial begin
    int total_errors;
    total_errors = 0;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("scale=%d", scale));
    void'($value$plusargs("case=%d", only_case));
    $display("tb_walk seed %0d scale %0d", seed, scale);
    repeat (2) @(posedge clk);
    start = 1'b1;
    wait (&done && &dir_done);
    for (int i = 0; i < CASES; i++) total_errors += errors[i];
    for (int i = 0; i < DIRECTED; i++) total_errors += dir_errors[i];
    if (total_errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED: %0d errors", total_errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: testbench did not finish in %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
