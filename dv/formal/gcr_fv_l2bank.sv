`include "gcr_defs.vh"

module gcr_fv_l2bank #(
    parameter NCORES     = 1,
    parameter L2_ENTRIES = 32,
    parameter L2_WAYS    = 4,
    parameter NDOMAINS   = 4
) (
    input wire clk,
    input wire rst,
    input wire s_req_valid,
    input wire [`GCR_L2REQ_W-1:0] s_req,
    input wire fill_valid,
    input wire fill_wait,
    input wire [`GCR_MENTRY_W-1:0] fill_entry,
    input wire [`GCR_XRES_W-1:0] fill_xres,
    input wire fill_detach,
    input wire [4*NCORES-1:0] m_out_taken,
    input wire sp_cmp_hit,
    input wire [`GCR_L2E_W-1:0] sp_cmp_entry,
    input wire [`GCR_SIZE_W-1:0] sp_cmp_size,
    input wire sp_wr_written,
    input wire sp_wr_dropped,
    input wire walk_grant_valid,
    input wire [`GCR_MENTRY_W-1:0] walk_grant_entry,
    input wire [NDOMAINS-1:0] key_valid,
    input wire [NDOMAINS*`GCR_KEYGEN_W-1:0] key_gen,
    input wire [NDOMAINS*L2_WAYS-1:0] way_mask,
    input wire flush_domain_valid,
    input wire [NDOMAINS-1:0] flush_domains,
    input wire flush_fence_valid,
    input wire [`GCR_FENCE_W-1:0] flush_fence,
    input wire mop_valid,
    input wire [$clog2(L2_ENTRIES/L2_WAYS/4)-1:0] mop_set,
    input wire [NCORES*`GCR_FENCE_SLOTS-1:0] mop_slots,
    input wire [NCORES*`GCR_FENCE_SLOTS*`GCR_FENCE_W-1:0] fence_filters,
    input wire [NCORES*`GCR_FENCE_SLOTS-1:0] fence_active,
    input wire lookup_block
);

  // every output is left open; the properties are bound into the bank
  wire s_req_ready;
  wire fill_ready;
  wire m_out_valid;
  wire [`GCR_L2RSP_W-1:0] m_out_rsp;
  wire [4*NCORES-1:0] m_out_waiters;
  wire m_wake_valid;
  wire [`GCR_DOM_W-1:0] m_wake_domain;
  wire sp_cmp_valid;
  wire [`GCR_VPN_W-1:0] sp_cmp_vpn;
  wire [`GCR_KIND_W-1:0] sp_cmp_kind;
  wire [`GCR_ASID_W-1:0] sp_cmp_asid;
  wire [`GCR_VMID_W-1:0] sp_cmp_vmid;
  wire [`GCR_DOM_W-1:0] sp_cmp_domain;
  wire sp_wr_valid;
  wire [`GCR_L2E_W-1:0] sp_wr_entry;
  wire [`GCR_KIND_W-1:0] sp_wr_kind;
  wire [`GCR_SIZE_W-1:0] sp_wr_size;
  wire [`GCR_DOM_W-1:0] sp_wr_domain;
  wire [L2_WAYS-1:0] sp_wr_mask;
  wire [`GCR_MISS_ENTRIES-1:0] walk_queued;
  wire [`GCR_MISS_ENTRIES*`GCR_CTX_W-1:0] walk_ctx;
  wire [`GCR_MISS_ENTRIES-1:0] walk_ct;
  wire mop_ready;
  wire [NCORES*`GCR_FENCE_SLOTS-1:0] mop_busy;
  wire mop_starve;
  wire stat_lookup;
  wire stat_hit;
  wire stat_retry;
  wire stat_drop;
  wire [`GCR_DOM_W-1:0] stat_domain;

  gcr_l2bank #(
      .NCORES    (NCORES),
      .L2_ENTRIES(L2_ENTRIES),
      .L2_WAYS   (L2_WAYS),
      .NDOMAINS  (NDOMAINS)
  ) u_bank (
      .clk               (clk),
      .rst               (rst),
      .s_req_valid       (s_req_valid),
      .s_req_ready       (s_req_ready),
      .s_req             (s_req),
      .fill_ready        (fill_ready),
      .fill_valid        (fill_valid),
      .fill_wait         (fill_wait),
      .fill_entry        (fill_entry),
      .fill_xres         (fill_xres),
      .fill_detach       (fill_detach),
      .m_out_valid       (m_out_valid),
      .m_out_rsp         (m_out_rsp),
      .m_out_waiters     (m_out_waiters),
      .m_out_taken       (m_out_taken),
      .m_wake_valid      (m_wake_valid),
      .m_wake_domain     (m_wake_domain),
      .sp_cmp_valid      (sp_cmp_valid),
      .sp_cmp_vpn        (sp_cmp_vpn),
      .sp_cmp_kind       (sp_cmp_kind),
      .sp_cmp_asid       (sp_cmp_asid),
      .sp_cmp_vmid       (sp_cmp_vmid),
      .sp_cmp_domain     (sp_cmp_domain),
      .sp_cmp_hit        (sp_cmp_hit),
      .sp_cmp_entry      (sp_cmp_entry),
      .sp_cmp_size       (sp_cmp_size),
      .sp_wr_valid       (sp_wr_valid),
      .sp_wr_entry       (sp_wr_entry),
      .sp_wr_kind        (sp_wr_kind),
      .sp_wr_size        (sp_wr_size),
      .sp_wr_domain      (sp_wr_domain),
      .sp_wr_mask        (sp_wr_mask),
      .sp_wr_written     (sp_wr_written),
      .sp_wr_dropped     (sp_wr_dropped),
      .walk_queued       (walk_queued),
      .walk_ctx          (walk_ctx),
      .walk_ct           (walk_ct),
      .walk_grant_valid  (walk_grant_valid),
      .walk_grant_entry  (walk_grant_entry),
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
      .stat_domain       (stat_domain)
  );

  reg first = 1'b1;

  always @(posedge clk) begin
    first <= 1'b0;
  end

  always @(*) begin
    if (first) begin
      assume (rst);
    end
  end

  // the fill arbiter raises a bank's wait flag for every walk result addressed to it, the one
  // it grants included
  always @(*) begin
    if (fill_valid) begin
      assume (fill_wait);
    end
  end

  // lookup-starvation hold (interface specification, Latency and progress), with a fill
  // counted from its wait flag whether granted or not
  localparam SETS = L2_ENTRIES / (4 * L2_WAYS);
  localparam HOLD_AFTER = 2 * SETS;
  localparam RUN_W = $clog2(HOLD_AFTER + 1);

  wire lookup_enters = s_req_valid && s_req_ready;
  wire fill_enters = fill_valid && fill_ready;
  wire lookup_waits = s_req_valid && !lookup_enters && !fill_enters;
  wire fill_waits = fill_wait && !lookup_enters && !fill_enters;
  wire fence_work = mop_valid || lookup_block;
  reg [RUN_W-1:0] lookup_run;
  reg [RUN_W-1:0] fill_run;
  reg [RUN_W-1:0] starve_run;

  // consecutive counted cycles, each run up to HOLD_AFTER
  always @(posedge clk) begin
    if (rst || !((lookup_waits || fill_waits) && fence_work)) begin
      starve_run <= {RUN_W{1'b0}};
    end else if (starve_run != HOLD_AFTER) begin
      starve_run <= starve_run + 1'b1;
    end
    if (rst || !(lookup_waits && fence_work)) begin
      lookup_run <= {RUN_W{1'b0}};
    end else if (lookup_run != HOLD_AFTER) begin
      lookup_run <= lookup_run + 1'b1;
    end
    if (rst || !(fill_waits && fence_work)) begin
      fill_run <= {RUN_W{1'b0}};
    end else if (fill_run != HOLD_AFTER) begin
      fill_run <= fill_run + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!first && !rst) begin
      // a lookup that has waited 2S counted cycles keeps the ports closed up to its entry
      if (lookup_run == HOLD_AFTER) begin
        assert (mop_starve);
      end
      // so does a walk result waiting at the fill arbiter, granted or not
      if (fill_run == HOLD_AFTER) begin
        assert (mop_starve);
      end
      // the hold is raised only after 2S counted cycles of a lookup or fill, either or both
      assert (mop_starve == (starve_run == HOLD_AFTER));
    end
  end

endmodule
