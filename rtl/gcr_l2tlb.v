`include "gcr_defs.vh"

module gcr_l2tlb #(
    parameter NCORES     = 8,
    parameter L2_ENTRIES = 2048,
    parameter L2_WAYS    = 8,
    parameter NWALKERS   = 6,
    parameter NDOMAINS   = 16,
    parameter SP_ENTRIES = 128
) (
    input wire clk,
    input wire rst,

    // lookups from the bank input registers
    input  wire [             `GCR_NBANKS-1:0] s_req_valid,
    output wire [             `GCR_NBANKS-1:0] s_req_ready,
    input  wire [`GCR_NBANKS*`GCR_L2REQ_W-1:0] s_req,

    // output queue heads
    output wire [             `GCR_NBANKS-1:0] m_out_valid,
    output wire [`GCR_NBANKS*`GCR_L2RSP_W-1:0] m_out_rsp,
    output wire [    `GCR_NBANKS*4*NCORES-1:0] m_out_waiters,
    input  wire [    `GCR_NBANKS*4*NCORES-1:0] m_out_taken,

    // miss-table wake-ups
    output wire [           `GCR_NBANKS-1:0] m_wake_valid,
    output wire [`GCR_NBANKS*`GCR_DOM_W-1:0] m_wake_domain,

    // walkers
    output wire [            NWALKERS-1:0] m_walk_valid,
    input  wire [            NWALKERS-1:0] m_walk_ready,
    output wire [NWALKERS*`GCR_WREQ_W-1:0] m_walk_req,
    input  wire [            NWALKERS-1:0] s_wres_valid,
    output wire [            NWALKERS-1:0] s_wres_ready,
    input  wire [NWALKERS*`GCR_WRES_W-1:0] s_wres,

    // key state and partitioning
    input wire [              NDOMAINS-1:0] key_valid,
    input wire [NDOMAINS*`GCR_KEYGEN_W-1:0] key_gen,
    input wire [      NDOMAINS*L2_WAYS-1:0] way_mask,

    // domain flush
    input wire                flush_domain_valid,
    input wire [NDOMAINS-1:0] flush_domains,

    // fence broadcast
    input wire                    flush_fence_valid,
    input wire [`GCR_FENCE_W-1:0] flush_fence,

    // maintenance ops per bank, and the filters of the running fence slots, two per core
    input  wire [                             `GCR_NBANKS-1:0] mop_valid,
    output wire [                             `GCR_NBANKS-1:0] mop_ready,
    input  wire [`GCR_NBANKS*$clog2(L2_ENTRIES/L2_WAYS/4)-1:0] mop_set,
    input  wire [     `GCR_NBANKS*NCORES*`GCR_FENCE_SLOTS-1:0] mop_slots,
    output wire [     `GCR_NBANKS*NCORES*`GCR_FENCE_SLOTS-1:0] mop_busy,
    output wire [                             `GCR_NBANKS-1:0] mop_starve,
    input  wire [    NCORES*`GCR_FENCE_SLOTS*`GCR_FENCE_W-1:0] fence_filters,
    input  wire [                 NCORES*`GCR_FENCE_SLOTS-1:0] fence_active,
    input  wire                                                lookup_block,

    // per-bank events for the per-domain counters
    output wire [            `GCR_NBANKS-1:0] stat_lookup,
    output wire [            `GCR_NBANKS-1:0] stat_hit,
    output wire [            `GCR_NBANKS-1:0] stat_retry,
    output wire [ `GCR_NBANKS*`GCR_DOM_W-1:0] stat_domain,
    output wire [            `GCR_NBANKS-1:0] stat_drop,
    output wire [ `GCR_NBANKS*`GCR_DOM_W-1:0] stat_drop_domain
);

  localparam BANKS = `GCR_NBANKS;
  localparam MISS_ENTRIES = `GCR_MISS_ENTRIES;
  localparam MENTRY_W = `GCR_MENTRY_W;
  localparam CTX_W = `GCR_CTX_W;
  localparam XRES_W = `GCR_XRES_W;
  localparam WRES_W = `GCR_WRES_W;
  localparam REQ_W = `GCR_L2REQ_W;
  localparam RSP_W = `GCR_L2RSP_W;
  localparam WAITERS = 4 * NCORES;
  localparam SLOTS = NCORES * `GCR_FENCE_SLOTS;
  localparam ENTRY_W = `GCR_L2E_W;
  localparam SET_W = $clog2(L2_ENTRIES / L2_WAYS / BANKS);

  // fill arbiter: one walk result enters s1 a cycle, round robin over walkers
  wire [BANKS-1:0] fill_ready;
  wire [NWALKERS*BANKS-1:0] wres_bank_hot;
  wire [NWALKERS-1:0] fill_req;
  reg  [BANKS-1:0] fill_wait;
  wire [NWALKERS*MENTRY_W-1:0] wres_entry;
  wire [NWALKERS*XRES_W-1:0] wres_xres;
  wire [NWALKERS-1:0] wres_detach;

  genvar w;
  generate
    for (w = 0; w < NWALKERS; w = w + 1) begin : g_walker
      wire [WRES_W-1:0] wres = s_wres[w*WRES_W+:WRES_W];
      wire [`GCR_BANK_W-1:0] bank = wres[`GCR_WRES_BANK];

      assign wres_bank_hot[w*BANKS+:BANKS] = {{(BANKS - 1) {1'b0}}, 1'b1} << bank;
      assign fill_req[w] = s_wres_valid[w] && fill_ready[bank];
      assign wres_entry[w*MENTRY_W+:MENTRY_W] = wres[`GCR_WRES_ENTRY];
      assign wres_xres[w*XRES_W+:XRES_W] = wres[`GCR_WRES_XRES];
      assign wres_detach[w] = wres[`GCR_WRES_DETACH];
    end
  endgenerate

  reg  [NWALKERS-1:0] fill_mask_reg;
  wire [NWALKERS-1:0] fill_grant;
  wire [NWALKERS-1:0] fill_above;

  gcr_rr #(
      .N(NWALKERS)
  ) u_fill_rr (
      .req        (fill_req),
      .mask       (fill_mask_reg),
      .grant      (fill_grant),
      .grant_above(fill_above)
  );

  always @(posedge clk) begin
    if (rst) begin
      fill_mask_reg <= {NWALKERS{1'b1}};
    end else if (|fill_grant) begin
      fill_mask_reg <= fill_above;
    end
  end

  // walk results waiting for each bank, granted or not, for the banks' starvation counts
  integer fw;

  always @* begin
    fill_wait = {BANKS{1'b0}};
    for (fw = 0; fw < NWALKERS; fw = fw + 1) begin
      fill_wait = fill_wait | ({BANKS{s_wres_valid[fw]}} & wres_bank_hot[fw*BANKS+:BANKS]);
    end
  end

  reg [BANKS-1:0] fill_valid;
  reg [MENTRY_W-1:0] fill_entry;
  reg [XRES_W-1:0] fill_xres;
  reg fill_detach;
  integer f;

  always @* begin
    fill_valid  = {BANKS{1'b0}};
    fill_entry  = {MENTRY_W{1'b0}};
    fill_xres   = {XRES_W{1'b0}};
    fill_detach = 1'b0;
    for (f = 0; f < NWALKERS; f = f + 1) begin
      fill_valid  = fill_valid | ({BANKS{fill_grant[f]}} & wres_bank_hot[f*BANKS+:BANKS]);
      fill_entry  = fill_entry | ({MENTRY_W{fill_grant[f]}} & wres_entry[f*MENTRY_W+:MENTRY_W]);
      fill_xres   = fill_xres | ({XRES_W{fill_grant[f]}} & wres_xres[f*XRES_W+:XRES_W]);
      fill_detach = fill_detach | (fill_grant[f] && wres_detach[f]);
    end
  end

  assign s_wres_ready = fill_grant;

  // superpage array ports
  wire [BANKS-1:0] sp_cmp_valid;
  wire [BANKS*`GCR_VPN_W-1:0] sp_cmp_vpn;
  wire [BANKS*`GCR_KIND_W-1:0] sp_cmp_kind;
  wire [BANKS*`GCR_ASID_W-1:0] sp_cmp_asid;
  wire [BANKS*`GCR_VMID_W-1:0] sp_cmp_vmid;
  wire [BANKS*`GCR_DOM_W-1:0] sp_cmp_domain;
  wire [BANKS-1:0] sp_cmp_hit;
  wire [BANKS*ENTRY_W-1:0] sp_cmp_entry;
  wire [BANKS*`GCR_SIZE_W-1:0] sp_cmp_size;

  wire [BANKS-1:0] bank_wr_valid;
  wire [BANKS*ENTRY_W-1:0] bank_wr_entry;
  wire [BANKS*`GCR_KIND_W-1:0] bank_wr_kind;
  wire [BANKS*`GCR_SIZE_W-1:0] bank_wr_size;
  wire [BANKS*`GCR_DOM_W-1:0] bank_wr_domain;
  wire [BANKS*L2_WAYS-1:0] bank_wr_mask;
  wire sp_wr_written;
  wire sp_wr_dropped;
  wire sp_wr_full;
  wire [BANKS-1:0] bank_wr_written;
  wire [BANKS-1:0] bank_wr_dropped;
  wire [BANKS-1:0] bank_drop;

  // miss tables to the walker allocator
  wire [BANKS*MISS_ENTRIES-1:0] walk_queued;
  wire [BANKS*MISS_ENTRIES*CTX_W-1:0] walk_ctx;
  wire [BANKS*MISS_ENTRIES-1:0] walk_ct;
  wire [BANKS*MISS_ENTRIES*`GCR_PACC_W-1:0] walk_pacc;
  wire [BANKS-1:0] walk_grant_valid;
  wire [MENTRY_W-1:0] walk_grant_entry;

  // fence epoch, stamped on each fill as it enters s1
  reg [`GCR_EPOCH_W-1:0] fence_epoch_reg;

  always @(posedge clk) begin
    if (rst) begin
      fence_epoch_reg <= {`GCR_EPOCH_W{1'b0}};
    end else if (flush_fence_valid) begin
      fence_epoch_reg <= fence_epoch_reg + 1'b1;
    end
  end

  // banks
  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      gcr_l2bank #(
          .NCORES    (NCORES),
          .L2_ENTRIES(L2_ENTRIES),
          .L2_WAYS   (L2_WAYS),
          .NDOMAINS  (NDOMAINS)
      ) u_bank (
          .clk               (clk),
          .rst               (rst),
          .s_req_valid       (s_req_valid[b]),
          .s_req_ready       (s_req_ready[b]),
          .s_req             (s_req[b*REQ_W+:REQ_W]),
          .fill_ready        (fill_ready[b]),
          .fill_valid        (fill_valid[b]),
          .fill_wait         (fill_wait[b]),
          .fill_entry        (fill_entry),
          .fill_xres         (fill_xres),
          .fill_detach       (fill_detach),
          .m_out_valid       (m_out_valid[b]),
          .m_out_rsp         (m_out_rsp[b*RSP_W+:RSP_W]),
          .m_out_waiters     (m_out_waiters[b*WAITERS+:WAITERS]),
          .m_out_taken       (m_out_taken[b*WAITERS+:WAITERS]),
          .m_wake_valid      (m_wake_valid[b]),
          .m_wake_domain     (m_wake_domain[b*`GCR_DOM_W+:`GCR_DOM_W]),
          .sp_cmp_valid      (sp_cmp_valid[b]),
          .sp_cmp_vpn        (sp_cmp_vpn[b*`GCR_VPN_W+:`GCR_VPN_W]),
          .sp_cmp_kind       (sp_cmp_kind[b*`GCR_KIND_W+:`GCR_KIND_W]),
          .sp_cmp_asid       (sp_cmp_asid[b*`GCR_ASID_W+:`GCR_ASID_W]),
          .sp_cmp_vmid       (sp_cmp_vmid[b*`GCR_VMID_W+:`GCR_VMID_W]),
          .sp_cmp_domain     (sp_cmp_domain[b*`GCR_DOM_W+:`GCR_DOM_W]),
          .sp_cmp_hit        (sp_cmp_hit[b]),
          .sp_cmp_entry      (sp_cmp_entry[b*ENTRY_W+:ENTRY_W]),
          .sp_cmp_size       (sp_cmp_size[b*`GCR_SIZE_W+:`GCR_SIZE_W]),
          .sp_wr_valid       (bank_wr_valid[b]),
          .sp_wr_entry       (bank_wr_entry[b*ENTRY_W+:ENTRY_W]),
          .sp_wr_kind        (bank_wr_kind[b*`GCR_KIND_W+:`GCR_KIND_W]),
          .sp_wr_size        (bank_wr_size[b*`GCR_SIZE_W+:`GCR_SIZE_W]),
          .sp_wr_domain      (bank_wr_domain[b*`GCR_DOM_W+:`GCR_DOM_W]),
          .sp_wr_mask        (bank_wr_mask[b*L2_WAYS+:L2_WAYS]),
          .sp_wr_written     (bank_wr_written[b]),
          .sp_wr_dropped     (bank_wr_dropped[b]),
          .walk_queued       (walk_queued[b*MISS_ENTRIES+:MISS_ENTRIES]),
          .walk_ctx          (walk_ctx[b*MISS_ENTRIES*CTX_W+:MISS_ENTRIES*CTX_W]),
          .walk_ct           (walk_ct[b*MISS_ENTRIES+:MISS_ENTRIES]),
          .walk_pacc         (walk_pacc[b*MISS_ENTRIES*`GCR_PACC_W+:MISS_ENTRIES*`GCR_PACC_W]),
          .walk_grant_valid  (walk_grant_valid[b]),
          .walk_grant_entry  (walk_grant_entry),
          .key_valid         (key_valid),
          .key_gen           (key_gen),
          .way_mask          (way_mask),
          .flush_domain_valid(flush_domain_valid),
          .flush_domains     (flush_domains),
          .flush_fence_valid (flush_fence_valid),
          .flush_fence       (flush_fence),
          .fence_epoch       (fence_epoch_reg),
          .mop_valid         (mop_valid[b]),
          .mop_ready         (mop_ready[b]),
          .mop_set           (mop_set[b*SET_W+:SET_W]),
          .mop_slots         (mop_slots[b*SLOTS+:SLOTS]),
          .mop_busy          (mop_busy[b*SLOTS+:SLOTS]),
          .mop_starve        (mop_starve[b]),
          .fence_filters     (fence_filters),
          .fence_active      (fence_active),
          .lookup_block      (lookup_block),
          .stat_lookup       (stat_lookup[b]),
          .stat_hit          (stat_hit[b]),
          .stat_retry        (stat_retry[b]),
          .stat_drop         (bank_drop[b]),
          .stat_domain       (stat_domain[b*`GCR_DOM_W+:`GCR_DOM_W])
      );
    end
  endgenerate

  // Fills enter s1 one a cycle over all banks, so at most one bank writes the
  // superpage array in a cycle and the write port is a plain merge.
  reg sp_wr_valid;
  reg [ENTRY_W-1:0] sp_wr_entry;
  reg [`GCR_KIND_W-1:0] sp_wr_kind;
  reg [`GCR_SIZE_W-1:0] sp_wr_size;
  reg [`GCR_DOM_W-1:0] sp_wr_domain;
  reg [L2_WAYS-1:0] sp_wr_mask;
  integer m;

  always @* begin
    sp_wr_valid  = 1'b0;
    sp_wr_entry  = {ENTRY_W{1'b0}};
    sp_wr_kind   = {`GCR_KIND_W{1'b0}};
    sp_wr_size   = {`GCR_SIZE_W{1'b0}};
    sp_wr_domain = {`GCR_DOM_W{1'b0}};
    sp_wr_mask   = {L2_WAYS{1'b0}};
    for (m = 0; m < BANKS; m = m + 1) begin
      sp_wr_valid = sp_wr_valid | bank_wr_valid[m];
      sp_wr_entry = sp_wr_entry | ({ENTRY_W{bank_wr_valid[m]}} & bank_wr_entry[m*ENTRY_W+:ENTRY_W]);
      sp_wr_kind = sp_wr_kind |
          ({`GCR_KIND_W{bank_wr_valid[m]}} & bank_wr_kind[m*`GCR_KIND_W+:`GCR_KIND_W]);
      sp_wr_size = sp_wr_size |
          ({`GCR_SIZE_W{bank_wr_valid[m]}} & bank_wr_size[m*`GCR_SIZE_W+:`GCR_SIZE_W]);
      sp_wr_domain = sp_wr_domain |
          ({`GCR_DOM_W{bank_wr_valid[m]}} & bank_wr_domain[m*`GCR_DOM_W+:`GCR_DOM_W]);
      sp_wr_mask = sp_wr_mask | ({L2_WAYS{bank_wr_valid[m]}} & bank_wr_mask[m*L2_WAYS+:L2_WAYS]);
    end
  end

  // The merged write is registered and the array writes it in the cycle after s3, which
  // keeps the bank's fill checks off the path into the entries. The array drops it there
  // when the fence or domain flush of that cycle matches it, and fences that ran in s3
  // were checked by the bank.
  reg sp_wr_valid_reg;
  reg [BANKS-1:0] sp_wr_bank_reg;
  reg [ENTRY_W-1:0] sp_wr_entry_reg;
  reg [`GCR_KIND_W-1:0] sp_wr_kind_reg;
  reg [`GCR_SIZE_W-1:0] sp_wr_size_reg;
  reg [`GCR_DOM_W-1:0] sp_wr_domain_reg;
  reg [L2_WAYS-1:0] sp_wr_mask_reg;

  always @(posedge clk) begin
    if (rst) begin
      sp_wr_valid_reg <= 1'b0;
      sp_wr_bank_reg  <= {BANKS{1'b0}};
    end else begin
      sp_wr_valid_reg <= sp_wr_valid;
      sp_wr_bank_reg  <= bank_wr_valid;
    end
  end

  always @(posedge clk) begin
    if (sp_wr_valid) begin
      sp_wr_entry_reg  <= sp_wr_entry;
      sp_wr_kind_reg   <= sp_wr_kind;
      sp_wr_size_reg   <= sp_wr_size;
      sp_wr_domain_reg <= sp_wr_domain;
      sp_wr_mask_reg   <= sp_wr_mask;
    end
  end

  // write results go back to the bank that sent the write
  assign bank_wr_written = {BANKS{sp_wr_written}} & sp_wr_bank_reg;
  assign bank_wr_dropped = {BANKS{sp_wr_dropped}} & sp_wr_bank_reg;

  // A superpage write without room is a drop of its domain. The bank that sent it can
  // count a drop of its next fill in the same cycle, and the array's drop then takes the
  // next bank's lane, which is free because one fill reaches s3 a cycle.
  wire [BANKS-1:0] sp_bank_next = {sp_wr_bank_reg[BANKS-2:0], sp_wr_bank_reg[BANKS-1]};
  wire sp_bank_busy = |(bank_drop & sp_wr_bank_reg);
  wire [BANKS-1:0] sp_drop_lane = {BANKS{sp_wr_full}} &
      (sp_bank_busy ? sp_bank_next : sp_wr_bank_reg);

  assign stat_drop = bank_drop | sp_drop_lane;

  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_drop
      assign stat_drop_domain[b*`GCR_DOM_W+:`GCR_DOM_W] = sp_drop_lane[b] ? sp_wr_domain_reg :
          stat_domain[b*`GCR_DOM_W+:`GCR_DOM_W];
    end
  endgenerate

  gcr_l2sp #(
      .SP_ENTRIES(SP_ENTRIES),
      .L2_WAYS   (L2_WAYS),
      .NDOMAINS  (NDOMAINS)
  ) u_sp (
      .clk               (clk),
      .rst               (rst),
      .cmp_valid         (sp_cmp_valid),
      .cmp_vpn           (sp_cmp_vpn),
      .cmp_kind          (sp_cmp_kind),
      .cmp_asid          (sp_cmp_asid),
      .cmp_vmid          (sp_cmp_vmid),
      .cmp_domain        (sp_cmp_domain),
      .cmp_hit           (sp_cmp_hit),
      .cmp_entry         (sp_cmp_entry),
      .cmp_size          (sp_cmp_size),
      .wr_valid          (sp_wr_valid_reg),
      .wr_entry          (sp_wr_entry_reg),
      .wr_kind           (sp_wr_kind_reg),
      .wr_size           (sp_wr_size_reg),
      .wr_domain         (sp_wr_domain_reg),
      .wr_mask           (sp_wr_mask_reg),
      .wr_written        (sp_wr_written),
      .wr_dropped        (sp_wr_dropped),
      .wr_full           (sp_wr_full),
      .flush_domain_valid(flush_domain_valid),
      .flush_domains     (flush_domains),
      .flush_fence_valid (flush_fence_valid),
      .flush_fence       (flush_fence)
  );

  // walker allocator
  gcr_walloc #(
      .NWALKERS(NWALKERS),
      .NDOMAINS(NDOMAINS)
  ) u_walloc (
      .clk         (clk),
      .rst         (rst),
      .entry_queued(walk_queued),
      .entry_ctx   (walk_ctx),
      .entry_ct    (walk_ct),
      .entry_pacc  (walk_pacc),
      .grant_valid (walk_grant_valid),
      .grant_entry (walk_grant_entry),
      .m_walk_valid(m_walk_valid),
      .m_walk_ready(m_walk_ready),
      .m_walk_req  (m_walk_req)
  );

endmodule
