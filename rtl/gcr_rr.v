module gcr_rr #(
    parameter N = 4
) (
    input  wire [N-1:0] req,
    input  wire [N-1:0] mask,
    output wire [N-1:0] grant,
    output wire [N-1:0] grant_above
);

  localparam LEVELS = (N > 1) ? $clog2(N) : 1;

  wire [N-1:0] masked = req & mask;
  wire [(LEVELS+1)*N-1:0] masked_scan;
  wire [(LEVELS+1)*N-1:0] req_scan;
  wire [N-1:0] masked_from;
  wire [N-1:0] req_from;
  wire [N-1:0] grant_from;

  // prefix or from bit 0 upwards, log depth
  assign masked_scan[N-1:0] = masked;
  assign req_scan[N-1:0] = req;

  genvar level;
  genvar i;
  generate
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
      localparam SPAN = 1 << (level - 1);

      for (i = 0; i < N; i = i + 1) begin : g_bit
        if (i >= SPAN) begin : g_merge
          assign masked_scan[level*N+i] = masked_scan[(level-1)*N+i] | masked_scan[(level-1)*N+i-SPAN];
          assign req_scan[level*N+i] = req_scan[(level-1)*N+i] | req_scan[(level-1)*N+i-SPAN];
        end else begin : g_pass
          assign masked_scan[level*N+i] = masked_scan[(level-1)*N+i];
          assign req_scan[level*N+i] = req_scan[(level-1)*N+i];
        end
      end
    end
  endgenerate

  assign masked_from = masked_scan[LEVELS*N+:N];
  assign req_from = req_scan[LEVELS*N+:N];

  // first request at or above the mask, else the first request
  assign grant_from = masked_from[N-1] ? masked_from : req_from;

  generate
    if (N > 1) begin : g_wide
      assign grant_above = {grant_from[N-2:0], 1'b0};
    end else begin : g_single
      assign grant_above = 1'b0;
    end
  endgenerate

  assign grant = grant_from & ~grant_above;

endmodule
