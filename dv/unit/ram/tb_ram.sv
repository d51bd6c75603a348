`include "gcr_defs.vh"

module tb_ram;

  localparam int CASES = 13;
  localparam int WATCHDOG_CYCLES = 200000;

  logic clk = 1'b0;
  int seed = 1;
  logic start = 1'b0;
  logic [CASES-1:0] done;
  int errors[CASES];
  int reads[CASES];

  always #5 clk = ~clk;

  // flops
  tb_ram_case #(
      .DEPTH  (16),
      .WIDTH  (16),
      .CASE_ID(0)
  ) u_case0 (
      .clk(clk),
      .seed(seed),
      .start(start),
      .done(done[0]),
      .errors(errors[0]),
      .reads_checked(reads[0])
  );
  tb_ram_case #(
      .DEPTH  (32),
      .WIDTH  (128),
      .CASE_ID(1)
  ) u_case1 (
      .clk(clk),
      .seed(seed),
      .start(start),
      .done(done[1]),
      .errors(errors[1]),
      .reads_checked(reads[1])
  );

  // macros: minimum, default and maximum set RAMs, deep, shallow and odd shapes
  tb_ram_case #(
      .DEPTH  (32),
      .WIDTH  (508),
      .CASE_ID(2)
  ) u_case2 (
      .clk(clk),
      .seed(seed),
      .start(start),
      .done(done[2]),
      .errors(errors[2]),
      .reads_checked(reads[2])
  );
  tb_ram_case #(
      .DEPTH  (64),
      .WIDTH  (1016),
      .CASE_ID(3)
  ) u_case3 (
      .clk(clk),
      .seed(seed),
      .start(start),
      .done(done[3]),
      .errors(errors[3]),
      .reads_checked(reads[3])
  );
  tb_ram_case #(
      .DEPTH  (128),
      .WIDTH  (2032),
      .CASE_ID(4)
  ) u_case4 (
      .clk(clk),
      .seed(seed),
      .start(start),
      .done(done[4]),
      .errors(errors[4]),
      .reads_checked(reads[4])
  );
  tb_ram_case #(
      .DEPTH  (512),
      .WIDTH  (508),
      .CASE_ID(5)
  ) u_case5 (
      .clk(clk),
      .seed(seed),
      .start(start),
      .done(done[5]),
      .errors(errors[5]),
      .reads_checked(reads[5])
  );
  tb_ram_case #(
      .DEPTH  (8),
      .WIDTH  (2032),
      .CASE_ID(6)
  ) u_case6 (
      .clk(clk),
      .seed(seed),
      .start(start),
      .done(done[6]),
      .errors(errors[6]),
      .reads_checked(reads[6])
  );
  tb_ram_case #(
      .DEPTH  (100),
      .WIDTH  (50),
      .CASE_ID(7)
  ) u_case7 (
      .clk(clk),
      .seed(seed),
      .start(start),
      .done(done[7]),
      .errors(errors[7]),
      .reads_checked(reads[7])
  );
  tb_ram_case #(
      .DEPTH  (3000),
      .WIDTH  (7),
      .CASE_ID(8)
  ) u_case8 (
      .clk(clk),
      .seed(seed),
      .start(start),
      .done(done[8]),
      .errors(errors[8]),
      .reads_checked(reads[8])
  );

  // set words of the four build points at the set-array entry width
  tb_ram_case #(
      .DEPTH  (32),
      .WIDTH  (4 * `GCR_L2E_W),
      .CASE_ID(9)
  ) u_case9 (
      .clk(clk),
      .seed(seed),
      .start(start),
      .done(done[9]),
      .errors(errors[9]),
      .reads_checked(reads[9])
  );
  tb_ram_case #(
      .DEPTH  (64),
      .WIDTH  (8 * `GCR_L2E_W),
      .CASE_ID(10)
  ) u_case10 (
      .clk(clk),
      .seed(seed),
      .start(start),
      .done(done[10]),
      .errors(errors[10]),
      .reads_checked(reads[10])
  );
  tb_ram_case #(
      .DEPTH  (128),
      .WIDTH  (16 * `GCR_L2E_W),
      .CASE_ID(11)
  ) u_case11 (
      .clk(clk),
      .seed(seed),
      .start(start),
      .done(done[11]),
      .errors(errors[11]),
      .reads_checked(reads[11])
  );
  tb_ram_case #(
      .DEPTH  (64),
      .WIDTH  (6 * `GCR_L2E_W),
      .CASE_ID(12)
  ) u_case12 (
      .clk(clk),
      .seed(seed),
      .start(start),
      .done(done[12]),
      .errors(errors[12]),
      .reads_checked(reads[12])
  );

  initial begin
    int total_errors;
    total_errors = 0;
    void'($value$plusargs("seed=%d", seed));
    $display("tb_ram seed %0d", seed);
    repeat (2) @(posedge clk);
    start = 1'b1;
    wait (&done);
    for (int i = 0; i < CASES; i++) begin
      $display("case %0d: %0d reads checked, %0d errors", i, reads[i], errors[i]);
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
