`include "gcr_defs.vh"

module gcr_l2sp #(
    parameter SP_ENTRIES = 128,
    parameter L2_WAYS    = 8,
    parameter NDOMAINS   = 16
) (
    input wire clk,
    input wire rst,

    // compare ports, one per bank: key in s1, result registered for s2
    input  wire [            `GCR_NBANKS-1:0] cmp_valid,
    input  wire [ `GCR_NBANKS*`GCR_VPN_W-1:0] cmp_vpn,
    input  wire [`GCR_NBANKS*`GCR_KIND_W-1:0] cmp_kind,
    input  wire [`GCR_NBANKS*`GCR_ASID_W-1:0] cmp_asid,
    input  wire [`GCR_NBANKS*`GCR_VMID_W-1:0] cmp_vmid,
    input  wire [ `GCR_NBANKS*`GCR_DOM_W-1:0] cmp_domain,
    output wire [            `GCR_NBANKS-1:0] cmp_hit,
    output wire [ `GCR_NBANKS*`GCR_L2E_W-1:0] cmp_entry,
    output wire [`GCR_NBANKS*`GCR_SIZE_W-1:0] cmp_size,

    // write port, checked against the fence before it writes and replacing what it overlaps
    input  wire                   wr_valid,
    input  wire [ `GCR_L2E_W-1:0] wr_entry,
    input  wire [`GCR_KIND_W-1:0] wr_kind,
    input  wire [`GCR_SIZE_W-1:0] wr_size,
    input  wire [ `GCR_DOM_W-1:0] wr_domain,
    input  wire [    L2_WAYS-1:0] wr_mask,
    output wire                   wr_written,
    output wire                   wr_dropped,
    output wire                   wr_full,

    // domain flush
    input wire                flush_domain_valid,
    input wire [NDOMAINS-1:0] flush_domains,

    // fence broadcast, cleared by filter in its cycle
    input wire                    flush_fence_valid,
    input wire [`GCR_FENCE_W-1:0] flush_fence
);

  localparam GROUP_SIZE = SP_ENTRIES / L2_WAYS;
  localparam INDEX_W = $clog2(SP_ENTRIES);
  localparam ENTRY_W = `GCR_L2E_W;
  localparam PORTS = `GCR_NBANKS;

  // stored domain tags keep only the bits NDOMAINS needs
  localparam DOMAIN_W = `GCR_DOMTAG_W(NDOMAINS);
  localparam DOMAIN_TAGS = 1 << DOMAIN_W;

  // lowest vpn bit kept by each superpage size
  localparam VPN_2M_LSB = 9;
  localparam VPN_1G_LSB = 18;
  localparam VPN_512G_LSB = 27;
  localparam VPN_256T_LSB = 36;

  // one-hot of the lowest set bit, through a log-depth prefix or
  function [SP_ENTRIES-1:0] lowest_set;
    input [SP_ENTRIES-1:0] bits;
    reg [SP_ENTRIES-1:0] below;
    integer shift;
    begin
      below = bits << 1;
      for (shift = 1; shift < SP_ENTRIES; shift = shift * 2) begin
        below = below | (below << shift);
      end
      lowest_set = bits & ~below;
    end
  endfunction

  // stored tag widened to the bus width
  function [`GCR_DOM_W-1:0] widen;
    input [DOMAIN_W-1:0] tag;
    begin
      widen = {`GCR_DOM_W{1'b0}};
      widen[DOMAIN_W-1:0] = tag;
    end
  endfunction

  // entry state
  reg     [      SP_ENTRIES-1:0] valid_reg;
  reg     [         ENTRY_W-1:0] entry_reg   [0:SP_ENTRIES-1];
  reg     [     `GCR_KIND_W-1:0] kind_reg    [0:SP_ENTRIES-1];
  reg     [     `GCR_SIZE_W-1:0] size_reg    [0:SP_ENTRIES-1];
  reg     [        DOMAIN_W-1:0] domain_reg  [0:SP_ENTRIES-1];
  reg     [NDOMAINS*INDEX_W-1:0] pointer_reg;

  // flush per tag value
  reg     [     DOMAIN_TAGS-1:0] flush_hot;
  integer                        fd;

  always @* begin
    flush_hot = {DOMAIN_TAGS{1'b0}};
    for (fd = 0; fd < NDOMAINS; fd = fd + 1) begin
      flush_hot[fd] = flush_domain_valid && flush_domains[fd];
    end
  end

  // write key
  wire    [   `GCR_VPN_W-1:0] wr_vpn = wr_entry[`GCR_L2E_VPN];
  wire    [  `GCR_ASID_W-1:0] wr_asid = wr_entry[`GCR_L2E_ASID];
  wire    [  `GCR_VMID_W-1:0] wr_vmid = wr_entry[`GCR_L2E_VMID];
  // of the first-stage permissions only G takes part in a match
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [`GCR_S1PERM_W-1:0] wr_s1perm = wr_entry[`GCR_L2E_S1PERM];
  /* verilator lint_on UNUSEDSIGNAL */
  wire                        wr_global = wr_s1perm[`GCR_S1_G];

  // writer's domain in range, its flush and its pointer
  reg                         wr_domain_ok;
  reg                         wr_flushed;
  reg     [      INDEX_W-1:0] pointer;
  integer                     pd;

  always @* begin
    wr_domain_ok = 1'b0;
    wr_flushed = 1'b0;
    pointer = {INDEX_W{1'b0}};
    for (pd = 0; pd < NDOMAINS; pd = pd + 1) begin
      if (wr_domain == pd[`GCR_DOM_W-1:0]) begin
        wr_domain_ok = 1'b1;
        wr_flushed = flush_hot[pd];
        pointer = pointer_reg[pd*INDEX_W+:INDEX_W];
      end
    end
  end

  // A write that the fence of this cycle matches is dropped. The banks check their fills
  // against running fences in s3, but the write comes a cycle later.
  wire wr_fence_match;

  gcr_sdn_match u_wr_fence (
      .fence    (flush_fence),
      .kind     (wr_kind),
      .vpn      (wr_vpn),
      .size     (wr_size),
      .s1size   (`GCR_S1CODE_SIZE(wr_entry[`GCR_L2E_S1SIZE], wr_size)),
      .asid     (wr_asid),
      .vmid     (wr_vmid),
      .is_global(wr_global),
      .domain   (wr_domain),
      .match    (wr_fence_match)
  );

  wire wr_killed = wr_flushed || (flush_fence_valid && wr_fence_match);

  // per entry compares
  wire [      SP_ENTRIES-1:0] flushed;
  wire [      SP_ENTRIES-1:0] overlapped;
  wire [      SP_ENTRIES-1:0] free_entry;
  wire [      SP_ENTRIES-1:0] own_entry;
  wire [      SP_ENTRIES-1:0] after_pointer = {SP_ENTRIES{1'b1}} << pointer;
  wire [PORTS*SP_ENTRIES-1:0] cmp_match;

  genvar e;
  genvar b;
  generate
    for (e = 0; e < SP_ENTRIES; e = e + 1) begin : g_entry
      // only the tag fields are read here, the whole entry goes to the result mux
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ENTRY_W-1:0] stored = entry_reg[e];
      wire [`GCR_S1PERM_W-1:0] s1perm = stored[`GCR_L2E_S1PERM];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [`GCR_VPN_W-1:0] vpn = stored[`GCR_L2E_VPN];
      wire [`GCR_ASID_W-1:0] asid = stored[`GCR_L2E_ASID];
      wire [`GCR_VMID_W-1:0] vmid = stored[`GCR_L2E_VMID];
      wire is_global = s1perm[`GCR_S1_G];
      wire [`GCR_KIND_W-1:0] kind = kind_reg[e];
      wire [`GCR_SIZE_W-1:0] size = size_reg[e];
      wire [DOMAIN_W-1:0] domain = domain_reg[e];
      wire [`GCR_DOM_W-1:0] domain_wide = widen(domain);

      wire fenced;

      gcr_sdn_match u_fence (
          .fence    (flush_fence),
          .kind     (kind),
          .vpn      (vpn),
          .size     (size),
          .s1size   (`GCR_S1CODE_SIZE(stored[`GCR_L2E_S1SIZE], size)),
          .asid     (asid),
          .vmid     (vmid),
          .is_global(is_global),
          .domain   (domain_wide),
          .match    (fenced)
      );

      assign flushed[e] = flush_hot[domain] || (flush_fence_valid && fenced);

      // overlap with the write, VPN under the larger of the two sizes
      wire [`GCR_SIZE_W-1:0] larger = (size > wr_size) ? size : wr_size;
      wire wr_vpn_same = (vpn[`GCR_VPN_W-1:VPN_256T_LSB] == wr_vpn[`GCR_VPN_W-1:VPN_256T_LSB]) &&
          (larger >= `GCR_SIZE_256T ||
           vpn[VPN_256T_LSB-1:VPN_512G_LSB] == wr_vpn[VPN_256T_LSB-1:VPN_512G_LSB]) &&
          (larger >= `GCR_SIZE_512G ||
           vpn[VPN_512G_LSB-1:VPN_1G_LSB] == wr_vpn[VPN_512G_LSB-1:VPN_1G_LSB]) &&
          (larger >= `GCR_SIZE_1G || vpn[VPN_1G_LSB-1:VPN_2M_LSB] == wr_vpn[VPN_1G_LSB-1:VPN_2M_LSB]) &&
          (larger != `GCR_SIZE_4K || vpn[VPN_2M_LSB-1:0] == wr_vpn[VPN_2M_LSB-1:0]);

      assign overlapped[e] = valid_reg[e] && wr_vpn_same && kind == wr_kind &&
          domain_wide == wr_domain && (kind == `GCR_KIND_S || vmid == wr_vmid) &&
          (kind == `GCR_KIND_G || is_global || wr_global || asid == wr_asid);

      // room for the write in the writer's groups; an entry it replaces counts as free
      assign free_entry[e] = (!valid_reg[e] || overlapped[e]) && wr_mask[e/GROUP_SIZE];
      assign own_entry[e] = valid_reg[e] && domain_wide == wr_domain && wr_mask[e/GROUP_SIZE];

      // lookups, an entry flushed in this cycle no longer hits
      for (b = 0; b < PORTS; b = b + 1) begin : g_port
        wire [`GCR_VPN_W-1:0] key_vpn = cmp_vpn[b*`GCR_VPN_W+:`GCR_VPN_W];
        wire [`GCR_KIND_W-1:0] key_kind = cmp_kind[b*`GCR_KIND_W+:`GCR_KIND_W];
        wire [`GCR_ASID_W-1:0] key_asid = cmp_asid[b*`GCR_ASID_W+:`GCR_ASID_W];
        wire [`GCR_VMID_W-1:0] key_vmid = cmp_vmid[b*`GCR_VMID_W+:`GCR_VMID_W];
        wire [`GCR_DOM_W-1:0] key_domain = cmp_domain[b*`GCR_DOM_W+:`GCR_DOM_W];

        wire vpn_same = (vpn[`GCR_VPN_W-1:VPN_256T_LSB] == key_vpn[`GCR_VPN_W-1:VPN_256T_LSB]) &&
            (size >= `GCR_SIZE_256T ||
             vpn[VPN_256T_LSB-1:VPN_512G_LSB] == key_vpn[VPN_256T_LSB-1:VPN_512G_LSB]) &&
            (size >= `GCR_SIZE_512G ||
             vpn[VPN_512G_LSB-1:VPN_1G_LSB] == key_vpn[VPN_512G_LSB-1:VPN_1G_LSB]) &&
            (size >= `GCR_SIZE_1G || vpn[VPN_1G_LSB-1:VPN_2M_LSB] == key_vpn[VPN_1G_LSB-1:VPN_2M_LSB]) &&
            (size != `GCR_SIZE_4K || vpn[VPN_2M_LSB-1:0] == key_vpn[VPN_2M_LSB-1:0]);

        assign cmp_match[b*SP_ENTRIES+e] = valid_reg[e] && !flushed[e] && vpn_same &&
            kind == key_kind && domain_wide == key_domain &&
            (kind == `GCR_KIND_S || vmid == key_vmid) &&
            (kind == `GCR_KIND_G || is_global || asid == key_asid);
      end
    end
  endgenerate

  // victim is the lowest free entry, else the writer's next own entry from its pointer
  wire [SP_ENTRIES-1:0] own_after = own_entry & after_pointer;
  wire [SP_ENTRIES-1:0] free_pick = lowest_set(free_entry);
  wire [SP_ENTRIES-1:0] own_pick;
  wire use_free = |free_entry;
  wire [SP_ENTRIES-1:0] victim;

  wire write_ok = wr_valid && !rst && wr_domain_ok && (use_free || |own_entry) && !wr_killed;
  wire [SP_ENTRIES-1:0] write_hot = victim & {SP_ENTRIES{write_ok}};

  // the newest fill wins: a write clears every entry of its domain that it overlaps
  wire [SP_ENTRIES-1:0] replaced = overlapped & {SP_ENTRIES{write_ok}};

  // The pointer moves to the entry after the victim. Both own picks are rotated and
  // encoded before the choice between them, which keeps an incrementer and the
  // wide select of the pick off the path from the write's domain.
  wire [SP_ENTRIES-1:0] after_pick = lowest_set(own_after);
  wire [SP_ENTRIES-1:0] first_pick = lowest_set(own_entry);
  wire [SP_ENTRIES-1:0] after_step = {after_pick[SP_ENTRIES-2:0], after_pick[SP_ENTRIES-1]};
  wire [SP_ENTRIES-1:0] first_step = {first_pick[SP_ENTRIES-2:0], first_pick[SP_ENTRIES-1]};
  reg [INDEX_W-1:0] after_index;
  reg [INDEX_W-1:0] first_index;
  integer oi;

  always @* begin
    after_index = {INDEX_W{1'b0}};
    first_index = {INDEX_W{1'b0}};
    for (oi = 0; oi < SP_ENTRIES; oi = oi + 1) begin
      after_index = after_index | ({INDEX_W{after_step[oi]}} & oi[INDEX_W-1:0]);
      first_index = first_index | ({INDEX_W{first_step[oi]}} & oi[INDEX_W-1:0]);
    end
  end

  wire [INDEX_W-1:0] pointer_step = (|own_after) ? after_index : first_index;

  assign own_pick = (|own_after) ? after_pick : first_pick;
  assign victim = use_free ? free_pick : own_pick;

  // entry update
  wire [SP_ENTRIES-1:0] valid_next = (valid_reg & ~flushed & ~replaced) | write_hot;
  integer we;

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {SP_ENTRIES{1'b0}};
    end else begin
      valid_reg <= valid_next;
    end
  end

  always @(posedge clk) begin
    for (we = 0; we < SP_ENTRIES; we = we + 1) begin
      if (write_hot[we]) begin
        entry_reg[we]  <= wr_entry;
        kind_reg[we]   <= wr_kind;
        size_reg[we]   <= wr_size;
        domain_reg[we] <= wr_domain[DOMAIN_W-1:0];
      end
    end
  end

  // round-robin pointers move past each own entry replaced
  integer ud;

  always @(posedge clk) begin
    if (rst) begin
      pointer_reg <= {(NDOMAINS * INDEX_W) {1'b0}};
    end else if (write_ok && !use_free) begin
      for (ud = 0; ud < NDOMAINS; ud = ud + 1) begin
        if (wr_domain == ud[`GCR_DOM_W-1:0]) begin
          pointer_reg[ud*INDEX_W+:INDEX_W] <= pointer_step;
        end
      end
    end
  end

  // compare results, selected by the index of the one matching entry
  reg     [            PORTS-1:0] cmp_hit_next;
  reg     [    PORTS*INDEX_W-1:0] cmp_index;
  reg     [    PORTS*ENTRY_W-1:0] cmp_entry_next;
  reg     [PORTS*`GCR_SIZE_W-1:0] cmp_size_next;
  integer                         mb;
  integer                         me;

  always @* begin
    cmp_index = {(PORTS * INDEX_W) {1'b0}};
    for (mb = 0; mb < PORTS; mb = mb + 1) begin
      cmp_hit_next[mb] = cmp_valid[mb] && |cmp_match[mb*SP_ENTRIES+:SP_ENTRIES];
      for (me = 0; me < SP_ENTRIES; me = me + 1) begin
        cmp_index[mb*INDEX_W+:INDEX_W] = cmp_index[mb*INDEX_W+:INDEX_W] |
            ({INDEX_W{cmp_match[mb*SP_ENTRIES+me]}} & me[INDEX_W-1:0]);
      end
      cmp_entry_next[mb*ENTRY_W+:ENTRY_W] = entry_reg[cmp_index[mb*INDEX_W+:INDEX_W]];
      cmp_size_next[mb*`GCR_SIZE_W+:`GCR_SIZE_W] = size_reg[cmp_index[mb*INDEX_W+:INDEX_W]];
    end
  end

  reg [            PORTS-1:0] cmp_hit_reg;
  reg [    PORTS*ENTRY_W-1:0] cmp_entry_reg;
  reg [PORTS*`GCR_SIZE_W-1:0] cmp_size_reg;

  always @(posedge clk) begin
    if (rst) begin
      cmp_hit_reg <= {PORTS{1'b0}};
    end else begin
      cmp_hit_reg <= cmp_hit_next;
    end
  end

  always @(posedge clk) begin
    cmp_entry_reg <= cmp_entry_next;
    cmp_size_reg  <= cmp_size_next;
  end

  assign cmp_hit = cmp_hit_reg;
  assign cmp_entry = cmp_entry_reg;
  assign cmp_size = cmp_size_reg;
  assign wr_written = write_ok;
  assign wr_dropped = wr_valid && !write_ok;
  assign wr_full = wr_valid && wr_domain_ok && !(use_free || |own_entry) && !wr_killed;

endmodule
