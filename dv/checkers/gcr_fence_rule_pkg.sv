`include "gcr_defs.vh"

package gcr_fence_rule_pkg;

  // page number bits below a page of each size
  function automatic int unsigned page_shift(logic [`GCR_SIZE_W-1:0] size);
    case (size)
      `GCR_SIZE_4K: return 0;
      `GCR_SIZE_64K: return 4;
      `GCR_SIZE_2M: return 9;
      `GCR_SIZE_1G: return 18;
      `GCR_SIZE_512G: return 27;
      default: return 36;
    endcase
  endfunction

  function automatic bit page_holds(logic [`GCR_VPN_W-1:0] page, logic [`GCR_VPN_W-1:0] address,
                                    logic [`GCR_SIZE_W-1:0] size);
    return (page >> page_shift(size)) == (address >> page_shift(size));
  endfunction

  // The rule for a response held in an L1: it matches an operation when an L1 entry of its
  // translation would, a fault as a non-global 4 KiB page of its request, and a response
  // without a page-table translation never.
  function automatic bit held_matches(logic [`GCR_FENCE_W-1:0] f, logic [`GCR_HCTX_W-1:0] held,
                                      bit fault);
    logic [`GCR_KIND_W-1:0] kind;
    logic [`GCR_SIZE_W-1:0] size;
    logic [`GCR_SIZE_W-1:0] first_size;
    logic [`GCR_VPN_W-1:0] page;
    logic [`GCR_VPN_W-1:0] address;
    bit is_global;
    bit asid_ok;
    bit vmid_same;
    if (!held[`GCR_HCTX_PAGE]) return 1'b0;
    if (f[`GCR_FENCE_DONLY] && held[`GCR_HCTX_DOM] != f[`GCR_FENCE_DOM]) return 1'b0;
    kind = held[`GCR_HCTX_KIND];
    page = held[`GCR_HCTX_VPN];
    address = f[`GCR_FENCE_VPN];
    size = fault ? `GCR_SIZE_4K : held[`GCR_HCTX_SIZE];
    first_size = fault ? `GCR_SIZE_4K : held[`GCR_HCTX_S1SIZE];
    is_global = !fault && held[`GCR_HCTX_GLOBAL];
    asid_ok = !f[`GCR_FENCE_ASV] || (!is_global && held[`GCR_HCTX_ASID] == f[`GCR_FENCE_ASID]);
    vmid_same = held[`GCR_HCTX_VMID] == f[`GCR_FENCE_VMID];
    case (f[`GCR_FENCE_TYPE])
      `GCR_FENCE_SFENCE:
      return kind == `GCR_KIND_S && asid_ok &&
          (!f[`GCR_FENCE_AV] || page_holds(page, address, size));
      `GCR_FENCE_VVMA:
      return kind == `GCR_KIND_VS && vmid_same && asid_ok &&
          (!f[`GCR_FENCE_AV] || page_holds(page, address, first_size));
      // HFENCE.GVMA and type 3: an address names a guest physical page, which a VS entry
      // does not hold, so every VS entry of the VMID matches
      default:
      return (kind == `GCR_KIND_VS || kind == `GCR_KIND_G) &&
          (!f[`GCR_FENCE_VMV] || vmid_same) &&
          (!f[`GCR_FENCE_AV] || kind == `GCR_KIND_VS || page_holds(page, address, size));
    endcase
  endfunction

endpackage
