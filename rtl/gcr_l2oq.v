`include "gcr_defs.vh"

module gcr_l2oq #(
    parameter NCORES = 8
) (
    input wire clk,
    input wire rst,

    // entry written at the end of s3
    input wire                    push_valid,
    input wire [`GCR_L2RSP_W-1:0] push_rsp,
    input wire [    4*NCORES-1:0] push_waiters,

    // head, with the waiters not yet delivered
    output wire                    head_valid,
    output wire [`GCR_L2RSP_W-1:0] head_rsp,
    output wire [    4*NCORES-1:0] head_waiters,
    input  wire [    4*NCORES-1:0] head_taken,

    output wire [2:0] count
);

  localparam DEPTH = 4;
  localparam PTR_W = 2;
  localparam COUNT_W = 3;
  localparam RSP_W = `GCR_L2RSP_W;
  localparam WAITERS = 4 * NCORES;

  reg  [  DEPTH*RSP_W-1:0] rsp_reg;
  reg  [DEPTH*WAITERS-1:0] waiters_reg;
  reg  [        PTR_W-1:0] head_reg;
  reg  [        PTR_W-1:0] tail_reg;
  reg  [      COUNT_W-1:0] count_reg;

  wire                     not_empty = (count_reg != {COUNT_W{1'b0}});
  wire [      WAITERS-1:0] head_left = waiters_reg[head_reg*WAITERS+:WAITERS] & ~head_taken;
  wire                     pop = not_empty && (head_left == {WAITERS{1'b0}});
  wire                     push = push_valid;

  // pointers and count
  always @(posedge clk) begin
    if (rst) begin
      head_reg  <= {PTR_W{1'b0}};
      tail_reg  <= {PTR_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      if (pop) begin
        head_reg <= head_reg + 1'b1;
      end
      if (push) begin
        tail_reg <= tail_reg + 1'b1;
      end
      if (push && !pop) begin
        count_reg <= count_reg + 1'b1;
      end else if (pop && !push) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

  // storage, head waiters cleared as they are delivered
  always @(posedge clk) begin
    if (rst) begin
      waiters_reg <= {DEPTH * WAITERS{1'b0}};
    end else begin
      if (not_empty) begin
        waiters_reg[head_reg*WAITERS+:WAITERS] <= head_left;
      end
      if (push) begin
        waiters_reg[tail_reg*WAITERS+:WAITERS] <= push_waiters;
      end
    end
  end

  always @(posedge clk) begin
    if (push) begin
      rsp_reg[tail_reg*RSP_W+:RSP_W] <= push_rsp;
    end
  end

  assign head_valid   = not_empty;
  assign head_rsp     = rsp_reg[head_reg*RSP_W+:RSP_W];
  assign head_waiters = waiters_reg[head_reg*WAITERS+:WAITERS];
  assign count        = count_reg;

endmodule
