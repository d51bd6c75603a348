module gcr_csr_popcount #(
    parameter N = 4,
    parameter W = 3
) (
    input  wire [N-1:0] bits,
    output wire [W-1:0] count
);

  localparam LEVELS = (N > 1) ? $clog2(N) : 1;
  localparam LEAVES = 1 << LEVELS;
  localparam NODES = 2 * LEAVES - 1;

  // adder tree in heap order: node j adds nodes 2j+1 and 2j+2, leaves last
  wire [NODES*W-1:0] sums;

  genvar i;
  generate
    for (i = 0; i < LEAVES; i = i + 1) begin : g_leaf
      if (i < N) begin : g_bit
        assign sums[(LEAVES-1+i)*W+:W] = {{(W - 1) {1'b0}}, bits[i]};
      end else begin : g_pad
        assign sums[(LEAVES-1+i)*W+:W] = {W{1'b0}};
      end
    end

    for (i = 0; i < LEAVES - 1; i = i + 1) begin : g_node
      assign sums[i*W+:W] = sums[(2*i+1)*W+:W] + sums[(2*i+2)*W+:W];
    end
  endgenerate

  assign count = sums[0+:W];

endmodule
