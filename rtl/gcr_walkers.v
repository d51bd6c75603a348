`include "gcr_defs.vh"

module gcr_walkers #(
    parameter NWALKERS    = 6,
    parameter NDOMAINS    = 16,
    parameter PWC_ENTRIES = 64
) (
    input wire clk,
    input wire rst,

    // walk requests and results, one channel per walker
    input  wire [            NWALKERS-1:0] s_walk_valid,
    output wire [            NWALKERS-1:0] s_walk_ready,
    input  wire [NWALKERS*`GCR_WREQ_W-1:0] s_walk_req,
    output wire [            NWALKERS-1:0] m_wres_valid,
    input  wire [            NWALKERS-1:0] m_wres_ready,
    output wire [NWALKERS*`GCR_WRES_W-1:0] m_wres,

    // axi4 master
    output wire                       m_axi_arvalid,
    input  wire                       m_axi_arready,
    output wire [  `GCR_AXI_ID_W-1:0] m_axi_arid,
    output wire [      `GCR_PA_W-1:0] m_axi_araddr,
    output wire [                7:0] m_axi_arlen,
    output wire [                2:0] m_axi_arsize,
    output wire [                1:0] m_axi_arburst,
    output wire [                2:0] m_axi_arprot,
    output wire [                3:0] m_axi_arcache,
    output wire                       m_axi_arlock,
    input  wire                       m_axi_rvalid,
    output wire                       m_axi_rready,
    input  wire [  `GCR_AXI_ID_W-1:0] m_axi_rid,
    input  wire [`GCR_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                1:0] m_axi_rresp,
    input  wire                       m_axi_rlast,
    output wire                       m_axi_awvalid,
    input  wire                       m_axi_awready,
    output wire [  `GCR_AXI_ID_W-1:0] m_axi_awid,
    output wire [      `GCR_PA_W-1:0] m_axi_awaddr,
    output wire [                7:0] m_axi_awlen,
    output wire [                2:0] m_axi_awsize,
    output wire [                1:0] m_axi_awburst,
    output wire [                2:0] m_axi_awprot,
    output wire [                3:0] m_axi_awcache,
    output wire                       m_axi_awlock,
    output wire                       m_axi_wvalid,
    input  wire                       m_axi_wready,
    output wire [`GCR_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [                7:0] m_axi_wstrb,
    output wire                       m_axi_wlast,
    input  wire                       m_axi_bvalid,
    output wire                       m_axi_bready,
    input  wire [  `GCR_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                1:0] m_axi_bresp,

    // flushes
    input wire                    flush_fence_valid,
    input wire [`GCR_FENCE_W-1:0] flush_fence,
    input wire                    flush_domain_valid,
    input wire [    NDOMAINS-1:0] flush_domains,

    // progress and events
    output wire                           walk_hold,
    output wire                           walk_write_wait,
    output wire [           NWALKERS-1:0] stat_walk,
    output wire [NWALKERS*`GCR_DOM_W-1:0] stat_walk_domain,
    output wire                           stat_pte,
    output wire [         `GCR_DOM_W-1:0] stat_pte_domain,
    output wire [           NWALKERS-1:0] stat_adwrite,
    output wire [NWALKERS*`GCR_DOM_W-1:0] stat_adwrite_domain,
    output wire [           NWALKERS-1:0] stat_adretry,
    output wire [NWALKERS*`GCR_DOM_W-1:0] stat_adretry_domain
);

  localparam PREFIX_W = `GCR_VPN_W - 9;

  // walker context
  wire [   NWALKERS*`GCR_KIND_W-1:0] ctx_kind;
  wire [   NWALKERS*`GCR_ASID_W-1:0] ctx_asid;
  wire [   NWALKERS*`GCR_VMID_W-1:0] ctx_vmid;
  wire [    NWALKERS*`GCR_DOM_W-1:0] ctx_domain;
  wire [  NWALKERS*`GCR_LEVEL_W-1:0] ctx_s1top;
  wire [  NWALKERS*`GCR_LEVEL_W-1:0] ctx_gtop;
  wire [               NWALKERS-1:0] ctx_gmxr;
  wire [               NWALKERS-1:0] hold;
  wire [               NWALKERS-1:0] fence_wait;
  wire [               NWALKERS-1:0] ev_adwrite;
  wire [               NWALKERS-1:0] ev_adretry;

  // first-stage walk cache ports
  wire [               NWALKERS-1:0] slook_valid;
  wire [               NWALKERS-1:0] slook_ready;
  wire [      NWALKERS*PREFIX_W-1:0] slook_prefix;
  wire [               NWALKERS-1:0] slook_rsp_valid;
  wire                               slook_hit;
  wire [           `GCR_LEVEL_W-1:0] slook_level;
  wire                               slook_global;
  wire                               slook_gmxr;
  wire [             `GCR_PPN_W-1:0] slook_ppn;
  wire [               NWALKERS-1:0] sins_valid;
  wire [               NWALKERS-1:0] sins_ready;
  wire [      NWALKERS*PREFIX_W-1:0] sins_prefix;
  wire [  NWALKERS*`GCR_LEVEL_W-1:0] sins_level;
  wire [               NWALKERS-1:0] sins_global;
  wire [               NWALKERS-1:0] sins_gmxr;
  wire [    NWALKERS*`GCR_PPN_W-1:0] sins_ppn;

  // g-stage walk cache ports
  wire [               NWALKERS-1:0] glook_valid;
  wire [               NWALKERS-1:0] glook_ready;
  wire [      NWALKERS*PREFIX_W-1:0] glook_prefix;
  wire [               NWALKERS-1:0] glook_rsp_valid;
  wire                               glook_hit;
  wire [           `GCR_LEVEL_W-1:0] glook_level;
  // g-stage entries are always global
  /* verilator lint_off UNUSEDSIGNAL */
  wire                               glook_global;
  wire                               glook_gmxr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [             `GCR_PPN_W-1:0] glook_ppn;
  wire [               NWALKERS-1:0] gins_valid;
  wire [               NWALKERS-1:0] gins_ready;
  wire [      NWALKERS*PREFIX_W-1:0] gins_prefix;
  wire [  NWALKERS*`GCR_LEVEL_W-1:0] gins_level;
  wire [               NWALKERS-1:0] gins_global;
  wire [    NWALKERS*`GCR_PPN_W-1:0] gins_ppn;

  // memory ports
  wire [               NWALKERS-1:0] ar_valid;
  wire [               NWALKERS-1:0] ar_ready;
  wire [     NWALKERS*`GCR_PA_W-1:0] ar_addr;
  wire [               NWALKERS-1:0] ar_lock;
  wire [               NWALKERS-1:0] r_valid;
  wire [               NWALKERS-1:0] r_ready;
  wire [NWALKERS*`GCR_PTE_WIDTH-1:0] r_data;
  wire [             NWALKERS*2-1:0] r_resp;
  wire [               NWALKERS-1:0] aw_valid;
  wire [               NWALKERS-1:0] aw_ready;
  wire [     NWALKERS*`GCR_PA_W-1:0] aw_addr;
  wire [NWALKERS*`GCR_PTE_WIDTH-1:0] aw_data;
  wire [               NWALKERS-1:0] b_valid;
  wire [               NWALKERS-1:0] b_ready;
  wire [             NWALKERS*2-1:0] b_resp;

  // g-stage entries carry kind G and no ASID
  wire [   NWALKERS*`GCR_KIND_W-1:0] g_kind;
  wire [   NWALKERS*`GCR_ASID_W-1:0] g_asid;

  genvar w;
  generate
    for (w = 0; w < NWALKERS; w = w + 1) begin : g_walker
      assign g_kind[w*`GCR_KIND_W+:`GCR_KIND_W] = `GCR_KIND_G;
      assign g_asid[w*`GCR_ASID_W+:`GCR_ASID_W] = {`GCR_ASID_W{1'b0}};

      gcr_walk #(
          .NDOMAINS(NDOMAINS)
      ) u_walk (
          .clk              (clk),
          .rst              (rst),
          .s_walk_valid     (s_walk_valid[w]),
          .s_walk_ready     (s_walk_ready[w]),
          .s_walk_req       (s_walk_req[w*`GCR_WREQ_W+:`GCR_WREQ_W]),
          .m_wres_valid     (m_wres_valid[w]),
          .m_wres_ready     (m_wres_ready[w]),
          .m_wres           (m_wres[w*`GCR_WRES_W+:`GCR_WRES_W]),
          .m_ctx_kind       (ctx_kind[w*`GCR_KIND_W+:`GCR_KIND_W]),
          .m_ctx_asid       (ctx_asid[w*`GCR_ASID_W+:`GCR_ASID_W]),
          .m_ctx_vmid       (ctx_vmid[w*`GCR_VMID_W+:`GCR_VMID_W]),
          .m_ctx_domain     (ctx_domain[w*`GCR_DOM_W+:`GCR_DOM_W]),
          .m_ctx_s1top      (ctx_s1top[w*`GCR_LEVEL_W+:`GCR_LEVEL_W]),
          .m_ctx_gtop       (ctx_gtop[w*`GCR_LEVEL_W+:`GCR_LEVEL_W]),
          .m_ctx_gmxr       (ctx_gmxr[w]),
          .m_hold           (hold[w]),
          .m_slook_valid    (slook_valid[w]),
          .m_slook_ready    (slook_ready[w]),
          .m_slook_prefix   (slook_prefix[w*PREFIX_W+:PREFIX_W]),
          .m_slook_rsp_valid(slook_rsp_valid[w]),
          .m_slook_hit      (slook_hit),
          .m_slook_level    (slook_level),
          .m_slook_global   (slook_global),
          .m_slook_gmxr     (slook_gmxr),
          .m_slook_ppn      (slook_ppn),
          .m_sins_valid     (sins_valid[w]),
          .m_sins_ready     (sins_ready[w]),
          .m_sins_prefix    (sins_prefix[w*PREFIX_W+:PREFIX_W]),
          .m_sins_level     (sins_level[w*`GCR_LEVEL_W+:`GCR_LEVEL_W]),
          .m_sins_global    (sins_global[w]),
          .m_sins_gmxr      (sins_gmxr[w]),
          .m_sins_ppn       (sins_ppn[w*`GCR_PPN_W+:`GCR_PPN_W]),
          .m_glook_valid    (glook_valid[w]),
          .m_glook_ready    (glook_ready[w]),
          .m_glook_prefix   (glook_prefix[w*PREFIX_W+:PREFIX_W]),
          .m_glook_rsp_valid(glook_rsp_valid[w]),
          .m_glook_hit      (glook_hit),
          .m_glook_level    (glook_level),
          .m_glook_ppn      (glook_ppn),
          .m_gins_valid     (gins_valid[w]),
          .m_gins_ready     (gins_ready[w]),
          .m_gins_prefix    (gins_prefix[w*PREFIX_W+:PREFIX_W]),
          .m_gins_level     (gins_level[w*`GCR_LEVEL_W+:`GCR_LEVEL_W]),
          .m_gins_global    (gins_global[w]),
          .m_gins_ppn       (gins_ppn[w*`GCR_PPN_W+:`GCR_PPN_W]),
          .m_ar_valid       (ar_valid[w]),
          .m_ar_ready       (ar_ready[w]),
          .m_ar_addr        (ar_addr[w*`GCR_PA_W+:`GCR_PA_W]),
          .m_ar_lock        (ar_lock[w]),
          .m_r_valid        (r_valid[w]),
          .m_r_ready        (r_ready[w]),
          .m_r_data         (r_data[w*`GCR_PTE_WIDTH+:`GCR_PTE_WIDTH]),
          .m_r_resp         (r_resp[w*2+:2]),
          .m_aw_valid       (aw_valid[w]),
          .m_aw_ready       (aw_ready[w]),
          .m_aw_addr        (aw_addr[w*`GCR_PA_W+:`GCR_PA_W]),
          .m_aw_data        (aw_data[w*`GCR_PTE_WIDTH+:`GCR_PTE_WIDTH]),
          .m_b_valid        (b_valid[w]),
          .m_b_ready        (b_ready[w]),
          .m_b_resp         (b_resp[w*2+:2]),
          .m_fence_wait     (fence_wait[w]),
          .m_ev_adwrite     (ev_adwrite[w]),
          .m_ev_adretry     (ev_adretry[w]),
          .flush_fence_valid(flush_fence_valid),
          .flush_fence      (flush_fence)
      );
    end
  endgenerate

  // first-stage walk cache (kinds S and VS)
  gcr_pwc #(
      .NWALKERS(NWALKERS),
      .NDOMAINS(NDOMAINS),
      .ENTRIES (PWC_ENTRIES)
  ) u_spwc (
      .clk               (clk),
      .rst               (rst),
      .s_kind            (ctx_kind),
      .s_top             (ctx_s1top),
      .s_asid            (ctx_asid),
      .s_vmid            (ctx_vmid),
      .s_domain          (ctx_domain),
      .s_gmxr            (ctx_gmxr),
      .s_lookup_valid    (slook_valid),
      .s_lookup_ready    (slook_ready),
      .s_lookup_prefix   (slook_prefix),
      .s_lookup_rsp_valid(slook_rsp_valid),
      .s_lookup_hit      (slook_hit),
      .s_lookup_level    (slook_level),
      .s_lookup_global   (slook_global),
      .s_lookup_gmxr     (slook_gmxr),
      .s_lookup_ppn      (slook_ppn),
      .s_insert_valid    (sins_valid),
      .s_insert_ready    (sins_ready),
      .s_insert_prefix   (sins_prefix),
      .s_insert_level    (sins_level),
      .s_insert_global   (sins_global),
      .s_insert_gmxr     (sins_gmxr),
      .s_insert_ppn      (sins_ppn),
      .flush_fence_valid (flush_fence_valid),
      .flush_fence       (flush_fence),
      .flush_domain_valid(flush_domain_valid),
      .flush_domains     (flush_domains)
  );

  // g-stage walk cache
  gcr_pwc #(
      .NWALKERS(NWALKERS),
      .NDOMAINS(NDOMAINS),
      .ENTRIES (PWC_ENTRIES)
  ) u_gpwc (
      .clk               (clk),
      .rst               (rst),
      .s_kind            (g_kind),
      .s_top             (ctx_gtop),
      .s_asid            (g_asid),
      .s_vmid            (ctx_vmid),
      .s_domain          (ctx_domain),
      .s_gmxr            (ctx_gmxr),
      .s_lookup_valid    (glook_valid),
      .s_lookup_ready    (glook_ready),
      .s_lookup_prefix   (glook_prefix),
      .s_lookup_rsp_valid(glook_rsp_valid),
      .s_lookup_hit      (glook_hit),
      .s_lookup_level    (glook_level),
      .s_lookup_global   (glook_global),
      .s_lookup_gmxr     (glook_gmxr),
      .s_lookup_ppn      (glook_ppn),
      .s_insert_valid    (gins_valid),
      .s_insert_ready    (gins_ready),
      .s_insert_prefix   (gins_prefix),
      .s_insert_level    (gins_level),
      .s_insert_global   (gins_global),
      .s_insert_gmxr     ({NWALKERS{1'b0}}),
      .s_insert_ppn      (gins_ppn),
      .flush_fence_valid (flush_fence_valid),
      .flush_fence       (flush_fence),
      .flush_domain_valid(flush_domain_valid),
      .flush_domains     (flush_domains)
  );

  // axi master
  gcr_axi #(
      .NWALKERS(NWALKERS)
  ) u_axi (
      .clk          (clk),
      .rst          (rst),
      .s_ar_valid   (ar_valid),
      .s_ar_ready   (ar_ready),
      .s_ar_addr    (ar_addr),
      .s_ar_lock    (ar_lock),
      .s_r_valid    (r_valid),
      .s_r_ready    (r_ready),
      .s_r_data     (r_data),
      .s_r_resp     (r_resp),
      .s_aw_valid   (aw_valid),
      .s_aw_ready   (aw_ready),
      .s_aw_addr    (aw_addr),
      .s_aw_data    (aw_data),
      .s_b_valid    (b_valid),
      .s_b_ready    (b_ready),
      .s_b_resp     (b_resp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arlock (m_axi_arlock),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp)
  );

  // A read's walker keeps its domain until the data returns, so the domain
  // is taken from the walker at the address handshake.
  reg     [`GCR_DOM_W-1:0] ar_domain;
  integer                  a;

  always @* begin
    ar_domain = {`GCR_DOM_W{1'b0}};
    for (a = 0; a < NWALKERS; a = a + 1) begin
      if (m_axi_arid == a[`GCR_AXI_ID_W-1:0]) begin
        ar_domain = ctx_domain[a*`GCR_DOM_W+:`GCR_DOM_W];
      end
    end
  end

  // accepted walks take their domain from the request
  wire [NWALKERS*`GCR_DOM_W-1:0] walk_domain;

  generate
    for (w = 0; w < NWALKERS; w = w + 1) begin : g_walk_domain
      // only the domain field is used here
      /* verilator lint_off UNUSEDSIGNAL */
      wire [`GCR_WREQ_W-1:0] request = s_walk_req[w*`GCR_WREQ_W+:`GCR_WREQ_W];
      /* verilator lint_on UNUSEDSIGNAL */
      assign walk_domain[w*`GCR_DOM_W+:`GCR_DOM_W] = request[`GCR_CTX_DOM];
    end
  endgenerate

  // events
  assign walk_hold           = |hold;
  assign walk_write_wait     = |fence_wait;
  // The register file registers every event on arrival, so the pulses leave in the
  // cycle of the event to keep the counters at the stated delay.
  assign stat_walk           = s_walk_valid & s_walk_ready;
  assign stat_walk_domain    = walk_domain;
  assign stat_pte            = m_axi_arvalid & m_axi_arready;
  assign stat_pte_domain     = ar_domain;
  assign stat_adwrite        = ev_adwrite;
  assign stat_adwrite_domain = ctx_domain;
  assign stat_adretry        = ev_adretry;
  assign stat_adretry_domain = ctx_domain;

endmodule
