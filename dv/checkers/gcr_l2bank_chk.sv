`include "gcr_defs.vh"

module gcr_l2bank_chk #(
    parameter int NCORES     = 8,
    parameter int L2_ENTRIES = 2048,
    parameter int L2_WAYS    = 8,
    parameter int NDOMAINS   = 16,
    parameter int TAG_W      = `GCR_DOMTAG_W(NDOMAINS)
) (
    input logic clk,
    input logic rst,

    // lookup and fill inputs
    input logic                    s_req_valid,
    input logic                    s_req_ready,
    input logic [`GCR_L2REQ_W-1:0] s_req,
    input logic                    fill_ready,
    input logic                    fill_valid,
    input logic                    fill_wait,

    // fence work ahead of the input, and the lookup-starvation hold
    input logic mop_valid,
    input logic lookup_block,
    input logic mop_starve,

    // output queue
    input logic                    m_out_valid,
    input logic [`GCR_L2RSP_W-1:0] m_out_rsp,
    input logic [    4*NCORES-1:0] m_out_waiters,
    input logic [    4*NCORES-1:0] m_out_taken,
    input logic                    oq_push,
    input logic [    4*NCORES-1:0] oq_push_waiters,
    input logic [             2:0] oq_count,
    input logic                    s2_valid,
    input logic                    s3_valid,

    // set write in s3
    input logic                                    set_write,
    input logic [$clog2(L2_ENTRIES/L2_WAYS/4)-1:0] write_set,
    input logic [             $clog2(L2_WAYS)-1:0] write_way,
    input logic [                  `GCR_DOM_W-1:0] write_domain,
    input logic [                 `GCR_KIND_W-1:0] write_kind,
    input logic [          L2_WAYS*`GCR_L2E_W-1:0] write_word,
    input logic [                L2_ENTRIES/4-1:0] valid_reg,
    input logic [                L2_ENTRIES/4-1:0] valid_next,
    input logic [    L2_ENTRIES/4*`GCR_KIND_W-1:0] kind_reg,
    input logic [          L2_ENTRIES/4*TAG_W-1:0] domain_reg,

    // a set-array hit resolved in s3 and the napot flag of its entry
    input logic                   lookup_hit,
    input logic                   s3_set_hit,
    input logic                   hit_napot,
    input logic [`GCR_SIZE_W-1:0] hit_size,

    // way masks and the fill's victim choice in s2
    input logic [        16*L2_WAYS-1:0] way_mask_all,
    input logic                          s2_fill,
    input logic [           L2_WAYS-1:0] s2_mask,
    input logic [           L2_WAYS-1:0] s2_valid_ways,
    input logic [           L2_WAYS-1:0] s2_own_ways,
    input logic                          s2_victim_valid,
    input logic [   $clog2(L2_WAYS)-1:0] s2_victim_way,
    input logic [        `GCR_DOM_W-1:0] s2_domain,
    input logic                          s2_lookup,
    input logic [           L2_WAYS-1:0] s2_way_match,
    input logic                          s3_fill,
    input logic                          sp_wr_valid,
    input logic [           L2_WAYS-1:0] sp_wr_mask,
    input logic [        `GCR_DOM_W-1:0] sp_wr_domain,

    // miss table
    input logic                                    miss_allocated,
    input logic                                    miss_joined,
    input logic                                    miss_retry,
    input logic [                  `GCR_DOM_W-1:0] miss_domain,
    input logic [                  `GCR_SRC_W-1:0] miss_src,
    input logic [           `GCR_MISS_ENTRIES-1:0] alloc_hot,
    input logic [           `GCR_MISS_ENTRIES-1:0] match_hot,
    input logic                                    free_valid,
    input logic [               `GCR_MENTRY_W-1:0] free_entry,
    input logic                                    grant_valid,
    input logic [               `GCR_MENTRY_W-1:0] grant_entry,
    input logic [           `GCR_MISS_ENTRIES-1:0] entry_queued,
    input logic [           `GCR_MISS_ENTRIES-1:0] entry_walking,
    input logic [         `GCR_MISS_ENTRIES*2-1:0] entry_state,
    input logic [     `GCR_MISS_ENTRIES*TAG_W-1:0] entry_owner,
    input logic [`GCR_MISS_ENTRIES*`GCR_SRC_W-1:0] entry_holder,
    input logic                                    sources_recorded,

    // detach: fence broadcast, re-sends, detached walk results and entries
    input logic                                    flush_fence_valid,
    input logic [                `GCR_FENCE_W-1:0] flush_fence,
    input logic                                    fill_detach,
    input logic [                  `GCR_CTX_W-1:0] s2_ctx,
    input logic                                    s3_lookup,
    input logic [                  `GCR_CTX_W-1:0] s3_ctx,
    input logic [           `GCR_MISS_ENTRIES-1:0] entry_detached,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [                `GCR_L2RSP_W-1:0] oq_push_rsp
    /* verilator lint_on UNUSEDSIGNAL */
);

  // a stored domain tag widened to a domain
  function automatic logic [`GCR_DOM_W-1:0] stored_domain(logic [TAG_W-1:0] stored);
    stored_domain = '0;
    stored_domain[TAG_W-1:0] = stored;
  endfunction

  localparam int ENTRIES = L2_ENTRIES / 4;
  localparam int MISS_ENTRIES = `GCR_MISS_ENTRIES;
  localparam logic [1:0] ST_FREE = 2'd0;
  localparam logic [1:0] ST_RESERVED = 2'd3;

  // input handshakes
  assert property (@(posedge clk) disable iff (rst)
    s_req_valid && !s_req_ready |=> s_req_valid && $stable(
      s_req
  ))
  else $error("l2bank: bank input register changed before it was taken");

  assert property (@(posedge clk) rst |-> !s_req_ready && !fill_ready)
  else $error("l2bank: ready during reset");

  assert property (@(posedge clk) disable iff (rst) fill_valid |-> fill_ready)
  else $error("l2bank: fill entered while the bank could not take it");

  assert property (@(posedge clk) disable iff (rst) !(fill_valid && s_req_valid && s_req_ready))
  else $error("l2bank: lookup issued beside a fill");

  a_fill_waited :
  assert property (@(posedge clk) disable iff (rst) fill_valid |-> fill_wait)
  else $error("l2bank: fill granted without its wait flag");

  // lookup-starvation hold: after 2S consecutive cycles in which a lookup or fill waits at
  // the input behind fence work, the fence ports stay closed up to the cycle it enters S1
  localparam int SETS = L2_ENTRIES / (4 * L2_WAYS);
  localparam int HOLD_AFTER = 2 * SETS;

  wire input_waits = s_req_valid || fill_wait;
  wire input_enters = (s_req_valid && s_req_ready) || (fill_valid && fill_ready);
  wire fence_work = mop_valid || lookup_block;
  wire starve_counted = input_waits && fence_work && !input_enters;
  int  starve_run;

  always_ff @(posedge clk) begin
    if (rst || !starve_counted) starve_run <= 0;
    else if (starve_run < HOLD_AFTER) starve_run <= starve_run + 1;
  end

  a_starve_hold :
  assert property (@(posedge clk) disable iff (rst) starve_run >= HOLD_AFTER |-> mop_starve)
  else $error("l2bank: fence ports open after %0d counted cycles of waiting", HOLD_AFTER);

  a_starve_owed :
  assert property (@(posedge clk) disable iff (rst) mop_starve |-> starve_run >= HOLD_AFTER)
  else $error("l2bank: starvation hold raised after %0d counted cycles", starve_run);

  // output queue: room counted over the queue and the ops in flight
  assert property (@(posedge clk) disable iff (rst)
    (32'(oq_count) + 32'(s2_valid) + 32'(s3_valid)) <= 4)
  else $error("l2bank: output queue overcommitted");

  assert property (@(posedge clk) disable iff (rst) oq_push |-> oq_count < 3'd4)
  else $error("l2bank: output queue overflow");

  assert property (@(posedge clk) disable iff (rst) oq_push |-> oq_push_waiters != '0)
  else $error("l2bank: output entry without a waiter");

  assert property (@(posedge clk) disable iff (rst) !m_out_valid |-> m_out_taken == '0)
  else $error("l2bank: response taken from an empty queue");

  // every waiter bit is delivered exactly once
  assert property (@(posedge clk) disable iff (rst) (m_out_taken & ~m_out_waiters) == '0)
  else $error("l2bank: waiter bit taken twice or never set");

  assert property (@(posedge clk) disable iff (rst)
    m_out_valid && ((m_out_waiters & ~m_out_taken) != '0) |=>
      m_out_valid && (m_out_waiters == $past(
      m_out_waiters & ~m_out_taken
  )) && $stable(
      m_out_rsp
  ))
  else $error("l2bank: head changed before all its waiters were delivered");

  // no fill evicts another domain's entry
  function automatic int slot(int set, int way);
    return set * L2_WAYS + way;
  endfunction

  assert property (@(posedge clk) disable iff (rst) set_write && valid_reg[slot(
      int'(write_set), int'(write_way)
  )] |-> stored_domain(domain_reg[slot(
      int'(write_set), int'(write_way)
  )*TAG_W+:TAG_W]) == write_domain)
  else $error("l2bank: fill evicted another domain's entry");

  // A fill writes only into a way of its domain's mask as it stood at the victim choice in
  // s2, so an empty mask never fills the set array or offers a superpage write.
  logic [L2_WAYS-1:0] chosen_mask;
  logic [`GCR_DOM_W-1:0] chosen_domain;
  logic chosen_valid;

  always_ff @(posedge clk) begin
    chosen_valid  <= !rst && s2_fill;
    chosen_mask   <= way_mask_all[s2_domain*L2_WAYS+:L2_WAYS];
    chosen_domain <= s2_domain;
  end

  // victim choice: a free way of the mask first, else one of the domain's own ways in the
  // mask, else none
  a_victim_exists :
  assert property (@(posedge clk) disable iff (rst)
    s2_fill |-> s2_victim_valid == ((s2_mask & (~s2_valid_ways | s2_own_ways)) != '0));

  a_victim_allowed :
  assert property (@(posedge clk) disable iff (rst)
    s2_fill && s2_victim_valid |-> s2_mask[s2_victim_way] &&
      (!s2_valid_ways[s2_victim_way] || s2_own_ways[s2_victim_way]));

  a_victim_free_first :
  assert property (@(posedge clk) disable iff (rst)
    s2_fill && s2_victim_valid && (s2_mask & ~s2_valid_ways) != '0 |->
      !s2_valid_ways[s2_victim_way]);

  a_fill_from_s2 :
  assert property (@(posedge clk) disable iff (rst)
    set_write || sp_wr_valid |-> s3_fill && chosen_valid && chosen_domain == write_domain);

  a_fill_in_mask :
  assert property (@(posedge clk) disable iff (rst) set_write |-> chosen_mask[write_way]);

  a_super_in_mask :
  assert property (@(posedge clk) disable iff (rst)
    sp_wr_valid |-> chosen_mask != '0 && sp_wr_mask == chosen_mask && sp_wr_domain == write_domain);

  // no set holds two valid entries that one lookup would hit
  // only the first-stage G bit of the entry is read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bit global_bit(logic [`GCR_L2E_W-1:0] entry);
    logic [`GCR_S1PERM_W-1:0] perm;
    perm = entry[`GCR_L2E_S1PERM];
    return perm[`GCR_S1_G];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic bit same_lookup(
      logic [`GCR_L2E_W-1:0] a, logic [`GCR_KIND_W-1:0] a_kind, logic [`GCR_DOM_W-1:0] a_domain,
      logic [`GCR_L2E_W-1:0] b, logic [`GCR_KIND_W-1:0] b_kind, logic [`GCR_DOM_W-1:0] b_domain);
    if (a_kind != b_kind || a_domain != b_domain) return 1'b0;
    if (a[`GCR_L2E_VPN] != b[`GCR_L2E_VPN]) return 1'b0;
    if (a_kind != `GCR_KIND_S && a[`GCR_L2E_VMID] != b[`GCR_L2E_VMID]) return 1'b0;
    if (a_kind != `GCR_KIND_G && !global_bit(
            a
        ) && !global_bit(
            b
        ) && a[`GCR_L2E_ASID] != b[`GCR_L2E_ASID]) begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // arguments carry the sampled values into the function
  function automatic bit write_overlaps(
      logic [L2_WAYS*`GCR_L2E_W-1:0] word, int set, int way, logic [`GCR_KIND_W-1:0] kind,
      logic [`GCR_DOM_W-1:0] domain, logic [ENTRIES-1:0] valid,
      logic [ENTRIES*`GCR_KIND_W-1:0] kinds, logic [ENTRIES*TAG_W-1:0] domains);
    logic [`GCR_L2E_W-1:0] written;
    int s;
    written = word[way*`GCR_L2E_W+:`GCR_L2E_W];
    for (int w = 0; w < L2_WAYS; w++) begin
      s = slot(set, w);
      if (w != way && valid[s] && same_lookup(
              word[w*`GCR_L2E_W+:`GCR_L2E_W],
              kinds[s*`GCR_KIND_W+:`GCR_KIND_W],
              stored_domain(domains[s*TAG_W+:TAG_W]),
              written,
              kind,
              domain
          )) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // the ways that stay valid beside the write, after the fill has cleared the ones it replaces
  assert property (@(posedge clk) disable iff (rst) set_write |-> !write_overlaps(
      write_word,
      int'(write_set),
      int'(write_way),
      write_kind,
      write_domain,
      valid_next,
      kind_reg,
      domain_reg
  ))
  else
    $error(
        "l2bank: set %0d would hold two entries matching one lookup after the write of way %0d",
        write_set,
        write_way
    );

  a_set_one_match :
  assert property (@(posedge clk) disable iff (rst) s2_lookup |-> $onehot0(s2_way_match))
  else $error("l2bank: lookup matched two ways of one set");

  // a set-array hit on a marked entry returns the whole 64 KiB page
  a_napot_hit_size :
  assert property (@(posedge clk) disable iff (rst)
    lookup_hit && s3_set_hit |-> hit_size == (hit_napot ? `GCR_SIZE_64K : `GCR_SIZE_4K))
  else $error("l2bank: set hit of size %0d on an entry marked %0d", hit_size, hit_napot);

  // miss table: a shadow of live entries, each freed exactly once per allocation
  logic [MISS_ENTRIES-1:0] live_reg;
  logic [MISS_ENTRIES-1:0] free_hot;
  logic [MISS_ENTRIES-1:0] grant_hot;

  always_comb begin
    for (int e = 0; e < MISS_ENTRIES; e++) begin
      free_hot[e]  = free_valid && (free_entry == e[`GCR_MENTRY_W-1:0]);
      grant_hot[e] = grant_valid && (grant_entry == e[`GCR_MENTRY_W-1:0]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      live_reg <= '0;
    end else begin
      live_reg <= (live_reg & ~free_hot) | (miss_allocated ? alloc_hot : '0);
    end
  end

  assert property (@(posedge clk) disable iff (rst) miss_allocated |-> $onehot(alloc_hot))
  else $error("l2bank: allocation without exactly one entry");

  assert property (@(posedge clk) disable iff (rst) miss_allocated |-> (alloc_hot & live_reg) == '0)
  else $error("l2bank: allocation of a live miss entry");

  assert property (@(posedge clk) disable iff (rst) free_valid |-> (free_hot & live_reg) != '0)
  else $error("l2bank: miss entry freed twice or never allocated");

  assert property (@(posedge clk) disable iff (rst) free_valid |-> (free_hot & entry_walking) != '0)
  else $error("l2bank: miss entry freed before its walk");

  assert property (@(posedge clk) disable iff (rst) grant_valid |-> (grant_hot & entry_queued) != '0)
  else $error("l2bank: walker granted to an entry that is not queued");

  assert property (@(posedge clk) disable iff (rst) miss_joined |-> $onehot(match_hot & live_reg))
  else $error("l2bank: join without exactly one live entry");

  assert property (@(posedge clk) disable iff (rst) (entry_queued | entry_walking) == live_reg)
  else $error("l2bank: busy entries differ from the allocations");

  // an allocation takes a free entry while no retried source is recorded, or one reserved for
  // the miss's own source and domain
  function automatic logic [MISS_ENTRIES-1:0] takeable(logic [MISS_ENTRIES*2-1:0] states,
                                                       logic [MISS_ENTRIES*TAG_W-1:0] owners,
                                                       logic [MISS_ENTRIES*`GCR_SRC_W-1:0] holders,
                                                       logic [`GCR_DOM_W-1:0] domain,
                                                       logic [`GCR_SRC_W-1:0] src,
                                                       logic recorded);
    logic [1:0] state;
    for (int e = 0; e < MISS_ENTRIES; e++) begin
      state = states[e*2+:2];
      takeable[e] = (state == ST_FREE && !recorded) ||
          (state == ST_RESERVED && stored_domain(owners[e*TAG_W+:TAG_W]) == domain &&
           holders[e*`GCR_SRC_W+:`GCR_SRC_W] == src);
    end
  endfunction

  assert property (@(posedge clk) disable iff (rst) miss_allocated |-> (alloc_hot & ~takeable(
      entry_state, entry_owner, entry_holder, miss_domain, miss_src, sources_recorded
  )) == '0)
  else $error("l2bank: allocation of an entry reserved for another source");

  assert property (@(posedge clk) disable iff (rst) miss_retry |-> takeable(
      entry_state, entry_owner, entry_holder, miss_domain, miss_src, sources_recorded
  ) == '0)
  else $error("l2bank: retry although an entry could be taken");

  // detach
  // the context rule for detaching: kind, ASID, VMID and domain, never the address
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bit fence_takes(logic [`GCR_FENCE_W-1:0] f, logic [`GCR_CTX_W-1:0] ctx);
    logic [1:0] kind;
    bit asid_ok, vmid_eq, domain_ok;
    kind = ctx[`GCR_CTX_KIND];
    asid_ok = !f[`GCR_FENCE_ASV] || ctx[`GCR_CTX_ASID] == f[`GCR_FENCE_ASID];
    vmid_eq = ctx[`GCR_CTX_VMID] == f[`GCR_FENCE_VMID];
    domain_ok = !f[`GCR_FENCE_DONLY] || ctx[`GCR_CTX_DOM] == f[`GCR_FENCE_DOM];
    if (!domain_ok) return 1'b0;
    case (f[`GCR_FENCE_TYPE])
      `GCR_FENCE_SFENCE: return kind == `GCR_KIND_S && asid_ok;
      `GCR_FENCE_VVMA: return kind == `GCR_KIND_VS && vmid_eq && asid_ok;
      `GCR_FENCE_GVMA:
      return (kind == `GCR_KIND_VS || kind == `GCR_KIND_G) && (!f[`GCR_FENCE_VMV] || vmid_eq);
      default: return 1'b0;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off UNUSEDSIGNAL */
  wire [`GCR_PACC_W-1:0] req_pacc = s_req[`GCR_L2REQ_PACC];
  /* verilator lint_on UNUSEDSIGNAL */
  wire lookup_in = s_req_valid && s_req_ready;
  wire resend_in = lookup_in && req_pacc[`GCR_PACC_DETACH];
  wire fill_detach_in = fill_valid && fill_ready && fill_detach;
  wire fenced_input = s_req_valid && flush_fence_valid &&
      fence_takes(flush_fence, s_req[`GCR_L2REQ_CTX]);

  // a lookup that a fence met while it waited at the input issues detached
  logic waited_fenced;

  always_ff @(posedge clk) begin
    if (rst || lookup_in) waited_fenced <= 1'b0;
    else if (fenced_input) waited_fenced <= 1'b1;
  end

  wire fenced_s1 = lookup_in && (fenced_input || waited_fenced);
  wire fenced_s2 = s2_lookup && flush_fence_valid && fence_takes(flush_fence, s2_ctx);
  wire fenced_s3 = s3_lookup && flush_fence_valid && fence_takes(flush_fence, s3_ctx);
  wire entry_gone = s3_fill && entry_detached[free_entry];

  // a re-send of a detached MSHR never hits and never joins; its answer is marked
  a_resend_no_hit :
  assert property (@(posedge clk) disable iff (rst) $past(resend_in, 2) |-> s3_lookup &&
      !lookup_hit && !miss_joined)
  else $error("l2bank: detached re-send hit or joined");

  // a lookup the fence met in s1, s2 or s3 joins nothing, and every answer of a lookup
  // the fence met is marked
  a_fenced_lookup_no_join :
  assert property (@(posedge clk) disable iff (rst)
    $past(fenced_s1, 2) || $past(fenced_s2) || fenced_s3 |-> !miss_joined)
  else $error("l2bank: lookup detached in the pipeline joined a walk");

  a_detached_answer :
  assert property (@(posedge clk) disable iff (rst)
    ($past(fenced_s1, 2) || $past(fenced_s2) || fenced_s3 || $past(resend_in, 2)) && oq_push &&
      !s3_fill |-> oq_push_rsp[`GCR_L2RSP_DETACH])
  else $error("l2bank: answer of a detached lookup not marked");

  // a detached walk result, or the fill of a detached entry, answers its waiters marked and
  // writes neither array
  a_detached_fill :
  assert property (@(posedge clk) disable iff (rst)
    s3_fill && ($past(fill_detach_in, 2) || entry_gone) |->
      !set_write && !sp_wr_valid && oq_push && oq_push_rsp[`GCR_L2RSP_DETACH])
  else $error("l2bank: detached walk filled or answered unmarked");

  // nothing else is marked
  a_attached_answer :
  assert property (@(posedge clk) disable iff (rst)
    oq_push && oq_push_rsp[`GCR_L2RSP_DETACH] |->
      (s3_fill && ($past(fill_detach_in, 2) || entry_gone)) ||
      (!s3_fill && ($past(fenced_s1, 2) || $past(fenced_s2) || fenced_s3 ||
                    $past(resend_in, 2))))
  else $error("l2bank: answer marked detached without a cause");

endmodule

bind gcr_l2bank gcr_l2bank_chk #(
    .NCORES    (NCORES),
    .L2_ENTRIES(L2_ENTRIES),
    .L2_WAYS   (L2_WAYS),
    .NDOMAINS  (NDOMAINS)
) u_gcr_l2bank_chk (
    .clk            (clk),
    .rst            (rst),
    .s_req_valid    (s_req_valid),
    .s_req_ready    (s_req_ready),
    .s_req          (s_req),
    .fill_ready     (fill_ready),
    .fill_valid     (fill_valid),
    .fill_wait      (fill_wait),
    .mop_valid      (mop_valid),
    .lookup_block   (lookup_block),
    .mop_starve     (mop_starve),
    .m_out_valid    (m_out_valid),
    .m_out_rsp      (m_out_rsp),
    .m_out_waiters  (m_out_waiters),
    .m_out_taken    (m_out_taken),
    .oq_push        (oq_push),
    .oq_push_waiters(oq_push_waiters),
    .oq_count       (oq_count),
    .s2_valid       (s2_valid_reg),
    .s3_valid       (s3_valid_reg),
    .set_write      (set_write),
    .write_set      (s3_set_reg),
    .write_way      (s3_way_reg),
    .write_domain   (s3_domain),
    .write_kind     (s3_kind),
    .write_word     (ram_wdata),
    .valid_reg      (valid_reg),
    .valid_next     (valid_next),
    .kind_reg       (kind_reg),
    .domain_reg     (domain_reg),
    .lookup_hit     (lookup_hit),
    .s3_set_hit     (s3_set_hit_reg),
    .hit_napot      (napot_reg[s3_index]),
    .hit_size       (s3_xres_reg[`GCR_XRES_SIZE]),
    .way_mask_all   (way_mask_all),
    .s2_fill        (s2_fill),
    .s2_mask        (s2_mask),
    .s2_valid_ways  (s2_valid_ways),
    .s2_own_ways    (way_own),
    .s2_victim_valid(s2_victim_valid),
    .s2_victim_way  (s2_victim_way),
    .s2_domain      (s2_domain),
    .s2_lookup      (s2_valid_reg && s2_op_reg == OP_LOOKUP),
    .s2_way_match   (way_match),
    .s3_fill        (s3_fill),
    .sp_wr_valid    (sp_wr_valid),
    .sp_wr_mask     (sp_wr_mask),
    .sp_wr_domain   (sp_wr_domain),
    .miss_allocated (mt_allocated),
    .miss_joined    (mt_joined),
    .miss_retry     (mt_retry),
    .miss_domain    (s3_domain),
    .miss_src       (s3_src_reg),
    .alloc_hot      (u_mt.alloc_hot),
    .match_hot      (u_mt.match_hot),
    .free_valid     (mt_free_valid),
    .free_entry     (s3_entry_reg),
    .grant_valid    (walk_grant_valid),
    .grant_entry    (walk_grant_entry),
    .entry_queued   (mt_queued),
    .entry_walking  (mt_walking),
    .entry_state    (u_mt.state_reg),
    .entry_owner    (u_mt.owner_reg),
    .entry_holder   (u_mt.holder_reg),
    .sources_recorded(|u_mt.waiting_reg),
    .flush_fence_valid(flush_fence_valid),
    .flush_fence    (flush_fence),
    .fill_detach    (fill_detach),
    .s2_ctx         (s2_ctx_reg),
    .s3_lookup      (s3_lookup),
    .s3_ctx         (s3_ctx_reg),
    .entry_detached (mt_detached),
    .oq_push_rsp    (oq_push_rsp)
);
