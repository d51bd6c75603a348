`include "gcr_defs.vh"

module gcr_walk_cov (
    input wire clk,
    input wire rst,

    input wire                    s_walk_valid,
    input wire                    s_walk_ready,
    input wire                    m_wres_valid,
    input wire                    m_wres_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [ `GCR_WRES_W-1:0] m_wres,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [ `GCR_KIND_W-1:0] m_ctx_kind,
    input wire [ `GCR_ASID_W-1:0] m_ctx_asid,
    input wire [ `GCR_VMID_W-1:0] m_ctx_vmid,
    input wire [  `GCR_DOM_W-1:0] m_ctx_domain,
    input wire                    m_r_valid,
    input wire                    m_r_ready,
    input wire [`GCR_PTE_WIDTH-1:0] m_r_data,
    input wire                    flush_fence_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`GCR_FENCE_W-1:0] flush_fence
    /* verilator lint_on UNUSEDSIGNAL */
);

  // last PTE read of the current walk
  logic read_seen_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [`GCR_PTE_WIDTH-1:0] pte_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  initial read_seen_reg = 1'b0;

  always @(posedge clk) begin
    if (rst || (s_walk_valid && s_walk_ready)) begin
      read_seen_reg <= 1'b0;
    end else if (m_r_valid && m_r_ready) begin
      read_seen_reg <= 1'b1;
      pte_reg       <= m_r_data;
    end
  end

  wire [`GCR_STATUS_W-1:0] status = m_wres[`GCR_XRES_STATUS];
  wire implicit = m_wres[`GCR_XRES_IMPL];
  wire faulted = m_wres_valid && m_wres_ready && status != `GCR_ST_OK;

  // the cause, read off the PTE that ended the walk, first match in this order
  wire pte_v = pte_reg[`GCR_PTE_V];
  wire pte_r = pte_reg[`GCR_PTE_R];
  wire pte_w = pte_reg[`GCR_PTE_W];
  wire pte_x = pte_reg[`GCR_PTE_X];
  wire pte_u = pte_reg[`GCR_PTE_U];
  wire pte_a = pte_reg[`GCR_PTE_A];
  wire pte_d = pte_reg[`GCR_PTE_D];
  wire pte_leaf = pte_r || pte_x;

  wire cause_bus = status == `GCR_ST_AF;
  wire cause_invalid = !cause_bus && read_seen_reg && (!pte_v || (pte_w && !pte_r));
  wire cause_reserved = !cause_bus && read_seen_reg && !cause_invalid
    && (pte_reg[`GCR_PTE_RSVD] != '0 || pte_reg[`GCR_PTE_PBMT] != '0 || pte_reg[`GCR_PTE_N]);
  wire well_formed = !cause_bus && read_seen_reg && !cause_invalid && !cause_reserved;
  wire cause_nonleaf_bits = well_formed && !pte_leaf && (pte_a || pte_d || pte_u);
  wire cause_no_leaf = well_formed && !pte_leaf && !(pte_a || pte_d || pte_u);
  wire cause_a_clear = well_formed && pte_leaf && !pte_a;
  wire cause_g_user = well_formed && pte_leaf && pte_a && status == `GCR_ST_GPF && !pte_u;
  wire cause_implicit_read = well_formed && pte_leaf && pte_a && status == `GCR_ST_GPF && pte_u
    && implicit && !pte_r;
  // a misaligned superpage, or for the G stage also a GPA beyond the G-stage mode
  wire cause_leaf_other = well_formed && pte_leaf && pte_a && !cause_g_user && !cause_implicit_read;

  // stage: S walks, the first stage of VS walks, and the G stage of VS and G walks
  wire stage_s = faulted && m_ctx_kind == `GCR_KIND_S;
  wire stage_vs = faulted && m_ctx_kind == `GCR_KIND_VS && status == `GCR_ST_PF;
  wire stage_g = faulted && status == `GCR_ST_GPF;

  c_s_bus_error : cover property (@(posedge clk) disable iff (rst) stage_s && cause_bus);
  c_s_invalid : cover property (@(posedge clk) disable iff (rst) stage_s && cause_invalid);
  c_s_reserved : cover property (@(posedge clk) disable iff (rst) stage_s && cause_reserved);
  c_s_nonleaf_adu : cover property (@(posedge clk) disable iff (rst) stage_s && cause_nonleaf_bits);
  c_s_no_leaf : cover property (@(posedge clk) disable iff (rst) stage_s && cause_no_leaf);
  c_s_a_clear : cover property (@(posedge clk) disable iff (rst) stage_s && cause_a_clear);
  c_s_misaligned : cover property (@(posedge clk) disable iff (rst) stage_s && cause_leaf_other);

  c_vs_invalid : cover property (@(posedge clk) disable iff (rst) stage_vs && cause_invalid);
  c_vs_reserved : cover property (@(posedge clk) disable iff (rst) stage_vs && cause_reserved);
  c_vs_nonleaf_adu :
  cover property (@(posedge clk) disable iff (rst) stage_vs && cause_nonleaf_bits);
  c_vs_no_leaf : cover property (@(posedge clk) disable iff (rst) stage_vs && cause_no_leaf);
  c_vs_a_clear : cover property (@(posedge clk) disable iff (rst) stage_vs && cause_a_clear);
  c_vs_misaligned : cover property (@(posedge clk) disable iff (rst) stage_vs && cause_leaf_other);

  c_g_bus_error_kind_g :
  cover property (@(posedge clk) disable iff (rst)
    faulted && cause_bus && m_ctx_kind == `GCR_KIND_G);
  c_bus_error_kind_vs :
  cover property (@(posedge clk) disable iff (rst)
    faulted && cause_bus && m_ctx_kind == `GCR_KIND_VS);
  c_g_invalid : cover property (@(posedge clk) disable iff (rst) stage_g && cause_invalid);
  c_g_reserved : cover property (@(posedge clk) disable iff (rst) stage_g && cause_reserved);
  c_g_nonleaf_adu : cover property (@(posedge clk) disable iff (rst) stage_g && cause_nonleaf_bits);
  c_g_no_leaf : cover property (@(posedge clk) disable iff (rst) stage_g && cause_no_leaf);
  c_g_a_clear : cover property (@(posedge clk) disable iff (rst) stage_g && cause_a_clear);
  c_g_user_clear : cover property (@(posedge clk) disable iff (rst) stage_g && cause_g_user);
  c_g_implicit_denied :
  cover property (@(posedge clk) disable iff (rst) stage_g && cause_implicit_read);
  c_g_misaligned_or_range :
  cover property (@(posedge clk) disable iff (rst) stage_g && cause_leaf_other);
  c_g_implicit_fault :
  cover property (@(posedge clk) disable iff (rst) stage_g && implicit);
  c_g_final_fault :
  cover property (@(posedge clk) disable iff (rst) stage_g && !implicit);

  // a fence of the walk's context while its result waits for the bank
  wire [1:0] fence_type = flush_fence[`GCR_FENCE_TYPE];
  wire fence_kind_match = fence_type == `GCR_FENCE_SFENCE ? m_ctx_kind == `GCR_KIND_S
    : fence_type == `GCR_FENCE_VVMA ? m_ctx_kind == `GCR_KIND_VS : m_ctx_kind != `GCR_KIND_S;
  wire fence_asid_match = !flush_fence[`GCR_FENCE_ASV] || fence_type[1]
    || flush_fence[`GCR_FENCE_ASID] == m_ctx_asid;
  wire fence_vmid_match = fence_type == `GCR_FENCE_SFENCE
    || (fence_type != `GCR_FENCE_VVMA && !flush_fence[`GCR_FENCE_VMV])
    || flush_fence[`GCR_FENCE_VMID] == m_ctx_vmid;
  wire fence_domain_match = !flush_fence[`GCR_FENCE_DONLY]
    || flush_fence[`GCR_FENCE_DOM] == m_ctx_domain;

  c_fence_before_fill :
  cover property (@(posedge clk) disable iff (rst)
    m_wres_valid && flush_fence_valid && fence_kind_match && fence_asid_match && fence_vmid_match
      && fence_domain_match);

endmodule

bind gcr_walk gcr_walk_cov u_walk_cov (
    .clk              (clk),
    .rst              (rst),
    .s_walk_valid     (s_walk_valid),
    .s_walk_ready     (s_walk_ready),
    .m_wres_valid     (m_wres_valid),
    .m_wres_ready     (m_wres_ready),
    .m_wres           (m_wres),
    .m_ctx_kind       (m_ctx_kind),
    .m_ctx_asid       (m_ctx_asid),
    .m_ctx_vmid       (m_ctx_vmid),
    .m_ctx_domain     (m_ctx_domain),
    .m_r_valid        (m_r_valid),
    .m_r_ready        (m_r_ready),
    .m_r_data         (m_r_data),
    .flush_fence_valid(flush_fence_valid),
    .flush_fence      (flush_fence)
);
