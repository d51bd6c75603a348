`include "gcr_defs.vh"

module gcr_fv_l2bank_fill_prop #(
    parameter L2_WAYS = 4,
    parameter ENTRIES = 8,
    parameter INDEX_W = 3,
    parameter WAY_W = 2,
    parameter TAG_W = 2,
    parameter SLOTS = 2
) (
    input wire clk,
    input wire rst,
    input wire set_write,
    input wire [INDEX_W-1:0] write_index,
    input wire [WAY_W-1:0] write_way,
    input wire [ENTRIES-1:0] valid_reg,
    input wire [ENTRIES-1:0] napot_reg,
    input wire [`GCR_SIZE_W-1:0] write_size,
    input wire [ENTRIES*TAG_W-1:0] domain_reg,
    input wire [`GCR_DOM_W-1:0] s2_domain,
    input wire s2_fill,
    input wire [`GCR_DOM_W-1:0] s3_domain,
    input wire s3_fill,
    input wire [16*L2_WAYS-1:0] way_mask_all,
    input wire sp_wr_valid,
    input wire [L2_WAYS-1:0] sp_wr_mask,
    input wire [`GCR_DOM_W-1:0] sp_wr_domain,
    // the fill's tag compare in s2 and the set it writes
    input wire [L2_WAYS-1:0] s2_way_match,
    input wire [INDEX_W-1:0] write_set,
    // a detached walk result as it entered s1, and the detached flag of the filling entry
    input wire fill_in_detached,
    input wire entry_detached,
    // the running fence slots, and the page, ASID and global bit of the fill in s3
    input wire [SLOTS*`GCR_FENCE_W-1:0] fence_filters,
    input wire [SLOTS-1:0] fence_active,
    input wire [`GCR_KIND_W-1:0] s3_kind,
    input wire [`GCR_VPN_W-1:0] s3_vpn,
    input wire [`GCR_ASID_W-1:0] s3_asid,
    input wire s3_global
);

  localparam DOM_W = `GCR_DOM_W;

  // a stored tag widened back to a domain
  function automatic [DOM_W-1:0] tag_domain;
    input [TAG_W-1:0] tag;
    begin
      tag_domain = {DOM_W{1'b0}};
      tag_domain[TAG_W-1:0] = tag;
    end
  endfunction

  // the filling domain's mask as it stood when its victim was chosen in s2
  reg [L2_WAYS-1:0] chosen_mask;
  reg [DOM_W-1:0] chosen_domain;
  reg chosen_valid;

  always @(posedge clk) begin
    chosen_valid  <= !rst && s2_fill;
    chosen_mask   <= way_mask_all[s2_domain*L2_WAYS+:L2_WAYS];
    chosen_domain <= s2_domain;
  end

  // the last set write, for the napot flag it leaves
  reg written_valid;
  reg [INDEX_W-1:0] written_index;
  reg written_napot;

  always @(posedge clk) begin
    written_valid <= !rst && set_write;
    written_index <= write_index;
    written_napot <= (write_size == `GCR_SIZE_64K);
  end

  // the ways that the fill's compare matched in s2, which a lookup of its page would hit
  reg [L2_WAYS-1:0] matched;

  always @(posedge clk) begin
    if (s2_fill) begin
      matched <= s2_way_match;
    end
  end

  // after an in-place write, every other matched way of the set is invalid
  reg [L2_WAYS-1:0] replaced;
  reg [INDEX_W-1:0] replaced_set;

  always @(posedge clk) begin
    replaced <= {L2_WAYS{1'b0}};
    if (!rst && set_write) begin
      replaced <= matched & ~({{(L2_WAYS - 1) {1'b0}}, 1'b1} << write_way);
    end
    replaced_set <= write_set;
  end

  // detached walk results entering s1, two cycles before their s3
  reg [1:0] detached_age;

  always @(posedge clk) begin
    if (rst) begin
      detached_age <= 2'b00;
    end else begin
      detached_age <= {detached_age[0], fill_in_detached};
    end
  end

  // A running slot whose filter plainly covers the fill in s3 stops both writes: an
  // SFENCE.VMA of the fill's own page (with its ASID, or none), an SFENCE.VMA without filters,
  // and an HFENCE.GVMA without filters, each in every domain or in the fill's own.
  reg [`GCR_FENCE_W-1:0] slot_filter;
  reg slot_domain_ok;
  reg slot_covers;
  reg covered;
  integer k;

  always @(*) begin
    covered = 1'b0;
    for (k = 0; k < SLOTS; k = k + 1) begin
      slot_filter = fence_filters[k*`GCR_FENCE_W+:`GCR_FENCE_W];
      slot_domain_ok = !slot_filter[`GCR_FENCE_DONLY] || (slot_filter[`GCR_FENCE_DOM] == s3_domain);
      slot_covers = 1'b0;
      if (slot_filter[`GCR_FENCE_TYPE] == `GCR_FENCE_SFENCE && s3_kind == `GCR_KIND_S) begin
        if (!slot_filter[`GCR_FENCE_AV] && !slot_filter[`GCR_FENCE_ASV]) slot_covers = 1'b1;
        if (slot_filter[`GCR_FENCE_AV] && slot_filter[`GCR_FENCE_VPN] == s3_vpn &&
            (!slot_filter[`GCR_FENCE_ASV] ||
             (slot_filter[`GCR_FENCE_ASID] == s3_asid && !s3_global)))
          slot_covers = 1'b1;
      end
      if (slot_filter[1] && (s3_kind == `GCR_KIND_VS || s3_kind == `GCR_KIND_G) &&
          !slot_filter[`GCR_FENCE_AV] && !slot_filter[`GCR_FENCE_VMV])
        slot_covers = 1'b1;
      if (fence_active[k] && slot_domain_ok && slot_covers) covered = 1'b1;
    end
  end

  reg first = 1'b1;

  always @(posedge clk) begin
    first <= 1'b0;
  end

  always @(posedge clk) begin
    if (!first && !rst) begin
      // only a fill writes the set array, one the cycle after its victim choice
      if (set_write) begin
        assert (s3_fill && chosen_valid && chosen_domain == s3_domain);
        // never over an entry of another domain
        assert (!valid_reg[write_index] ||
                tag_domain(domain_reg[write_index*TAG_W+:TAG_W]) == s3_domain);
        // only in a way of the domain's mask, so an empty mask never fills
        assert (chosen_mask[write_way]);
        // the set array takes 4 KiB and 64 KiB translations only
        assert (write_size == `GCR_SIZE_4K || write_size == `GCR_SIZE_64K);
        // the newest fill overwrites a matched way of its mask rather than taking a victim
        if ((matched & chosen_mask) != {L2_WAYS{1'b0}}) begin
          assert (matched[write_way]);
        end
      end
      // so the set keeps one way that its lookups hit
      for (integer w = 0; w < L2_WAYS; w = w + 1) begin
        if (replaced[w]) begin
          assert (!valid_reg[replaced_set*L2_WAYS+w]);
        end
      end
      // a written entry is marked exactly when it is a 64 KiB translation
      if (written_valid) begin
        assert (napot_reg[written_index] == written_napot);
      end
      // a detached walk result, or the fill of a detached entry, is written nowhere
      if (s3_fill && (detached_age[1] || entry_detached)) begin
        assert (!set_write && !sp_wr_valid);
      end
      // a fill that a running slot covers in s3 is written nowhere
      if (s3_fill && covered) begin
        assert (!set_write && !sp_wr_valid);
      end
      // the napot flag marks valid entries only
      assert ((napot_reg & ~valid_reg) == {ENTRIES{1'b0}});
      // the superpage array is offered a fill only with the domain's nonempty mask
      if (sp_wr_valid) begin
        assert (s3_fill && chosen_valid && sp_wr_domain == s3_domain);
        assert (sp_wr_mask == chosen_mask);
        assert (chosen_mask != {L2_WAYS{1'b0}});
        assert (write_size >= `GCR_SIZE_2M);
      end
    end
  end

endmodule

bind gcr_l2bank gcr_fv_l2bank_fill_prop #(
    .L2_WAYS(L2_WAYS),
    .ENTRIES(ENTRIES),
    .INDEX_W(INDEX_W),
    .WAY_W  (WAY_W),
    .TAG_W  (TAG_W),
    .SLOTS  (SLOTS)
) u_fill_prop (
    .clk         (clk),
    .rst         (rst),
    .set_write   (set_write),
    .write_index (write_index),
    .write_way   (s3_way_reg),
    .valid_reg   (valid_reg),
    .napot_reg   (napot_reg),
    .write_size  (s3_xres_reg[`GCR_XRES_SIZE]),
    .domain_reg  (domain_reg),
    .s2_domain   (s2_domain),
    .s2_fill     (s2_fill),
    .s3_domain   (s3_domain),
    .s3_fill     (s3_fill),
    .way_mask_all(way_mask_all),
    .sp_wr_valid (sp_wr_valid),
    .sp_wr_mask  (sp_wr_mask),
    .sp_wr_domain(sp_wr_domain),
    .s2_way_match(way_match),
    .write_set   ({{(INDEX_W - SET_W) {1'b0}}, s3_set_reg}),
    .fill_in_detached(fill_valid && fill_ready && fill_detach),
    .entry_detached(mt_detached[s3_entry_reg]),
    .fence_filters(fence_filters),
    .fence_active(fence_active),
    .s3_kind(s3_kind),
    .s3_vpn(s3_ctx_reg[`GCR_CTX_VPN]),
    .s3_asid(s3_ctx_reg[`GCR_CTX_ASID]),
    .s3_global(s3_new_s1perm[`GCR_S1_G])
);
