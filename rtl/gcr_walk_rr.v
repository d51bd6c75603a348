module gcr_walk_rr #(
    parameter N = 4
) (
    input  wire         clk,
    input  wire         rst,
    input  wire [N-1:0] req,
    input  wire         enable,
    output wire [N-1:0] grant
);

  localparam [N-1:0] ONE = {{(N - 1) {1'b0}}, 1'b1};

  // requesters above the last grant go first
  reg  [N-1:0] above_reg;

  wire [N-1:0] masked = req & above_reg;
  wire [N-1:0] pool = (|masked) ? masked : req;
  wire [N-1:0] pick = pool & ~(pool - ONE);

  assign grant = enable ? pick : {N{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      above_reg <= {N{1'b1}};
    end else if (|grant) begin
      above_reg <= ~((grant - ONE) | grant);
    end
  end

endmodule
