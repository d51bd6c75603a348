`include "gcr_defs.vh"

module gcr_csr_evinc #(
    parameter N        = 4,
    parameter NDOMAINS = 16,
    parameter INC_W    = 6
) (
    input  wire [  N*`GCR_DOM_W-1:0] domain,
    input  wire [             N-1:0] valid,
    output wire [NDOMAINS*INC_W-1:0] inc
);

  localparam DOM_W = `GCR_DOM_W;

  genvar d;
  genvar i;
  generate
    for (d = 0; d < NDOMAINS; d = d + 1) begin : g_domain
      localparam [DOM_W-1:0] DOMAIN = d;
      wire [N-1:0] match;

      for (i = 0; i < N; i = i + 1) begin : g_event
        assign match[i] = valid[i] & (domain[i*DOM_W+:DOM_W] == DOMAIN);
      end

      gcr_csr_popcount #(
          .N(N),
          .W(INC_W)
      ) u_popcount (
          .bits (match),
          .count(inc[d*INC_W+:INC_W])
      );
    end
  endgenerate

endmodule
