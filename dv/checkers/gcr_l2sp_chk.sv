`include "gcr_defs.vh"

module gcr_l2sp_chk #(
    parameter int SP_ENTRIES = 128,
    parameter int L2_WAYS    = 8,
    parameter int NDOMAINS   = 16,
    // stored domain tag width, as the array keeps it
    parameter int DOMAIN_W   = (NDOMAINS > 2) ? $clog2(NDOMAINS) : 1
) (
    input logic                              clk,
    input logic                              rst,
    input logic [           `GCR_NBANKS-1:0] cmp_valid,
    input logic [`GCR_NBANKS*SP_ENTRIES-1:0] cmp_match,
    input logic                              wr_valid,
    input logic [            `GCR_DOM_W-1:0] wr_domain,
    input logic [           `GCR_SIZE_W-1:0] wr_size,
    input logic [               L2_WAYS-1:0] wr_mask,
    input logic                              wr_written,
    input logic                              wr_dropped,
    input logic                              flush_domain_valid,
    input logic [              NDOMAINS-1:0] flush_domains,
    input logic                              flush_fence_valid,
    input logic [          `GCR_FENCE_W-1:0] flush_fence,
    input logic [            SP_ENTRIES-1:0] valid_reg,
    input logic [            `GCR_L2E_W-1:0] entry_reg         [SP_ENTRIES],
    input logic [           `GCR_KIND_W-1:0] kind_reg          [SP_ENTRIES],
    input logic [           `GCR_SIZE_W-1:0] size_reg          [SP_ENTRIES],
    input logic [              DOMAIN_W-1:0] domain_reg        [SP_ENTRIES],
    input logic [            SP_ENTRIES-1:0] write_hot,
    input logic [            SP_ENTRIES-1:0] replaced
);

  localparam int GROUP_SIZE = SP_ENTRIES / L2_WAYS;

  typedef struct packed {
    logic [`GCR_L2E_W-1:0]  entry;
    logic [`GCR_KIND_W-1:0] kind;
    logic [`GCR_SIZE_W-1:0] size;
    logic [DOMAIN_W-1:0]    domain;
  } slot_t;

  // loop callers pass an int index
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic slot_t slot(int index);
    slot_t s;
    s.entry  = entry_reg[index];
    s.kind   = kind_reg[index];
    s.size   = size_reg[index];
    s.domain = domain_reg[index];
    return s;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // only the first-stage G bit of the entry is read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bit is_global(logic [`GCR_L2E_W-1:0] entry);
    logic [`GCR_S1PERM_W-1:0] perm = entry[`GCR_L2E_S1PERM];
    return perm[`GCR_S1_G];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // stored tag widened to the bus width
  function automatic logic [`GCR_DOM_W-1:0] widen(logic [DOMAIN_W-1:0] tag);
    logic [`GCR_DOM_W-1:0] wide;
    wide = '0;
    wide[DOMAIN_W-1:0] = tag;
    return wide;
  endfunction

  // vpn bits below a page size
  function automatic int size_shift(logic [`GCR_SIZE_W-1:0] size);
    case (size)
      `GCR_SIZE_4K: return 0;
      `GCR_SIZE_64K: return 4;
      `GCR_SIZE_2M: return 9;
      `GCR_SIZE_1G: return 18;
      `GCR_SIZE_512G: return 27;
      default: return 36;
    endcase
  endfunction

  // the matching rules of the interface specification
  // only the filter fields and the G bit of the entry are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bit fence_matches(logic [`GCR_FENCE_W-1:0] f, slot_t s);
    logic [`GCR_S1PERM_W-1:0] perm;
    logic [`GCR_VPN_W-1:0] page;
    logic [`GCR_VPN_W-1:0] address;
    int shift;
    int s1shift;
    bit asid_ok;
    bit vmid_eq;
    perm = s.entry[`GCR_L2E_S1PERM];
    page = s.entry[`GCR_L2E_VPN];
    address = f[`GCR_FENCE_VPN];
    shift = size_shift(s.size);
    s1shift = (s.entry[`GCR_L2E_S1SIZE] == `GCR_S1CODE_OWN) ? shift : 9 * int'(s.entry[`GCR_L2E_S1SIZE]);
    if (f[`GCR_FENCE_DONLY] && widen(s.domain) != f[`GCR_FENCE_DOM]) return 1'b0;
    asid_ok = !f[`GCR_FENCE_ASV] ||
        (s.entry[`GCR_L2E_ASID] == f[`GCR_FENCE_ASID] && !perm[`GCR_S1_G]);
    vmid_eq = s.entry[`GCR_L2E_VMID] == f[`GCR_FENCE_VMID];
    case (f[`GCR_FENCE_TYPE])
      `GCR_FENCE_SFENCE:
      return s.kind == `GCR_KIND_S && asid_ok &&
          (!f[`GCR_FENCE_AV] || (page >> shift) == (address >> shift));
      `GCR_FENCE_VVMA:
      return s.kind == `GCR_KIND_VS && vmid_eq && asid_ok &&
          (!f[`GCR_FENCE_AV] || (page >> s1shift) == (address >> s1shift));
      default:
      return (s.kind == `GCR_KIND_VS || s.kind == `GCR_KIND_G) &&
          (!f[`GCR_FENCE_VMV] || vmid_eq) &&
          (!f[`GCR_FENCE_AV] || s.kind == `GCR_KIND_VS || (page >> shift) == (address >> shift));
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // two entries that some single lookup would both hit
  function automatic bit overlap(slot_t a, slot_t b);
    logic [ `GCR_VPN_W-1:0] vpn_a = a.entry[`GCR_L2E_VPN];
    logic [ `GCR_VPN_W-1:0] vpn_b = b.entry[`GCR_L2E_VPN];
    logic [`GCR_SIZE_W-1:0] larger = (a.size > b.size) ? a.size : b.size;
    int                     shift = size_shift(larger);
    if (a.kind != b.kind || a.domain != b.domain) return 1'b0;
    if (a.kind != `GCR_KIND_S && a.entry[`GCR_L2E_VMID] != b.entry[`GCR_L2E_VMID]) return 1'b0;
    if (a.kind != `GCR_KIND_G && !is_global(
            a.entry
        ) && !is_global(
            b.entry
        ) && a.entry[`GCR_L2E_ASID] != b.entry[`GCR_L2E_ASID]) begin
      return 1'b0;
    end
    return (vpn_a >> shift) == (vpn_b >> shift);
  endfunction

  // state of the previous cycle
  logic [SP_ENTRIES-1:0] valid_prev;
  logic [  DOMAIN_W-1:0] domain_prev  [SP_ENTRIES];
  logic [SP_ENTRIES-1:0] written_prev;
  logic [          15:0] flush_prev;
  logic                  fence_prev_valid;
  logic [`GCR_FENCE_W-1:0] fence_prev;

  always_ff @(posedge clk) begin
    valid_prev   <= valid_reg;
    domain_prev  <= domain_reg;
    written_prev <= write_hot;
    flush_prev   <= '0;
    fence_prev_valid <= flush_fence_valid;
    fence_prev   <= flush_fence;
    for (int d = 0; d < NDOMAINS; d++) flush_prev[d] <= flush_domain_valid && flush_domains[d];
  end

  // derived invariants over the whole array
  logic overlap_found;
  logic domain_changed;
  logic flushed_left;
  logic foreign_write;
  logic outside_groups;
  logic fenced_left;
  logic small_held;

  always_comb begin
    slot_t written;
    int    written_index;
    overlap_found  = 1'b0;
    domain_changed = 1'b0;
    flushed_left   = 1'b0;
    foreign_write  = 1'b0;
    outside_groups = 1'b0;
    fenced_left    = 1'b0;
    small_held     = 1'b0;
    written_index  = -1;
    written        = '0;
    for (int e = 0; e < SP_ENTRIES; e++) begin
      if (written_prev[e] && valid_reg[e]) written_index = e;

      // a valid entry keeps its domain until it is invalidated
      if (valid_prev[e] && valid_reg[e] && domain_prev[e] != domain_reg[e]) begin
        domain_changed = 1'b1;
      end

      if (valid_reg[e] && flush_prev[widen(domain_reg[e])]) flushed_left = 1'b1;
      if (valid_reg[e] && size_reg[e] < `GCR_SIZE_2M) small_held = 1'b1;

      // entries the fence matched are gone after its cycle, one written in it included
      if (fence_prev_valid && valid_reg[e] && fence_matches(fence_prev, slot(e))) fenced_left = 1'b1;
      if (write_hot[e] && valid_reg[e] && widen(domain_reg[e]) != wr_domain) foreign_write = 1'b1;
      if (replaced[e] && (!valid_reg[e] || widen(domain_reg[e]) != wr_domain)) foreign_write = 1'b1;
      if (write_hot[e] && !wr_mask[e/GROUP_SIZE]) outside_groups = 1'b1;
    end

    // the entry written last cycle overlaps no other valid entry
    if (written_index >= 0) begin
      written = slot(written_index);
      for (int o = 0; o < SP_ENTRIES; o++) begin
        if (o != written_index && valid_reg[o] && overlap(written, slot(o))) overlap_found = 1'b1;
      end
    end
  end

  // no two valid entries match one lookup
  for (genvar b = 0; b < `GCR_NBANKS; b++) begin : g_port
    a_one_match :
    assert property (@(posedge clk) disable iff (rst) cmp_valid[b] |-> $onehot0(
        cmp_match[b*SP_ENTRIES+:SP_ENTRIES]
    ));
  end

  a_no_overlap_after_write :
  assert property (@(posedge clk) disable iff (rst) !overlap_found);

  // no write evicts or replaces another domain's entry
  a_no_foreign_eviction :
  assert property (@(posedge clk) disable iff (rst) !foreign_write);

  a_replace_only_when_written :
  assert property (@(posedge clk) disable iff (rst) replaced != '0 |-> wr_written);

  a_domain_kept :
  assert property (@(posedge clk) disable iff (rst) !domain_changed);

  a_write_in_groups :
  assert property (@(posedge clk) disable iff (rst) !outside_groups);

  a_one_write :
  assert property (@(posedge clk) disable iff (rst) $onehot0(write_hot));

  a_write_only_when_written :
  assert property (@(posedge clk) disable iff (rst) (write_hot != '0) == wr_written);

  a_write_result :
  assert property (@(posedge clk) disable iff (rst) wr_valid |-> (wr_written != wr_dropped));

  a_no_result_when_idle :
  assert property (@(posedge clk) disable iff (rst) !wr_valid |-> !wr_written && !wr_dropped);

  a_flush_clears :
  assert property (@(posedge clk) disable iff (rst) !flushed_left);

  a_fence_clears :
  assert property (@(posedge clk) disable iff (rst) !fenced_left);

  // 64 KiB pages stay in the set array, so the array holds 2 MiB and up only
  a_write_superpage :
  assert property (@(posedge clk) disable iff (rst) wr_valid |-> wr_size >= `GCR_SIZE_2M);

  a_superpages_only :
  assert property (@(posedge clk) disable iff (rst) !small_held);

endmodule

bind gcr_l2sp gcr_l2sp_chk #(
    .SP_ENTRIES(SP_ENTRIES),
    .L2_WAYS   (L2_WAYS),
    .NDOMAINS  (NDOMAINS),
    .DOMAIN_W  (DOMAIN_W)
) u_gcr_l2sp_chk (
    .clk               (clk),
    .rst               (rst),
    .cmp_valid         (cmp_valid),
    .cmp_match         (cmp_match),
    .wr_valid          (wr_valid),
    .wr_domain         (wr_domain),
    .wr_size           (wr_size),
    .wr_mask           (wr_mask),
    .wr_written        (wr_written),
    .wr_dropped        (wr_dropped),
    .flush_domain_valid(flush_domain_valid),
    .flush_domains     (flush_domains),
    .flush_fence_valid (flush_fence_valid),
    .flush_fence       (flush_fence),
    .valid_reg         (valid_reg),
    .entry_reg         (entry_reg),
    .kind_reg          (kind_reg),
    .size_reg          (size_reg),
    .domain_reg        (domain_reg),
    .write_hot         (write_hot),
    .replaced          (replaced)
);
