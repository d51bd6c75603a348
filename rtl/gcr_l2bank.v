`include "gcr_defs.vh"

module gcr_l2bank #(
    parameter NCORES     = 8,
    parameter L2_ENTRIES = 2048,
    parameter L2_WAYS    = 8,
    parameter NDOMAINS   = 16
) (
    input wire clk,
    input wire rst,

    // lookup from the bank input register
    input  wire                    s_req_valid,
    output wire                    s_req_ready,
    // the bank field only steered the request here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`GCR_L2REQ_W-1:0] s_req,
    /* verilator lint_on UNUSEDSIGNAL */

    // walk result entering s1, and a walk result for this bank waiting at the fill
    // arbiter, granted or not
    output wire                     fill_ready,
    input  wire                     fill_valid,
    input  wire                     fill_wait,
    input  wire [`GCR_MENTRY_W-1:0] fill_entry,
    input  wire [  `GCR_XRES_W-1:0] fill_xres,
    input  wire                     fill_detach,

    // output queue head
    output wire                    m_out_valid,
    output wire [`GCR_L2RSP_W-1:0] m_out_rsp,
    output wire [    4*NCORES-1:0] m_out_waiters,
    input  wire [    4*NCORES-1:0] m_out_taken,

    // miss-table wake-up
    output wire                  m_wake_valid,
    output wire [`GCR_DOM_W-1:0] m_wake_domain,

    // superpage compare port, key in s1 and result in s2
    output wire                   sp_cmp_valid,
    output wire [ `GCR_VPN_W-1:0] sp_cmp_vpn,
    output wire [`GCR_KIND_W-1:0] sp_cmp_kind,
    output wire [`GCR_ASID_W-1:0] sp_cmp_asid,
    output wire [`GCR_VMID_W-1:0] sp_cmp_vmid,
    output wire [ `GCR_DOM_W-1:0] sp_cmp_domain,
    input  wire                   sp_cmp_hit,
    input  wire [ `GCR_L2E_W-1:0] sp_cmp_entry,
    input  wire [`GCR_SIZE_W-1:0] sp_cmp_size,

    // superpage write in s3, and its result a cycle later
    output wire                   sp_wr_valid,
    output wire [ `GCR_L2E_W-1:0] sp_wr_entry,
    output wire [`GCR_KIND_W-1:0] sp_wr_kind,
    output wire [`GCR_SIZE_W-1:0] sp_wr_size,
    output wire [ `GCR_DOM_W-1:0] sp_wr_domain,
    output wire [    L2_WAYS-1:0] sp_wr_mask,
    input  wire                   sp_wr_written,
    input  wire                   sp_wr_dropped,

    // miss table to the walker allocator
    output wire [            `GCR_MISS_ENTRIES-1:0] walk_queued,
    output wire [ `GCR_MISS_ENTRIES*`GCR_CTX_W-1:0] walk_ctx,
    output wire [            `GCR_MISS_ENTRIES-1:0] walk_ct,
    output wire [`GCR_MISS_ENTRIES*`GCR_PACC_W-1:0] walk_pacc,
    input  wire                                     walk_grant_valid,
    input  wire [                `GCR_MENTRY_W-1:0] walk_grant_entry,

    // key state and partitioning
    input wire [              NDOMAINS-1:0] key_valid,
    input wire [NDOMAINS*`GCR_KEYGEN_W-1:0] key_gen,
    input wire [      NDOMAINS*L2_WAYS-1:0] way_mask,

    // domain flush
    input wire                flush_domain_valid,
    input wire [NDOMAINS-1:0] flush_domains,

    // fence broadcast, for the one-cycle clears by kind, fractured and napot flags and domain,
    // and for detaching the lookups and miss entries of the contexts it matches
    input wire                    flush_fence_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`GCR_FENCE_W-1:0] flush_fence,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`GCR_EPOCH_W-1:0] fence_epoch,

    // maintenance ops: probes and scan reads, each testing the filters of its slots
    input  wire                                    mop_valid,
    output wire                                    mop_ready,
    input  wire [$clog2(L2_ENTRIES/L2_WAYS/4)-1:0] mop_set,
    input  wire [     NCORES*`GCR_FENCE_SLOTS-1:0] mop_slots,
    output wire [     NCORES*`GCR_FENCE_SLOTS-1:0] mop_busy,
    output wire                                    mop_starve,

    // filters of the running fence slots, two per core, which every fill write is
    // checked against
    input wire [NCORES*`GCR_FENCE_SLOTS*`GCR_FENCE_W-1:0] fence_filters,
    input wire [             NCORES*`GCR_FENCE_SLOTS-1:0] fence_active,
    input wire                                            lookup_block,

    // events for the per-domain counters, all of the op in s3
    output wire                  stat_lookup,
    output wire                  stat_hit,
    output wire                  stat_retry,
    output wire                  stat_drop,
    output wire [`GCR_DOM_W-1:0] stat_domain
);

  localparam SETS = L2_ENTRIES / L2_WAYS / `GCR_NBANKS;
  localparam SET_W = $clog2(SETS);
  localparam WAY_W = $clog2(L2_WAYS);
  localparam ENTRIES = SETS * L2_WAYS;
  localparam INDEX_W = $clog2(ENTRIES);
  localparam [INDEX_W-1:0] WAYS_COUNT = L2_WAYS[INDEX_W-1:0];
  localparam ENTRY_W = `GCR_L2E_W;
  localparam WORD_W = L2_WAYS * ENTRY_W;
  localparam WAITERS = 4 * NCORES;
  localparam SLOTS = NCORES * `GCR_FENCE_SLOTS;
  localparam MISS_ENTRIES = `GCR_MISS_ENTRIES;
  localparam MENTRY_W = `GCR_MENTRY_W;
  localparam CTX_W = `GCR_CTX_W;
  localparam XRES_W = `GCR_XRES_W;
  localparam RSP_W = `GCR_L2RSP_W;
  localparam DOM_W = `GCR_DOM_W;
  localparam KIND_W = `GCR_KIND_W;
  localparam KEYGEN_W = `GCR_KEYGEN_W;
  localparam PACC_W = `GCR_PACC_W;
  localparam DOM_SLOTS = 1 << DOM_W;
  localparam TAG_W = `GCR_DOMTAG_W(NDOMAINS);
  localparam TAG_SLOTS = 1 << TAG_W;
  localparam OQ_DEPTH = 4;

  // ops of the bank pipeline; probes and scans take the next codes
  localparam OP_W = 2;
  localparam [OP_W-1:0] OP_LOOKUP = 2'd0;
  localparam [OP_W-1:0] OP_FILL = 2'd1;
  localparam [OP_W-1:0] OP_MAINT = 2'd2;
  localparam FENCE_W = `GCR_FENCE_W;

  // per-domain inputs over every tag value
  wire [         DOM_SLOTS-1:0] key_valid_all;
  wire [DOM_SLOTS*KEYGEN_W-1:0] key_gen_all;
  wire [ DOM_SLOTS*L2_WAYS-1:0] way_mask_all;
  wire [         DOM_SLOTS-1:0] flush_all;

  genvar d;
  generate
    for (d = 0; d < DOM_SLOTS; d = d + 1) begin : g_domain
      if (d < NDOMAINS) begin : g_used
        assign key_valid_all[d] = key_valid[d];
        assign key_gen_all[d*KEYGEN_W+:KEYGEN_W] = key_gen[d*KEYGEN_W+:KEYGEN_W];
        assign way_mask_all[d*L2_WAYS+:L2_WAYS] = way_mask[d*L2_WAYS+:L2_WAYS];
        assign flush_all[d] = flush_domain_valid && flush_domains[d];
      end else begin : g_unused
        assign key_valid_all[d] = 1'b0;
        assign key_gen_all[d*KEYGEN_W+:KEYGEN_W] = {KEYGEN_W{1'b0}};
        assign way_mask_all[d*L2_WAYS+:L2_WAYS] = {L2_WAYS{1'b0}};
        assign flush_all[d] = 1'b0;
      end
    end
  endgenerate

  // flushed domains by stored tag
  wire [TAG_SLOTS-1:0] flush_tags = flush_all[TAG_SLOTS-1:0];

  // a stored domain tag at the width of the buses
  function automatic [DOM_W-1:0] tag_domain;
    input [TAG_W-1:0] tag;
    begin
      tag_domain = {DOM_W{1'b0}};
      tag_domain[TAG_W-1:0] = tag;
    end
  endfunction

  // entry flops beside the set ram
  reg [ENTRIES-1:0] valid_reg;
  reg [ENTRIES*KIND_W-1:0] kind_reg;
  reg [ENTRIES-1:0] fractured_reg;
  reg [ENTRIES-1:0] napot_reg;
  reg [ENTRIES-1:0] valid_kept;
  reg [ENTRIES-1:0] valid_next;
  reg [ENTRIES*TAG_W-1:0] domain_reg;
  reg [ENTRIES-1:0] plru_reg;

  // miss table
  wire mt_miss_valid;
  wire mt_joined;
  wire mt_allocated;
  wire mt_retry;
  wire mt_free_valid;
  wire [MISS_ENTRIES-1:0] mt_queued;
  // walking entries are watched by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MISS_ENTRIES-1:0] mt_walking;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MISS_ENTRIES*CTX_W-1:0] mt_ctx;
  wire [MISS_ENTRIES*KEYGEN_W-1:0] mt_keygen;
  wire [MISS_ENTRIES*SET_W-1:0] mt_set;
  wire [MISS_ENTRIES-1:0] mt_ct;
  wire [MISS_ENTRIES*PACC_W-1:0] mt_pacc;
  wire [MISS_ENTRIES*WAITERS-1:0] mt_waiters;
  wire [MISS_ENTRIES-1:0] mt_detached;
  wire mt_lapse;

  // output queue
  wire oq_push;
  wire [RSP_W-1:0] oq_push_rsp;
  wire [WAITERS-1:0] oq_push_waiters;
  wire [2:0] oq_count;

  // set ram
  wire ram_en;
  wire ram_we;
  wire [SET_W-1:0] ram_addr;
  wire [WORD_W-1:0] ram_wdata;
  wire [WORD_W-1:0] ram_rdata;

  // pipeline registers
  reg s2_valid_reg;
  reg [OP_W-1:0] s2_op_reg;
  reg [CTX_W-1:0] s2_ctx_reg;
  reg [SET_W-1:0] s2_set_reg;
  reg [KEYGEN_W-1:0] s2_keygen_reg;
  reg s2_forced_reg;
  reg s2_ct_reg;
  reg [`GCR_SRC_W-1:0] s2_src_reg;
  reg [PACC_W-1:0] s2_pacc_reg;
  reg s2_detach_reg;
  reg [MENTRY_W-1:0] s2_entry_reg;
  reg [XRES_W-1:0] s2_xres_reg;
  reg s2_killed_reg;
  reg [SLOTS-1:0] s2_slots_reg;
  reg [`GCR_EPOCH_W-1:0] s2_epoch_reg;

  reg s3_valid_reg;
  reg [OP_W-1:0] s3_op_reg;
  reg [CTX_W-1:0] s3_ctx_reg;
  reg [SET_W-1:0] s3_set_reg;
  reg [KEYGEN_W-1:0] s3_keygen_reg;
  reg s3_forced_reg;
  reg s3_ct_reg;
  reg [`GCR_SRC_W-1:0] s3_src_reg;
  reg [PACC_W-1:0] s3_pacc_reg;
  reg s3_detach_reg;
  reg [MENTRY_W-1:0] s3_entry_reg;
  reg [XRES_W-1:0] s3_xres_reg;
  reg s3_hit_reg;
  reg s3_set_hit_reg;
  reg [WAY_W-1:0] s3_way_reg;
  reg s3_in_place_reg;
  reg [L2_WAYS-1:0] s3_replaced_reg;
  reg s3_victim_valid_reg;
  reg [L2_WAYS-1:0] s3_mask_reg;
  reg s3_killed_reg;
  reg [L2_WAYS-1:0] s3_clear_reg;
  reg [L2_WAYS-1:0] s3_ways_valid_reg;
  reg [`GCR_EPOCH_W-1:0] s3_epoch_reg;

  wire s2_fill = s2_valid_reg && (s2_op_reg == OP_FILL);
  wire s3_fill = s3_valid_reg && (s3_op_reg == OP_FILL);
  wire s3_lookup = s3_valid_reg && (s3_op_reg == OP_LOOKUP);
  wire s2_maint = s2_valid_reg && (s2_op_reg == OP_MAINT);
  wire s3_maint = s3_valid_reg && (s3_op_reg == OP_MAINT);

  // s1: issue
  //
  // An op issues only with room for its output entry counted over the queue
  // and the ops ahead of it. A fill keeps the bank to itself until its write.
  // Maintenance ops go first, and lookups also wait while a fence still has
  // probes to place, so that none passes the probe of its set.
  wire [2:0] committed = oq_count + {2'b00, s2_valid_reg} + {2'b00, s3_valid_reg};
  wire room = (committed < OQ_DEPTH);
  wire fill_alone = !s2_fill && !s3_fill;

  assign mop_ready   = !rst && room && fill_alone;
  assign fill_ready  = !rst && room && fill_alone && !mop_valid;
  assign s_req_ready = !rst && room && fill_alone && !mop_valid && !lookup_block && !fill_valid;

  wire mop_issue = mop_valid && mop_ready;
  wire lookup_issue = s_req_valid && s_req_ready;
  wire fill_issue = fill_valid && fill_ready;

  // Scans that fences keep joining can hold S1 for good, so a lookup or fill that has
  // waited behind ops for two passes asks for the fence ports to be closed until it issues.
  // A waiting fill is counted from the arbiter's request, since the arbiter grants no fill
  // to a bank whose S1 an op holds.
  localparam STARVE_W = SET_W + 2;
  reg [STARVE_W-1:0] starve_count_reg;
  wire starve_wait = (s_req_valid || fill_wait) && (mop_valid || lookup_block) &&
      !lookup_issue && !fill_issue;

  always @(posedge clk) begin
    if (rst || !starve_wait) begin
      starve_count_reg <= {STARVE_W{1'b0}};
    end else if (!starve_count_reg[STARVE_W-1]) begin
      starve_count_reg <= starve_count_reg + 1'b1;
    end
  end

  assign mop_starve = starve_count_reg[STARVE_W-1];
  wire s1_valid = lookup_issue || fill_issue || mop_issue;

  // op fields, a fill takes its context from its miss entry
  wire [CTX_W-1:0] req_ctx = s_req[`GCR_L2REQ_CTX];
  // set bits above SET_W are zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`GCR_SET_W_MAX-1:0] req_set = s_req[`GCR_L2REQ_SET];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CTX_W-1:0] fill_ctx = mt_ctx[fill_entry*CTX_W+:CTX_W];
  wire [SET_W-1:0] fill_set = mt_set[fill_entry*SET_W+:SET_W];
  wire [CTX_W-1:0] s1_ctx = fill_issue ? fill_ctx : req_ctx;
  wire [SET_W-1:0] s1_set = mop_issue ? mop_set : (fill_issue ? fill_set : req_set[SET_W-1:0]);
  wire [DOM_W-1:0] s1_domain = s1_ctx[`GCR_CTX_DOM];

  // detach: a re-send that asks for it, or a lookup of a context the fence of this cycle
  // matches, one check in each stage
  wire [2:0] stage_fenced;
  wire [CTX_W*3-1:0] stage_ctx = {s3_ctx_reg, s2_ctx_reg, req_ctx};

  genvar st;
  generate
    for (st = 0; st < 3; st = st + 1) begin : g_stage_fence
      // the match ignores the address and the walk roots
      /* verilator lint_off UNUSEDSIGNAL */
      wire [CTX_W-1:0] ctx = stage_ctx[st*CTX_W+:CTX_W];
      /* verilator lint_on UNUSEDSIGNAL */
      wire match;

      gcr_walk_fctx #(
          .TAG_W(DOM_W)
      ) u_fctx (
          .fence_type       (flush_fence[`GCR_FENCE_TYPE]),
          .fence_asid_valid (flush_fence[`GCR_FENCE_ASV]),
          .fence_asid       (flush_fence[`GCR_FENCE_ASID]),
          .fence_vmid_valid (flush_fence[`GCR_FENCE_VMV]),
          .fence_vmid       (flush_fence[`GCR_FENCE_VMID]),
          .fence_domain     (flush_fence[`GCR_FENCE_DOM]),
          .fence_domain_only(flush_fence[`GCR_FENCE_DONLY]),
          .kind             (ctx[`GCR_CTX_KIND]),
          .asid             (ctx[`GCR_CTX_ASID]),
          .vmid             (ctx[`GCR_CTX_VMID]),
          .domain           (ctx[`GCR_CTX_DOM]),
          .is_global        (1'b0),
          .match            (match)
      );

      assign stage_fenced[st] = flush_fence_valid && match;
    end
  endgenerate

  // A request that a fence finds waiting at the input issues detached.
  reg input_detach_reg;

  always @(posedge clk) begin
    if (rst || lookup_issue) begin
      input_detach_reg <= 1'b0;
    end else if (s_req_valid && stage_fenced[0]) begin
      input_detach_reg <= 1'b1;
    end
  end

  wire [PACC_W-1:0] req_pacc = s_req[`GCR_L2REQ_PACC];
  wire s1_detach = req_pacc[`GCR_PACC_DETACH] || stage_fenced[0] || input_detach_reg;

  assign sp_cmp_valid  = lookup_issue;
  assign sp_cmp_vpn    = req_ctx[`GCR_CTX_VPN];
  assign sp_cmp_kind   = req_ctx[`GCR_CTX_KIND];
  assign sp_cmp_asid   = req_ctx[`GCR_CTX_ASID];
  assign sp_cmp_vmid   = req_ctx[`GCR_CTX_VMID];
  assign sp_cmp_domain = req_ctx[`GCR_CTX_DOM];

  always @(posedge clk) begin
    if (rst) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid;
    end
  end

  always @(posedge clk) begin
    if (s1_valid) begin
      s2_op_reg     <= mop_issue ? OP_MAINT : (fill_issue ? OP_FILL : OP_LOOKUP);
      s2_slots_reg  <= mop_issue ? mop_slots : {SLOTS{1'b0}};
      s2_ctx_reg    <= s1_ctx;
      s2_set_reg    <= s1_set;
      s2_keygen_reg <= s_req[`GCR_L2REQ_KEYGEN];
      s2_forced_reg <= s_req[`GCR_L2REQ_FORCED];
      s2_ct_reg     <= s_req[`GCR_L2REQ_CT];
      s2_src_reg    <= s_req[`GCR_L2REQ_SRC];
      s2_pacc_reg   <= req_pacc;
      s2_detach_reg <= fill_valid ? fill_detach : s1_detach;
      s2_entry_reg  <= fill_entry;
      s2_xres_reg   <= fill_xres;
      s2_killed_reg <= flush_all[s1_domain];
      s2_epoch_reg  <= fence_epoch;
    end
  end

  // s2: compare and victim
  wire [DOM_W-1:0] s2_domain = s2_ctx_reg[`GCR_CTX_DOM];
  wire [KIND_W-1:0] s2_kind = s2_ctx_reg[`GCR_CTX_KIND];
  wire [L2_WAYS-1:0] s2_valid_ways = valid_reg[s2_set_reg*L2_WAYS+:L2_WAYS];
  wire [L2_WAYS*KIND_W-1:0] s2_kind_ways = kind_reg[s2_set_reg*L2_WAYS*KIND_W+:L2_WAYS*KIND_W];
  wire [L2_WAYS*TAG_W-1:0] s2_domain_ways = domain_reg[s2_set_reg*L2_WAYS*TAG_W+:L2_WAYS*TAG_W];
  wire [L2_WAYS-1:0] s2_plru = plru_reg[s2_set_reg*L2_WAYS+:L2_WAYS];
  wire [L2_WAYS-1:0] s2_napot_ways = napot_reg[s2_set_reg*L2_WAYS+:L2_WAYS];
  // fields of packed records, not all of them used here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`GCR_S1PERM_W-1:0] s2_new_s1perm = s2_xres_reg[`GCR_XRES_S1PERM];
  /* verilator lint_on UNUSEDSIGNAL */
  wire s2_new_global = s2_fill && s2_new_s1perm[`GCR_S1_G];

  // tag compare; a fill also treats its own global bit as a match so that it
  // never sits beside an entry that one lookup would also hit
  wire [L2_WAYS-1:0] way_match;
  wire [L2_WAYS-1:0] way_own;

  genvar w;
  generate
    for (w = 0; w < L2_WAYS; w = w + 1) begin : g_way
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ENTRY_W-1:0] way_entry = ram_rdata[w*ENTRY_W+:ENTRY_W];
      wire [`GCR_S1PERM_W-1:0] way_s1perm = way_entry[`GCR_L2E_S1PERM];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [KIND_W-1:0] way_kind = s2_kind_ways[w*KIND_W+:KIND_W];
      wire [TAG_W-1:0] way_domain = s2_domain_ways[w*TAG_W+:TAG_W];
      wire asid_ok = (s2_kind == `GCR_KIND_G) ||
          (way_entry[`GCR_L2E_ASID] == s2_ctx_reg[`GCR_CTX_ASID]) ||
          way_s1perm[`GCR_S1_G] || s2_new_global;
      wire vmid_ok = (s2_kind == `GCR_KIND_S) ||
          (way_entry[`GCR_L2E_VMID] == s2_ctx_reg[`GCR_CTX_VMID]);
      // an entry filled under g-stage mxr serves only gmxr lookups; a fill matches either way
      wire gmxr_ok = s2_fill || !way_entry[`GCR_L2E_GMXR] || s2_ctx_reg[`GCR_CTX_GMXR];

      assign way_match[w] = s2_valid_ways[w] && (way_kind == s2_kind) &&
          (way_domain == s2_domain[TAG_W-1:0]) &&
          (way_entry[`GCR_L2E_VPN] == s2_ctx_reg[`GCR_CTX_VPN]) && asid_ok && vmid_ok && gmxr_ok;
      assign way_own[w] = s2_valid_ways[w] && (way_domain == s2_domain[TAG_W-1:0]);
    end
  endgenerate

  // maintenance op: every valid way against the filter of each of its slots
  wire [L2_WAYS-1:0] way_fenced;

  genvar mwy;
  genvar msl;
  generate
    for (mwy = 0; mwy < L2_WAYS; mwy = mwy + 1) begin : g_maint_way
      // only the tag fields take part
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ENTRY_W-1:0] entry = ram_rdata[mwy*ENTRY_W+:ENTRY_W];
      wire [`GCR_S1PERM_W-1:0] s1perm = entry[`GCR_L2E_S1PERM];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [`GCR_SIZE_W-1:0] size = s2_napot_ways[mwy] ? `GCR_SIZE_64K : `GCR_SIZE_4K;
      wire [SLOTS-1:0] slot_match;

      for (msl = 0; msl < SLOTS; msl = msl + 1) begin : g_slot
        wire match;

        gcr_sdn_match u_match (
            .fence    (fence_filters[msl*FENCE_W+:FENCE_W]),
            .kind     (s2_kind_ways[mwy*KIND_W+:KIND_W]),
            .vpn      (entry[`GCR_L2E_VPN]),
            .size     (size),
            .s1size   (`GCR_S1CODE_SIZE(entry[`GCR_L2E_S1SIZE], size)),
            .asid     (entry[`GCR_L2E_ASID]),
            .vmid     (entry[`GCR_L2E_VMID]),
            .is_global(s1perm[`GCR_S1_G]),
            .domain   (tag_domain(s2_domain_ways[mwy*TAG_W+:TAG_W])),
            .match    (match)
        );

        assign slot_match[msl] = match && s2_slots_reg[msl];
      end

      assign way_fenced[mwy] = s2_maint && s2_valid_ways[mwy] && (|slot_match);
    end
  endgenerate

  assign mop_busy = s2_maint ? s2_slots_reg : {SLOTS{1'b0}};

  // hit way and its response
  reg [WAY_W-1:0] s2_hit_way;
  reg [ENTRY_W-1:0] s2_hit_entry;
  integer hw;

  always @* begin
    s2_hit_way   = {WAY_W{1'b0}};
    s2_hit_entry = {ENTRY_W{1'b0}};
    for (hw = 0; hw < L2_WAYS; hw = hw + 1) begin
      s2_hit_way   = s2_hit_way | ({WAY_W{way_match[hw]}} & hw[WAY_W-1:0]);
      s2_hit_entry = s2_hit_entry | ({ENTRY_W{way_match[hw]}} & ram_rdata[hw*ENTRY_W+:ENTRY_W]);
    end
  end

  // a marked way stands for its whole 64 KiB page
  wire s2_set_hit = |way_match;
  wire s2_set_napot = |(way_match & s2_napot_ways);
  wire [`GCR_SIZE_W-1:0] s2_set_size = s2_set_napot ? `GCR_SIZE_64K : `GCR_SIZE_4K;
  wire s2_sp_hit = sp_cmp_hit && (!sp_cmp_entry[`GCR_L2E_GMXR] || s2_ctx_reg[`GCR_CTX_GMXR]);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ENTRY_W-1:0] s2_rsp_entry = s2_sp_hit ? sp_cmp_entry : s2_hit_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`GCR_SIZE_W-1:0] s2_rsp_size = s2_sp_hit ? sp_cmp_size : s2_set_size;
  reg [XRES_W-1:0] s2_hit_xres;

  always @* begin
    s2_hit_xres = {XRES_W{1'b0}};
    s2_hit_xres[`GCR_XRES_STATUS] = `GCR_ST_OK;
    s2_hit_xres[`GCR_XRES_PPN] = s2_rsp_entry[`GCR_L2E_PPN];
    s2_hit_xres[`GCR_XRES_SIZE] = s2_rsp_size;
    s2_hit_xres[`GCR_XRES_S1SIZE] = `GCR_S1CODE_SIZE(s2_rsp_entry[`GCR_L2E_S1SIZE], s2_rsp_size);
    s2_hit_xres[`GCR_XRES_S1PERM] = s2_rsp_entry[`GCR_L2E_S1PERM];
    s2_hit_xres[`GCR_XRES_GPERM] = s2_rsp_entry[`GCR_L2E_GPERM];
    s2_hit_xres[`GCR_XRES_S1VALID] = (s2_kind != `GCR_KIND_G);
  end

  // victim for a fill, with the domain's way mask sampled here
  wire [L2_WAYS-1:0] s2_mask = way_mask_all[s2_domain*L2_WAYS+:L2_WAYS];
  wire s2_victim_valid;
  wire [WAY_W-1:0] s2_victim_way;
  // the victim instance never touches
  /* verilator lint_off UNUSEDSIGNAL */
  wire [L2_WAYS-1:0] s2_plru_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  gcr_repl #(
      .L2_WAYS(L2_WAYS)
  ) u_victim (
      .mask        (s2_mask),
      .valid       (s2_valid_ways),
      .own         (way_own),
      .plru        (s2_plru),
      .victim_valid(s2_victim_valid),
      .victim_way  (s2_victim_way),
      .touch_valid (1'b0),
      .touch_way   ({WAY_W{1'b0}}),
      .plru_next   (s2_plru_unused)
  );

  // The newest fill wins. A fill overwrites the first way of its mask that one of its
  // lookups would hit, and clears every other such way, so that no set holds two.
  wire [L2_WAYS-1:0] s2_match_masked = way_match & s2_mask;
  wire [L2_WAYS-1:0] s2_match_first = s2_match_masked & (~s2_match_masked + 1'b1);
  wire s2_in_place = |s2_match_masked;
  wire [L2_WAYS-1:0] s2_replaced = way_match & ~s2_match_first;
  reg [WAY_W-1:0] s2_place_way;
  integer pw;

  always @* begin
    s2_place_way = {WAY_W{1'b0}};
    for (pw = 0; pw < L2_WAYS; pw = pw + 1) begin
      s2_place_way = s2_place_way | ({WAY_W{s2_match_first[pw]}} & pw[WAY_W-1:0]);
    end
  end

  wire [WAY_W-1:0] s2_fill_way = s2_in_place ? s2_place_way : s2_victim_way;

  always @(posedge clk) begin
    if (rst) begin
      s3_valid_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s2_valid_reg) begin
      s3_op_reg           <= s2_op_reg;
      s3_ctx_reg          <= s2_ctx_reg;
      s3_set_reg          <= s2_set_reg;
      s3_keygen_reg       <= s2_keygen_reg;
      s3_forced_reg       <= s2_forced_reg;
      s3_ct_reg           <= s2_ct_reg;
      s3_src_reg          <= s2_src_reg;
      s3_pacc_reg         <= s2_pacc_reg;
      s3_detach_reg       <= s2_detach_reg || ((s2_op_reg == OP_LOOKUP) && stage_fenced[1]);
      s3_entry_reg        <= s2_entry_reg;
      s3_xres_reg         <= s2_fill ? s2_xres_reg : s2_hit_xres;
      s3_hit_reg          <= s2_set_hit || s2_sp_hit;
      s3_set_hit_reg      <= s2_set_hit && !s2_sp_hit;
      s3_way_reg          <= s2_fill ? s2_fill_way : s2_hit_way;
      s3_in_place_reg     <= s2_in_place;
      s3_replaced_reg     <= s2_replaced;
      s3_victim_valid_reg <= s2_victim_valid;
      s3_mask_reg         <= s2_mask;
      s3_killed_reg       <= s2_killed_reg || flush_all[s2_domain];
      s3_clear_reg        <= way_fenced;
      s3_ways_valid_reg   <= valid_next[s2_set_reg*L2_WAYS+:L2_WAYS];
      s3_epoch_reg        <= s2_epoch_reg;
    end
  end

  // s3: resolve and write
  wire [DOM_W-1:0] s3_domain = s3_ctx_reg[`GCR_CTX_DOM];
  wire [KIND_W-1:0] s3_kind = s3_ctx_reg[`GCR_CTX_KIND];
  wire s3_keyed = key_valid_all[s3_domain];
  wire [KEYGEN_W-1:0] s3_key_gen = key_gen_all[s3_domain*KEYGEN_W+:KEYGEN_W];
  wire [L2_WAYS-1:0] s3_mask_now = way_mask_all[s3_domain*L2_WAYS+:L2_WAYS];

  // lookup: hit, else join or allocate a miss entry, else retry
  // A set hit counts only if its entry is still valid here, because a probe
  // may have cleared it in s3 after this lookup read the set. The set's valid
  // flops as they stand in s3 were registered from their next state in s2.
  wire [INDEX_W-1:0] s3_index = {{(INDEX_W - SET_W) {1'b0}}, s3_set_reg} * WAYS_COUNT +
      {{(INDEX_W - WAY_W) {1'b0}}, s3_way_reg};
  wire s3_hit_valid = !s3_set_hit_reg || s3_ways_valid_reg[s3_way_reg];
  wire s3_resend = s3_pacc_reg[`GCR_PACC_DETACH];
  wire lookup_hit = s3_lookup && s3_hit_reg && s3_hit_valid && !s3_forced_reg && !s3_resend &&
      s3_keyed;
  wire lookup_miss = s3_lookup && !lookup_hit;

  assign mt_miss_valid = lookup_miss;

  // a lookup detached in s1 or s2 goes to the miss table as a detached miss, and one the
  // fence meets in s3 as a fenced miss
  reg [PACC_W-1:0] s3_miss_pacc;

  always @* begin
    s3_miss_pacc = s3_pacc_reg;
    s3_miss_pacc[`GCR_PACC_DETACH] = s3_detach_reg;
  end

  wire s3_lookup_detach = s3_detach_reg || stage_fenced[2];

  // fill: the walk result is written when it is a translation that is still
  // current and has a place, unless a private walk gave up its update; its
  // response goes out in every case
  wire [KEYGEN_W-1:0] fill_keygen = mt_keygen[s3_entry_reg*KEYGEN_W+:KEYGEN_W];
  wire fill_ok = (s3_xres_reg[`GCR_XRES_STATUS] == `GCR_ST_OK);
  wire fill_retry = s3_xres_reg[`GCR_XRES_URETRY];
  wire fill_super = (s3_xres_reg[`GCR_XRES_SIZE] >= `GCR_SIZE_2M);
  wire fill_current = s3_keyed && (fill_keygen == s3_key_gen);
  wire fill_fenced;
  wire fill_live = !s3_killed_reg && !flush_all[s3_domain] && !fill_fenced;
  wire fill_unused;
  // a detached walk answers its waiters and fills nothing
  wire fill_detached = s3_detach_reg || mt_detached[s3_entry_reg];
  wire fill_cacheable = s3_fill && fill_ok && !fill_retry && !fill_unused && fill_current &&
      fill_live && !fill_detached;
  wire set_write = fill_cacheable && !fill_super && (s3_in_place_reg || s3_victim_valid_reg);

  assign mt_free_valid = s3_fill;

  // new set-array entry
  reg [ENTRY_W-1:0] new_entry;

  always @* begin
    new_entry = {ENTRY_W{1'b0}};
    new_entry[`GCR_L2E_VPN] = s3_ctx_reg[`GCR_CTX_VPN];
    new_entry[`GCR_L2E_ASID] = s3_ctx_reg[`GCR_CTX_ASID];
    new_entry[`GCR_L2E_VMID] = s3_ctx_reg[`GCR_CTX_VMID];
    new_entry[`GCR_L2E_PPN] = s3_xres_reg[`GCR_XRES_PPN];
    new_entry[`GCR_L2E_S1SIZE] = `GCR_S1CODE(s3_xres_reg[`GCR_XRES_S1SIZE]);
    new_entry[`GCR_L2E_S1PERM] = s3_xres_reg[`GCR_XRES_S1PERM];
    new_entry[`GCR_L2E_GPERM] = s3_xres_reg[`GCR_XRES_GPERM];
    new_entry[`GCR_L2E_GMXR] = (s3_kind != `GCR_KIND_S) && s3_ctx_reg[`GCR_CTX_GMXR];
  end

  wire new_fractured = (s3_kind == `GCR_KIND_VS) &&
      (s3_xres_reg[`GCR_XRES_S1SIZE] > s3_xres_reg[`GCR_XRES_SIZE]);
  wire new_napot = (s3_xres_reg[`GCR_XRES_SIZE] == `GCR_SIZE_64K);

  // fill write check against every running slot, superpages included
  // The compare stays in s3, the cycle of the set write and of the superpage write's
  // offer, because a fence broadcast between an earlier compare and the write would go
  // unchecked. The superpage array checks its write against the broadcast of its own cycle.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`GCR_S1PERM_W-1:0] s3_new_s1perm = s3_xres_reg[`GCR_XRES_S1PERM];
  wire [`GCR_GPERM_W-1:0] s3_new_gperm = s3_xres_reg[`GCR_XRES_GPERM];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SLOTS-1:0] fill_slot_match;

  // a leaf with A clear at a stage it has is answered but cached nowhere
  assign fill_unused = (s3_xres_reg[`GCR_XRES_S1VALID] && !s3_new_s1perm[`GCR_S1_A]) ||
      ((s3_kind != `GCR_KIND_S) && !s3_new_gperm[`GCR_GS_A]);

  genvar fs;
  generate
    for (fs = 0; fs < SLOTS; fs = fs + 1) begin : g_fill_check
      wire match;

      gcr_sdn_match u_match (
          .fence    (fence_filters[fs*FENCE_W+:FENCE_W]),
          .kind     (s3_kind),
          .vpn      (s3_ctx_reg[`GCR_CTX_VPN]),
          .size     (s3_xres_reg[`GCR_XRES_SIZE]),
          .s1size   (s3_xres_reg[`GCR_XRES_S1SIZE]),
          .asid     (s3_ctx_reg[`GCR_CTX_ASID]),
          .vmid     (s3_ctx_reg[`GCR_CTX_VMID]),
          .is_global(s3_new_s1perm[`GCR_S1_G]),
          .domain   (s3_domain),
          .match    (match)
      );

      assign fill_slot_match[fs] = match && fence_active[fs];
    end
  endgenerate

  assign fill_fenced = |fill_slot_match;

  assign sp_wr_valid  = fill_cacheable && fill_super && (s3_mask_reg != {L2_WAYS{1'b0}});
  assign sp_wr_entry  = new_entry;
  assign sp_wr_kind   = s3_kind;
  assign sp_wr_size   = s3_xres_reg[`GCR_XRES_SIZE];
  assign sp_wr_domain = s3_domain;
  assign sp_wr_mask   = s3_mask_reg;

  // The ram word was read again in s2, so the whole set is on the ram output
  // here and only the victim way changes.
  genvar mw;
  generate
    for (mw = 0; mw < L2_WAYS; mw = mw + 1) begin : g_merge
      assign ram_wdata[mw*ENTRY_W+:ENTRY_W] = (s3_way_reg == mw[WAY_W-1:0]) ?
          new_entry : ram_rdata[mw*ENTRY_W+:ENTRY_W];
    end
  endgenerate

  assign ram_we   = set_write;
  assign ram_en   = s1_valid || s2_fill || set_write;
  assign ram_addr = s3_fill ? s3_set_reg : (s2_fill ? s2_set_reg : s1_set);

  gcr_ram #(
      .DEPTH(SETS),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // plru touch by a set-array hit or a set write
  wire touch = (lookup_hit && s3_set_hit_reg) || set_write;
  wire [L2_WAYS-1:0] s3_plru = plru_reg[s3_set_reg*L2_WAYS+:L2_WAYS];
  wire [L2_WAYS-1:0] s3_plru_next;
  // the touch instance picks no victim
  /* verilator lint_off UNUSEDSIGNAL */
  wire s3_victim_unused_valid;
  wire [WAY_W-1:0] s3_victim_unused_way;
  /* verilator lint_on UNUSEDSIGNAL */

  gcr_repl #(
      .L2_WAYS(L2_WAYS)
  ) u_touch (
      .mask        (s3_fill ? s3_mask_reg : s3_mask_now),
      .valid       ({L2_WAYS{1'b1}}),
      .own         ({L2_WAYS{1'b1}}),
      .plru        (s3_plru),
      .victim_valid(s3_victim_unused_valid),
      .victim_way  (s3_victim_unused_way),
      .touch_valid (touch),
      .touch_way   (s3_way_reg),
      .plru_next   (s3_plru_next)
  );

  // one-cycle fence clears by kind, fractured and napot flags and domain
  // A marked entry stands for sixteen pages whose sets differ, so an address
  // fence clears every marked entry of the kind it probes or clears.
  wire [1:0] clear_type = flush_fence[`GCR_FENCE_TYPE];
  wire clear_address = flush_fence_valid && flush_fence[`GCR_FENCE_AV];
  wire clear_gvma = flush_fence_valid && clear_type[1];
  wire clear_s = flush_fence_valid && (clear_type == `GCR_FENCE_SFENCE) &&
      !flush_fence[`GCR_FENCE_AV] && !flush_fence[`GCR_FENCE_ASV];
  wire clear_vs = clear_gvma && (flush_fence[`GCR_FENCE_AV] || !flush_fence[`GCR_FENCE_VMV]);
  wire clear_g = clear_gvma && !flush_fence[`GCR_FENCE_VMV];
  wire clear_fractured = clear_address && (clear_type == `GCR_FENCE_VVMA);
  wire clear_napot_s = clear_address && (clear_type == `GCR_FENCE_SFENCE);
  wire clear_napot_g = clear_address && clear_type[1];
  wire [DOM_W-1:0] clear_domain = flush_fence[`GCR_FENCE_DOM];
  wire clear_own = flush_fence[`GCR_FENCE_DONLY];

  // entry flops: set write, domain flush, fence clears, maintenance clears
  wire [INDEX_W-1:0] write_index = s3_index;
  reg [KIND_W-1:0] entry_kind;
  reg [TAG_W-1:0] entry_domain;
  reg entry_cleared;
  integer fe;

  always @* begin
    for (fe = 0; fe < ENTRIES; fe = fe + 1) begin
      entry_kind = kind_reg[fe*KIND_W+:KIND_W];
      entry_domain = domain_reg[fe*TAG_W+:TAG_W];
      entry_cleared =
          ((entry_kind == `GCR_KIND_S) && (clear_s || (clear_napot_s && napot_reg[fe]))) ||
          ((entry_kind == `GCR_KIND_VS) &&
           (clear_vs || (clear_fractured && (fractured_reg[fe] || napot_reg[fe])))) ||
          ((entry_kind == `GCR_KIND_G) && (clear_g || (clear_napot_g && napot_reg[fe])));
      valid_kept[fe] = valid_reg[fe] && !flush_tags[entry_domain] &&
          !(entry_cleared && (!clear_own || tag_domain(entry_domain) == clear_domain));
    end
    if (s3_maint) begin
      for (fe = 0; fe < L2_WAYS; fe = fe + 1) begin
        if (s3_clear_reg[fe]) begin
          valid_kept[{{(INDEX_W - SET_W) {1'b0}}, s3_set_reg} * WAYS_COUNT + fe[INDEX_W-1:0]] = 1'b0;
        end
      end
    end
    if (set_write) begin
      for (fe = 0; fe < L2_WAYS; fe = fe + 1) begin
        if (s3_replaced_reg[fe]) begin
          valid_kept[{{(INDEX_W - SET_W) {1'b0}}, s3_set_reg} * WAYS_COUNT + fe[INDEX_W-1:0]] = 1'b0;
        end
      end
    end
    valid_next = valid_kept;
    if (set_write) begin
      valid_next[write_index] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {ENTRIES{1'b0}};
      plru_reg  <= {ENTRIES{1'b0}};
    end else begin
      valid_reg <= valid_next;
      if (touch) begin
        plru_reg[s3_set_reg*L2_WAYS+:L2_WAYS] <= s3_plru_next;
      end
    end
  end

  // the napot flag is cleared with valid, so it never marks a free way
  always @(posedge clk) begin
    if (rst) begin
      napot_reg <= {ENTRIES{1'b0}};
    end else begin
      napot_reg <= napot_reg & valid_kept;
      if (set_write) begin
        napot_reg[write_index] <= new_napot;
      end
    end
  end

  always @(posedge clk) begin
    if (set_write) begin
      kind_reg[write_index*KIND_W+:KIND_W] <= s3_kind;
      domain_reg[write_index*TAG_W+:TAG_W] <= s3_domain[TAG_W-1:0];
      fractured_reg[write_index]           <= new_fractured;
    end
  end

  // miss table
  gcr_l2mt #(
      .NCORES  (NCORES),
      .NDOMAINS(NDOMAINS),
      .SET_W   (SET_W)
  ) u_mt (
      .clk           (clk),
      .rst           (rst),
      .lookup_valid  (s3_lookup),
      .miss_valid    (mt_miss_valid),
      .miss_ctx      (s3_ctx_reg),
      .miss_keygen   (s3_keygen_reg),
      .miss_set      (s3_set_reg),
      .miss_ct       (s3_ct_reg),
      .miss_src      (s3_src_reg),
      .miss_pacc     (s3_miss_pacc),
      .miss_fenced   (stage_fenced[2]),
      .miss_joined   (mt_joined),
      .miss_allocated(mt_allocated),
      .miss_retry    (mt_retry),
      .free_valid    (mt_free_valid),
      .free_entry    (s3_entry_reg),
      .grant_valid   (walk_grant_valid),
      .grant_entry   (walk_grant_entry),
      .fence_valid   (flush_fence_valid),
      .fence         (flush_fence),
      .entry_queued  (mt_queued),
      .entry_walking (mt_walking),
      .entry_ctx     (mt_ctx),
      .entry_keygen  (mt_keygen),
      .entry_set     (mt_set),
      .entry_ct      (mt_ct),
      .entry_pacc    (mt_pacc),
      .entry_waiters (mt_waiters),
      .entry_detached(mt_detached),
      .wake_valid    (m_wake_valid),
      .wake_domain   (m_wake_domain),
      .lapse_valid   (mt_lapse)
  );

  assign walk_queued = mt_queued;
  assign walk_ctx    = mt_ctx;
  assign walk_ct     = mt_ct;
  assign walk_pacc   = mt_pacc;

  // output queue
  reg [RSP_W-1:0] s3_rsp;

  always @* begin
    s3_rsp = {RSP_W{1'b0}};
    if (s3_fill) begin
      s3_rsp[`GCR_L2RSP_XRES]   = s3_xres_reg;
      s3_rsp[`GCR_L2RSP_WALK]   = 1'b1;
      s3_rsp[`GCR_L2RSP_EPOCH]  = s3_epoch_reg;
      s3_rsp[`GCR_L2RSP_DETACH] = fill_detached;
    end else if (lookup_hit) begin
      s3_rsp[`GCR_L2RSP_XRES]   = s3_xres_reg;
      s3_rsp[`GCR_L2RSP_DETACH] = s3_lookup_detach;
    end else begin
      s3_rsp[`GCR_L2RSP_RETRY]  = 1'b1;
      s3_rsp[`GCR_L2RSP_DETACH] = s3_lookup_detach;
    end
  end

  reg [WAITERS-1:0] s3_src_hot;
  integer sw;

  always @* begin
    for (sw = 0; sw < WAITERS; sw = sw + 1) begin
      s3_src_hot[sw] = (s3_src_reg == sw[`GCR_SRC_W-1:0]);
    end
  end

  assign oq_push = s3_fill || lookup_hit || mt_retry;
  assign oq_push_rsp = s3_rsp;
  assign oq_push_waiters = s3_fill ? mt_waiters[s3_entry_reg*WAITERS+:WAITERS] : s3_src_hot;

  gcr_l2oq #(
      .NCORES(NCORES)
  ) u_oq (
      .clk         (clk),
      .rst         (rst),
      .push_valid  (oq_push),
      .push_rsp    (oq_push_rsp),
      .push_waiters(oq_push_waiters),
      .head_valid  (m_out_valid),
      .head_rsp    (m_out_rsp),
      .head_waiters(m_out_waiters),
      .head_taken  (m_out_taken),
      .count       (oq_count)
  );

  // single-cycle events; a superpage fill that finds no room in the array is
  // counted as a drop by the unit above
  wire stat_fill_no_way = fill_cacheable && (fill_super ? (s3_mask_reg == {L2_WAYS{1'b0}}) :
      (!s3_in_place_reg && !s3_victim_valid_reg));

  assign stat_domain = s3_domain;
  assign stat_lookup = s3_lookup;
  assign stat_hit = lookup_hit;
  assign stat_retry = mt_retry;
  assign stat_drop = stat_fill_no_way;

  /* verilator lint_off UNUSEDSIGNAL */
  wire stat_miss_join = mt_joined;
  wire stat_miss_alloc = mt_allocated;
  wire stat_fill = s3_fill;
  wire stat_fill_fault = s3_fill && !fill_ok;
  wire stat_fill_retry = s3_fill && fill_retry;
  wire stat_fill_unused = s3_fill && fill_ok && !fill_retry && fill_unused;
  wire stat_fill_unkeyed = s3_fill && fill_ok && !s3_keyed;
  wire stat_fill_stale = s3_fill && fill_ok && s3_keyed && !fill_current;
  wire stat_fill_flushed = s3_fill && fill_ok && fill_current && !fill_live;
  wire stat_fill_written = set_write || sp_wr_written;
  wire stat_fill_in_place = set_write && s3_in_place_reg;
  wire stat_fill_super_dropped = sp_wr_dropped;
  wire stat_wake = m_wake_valid;
  wire stat_lapse = mt_lapse;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
