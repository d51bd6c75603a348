`include "gcr_defs.vh"

module gcr_csr_cnt #(
    parameter NCORES   = 8,
    parameter NWALKERS = 6,
    parameter NDOMAINS = 16
) (
    input wire clk,
    input wire rst,

    // l2 banks
    input wire [   `GCR_NBANKS-1:0] stat_lookup,
    input wire [   `GCR_NBANKS-1:0] stat_hit,
    input wire [   `GCR_NBANKS-1:0] stat_retry,
    input wire [`GCR_NBANKS*`GCR_DOM_W-1:0] stat_domain,
    input wire [   `GCR_NBANKS-1:0] stat_drop,
    input wire [`GCR_NBANKS*`GCR_DOM_W-1:0] stat_drop_domain,

    // walkers
    input wire [           NWALKERS-1:0] stat_walk,
    input wire [NWALKERS*`GCR_DOM_W-1:0] stat_walk_domain,
    input wire                           stat_pte,
    input wire [         `GCR_DOM_W-1:0] stat_pte_domain,
    input wire [           NWALKERS-1:0] stat_adwrite,
    input wire [NWALKERS*`GCR_DOM_W-1:0] stat_adwrite_domain,
    input wire [           NWALKERS-1:0] stat_adretry,
    input wire [NWALKERS*`GCR_DOM_W-1:0] stat_adretry_domain,

    // l1 tlbs
    input wire [           2*NCORES-1:0] wfault_valid,
    input wire [2*NCORES*`GCR_DOM_W-1:0] wfault_domain,
    input wire [           2*NCORES-1:0] overrun_valid,
    input wire [2*NCORES*`GCR_DOM_W-1:0] overrun_domain,

    // fence ports
    input wire [           NCORES-1:0] stat_fence,
    input wire [NCORES*`GCR_DOM_W-1:0] stat_fence_domain,

    // read port
    input  wire [`GCR_DOM_W-1:0] rd_domain,
    input  wire [           3:0] rd_code,
    output wire [          31:0] rd_data
);

  localparam DOM_W = `GCR_DOM_W;
  localparam NBANKS = `GCR_NBANKS;
  localparam NL1 = 2 * NCORES;
  localparam NCNT = `GCR_NCOUNTERS;
  localparam CNT_W = 32;
  localparam INC_W = 6;

  // event inputs, registered
  reg [NBANKS-1:0] lookup_reg;
  reg [NBANKS-1:0] hit_reg;
  reg [NBANKS-1:0] retry_reg;
  reg [NBANKS*DOM_W-1:0] domain_reg;
  reg [NBANKS-1:0] drop_reg;
  reg [NBANKS*DOM_W-1:0] drop_domain_reg;
  reg [NWALKERS-1:0] walk_reg;
  reg [NWALKERS*DOM_W-1:0] walk_domain_reg;
  reg pte_reg;
  reg [DOM_W-1:0] pte_domain_reg;
  reg [NWALKERS-1:0] adwrite_reg;
  reg [NWALKERS*DOM_W-1:0] adwrite_domain_reg;
  reg [NWALKERS-1:0] adretry_reg;
  reg [NWALKERS*DOM_W-1:0] adretry_domain_reg;
  reg [NCORES-1:0] fence_reg;
  reg [NCORES*DOM_W-1:0] fence_domain_reg;

  always @(posedge clk) begin
    if (rst) begin
      lookup_reg  <= {NBANKS{1'b0}};
      hit_reg     <= {NBANKS{1'b0}};
      retry_reg   <= {NBANKS{1'b0}};
      drop_reg    <= {NBANKS{1'b0}};
      walk_reg    <= {NWALKERS{1'b0}};
      pte_reg     <= 1'b0;
      fence_reg   <= {NCORES{1'b0}};
      adwrite_reg <= {NWALKERS{1'b0}};
      adretry_reg <= {NWALKERS{1'b0}};
    end else begin
      lookup_reg  <= stat_lookup;
      hit_reg     <= stat_hit;
      retry_reg   <= stat_retry;
      drop_reg    <= stat_drop;
      walk_reg    <= stat_walk;
      pte_reg     <= stat_pte;
      fence_reg   <= stat_fence;
      adwrite_reg <= stat_adwrite;
      adretry_reg <= stat_adretry;
    end
  end

  always @(posedge clk) begin
    domain_reg         <= stat_domain;
    drop_domain_reg    <= stat_drop_domain;
    walk_domain_reg    <= stat_walk_domain;
    pte_domain_reg     <= stat_pte_domain;
    fence_domain_reg   <= stat_fence_domain;
    adwrite_domain_reg <= stat_adwrite_domain;
    adretry_domain_reg <= stat_adretry_domain;
  end

  // The l1 events leave a flop in the cycle after the event, so they skip the input register.

  // per-domain increments of each counter
  wire [NCNT*NDOMAINS*INC_W-1:0] class_inc;

  gcr_csr_evinc #(
      .N       (NBANKS),
      .NDOMAINS(NDOMAINS),
      .INC_W   (INC_W)
  ) u_lookup (
      .domain(domain_reg),
      .valid (lookup_reg),
      .inc   (class_inc[`GCR_CNT_LOOKUP*NDOMAINS*INC_W+:NDOMAINS*INC_W])
  );

  gcr_csr_evinc #(
      .N       (NBANKS),
      .NDOMAINS(NDOMAINS),
      .INC_W   (INC_W)
  ) u_hit (
      .domain(domain_reg),
      .valid (hit_reg),
      .inc   (class_inc[`GCR_CNT_HIT*NDOMAINS*INC_W+:NDOMAINS*INC_W])
  );

  gcr_csr_evinc #(
      .N       (NWALKERS),
      .NDOMAINS(NDOMAINS),
      .INC_W   (INC_W)
  ) u_walk (
      .domain(walk_domain_reg),
      .valid (walk_reg),
      .inc   (class_inc[`GCR_CNT_WALK*NDOMAINS*INC_W+:NDOMAINS*INC_W])
  );

  gcr_csr_evinc #(
      .N       (1),
      .NDOMAINS(NDOMAINS),
      .INC_W   (INC_W)
  ) u_pte (
      .domain(pte_domain_reg),
      .valid (pte_reg),
      .inc   (class_inc[`GCR_CNT_PTE*NDOMAINS*INC_W+:NDOMAINS*INC_W])
  );

  gcr_csr_evinc #(
      .N       (NBANKS),
      .NDOMAINS(NDOMAINS),
      .INC_W   (INC_W)
  ) u_retry (
      .domain(domain_reg),
      .valid (retry_reg),
      .inc   (class_inc[`GCR_CNT_RETRY*NDOMAINS*INC_W+:NDOMAINS*INC_W])
  );

  gcr_csr_evinc #(
      .N       (NBANKS),
      .NDOMAINS(NDOMAINS),
      .INC_W   (INC_W)
  ) u_drop (
      .domain(drop_domain_reg),
      .valid (drop_reg),
      .inc   (class_inc[`GCR_CNT_DROP*NDOMAINS*INC_W+:NDOMAINS*INC_W])
  );

  gcr_csr_evinc #(
      .N       (NL1),
      .NDOMAINS(NDOMAINS),
      .INC_W   (INC_W)
  ) u_wfault (
      .domain(wfault_domain),
      .valid (wfault_valid),
      .inc   (class_inc[`GCR_CNT_WFAULT*NDOMAINS*INC_W+:NDOMAINS*INC_W])
  );

  gcr_csr_evinc #(
      .N       (NL1),
      .NDOMAINS(NDOMAINS),
      .INC_W   (INC_W)
  ) u_overrun (
      .domain(overrun_domain),
      .valid (overrun_valid),
      .inc   (class_inc[`GCR_CNT_OVERRUN*NDOMAINS*INC_W+:NDOMAINS*INC_W])
  );

  gcr_csr_evinc #(
      .N       (NCORES),
      .NDOMAINS(NDOMAINS),
      .INC_W   (INC_W)
  ) u_fence (
      .domain(fence_domain_reg),
      .valid (fence_reg),
      .inc   (class_inc[`GCR_CNT_FENCE*NDOMAINS*INC_W+:NDOMAINS*INC_W])
  );

  gcr_csr_evinc #(
      .N       (NWALKERS),
      .NDOMAINS(NDOMAINS),
      .INC_W   (INC_W)
  ) u_adwrite (
      .domain(adwrite_domain_reg),
      .valid (adwrite_reg),
      .inc   (class_inc[`GCR_CNT_ADWRITE*NDOMAINS*INC_W+:NDOMAINS*INC_W])
  );

  gcr_csr_evinc #(
      .N       (NWALKERS),
      .NDOMAINS(NDOMAINS),
      .INC_W   (INC_W)
  ) u_adretry (
      .domain(adretry_domain_reg),
      .valid (adretry_reg),
      .inc   (class_inc[`GCR_CNT_ADRETRY*NDOMAINS*INC_W+:NDOMAINS*INC_W])
  );

  // increments registered, then added; counter d*NCNT + k
  reg  [NDOMAINS*NCNT*INC_W-1:0] inc_reg;
  reg  [NDOMAINS*NCNT*CNT_W-1:0] count_reg;
  wire [NDOMAINS*NCNT*INC_W-1:0] inc_next;

  genvar d;
  genvar k;
  generate
    for (d = 0; d < NDOMAINS; d = d + 1) begin : g_domain
      for (k = 0; k < NCNT; k = k + 1) begin : g_counter
        localparam INDEX = d * NCNT + k;

        wire [INC_W-1:0] inc = inc_reg[INDEX*INC_W+:INC_W];
        wire [CNT_W-1:0] count = count_reg[INDEX*CNT_W+:CNT_W];

        assign inc_next[INDEX*INC_W+:INC_W] = class_inc[(k*NDOMAINS+d)*INC_W+:INC_W];

        always @(posedge clk) begin
          if (rst) begin
            inc_reg[INDEX*INC_W+:INC_W]   <= {INC_W{1'b0}};
            count_reg[INDEX*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
          end else begin
            inc_reg[INDEX*INC_W+:INC_W]   <= inc_next[INDEX*INC_W+:INC_W];
            count_reg[INDEX*CNT_W+:CNT_W] <= count + {{(CNT_W - INC_W) {1'b0}}, inc};
          end
        end
      end
    end
  endgenerate

  // read select, and-or over every counter
  reg [CNT_W-1:0] rd_value;
  integer rd_d;
  integer rd_k;
  always @* begin
    rd_value = {CNT_W{1'b0}};
    for (rd_d = 0; rd_d < NDOMAINS; rd_d = rd_d + 1) begin
      for (rd_k = 0; rd_k < NCNT; rd_k = rd_k + 1) begin
        if (rd_domain == rd_d[DOM_W-1:0] && rd_code == rd_k[3:0]) begin
          rd_value = rd_value | count_reg[(rd_d*NCNT+rd_k)*CNT_W+:CNT_W];
        end
      end
    end
  end

  assign rd_data = rd_value;

endmodule
