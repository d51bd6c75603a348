`include "gcr_defs.vh"

module gcr_l2oq_chk #(
    parameter int NCORES = 8
) (
    input logic clk,
    input logic rst,

    input logic                    push_valid,
    input logic [`GCR_L2RSP_W-1:0] push_rsp,
    input logic [    4*NCORES-1:0] push_waiters,
    input logic                    head_valid,
    input logic [`GCR_L2RSP_W-1:0] head_rsp,
    input logic [    4*NCORES-1:0] head_waiters,
    input logic [    4*NCORES-1:0] head_taken,
    input logic [             2:0] count
);

  localparam int DEPTH = 4;
  localparam int WAITERS = 4 * NCORES;

  // shadow queue in push order, with the waiters still to be answered
  logic [`GCR_L2RSP_W-1:0] rsp_reg[DEPTH];
  logic [WAITERS-1:0] waiters_reg[DEPTH];
  int length_reg;

  wire [WAITERS-1:0] left = waiters_reg[0] & ~head_taken;
  wire pop = length_reg != 0 && left == '0;

  always_ff @(posedge clk) begin
    if (rst) begin
      length_reg <= 0;
    end else begin
      if (length_reg != 0) waiters_reg[0] <= left;
      if (pop) begin
        for (int i = 0; i < DEPTH - 1; i++) begin
          rsp_reg[i] <= rsp_reg[i+1];
          waiters_reg[i] <= waiters_reg[i+1];
        end
      end
      if (push_valid && length_reg - int'(pop) < DEPTH) begin
        rsp_reg[length_reg-int'(pop)] <= push_rsp;
        waiters_reg[length_reg-int'(pop)] <= push_waiters;
      end
      length_reg <= length_reg + int'(push_valid) - int'(pop);
    end
  end

  // the bank pushes only with room
  assert property (@(posedge clk) disable iff (rst) push_valid |-> length_reg < DEPTH)
  else $error("l2oq: push into a full queue");

  // nothing lost, doubled or overtaken: the head is the oldest entry not fully answered,
  // with its own response and only the waiters not yet answered
  assert property (@(posedge clk) disable iff (rst) head_valid == (length_reg != 0))
  else $error("l2oq: head valid differs from the entries pushed and not popped");

  assert property (@(posedge clk) disable iff (rst) int'(count) == length_reg)
  else $error("l2oq: count differs from the entries pushed and not popped");

  assert property (@(posedge clk) disable iff (rst) head_valid |-> head_rsp == rsp_reg[0])
  else $error("l2oq: head response out of push order");

  assert property (@(posedge clk) disable iff (rst) head_valid |-> head_waiters == waiters_reg[0])
  else $error("l2oq: head waiters differ from those not yet answered");

endmodule

bind gcr_l2oq gcr_l2oq_chk #(
    .NCORES(NCORES)
) u_gcr_l2oq_chk (
    .clk         (clk),
    .rst         (rst),
    .push_valid  (push_valid),
    .push_rsp    (push_rsp),
    .push_waiters(push_waiters),
    .head_valid  (head_valid),
    .head_rsp    (head_rsp),
    .head_waiters(head_waiters),
    .head_taken  (head_taken),
    .count       (count)
);
