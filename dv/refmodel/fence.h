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
  // the value read was a NAPOT leaf, so the translations from it cover its
  // whole 64 KiB range, whatever part of it first and last give
  bool napot = false;
};

// what a fence does to a translation of `address` (VA, or GPA for kind G)
// read before the fence from a PTE of this scope. A range retirement holds
// for a translation cached at 64 KiB. A VS translation that is 4 KiB
// effective (a NAPOT first-stage leaf over a 4 KiB G page) stands for its
// own page only, so HFENCE.VVMA of another page of the range may keep it.
enum FenceEffect { kFenceKeeps = 0, kFenceRetires = 1, kFenceRetiresRange = 2 };
int fence_effect(const Fence& fence, const PteScope& scope, uint64_t address);

// true when a translation read before the fence from a PTE of this scope may
// not be returned once the fence is done (at 64 KiB for a NAPOT scope)
bool fence_retires(const Fence& fence, const PteScope& scope);

// page number that a fence address or a scope bound stands for (bits 58:12)
constexpr int kFencePageBits = 47;
inline uint64_t fence_page(uint64_t address) {
  return (address >> 12) & ((1ull << kFencePageBits) - 1);
}

}  // namespace gcr
