`include "gcr_defs.vh"

module gcr_walk_fctx #(
    parameter TAG_W = `GCR_DOM_W
) (
    input  wire [`GCR_FENCE_TYPE] fence_type,
    input  wire                   fence_asid_valid,
    input  wire [`GCR_ASID_W-1:0] fence_asid,
    input  wire                   fence_vmid_valid,
    input  wire [`GCR_VMID_W-1:0] fence_vmid,
    input  wire [ `GCR_DOM_W-1:0] fence_domain,
    input  wire                   fence_domain_only,
    input  wire [`GCR_KIND_W-1:0] kind,
    input  wire [`GCR_ASID_W-1:0] asid,
    input  wire [`GCR_VMID_W-1:0] vmid,
    input  wire [      TAG_W-1:0] domain,
    input  wire                   is_global,
    output wire                   match
);

  wire asid_ok = !fence_asid_valid || (asid == fence_asid && !is_global);
  wire vmid_eq = (vmid == fence_vmid);
  // a stored tag keeps only the low bits, so a fence domain above them matches nothing
  localparam [`GCR_DOM_W-1:0] TAG_MASK = {`GCR_DOM_W{1'b1}} >> (`GCR_DOM_W - TAG_W);
  wire fence_tag_fits = (fence_domain & ~TAG_MASK) == {`GCR_DOM_W{1'b0}};
  wire domain_ok = !fence_domain_only || (fence_tag_fits && domain == fence_domain[TAG_W-1:0]);

  wire sfence_hit = (fence_type == `GCR_FENCE_SFENCE) && (kind == `GCR_KIND_S) && asid_ok;
  wire vvma_hit = (fence_type == `GCR_FENCE_VVMA) && (kind == `GCR_KIND_VS) && vmid_eq && asid_ok;
  wire gvma_hit = (fence_type == `GCR_FENCE_GVMA) &&
      (kind == `GCR_KIND_VS || kind == `GCR_KIND_G) && (!fence_vmid_valid || vmid_eq);

  assign match = domain_ok && (sfence_hit || vvma_hit || gvma_hit);

endmodule
