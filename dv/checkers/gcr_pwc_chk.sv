`include "gcr_defs.vh"

module gcr_pwc_chk #(
  parameter int NWALKERS = 6,
  parameter int NDOMAINS = 16,
  parameter int ENTRIES  = 64,
  parameter int TAG_W    = `GCR_DOMTAG_W(NDOMAINS)
) (
  input wire                             clk,
  input wire                             rst,
  input wire [NWALKERS-1:0]              s_lookup_valid,
  input wire [NWALKERS-1:0]              s_lookup_ready,
  input wire [NWALKERS-1:0]              s_lookup_rsp_valid,
  input wire [NWALKERS-1:0]              s_insert_valid,
  input wire [NWALKERS-1:0]              s_insert_ready,
  input wire                             flush_fence_valid,
  input wire [`GCR_FENCE_W-1:0]          flush_fence,
  input wire                             flush_domain_valid,
  input wire [NDOMAINS-1:0]              flush_domains,
  input wire [ENTRIES-1:0]               valid_reg,
  input wire [ENTRIES*`GCR_LEVEL_W-1:0]   level_reg,
  input wire [ENTRIES*`GCR_LEVEL_W-1:0]  top_reg,
  input wire [ENTRIES*`GCR_KIND_W-1:0]   kind_reg,
  input wire [ENTRIES*`GCR_ASID_W-1:0]   asid_reg,
  input wire [ENTRIES*`GCR_VMID_W-1:0]   vmid_reg,
  input wire [ENTRIES*TAG_W-1:0]         domain_reg,
  input wire [ENTRIES-1:0]               global_reg,
  input wire [ENTRIES-1:0]               gmxr_reg,
  input wire [ENTRIES*`GCR_PPN_W-1:0]    ppn_reg,
  input wire [ENTRIES*(`GCR_VPN_W-9)-1:0] prefix_reg,
  input wire                             ins_write,
  input wire [ENTRIES-1:0]               victim,
  input wire [ENTRIES-1:0]               wr_hot_reg,
  input wire                             wr_drop,
  input wire [TAG_W-1:0]                 wr_domain_reg,
  input wire [NDOMAINS*$clog2(ENTRIES)-1:0] ptr_reg,
  input wire [TAG_W-1:0]                 ins_domain_reg,
  input wire [`GCR_KIND_W-1:0]           ins_kind_reg,
  input wire [`GCR_ASID_W-1:0]           ins_asid_reg,
  input wire [`GCR_VMID_W-1:0]           ins_vmid_reg,
  input wire                             ins_global_reg,
  input wire                             look_valid_reg,
  input wire [`GCR_KIND_W-1:0]           look_kind_reg,
  input wire [`GCR_LEVEL_W-1:0]          look_top_reg,
  input wire [`GCR_ASID_W-1:0]           look_asid_reg,
  input wire [`GCR_VMID_W-1:0]           look_vmid_reg,
  input wire [TAG_W-1:0]                 look_domain_reg,
  input wire [`GCR_VPN_W-10:0]           look_prefix_reg,
  input wire                             look_gmxr_reg,
  input wire                             s_lookup_hit,
  input wire [`GCR_LEVEL_W-1:0]           s_lookup_level,
  input wire [`GCR_PPN_W-1:0]            s_lookup_ppn
);

  // a stored domain tag widened to a domain
  function automatic logic [`GCR_DOM_W-1:0] stored_domain(logic [TAG_W-1:0] stored);
    stored_domain = '0;
    stored_domain[TAG_W-1:0] = stored;
  endfunction

  localparam int PREFIX_W = `GCR_VPN_W - 9;
  localparam int QUOTA = (ENTRIES / NDOMAINS < 1) ? 1 : ENTRIES / NDOMAINS;
  localparam int DOMAIN_INDEX_W = (NDOMAINS > 1) ? $clog2(NDOMAINS) : 1;

  typedef struct packed {
    logic [`GCR_LEVEL_W-1:0] level;
    logic [`GCR_LEVEL_W-1:0] top;
    logic [`GCR_KIND_W-1:0] kind;
    logic [`GCR_ASID_W-1:0] asid;
    logic [`GCR_VMID_W-1:0] vmid;
    logic [`GCR_DOM_W-1:0]  domain;
    logic                   is_global;
    logic [PREFIX_W-1:0]    prefix;
  } tag_t;

  function automatic tag_t tag(int e);
    tag_t t;
    t.level     = level_reg[e*`GCR_LEVEL_W+:`GCR_LEVEL_W];
    t.top       = top_reg[e*`GCR_LEVEL_W+:`GCR_LEVEL_W];
    t.kind      = kind_reg[e*`GCR_KIND_W+:`GCR_KIND_W];
    t.asid      = asid_reg[e*`GCR_ASID_W+:`GCR_ASID_W];
    t.vmid      = vmid_reg[e*`GCR_VMID_W+:`GCR_VMID_W];
    t.domain    = stored_domain(domain_reg[e*TAG_W+:TAG_W]);
    t.is_global = global_reg[e];
    t.prefix    = prefix_reg[e*PREFIX_W+:PREFIX_W];
    return t;
  endfunction

  // two entries that one lookup could match at the same level
  function automatic logic overlap(tag_t a, tag_t b);
    int drop;
    if (a.level != b.level || a.top != b.top || a.kind != b.kind || a.domain != b.domain) return 1'b0;
    if (a.kind != `GCR_KIND_S && a.vmid != b.vmid) return 1'b0;
    if (!a.is_global && !b.is_global && a.asid != b.asid) return 1'b0;
    drop = 9 * (int'(a.level) - 1);
    return (a.prefix >> drop) == (b.prefix >> drop);
  endfunction

  // fence filter on the entry context, the address ignored
  // the filter reads only the context fields of the tag and the fence
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic fenced(tag_t t, logic [`GCR_FENCE_W-1:0] f);
    logic asid_ok;
    logic hit;
    asid_ok = !f[`GCR_FENCE_ASV] || (f[`GCR_FENCE_ASID] == t.asid && !t.is_global);
    case (f[`GCR_FENCE_TYPE])
      `GCR_FENCE_SFENCE: hit = t.kind == `GCR_KIND_S && asid_ok;
      `GCR_FENCE_VVMA: hit = t.kind == `GCR_KIND_VS && t.vmid == f[`GCR_FENCE_VMID] && asid_ok;
      `GCR_FENCE_GVMA:
      hit = (t.kind == `GCR_KIND_VS || t.kind == `GCR_KIND_G) &&
          (!f[`GCR_FENCE_VMV] || t.vmid == f[`GCR_FENCE_VMID]);
      default: hit = 1'b0;
    endcase
    return hit && (!f[`GCR_FENCE_DONLY] || t.domain == f[`GCR_FENCE_DOM]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // the lookup key matches entry e
  function automatic logic looked_up(int e);
    tag_t t = tag(e);
    int drop = 9 * (int'(t.level) - 1);
    if (t.kind != look_kind_reg || t.top != look_top_reg ||
        t.domain != stored_domain(look_domain_reg)) return 1'b0;
    if (t.kind != `GCR_KIND_S && t.vmid != look_vmid_reg) return 1'b0;
    if (!t.is_global && t.asid != look_asid_reg) return 1'b0;
    if (gmxr_reg[e] && !look_gmxr_reg) return 1'b0;
    return (t.prefix >> drop) == (look_prefix_reg >> drop);
  endfunction

  // state of the previous cycle
  logic [ENTRIES-1:0]      written_prev;
  logic                    fence_prev;
  logic [`GCR_FENCE_W-1:0] fence_value_prev;
  logic [15:0]             flush_prev;

  always_ff @(posedge clk) begin
    written_prev     <= wr_drop ? '0 : wr_hot_reg;
    fence_prev       <= flush_fence_valid;
    fence_value_prev <= flush_fence;
    flush_prev       <= '0;
    for (int d = 0; d < NDOMAINS; d++) flush_prev[d] <= flush_domain_valid && flush_domains[d];
  end

  // expected lookup answer: the deepest matching entry that no flush removes this cycle
  logic                   expect_hit;
  logic [`GCR_LEVEL_W-1:0] expect_level;
  logic [`GCR_PPN_W-1:0]  expect_ppn;
  logic                   expect_valid_q;
  logic                   expect_hit_q;
  logic [`GCR_LEVEL_W-1:0] expect_level_q;
  logic [`GCR_PPN_W-1:0]  expect_ppn_q;

  always_comb begin
    tag_t t;
    expect_hit   = 1'b0;
    expect_level = '0;
    expect_ppn   = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      t = tag(e);
      if (valid_reg[e] && looked_up(e) && !(flush_fence_valid && fenced(t, flush_fence)) &&
          !(flush_domain_valid && int'(t.domain) < NDOMAINS && flush_domains[t.domain[DOMAIN_INDEX_W-1:0]]) &&
          (!expect_hit || t.level < expect_level)) begin
        expect_hit   = 1'b1;
        expect_level = t.level;
        expect_ppn   = ppn_reg[e*`GCR_PPN_W+:`GCR_PPN_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    expect_valid_q <= look_valid_reg && !rst;
    expect_hit_q   <= expect_hit;
    expect_level_q <= expect_level;
    expect_ppn_q   <= expect_ppn;
  end

  a_lookup_deepest :
  assert property (@(posedge clk) disable iff (rst)
    expect_valid_q |-> s_lookup_hit == expect_hit_q &&
      (!expect_hit_q || (s_lookup_level == expect_level_q && s_lookup_ppn == expect_ppn_q)));

  // invariants over the whole array
  logic overlap_found;
  logic over_quota;
  logic foreign_write;
  logic fenced_left;
  logic flushed_left;
  int   count[16];

  always_comb begin
    tag_t t;
    overlap_found = 1'b0;
    over_quota    = 1'b0;
    foreign_write = 1'b0;
    fenced_left   = 1'b0;
    flushed_left  = 1'b0;
    for (int d = 0; d < 16; d++) count[d] = 0;
    for (int e = 0; e < ENTRIES; e++) begin
      t = tag(e);
      if (valid_reg[e]) count[t.domain]++;

      // a new entry overlaps no other valid entry
      if (written_prev[e] && valid_reg[e]) begin
        for (int o = 0; o < ENTRIES; o++) begin
          if (o != e && valid_reg[o] && overlap(t, tag(o))) overlap_found = 1'b1;
        end
      end

      if (ins_write && victim[e] && valid_reg[e] && t.domain != stored_domain(ins_domain_reg))
        foreign_write = 1'b1;
      if (valid_reg[e] && fence_prev && fenced(t, fence_value_prev)) fenced_left = 1'b1;
      if (valid_reg[e] && flush_prev[t.domain]) flushed_left = 1'b1;
    end
    for (int d = 0; d < 16; d++) if (count[d] > QUOTA) over_quota = 1'b1;
  end

  a_no_duplicate :
  assert property (@(posedge clk) disable iff (rst) !overlap_found);

  a_quota :
  assert property (@(posedge clk) disable iff (rst) !over_quota);

  // no insert evicts another domain's entry
  a_no_foreign_eviction :
  assert property (@(posedge clk) disable iff (rst) !foreign_write);

  // an insert granted in a fence cycle, from a pte read before the fence, is not written
  logic       granted_prev;
  tag_t       ins_tag;

  always_ff @(posedge clk) granted_prev <= s_insert_ready != '0;

  always_comb begin
    ins_tag           = '0;
    ins_tag.kind      = ins_kind_reg;
    ins_tag.asid      = ins_asid_reg;
    ins_tag.vmid      = ins_vmid_reg;
    ins_tag.domain    = stored_domain(ins_domain_reg);
    ins_tag.is_global = ins_global_reg;
  end

  a_fenced_insert_dropped :
  assert property (@(posedge clk) disable iff (rst)
    ins_write && granted_prev && fence_prev |-> !fenced(ins_tag, fence_value_prev));

  // an entry in the write stage during a fence or a flush of its domain stays invalid
  a_write_dropped :
  assert property (@(posedge clk) disable iff (rst)
    wr_hot_reg != '0 && (flush_fence_valid ||
      (flush_domain_valid && int'(wr_domain_reg) < NDOMAINS && flush_domains[wr_domain_reg[DOMAIN_INDEX_W-1:0]]))
      |=> (valid_reg & $past(wr_hot_reg)) == '0);

  // an insert is written exactly two cycles after its checks
  a_write_follows :
  assert property (@(posedge clk) disable iff (rst)
    ins_write |=> wr_hot_reg == $past(victim));

  a_write_one_hot :
  assert property (@(posedge clk) disable iff (rst) $onehot0(wr_hot_reg));

  // control state is known out of reset
  a_state_known :
  assert property (@(posedge clk) disable iff (rst) !$isunknown({valid_reg, wr_hot_reg, ptr_reg}));

  a_one_victim :
  assert property (@(posedge clk) disable iff (rst) ins_write |-> $onehot(victim));

  // flushes leave nothing they match
  a_fence_applied :
  assert property (@(posedge clk) disable iff (rst) !fenced_left);

  a_domain_flush_applied :
  assert property (@(posedge clk) disable iff (rst) !flushed_left);

  // port handshakes
  a_lookup_grant :
  assert property (@(posedge clk) disable iff (rst)
    $onehot0(s_lookup_ready) && (s_lookup_ready & ~s_lookup_valid) == '0);

  a_insert_grant :
  assert property (@(posedge clk) disable iff (rst)
    $onehot0(s_insert_ready) && (s_insert_ready & ~s_insert_valid) == '0);

  a_lookup_answer :
  assert property (@(posedge clk) disable iff (rst)
    s_lookup_ready != '0 |-> ##2 s_lookup_rsp_valid == $past(s_lookup_ready, 2));

  a_lookup_no_extra :
  assert property (@(posedge clk) disable iff (rst)
    s_lookup_rsp_valid != '0 |-> $past(s_lookup_ready, 2) == s_lookup_rsp_valid);

  a_nothing_in_reset :
  assert property (@(posedge clk) rst |=> valid_reg == '0);

endmodule

bind gcr_pwc gcr_pwc_chk #(
  .NWALKERS(NWALKERS),
  .NDOMAINS(NDOMAINS),
  .ENTRIES (ENTRIES)
) u_pwc_chk (
  .clk               (clk),
  .rst               (rst),
  .s_lookup_valid    (s_lookup_valid),
  .s_lookup_ready    (s_lookup_ready),
  .s_lookup_rsp_valid(s_lookup_rsp_valid),
  .s_insert_valid    (s_insert_valid),
  .s_insert_ready    (s_insert_ready),
  .flush_fence_valid (flush_fence_valid),
  .flush_fence       (flush_fence),
  .flush_domain_valid(flush_domain_valid),
  .flush_domains     (flush_domains),
  .valid_reg         (valid_reg),
  .level_reg         (level_reg),
  .top_reg           (top_reg),
  .kind_reg          (kind_reg),
  .asid_reg          (asid_reg),
  .vmid_reg          (vmid_reg),
  .domain_reg        (domain_reg),
  .global_reg        (global_reg),
  .gmxr_reg          (gmxr_reg),
  .ppn_reg           (ppn_reg),
  .prefix_reg        (prefix_reg),
  .ins_write         (ins_write),
  .victim            (victim),
  .wr_hot_reg        (wr_hot_reg),
  .wr_drop           (wr_drop),
  .wr_domain_reg     (wr_domain_reg),
  .ptr_reg           (ptr_reg),
  .ins_domain_reg    (ins_domain_reg),
  .ins_kind_reg      (ins_kind_reg),
  .ins_asid_reg      (ins_asid_reg),
  .ins_vmid_reg      (ins_vmid_reg),
  .ins_global_reg    (ins_global_reg),
  .look_valid_reg    (look_valid_reg),
  .look_kind_reg     (look_kind_reg),
  .look_top_reg      (look_top_reg),
  .look_asid_reg     (look_asid_reg),
  .look_vmid_reg     (look_vmid_reg),
  .look_domain_reg   (look_domain_reg),
  .look_prefix_reg   (look_prefix_reg),
  .look_gmxr_reg     (look_gmxr_reg),
  .s_lookup_hit      (s_lookup_hit),
  .s_lookup_level    (s_lookup_level),
  .s_lookup_ppn      (s_lookup_ppn)
);
