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
    input wire lapse_valid
);

  c_miss_table_full_retry : cover property (@(posedge clk) disable iff (rst) miss_valid && miss_retry);

  c_reservation_wake : cover property (@(posedge clk) disable iff (rst) wake_valid);

  c_reserved_entry_taken :
  cover property (@(posedge clk) disable iff (rst)
    miss_valid && miss_allocated && (alloc_hot & entry_reserved) != '0);

  c_reservation_lapse : cover property (@(posedge clk) disable iff (rst) lapse_valid);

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
    .lapse_valid   (lapse_valid)
);
