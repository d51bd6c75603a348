`include "gcr_defs.vh"

module gcr_l1tlb_chk
  import gcr_fence_rule_pkg::*;
#(
  parameter CORE       = 0,
  parameter TLB        = 0,
  parameter L1_ENTRIES = 32,
  parameter NDOMAINS   = 16,
  parameter NCORES     = 8,
  parameter TAG_W      = `GCR_DOMTAG_W(NDOMAINS),
  parameter SLOTS      = NCORES * `GCR_FENCE_SLOTS
) (
  input logic                                clk,
  input logic                                rst,

  // ports
  input logic                                s_req_valid,
  input logic                                s_req_ready,
  input logic [`GCR_XREQ_W-1:0]              s_req,
  input logic                                m_rsp_valid,
  input logic                                m_rsp_ready,
  input logic                                m_rsp_offered,
  input logic [`GCR_XRSP_W-1:0]              m_rsp,
  input logic [`GCR_MSHRS-1:0]               m_l2req_valid,
  input logic [`GCR_MSHRS-1:0]               m_l2req_ready,
  input logic [`GCR_MSHRS*`GCR_L2REQ_W-1:0]  m_l2req,
  input logic                                s_l2rsp_valid,
  input logic                                s_l2rsp_mshr,
  // only the retry and walk flags are checked here
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [`GCR_L2RSP_W-1:0]             s_l2rsp,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic [NDOMAINS*`GCR_QUOTA_W-1:0]    quota,

  // internal state
  input logic [1:0]                          held_count,
  input logic                                held_push,
  input logic                                held_pop,
  input logic [`GCR_MSHRS-1:0]               mshr_busy,
  input logic [`GCR_MSHRS-1:0]               mshr_forced,
  input logic [`GCR_MSHRS-1:0]               mshr_sent_forced,
  input logic                                fill_valid,
  input logic [`GCR_MSHRS-1:0]               mshr_flight,
  input logic [L1_ENTRIES-1:0]               entry_valid,
  input logic [`GCR_VPN_W-1:0]               entry_vpn    [L1_ENTRIES],
  input logic [`GCR_KIND_W-1:0]              entry_kind   [L1_ENTRIES],
  input logic [TAG_W-1:0]                    entry_domain [L1_ENTRIES],
  input logic [`GCR_ASID_W-1:0]              entry_asid   [L1_ENTRIES],
  input logic [`GCR_VMID_W-1:0]              entry_vmid   [L1_ENTRIES],
  input logic [L1_ENTRIES-1:0]               entry_global,
  input logic [`GCR_SIZE_W-1:0]              entry_size   [L1_ENTRIES],
  input logic [`GCR_SIZE_W-1:0]              entry_s1size [L1_ENTRIES],
  input logic [`GCR_S1PERM_W-1:0]            entry_s1perm [L1_ENTRIES],
  input logic [`GCR_GPERM_W-1:0]             entry_gperm  [L1_ENTRIES],
  input logic                                fill_gstage_used,
  input logic [L1_ENTRIES-1:0]               lookup_match,
  input logic [L1_ENTRIES-1:0]               fill_target,
  input logic                                fill_free,
  input logic [TAG_W-1:0]                    fill_domain,

  // pacing, progress and events
  input logic [NDOMAINS-1:0]                 ct_enable,
  input logic [NDOMAINS*`GCR_CT_DL_W-1:0]    ct_deadline,
  input logic                                m_rsp_release,
  input logic                                m_rsp_blocked,
  input logic                                flush_fence_valid,
  input logic [`GCR_FENCE_W-1:0]             flush_fence,
  input logic                                flush_domain_valid,
  input logic [NDOMAINS-1:0]                 flush_domains,
  input logic [SLOTS-1:0]                    flush_slot,
  input logic [SLOTS-1:0]                    fence_drain,
  input logic                                fence_hold,
  input logic                                fault_valid,
  // only the core and cause of a record are checked here
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [`GCR_FREC_W-1:0]              fault_rec,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic                                overrun_valid,
  input logic [`GCR_DOM_W-1:0]               overrun_domain,
  input logic                                hit_load,
  input logic                                hit_fault,
  input logic                                held_push_valid,
  input logic [`GCR_TAG_W-1:0]               held_push_tag,
  input logic [`GCR_MSHRS-1:0]               release_show,
  input logic [`GCR_MSHRS-1:0]               release_shown,
  input logic [`GCR_TAG_W-1:0]               mshr_tag     [`GCR_MSHRS],
  input logic [TAG_W-1:0]                    mshr_domain  [`GCR_MSHRS],
  input logic [`GCR_MSHRS-1:0]               mshr_discarded,
  input logic [`GCR_MSHRS-1:0]               mshr_allocate,
  input logic                                rsp_hold,
  input logic                                rsp_index,
  input logic [`GCR_XRSP_W-1:0]              rsp_word,
  input logic [`GCR_MSHRS-1:0]               release_refetch,
  input logic [`GCR_MSHRS-1:0]               mshr_busy_next,
  input logic [`GCR_KIND_W-1:0]              mshr_kind    [`GCR_MSHRS],
  input logic [`GCR_ASID_W-1:0]              mshr_asid    [`GCR_MSHRS],
  input logic [`GCR_VMID_W-1:0]              mshr_vmid    [`GCR_MSHRS],
  input logic [`GCR_VPN_W+11:0]              mshr_va      [`GCR_MSHRS],
  input logic [`GCR_MSHRS-1:0]               mshr_resend
);

  // l2 request bits that a fence mark can raise while the request waits
  function automatic logic [`GCR_L2REQ_W-1:0] detach_mask();
    logic [`GCR_PACC_W-1:0] access;
    access = '0;
    access[`GCR_PACC_DETACH] = 1'b1;
    access[`GCR_PACC_PRIVATE] = 1'b1;
    detach_mask = '0;
    detach_mask[`GCR_L2REQ_FORCED] = 1'b1;
    detach_mask[`GCR_L2REQ_PACC] = access;
  endfunction

  localparam logic [`GCR_L2REQ_W-1:0] DETACH_BITS = detach_mask();

  // a stored domain tag widened to a domain
  function automatic logic [`GCR_DOM_W-1:0] stored_domain(logic [TAG_W-1:0] stored);
    stored_domain = '0;
    stored_domain[TAG_W-1:0] = stored;
  endfunction

  // request handshake, driven by the core side
  req_valid_held: assert property (@(posedge clk) disable iff (rst)
    s_req_valid && !s_req_ready |=> s_req_valid);
  // the index lane is left out because it follows the key table, which can change while a
  // request waits at the port
  req_payload_stable: assert property (@(posedge clk) disable iff (rst)
    s_req_valid && !s_req_ready |=> $stable(s_req));

  // no transfer while in reset
  req_ready_in_reset: assert property (@(posedge clk) rst |-> !s_req_ready);

  // Response handshake. Only a response that the core port offered and the core did not take
  // must stay; one that the merge passed over for the other l1's may change.
  rsp_valid_held: assert property (@(posedge clk) disable iff (rst)
    m_rsp_valid && m_rsp_offered && !m_rsp_ready |=> m_rsp_valid);
  rsp_payload_stable: assert property (@(posedge clk) disable iff (rst)
    m_rsp_valid && m_rsp_offered && !m_rsp_ready |=> $stable(m_rsp));

  // l2 request handshakes
  for (genvar m = 0; m < `GCR_MSHRS; m++) begin : g_l2req
    l2req_valid_held: assert property (@(posedge clk) disable iff (rst)
      m_l2req_valid[m] && !m_l2req_ready[m] |=> m_l2req_valid[m]);
    // A waiting request keeps its payload, except that a fence mark can raise the detach,
    // forced and private bits before the grant. They never fall while it waits.
    l2req_payload_stable: assert property (@(posedge clk) disable iff (rst)
      m_l2req_valid[m] && !m_l2req_ready[m] |=>
        $stable(m_l2req[m*`GCR_L2REQ_W+:`GCR_L2REQ_W] & ~DETACH_BITS));
    l2req_detach_rises: assert property (@(posedge clk) disable iff (rst)
      m_l2req_valid[m] && !m_l2req_ready[m] |=>
        ((m_l2req[m*`GCR_L2REQ_W+:`GCR_L2REQ_W] & DETACH_BITS)
         | $past(m_l2req[m*`GCR_L2REQ_W+:`GCR_L2REQ_W] & DETACH_BITS))
        == (m_l2req[m*`GCR_L2REQ_W+:`GCR_L2REQ_W] & DETACH_BITS));
    // only the source id and the private rule are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    logic [`GCR_L2REQ_W-1:0] request;
    logic [`GCR_PACC_W-1:0] access;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [`GCR_SRC_W-1:0] source;
    assign request = m_l2req[m*`GCR_L2REQ_W+:`GCR_L2REQ_W];
    assign source = request[`GCR_L2REQ_SRC];
    l2req_source: assert property (@(posedge clk) disable iff (rst)
      m_l2req_valid[m] |-> source[`GCR_SRC_MSHR] == m[0] && source[`GCR_SRC_TLB] == TLB[0]
                           && source[`GCR_SRC_CORE] == CORE[3:0]);
    // private: a forced walk, or a constant-time request that may update a or d
    assign access = request[`GCR_L2REQ_PACC];
    l2req_private: assert property (@(posedge clk) disable iff (rst)
      m_l2req_valid[m] |-> access[`GCR_PACC_PRIVATE] == (request[`GCR_L2REQ_FORCED]
          || (request[`GCR_L2REQ_CT] && (access[`GCR_PACC_ADUE] || access[`GCR_PACC_GADUE]))));
  end

  // l2 responses only reach an mshr with a request in flight
  l2rsp_expected: assert property (@(posedge clk) disable iff (rst)
    s_l2rsp_valid |-> mshr_flight[s_l2rsp_mshr]);

  // forced walks, detached ones included, are answered by a walk
  forced_walked: assert property (@(posedge clk) disable iff (rst)
    s_l2rsp_valid && mshr_sent_forced[s_l2rsp_mshr] && !s_l2rsp[`GCR_L2RSP_RETRY]
      |-> s_l2rsp[`GCR_L2RSP_WALK]);
  forced_kept: assert property (@(posedge clk) disable iff (rst)
    (mshr_forced & ~mshr_sent_forced) == '0);

  // return buffer and the outstanding limits
  logic [2:0] outstanding;
  assign outstanding = 3'(mshr_busy[0]) + 3'(mshr_busy[1]);

  held_no_overflow: assert property (@(posedge clk) disable iff (rst)
    held_push |-> held_count < 2'd3);
  held_no_underflow: assert property (@(posedge clk) disable iff (rst)
    held_pop |-> held_count != 2'd0);
  outstanding_limit: assert property (@(posedge clk) disable iff (rst)
    outstanding <= 3'd2);
  outstanding_held_limit: assert property (@(posedge clk) disable iff (rst)
    outstanding + 3'(held_count) <= 3'd3);

  // no two valid entries answer one lookup
  function automatic logic overlap(input logic [`GCR_VPN_W-1:0] a, input logic [`GCR_VPN_W-1:0] b,
                                   input logic [`GCR_SIZE_W-1:0] size);
    overlap = ((a[3:0] == b[3:0]) || size >= `GCR_SIZE_64K)
           && ((a[8:4] == b[8:4]) || size >= `GCR_SIZE_2M)
           && ((a[17:9] == b[17:9]) || size >= `GCR_SIZE_1G)
           && ((a[26:18] == b[26:18]) || size >= `GCR_SIZE_512G)
           && ((a[35:27] == b[35:27]) || size == `GCR_SIZE_256T)
           && (a[46:36] == b[46:36]);
  endfunction

  logic duplicate_pair;

  always_comb begin
    duplicate_pair = 1'b0;
    for (int i = 0; i < L1_ENTRIES; i++) begin
      for (int j = i + 1; j < L1_ENTRIES; j++) begin
        if (entry_valid[i] && entry_valid[j]
            && entry_kind[i] == entry_kind[j]
            && entry_domain[i] == entry_domain[j]
            && (entry_kind[i] == `GCR_KIND_S || entry_vmid[i] == entry_vmid[j])
            && (entry_kind[i] == `GCR_KIND_G || entry_global[i] || entry_global[j]
                || entry_asid[i] == entry_asid[j])
            && overlap(entry_vpn[i], entry_vpn[j],
                       entry_size[i] > entry_size[j] ? entry_size[i] : entry_size[j])) begin
          duplicate_pair = 1'b1;
        end
      end
    end
  end

  no_duplicate_entries: assert property (@(posedge clk) disable iff (rst) !duplicate_pair);
  lookup_one_entry: assert property (@(posedge clk) disable iff (rst) $onehot0(lookup_match));

  logic size_unknown;

  always_comb begin
    size_unknown = 1'b0;
    for (int i = 0; i < L1_ENTRIES; i++) begin
      if (entry_valid[i] && entry_size[i] > `GCR_SIZE_256T) size_unknown = 1'b1;
    end
  end

  entry_size_known: assert property (@(posedge clk) disable iff (rst) !size_unknown);

  // no valid entry has a clear at a stage that its lookups check; whether the g stage is
  // checked is kept here from each fill
  logic [L1_ENTRIES-1:0] entry_gstage_used;
  logic unaccessed_entry;

  always_ff @(posedge clk) begin
    if (rst) begin
      entry_gstage_used <= '0;
    end else begin
      for (int i = 0; i < L1_ENTRIES; i++) begin
        if (fill_target[i]) entry_gstage_used[i] <= fill_gstage_used;
      end
    end
  end

  always_comb begin
    unaccessed_entry = 1'b0;
    for (int i = 0; i < L1_ENTRIES; i++) begin
      if (entry_valid[i] && ((entry_kind[i] != `GCR_KIND_G && !entry_s1perm[i][`GCR_S1_A])
                             || (entry_gstage_used[i] && !entry_gperm[i][`GCR_GS_A]))) begin
        unaccessed_entry = 1'b1;
      end
    end
  end

  no_unaccessed_entry: assert property (@(posedge clk) disable iff (rst) !unaccessed_entry);

  // a napot first-stage leaf over a 4 KiB g-stage page is kept as a 4 KiB first-stage page
  logic napot_widened;

  always_comb begin
    napot_widened = 1'b0;
    for (int i = 0; i < L1_ENTRIES; i++) begin
      if (entry_valid[i] && entry_kind[i] == `GCR_KIND_VS && entry_s1size[i] == `GCR_SIZE_64K
          && entry_size[i] != `GCR_SIZE_64K) begin
        napot_widened = 1'b1;
      end
    end
  end

  napot_first_stage_own_page: assert property (@(posedge clk) disable iff (rst) !napot_widened);

  // quota and ownership of fills
  logic [6:0] fill_domain_count;
  logic [`GCR_QUOTA_W-1:0] fill_domain_quota;
  logic fill_evicts_other;

  always_comb begin
    fill_domain_count = '0;
    fill_evicts_other = 1'b0;
    for (int i = 0; i < L1_ENTRIES; i++) begin
      if (entry_valid[i] && entry_domain[i] == fill_domain) begin
        fill_domain_count = fill_domain_count + 7'd1;
      end
      if (fill_target[i] && entry_valid[i] && entry_domain[i] != fill_domain) begin
        fill_evicts_other = 1'b1;
      end
    end
    fill_domain_quota = '0;
    for (int d = 0; d < NDOMAINS; d++) begin
      if (fill_domain == d[TAG_W-1:0]) begin
        fill_domain_quota = quota[d*`GCR_QUOTA_W+:`GCR_QUOTA_W];
      end
    end
  end

  fill_one_entry: assert property (@(posedge clk) disable iff (rst)
    $onehot0(fill_target));
  fill_own_victim: assert property (@(posedge clk) disable iff (rst)
    !fill_evicts_other);
  fill_quota_zero: assert property (@(posedge clk) disable iff (rst)
    fill_target != '0 |-> fill_domain_quota != '0);
  fill_under_quota: assert property (@(posedge clk) disable iff (rst)
    fill_target != '0 && fill_free |-> fill_domain_count < fill_domain_quota);
  fill_replace_own: assert property (@(posedge clk) disable iff (rst)
    fill_target != '0 && !fill_free |-> (fill_target & entry_valid) != '0);

  // every accepted tag answered once
  logic [255:0] tag_open;

  always_ff @(posedge clk) begin
    if (rst) begin
      tag_open <= '0;
    end else begin
      if (s_req_valid && s_req_ready) begin
        tag_open[s_req[`GCR_XREQ_TAG]] <= 1'b1;
      end
      if (m_rsp_valid && m_rsp_ready) begin
        tag_open[m_rsp[`GCR_XRSP_TAG]] <= 1'b0;
      end
    end
  end

  tag_unique: assert property (@(posedge clk) disable iff (rst)
    s_req_valid && s_req_ready |-> !tag_open[s_req[`GCR_XREQ_TAG]]);
  tag_answered_once: assert property (@(posedge clk) disable iff (rst)
    m_rsp_valid && m_rsp_ready |-> tag_open[m_rsp[`GCR_XRSP_TAG]]);

  // fence marks of busy mshrs, by walk context with the address left out
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bit context_matches(logic [`GCR_FENCE_W-1:0] f, logic [`GCR_KIND_W-1:0] kind,
                                         logic [`GCR_ASID_W-1:0] asid, logic [`GCR_VMID_W-1:0] vmid,
                                         logic [`GCR_DOM_W-1:0] domain);
    bit asid_ok;
    bit vmid_eq;
    if (f[`GCR_FENCE_DONLY] && domain != f[`GCR_FENCE_DOM]) return 1'b0;
    asid_ok = !f[`GCR_FENCE_ASV] || asid == f[`GCR_FENCE_ASID];
    vmid_eq = vmid == f[`GCR_FENCE_VMID];
    case (f[`GCR_FENCE_TYPE])
      `GCR_FENCE_SFENCE: return kind == `GCR_KIND_S && asid_ok;
      `GCR_FENCE_VVMA: return kind == `GCR_KIND_VS && vmid_eq && asid_ok;
      default: return (kind == `GCR_KIND_VS || kind == `GCR_KIND_G) &&
          (!f[`GCR_FENCE_VMV] || vmid_eq);
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [`GCR_MSHRS-1:0] mark_now;

  always_comb begin
    for (int m = 0; m < `GCR_MSHRS; m++) begin
      mark_now[m] = flush_fence_valid && mshr_busy[m] &&
          context_matches(flush_fence, mshr_kind[m], mshr_asid[m], mshr_vmid[m],
                          stored_domain(mshr_domain[m]));
    end
  end

  // Constant-time releases. The deadline of every accepted tag is kept here from the policy
  // at acceptance; multi-cycle checks compare registered copies so every property is one cycle.
  logic [31:0] now;
  logic [255:0] tag_paced;
  logic [31:0] tag_due [256];
  logic [`GCR_DOM_W-1:0] req_domain;
  logic [`GCR_MSHRS-1:0] first_show;
  logic [`GCR_TAG_W-1:0] show_tag;
  logic [`GCR_DOM_W-1:0] show_domain;
  logic show_late;
  logic expect_overrun;
  logic [`GCR_DOM_W-1:0] expect_overrun_domain;
  logic [255:0] tag_late;
  logic [`GCR_DOM_W-1:0] tag_late_domain [256];
  logic [`GCR_TAG_W-1:0] take_tag;
  logic take_now;
  logic take_late;
  logic [`GCR_DOM_W-1:0] take_domain;
  logic ready_before;

  logic req_paced;
  logic [`GCR_CT_DL_W-1:0] req_deadline;

  assign req_domain = s_req[`GCR_XREQ_DOM];

  always_comb begin
    req_paced = 1'b0;
    req_deadline = '0;
    for (int d = 0; d < NDOMAINS; d++) begin
      if (req_domain == d[`GCR_DOM_W-1:0]) begin
        req_paced = ct_enable[d];
        req_deadline = ct_deadline[d*`GCR_CT_DL_W+:`GCR_CT_DL_W];
      end
    end
  end
  assign first_show = release_show & ~release_shown;
  assign show_tag = first_show[1] ? mshr_tag[1] : mshr_tag[0];
  assign show_domain = stored_domain(first_show[1] ? mshr_domain[1] : mshr_domain[0]);
  assign show_late = (now != tag_due[show_tag]) || m_rsp_blocked;

  // an overrun is counted when the late response leaves the port
  assign take_tag = m_rsp[`GCR_XRSP_TAG];
  assign take_now = m_rsp_valid && m_rsp_ready;
  assign take_late = take_now && (tag_late[take_tag] ||
      (first_show != '0 && show_late && show_tag == take_tag));
  assign take_domain = tag_late[take_tag] ? tag_late_domain[take_tag] : show_domain;

  always_ff @(posedge clk) begin
    if (rst) begin
      now <= '0;
      expect_overrun <= 1'b0;
      ready_before <= 1'b0;
      tag_late <= '0;
    end else begin
      now <= now + 32'd1;
      expect_overrun <= take_late;
      ready_before <= s_req_ready;
      if (s_req_valid && s_req_ready) tag_late[s_req[`GCR_XREQ_TAG]] <= 1'b0;
      if (first_show != '0 && show_late) tag_late[show_tag] <= 1'b1;
      if (take_now) tag_late[take_tag] <= 1'b0;
    end
    expect_overrun_domain <= take_domain;
    if (first_show != '0 && show_late) tag_late_domain[show_tag] <= show_domain;
    if (s_req_valid && s_req_ready) begin
      tag_paced[s_req[`GCR_XREQ_TAG]] <= req_paced;
      tag_due[s_req[`GCR_XREQ_TAG]] <= now + 32'(req_deadline);
    end
  end

  release_one_at_a_time: assert property (@(posedge clk) disable iff (rst)
    $onehot0(first_show));
  release_paced: assert property (@(posedge clk) disable iff (rst)
    first_show != '0 |-> tag_paced[show_tag]);
  release_not_early: assert property (@(posedge clk) disable iff (rst)
    first_show != '0 |-> now >= tag_due[show_tag]);
  release_flag: assert property (@(posedge clk) disable iff (rst)
    m_rsp_release == (first_show != '0 && now == tag_due[show_tag]));
  release_slot_kept: assert property (@(posedge clk) disable iff (rst)
    first_show != '0 && now == tag_due[show_tag] |-> !ready_before);
  // a release lands exactly on its deadline, or raises an overrun in the cycle after it leaves
  release_overrun: assert property (@(posedge clk) disable iff (rst)
    overrun_valid == expect_overrun);
  release_overrun_domain: assert property (@(posedge clk) disable iff (rst)
    overrun_valid |-> overrun_domain == expect_overrun_domain);

  // Held releases. A paced walk result stays with its mshr until the core takes it. A fence
  // that marks the mshr before the release cycle fetches it again; from the release cycle on
  // nothing fetches it again, and it counts as a held response from that cycle, or from its
  // arrival when it comes late.
  logic [31:0] release_at [`GCR_MSHRS];
  logic [`GCR_MSHRS-1:0] result_held;
  logic [`GCR_MSHRS-1:0] result_held_next;
  logic [`GCR_MSHRS-1:0] result_arrives;
  logic [`GCR_MSHRS-1:0] release_reached;
  logic [`GCR_MSHRS-1:0] release_taken;
  logic [`GCR_MSHRS-1:0] release_counts;
  logic [`GCR_MSHRS-1:0] refetch_expected;

  always_comb begin
    for (int m = 0; m < `GCR_MSHRS; m++) begin
      result_arrives[m] = rsp_hold && int'(rsp_index) == m;
      release_reached[m] = now >= release_at[m];
      release_taken[m] = take_now && result_held[m] && take_tag == mshr_tag[m];
      release_counts[m] = release_reached[m]
          && (result_arrives[m] || (result_held[m] && now == release_at[m]));
      refetch_expected[m] = result_held[m] && mark_now[m] && !release_reached[m];
      result_held_next[m] = !mshr_allocate[m]
          && (result_arrives[m] || (result_held[m] && !release_taken[m] && !refetch_expected[m]));
    end
  end

  always_ff @(posedge clk) begin
    if (rst) result_held <= '0;
    else result_held <= result_held_next;
    for (int m = 0; m < `GCR_MSHRS; m++) begin
      if (mshr_allocate[m]) release_at[m] <= now + 32'(req_deadline);
    end
  end

  release_offered_held: assert property (@(posedge clk) disable iff (rst)
    (release_show & ~(result_held & release_reached)) == '0);
  refetch_rule: assert property (@(posedge clk) disable iff (rst)
    release_refetch == refetch_expected);
  refetch_before_release: assert property (@(posedge clk) disable iff (rst)
    (release_refetch & release_reached) == '0);

  // A paced walk result held before its release cycle is offered exactly in that cycle
  // (deadline two or more), at the core port unless the other l1 holds it, except when the
  // core did not take this l1's response offered in the cycle before. A response that the
  // merge passed over does not delay the release. Age counts the cycles since acceptance
  // and stops at the deadline.
  logic offer_kept;

  always_ff @(posedge clk) begin
    offer_kept <= !rst && m_rsp_valid && m_rsp_offered && !m_rsp_ready;
  end

  for (genvar m = 0; m < `GCR_MSHRS; m++) begin : g_pace
    logic paced;
    logic [`GCR_CT_DL_W-1:0] deadline;
    logic [`GCR_CT_DL_W-1:0] age;
    logic past;
    logic in_time;
    logic [`GCR_XRSP_W-1:0] word;
    logic release_cycle;

    assign release_cycle = paced && age == deadline && !past;

    always_ff @(posedge clk) begin
      if (rst) begin
        paced <= 1'b0;
        in_time <= 1'b0;
      end else if (mshr_allocate[m]) begin
        paced <= req_paced && req_deadline >= 2;
        deadline <= req_deadline;
        age <= 1;
        past <= 1'b0;
        in_time <= 1'b0;
      end else begin
        if (age != deadline) age <= age + 1'b1;
        else past <= 1'b1;
        if (!mshr_busy[m]) paced <= 1'b0;
        if (rsp_hold && rsp_index == m[0] && age != deadline) begin
          in_time <= 1'b1;
          word <= rsp_word;
        end
        if (refetch_expected[m]) in_time <= 1'b0;
      end
    end

    release_not_before: assert property (@(posedge clk) disable iff (rst)
      paced && mshr_busy[m] && age != deadline |-> !release_show[m]);
    release_in_its_cycle: assert property (@(posedge clk) disable iff (rst)
      paced && mshr_busy[m] && release_cycle && in_time && !offer_kept |->
        release_show[m] && m_rsp_valid && m_rsp_release && m_rsp == word);
    release_at_core_port: assert property (@(posedge clk) disable iff (rst)
      paced && mshr_busy[m] && release_cycle && in_time && !offer_kept && !m_rsp_blocked |->
        m_rsp_offered && m_rsp_valid && m_rsp == word);
  end

  // Fence drain. A broadcast marks, for its own slot, every response produced for the core
  // (hit slot, return buffer, or a release from its release cycle, offered or not) that is
  // still held at the end of the broadcast cycle and matches the operation under the rule of
  // the specification. The slot's drain bit is high from the second cycle after the broadcast
  // until the core has taken every response marked for it. Responses are told apart by tag,
  // and the translation behind each is rebuilt here from the request, the hit entry and the
  // l2 response.
  function automatic bit mode_known(logic [`GCR_MODE_W-1:0] mode);
    return mode == `GCR_MODE_BARE || mode == `GCR_MODE_SV39 || mode == `GCR_MODE_SV48 ||
        mode == `GCR_MODE_SV57;
  endfunction

  logic [`GCR_HCTX_W-1:0] hit_translation;
  logic [`GCR_HCTX_W-1:0] push_translation;
  logic [`GCR_HCTX_W-1:0] release_translation [`GCR_MSHRS];
  logic [`GCR_HCTX_W-1:0] held_translation [`GCR_MSHRS];
  logic held_fault [`GCR_MSHRS];
  logic release_fault [`GCR_MSHRS];

  // the page number is the request address above the 4 KiB offset, and below the top bits
  // that only the canonical check reads
  logic [`GCR_VPN_W-1:0] request_page;
  logic [`GCR_VPN_W-1:0] mshr_page [`GCR_MSHRS];
  // only the size fields and the global bit of a result are read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [`GCR_VA_W-1:0] request_va;
  logic [`GCR_XRES_W-1:0] l2_result;
  logic [`GCR_S1PERM_W-1:0] l2_first_perm;
  /* verilator lint_on UNUSEDSIGNAL */

  assign request_va = s_req[`GCR_XREQ_VA];
  assign request_page = request_va[12+:`GCR_VPN_W];
  for (genvar m = 0; m < `GCR_MSHRS; m++) begin : g_mshr_page
    assign mshr_page[m] = mshr_va[m][12+:`GCR_VPN_W];
  end
  assign l2_result = s_l2rsp[`GCR_L2RSP_XRES];
  assign l2_first_perm = l2_result[`GCR_XRES_S1PERM];

  always_comb begin
    logic virt;
    logic [`GCR_MODE_W-1:0] first_mode;
    logic [`GCR_MODE_W-1:0] gstage_mode;
    logic [`GCR_PRIV_W-1:0] priv;
    logic [`GCR_DOM_W-1:0] domain;
    bit request_error;
    bit no_tables;
    virt = s_req[`GCR_XREQ_VIRT];
    first_mode = s_req[`GCR_XREQ_S1MODE];
    gstage_mode = s_req[`GCR_XREQ_GMODE];
    priv = s_req[`GCR_XREQ_PRIV];
    domain = s_req[`GCR_XREQ_DOM];
    request_error = int'(domain) >= NDOMAINS || priv == 2'd2 ||
        (priv != `GCR_PRIV_M && (!mode_known(first_mode) || (virt && !mode_known(gstage_mode))));
    no_tables = priv == `GCR_PRIV_M ||
        (first_mode == `GCR_MODE_BARE && (!virt || gstage_mode == `GCR_MODE_BARE));
    hit_translation = '0;
    hit_translation[`GCR_HCTX_PAGE] = !request_error && !no_tables;
    hit_translation[`GCR_HCTX_VPN] = request_page;
    hit_translation[`GCR_HCTX_KIND] = !virt ? `GCR_KIND_S
        : (first_mode == `GCR_MODE_BARE ? `GCR_KIND_G : `GCR_KIND_VS);
    hit_translation[`GCR_HCTX_ASID] = s_req[`GCR_XREQ_ASID];
    hit_translation[`GCR_HCTX_VMID] = s_req[`GCR_XREQ_VMID];
    hit_translation[`GCR_HCTX_DOM] = domain;
    for (int i = 0; i < L1_ENTRIES; i++) begin
      if (lookup_match[i]) begin
        hit_translation[`GCR_HCTX_SIZE] = entry_size[i];
        hit_translation[`GCR_HCTX_S1SIZE] = entry_s1size[i];
        hit_translation[`GCR_HCTX_GLOBAL] = entry_global[i];
      end
    end
  end

  function automatic logic [`GCR_HCTX_W-1:0] mshr_translation(logic m);
    mshr_translation = '0;
    mshr_translation[`GCR_HCTX_PAGE] = 1'b1;
    mshr_translation[`GCR_HCTX_VPN] = mshr_page[m];
    mshr_translation[`GCR_HCTX_KIND] = mshr_kind[m];
    mshr_translation[`GCR_HCTX_ASID] = mshr_asid[m];
    mshr_translation[`GCR_HCTX_VMID] = mshr_vmid[m];
    mshr_translation[`GCR_HCTX_DOM] = stored_domain(mshr_domain[m]);
    mshr_translation[`GCR_HCTX_SIZE] = l2_result[`GCR_XRES_SIZE];
    mshr_translation[`GCR_HCTX_S1SIZE] = l2_result[`GCR_XRES_S1SIZE];
    mshr_translation[`GCR_HCTX_GLOBAL] = l2_first_perm[`GCR_S1_G];
  endfunction

  assign push_translation = mshr_translation(s_l2rsp_mshr);

  // a late result counts in the cycle it arrives, before it is kept
  always_comb begin
    for (int m = 0; m < `GCR_MSHRS; m++) begin
      release_translation[m] = result_arrives[m] ? push_translation : held_translation[m];
      release_fault[m] = result_arrives[m] ? rsp_word[`GCR_XRSP_FAULT] : held_fault[m];
    end
  end

  // a paced result is kept with its mshr until its release
  always_ff @(posedge clk) begin
    for (int m = 0; m < `GCR_MSHRS; m++) begin
      if (rsp_hold && int'(rsp_index) == m) begin
        held_translation[m] <= push_translation;
        held_fault[m] <= rsp_word[`GCR_XRSP_FAULT];
      end
    end
  end

  logic [255:0] produced;
  logic [255:0] produced_next;
  logic [`GCR_HCTX_W-1:0] tag_translation [256];
  logic [255:0] tag_fault;
  logic [SLOTS-1:0] tag_marks [256];
  logic [SLOTS-1:0] tag_seen [256];

  always_comb begin
    produced_next = produced;
    if (hit_load) produced_next[s_req[`GCR_XREQ_TAG]] = 1'b1;
    if (held_push_valid) produced_next[held_push_tag] = 1'b1;
    for (int m = 0; m < `GCR_MSHRS; m++) begin
      if (release_counts[m]) produced_next[mshr_tag[m]] = 1'b1;
    end
    // a release can be taken in the cycle it starts to count
    if (m_rsp_valid && m_rsp_ready) produced_next[m_rsp[`GCR_XRSP_TAG]] = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      produced <= '0;
      for (int t = 0; t < 256; t++) begin
        tag_marks[t] <= '0;
        tag_seen[t] <= '0;
      end
    end else begin
      produced <= produced_next;
      for (int t = 0; t < 256; t++) begin
        automatic logic [`GCR_HCTX_W-1:0] translation = tag_translation[t];
        automatic bit fault = tag_fault[t];
        automatic logic [SLOTS-1:0] marks = produced[t] ? tag_marks[t] : '0;
        if (hit_load && t == int'(s_req[`GCR_XREQ_TAG])) begin
          translation = hit_translation;
          fault = hit_fault;
          marks = '0;
        end
        if (held_push_valid && t == int'(held_push_tag)) begin
          translation = push_translation;
          fault = rsp_word[`GCR_XRSP_FAULT];
          marks = '0;
        end
        for (int m = 0; m < `GCR_MSHRS; m++) begin
          if (release_counts[m] && t == int'(mshr_tag[m])) begin
            translation = release_translation[m];
            fault = release_fault[m];
            marks = '0;
          end
        end
        tag_translation[t] <= translation;
        tag_fault[t] <= fault;
        if (!produced_next[t]) begin
          tag_marks[t] <= '0;
          tag_seen[t] <= '0;
        end else begin
          if (flush_fence_valid && held_matches(flush_fence, translation, fault)) begin
            tag_marks[t] <= marks | flush_slot;
          end else begin
            tag_marks[t] <= marks;
          end
          tag_seen[t] <= marks;
        end
      end
    end
  end

  logic [SLOTS-1:0] drain_expected;

  always_comb begin
    drain_expected = '0;
    for (int t = 0; t < 256; t++) drain_expected |= tag_seen[t];
  end

  drain_only_marked: assert property (@(posedge clk) disable iff (rst)
    (fence_drain & ~drain_expected) == '0);
  drain_raised: assert property (@(posedge clk) disable iff (rst)
    (drain_expected & ~fence_drain) == '0);

  // Stale marks and fresh fills. A fence marks every busy mshr whose context it matches, and
  // a marked mshr accepts only a fill that entered its bank after the broadcast of the last
  // mark, told by the fence count that the response carries from its s1 cycle. The count
  // is rebuilt here at full width, which is exact while a response takes at most 32
  // cycles from s1 (asserted on the output queue of the bank).

  logic [31:0] broadcasts;
  logic [`GCR_MSHRS-1:0] stale_marked;
  logic [31:0] marked_after [`GCR_MSHRS];
  logic [31:0] rsp_s1_count;
  logic rsp_is_fill;
  logic rsp_expect_discard;

  logic [`GCR_EPOCH_W-1:0] rsp_age;
  assign rsp_age = broadcasts[`GCR_EPOCH_W-1:0] - s_l2rsp[`GCR_L2RSP_EPOCH];
  assign rsp_s1_count = broadcasts - 32'(rsp_age);
  assign rsp_is_fill = s_l2rsp[`GCR_L2RSP_WALK] && !s_l2rsp[`GCR_L2RSP_RETRY];
  assign rsp_expect_discard = !s_l2rsp[`GCR_L2RSP_RETRY] &&
      (stale_marked[s_l2rsp_mshr] || mark_now[s_l2rsp_mshr]) &&
      !(rsp_is_fill && !mark_now[s_l2rsp_mshr] && rsp_s1_count >= marked_after[s_l2rsp_mshr]);

  always_ff @(posedge clk) begin
    if (rst) begin
      broadcasts <= '0;
      stale_marked <= '0;
    end else begin
      if (flush_fence_valid) broadcasts <= broadcasts + 32'd1;
      for (int m = 0; m < `GCR_MSHRS; m++) begin
        if (mshr_allocate[m]) begin
          stale_marked[m] <= 1'b0;
        end else if (mark_now[m]) begin
          stale_marked[m] <= 1'b1;
          marked_after[m] <= broadcasts + 32'd1;
        end else if (m_l2req_valid[m] && m_l2req_ready[m]) begin
          // a request sent again after the mark is looked up behind the fence
          stale_marked[m] <= 1'b0;
        end else if (s_l2rsp_valid && s_l2rsp_mshr == m[0] && !mshr_resend[m]) begin
          stale_marked[m] <= 1'b0;
        end
      end
    end
  end

  stale_rule: assert property (@(posedge clk) disable iff (rst)
    s_l2rsp_valid |-> mshr_discarded[s_l2rsp_mshr] == rsp_expect_discard);
  // no response from an l2 hit or from a fill taken up to the broadcast reaches a marked mshr
  stale_no_old_fill: assert property (@(posedge clk) disable iff (rst)
    s_l2rsp_valid && !s_l2rsp[`GCR_L2RSP_RETRY] && stale_marked[s_l2rsp_mshr] && !mshr_discarded[s_l2rsp_mshr]
      |-> rsp_is_fill && rsp_s1_count >= marked_after[s_l2rsp_mshr]);

  // Discard hold. Two discards of the current request of a busy mshr, a fetch again of its
  // held release included, close the fence ports from the next cycle. A paced result held
  // with its mshr stops closing them in its release cycle, or in the cycle after a late
  // result arrives, whether the core takes it or not.
  logic [1:0] discards [`GCR_MSHRS];
  logic [1:0] discards_next [`GCR_MSHRS];
  logic [`GCR_MSHRS-1:0] discard_now;
  logic [`GCR_MSHRS-1:0] holds_next;
  logic hold_expected;

  always_comb begin
    for (int m = 0; m < `GCR_MSHRS; m++) begin
      discard_now[m] = (s_l2rsp_valid && int'(s_l2rsp_mshr) == m && rsp_expect_discard)
                     || refetch_expected[m];
      // an abandoned update of the request starts its count again
      if (mshr_allocate[m]) discards_next[m] = 2'd0;
      else if (s_l2rsp_valid && int'(s_l2rsp_mshr) == m && !s_l2rsp[`GCR_L2RSP_RETRY] &&
               !rsp_expect_discard && s_l2rsp[`GCR_XRES_URETRY]) discards_next[m] = 2'd0;
      else if (discard_now[m] && discards[m] != 2'd2) discards_next[m] = discards[m] + 2'd1;
      else discards_next[m] = discards[m];
      holds_next[m] = mshr_busy_next[m] && discards_next[m] == 2'd2
          && !(result_held_next[m] && release_at[m] <= now + 32'd1);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      hold_expected <= 1'b0;
      for (int m = 0; m < `GCR_MSHRS; m++) discards[m] <= 2'd0;
    end else begin
      hold_expected <= holds_next != '0;
      for (int m = 0; m < `GCR_MSHRS; m++) discards[m] <= discards_next[m];
    end
  end

  hold_counted: assert property (@(posedge clk) disable iff (rst)
    fence_hold == hold_expected);
  hold_busy: assert property (@(posedge clk) disable iff (rst)
    fence_hold |-> mshr_busy != '0);

  // Detach. A fence that marks an mshr detaches it until its next request: no response
  // that it takes fills, and every request offered from the mark on, the one waiting at
  // the mark and a grant in the mark cycle included, carries the detach and forced bits.
  logic [`GCR_MSHRS-1:0] detached;

  always_ff @(posedge clk) begin
    if (rst) begin
      detached <= '0;
    end else begin
      for (int m = 0; m < `GCR_MSHRS; m++) begin
        if (mshr_allocate[m]) detached[m] <= 1'b0;
        else if (mark_now[m]) detached[m] <= 1'b1;
      end
    end
  end

  detached_not_filled: assert property (@(posedge clk) disable iff (rst)
    fill_valid |-> !detached[s_l2rsp_mshr] && !s_l2rsp[`GCR_L2RSP_DETACH]);

  // A response that answers a request that is not detached, with a translation that does
  // not fault, is filled unless its domain has a zero quota, is flushed in that cycle, or
  // holds no entry and finds no free one under its quota.
  logic rsp_taken;
  logic fill_room;
  logic fill_domain_flushed;
  logic fill_expected;

  always_comb begin
    fill_domain_flushed = 1'b0;
    for (int d = 0; d < NDOMAINS; d++) begin
      if (fill_domain == d[TAG_W-1:0] && flush_domains[d]) fill_domain_flushed = 1'b1;
    end
  end

  assign rsp_taken = s_l2rsp_valid && !s_l2rsp[`GCR_L2RSP_RETRY] && !mshr_resend[s_l2rsp_mshr];
  assign fill_room = fill_domain_count != '0
                   || (!(&entry_valid) && fill_domain_count < fill_domain_quota);
  assign fill_expected = rsp_taken && !detached[s_l2rsp_mshr] && !s_l2rsp[`GCR_L2RSP_DETACH]
                       && !rsp_word[`GCR_XRSP_FAULT] && fill_domain_quota != '0
                       && !(flush_domain_valid && fill_domain_flushed) && fill_room;

  // The sampled reset is part of the property because disable iff sees reset as it is after
  // the edge, and the l1 ignores a response in the last cycle of a reset.
  fill_written: assert property (@(posedge clk) disable iff (rst)
    !rst && fill_expected |-> fill_target != '0);

  for (genvar m = 0; m < `GCR_MSHRS; m++) begin : g_detach
    // only the detach, forced and private bits are read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [`GCR_L2REQ_W-1:0] request;
    logic [`GCR_PACC_W-1:0] access;
    /* verilator lint_on UNUSEDSIGNAL */
    assign request = m_l2req[m*`GCR_L2REQ_W+:`GCR_L2REQ_W];
    assign access = request[`GCR_L2REQ_PACC];
    detach_sent: assert property (@(posedge clk) disable iff (rst)
      m_l2req_valid[m] |-> access[`GCR_PACC_DETACH] == (detached[m] || mark_now[m]));
    detach_forced: assert property (@(posedge clk) disable iff (rst)
      m_l2req_valid[m] && access[`GCR_PACC_DETACH] |->
        request[`GCR_L2REQ_FORCED] && access[`GCR_PACC_PRIVATE]);
  end

  // fault records follow a walk response of this l1
  logic walk_response_before;

  always_ff @(posedge clk) begin
    if (rst) walk_response_before <= 1'b0;
    else walk_response_before <= s_l2rsp_valid && s_l2rsp[`GCR_L2RSP_WALK] && !s_l2rsp[`GCR_L2RSP_RETRY];
  end

  fault_after_walk: assert property (@(posedge clk) disable iff (rst)
    fault_valid |-> walk_response_before);
  fault_record_core: assert property (@(posedge clk) disable iff (rst)
    fault_valid |-> fault_rec[`GCR_FREC_CORE] == CORE[`GCR_DOM_W-1:0]);
  fault_record_cause: assert property (@(posedge clk) disable iff (rst)
    fault_valid |-> fault_rec[`GCR_FREC_CAUSE] inside {5'd1, 5'd5, 5'd7, 5'd12, 5'd13, 5'd15, 5'd20, 5'd21, 5'd23});

endmodule

bind gcr_l1tlb gcr_l1tlb_chk #(
  .CORE      (CORE),
  .TLB       (TLB),
  .L1_ENTRIES(L1_ENTRIES),
  .NDOMAINS  (NDOMAINS),
  .NCORES    (NCORES)
) u_gcr_l1tlb_chk (
  .clk           (clk),
  .rst           (rst),
  .s_req_valid   (s_req_valid),
  .s_req_ready   (s_req_ready),
  .s_req         (s_req),
  .m_rsp_valid   (m_rsp_valid),
  .m_rsp_ready   (m_rsp_ready),
  .m_rsp_offered (m_rsp_offered),
  .m_rsp         (m_rsp),
  .m_l2req_valid (m_l2req_valid),
  .m_l2req_ready (m_l2req_ready),
  .m_l2req       (m_l2req),
  .s_l2rsp_valid (s_l2rsp_valid),
  .s_l2rsp_mshr  (s_l2rsp_mshr),
  .s_l2rsp       (s_l2rsp),
  .quota         (quota),
  .held_count    (held_count),
  .held_push     (rsp_push),
  .held_pop      (u_ret.held_pop),
  .mshr_busy     (mshr_busy),
  .mshr_forced   (mshr_forced_reg),
  .mshr_sent_forced(mshr_sent_forced),
  .fill_valid    (fill_valid),
  .mshr_flight   ({mshr_state_reg[1] == MSHR_FLIGHT, mshr_state_reg[0] == MSHR_FLIGHT}),
  .entry_valid   (u_cam.valid_reg),
  .entry_vpn     (u_cam.vpn_reg),
  .entry_kind    (u_cam.kind_reg),
  .entry_domain  (u_cam.domain_reg),
  .entry_asid    (u_cam.asid_reg),
  .entry_vmid    (u_cam.vmid_reg),
  .entry_global  (u_cam.global_reg),
  .entry_size    (u_cam.size_reg),
  .entry_s1size  (u_cam.s1size_reg),
  .entry_s1perm  (u_cam.s1perm_reg),
  .entry_gperm   (u_cam.gperm_reg),
  .fill_gstage_used((rsp_kind != `GCR_KIND_S) && (mshr_gstage_mode_reg[rsp_index] != `GCR_MODE_BARE)),
  .lookup_match  (u_cam.lookup_match),
  .fill_target   (u_cam.fill_target),
  .fill_free     (u_cam.use_free & ~u_cam.replace_duplicate),
  .fill_domain   (u_cam.fill_domain),
  .ct_enable        (ct_enable),
  .ct_deadline      (ct_deadline),
  .m_rsp_release    (m_rsp_release),
  .m_rsp_blocked    (m_rsp_blocked),
  .flush_fence_valid(flush_fence_valid),
  .flush_fence      (flush_fence),
  .flush_domain_valid(flush_domain_valid),
  .flush_domains    (flush_domains),
  .flush_slot       (flush_slot),
  .fence_drain      (fence_drain),
  .fence_hold       (fence_hold),
  .fault_valid      (fault_valid),
  .fault_rec        (fault_rec),
  .overrun_valid    (overrun_valid),
  .overrun_domain   (overrun_domain),
  .hit_load         (hit_load),
  .hit_fault        (immediate_rsp[`GCR_XRSP_FAULT]),
  .held_push_valid  (rsp_push),
  .held_push_tag    (mshr_tag_reg[rsp_index]),
  .release_show     (release_show),
  .release_shown    (mshr_shown_reg),
  .mshr_tag         (mshr_tag_reg),
  .mshr_domain      (mshr_domain_reg),
  .mshr_discarded   (discarded),
  .mshr_allocate    (mshr_allocate),
  .rsp_hold         (rsp_hold),
  .rsp_index        (rsp_index),
  .rsp_word         (rsp_word),
  .release_refetch  (release_refetch),
  .mshr_busy_next   ({state_next[1] != MSHR_IDLE, state_next[0] != MSHR_IDLE}),
  .mshr_kind        (mshr_kind_reg),
  .mshr_asid        (mshr_asid_reg),
  .mshr_vmid        (mshr_vmid_reg),
  .mshr_va          (mshr_va_reg),
  .mshr_resend      ({rsp_resend & (rsp_index == 1'b1), rsp_resend & (rsp_index == 1'b0)})
);
