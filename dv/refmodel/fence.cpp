#include "fence.h"

namespace gcr {

bool fence_retires(const Fence& fence, const PteScope& scope) {
  return fence_effect(fence, scope, scope.first) != kFenceKeeps;
}

int fence_effect(const Fence& fence, const PteScope& scope, uint64_t address) {
  if (fence.domain_only && fence.domain != scope.domain) return kFenceKeeps;

  // the reserved type acts as HFENCE.GVMA
  int type = fence.type == kSfenceVma || fence.type == kHfenceVvma ? fence.type : kHfenceGvma;
  bool asid_applies = false;
  switch (type) {
    case kSfenceVma:
      if (scope.kind != kKindS) return kFenceKeeps;
      asid_applies = true;
      break;
    case kHfenceVvma:
      if (scope.kind != kKindVS || fence.vmid != scope.vmid) return kFenceKeeps;
      asid_applies = true;
      break;
    default:
      if (scope.kind != kKindVS && scope.kind != kKindG) return kFenceKeeps;
      if (fence.vmid_valid && fence.vmid != scope.vmid) return kFenceKeeps;
      // every VS entry of the VMID goes, whatever the address
      if (fence.address_valid && scope.kind == kKindVS) {
        return scope.leaf ? kFenceRetires : kFenceKeeps;
      }
      break;
  }

  // an ASID filter keeps global entries
  if (asid_applies && fence.asid_valid && (scope.global || fence.asid != scope.asid)) {
    return kFenceKeeps;
  }

  // an address matches only the leaf of the page that covers it
  if (fence.address_valid) {
    if (!scope.leaf) return kFenceKeeps;
    uint64_t page = fence_page(fence.address);
    uint64_t first = scope.first;
    uint64_t last = scope.last;
    if (scope.napot) {
      first &= ~(kNapotBytes - 1);
      last = first + kNapotBytes - 1;
    }
    if (page < fence_page(first) || page > fence_page(last)) return kFenceKeeps;
    if (scope.napot && type == kHfenceVvma && page != fence_page(address)) {
      return kFenceRetiresRange;
    }
  }
  return kFenceRetires;
}

}  // namespace gcr
