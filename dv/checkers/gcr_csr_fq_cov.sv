`include "gcr_defs.vh"

module gcr_csr_fq_cov (
    input wire clk,
    input wire rst,

    input wire [ 4:0] count,
    input wire [15:0] overflow
);

  localparam int DEPTH = 16;

  logic [15:0] overflow_last_reg;

  initial overflow_last_reg = '0;

  always @(posedge clk) overflow_last_reg <= overflow;

  c_fault_queue_full : cover property (@(posedge clk) disable iff (rst) int'(count) == DEPTH);

  c_fault_queue_overflow :
  cover property (@(posedge clk) disable iff (rst) overflow > overflow_last_reg);

endmodule

bind gcr_csr_fq gcr_csr_fq_cov u_fq_cov (
    .clk     (clk),
    .rst     (rst),
    .count   (count),
    .overflow(overflow)
);
