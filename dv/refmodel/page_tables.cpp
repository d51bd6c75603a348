#include "page_tables.h"

#include <cstdio>
#include <cstdlib>

namespace gcr {

uint64_t TableBuilder::alloc_table_pages(int pages, int align_pages) {
  while (next_ppn_ % align_pages) next_ppn_++;
  uint64_t first = next_ppn_;
  next_ppn_ += pages;
  if (next_ppn_ > pool_end_) {
    std::fprintf(stderr, "table pool exhausted\n");
    std::abort();
  }
  for (int page = 0; page < pages; page++) memory_.claim_table_page(first + page);
  return first;
}

Space TableBuilder::new_space(int mode, bool g_stage) {
  Space space;
  space.mode = mode;
  space.g_stage = g_stage;
  space.root = g_stage ? alloc_table_pages(4, 4) : alloc_table_pages(1, 1);
  return space;
}

uint64_t TableBuilder::index(const Space& space, uint64_t address, int level) {
  uint64_t mask = (space.g_stage && level == space.levels() - 1) ? 0x7ff : 0x1ff;
  return (address >> (12 + 9 * level)) & mask;
}

uint64_t TableBuilder::pte_address(const Space& space, uint64_t address, int level, bool create,
                                   bool global_pointer) {
  uint64_t table = space.root;
  for (int current = space.levels() - 1;; current--) {
    uint64_t slot = (table << 12) + index(space, address, current) * 8;
    if (current == level) return slot;
    uint64_t pte = memory_.read(slot);
    if (pte & kPteV) {
      if (pte & (kPteR | kPteX)) return 0;
      table = pte_ppn(pte);
      continue;
    }
    if (!create) return 0;
    uint64_t next = alloc_table_pages(1, 1);
    memory_.write(slot, make_pte(next, kPteV | (global_pointer ? kPteG : 0)));
    table = next;
  }
}

void TableBuilder::set_ad_clearing(const AdClearing& clearing) {
  // the sequence restarts only when the seed changes
  if (clearing.seed != ad_clearing_.seed) ad_random_ = clearing.seed;
  ad_clearing_ = clearing;
}

uint64_t TableBuilder::thin_ad(uint64_t flags, const AdShare& share) {
  bool leaf = (flags & kPteV) && (flags & (kPteR | kPteX));
  if (!leaf || !ad_clearing_.enabled()) return flags;

  // splitmix64
  ad_random_ += 0x9e3779b97f4a7c15ull;
  uint64_t z = ad_random_;
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  z ^= z >> 31;

  unsigned roll = z % 100;
  if ((flags & kPteA) && roll < share.a_clear) return flags & ~kPteA;
  roll = (z >> 32) % 100;
  if ((flags & kPteA) && (flags & kPteD) && roll < share.d_clear) return flags & ~kPteD;
  return flags;
}

uint64_t TableBuilder::map(const Space& space, uint64_t address, int level, uint64_t ppn,
                           uint64_t flags, uint64_t time, int scope, bool global_pointer) {
  flags = thin_ad(flags, space.g_stage ? ad_clearing_.g_leaf : ad_clearing_.first);
  return map_exact(space, address, level, ppn, flags, time, scope, global_pointer);
}

uint64_t TableBuilder::map_exact(const Space& space, uint64_t address, int level, uint64_t ppn,
                                 uint64_t flags, uint64_t time, int scope, bool global_pointer) {
  uint64_t slot = pte_address(space, address, level, true, global_pointer);
  if (!slot) {
    std::fprintf(stderr, "map %llx level %d blocked by a superpage\n",
                 (unsigned long long)address, level);
    std::abort();
  }
  memory_.write(slot, make_pte(ppn, flags), time, scope);
  Mapping mapping;
  mapping.va = address & ~((1ull << (12 + 9 * level)) - 1);
  mapping.level = level;
  mapping.ppn = ppn;
  mapping.flags = flags;
  mappings_[space.root].push_back(mapping);
  return slot;
}

void TableBuilder::write_pte(const Space& space, uint64_t address, int level, uint64_t value,
                             uint64_t time, int scope) {
  uint64_t slot = pte_address(space, address, level, true);
  if (!slot) std::abort();
  memory_.write(slot, value, time, scope);
}

uint64_t GuestBuilder::alloc_guest_table() {
  uint64_t gppn = next_gppn_++;
  uint64_t host = host_.alloc_table_pages(1, 1);
  uint64_t flags = kPteV | kPteR | kPteW | kPteU | kPteA | kPteD;
  flags = host_.thin_ad(flags, host_.ad_clearing().g_tables);
  host_.map_exact(g_space_, gppn << 12, 0, host, flags);
  table_host_[gppn] = host;
  return gppn;
}

Space GuestBuilder::new_vs_space(int mode) {
  Space space;
  space.mode = mode;
  space.g_stage = false;
  space.root = alloc_guest_table();
  return space;
}

uint64_t GuestBuilder::pte_gpa(const Space& vs_space, uint64_t va, int level, bool create) {
  uint64_t table = vs_space.root;
  for (int current = vs_space.levels() - 1;; current--) {
    uint64_t slot_gpa = (table << 12) + TableBuilder::index(vs_space, va, current) * 8;
    if (current == level) return slot_gpa;
    uint64_t host = host_of_gppn(table);
    if (!host) return 0;
    uint64_t pte = host_.memory().read((host << 12) + (slot_gpa & 0xfff));
    if (pte & kPteV) {
      if (pte & (kPteR | kPteX)) return 0;
      table = pte_ppn(pte);
      continue;
    }
    if (!create) return 0;
    uint64_t next = alloc_guest_table();
    host_.memory().write((host << 12) + (slot_gpa & 0xfff), make_pte(next, kPteV));
    table = next;
  }
}

uint64_t GuestBuilder::pte_host_address(const Space& vs_space, uint64_t va, int level,
                                        bool create) {
  uint64_t gpa = pte_gpa(vs_space, va, level, create);
  if (!gpa) return 0;
  uint64_t host = host_of_gppn(gpa >> 12);
  return host ? (host << 12) + (gpa & 0xfff) : 0;
}

uint64_t GuestBuilder::map(const Space& vs_space, uint64_t va, int level, uint64_t gppn,
                           uint64_t flags, uint64_t time, int scope) {
  uint64_t slot = pte_host_address(vs_space, va, level, true);
  if (!slot) std::abort();
  flags = host_.thin_ad(flags, host_.ad_clearing().first);
  host_.memory().write(slot, make_pte(gppn, flags), time, scope);
  return slot;
}

void GuestBuilder::write_pte(const Space& vs_space, uint64_t va, int level, uint64_t value,
                             uint64_t time, int scope) {
  uint64_t slot = pte_host_address(vs_space, va, level, true);
  if (!slot) std::abort();
  host_.memory().write(slot, value, time, scope);
}

}  // namespace gcr
