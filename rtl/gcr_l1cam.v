`include "gcr_defs.vh"

module gcr_l1cam #(
    parameter L1_ENTRIES = 32,
    parameter NDOMAINS   = 16,
    parameter TAG_W      = `GCR_DOMTAG_W(NDOMAINS)
) (
    input wire clk,
    input wire rst,

    // lookup, cycle 0
    input  wire                     lookup_valid,
    input  wire [   `GCR_VPN_W-1:0] lookup_vpn,
    input  wire [  `GCR_KIND_W-1:0] lookup_kind,
    input  wire [        TAG_W-1:0] lookup_domain,
    input  wire [  `GCR_ASID_W-1:0] lookup_asid,
    input  wire [  `GCR_VMID_W-1:0] lookup_vmid,
    input  wire                     lookup_gmxr,
    output wire                     lookup_hit,
    output reg  [   `GCR_PPN_W-1:0] lookup_ppn,
    output reg  [  `GCR_SIZE_W-1:0] lookup_size,
    output reg  [  `GCR_SIZE_W-1:0] lookup_s1size,
    output reg  [`GCR_S1PERM_W-1:0] lookup_s1perm,
    output reg  [ `GCR_GPERM_W-1:0] lookup_gperm,

    // fill from an l2 response
    input wire                     fill_valid,
    input wire [   `GCR_VPN_W-1:0] fill_vpn,
    input wire [  `GCR_KIND_W-1:0] fill_kind,
    input wire [        TAG_W-1:0] fill_domain,
    input wire [  `GCR_ASID_W-1:0] fill_asid,
    input wire [  `GCR_VMID_W-1:0] fill_vmid,
    input wire                     fill_gmxr,
    input wire [  `GCR_SIZE_W-1:0] fill_size,
    input wire [  `GCR_SIZE_W-1:0] fill_s1size,
    input wire [   `GCR_PPN_W-1:0] fill_ppn,
    input wire [`GCR_S1PERM_W-1:0] fill_s1perm,
    input wire [ `GCR_GPERM_W-1:0] fill_gperm,
    input wire [ `GCR_QUOTA_W-1:0] fill_quota,

    // invalidation
    input wire                    flush_fence_valid,
    input wire [`GCR_FENCE_W-1:0] flush_fence,
    input wire                    flush_domain_valid,
    input wire [    NDOMAINS-1:0] flush_domains
);

  localparam FENCE_TYPE_W = 2;
  localparam [`GCR_DOM_W-1:0] TAG_MASK = {`GCR_DOM_W{1'b1}} >> (`GCR_DOM_W - TAG_W);

  // page number segments, each one don't-care from the next page size up
  localparam SEGMENTS = 5;
  localparam NAPOT_TOP = `GCR_NAPOT_BITS - 1;
  localparam LEVEL0_TOP = 8;
  localparam LEVEL1_TOP = 17;
  localparam LEVEL2_TOP = 26;
  localparam LEVEL3_TOP = 35;

  // entry state
  reg [   L1_ENTRIES-1:0] valid_reg;
  reg [   L1_ENTRIES-1:0] referenced_reg;
  reg [   `GCR_VPN_W-1:0] vpn_reg        [0:L1_ENTRIES-1];
  reg [  `GCR_KIND_W-1:0] kind_reg       [0:L1_ENTRIES-1];
  reg [        TAG_W-1:0] domain_reg     [0:L1_ENTRIES-1];
  reg [  `GCR_ASID_W-1:0] asid_reg       [0:L1_ENTRIES-1];
  reg [  `GCR_VMID_W-1:0] vmid_reg       [0:L1_ENTRIES-1];
  reg [   L1_ENTRIES-1:0] global_reg;
  reg [   L1_ENTRIES-1:0] gmxr_reg;
  reg [  `GCR_SIZE_W-1:0] size_reg       [0:L1_ENTRIES-1];
  reg [     SEGMENTS-1:0] skip_reg       [0:L1_ENTRIES-1];
  reg [  `GCR_SIZE_W-1:0] s1size_reg     [0:L1_ENTRIES-1];
  reg [   `GCR_PPN_W-1:0] ppn_reg        [0:L1_ENTRIES-1];
  reg [`GCR_S1PERM_W-1:0] s1perm_reg     [0:L1_ENTRIES-1];
  reg [ `GCR_GPERM_W-1:0] gperm_reg      [0:L1_ENTRIES-1];

  // Segments left out of the compare for a page size. The mask of every entry is kept from
  // its fill, so the lookup compare does not decode the size. Both functions are automatic
  // because the proof flow keeps one copy of a static function for every caller.
  function automatic [SEGMENTS-1:0] size_skip;
    input [`GCR_SIZE_W-1:0] size;
    begin
      size_skip = {
        size >= `GCR_SIZE_256T,
        size >= `GCR_SIZE_512G,
        size >= `GCR_SIZE_1G,
        size >= `GCR_SIZE_2M,
        size >= `GCR_SIZE_64K
      };
    end
  endfunction

  function automatic segments_equal;
    input [`GCR_VPN_W-1:0] a;
    input [`GCR_VPN_W-1:0] b;
    input [SEGMENTS-1:0] skip;
    begin
      segments_equal = ((a[NAPOT_TOP:0] == b[NAPOT_TOP:0]) | skip[0])
                     & ((a[LEVEL0_TOP:NAPOT_TOP+1] == b[LEVEL0_TOP:NAPOT_TOP+1]) | skip[1])
                     & ((a[LEVEL1_TOP:LEVEL0_TOP+1] == b[LEVEL1_TOP:LEVEL0_TOP+1]) | skip[2])
                     & ((a[LEVEL2_TOP:LEVEL1_TOP+1] == b[LEVEL2_TOP:LEVEL1_TOP+1]) | skip[3])
                     & ((a[LEVEL3_TOP:LEVEL2_TOP+1] == b[LEVEL3_TOP:LEVEL2_TOP+1]) | skip[4])
                     & (a[`GCR_VPN_W-1:LEVEL3_TOP+1] == b[`GCR_VPN_W-1:LEVEL3_TOP+1]);
    end
  endfunction

  // lowest set bit, the lower entries folded in log2 steps rather than by a carry chain
  function automatic [L1_ENTRIES-1:0] lowest_set;
    input [L1_ENTRIES-1:0] bits;
    reg [L1_ENTRIES-1:0] below;
    integer step;
    begin
      below = bits << 1;
      for (step = 1; step < L1_ENTRIES; step = step * 2) begin
        below = below | (below << step);
      end
      lowest_set = bits & ~below;
    end
  endfunction

  // lookup compare
  reg [L1_ENTRIES-1:0] lookup_match;
  integer i;

  always @(*) begin
    for (i = 0; i < L1_ENTRIES; i = i + 1) begin
      lookup_match[i] = valid_reg[i] & segments_equal(vpn_reg[i], lookup_vpn, skip_reg[i]) &
          (kind_reg[i] == lookup_kind) & (domain_reg[i] == lookup_domain) &
          ((lookup_kind == `GCR_KIND_S) | (vmid_reg[i] == lookup_vmid)) &
          ((lookup_kind == `GCR_KIND_G) | global_reg[i] | (asid_reg[i] == lookup_asid)) &
          (~gmxr_reg[i] | lookup_gmxr);
    end
  end

  assign lookup_hit = |lookup_match;

  // one-hot read of the hit entry
  always @(*) begin
    lookup_ppn    = {`GCR_PPN_W{1'b0}};
    lookup_size   = {`GCR_SIZE_W{1'b0}};
    lookup_s1size = {`GCR_SIZE_W{1'b0}};
    lookup_s1perm = {`GCR_S1PERM_W{1'b0}};
    lookup_gperm  = {`GCR_GPERM_W{1'b0}};
    for (i = 0; i < L1_ENTRIES; i = i + 1) begin
      lookup_ppn    = lookup_ppn | ({`GCR_PPN_W{lookup_match[i]}} & ppn_reg[i]);
      lookup_size   = lookup_size | ({`GCR_SIZE_W{lookup_match[i]}} & size_reg[i]);
      lookup_s1size = lookup_s1size | ({`GCR_SIZE_W{lookup_match[i]}} & s1size_reg[i]);
      lookup_s1perm = lookup_s1perm | ({`GCR_S1PERM_W{lookup_match[i]}} & s1perm_reg[i]);
      lookup_gperm  = lookup_gperm | ({`GCR_GPERM_W{lookup_match[i]}} & gperm_reg[i]);
    end
  end

  // hit touch, applied the cycle after the lookup to keep it off the compare path
  reg [L1_ENTRIES-1:0] touch_reg;
  reg [     TAG_W-1:0] touch_domain_reg;

  always @(posedge clk) begin
    if (rst) begin
      touch_reg <= {L1_ENTRIES{1'b0}};
    end else begin
      touch_reg <= lookup_valid ? lookup_match : {L1_ENTRIES{1'b0}};
    end
  end

  always @(posedge clk) begin
    touch_domain_reg <= lookup_domain;
  end

  // fence filter
  wire [  `GCR_VPN_W-1:0] fence_vpn;
  wire [ `GCR_ASID_W-1:0] fence_asid;
  wire [ `GCR_VMID_W-1:0] fence_vmid;
  wire [  `GCR_DOM_W-1:0] fence_domain;
  wire                    fence_tag_fits;
  wire [FENCE_TYPE_W-1:0] fence_type;

  assign fence_vpn    = flush_fence[`GCR_FENCE_VPN];
  assign fence_asid   = flush_fence[`GCR_FENCE_ASID];
  assign fence_vmid   = flush_fence[`GCR_FENCE_VMID];
  assign fence_domain = flush_fence[`GCR_FENCE_DOM];
  assign fence_type   = flush_fence[`GCR_FENCE_TYPE];

  // a fence domain above the stored tag bits matches no entry
  assign fence_tag_fits = (fence_domain & ~TAG_MASK) == {`GCR_DOM_W{1'b0}};

  reg [L1_ENTRIES-1:0] fence_match;
  reg                  fence_asid_ok;
  reg                  fence_vmid_equal;

  always @(*) begin
    for (i = 0; i < L1_ENTRIES; i = i + 1) begin
      fence_asid_ok = ~flush_fence[`GCR_FENCE_ASV] | ((asid_reg[i] == fence_asid) & ~global_reg[i]);
      fence_vmid_equal = vmid_reg[i] == fence_vmid;
      case (fence_type)
        `GCR_FENCE_SFENCE: begin
          fence_match[i] = (kind_reg[i] == `GCR_KIND_S)
                         & (~flush_fence[`GCR_FENCE_AV]
                            | segments_equal(vpn_reg[i], fence_vpn, skip_reg[i])) & fence_asid_ok;
        end
        `GCR_FENCE_VVMA: begin
          fence_match[i] = (kind_reg[i] == `GCR_KIND_VS)
                         & fence_vmid_equal
                         & (~flush_fence[`GCR_FENCE_AV]
                            | segments_equal(vpn_reg[i], fence_vpn, size_skip(s1size_reg[i]))) &
              fence_asid_ok;
        end
        default: begin
          // type 3 acts as hfence.gvma; address fences drop every vs entry, tagged by guest va
          fence_match[i] = ((kind_reg[i] == `GCR_KIND_VS) | (kind_reg[i] == `GCR_KIND_G))
                         & (~flush_fence[`GCR_FENCE_VMV] | fence_vmid_equal)
                         & (~flush_fence[`GCR_FENCE_AV] | (kind_reg[i] == `GCR_KIND_VS)
                            | segments_equal(vpn_reg[i], fence_vpn, skip_reg[i]));
        end
      endcase
      fence_match[i] = fence_match[i]
                     & (~flush_fence[`GCR_FENCE_DONLY]
                        | (fence_tag_fits & (domain_reg[i] == fence_domain[TAG_W-1:0])));
    end
  end

  // domain flush
  reg     [L1_ENTRIES-1:0] domain_flush_match;
  reg                      fill_domain_flushed;
  integer                  d;

  always @(*) begin
    fill_domain_flushed = 1'b0;
    for (i = 0; i < L1_ENTRIES; i = i + 1) begin
      domain_flush_match[i] = 1'b0;
    end
    for (d = 0; d < NDOMAINS; d = d + 1) begin
      for (i = 0; i < L1_ENTRIES; i = i + 1) begin
        domain_flush_match[i] = domain_flush_match[i]
                              | (flush_domains[d] & (domain_reg[i] == d[TAG_W-1:0]));
      end
      fill_domain_flushed = fill_domain_flushed
                          | (flush_domains[d] & (fill_domain == d[TAG_W-1:0]));
    end
  end

  // Duplicate check: an entry that some lookup would match together with the fill. The
  // g-stage mxr mark is left out, so an entry of either mark keeps the page. The newest
  // fill wins: it replaces every duplicate, smaller or larger, so an entry with a or d set
  // by an update takes the place of the older copy.
  reg  [L1_ENTRIES-1:0] duplicate;
  reg  [L1_ENTRIES-1:0] own;
  wire [  SEGMENTS-1:0] fill_skip;

  // a pair compares under the larger size, whose mask is the union of both
  assign fill_skip = size_skip(fill_size);

  always @(*) begin
    for (i = 0; i < L1_ENTRIES; i = i + 1) begin
      own[i] = valid_reg[i] & (domain_reg[i] == fill_domain);
      duplicate[i] = own[i]
                   & (kind_reg[i] == fill_kind)
                   & ((fill_kind == `GCR_KIND_S) | (vmid_reg[i] == fill_vmid))
                   & ((fill_kind == `GCR_KIND_G) | global_reg[i]
                      | fill_s1perm[`GCR_S1_G] | (asid_reg[i] == fill_asid))
                   & segments_equal(vpn_reg[i], fill_vpn, skip_reg[i] | fill_skip);
    end
  end

  // own entry count, an adder tree padded to 64 leaves
  localparam TREE_LEAVES = 64;

  reg [`GCR_QUOTA_W-1:0] count_level[0:2*TREE_LEAVES-2];
  reg [`GCR_QUOTA_W-1:0] own_count;

  always @(*) begin
    for (i = 0; i < TREE_LEAVES; i = i + 1) begin
      if (i < L1_ENTRIES) begin
        count_level[TREE_LEAVES-1+i] = {{(`GCR_QUOTA_W - 1) {1'b0}}, own[i]};
      end else begin
        count_level[TREE_LEAVES-1+i] = {`GCR_QUOTA_W{1'b0}};
      end
    end
    for (i = TREE_LEAVES - 2; i >= 0; i = i - 1) begin
      count_level[i] = count_level[2*i+1] + count_level[2*i+2];
    end
    own_count = count_level[0];
  end

  // placement: the first duplicate, else a free entry under quota, else one of the domain's
  // own
  wire [L1_ENTRIES-1:0] free_entries;
  wire [L1_ENTRIES-1:0] free_first;
  wire [L1_ENTRIES-1:0] own_unreferenced;
  wire [L1_ENTRIES-1:0] own_untouched;
  wire [L1_ENTRIES-1:0] own_candidates;
  wire [L1_ENTRIES-1:0] own_first;
  wire [L1_ENTRIES-1:0] duplicate_first;
  wire                  use_free;
  wire                  replace_duplicate;
  wire                  fill_write;
  wire [L1_ENTRIES-1:0] fill_target;

  assign free_entries = ~valid_reg;
  assign free_first = lowest_set(free_entries);
  // an entry hit in the previous cycle is not marked yet, but it is no victim either
  assign own_unreferenced = own & ~referenced_reg & ~touch_reg;
  assign own_untouched = own & ~touch_reg;
  assign own_candidates = (|own_unreferenced) ? own_unreferenced
                        : ((|own_untouched) ? own_untouched : own);
  assign own_first = lowest_set(own_candidates);

  assign duplicate_first = duplicate & (~duplicate + 1'b1);

  assign use_free = (|free_entries) & (own_count < fill_quota);
  assign replace_duplicate = |duplicate;

  assign fill_write = fill_valid
                    & (fill_quota != {`GCR_QUOTA_W{1'b0}})
                    & (use_free | (|own))
                    & ~(flush_domain_valid & fill_domain_flushed);

  assign fill_target = {L1_ENTRIES{fill_write}}
                     & (replace_duplicate ? duplicate_first : (use_free ? free_first : own_first));

  // not recently used: once every entry of a domain is marked, the domain's other marks are
  // cleared, so the entry used last is never its next victim. A fill is newer than a hit
  // touched in the same cycle, so only the filled entry keeps its mark then.
  reg  [L1_ENTRIES-1:0] touch_own;
  wire [L1_ENTRIES-1:0] marked;
  wire [L1_ENTRIES-1:0] touch_unmarked;
  wire [L1_ENTRIES-1:0] touch_clearable;
  wire                  touched;
  wire                  touch_all_marked;

  always @(*) begin
    for (i = 0; i < L1_ENTRIES; i = i + 1) begin
      touch_own[i] = valid_reg[i] & (domain_reg[i] == touch_domain_reg);
    end
  end

  assign marked = referenced_reg | touch_reg;
  assign touch_unmarked = touch_own & ~marked;
  assign touch_clearable = touch_own & ~touch_reg;
  assign touched = |touch_reg;
  assign touch_all_marked = ~(|touch_unmarked);

  // A fill closes its domain's round when no own entry but its target is left
  // unmarked. That is decided from the unmarked own entries alone, without the
  // target, to keep the placement off the path into the marks.
  reg     [L1_ENTRIES-1:0] unreferenced_below;
  wire                     unreferenced_several;
  integer                  shift;

  always @(*) begin
    unreferenced_below = own_unreferenced << 1;
    for (shift = 1; shift < L1_ENTRIES; shift = shift * 2) begin
      unreferenced_below = unreferenced_below | (unreferenced_below << shift);
    end
  end

  assign unreferenced_several = |(own_unreferenced & unreferenced_below);

  // Marks for each placement, chosen last by the duplicate and quota results. A fill
  // that takes the only unmarked entry of the touched domain closes the hit's round too.
  wire                  fill_allowed;
  wire                  own_write;
  wire                  duplicate_round;
  wire                  own_round;
  wire                  duplicate_touch_round;
  wire                  own_touch_round;
  wire [L1_ENTRIES-1:0] marked_idle;
  wire [L1_ENTRIES-1:0] marked_duplicate;
  wire [L1_ENTRIES-1:0] marked_free;
  wire [L1_ENTRIES-1:0] marked_own;
  wire [L1_ENTRIES-1:0] referenced_next;

  assign fill_allowed = fill_valid
                      & (fill_quota != {`GCR_QUOTA_W{1'b0}})
                      & ~(flush_domain_valid & fill_domain_flushed);
  assign own_write = fill_allowed & (|own);

  assign duplicate_round = ~(|(own_unreferenced & ~duplicate));
  assign own_round = ~unreferenced_several;
  assign duplicate_touch_round = touched & ~(|(touch_unmarked & ~duplicate_first));
  assign own_touch_round = touched & ~(|(touch_unmarked & ~own_first));

  assign marked_idle = marked & ~({L1_ENTRIES{touched & touch_all_marked}} & touch_clearable);
  assign marked_duplicate = duplicate_first
                          | (marked & ~({L1_ENTRIES{duplicate_touch_round}} & touch_clearable)
                             & ~({L1_ENTRIES{duplicate_round}} & own));
  assign marked_free = free_first | (marked_idle & ~({L1_ENTRIES{~(|own_unreferenced)}} & own));
  assign marked_own = own_first
                    | (marked & ~({L1_ENTRIES{own_touch_round}} & touch_clearable)
                       & ~({L1_ENTRIES{own_round}} & own));

  assign referenced_next = replace_duplicate ? (fill_allowed ? marked_duplicate : marked_idle)
                         : (use_free ? (fill_allowed ? marked_free : marked_idle)
                                     : (own_write ? marked_own : marked_idle));

  // entry update; the replaced duplicates other than the target are cleared
  wire [L1_ENTRIES-1:0] invalidate;

  assign invalidate = ({L1_ENTRIES{flush_fence_valid}} & fence_match)
                    | ({L1_ENTRIES{flush_domain_valid}} & domain_flush_match)
                    | ({L1_ENTRIES{fill_write}} & duplicate);

  always @(posedge clk) begin
    if (rst) begin
      valid_reg      <= {L1_ENTRIES{1'b0}};
      referenced_reg <= {L1_ENTRIES{1'b0}};
    end else begin
      valid_reg <= (valid_reg & ~invalidate) | fill_target;
      referenced_reg <= referenced_next;
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < L1_ENTRIES; i = i + 1) begin
      if (fill_target[i]) begin
        vpn_reg[i]    <= fill_vpn;
        kind_reg[i]   <= fill_kind;
        domain_reg[i] <= fill_domain;
        asid_reg[i]   <= fill_asid;
        vmid_reg[i]   <= fill_vmid;
        global_reg[i] <= fill_s1perm[`GCR_S1_G];
        gmxr_reg[i]   <= fill_gmxr;
        size_reg[i]   <= fill_size;
        skip_reg[i]   <= fill_skip;
        s1size_reg[i] <= fill_s1size;
        ppn_reg[i]    <= fill_ppn;
        s1perm_reg[i] <= fill_s1perm;
        gperm_reg[i]  <= fill_gperm;
      end
    end
  end

endmodule
