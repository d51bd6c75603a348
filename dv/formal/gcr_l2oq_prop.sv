`include "gcr_defs.vh"

// One push, chosen freely, is followed through the queue. Since it can be any push, its
// arrival at the head after exactly the entries ahead of it, with its own response and the
// waiters not yet given theirs, shows that no entry is lost, doubled or overtaken and that
// every waiter is answered once.
module gcr_l2oq_prop #(
    parameter int NCORES = 2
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

    // internal state, for the induction only
    input logic [                 1:0] head_reg,
    input logic [                 1:0] tail_reg,
    input logic [                 2:0] count_reg,
    input logic [  4*`GCR_L2RSP_W-1:0] rsp_reg,
    input logic [4*4*NCORES-1:0] waiters_reg
);

  localparam int DEPTH = 4;
  localparam int WAITERS = 4 * NCORES;
  localparam int RSP_W = `GCR_L2RSP_W;

  (* anyseq *) logic pick;

  logic init_reg = 1'b1;
  always_ff @(posedge clk) init_reg <= 1'b0;

  // reset in the first cycle
  always_comb if (init_reg) assume (rst);

  // the bank issues an op only with room for its entry in the queue (architecture, L2 pipeline)
  always_comb if (!rst) assume (!(push_valid && count_reg == DEPTH[2:0]));

  // pops as the arb sees them: the head with every waiter answered
  wire [WAITERS-1:0] left = head_waiters & ~head_taken;
  wire pop = head_valid && left == '0;

  // queue length from the ports alone
  logic [2:0] length_reg;
  always_ff @(posedge clk) begin
    if (rst) length_reg <= '0;
    else length_reg <= length_reg + 3'(push_valid) - 3'(pop);
  end

  // the followed push: entries ahead of it and waiters not yet answered
  logic tracked_reg;
  logic [2:0] ahead_reg;
  logic [RSP_W-1:0] rsp_saved_reg;
  logic [WAITERS-1:0] waiting_reg;
  logic [WAITERS-1:0] answered_reg;

  wire track = push_valid && pick && !tracked_reg;
  wire at_head = tracked_reg && ahead_reg == '0;

  always_ff @(posedge clk) begin
    if (rst) begin
      tracked_reg  <= 1'b0;
      ahead_reg    <= '0;
      waiting_reg  <= '0;
      answered_reg <= '0;
    end else if (track) begin
      tracked_reg   <= 1'b1;
      ahead_reg     <= length_reg - 3'(pop);
      rsp_saved_reg <= push_rsp;
      waiting_reg   <= push_waiters;
      answered_reg  <= '0;
    end else if (tracked_reg) begin
      if (at_head) begin
        answered_reg <= answered_reg | (head_waiters & head_taken);
        waiting_reg  <= waiting_reg & ~head_taken;
        if (pop) tracked_reg <= 1'b0;
      end else if (pop) begin
        ahead_reg <= ahead_reg - 3'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst) begin
      // the head is valid exactly while something is queued
      assert (head_valid == (length_reg != '0));
      assert (length_reg <= DEPTH[2:0]);

      // the followed entry reaches the head after the entries pushed before it
      if (tracked_reg) assert (ahead_reg < length_reg);

      // with its own response and the waiters it has not answered yet
      if (at_head) begin
        assert (head_rsp == rsp_saved_reg);
        assert (head_waiters == waiting_reg);
        assert ((answered_reg & head_waiters) == '0);
      end
    end
  end

  // induction strengthening: the queue state matches the port view
  wire [1:0] slot = head_reg + ahead_reg[1:0];

  always_ff @(posedge clk) begin
    if (!rst) begin
      assert (count_reg == length_reg);
      assert (tail_reg == head_reg + length_reg[1:0]);
      if (tracked_reg) begin
        assert (rsp_reg[slot*RSP_W+:RSP_W] == rsp_saved_reg);
        assert (waiters_reg[slot*WAITERS+:WAITERS] == waiting_reg);
        assert ((answered_reg & waiting_reg) == '0);
      end
    end
  end

endmodule

bind gcr_l2oq gcr_l2oq_prop #(
    .NCORES(NCORES)
) u_gcr_l2oq_prop (
    .clk         (clk),
    .rst         (rst),
    .push_valid  (push_valid),
    .push_rsp    (push_rsp),
    .push_waiters(push_waiters),
    .head_valid  (head_valid),
    .head_rsp    (head_rsp),
    .head_waiters(head_waiters),
    .head_taken  (head_taken),
    .head_reg    (head_reg),
    .tail_reg    (tail_reg),
    .count_reg   (count_reg),
    .rsp_reg     (rsp_reg),
    .waiters_reg (waiters_reg)
);
