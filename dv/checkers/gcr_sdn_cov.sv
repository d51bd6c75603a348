`include "gcr_defs.vh"

module gcr_sdn_cov #(
    parameter NCORES = 8
) (
    input wire clk,
    input wire rst,

    input wire [                            `GCR_NBANKS-1:0] mop_valid,
    input wire [                            `GCR_NBANKS-1:0] mop_ready,
    input wire [`GCR_NBANKS*NCORES*`GCR_FENCE_SLOTS-1:0] mop_slots,
    input wire [                            `GCR_NBANKS-1:0] mop_probe,
    input wire [                            `GCR_NBANKS-1:0] bank_probes,

    input wire [  NCORES-1:0] s_fence_valid,
    input wire [  NCORES-1:0] s_fence_ready,
    input wire [NCORES*2-1:0] s_fence_op,

    input wire [NCORES*`GCR_FENCE_SLOTS-1:0] idle,
    input wire [NCORES*`GCR_FENCE_SLOTS-1:0] finished,
    input wire [NCORES*`GCR_FENCE_SLOTS-1:0] pick,
    input wire [NCORES*`GCR_FENCE_SLOTS-1:0] fence_reg,
    input wire [                 NCORES-1:0] order_reg,
    input wire [NCORES*`GCR_FENCE_SLOTS-1:0] running,
    input wire [NCORES*`GCR_FENCE_SLOTS-1:0] fence_active,
    input wire [NCORES*`GCR_FENCE_SLOTS-1:0] settled,
    input wire [NCORES*`GCR_FENCE_SLOTS-1:0] drained_reg,
    input wire [NCORES*`GCR_FENCE_SLOTS-1:0] slot_busy,
    input wire [NCORES*`GCR_FENCE_SLOTS-1:0] complete,
    input wire [2*NCORES*NCORES*`GCR_FENCE_SLOTS-1:0] fence_drain,
    input wire                               walk_write_wait
);

  localparam int SLOTS = NCORES * `GCR_FENCE_SLOTS;

  // slots of each bank's last maintenance op
  logic [SLOTS-1:0] slots_last_reg[`GCR_NBANKS];
  logic [`GCR_NBANKS-1:0] joined;

  always @(posedge clk) begin
    for (int b = 0; b < `GCR_NBANKS; b++) begin
      if (rst) begin
        slots_last_reg[b] <= '0;
      end else if (mop_valid[b] && mop_ready[b]) begin
        slots_last_reg[b] <= mop_slots[SLOTS*b+:SLOTS];
      end
    end
  end

  // a fence joins a scan that an earlier op of the bank was already reading for
  always_comb begin
    for (int b = 0; b < `GCR_NBANKS; b++) begin
      joined[b] = mop_valid[b] && mop_ready[b]
        && (mop_slots[SLOTS*b+:SLOTS] & slots_last_reg[b]) != '0
        && (mop_slots[SLOTS*b+:SLOTS] & ~slots_last_reg[b]) != '0;
    end
  end

  c_fence_joins_running_scan : cover property (@(posedge clk) disable iff (rst) joined != '0);

  c_fences_same_cycle :
  cover property (@(posedge clk) disable iff (rst)
    !$onehot0(s_fence_valid & s_fence_ready));

  // a fence past its ops and its settling cycles waits for an a/d write of a marked walk
  c_done_held_by_write :
  cover property (@(posedge clk) disable iff (rst)
    walk_write_wait && (running & settled & ~slot_busy) != '0);

  // each operation code accepted
  logic [3:0] op_taken;

  always_comb begin
    op_taken = '0;
    for (int c = 0; c < NCORES; c++) begin
      if (s_fence_valid[c] && s_fence_ready[c]) op_taken[s_fence_op[c*2+:2]] = 1'b1;
    end
  end

  c_fence_accepted : cover property (@(posedge clk) disable iff (rst) op_taken[`GCR_FOP_FENCE]);
  c_inval_accepted : cover property (@(posedge clk) disable iff (rst) op_taken[`GCR_FOP_INVAL]);
  c_order_accepted : cover property (@(posedge clk) disable iff (rst) op_taken[`GCR_FOP_ORDER]);
  c_reserved_accepted : cover property (@(posedge clk) disable iff (rst) op_taken[3]);

  // both slots of a core busy, an ORDER waiting on an invalidation, and a complete FENCE
  // waiting on the earlier invalidation in the core's other slot
  logic [NCORES-1:0] both_busy;
  logic [NCORES-1:0] order_held;
  logic [NCORES-1:0] fence_held;

  always_comb begin
    for (int c = 0; c < NCORES; c++) begin
      both_busy[c] = !idle[c*2] && !idle[c*2+1];
      order_held[c] = order_reg[c] && !(idle[c*2] && idle[c*2+1]);
      fence_held[c] = (finished[c*2] && !idle[c*2+1] && !fence_reg[c*2+1]) ||
          (finished[c*2+1] && !idle[c*2] && !fence_reg[c*2]);
    end
  end

  c_both_slots_busy : cover property (@(posedge clk) disable iff (rst) both_busy != '0);
  c_order_waits_on_inval : cover property (@(posedge clk) disable iff (rst) order_held != '0);
  c_fence_waits_on_inval : cover property (@(posedge clk) disable iff (rst) fence_held != '0);

  // a scan read taken right after a probe while more probes are queued
  logic [`GCR_NBANKS-1:0] probe_fired_reg;
  logic [`GCR_NBANKS-1:0] alternated;

  always @(posedge clk) begin
    if (rst) probe_fired_reg <= '0;
    else probe_fired_reg <= mop_valid & mop_ready & mop_probe;
  end

  always_comb alternated = probe_fired_reg & mop_valid & mop_ready & ~mop_probe & bank_probes;

  c_scan_turn_after_probe : cover property (@(posedge clk) disable iff (rst) alternated != '0);

  // A slot held only by a write wait that was already up in the cycle before its
  // broadcast, so a walk marked by another operation holds it
  logic [SLOTS-1:0] inherited_reg;
  logic [SLOTS-1:0] held_by_other;
  logic [SLOTS-1:0] drain_low;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      drain_low[s] = 1'b1;
      for (int l = 0; l < 2 * NCORES; l++) begin
        if (fence_drain[l*SLOTS+s]) drain_low[s] = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (rst) inherited_reg[s] <= 1'b0;
      else if (pick[s]) inherited_reg[s] <= walk_write_wait;
      else inherited_reg[s] <= inherited_reg[s] && walk_write_wait;
    end
  end

  always_comb begin
    held_by_other = running & settled & ~slot_busy & (drained_reg | drain_low) &
        inherited_reg & {SLOTS{walk_write_wait}};
  end

  c_done_held_by_inherited_write :
  cover property (@(posedge clk) disable iff (rst) held_by_other != '0);

  // a slot completes while an l1 still holds a response marked for another slot
  c_done_beside_other_drain :
  cover property (@(posedge clk) disable iff (rst)
    complete != '0 && (~drain_low & ~complete) != '0);

  // a slot's fill check has ended while it still waits for a held response that it marked
  c_window_closed_on_drain :
  cover property (@(posedge clk) disable iff (rst)
    (running & ~fence_active & ~drained_reg & ~drain_low) != '0);

endmodule

bind gcr_sdn gcr_sdn_cov #(
    .NCORES(NCORES)
) u_sdn_cov (
    .clk            (clk),
    .rst            (rst),
    .mop_valid      (mop_valid),
    .mop_ready      (mop_ready),
    .mop_slots      (mop_slots),
    .mop_probe      (mop_probe),
    .bank_probes    (bank_probes),
    .s_fence_valid  (s_fence_valid),
    .s_fence_ready  (s_fence_ready),
    .s_fence_op     (s_fence_op),
    .idle           (idle),
    .finished       (finished),
    .pick           (pick),
    .fence_reg      (fence_reg),
    .order_reg      (order_reg),
    .running        (running),
    .fence_active   (fence_active),
    .settled        (settled),
    .drained_reg    (drained_reg),
    .slot_busy      (slot_busy),
    .complete       (complete),
    .fence_drain    (fence_drain),
    .walk_write_wait(walk_write_wait)
);
