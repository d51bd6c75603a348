`include "gcr_defs.vh"

module gcr_sdn_cov #(
    parameter NCORES = 8
) (
    input wire clk,
    input wire rst,

    input wire [       `GCR_NBANKS-1:0] mop_valid,
    input wire [       `GCR_NBANKS-1:0] mop_ready,
    input wire [`GCR_NBANKS*NCORES-1:0] mop_slots,

    input wire [NCORES-1:0] s_fence_valid,
    input wire [NCORES-1:0] s_fence_ready,

    input wire [NCORES-1:0] fence_active,
    input wire [NCORES-1:0] settled,
    input wire [NCORES-1:0] slot_busy,
    input wire              walk_write_wait
);

  // slots of each bank's last maintenance op
  logic [NCORES-1:0] slots_last_reg[`GCR_NBANKS];
  logic [`GCR_NBANKS-1:0] joined;

  always @(posedge clk) begin
    for (int b = 0; b < `GCR_NBANKS; b++) begin
      if (rst) begin
        slots_last_reg[b] <= '0;
      end else if (mop_valid[b] && mop_ready[b]) begin
        slots_last_reg[b] <= mop_slots[NCORES*b+:NCORES];
      end
    end
  end

  // a fence joins a scan that an earlier op of the bank was already reading for
  always_comb begin
    for (int b = 0; b < `GCR_NBANKS; b++) begin
      joined[b] = mop_valid[b] && mop_ready[b]
        && (mop_slots[NCORES*b+:NCORES] & slots_last_reg[b]) != '0
        && (mop_slots[NCORES*b+:NCORES] & ~slots_last_reg[b]) != '0;
    end
  end

  c_fence_joins_running_scan : cover property (@(posedge clk) disable iff (rst) joined != '0);

  c_fences_same_cycle :
  cover property (@(posedge clk) disable iff (rst)
    !$onehot0(s_fence_valid & s_fence_ready));

  // a fence past its ops and its settling cycles waits for an a/d write of a marked walk
  c_done_held_by_write :
  cover property (@(posedge clk) disable iff (rst)
    walk_write_wait && (fence_active & settled & ~slot_busy) != '0);

endmodule

bind gcr_sdn gcr_sdn_cov #(
    .NCORES(NCORES)
) u_sdn_cov (
    .clk            (clk),
    .rst            (rst),
    .mop_valid      (mop_valid),
    .mop_ready      (mop_ready),
    .mop_slots      (mop_slots),
    .s_fence_valid  (s_fence_valid),
    .s_fence_ready  (s_fence_ready),
    .fence_active   (fence_active),
    .settled        (settled),
    .slot_busy      (slot_busy),
    .walk_write_wait(walk_write_wait)
);
