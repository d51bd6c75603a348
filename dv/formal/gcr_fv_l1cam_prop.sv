`include "gcr_defs.vh"

// No two valid entries of the L1 CAM answer one lookup, whatever the lookups, fills, fences
// and domain flushes. The pairwise rule is the inductive one; the lookup rule follows. The
// newest fill wins: a fill that overlaps an entry of its domain is written, over one of the
// overlapped entries, and in the next cycle no other valid entry overlaps it.
module gcr_fv_l1cam_prop #(
    parameter L1_ENTRIES = 4,
    parameter TAG_W      = 1,
    parameter SEGMENTS   = 5
) (
    input wire clk,
    input wire rst,

    input wire [L1_ENTRIES-1:0] lookup_match,
    input wire [`GCR_SIZE_W-1:0] fill_size,

    input wire                    fill_allowed,
    input wire [ `GCR_VPN_W-1:0]  fill_vpn,
    input wire [`GCR_KIND_W-1:0]  fill_kind,
    input wire [      TAG_W-1:0]  fill_domain,
    input wire [`GCR_ASID_W-1:0]  fill_asid,
    input wire [`GCR_VMID_W-1:0]  fill_vmid,
    input wire                    fill_global,
    input wire [ L1_ENTRIES-1:0]  fill_duplicate,
    input wire [ L1_ENTRIES-1:0]  fill_target,

    input wire [  L1_ENTRIES-1:0] entry_valid,
    input wire [  `GCR_VPN_W-1:0] entry_vpn   [0:L1_ENTRIES-1],
    input wire [ `GCR_KIND_W-1:0] entry_kind  [0:L1_ENTRIES-1],
    input wire [       TAG_W-1:0] entry_domain[0:L1_ENTRIES-1],
    input wire [ `GCR_ASID_W-1:0] entry_asid  [0:L1_ENTRIES-1],
    input wire [ `GCR_VMID_W-1:0] entry_vmid  [0:L1_ENTRIES-1],
    input wire [  L1_ENTRIES-1:0] entry_global,
    input wire [ `GCR_SIZE_W-1:0] entry_size  [0:L1_ENTRIES-1],
    input wire [  SEGMENTS-1:0] entry_skip  [0:L1_ENTRIES-1]
);

  reg init_reg = 1'b1;

  always @(posedge clk) begin
    init_reg <= 1'b0;
  end

  // reset in the first cycle
  always @(*) begin
    if (init_reg) assume (rst);
  end

  // the L2 returns only the six page sizes of the size encoding
  always @(*) begin
    assume (fill_size <= `GCR_SIZE_256T);
  end

  // automatic, because the proof flow keeps one copy of a static function for every caller
  function automatic overlap;
    input [`GCR_VPN_W-1:0] a;
    input [`GCR_VPN_W-1:0] b;
    input [`GCR_SIZE_W-1:0] size;
    begin
      overlap = ((a[3:0] == b[3:0]) || (size >= `GCR_SIZE_64K))
             && ((a[8:4] == b[8:4]) || (size >= `GCR_SIZE_2M))
             && ((a[17:9] == b[17:9]) || (size >= `GCR_SIZE_1G))
             && ((a[26:18] == b[26:18]) || (size >= `GCR_SIZE_512G))
             && ((a[35:27] == b[35:27]) || (size == `GCR_SIZE_256T))
             && (a[46:36] == b[46:36]);
    end
  endfunction

  // segments that a size leaves out of the compare, as the cam keeps them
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

  reg duplicate_pair;
  reg size_out_of_range;
  reg skip_mismatch;
  integer i;
  integer j;

  always @(*) begin
    duplicate_pair = 1'b0;
    size_out_of_range = 1'b0;
    skip_mismatch = 1'b0;
    for (i = 0; i < L1_ENTRIES; i = i + 1) begin
      if (entry_valid[i] && (entry_size[i] > `GCR_SIZE_256T)) size_out_of_range = 1'b1;
      if (entry_valid[i] && (entry_skip[i] != size_skip(entry_size[i]))) skip_mismatch = 1'b1;
      for (j = i + 1; j < L1_ENTRIES; j = j + 1) begin
        if (entry_valid[i] && entry_valid[j]
            && (entry_kind[i] == entry_kind[j])
            && (entry_domain[i] == entry_domain[j])
            && ((entry_kind[i] == `GCR_KIND_S) || (entry_vmid[i] == entry_vmid[j]))
            && ((entry_kind[i] == `GCR_KIND_G) || entry_global[i] || entry_global[j]
                || (entry_asid[i] == entry_asid[j]))
            && overlap(entry_vpn[i], entry_vpn[j],
                       (entry_size[i] > entry_size[j]) ? entry_size[i] : entry_size[j])) begin
          duplicate_pair = 1'b1;
        end
      end
    end
  end

  // the fill of the previous cycle, when it was written
  reg                   written_reg;
  reg [L1_ENTRIES-1:0]  target_reg;
  reg [ `GCR_VPN_W-1:0] vpn_reg;
  reg [`GCR_KIND_W-1:0] kind_reg;
  reg [      TAG_W-1:0] domain_reg;
  reg [`GCR_ASID_W-1:0] asid_reg;
  reg [`GCR_VMID_W-1:0] vmid_reg;
  reg                   global_reg;
  reg [`GCR_SIZE_W-1:0] size_reg;

  always @(posedge clk) begin
    written_reg <= !rst && (fill_target != {L1_ENTRIES{1'b0}});
    target_reg  <= fill_target;
    vpn_reg     <= fill_vpn;
    kind_reg    <= fill_kind;
    domain_reg  <= fill_domain;
    asid_reg    <= fill_asid;
    vmid_reg    <= fill_vmid;
    global_reg  <= fill_global;
    size_reg    <= fill_size;
  end

  reg older_overlap;

  always @(*) begin
    older_overlap = 1'b0;
    for (i = 0; i < L1_ENTRIES; i = i + 1) begin
      if (written_reg && !target_reg[i] && entry_valid[i]
          && (entry_kind[i] == kind_reg)
          && (entry_domain[i] == domain_reg)
          && ((kind_reg == `GCR_KIND_S) || (entry_vmid[i] == vmid_reg))
          && ((kind_reg == `GCR_KIND_G) || entry_global[i] || global_reg
              || (entry_asid[i] == asid_reg))
          && overlap(entry_vpn[i], vpn_reg, (entry_size[i] > size_reg) ? entry_size[i] : size_reg)) begin
        older_overlap = 1'b1;
      end
    end
  end

  always @(*) begin
    if (!init_reg && !rst) begin
      // an overlapping fill is never dropped, and takes the place of an overlapped entry
      assert (!(fill_allowed && (fill_duplicate != {L1_ENTRIES{1'b0}}))
              || ((fill_target & fill_duplicate) != {L1_ENTRIES{1'b0}}));
    end
    if (!init_reg) begin
      assert (!older_overlap);
      assert (!duplicate_pair);
      assert ((lookup_match & (lookup_match - 1'b1)) == {L1_ENTRIES{1'b0}});
      // helpers: a valid entry holds one of the six sizes, and the compare mask of its size
      assert (!size_out_of_range);
      assert (!skip_mismatch);
    end
  end

endmodule

bind gcr_l1cam gcr_fv_l1cam_prop #(
    .L1_ENTRIES(L1_ENTRIES),
    .TAG_W     (TAG_W),
    .SEGMENTS  (SEGMENTS)
) u_l1cam_prop (
    .clk         (clk),
    .rst         (rst),
    .lookup_match(lookup_match),
    .fill_size   (fill_size),
    .fill_allowed  (fill_allowed),
    .fill_vpn      (fill_vpn),
    .fill_kind     (fill_kind),
    .fill_domain   (fill_domain),
    .fill_asid     (fill_asid),
    .fill_vmid     (fill_vmid),
    .fill_global   (fill_s1perm[`GCR_S1_G]),
    .fill_duplicate(duplicate),
    .fill_target   (fill_target),
    .entry_valid (valid_reg),
    .entry_vpn   (vpn_reg),
    .entry_kind  (kind_reg),
    .entry_domain(domain_reg),
    .entry_asid  (asid_reg),
    .entry_vmid  (vmid_reg),
    .entry_global(global_reg),
    .entry_size  (size_reg),
    .entry_skip  (skip_reg)
);
