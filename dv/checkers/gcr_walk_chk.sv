`include "gcr_defs.vh"

module gcr_walk_chk #(
  // cycles allowed per read, ar queueing and memory latency included
  parameter int READ_BOUND = 512
) (
  input wire                    clk,
  input wire                    rst,
  input wire                    s_walk_valid,
  input wire                    s_walk_ready,
  // only the detach bit of the request is checked here
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [`GCR_WREQ_W-1:0]  s_walk_req,
  /* verilator lint_on UNUSEDSIGNAL */
  input wire                    m_wres_valid,
  input wire                    m_wres_ready,
  input wire [`GCR_WRES_W-1:0]  m_wres,
  input wire                    m_ar_valid,
  input wire                    m_ar_ready,
  input wire [`GCR_PA_W-1:0]    m_ar_addr,
  input wire                    m_ar_lock,
  input wire                    m_r_valid,
  input wire                    m_r_ready,
  input wire [1:0]              m_r_resp,
  input wire                    m_aw_valid,
  input wire                    m_aw_ready,
  input wire [`GCR_PA_W-1:0]    m_aw_addr,
  input wire [`GCR_PTE_WIDTH-1:0] m_aw_data,
  input wire                    m_b_valid,
  input wire                    m_b_ready,
  input wire [1:0]              m_b_resp,
  input wire                    m_fence_wait,
  input wire                    update_start,
  input wire [`GCR_PTE_WIDTH-1:0] update_value,
  input wire                    update_gleaf,
  input wire                    recheck_ok,
  input wire                    finish,
  input wire [`GCR_STATUS_W-1:0] res_status,
  input wire                    res_uretry,
  input wire                    private_walk,
  input wire                    updating,
  // only the flags, n and ppn[3:0] are checked
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [`GCR_PTE_WIDTH-1:0] m_r_data,
  /* verilator lint_on UNUSEDSIGNAL */
  input wire                    read_pointer,
  input wire [`GCR_LEVEL_W-1:0] read_level,
  input wire                    read_gstage,
  input wire                    read_pad,
  input wire                    read_final,
  input wire [`GCR_NAPOT_BITS-1:0] vpn_low,
  input wire [`GCR_NAPOT_BITS-1:0] gpa_low,
  input wire                    m_slook_valid,
  input wire                    m_slook_ready,
  input wire                    m_slook_rsp_valid,
  input wire                    m_glook_valid,
  input wire                    m_glook_ready,
  input wire                    m_glook_rsp_valid,
  input wire                    m_sins_valid,
  input wire                    m_gins_valid,
  input wire [`GCR_KIND_W-1:0]  kind,
  input wire                    idle,
  input wire                    done,
  input wire                    restart,
  input wire                    stale,
  input wire                    fence_hit,
  input wire                    ct,
  input wire [`GCR_LEVEL_W-1:0] s1_top,
  input wire [`GCR_LEVEL_W-1:0] g_top,
  input wire                    detach,
  input wire                    flush_fence_valid,
  // the fence address is not compared
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [`GCR_FENCE_W-1:0] flush_fence,
  /* verilator lint_on UNUSEDSIGNAL */
  input wire                    gbare,
  input wire                    m_hold
);

  // 35 reads for the longest walk, eight updates of at most two exclusive pairs each, plus
  // walk-cache lookups and checks
  localparam int WALK_BOUND = (35 + 8 * 4) * READ_BOUND + 256;

  wire [`GCR_STATUS_W-1:0] status = m_wres[`GCR_XRES_STATUS];
  wire [`GCR_SIZE_W-1:0] size = m_wres[`GCR_XRES_SIZE];
  wire [`GCR_SIZE_W-1:0] s1size = m_wres[`GCR_XRES_S1SIZE];
  wire [`GCR_S1PERM_W-1:0] s1perm = m_wres[`GCR_XRES_S1PERM];
  wire [`GCR_GPERM_W-1:0] gperm = m_wres[`GCR_XRES_GPERM];
  wire implicit = m_wres[`GCR_XRES_IMPL];
  wire s1valid = m_wres[`GCR_XRES_S1VALID];
  wire implicit_write = m_wres[`GCR_XRES_IMPLW];
  wire abit = m_wres[`GCR_XRES_ABIT];
  wire uretry = m_wres[`GCR_XRES_URETRY];
  // an ordinary read fails on slverr or decerr, an exclusive one on anything but exokay
  wire m_r_error = m_ar_lock ? m_r_resp != `GCR_RESP_EXOKAY : m_r_resp[1];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`GCR_PPN_W-1:0] ppn = m_wres[`GCR_XRES_PPN];
  /* verilator lint_on UNUSEDSIGNAL */

  // reads of a constant-time walk: 3 to 5 for one stage, 15 to 35 for two
  int s1_levels;
  int g_levels;
  int ct_reads;

  always_comb begin
    s1_levels = int'(s1_top) + 1;
    g_levels  = int'(g_top) + 1;
    if (kind == `GCR_KIND_G) ct_reads = g_levels;
    else if (kind == `GCR_KIND_S || gbare) ct_reads = s1_levels;
    else ct_reads = s1_levels * (g_levels + 1) + g_levels;
  end

  // outstanding read, write and lookups
  int   attempt_reads;
  logic read_out;
  logic write_out;
  logic slook_out;
  logic glook_out;
  int   attempt_cycles;

  always_ff @(posedge clk) begin
    if (rst) begin
      read_out       <= 1'b0;
      write_out      <= 1'b0;
      slook_out      <= 1'b0;
      glook_out      <= 1'b0;
      attempt_cycles <= 0;
      attempt_reads  <= 0;
    end else begin
      if (m_ar_valid && m_ar_ready) read_out <= 1'b1;
      else if (m_r_valid && m_r_ready) read_out <= 1'b0;
      if (m_aw_valid && m_aw_ready) write_out <= 1'b1;
      else if (m_b_valid && m_b_ready) write_out <= 1'b0;
      if (m_slook_valid && m_slook_ready) slook_out <= 1'b1;
      else if (m_slook_rsp_valid) slook_out <= 1'b0;
      if (m_glook_valid && m_glook_ready) glook_out <= 1'b1;
      else if (m_glook_rsp_valid) glook_out <= 1'b0;
      attempt_cycles <= (idle || done || restart) ? 0 : attempt_cycles + 1;
      if (idle || restart) attempt_reads <= 0;
      else if (m_ar_valid && m_ar_ready && !m_ar_lock) attempt_reads <= attempt_reads + 1;
    end
  end

  // nothing is accepted in reset
  a_reset_quiet :
  assert property (@(posedge clk) rst |-> !s_walk_ready && !m_wres_valid);

  a_ready_when_idle :
  assert property (@(posedge clk) disable iff (rst) s_walk_ready |-> idle);

  // the result is held until taken, unless a fence makes the walk stale
  a_result_held :
  assert property (@(posedge clk) disable iff (rst)
    m_wres_valid && !m_wres_ready && !fence_hit |=> m_wres_valid && $stable(m_wres));

  a_result_only_done :
  assert property (@(posedge clk) disable iff (rst) m_wres_valid |-> done);

  // one memory access, read or write, and one lookup per cache at a time
  a_one_read :
  assert property (@(posedge clk) disable iff (rst) m_ar_valid |-> !read_out && !write_out && !m_aw_valid);

  a_one_write :
  assert property (@(posedge clk) disable iff (rst) m_aw_valid |-> !read_out && !write_out);

  a_r_expected :
  assert property (@(posedge clk) disable iff (rst) m_r_valid |-> read_out);

  a_b_expected :
  assert property (@(posedge clk) disable iff (rst) m_b_valid |-> write_out);

  // only a private walk reads exclusively or writes
  a_write_private :
  assert property (@(posedge clk) disable iff (rst) m_aw_valid || (m_ar_valid && m_ar_lock) |-> private_walk);

  // A write goes only to the address of the last exclusive read that returned EXOKAY, one
  // write per such read.
  logic                 armed;
  logic [`GCR_PA_W-1:0] exclusive_addr;
  logic [`GCR_PA_W-1:0] read_addr;

  always_ff @(posedge clk) begin
    if (rst || idle) begin
      armed <= 1'b0;
    end else if (m_r_valid && m_r_ready) begin
      armed <= m_ar_lock && m_r_resp == `GCR_RESP_EXOKAY;
    end else if (m_aw_valid && m_aw_ready) begin
      armed <= 1'b0;
    end
    if (m_ar_valid && m_ar_ready) read_addr <= m_ar_addr;
    if (m_r_valid && m_r_ready) exclusive_addr <= read_addr;
  end

  a_write_after_exclusive_read :
  assert property (@(posedge clk) disable iff (rst) m_aw_valid |-> armed && m_aw_addr == exclusive_addr);

  // and writes the value read with A set, adding nothing but A and D
  localparam logic [`GCR_PTE_WIDTH-1:0] AD_BITS = (64'd1 << `GCR_PTE_A) | (64'd1 << `GCR_PTE_D);
  logic [`GCR_PTE_WIDTH-1:0] exclusive_data;

  always_ff @(posedge clk) begin
    if (m_r_valid && m_r_ready) exclusive_data <= m_r_data;
  end

  a_write_value :
  assert property (@(posedge clk) disable iff (rst)
    m_aw_valid |-> (m_aw_data & ~AD_BITS) == (exclusive_data & ~AD_BITS) &&
      (m_aw_data & exclusive_data) == exclusive_data && m_aw_data[`GCR_PTE_A]);

  // Exclusive reads, lost monitors and changed values of the current update. A second
  // read follows only a lost monitor; a second change or lost monitor, or a changed value
  // that fails the checks, ends the walk with a retry.
  logic [`GCR_PTE_WIDTH-1:0] update_used;
  logic [1:0]                update_reads;
  logic [1:0]                update_lost;
  logic [1:0]                update_changes;
  logic                      update_rejected;

  wire exclusive_r = m_r_valid && m_r_ready && m_ar_lock;
  wire update_changed = exclusive_r && m_r_resp == `GCR_RESP_EXOKAY && m_r_data != update_used;
  wire update_lost_now = m_b_valid && m_b_ready && m_b_resp == `GCR_RESP_OKAY;

  always_ff @(posedge clk) begin
    if (update_start) update_used <= update_value;
    else if (update_changed) update_used <= m_r_data;
    if (rst || update_start) begin
      update_reads    <= '0;
      update_lost     <= '0;
      update_changes  <= '0;
      update_rejected <= 1'b0;
    end else begin
      if (m_ar_valid && m_ar_ready && m_ar_lock) update_reads <= update_reads + 1'b1;
      if (update_lost_now) update_lost <= update_lost + 1'b1;
      if (update_changed) update_changes <= update_changes + 1'b1;
      if (update_changed && !recheck_ok) update_rejected <= 1'b1;
    end
  end

  a_update_pairs :
  assert property (@(posedge clk) disable iff (rst)
    m_ar_valid && m_ar_lock |-> update_reads < 2 && update_reads == update_lost);

  a_update_write_checked :
  assert property (@(posedge clk) disable iff (rst)
    m_aw_valid |-> update_changes < 2 && !update_rejected);

  a_update_retry :
  assert property (@(posedge clk) disable iff (rst)
    !stale && (update_changed && (update_changes != 0 || !recheck_ok) || update_lost_now && update_lost != 0) |->
      ##2 restart || finish && res_uretry && res_status == `GCR_ST_OK);

  a_update_repeat :
  assert property (@(posedge clk) disable iff (rst)
    !stale && update_lost_now && update_lost == 0 |=> m_ar_valid && m_ar_lock || stale);

  // RRESP other than EXOKAY to an exclusive read, and BRESP SLVERR or DECERR, are access faults
  a_update_fault :
  assert property (@(posedge clk) disable iff (rst)
    !stale && (exclusive_r && m_r_resp != `GCR_RESP_EXOKAY || m_b_valid && m_b_ready && m_b_resp[1]) |->
      ##2 restart || finish && !res_uretry && res_status == `GCR_ST_AF);

  a_write_waits_b :
  assert property (@(posedge clk) disable iff (rst) write_out |-> m_b_ready);

  // the lock marks the reads of an update only, and stays through its response
  a_lock_stable :
  assert property (@(posedge clk) disable iff (rst) read_out && !m_r_valid |-> $stable(m_ar_lock));

  a_lock_updating :
  assert property (@(posedge clk) disable iff (rst) m_ar_valid && m_ar_lock |-> updating);

  // a fence waits for every write a walk it marks has out, and for nothing else
  a_fence_wait_covers :
  assert property (@(posedge clk) disable iff (rst)
    (write_out || (m_aw_valid && m_aw_ready)) && (stale || fence_hit) |-> m_fence_wait);

  a_fence_wait_only_writes :
  assert property (@(posedge clk) disable iff (rst)
    m_fence_wait |-> (write_out || (m_aw_valid && m_aw_ready)) && (stale || fence_hit));

  // the result leaves only after the last write's response
  a_result_no_access_out :
  assert property (@(posedge clk) disable iff (rst) m_wres_valid |-> !write_out && !read_out);

  a_stale_while_write_out :
  assert property (@(posedge clk) disable iff (rst)
    stale && write_out && !m_b_valid |=> stale);

  // the update flags
  a_result_retry :
  assert property (@(posedge clk) disable iff (rst)
    m_wres_valid && uretry |-> private_walk && status == `GCR_ST_OK && !s1valid && !implicit && !abit &&
      !implicit_write);

  a_result_abit :
  assert property (@(posedge clk) disable iff (rst)
    m_wres_valid && abit |-> status == `GCR_ST_GPF && implicit && !implicit_write);

  a_result_implicit_write :
  assert property (@(posedge clk) disable iff (rst)
    m_wres_valid && implicit_write |-> status == `GCR_ST_GPF && implicit && private_walk &&
      kind == `GCR_KIND_VS);

  a_one_slookup :
  assert property (@(posedge clk) disable iff (rst) m_slook_valid |-> !slook_out);

  a_one_glookup :
  assert property (@(posedge clk) disable iff (rst) m_glook_valid |-> !glook_out);

  a_slookup_answer_expected :
  assert property (@(posedge clk) disable iff (rst) m_slook_rsp_valid |-> slook_out);

  a_glookup_answer_expected :
  assert property (@(posedge clk) disable iff (rst) m_glook_rsp_valid |-> glook_out);

  // a stale walk issues and writes nothing
  a_stale_quiet :
  assert property (@(posedge clk) disable iff (rst)
    stale |-> !m_wres_valid && !m_sins_valid && !m_gins_valid && !m_ar_valid && !m_aw_valid &&
              !m_slook_valid && !m_glook_valid);

  // every attempt ends within the bound
  a_walk_bound :
  assert property (@(posedge clk) disable iff (rst) attempt_cycles < WALK_BOUND);

  // result fields that follow from the kind
  a_result_kind_s :
  assert property (@(posedge clk) disable iff (rst)
    m_wres_valid && kind == `GCR_KIND_S |-> gperm == '0 && status != `GCR_ST_GPF && !implicit);

  a_result_kind_g :
  assert property (@(posedge clk) disable iff (rst)
    m_wres_valid && kind == `GCR_KIND_G |-> !s1valid && s1perm == '0 && !implicit);

  a_result_sizes :
  assert property (@(posedge clk) disable iff (rst)
    m_wres_valid && status == `GCR_ST_OK && !uretry |->
      s1valid == (kind != `GCR_KIND_G) && size <= s1size && s1size <= `GCR_SIZE_256T);

  // one leaf gives both sizes
  a_result_one_leaf_sizes :
  assert property (@(posedge clk) disable iff (rst)
    m_wres_valid && status == `GCR_ST_OK && (kind != `GCR_KIND_VS || gbare) |-> size == s1size);

  // Leaves of the current attempt, read straight off the PTE data. A NAPOT leaf is a
  // level-0 leaf with N set and ppn[3:0] = 1000; any other N ends the walk with a fault.
  wire r_taken = m_r_valid && m_r_ready && !stale && !read_pad && !m_r_error && !m_ar_lock;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`GCR_PPN_W-1:0] r_ppn = m_r_data[`GCR_PTE_PPN];
  /* verilator lint_on UNUSEDSIGNAL */
  wire r_leaf = m_r_data[`GCR_PTE_R] || m_r_data[`GCR_PTE_X];
  wire r_napot = r_leaf && m_r_data[`GCR_PTE_N] && read_level == '0 &&
      r_ppn[`GCR_NAPOT_BITS-1:0] == `GCR_NAPOT_PPN;
  wire r_napot_reserved = m_r_data[`GCR_PTE_N] && !r_napot;

  // The changed value of an exclusive read replaces the leaf when the walk goes on with it,
  // the first change of an update that passes the checks. The G-stage leaf of a VS PTE page
  // is written after the first-stage leaf was read, so its value changes no state here.
  wire x_taken = update_changed && update_changes == '0 && recheck_ok && !stale && !update_gleaf;
  wire leaf_taken = r_taken && r_leaf || x_taken;

  logic                        s1_napot;
  logic                        g_napot;
  logic                        g_leaf_4k;
  logic                        implicit_napot;
  logic [`GCR_NAPOT_BITS-1:0]  implicit_bits;

  always_ff @(posedge clk) begin
    if (rst || idle || restart) begin
      s1_napot       <= 1'b0;
      g_napot        <= 1'b0;
      g_leaf_4k      <= 1'b0;
      implicit_napot <= 1'b0;
    end else if (leaf_taken && !read_gstage) begin
      s1_napot <= r_napot;
    end else if (leaf_taken && read_gstage && read_final) begin
      g_napot   <= r_napot;
      g_leaf_4k <= read_level == '0 && !m_r_data[`GCR_PTE_N];
    end else if (leaf_taken && read_gstage) begin
      implicit_napot <= r_napot;
      implicit_bits  <= gpa_low;
    end else if (m_ar_valid && m_ar_ready && !m_ar_lock) begin
      implicit_napot <= 1'b0;
    end
  end

  // A reserved N ends the walk with a fault of its stage, implicit for a G-stage PTE
  // met while reading a first-stage PTE. Only padding reads follow it.
  logic                 napot_end;
  logic                 napot_end_gstage;
  logic                 napot_end_implicit;
  logic [`GCR_PA_W-1:0] napot_end_addr;

  always_ff @(posedge clk) begin
    if (rst || idle || restart) begin
      napot_end <= 1'b0;
    end else if (r_taken && r_napot_reserved) begin
      napot_end <= 1'b1;
    end
    if (r_taken && r_napot_reserved) begin
      napot_end_gstage   <= read_gstage;
      napot_end_implicit <= read_gstage && !read_final;
    end
    if (m_ar_valid && m_ar_ready) napot_end_addr <= m_ar_addr;
  end

  a_napot_reserved_ends :
  assert property (@(posedge clk) disable iff (rst)
    napot_end |-> !m_slook_valid && !m_glook_valid && (!m_ar_valid || ct && m_ar_addr == napot_end_addr));

  // a changed value that the walk goes on with is a leaf with no reserved N
  a_napot_update_value :
  assert property (@(posedge clk) disable iff (rst)
    x_taken |-> r_leaf && !r_napot_reserved);

  a_napot_reserved_fault :
  assert property (@(posedge clk) disable iff (rst)
    napot_end && m_wres_valid |->
      status == (napot_end_gstage ? `GCR_ST_GPF : `GCR_ST_PF) && implicit == napot_end_implicit);

  // a 64 KiB size comes only from a NAPOT leaf
  a_napot_size_source :
  assert property (@(posedge clk) disable iff (rst)
    m_wres_valid && status == `GCR_ST_OK && size == `GCR_SIZE_64K |-> s1_napot || g_napot);

  a_napot_s1size_source :
  assert property (@(posedge clk) disable iff (rst)
    m_wres_valid && status == `GCR_ST_OK && s1size == `GCR_SIZE_64K |->
      size == `GCR_SIZE_64K && (kind == `GCR_KIND_G ? g_napot : s1_napot));

  // A NAPOT first-stage leaf gives 64 KiB, or 4 KiB for both sizes over a 4 KiB G-stage
  // page. An abandoned update answers with a retry and no sizes.
  a_napot_s1_leaf_size :
  assert property (@(posedge clk) disable iff (rst)
    m_wres_valid && status == `GCR_ST_OK && !uretry && kind != `GCR_KIND_G && s1_napot |->
      (g_leaf_4k ? size == `GCR_SIZE_4K && s1size == `GCR_SIZE_4K : size == `GCR_SIZE_64K && s1size == `GCR_SIZE_64K));

  a_napot_g_leaf_size :
  assert property (@(posedge clk) disable iff (rst)
    m_wres_valid && status == `GCR_ST_OK && !uretry && kind != `GCR_KIND_S && g_napot |->
      size <= `GCR_SIZE_64K && (kind == `GCR_KIND_VS || s1size == `GCR_SIZE_64K));

  // a NAPOT translation takes bits 3:0 of its page number from the page translated
  a_napot_ppn_bits :
  assert property (@(posedge clk) disable iff (rst)
    m_wres_valid && status == `GCR_ST_OK && size == `GCR_SIZE_64K |->
      ppn[`GCR_NAPOT_BITS-1:0] == vpn_low);

  // and so does the read of a first-stage PTE through a NAPOT G-stage leaf
  a_napot_implicit_read_bits :
  assert property (@(posedge clk) disable iff (rst)
    implicit_napot && m_ar_valid && !m_ar_lock && !read_pad |-> m_ar_addr[12+:`GCR_NAPOT_BITS] == implicit_bits);

  // a first-stage leaf with A clear ends a two-stage walk before the G stage; a G-stage leaf
  // that gives a translation is a user page
  a_result_a_clear_stops :
  assert property (@(posedge clk) disable iff (rst)
    m_wres_valid && status == `GCR_ST_OK && !uretry && kind == `GCR_KIND_VS && !gbare && !s1perm[`GCR_S1_A] |->
      gperm == '0);

  a_result_g_user :
  assert property (@(posedge clk) disable iff (rst)
    m_wres_valid && status == `GCR_ST_OK && !uretry && kind != `GCR_KIND_S &&
      (kind == `GCR_KIND_G || s1perm[`GCR_S1_A]) |-> gperm[`GCR_GS_U]);

  // a constant-time walk issues exactly the full read count of its mode
  a_ct_reads :
  assert property (@(posedge clk) disable iff (rst)
    m_wres_valid && ct |-> attempt_reads == ct_reads);

  // the ppn field of a guest-page fault holds the 8-byte aligned offset of a
  // pte for an implicit fault, and nothing for a final one
  a_gpf_offset :
  assert property (@(posedge clk) disable iff (rst)
    m_wres_valid && status == `GCR_ST_GPF |->
      m_wres[`GCR_XRES_PPN] >> 12 == 0 && m_wres[`GCR_XRES_PPN] % 8 == 0 && (implicit || m_wres[`GCR_XRES_PPN] == 0));

  // a bare g stage grants every g-stage permission
  a_bare_gperm :
  assert property (@(posedge clk) disable iff (rst)
    m_wres_valid && status == `GCR_ST_OK && !uretry && kind == `GCR_KIND_VS && gbare |-> gperm == '1);

  a_hold_busy :
  assert property (@(posedge clk) disable iff (rst) m_hold |-> !idle);

  // restarts of the current walk, counted in the fence cycle of every new mark
  int restarts;

  always_ff @(posedge clk) begin
    if (rst || (s_walk_valid && s_walk_ready)) restarts <= 0;
    else if (fence_hit && !stale && restarts < 2) restarts <= restarts + 1;
  end

  a_hold_after_second_restart :
  assert property (@(posedge clk) disable iff (rst) m_hold == (restarts == 2 && !idle));

  // A marked walk begins again in the cycle after its outstanding read returns, or in the
  // cycle after the mark shows when no read is outstanding. An update takes one cycle more
  // to end, after its read or write response.
  a_restart_without_read :
  assert property (@(posedge clk) disable iff (rst)
    stale && !updating && (!read_out || (m_r_valid && m_r_ready)) |=> restart && !stale);

  a_restart_after_update :
  assert property (@(posedge clk) disable iff (rst)
    stale && updating && !write_out && (!read_out || (m_r_valid && m_r_ready)) |-> ##[1:2] restart);

  a_stale_while_read_out :
  assert property (@(posedge clk) disable iff (rst)
    stale && read_out && !m_r_valid |=> stale);

  // A pointer at level 0 ends the walk with a fault of its stage. Nothing is looked
  // up or read after it but the padding of a constant-time walk, at the same address.
  logic                 l0_end;
  logic                 l0_gstage;
  logic [`GCR_PA_W-1:0] last_addr;

  wire l0_pointer = m_r_valid && m_r_ready && !stale && !read_pad && !m_r_error && !m_ar_lock &&
      read_pointer && read_level == '0;

  always_ff @(posedge clk) begin
    if (rst || idle || restart) begin
      l0_end <= 1'b0;
    end else if (l0_pointer) begin
      l0_end <= 1'b1;
    end
    if (l0_pointer) l0_gstage <= read_gstage;
    if (m_ar_valid && m_ar_ready) last_addr <= m_ar_addr;
  end

  a_l0_pointer_ends :
  assert property (@(posedge clk) disable iff (rst)
    l0_end |-> !m_slook_valid && !m_glook_valid && (!m_ar_valid || ct && m_ar_addr == last_addr));

  a_l0_pointer_fault :
  assert property (@(posedge clk) disable iff (rst)
    l0_end && m_wres_valid |-> status == (l0_gstage ? `GCR_ST_GPF : `GCR_ST_PF));

  a_result_implicit :
  assert property (@(posedge clk) disable iff (rst)
    m_wres_valid && implicit |-> status == `GCR_ST_GPF && !s1valid);

  // A walk is detached by the detach bit of its request, by a matching fence in the cycle
  // that it is taken, or by a fence that marks it, and stays so until the walker takes the
  // next request. It answers, but looks up and inserts nothing.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`GCR_PACC_W-1:0] req_pacc = s_walk_req[`GCR_WREQ_PACC];
  /* verilator lint_on UNUSEDSIGNAL */
  logic detach_expect;

  always_ff @(posedge clk) begin
    if (rst) detach_expect <= 1'b0;
    else if (s_walk_valid && s_walk_ready)
      detach_expect <= req_pacc[`GCR_PACC_DETACH] || flush_fence_valid && fence_takes(s_walk_req);
    else if (fence_hit) detach_expect <= 1'b1;
  end

  // fence filter on a request context, the address ignored
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic fence_takes(logic [`GCR_WREQ_W-1:0] q);
    logic asid_ok;
    logic hit;
    asid_ok = !flush_fence[`GCR_FENCE_ASV] || flush_fence[`GCR_FENCE_ASID] == q[`GCR_CTX_ASID];
    case (flush_fence[`GCR_FENCE_TYPE])
      `GCR_FENCE_SFENCE: hit = q[`GCR_CTX_KIND] == `GCR_KIND_S && asid_ok;
      `GCR_FENCE_VVMA:
      hit = q[`GCR_CTX_KIND] == `GCR_KIND_VS && q[`GCR_CTX_VMID] == flush_fence[`GCR_FENCE_VMID] && asid_ok;
      `GCR_FENCE_GVMA:
      hit = (q[`GCR_CTX_KIND] == `GCR_KIND_VS || q[`GCR_CTX_KIND] == `GCR_KIND_G) &&
          (!flush_fence[`GCR_FENCE_VMV] || q[`GCR_CTX_VMID] == flush_fence[`GCR_FENCE_VMID]);
      default: hit = 1'b0;
    endcase
    return hit && (!flush_fence[`GCR_FENCE_DONLY] || q[`GCR_CTX_DOM] == flush_fence[`GCR_FENCE_DOM]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  a_detach_state :
  assert property (@(posedge clk) disable iff (rst) !idle |-> detach == detach_expect);

  a_detach_flag :
  assert property (@(posedge clk) disable iff (rst)
    m_wres_valid |-> m_wres[`GCR_WRES_DETACH] == detach_expect);

  a_detach_no_insert :
  assert property (@(posedge clk) disable iff (rst)
    detach_expect |-> !m_sins_valid && !m_gins_valid);

  a_detach_no_lookup :
  assert property (@(posedge clk) disable iff (rst)
    detach_expect |-> !m_slook_valid && !m_glook_valid);

endmodule

bind gcr_walk gcr_walk_chk u_walk_chk (
  .clk              (clk),
  .rst              (rst),
  .s_walk_valid     (s_walk_valid),
  .s_walk_ready     (s_walk_ready),
  .s_walk_req       (s_walk_req),
  .m_wres_valid     (m_wres_valid),
  .m_wres_ready     (m_wres_ready),
  .m_wres           (m_wres),
  .m_ar_valid       (m_ar_valid),
  .m_ar_ready       (m_ar_ready),
  .m_ar_addr        (m_ar_addr),
  .m_ar_lock        (m_ar_lock),
  .m_r_valid        (m_r_valid),
  .m_r_ready        (m_r_ready),
  .m_r_resp         (m_r_resp),
  .m_aw_valid       (m_aw_valid),
  .m_aw_ready       (m_aw_ready),
  .m_aw_addr        (m_aw_addr),
  .m_aw_data        (m_aw_data),
  .m_b_valid        (m_b_valid),
  .m_b_ready        (m_b_ready),
  .m_b_resp         (m_b_resp),
  .m_fence_wait     (m_fence_wait),
  .update_start     (update_start),
  .update_value     (gwrite_reg ? gleaf_pte_reg : leaf_pte_reg),
  .update_gleaf     (gwrite_reg),
  .recheck_ok       (recheck_ok),
  .finish           (state_reg == ST_FINISH),
  .res_status       (res_reg[`GCR_XRES_STATUS]),
  .res_uretry       (res_reg[`GCR_XRES_URETRY]),
  .private_walk     (private_reg),
  .updating         (state_reg == ST_UPDATE || state_reg == ST_UPDATE_WAIT),
  .m_r_data         (m_r_data),
  .read_pointer     (m_r_data[`GCR_PTE_V] && !pte_leaf),
  .read_level       (pte_level),
  .read_gstage      (phase == PH_G),
  .read_pad         (phase == PH_PAD),
  .read_final       (gpa_final),
  .vpn_low          (vpn[`GCR_NAPOT_BITS-1:0]),
  .gpa_low          (gpa_page[`GCR_NAPOT_BITS-1:0]),
  .m_slook_valid    (m_slook_valid),
  .m_slook_ready    (m_slook_ready),
  .m_slook_rsp_valid(m_slook_rsp_valid),
  .m_glook_valid    (m_glook_valid),
  .m_glook_ready    (m_glook_ready),
  .m_glook_rsp_valid(m_glook_rsp_valid),
  .m_sins_valid     (m_sins_valid),
  .m_gins_valid     (m_gins_valid),
  .kind             (kind_reg),
  .idle             (state_reg == ST_IDLE),
  .done             (state_reg == ST_DONE),
  .restart          (state_reg == ST_START),
  .stale            (stale_reg),
  .fence_hit        (fence_hit),
  .ct               (ct_reg),
  .s1_top           (s1_top),
  .g_top            (g_top),
  .detach           (detach_reg),
  .flush_fence_valid(flush_fence_valid),
  .flush_fence      (flush_fence),
  .gbare            (g_bare),
  .m_hold           (m_hold)
);
