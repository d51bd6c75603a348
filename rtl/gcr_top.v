`include "gcr_defs.vh"

module gcr_top #(
  parameter NCORES      = 8,
  parameter L1_ENTRIES  = 32,
  parameter L2_ENTRIES  = 2048,
  parameter L2_WAYS     = 8,
  parameter NWALKERS    = 6,
  parameter NDOMAINS    = 16,
  parameter SP_ENTRIES  = 128,
  parameter PWC_ENTRIES = 64
) (
  input  wire                           clk,
  input  wire                           rst,

  // translate request
  input  wire [NCORES-1:0]              s_xlat_valid,
  output wire [NCORES-1:0]              s_xlat_ready,
  input  wire [NCORES*`GCR_TAG_W-1:0]   s_xlat_tag,
  input  wire [NCORES*`GCR_VA_W-1:0]    s_xlat_va,
  input  wire [NCORES*`GCR_ACC_W-1:0]   s_xlat_access,
  input  wire [NCORES*`GCR_PRIV_W-1:0]  s_xlat_priv,
  input  wire [NCORES-1:0]              s_xlat_virt,
  input  wire [NCORES-1:0]              s_xlat_sum,
  input  wire [NCORES-1:0]              s_xlat_mxr,
  input  wire [NCORES-1:0]              s_xlat_gmxr,
  input  wire [NCORES*`GCR_ASID_W-1:0]  s_xlat_asid,
  input  wire [NCORES*`GCR_VMID_W-1:0]  s_xlat_vmid,
  input  wire [NCORES*`GCR_DOM_W-1:0]   s_xlat_domain,
  input  wire [NCORES*`GCR_MODE_W-1:0]  s_xlat_satp_mode,
  input  wire [NCORES*`GCR_PPN_W-1:0]   s_xlat_satp_ppn,
  input  wire [NCORES*`GCR_MODE_W-1:0]  s_xlat_hgatp_mode,
  input  wire [NCORES*`GCR_PPN_W-1:0]   s_xlat_hgatp_ppn,
  input  wire [NCORES-1:0]              s_xlat_adue,
  input  wire [NCORES-1:0]              s_xlat_gadue,

  // translate response
  output wire [NCORES-1:0]              s_xlat_rsp_valid,
  input  wire [NCORES-1:0]              s_xlat_rsp_ready,
  output wire [NCORES*`GCR_TAG_W-1:0]   s_xlat_rsp_tag,
  output wire [NCORES*`GCR_PA_W-1:0]    s_xlat_rsp_pa,
  output wire [NCORES-1:0]              s_xlat_rsp_fault,
  output wire [NCORES*`GCR_CAUSE_W-1:0] s_xlat_rsp_cause,
  output wire [NCORES*`GCR_RSP_GPA_W-1:0] s_xlat_rsp_gpa,
  output wire [NCORES-1:0]              s_xlat_rsp_implicit,
  output wire [NCORES-1:0]              s_xlat_rsp_implicit_write,

  // fence
  input  wire [NCORES-1:0]              s_fence_valid,
  output wire [NCORES-1:0]              s_fence_ready,
  input  wire [NCORES*2-1:0]            s_fence_type,
  input  wire [NCORES*2-1:0]            s_fence_op,
  input  wire [NCORES*`GCR_VA_W-1:0]    s_fence_addr,
  input  wire [NCORES-1:0]              s_fence_addr_valid,
  input  wire [NCORES*`GCR_ASID_W-1:0]  s_fence_asid,
  input  wire [NCORES-1:0]              s_fence_asid_valid,
  input  wire [NCORES*`GCR_VMID_W-1:0]  s_fence_vmid,
  input  wire [NCORES-1:0]              s_fence_vmid_valid,
  input  wire [NCORES*`GCR_DOM_W-1:0]   s_fence_domain,
  input  wire [NCORES-1:0]              s_fence_domain_only,
  output wire [NCORES-1:0]              s_fence_done_valid,
  input  wire [NCORES-1:0]              s_fence_done_ready,

  // axi4 master
  output wire                           m_axi_arvalid,
  input  wire                           m_axi_arready,
  output wire [`GCR_AXI_ID_W-1:0]       m_axi_arid,
  output wire [`GCR_PA_W-1:0]           m_axi_araddr,
  output wire [7:0]                     m_axi_arlen,
  output wire [2:0]                     m_axi_arsize,
  output wire [1:0]                     m_axi_arburst,
  output wire [2:0]                     m_axi_arprot,
  output wire [3:0]                     m_axi_arcache,
  output wire                           m_axi_arlock,
  input  wire                           m_axi_rvalid,
  output wire                           m_axi_rready,
  input  wire [`GCR_AXI_ID_W-1:0]       m_axi_rid,
  input  wire [`GCR_AXI_DATA_W-1:0]     m_axi_rdata,
  input  wire [1:0]                     m_axi_rresp,
  input  wire                           m_axi_rlast,
  output wire                           m_axi_awvalid,
  input  wire                           m_axi_awready,
  output wire [`GCR_AXI_ID_W-1:0]       m_axi_awid,
  output wire [`GCR_PA_W-1:0]           m_axi_awaddr,
  output wire [7:0]                     m_axi_awlen,
  output wire [2:0]                     m_axi_awsize,
  output wire [1:0]                     m_axi_awburst,
  output wire [2:0]                     m_axi_awprot,
  output wire [3:0]                     m_axi_awcache,
  output wire                           m_axi_awlock,
  output wire                           m_axi_wvalid,
  input  wire                           m_axi_wready,
  output wire [`GCR_AXI_DATA_W-1:0]     m_axi_wdata,
  output wire [7:0]                     m_axi_wstrb,
  output wire                           m_axi_wlast,
  input  wire                           m_axi_bvalid,
  output wire                           m_axi_bready,
  input  wire [`GCR_AXI_ID_W-1:0]       m_axi_bid,
  input  wire [1:0]                     m_axi_bresp,

  // apb4 slave
  input  wire                           s_apb_psel,
  input  wire                           s_apb_penable,
  input  wire                           s_apb_pwrite,
  input  wire [11:0]                    s_apb_paddr,
  input  wire [31:0]                    s_apb_pwdata,
  input  wire [3:0]                     s_apb_pstrb,
  input  wire [2:0]                     s_apb_pprot,
  output wire                           s_apb_pready,
  output wire [31:0]                    s_apb_prdata,
  output wire                           s_apb_pslverr,

  // entropy
  input  wire                           s_entropy_valid,
  output wire                           s_entropy_ready,
  input  wire [63:0]                    s_entropy_data,

  output wire                           irq
);

  localparam SETS = L2_ENTRIES / L2_WAYS / `GCR_NBANKS;
  localparam SET_W = $clog2(SETS);
  localparam NL1 = 2 * NCORES;
  localparam NSRC = 4 * NCORES;

  // parameter ranges: an illegal value instantiates a module that does not exist
  generate
    if (NCORES < 2 || NCORES > 16) begin : g_bad_ncores
      gcr_error_ncores_out_of_range u_error ();
    end
    if (L1_ENTRIES < 8 || L1_ENTRIES > 64) begin : g_bad_l1
      gcr_error_l1_entries_out_of_range u_error ();
    end
    if (L2_ENTRIES < 512 || L2_ENTRIES > 8192 || L2_WAYS < 4 || L2_WAYS > 16) begin : g_bad_l2
      gcr_error_l2_size_out_of_range u_error ();
    end
    if (SETS < 8 || SETS > 512 || (1 << SET_W) != SETS || SETS * L2_WAYS * `GCR_NBANKS != L2_ENTRIES)
    begin : g_bad_sets
      gcr_error_sets_per_bank_not_power_of_two u_error ();
    end
    if (NWALKERS < 2 || NWALKERS > 8) begin : g_bad_walkers
      gcr_error_nwalkers_out_of_range u_error ();
    end
    if (NDOMAINS < 2 || NDOMAINS > 16) begin : g_bad_domains
      gcr_error_ndomains_out_of_range u_error ();
    end
    if (SP_ENTRIES < 16 || SP_ENTRIES > 128 || SP_ENTRIES % L2_WAYS != 0) begin : g_bad_sp
      gcr_error_sp_entries_out_of_range u_error ();
    end
    if (PWC_ENTRIES < 8 || PWC_ENTRIES > 64) begin : g_bad_pwc
      gcr_error_pwc_entries_out_of_range u_error ();
    end
  endgenerate

  // request bus per core
  wire [NCORES*`GCR_XREQ_W-1:0] xreq;
  wire [NCORES*`GCR_XRSP_W-1:0] xrsp;

  genvar c;
  generate
    for (c = 0; c < NCORES; c = c + 1) begin : g_core
      wire [`GCR_XREQ_W-1:0] req;
      wire [`GCR_XRSP_W-1:0] rsp;

      assign req[`GCR_XREQ_TAG]    = s_xlat_tag[c*`GCR_TAG_W+:`GCR_TAG_W];
      assign req[`GCR_XREQ_VA]     = s_xlat_va[c*`GCR_VA_W+:`GCR_VA_W];
      assign req[`GCR_XREQ_ACC]    = s_xlat_access[c*`GCR_ACC_W+:`GCR_ACC_W];
      assign req[`GCR_XREQ_PRIV]   = s_xlat_priv[c*`GCR_PRIV_W+:`GCR_PRIV_W];
      assign req[`GCR_XREQ_VIRT]   = s_xlat_virt[c];
      assign req[`GCR_XREQ_SUM]    = s_xlat_sum[c];
      assign req[`GCR_XREQ_MXR]    = s_xlat_mxr[c];
      assign req[`GCR_XREQ_GMXR]   = s_xlat_gmxr[c];
      assign req[`GCR_XREQ_ASID]   = s_xlat_asid[c*`GCR_ASID_W+:`GCR_ASID_W];
      assign req[`GCR_XREQ_VMID]   = s_xlat_vmid[c*`GCR_VMID_W+:`GCR_VMID_W];
      assign req[`GCR_XREQ_DOM]    = s_xlat_domain[c*`GCR_DOM_W+:`GCR_DOM_W];
      assign req[`GCR_XREQ_S1MODE] = s_xlat_satp_mode[c*`GCR_MODE_W+:`GCR_MODE_W];
      assign req[`GCR_XREQ_S1PPN]  = s_xlat_satp_ppn[c*`GCR_PPN_W+:`GCR_PPN_W];
      assign req[`GCR_XREQ_GMODE]  = s_xlat_hgatp_mode[c*`GCR_MODE_W+:`GCR_MODE_W];
      assign req[`GCR_XREQ_GPPN]   = s_xlat_hgatp_ppn[c*`GCR_PPN_W+:`GCR_PPN_W];
      assign req[`GCR_XREQ_ADUE]   = s_xlat_adue[c];
      assign req[`GCR_XREQ_GADUE]  = s_xlat_gadue[c];
      assign xreq[c*`GCR_XREQ_W+:`GCR_XREQ_W] = req;

      assign rsp = xrsp[c*`GCR_XRSP_W+:`GCR_XRSP_W];
      assign s_xlat_rsp_tag[c*`GCR_TAG_W+:`GCR_TAG_W] = rsp[`GCR_XRSP_TAG];
      assign s_xlat_rsp_pa[c*`GCR_PA_W+:`GCR_PA_W] = rsp[`GCR_XRSP_PA];
      assign s_xlat_rsp_fault[c] = rsp[`GCR_XRSP_FAULT];
      assign s_xlat_rsp_cause[c*`GCR_CAUSE_W+:`GCR_CAUSE_W] = rsp[`GCR_XRSP_CAUSE];
      assign s_xlat_rsp_gpa[c*`GCR_RSP_GPA_W+:`GCR_RSP_GPA_W] = rsp[`GCR_XRSP_GPA];
      assign s_xlat_rsp_implicit[c] = rsp[`GCR_XRSP_IMPL];
      assign s_xlat_rsp_implicit_write[c] = rsp[`GCR_XRSP_IMPLW];
    end
  endgenerate

  // index lanes
  wire [NCORES*`GCR_BANK_W-1:0]      lane_bank;
  wire [NCORES*`GCR_SET_W_MAX-1:0]   lane_set;
  wire [NCORES*`GCR_KEYGEN_W-1:0]    lane_keygen;
  wire [NDOMAINS-1:0]                key_valid;
  wire [NDOMAINS*`GCR_KEYGEN_W-1:0]  key_gen;
  wire                               rekey_valid;
  wire                               rekey_ready;
  wire [`GCR_DOM_W-1:0]              rekey_domain;
  wire                               switch_ready;
  wire                               switch_valid;
  wire [`GCR_DOM_W-1:0]              switch_domain;
  wire [`GCR_BANK_W-1:0]             fence_bank;
  wire [`GCR_SET_W_MAX-1:0]          fence_set;
  wire [`GCR_VPN_W-1:0]              fence_vpn;
  wire                               fence_virt;
  wire [`GCR_VMID_W-1:0]             fence_vmid;
  wire [`GCR_DOM_W-1:0]              fence_domain;

  gcr_idx #(
    .NCORES  (NCORES),
    .NDOMAINS(NDOMAINS),
    .SET_W   (SET_W)
  ) u_idx (
    .clk            (clk),
    .rst            (rst),
    .lane_va        (s_xlat_va),
    .lane_virt      (s_xlat_virt),
    .lane_vmid      (s_xlat_vmid),
    .lane_domain    (s_xlat_domain),
    .lane_bank      (lane_bank),
    .lane_set       (lane_set),
    .lane_keygen    (lane_keygen),
    .fence_vpn      (fence_vpn),
    .fence_virt     (fence_virt),
    .fence_vmid     (fence_vmid),
    .fence_domain   (fence_domain),
    .fence_bank     (fence_bank),
    .fence_set      (fence_set),
    .s_entropy_valid(s_entropy_valid),
    .s_entropy_ready(s_entropy_ready),
    .s_entropy_data (s_entropy_data),
    .rekey_valid    (rekey_valid),
    .rekey_ready    (rekey_ready),
    .rekey_domain   (rekey_domain),
    .switch_valid   (switch_valid),
    .switch_ready   (switch_ready),
    .switch_domain  (switch_domain),
    .key_valid      (key_valid),
    .key_gen        (key_gen)
  );

  // steering, grant, response return
  wire [NL1-1:0]                       l1req_valid;
  wire [NL1-1:0]                       l1req_ready;
  wire [NL1-1:0]                       l1rsp_valid;
  wire [NL1-1:0]                       l1rsp_ready;
  wire [NL1*`GCR_XRSP_W-1:0]           l1rsp;
  wire [NL1-1:0]                       l1rsp_release;
  wire [NL1-1:0]                       l1rsp_offered;
  wire [NL1-1:0]                       l1rsp_blocked;
  wire [NSRC-1:0]                      l2req_valid;
  wire [NSRC-1:0]                      l2req_ready;
  wire [NSRC*`GCR_L2REQ_W-1:0]         l2req;
  wire [`GCR_NBANKS-1:0]               bank_valid;
  wire [`GCR_NBANKS-1:0]               bank_ready;
  wire [`GCR_NBANKS*`GCR_L2REQ_W-1:0]  bank_req;
  wire [`GCR_NBANKS-1:0]               bout_valid;
  wire [`GCR_NBANKS*`GCR_L2RSP_W-1:0]  bout_rsp;
  wire [`GCR_NBANKS*NSRC-1:0]          bout_waiters;
  wire [`GCR_NBANKS*NSRC-1:0]          bout_taken;
  wire [`GCR_NBANKS-1:0]               bank_wake_valid;
  wire [`GCR_NBANKS*`GCR_DOM_W-1:0]    bank_wake_domain;
  wire [`GCR_NBANKS-1:0]               wake_valid;
  wire [`GCR_NBANKS*`GCR_DOM_W-1:0]    wake_domain;
  wire [NL1-1:0]                       l2rsp_valid;
  wire [NL1-1:0]                       l2rsp_mshr;
  wire [NL1*`GCR_L2RSP_W-1:0]          l2rsp;

  gcr_arb #(
    .NCORES  (NCORES),
    .NDOMAINS(NDOMAINS)
  ) u_arb (
    .clk             (clk),
    .rst             (rst),
    .s_xlat_valid    (s_xlat_valid),
    .s_xlat_ready    (s_xlat_ready),
    .s_xlat_access   (s_xlat_access),
    .m_l1req_valid   (l1req_valid),
    .m_l1req_ready   (l1req_ready),
    .s_l1rsp_valid   (l1rsp_valid),
    .s_l1rsp_ready   (l1rsp_ready),
    .s_l1rsp         (l1rsp),
    .s_l1rsp_release (l1rsp_release),
    .s_l1rsp_offered (l1rsp_offered),
    .s_l1rsp_blocked (l1rsp_blocked),
    .m_xlat_rsp_valid(s_xlat_rsp_valid),
    .m_xlat_rsp_ready(s_xlat_rsp_ready),
    .m_xlat_rsp      (xrsp),
    .s_l2req_valid   (l2req_valid),
    .s_l2req_ready   (l2req_ready),
    .s_l2req         (l2req),
    .m_bank_valid    (bank_valid),
    .m_bank_ready    (bank_ready),
    .m_bank_req      (bank_req),
    .s_bout_valid    (bout_valid),
    .s_bout_rsp      (bout_rsp),
    .s_bout_waiters  (bout_waiters),
    .s_bout_taken    (bout_taken),
    .s_wake_valid    (bank_wake_valid),
    .s_wake_domain   (bank_wake_domain),
    .m_wake_valid    (wake_valid),
    .m_wake_domain   (wake_domain),
    .m_l2rsp_valid   (l2rsp_valid),
    .m_l2rsp_mshr    (l2rsp_mshr),
    .m_l2rsp         (l2rsp)
  );

  // per-domain policy from the register file
  wire [NDOMAINS*`GCR_QUOTA_W-1:0] quota;
  wire [NDOMAINS*L2_WAYS-1:0]      way_mask;
  wire [NDOMAINS-1:0]              ct_enable;
  wire [NDOMAINS*`GCR_CT_DL_W-1:0] ct_deadline;

  // l1 progress and events, towards the fence unit and the register file
  wire [NL1*NCORES*`GCR_FENCE_SLOTS-1:0] fence_drain;
  wire [NL1-1:0]                   fence_hold;
  wire [NL1-1:0]                   fault_valid;
  wire [NL1*`GCR_FREC_W-1:0]       fault_rec;
  wire [NL1-1:0]                   overrun_valid;
  wire [NL1*`GCR_DOM_W-1:0]        overrun_domain;

  // l2 bank statistics
  wire [`GCR_NBANKS-1:0]            stat_lookup;
  wire [`GCR_NBANKS-1:0]            stat_hit;
  wire [`GCR_NBANKS-1:0]            stat_retry;
  wire [`GCR_NBANKS*`GCR_DOM_W-1:0] stat_domain;
  wire [`GCR_NBANKS-1:0]            stat_drop;
  wire [`GCR_NBANKS*`GCR_DOM_W-1:0] stat_drop_domain;

  // walker hold and events
  wire                             walk_hold;
  wire                             walk_write_wait;
  wire [NWALKERS-1:0]              stat_walk;
  wire [NWALKERS*`GCR_DOM_W-1:0]   stat_walk_domain;
  wire                             stat_pte;
  wire [`GCR_DOM_W-1:0]            stat_pte_domain;
  wire [NWALKERS-1:0]              stat_adwrite;
  wire [NWALKERS*`GCR_DOM_W-1:0]   stat_adwrite_domain;
  wire [NWALKERS-1:0]              stat_adretry;
  wire [NWALKERS*`GCR_DOM_W-1:0]   stat_adretry_domain;

  // shootdown: fences, domain flushes and the bank maintenance ops
  wire                             flush_fence_valid;
  wire [`GCR_FENCE_W-1:0]          flush_fence;
  wire [NCORES*`GCR_FENCE_SLOTS-1:0] flush_slot;
  wire                             flush_domain_valid;
  wire [NDOMAINS-1:0]              flush_domains;
  wire [`GCR_NBANKS-1:0]           mop_valid;
  wire [`GCR_NBANKS-1:0]           mop_ready;
  wire [`GCR_NBANKS*SET_W-1:0]     mop_set;
  wire [`GCR_NBANKS*NCORES*`GCR_FENCE_SLOTS-1:0] mop_slots;
  wire [`GCR_NBANKS*NCORES*`GCR_FENCE_SLOTS-1:0] mop_busy;
  wire [`GCR_NBANKS-1:0]           mop_starve;
  wire [NCORES*`GCR_FENCE_SLOTS*`GCR_FENCE_W-1:0] fence_filters;
  wire [NCORES*`GCR_FENCE_SLOTS-1:0] fence_active;
  wire                             lookup_block;
  wire [NCORES-1:0]                stat_fence;
  wire                             dflush_ready;

  wire                             dflush_valid;
  wire [NDOMAINS-1:0]              dflush_domains;

  gcr_sdn #(
    .NCORES  (NCORES),
    .NDOMAINS(NDOMAINS),
    .SET_W   (SET_W)
  ) u_sdn (
    .clk                (clk),
    .rst                (rst),
    .s_fence_valid      (s_fence_valid),
    .s_fence_ready      (s_fence_ready),
    .s_fence_type       (s_fence_type),
    .s_fence_op         (s_fence_op),
    .s_fence_addr       (s_fence_addr),
    .s_fence_addr_valid (s_fence_addr_valid),
    .s_fence_asid       (s_fence_asid),
    .s_fence_asid_valid (s_fence_asid_valid),
    .s_fence_vmid       (s_fence_vmid),
    .s_fence_vmid_valid (s_fence_vmid_valid),
    .s_fence_domain     (s_fence_domain),
    .s_fence_domain_only(s_fence_domain_only),
    .s_fence_done_valid (s_fence_done_valid),
    .s_fence_done_ready (s_fence_done_ready),
    .fence_hold         (fence_hold),
    .walk_hold          (walk_hold),
    .walk_write_wait    (walk_write_wait),
    .fence_drain        (fence_drain),
    .dflush_valid       (dflush_valid),
    .dflush_ready       (dflush_ready),
    .dflush_domains     (dflush_domains),
    .switch_valid       (switch_valid),
    .switch_ready       (switch_ready),
    .switch_domain      (switch_domain),
    .key_valid          (key_valid),
    .lane_vpn           (fence_vpn),
    .lane_virt          (fence_virt),
    .lane_vmid          (fence_vmid),
    .lane_domain        (fence_domain),
    .lane_bank          (fence_bank),
    .lane_set           (fence_set),
    .flush_fence_valid  (flush_fence_valid),
    .flush_fence        (flush_fence),
    .flush_slot         (flush_slot),
    .flush_domain_valid (flush_domain_valid),
    .flush_domains      (flush_domains),
    .mop_valid          (mop_valid),
    .mop_ready          (mop_ready),
    .mop_set            (mop_set),
    .mop_slots          (mop_slots),
    .mop_busy           (mop_busy),
    .mop_starve         (mop_starve),
    .fence_filters      (fence_filters),
    .fence_active       (fence_active),
    .lookup_block       (lookup_block),
    .stat_fence         (stat_fence)
  );

  // pending releases of each l1, read by the other l1 of its core
  wire [NL1*`GCR_MSHRS-1:0]              ct_pending;
  wire [NL1*`GCR_MSHRS*`GCR_CT_DL_W-1:0] ct_remain;

  // l1 tlbs, index 2*core + tlb
  genvar l;
  generate
    for (l = 0; l < NL1; l = l + 1) begin : g_l1
      gcr_l1tlb #(
        .CORE      (l / 2),
        .TLB       (l % 2),
        .L1_ENTRIES(L1_ENTRIES),
        .NDOMAINS  (NDOMAINS),
        .NCORES    (NCORES)
      ) u_l1tlb (
        .clk               (clk),
        .rst               (rst),
        .s_req_valid       (l1req_valid[l]),
        .s_req_ready       (l1req_ready[l]),
        .s_req             (xreq[(l/2)*`GCR_XREQ_W+:`GCR_XREQ_W]),
        .s_req_bank        (lane_bank[(l/2)*`GCR_BANK_W+:`GCR_BANK_W]),
        .s_req_set         (lane_set[(l/2)*`GCR_SET_W_MAX+:`GCR_SET_W_MAX]),
        .s_req_keygen      (lane_keygen[(l/2)*`GCR_KEYGEN_W+:`GCR_KEYGEN_W]),
        .m_rsp_valid       (l1rsp_valid[l]),
        .m_rsp_ready       (l1rsp_ready[l]),
        .m_rsp_offered     (l1rsp_offered[l]),
        .m_rsp             (l1rsp[l*`GCR_XRSP_W+:`GCR_XRSP_W]),
        .m_l2req_valid     (l2req_valid[l*`GCR_MSHRS+:`GCR_MSHRS]),
        .m_l2req_ready     (l2req_ready[l*`GCR_MSHRS+:`GCR_MSHRS]),
        .m_l2req           (l2req[l*`GCR_MSHRS*`GCR_L2REQ_W+:`GCR_MSHRS*`GCR_L2REQ_W]),
        .s_l2rsp_valid     (l2rsp_valid[l]),
        .s_l2rsp_mshr      (l2rsp_mshr[l]),
        .s_l2rsp           (l2rsp[l*`GCR_L2RSP_W+:`GCR_L2RSP_W]),
        .s_wake_valid      (wake_valid),
        .s_wake_domain     (wake_domain),
        .flush_fence_valid (flush_fence_valid),
        .flush_fence       (flush_fence),
        .flush_slot        (flush_slot),
        .flush_domain_valid(flush_domain_valid),
        .flush_domains     (flush_domains),
        .quota             (quota),
        .ct_enable         (ct_enable),
        .ct_deadline       (ct_deadline),
        .m_rsp_blocked     (l1rsp_blocked[l]),
        .m_rsp_release     (l1rsp_release[l]),
        .ct_peer_pending   (ct_pending[(l^1)*`GCR_MSHRS+:`GCR_MSHRS]),
        .ct_peer_remain    (ct_remain[(l^1)*`GCR_MSHRS*`GCR_CT_DL_W+:`GCR_MSHRS*`GCR_CT_DL_W]),
        .ct_pending        (ct_pending[l*`GCR_MSHRS+:`GCR_MSHRS]),
        .ct_remain         (ct_remain[l*`GCR_MSHRS*`GCR_CT_DL_W+:`GCR_MSHRS*`GCR_CT_DL_W]),
        .fence_drain       (fence_drain[l*NCORES*`GCR_FENCE_SLOTS+:NCORES*`GCR_FENCE_SLOTS]),
        .fence_hold        (fence_hold[l]),
        .fault_valid       (fault_valid[l]),
        .fault_rec         (fault_rec[l*`GCR_FREC_W+:`GCR_FREC_W]),
        .overrun_valid     (overrun_valid[l]),
        .overrun_domain    (overrun_domain[l*`GCR_DOM_W+:`GCR_DOM_W])
      );
    end
  endgenerate

  // shared l2
  wire [NWALKERS-1:0]              walk_valid;
  wire [NWALKERS-1:0]              walk_ready;
  wire [NWALKERS*`GCR_WREQ_W-1:0]  walk_req;
  wire [NWALKERS-1:0]              wres_valid;
  wire [NWALKERS-1:0]              wres_ready;
  wire [NWALKERS*`GCR_WRES_W-1:0]  wres;

  gcr_l2tlb #(
    .NCORES    (NCORES),
    .L2_ENTRIES(L2_ENTRIES),
    .L2_WAYS   (L2_WAYS),
    .NWALKERS  (NWALKERS),
    .NDOMAINS  (NDOMAINS),
    .SP_ENTRIES(SP_ENTRIES)
  ) u_l2tlb (
    .clk               (clk),
    .rst               (rst),
    .s_req_valid       (bank_valid),
    .s_req_ready       (bank_ready),
    .s_req             (bank_req),
    .m_out_valid       (bout_valid),
    .m_out_rsp         (bout_rsp),
    .m_out_waiters     (bout_waiters),
    .m_out_taken       (bout_taken),
    .m_wake_valid      (bank_wake_valid),
    .m_wake_domain     (bank_wake_domain),
    .m_walk_valid      (walk_valid),
    .m_walk_ready      (walk_ready),
    .m_walk_req        (walk_req),
    .s_wres_valid      (wres_valid),
    .s_wres_ready      (wres_ready),
    .s_wres            (wres),
    .key_valid         (key_valid),
    .key_gen           (key_gen),
    .way_mask          (way_mask),
    .flush_domain_valid(flush_domain_valid),
    .flush_domains     (flush_domains),
    .flush_fence_valid (flush_fence_valid),
    .flush_fence       (flush_fence),
    .mop_valid         (mop_valid),
    .mop_ready         (mop_ready),
    .mop_set           (mop_set),
    .mop_slots         (mop_slots),
    .mop_busy          (mop_busy),
    .mop_starve        (mop_starve),
    .fence_filters     (fence_filters),
    .fence_active      (fence_active),
    .lookup_block      (lookup_block),
    .stat_lookup       (stat_lookup),
    .stat_hit          (stat_hit),
    .stat_retry        (stat_retry),
    .stat_drop         (stat_drop),
    .stat_domain       (stat_domain),
    .stat_drop_domain  (stat_drop_domain)
  );

  // walkers, walk caches, axi master
  gcr_walkers #(
    .NWALKERS   (NWALKERS),
    .NDOMAINS   (NDOMAINS),
    .PWC_ENTRIES(PWC_ENTRIES)
  ) u_walkers (
    .clk                (clk),
    .rst                (rst),
    .s_walk_valid       (walk_valid),
    .s_walk_ready       (walk_ready),
    .s_walk_req         (walk_req),
    .m_wres_valid       (wres_valid),
    .m_wres_ready       (wres_ready),
    .m_wres             (wres),
    .m_axi_arvalid      (m_axi_arvalid),
    .m_axi_arready      (m_axi_arready),
    .m_axi_arid         (m_axi_arid),
    .m_axi_araddr       (m_axi_araddr),
    .m_axi_arlen        (m_axi_arlen),
    .m_axi_arsize       (m_axi_arsize),
    .m_axi_arburst      (m_axi_arburst),
    .m_axi_arprot       (m_axi_arprot),
    .m_axi_arcache      (m_axi_arcache),
    .m_axi_arlock       (m_axi_arlock),
    .m_axi_rvalid       (m_axi_rvalid),
    .m_axi_rready       (m_axi_rready),
    .m_axi_rid          (m_axi_rid),
    .m_axi_rdata        (m_axi_rdata),
    .m_axi_rresp        (m_axi_rresp),
    .m_axi_rlast        (m_axi_rlast),
    .m_axi_awvalid      (m_axi_awvalid),
    .m_axi_awready      (m_axi_awready),
    .m_axi_awid         (m_axi_awid),
    .m_axi_awaddr       (m_axi_awaddr),
    .m_axi_awlen        (m_axi_awlen),
    .m_axi_awsize       (m_axi_awsize),
    .m_axi_awburst      (m_axi_awburst),
    .m_axi_awprot       (m_axi_awprot),
    .m_axi_awcache      (m_axi_awcache),
    .m_axi_awlock       (m_axi_awlock),
    .m_axi_wvalid       (m_axi_wvalid),
    .m_axi_wready       (m_axi_wready),
    .m_axi_wdata        (m_axi_wdata),
    .m_axi_wstrb        (m_axi_wstrb),
    .m_axi_wlast        (m_axi_wlast),
    .m_axi_bvalid       (m_axi_bvalid),
    .m_axi_bready       (m_axi_bready),
    .m_axi_bid          (m_axi_bid),
    .m_axi_bresp        (m_axi_bresp),
    .flush_fence_valid  (flush_fence_valid),
    .flush_fence        (flush_fence),
    .flush_domain_valid (flush_domain_valid),
    .flush_domains      (flush_domains),
    .walk_hold          (walk_hold),
    .walk_write_wait    (walk_write_wait),
    .stat_walk          (stat_walk),
    .stat_walk_domain   (stat_walk_domain),
    .stat_pte           (stat_pte),
    .stat_pte_domain    (stat_pte_domain),
    .stat_adwrite       (stat_adwrite),
    .stat_adwrite_domain(stat_adwrite_domain),
    .stat_adretry       (stat_adretry),
    .stat_adretry_domain(stat_adretry_domain)
  );

  // register file
  gcr_csr #(
    .NCORES     (NCORES),
    .L1_ENTRIES (L1_ENTRIES),
    .L2_ENTRIES (L2_ENTRIES),
    .L2_WAYS    (L2_WAYS),
    .NWALKERS   (NWALKERS),
    .NDOMAINS   (NDOMAINS),
    .SP_ENTRIES (SP_ENTRIES),
    .PWC_ENTRIES(PWC_ENTRIES)
  ) u_csr (
    .clk                (clk),
    .rst                (rst),
    .s_apb_psel         (s_apb_psel),
    .s_apb_penable      (s_apb_penable),
    .s_apb_pwrite       (s_apb_pwrite),
    .s_apb_paddr        (s_apb_paddr),
    .s_apb_pwdata       (s_apb_pwdata),
    .s_apb_pstrb        (s_apb_pstrb),
    .s_apb_pprot        (s_apb_pprot),
    .s_apb_pready       (s_apb_pready),
    .s_apb_prdata       (s_apb_prdata),
    .s_apb_pslverr      (s_apb_pslverr),
    .irq                (irq),
    .way_mask           (way_mask),
    .quota              (quota),
    .ct_enable          (ct_enable),
    .ct_deadline        (ct_deadline),
    .dflush_valid       (dflush_valid),
    .dflush_ready       (dflush_ready),
    .dflush_domains     (dflush_domains),
    .rekey_valid        (rekey_valid),
    .rekey_ready        (rekey_ready),
    .rekey_domain       (rekey_domain),
    .switch_valid       (switch_valid),
    .switch_ready       (switch_ready),
    .switch_domain      (switch_domain),
    .key_valid          (key_valid),
    .stat_lookup        (stat_lookup),
    .stat_hit           (stat_hit),
    .stat_retry         (stat_retry),
    .stat_domain        (stat_domain),
    .stat_drop          (stat_drop),
    .stat_drop_domain   (stat_drop_domain),
    .stat_walk          (stat_walk),
    .stat_walk_domain   (stat_walk_domain),
    .stat_pte           (stat_pte),
    .stat_pte_domain    (stat_pte_domain),
    .stat_adwrite       (stat_adwrite),
    .stat_adwrite_domain(stat_adwrite_domain),
    .stat_adretry       (stat_adretry),
    .stat_adretry_domain(stat_adretry_domain),
    .fault_valid        (fault_valid),
    .fault_rec          (fault_rec),
    .overrun_valid      (overrun_valid),
    .overrun_domain     (overrun_domain),
    .stat_fence         (stat_fence),
    .stat_fence_domain  (s_fence_domain)
  );

endmodule
