`include "gcr_defs.vh"

module gcr_l2mt_cov (
    input wire clk,
    input wire rst,

    input wire                  miss_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`GCR_CTX_W-1:0] miss_ctx,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                  miss_allocated,
    input wire                  miss_retry,

    input wire                  wake_valid,
    input wire [`GCR_DOM_W-1:0] wake_domain,
    input wire                  lapse_valid
);

  // cycles that a freed entry stays reserved for the woken domain
  localparam int RESERVE = 32;

  logic [5:0] reserve_left_reg;
  logic [`GCR_DOM_W-1:0] reserve_domain_reg;

  initial reserve_left_reg = '0;

  always @(posedge clk) begin
    if (rst) begin
      reserve_left_reg <= '0;
    end else if (wake_valid) begin
      reserve_left_reg   <= 6'(RESERVE);
      reserve_domain_reg <= wake_domain;
    end else if (reserve_left_reg != '0) begin
      reserve_left_reg <= reserve_left_reg - 6'd1;
    end
  end

  c_miss_table_full_retry : cover property (@(posedge clk) disable iff (rst) miss_valid && miss_retry);

  c_reservation_wake : cover property (@(posedge clk) disable iff (rst) wake_valid);

  c_reserved_entry_taken :
  cover property (@(posedge clk) disable iff (rst)
    miss_valid && miss_allocated && reserve_left_reg != '0
      && miss_ctx[`GCR_CTX_DOM] == reserve_domain_reg);

  c_reservation_lapse : cover property (@(posedge clk) disable iff (rst) lapse_valid);

endmodule

bind gcr_l2mt gcr_l2mt_cov u_l2mt_cov (
    .clk           (clk),
    .rst           (rst),
    .miss_valid    (miss_valid),
    .miss_ctx      (miss_ctx),
    .miss_allocated(miss_allocated),
    .miss_retry    (miss_retry),
    .wake_valid    (wake_valid),
    .wake_domain   (wake_domain),
    .lapse_valid   (lapse_valid)
);
