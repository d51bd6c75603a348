`include "gcr_defs.vh"

module gcr_ctpace #(
    parameter NDOMAINS = 16
) (
    input wire clk,
    input wire rst,

    // per-domain policy
    input wire [             NDOMAINS-1:0] ct_enable,
    input wire [NDOMAINS*`GCR_CT_DL_W-1:0] ct_deadline,

    // request at the port
    input  wire [`GCR_DOM_W-1:0] request_domain,
    output wire                  request_blocked,

    // mshrs of this l1
    input  wire [`GCR_MSHRS-1:0] allocate,
    input  wire [`GCR_MSHRS-1:0] mshr_open,
    output wire [`GCR_MSHRS-1:0] mshr_paced,
    output wire [`GCR_MSHRS-1:0] mshr_due,

    // releases of the other l1 of the core, and ours for it
    input  wire [            `GCR_MSHRS-1:0] peer_pending,
    input  wire [`GCR_MSHRS*`GCR_CT_DL_W-1:0] peer_remain,
    output wire [            `GCR_MSHRS-1:0] pending,
    output wire [`GCR_MSHRS*`GCR_CT_DL_W-1:0] remain
);

  localparam DL_W = `GCR_CT_DL_W;
  localparam NPACED = 2 * `GCR_MSHRS;

  // policy of the requesting domain
  reg                  domain_enable;
  reg     [DL_W-1:0] domain_deadline;
  integer              d;

  always @(*) begin
    domain_enable   = 1'b0;
    domain_deadline = {DL_W{1'b0}};
    for (d = 0; d < NDOMAINS; d = d + 1) begin
      if (request_domain == d[`GCR_DOM_W-1:0]) begin
        domain_enable   = ct_enable[d];
        domain_deadline = ct_deadline[d*DL_W+:DL_W];
      end
    end
  end

  // Cycles left to each release, counted down from acceptance so that no adder sits on the
  // port path. The count stops at zero, which marks the release cycle and every later one.
  reg [`GCR_MSHRS-1:0] paced_reg;
  reg [      DL_W-1:0] remain_reg[0:`GCR_MSHRS-1];
  integer              m;

  always @(posedge clk) begin
    for (m = 0; m < `GCR_MSHRS; m = m + 1) begin
      if (rst) begin
        paced_reg[m]  <= 1'b0;
        remain_reg[m] <= {DL_W{1'b0}};
      end else if (allocate[m]) begin
        paced_reg[m]  <= domain_enable;
        remain_reg[m] <= (domain_deadline == {DL_W{1'b0}}) ? {DL_W{1'b0}}
                                                            : domain_deadline - 1'b1;
      end else if (remain_reg[m] != {DL_W{1'b0}}) begin
        remain_reg[m] <= remain_reg[m] - 1'b1;
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < `GCR_MSHRS; g = g + 1) begin : g_mshr
      assign mshr_paced[g]           = paced_reg[g];
      assign mshr_due[g]             = remain_reg[g] == {DL_W{1'b0}};
      assign pending[g]              = paced_reg[g] & mshr_open[g];
      assign remain[g*DL_W+:DL_W] = remain_reg[g];
    end
  endgenerate

  // pending releases of the core
  wire [  NPACED-1:0] core_pending;
  wire [NPACED*DL_W-1:0] core_remain;
  reg  [  NPACED-1:0] collide;
  reg  [  NPACED-1:0] release_next;
  reg  [    DL_W-1:0] left;
  integer             p;

  assign core_pending = {peer_pending, pending};
  assign core_remain  = {peer_remain, remain};

  always @(*) begin
    for (p = 0; p < NPACED; p = p + 1) begin
      left            = core_remain[p*DL_W+:DL_W];
      collide[p]      = core_pending[p] & (left != {DL_W{1'b0}}) & (left == domain_deadline);
      release_next[p] = core_pending[p] & (left == {{(DL_W - 1) {1'b0}}, 1'b1});
    end
  end

  // the slot before a release stays empty, and two releases of a core never share a cycle
  assign request_blocked = (|release_next) | (domain_enable & (|collide));

endmodule
