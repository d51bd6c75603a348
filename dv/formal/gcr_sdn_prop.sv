`include "gcr_defs.vh"


// Fence ports of the shootdown unit. Without GCR_SDN_BOUND every input is free and the
// ownership, order and reset rules are proved. With it, the banks and L1s behave as in
// steady traffic with no fills and no held responses, and done must follow acceptance
// within DONE_BOUND cycles. The cores send FENCE and code 3 only, which use the first slot
// of each core.
module gcr_sdn_prop #(
    parameter int NCORES = 2,
    parameter int NDOMAINS = 2,
    parameter int SET_W = 2
) (
    input logic clk,
    input logic rst,

    input logic [     NCORES-1:0] s_fence_valid,
    input logic [     NCORES-1:0] s_fence_ready,
    input logic [     NCORES-1:0] s_fence_done_valid,
    input logic [     NCORES-1:0] s_fence_done_ready,
    input logic [   2*NCORES-1:0] s_fence_op,
    input logic [NCORES*`GCR_VA_W-1:0] s_fence_addr,
    input logic [NCORES*`GCR_ASID_W-1:0] s_fence_asid,
    input logic [NCORES*`GCR_VMID_W-1:0] s_fence_vmid,
    input logic [   2*NCORES-1:0] fence_hold,
    input logic                   walk_hold,
    input logic                   walk_write_wait,
    input logic [   2*NCORES-1:0] fence_drain,
    input logic [`GCR_NBANKS-1:0] mop_valid,
    input logic [`GCR_NBANKS-1:0] mop_ready,
    input logic [`GCR_NBANKS*NCORES*`GCR_FENCE_SLOTS-1:0] mop_slots,
    input logic [`GCR_NBANKS*NCORES*`GCR_FENCE_SLOTS-1:0] mop_busy,
    input logic [`GCR_NBANKS-1:0] mop_starve,
    input logic                   flush_fence_valid,

    // internal state, for the induction only
    input logic [2*NCORES*`GCR_FENCE_SLOTS-1:0] state_reg,
    input logic [  NCORES*`GCR_FENCE_SLOTS-1:0] fence_reg,
    input logic [                   NCORES-1:0] order_reg
);

  localparam int SLOTS = NCORES * `GCR_FENCE_SLOTS;

  // every probe of every core's fence placed twice over, a scan pass and the pipeline
  localparam int DONE_BOUND = 2 * NCORES * NDOMAINS + (1 << SET_W) + 8;
  localparam int AGE_W = $clog2(DONE_BOUND) + 1;

  logic init_reg = 1'b1;
  always_ff @(posedge clk) init_reg <= 1'b0;

  // reset in the first cycle
  always_comb if (init_reg) assume (rst);

  wire [NCORES-1:0] accepted = s_fence_valid & s_fence_ready;
  wire [NCORES-1:0] done_taken = s_fence_done_valid & s_fence_done_ready;
  wire hold = fence_hold != '0 || walk_hold || mop_starve != '0;

  always_comb begin
    for (int c = 0; c < NCORES; c++) begin
      assume (s_fence_op[c*2+:2] != `GCR_FOP_INVAL && s_fence_op[c*2+:2] != `GCR_FOP_ORDER);
    end
  end

`ifdef GCR_SDN_BOUND
  // Banks take every op at once and hold its slots in s2 for one cycle, as with no fill in
  // flight and room in the output queue, and no L1 holds a response (architecture, L2 banks).
  logic [`GCR_NBANKS*SLOTS-1:0] s2_slots_reg;

  always_ff @(posedge clk) begin
    for (int b = 0; b < `GCR_NBANKS; b++) begin
      if (rst) s2_slots_reg[b*SLOTS+:SLOTS] <= '0;
      else s2_slots_reg[b*SLOTS+:SLOTS] <= mop_valid[b] ? mop_slots[b*SLOTS+:SLOTS] : '0;
    end
  end

  // The time to done depends on the fence type and flags and on the lanes' bank and set,
  // which are free, never on the address, ASID or VMID values, so those are held at zero.
  always_comb begin
    assume (s_fence_addr == '0);
    assume (s_fence_asid == '0);
    assume (s_fence_vmid == '0);
  end

  // no a/d write is on the bus, so done waits for no b response (the bound counts bank work)
  always_comb assume (!walk_write_wait);

  always_comb begin
    if (!rst) begin
      assume (mop_ready == '1);
      assume (mop_busy == s2_slots_reg);
      assume (fence_drain == '0);
    end
  end
`endif

  // fence outstanding per core, and cycles since its acceptance
  logic [NCORES-1:0] outstanding_reg;
  logic [NCORES*AGE_W-1:0] age_reg;
  logic [NCORES-1:0] done_held_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      outstanding_reg <= '0;
      done_held_reg <= '0;
    end else begin
      outstanding_reg <= (outstanding_reg & ~done_taken) | accepted;
      done_held_reg <= s_fence_done_valid & ~s_fence_done_ready;
    end
    for (int c = 0; c < NCORES; c++) begin
      if (rst || accepted[c]) age_reg[c*AGE_W+:AGE_W] <= '0;
      else if (outstanding_reg[c] && !s_fence_done_valid[c] && age_reg[c*AGE_W+:AGE_W] != '1)
        age_reg[c*AGE_W+:AGE_W] <= age_reg[c*AGE_W+:AGE_W] + 1'b1;
    end
  end

  // nothing ready or done in reset
  always_ff @(posedge clk) begin
    if (rst) begin
      assert (s_fence_ready == '0);
      assert (s_fence_done_valid == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst) begin
      // one fence outstanding per core, and done only for it, so in acceptance order
      assert ((s_fence_ready & outstanding_reg) == '0);
      assert ((s_fence_done_valid & ~outstanding_reg) == '0);

      // done stays up until taken
      assert ((done_held_reg & ~s_fence_done_valid) == '0);

      // no fence taken under a progress hold
      if (hold) assert (s_fence_ready == '0);

`ifdef GCR_SDN_BOUND
      // done within the bound of acceptance
      for (int c = 0; c < NCORES; c++) begin
        if (outstanding_reg[c]) assert (age_reg[c*AGE_W+:AGE_W] < AGE_W'(DONE_BOUND));
      end
`endif

      // induction strengthening: the first slot of a core is busy exactly while its fence
      // is outstanding and holds a FENCE, and the second slot and the ORDER flag stay idle
      for (int c = 0; c < NCORES; c++) begin
        assert (outstanding_reg[c] == (state_reg[c*4+:2] != 2'd0));
        assert (!outstanding_reg[c] || fence_reg[c*2]);
        assert (s_fence_done_valid[c] == (state_reg[c*4+:2] == 2'd3));
        assert (state_reg[c*4+2+:2] == 2'd0);
        assert (!order_reg[c]);
      end
    end
  end

endmodule

bind gcr_sdn gcr_sdn_prop #(
    .NCORES  (NCORES),
    .NDOMAINS(NDOMAINS),
    .SET_W   (SET_W)
) u_gcr_sdn_prop (
    .clk               (clk),
    .rst               (rst),
    .s_fence_valid     (s_fence_valid),
    .s_fence_ready     (s_fence_ready),
    .s_fence_done_valid(s_fence_done_valid),
    .s_fence_done_ready(s_fence_done_ready),
    .s_fence_op        (s_fence_op),
    .s_fence_addr      (s_fence_addr),
    .s_fence_asid      (s_fence_asid),
    .s_fence_vmid      (s_fence_vmid),
    .fence_hold        (fence_hold),
    .walk_hold         (walk_hold),
    .walk_write_wait   (walk_write_wait),
    .fence_drain       (fence_drain),
    .mop_valid         (mop_valid),
    .mop_ready         (mop_ready),
    .mop_slots         (mop_slots),
    .mop_busy          (mop_busy),
    .mop_starve        (mop_starve),
    .flush_fence_valid (flush_fence_valid),
    .state_reg         (state_reg),
    .fence_reg         (fence_reg),
    .order_reg         (order_reg)
);
