#pragma once

#include <cstdint>

#include "translate.h"

namespace gcr {

enum FenceType { kSfenceVma = 0, kHfenceVvma = 1, kHfenceGvma = 2 };

// a fence as presented at a fence port
struct Fence {
  int type = kSfenceVma;
  uint64_t address = 0;
  bool address_valid = false;
  uint32_t asid = 0;
  bool asid_valid = false;
  uint32_t vmid = 0;
  bool vmid_valid = false;
  uint32_t domain = 0;
  bool domain_only = false;
};

// the translations that one PTE write can change: kind S or VS for a
// first-stage PTE, kind G for a G-stage PTE (which also feeds every VS
// translation through that guest physical range)
struct PteScope {
  int kind = kKindS;
  uint32_t domain = 0;
  uint32_t asid = 0;
  bool global = false;
  uint32_t vmid = 0;
  uint64_t first = 0;  // VA range, or GPA range for kind G
  uint64_t last = ~0ull;
  bool leaf = true;
};

// true when a translation read before the fence from a PTE of this scope may
// not be returned once the fence is done
bool fence_retires(const Fence& fence, const PteScope& scope);

// page number that a fence address or a scope bound stands for (bits 49:12)
inline uint64_t fence_page(uint64_t address) { return (address >> 12) & ((1ull << 38) - 1); }

}  // namespace gcr
