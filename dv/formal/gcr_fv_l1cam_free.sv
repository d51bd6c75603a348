`include "gcr_defs.vh"

module gcr_l1cam #(
    parameter L1_ENTRIES = 32,
    parameter NDOMAINS   = 16,
    parameter TAG_W      = `GCR_DOMTAG_W(NDOMAINS)
) (
    input wire clk,
    input wire rst,

    // lookup, cycle 0
    input  wire                     lookup_valid,
    input  wire [   `GCR_VPN_W-1:0] lookup_vpn,
    input  wire [  `GCR_KIND_W-1:0] lookup_kind,
    input  wire [        TAG_W-1:0] lookup_domain,
    input  wire [  `GCR_ASID_W-1:0] lookup_asid,
    input  wire [  `GCR_VMID_W-1:0] lookup_vmid,
    input  wire                     lookup_gmxr,
    output wire                     lookup_hit,
    output wire [   `GCR_PPN_W-1:0] lookup_ppn,
    output wire [  `GCR_SIZE_W-1:0] lookup_size,
    output wire [  `GCR_SIZE_W-1:0] lookup_s1size,
    output wire [`GCR_S1PERM_W-1:0] lookup_s1perm,
    output wire [ `GCR_GPERM_W-1:0] lookup_gperm,

    // fill from an l2 response
    input wire                     fill_valid,
    input wire [   `GCR_VPN_W-1:0] fill_vpn,
    input wire [  `GCR_KIND_W-1:0] fill_kind,
    input wire [        TAG_W-1:0] fill_domain,
    input wire [  `GCR_ASID_W-1:0] fill_asid,
    input wire [  `GCR_VMID_W-1:0] fill_vmid,
    input wire                     fill_gmxr,
    input wire [  `GCR_SIZE_W-1:0] fill_size,
    input wire [  `GCR_SIZE_W-1:0] fill_s1size,
    input wire [   `GCR_PPN_W-1:0] fill_ppn,
    input wire [`GCR_S1PERM_W-1:0] fill_s1perm,
    input wire [ `GCR_GPERM_W-1:0] fill_gperm,
    input wire [ `GCR_QUOTA_W-1:0] fill_quota,

    // invalidation
    input wire                    flush_fence_valid,
    input wire [`GCR_FENCE_W-1:0] flush_fence,
    input wire                    flush_domain_valid,
    input wire [    NDOMAINS-1:0] flush_domains
);


  // Free cam for the pacing proof: every lookup result is left undriven, and the proof
  // flow takes undriven bits as any value in every cycle.
endmodule
