module tb_ram_case #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64,
    parameter int CASE_ID = 0,
    parameter int OPS = 4000
) (
    input  logic clk,
    input  int   seed,
    input  logic start,
    output logic done,
    output int   errors,
    output int   reads_checked
);

  localparam int ADDR_W = $clog2(DEPTH);

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  gcr_ram #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  // reference array, updated from the inputs sampled at each edge
  logic [WIDTH-1:0] model        [DEPTH];
  logic [WIDTH-1:0] expected;
  bit               expect_valid;
  bit               checking;

  initial begin
    errors = 0;
    reads_checked = 0;
    expect_valid = 1'b0;
  end

  // rdata is defined the cycle after a read and holds while en is low
  always @(posedge clk) begin
    if (checking && expect_valid) begin
      reads_checked <= reads_checked + 1;
      if (rdata !== expected) begin
        errors <= errors + 1;
        $error("ram case %0d (%0dx%0d): rdata %h, expected %h", CASE_ID, DEPTH, WIDTH, rdata,
               expected);
      end
    end
    if (en && we) begin
      model[addr]  <= wdata;
      expect_valid <= 1'b0;
    end else if (en) begin
      expected     <= model[addr];
      expect_valid <= 1'b1;
    end
  end

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int i = 0; i < WIDTH; i += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  task automatic drive(input logic op_en, input logic op_we, input int op_addr);
    @(posedge clk);
    en    <= op_en;
    we    <= op_we;
    addr  <= ADDR_W'(op_addr);
    wdata <= random_word();
  endtask

  initial begin
    int unsigned dummy;
    done = 1'b0;
    checking = 1'b0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    wait (start);
    dummy = $urandom(seed * 97 + CASE_ID);

    // fill every word, then read it back in address order and in reverse
    for (int a = 0; a < DEPTH; a++) drive(1'b1, 1'b1, a);
    checking = 1'b1;
    for (int a = 0; a < DEPTH; a++) drive(1'b1, 1'b0, a);
    for (int a = DEPTH - 1; a >= 0; a--) drive(1'b1, 1'b0, a);

    // random traffic: write, read, idle with random pins
    for (int op = 0; op < OPS; op++) begin
      int unsigned pick;
      int a;
      pick = $urandom_range(0, 99);
      a = $urandom_range(0, DEPTH - 1);
      if (pick < 35) drive(1'b1, 1'b1, a);
      else if (pick < 80) drive(1'b1, 1'b0, a);
      else drive(1'b0, pick[0], a);
    end

    drive(1'b0, 1'b0, 0);
    repeat (3) @(posedge clk);
    checking = 1'b0;
    if (reads_checked < OPS / 4 + 2 * DEPTH) begin
      errors = errors + 1;
      $error("ram case %0d: only %0d reads checked", CASE_ID, reads_checked);
    end
    done = 1'b1;
  end

endmodule
