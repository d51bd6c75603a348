`include "gcr_defs.vh"

module gcr_l2bank_fence_chk #(
    parameter int NCORES     = 8,
    parameter int L2_ENTRIES = 2048,
    parameter int L2_WAYS    = 8,
    parameter int NDOMAINS   = 16,
    parameter int TAG_W      = `GCR_DOMTAG_W(NDOMAINS)
) (
    input logic clk,
    input logic rst,

    // maintenance ops and the issue of other ops
    input logic                                    mop_valid,
    input logic                                    mop_ready,
    input logic [$clog2(L2_ENTRIES/L2_WAYS/4)-1:0] mop_set,
    input logic [     NCORES*`GCR_FENCE_SLOTS-1:0] mop_slots,
    input logic                                    lookup_issue,
    input logic                                    fill_issue,
    input logic                                    lookup_block,
    input logic                                    s2_fill,
    input logic                                    s3_fill,

    // running fence slots and the writes of s3
    input logic [NCORES*`GCR_FENCE_SLOTS*`GCR_FENCE_W-1:0] fence_filters,
    input logic [             NCORES*`GCR_FENCE_SLOTS-1:0] fence_active,
    input logic                           set_write,
    input logic                           sp_wr_valid,
    input logic [          `GCR_KIND_W-1:0] write_kind,
    input logic [           `GCR_DOM_W-1:0] write_domain,
    input logic [          `GCR_L2E_W-1:0] write_entry,
    input logic [          `GCR_SIZE_W-1:0] write_size,
    input logic [  $clog2(L2_ENTRIES/4)-1:0] write_index,

    // entry flops
    input logic [                 L2_ENTRIES/4-1:0] valid_reg,
    input logic [                 L2_ENTRIES/4-1:0] napot_reg,
    input logic [     L2_ENTRIES/4*`GCR_KIND_W-1:0] kind_reg,
    input logic [           L2_ENTRIES/4*TAG_W-1:0] domain_reg,
    // only the type, address flag, domain and domain-only flag take part
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [                 `GCR_FENCE_W-1:0] flush_fence,
    /* verilator lint_on UNUSEDSIGNAL */

    // a set hit resolved in s3 and the valid flop of its entry
    input logic lookup_hit,
    input logic s3_set_hit,
    input logic s3_entry_valid,

    // fence epoch of fills, and the output queue that responses leave through
    input logic                    flush_fence_valid,
    input logic [`GCR_EPOCH_W-1:0] fence_epoch,
    input logic                    oq_push,
    // only the epoch of the response is checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [`GCR_L2RSP_W-1:0] oq_push_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                    oq_pop,
    input logic [             1:0] oq_head,
    input logic [             1:0] oq_tail
);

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
  function automatic bit fence_matches(logic [`GCR_FENCE_W-1:0] f, logic [`GCR_KIND_W-1:0] kind,
                                       logic [`GCR_DOM_W-1:0] domain, logic [`GCR_L2E_W-1:0] e,
                                       logic [`GCR_SIZE_W-1:0] size);
    logic [`GCR_S1PERM_W-1:0] perm;
    logic [`GCR_VPN_W-1:0] page;
    logic [`GCR_VPN_W-1:0] address;
    int shift;
    int s1shift;
    bit asid_ok;
    bit vmid_eq;
    perm = e[`GCR_L2E_S1PERM];
    page = e[`GCR_L2E_VPN];
    address = f[`GCR_FENCE_VPN];
    shift = size_shift(size);
    s1shift = (e[`GCR_L2E_S1SIZE] == `GCR_S1CODE_OWN) ? shift : 9 * int'(e[`GCR_L2E_S1SIZE]);
    if (f[`GCR_FENCE_DONLY] && domain != f[`GCR_FENCE_DOM]) return 1'b0;
    asid_ok = !f[`GCR_FENCE_ASV] || (e[`GCR_L2E_ASID] == f[`GCR_FENCE_ASID] && !perm[`GCR_S1_G]);
    vmid_eq = e[`GCR_L2E_VMID] == f[`GCR_FENCE_VMID];
    case (f[`GCR_FENCE_TYPE])
      `GCR_FENCE_SFENCE:
      return kind == `GCR_KIND_S && asid_ok &&
          (!f[`GCR_FENCE_AV] || (page >> shift) == (address >> shift));
      `GCR_FENCE_VVMA:
      return kind == `GCR_KIND_VS && vmid_eq && asid_ok &&
          (!f[`GCR_FENCE_AV] || (page >> s1shift) == (address >> s1shift));
      default:
      return (kind == `GCR_KIND_VS || kind == `GCR_KIND_G) &&
          (!f[`GCR_FENCE_VMV] || vmid_eq) &&
          (!f[`GCR_FENCE_AV] || kind == `GCR_KIND_VS || (page >> shift) == (address >> shift));
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int SLOTS = NCORES * `GCR_FENCE_SLOTS;

  function automatic bit any_fence_matches(
      logic [SLOTS*`GCR_FENCE_W-1:0] filters, logic [SLOTS-1:0] active,
      logic [`GCR_KIND_W-1:0] kind, logic [`GCR_DOM_W-1:0] domain, logic [`GCR_L2E_W-1:0] e,
      logic [`GCR_SIZE_W-1:0] size);
    for (int k = 0; k < SLOTS; k++) begin
      if (active[k] && fence_matches(filters[k*`GCR_FENCE_W+:`GCR_FENCE_W], kind, domain, e, size))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // op handshake
  // A fence that joins a scan in its broadcast cycle adds its slot to a scan read that waits,
  // so the slot vector of an op not yet taken may gain slots but never lose one.
  assert property (@(posedge clk) disable iff (rst)
    mop_valid && !mop_ready |=> mop_valid && $stable(mop_set) &&
        ((mop_slots & $past(mop_slots)) == $past(mop_slots)))
  else $error("l2bank: maintenance op changed before it was taken");

  assert property (@(posedge clk) rst |-> !mop_ready)
  else $error("l2bank: maintenance op ready during reset");

  // ops go ahead of fills and lookups, and lookups wait while probes are placed
  assert property (@(posedge clk) disable iff (rst) mop_valid && mop_ready |-> !s2_fill && !s3_fill)
  else $error("l2bank: maintenance op issued while a fill held the bank");

  assert property (@(posedge clk) disable iff (rst) fill_issue |-> !mop_valid)
  else $error("l2bank: fill issued ahead of a maintenance op");

  assert property (@(posedge clk) disable iff (rst) lookup_issue |-> !mop_valid && !lookup_block)
  else $error("l2bank: lookup issued ahead of a maintenance op or while lookups were held");

  // no fill is written that a running fence matches, a napot fill under 64 KiB
  assert property (@(posedge clk) disable iff (rst) set_write |-> !any_fence_matches(
      fence_filters, fence_active, write_kind, write_domain, write_entry, write_size
  ))
  else $error("l2bank: set-array fill written that a running fence matches");

  // the set array takes 4 KiB and 64 KiB translations only
  assert property (@(posedge clk) disable iff (rst)
    set_write |-> write_size == `GCR_SIZE_4K || write_size == `GCR_SIZE_64K)
  else $error("l2bank: set-array fill of size %0d", write_size);

  assert property (@(posedge clk) disable iff (rst) sp_wr_valid |-> write_size >= `GCR_SIZE_2M)
  else $error("l2bank: superpage fill of size %0d", write_size);

  // A fence with an address clears every marked entry of the kind it stands for (S for
  // SFENCE.VMA, VS for HFENCE.VVMA, G for HFENCE.GVMA) in its own domain, or in every domain
  // without domain_only, whatever the ASID and VMID. Only a fill written in that cycle may
  // hold the entry after it.
  localparam int ENTRIES = L2_ENTRIES / 4;

  function automatic logic [`GCR_KIND_W-1:0] napot_kind(logic [1:0] fence_type);
    case (fence_type)
      `GCR_FENCE_SFENCE: return `GCR_KIND_S;
      `GCR_FENCE_VVMA: return `GCR_KIND_VS;
      default: return `GCR_KIND_G;
    endcase
  endfunction

  function automatic logic [`GCR_DOM_W-1:0] widen(logic [TAG_W-1:0] tag);
    logic [`GCR_DOM_W-1:0] wide;
    wide = '0;
    wide[TAG_W-1:0] = tag;
    return wide;
  endfunction

  logic [ENTRIES-1:0] napot_doomed;
  logic [ENTRIES-1:0] doomed_prev;
  logic [ENTRIES-1:0] written_prev;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      napot_doomed[e] = flush_fence_valid && flush_fence[`GCR_FENCE_AV] && valid_reg[e] &&
          napot_reg[e] && kind_reg[e*`GCR_KIND_W+:`GCR_KIND_W] ==
          napot_kind(flush_fence[`GCR_FENCE_TYPE]) &&
          (!flush_fence[`GCR_FENCE_DONLY] ||
           widen(domain_reg[e*TAG_W+:TAG_W]) == flush_fence[`GCR_FENCE_DOM]);
    end
  end

  always_ff @(posedge clk) begin
    doomed_prev  <= napot_doomed;
    written_prev <= '0;
    if (set_write) written_prev[write_index] <= 1'b1;
  end

  a_napot_fenced :
  assert property (@(posedge clk) disable iff (rst)
    $past(!rst) |-> (doomed_prev & ~written_prev & valid_reg) == '0)
  else $error("l2bank: a marked entry survived an address fence of its kind and domain");

  // the flag marks valid entries only
  a_napot_valid :
  assert property (@(posedge clk) disable iff (rst) (napot_reg & ~valid_reg) == '0)
  else $error("l2bank: napot flag on an invalid entry");

  // a written entry is marked exactly when it is a 64 KiB translation
  a_napot_written :
  assert property (@(posedge clk) disable iff (rst)
    $past(!rst && set_write) |->
        napot_reg[$past(write_index)] == ($past(write_size) == `GCR_SIZE_64K))
  else $error("l2bank: napot flag differs from the size of the fill written");

  assert property (@(posedge clk) disable iff (rst) sp_wr_valid |-> !any_fence_matches(
      fence_filters, fence_active, write_kind, write_domain, write_entry, write_size
  ))
  else $error("l2bank: superpage fill sent that a running fence matches");

  // Fence epoch. The l1 tlbs count fence broadcasts alike, so the count seen here must be
  // the broadcasts since reset, and a fill's response carries it from its s1 cycle.
  logic [31:0] broadcasts;
  logic [31:0] fill_stamp[3];
  logic [31:0] now;
  logic [31:0] pushed_at[4];

  always_ff @(posedge clk) begin
    if (rst) begin
      broadcasts <= '0;
      now <= '0;
    end else begin
      now <= now + 32'd1;
      if (flush_fence_valid) broadcasts <= broadcasts + 32'd1;
      if (oq_push) pushed_at[oq_tail] <= now;
    end
    fill_stamp[0] <= fill_issue ? broadcasts : 32'hffffffff;
    fill_stamp[1] <= fill_stamp[0];
    fill_stamp[2] <= fill_stamp[1];
  end

  assert property (@(posedge clk) disable iff (rst)
    fence_epoch == broadcasts[`GCR_EPOCH_W-1:0])
  else $error("l2bank: fence epoch is not the count of broadcasts");

  assert property (@(posedge clk) disable iff (rst)
    s3_fill |-> fill_stamp[1] != 32'hffffffff &&
        oq_push_rsp[`GCR_L2RSP_EPOCH] == fill_stamp[1][`GCR_EPOCH_W-1:0])
  else $error("l2bank: fill response without the epoch of its s1 cycle");

  // The l1 tells a fill from after a fence by its epoch, which is exact while a response
  // takes at most 32 cycles from s1 to the l1: two to s3, the queue, and the return register.
  assert property (@(posedge clk) disable iff (rst)
    oq_pop |-> now - pushed_at[oq_head] <= 32'd26)
  else $error("l2bank: response held in the output queue past the epoch bound");

  // a set hit stands on the valid flop of its entry in s3
  assert property (@(posedge clk) disable iff (rst) lookup_hit && s3_set_hit |-> s3_entry_valid)
  else $error("l2bank: set hit on an entry no longer valid in s3");

endmodule

bind gcr_l2bank gcr_l2bank_fence_chk #(
    .NCORES    (NCORES),
    .L2_ENTRIES(L2_ENTRIES),
    .L2_WAYS   (L2_WAYS),
    .NDOMAINS  (NDOMAINS)
) u_gcr_l2bank_fence_chk (
    .clk           (clk),
    .rst           (rst),
    .mop_valid     (mop_valid),
    .mop_ready     (mop_ready),
    .mop_set       (mop_set),
    .mop_slots     (mop_slots),
    .lookup_issue  (lookup_issue),
    .fill_issue    (fill_issue),
    .lookup_block  (lookup_block),
    .s2_fill       (s2_fill),
    .s3_fill       (s3_fill),
    .fence_filters (fence_filters),
    .fence_active  (fence_active),
    .set_write     (set_write),
    .sp_wr_valid   (sp_wr_valid),
    .write_kind    (s3_kind),
    .write_domain  (s3_domain),
    .write_entry   (new_entry),
    .write_size    (sp_wr_size),
    .write_index   (write_index),
    .valid_reg     (valid_reg),
    .napot_reg     (napot_reg),
    .kind_reg      (kind_reg),
    .domain_reg    (domain_reg),
    .flush_fence   (flush_fence),
    .lookup_hit    (lookup_hit),
    .s3_set_hit    (s3_set_hit_reg),
    .s3_entry_valid(valid_reg[s3_index]),
    .flush_fence_valid(flush_fence_valid),
    .fence_epoch   (fence_epoch),
    .oq_push       (oq_push),
    .oq_push_rsp   (oq_push_rsp),
    .oq_pop        (u_oq.pop),
    .oq_head       (u_oq.head_reg),
    .oq_tail       (u_oq.tail_reg)
);
