`include "gcr_defs.vh"

module gcr_pwc #(
    parameter NWALKERS = 6,
    parameter NDOMAINS = 16,
    parameter ENTRIES  = 64
) (
    input wire clk,
    input wire rst,

    // requester context, shared by lookups and inserts
    input wire [NWALKERS*`GCR_KIND_W-1:0] s_kind,
    // top level of the walk's mode at this stage
    input wire [NWALKERS*`GCR_LEVEL_W-1:0] s_top,
    input wire [NWALKERS*`GCR_ASID_W-1:0] s_asid,
    input wire [NWALKERS*`GCR_VMID_W-1:0] s_vmid,
    // tags are below NDOMAINS, so only the low TAG_W bits of each domain are read
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [ NWALKERS*`GCR_DOM_W-1:0] s_domain,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [            NWALKERS-1:0] s_gmxr,

    // lookups, answered two cycles after the grant
    input  wire [               NWALKERS-1:0] s_lookup_valid,
    output wire [               NWALKERS-1:0] s_lookup_ready,
    input  wire [NWALKERS*(`GCR_VPN_W-9)-1:0] s_lookup_prefix,
    output wire [               NWALKERS-1:0] s_lookup_rsp_valid,
    output wire                               s_lookup_hit,
    output wire [            `GCR_LEVEL_W-1:0] s_lookup_level,
    output wire                               s_lookup_global,
    output wire                               s_lookup_gmxr,
    output wire [             `GCR_PPN_W-1:0] s_lookup_ppn,

    // inserts
    input  wire [               NWALKERS-1:0] s_insert_valid,
    output wire [               NWALKERS-1:0] s_insert_ready,
    input  wire [NWALKERS*(`GCR_VPN_W-9)-1:0] s_insert_prefix,
    input  wire [   NWALKERS*`GCR_LEVEL_W-1:0] s_insert_level,
    input  wire [               NWALKERS-1:0] s_insert_global,
    input  wire [               NWALKERS-1:0] s_insert_gmxr,
    input  wire [    NWALKERS*`GCR_PPN_W-1:0] s_insert_ppn,

    // flushes
    input wire                    flush_fence_valid,
    // the fence address is not compared, which over-invalidates
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`GCR_FENCE_W-1:0] flush_fence,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                    flush_domain_valid,
    input wire [    NDOMAINS-1:0] flush_domains
);

  localparam PREFIX_W = `GCR_VPN_W - 9;
  localparam IDX_W = $clog2(ENTRIES);
  localparam COUNT_W = $clog2(ENTRIES + 1);
  localparam QUOTA_SHARE = ENTRIES / NDOMAINS;
  localparam QUOTA = (QUOTA_SHARE < 1) ? 1 : QUOTA_SHARE;
  localparam [COUNT_W-1:0] QUOTA_COUNT = QUOTA[COUNT_W-1:0];
  localparam TAG_W = `GCR_DOMTAG_W(NDOMAINS);
  localparam TAG_SLOTS = 1 << TAG_W;
  localparam INDEX_W = 9;
  localparam [`GCR_LEVEL_W-1:0] LEVEL_1 = 3'd1;
  localparam [`GCR_LEVEL_W-1:0] LEVEL_2 = 3'd2;
  localparam [`GCR_LEVEL_W-1:0] LEVEL_3 = 3'd3;
  localparam [`GCR_LEVEL_W-1:0] LEVEL_4 = 3'd4;

  // every bit above the lowest set bit, through a log-depth prefix or
  function [ENTRIES-1:0] above_lowest;
    input [ENTRIES-1:0] bits;
    integer shift;
    begin
      above_lowest = bits << 1;
      for (shift = 1; shift < ENTRIES; shift = shift * 2) begin
        above_lowest = above_lowest | (above_lowest << shift);
      end
    end
  endfunction

  // An entry of level L holds the pointer read at level L and is matched on the page
  // number above the index of level L-1.
  function automatic prefix_match;
    input [PREFIX_W-1:0] stored;
    input [PREFIX_W-1:0] key;
    input [`GCR_LEVEL_W-1:0] level;
    reg [PREFIX_W-1:0] diff;
    begin
      diff = stored ^ key;
      prefix_match = ~|diff[PREFIX_W-1:3*INDEX_W] &&
          (level == LEVEL_4 || ~|diff[3*INDEX_W-1:2*INDEX_W]) &&
          (level == LEVEL_4 || level == LEVEL_3 || ~|diff[2*INDEX_W-1:INDEX_W]) &&
          (level != LEVEL_1 || ~|diff[INDEX_W-1:0]);
    end
  endfunction

  // entries
  reg  [            ENTRIES-1:0] valid_reg;
  reg  [ENTRIES*`GCR_LEVEL_W-1:0] level_reg;
  reg  [ENTRIES*`GCR_LEVEL_W-1:0] top_reg;
  reg  [ENTRIES*`GCR_KIND_W-1:0] kind_reg;
  reg  [ENTRIES*`GCR_ASID_W-1:0] asid_reg;
  reg  [ENTRIES*`GCR_VMID_W-1:0] vmid_reg;
  reg  [      ENTRIES*TAG_W-1:0] domain_reg;
  reg  [            ENTRIES-1:0] global_reg;
  reg  [            ENTRIES-1:0] gmxr_reg;
  reg  [   ENTRIES*PREFIX_W-1:0] prefix_reg;
  reg  [ ENTRIES*`GCR_PPN_W-1:0] ppn_reg;

  // flushed domains, widened to every tag value
  wire [          TAG_SLOTS-1:0] flush_slots;

  genvar d;
  generate
    for (d = 0; d < TAG_SLOTS; d = d + 1) begin : g_slot
      if (d < NDOMAINS) begin : g_used
        assign flush_slots[d] = flush_domain_valid && flush_domains[d];
      end else begin : g_unused
        assign flush_slots[d] = 1'b0;
      end
    end
  endgenerate

  // lookup grant
  wire [NWALKERS-1:0] look_grant;

  gcr_walk_rr #(
      .N(NWALKERS)
  ) u_look_rr (
      .clk   (clk),
      .rst   (rst),
      .req   (s_lookup_valid),
      .enable(1'b1),
      .grant (look_grant)
  );

  // insert grant
  wire [NWALKERS-1:0] ins_grant;

  gcr_walk_rr #(
      .N(NWALKERS)
  ) u_ins_rr (
      .clk   (clk),
      .rst   (rst),
      .req   (s_insert_valid),
      .enable(1'b1),
      .grant (ins_grant)
  );

  // granted requests
  reg     [`GCR_KIND_W-1:0] look_kind;
  reg     [`GCR_LEVEL_W-1:0] look_top;
  reg     [`GCR_ASID_W-1:0] look_asid;
  reg     [`GCR_VMID_W-1:0] look_vmid;
  reg     [      TAG_W-1:0] look_domain;
  reg     [   PREFIX_W-1:0] look_prefix;
  reg                       look_gmxr;
  reg     [`GCR_KIND_W-1:0] ins_kind;
  reg     [`GCR_LEVEL_W-1:0] ins_top;
  reg     [`GCR_ASID_W-1:0] ins_asid;
  reg     [`GCR_VMID_W-1:0] ins_vmid;
  reg     [      TAG_W-1:0] ins_domain;
  reg     [   PREFIX_W-1:0] ins_prefix;
  reg     [`GCR_LEVEL_W-1:0] ins_level;
  reg                       ins_global;
  reg                       ins_gmxr;
  reg     [ `GCR_PPN_W-1:0] ins_ppn;
  integer                   r;

  always @* begin
    look_kind   = {`GCR_KIND_W{1'b0}};
    look_top    = {`GCR_LEVEL_W{1'b0}};
    look_asid   = {`GCR_ASID_W{1'b0}};
    look_vmid   = {`GCR_VMID_W{1'b0}};
    look_domain = {TAG_W{1'b0}};
    look_prefix = {PREFIX_W{1'b0}};
    look_gmxr   = 1'b0;
    ins_kind    = {`GCR_KIND_W{1'b0}};
    ins_top     = {`GCR_LEVEL_W{1'b0}};
    ins_asid    = {`GCR_ASID_W{1'b0}};
    ins_vmid    = {`GCR_VMID_W{1'b0}};
    ins_domain  = {TAG_W{1'b0}};
    ins_prefix  = {PREFIX_W{1'b0}};
    ins_level   = {`GCR_LEVEL_W{1'b0}};
    ins_global  = 1'b0;
    ins_gmxr    = 1'b0;
    ins_ppn     = {`GCR_PPN_W{1'b0}};
    for (r = 0; r < NWALKERS; r = r + 1) begin
      look_kind = look_kind | ({`GCR_KIND_W{look_grant[r]}} & s_kind[r*`GCR_KIND_W+:`GCR_KIND_W]);
      look_top = look_top | ({`GCR_LEVEL_W{look_grant[r]}} & s_top[r*`GCR_LEVEL_W+:`GCR_LEVEL_W]);
      look_asid = look_asid | ({`GCR_ASID_W{look_grant[r]}} & s_asid[r*`GCR_ASID_W+:`GCR_ASID_W]);
      look_vmid = look_vmid | ({`GCR_VMID_W{look_grant[r]}} & s_vmid[r*`GCR_VMID_W+:`GCR_VMID_W]);
      look_domain = look_domain | ({TAG_W{look_grant[r]}} & s_domain[r*`GCR_DOM_W+:TAG_W]);
      look_prefix = look_prefix | ({PREFIX_W{look_grant[r]}} & s_lookup_prefix[r*PREFIX_W+:PREFIX_W]);
      look_gmxr = look_gmxr | (look_grant[r] & s_gmxr[r]);
      ins_kind = ins_kind | ({`GCR_KIND_W{ins_grant[r]}} & s_kind[r*`GCR_KIND_W+:`GCR_KIND_W]);
      ins_top = ins_top | ({`GCR_LEVEL_W{ins_grant[r]}} & s_top[r*`GCR_LEVEL_W+:`GCR_LEVEL_W]);
      ins_asid = ins_asid | ({`GCR_ASID_W{ins_grant[r]}} & s_asid[r*`GCR_ASID_W+:`GCR_ASID_W]);
      ins_vmid = ins_vmid | ({`GCR_VMID_W{ins_grant[r]}} & s_vmid[r*`GCR_VMID_W+:`GCR_VMID_W]);
      ins_domain = ins_domain | ({TAG_W{ins_grant[r]}} & s_domain[r*`GCR_DOM_W+:TAG_W]);
      ins_prefix = ins_prefix | ({PREFIX_W{ins_grant[r]}} & s_insert_prefix[r*PREFIX_W+:PREFIX_W]);
      ins_level   = ins_level | ({`GCR_LEVEL_W{ins_grant[r]}} & s_insert_level[r*`GCR_LEVEL_W+:`GCR_LEVEL_W]);
      ins_global = ins_global | (ins_grant[r] & s_insert_global[r]);
      ins_gmxr = ins_gmxr | (ins_grant[r] & s_insert_gmxr[r]);
      ins_ppn = ins_ppn | ({`GCR_PPN_W{ins_grant[r]}} & s_insert_ppn[r*`GCR_PPN_W+:`GCR_PPN_W]);
    end
  end

  // lookup key register
  reg                   look_valid_reg;
  reg [   NWALKERS-1:0] look_walker_reg;
  reg [`GCR_KIND_W-1:0] look_kind_reg;
  reg [`GCR_LEVEL_W-1:0] look_top_reg;
  reg [`GCR_ASID_W-1:0] look_asid_reg;
  reg [`GCR_VMID_W-1:0] look_vmid_reg;
  reg [      TAG_W-1:0] look_domain_reg;
  reg [   PREFIX_W-1:0] look_prefix_reg;
  reg                   look_gmxr_reg;

  always @(posedge clk) begin
    if (rst) begin
      look_valid_reg <= 1'b0;
    end else begin
      look_valid_reg <= |look_grant;
    end
  end

  always @(posedge clk) begin
    if (|look_grant) begin
      look_walker_reg <= look_grant;
      look_kind_reg   <= look_kind;
      look_top_reg    <= look_top;
      look_asid_reg   <= look_asid;
      look_vmid_reg   <= look_vmid;
      look_domain_reg <= look_domain;
      look_prefix_reg <= look_prefix;
      look_gmxr_reg   <= look_gmxr;
    end
  end

  // insert register, dropped when a flush lands in the grant cycle
  reg                    ins_valid_reg;
  reg  [`GCR_KIND_W-1:0] ins_kind_reg;
  reg  [`GCR_LEVEL_W-1:0] ins_top_reg;
  reg  [`GCR_ASID_W-1:0] ins_asid_reg;
  reg  [`GCR_VMID_W-1:0] ins_vmid_reg;
  reg  [      TAG_W-1:0] ins_domain_reg;
  reg  [   PREFIX_W-1:0] ins_prefix_reg;
  reg  [`GCR_LEVEL_W-1:0] ins_level_reg;
  reg                    ins_global_reg;
  reg                    ins_gmxr_reg;
  reg  [ `GCR_PPN_W-1:0] ins_ppn_reg;

  wire                   ins_flushed_at_grant = flush_fence_valid || flush_slots[ins_domain];

  always @(posedge clk) begin
    if (rst) begin
      ins_valid_reg <= 1'b0;
    end else begin
      ins_valid_reg <= |ins_grant && !ins_flushed_at_grant;
    end
  end

  always @(posedge clk) begin
    if (|ins_grant) begin
      ins_kind_reg   <= ins_kind;
      ins_top_reg    <= ins_top;
      ins_asid_reg   <= ins_asid;
      ins_vmid_reg   <= ins_vmid;
      ins_domain_reg <= ins_domain;
      ins_prefix_reg <= ins_prefix;
      ins_level_reg  <= ins_level;
      ins_global_reg <= ins_global;
      ins_gmxr_reg   <= ins_gmxr;
      ins_ppn_reg    <= ins_ppn;
    end
  end

  // write stage: one-hot entry enable and the entry it writes
  reg  [    ENTRIES-1:0] wr_hot_reg;
  reg  [`GCR_KIND_W-1:0] wr_kind_reg;
  reg  [`GCR_LEVEL_W-1:0] wr_top_reg;
  reg  [`GCR_ASID_W-1:0] wr_asid_reg;
  reg  [`GCR_VMID_W-1:0] wr_vmid_reg;
  reg  [      TAG_W-1:0] wr_domain_reg;
  reg  [   PREFIX_W-1:0] wr_prefix_reg;
  reg  [`GCR_LEVEL_W-1:0] wr_level_reg;
  reg                    wr_global_reg;
  reg                    wr_gmxr_reg;
  reg  [ `GCR_PPN_W-1:0] wr_ppn_reg;
  reg                    wr_advance_reg;

  // Domain matches of the insert, taken at its grant so that its checks start
  // from flops. An entry written in the grant cycle is compared with its new
  // domain, and wr_own tells whether the write stage holds the same domain.
  wire [    ENTRIES-1:0] grant_own;
  reg  [    ENTRIES-1:0] ins_own_reg;
  reg                    wr_own;

  always @(posedge clk) begin
    if (|ins_grant) begin
      ins_own_reg <= grant_own;
      wr_own      <= (ins_domain_reg == ins_domain);
    end
  end

  // The pointer of a domain moves past the own entry that an insert replaces.
  // It is encoded in the write stage from the registered enable, which keeps
  // the encoder off the victim choice of the next insert.
  reg  [      IDX_W-1:0] wr_index;
  integer                v;

  always @* begin
    wr_index = {IDX_W{1'b0}};
    for (v = 0; v < ENTRIES; v = v + 1) begin
      wr_index = wr_index | ({IDX_W{wr_hot_reg[v]}} & v[IDX_W-1:0]);
    end
  end

  localparam LAST_ENTRY = ENTRIES - 1;
  localparam [IDX_W-1:0] LAST = LAST_ENTRY[IDX_W-1:0];
  wire [IDX_W-1:0] wr_after = (wr_index == LAST) ? {IDX_W{1'b0}} : wr_index + 1'b1;

  // per-entry compares
  wire [ENTRIES-1:0] inval;
  wire [ENTRIES-1:0] look_hit;
  wire [ENTRIES-1:0] ins_dup;
  wire [ENTRIES-1:0] own;
  wire [ENTRIES-1:0] level1;
  wire [ENTRIES-1:0] level2;
  wire [ENTRIES-1:0] level3;

  genvar e;
  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_entry
      wire [`GCR_LEVEL_W-1:0] level = level_reg[e*`GCR_LEVEL_W+:`GCR_LEVEL_W];
      wire [`GCR_LEVEL_W-1:0] top = top_reg[e*`GCR_LEVEL_W+:`GCR_LEVEL_W];
      wire [`GCR_KIND_W-1:0] kind = kind_reg[e*`GCR_KIND_W+:`GCR_KIND_W];
      wire [`GCR_ASID_W-1:0] asid = asid_reg[e*`GCR_ASID_W+:`GCR_ASID_W];
      wire [`GCR_VMID_W-1:0] vmid = vmid_reg[e*`GCR_VMID_W+:`GCR_VMID_W];
      wire [      TAG_W-1:0] domain = domain_reg[e*TAG_W+:TAG_W];
      wire [   PREFIX_W-1:0] prefix = prefix_reg[e*PREFIX_W+:PREFIX_W];
      wire                   fence_match;

      gcr_walk_fctx #(
          .TAG_W(TAG_W)
      ) u_fctx (
          .fence_type       (flush_fence[`GCR_FENCE_TYPE]),
          .fence_asid_valid (flush_fence[`GCR_FENCE_ASV]),
          .fence_asid       (flush_fence[`GCR_FENCE_ASID]),
          .fence_vmid_valid (flush_fence[`GCR_FENCE_VMV]),
          .fence_vmid       (flush_fence[`GCR_FENCE_VMID]),
          .fence_domain     (flush_fence[`GCR_FENCE_DOM]),
          .fence_domain_only(flush_fence[`GCR_FENCE_DONLY]),
          .kind             (kind),
          .asid             (asid),
          .vmid             (vmid),
          .domain           (domain),
          .is_global        (global_reg[e]),
          .match            (fence_match)
      );

      assign inval[e] = valid_reg[e] && ((flush_fence_valid && fence_match) || flush_slots[domain]);

      assign level1[e] = (level == LEVEL_1);
      assign level2[e] = (level == LEVEL_2);
      assign level3[e] = (level == LEVEL_3);

      // lookup: prefix above the entry level
      wire look_prefix_eq = prefix_match(prefix, look_prefix_reg, level);
      // an entry whose path was readable only through gmxr serves only gmxr walks
      wire look_ctx_eq = (kind == look_kind_reg) && (top == look_top_reg) &&
          (domain == look_domain_reg) && (kind == `GCR_KIND_S || vmid == look_vmid_reg) &&
          (global_reg[e] || asid == look_asid_reg) && (!gmxr_reg[e] || look_gmxr_reg);

      assign look_hit[e] = valid_reg[e] && !inval[e] && look_ctx_eq && look_prefix_eq;

      // insert: an entry that some lookup would match along with the new one
      wire ins_prefix_eq = prefix_match(prefix, ins_prefix_reg, level);
      wire ins_ctx_eq = (kind == ins_kind_reg) && (top == ins_top_reg) &&
          ins_own_reg[e] && (kind == `GCR_KIND_S || vmid == ins_vmid_reg) &&
          (global_reg[e] || ins_global_reg || asid == ins_asid_reg);

      assign ins_dup[e] = valid_reg[e] && (level == ins_level_reg) && ins_ctx_eq && ins_prefix_eq;
      assign grant_own[e] = wr_hot_reg[e] ? (wr_domain_reg == ins_domain) : (domain == ins_domain);
      // an entry in the write stage counts with its new domain
      assign own[e] = wr_hot_reg[e] ? wr_own : (valid_reg[e] && ins_own_reg[e]);
    end
  endgenerate

  // the entry in the write stage, compared like a stored one
  wire wr_prefix_eq = prefix_match(wr_prefix_reg, ins_prefix_reg, wr_level_reg);
  wire wr_ctx_eq = (wr_kind_reg == ins_kind_reg) && (wr_top_reg == ins_top_reg) && wr_own &&
      (wr_kind_reg == `GCR_KIND_S || wr_vmid_reg == ins_vmid_reg) &&
      (wr_global_reg || ins_global_reg || wr_asid_reg == ins_asid_reg);
  wire wr_dup = (|wr_hot_reg) && (wr_level_reg == ins_level_reg) && wr_ctx_eq && wr_prefix_eq;

  // deepest level that hits
  wire [ENTRIES-1:0] hit1 = look_hit & level1;
  wire [ENTRIES-1:0] hit2 = look_hit & level2;
  wire [ENTRIES-1:0] hit3 = look_hit & level3;
  wire [ENTRIES-1:0] hit4 = look_hit & ~level1 & ~level2 & ~level3;
  wire [ENTRIES-1:0] hit_sel = (|hit1) ? hit1 : ((|hit2) ? hit2 : ((|hit3) ? hit3 : hit4));
  wire [`GCR_LEVEL_W-1:0] hit_level = (|hit1) ? LEVEL_1 : ((|hit2) ? LEVEL_2 :
      ((|hit3) ? LEVEL_3 : LEVEL_4));

  reg     [ `GCR_PPN_W-1:0] hit_ppn;
  reg                       hit_global;
  reg                       hit_gmxr;
  integer                   h;

  always @* begin
    hit_ppn    = {`GCR_PPN_W{1'b0}};
    hit_global = 1'b0;
    hit_gmxr   = 1'b0;
    for (h = 0; h < ENTRIES; h = h + 1) begin
      hit_ppn    = hit_ppn | ({`GCR_PPN_W{hit_sel[h]}} & ppn_reg[h*`GCR_PPN_W+:`GCR_PPN_W]);
      hit_global = hit_global | (hit_sel[h] & global_reg[h]);
      hit_gmxr   = hit_gmxr | (hit_sel[h] & gmxr_reg[h]);
    end
  end

  // lookup response register
  reg [   NWALKERS-1:0] rsp_valid_reg;
  reg                   rsp_hit_reg;
  reg [`GCR_LEVEL_W-1:0] rsp_level_reg;
  reg                   rsp_global_reg;
  reg                   rsp_gmxr_reg;
  reg [ `GCR_PPN_W-1:0] rsp_ppn_reg;

  always @(posedge clk) begin
    if (rst) begin
      rsp_valid_reg <= {NWALKERS{1'b0}};
    end else begin
      rsp_valid_reg <= look_valid_reg ? look_walker_reg : {NWALKERS{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (look_valid_reg) begin
      rsp_hit_reg    <= |look_hit;
      rsp_level_reg  <= hit_level;
      rsp_global_reg <= hit_global;
      rsp_gmxr_reg   <= hit_gmxr;
      rsp_ppn_reg    <= hit_ppn;
    end
  end

  assign s_lookup_ready     = look_grant;
  assign s_lookup_rsp_valid = rsp_valid_reg;
  assign s_lookup_hit       = rsp_hit_reg;
  assign s_lookup_level     = rsp_level_reg;
  assign s_lookup_global    = rsp_global_reg;
  assign s_lookup_gmxr      = rsp_gmxr_reg;
  assign s_lookup_ppn       = rsp_ppn_reg;
  assign s_insert_ready     = ins_grant;

  // insert victim: a free entry under quota, else own entry from the domain pointer
  reg     [COUNT_W-1:0] own_count;
  integer               c;

  always @* begin
    own_count = {COUNT_W{1'b0}};
    for (c = 0; c < ENTRIES; c = c + 1) begin
      own_count = own_count + {{(COUNT_W - 1) {1'b0}}, own[c]};
    end
  end

  reg     [NDOMAINS*IDX_W-1:0] ptr_reg;
  integer                      p;

  // the pointer of the granted domain, with a move by the write stage in the
  // grant cycle, and then with a move by the write stage in the check cycle
  reg [IDX_W-1:0] grant_ptr;
  reg [IDX_W-1:0] ins_ptr_reg;

  always @* begin
    grant_ptr = {IDX_W{1'b0}};
    for (p = 0; p < NDOMAINS; p = p + 1) begin
      if (ins_domain == p[TAG_W-1:0]) begin
        grant_ptr = ptr_reg[p*IDX_W+:IDX_W];
      end
    end
    if (wr_advance_reg && wr_domain_reg == ins_domain) begin
      grant_ptr = wr_after;
    end
  end

  always @(posedge clk) begin
    if (|ins_grant) begin
      ins_ptr_reg <= grant_ptr;
    end
  end

  // Entries at or above the pointer. A move by the write stage in the check
  // cycle is taken as the entries above the one written, which is the same
  // set without the encoder. After the last entry, either way the lowest own
  // entry is picked.
  reg     [ENTRIES-1:0] from_grant;
  integer               f;

  always @* begin
    for (f = 0; f < ENTRIES; f = f + 1) begin
      from_grant[f] = (f[IDX_W-1:0] >= ins_ptr_reg);
    end
  end

  wire [ENTRIES-1:0] written_above = above_lowest(wr_hot_reg);
  wire [ENTRIES-1:0] from_ptr = (wr_advance_reg && wr_own) ? written_above : from_grant;

  wire [ENTRIES-1:0] free = ~(valid_reg | wr_hot_reg);
  wire [ENTRIES-1:0] free_pick = free & ~above_lowest(free);
  wire [ENTRIES-1:0] own_late = own & from_ptr;
  wire [ENTRIES-1:0] own_pool = (|own_late) ? own_late : own;
  wire [ENTRIES-1:0] own_pick = own_pool & ~above_lowest(own_pool);
  wire take_free = (own_count < QUOTA_COUNT) && |free;
  wire ins_flushed = flush_fence_valid || flush_slots[ins_domain_reg];
  wire ins_write = ins_valid_reg && !ins_flushed && !(|ins_dup) && !wr_dup && (take_free || |own);
  wire [ENTRIES-1:0] victim = take_free ? free_pick : own_pick;


  // The insert is written one cycle after its checks, so that the enable of
  // every entry comes straight from a register. The next insert counts the
  // entry in flight as taken. A flush in the write cycle leaves the entry
  // invalid, whatever it held before.
  wire wr_drop = flush_fence_valid || flush_slots[wr_domain_reg];

  always @(posedge clk) begin
    if (rst) begin
      wr_hot_reg     <= {ENTRIES{1'b0}};
      wr_advance_reg <= 1'b0;
    end else begin
      wr_hot_reg     <= {ENTRIES{ins_write}} & victim;
      wr_advance_reg <= ins_write && !take_free;
    end
  end

  always @(posedge clk) begin
    if (ins_valid_reg) begin
      wr_kind_reg   <= ins_kind_reg;
      wr_top_reg    <= ins_top_reg;
      wr_asid_reg   <= ins_asid_reg;
      wr_vmid_reg   <= ins_vmid_reg;
      wr_domain_reg <= ins_domain_reg;
      wr_prefix_reg <= ins_prefix_reg;
      wr_level_reg  <= ins_level_reg;
      wr_global_reg <= ins_global_reg;
      wr_gmxr_reg   <= ins_gmxr_reg;
      wr_ppn_reg    <= ins_ppn_reg;
    end
  end

  // entry update
  integer u;

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {ENTRIES{1'b0}};
    end else begin
      valid_reg <= (valid_reg & ~inval & ~wr_hot_reg) | (wr_hot_reg & {ENTRIES{!wr_drop}});
    end
  end

  always @(posedge clk) begin
    for (u = 0; u < ENTRIES; u = u + 1) begin
      if (wr_hot_reg[u]) begin
        level_reg[u*`GCR_LEVEL_W+:`GCR_LEVEL_W] <= wr_level_reg;
        top_reg[u*`GCR_LEVEL_W+:`GCR_LEVEL_W]  <= wr_top_reg;
        kind_reg[u*`GCR_KIND_W+:`GCR_KIND_W]  <= wr_kind_reg;
        asid_reg[u*`GCR_ASID_W+:`GCR_ASID_W]  <= wr_asid_reg;
        vmid_reg[u*`GCR_VMID_W+:`GCR_VMID_W]  <= wr_vmid_reg;
        domain_reg[u*TAG_W+:TAG_W]            <= wr_domain_reg;
        global_reg[u]                         <= wr_global_reg;
        gmxr_reg[u]                           <= wr_gmxr_reg;
        prefix_reg[u*PREFIX_W+:PREFIX_W]      <= wr_prefix_reg;
        ppn_reg[u*`GCR_PPN_W+:`GCR_PPN_W]     <= wr_ppn_reg;
      end
    end
  end

  integer q;

  always @(posedge clk) begin
    if (rst) begin
      ptr_reg <= {NDOMAINS * IDX_W{1'b0}};
    end else if (wr_advance_reg) begin
      for (q = 0; q < NDOMAINS; q = q + 1) begin
        if (wr_domain_reg == q[TAG_W-1:0]) begin
          ptr_reg[q*IDX_W+:IDX_W] <= wr_after;
        end
      end
    end
  end

endmodule
