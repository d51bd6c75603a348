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
    output wire [ `GCR_KIND_W-1:0] m_ctx_kind,
    output wire [ `GCR_ASID_W-1:0] m_ctx_asid,
    output wire [ `GCR_VMID_W-1:0] m_ctx_vmid,
    output wire [  `GCR_DOM_W-1:0] m_ctx_domain,
    output wire [`GCR_LEVEL_W-1:0] m_ctx_s1top,
    output wire [`GCR_LEVEL_W-1:0] m_ctx_gtop,
    output wire                    m_ctx_gmxr,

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

  // one step of the walk position per cycle, and the result, encoded as in gcr_walk_pos
  localparam [3:0] STEP_HOLD = 4'd0;
  localparam [3:0] STEP_S1_ROOT = 4'd1;
  localparam [3:0] STEP_S1_CACHE = 4'd2;
  localparam [3:0] STEP_S1_DOWN = 4'd3;
  localparam [3:0] STEP_G_ROOT = 4'd4;
  localparam [3:0] STEP_G_CACHE = 4'd5;
  localparam [3:0] STEP_G_DOWN = 4'd6;
  localparam [3:0] STEP_GPA_REQUEST = 4'd7;
  localparam [3:0] STEP_GPA_S1_PTE = 4'd8;
  localparam [3:0] STEP_GPA_S1_LEAF = 4'd9;
  localparam [3:0] STEP_READ_S1 = 4'd10;
  localparam [3:0] STEP_READ_G = 4'd11;
  localparam [3:0] STEP_READ_G_LEAF = 4'd12;
  localparam [3:0] STEP_READ_PAD = 4'd13;
  localparam [3:0] RES_HOLD = 4'd0;
  localparam [3:0] RES_GPF = 4'd1;
  localparam [3:0] RES_AF = 4'd2;
  localparam [3:0] RES_AF_UPDATE = 4'd3;
  localparam [3:0] RES_PF = 4'd4;
  localparam [3:0] RES_S1_LEAF = 4'd5;
  localparam [3:0] RES_S1_IMPLW = 4'd6;
  localparam [3:0] RES_S1_DONE = 4'd7;
  localparam [3:0] RES_G_ABIT = 4'd8;
  localparam [3:0] RES_G_FINAL = 4'd9;
  localparam [3:0] RES_RETRY = 4'd10;

  localparam COUNT_W = 6;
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
  reg  [   `GCR_KIND_W-1:0] kind_reg;
  reg  [   `GCR_ASID_W-1:0] asid_reg;
  reg  [   `GCR_VMID_W-1:0] vmid_reg;
  reg  [         TAG_W-1:0] domain_reg;
  reg                       gmxr_reg;
  reg                       ct_reg;
  reg  [   `GCR_BANK_W-1:0] bank_reg;
  reg  [ `GCR_MENTRY_W-1:0] entry_reg;
  reg  [    `GCR_ACC_W-1:0] acc_reg;
  reg  [   `GCR_PRIV_W-1:0] priv_reg;
  reg                       sum_reg;
  reg                       mxr_reg;
  reg                       adue_reg;
  reg                       gadue_reg;
  reg                       private_reg;
  reg                       detach_reg;

  // restarts of the current walk
  reg  [               1:0] restarts_reg;
  reg                       hold_reg;

  // walk state
  reg  [       STATE_W-1:0] state_reg;
  reg  [       STATE_W-1:0] state_next;
  reg                       stale_reg;

  // result, in the walk result layout
  reg  [   `GCR_XRES_W-1:0] res_reg;
  wire [   `GCR_XRES_W-1:0] res_next;

  // a/d update: the leaf, the bits it gets, and the g-stage leaf of the current vs pte page
  reg  [`GCR_PTE_WIDTH-1:0] leaf_pte_reg;
  reg  [`GCR_PTE_WIDTH-1:0] leaf_pte_next;
  reg  [`GCR_PTE_WIDTH-1:0] leaf_set_reg;
  reg  [`GCR_PTE_WIDTH-1:0] leaf_set_next;
  reg                       gwrite_reg;
  reg                       gwrite_next;
  reg  [`GCR_PTE_WIDTH-1:0] gleaf_pte_reg;
  reg  [`GCR_PTE_WIDTH-1:0] gleaf_pte_next;

  // pending walk-cache inserts
  reg                       sins_pending_reg;
  reg                       sins_pending_next;
  reg                       gins_pending_reg;
  reg                       gins_pending_next;

  // steps of the walk position and result
  reg  [               3:0] step;
  reg  [               3:0] res_step;

  wire                      kind_g = (kind_reg == `GCR_KIND_G);

  // fence against the walk context
  wire                      fence_match;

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
  // update has landed. An exclusive read's changed value goes through the same checks. The
  // choice is registered beside the state, which keeps the state decode and its load of
  // every pte bit off the checks.
  reg  resume_reg;
  wire resume = resume_reg;
  wire [`GCR_PTE_WIDTH-1:0] pte_data = resume ? leaf_pte_reg : m_r_data;

  wire pte_a = pte_data[`GCR_PTE_A];

  // pte check results
  wire pte_leaf;
  wire s1_fault;
  wire g_fault;
  wire first_pass;
  wire first_ad;
  wire gstage_ad;
  wire recheck_ok;

  // walk position, result assembly and pte addresses
  wire accept = s_walk_valid && s_walk_ready;
  wire [`GCR_LEVEL_W-1:0] s1_top;
  wire [`GCR_LEVEL_W-1:0] g_top;
  wire two_stage;
  wire pad_due;
  wire gpa_in_range;
  wire [PHASE_W-1:0] phase;
  wire [`GCR_LEVEL_W-1:0] s1_level;
  wire [`GCR_LEVEL_W-1:0] g_level;
  // the low page bits and the bare g stage go to the checkers only
  /* verilator lint_off UNUSEDSIGNAL */
  wire g_bare;
  wire [`GCR_VPN_W-1:0] vpn;
  wire [`GCR_VPN_W-1:0] gpa_page;
  /* verilator lint_on UNUSEDSIGNAL */
  wire gpa_final;
  wire [`GCR_PA_W-1:0] rd_addr;
  wire s1_pass;
  wire [`GCR_PA_W-1:0] gleaf_addr;
  wire [`GCR_LEVEL_W-1:0] gleaf_level;

  gcr_walk_pos #(
      .COUNT_W(COUNT_W)
  ) u_pos (
      .clk         (clk),
      .rst         (rst),
      .accept      (accept),
      .req_vpn     (s_walk_req[`GCR_CTX_VPN]),
      .req_s1_mode (s_walk_req[`GCR_CTX_S1MODE]),
      .req_s1_root (s_walk_req[`GCR_CTX_S1PPN]),
      .req_g_mode  (s_walk_req[`GCR_CTX_GMODE]),
      .req_g_root  (s_walk_req[`GCR_CTX_GPPN]),
      .kind        (kind_reg),
      .vpn         (vpn),
      .s1_top      (s1_top),
      .g_top       (g_top),
      .g_bare      (g_bare),
      .start       (state_reg == ST_START),
      .read_issued ((state_reg == ST_READ) && !stale_reg && m_ar_ready),
      .step        (step),
      .res_step    (res_step),
      .pte         (pte_data),
      .first_pass  (first_pass),
      .slook_level (m_slook_level),
      .slook_global(m_slook_global),
      .slook_gmxr  (m_slook_gmxr),
      .slook_ppn   (m_slook_ppn),
      .glook_level (m_glook_level),
      .glook_ppn   (m_glook_ppn),
      .two_stage   (two_stage),
      .pad_due     (pad_due),
      .gpa_in_range(gpa_in_range),
      .phase       (phase),
      .s1_level    (s1_level),
      .g_level     (g_level),
      .gpa_page    (gpa_page),
      .gpa_final   (gpa_final),
      .rd_addr     (rd_addr),
      .s1_pass     (s1_pass),
      .gleaf_addr  (gleaf_addr),
      .gleaf_level (gleaf_level),
      .sins_level  (m_sins_level),
      .sins_global (m_sins_global),
      .sins_gmxr   (m_sins_gmxr),
      .sins_ppn    (m_sins_ppn),
      .gins_prefix (m_gins_prefix),
      .gins_level  (m_gins_level),
      .gins_ppn    (m_gins_ppn),
      .res         (res_reg),
      .res_next    (res_next)
  );

  wire [`GCR_LEVEL_W-1:0] pte_level = (phase == PH_G) ? g_level : s1_level;
  // the d update of a vs pte page's g-stage leaf checks that leaf at its own level
  wire [`GCR_LEVEL_W-1:0] check_level = gwrite_reg ? gleaf_level : pte_level;

  // pte checks, the same for a read and for an exclusive read's changed value
  gcr_walk_pte u_pte (
      .pte        (pte_data),
      .level      (check_level),
      .final_gpa  (gpa_final),
      .first_stage(phase == PH_S1),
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
  wire update_gfinal = private_reg && gadue_reg && s1_pass && gstage_ad && !resume;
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
      .s_addr      (gwrite_reg ? gleaf_addr : rd_addr),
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
    leaf_pte_next     = leaf_pte_reg;
    leaf_set_next     = leaf_set_reg;
    gwrite_next       = gwrite_reg;
    gleaf_pte_next    = gleaf_pte_reg;
    sins_pending_next = sins_pending_reg && !m_sins_ready;
    gins_pending_next = gins_pending_reg && !m_gins_ready;
    step              = STEP_HOLD;
    res_step          = RES_HOLD;

    case (state_reg)
      ST_IDLE: begin
        if (s_walk_valid) begin
          state_next = ST_START;
        end
      end

      // first attempt and every restart
      ST_START: begin
        gwrite_next = 1'b0;
        if (kind_g) begin
          step       = STEP_GPA_REQUEST;
          state_next = ST_G_START;
        end else if (ct_reg || detach_reg) begin
          // walk-cache tags hold no root, so a detached walk reads every level of its
          // own tables instead of a pointer that a newer context may have left
          step       = STEP_S1_ROOT;
          state_next = ST_S1_ADDR;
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
          step       = m_slook_hit ? STEP_S1_CACHE : STEP_S1_ROOT;
          state_next = ST_S1_ADDR;
        end
      end

      // first-stage pte address, through the g stage for kind vs
      ST_S1_ADDR: begin
        if (stale_reg) begin
          state_next = ST_START;
        end else if (two_stage) begin
          step       = STEP_GPA_S1_PTE;
          state_next = ST_G_START;
        end else begin
          step       = STEP_READ_S1;
          state_next = ST_READ;
        end
      end

      // g-stage translation of the gpa
      ST_G_START: begin
        if (stale_reg) begin
          state_next = ST_START;
        end else if (!gpa_in_range) begin
          res_step   = RES_GPF;
          state_next = ST_FINISH;
        end else if (ct_reg || detach_reg) begin
          step       = STEP_G_ROOT;
          state_next = ST_G_ADDR;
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
          step       = m_glook_hit ? STEP_G_CACHE : STEP_G_ROOT;
          state_next = ST_G_ADDR;
        end
      end

      ST_G_ADDR: begin
        if (stale_reg) begin
          state_next = ST_START;
        end else begin
          step       = STEP_READ_G;
          state_next = ST_READ;
        end
      end

      ST_READ: begin
        if (stale_reg) begin
          state_next = ST_START;
        end else if (m_ar_ready) begin
          state_next = ST_READ_WAIT;
        end
      end

      // pte checks straight from the r buffer register, or on the leaf an update wrote
      ST_READ_WAIT, ST_RESUME: begin
        if (r_taken) begin
          if (stale_reg) begin
            state_next = ST_START;
          end else if (phase == PH_PAD) begin
            state_next = ST_FINISH;
          end else if (r_error) begin
            res_step   = RES_AF;
            state_next = ST_FINISH;
          end else if (phase == PH_S1) begin
            if (s1_fault) begin
              res_step   = RES_PF;
              state_next = ST_FINISH;
            end else if (!pte_leaf) begin
              sins_pending_next = !fence_hit && !detach_reg;
              step              = STEP_S1_DOWN;
              state_next        = ST_S1_ADDR;
            end else begin
              res_step      = RES_S1_LEAF;
              leaf_pte_next = pte_data;
              leaf_set_next = set_ad;
              if (update_first && two_stage && (!gleaf_w || (!gleaf_d && !gadue_reg))) begin
                res_step   = RES_S1_IMPLW;
                state_next = ST_FINISH;
              end else if (update_first) begin
                gwrite_next = two_stage && !gleaf_d;
                state_next  = ST_UPDATE;
              end else if (two_stage && pte_a) begin
                step       = STEP_GPA_S1_LEAF;
                state_next = ST_G_START;
              end else begin
                res_step   = RES_S1_DONE;
                state_next = ST_FINISH;
              end
            end
          end else begin
            if (g_fault) begin
              res_step   = RES_GPF;
              state_next = ST_FINISH;
            end else if (!pte_leaf) begin
              gins_pending_next = !fence_hit && !detach_reg;
              step              = STEP_G_DOWN;
              state_next        = ST_G_ADDR;
            end else if (!gpa_final && !pte_a && update_gread) begin
              leaf_pte_next = pte_data;
              leaf_set_next = set_a;
              state_next    = ST_UPDATE;
            end else if (!gpa_final && !pte_a) begin
              res_step   = RES_G_ABIT;
              state_next = ST_FINISH;
            end else if (!gpa_final) begin
              gleaf_pte_next = pte_data;
              step           = STEP_READ_G_LEAF;
              state_next     = ST_READ;
            end else if (update_gfinal) begin
              leaf_pte_next = pte_data;
              leaf_set_next = set_ad;
              state_next    = ST_UPDATE;
            end else begin
              res_step   = RES_G_FINAL;
              state_next = ST_FINISH;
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
            res_step    = RES_AF_UPDATE;
            gwrite_next = 1'b0;
            state_next  = ST_FINISH;
          end else begin
            // A retry; an abort comes only to a stale walk. Nothing of this walk is filled,
            // and the request walks again as a forced walk.
            res_step    = RES_RETRY;
            gwrite_next = 1'b0;
            state_next  = ST_FINISH;
          end
        end
      end

      // a constant-time walk pads with reads of its last pte address
      ST_FINISH: begin
        if (stale_reg) begin
          state_next = ST_START;
        end else if (ct_reg && pad_due) begin
          step       = STEP_READ_PAD;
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

    // a stale or detached walk inserts nothing, and a new walk drops the old one's inserts
    if (stale_reg || fence_hit || detach_reg || state_reg == ST_IDLE) begin
      sins_pending_next = 1'b0;
      gins_pending_next = 1'b0;
    end
  end

  // control state
  always @(posedge clk) begin
    if (rst) begin
      state_reg        <= ST_IDLE;
      resume_reg       <= 1'b0;
      stale_reg        <= 1'b0;
      gwrite_reg       <= 1'b0;
      sins_pending_reg <= 1'b0;
      gins_pending_reg <= 1'b0;
    end else begin
      state_reg        <= state_next;
      resume_reg       <= state_next == ST_RESUME;
      gwrite_reg       <= gwrite_next;
      // a restart begins after the fence, so a fence in the restart cycle needs no mark
      stale_reg        <= (fence_hit || stale_reg) && (state_next != ST_START);
      sins_pending_reg <= sins_pending_next;
      gins_pending_reg <= gins_pending_next;
    end
  end

  // A restart is counted when a fence marks the walk. A fence that finds the
  // walk already marked adds none.
  wire restart_mark = fence_hit && !stale_reg;
  wire [1:0] restarts_next = accept ? 2'd0 :
      ((restart_mark && restarts_reg != 2'd2) ? restarts_reg + 2'd1 : restarts_reg);

  // tags are below NDOMAINS, so the bits above TAG_W are zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`GCR_DOM_W-1:0] req_domain = s_walk_req[`GCR_CTX_DOM];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`GCR_PACC_W-1:0] req_pacc = s_walk_req[`GCR_WREQ_PACC];

  // A request taken in a fence cycle was accepted before the fence, so a matching fence
  // detaches it as well. Its reads all follow the fence, so it needs no restart.
  wire req_fence_match;

  gcr_walk_fctx #(
      .TAG_W(TAG_W)
  ) u_req_fctx (
      .fence_type       (flush_fence[`GCR_FENCE_TYPE]),
      .fence_asid_valid (flush_fence[`GCR_FENCE_ASV]),
      .fence_asid       (flush_fence[`GCR_FENCE_ASID]),
      .fence_vmid_valid (flush_fence[`GCR_FENCE_VMV]),
      .fence_vmid       (flush_fence[`GCR_FENCE_VMID]),
      .fence_domain     (flush_fence[`GCR_FENCE_DOM]),
      .fence_domain_only(flush_fence[`GCR_FENCE_DONLY]),
      .kind             (s_walk_req[`GCR_CTX_KIND]),
      .asid             (s_walk_req[`GCR_CTX_ASID]),
      .vmid             (s_walk_req[`GCR_CTX_VMID]),
      .domain           (req_domain[TAG_W-1:0]),
      .is_global        (1'b0),
      .match            (req_fence_match)
  );

  // A walk that a fence marks stays detached until the walker takes a new request. It
  // walks again to its end for its own waiters, but nothing it finds may be cached.
  wire req_detach = req_pacc[`GCR_PACC_DETACH] || (flush_fence_valid && req_fence_match);
  wire detach_next = accept ? req_detach : (detach_reg || fence_hit);

  always @(posedge clk) begin
    if (rst) begin
      restarts_reg <= 2'd0;
      hold_reg     <= 1'b0;
      detach_reg   <= 1'b0;
    end else begin
      restarts_reg <= restarts_next;
      hold_reg     <= (restarts_next == 2'd2) && (state_next != ST_IDLE);
      detach_reg   <= detach_next;
    end
  end

  // request copy
  always @(posedge clk) begin
    if (accept) begin
      kind_reg    <= s_walk_req[`GCR_CTX_KIND];
      asid_reg    <= s_walk_req[`GCR_CTX_ASID];
      vmid_reg    <= s_walk_req[`GCR_CTX_VMID];
      domain_reg  <= req_domain[TAG_W-1:0];
      gmxr_reg    <= s_walk_req[`GCR_CTX_GMXR];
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
    res_reg       <= res_next;
    leaf_pte_reg  <= leaf_pte_next;
    leaf_set_reg  <= leaf_set_next;
    gleaf_pte_reg <= gleaf_pte_next;
  end

  // outputs
  assign s_walk_ready = !rst && (state_reg == ST_IDLE);
  assign m_wres_valid = !rst && (state_reg == ST_DONE) && !stale_reg;

  assign m_wres[`GCR_WRES_XRES] = res_reg;
  assign m_wres[`GCR_WRES_BANK] = bank_reg;
  assign m_wres[`GCR_WRES_ENTRY] = entry_reg;
  assign m_wres[`GCR_WRES_DETACH] = detach_reg;

  assign m_ctx_kind = kind_reg;
  assign m_ctx_asid = asid_reg;
  assign m_ctx_vmid = vmid_reg;
  assign m_ctx_domain = tag_domain(domain_reg);
  assign m_ctx_s1top = s1_top;
  assign m_ctx_gtop = g_top;
  assign m_ctx_gmxr = gmxr_reg;
  assign m_hold = hold_reg;
  // every a/d write this walker has out while a fence marks it, the aw cycle included
  assign m_fence_wait = (update_write_out || (m_aw_valid && m_aw_ready)) && (stale_reg || fence_hit);

  assign m_slook_valid = (state_reg == ST_S1_LOOKUP) && !stale_reg;
  assign m_slook_prefix = vpn[`GCR_VPN_W-1:9];
  assign m_sins_valid = sins_pending_reg && !stale_reg;
  assign m_sins_prefix = vpn[`GCR_VPN_W-1:9];

  assign m_glook_valid = (state_reg == ST_G_LOOKUP) && !stale_reg;
  assign m_glook_prefix = gpa_page[`GCR_VPN_W-1:9];
  assign m_gins_valid = gins_pending_reg && !stale_reg;
  assign m_gins_global = 1'b1;

  assign m_ar_valid = ((state_reg == ST_READ) && !stale_reg) || update_ar_valid;
  assign m_ar_addr = update_busy ? update_ar_addr : rd_addr;
  assign m_ar_lock = update_busy;
  assign m_r_ready = (state_reg == ST_READ_WAIT) || update_r_ready;

endmodule
