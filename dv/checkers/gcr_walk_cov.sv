`include "gcr_defs.vh"

module gcr_walk_cov (
    input wire clk,
    input wire rst,

    input wire                    s_walk_valid,
    input wire                    s_walk_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`GCR_WREQ_W-1:0]  s_walk_req,
    /* verilator lint_on UNUSEDSIGNAL */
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
    input wire [               1:0] m_r_resp,
    input wire                    m_ar_lock,
    input wire                    m_aw_valid,
    input wire                    m_aw_ready,
    input wire                    m_b_valid,
    input wire                    m_b_ready,
    input wire [               1:0] m_b_resp,
    input wire                    m_fence_wait,
    input wire                    m_ev_adretry,
    input wire                    update_start,
    input wire                    update_gwrite,
    input wire                    recheck_ok,
    input wire                    store,
    input wire                    gleaf_w,
    input wire                    stale,
    input wire [`GCR_LEVEL_W-1:0] read_level,
    input wire                    read_gstage,
    input wire                    read_final,
    input wire                    read_pad,
    input wire                    restart,
    input wire                    gbare,
    input wire                    fence_hit,
    input wire                    detach,
    input wire                    req_fence_match,
    input wire                    flush_fence_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`GCR_FENCE_W-1:0] flush_fence
    /* verilator lint_on UNUSEDSIGNAL */
);

  // The changed value of an exclusive read that the walk goes on with, the first change of
  // an update that passes the checks, replaces the PTE of its level. The G-stage leaf of a
  // VS PTE page is written after the first-stage leaf was read, and replaces nothing.
  wire xread_changed = m_r_valid && m_r_ready && m_ar_lock && m_r_resp == `GCR_RESP_EXOKAY
    && m_ev_adretry;
  logic update_changed_reg;

  always @(posedge clk) begin
    if (rst || update_start) begin
      update_changed_reg <= 1'b0;
    end else if (xread_changed) begin
      update_changed_reg <= 1'b1;
    end
  end

  wire xread_taken = xread_changed && !update_changed_reg && recheck_ok && !stale && !update_gwrite;

  // last PTE of the current walk; a padding read repeats it
  logic read_seen_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [`GCR_PTE_WIDTH-1:0] pte_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [`GCR_LEVEL_W-1:0] level_reg;

  initial read_seen_reg = 1'b0;

  always @(posedge clk) begin
    if (rst || (s_walk_valid && s_walk_ready)) begin
      read_seen_reg <= 1'b0;
    end else if (m_r_valid && m_r_ready && !read_pad && !m_ar_lock || xread_taken) begin
      read_seen_reg <= 1'b1;
      pte_reg       <= m_r_data;
      level_reg     <= read_level;
    end
  end

  // Leaves of the current attempt: NAPOT first-stage leaf, final G-stage leaf, and a NAPOT
  // G-stage leaf under a first-stage PTE read, taken when that read returns.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`GCR_PPN_W-1:0] r_ppn = m_r_data[`GCR_PTE_PPN];
  /* verilator lint_on UNUSEDSIGNAL */
  wire m_r_error = m_ar_lock ? m_r_resp != `GCR_RESP_EXOKAY : m_r_resp[1];
  wire r_leaf = m_r_valid && m_r_ready && !read_pad && !m_r_error && !m_ar_lock
    && (m_r_data[`GCR_PTE_R] || m_r_data[`GCR_PTE_X]);
  wire leaf_taken = r_leaf || xread_taken;
  wire s1_read = m_r_valid && m_r_ready && !read_pad && !m_ar_lock && !read_gstage;
  wire r_napot = m_r_data[`GCR_PTE_N] && read_level == '0
    && r_ppn[`GCR_NAPOT_BITS-1:0] == `GCR_NAPOT_PPN;
  logic s1_napot_reg;
  logic g_napot_reg;
  logic [`GCR_LEVEL_W-1:0] g_level_reg;
  logic table_napot_reg;
  logic implicit_napot_reg;

  always @(posedge clk) begin
    if (rst || restart) begin
      s1_napot_reg <= 1'b0;
      g_napot_reg  <= 1'b0;
      g_level_reg  <= '0;
    end else if (leaf_taken && !read_gstage) begin
      s1_napot_reg <= r_napot;
    end else if (leaf_taken && read_final) begin
      g_napot_reg <= r_napot;
      g_level_reg <= read_level;
    end
  end

  always @(posedge clk) begin
    if (rst || restart) begin
      table_napot_reg    <= 1'b0;
      implicit_napot_reg <= 1'b0;
    end else if (s1_read) begin
      table_napot_reg    <= 1'b0;
      implicit_napot_reg <= implicit_napot_reg || table_napot_reg;
    end else if (leaf_taken && read_gstage && !read_final) begin
      table_napot_reg <= r_napot;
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
  // N is reserved on a pointer, above level 0 and with ppn[3:0] other than 1000
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`GCR_PPN_W-1:0] pte_ppn = pte_reg[`GCR_PTE_PPN];
  /* verilator lint_on UNUSEDSIGNAL */
  wire napot_other_bits = pte_reg[`GCR_PTE_RSVD] != '0 || pte_reg[`GCR_PTE_PBMT] != '0;
  wire napot_reserved = pte_reg[`GCR_PTE_N]
    && (!pte_leaf || level_reg != '0 || pte_ppn[`GCR_NAPOT_BITS-1:0] != `GCR_NAPOT_PPN);
  wire cause_reserved = !cause_bus && read_seen_reg && !cause_invalid
    && (napot_other_bits || napot_reserved);
  wire cause_napot = cause_reserved && !napot_other_bits;
  wire cause_napot_pointer = cause_napot && !pte_leaf;
  wire cause_napot_above = cause_napot && pte_leaf && level_reg != '0;
  wire cause_napot_ppn = cause_napot && pte_leaf && level_reg == '0;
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
  c_s_misaligned : cover property (@(posedge clk) disable iff (rst) stage_s && cause_leaf_other);

  c_vs_invalid : cover property (@(posedge clk) disable iff (rst) stage_vs && cause_invalid);
  c_vs_reserved : cover property (@(posedge clk) disable iff (rst) stage_vs && cause_reserved);
  c_vs_nonleaf_adu :
  cover property (@(posedge clk) disable iff (rst) stage_vs && cause_nonleaf_bits);
  c_vs_no_leaf : cover property (@(posedge clk) disable iff (rst) stage_vs && cause_no_leaf);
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
  c_g_a_clear : cover property (@(posedge clk) disable iff (rst) stage_g && cause_a_clear && implicit);
  c_g_user_clear : cover property (@(posedge clk) disable iff (rst) stage_g && cause_g_user);
  c_g_implicit_denied :
  cover property (@(posedge clk) disable iff (rst) stage_g && cause_implicit_read);
  c_g_misaligned_or_range :
  cover property (@(posedge clk) disable iff (rst) stage_g && cause_leaf_other);
  c_g_implicit_fault :
  cover property (@(posedge clk) disable iff (rst) stage_g && implicit);
  c_g_final_fault :
  cover property (@(posedge clk) disable iff (rst) stage_g && !implicit);

  // reserved N at each stage
  wire stage_s1 = stage_s || stage_vs;
  c_s1_napot_above :
  cover property (@(posedge clk) disable iff (rst) stage_s1 && cause_napot_above);
  c_s1_napot_ppn : cover property (@(posedge clk) disable iff (rst) stage_s1 && cause_napot_ppn);
  c_s1_napot_pointer :
  cover property (@(posedge clk) disable iff (rst) stage_s1 && cause_napot_pointer);
  c_g_napot_above :
  cover property (@(posedge clk) disable iff (rst) stage_g && !implicit && cause_napot_above);
  c_g_napot_ppn :
  cover property (@(posedge clk) disable iff (rst) stage_g && !implicit && cause_napot_ppn);
  c_g_napot_pointer :
  cover property (@(posedge clk) disable iff (rst) stage_g && !implicit && cause_napot_pointer);
  c_g_napot_implicit :
  cover property (@(posedge clk) disable iff (rst) stage_g && implicit && cause_napot);

  // NAPOT sizes: first stage over G stage, by effective and first-stage size
  wire [`GCR_SIZE_W-1:0] size = m_wres[`GCR_XRES_SIZE];
  wire [`GCR_SIZE_W-1:0] s1size = m_wres[`GCR_XRES_S1SIZE];
  wire translated = m_wres_valid && m_wres_ready && status == `GCR_ST_OK;
  wire two_stage = translated && m_ctx_kind == `GCR_KIND_VS && !gbare;
  wire g_4k = !g_napot_reg && g_level_reg == '0;
  wire g_2m = !g_napot_reg && g_level_reg == `GCR_LEVEL_W'(1);

  c_napot_s_64k :
  cover property (@(posedge clk) disable iff (rst)
    translated && m_ctx_kind == `GCR_KIND_S && size == `GCR_SIZE_64K);
  c_napot_vs_bare_64k :
  cover property (@(posedge clk) disable iff (rst)
    translated && m_ctx_kind == `GCR_KIND_VS && gbare && size == `GCR_SIZE_64K);
  c_napot_64k_2m :
  cover property (@(posedge clk) disable iff (rst) two_stage && s1_napot_reg && g_2m);
  c_napot_2m_64k :
  cover property (@(posedge clk) disable iff (rst) two_stage && s1size == `GCR_SIZE_2M && g_napot_reg);
  c_napot_64k_64k :
  cover property (@(posedge clk) disable iff (rst) two_stage && s1_napot_reg && g_napot_reg);
  c_napot_64k_4k :
  cover property (@(posedge clk) disable iff (rst) two_stage && s1_napot_reg && g_4k);
  c_napot_4k_64k :
  cover property (@(posedge clk) disable iff (rst)
    two_stage && !s1_napot_reg && s1size == `GCR_SIZE_4K && g_napot_reg);
  c_napot_g_64k :
  cover property (@(posedge clk) disable iff (rst)
    translated && m_ctx_kind == `GCR_KIND_G && size == `GCR_SIZE_64K);
  c_napot_g_implicit :
  cover property (@(posedge clk) disable iff (rst) two_stage && implicit_napot_reg);

  // a leaf with A clear that ends a walk without a fault
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`GCR_S1PERM_W-1:0] s1perm = m_wres[`GCR_XRES_S1PERM];
  wire [`GCR_GPERM_W-1:0] gperm = m_wres[`GCR_XRES_GPERM];
  /* verilator lint_on UNUSEDSIGNAL */
  wire uretry = m_wres[`GCR_XRES_URETRY];
  wire stopped = m_wres_valid && m_wres_ready && status == `GCR_ST_OK && !uretry;

  c_s_a_clear_stop :
  cover property (@(posedge clk) disable iff (rst)
    stopped && m_ctx_kind == `GCR_KIND_S && !s1perm[`GCR_S1_A]);
  c_vs_a_clear_stop :
  cover property (@(posedge clk) disable iff (rst)
    stopped && m_ctx_kind == `GCR_KIND_VS && !gbare && !s1perm[`GCR_S1_A]);
  c_g_a_clear_stop :
  cover property (@(posedge clk) disable iff (rst)
    stopped && m_ctx_kind != `GCR_KIND_S && s1perm[`GCR_S1_A] == (m_ctx_kind == `GCR_KIND_VS)
      && !gperm[`GCR_GS_A]);
  c_implicit_a_bit :
  cover property (@(posedge clk) disable iff (rst) stage_g && m_wres[`GCR_XRES_ABIT]);

  // updates by kind: first-stage leaf, g-stage leaf of a vs pte page, its d for the vs
  // leaf's write, and the final g-stage leaf
  wire update_first = update_start && !read_gstage && !update_gwrite;
  wire update_gtable = update_start && read_gstage && !read_final;
  wire update_gfinal = update_start && read_gstage && read_final;

  c_update_s_leaf_a :
  cover property (@(posedge clk) disable iff (rst) update_first && m_ctx_kind == `GCR_KIND_S && !store);
  c_update_s_leaf_d :
  cover property (@(posedge clk) disable iff (rst) update_first && m_ctx_kind == `GCR_KIND_S && store);
  c_update_vs_leaf :
  cover property (@(posedge clk) disable iff (rst) update_first && m_ctx_kind == `GCR_KIND_VS && !gbare);
  c_update_vs_bare_leaf :
  cover property (@(posedge clk) disable iff (rst) update_first && m_ctx_kind == `GCR_KIND_VS && gbare);
  c_update_vs_table_gleaf :
  cover property (@(posedge clk) disable iff (rst) update_gtable);
  c_update_vs_leaf_page_d :
  cover property (@(posedge clk) disable iff (rst) update_start && update_gwrite);
  c_update_final_gleaf_a :
  cover property (@(posedge clk) disable iff (rst) update_gfinal && m_ctx_kind == `GCR_KIND_VS && !store);
  c_update_final_gleaf_d :
  cover property (@(posedge clk) disable iff (rst) update_gfinal && m_ctx_kind == `GCR_KIND_VS && store);
  c_update_kind_g_a :
  cover property (@(posedge clk) disable iff (rst) update_gfinal && m_ctx_kind == `GCR_KIND_G && !store);
  c_update_kind_g_d :
  cover property (@(posedge clk) disable iff (rst) update_gfinal && m_ctx_kind == `GCR_KIND_G && store);

  // exclusive responses, retries and failures
  wire xread = m_r_valid && m_r_ready && m_ar_lock;
  wire bresp = m_b_valid && m_b_ready;
  // what the last retry event of the walk was: 1 a changed pte, 2 a lost monitor
  logic [1:0] retry_cause_reg;
  logic lost_reg;

  always @(posedge clk) begin
    if (rst || (s_walk_valid && s_walk_ready)) begin
      retry_cause_reg <= 2'd0;
      lost_reg        <= 1'b0;
    end else if (m_ev_adretry) begin
      retry_cause_reg <= xread ? 2'd1 : 2'd2;
      lost_reg        <= lost_reg || !xread;
    end
  end

  c_xread_okay :
  cover property (@(posedge clk) disable iff (rst) xread && m_r_resp == `GCR_RESP_OKAY);
  c_xread_slverr :
  cover property (@(posedge clk) disable iff (rst) xread && m_r_resp == `GCR_RESP_SLVERR);
  c_xread_decerr :
  cover property (@(posedge clk) disable iff (rst) xread && m_r_resp == `GCR_RESP_DECERR);
  c_xread_changed :
  cover property (@(posedge clk) disable iff (rst) xread && m_ev_adretry);
  c_write_lost :
  cover property (@(posedge clk) disable iff (rst) bresp && m_b_resp == `GCR_RESP_OKAY);
  c_write_lost_then_done :
  cover property (@(posedge clk) disable iff (rst) bresp && m_b_resp == `GCR_RESP_EXOKAY && lost_reg);
  c_write_error :
  cover property (@(posedge clk) disable iff (rst) bresp && m_b_resp[1]);
  c_retry_changed :
  cover property (@(posedge clk) disable iff (rst)
    m_wres_valid && m_wres_ready && uretry && retry_cause_reg == 2'd1);
  c_retry_lost :
  cover property (@(posedge clk) disable iff (rst)
    m_wres_valid && m_wres_ready && uretry && retry_cause_reg == 2'd2);
  c_implicit_write_no_w :
  cover property (@(posedge clk) disable iff (rst)
    stage_g && m_wres[`GCR_XRES_IMPLW] && !gleaf_w);
  c_implicit_write_no_d :
  cover property (@(posedge clk) disable iff (rst)
    stage_g && m_wres[`GCR_XRES_IMPLW] && gleaf_w);
  c_fence_write_out :
  cover property (@(posedge clk) disable iff (rst) m_fence_wait && stale);
  c_fence_write_issue :
  cover property (@(posedge clk) disable iff (rst) m_fence_wait && !stale && m_aw_valid && m_aw_ready);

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

  // level-4 leaves at each stage, and a detached walk's answer
  c_leaf_256t_first :
  cover property (@(posedge clk) disable iff (rst)
    translated && m_ctx_kind != `GCR_KIND_G && s1size == `GCR_SIZE_256T);
  c_leaf_256t_g :
  cover property (@(posedge clk) disable iff (rst)
    translated && m_ctx_kind == `GCR_KIND_G && size == `GCR_SIZE_256T);
  c_detach_answer :
  cover property (@(posedge clk) disable iff (rst)
    m_wres_valid && m_wres_ready && m_wres[`GCR_WRES_DETACH]);

  // modes of a finished walk, taken from its request: one stage, kind g, and each pair
  logic [`GCR_MODE_W-1:0] s1_mode_reg;
  logic [`GCR_MODE_W-1:0] g_mode_reg;

  always @(posedge clk) begin
    if (s_walk_valid && s_walk_ready) begin
      s1_mode_reg <= s_walk_req[`GCR_CTX_S1MODE];
      g_mode_reg  <= s_walk_req[`GCR_CTX_GMODE];
    end
  end

  wire walked = translated && !uretry;
  wire walked_s = walked && m_ctx_kind == `GCR_KIND_S;
  wire walked_g = walked && m_ctx_kind == `GCR_KIND_G;
  wire walked_vs = walked && m_ctx_kind == `GCR_KIND_VS && g_mode_reg != `GCR_MODE_BARE;
  wire s1_sv39 = s1_mode_reg == `GCR_MODE_SV39;
  wire s1_sv48 = s1_mode_reg == `GCR_MODE_SV48;
  wire s1_sv57 = s1_mode_reg == `GCR_MODE_SV57;
  wire g_sv39x4 = g_mode_reg == `GCR_MODE_SV39;
  wire g_sv48x4 = g_mode_reg == `GCR_MODE_SV48;
  wire g_sv57x4 = g_mode_reg == `GCR_MODE_SV57;

  c_mode_sv39 : cover property (@(posedge clk) disable iff (rst) walked_s && s1_sv39);
  c_mode_sv48 : cover property (@(posedge clk) disable iff (rst) walked_s && s1_sv48);
  c_mode_sv57 : cover property (@(posedge clk) disable iff (rst) walked_s && s1_sv57);
  c_mode_sv39x4 : cover property (@(posedge clk) disable iff (rst) walked_g && g_sv39x4);
  c_mode_sv48x4 : cover property (@(posedge clk) disable iff (rst) walked_g && g_sv48x4);
  c_mode_sv57x4 : cover property (@(posedge clk) disable iff (rst) walked_g && g_sv57x4);
  c_mode_sv39_sv39x4 :
  cover property (@(posedge clk) disable iff (rst) walked_vs && s1_sv39 && g_sv39x4);
  c_mode_sv39_sv48x4 :
  cover property (@(posedge clk) disable iff (rst) walked_vs && s1_sv39 && g_sv48x4);
  c_mode_sv39_sv57x4 :
  cover property (@(posedge clk) disable iff (rst) walked_vs && s1_sv39 && g_sv57x4);
  c_mode_sv48_sv39x4 :
  cover property (@(posedge clk) disable iff (rst) walked_vs && s1_sv48 && g_sv39x4);
  c_mode_sv48_sv48x4 :
  cover property (@(posedge clk) disable iff (rst) walked_vs && s1_sv48 && g_sv48x4);
  c_mode_sv48_sv57x4 :
  cover property (@(posedge clk) disable iff (rst) walked_vs && s1_sv48 && g_sv57x4);
  c_mode_sv57_sv39x4 :
  cover property (@(posedge clk) disable iff (rst) walked_vs && s1_sv57 && g_sv39x4);
  c_mode_sv57_sv48x4 :
  cover property (@(posedge clk) disable iff (rst) walked_vs && s1_sv57 && g_sv48x4);
  c_mode_sv57_sv57x4 :
  cover property (@(posedge clk) disable iff (rst) walked_vs && s1_sv57 && g_sv57x4);

  // level-4 leaves by stage: single stage, the vs stage, the final g-stage leaf and the
  // g-stage leaf of a vs pte page
  localparam logic [`GCR_LEVEL_W-1:0] LEVEL_4 = `GCR_LEVEL_W'(4);
  logic g_table_256t_reg;

  always @(posedge clk) begin
    if (rst || restart) begin
      g_table_256t_reg <= 1'b0;
    end else if (r_leaf && read_gstage && !read_final && read_level == LEVEL_4) begin
      g_table_256t_reg <= 1'b1;
    end
  end

  c_leaf_256t_s :
  cover property (@(posedge clk) disable iff (rst) walked_s && s1size == `GCR_SIZE_256T);
  c_leaf_256t_vs :
  cover property (@(posedge clk) disable iff (rst) walked_vs && s1size == `GCR_SIZE_256T);
  c_leaf_256t_g_final :
  cover property (@(posedge clk) disable iff (rst)
    walked_vs && !g_napot_reg && g_level_reg == LEVEL_4);
  c_leaf_256t_g_table :
  cover property (@(posedge clk) disable iff (rst) walked_vs && g_table_256t_reg);

  // walkers detached by a fence: a mark of a walk in progress, and a request of the fenced
  // context taken in the fence cycle
  c_detach_walker_mark :
  cover property (@(posedge clk) disable iff (rst) fence_hit && !detach);
  c_detach_walker_take :
  cover property (@(posedge clk) disable iff (rst)
    s_walk_valid && s_walk_ready && flush_fence_valid && req_fence_match);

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
    .s_walk_req       (s_walk_req),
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
    .m_r_resp         (m_r_resp),
    .m_ar_lock        (m_ar_lock),
    .m_aw_valid       (m_aw_valid),
    .m_aw_ready       (m_aw_ready),
    .m_b_valid        (m_b_valid),
    .m_b_ready        (m_b_ready),
    .m_b_resp         (m_b_resp),
    .m_fence_wait     (m_fence_wait),
    .m_ev_adretry     (m_ev_adretry),
    .update_start     (update_start),
    .update_gwrite    (gwrite_reg),
    .recheck_ok       (recheck_ok),
    .store            (is_store),
    .gleaf_w          (gleaf_w),
    .stale            (stale_reg),
    .read_level       (pte_level),
    .read_gstage      (phase == PH_G),
    .read_final       (gpa_final),
    .read_pad         (phase == PH_PAD),
    .restart          (state_reg == ST_START),
    .gbare            (g_bare),
    .fence_hit        (fence_hit),
    .detach           (detach_reg),
    .req_fence_match  (req_fence_match),
    .flush_fence_valid(flush_fence_valid),
    .flush_fence      (flush_fence)
);
