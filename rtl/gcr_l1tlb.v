`include "gcr_defs.vh"

module gcr_l1tlb #(
    parameter CORE       = 0,
    parameter TLB        = 0,
    parameter L1_ENTRIES = 32,
    parameter NDOMAINS   = 16,
    parameter NCORES     = 8
) (
    input wire clk,
    input wire rst,

    // core request, steered by access type
    input  wire                      s_req_valid,
    output wire                      s_req_ready,
    input  wire [   `GCR_XREQ_W-1:0] s_req,
    input  wire [   `GCR_BANK_W-1:0] s_req_bank,
    input  wire [`GCR_SET_W_MAX-1:0] s_req_set,
    input  wire [ `GCR_KEYGEN_W-1:0] s_req_keygen,

    // response towards the per-core merge
    output wire                   m_rsp_valid,
    input  wire                   m_rsp_ready,
    input  wire                   m_rsp_offered,
    output wire [`GCR_XRSP_W-1:0] m_rsp,

    // one l2 request channel per mshr
    output wire [             `GCR_MSHRS-1:0] m_l2req_valid,
    input  wire [             `GCR_MSHRS-1:0] m_l2req_ready,
    output wire [`GCR_MSHRS*`GCR_L2REQ_W-1:0] m_l2req,

    // l2 responses, never refused
    input wire                    s_l2rsp_valid,
    input wire                    s_l2rsp_mshr,
    input wire [`GCR_L2RSP_W-1:0] s_l2rsp,

    // miss-table wake-ups, one per bank
    input wire [           `GCR_NBANKS-1:0] s_wake_valid,
    input wire [`GCR_NBANKS*`GCR_DOM_W-1:0] s_wake_domain,

    // flushes
    input wire                               flush_fence_valid,
    input wire [           `GCR_FENCE_W-1:0] flush_fence,
    input wire [NCORES*`GCR_FENCE_SLOTS-1:0] flush_slot,
    input wire                               flush_domain_valid,
    input wire [               NDOMAINS-1:0] flush_domains,

    // per-domain fill quota and constant-time policy
    input wire [   NDOMAINS*`GCR_QUOTA_W-1:0] quota,
    input wire [                NDOMAINS-1:0] ct_enable,
    input wire [   NDOMAINS*`GCR_CT_DL_W-1:0] ct_deadline,

    // constant-time releases shared with the other l1 of the core
    input  wire                               m_rsp_blocked,
    output wire                               m_rsp_release,
    input  wire [             `GCR_MSHRS-1:0] ct_peer_pending,
    input  wire [`GCR_MSHRS*`GCR_CT_DL_W-1:0] ct_peer_remain,
    output wire [             `GCR_MSHRS-1:0] ct_pending,
    output wire [`GCR_MSHRS*`GCR_CT_DL_W-1:0] ct_remain,

    // progress towards the fence unit, the drain per slot
    output wire [NCORES*`GCR_FENCE_SLOTS-1:0] fence_drain,
    output wire                               fence_hold,

    // events for the register file
    output wire                    fault_valid,
    output wire [`GCR_FREC_W-1:0]  fault_rec,
    output wire                    overrun_valid,
    output wire [  `GCR_DOM_W-1:0] overrun_domain
);

  localparam [`GCR_DOM_W-1:0] CORE_ID = CORE[`GCR_DOM_W-1:0];
  localparam TLB_ID = TLB[0];
  localparam [2:0] HELD_LIMIT = 3'd3;
  localparam EPOCH_W = `GCR_EPOCH_W;
  localparam [EPOCH_W-1:0] EPOCH_HALF_LESS = {1'b0, {(EPOCH_W - 1) {1'b1}}};
  localparam [15:0] DOMAIN_PRESENT = (NDOMAINS >= 16) ? 16'hffff : ((16'd1 << NDOMAINS) - 16'd1);
  localparam TAG_W = `GCR_DOMTAG_W(NDOMAINS);
  localparam SLOTS = NCORES * `GCR_FENCE_SLOTS;

  // a request address as an mshr keeps it: page number and page offset
  localparam OFFSET_W = 12;
  localparam ADDR_W = `GCR_VPN_W + OFFSET_W;
  localparam VA_HIGH_W = `GCR_VA_W - ADDR_W;

  // va bits that a leaf can map, the offset of a 256 TiB page
  localparam LEAF_VA_W = 48;

  // top bits of each mode's address range
  localparam SV39_VA_TOP = 38;
  localparam SV48_VA_TOP = 47;
  localparam SV57_VA_TOP = 56;
  localparam SV39X4_GPA_W = 41;
  localparam SV48X4_GPA_W = 50;
  localparam SV57X4_GPA_W = `GCR_GPA_W;

  // a stored domain tag at the width of the buses
  function automatic [`GCR_DOM_W-1:0] tag_domain;
    input [TAG_W-1:0] tag;
    begin
      tag_domain = {`GCR_DOM_W{1'b0}};
      tag_domain[TAG_W-1:0] = tag;
    end
  endfunction

  // mshr states
  localparam [2:0] MSHR_IDLE = 3'd0;
  localparam [2:0] MSHR_SEND = 3'd1;
  localparam [2:0] MSHR_FLIGHT = 3'd2;
  localparam [2:0] MSHR_WAIT = 3'd3;
  localparam [2:0] MSHR_HOLD = 3'd4;


  // request fields
  wire [ `GCR_TAG_W-1:0] req_tag;
  wire [  `GCR_VA_W-1:0] req_va;
  wire [ `GCR_ACC_W-1:0] req_access;
  wire [`GCR_PRIV_W-1:0] req_priv;
  wire                   req_virt;
  wire                   req_sum;
  wire                   req_mxr;
  wire                   req_gmxr;
  wire [`GCR_ASID_W-1:0] req_asid;
  wire [`GCR_VMID_W-1:0] req_vmid;
  wire [ `GCR_DOM_W-1:0] req_domain;
  wire [`GCR_MODE_W-1:0] req_first_mode;
  wire [ `GCR_PPN_W-1:0] req_first_ppn;
  wire [`GCR_MODE_W-1:0] req_gstage_mode;
  wire [ `GCR_PPN_W-1:0] req_gstage_ppn;
  wire                   req_adue;
  wire                   req_gadue;

  assign req_tag         = s_req[`GCR_XREQ_TAG];
  assign req_va          = s_req[`GCR_XREQ_VA];
  assign req_access      = s_req[`GCR_XREQ_ACC];
  assign req_priv        = s_req[`GCR_XREQ_PRIV];
  assign req_virt        = s_req[`GCR_XREQ_VIRT];
  assign req_sum         = s_req[`GCR_XREQ_SUM];
  assign req_mxr         = s_req[`GCR_XREQ_MXR];
  assign req_gmxr        = s_req[`GCR_XREQ_GMXR];
  assign req_asid        = s_req[`GCR_XREQ_ASID];
  assign req_vmid        = s_req[`GCR_XREQ_VMID];
  assign req_domain      = s_req[`GCR_XREQ_DOM];
  assign req_first_mode  = s_req[`GCR_XREQ_S1MODE];
  assign req_first_ppn   = s_req[`GCR_XREQ_S1PPN];
  assign req_gstage_mode = s_req[`GCR_XREQ_GMODE];
  assign req_gstage_ppn  = s_req[`GCR_XREQ_GPPN];
  assign req_adue        = s_req[`GCR_XREQ_ADUE];
  assign req_gadue       = s_req[`GCR_XREQ_GADUE];

  // translation mode and kind
  wire                   first_bare;
  wire                   first_known;
  wire                   gstage_bare;
  wire                   gstage_known;
  wire                   req_machine;
  wire                   req_bare;
  wire                   req_error;
  wire [`GCR_KIND_W-1:0] req_kind;

  assign first_bare = req_first_mode == `GCR_MODE_BARE;
  assign first_known  = first_bare
                      | (req_first_mode == `GCR_MODE_SV39)
                      | (req_first_mode == `GCR_MODE_SV48)
                      | (req_first_mode == `GCR_MODE_SV57);
  assign gstage_bare = req_gstage_mode == `GCR_MODE_BARE;
  assign gstage_known = gstage_bare
                      | (req_gstage_mode == `GCR_MODE_SV39)
                      | (req_gstage_mode == `GCR_MODE_SV48)
                      | (req_gstage_mode == `GCR_MODE_SV57);
  assign req_machine = req_priv == `GCR_PRIV_M;

  assign req_kind = ~req_virt ? `GCR_KIND_S : (first_bare ? `GCR_KIND_G : `GCR_KIND_VS);

  assign req_bare = req_machine | (first_bare & (~req_virt | gstage_bare));

  // priv 2 has no meaning here and is refused like a reserved mode
  assign req_error = ~DOMAIN_PRESENT[req_domain]
                   | (req_priv == 2'd2)
                   | (~req_machine & (~first_known | (req_virt & ~gstage_known)));

  // canonical va, or gpa range for kind g
  wire sv39_canonical;
  wire sv48_canonical;
  wire sv57_canonical;
  wire sv39x4_in_range;
  wire sv48x4_in_range;
  wire sv57x4_in_range;
  wire first_canonical;
  wire gpa_in_range;
  wire address_fault;

  assign sv39_canonical = (&req_va[`GCR_VA_W-1:SV39_VA_TOP]) | ~(|req_va[`GCR_VA_W-1:SV39_VA_TOP]);
  assign sv48_canonical = (&req_va[`GCR_VA_W-1:SV48_VA_TOP]) | ~(|req_va[`GCR_VA_W-1:SV48_VA_TOP]);
  assign sv57_canonical = (&req_va[`GCR_VA_W-1:SV57_VA_TOP]) | ~(|req_va[`GCR_VA_W-1:SV57_VA_TOP]);

  assign first_canonical = (req_first_mode == `GCR_MODE_SV57) ? sv57_canonical
                         : ((req_first_mode == `GCR_MODE_SV48) ? sv48_canonical : sv39_canonical);

  assign sv39x4_in_range = ~(|req_va[`GCR_VA_W-1:SV39X4_GPA_W]);
  assign sv48x4_in_range = ~(|req_va[`GCR_VA_W-1:SV48X4_GPA_W]);
  assign sv57x4_in_range = ~(|req_va[`GCR_VA_W-1:SV57X4_GPA_W]);

  assign gpa_in_range = (req_gstage_mode == `GCR_MODE_SV57) ? sv57x4_in_range
                      : ((req_gstage_mode == `GCR_MODE_SV48) ? sv48x4_in_range : sv39x4_in_range);

  assign address_fault = (req_kind == `GCR_KIND_G) ? ~gpa_in_range : ~first_canonical;

  // cam lookup
  wire                     lookup_needed;
  wire                     accept;
  wire                     lookup_hit;
  wire [   `GCR_PPN_W-1:0] lookup_ppn;
  wire [  `GCR_SIZE_W-1:0] lookup_size;
  wire [  `GCR_SIZE_W-1:0] lookup_s1size;
  wire [`GCR_S1PERM_W-1:0] lookup_s1perm;
  wire [ `GCR_GPERM_W-1:0] lookup_gperm;

  assign lookup_needed = ~req_error & ~req_bare & ~address_fault;

  // fill from the response path
  wire                    fill_valid;
  wire [  `GCR_VPN_W-1:0] fill_vpn;
  wire [ `GCR_KIND_W-1:0] fill_kind;
  wire [       TAG_W-1:0] fill_domain;
  wire [ `GCR_ASID_W-1:0] fill_asid;
  wire [ `GCR_VMID_W-1:0] fill_vmid;
  wire                    fill_gmxr;
  wire [`GCR_QUOTA_W-1:0] fill_quota;
  wire [ `GCR_XRES_W-1:0] rsp_result;

  // only the global bit is read here, the permissions are checked in gcr_l1rsp
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`GCR_S1PERM_W-1:0] rsp_s1perm;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rsp_result = s_l2rsp[`GCR_L2RSP_XRES];
  assign rsp_s1perm = rsp_result[`GCR_XRES_S1PERM];

  gcr_l1cam #(
      .L1_ENTRIES(L1_ENTRIES),
      .NDOMAINS  (NDOMAINS)
  ) u_cam (
      .clk               (clk),
      .rst               (rst),
      .lookup_valid      (accept & lookup_needed),
      .lookup_vpn        (req_va[ADDR_W-1:OFFSET_W]),
      .lookup_kind       (req_kind),
      .lookup_domain     (req_domain[TAG_W-1:0]),
      .lookup_asid       (req_asid),
      .lookup_vmid       (req_vmid),
      .lookup_gmxr       (req_gmxr),
      .lookup_hit        (lookup_hit),
      .lookup_ppn        (lookup_ppn),
      .lookup_size       (lookup_size),
      .lookup_s1size     (lookup_s1size),
      .lookup_s1perm     (lookup_s1perm),
      .lookup_gperm      (lookup_gperm),
      .fill_valid        (fill_valid),
      .fill_vpn          (fill_vpn),
      .fill_kind         (fill_kind),
      .fill_domain       (fill_domain),
      .fill_asid         (fill_asid),
      .fill_vmid         (fill_vmid),
      .fill_gmxr         (fill_gmxr),
      .fill_size         (rsp_result[`GCR_XRES_SIZE]),
      .fill_s1size       (rsp_result[`GCR_XRES_S1SIZE]),
      .fill_ppn          (rsp_result[`GCR_XRES_PPN]),
      .fill_s1perm       (rsp_result[`GCR_XRES_S1PERM]),
      .fill_gperm        (rsp_result[`GCR_XRES_GPERM]),
      .fill_quota        (fill_quota),
      .flush_fence_valid (flush_fence_valid),
      .flush_fence       (flush_fence),
      .flush_domain_valid(flush_domain_valid),
      .flush_domains     (flush_domains)
  );

  // hit permission check
  wire                    hit_first_fault;
  wire                    hit_gstage_fault;
  wire                    hit_first_ad;
  // every g-stage failure on a hit is walked again, so its reason is not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  wire                    hit_gstage_ad;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`GCR_CAUSE_W-1:0] hit_cause_access;
  wire [`GCR_CAUSE_W-1:0] hit_cause_page;
  wire [`GCR_CAUSE_W-1:0] hit_cause_guest;

  gcr_l1perm u_hit_perm (
      .access      (req_access),
      .priv        (req_priv),
      .sum         (req_sum),
      .mxr         (req_mxr),
      .gmxr        (req_gmxr),
      .check_first (req_kind != `GCR_KIND_G),
      .check_gstage((req_kind != `GCR_KIND_S) & ~gstage_bare),
      .s1perm      (lookup_s1perm),
      .gperm       (lookup_gperm),
      .first_fault (hit_first_fault),
      .gstage_fault(hit_gstage_fault),
      .first_ad    (hit_first_ad),
      .gstage_ad   (hit_gstage_ad),
      .cause_access(hit_cause_access),
      .cause_page  (hit_cause_page),
      .cause_guest (hit_cause_guest)
  );

  // physical address, page offset bits taken from the va
  function [`GCR_PA_W-1:0] physical_address;
    input [`GCR_PPN_W-1:0] ppn;
    input [`GCR_SIZE_W-1:0] size;
    input [LEAF_VA_W-1:0] va;
    begin
      physical_address = {
        ppn[43:36],
        (size >= `GCR_SIZE_256T) ? va[47:39] : ppn[35:27],
        (size >= `GCR_SIZE_512G) ? va[38:30] : ppn[26:18],
        (size >= `GCR_SIZE_1G) ? va[29:21] : ppn[17:9],
        (size >= `GCR_SIZE_2M) ? va[20:16] : ppn[8:4],
        (size >= `GCR_SIZE_64K) ? va[15:12] : ppn[3:0],
        va[OFFSET_W-1:0]
      };
    end
  endfunction

  // A hit is re-sent as a forced walk for a g-stage failure, whose gpa the entry does not
  // hold, and for an a or d bit that the request lets the walk set. A first-stage failure
  // decides before the g stage.
  wire                   hit_first_update;
  wire                   hit_force;
  wire                   immediate;
  wire                   need_mshr;
  wire                   forced_walk;
  reg  [`GCR_XRSP_W-1:0] immediate_rsp;

  assign hit_first_update = hit_first_fault & hit_first_ad & req_adue;
  assign hit_force        = hit_first_fault ? hit_first_update : hit_gstage_fault;

  assign immediate   = ~lookup_needed | (lookup_hit & ~hit_force);
  assign need_mshr   = ~immediate;
  assign forced_walk = lookup_hit;

  always @(*) begin
    immediate_rsp                = {`GCR_XRSP_W{1'b0}};
    immediate_rsp[`GCR_XRSP_TAG] = req_tag;
    if (req_error) begin
      immediate_rsp[`GCR_XRSP_FAULT] = 1'b1;
      immediate_rsp[`GCR_XRSP_CAUSE] = hit_cause_access;
    end else if (req_bare) begin
      immediate_rsp[`GCR_XRSP_PA] = req_va[`GCR_PA_W-1:0];
    end else if (address_fault) begin
      immediate_rsp[`GCR_XRSP_FAULT] = 1'b1;
      if (req_kind == `GCR_KIND_G) begin
        immediate_rsp[`GCR_XRSP_CAUSE] = hit_cause_guest;
        immediate_rsp[`GCR_XRSP_GPA]   = req_va[`GCR_RSP_GPA_W-1:0];
      end else begin
        immediate_rsp[`GCR_XRSP_CAUSE] = hit_cause_page;
      end
    end else if (hit_first_fault) begin
      immediate_rsp[`GCR_XRSP_FAULT] = 1'b1;
      immediate_rsp[`GCR_XRSP_CAUSE] = hit_cause_page;
    end else begin
      immediate_rsp[`GCR_XRSP_PA] =
          physical_address(lookup_ppn, lookup_size, req_va[LEAF_VA_W-1:0]);
    end
  end


  // translation behind an immediate response, for the fence drain
  reg [`GCR_HCTX_W-1:0] hit_context;

  always @(*) begin
    hit_context                   = {`GCR_HCTX_W{1'b0}};
    hit_context[`GCR_HCTX_VPN]    = req_va[ADDR_W-1:OFFSET_W];
    hit_context[`GCR_HCTX_KIND]   = req_kind;
    hit_context[`GCR_HCTX_ASID]   = req_asid;
    hit_context[`GCR_HCTX_VMID]   = req_vmid;
    hit_context[`GCR_HCTX_DOM]    = req_domain;
    hit_context[`GCR_HCTX_SIZE]   = lookup_size;
    hit_context[`GCR_HCTX_S1SIZE] = lookup_s1size;
    hit_context[`GCR_HCTX_GLOBAL] = lookup_s1perm[`GCR_S1_G];
    hit_context[`GCR_HCTX_PAGE]   = ~req_error & ~req_bare;
  end

  // mshr state
  reg     [               2:0] mshr_state_reg      [0:`GCR_MSHRS-1];
  reg     [    `GCR_MSHRS-1:0] mshr_stale_reg;
  reg     [    `GCR_MSHRS-1:0] mshr_wake_reg;
  reg     [    `GCR_MSHRS-1:0] mshr_forced_reg;
  reg     [    `GCR_MSHRS-1:0] mshr_detach_reg;
  reg     [    `GCR_MSHRS-1:0] mshr_sent_detach_reg;
  reg     [               1:0] mshr_discard_reg    [0:`GCR_MSHRS-1];
  reg     [    `GCR_MSHRS-1:0] mshr_shown_reg;
  reg     [    `GCR_MSHRS-1:0] mshr_missed_reg;
  reg     [    `GCR_MSHRS-1:0] mshr_late_reg;
  reg     [       EPOCH_W-1:0] mshr_mark_epoch_reg [0:`GCR_MSHRS-1];
  reg     [    `GCR_MSHRS-1:0] mshr_aged_reg;
  reg     [   `GCR_XRSP_W-1:0] mshr_rsp_reg        [0:`GCR_MSHRS-1];
  reg     [   `GCR_SIZE_W-1:0] mshr_rsp_size_reg   [0:`GCR_MSHRS-1];
  reg     [   `GCR_SIZE_W-1:0] mshr_rsp_s1size_reg [0:`GCR_MSHRS-1];
  reg     [    `GCR_MSHRS-1:0] mshr_rsp_global_reg;
  reg     [    `GCR_TAG_W-1:0] mshr_tag_reg        [0:`GCR_MSHRS-1];
  reg     [        ADDR_W-1:0] mshr_va_reg         [0:`GCR_MSHRS-1];
  reg     [    `GCR_ACC_W-1:0] mshr_access_reg     [0:`GCR_MSHRS-1];
  reg     [   `GCR_PRIV_W-1:0] mshr_priv_reg       [0:`GCR_MSHRS-1];
  reg     [    `GCR_MSHRS-1:0] mshr_sum_reg;
  reg     [    `GCR_MSHRS-1:0] mshr_mxr_reg;
  reg     [    `GCR_MSHRS-1:0] mshr_gmxr_reg;
  reg     [    `GCR_MSHRS-1:0] mshr_adue_reg;
  reg     [    `GCR_MSHRS-1:0] mshr_gadue_reg;
  reg     [   `GCR_ASID_W-1:0] mshr_asid_reg       [0:`GCR_MSHRS-1];
  reg     [   `GCR_VMID_W-1:0] mshr_vmid_reg       [0:`GCR_MSHRS-1];
  reg     [         TAG_W-1:0] mshr_domain_reg     [0:`GCR_MSHRS-1];
  reg     [   `GCR_KIND_W-1:0] mshr_kind_reg       [0:`GCR_MSHRS-1];
  reg     [   `GCR_MODE_W-1:0] mshr_first_mode_reg [0:`GCR_MSHRS-1];
  reg     [    `GCR_PPN_W-1:0] mshr_first_ppn_reg  [0:`GCR_MSHRS-1];
  reg     [   `GCR_MODE_W-1:0] mshr_gstage_mode_reg[0:`GCR_MSHRS-1];
  reg     [    `GCR_PPN_W-1:0] mshr_gstage_ppn_reg [0:`GCR_MSHRS-1];
  reg     [   `GCR_BANK_W-1:0] mshr_bank_reg       [0:`GCR_MSHRS-1];
  reg     [`GCR_SET_W_MAX-1:0] mshr_set_reg        [0:`GCR_MSHRS-1];
  reg     [ `GCR_KEYGEN_W-1:0] mshr_keygen_reg     [0:`GCR_MSHRS-1];

  // wake-up for each mshr's own bank and domain
  reg     [    `GCR_MSHRS-1:0] wake_match;
  reg     [    `GCR_MSHRS-1:0] mshr_busy;
  reg     [    `GCR_MSHRS-1:0] mshr_held;
  reg     [    `GCR_MSHRS-1:0] grant;
  reg     [  `GCR_QUOTA_W-1:0] mshr_quota          [0:`GCR_MSHRS-1];
  integer                      m;
  integer                      d;

  always @(*) begin
    for (m = 0; m < `GCR_MSHRS; m = m + 1) begin
      wake_match[m] = s_wake_valid[mshr_bank_reg[m]]
                    & (s_wake_domain[mshr_bank_reg[m]*`GCR_DOM_W+:`GCR_DOM_W]
                       == tag_domain(mshr_domain_reg[m]));
      mshr_busy[m] = mshr_state_reg[m] != MSHR_IDLE;
      mshr_held[m] = mshr_state_reg[m] == MSHR_HOLD;
      grant[m] = (mshr_state_reg[m] == MSHR_SEND) & m_l2req_ready[m];
      mshr_quota[m] = {`GCR_QUOTA_W{1'b0}};
      for (d = 0; d < NDOMAINS; d = d + 1) begin
        mshr_quota[m] = mshr_quota[m]
                      | ({`GCR_QUOTA_W{mshr_domain_reg[m] == d[TAG_W-1:0]}}
                         & quota[d*`GCR_QUOTA_W+:`GCR_QUOTA_W]);
      end
    end
  end

  // fence against each mshr's walk context, the address left out; type 3 acts as type 2
  wire [`GCR_MSHRS-1:0] mshr_fence_match;
  wire [`GCR_MSHRS-1:0] fence_mark;
  wire [`GCR_FENCE_TYPE] fence_type_sent;
  wire [`GCR_FENCE_TYPE] fence_type;

  assign fence_type_sent = flush_fence[`GCR_FENCE_TYPE];
  assign fence_type = (fence_type_sent == 2'd3) ? `GCR_FENCE_GVMA : fence_type_sent;

  genvar g;
  generate
    for (g = 0; g < `GCR_MSHRS; g = g + 1) begin : g_fctx
      gcr_walk_fctx #(
          .TAG_W(TAG_W)
      ) u_fctx (
          .fence_type       (fence_type),
          .fence_asid_valid (flush_fence[`GCR_FENCE_ASV]),
          .fence_asid       (flush_fence[`GCR_FENCE_ASID]),
          .fence_vmid_valid (flush_fence[`GCR_FENCE_VMV]),
          .fence_vmid       (flush_fence[`GCR_FENCE_VMID]),
          .fence_domain     (flush_fence[`GCR_FENCE_DOM]),
          .fence_domain_only(flush_fence[`GCR_FENCE_DONLY]),
          .kind             (mshr_kind_reg[g]),
          .asid             (mshr_asid_reg[g]),
          .vmid             (mshr_vmid_reg[g]),
          .domain           (mshr_domain_reg[g]),
          .is_global        (1'b0),
          .match            (mshr_fence_match[g])
      );
    end
  endgenerate

  assign fence_mark = {`GCR_MSHRS{flush_fence_valid}} & mshr_fence_match;

  // Fence epoch, counted alike in every bank. A stale mshr keeps the epoch that follows
  // its last mark, and is aged once half the epoch range has passed since then, which
  // no response takes from s1 to here.
  reg [EPOCH_W-1:0] fence_epoch_reg;

  always @(posedge clk) begin
    if (rst) begin
      fence_epoch_reg <= {EPOCH_W{1'b0}};
    end else if (flush_fence_valid) begin
      fence_epoch_reg <= fence_epoch_reg + 1'b1;
    end
  end

  // constant-time release cycles
  wire [`GCR_MSHRS-1:0] mshr_allocate;
  wire [`GCR_MSHRS-1:0] mshr_open;
  wire [`GCR_MSHRS-1:0] mshr_paced;
  wire [`GCR_MSHRS-1:0] mshr_due;
  wire                  pace_blocked;

  assign mshr_open = mshr_busy & ~mshr_shown_reg;

  gcr_ctpace #(
      .NDOMAINS(NDOMAINS)
  ) u_pace (
      .clk            (clk),
      .rst            (rst),
      .ct_enable      (ct_enable),
      .ct_deadline    (ct_deadline),
      .request_domain (req_domain),
      .request_blocked(pace_blocked),
      .allocate       (mshr_allocate),
      .mshr_open      (mshr_open),
      .mshr_paced     (mshr_paced),
      .mshr_due       (mshr_due),
      .peer_pending   (ct_peer_pending),
      .peer_remain    (ct_peer_remain),
      .pending        (ct_pending),
      .remain         (ct_remain)
  );

  // Private requests: a forced walk, and the miss of a constant-time domain's request that
  // may update a or d, which then walks alone so that no other request shares its update.
  // A request sent detached is forced as well. A request that waits for its grant takes the
  // detach in the cycle of the mark, so that a grant in that cycle goes out detached.
  wire [`GCR_MSHRS-1:0] mshr_sending;
  wire [`GCR_MSHRS-1:0] mshr_send_detach;
  wire [`GCR_MSHRS-1:0] mshr_sent_forced;
  wire [`GCR_MSHRS-1:0] mshr_private;

  assign mshr_sending[0] = mshr_state_reg[0] == MSHR_SEND;
  assign mshr_sending[1] = mshr_state_reg[1] == MSHR_SEND;
  assign mshr_send_detach = mshr_sent_detach_reg | (mshr_sending & fence_mark);
  assign mshr_sent_forced = mshr_forced_reg | mshr_send_detach;
  assign mshr_private = mshr_sent_forced | (mshr_paced & (mshr_adue_reg | mshr_gadue_reg));

  // l2 response, checked against the request saved in its mshr
  wire                   rsp_index;
  wire                   rsp_active;
  wire                   rsp_retry;
  wire                   rsp_walk;
  wire                   rsp_stale;
  wire                   rsp_fresh;
  wire                   rsp_discard;
  wire                   rsp_resend;
  wire                   rsp_force;
  wire                   rsp_fill_ok;
  wire                   rsp_detached;
  wire                   rsp_accept;
  wire                   rsp_hold;
  wire                   rsp_push;
  wire [`GCR_KIND_W-1:0] rsp_kind;
  wire [     ADDR_W-1:0] rsp_va;
  wire [`GCR_XRSP_W-1:0] rsp_word;

  assign rsp_index  = s_l2rsp_mshr;
  assign rsp_active = s_l2rsp_valid & ~rst;
  assign rsp_retry  = s_l2rsp[`GCR_L2RSP_RETRY];
  assign rsp_walk   = s_l2rsp[`GCR_L2RSP_WALK];
  assign rsp_kind   = mshr_kind_reg[rsp_index];
  assign rsp_va     = mshr_va_reg[rsp_index];

  // a response in the flush cycle itself is treated as stale
  assign rsp_stale  = mshr_stale_reg[rsp_index] | fence_mark[rsp_index];

  // a fill that entered s1 after the last mark of its mshr is fresh
  wire [EPOCH_W-1:0] rsp_epoch = s_l2rsp[`GCR_L2RSP_EPOCH];
  reg [EPOCH_W-1:0] epoch_ahead[0:`GCR_MSHRS-1];
  reg [`GCR_MSHRS-1:0] mshr_fresh;

  always @(*) begin
    for (m = 0; m < `GCR_MSHRS; m = m + 1) begin
      epoch_ahead[m] = rsp_epoch - mshr_mark_epoch_reg[m];
      mshr_fresh[m]  = mshr_aged_reg[m] | ~epoch_ahead[m][EPOCH_W-1];
    end
  end

  assign rsp_fresh   = rsp_walk & mshr_fresh[rsp_index] & ~fence_mark[rsp_index];
  assign rsp_discard = rsp_stale & ~rsp_fresh;

  gcr_l1rsp #(
      .LEAF_VA_W(LEAF_VA_W)
  ) u_rsp (
      .result     (rsp_result),
      .walk       (rsp_walk),
      .tag        (mshr_tag_reg[rsp_index]),
      .va         (rsp_va[LEAF_VA_W-1:0]),
      .access     (mshr_access_reg[rsp_index]),
      .priv       (mshr_priv_reg[rsp_index]),
      .sum        (mshr_sum_reg[rsp_index]),
      .mxr        (mshr_mxr_reg[rsp_index]),
      .gmxr       (mshr_gmxr_reg[rsp_index]),
      .kind       (rsp_kind),
      .gstage_mode(mshr_gstage_mode_reg[rsp_index]),
      .adue       (mshr_adue_reg[rsp_index]),
      .gadue      (mshr_gadue_reg[rsp_index]),
      .private_walk(mshr_private[rsp_index]),
      .force_walk (rsp_force),
      .fill_ok    (rsp_fill_ok),
      .rsp_word   (rsp_word)
  );

  assign rsp_resend = rsp_retry | rsp_discard | rsp_force;
  assign rsp_accept = rsp_active & ~rsp_resend;
  assign rsp_hold   = rsp_accept & rsp_walk & mshr_paced[rsp_index];
  assign rsp_push   = rsp_accept & ~rsp_hold;
  // neither a detached mshr nor a detached response fills
  assign rsp_detached = mshr_detach_reg[rsp_index] | s_l2rsp[`GCR_L2RSP_DETACH];
  assign fill_valid = rsp_accept & rsp_fill_ok & ~rsp_detached;

  assign fill_vpn    = rsp_va[ADDR_W-1:OFFSET_W];
  assign fill_kind   = rsp_kind;
  assign fill_domain = mshr_domain_reg[rsp_index];
  assign fill_asid   = mshr_asid_reg[rsp_index];
  assign fill_vmid   = mshr_vmid_reg[rsp_index];
  assign fill_gmxr   = (rsp_kind != `GCR_KIND_S)
                     & (mshr_gstage_mode_reg[rsp_index] != `GCR_MODE_BARE)
                     & mshr_gmxr_reg[rsp_index];
  assign fill_quota  = mshr_quota[rsp_index];

  // return path: hit slot, return buffer and held releases towards the core
  wire                   hit_valid;
  wire                   hit_drain;
  wire [            1:0] held_count;
  wire [ `GCR_MSHRS-1:0] release_due;
  wire [ `GCR_MSHRS-1:0] release_show;
  wire [ `GCR_MSHRS-1:0] release_take;
  wire [ `GCR_MSHRS-1:0] release_late;
  wire [ `GCR_MSHRS-1:0] release_late_taken;
  wire                   hit_load;

  assign release_due = mshr_held & mshr_due;
  assign hit_load    = accept & immediate;

  // A release shown and still not taken is past its cycle, even when the merge passed it
  // over, so a release that falls due next goes ahead of it.
  wire [`GCR_MSHRS-1:0] release_past;

  assign release_past = mshr_missed_reg | mshr_shown_reg;

  // translations behind l2 responses, from the request kept in the mshr
  reg [             `GCR_HCTX_W-1:0] push_context;
  reg [`GCR_MSHRS*`GCR_HCTX_W-1:0] release_context;
  reg [             `GCR_HCTX_W-1:0] release_one;

  always @(*) begin
    push_context                   = {`GCR_HCTX_W{1'b0}};
    push_context[`GCR_HCTX_VPN]    = rsp_va[ADDR_W-1:OFFSET_W];
    push_context[`GCR_HCTX_KIND]   = rsp_kind;
    push_context[`GCR_HCTX_ASID]   = mshr_asid_reg[rsp_index];
    push_context[`GCR_HCTX_VMID]   = mshr_vmid_reg[rsp_index];
    push_context[`GCR_HCTX_DOM]    = tag_domain(mshr_domain_reg[rsp_index]);
    push_context[`GCR_HCTX_SIZE]   = rsp_result[`GCR_XRES_SIZE];
    push_context[`GCR_HCTX_S1SIZE] = rsp_result[`GCR_XRES_S1SIZE];
    push_context[`GCR_HCTX_GLOBAL] = rsp_s1perm[`GCR_S1_G];
    push_context[`GCR_HCTX_PAGE]   = 1'b1;
    for (m = 0; m < `GCR_MSHRS; m = m + 1) begin
      release_one                   = {`GCR_HCTX_W{1'b0}};
      release_one[`GCR_HCTX_VPN]    = mshr_va_reg[m][ADDR_W-1:OFFSET_W];
      release_one[`GCR_HCTX_KIND]   = mshr_kind_reg[m];
      release_one[`GCR_HCTX_ASID]   = mshr_asid_reg[m];
      release_one[`GCR_HCTX_VMID]   = mshr_vmid_reg[m];
      release_one[`GCR_HCTX_DOM]    = tag_domain(mshr_domain_reg[m]);
      release_one[`GCR_HCTX_SIZE]   = mshr_rsp_size_reg[m];
      release_one[`GCR_HCTX_S1SIZE] = mshr_rsp_s1size_reg[m];
      release_one[`GCR_HCTX_GLOBAL] = mshr_rsp_global_reg[m];
      release_one[`GCR_HCTX_PAGE]   = 1'b1;
      release_context[m*`GCR_HCTX_W+:`GCR_HCTX_W] = release_one;
    end
  end

  gcr_l1ret #(
      .SLOTS(SLOTS)
  ) u_ret (
      .clk              (clk),
      .rst              (rst),
      .hit_load         (hit_load),
      .hit_word         (immediate_rsp),
      .hit_context      (hit_context),
      .push             (rsp_push),
      .push_word        (rsp_word),
      .push_context     (push_context),
      .release_due      (release_due),
      .release_shown    (mshr_shown_reg),
      .release_late     (release_past),
      .release_word     ({mshr_rsp_reg[1], mshr_rsp_reg[0]}),
      .release_context  (release_context),
      .release_show     (release_show),
      .release_take     (release_take),
      .m_rsp_valid      (m_rsp_valid),
      .m_rsp_ready      (m_rsp_ready),
      .m_rsp_offered    (m_rsp_offered),
      .m_rsp            (m_rsp),
      .m_rsp_release    (m_rsp_release),
      .hit_valid        (hit_valid),
      .hit_drain        (hit_drain),
      .held_count       (held_count),
      .flush_fence_valid(flush_fence_valid),
      .flush_fence      (flush_fence),
      .flush_slot       (flush_slot),
      .fence_drain      (fence_drain)
  );

  // acceptance
  wire [`GCR_MSHRS-1:0] mshr_free;
  wire [           1:0] busy_count;

  assign mshr_free[0] = ~mshr_busy[0] | (rsp_push & (rsp_index == 1'b0));
  assign mshr_free[1] = ~mshr_busy[1] | (rsp_push & (rsp_index == 1'b1));
  assign busy_count = {1'b0, mshr_busy[0]} + {1'b0, mshr_busy[1]};

  assign s_req_ready = ~rst
                     & (|mshr_free)
                     & (({1'b0, busy_count} + {1'b0, held_count}) < HELD_LIMIT)
                     & (~hit_valid | hit_drain)
                     & ~pace_blocked;

  assign accept = s_req_valid & s_req_ready;

  assign mshr_allocate[0] = accept & need_mshr & mshr_free[0];
  assign mshr_allocate[1] = accept & need_mshr & ~mshr_free[0];

  // A held release that a fence reaches before its release cycle is fetched again. From
  // that cycle on it drains like any held response, whether or not the core has let it out.
  wire [`GCR_MSHRS-1:0] release_refetch;
  reg  [`GCR_MSHRS-1:0] due_next;

  assign release_refetch = fence_mark & mshr_held & ~mshr_due;

  always @(*) begin
    for (m = 0; m < `GCR_MSHRS; m = m + 1) begin
      due_next[m] = ct_remain[m*`GCR_CT_DL_W+:`GCR_CT_DL_W] <= {{(`GCR_CT_DL_W - 1) {1'b0}}, 1'b1};
    end
  end

  // mshr control
  reg [2:0] state_next  [0:`GCR_MSHRS-1];
  reg [1:0] discard_next[0:`GCR_MSHRS-1];
  reg [`GCR_MSHRS-1:0] stale_next;
  reg [`GCR_MSHRS-1:0] wake_next;
  reg [`GCR_MSHRS-1:0] forced_next;
  reg [`GCR_MSHRS-1:0] detach_next;
  reg [`GCR_MSHRS-1:0] sent_detach_next;
  reg [`GCR_MSHRS-1:0] discarded;
  reg [`GCR_MSHRS-1:0] update_retried;
  reg [`GCR_MSHRS-1:0] hold_next;

  always @(*) begin
    for (m = 0; m < `GCR_MSHRS; m = m + 1) begin
      state_next[m]  = mshr_state_reg[m];
      stale_next[m]  = mshr_stale_reg[m];
      wake_next[m]   = mshr_wake_reg[m];
      forced_next[m] = mshr_forced_reg[m];
      discarded[m]   = 1'b0;
      update_retried[m] = 1'b0;
      if (mshr_allocate[m]) begin
        state_next[m]  = MSHR_SEND;
        stale_next[m]  = 1'b0;
        wake_next[m]   = 1'b0;
        forced_next[m] = forced_walk;
      end else begin
        // a request sent in the flush cycle can still see the old translation
        if (grant[m]) begin
          stale_next[m] = fence_mark[m];
        end else if (fence_mark[m] & mshr_busy[m]) begin
          stale_next[m] = 1'b1;
        end

        case (mshr_state_reg[m])
          MSHR_SEND: begin
            if (grant[m]) begin
              state_next[m] = MSHR_FLIGHT;
              wake_next[m]  = wake_match[m];
            end
          end
          MSHR_FLIGHT: begin
            if (rsp_active & (rsp_index == m[0])) begin
              wake_next[m] = 1'b0;
              if (rsp_retry) begin
                state_next[m] = (mshr_wake_reg[m] | wake_match[m]) ? MSHR_SEND : MSHR_WAIT;
              end else if (rsp_resend) begin
                state_next[m] = MSHR_SEND;
              end else if (rsp_hold) begin
                state_next[m] = MSHR_HOLD;
                stale_next[m] = 1'b0;
              end else begin
                state_next[m] = MSHR_IDLE;
                stale_next[m] = 1'b0;
              end
              discarded[m] = ~rsp_retry & rsp_discard;
              update_retried[m] = ~rsp_retry & ~rsp_discard & rsp_result[`GCR_XRES_URETRY];
              if (~rsp_retry & ~rsp_discard & rsp_force) begin
                forced_next[m] = 1'b1;
              end
            end else if (wake_match[m]) begin
              wake_next[m] = 1'b1;
            end
          end
          MSHR_WAIT: begin
            if (wake_match[m]) begin
              state_next[m] = MSHR_SEND;
            end
          end
          MSHR_HOLD: begin
            if (release_refetch[m]) begin
              state_next[m] = MSHR_SEND;
              discarded[m]  = 1'b1;
            end else if (release_take[m]) begin
              state_next[m] = MSHR_IDLE;
            end
          end
          default: begin
          end
        endcase
      end

      // discards of the current request, counted to two. An abandoned update starts the
      // count again, so that another master's writes to a pte cannot keep the fence
      // ports closed.
      if (mshr_allocate[m] | update_retried[m]) begin
        discard_next[m] = 2'd0;
      end else if (discarded[m] & (mshr_discard_reg[m] != 2'd2)) begin
        discard_next[m] = mshr_discard_reg[m] + 2'd1;
      end else begin
        discard_next[m] = mshr_discard_reg[m];
      end
      // a paced request is answered in its release cycle, taken or not, and the hold is
      // registered, so it ends on the count of the cycle before
      hold_next[m] = (state_next[m] != MSHR_IDLE)
                   & ~((state_next[m] == MSHR_HOLD) & due_next[m])
                   & (discard_next[m] == 2'd2);

      // Detached from the stale mark until the next request. A request that waits for its
      // grant takes the detach at the mark as well.
      if (mshr_allocate[m]) begin
        detach_next[m] = 1'b0;
      end else begin
        detach_next[m] = mshr_detach_reg[m] | (fence_mark[m] & mshr_busy[m]);
      end
      if ((state_next[m] == MSHR_SEND) & (mshr_state_reg[m] != MSHR_SEND)) begin
        sent_detach_next[m] = detach_next[m];
      end else if (mshr_sending[m]) begin
        sent_detach_next[m] = mshr_sent_detach_reg[m] | detach_next[m];
      end else begin
        sent_detach_next[m] = mshr_sent_detach_reg[m];
      end
    end
  end

  always @(posedge clk) begin
    for (m = 0; m < `GCR_MSHRS; m = m + 1) begin
      if (rst) begin
        mshr_state_reg[m]   <= MSHR_IDLE;
        mshr_stale_reg[m]   <= 1'b0;
        mshr_wake_reg[m]    <= 1'b0;
        mshr_forced_reg[m]  <= 1'b0;
        mshr_detach_reg[m]  <= 1'b0;
        mshr_sent_detach_reg[m] <= 1'b0;
        mshr_discard_reg[m] <= 2'd0;
        mshr_shown_reg[m]   <= 1'b0;
        mshr_missed_reg[m]  <= 1'b0;
        mshr_late_reg[m]    <= 1'b0;
        mshr_aged_reg[m]    <= 1'b0;
        mshr_mark_epoch_reg[m] <= {EPOCH_W{1'b0}};
      end else begin
        mshr_state_reg[m]   <= state_next[m];
        mshr_stale_reg[m]   <= stale_next[m];
        mshr_wake_reg[m]    <= wake_next[m];
        mshr_forced_reg[m]  <= forced_next[m];
        mshr_detach_reg[m]  <= detach_next[m];
        mshr_sent_detach_reg[m] <= sent_detach_next[m];
        mshr_discard_reg[m] <= discard_next[m];
        // a release cycle that passes with the response absent or not offered is missed
        if (mshr_allocate[m]) begin
          mshr_shown_reg[m]  <= 1'b0;
          mshr_missed_reg[m] <= 1'b0;
          mshr_late_reg[m]   <= 1'b0;
        end else begin
          mshr_shown_reg[m]  <= mshr_shown_reg[m] | release_show[m];
          mshr_missed_reg[m] <= mshr_missed_reg[m]
                              | (mshr_paced[m] & mshr_busy[m] & mshr_due[m] & ~release_show[m]);
          mshr_late_reg[m]   <= mshr_late_reg[m] | release_late[m];
        end

        // epoch after the last mark, aged when the count reaches half its range
        if (fence_mark[m] & mshr_busy[m]) begin
          mshr_mark_epoch_reg[m] <= fence_epoch_reg + 1'b1;
          mshr_aged_reg[m]       <= 1'b0;
        end else if (flush_fence_valid
                     & (fence_epoch_reg - mshr_mark_epoch_reg[m] == EPOCH_HALF_LESS)) begin
          mshr_aged_reg[m] <= 1'b1;
        end
      end
    end
  end

  // mshr request copy and held release
  always @(posedge clk) begin
    for (m = 0; m < `GCR_MSHRS; m = m + 1) begin
      if (mshr_allocate[m]) begin
        mshr_tag_reg[m]         <= req_tag;
        mshr_va_reg[m]          <= req_va[ADDR_W-1:0];
        mshr_access_reg[m]      <= req_access;
        mshr_priv_reg[m]        <= req_priv;
        mshr_sum_reg[m]         <= req_sum;
        mshr_mxr_reg[m]         <= req_mxr;
        mshr_gmxr_reg[m]        <= req_gmxr;
        mshr_adue_reg[m]        <= req_adue;
        mshr_gadue_reg[m]       <= req_gadue;
        mshr_asid_reg[m]        <= req_asid;
        mshr_vmid_reg[m]        <= req_vmid;
        mshr_domain_reg[m]      <= req_domain[TAG_W-1:0];
        mshr_kind_reg[m]        <= req_kind;
        mshr_first_mode_reg[m]  <= req_first_mode;
        mshr_first_ppn_reg[m]   <= req_first_ppn;
        mshr_gstage_mode_reg[m] <= req_gstage_mode;
        mshr_gstage_ppn_reg[m]  <= req_gstage_ppn;
        mshr_bank_reg[m]        <= s_req_bank;
        mshr_set_reg[m]         <= s_req_set;
        mshr_keygen_reg[m]      <= s_req_keygen;
      end
      if (rsp_hold & (rsp_index == m[0])) begin
        mshr_rsp_reg[m]        <= rsp_word;
        mshr_rsp_size_reg[m]   <= rsp_result[`GCR_XRES_SIZE];
        mshr_rsp_s1size_reg[m] <= rsp_result[`GCR_XRES_S1SIZE];
        mshr_rsp_global_reg[m] <= rsp_s1perm[`GCR_S1_G];
      end
    end
  end

  // l2 requests, fields of an unused stage sent as zero so that misses coalesce
  reg [`GCR_MSHRS*`GCR_L2REQ_W-1:0] l2req;
  reg [           `GCR_L2REQ_W-1:0] l2req_one;
  reg [            `GCR_PACC_W-1:0] access_one;
  reg                               kind_first;
  reg                               kind_gstage;
  reg                               gstage_used;

  always @(*) begin
    for (m = 0; m < `GCR_MSHRS; m = m + 1) begin
      kind_first = mshr_kind_reg[m] != `GCR_KIND_G;
      kind_gstage = mshr_kind_reg[m] != `GCR_KIND_S;
      gstage_used = kind_gstage & (mshr_gstage_mode_reg[m] != `GCR_MODE_BARE);

      l2req_one = {`GCR_L2REQ_W{1'b0}};
      l2req_one[`GCR_CTX_VPN] = mshr_va_reg[m][ADDR_W-1:OFFSET_W];
      l2req_one[`GCR_CTX_KIND] = mshr_kind_reg[m];
      l2req_one[`GCR_CTX_ASID] = kind_first ? mshr_asid_reg[m] : {`GCR_ASID_W{1'b0}};
      l2req_one[`GCR_CTX_VMID] = kind_gstage ? mshr_vmid_reg[m] : {`GCR_VMID_W{1'b0}};
      l2req_one[`GCR_CTX_DOM] = tag_domain(mshr_domain_reg[m]);
      l2req_one[`GCR_CTX_GMXR] = gstage_used & mshr_gmxr_reg[m];
      l2req_one[`GCR_CTX_S1MODE] = kind_first ? mshr_first_mode_reg[m] : `GCR_MODE_BARE;
      l2req_one[`GCR_CTX_S1PPN] = kind_first ? mshr_first_ppn_reg[m] : {`GCR_PPN_W{1'b0}};
      l2req_one[`GCR_CTX_GMODE] = gstage_used ? mshr_gstage_mode_reg[m] : `GCR_MODE_BARE;
      l2req_one[`GCR_CTX_GPPN] = gstage_used ? mshr_gstage_ppn_reg[m] : {`GCR_PPN_W{1'b0}};
      l2req_one[`GCR_L2REQ_SET] = mshr_set_reg[m];
      l2req_one[`GCR_L2REQ_BANK] = mshr_bank_reg[m];
      l2req_one[`GCR_L2REQ_KEYGEN] = mshr_keygen_reg[m];
      l2req_one[`GCR_L2REQ_FORCED] = mshr_sent_forced[m];
      l2req_one[`GCR_L2REQ_CT] = mshr_paced[m];
      l2req_one[`GCR_L2REQ_SRC] = {CORE_ID, TLB_ID[0], m[0]};

      access_one = {`GCR_PACC_W{1'b0}};
      access_one[`GCR_PACC_ACC] = mshr_access_reg[m];
      access_one[`GCR_PACC_PRIV] = mshr_priv_reg[m];
      access_one[`GCR_PACC_SUM] = mshr_sum_reg[m];
      access_one[`GCR_PACC_MXR] = mshr_mxr_reg[m];
      access_one[`GCR_PACC_ADUE] = mshr_adue_reg[m];
      access_one[`GCR_PACC_GADUE] = mshr_gadue_reg[m];
      access_one[`GCR_PACC_PRIVATE] = mshr_private[m];
      access_one[`GCR_PACC_DETACH] = mshr_send_detach[m];
      l2req_one[`GCR_L2REQ_PACC] = access_one;
      l2req[m*`GCR_L2REQ_W+:`GCR_L2REQ_W] = l2req_one;
    end
  end

  assign m_l2req = l2req;

  assign m_l2req_valid[0] = ~rst & (mshr_state_reg[0] == MSHR_SEND);
  assign m_l2req_valid[1] = ~rst & (mshr_state_reg[1] == MSHR_SEND);

  // fence hold, registered
  reg hold_reg;

  always @(posedge clk) begin
    if (rst) begin
      hold_reg <= 1'b0;
    end else begin
      hold_reg <= |hold_next;
    end
  end

  assign fence_hold = hold_reg;

  // walk fault records and overruns
  reg                    fault_valid_reg;
  reg [ `GCR_FREC_W-1:0] fault_rec_reg;
  reg [ `GCR_FREC_W-1:0] fault_rec_next;
  reg                    overrun_valid_reg;
  reg [  `GCR_DOM_W-1:0] overrun_domain_reg;
  wire                   fault_now;

  assign fault_now = rsp_accept & rsp_walk & rsp_word[`GCR_XRSP_FAULT];

  // the va above the kept bits is the sign of a first-stage address and zero for a gpa
  always @(*) begin
    fault_rec_next                   = {`GCR_FREC_W{1'b0}};
    fault_rec_next[`GCR_FREC_CORE]   = CORE_ID;
    fault_rec_next[`GCR_FREC_DOM]    = tag_domain(mshr_domain_reg[rsp_index]);
    fault_rec_next[`GCR_FREC_CAUSE]  = rsp_word[`GCR_XRSP_CAUSE];
    fault_rec_next[`GCR_FREC_IMPL]   = rsp_word[`GCR_XRSP_IMPL];
    fault_rec_next[`GCR_FREC_VA]     = {
      {VA_HIGH_W{rsp_va[ADDR_W-1] & (rsp_kind != `GCR_KIND_G)}}, rsp_va
    };
    fault_rec_next[`GCR_FREC_GPA]    = rsp_word[`GCR_XRSP_GPA];
  end

  assign release_late = release_show & ~mshr_shown_reg
                      & (mshr_missed_reg | {`GCR_MSHRS{m_rsp_blocked}});

  // an overrun is raised in the cycle after the late response leaves the port
  assign release_late_taken = release_take & (mshr_late_reg | release_late);

  always @(posedge clk) begin
    if (rst) begin
      fault_valid_reg   <= 1'b0;
      overrun_valid_reg <= 1'b0;
    end else begin
      fault_valid_reg   <= fault_now;
      overrun_valid_reg <= |release_late_taken;
    end
  end

  always @(posedge clk) begin
    if (fault_now) begin
      fault_rec_reg <= fault_rec_next;
    end
    if (|release_late_taken) begin
      overrun_domain_reg <=
          tag_domain(release_late_taken[0] ? mshr_domain_reg[0] : mshr_domain_reg[1]);
    end
  end

  assign fault_valid    = fault_valid_reg;
  assign fault_rec      = fault_rec_reg;
  assign overrun_valid  = overrun_valid_reg;
  assign overrun_domain = overrun_domain_reg;

endmodule
