`include "gcr_defs.vh"

module gcr_l2mt #(
    parameter NCORES   = 8,
    parameter NDOMAINS = 16,
    parameter SET_W    = 6
) (
    input wire clk,
    input wire rst,

    // miss in s3: join a matching entry, else allocate, else retry
    input  wire                     miss_valid,
    input  wire [   `GCR_CTX_W-1:0] miss_ctx,
    input  wire [`GCR_KEYGEN_W-1:0] miss_keygen,
    input  wire [        SET_W-1:0] miss_set,
    input  wire                     miss_ct,
    input  wire [   `GCR_SRC_W-1:0] miss_src,
    output wire                     miss_joined,
    output wire                     miss_allocated,
    output wire                     miss_retry,

    // the fill frees its entry in its write stage
    input wire                     free_valid,
    input wire [`GCR_MENTRY_W-1:0] free_entry,

    // walker allocator grant, queued to walking
    input wire                     grant_valid,
    input wire [`GCR_MENTRY_W-1:0] grant_entry,

    // entry contents
    output wire [              `GCR_MISS_ENTRIES-1:0] entry_queued,
    output wire [              `GCR_MISS_ENTRIES-1:0] entry_walking,
    output wire [   `GCR_MISS_ENTRIES*`GCR_CTX_W-1:0] entry_ctx,
    output wire [`GCR_MISS_ENTRIES*`GCR_KEYGEN_W-1:0] entry_keygen,
    output wire [        `GCR_MISS_ENTRIES*SET_W-1:0] entry_set,
    output wire [              `GCR_MISS_ENTRIES-1:0] entry_ct,
    output wire [     `GCR_MISS_ENTRIES*4*NCORES-1:0] entry_waiters,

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
  localparam STATE_W = 2;
  localparam AGE_W = 6;

  localparam [STATE_W-1:0] ST_FREE = 2'd0;
  localparam [STATE_W-1:0] ST_QUEUED = 2'd1;
  localparam [STATE_W-1:0] ST_WALKING = 2'd2;
  localparam [STATE_W-1:0] ST_RESERVED = 2'd3;

  // a reservation made in cycle f is exclusive in cycles f+1 to f+32 and lapses in f+32
  localparam [AGE_W-1:0] AGE_LAPSE = 6'd31;
  localparam [AGE_W-1:0] AGE_MAX = 6'd63;

  reg  [ ENTRIES*STATE_W-1:0] state_reg;
  reg  [ ENTRIES*STATE_W-1:0] state_next;
  reg  [   ENTRIES*CTX_W-1:0] ctx_reg;
  reg  [ENTRIES*KEYGEN_W-1:0] keygen_reg;
  reg  [   ENTRIES*SET_W-1:0] set_reg;
  reg  [         ENTRIES-1:0] ct_reg;
  reg  [         ENTRIES-1:0] ct_next;
  reg  [ ENTRIES*WAITERS-1:0] waiters_reg;
  reg  [ ENTRIES*WAITERS-1:0] waiters_next;
  reg  [   ENTRIES*TAG_W-1:0] owner_reg;
  reg  [   ENTRIES*TAG_W-1:0] owner_next;
  reg  [   ENTRIES*AGE_W-1:0] age_reg;
  reg  [   ENTRIES*AGE_W-1:0] age_next;
  reg  [        NDOMAINS-1:0] record_reg;
  reg  [        NDOMAINS-1:0] record_next;
  reg  [        NDOMAINS-1:0] turn_reg;
  reg                         wake_valid_reg;
  reg  [           DOM_W-1:0] wake_domain_reg;

  wire [           DOM_W-1:0] miss_domain = miss_ctx[`GCR_CTX_DOM];

  // entry state decode
  wire [         ENTRIES-1:0] free_hot;
  wire [         ENTRIES-1:0] queued_hot;
  wire [         ENTRIES-1:0] walking_hot;
  wire [         ENTRIES-1:0] reserved_hot;
  wire [         ENTRIES-1:0] match_hot;
  wire [         ENTRIES-1:0] mine_hot;
  wire [         ENTRIES-1:0] expired_hot;

  genvar e;
  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_entry
      wire [STATE_W-1:0] state = state_reg[e*STATE_W+:STATE_W];
      // the roots and modes are not part of the match
      /* verilator lint_off UNUSEDSIGNAL */
      wire [  CTX_W-1:0] ctx = ctx_reg[e*CTX_W+:CTX_W];
      /* verilator lint_on UNUSEDSIGNAL */

      assign free_hot[e] = (state == ST_FREE);
      assign queued_hot[e] = (state == ST_QUEUED);
      assign walking_hot[e] = (state == ST_WALKING);
      assign reserved_hot[e] = (state == ST_RESERVED);

      // same walk: vpn, kind, asid, vmid, domain and g-stage mxr
      assign match_hot[e] = (queued_hot[e] || walking_hot[e]) &&
          (ctx[`GCR_CTX_VPN] == miss_ctx[`GCR_CTX_VPN]) &&
          (ctx[`GCR_CTX_KIND] == miss_ctx[`GCR_CTX_KIND]) &&
          (ctx[`GCR_CTX_ASID] == miss_ctx[`GCR_CTX_ASID]) &&
          (ctx[`GCR_CTX_VMID] == miss_ctx[`GCR_CTX_VMID]) &&
          (ctx[`GCR_CTX_DOM] == miss_ctx[`GCR_CTX_DOM]) &&
          (ctx[`GCR_CTX_GMXR] == miss_ctx[`GCR_CTX_GMXR]);

      assign mine_hot[e] = reserved_hot[e] && (owner_reg[e*TAG_W+:TAG_W] == miss_domain[TAG_W-1:0]);
      assign expired_hot[e] = reserved_hot[e] && (age_reg[e*AGE_W+:AGE_W] >= AGE_LAPSE);
    end
  endgenerate

  // join, allocate or retry
  wire [ENTRIES-1:0] mine_first = mine_hot & (~mine_hot + 1'b1);
  wire [ENTRIES-1:0] free_first = free_hot & (~free_hot + 1'b1);
  wire [ENTRIES-1:0] alloc_hot = (|mine_hot) ? mine_first : free_first;
  wire               matched = |match_hot;
  wire               can_alloc = (|mine_hot) || (|free_hot);

  assign miss_joined = miss_valid && matched;
  assign miss_allocated = miss_valid && !matched && can_alloc;
  assign miss_retry = miss_valid && !matched && !can_alloc;

  // oldest expired reservation lapses, one free event a cycle
  reg [ENTRIES-1:0] lapse_hot;
  integer i;
  integer j;

  always @* begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      lapse_hot[i] = expired_hot[i];
      for (j = 0; j < ENTRIES; j = j + 1) begin
        if (j != i && expired_hot[j]) begin
          if (j < i) begin
            lapse_hot[i] = lapse_hot[i] && (age_reg[i*AGE_W+:AGE_W] > age_reg[j*AGE_W+:AGE_W]);
          end else begin
            lapse_hot[i] = lapse_hot[i] && (age_reg[i*AGE_W+:AGE_W] >= age_reg[j*AGE_W+:AGE_W]);
          end
        end
      end
    end
  end

  // An allocation by the owner wins over the lapse of the same entry, and a
  // fill's free holds the lapse back a cycle, because only one wake-up can go out.
  wire lapse_fire = (|lapse_hot) && !free_valid && !(miss_allocated && (|(alloc_hot & lapse_hot)));

  reg [ENTRIES-1:0] free_entry_hot;
  reg [ENTRIES-1:0] grant_hot;
  integer k;

  always @* begin
    for (k = 0; k < ENTRIES; k = k + 1) begin
      free_entry_hot[k] = free_valid && (free_entry == k[ENTRY_W-1:0]);
      grant_hot[k] = grant_valid && (grant_entry == k[ENTRY_W-1:0]);
    end
  end

  wire [ENTRIES-1:0] event_hot = free_valid ? free_entry_hot : (lapse_fire ? lapse_hot : {ENTRIES{1'b0}});
  wire event_valid = free_valid || lapse_fire;

  // recorded domains, including a retry in this cycle
  reg [NDOMAINS-1:0] retry_hot;
  integer d;

  always @* begin
    for (d = 0; d < NDOMAINS; d = d + 1) begin
      retry_hot[d] = miss_retry && (miss_domain == d[DOM_W-1:0]);
    end
  end

  wire [NDOMAINS-1:0] record_now = record_reg | retry_hot;
  wire [NDOMAINS-1:0] turn_grant;
  wire [NDOMAINS-1:0] turn_above;

  gcr_rr #(
      .N(NDOMAINS)
  ) u_turn (
      .req        (record_now),
      .mask       (turn_reg),
      .grant      (turn_grant),
      .grant_above(turn_above)
  );

  wire                reserve = event_valid && (|record_now);
  reg     [DOM_W-1:0] turn_domain;
  integer             t;

  always @* begin
    turn_domain = {DOM_W{1'b0}};
    for (t = 0; t < NDOMAINS; t = t + 1) begin
      turn_domain = turn_domain | ({DOM_W{turn_grant[t]}} & t[DOM_W-1:0]);
    end
  end

  // source bit of the miss
  reg [WAITERS-1:0] src_hot;
  integer s;

  always @* begin
    for (s = 0; s < WAITERS; s = s + 1) begin
      src_hot[s] = (miss_src == s[`GCR_SRC_W-1:0]);
    end
  end

  // entry updates
  integer n;

  always @* begin
    state_next   = state_reg;
    ct_next      = ct_reg;
    waiters_next = waiters_reg;
    owner_next   = owner_reg;
    age_next     = age_reg;
    record_next  = record_now & ~(reserve ? turn_grant : {NDOMAINS{1'b0}});

    for (n = 0; n < ENTRIES; n = n + 1) begin
      if (reserved_hot[n] && (age_reg[n*AGE_W+:AGE_W] != AGE_MAX)) begin
        age_next[n*AGE_W+:AGE_W] = age_reg[n*AGE_W+:AGE_W] + 1'b1;
      end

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
          age_next[n*AGE_W+:AGE_W] = {AGE_W{1'b0}};
        end else begin
          state_next[n*STATE_W+:STATE_W] = ST_FREE;
        end
      end

      if (miss_allocated && alloc_hot[n]) begin
        state_next[n*STATE_W+:STATE_W] = ST_QUEUED;
        ct_next[n] = miss_ct;
        waiters_next[n*WAITERS+:WAITERS] = src_hot;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg       <= {ENTRIES * STATE_W{1'b0}};
      ct_reg          <= {ENTRIES{1'b0}};
      waiters_reg     <= {ENTRIES * WAITERS{1'b0}};
      owner_reg       <= {ENTRIES * TAG_W{1'b0}};
      age_reg         <= {ENTRIES * AGE_W{1'b0}};
      record_reg      <= {NDOMAINS{1'b0}};
      turn_reg        <= {NDOMAINS{1'b1}};
      wake_valid_reg  <= 1'b0;
      wake_domain_reg <= {DOM_W{1'b0}};
    end else begin
      state_reg      <= state_next;
      ct_reg         <= ct_next;
      waiters_reg    <= waiters_next;
      owner_reg      <= owner_next;
      age_reg        <= age_next;
      record_reg     <= record_next;
      wake_valid_reg <= reserve;
      if (reserve) begin
        turn_reg        <= turn_above;
        wake_domain_reg <= turn_domain;
      end
    end
  end

  // walk context of a new entry
  integer m;

  always @(posedge clk) begin
    for (m = 0; m < ENTRIES; m = m + 1) begin
      if (miss_allocated && alloc_hot[m]) begin
        ctx_reg[m*CTX_W+:CTX_W]          <= miss_ctx;
        keygen_reg[m*KEYGEN_W+:KEYGEN_W] <= miss_keygen;
        set_reg[m*SET_W+:SET_W]          <= miss_set;
      end
    end
  end

  assign entry_queued  = queued_hot;
  assign entry_walking = walking_hot;
  assign entry_ctx     = ctx_reg;
  assign entry_keygen  = keygen_reg;
  assign entry_set     = set_reg;
  assign entry_ct      = ct_reg;
  assign entry_waiters = waiters_reg;
  assign wake_valid    = wake_valid_reg;
  assign wake_domain   = wake_domain_reg;
  assign lapse_valid   = lapse_fire;

endmodule
