`include "gcr_defs.vh"

module gcr_fv_l2bank_fill_prop #(
    parameter L2_WAYS = 4,
    parameter ENTRIES = 8,
    parameter INDEX_W = 3,
    parameter WAY_W = 2,
    parameter NDOMAINS = 4,
    parameter TAG_W = 2
) (
    input wire clk,
    input wire rst,
    input wire set_write,
    input wire [INDEX_W-1:0] write_index,
    input wire [WAY_W-1:0] write_way,
    input wire [ENTRIES-1:0] valid_reg,
    input wire [ENTRIES*TAG_W-1:0] domain_reg,
    input wire [`GCR_DOM_W-1:0] s1_domain,
    input wire [`GCR_DOM_W-1:0] s2_domain,
    input wire s2_fill,
    input wire [`GCR_DOM_W-1:0] s3_domain,
    input wire s3_fill,
    input wire [16*L2_WAYS-1:0] way_mask_all,
    input wire sp_wr_valid,
    input wire [L2_WAYS-1:0] sp_wr_mask,
    input wire [`GCR_DOM_W-1:0] sp_wr_domain
);

  localparam DOM_W = `GCR_DOM_W;
  localparam [DOM_W:0] DOMAINS = NDOMAINS;

  // a stored tag widened back to a domain
  function automatic [DOM_W-1:0] tag_domain;
    input [TAG_W-1:0] tag;
    begin
      tag_domain = {DOM_W{1'b0}};
      tag_domain[TAG_W-1:0] = tag;
    end
  endfunction

  // requests and fills name a domain below NDOMAINS, as the l1 rejects any other
  always @(*) begin
    assume ({1'b0, s1_domain} < DOMAINS);
  end

  // the filling domain's mask as it stood when its victim was chosen in s2
  reg [L2_WAYS-1:0] chosen_mask;
  reg [DOM_W-1:0] chosen_domain;
  reg chosen_valid;

  always @(posedge clk) begin
    chosen_valid  <= !rst && s2_fill;
    chosen_mask   <= way_mask_all[s2_domain*L2_WAYS+:L2_WAYS];
    chosen_domain <= s2_domain;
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
      end
      // the superpage array is offered a fill only with the domain's nonempty mask
      if (sp_wr_valid) begin
        assert (s3_fill && chosen_valid && sp_wr_domain == s3_domain);
        assert (sp_wr_mask == chosen_mask);
        assert (chosen_mask != {L2_WAYS{1'b0}});
      end
    end
  end

endmodule

bind gcr_l2bank gcr_fv_l2bank_fill_prop #(
    .L2_WAYS(L2_WAYS),
    .ENTRIES(ENTRIES),
    .INDEX_W(INDEX_W),
    .WAY_W   (WAY_W),
    .NDOMAINS(NDOMAINS),
    .TAG_W   (TAG_W)
) u_fill_prop (
    .clk         (clk),
    .rst         (rst),
    .set_write   (set_write),
    .write_index (write_index),
    .write_way   (s3_way_reg),
    .valid_reg   (valid_reg),
    .domain_reg  (domain_reg),
    .s1_domain   (s1_domain),
    .s2_domain   (s2_domain),
    .s2_fill     (s2_fill),
    .s3_domain   (s3_domain),
    .s3_fill     (s3_fill),
    .way_mask_all(way_mask_all),
    .sp_wr_valid (sp_wr_valid),
    .sp_wr_mask  (sp_wr_mask),
    .sp_wr_domain(sp_wr_domain)
);
