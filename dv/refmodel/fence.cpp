#include "fence.h"

namespace gcr {

bool fence_retires(const Fence& fence, const PteScope& scope) {
  if (fence.domain_only && fence.domain != scope.domain) return false;

  // the reserved type acts as HFENCE.GVMA
  int type = fence.type == kSfenceVma || fence.type == kHfenceVvma ? fence.type : kHfenceGvma;
  bool asid_applies = false;
  switch (type) {
    case kSfenceVma:
      if (scope.kind != kKindS) return false;
      asid_applies = true;
      break;
    case kHfenceVvma:
      if (scope.kind != kKindVS || fence.vmid != scope.vmid) return false;
      asid_applies = true;
      break;
    default:
      if (scope.kind != kKindVS && scope.kind != kKindG) return false;
      if (fence.vmid_valid && fence.vmid != scope.vmid) return false;
      // every VS entry of the VMID goes, whatever the address
      if (fence.address_valid && scope.kind == kKindVS) return scope.leaf;
      break;
  }

  // an ASID filter keeps global entries
  if (asid_applies && fence.asid_valid && (scope.global || fence.asid != scope.asid)) return false;

  // an address matches only the leaf of the page that covers it
  if (fence.address_valid) {
    if (!scope.leaf) return false;
    uint64_t page = fence_page(fence.address);
    if (page < fence_page(scope.first) || page > fence_page(scope.last)) return false;
  }
  return true;
}

}  // namespace gcr
