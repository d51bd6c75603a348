`include "gcr_defs.vh"

module gcr_l2bank_cov #(
    parameter NCORES     = 8,
    parameter L2_ENTRIES = 2048,
    parameter L2_WAYS    = 8,
    parameter NDOMAINS   = 16,
    parameter TAG_W      = `GCR_DOMTAG_W(NDOMAINS)
) (
    input wire clk,
    input wire rst,

    input wire                    s_req_valid,
    input wire                    s_req_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`GCR_L2REQ_W-1:0] s_req,
    /* verilator lint_on UNUSEDSIGNAL */

    input wire                     fill_valid,
    input wire                     fill_ready,
    input wire                     fill_wait,
    input wire                     mop_starve,
    input wire [`GCR_MENTRY_W-1:0] fill_entry,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [  `GCR_XRES_W-1:0] fill_xres,
    /* verilator lint_on UNUSEDSIGNAL */

    input wire [`GCR_MISS_ENTRIES*`GCR_CTX_W-1:0] walk_ctx,

    input wire [              NDOMAINS-1:0] key_valid,
    input wire [NDOMAINS*`GCR_KEYGEN_W-1:0] key_gen,
    input wire [      NDOMAINS*L2_WAYS-1:0] way_mask,

    input wire                    flush_fence_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`GCR_FENCE_W-1:0] flush_fence,
    /* verilator lint_on UNUSEDSIGNAL */

    input wire                  stat_drop,
    input wire [`GCR_DOM_W-1:0] stat_domain,

    // napot entries: fills, set hits and the entry flops
    input wire                                set_write,
    input wire                                new_napot,
    input wire                                lookup_hit,
    input wire                                s3_set_hit,
    input wire                                hit_napot,
    input wire [            L2_ENTRIES/4-1:0] valid_reg,
    input wire [            L2_ENTRIES/4-1:0] napot_reg,
    input wire [L2_ENTRIES/4*`GCR_KIND_W-1:0] kind_reg,
    input wire [      L2_ENTRIES/4*TAG_W-1:0] domain_reg,

    // walk results in s3 that are not cached, and fills that overwrite in place
    input wire s3_fill,
    input wire fill_retry,
    input wire fill_unused,
    input wire fill_in_place,
    input wire place_napot,

    // detach sources: queued entries, lookups in the pipeline, walk results and re-sends
    input wire [`GCR_MISS_ENTRIES-1:0] entry_queued,
    input wire [`GCR_MISS_ENTRIES-1:0] entry_detached,
    input wire [                  2:0] stage_fenced,
    input wire                         lookup_issue,
    input wire                         input_detach,
    input wire                         s2_lookup,
    input wire                         s3_lookup,
    input wire                         s3_resend,
    input wire                         fill_detach,
    input wire                         fill_detached,
    input wire                         fill_waiting,

    // fills written or offered to the superpage array, and the filters of every slot
    input wire                                            sp_wr_valid,
    input wire [NCORES*`GCR_FENCE_SLOTS*`GCR_FENCE_W-1:0] fence_filters,
    input wire [             NCORES*`GCR_FENCE_SLOTS-1:0] fence_active,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [                          `GCR_CTX_W-1:0] s3_ctx,
    input wire [                         `GCR_XRES_W-1:0] s3_xres
    /* verilator lint_on UNUSEDSIGNAL */
);

  // a lookup counts as traffic of its domain for this many cycles
  localparam int RECENT = 64;

  wire lookup = s_req_valid && s_req_ready;
  wire [`GCR_DOM_W-1:0] lookup_domain = s_req[`GCR_CTX_DOM];
  wire [`GCR_KEYGEN_W-1:0] lookup_keygen = s_req[`GCR_L2REQ_KEYGEN];
  localparam int DOMAIN_SEL_W = (NDOMAINS > 1) ? $clog2(NDOMAINS) : 1;

  // a lookup indexed with a key that a rekey has since replaced
  c_rekey_lookup_in_flight :
  cover property (@(posedge clk) disable iff (rst)
    lookup && int'(lookup_domain) < NDOMAINS && key_valid[lookup_domain[DOMAIN_SEL_W-1:0]]
      && lookup_keygen != key_gen[`GCR_KEYGEN_W*lookup_domain+:`GCR_KEYGEN_W]);

  // a walk result offered to the bank in a fence's broadcast cycle
  c_fill_at_fence_broadcast :
  cover property (@(posedge clk) disable iff (rst) fill_valid && flush_fence_valid);

  // fence ports closed for a walk result alone at the fill arbiter
  c_starve_fill_alone :
  cover property (@(posedge clk) disable iff (rst) $rose(mop_starve) && fill_wait && !s_req_valid);

  // way mask set to zero while the domain's lookups reach the bank
  logic [L2_WAYS-1:0] mask_last_reg[NDOMAINS];
  logic [7:0] recent_reg[NDOMAINS];
  logic [NDOMAINS-1:0] mask_to_zero;

  always @(posedge clk) begin
    for (int d = 0; d < NDOMAINS; d++) begin
      mask_last_reg[d] <= way_mask[L2_WAYS*d+:L2_WAYS];
      if (rst) begin
        recent_reg[d] <= '0;
      end else if (lookup && int'(lookup_domain) == d) begin
        recent_reg[d] <= 8'(RECENT);
      end else if (recent_reg[d] != '0) begin
        recent_reg[d] <= recent_reg[d] - 8'd1;
      end
    end
  end

  always_comb begin
    for (int d = 0; d < NDOMAINS; d++) begin
      mask_to_zero[d] = mask_last_reg[d] != '0 && way_mask[L2_WAYS*d+:L2_WAYS] == '0
        && recent_reg[d] != '0;
    end
  end

  c_way_mask_zero_in_traffic :
  cover property (@(posedge clk) disable iff (rst) mask_to_zero != '0);

  c_fill_dropped_zero_mask :
  cover property (@(posedge clk) disable iff (rst)
    stat_drop && way_mask[L2_WAYS*stat_domain+:L2_WAYS] == '0);

  // a global VS entry filled, then a VMID-wide fence of its VMID
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`GCR_CTX_W-1:0] fill_ctx = walk_ctx[`GCR_CTX_W*fill_entry+:`GCR_CTX_W];
  wire [`GCR_S1PERM_W-1:0] fill_s1perm = fill_xres[`GCR_XRES_S1PERM];
  /* verilator lint_on UNUSEDSIGNAL */
  wire global_vs_fill = fill_valid && fill_ready
    && fill_xres[`GCR_XRES_STATUS] == `GCR_ST_OK && fill_ctx[`GCR_CTX_KIND] == `GCR_KIND_VS
    && fill_s1perm[`GCR_S1_G];

  logic global_vs_reg;
  logic [`GCR_VMID_W-1:0] global_vmid_reg;

  initial global_vs_reg = 1'b0;

  wire [1:0] fence_type = flush_fence[`GCR_FENCE_TYPE];
  wire vmid_wide = flush_fence_valid && !flush_fence[`GCR_FENCE_AV]
    && (fence_type == `GCR_FENCE_VVMA ? !flush_fence[`GCR_FENCE_ASV]
      : fence_type != `GCR_FENCE_SFENCE && flush_fence[`GCR_FENCE_VMV]);
  wire global_under_vmid_fence = vmid_wide && global_vs_reg
    && flush_fence[`GCR_FENCE_VMID] == global_vmid_reg;

  always @(posedge clk) begin
    if (rst || global_under_vmid_fence) begin
      global_vs_reg <= 1'b0;
    end else if (global_vs_fill) begin
      global_vs_reg   <= 1'b1;
      global_vmid_reg <= fill_ctx[`GCR_CTX_VMID];
    end
  end

  c_global_under_vmid_fence :
  cover property (@(posedge clk) disable iff (rst) global_under_vmid_fence);

  // a private walk that gave up its update, and a leaf with A clear
  c_fill_update_retry : cover property (@(posedge clk) disable iff (rst) s3_fill && fill_retry);

  c_fill_a_clear : cover property (@(posedge clk) disable iff (rst) s3_fill && fill_unused);

  // the newest fill overwrites the way that one of its lookups would hit
  c_fill_in_place : cover property (@(posedge clk) disable iff (rst) set_write && fill_in_place);

  c_fill_in_place_napot :
  cover property (@(posedge clk) disable iff (rst) set_write && fill_in_place && place_napot);

  // 64 KiB translations in the set array
  c_napot_fill :
  cover property (@(posedge clk) disable iff (rst) set_write && new_napot);

  c_napot_hit :
  cover property (@(posedge clk) disable iff (rst) lookup_hit && s3_set_hit && hit_napot);

  // marked entries of each kind in the fence's domain, cleared by an address fence
  localparam int ENTRIES = L2_ENTRIES / 4;
  logic napot_s;
  logic napot_vs;
  logic napot_g;

  always_comb begin
    logic [`GCR_DOM_W-1:0] domain;
    logic [`GCR_KIND_W-1:0] kind;
    logic reach;
    napot_s  = 1'b0;
    napot_vs = 1'b0;
    napot_g  = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      domain = '0;
      domain[TAG_W-1:0] = domain_reg[e*TAG_W+:TAG_W];
      kind = kind_reg[e*`GCR_KIND_W+:`GCR_KIND_W];
      reach = valid_reg[e] && napot_reg[e] &&
          (!flush_fence[`GCR_FENCE_DONLY] || domain == flush_fence[`GCR_FENCE_DOM]);
      if (reach && kind == `GCR_KIND_S) napot_s = 1'b1;
      if (reach && kind == `GCR_KIND_VS) napot_vs = 1'b1;
      if (reach && kind == `GCR_KIND_G) napot_g = 1'b1;
    end
  end

  wire address_fence = flush_fence_valid && flush_fence[`GCR_FENCE_AV];

  c_napot_cleared_sfence :
  cover property (@(posedge clk) disable iff (rst)
    address_fence && fence_type == `GCR_FENCE_SFENCE && napot_s);

  c_napot_cleared_hfence_vvma :
  cover property (@(posedge clk) disable iff (rst)
    address_fence && fence_type == `GCR_FENCE_VVMA && napot_vs);

  c_napot_cleared_hfence_gvma :
  cover property (@(posedge clk) disable iff (rst)
    address_fence && fence_type[1] && napot_g);

  // detach sources
  c_detach_queued_entry :
  cover property (@(posedge clk) disable iff (rst)
    (entry_queued & entry_detached & ~$past(entry_detached)) != '0);

  c_detach_lookup_s1 :
  cover property (@(posedge clk) disable iff (rst) lookup_issue && stage_fenced[0]);

  c_detach_lookup_input :
  cover property (@(posedge clk) disable iff (rst) lookup_issue && input_detach);

  c_detach_lookup_s2 :
  cover property (@(posedge clk) disable iff (rst) s2_lookup && stage_fenced[1]);

  c_detach_lookup_s3 :
  cover property (@(posedge clk) disable iff (rst) s3_lookup && stage_fenced[2]);

  c_detach_wres :
  cover property (@(posedge clk) disable iff (rst) s3_fill && fill_detach && fill_waiting);

  c_detach_resend :
  cover property (@(posedge clk) disable iff (rst) s3_lookup && s3_resend);

  c_detach_entry_fill :
  cover property (@(posedge clk) disable iff (rst)
    s3_fill && fill_detached && !fill_detach && fill_waiting);

  // A fill written while a slot whose filter matches it no longer checks fills. The top
  // checker reads this per slot to find such a fill beside a slot that waits on its drain.
  localparam int SLOTS = NCORES * `GCR_FENCE_SLOTS;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [`GCR_S1PERM_W-1:0] s3_s1perm = s3_xres[`GCR_XRES_S1PERM];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SLOTS-1:0] slot_matches;
  logic [SLOTS-1:0] fill_unchecked;

  for (genvar k = 0; k < SLOTS; k++) begin : g_slot
    gcr_sdn_match u_match (
        .fence    (fence_filters[k*`GCR_FENCE_W+:`GCR_FENCE_W]),
        .kind     (s3_ctx[`GCR_CTX_KIND]),
        .vpn      (s3_ctx[`GCR_CTX_VPN]),
        .size     (s3_xres[`GCR_XRES_SIZE]),
        .s1size   (s3_xres[`GCR_XRES_S1SIZE]),
        .asid     (s3_ctx[`GCR_CTX_ASID]),
        .vmid     (s3_ctx[`GCR_CTX_VMID]),
        .is_global(s3_s1perm[`GCR_S1_G]),
        .domain   (s3_ctx[`GCR_CTX_DOM]),
        .match    (slot_matches[k])
    );
  end

  always_comb fill_unchecked = {SLOTS{set_write || sp_wr_valid}} & slot_matches & ~fence_active;

endmodule

bind gcr_l2bank gcr_l2bank_cov #(
    .NCORES    (NCORES),
    .L2_ENTRIES(L2_ENTRIES),
    .L2_WAYS   (L2_WAYS),
    .NDOMAINS  (NDOMAINS)
) u_l2bank_cov (
    .clk              (clk),
    .rst              (rst),
    .s_req_valid      (s_req_valid),
    .s_req_ready      (s_req_ready),
    .s_req            (s_req),
    .fill_valid       (fill_valid),
    .fill_ready       (fill_ready),
    .fill_wait        (fill_wait),
    .mop_starve       (mop_starve),
    .fill_entry       (fill_entry),
    .fill_xres        (fill_xres),
    .walk_ctx         (walk_ctx),
    .key_valid        (key_valid),
    .key_gen          (key_gen),
    .way_mask         (way_mask),
    .flush_fence_valid(flush_fence_valid),
    .flush_fence      (flush_fence),
    .stat_drop        (stat_drop),
    .stat_domain      (stat_domain),
    .set_write        (set_write),
    .new_napot        (new_napot),
    .lookup_hit       (lookup_hit),
    .s3_set_hit       (s3_set_hit_reg),
    .hit_napot        (napot_reg[s3_index]),
    .valid_reg        (valid_reg),
    .napot_reg        (napot_reg),
    .kind_reg         (kind_reg),
    .domain_reg       (domain_reg),
    .s3_fill          (s3_fill),
    .fill_retry       (fill_retry),
    .fill_unused      (fill_unused),
    .fill_in_place    (s3_in_place_reg),
    .place_napot      (napot_reg[s3_index]),
    .entry_queued     (mt_queued),
    .entry_detached   (mt_detached),
    .stage_fenced     (stage_fenced),
    .lookup_issue     (lookup_issue),
    .input_detach     (input_detach_reg),
    .s2_lookup        (s2_valid_reg && s2_op_reg == OP_LOOKUP),
    .s3_lookup        (s3_lookup),
    .s3_resend        (s3_resend),
    .fill_detach      (s3_detach_reg),
    .fill_detached    (fill_detached),
    .fill_waiting     (|oq_push_waiters),
    .sp_wr_valid      (sp_wr_valid),
    .fence_filters    (fence_filters),
    .fence_active     (fence_active),
    .s3_ctx           (s3_ctx_reg),
    .s3_xres          (s3_xres_reg)
);
