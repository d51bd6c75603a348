`include "gcr_defs.vh"

// One miss table under free misses, grants, fills and fence broadcasts. Contexts vary in the
// page, kind, ASID, domain and first-stage root bits. The fence of a cycle is the one the bank
// also checks its s3 miss against, so a miss it matches arrives marked as fenced.
module gcr_fv_mt_detach #(
    parameter int NCORES   = 1,
    parameter int NDOMAINS = 2,
    parameter int SET_W    = 1
) (
    input logic clk,
    input logic rst,

    input logic                     miss_valid,
    input logic [              1:0] miss_page,
    input logic                     miss_kind_vs,
    input logic                     miss_asid,
    input logic                     miss_domain,
    input logic                     miss_root,
    input logic [   `GCR_SRC_W-1:0] miss_src,
    input logic                     miss_private,
    input logic                     miss_resend,
    input logic                     grant_valid,
    input logic [`GCR_MENTRY_W-1:0] grant_entry,
    input logic                     free_valid,
    input logic [`GCR_MENTRY_W-1:0] free_entry,
    input logic                     fence_valid,
    input logic [              1:0] fence_type,
    input logic                     fence_asid_valid,
    input logic                     fence_asid,
    input logic                     fence_vmid_valid,
    input logic                     fence_domain_only,
    input logic                     fence_domain
);

  localparam int ENTRIES = `GCR_MISS_ENTRIES;
  localparam int CTX_W = `GCR_CTX_W;
  localparam int PACC_W = `GCR_PACC_W;
  localparam int WAITERS = 4 * NCORES;
  localparam int SRC_W = `GCR_SRC_W;

  logic init_reg = 1'b1;
  always_ff @(posedge clk) init_reg <= 1'b0;
  always_comb if (init_reg) assume (rst);

  // miss context and access fields
  logic [CTX_W-1:0] ctx;
  logic [PACC_W-1:0] pacc;
  logic [`GCR_FENCE_W-1:0] fence;

  always_comb begin
    ctx = '0;
    ctx[`GCR_CTX_VPN] = `GCR_VPN_W'(miss_page);
    ctx[`GCR_CTX_KIND] = miss_kind_vs ? `GCR_KIND_VS : `GCR_KIND_S;
    ctx[`GCR_CTX_ASID] = `GCR_ASID_W'(miss_asid);
    ctx[`GCR_CTX_DOM] = `GCR_DOM_W'(miss_domain);
    ctx[`GCR_CTX_S1PPN] = `GCR_PPN_W'(miss_root);
    pacc = '0;
    pacc[`GCR_PACC_PRIVATE] = miss_private || miss_resend;
    pacc[`GCR_PACC_DETACH] = miss_resend;
    fence = '0;
    fence[`GCR_FENCE_TYPE] = fence_type;
    fence[`GCR_FENCE_ASV] = fence_asid_valid;
    fence[`GCR_FENCE_ASID] = `GCR_ASID_W'(fence_asid);
    fence[`GCR_FENCE_VMV] = fence_vmid_valid;
    fence[`GCR_FENCE_DOM] = `GCR_DOM_W'(fence_domain);
    fence[`GCR_FENCE_DONLY] = fence_domain_only;
  end

  // the contexts a fence detaches: kind, ASID, VMID and domain, never the address
  function automatic logic takes(input logic [`GCR_FENCE_W-1:0] f, input logic [CTX_W-1:0] c);
    logic [`GCR_KIND_W-1:0] kind;
    logic asid_ok;
    logic vmid_eq;
    kind = c[`GCR_CTX_KIND];
    asid_ok = !f[`GCR_FENCE_ASV] || c[`GCR_CTX_ASID] == f[`GCR_FENCE_ASID];
    vmid_eq = c[`GCR_CTX_VMID] == f[`GCR_FENCE_VMID];
    if (f[`GCR_FENCE_DONLY] && c[`GCR_CTX_DOM] != f[`GCR_FENCE_DOM]) return 1'b0;
    case (f[`GCR_FENCE_TYPE])
      `GCR_FENCE_SFENCE: return kind == `GCR_KIND_S && asid_ok;
      `GCR_FENCE_VVMA: return kind == `GCR_KIND_VS && vmid_eq && asid_ok;
      `GCR_FENCE_GVMA:
      return (kind == `GCR_KIND_VS || kind == `GCR_KIND_G) && (!f[`GCR_FENCE_VMV] || vmid_eq);
      default: return 1'b0;
    endcase
  endfunction

  wire miss_fenced = fence_valid && takes(fence, ctx);

  logic joined;
  logic allocated;
  logic retry;
  logic [ENTRIES-1:0] queued;
  logic [ENTRIES-1:0] walking;
  logic [ENTRIES*CTX_W-1:0] entry_ctx;
  logic [ENTRIES*PACC_W-1:0] entry_pacc;
  logic [ENTRIES*WAITERS-1:0] waiters;
  logic [ENTRIES-1:0] detached;

  /* verilator lint_off PINCONNECTEMPTY */
  gcr_l2mt #(
      .NCORES  (NCORES),
      .NDOMAINS(NDOMAINS),
      .SET_W   (SET_W)
  ) u_mt (
      .clk           (clk),
      .rst           (rst),
      .lookup_valid  (miss_valid),
      .miss_valid    (miss_valid),
      .miss_ctx      (ctx),
      .miss_keygen   ('0),
      .miss_set      ('0),
      .miss_ct       (1'b0),
      .miss_src      (miss_src),
      .miss_pacc     (pacc),
      .miss_fenced   (miss_fenced),
      .miss_joined   (joined),
      .miss_allocated(allocated),
      .miss_retry    (retry),
      .free_valid    (free_valid),
      .free_entry    (free_entry),
      .grant_valid   (grant_valid),
      .grant_entry   (grant_entry),
      .fence_valid   (fence_valid),
      .fence         (fence),
      .entry_queued  (queued),
      .entry_walking (walking),
      .entry_ctx     (entry_ctx),
      .entry_keygen  (),
      .entry_set     (),
      .entry_ct      (),
      .entry_pacc    (entry_pacc),
      .entry_waiters (waiters),
      .entry_detached(detached),
      .wake_valid    (),
      .wake_domain   (),
      .lapse_valid   ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire [ENTRIES-1:0] live = queued | walking;

  // sources with a miss in the table
  logic [WAITERS-1:0] waiting_reg;
  logic [WAITERS-1:0] answered;

  always_comb begin
    answered = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (free_valid && free_entry == e[`GCR_MENTRY_W-1:0]) answered = waiters[e*WAITERS+:WAITERS];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      waiting_reg <= '0;
    end else begin
      waiting_reg <= (waiting_reg & ~answered) |
          ((joined || allocated) ? (WAITERS'(1) << miss_src) : '0);
    end
  end

  // Grants name queued entries and fills walking ones. A miss and a fill never meet in s3,
  // and an MSHR has one miss at a time.
  always_comb begin
    if (!rst) begin
      if (grant_valid) assume (queued[grant_entry]);
      if (free_valid) assume (walking[free_entry] && !miss_valid);
      if (miss_valid) assume (miss_src < WAITERS && !waiting_reg[miss_src]);
    end
  end

  // what each cycle saw, for the checks of the next
  logic joined_reg;
  logic [SRC_W-1:0] src_reg;
  logic [ENTRIES-1:0] detached_reg;
  logic [ENTRIES-1:0] live_reg;
  logic [ENTRIES-1:0] fenced_reg;
  logic allocated_reg;
  logic alloc_detached_reg;
  logic [ENTRIES-1:0] free_reg;
  logic seen_reg;

  always_ff @(posedge clk) begin
    seen_reg <= !rst;
    joined_reg <= !rst && joined;
    src_reg <= miss_src;
    detached_reg <= detached;
    live_reg <= live;
    allocated_reg <= !rst && allocated;
    alloc_detached_reg <= miss_resend || miss_fenced;
    for (int e = 0; e < ENTRIES; e++) begin
      fenced_reg[e] <= fence_valid && takes(fence, entry_ctx[e*CTX_W+:CTX_W]);
      free_reg[e] <= free_valid && free_entry == e[`GCR_MENTRY_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst && seen_reg) begin
      // a detached or fenced miss joins nothing
      if (miss_valid && (miss_resend || miss_fenced)) assert (!joined);

      for (int e = 0; e < ENTRIES; e++) begin
        // no miss joins an entry that was detached before it
        if (joined_reg && live[e] && waiters[e*WAITERS+src_reg]) assert (!detached_reg[e]);

        // the fence detaches the live entries of its contexts, and the mark stays
        if (live_reg[e] && !free_reg[e] && (fenced_reg[e] || detached_reg[e])) assert (detached[e]);

        // an entry started by a detached or fenced miss is detached
        if (allocated_reg && live[e] && !live_reg[e] && alloc_detached_reg) assert (detached[e]);

        // a detached entry still queued asks for a detached walk
        if (queued[e] && detached[e]) assert (entry_pacc[e*PACC_W+`GCR_PACC_DETACH]);

        // two live entries of one context are both attached only if one is private
        for (int o = e + 1; o < ENTRIES; o++) begin
          if (live[e] && live[o] && !detached[e] && !detached[o] &&
              !entry_pacc[e*PACC_W+`GCR_PACC_PRIVATE] && !entry_pacc[o*PACC_W+`GCR_PACC_PRIVATE])
            assert (entry_ctx[e*CTX_W+:CTX_W] != entry_ctx[o*CTX_W+:CTX_W]);
        end
      end
    end
  end

endmodule
