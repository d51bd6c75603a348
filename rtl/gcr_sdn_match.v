`include "gcr_defs.vh"

module gcr_sdn_match (
    input  wire [`GCR_FENCE_W-1:0] fence,
    input  wire [ `GCR_KIND_W-1:0] kind,
    input  wire [  `GCR_VPN_W-1:0] vpn,
    input  wire [ `GCR_SIZE_W-1:0] size,
    input  wire [ `GCR_SIZE_W-1:0] s1size,
    input  wire [ `GCR_ASID_W-1:0] asid,
    input  wire [ `GCR_VMID_W-1:0] vmid,
    input  wire                    is_global,
    input  wire [  `GCR_DOM_W-1:0] domain,
    output wire                    match
);

  // lowest vpn bit kept by each page size
  localparam VPN_64K_LSB = 4;
  localparam VPN_2M_LSB = 9;
  localparam VPN_1G_LSB = 18;
  localparam VPN_512G_LSB = 27;
  localparam VPN_256T_LSB = 36;

  function covers;
    input [`GCR_VPN_W-1:0] page;
    input [`GCR_VPN_W-1:0] address;
    input [`GCR_SIZE_W-1:0] page_size;
    begin
      covers = (page[`GCR_VPN_W-1:VPN_256T_LSB] == address[`GCR_VPN_W-1:VPN_256T_LSB]) &&
          (page_size >= `GCR_SIZE_256T ||
           page[VPN_256T_LSB-1:VPN_512G_LSB] == address[VPN_256T_LSB-1:VPN_512G_LSB]) &&
          (page_size >= `GCR_SIZE_512G ||
           page[VPN_512G_LSB-1:VPN_1G_LSB] == address[VPN_512G_LSB-1:VPN_1G_LSB]) &&
          (page_size >= `GCR_SIZE_1G ||
           page[VPN_1G_LSB-1:VPN_2M_LSB] == address[VPN_1G_LSB-1:VPN_2M_LSB]) &&
          (page_size >= `GCR_SIZE_2M || page[VPN_2M_LSB-1:VPN_64K_LSB] == address[VPN_2M_LSB-1:VPN_64K_LSB]) &&
          (page_size >= `GCR_SIZE_64K || page[VPN_64K_LSB-1:0] == address[VPN_64K_LSB-1:0]);
    end
  endfunction

  wire [1:0] fence_type = fence[`GCR_FENCE_TYPE];
  wire [`GCR_VPN_W-1:0] fence_vpn = fence[`GCR_FENCE_VPN];
  wire address_valid = fence[`GCR_FENCE_AV];

  wire asid_ok = !fence[`GCR_FENCE_ASV] || (asid == fence[`GCR_FENCE_ASID] && !is_global);
  wire vmid_eq = (vmid == fence[`GCR_FENCE_VMID]);
  wire domain_ok = !fence[`GCR_FENCE_DONLY] || (domain == fence[`GCR_FENCE_DOM]);

  // type 3 acts as HFENCE.GVMA
  wire is_sfence = (fence_type == `GCR_FENCE_SFENCE);
  wire is_vvma = (fence_type == `GCR_FENCE_VVMA);
  wire is_gvma = fence_type[1];

  wire sfence_hit = is_sfence && (kind == `GCR_KIND_S) && asid_ok &&
      (!address_valid || covers(vpn, fence_vpn, size));
  wire vvma_hit = is_vvma && (kind == `GCR_KIND_VS) && vmid_eq && asid_ok &&
      (!address_valid || covers(vpn, fence_vpn, s1size));

  // an address drops every vs entry, because they are tagged by guest va
  wire gvma_hit = is_gvma && (kind == `GCR_KIND_VS || kind == `GCR_KIND_G) &&
      (!fence[`GCR_FENCE_VMV] || vmid_eq) &&
      (!address_valid || kind == `GCR_KIND_VS || covers(vpn, fence_vpn, size));

  assign match = domain_ok && (sfence_hit || vvma_hit || gvma_hit);

endmodule
