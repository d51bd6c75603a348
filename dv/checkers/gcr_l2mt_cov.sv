`include "gcr_defs.vh"

module gcr_l2mt_cov (
    input wire clk,
    input wire rst,

    input wire                         miss_valid,
    input wire                         miss_allocated,
    input wire                         miss_retry,
    input wire [`GCR_MISS_ENTRIES-1:0] entry_reserved,
    input wire [`GCR_MISS_ENTRIES-1:0] alloc_hot,

    input wire wake_valid,
    input wire lapse_valid,

    // private misses and the live walks of their page
    input wire                                    miss_private,
    input wire [                 `GCR_CTX_GMXR:0] miss_key,
    input wire [           `GCR_MISS_ENTRIES-1:0] entry_live,
    input wire [           `GCR_MISS_ENTRIES-1:0] entry_private,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`GCR_MISS_ENTRIES*`GCR_CTX_W-1:0] entry_ctx
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int KEY_W = `GCR_CTX_GMXR + 1;

  c_miss_table_full_retry : cover property (@(posedge clk) disable iff (rst) miss_valid && miss_retry);

  c_reservation_wake : cover property (@(posedge clk) disable iff (rst) wake_valid);

  c_reserved_entry_taken :
  cover property (@(posedge clk) disable iff (rst)
    miss_valid && miss_allocated && (alloc_hot & entry_reserved) != '0);

  c_reservation_lapse : cover property (@(posedge clk) disable iff (rst) lapse_valid);

  // live walks of the missed page, shared and private
  logic [`GCR_MISS_ENTRIES-1:0] same_page;

  always_comb begin
    for (int e = 0; e < `GCR_MISS_ENTRIES; e++) begin
      same_page[e] = entry_live[e] && entry_ctx[e*`GCR_CTX_W+:KEY_W] == miss_key;
    end
  end

  c_private_miss : cover property (@(posedge clk) disable iff (rst) miss_valid && miss_private);

  c_private_miss_beside_walk :
  cover property (@(posedge clk) disable iff (rst)
    miss_valid && miss_private && miss_allocated && (same_page & ~entry_private) != '0);

  c_miss_beside_private_walk :
  cover property (@(posedge clk) disable iff (rst)
    miss_valid && !miss_private && miss_allocated && (same_page & entry_private) != '0);

endmodule

bind gcr_l2mt gcr_l2mt_cov u_l2mt_cov (
    .clk           (clk),
    .rst           (rst),
    .miss_valid    (miss_valid),
    .miss_allocated(miss_allocated),
    .miss_retry    (miss_retry),
    .entry_reserved(reserved_hot),
    .alloc_hot     (alloc_hot),
    .wake_valid    (wake_valid),
    .lapse_valid   (lapse_valid),
    .miss_private  (miss_private),
    .miss_key      (miss_ctx[`GCR_CTX_GMXR:0]),
    .entry_live    (queued_hot | walking_hot),
    .entry_private (private_hot),
    .entry_ctx     (ctx_reg)
);
