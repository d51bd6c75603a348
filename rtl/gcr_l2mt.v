`include "gcr_defs.vh"

module gcr_l2mt #(
    parameter NCORES   = 8,
    parameter NDOMAINS = 16,
    parameter SET_W    = 6
) (
    input wire clk,
    input wire rst,

    // every lookup in s3, and its miss: join a matching entry, else allocate, else retry
    input  wire                     lookup_valid,
    input  wire                     miss_valid,
    input  wire [   `GCR_CTX_W-1:0] miss_ctx,
    input  wire [`GCR_KEYGEN_W-1:0] miss_keygen,
    input  wire [        SET_W-1:0] miss_set,
    input  wire                     miss_ct,
    input  wire [   `GCR_SRC_W-1:0] miss_src,
    input  wire [  `GCR_PACC_W-1:0] miss_pacc,
    // the fence of this cycle matches the miss, which then joins nothing and starts a
    // detached entry
    input  wire                     miss_fenced,
    output wire                     miss_joined,
    output wire                     miss_allocated,
    output wire                     miss_retry,

    // the fill frees its entry in its write stage
    input wire                     free_valid,
    input wire [`GCR_MENTRY_W-1:0] free_entry,

    // walker allocator grant, queued to walking
    input wire                     grant_valid,
    input wire [`GCR_MENTRY_W-1:0] grant_entry,

    // fence broadcast, detaching the entries of the contexts it matches; the address is not
    // part of the match
    input wire                    fence_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`GCR_FENCE_W-1:0] fence,
    /* verilator lint_on UNUSEDSIGNAL */

    // entry contents
    output wire [              `GCR_MISS_ENTRIES-1:0] entry_queued,
    output wire [              `GCR_MISS_ENTRIES-1:0] entry_walking,
    output wire [   `GCR_MISS_ENTRIES*`GCR_CTX_W-1:0] entry_ctx,
    output wire [`GCR_MISS_ENTRIES*`GCR_KEYGEN_W-1:0] entry_keygen,
    output wire [        `GCR_MISS_ENTRIES*SET_W-1:0] entry_set,
    output wire [              `GCR_MISS_ENTRIES-1:0] entry_ct,
    output wire [  `GCR_MISS_ENTRIES*`GCR_PACC_W-1:0] entry_pacc,
    output wire [     `GCR_MISS_ENTRIES*4*NCORES-1:0] entry_waiters,
    output wire [              `GCR_MISS_ENTRIES-1:0] entry_detached,

    // wake-up of the domain that got a reserved entry
    output wire                  wake_valid,
    output wire [`GCR_DOM_W-1:0] wake_domain,
    output wire                  lapse_valid
);

  localparam ENTRIES = `GCR_MISS_ENTRIES;
  localparam ENTRY_W = `GCR_MENTRY_W;
  localparam CTX_W = `GCR_CTX_W;
  localparam DOM_W = `GCR_DOM_W;
  localparam TAG_W = `GCR_DOMTAG_W(NDOMAINS);
  localparam KEYGEN_W = `GCR_KEYGEN_W;
  localparam WAITERS = 4 * NCORES;
  localparam SRC_W = `GCR_SRC_W;
  localparam PACC_W = `GCR_PACC_W;
  localparam STATE_W = 2;

  localparam [STATE_W-1:0] ST_FREE = 2'd0;
  localparam [STATE_W-1:0] ST_QUEUED = 2'd1;
  localparam [STATE_W-1:0] ST_WALKING = 2'd2;
  localparam [STATE_W-1:0] ST_RESERVED = 2'd3;

  reg  [ ENTRIES*STATE_W-1:0] state_reg;
  reg  [ ENTRIES*STATE_W-1:0] state_next;
  reg  [   ENTRIES*CTX_W-1:0] ctx_reg;
  reg  [ENTRIES*KEYGEN_W-1:0] keygen_reg;
  reg  [   ENTRIES*SET_W-1:0] set_reg;
  reg  [  ENTRIES*PACC_W-1:0] pacc_reg;
  reg  [         ENTRIES-1:0] detached_reg;
  reg  [         ENTRIES-1:0] detached_next;
  reg  [         ENTRIES-1:0] ct_reg;
  reg  [         ENTRIES-1:0] ct_next;
  reg  [ ENTRIES*WAITERS-1:0] waiters_reg;
  reg  [ ENTRIES*WAITERS-1:0] waiters_next;
  reg  [   ENTRIES*TAG_W-1:0] owner_reg;
  reg  [   ENTRIES*TAG_W-1:0] owner_next;
  reg  [   ENTRIES*SRC_W-1:0] holder_reg;
  reg  [   ENTRIES*SRC_W-1:0] holder_next;
  reg  [         ENTRIES-1:0] pass_reg;
  reg  [         ENTRIES-1:0] pass_next;
  reg  [         WAITERS-1:0] waiting_reg;
  reg  [         WAITERS-1:0] waiting_next;
  reg  [   WAITERS*TAG_W-1:0] waiting_domain_reg;
  reg  [   WAITERS*TAG_W-1:0] waiting_domain_next;
  reg  [  NDOMAINS*SRC_W-1:0] last_src_reg;
  reg  [        NDOMAINS-1:0] turn_reg;
  reg                         wake_valid_reg;
  reg  [           DOM_W-1:0] wake_domain_reg;
  reg                         answered_reg;
  reg  [           SRC_W-1:0] answered_src_reg;

  // domains in range fit the stored tag
  /* verilator lint_off UNUSEDSIGNAL */
  wire [           DOM_W-1:0] miss_domain = miss_ctx[`GCR_CTX_DOM];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [           TAG_W-1:0] miss_tag = miss_domain[TAG_W-1:0];
  wire                        miss_private = miss_pacc[`GCR_PACC_PRIVATE];
  wire                        miss_detached = miss_pacc[`GCR_PACC_DETACH];

  // entry state decode
  wire [         ENTRIES-1:0] free_hot;
  wire [         ENTRIES-1:0] queued_hot;
  wire [         ENTRIES-1:0] walking_hot;
  wire [         ENTRIES-1:0] reserved_hot;
  wire [         ENTRIES-1:0] match_hot;
  wire [         ENTRIES-1:0] mine_hot;
  wire [         ENTRIES-1:0] own_hot;
  wire [         ENTRIES-1:0] passing_hot;
  wire [         ENTRIES-1:0] private_hot;
  wire [         ENTRIES-1:0] fenced_hot;

  genvar e;
  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_entry
      wire [STATE_W-1:0] state = state_reg[e*STATE_W+:STATE_W];
      wire [  CTX_W-1:0] ctx = ctx_reg[e*CTX_W+:CTX_W];
      // only the private flag takes part in the match
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ PACC_W-1:0] pacc = pacc_reg[e*PACC_W+:PACC_W];
      wire [  DOM_W-1:0] domain = ctx[`GCR_CTX_DOM];
      /* verilator lint_on UNUSEDSIGNAL */
      wire               fence_match;

      assign free_hot[e] = (state == ST_FREE);
      assign queued_hot[e] = (state == ST_QUEUED);
      assign walking_hot[e] = (state == ST_WALKING);
      assign reserved_hot[e] = (state == ST_RESERVED);
      assign private_hot[e] = pacc[`GCR_PACC_PRIVATE];

      // same walk: the whole context, modes and roots included; private and detached
      // walks are shared with no other miss
      assign match_hot[e] = (queued_hot[e] || walking_hot[e]) && !private_hot[e] &&
          !detached_reg[e] && (ctx == miss_ctx);

      // a fence detaches the live entries of every context it matches, whatever the address
      gcr_walk_fctx #(
          .TAG_W(TAG_W)
      ) u_fence (
          .fence_type       (fence[`GCR_FENCE_TYPE]),
          .fence_asid_valid (fence[`GCR_FENCE_ASV]),
          .fence_asid       (fence[`GCR_FENCE_ASID]),
          .fence_vmid_valid (fence[`GCR_FENCE_VMV]),
          .fence_vmid       (fence[`GCR_FENCE_VMID]),
          .fence_domain     (fence[`GCR_FENCE_DOM]),
          .fence_domain_only(fence[`GCR_FENCE_DONLY]),
          .kind             (ctx[`GCR_CTX_KIND]),
          .asid             (ctx[`GCR_CTX_ASID]),
          .vmid             (ctx[`GCR_CTX_VMID]),
          .domain           (domain[TAG_W-1:0]),
          .is_global        (1'b0),
          .match            (fence_match)
      );

      assign fenced_hot[e] = fence_valid && fence_match && (queued_hot[e] || walking_hot[e]);

      assign mine_hot[e] = reserved_hot[e] && (owner_reg[e*TAG_W+:TAG_W] == miss_tag);

      // only the source the entry is reserved for takes it
      assign own_hot[e] = mine_hot[e] && (holder_reg[e*SRC_W+:SRC_W] == miss_src);

      // the holder was answered without the entry, one cycle ago or earlier
      assign passing_hot[e] = reserved_hot[e] &&
          (pass_reg[e] || (answered_reg && (holder_reg[e*SRC_W+:SRC_W] == answered_src_reg)));
    end
  endgenerate

  // join, allocate or retry
  wire [ENTRIES-1:0] own_first = own_hot & (~own_hot + 1'b1);
  wire [ENTRIES-1:0] free_first = free_hot & (~free_hot + 1'b1);
  wire [ENTRIES-1:0] alloc_hot = (|own_hot) ? own_first : free_first;
  wire               matched = (|match_hot) && !miss_private && !miss_detached && !miss_fenced;
  wire               can_alloc;

  assign miss_joined = miss_valid && matched;
  assign miss_allocated = miss_valid && !matched && can_alloc;
  assign miss_retry = miss_valid && !matched && !can_alloc;

  // A reservation whose holder was answered by a hit or a join passes on. A fill's free
  // holds the pass back a cycle, because only one wake-up can go out.
  wire [ENTRIES-1:0] pass_first = passing_hot & (~passing_hot + 1'b1);
  wire lapse_fire = (|passing_hot) && !free_valid && !(miss_allocated && (|(alloc_hot & pass_first)));

  reg [ENTRIES-1:0] free_entry_hot;
  reg [ENTRIES-1:0] grant_hot;
  integer k;

  always @* begin
    for (k = 0; k < ENTRIES; k = k + 1) begin
      free_entry_hot[k] = free_valid && (free_entry == k[ENTRY_W-1:0]);
      grant_hot[k] = grant_valid && (grant_entry == k[ENTRY_W-1:0]);
    end
  end

  // A free entry found while sources are recorded is reserved as if it had just freed. It
  // exists when a fill's free met a retry in one cycle, because the choice reads only the
  // registered record to keep the s3 miss out of the reservation path.
  wire spare_fire;
  wire [ENTRIES-1:0] event_hot = free_valid ? free_entry_hot :
      (lapse_fire ? pass_first : (spare_fire ? free_first : {ENTRIES{1'b0}}));
  wire event_valid = free_valid || lapse_fire || spare_fire;

  // source bit of the lookup
  reg [WAITERS-1:0] src_hot;
  integer s;

  always @* begin
    for (s = 0; s < WAITERS; s = s + 1) begin
      src_hot[s] = (miss_src == s[SRC_W-1:0]);
    end
  end

  // recorded sources and domains; a retry in this cycle counts from the next
  wire    [      WAITERS-1:0] retry_src = miss_retry ? src_hot : {WAITERS{1'b0}};
  wire    [      WAITERS-1:0] waiting_now = waiting_reg | retry_src;
  wire                        answered = lookup_valid && !miss_retry;
  wire                        taken = miss_allocated && (|own_hot);
  reg     [     NDOMAINS-1:0] record_any;
  reg     [WAITERS*TAG_W-1:0] waiting_domain_now;
  integer                     d;
  integer                     r;

  always @* begin
    for (r = 0; r < WAITERS; r = r + 1) begin
      waiting_domain_now[r*TAG_W+:TAG_W] = retry_src[r] ? miss_tag
                                                        : waiting_domain_reg[r*TAG_W+:TAG_W];
    end
  end

  // recorded sources of each domain, and those after the last one it was given
  reg [NDOMAINS*WAITERS-1:0] domain_req;
  reg [NDOMAINS*WAITERS-1:0] domain_mask;

  always @* begin
    for (d = 0; d < NDOMAINS; d = d + 1) begin
      for (r = 0; r < WAITERS; r = r + 1) begin
        domain_req[d*WAITERS+r] = waiting_reg[r] &&
            (waiting_domain_reg[r*TAG_W+:TAG_W] == d[TAG_W-1:0]);
        domain_mask[d*WAITERS+r] = (r[SRC_W-1:0] > last_src_reg[d*SRC_W+:SRC_W]);
      end
      record_any[d] = |domain_req[d*WAITERS+:WAITERS];
    end
  end

  // a new miss takes a free entry only while no source is recorded
  wire recorded = |waiting_reg;
  assign can_alloc  = (|own_hot) || ((|free_hot) && !recorded);
  assign spare_fire = (|free_hot) && recorded && !free_valid && !lapse_fire;

  // round robin over domains
  wire [NDOMAINS-1:0] turn_grant;
  wire [NDOMAINS-1:0] turn_above;

  gcr_rr #(
      .N(NDOMAINS)
  ) u_turn (
      .req        (record_any),
      .mask       (turn_reg),
      .grant      (turn_grant),
      .grant_above(turn_above)
  );

  wire                reserve = event_valid && recorded;
  reg     [DOM_W-1:0] turn_domain;
  integer             t;

  always @* begin
    turn_domain = {DOM_W{1'b0}};
    for (t = 0; t < NDOMAINS; t = t + 1) begin
      turn_domain = turn_domain | ({DOM_W{turn_grant[t]}} & t[DOM_W-1:0]);
    end
  end

  // The round robin over the sources runs for every domain beside the one over domains, and
  // the domain's grant picks its result. Run in series, the two missed the clock. Each
  // domain also encodes its own grant, so that the domain's grant only selects a source
  // number and the last source of a domain is written from its own encoder.
  wire [NDOMAINS*WAITERS-1:0] domain_grant;
  wire [  NDOMAINS*SRC_W-1:0] domain_src;

  genvar g;
  generate
    for (g = 0; g < NDOMAINS; g = g + 1) begin : g_domain
      /* verilator lint_off UNUSEDSIGNAL */
      wire [WAITERS-1:0] holder_above;
      /* verilator lint_on UNUSEDSIGNAL */
      reg  [  SRC_W-1:0] src;
      integer            w;

      gcr_rr #(
          .N(WAITERS)
      ) u_holder (
          .req        (domain_req[g*WAITERS+:WAITERS]),
          .mask       (domain_mask[g*WAITERS+:WAITERS]),
          .grant      (domain_grant[g*WAITERS+:WAITERS]),
          .grant_above(holder_above)
      );

      always @* begin
        src = {SRC_W{1'b0}};
        for (w = 0; w < WAITERS; w = w + 1) begin
          src = src | ({SRC_W{domain_grant[g*WAITERS+w]}} & w[SRC_W-1:0]);
        end
      end

      assign domain_src[g*SRC_W+:SRC_W] = src;
    end
  endgenerate

  reg [WAITERS-1:0] holder_grant;
  reg [  SRC_W-1:0] holder_src;

  always @* begin
    holder_grant = {WAITERS{1'b0}};
    holder_src   = {SRC_W{1'b0}};
    for (t = 0; t < NDOMAINS; t = t + 1) begin
      holder_grant = holder_grant | ({WAITERS{turn_grant[t]}} & domain_grant[t*WAITERS+:WAITERS]);
      holder_src   = holder_src | ({SRC_W{turn_grant[t]}} & domain_src[t*SRC_W+:SRC_W]);
    end
  end

  // a source leaves the record when it is given an entry or answered
  always @* begin
    waiting_next = waiting_now & ~(reserve ? holder_grant : {WAITERS{1'b0}}) &
        ~(answered ? src_hot : {WAITERS{1'b0}});
    waiting_domain_next = waiting_domain_now;
  end

  // entry updates
  integer n;
  integer u;

  always @* begin
    state_next    = state_reg;
    ct_next       = ct_reg;
    waiters_next  = waiters_reg;
    owner_next    = owner_reg;
    holder_next   = holder_reg;
    pass_next     = passing_hot & ~event_hot;
    detached_next = detached_reg | fenced_hot;

    for (n = 0; n < ENTRIES; n = n + 1) begin
      if (grant_hot[n] && queued_hot[n]) begin
        state_next[n*STATE_W+:STATE_W] = ST_WALKING;
      end

      if (miss_joined && match_hot[n]) begin
        waiters_next[n*WAITERS+:WAITERS] = waiters_reg[n*WAITERS+:WAITERS] | src_hot;
        if (queued_hot[n]) begin
          ct_next[n] = ct_reg[n] | miss_ct;
        end
      end

      if (event_hot[n]) begin
        if (reserve) begin
          state_next[n*STATE_W+:STATE_W] = ST_RESERVED;
          owner_next[n*TAG_W+:TAG_W] = turn_domain[TAG_W-1:0];
          holder_next[n*SRC_W+:SRC_W] = holder_src;
        end else begin
          state_next[n*STATE_W+:STATE_W] = ST_FREE;
        end
      end

      if (miss_allocated && alloc_hot[n]) begin
        state_next[n*STATE_W+:STATE_W] = ST_QUEUED;
        ct_next[n] = miss_ct;
        waiters_next[n*WAITERS+:WAITERS] = src_hot;
        detached_next[n] = miss_detached || miss_fenced;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg       <= {ENTRIES * STATE_W{1'b0}};
      ct_reg          <= {ENTRIES{1'b0}};
      waiters_reg     <= {ENTRIES * WAITERS{1'b0}};
      detached_reg    <= {ENTRIES{1'b0}};
      owner_reg       <= {ENTRIES * TAG_W{1'b0}};
      turn_reg        <= {NDOMAINS{1'b1}};
      wake_valid_reg  <= 1'b0;
      wake_domain_reg <= {DOM_W{1'b0}};
    end else begin
      state_reg      <= state_next;
      ct_reg         <= ct_next;
      waiters_reg    <= waiters_next;
      detached_reg   <= detached_next;
      owner_reg      <= owner_next;
      wake_valid_reg <= reserve;
      if (reserve) begin
        turn_reg        <= turn_above;
        wake_domain_reg <= turn_domain;
      end
    end
  end

  // holders and recorded sources
  always @(posedge clk) begin
    if (rst) begin
      holder_reg         <= {ENTRIES * SRC_W{1'b0}};
      pass_reg           <= {ENTRIES{1'b0}};
      waiting_reg        <= {WAITERS{1'b0}};
      waiting_domain_reg <= {WAITERS * TAG_W{1'b0}};
      last_src_reg       <= {NDOMAINS * SRC_W{1'b1}};
      answered_reg       <= 1'b0;
      answered_src_reg   <= {SRC_W{1'b0}};
    end else begin
      holder_reg         <= holder_next;
      pass_reg           <= pass_next;
      waiting_reg        <= waiting_next;
      waiting_domain_reg <= waiting_domain_next;
      answered_reg       <= answered && !taken;
      answered_src_reg   <= miss_src;
      if (reserve) begin
        for (u = 0; u < NDOMAINS; u = u + 1) begin
          if (turn_grant[u]) begin
            last_src_reg[u*SRC_W+:SRC_W] <= domain_src[u*SRC_W+:SRC_W];
          end
        end
      end
    end
  end

  // walk context of a new entry
  // A detached entry asks for a detached walk, also after its grant: the allocator reads
  // the flag as it presents the request, so a walker that takes it after the fence inserts
  // nothing into the walk caches. The fill of a detached entry is held back here either way.
  reg [PACC_W-1:0] new_pacc;
  integer m;

  always @* begin
    new_pacc = miss_pacc;
    new_pacc[`GCR_PACC_DETACH] = miss_detached || miss_fenced;
  end

  always @(posedge clk) begin
    for (m = 0; m < ENTRIES; m = m + 1) begin
      if (miss_allocated && alloc_hot[m]) begin
        ctx_reg[m*CTX_W+:CTX_W]          <= miss_ctx;
        keygen_reg[m*KEYGEN_W+:KEYGEN_W] <= miss_keygen;
        set_reg[m*SET_W+:SET_W]          <= miss_set;
        pacc_reg[m*PACC_W+:PACC_W]       <= new_pacc;
      end else if (fenced_hot[m] && (queued_hot[m] || walking_hot[m])) begin
        pacc_reg[m*PACC_W+`GCR_PACC_DETACH] <= 1'b1;
      end
    end
  end

  assign entry_queued   = queued_hot;
  assign entry_walking  = walking_hot;
  assign entry_ctx      = ctx_reg;
  assign entry_keygen   = keygen_reg;
  assign entry_set      = set_reg;
  assign entry_ct       = ct_reg;
  assign entry_pacc     = pacc_reg;
  assign entry_waiters  = waiters_reg;
  assign entry_detached = detached_reg;
  assign wake_valid     = wake_valid_reg;
  assign wake_domain    = wake_domain_reg;
  assign lapse_valid    = lapse_fire;

endmodule
