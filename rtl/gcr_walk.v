`include "gcr_defs.vh"

module gcr_walk #(
    parameter NDOMAINS = 16
) (
    input wire clk,
    input wire rst,

    // walk request and result
    input  wire                   s_walk_valid,
    output wire                   s_walk_ready,
    input  wire [`GCR_WREQ_W-1:0] s_walk_req,
    output wire                   m_wres_valid,
    input  wire                   m_wres_ready,
    output wire [`GCR_WRES_W-1:0] m_wres,

    // walk context for both walk caches
    output wire [`GCR_KIND_W-1:0] m_ctx_kind,
    output wire [`GCR_ASID_W-1:0] m_ctx_asid,
    output wire [`GCR_VMID_W-1:0] m_ctx_vmid,
    output wire [ `GCR_DOM_W-1:0] m_ctx_domain,
    output wire                   m_ctx_s1wide,
    output wire                   m_ctx_gwide,
    output wire                   m_ctx_gmxr,

    // progress and events
    output wire m_hold,
    output wire m_fence_wait,
    output wire m_ev_adwrite,
    output wire m_ev_adretry,

    // first-stage walk cache
    output wire                    m_slook_valid,
    input  wire                    m_slook_ready,
    output wire [ `GCR_VPN_W-10:0] m_slook_prefix,
    input  wire                    m_slook_rsp_valid,
    input  wire                    m_slook_hit,
    input  wire [`GCR_LEVEL_W-1:0] m_slook_level,
    input  wire                    m_slook_global,
    input  wire                    m_slook_gmxr,
    input  wire [  `GCR_PPN_W-1:0] m_slook_ppn,
    output wire                    m_sins_valid,
    input  wire                    m_sins_ready,
    output wire [ `GCR_VPN_W-10:0] m_sins_prefix,
    output wire [`GCR_LEVEL_W-1:0] m_sins_level,
    output wire                    m_sins_global,
    output wire                    m_sins_gmxr,
    output wire [  `GCR_PPN_W-1:0] m_sins_ppn,

    // g-stage walk cache
    output wire                    m_glook_valid,
    input  wire                    m_glook_ready,
    output wire [ `GCR_VPN_W-10:0] m_glook_prefix,
    input  wire                    m_glook_rsp_valid,
    input  wire                    m_glook_hit,
    input  wire [`GCR_LEVEL_W-1:0] m_glook_level,
    input  wire [  `GCR_PPN_W-1:0] m_glook_ppn,
    output wire                    m_gins_valid,
    input  wire                    m_gins_ready,
    output wire [ `GCR_VPN_W-10:0] m_gins_prefix,
    output wire [`GCR_LEVEL_W-1:0] m_gins_level,
    output wire                    m_gins_global,
    output wire [  `GCR_PPN_W-1:0] m_gins_ppn,

    // memory reads
    output wire                      m_ar_valid,
    input  wire                      m_ar_ready,
    output wire [     `GCR_PA_W-1:0] m_ar_addr,
    output wire                      m_ar_lock,
    input  wire                      m_r_valid,
    output wire                      m_r_ready,
    // bits 9:8 of a pte are left to software
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`GCR_PTE_WIDTH-1:0] m_r_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [               1:0] m_r_resp,

    // a/d writes, address and data in one handshake
    output wire                      m_aw_valid,
    input  wire                      m_aw_ready,
    output wire [     `GCR_PA_W-1:0] m_aw_addr,
    output wire [`GCR_PTE_WIDTH-1:0] m_aw_data,
    input  wire                      m_b_valid,
    output wire                      m_b_ready,
    input  wire [               1:0] m_b_resp,

    // fence broadcast
    input wire                    flush_fence_valid,
    // a stale mark ignores the fence address
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`GCR_FENCE_W-1:0] flush_fence
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam STATE_W = 4;
  localparam [STATE_W-1:0] ST_IDLE = 4'd0;
  localparam [STATE_W-1:0] ST_START = 4'd1;
  localparam [STATE_W-1:0] ST_S1_LOOKUP = 4'd2;
  localparam [STATE_W-1:0] ST_S1_LOOKUP_WAIT = 4'd3;
  localparam [STATE_W-1:0] ST_S1_ADDR = 4'd4;
  localparam [STATE_W-1:0] ST_G_START = 4'd5;
  localparam [STATE_W-1:0] ST_G_LOOKUP = 4'd6;
  localparam [STATE_W-1:0] ST_G_LOOKUP_WAIT = 4'd7;
  localparam [STATE_W-1:0] ST_G_ADDR = 4'd8;
  localparam [STATE_W-1:0] ST_READ = 4'd9;
  localparam [STATE_W-1:0] ST_READ_WAIT = 4'd10;
  localparam [STATE_W-1:0] ST_FINISH = 4'd11;
  localparam [STATE_W-1:0] ST_DONE = 4'd12;
  localparam [STATE_W-1:0] ST_UPDATE = 4'd13;
  localparam [STATE_W-1:0] ST_UPDATE_WAIT = 4'd14;
  localparam [STATE_W-1:0] ST_RESUME = 4'd15;

  // outcome of one a/d update
  localparam [1:0] UPD_OK = 2'd0;
  localparam [1:0] UPD_FAULT = 2'd1;

  // what the outstanding read fetches
  localparam PHASE_W = 2;
  localparam [PHASE_W-1:0] PH_S1 = 2'd0;
  localparam [PHASE_W-1:0] PH_G = 2'd1;
  localparam [PHASE_W-1:0] PH_PAD = 2'd2;

  localparam COUNT_W = 5;
  localparam PREFIX_W = `GCR_VPN_W - 9;
  localparam GPA_W = `GCR_PA_W;
  localparam TAG_W = `GCR_DOMTAG_W(NDOMAINS);

  // a stored domain tag at the width of the buses
  function automatic [`GCR_DOM_W-1:0] tag_domain;
    input [TAG_W-1:0] tag;
    begin
      tag_domain = {`GCR_DOM_W{1'b0}};
      tag_domain[TAG_W-1:0] = tag;
    end
  endfunction

  // request
  reg [    `GCR_VPN_W-1:0] vpn_reg;
  reg [   `GCR_KIND_W-1:0] kind_reg;
  reg [   `GCR_ASID_W-1:0] asid_reg;
  reg [   `GCR_VMID_W-1:0] vmid_reg;
  reg [         TAG_W-1:0] domain_reg;
  reg                      gmxr_reg;
  reg                      s1wide_reg;
  reg [    `GCR_PPN_W-1:0] s1root_reg;
  reg                      gwide_reg;
  reg                      gbare_reg;
  reg [    `GCR_PPN_W-1:0] groot_reg;
  reg                      ct_reg;
  reg [   `GCR_BANK_W-1:0] bank_reg;
  reg [ `GCR_MENTRY_W-1:0] entry_reg;
  reg [    `GCR_ACC_W-1:0] acc_reg;
  reg [   `GCR_PRIV_W-1:0] priv_reg;
  reg                      sum_reg;
  reg                      mxr_reg;
  reg                      adue_reg;
  reg                      gadue_reg;
  reg                      private_reg;

  // restarts of the current walk
  reg [               1:0] restarts_reg;
  reg                      hold_reg;

  // walk state
  reg [       STATE_W-1:0] state_reg;
  reg [       STATE_W-1:0] state_next;
  reg                      stale_reg;
  reg [       PHASE_W-1:0] phase_reg;
  reg [       PHASE_W-1:0] phase_next;
  reg [  `GCR_LEVEL_W-1:0] s1_level_reg;
  reg [  `GCR_LEVEL_W-1:0] s1_level_next;
  reg [    `GCR_PPN_W-1:0] s1_base_reg;
  reg [    `GCR_PPN_W-1:0] s1_base_next;
  reg                      s1_global_reg;
  reg                      s1_global_next;
  reg                      s1_gmxr_reg;
  reg                      s1_gmxr_next;
  reg [         GPA_W-1:0] gpa_reg;
  reg [         GPA_W-1:0] gpa_next;
  reg                      gpa_final_reg;
  reg                      gpa_final_next;
  reg [  `GCR_LEVEL_W-1:0] g_level_reg;
  reg [  `GCR_LEVEL_W-1:0] g_level_next;
  reg [    `GCR_PPN_W-1:0] g_base_reg;
  reg [    `GCR_PPN_W-1:0] g_base_next;
  reg [     `GCR_PA_W-1:0] rd_addr_reg;
  reg [     `GCR_PA_W-1:0] rd_addr_next;
  reg [       COUNT_W-1:0] rd_count_reg;
  reg [       COUNT_W-1:0] rd_count_next;

  // result
  reg [ `GCR_STATUS_W-1:0] res_status_reg;
  reg [ `GCR_STATUS_W-1:0] res_status_next;
  reg [    `GCR_PPN_W-1:0] res_ppn_reg;
  reg [    `GCR_PPN_W-1:0] res_ppn_next;
  reg [   `GCR_SIZE_W-1:0] res_size_reg;
  reg [   `GCR_SIZE_W-1:0] res_size_next;
  reg [   `GCR_SIZE_W-1:0] res_s1size_reg;
  reg [   `GCR_SIZE_W-1:0] res_s1size_next;
  reg [ `GCR_S1PERM_W-1:0] res_s1perm_reg;
  reg [ `GCR_S1PERM_W-1:0] res_s1perm_next;
  reg [  `GCR_GPERM_W-1:0] res_gperm_reg;
  reg [  `GCR_GPERM_W-1:0] res_gperm_next;
  reg [    `GCR_VPN_W-1:0] res_gpage_reg;
  reg [    `GCR_VPN_W-1:0] res_gpage_next;
  reg                      res_implicit_reg;
  reg                      res_implicit_next;
  reg                      res_s1valid_reg;
  reg                      res_s1valid_next;
  reg                      res_implw_reg;
  reg                      res_implw_next;
  reg                      res_abit_reg;
  reg                      res_abit_next;
  reg                      res_uretry_reg;
  reg                      res_uretry_next;

  // a/d update: the leaf, the bits it gets, and the g-stage leaf of the current vs pte page
  reg [`GCR_PTE_WIDTH-1:0] leaf_pte_reg;
  reg [`GCR_PTE_WIDTH-1:0] leaf_pte_next;
  reg [`GCR_PTE_WIDTH-1:0] leaf_set_reg;
  reg [`GCR_PTE_WIDTH-1:0] leaf_set_next;
  reg                      gwrite_reg;
  reg                      gwrite_next;
  reg                      s1_pass_reg;
  reg                      s1_pass_next;
  reg [     `GCR_PA_W-1:0] gleaf_addr_reg;
  reg [     `GCR_PA_W-1:0] gleaf_addr_next;
  reg [`GCR_PTE_WIDTH-1:0] gleaf_pte_reg;
  reg [`GCR_PTE_WIDTH-1:0] gleaf_pte_next;
  reg [  `GCR_LEVEL_W-1:0] gleaf_level_reg;
  reg [  `GCR_LEVEL_W-1:0] gleaf_level_next;

  // pending walk-cache inserts
  reg                      sins_pending_reg;
  reg                      sins_pending_next;
  reg [  `GCR_LEVEL_W-1:0] sins_level_reg;
  reg [  `GCR_LEVEL_W-1:0] sins_level_next;
  reg                      sins_global_reg;
  reg                      sins_global_next;
  reg                      sins_gmxr_reg;
  reg                      sins_gmxr_next;
  reg [    `GCR_PPN_W-1:0] sins_ppn_reg;
  reg [    `GCR_PPN_W-1:0] sins_ppn_next;
  reg                      gins_pending_reg;
  reg                      gins_pending_next;
  reg [      PREFIX_W-1:0] gins_prefix_reg;
  reg [      PREFIX_W-1:0] gins_prefix_next;
  reg [  `GCR_LEVEL_W-1:0] gins_level_reg;
  reg [  `GCR_LEVEL_W-1:0] gins_level_next;
  reg [    `GCR_PPN_W-1:0] gins_ppn_reg;
  reg [    `GCR_PPN_W-1:0] gins_ppn_next;

  // leaf page number: ppn with the low bits of a superpage or napot page taken from the page
  function [`GCR_PPN_W-1:0] leaf_page;
    input [`GCR_PPN_W-1:0] ppn;
    input [26:0] page;
    input [`GCR_LEVEL_W-1:0] level;
    input napot;
    begin
      case (level)
        2'd0:
        leaf_page = napot ? {ppn[`GCR_PPN_W-1:`GCR_NAPOT_BITS], page[`GCR_NAPOT_BITS-1:0]} : ppn;
        2'd1: leaf_page = {ppn[`GCR_PPN_W-1:9], page[8:0]};
        2'd2: leaf_page = {ppn[`GCR_PPN_W-1:18], page[17:0]};
        default: leaf_page = {ppn[`GCR_PPN_W-1:27], page[26:0]};
      endcase
    end
  endfunction

  // page size of a leaf
  function [`GCR_SIZE_W-1:0] leaf_size;
    input [`GCR_LEVEL_W-1:0] level;
    input napot;
    begin
      if (napot) leaf_size = `GCR_SIZE_64K;
      else if (level == 2'd0) leaf_size = `GCR_SIZE_4K;
      else leaf_size = {1'b0, level} + 3'd1;
    end
  endfunction

  // nine-bit table index of a level
  function [8:0] level_index;
    input [35:0] page;
    input [`GCR_LEVEL_W-1:0] level;
    begin
      case (level)
        2'd0: level_index = page[8:0];
        2'd1: level_index = page[17:9];
        2'd2: level_index = page[26:18];
        default: level_index = page[35:27];
      endcase
    end
  endfunction

  // mode decode
  wire                    kind_vs = (kind_reg == `GCR_KIND_VS);
  wire                    kind_g = (kind_reg == `GCR_KIND_G);
  // a bare g stage passes every gpa through unchanged
  wire                    two_stage = kind_vs && !gbare_reg;
  wire [`GCR_LEVEL_W-1:0] s1_top = s1wide_reg ? 2'd3 : 2'd2;
  wire [`GCR_LEVEL_W-1:0] g_top = gwide_reg ? 2'd3 : 2'd2;

  // full read count of a constant-time walk
  reg  [     COUNT_W-1:0] full_count;

  always @* begin
    if (two_stage) begin
      case ({
        s1wide_reg, gwide_reg
      })
        2'b00:   full_count = 5'd15;
        2'b01:   full_count = 5'd19;
        2'b10:   full_count = 5'd19;
        default: full_count = 5'd24;
      endcase
    end else if (kind_g) begin
      full_count = gwide_reg ? 5'd4 : 5'd3;
    end else begin
      full_count = s1wide_reg ? 5'd4 : 5'd3;
    end
  end

  // fence against the walk context
  wire fence_match;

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
      .kind             (kind_reg),
      .asid             (asid_reg),
      .vmid             (vmid_reg),
      .domain           (domain_reg),
      .is_global        (1'b0),
      .match            (fence_match)
  );

  // A result taken in the fence cycle has left; its fill is checked in the bank.
  wire handoff = m_wres_valid && m_wres_ready;
  wire fence_hit = flush_fence_valid && fence_match && (state_reg != ST_IDLE) && !handoff;

  // The pte comes straight from the r buffer register, or from the leaf register once an
  // update has landed. An exclusive read's changed value goes through the same checks.
  wire resume = (state_reg == ST_RESUME);
  wire [`GCR_PTE_WIDTH-1:0] pte_data = resume ? leaf_pte_reg : m_r_data;

  // pte fields
  wire [`GCR_PPN_W-1:0] pte_ppn = pte_data[`GCR_PTE_PPN];
  wire pte_r = pte_data[`GCR_PTE_R];
  wire pte_w = pte_data[`GCR_PTE_W];
  wire pte_x = pte_data[`GCR_PTE_X];
  wire pte_u = pte_data[`GCR_PTE_U];
  wire pte_g = pte_data[`GCR_PTE_G];
  wire pte_a = pte_data[`GCR_PTE_A];
  wire pte_d = pte_data[`GCR_PTE_D];
  wire pte_n = pte_data[`GCR_PTE_N];
  wire [`GCR_LEVEL_W-1:0] pte_level = (phase_reg == PH_G) ? g_level_reg : s1_level_reg;
  // the d update of a vs pte page's g-stage leaf checks that leaf at its own level
  wire [`GCR_LEVEL_W-1:0] check_level = gwrite_reg ? gleaf_level_reg : pte_level;

  // pte checks, the same for a read and for an exclusive read's changed value
  wire pte_leaf;
  wire s1_fault;
  wire g_fault;
  wire first_pass;
  wire first_ad;
  wire gstage_ad;
  wire recheck_ok;

  gcr_walk_pte u_pte (
      .pte        (pte_data),
      .level      (check_level),
      .final_gpa  (gpa_final_reg),
      .first_stage(phase_reg == PH_S1),
      .gleaf_write(gwrite_reg),
      .gmxr       (gmxr_reg),
      .access     (acc_reg),
      .priv       (priv_reg),
      .sum        (sum_reg),
      .mxr        (mxr_reg),
      .leaf       (pte_leaf),
      .s1_fault   (s1_fault),
      .g_fault    (g_fault),
      .first_pass (first_pass),
      .first_ad   (first_ad),
      .gstage_ad  (gstage_ad),
      .recheck_ok (recheck_ok)
  );

  // updates a private walk makes at this pte, and the d bit a store adds
  wire is_store = (acc_reg == `GCR_ACC_STORE);
  wire update_first = private_reg && adue_reg && first_ad && !resume;
  wire update_gread = private_reg && gadue_reg && !resume;
  wire update_gfinal = private_reg && gadue_reg && s1_pass_reg && gstage_ad && !resume;
  wire [`GCR_PTE_WIDTH-1:0] set_a = {
    {(`GCR_PTE_WIDTH - 1 - `GCR_PTE_A) {1'b0}}, 1'b1, {`GCR_PTE_A{1'b0}}
  };
  wire [`GCR_PTE_WIDTH-1:0] set_d = {
    {(`GCR_PTE_WIDTH - 1 - `GCR_PTE_D) {1'b0}}, 1'b1, {`GCR_PTE_D{1'b0}}
  };
  wire [`GCR_PTE_WIDTH-1:0] set_ad = set_a | (is_store ? set_d : {`GCR_PTE_WIDTH{1'b0}});

  // the vs leaf is written only through a g-stage leaf that grants w and has d
  wire gleaf_w = gleaf_pte_reg[`GCR_PTE_W];
  wire gleaf_d = gleaf_pte_reg[`GCR_PTE_D];

  // page numbers
  wire [`GCR_VPN_W-1:0] gpa_page = gpa_reg[49:12];
  wire [`GCR_PPN_W-1:0] s1_leaf_page = leaf_page(pte_ppn, vpn_reg[26:0], s1_level_reg, pte_n);
  wire [`GCR_PPN_W-1:0] g_leaf_page = leaf_page(pte_ppn, gpa_page[26:0], g_level_reg, pte_n);
  wire [`GCR_PA_W-1:0] s1_pte_addr = {
    s1_base_reg, level_index(vpn_reg[35:0], s1_level_reg), 3'b000
  };
  wire [10:0] g_top_index = gwide_reg ? gpa_page[37:27] : gpa_page[28:18];
  wire [`GCR_PA_W-1:0] g_root_addr = {g_base_reg[`GCR_PPN_W-1:2], g_top_index, 3'b000};
  wire [`GCR_PA_W-1:0] g_next_addr = {g_base_reg, level_index(gpa_page[35:0], g_level_reg), 3'b000};
  wire gpa_in_range = gwide_reg ? ~|gpa_reg[GPA_W-1:50] : ~|gpa_reg[GPA_W-1:41];
  wire [`GCR_SIZE_W-1:0] s1_leaf_size = leaf_size(s1_level_reg, pte_n);
  wire [`GCR_SIZE_W-1:0] g_leaf_size = leaf_size(g_level_reg, pte_n);
  wire [`GCR_SIZE_W-1:0] g_size = (res_s1size_reg < g_leaf_size && kind_vs) ? res_s1size_reg : g_leaf_size;
  // a napot first-stage leaf over a 4 KiB g page is kept as its own page only
  wire g_leaf_4k = (g_level_reg == 2'd0) && !pte_n;
  wire s1_napot_split = (res_s1size_reg == `GCR_SIZE_64K) && g_leaf_4k;
  wire [`GCR_SIZE_W-1:0] g_s1size =
      !kind_vs ? g_leaf_size : (s1_napot_split ? `GCR_SIZE_4K : res_s1size_reg);
  // a guest-page fault carries the offset of its gpa in the ppn field
  wire [`GCR_PPN_W-1:0] gpf_offset = {{(`GCR_PPN_W - 12) {1'b0}}, gpa_reg[11:0]};

  // a/d update sequencer
  wire update_start = (state_reg == ST_UPDATE) && !stale_reg;
  wire update_busy;
  wire update_done;
  wire [1:0] update_outcome;
  wire [`GCR_PTE_WIDTH-1:0] update_value;
  wire update_ar_valid;
  wire [`GCR_PA_W-1:0] update_ar_addr;
  wire update_r_ready;
  wire update_write_out;

  gcr_walk_ad u_ad (
      .clk         (clk),
      .rst         (rst),
      .s_start     (update_start),
      .s_addr      (gwrite_reg ? gleaf_addr_reg : rd_addr_reg),
      .s_value     (gwrite_reg ? gleaf_pte_reg : leaf_pte_reg),
      .s_set       (gwrite_reg ? (set_a | set_d) : leaf_set_reg),
      .stale       (stale_reg),
      .recheck_ok  (recheck_ok),
      .m_busy      (update_busy),
      .m_done      (update_done),
      .m_outcome   (update_outcome),
      .m_value     (update_value),
      .m_ar_valid  (update_ar_valid),
      .m_ar_ready  (m_ar_ready),
      .m_ar_addr   (update_ar_addr),
      .m_r_valid   (m_r_valid),
      .m_r_ready   (update_r_ready),
      .m_r_data    (m_r_data),
      .m_r_resp    (m_r_resp),
      .m_aw_valid  (m_aw_valid),
      .m_aw_ready  (m_aw_ready),
      .m_aw_addr   (m_aw_addr),
      .m_aw_data   (m_aw_data),
      .m_b_valid   (m_b_valid),
      .m_b_ready   (m_b_ready),
      .m_b_resp    (m_b_resp),
      .m_write_out (update_write_out),
      .m_ev_adwrite(m_ev_adwrite),
      .m_ev_adretry(m_ev_adretry)
  );

  // an ordinary read fails on slverr or decerr only
  wire r_error = m_r_resp[1] && !resume;
  wire r_taken = m_r_valid || resume;

  always @* begin
    state_next        = state_reg;
    phase_next        = phase_reg;
    s1_level_next     = s1_level_reg;
    s1_base_next      = s1_base_reg;
    s1_global_next    = s1_global_reg;
    s1_gmxr_next      = s1_gmxr_reg;
    gpa_next          = gpa_reg;
    gpa_final_next    = gpa_final_reg;
    g_level_next      = g_level_reg;
    g_base_next       = g_base_reg;
    rd_addr_next      = rd_addr_reg;
    rd_count_next     = rd_count_reg;
    res_status_next   = res_status_reg;
    res_ppn_next      = res_ppn_reg;
    res_size_next     = res_size_reg;
    res_s1size_next   = res_s1size_reg;
    res_s1perm_next   = res_s1perm_reg;
    res_gperm_next    = res_gperm_reg;
    res_gpage_next    = res_gpage_reg;
    res_implicit_next = res_implicit_reg;
    res_s1valid_next  = res_s1valid_reg;
    res_implw_next    = res_implw_reg;
    res_abit_next     = res_abit_reg;
    res_uretry_next   = res_uretry_reg;
    leaf_pte_next     = leaf_pte_reg;
    leaf_set_next     = leaf_set_reg;
    gwrite_next       = gwrite_reg;
    s1_pass_next      = s1_pass_reg;
    gleaf_addr_next   = gleaf_addr_reg;
    gleaf_pte_next    = gleaf_pte_reg;
    gleaf_level_next  = gleaf_level_reg;
    sins_pending_next = sins_pending_reg && !m_sins_ready;
    sins_level_next   = sins_level_reg;
    sins_global_next  = sins_global_reg;
    sins_gmxr_next    = sins_gmxr_reg;
    sins_ppn_next     = sins_ppn_reg;
    gins_pending_next = gins_pending_reg && !m_gins_ready;
    gins_prefix_next  = gins_prefix_reg;
    gins_level_next   = gins_level_reg;
    gins_ppn_next     = gins_ppn_reg;

    case (state_reg)
      ST_IDLE: begin
        if (s_walk_valid) begin
          state_next = ST_START;
        end
      end

      // first attempt and every restart
      ST_START: begin
        rd_count_next = {COUNT_W{1'b0}};
        s1_global_next = 1'b0;
        s1_gmxr_next = 1'b0;
        res_status_next = `GCR_ST_OK;
        res_ppn_next = {`GCR_PPN_W{1'b0}};
        res_size_next = `GCR_SIZE_4K;
        res_s1size_next = `GCR_SIZE_4K;
        res_s1perm_next = {`GCR_S1PERM_W{1'b0}};
        res_gperm_next = {`GCR_GPERM_W{1'b0}};
        res_gpage_next = {`GCR_VPN_W{1'b0}};
        res_implicit_next = 1'b0;
        res_s1valid_next = 1'b0;
        res_implw_next = 1'b0;
        res_abit_next = 1'b0;
        res_uretry_next = 1'b0;
        gwrite_next = 1'b0;
        s1_pass_next = 1'b1;
        // padding target of a walk that ends before its first read
        rd_addr_next      = two_stage || kind_g ? {groot_reg[`GCR_PPN_W-1:2], 14'h0000} : {s1root_reg, 12'h000};
        if (kind_g) begin
          gpa_next       = {{(GPA_W - `GCR_VPN_W - 12) {1'b0}}, vpn_reg, 12'h000};
          gpa_final_next = 1'b1;
          state_next     = ST_G_START;
        end else if (ct_reg) begin
          s1_level_next = s1_top;
          s1_base_next  = s1root_reg;
          state_next    = ST_S1_ADDR;
        end else begin
          state_next = ST_S1_LOOKUP;
        end
      end

      ST_S1_LOOKUP: begin
        if (stale_reg) begin
          state_next = ST_START;
        end else if (m_slook_ready) begin
          state_next = ST_S1_LOOKUP_WAIT;
        end
      end

      // a stale walk leaves without its lookup answer, so every restart without a
      // read in flight begins two cycles after the fence
      ST_S1_LOOKUP_WAIT: begin
        if (stale_reg) begin
          state_next = ST_START;
        end else if (m_slook_rsp_valid) begin
          if (m_slook_hit) begin
            s1_level_next  = m_slook_level - 2'd1;
            s1_base_next   = m_slook_ppn;
            s1_global_next = m_slook_global;
            s1_gmxr_next   = m_slook_gmxr;
          end else begin
            s1_level_next = s1_top;
            s1_base_next  = s1root_reg;
          end
          state_next = ST_S1_ADDR;
        end
      end

      // first-stage pte address, through the g stage for kind vs
      ST_S1_ADDR: begin
        if (stale_reg) begin
          state_next = ST_START;
        end else if (two_stage) begin
          gpa_next       = s1_pte_addr;
          gpa_final_next = 1'b0;
          state_next     = ST_G_START;
        end else begin
          rd_addr_next = s1_pte_addr;
          phase_next   = PH_S1;
          state_next   = ST_READ;
        end
      end

      // g-stage translation of gpa_reg
      ST_G_START: begin
        if (stale_reg) begin
          state_next = ST_START;
        end else if (!gpa_in_range) begin
          res_status_next   = `GCR_ST_GPF;
          res_ppn_next      = gpf_offset;
          res_gpage_next    = gpa_reg[49:12];
          res_implicit_next = !gpa_final_reg;
          res_s1valid_next  = gpa_final_reg && kind_vs;
          state_next        = ST_FINISH;
        end else if (ct_reg) begin
          g_level_next = g_top;
          g_base_next  = groot_reg;
          state_next   = ST_G_ADDR;
        end else begin
          state_next = ST_G_LOOKUP;
        end
      end

      ST_G_LOOKUP: begin
        if (stale_reg) begin
          state_next = ST_START;
        end else if (m_glook_ready) begin
          state_next = ST_G_LOOKUP_WAIT;
        end
      end

      ST_G_LOOKUP_WAIT: begin
        if (stale_reg) begin
          state_next = ST_START;
        end else if (m_glook_rsp_valid) begin
          if (m_glook_hit) begin
            g_level_next = m_glook_level - 2'd1;
            g_base_next  = m_glook_ppn;
          end else begin
            g_level_next = g_top;
            g_base_next  = groot_reg;
          end
          state_next = ST_G_ADDR;
        end
      end

      ST_G_ADDR: begin
        if (stale_reg) begin
          state_next = ST_START;
        end else begin
          rd_addr_next = (g_level_reg == g_top) ? g_root_addr : g_next_addr;
          phase_next   = PH_G;
          state_next   = ST_READ;
        end
      end

      ST_READ: begin
        if (stale_reg) begin
          state_next = ST_START;
        end else if (m_ar_ready) begin
          rd_count_next = rd_count_reg + 1'b1;
          state_next    = ST_READ_WAIT;
        end
      end

      // pte checks straight from the r buffer register, or on the leaf an update wrote
      ST_READ_WAIT, ST_RESUME: begin
        if (r_taken) begin
          if (stale_reg) begin
            state_next = ST_START;
          end else if (phase_reg == PH_PAD) begin
            state_next = ST_FINISH;
          end else if (r_error) begin
            res_status_next  = `GCR_ST_AF;
            res_s1valid_next = (phase_reg == PH_G) && gpa_final_reg && kind_vs;
            state_next       = ST_FINISH;
          end else if (phase_reg == PH_S1) begin
            if (s1_fault) begin
              res_status_next = `GCR_ST_PF;
              state_next      = ST_FINISH;
            end else if (!pte_leaf) begin
              sins_pending_next = !fence_hit;
              sins_level_next   = s1_level_reg;
              sins_global_next  = s1_global_reg || pte_g;
              sins_gmxr_next    = s1_gmxr_reg;
              sins_ppn_next     = pte_ppn;
              s1_global_next    = s1_global_reg || pte_g;
              s1_level_next     = s1_level_reg - 2'd1;
              s1_base_next      = pte_ppn;
              state_next        = ST_S1_ADDR;
            end else begin
              res_s1perm_next  = {pte_d, pte_a, s1_global_reg || pte_g, pte_u, pte_x, pte_w, pte_r};
              res_s1size_next  = s1_leaf_size;
              res_s1valid_next = 1'b1;
              s1_pass_next     = first_pass;
              leaf_pte_next    = pte_data;
              leaf_set_next    = set_ad;
              if (update_first && two_stage && (!gleaf_w || (!gleaf_d && !gadue_reg))) begin
                // the implicit write of the vs leaf is denied at the g stage
                res_status_next   = `GCR_ST_GPF;
                res_ppn_next      = gpf_offset;
                res_gpage_next    = gpa_reg[49:12];
                res_implicit_next = 1'b1;
                res_implw_next    = 1'b1;
                res_s1perm_next   = {`GCR_S1PERM_W{1'b0}};
                res_s1size_next   = `GCR_SIZE_4K;
                res_s1valid_next  = 1'b0;
                state_next        = ST_FINISH;
              end else if (update_first) begin
                gwrite_next = two_stage && !gleaf_d;
                state_next  = ST_UPDATE;
              end else if (two_stage && pte_a) begin
                gpa_next       = {s1_leaf_page, 12'h000};
                gpa_final_next = 1'b1;
                state_next     = ST_G_START;
              end else if (kind_vs) begin
                // a vs leaf with a clear a bit ends a two-stage walk before the g stage
                res_ppn_next   = s1_leaf_page;
                res_size_next  = s1_leaf_size;
                res_gperm_next = two_stage ? {`GCR_GPERM_W{1'b0}} : {`GCR_GPERM_W{1'b1}};
                res_gpage_next = s1_leaf_page[`GCR_VPN_W-1:0];
                state_next     = ST_FINISH;
              end else begin
                res_ppn_next  = s1_leaf_page;
                res_size_next = s1_leaf_size;
                state_next    = ST_FINISH;
              end
            end
          end else begin
            if (g_fault) begin
              res_status_next   = `GCR_ST_GPF;
              res_ppn_next      = gpf_offset;
              res_gpage_next    = gpa_reg[49:12];
              res_implicit_next = !gpa_final_reg;
              res_s1valid_next  = gpa_final_reg && kind_vs;
              state_next        = ST_FINISH;
            end else if (!pte_leaf) begin
              gins_pending_next = !fence_hit;
              gins_prefix_next  = gpa_reg[49:21];
              gins_level_next   = g_level_reg;
              gins_ppn_next     = pte_ppn;
              g_level_next      = g_level_reg - 2'd1;
              g_base_next       = pte_ppn;
              state_next        = ST_G_ADDR;
            end else if (!gpa_final_reg && !pte_a && update_gread) begin
              leaf_pte_next = pte_data;
              leaf_set_next = set_a;
              state_next    = ST_UPDATE;
            end else if (!gpa_final_reg && !pte_a) begin
              // the implicit read passes but for its a bit
              res_status_next   = `GCR_ST_GPF;
              res_ppn_next      = gpf_offset;
              res_gpage_next    = gpa_reg[49:12];
              res_implicit_next = 1'b1;
              res_abit_next     = 1'b1;
              state_next        = ST_FINISH;
            end else if (!gpa_final_reg) begin
              // a table page readable only through gmxr marks what is cached below it
              s1_gmxr_next     = s1_gmxr_reg || !pte_r;
              gleaf_addr_next  = rd_addr_reg;
              gleaf_pte_next   = pte_data;
              gleaf_level_next = g_level_reg;
              rd_addr_next     = {g_leaf_page, gpa_reg[11:0]};
              phase_next       = PH_S1;
              state_next       = ST_READ;
            end else if (update_gfinal) begin
              leaf_pte_next = pte_data;
              leaf_set_next = set_ad;
              state_next    = ST_UPDATE;
            end else begin
              res_ppn_next    = g_leaf_page;
              res_size_next   = g_size;
              res_s1size_next = g_s1size;
              res_gperm_next  = {pte_d, pte_a, pte_u, pte_x, pte_w, pte_r};
              res_gpage_next  = gpa_reg[49:12];
              state_next      = ST_FINISH;
            end
          end
        end
      end

      // exclusive read and write of the leaf, or first of the vs pte page's g-stage leaf
      ST_UPDATE: begin
        if (stale_reg) begin
          state_next = ST_START;
        end else begin
          state_next = ST_UPDATE_WAIT;
        end
      end

      // a stale walk waits for its outstanding exclusive access, then begins again
      ST_UPDATE_WAIT: begin
        if (update_done) begin
          if (stale_reg) begin
            state_next = ST_START;
          end else if (update_outcome == UPD_OK && gwrite_reg) begin
            gleaf_pte_next = update_value;
            gwrite_next    = 1'b0;
            state_next     = ST_UPDATE;
          end else if (update_outcome == UPD_OK) begin
            leaf_pte_next = update_value;
            state_next    = ST_RESUME;
          end else if (update_outcome == UPD_FAULT) begin
            // as a bus error on the ordinary read of that pte
            res_status_next  = `GCR_ST_AF;
            res_s1valid_next = (phase_reg == PH_G) && gpa_final_reg && kind_vs;
            if (phase_reg == PH_S1) begin
              res_s1perm_next = {`GCR_S1PERM_W{1'b0}};
              res_s1size_next = `GCR_SIZE_4K;
            end
            gwrite_next = 1'b0;
            state_next  = ST_FINISH;
          end else begin
            // A retry; an abort comes only to a stale walk. Nothing of this walk is filled,
            // and the request walks again as a forced walk.
            res_status_next   = `GCR_ST_OK;
            res_ppn_next      = {`GCR_PPN_W{1'b0}};
            res_size_next     = `GCR_SIZE_4K;
            res_s1size_next   = `GCR_SIZE_4K;
            res_s1perm_next   = {`GCR_S1PERM_W{1'b0}};
            res_gperm_next    = {`GCR_GPERM_W{1'b0}};
            res_gpage_next    = {`GCR_VPN_W{1'b0}};
            res_implicit_next = 1'b0;
            res_s1valid_next  = 1'b0;
            res_uretry_next   = 1'b1;
            gwrite_next       = 1'b0;
            state_next        = ST_FINISH;
          end
        end
      end

      // a constant-time walk pads with reads of its last pte address
      ST_FINISH: begin
        if (stale_reg) begin
          state_next = ST_START;
        end else if (ct_reg && rd_count_reg < full_count) begin
          phase_next = PH_PAD;
          state_next = ST_READ;
        end else begin
          state_next = ST_DONE;
        end
      end

      ST_DONE: begin
        if (stale_reg) begin
          state_next = ST_START;
        end else if (m_wres_ready) begin
          state_next = ST_IDLE;
        end
      end

      default: begin
        state_next = ST_IDLE;
      end
    endcase

    // a stale walk inserts nothing, and a new walk drops the old one's inserts
    if (stale_reg || fence_hit || state_reg == ST_IDLE) begin
      sins_pending_next = 1'b0;
      gins_pending_next = 1'b0;
    end
  end

  // control state
  always @(posedge clk) begin
    if (rst) begin
      state_reg        <= ST_IDLE;
      stale_reg        <= 1'b0;
      gwrite_reg       <= 1'b0;
      sins_pending_reg <= 1'b0;
      gins_pending_reg <= 1'b0;
      rd_count_reg     <= {COUNT_W{1'b0}};
    end else begin
      state_reg        <= state_next;
      gwrite_reg       <= gwrite_next;
      // a restart begins after the fence, so a fence in the restart cycle needs no mark
      stale_reg        <= (fence_hit || stale_reg) && (state_next != ST_START);
      sins_pending_reg <= sins_pending_next;
      gins_pending_reg <= gins_pending_next;
      rd_count_reg     <= rd_count_next;
    end
  end

  // A restart is counted when a fence marks the walk. A fence that finds the
  // walk already marked adds none.
  wire accept = s_walk_valid && s_walk_ready;
  wire restart_mark = fence_hit && !stale_reg;
  wire [1:0] restarts_next = accept ? 2'd0 :
      ((restart_mark && restarts_reg != 2'd2) ? restarts_reg + 2'd1 : restarts_reg);

  always @(posedge clk) begin
    if (rst) begin
      restarts_reg <= 2'd0;
      hold_reg     <= 1'b0;
    end else begin
      restarts_reg <= restarts_next;
      hold_reg     <= (restarts_next == 2'd2) && (state_next != ST_IDLE);
    end
  end

  // tags are below NDOMAINS, so the bits above TAG_W are zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ `GCR_DOM_W-1:0] req_domain = s_walk_req[`GCR_CTX_DOM];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`GCR_PACC_W-1:0] req_pacc = s_walk_req[`GCR_WREQ_PACC];

  // request copy
  always @(posedge clk) begin
    if (accept) begin
      vpn_reg     <= s_walk_req[`GCR_CTX_VPN];
      kind_reg    <= s_walk_req[`GCR_CTX_KIND];
      asid_reg    <= s_walk_req[`GCR_CTX_ASID];
      vmid_reg    <= s_walk_req[`GCR_CTX_VMID];
      domain_reg  <= req_domain[TAG_W-1:0];
      gmxr_reg    <= s_walk_req[`GCR_CTX_GMXR];
      s1wide_reg  <= (s_walk_req[`GCR_CTX_S1MODE] == `GCR_MODE_SV48);
      s1root_reg  <= s_walk_req[`GCR_CTX_S1PPN];
      gwide_reg   <= (s_walk_req[`GCR_CTX_GMODE] == `GCR_MODE_SV48);
      gbare_reg   <= (s_walk_req[`GCR_CTX_GMODE] == `GCR_MODE_BARE);
      groot_reg   <= s_walk_req[`GCR_CTX_GPPN];
      ct_reg      <= s_walk_req[`GCR_WREQ_CT];
      bank_reg    <= s_walk_req[`GCR_WREQ_BANK];
      entry_reg   <= s_walk_req[`GCR_WREQ_ENTRY];
      acc_reg     <= req_pacc[`GCR_PACC_ACC];
      priv_reg    <= req_pacc[`GCR_PACC_PRIV];
      sum_reg     <= req_pacc[`GCR_PACC_SUM];
      mxr_reg     <= req_pacc[`GCR_PACC_MXR];
      adue_reg    <= req_pacc[`GCR_PACC_ADUE];
      gadue_reg   <= req_pacc[`GCR_PACC_GADUE];
      private_reg <= req_pacc[`GCR_PACC_PRIVATE];
    end
  end

  // walk data
  always @(posedge clk) begin
    phase_reg        <= phase_next;
    s1_level_reg     <= s1_level_next;
    s1_base_reg      <= s1_base_next;
    s1_global_reg    <= s1_global_next;
    s1_gmxr_reg      <= s1_gmxr_next;
    gpa_reg          <= gpa_next;
    gpa_final_reg    <= gpa_final_next;
    g_level_reg      <= g_level_next;
    g_base_reg       <= g_base_next;
    rd_addr_reg      <= rd_addr_next;
    res_status_reg   <= res_status_next;
    res_ppn_reg      <= res_ppn_next;
    res_size_reg     <= res_size_next;
    res_s1size_reg   <= res_s1size_next;
    res_s1perm_reg   <= res_s1perm_next;
    res_gperm_reg    <= res_gperm_next;
    res_gpage_reg    <= res_gpage_next;
    res_implicit_reg <= res_implicit_next;
    res_s1valid_reg  <= res_s1valid_next;
    res_implw_reg    <= res_implw_next;
    res_abit_reg     <= res_abit_next;
    res_uretry_reg   <= res_uretry_next;
    leaf_pte_reg     <= leaf_pte_next;
    leaf_set_reg     <= leaf_set_next;
    s1_pass_reg      <= s1_pass_next;
    gleaf_addr_reg   <= gleaf_addr_next;
    gleaf_pte_reg    <= gleaf_pte_next;
    gleaf_level_reg  <= gleaf_level_next;
    sins_level_reg   <= sins_level_next;
    sins_global_reg  <= sins_global_next;
    sins_gmxr_reg    <= sins_gmxr_next;
    sins_ppn_reg     <= sins_ppn_next;
    gins_prefix_reg  <= gins_prefix_next;
    gins_level_reg   <= gins_level_next;
    gins_ppn_reg     <= gins_ppn_next;
  end

  // outputs
  assign s_walk_ready = !rst && (state_reg == ST_IDLE);
  assign m_wres_valid = !rst && (state_reg == ST_DONE) && !stale_reg;

  assign m_wres[`GCR_WRES_XRES] = {
    res_uretry_reg,
    res_abit_reg,
    res_implw_reg,
    res_s1valid_reg,
    res_implicit_reg,
    res_gpage_reg,
    res_gperm_reg,
    res_s1perm_reg,
    res_s1size_reg,
    res_size_reg,
    res_ppn_reg,
    res_status_reg
  };
  assign m_wres[`GCR_WRES_BANK] = bank_reg;
  assign m_wres[`GCR_WRES_ENTRY] = entry_reg;

  assign m_ctx_kind = kind_reg;
  assign m_ctx_asid = asid_reg;
  assign m_ctx_vmid = vmid_reg;
  assign m_ctx_domain = tag_domain(domain_reg);
  assign m_ctx_s1wide = s1wide_reg;
  assign m_ctx_gwide = gwide_reg;
  assign m_ctx_gmxr = gmxr_reg;
  assign m_hold = hold_reg;
  // every a/d write this walker has out while a fence marks it, the aw cycle included
  assign m_fence_wait = (update_write_out || (m_aw_valid && m_aw_ready)) && (stale_reg || fence_hit);

  assign m_slook_valid = (state_reg == ST_S1_LOOKUP) && !stale_reg;
  assign m_slook_prefix = vpn_reg[`GCR_VPN_W-1:9];
  assign m_sins_valid = sins_pending_reg && !stale_reg;
  assign m_sins_prefix = vpn_reg[`GCR_VPN_W-1:9];
  assign m_sins_level = sins_level_reg;
  assign m_sins_global = sins_global_reg;
  assign m_sins_gmxr = sins_gmxr_reg;
  assign m_sins_ppn = sins_ppn_reg;

  assign m_glook_valid = (state_reg == ST_G_LOOKUP) && !stale_reg;
  assign m_glook_prefix = gpa_reg[49:21];
  assign m_gins_valid = gins_pending_reg && !stale_reg;
  assign m_gins_prefix = gins_prefix_reg;
  assign m_gins_level = gins_level_reg;
  assign m_gins_global = 1'b1;
  assign m_gins_ppn = gins_ppn_reg;

  assign m_ar_valid = ((state_reg == ST_READ) && !stale_reg) || update_ar_valid;
  assign m_ar_addr = update_busy ? update_ar_addr : rd_addr_reg;
  assign m_ar_lock = update_busy;
  assign m_r_ready = (state_reg == ST_READ_WAIT) || update_r_ready;

endmodule
