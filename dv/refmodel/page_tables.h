#pragma once

#include <cstdint>
#include <map>
#include <vector>

#include "memory.h"
#include "translate.h"

namespace gcr {

// one translation table tree; a G-stage tree (Sv39x4, Sv48x4, Sv57x4) has a
// 16 KiB root and 11 index bits at its top level
struct Space {
  int mode = kModeSv39;
  bool g_stage = false;
  uint64_t root = 0;  // root ppn (a guest ppn for a VS-stage space)
  int levels() const { return mode_levels(mode); }
};

// what a builder was asked to map, for checking a walk independently
struct Mapping {
  uint64_t va = 0;  // first address of the page
  int level = 0;
  uint64_t ppn = 0;
  uint64_t flags = 0;
};

constexpr uint64_t kLeafFlags = kPteV | kPteA | kPteD;

// leaves written with A or D clear, for tests of hardware A/D update. Each
// share is in percent of the leaves of its kind that were asked for with the
// bit set. A leaf that loses A keeps D as asked, and D is cleared only on
// leaves that keep A.
struct AdShare {
  unsigned a_clear = 0;
  unsigned d_clear = 0;
};

struct AdClearing {
  AdShare first;     // S and VS leaves
  AdShare g_leaf;    // G-stage leaves mapped by map() on a G-stage space
  AdShare g_tables;  // G-stage leaves of the pages that hold VS tables
  uint64_t seed = 1;
  bool enabled() const {
    return first.a_clear || first.d_clear || g_leaf.a_clear || g_leaf.d_clear ||
           g_tables.a_clear || g_tables.d_clear;
  }
};

// tables in host physical memory (single stage and G stage)
class TableBuilder {
 public:
  TableBuilder(SparseMemory& memory, uint64_t pool_first_ppn, uint64_t pool_pages)
      : memory_(memory), next_ppn_(pool_first_ppn), pool_end_(pool_first_ppn + pool_pages) {}

  uint64_t alloc_table_pages(int pages, int align_pages);
  Space new_space(int mode, bool g_stage);

  // index of `address` at `level`, 11 bits at the top of a G-stage tree
  static uint64_t index(const Space& space, uint64_t address, int level);

  // map one page of size `level` with leaf flags; intermediate tables are
  // created with pointer flags (V, plus G if `global_pointer`)
  uint64_t map(const Space& space, uint64_t address, int level, uint64_t ppn, uint64_t flags,
               uint64_t time = 0, int scope = -1, bool global_pointer = false);
  // the same with the flags as given, whatever the A/D clearing
  uint64_t map_exact(const Space& space, uint64_t address, int level, uint64_t ppn,
                     uint64_t flags, uint64_t time = 0, int scope = -1,
                     bool global_pointer = false);

  // physical address of the PTE at `level` for `address`, creating the tables
  // above it; 0 if a leaf above blocks the way
  uint64_t pte_address(const Space& space, uint64_t address, int level, bool create = true,
                       bool global_pointer = false);

  void write_pte(const Space& space, uint64_t address, int level, uint64_t value,
                 uint64_t time = 0, int scope = -1);

  const std::vector<Mapping>& mappings(const Space& space) const {
    static const std::vector<Mapping> none;
    auto it = mappings_.find(space.root);
    return it == mappings_.end() ? none : it->second;
  }

  SparseMemory& memory() { return memory_; }

  // off until set; every later map() of a leaf here or through a GuestBuilder
  // on this builder may clear A or D
  void set_ad_clearing(const AdClearing& clearing);
  const AdClearing& ad_clearing() const { return ad_clearing_; }
  // `flags` with A or D cleared by the share's odds
  uint64_t thin_ad(uint64_t flags, const AdShare& share);

 private:
  SparseMemory& memory_;
  AdClearing ad_clearing_;
  uint64_t ad_random_ = 1;
  uint64_t next_ppn_;
  uint64_t pool_end_;
  std::map<uint64_t, std::vector<Mapping>> mappings_;
};

// VS-stage tables of one guest: table pages live at guest physical pages
// that the guest's G-stage space maps to host pages with V R W U A D
class GuestBuilder {
 public:
  GuestBuilder(TableBuilder& host, const Space& g_space, uint64_t gpa_pool_first_ppn)
      : host_(host), g_space_(g_space), next_gppn_(gpa_pool_first_ppn) {}

  const Space& g_space() const { return g_space_; }
  Space new_vs_space(int mode);

  uint64_t map(const Space& vs_space, uint64_t va, int level, uint64_t gppn, uint64_t flags,
               uint64_t time = 0, int scope = -1);
  // guest physical address of a VS PTE, and the host address that holds it
  uint64_t pte_gpa(const Space& vs_space, uint64_t va, int level, bool create = true);
  uint64_t pte_host_address(const Space& vs_space, uint64_t va, int level, bool create = true);
  void write_pte(const Space& vs_space, uint64_t va, int level, uint64_t value,
                 uint64_t time = 0, int scope = -1);
  uint64_t host_of_gppn(uint64_t gppn) const {
    auto it = table_host_.find(gppn);
    return it == table_host_.end() ? 0 : it->second;
  }

 private:
  uint64_t alloc_guest_table();

  TableBuilder& host_;
  Space g_space_;
  uint64_t next_gppn_;
  std::map<uint64_t, uint64_t> table_host_;  // guest table ppn -> host ppn
};

}  // namespace gcr
