#include <algorithm>
#include <cstdio>
#include <deque>
#include <functional>
#include <set>
#include <string>
#include <vector>

#include "apb.h"
#include "harness.h"
#include "port_bits.h"
#include "test_support.h"

using namespace gcr;

namespace {

constexpr uint64_t kRangeBytes = 1ull << 16;
constexpr uint64_t kRangePages = 16;
constexpr uint64_t kNapotLow = 0x8;
constexpr uint64_t kFull = kGood | kRwx;
constexpr uint64_t kPbmtShift = 61;

uint64_t level_bytes(int level) { return 1ull << (12 + 9 * level); }

int stage_levels(int mode) { return mode == kModeSv48 ? 4 : 3; }

// one leaf as the test built it, [first, first + bytes) onto target
struct Leaf {
  uint64_t first = 0;
  uint64_t bytes = 0;
  uint64_t target = 0;
};

// address map of one stage kept beside the tables, for an expected PA that
// does not come from the reference model
struct StageMap {
  std::vector<Leaf> leaves;
  void add(uint64_t first, uint64_t bytes, uint64_t target) {
    leaves.push_back(Leaf{first, bytes, target});
  }
  bool find(uint64_t address, uint64_t& out) const {
    for (auto it = leaves.rbegin(); it != leaves.rend(); ++it) {
      if (address - it->first < it->bytes) {
        out = it->target + (address - it->first);
        return true;
      }
    }
    return false;
  }
};

struct Mapped {
  Context context;
  StageMap first;  // VA to GPA (kind VS) or to PA (kind S)
  StageMap g;      // GPA to PA
  std::string name;
};

int kind_of_context(const Context& context) {
  if (!context.virt) return kKindS;
  return context.s1mode == kModeBare ? kKindG : kKindVS;
}

bool expected_pa(const Mapped& m, uint64_t va, uint64_t& pa) {
  uint64_t address = va;
  int kind = kind_of_context(m.context);
  if (kind != kKindG && !m.first.find(address, address)) return false;
  if (kind != kKindS && m.context.gmode != kModeBare && !m.g.find(address, address)) return false;
  pa = address & kPaMask;
  return true;
}

// 64 KiB range helpers
uint64_t range_in(Harness& h, uint64_t region) { return region + (h.random() % 32) * kRangeBytes; }

uint64_t napot_ppn(World& world) { return world.fresh_ppn(1) + (world.h.random() % 32) * kRangePages; }

uint64_t napot_gppn(World& world, const Context& context) {
  return world.fresh_gppn(context, 1) + (world.h.random() % 32) * kRangePages;
}

uint64_t napot_pte(uint64_t base_ppn, uint64_t flags) {
  return make_pte(base_ppn | kNapotLow, flags | kPteN);
}

// the sixteen first-stage PTEs of a range, written alike
void napot_first(World& world, Mapped& m, uint64_t va, uint64_t base_ppn, uint64_t flags) {
  for (uint64_t k = 0; k < kRangePages; k++) {
    world.map(m.context, va + (k << 12), 0, base_ppn | kNapotLow, flags | kPteN);
  }
  m.first.add(va, kRangeBytes, base_ppn << 12);
}

void napot_g(World& world, Mapped& m, uint64_t gpa, uint64_t base_ppn, uint64_t flags) {
  for (uint64_t k = 0; k < kRangePages; k++) {
    world.map_g(m.context, gpa + (k << 12), 0, base_ppn | kNapotLow, flags | kPteN);
  }
  m.g.add(gpa, kRangeBytes, base_ppn << 12);
}

void leaf_first(World& world, Mapped& m, uint64_t va, int level, uint64_t ppn, uint64_t flags) {
  world.map(m.context, va, level, ppn, flags);
  m.first.add(va & ~(level_bytes(level) - 1), level_bytes(level), ppn << 12);
}

void leaf_g(World& world, Mapped& m, uint64_t gpa, int level, uint64_t ppn, uint64_t flags) {
  world.map_g(m.context, gpa, level, ppn, flags);
  m.g.add(gpa & ~(level_bytes(level) - 1), level_bytes(level), ppn << 12);
}

// every response of a test against the independent map: a translation must
// give the mapped PA, and an access that the mapping permits must translate
struct Tracked {
  int id = 0;
  const Mapped* space = nullptr;
  bool must_translate = false;
  bool napot = false;
  std::string what;
};

class Checker {
 public:
  explicit Checker(Harness& harness) : h(harness) {}

  void add(int id, const Mapped& m, bool must_translate, bool napot, const std::string& what) {
    list_.push_back(Tracked{id, &m, must_translate, napot, what});
  }

  void check() {
    for (const Tracked& t : list_) {
      const Completion& c = h.completion(t.id);
      if (!c.done) {
        h.fail("%s (%s): no response, core %d, %s, %s", t.what.c_str(), t.space->name.c_str(),
               c.core, c.accepted ? ("accepted in cycle " + std::to_string(c.accept)).c_str() : "never accepted",
               c.request.describe().c_str());
        continue;
      }
      model_against_map(c, t);
      if (c.seen.fault) {
        if (t.must_translate) {
          h.fail("%s (%s): fault cause %u where the mapping permits the access, %s",
                 t.what.c_str(), t.space->name.c_str(), c.seen.cause, c.request.describe().c_str());
        }
        continue;
      }
      uint64_t pa = 0;
      if (!expected_pa(*t.space, c.request.va, pa)) {
        h.fail("%s (%s): pa %s for an address that was never mapped, %s", t.what.c_str(),
               t.space->name.c_str(), hex(c.seen.pa).c_str(), c.request.describe().c_str());
      } else if (pa != c.seen.pa) {
        h.fail("%s (%s): pa %s, mapped pa %s, %s", t.what.c_str(), t.space->name.c_str(),
               hex(c.seen.pa).c_str(), hex(pa).c_str(), c.request.describe().c_str());
      } else if (t.napot) {
        napot_translations++;
      }
    }
    list_.clear();
  }

  Harness& h;
  int napot_translations = 0;

 private:
  // the model's outcomes against the same map, so that a wrong table built by
  // the test shows as such and not only as a mismatch of the design
  void model_against_map(const Completion& c, const Tracked& t) {
    bool translates = false;
    for (const Outcome& e : c.expected) {
      if (e.fault) continue;
      translates = true;
      uint64_t pa = 0;
      if (!expected_pa(*t.space, c.request.va, pa) || pa != e.pa) {
        h.fail("%s (%s): the model translates to %s, mapped pa %s, %s", t.what.c_str(),
               t.space->name.c_str(), hex(e.pa).c_str(), hex(pa).c_str(),
               c.request.describe().c_str());
      }
    }
    if (t.must_translate && !translates) {
      h.fail("%s (%s): the model faults where the mapping permits the access, %s", t.what.c_str(),
             t.space->name.c_str(), c.request.describe().c_str());
    }
  }

  std::vector<Tracked> list_;
};

RequestBits bits_for(Harness& h, const Context& context, bool user_page) {
  RequestBits bits;
  bits.access = (int)(h.random() % (context.virt ? 4 : 3));
  bits.priv = user_page ? kPrivU : kPrivS;
  // a U page in S mode for loads and stores with SUM
  if (user_page && bits.access != kFetch && h.random() % 4 == 0) {
    bits.priv = kPrivS;
    bits.sum = true;
  }
  bits.mxr = h.random() & 1;
  bits.gmxr = h.random() & 1;
  return bits;
}

// sequential checks of the L1 and L2 entries of a range: a second page hits
// the L1 when the effective size is 64 KiB, and an L2 hit on the walked page
// brings the whole range back into the other core's L1
void entry_checks(Harness& h, Checker& checker, const Mapped& m, uint64_t va, bool wide,
                  bool user_page, const char* what) {
  // from reset: an L1 full of other domains' entries has no room for this one
  start(h);
  int a = 0;
  int b = 1 % Point::ncores;
  int walked = (int)(h.random() % kRangePages);
  auto request = [&](int page) {
    return make_request(m.context, va + ((uint64_t)page << 12) + 8 * (h.random() % 512), kLoad,
                        user_page ? kPrivU : kPrivS);
  };
  int id = issue(h, a, request(walked));
  checker.add(id, m, true, true, std::string(what) + ", walked page");
  std::vector<int> others;
  for (int page = 0; page < (int)kRangePages; page++) {
    if (page != walked) others.push_back(page);
  }
  std::shuffle(others.begin(), others.end(), h.random);
  for (int n = 0; n < 4; n++) {
    id = issue(h, a, request(others[n]));
    checker.add(id, m, true, true, std::string(what) + ", second page");
    const Completion& c = h.completion(id);
    if (wide) {
      expect_latency(h, id, 1, 1, (std::string(what) + ": another page of a 64 KiB range, L1 hit").c_str());
    } else if (c.done && c.latency() <= 1) {
      h.fail("%s: another page of an effective 4 KiB translation hit the L1 (%s)", what,
             c.request.describe().c_str());
    }
  }
  if (b == a) return;
  id = issue(h, b, request(walked));
  checker.add(id, m, true, true, std::string(what) + ", walked page on another core");
  expect_latency(h, id, 7, 7, (std::string(what) + ": walked page from another core, L2 hit").c_str());
  id = issue(h, b, request(others[4]));
  checker.add(id, m, true, true, std::string(what) + ", after the L2 hit");
  if (wide) {
    expect_latency(h, id, 1, 1, (std::string(what) + ": another page after an L2 hit, L1 hit").c_str());
  }
}

// accesses to every page of a window at random offsets and at its edges
void sweep(Harness& h, Checker& checker, const Mapped& m, uint64_t va, uint64_t bytes,
           bool user_page, bool permitted, bool napot, const std::string& what, int per_page = 2) {
  auto submit = [&](uint64_t offset) {
    RequestBits bits = bits_for(h, m.context, user_page);
    int id = h.submit((int)(h.random() % Point::ncores), make_request(m.context, va + offset, bits));
    checker.add(id, m, permitted, napot, what);
  };
  for (uint64_t page = 0; page < bytes >> 12; page++) {
    for (int n = 0; n < per_page; n++) submit((page << 12) + (h.random() & 0xfff));
  }
  submit(0);
  submit(bytes - 1);
  submit(bytes - 8);
  submit((bytes >> 1) - 1);
}

// napot_sizes

const uint64_t kFirstVariants[] = {kFull,
                                   kGood | kPteR,
                                   kGood | kPteR | kPteW,
                                   kGood | kPteX,
                                   kGood | kPteR | kPteX,
                                   kFull | kPteU,
                                   kFull | kPteG,
                                   kGood | kPteR | kPteU,
                                   kFull & ~kPteD,
                                   kFull & ~kPteA,
                                   kGood | kPteW | kPteX};

const uint64_t kGVariants[] = {kGuestLeaf,
                               kGood | kPteR | kPteU,
                               kGood | kPteX | kPteU,
                               kGood | kPteR | kPteW | kPteU,
                               kGood | kPteR | kPteX | kPteU,
                               kFull,
                               kGuestLeaf & ~kPteD,
                               kGuestLeaf & ~kPteA,
                               kGood | kPteW | kPteU};

bool full_first(uint64_t flags) { return (flags & (kFull | kPteU | kPteG)) == flags && (flags & kFull) == kFull; }

void sizes_first_stage(Harness& h, World& world, Checker& checker, Mapped& m, int g_level) {
  bool virt = m.context.virt;
  int n = 0;
  for (uint64_t variant : kFirstVariants) {
    uint64_t flags = virt ? variant | kPteU : variant;
    bool user_page = flags & kPteU;
    uint64_t va = range_in(h, world.fresh_va(m.context, 1, !virt && (n & 1)));
    uint64_t gppn;
    if (!virt || m.context.gmode == kModeBare) {
      gppn = napot_ppn(world);
    } else {
      uint64_t region = world.fresh_gppn(m.context, g_level);
      uint64_t slots = level_bytes(g_level) / kRangeBytes;
      gppn = region + (h.random() % slots) * kRangePages;
      leaf_g(world, m, region << 12, g_level, world.fresh_ppn(g_level), kGuestLeaf);
    }
    napot_first(world, m, va, gppn, flags);
    char what[96];
    std::snprintf(what, sizeof(what), "flags %03llx", (unsigned long long)(flags & 0x3ff));
    sweep(h, checker, m, va, kRangeBytes, user_page, full_first(flags), true, what);
    n++;
  }
}

void sizes_g_stage(Harness& h, World& world, Checker& checker, Mapped& m) {
  for (uint64_t flags : kGVariants) {
    uint64_t gpa = range_in(h, world.fresh_va(m.context, 1));
    napot_g(world, m, gpa, napot_ppn(world), flags);
    char what[96];
    std::snprintf(what, sizeof(what), "G flags %03llx", (unsigned long long)(flags & 0x3ff));
    sweep(h, checker, m, gpa, kRangeBytes, true, flags == kGuestLeaf, true, what);
  }
}

// a good range of the space for the sequential entry checks
uint64_t good_range(Harness& h, World& world, Mapped& m) {
  int kind = kind_of_context(m.context);
  if (kind == kKindG) {
    uint64_t gpa = range_in(h, world.fresh_va(m.context, 1));
    napot_g(world, m, gpa, napot_ppn(world), kGuestLeaf);
    return gpa;
  }
  uint64_t va = range_in(h, world.fresh_va(m.context, 1));
  if (kind == kKindS || m.context.gmode == kModeBare) {
    napot_first(world, m, va, napot_ppn(world), kind == kKindS ? kFull : kGuestLeaf);
    return va;
  }
  uint64_t region = world.fresh_gppn(m.context, 1);
  uint64_t gppn = region + (h.random() % 32) * kRangePages;
  leaf_g(world, m, region << 12, 1, world.fresh_ppn(1), kGuestLeaf);
  napot_first(world, m, va, gppn, kGuestLeaf);
  return va;
}

// napot_two_stage

struct Combo {
  Mapped* m = nullptr;
  uint64_t va = 0;
  uint64_t bytes = kRangeBytes;
  bool wide = true;
  std::string name;
};

// builds one two-stage combination; extra pages (mapped or not) go to `extra`
Combo build_combo(Harness& h, World& world, Mapped& m, int which,
                  std::vector<std::pair<uint64_t, bool>>& extra) {
  Combo combo;
  combo.m = &m;
  uint64_t va = range_in(h, world.fresh_va(m.context, 1));
  switch (which) {
    case 0: {
      combo.name = "64K over 2M";
      uint64_t region = world.fresh_gppn(m.context, 1);
      napot_first(world, m, va, region + (h.random() % 32) * kRangePages, kGuestLeaf);
      leaf_g(world, m, region << 12, 1, world.fresh_ppn(1), kGuestLeaf);
      break;
    }
    case 1: {
      combo.name = "2M over 64K";
      uint64_t big = world.fresh_va(m.context, 1);
      uint64_t region = world.fresh_gppn(m.context, 1);
      leaf_first(world, m, big, 1, region, kGuestLeaf);
      uint64_t slot = h.random() % 32;
      napot_g(world, m, (region + slot * kRangePages) << 12, napot_ppn(world), kGuestLeaf);
      va = big + slot * kRangeBytes;
      // 4 KiB G pages and unmapped pages of the same 2 MiB VS page
      uint64_t other = (slot + 1 + h.random() % 31) % 32;
      for (uint64_t k = 0; k < 3; k++) {
        uint64_t page = other * kRangePages + 2 * k;
        leaf_g(world, m, (region + page) << 12, 0, world.fresh_ppn(0), kGuestLeaf);
        extra.push_back({big + (page << 12), true});
        extra.push_back({big + ((page + 1) << 12), false});
      }
      break;
    }
    case 2: {
      combo.name = "64K over 64K";
      uint64_t gppn = napot_gppn(world, m.context);
      napot_first(world, m, va, gppn, kGuestLeaf);
      napot_g(world, m, gppn << 12, napot_ppn(world), kGuestLeaf);
      break;
    }
    case 3: {
      combo.name = "64K over 4K";
      combo.wide = false;
      uint64_t gppn = napot_gppn(world, m.context);
      napot_first(world, m, va, gppn, kGuestLeaf);
      std::vector<uint64_t> order;
      for (uint64_t k = 0; k < kRangePages; k++) order.push_back(k);
      std::shuffle(order.begin(), order.end(), h.random);
      for (uint64_t k : order) leaf_g(world, m, (gppn + k) << 12, 0, world.fresh_ppn(0), kGuestLeaf);
      break;
    }
    case 4: {
      combo.name = "4K over 64K";
      combo.wide = false;
      uint64_t gppn = napot_gppn(world, m.context);
      std::vector<uint64_t> order;
      for (uint64_t k = 0; k < kRangePages; k++) order.push_back(k);
      std::shuffle(order.begin(), order.end(), h.random);
      for (uint64_t k = 0; k < kRangePages; k++) {
        leaf_first(world, m, va + (k << 12), 0, gppn + order[k], kGuestLeaf);
      }
      napot_g(world, m, gppn << 12, napot_ppn(world), kGuestLeaf);
      break;
    }
    case 5: {
      combo.name = "64K over 1G";
      uint64_t region = world.fresh_gppn(m.context, 2);
      napot_first(world, m, va, region + (h.random() % (1u << 14)) * kRangePages, kGuestLeaf);
      leaf_g(world, m, region << 12, 2, world.fresh_ppn(2), kGuestLeaf);
      break;
    }
    default: {
      combo.name = "64K over 512G";
      uint64_t region = world.fresh_gppn(m.context, 3);
      napot_first(world, m, va, region + (h.random() % (1u << 23)) * kRangePages, kGuestLeaf);
      leaf_g(world, m, region << 12, 3, world.fresh_ppn(3), kGuestLeaf);
      break;
    }
  }
  combo.va = va;
  return combo;
}

// napot_reserved

Outcome fault_of(int access, int status, uint64_t gpa = 0, bool implicit = false) {
  Outcome out;
  out.fault = true;
  out.status = status;
  out.cause = cause_for(access, status);
  if (status == kGuestPageFault) {
    out.gpa = gpa & kGpaMask;
    out.implicit = implicit;
  }
  return out;
}

struct ReservedCase {
  int id = 0;
  Outcome expected;
  std::string what;
};

struct ReservedRun {
  Harness& h;
  std::vector<ReservedCase> cases;
  std::vector<std::pair<uint64_t, std::string>> ptes;  // rewritten PTE and its case

  void expect(int id, const Outcome& outcome, const std::string& what) {
    cases.push_back(ReservedCase{id, outcome, what});
  }

  void check() {
    for (const ReservedCase& c : cases) {
      const Completion& done = h.completion(c.id);
      if (!done.done) {
        h.fail("%s: no response", c.what.c_str());
        continue;
      }
      if (!same_response(done.seen, c.expected)) {
        h.fail("%s: %s, expected %s (%s)", c.what.c_str(), done.seen.describe().c_str(),
               c.expected.describe().c_str(), done.request.describe().c_str());
      }
      bool model_agrees = false;
      for (const Outcome& e : done.expected) model_agrees = model_agrees || same_response(e, c.expected);
      if (!model_agrees) {
        std::string text;
        for (const Outcome& e : done.expected) text += " " + e.describe();
        h.fail("%s: the model gives%s, the case expects %s (%s)", c.what.c_str(), text.c_str(),
               c.expected.describe().c_str(), done.request.describe().c_str());
      }
    }
    for (const auto& [address, what] : ptes) {
      if (h.axi.reads_of(address) == 0) {
        h.fail("%s: the reserved PTE at %s was never read", what.c_str(), hex(address).c_str());
      }
    }
    cases.clear();
    ptes.clear();
  }
};

// first-stage cases of one space (kind S, or kind VS over a good G stage):
// every access to the page gets a page fault
void reserved_first_stage(Harness& h, World& world, ReservedRun& run, Mapped& m, const char* name) {
  bool virt = m.context.virt;
  int levels = stage_levels(m.context.s1mode);
  uint64_t leaf_flags = virt ? kGuestLeaf : kFull;
  int accesses = virt ? 4 : 3;
  auto submit_all = [&](uint64_t va, const std::string& what) {
    for (int access = 0; access < accesses; access++) {
      Request request = make_request(m.context, va + 8 * (h.random() % 512), access,
                                     virt ? kPrivU : kPrivS);
      run.expect(h.submit((int)(h.random() % Point::ncores), request),
                 fault_of(access, kPageFault), what);
    }
  };
  // the data of a VS space is mapped by one G leaf, so that only the PTE
  // under test is wrong; level 0 asks for a 64 KiB aligned range
  auto data_ppn = [&](int level) {
    int g_level = level > 1 ? level : 1;
    uint64_t region;
    if (!virt || m.context.gmode == kModeBare) {
      region = world.fresh_ppn(g_level);
    } else {
      region = world.fresh_gppn(m.context, g_level);
      leaf_g(world, m, region << 12, g_level, world.fresh_ppn(g_level), kGuestLeaf);
    }
    return level == 0 ? region + (h.random() % 32) * kRangePages : region;
  };
  char what[128];

  // N on a leaf above level 0
  for (int level = 1; level < levels; level++) {
    uint64_t va = world.fresh_va(m.context, level);
    uint64_t ppn = data_ppn(level);
    world.map(m.context, va, level, ppn, leaf_flags);
    uint64_t address = world.pte_address(m.context, va, level);
    h.memory.write(address, h.memory.read(address) | kPteN);
    std::snprintf(what, sizeof(what), "%s: N on a level %d leaf", name, level);
    run.ptes.push_back({address, what});
    for (int n = 0; n < 3; n++) submit_all(va + (h.random() % level_bytes(level) & ~0xfffull), what);
  }

  // level-0 leaves with N and ppn[3:0] other than 1000, all sixteen alike
  for (uint64_t low = 0; low < 16; low++) {
    if (low == kNapotLow) continue;
    uint64_t va = range_in(h, world.fresh_va(m.context, 1));
    uint64_t base = data_ppn(0);
    for (uint64_t k = 0; k < kRangePages; k++) {
      world.map(m.context, va + (k << 12), 0, base | low, leaf_flags | kPteN);
    }
    std::snprintf(what, sizeof(what), "%s: N with ppn[3:0] %llx", name, (unsigned long long)low);
    uint64_t page = h.random() % kRangePages;
    run.ptes.push_back({world.pte_address(m.context, va + (page << 12), 0), what});
    submit_all(va + (page << 12), what);
    submit_all(va + ((h.random() % kRangePages) << 12), what);
  }

  // N on a pointer at each level, with a good NAPOT range below
  for (int level = 1; level < levels; level++) {
    uint64_t va = range_in(h, world.fresh_va(m.context, level));
    napot_first(world, m, va, data_ppn(0), leaf_flags);
    uint64_t address = world.pte_address(m.context, va, level);
    h.memory.write(address, h.memory.read(address) | kPteN);
    std::snprintf(what, sizeof(what), "%s: N on a level %d pointer", name, level);
    run.ptes.push_back({address, what});
    submit_all(va + ((h.random() % kRangePages) << 12), what);
  }

  // PBMT and reserved bits stay reserved on a NAPOT leaf
  for (uint64_t extra : {1ull << kPbmtShift, 2ull << kPbmtShift, 3ull << kPbmtShift, 1ull << 54,
                         1ull << 60}) {
    uint64_t va = range_in(h, world.fresh_va(m.context, 1));
    uint64_t base = data_ppn(0);
    for (uint64_t k = 0; k < kRangePages; k++) {
      world.write_pte(m.context, va + (k << 12), 0, napot_pte(base, leaf_flags) | extra);
    }
    std::snprintf(what, sizeof(what), "%s: NAPOT leaf with bits %llx", name,
                  (unsigned long long)(extra >> 54));
    uint64_t page = h.random() % kRangePages;
    run.ptes.push_back({world.pte_address(m.context, va + (page << 12), 0), what});
    submit_all(va + (page << 12), what);
  }
}

// G-stage cases met by kind G requests and by the final GPA of VS requests:
// a guest-page fault with that GPA, not implicit
void reserved_g_final(Harness& h, World& world, ReservedRun& run, Mapped& g_only, Mapped& vs,
                      const char* name) {
  int levels = stage_levels(g_only.context.gmode);
  char what[128];
  // requests of kind G, or of kind VS through a VS 4 KiB leaf onto that GPA
  auto cases = [&](Mapped& m, uint64_t gpa, const std::string& text) {
    uint64_t va = 0;
    if (kind_of_context(m.context) == kKindVS) {
      va = world.fresh_va(m.context, 0);
      world.map(m.context, va, 0, gpa >> 12, kGuestLeaf);
    }
    for (int access = 0; access < 4; access++) {
      uint64_t offset = 8 * (h.random() % 512);
      uint64_t address = kind_of_context(m.context) == kKindG ? gpa + offset : va + offset;
      Request request = make_request(m.context, address, access, kPrivU);
      run.expect(h.submit((int)(h.random() % Point::ncores), request),
                 fault_of(access, kGuestPageFault, gpa + offset, false), text);
    }
  };
  for (Mapped* m : {&g_only, &vs}) {
    const char* kind = m == &g_only ? "kind G" : "VS final";
    auto fresh_gpa = [&](int level) {
      if (kind_of_context(m->context) == kKindG) return world.fresh_va(m->context, level);
      return world.fresh_gppn(m->context, level) << 12;
    };
    for (int level = 1; level < levels; level++) {
      uint64_t gpa = fresh_gpa(level);
      world.map_g(m->context, gpa, level, world.fresh_ppn(level), kGuestLeaf | kPteN);
      std::snprintf(what, sizeof(what), "%s %s: N on a level %d G leaf", name, kind, level);
      run.ptes.push_back({h.tables.pte_address(m->context.g, gpa, level, false), what});
      cases(*m, gpa + (h.random() % level_bytes(level) & ~0xfffull), what);
    }
    for (uint64_t low : {0x0ull, 0x4ull, 0xcull, 0x9ull, 0x1ull, 0xfull}) {
      uint64_t gpa = fresh_gpa(1) + (h.random() % 32) * kRangeBytes;
      uint64_t base = world.fresh_ppn(1);
      for (uint64_t k = 0; k < kRangePages; k++) {
        world.map_g(m->context, gpa + (k << 12), 0, base | low, kGuestLeaf | kPteN);
      }
      std::snprintf(what, sizeof(what), "%s %s: G leaf N with ppn[3:0] %llx", name, kind,
                    (unsigned long long)low);
      uint64_t page = gpa + ((h.random() % kRangePages) << 12);
      run.ptes.push_back({h.tables.pte_address(m->context.g, page, 0, false), what});
      cases(*m, page, what);
    }
    for (int level = 1; level < levels; level++) {
      uint64_t gpa = fresh_gpa(level) + (h.random() % 32) * kRangeBytes;
      gpa &= ~(kRangeBytes - 1);
      napot_g(world, *m, gpa, napot_ppn(world), kGuestLeaf);
      uint64_t address = h.tables.pte_address(m->context.g, gpa, level, false);
      h.memory.write(address, h.memory.read(address) | kPteN);
      std::snprintf(what, sizeof(what), "%s %s: N on a level %d G pointer", name, kind, level);
      run.ptes.push_back({address, what});
      cases(*m, gpa + ((h.random() % kRangePages) << 12), what);
    }
    for (uint64_t extra : {1ull << kPbmtShift, 2ull << kPbmtShift, 3ull << kPbmtShift, 1ull << 57}) {
      uint64_t gpa = fresh_gpa(1) + (h.random() % 32) * kRangeBytes;
      uint64_t base = napot_ppn(world);
      for (uint64_t k = 0; k < kRangePages; k++) {
        h.tables.write_pte(m->context.g, gpa + (k << 12), 0, napot_pte(base, kGuestLeaf) | extra);
      }
      std::snprintf(what, sizeof(what), "%s %s: NAPOT G leaf with bits %llx", name, kind,
                    (unsigned long long)(extra >> 54));
      uint64_t page = gpa + ((h.random() % kRangePages) << 12);
      run.ptes.push_back({h.tables.pte_address(m->context.g, page, 0, false), what});
      cases(*m, page, what);
    }
  }
}

// G-stage cases met on the implicit reads of VS PTEs: each in a guest of its
// own, since they break the G mapping of the guest's table pages
void reserved_g_implicit(Harness& h, World& world, ReservedRun& run, std::deque<Mapped>& spaces,
                         int vs_mode, int g_mode, uint32_t domain, const char* name) {
  int g_levels = stage_levels(g_mode);
  int vs_levels = stage_levels(vs_mode);
  char what[128];
  auto guest = [&]() -> Mapped& {
    spaces.emplace_back();
    Mapped& m = spaces.back();
    m.context = world.guest(domain, vs_mode, g_mode);
    m.name = name;
    return m;
  };
  // a good VS mapping whose walk is under test
  auto page = [&](Mapped& m) {
    uint64_t va = range_in(h, world.fresh_va(m.context, 1));
    uint64_t gppn = napot_gppn(world, m.context);
    napot_first(world, m, va, gppn, kGuestLeaf);
    napot_g(world, m, gppn << 12, napot_ppn(world), kGuestLeaf);
    return va + ((h.random() % kRangePages) << 12);
  };
  auto submit_all = [&](Mapped& m, uint64_t va, uint64_t fault_gpa, const std::string& text) {
    for (int access = 0; access < 4; access++) {
      Request request = make_request(m.context, va + 8 * access, access, kPrivU);
      run.expect(h.submit((int)(h.random() % Point::ncores), request),
                 fault_of(access, kGuestPageFault, fault_gpa, true), text);
    }
  };
  const uint64_t table_flags = kGood | kPteR | kPteW | kPteU;

  // the G leaf of one VS table page, N with a wrong ppn[3:0]; the walk meets
  // it at that VS level
  for (int vs_level = 0; vs_level < vs_levels; vs_level++) {
    for (uint64_t low : {0x0ull, 0x9ull}) {
      Mapped& m = guest();
      GuestBuilder& builder = world.guest_builder(m.context);
      uint64_t va = page(m);
      uint64_t pte_gpa = builder.pte_gpa(m.context.s1, va, vs_level, false);
      uint64_t host = builder.host_of_gppn(pte_gpa >> 12);
      uint64_t address = h.tables.pte_address(m.context.g, pte_gpa, 0, false);
      h.memory.write(address, make_pte((host & ~0xfull) | low, table_flags | kPteN));
      std::snprintf(what, sizeof(what), "%s: implicit, G leaf N ppn[3:0] %llx for the VS level %d table",
                    name, (unsigned long long)low, vs_level);
      run.ptes.push_back({address, what});
      submit_all(m, va, pte_gpa, what);
    }
  }

  // above the table pages: N on a G superpage leaf and on each G pointer,
  // met on the walk's first read
  for (int g_level = 1; g_level < g_levels; g_level++) {
    for (int pointer = 0; pointer < 2; pointer++) {
      Mapped& m = guest();
      GuestBuilder& builder = world.guest_builder(m.context);
      uint64_t va = page(m);
      uint64_t root_gpa = builder.pte_gpa(m.context.s1, va, vs_levels - 1, false);
      uint64_t address = h.tables.pte_address(m.context.g, root_gpa, g_level, false);
      uint64_t value = pointer ? h.memory.read(address) | kPteN
                               : make_pte(world.fresh_ppn(g_level), table_flags | kPteN);
      h.memory.write(address, value);
      std::snprintf(what, sizeof(what), "%s: implicit, N on a level %d G %s", name, g_level,
                    pointer ? "pointer" : "leaf");
      run.ptes.push_back({address, what});
      submit_all(m, va, root_gpa, what);
    }
  }

  // PBMT on a NAPOT-encoded G leaf of the VS root table page
  {
    Mapped& m = guest();
    GuestBuilder& builder = world.guest_builder(m.context);
    uint64_t va = page(m);
    uint64_t root_gpa = builder.pte_gpa(m.context.s1, va, vs_levels - 1, false);
    uint64_t address = h.tables.pte_address(m.context.g, root_gpa, 0, false);
    uint64_t host = builder.host_of_gppn(root_gpa >> 12);
    h.memory.write(address, napot_pte(host & ~0xfull, table_flags) | (1ull << kPbmtShift));
    std::snprintf(what, sizeof(what), "%s: implicit, PBMT on a NAPOT G leaf of the VS root", name);
    run.ptes.push_back({address, what});
    submit_all(m, va, root_gpa, what);
  }
}

// napot_mixed

enum Slot { kSlotA, kSlotB, kSlotPlain, kSlotInvalid, kSlotBad };

struct MixedRange {
  const Mapped* m = nullptr;
  uint64_t va = 0;  // request address of page 0
  std::vector<int> slots;
  std::vector<std::set<uint64_t>> allowed;  // PA page numbers per page
  std::string name;
};

// sixteen slot kinds from a pattern of counts, shuffled
std::vector<int> slot_pattern(Harness& h, const std::vector<std::pair<int, int>>& counts) {
  std::vector<int> slots;
  for (const auto& [slot, count] : counts) {
    for (int n = 0; n < count; n++) slots.push_back(slot);
  }
  while (slots.size() < kRangePages) slots.push_back(kSlotA);
  slots.resize(kRangePages);
  std::shuffle(slots.begin(), slots.end(), h.random);
  return slots;
}

// writes the sixteen PTEs of a mixed range at `address` of the first-stage
// tree (or the G tree) and returns per page the output page numbers that the
// Svnapot rules allow: the page's own leaf, or any valid NAPOT leaf of the
// range with ppn[3:0] from the page
std::vector<std::set<uint64_t>> write_mixed(Harness& h, World& world, Context& context, bool g_tree,
                                            uint64_t address, const std::vector<int>& slots,
                                            uint64_t a_flags, uint64_t b_flags, uint64_t a_base,
                                            uint64_t b_base,
                                            const std::function<uint64_t()>& plain_ppn) {
  std::vector<std::set<uint64_t>> allowed(kRangePages);
  std::vector<uint64_t> own(kRangePages, ~0ull);
  for (uint64_t k = 0; k < kRangePages; k++) {
    uint64_t value = 0;
    switch (slots[k]) {
      case kSlotA: value = napot_pte(a_base, a_flags); break;
      case kSlotB: value = napot_pte(b_base, b_flags); break;
      case kSlotPlain:
        own[k] = plain_ppn();
        value = make_pte(own[k], b_flags);
        break;
      case kSlotInvalid:
        value = h.random() & 1 ? 0 : make_pte(plain_ppn(), b_flags & ~kPteV);
        break;
      default: value = make_pte(a_base | (h.random() % 8), b_flags | kPteN); break;
    }
    uint64_t page = address + (k << 12);
    if (g_tree) {
      h.tables.write_pte(context.g, page, 0, value);
    } else {
      world.write_pte(context, page, 0, value);
    }
  }
  for (uint64_t p = 0; p < kRangePages; p++) {
    if (own[p] != ~0ull) allowed[p].insert(own[p]);
    for (uint64_t q = 0; q < kRangePages; q++) {
      if (slots[q] == kSlotA) allowed[p].insert(a_base | p);
      if (slots[q] == kSlotB) allowed[p].insert(b_base | p);
    }
  }
  return allowed;
}

std::vector<int> page_order(Harness& h, int which, const std::vector<int>& slots) {
  std::vector<int> order;
  for (int k = 0; k < (int)kRangePages; k++) order.push_back(k);
  switch (which % 4) {
    case 1: std::reverse(order.begin(), order.end()); break;
    case 2: std::shuffle(order.begin(), order.end(), h.random); break;
    case 3:
      // pages that are not NAPOT leaves first
      std::stable_partition(order.begin(), order.end(), [&](int k) {
        return slots[k] != kSlotA && slots[k] != kSlotB;
      });
      break;
    default: break;
  }
  return order;
}

// napot_random

struct Window {
  Mapped* m = nullptr;
  uint64_t va = 0;
  uint64_t bytes = 0;
  bool user_page = false;
  bool napot = false;
};

uint64_t random_first_flags(Harness& h, bool virt) {
  const uint64_t kinds[] = {kPteR, kPteR | kPteW, kPteX, kPteR | kPteX, kRwx, kRwx, kRwx};
  uint64_t flags = kPteV | kPteA | kPteD | kinds[h.random() % 7];
  if (virt ? h.random() % 4 != 0 : h.random() % 3 == 0) flags |= kPteU;
  if (h.random() % 10 == 0) flags &= ~kPteD;
  if (h.random() % 30 == 0) flags &= ~kPteA;
  return flags;
}

uint64_t random_g_flags(Harness& h) {
  switch (h.random() % 8) {
    case 0: return kGood | kPteR | kPteU;
    case 1: return kGood | kPteX | kPteU;
    case 2: return kGuestLeaf & ~kPteD;
    default: return kGuestLeaf;
  }
}

// sizes: 0 4 KiB, 1 64 KiB, 2 2 MiB
int random_size(Harness& h) {
  uint64_t pick = h.random() % 10;
  return pick < 3 ? 0 : pick < 8 ? 1 : 2;
}

uint64_t size_span(int size) { return size == 0 ? 4096 : size == 1 ? kRangeBytes : level_bytes(1); }

Window random_window(Harness& h, World& world, Mapped& m) {
  Window w;
  w.m = &m;
  int kind = kind_of_context(m.context);
  bool two_stage = kind == kKindVS && m.context.gmode != kModeBare;
  int first = kind == kKindG ? -1 : random_size(h);
  int second = kind == kKindS || (kind == kKindVS && !two_stage) ? -1 : random_size(h);
  uint64_t flags = kind == kKindG ? 0 : random_first_flags(h, m.context.virt);
  uint64_t g_flags = random_g_flags(h);
  w.user_page = kind == kKindG || (flags & kPteU);
  w.napot = first == 1 || second == 1;

  // the address of the window and where the first stage sends it
  uint64_t region = world.fresh_va(m.context, 1);
  uint64_t va = first == 2 ? region : range_in(h, region);
  if (first == 0) va += (h.random() % kRangePages) << 12;
  uint64_t target;
  if (kind == kKindG) {
    target = va;
  } else {
    uint64_t out_region = two_stage ? world.fresh_gppn(m.context, 1) : world.fresh_ppn(1);
    uint64_t out = first == 2 ? out_region : out_region + (h.random() % 32) * kRangePages;
    if (first == 0) out += h.random() % kRangePages;
    if (first == 1) {
      napot_first(world, m, va, out, flags);
    } else {
      leaf_first(world, m, va, first == 2 ? 1 : 0, out, flags);
    }
    target = out << 12;
  }
  w.va = va;
  w.bytes = first < 0 ? size_span(second) : size_span(first);
  if (second >= 0 && second < first) w.bytes = kRangeBytes;
  if (second < 0) return w;

  // G leaves over the window's GPAs
  uint64_t gpa = target;
  if (second == 2) {
    leaf_g(world, m, gpa & ~(level_bytes(1) - 1), 1, world.fresh_ppn(1), g_flags);
  } else if (second == 1) {
    napot_g(world, m, gpa & ~(kRangeBytes - 1), napot_ppn(world), g_flags);
  } else {
    for (uint64_t k = 0; k < w.bytes >> 12; k++) {
      leaf_g(world, m, (gpa & ~0xfffull) + (k << 12), 0, world.fresh_ppn(0), g_flags);
    }
  }
  return w;
}

// ct_spread_napot

uint32_t budget(int reads) { return (uint32_t)(reads * 224 + 96); }

int full_reads(const Context& context) {
  if (!context.virt) return stage_levels(context.s1mode);
  if (context.s1mode == kModeBare) return stage_levels(context.gmode);
  int first = stage_levels(context.s1mode);
  int g = stage_levels(context.gmode);
  return first * (g + 1) + g;
}

struct Spread {
  int64_t low = INT64_MAX;
  int64_t high = INT64_MIN;
  int count = 0;
  void add(int64_t offset) {
    low = std::min(low, offset);
    high = std::max(high, offset);
    count++;
  }
  int64_t value() const { return count ? high - low : 0; }
};

uint64_t place(Harness& h, int levels, uint64_t base, int shared) {
  uint64_t va = 0;
  for (int level = levels - 1; level >= 0; level--) {
    uint64_t index = h.random() & 0x1ff;
    if (level == levels - 1) index &= 0xff;
    int depth = levels - 1 - level;
    uint64_t base_index = (base >> (12 + 9 * level)) & 0x1ff;
    if (depth < shared) index = base_index;
    if (depth == shared && shared > 0) index = base_index ^ (1 + h.random() % 255);
    if (depth == shared && shared > 0 && level == levels - 1) index &= 0xff;
    va |= index << (12 + 9 * level);
  }
  return va;
}

// one paced request issued alone: response exactly at the deadline, reads in
// walk order padded with the last, and no request taken in the cycle before
struct Pacer {
  Harness& h;
  uint32_t deadline = 0;
  int reads = 0;
  int core = 0;
  Spread spread;

  int walk(const Request& request, const std::string& what) {
    h.axi.keep_log = true;
    size_t log_start = h.axi.log.size();
    std::vector<bool> ready;
    uint64_t start = h.now;
    h.on_cycle = [&] { ready.push_back(get_bits(h.top->s_xlat_ready, core, 1)); };
    int id = issue(h, core, request, deadline + 20000);
    h.on_cycle = nullptr;
    const Completion& c = h.completion(id);
    if (!c.done) return id;
    int64_t offset = (int64_t)c.latency() - (int64_t)deadline;
    spread.add(offset);
    if (offset != 0) {
      h.fail("%s: response %llu cycles after acceptance, deadline %u (%s)", what.c_str(),
             (unsigned long long)c.latency(), deadline, c.request.describe().c_str());
    }
    uint64_t before = c.accept + deadline - 1;
    if (offset >= 0 && before >= start && before - start < ready.size() && ready[before - start]) {
      h.fail("%s: request channel ready in the cycle before the release", what.c_str());
    }
    std::vector<uint64_t> expected = c.expected.empty() ? std::vector<uint64_t>() : c.expected.front().reads;
    while (!expected.empty() && (int)expected.size() < reads) expected.push_back(expected.back());
    std::vector<uint64_t> seen;
    for (size_t n = log_start; n < h.axi.log.size(); n++) {
      if (h.axi.log[n].accept <= c.respond) seen.push_back(h.axi.log[n].address);
    }
    if (seen != expected) {
      std::string text;
      for (uint64_t address : seen) text += " " + hex(address);
      h.fail("%s: %zu reads (%s), expected %zu in walk order, padded with the last", what.c_str(),
             seen.size(), text.c_str(), expected.size());
    }
    return id;
  }
};

Request paced_request(const Context& context, uint64_t va, int access = kLoad) {
  return make_request(context, va, access, context.virt ? kPrivU : kPrivS);
}

enum CtLeaf { kCtFirst, kCtG, kCtBoth };

// maps the 64 KiB range (or, for a VS 4 KiB leaf, the page) around `va` for
// the variant; true if the effective size is 64 KiB
bool ct_map(World& world, Context& context, uint64_t va, int variant) {
  Harness& h = world.h;
  uint64_t base = va & ~(kRangeBytes - 1);
  if (!context.virt) {
    uint64_t ppn = napot_ppn(world);
    for (uint64_t k = 0; k < kRangePages; k++) {
      world.map(context, base + (k << 12), 0, ppn | kNapotLow, kFull | kPteN);
    }
    return true;
  }
  if (context.s1mode == kModeBare) {
    uint64_t ppn = napot_ppn(world);
    for (uint64_t k = 0; k < kRangePages; k++) {
      world.map_g(context, base + (k << 12), 0, ppn | kNapotLow, kGuestLeaf | kPteN);
    }
    return true;
  }
  uint64_t gppn = napot_gppn(world, context);
  if (variant == kCtG) {
    world.map(context, va, 0, gppn + h.random() % kRangePages, kGuestLeaf);
  } else {
    for (uint64_t k = 0; k < kRangePages; k++) {
      world.map(context, base + (k << 12), 0, gppn | kNapotLow, kGuestLeaf | kPteN);
    }
  }
  if (variant == kCtFirst) {
    for (uint64_t k = 0; k < kRangePages; k++) {
      world.map_g(context, (gppn + k) << 12, 0, world.fresh_ppn(0), kGuestLeaf);
    }
    return false;
  }
  uint64_t ppn = napot_ppn(world);
  for (uint64_t k = 0; k < kRangePages; k++) {
    world.map_g(context, (gppn + k) << 12, 0, ppn | kNapotLow, kGuestLeaf | kPteN);
  }
  return variant == kCtBoth;
}

void ct_case(Harness& h, Registers& r, World& world, uint32_t domain, int s1mode, int gmode,
             int variant, Spread& total, const std::string& name, bool every_latency) {
  std::vector<std::pair<int, int>> latencies = {{40, 200}};
  if (every_latency) latencies = {{40, 40}, {200, 200}, {40, 200}};
  bool virt = gmode != kModeBare;
  int levels = stage_levels(s1mode == kModeBare ? gmode : s1mode);
  Pacer pacer{h};
  int other = 1 % Point::ncores;
  for (const auto& latency : latencies) {
    h.axi.latency_min = latency.first;
    h.axi.latency_max = latency.second;
    Context context = !virt ? world.single(domain, s1mode) : world.guest(domain, s1mode, gmode);
    pacer.reads = full_reads(context);
    pacer.deadline = budget(pacer.reads);
    r.set_ct(domain, true, pacer.deadline);
    std::set<uint64_t> used;
    auto fresh = [&](uint64_t base, int shared) {
      for (int tries = 0; tries < 1000; tries++) {
        uint64_t va = place(h, levels, base, shared);
        if (used.insert(va >> 16).second) return va;
      }
      h.fail("%s: no free 64 KiB range", name.c_str());
      return place(h, levels, base, shared);
    };
    // nothing cached, then a walk-cache hit on the top 1 .. levels-1 levels
    uint64_t base = fresh(0, 0);
    std::vector<uint64_t> pages = {base};
    for (int shared = 1; shared < levels; shared++) pages.push_back(fresh(base, shared));
    std::vector<bool> wide;
    for (uint64_t va : pages) wide.push_back(ct_map(world, context, va, variant));
    char what[160];
    for (size_t n = 0; n < pages.size(); n++) {
      uint64_t va = pages[n];
      std::snprintf(what, sizeof(what), "%s latency %d-%d, top %zu levels cached", name.c_str(),
                    latency.first, latency.second, n);
      pacer.core = 0;
      pacer.walk(paced_request(context, va), what);
      // hits are not paced; a 64 KiB L1 entry covers the other pages of its range
      uint64_t sibling = wide[n] ? (va & ~(kRangeBytes - 1)) | (((va >> 12) + 1 + h.random() % 15) % 16) << 12
                                 : va;
      expect_latency(h, issue(h, 0, paced_request(context, sibling + 8)), 1, 1,
                     (name + ": L1 hit not paced").c_str());
      if (other == 0) continue;
      expect_latency(h, issue(h, other, paced_request(context, va + 16)), 7, 7,
                     (name + ": L2 hit not paced").c_str());
      // another page of the range misses the set array and walks, paced; it
      // goes to the fetch L1, since the L2 hit put the whole range in the data L1
      if (variant == kCtG && context.s1mode != kModeBare) continue;
      uint64_t next = (va & ~(kRangeBytes - 1)) | (((va >> 12) + 3) % 16) << 12;
      std::snprintf(what, sizeof(what), "%s latency %d-%d, another page of the range", name.c_str(),
                    latency.first, latency.second);
      pacer.core = other;
      pacer.walk(paced_request(context, next, kFetch), what);
    }
  }
  r.set_ct(domain, false, 0);
  std::printf("MEASURE ct_spread_%s %lld cycles over %d walks (target 0)\n", name.c_str(),
              (long long)pacer.spread.value(), pacer.spread.count);
  if (pacer.spread.count) {
    total.add(pacer.spread.low);
    total.add(pacer.spread.high);
  }
  h.axi.latency_min = 40;
  h.axi.latency_max = 200;
}

}  // namespace

GCR_TEST(napot_sizes, "Svnapot 64 KiB pages at S (Sv39, Sv48), VS and G: every page and offsets of a range, permission variants, L1 and L2 entries") {
  start(h);
  World world(h);
  Checker checker(h);
  std::deque<Mapped> spaces;
  auto space = [&](Context context, const char* name) -> Mapped& {
    spaces.emplace_back();
    spaces.back().context = context;
    spaces.back().name = name;
    return spaces.back();
  };
  Mapped& s39 = space(world.single(0, kModeSv39), "S Sv39");
  Mapped& s48 = space(world.single(1 % Point::ndomains, kModeSv48), "S Sv48");
  Mapped& vs39 = space(world.guest(1 % Point::ndomains, kModeSv39, kModeBare), "VS Sv39, G Bare");
  Mapped& vs48 = space(world.guest(0, kModeSv48, kModeBare), "VS Sv48, G Bare");
  Mapped& vs39g = space(world.guest(0, kModeSv39, kModeSv39), "VS Sv39 over Sv39x4 2M");
  Mapped& vs48g = space(world.guest(1 % Point::ndomains, kModeSv48, kModeSv48), "VS Sv48 over Sv48x4 1G");
  Mapped& g39 = space(world.guest(0, kModeBare, kModeSv39), "G Sv39x4");
  Mapped& g48 = space(world.guest(1 % Point::ndomains, kModeBare, kModeSv48), "G Sv48x4");

  // entry checks first
  for (Mapped* m : {&s39, &s48, &vs39, &vs48, &vs39g, &vs48g, &g39, &g48}) {
    uint64_t va = good_range(h, world, *m);
    entry_checks(h, checker, *m, va, true, m->context.virt, m->name.c_str());
  }
  checker.check();

  for (Mapped* m : {&s39, &s48, &vs39, &vs48}) sizes_first_stage(h, world, checker, *m, 0);
  sizes_first_stage(h, world, checker, vs39g, 1);
  sizes_first_stage(h, world, checker, vs48g, 2);
  sizes_g_stage(h, world, checker, g39);
  sizes_g_stage(h, world, checker, g48);
  h.drain(2000000);
  checker.check();
  h.note("%d NAPOT translations matched the mapped PA", checker.napot_translations);
  if (checker.napot_translations == 0) h.fail("no NAPOT translation succeeded");
}

GCR_TEST(napot_two_stage, "Svnapot two-stage: 64K over 2M, 2M over 64K, 64K over 64K, 64K over 4K, 4K over 64K, 64K over 1G and 512G, Sv39/Sv48 over Sv39x4/Sv48x4") {
  start(h);
  World world(h);
  Checker checker(h);
  std::deque<Mapped> spaces;
  const int modes[][2] = {{kModeSv39, kModeSv39}, {kModeSv48, kModeSv48},
                          {kModeSv39, kModeSv48}, {kModeSv48, kModeSv39}};
  std::vector<Combo> combos;
  std::vector<std::pair<uint64_t, bool>> extra;
  std::vector<std::pair<Mapped*, std::vector<std::pair<uint64_t, bool>>>> extras;
  int d = 0;
  for (const auto& pair : modes) {
    spaces.emplace_back();
    Mapped& m = spaces.back();
    m.context = world.guest((uint32_t)(d++ % Point::ndomains), pair[0], pair[1]);
    char name[48];
    std::snprintf(name, sizeof(name), "%s over %s", pair[0] == kModeSv39 ? "Sv39" : "Sv48",
                  pair[1] == kModeSv39 ? "Sv39x4" : "Sv48x4");
    m.name = name;
    int count = pair[1] == kModeSv48 ? 7 : 6;
    for (int which = 0; which < count; which++) {
      extra.clear();
      combos.push_back(build_combo(h, world, m, which, extra));
      if (!extra.empty()) extras.push_back({&m, extra});
    }
  }
  // cold entry checks, one combination at a time
  for (const Combo& combo : combos) {
    entry_checks(h, checker, *combo.m, combo.va, combo.wide, true,
                 (combo.m->name + ", " + combo.name).c_str());
  }
  checker.check();
  for (const Combo& combo : combos) {
    sweep(h, checker, *combo.m, combo.va, combo.bytes, true, true, true,
          combo.m->name + ", " + combo.name, 3);
  }
  for (const auto& [m, list] : extras) {
    for (const auto& [va, mapped] : list) {
      for (int access = 0; access < 4; access++) {
        int id = h.submit((int)(h.random() % Point::ncores),
                          make_request(m->context, va + (h.random() & 0xff8), access, kPrivU));
        checker.add(id, *m, mapped, false, m->name + ", 2M over 64K, page outside the 64 KiB range");
      }
    }
  }
  h.drain(2000000);
  checker.check();
  h.note("%d NAPOT translations matched the mapped PA", checker.napot_translations);
  if (checker.napot_translations == 0) h.fail("no NAPOT translation succeeded");
}

GCR_TEST(napot_random, "Svnapot random traffic: NAPOT and ordinary pages at every stage, random accesses and permissions, backpressure") {
  h.watchdog = 200000;
  start(h, Supply::Always);
  World world(h);
  Checker checker(h);
  std::deque<Mapped> spaces;
  const int shapes[][3] = {{0, kModeSv39, kModeBare}, {0, kModeSv48, kModeBare},
                           {1, kModeSv39, kModeSv39}, {1, kModeSv48, kModeSv48},
                           {1, kModeSv39, kModeSv48}, {1, kModeSv48, kModeBare},
                           {1, kModeBare, kModeSv39}, {1, kModeBare, kModeSv48}};
  std::vector<Window> windows;
  uint32_t domain = 0;
  for (const auto& shape : shapes) {
    spaces.emplace_back();
    Mapped& m = spaces.back();
    uint32_t d = domain++ % Point::ndomains;
    m.context = shape[0] ? world.guest(d, shape[1], shape[2]) : world.single(d, shape[1]);
    char name[48];
    std::snprintf(name, sizeof(name), "shape %d/%d/%d", shape[0], shape[1], shape[2]);
    m.name = name;
    for (int n = 0; n < 10; n++) windows.push_back(random_window(h, world, m));
  }
  uint64_t count = plusarg_number("count", 150);
  std::vector<uint64_t> issued(Point::ncores, 0);
  for (CorePort& port : h.cores) {
    port.readiness = Readiness::Random;
    port.pick_by_ready = true;
    port.source = [&](int core, unsigned ready, Request& request) {
      if (!ready || issued[core] >= count) return false;
      const Window& w = windows[h.random() % windows.size()];
      RequestBits bits = bits_for(h, w.m->context, w.user_page);
      bits.priv = h.random() % 5 == 0 ? (int)kPrivS + kPrivU - bits.priv : bits.priv;
      if (!(ready & (bits.access == kFetch ? 1u : 2u))) bits.access = ready & 2 ? kLoad : kFetch;
      request = make_request(w.m->context, w.va + h.random() % w.bytes, bits);
      issued[core]++;
      return true;
    };
  }
  size_t first_id = h.completions().size();
  h.run_until([&] {
    for (uint64_t n : issued) {
      if (n < count) return false;
    }
    return true;
  }, 5000000, "NAPOT traffic issued");
  for (CorePort& port : h.cores) port.source = nullptr;
  h.drain(500000);
  // each response against the window it came from
  for (size_t id = first_id; id < h.completions().size(); id++) {
    const Request& request = h.completion((int)id).request;
    for (const Window& w : windows) {
      bool same = w.m->context.asid == request.asid && w.m->context.vmid == request.vmid &&
                  w.m->context.s1mode == request.s1mode && w.m->context.domain == request.domain &&
                  w.m->context.virt == request.virt &&
                  (w.m->context.s1mode == kModeBare ? 0 : w.m->context.s1.root) == request.s1ppn;
      if (same && request.va - w.va < w.bytes) {
        checker.add((int)id, *w.m, false, w.napot, "random access");
        break;
      }
    }
  }
  checker.check();
  h.note("%d translations through a NAPOT leaf matched the mapped PA", checker.napot_translations);
  if (checker.napot_translations == 0) h.fail("no NAPOT translation succeeded");
}

GCR_TEST(napot_reserved, "Svnapot reserved encodings: N above level 0, ppn[3:0] other than 1000, N on pointers, PBMT, at the first stage, the G stage and on implicit reads") {
  start(h);
  World world(h);
  ReservedRun run{h};
  Checker checker(h);
  std::deque<Mapped> spaces;
  auto space = [&](Context context, const char* name) -> Mapped& {
    spaces.emplace_back();
    spaces.back().context = context;
    spaces.back().name = name;
    return spaces.back();
  };
  uint32_t d1 = 1 % Point::ndomains;
  Mapped& s39 = space(world.single(0, kModeSv39), "S Sv39");
  Mapped& s48 = space(world.single(d1, kModeSv48), "S Sv48");
  Mapped& vs39 = space(world.guest(0, kModeSv39, kModeSv39), "VS Sv39 over Sv39x4");
  Mapped& vs48 = space(world.guest(d1, kModeSv48, kModeSv48), "VS Sv48 over Sv48x4");
  Mapped& g39 = space(world.guest(d1, kModeBare, kModeSv39), "G Sv39x4");
  Mapped& g48 = space(world.guest(0, kModeBare, kModeSv48), "G Sv48x4");
  Mapped& vs39f = space(world.guest(d1, kModeSv39, kModeSv39), "VS Sv39 over Sv39x4, final");
  Mapped& vs48f = space(world.guest(0, kModeSv48, kModeSv48), "VS Sv48 over Sv48x4, final");

  for (Mapped* m : {&s39, &s48, &vs39, &vs48}) reserved_first_stage(h, world, run, *m, m->name.c_str());
  reserved_g_final(h, world, run, g39, vs39f, "Sv39x4");
  reserved_g_final(h, world, run, g48, vs48f, "Sv48x4");
  reserved_g_implicit(h, world, run, spaces, kModeSv39, kModeSv39, 0, "Sv39 over Sv39x4");
  reserved_g_implicit(h, world, run, spaces, kModeSv48, kModeSv48, d1, "Sv48 over Sv48x4");
  reserved_g_implicit(h, world, run, spaces, kModeSv39, kModeSv48, d1, "Sv39 over Sv48x4");
  // good ranges beside the reserved ones still translate
  for (Mapped* m : {&s39, &s48, &vs39, &vs48, &g39, &g48}) {
    uint64_t va = good_range(h, world, *m);
    sweep(h, checker, *m, va, kRangeBytes, m->context.virt, true, true, m->name + ", good range", 1);
  }
  h.drain(2000000);
  run.check();
  checker.check();
  if (checker.napot_translations == 0) h.fail("no good NAPOT range translated");
}

GCR_TEST(napot_mixed, "Svnapot ranges whose sixteen PTEs differ (NAPOT with other PPNs, 4 KiB leaves, invalid, reserved), several orders from several cores") {
  start(h);
  World world(h);
  std::deque<Mapped> spaces;
  std::deque<MixedRange> ranges;
  const std::vector<std::vector<std::pair<int, int>>> patterns = {
      {{kSlotA, 13}, {kSlotPlain, 2}, {kSlotInvalid, 1}},
      {{kSlotA, 8}, {kSlotB, 8}},
      {{kSlotA, 4}, {kSlotPlain, 4}, {kSlotInvalid, 4}, {kSlotB, 2}, {kSlotBad, 2}},
      {{kSlotA, 1}, {kSlotInvalid, 15}},
      {{kSlotA, 6}, {kSlotB, 6}, {kSlotPlain, 4}}};
  uint32_t d1 = 1 % Point::ndomains;
  enum Shape { kFirst, kFirstOverG, kFirstOverMixedG, kGOnly };
  struct ShapeSpec {
    Context context;
    int shape;
    const char* name;
  };
  const ShapeSpec shapes[] = {
      {world.single(0, kModeSv39), kFirst, "S Sv39"},
      {world.single(d1, kModeSv48), kFirst, "S Sv48"},
      {world.guest(0, kModeSv39, kModeBare), kFirst, "VS Sv39, G Bare"},
      {world.guest(d1, kModeSv39, kModeSv39), kFirstOverG, "VS Sv39 mixed over a Sv39x4 2M page"},
      {world.guest(0, kModeSv48, kModeSv48), kFirstOverMixedG, "VS Sv48 64K over mixed Sv48x4"},
      {world.guest(d1, kModeBare, kModeSv39), kGOnly, "G Sv39x4"}};
  int copies = (int)plusarg_number("copies", 2);
  for (const ShapeSpec& spec : shapes) {
    spaces.emplace_back();
    Mapped& m = spaces.back();
    m.context = spec.context;
    m.name = spec.name;
    bool virt = m.context.virt;
    for (size_t p = 0; p < patterns.size(); p++) {
      for (int copy = 0; copy < copies; copy++) {
        ranges.emplace_back();
        MixedRange& range = ranges.back();
        range.m = &m;
        char text[112];
        std::snprintf(text, sizeof(text), "%s, pattern %zu, copy %d", spec.name, p, copy);
        range.name = text;
        range.slots = slot_pattern(h, patterns[p]);
        uint64_t full = virt ? kGuestLeaf : kFull;
        // the last pattern's A leaves are read-only
        uint64_t a_flags = p == 4 ? (full & ~(kPteW | kPteX)) | kPteR : full;
        range.va = range_in(h, world.fresh_va(m.context, 1));
        uint64_t region;
        std::function<uint64_t()> plain = [&] { return world.fresh_ppn(0); };
        switch (spec.shape) {
          case kFirst:
            region = world.fresh_ppn(1);
            range.allowed = write_mixed(h, world, m.context, false, range.va, range.slots, a_flags,
                                        full, region + (h.random() % 16) * kRangePages,
                                        region + (16 + h.random() % 16) * kRangePages, plain);
            break;
          case kFirstOverG: {
            // every GPA of the range, plain leaves included, inside one G 2 MiB page
            region = world.fresh_gppn(m.context, 1);
            uint64_t host = world.fresh_ppn(1);
            leaf_g(world, m, region << 12, 1, host, kGuestLeaf);
            plain = [&] { return region + h.random() % 512; };
            std::vector<std::set<uint64_t>> gpa_pages = write_mixed(
                h, world, m.context, false, range.va, range.slots, a_flags, full,
                region + (h.random() % 16) * kRangePages,
                region + (16 + h.random() % 16) * kRangePages, plain);
            range.allowed.assign(kRangePages, {});
            for (uint64_t k = 0; k < kRangePages; k++) {
              for (uint64_t gppn : gpa_pages[k]) range.allowed[k].insert(host + (gppn - region));
            }
            break;
          }
          case kFirstOverMixedG: {
            uint64_t gppn = napot_gppn(world, m.context);
            napot_first(world, m, range.va, gppn, kGuestLeaf);
            region = world.fresh_ppn(1);
            range.allowed = write_mixed(h, world, m.context, true, gppn << 12, range.slots, a_flags,
                                        full, region + (h.random() % 16) * kRangePages,
                                        region + (16 + h.random() % 16) * kRangePages, plain);
            break;
          }
          default:
            region = world.fresh_ppn(1);
            range.allowed = write_mixed(h, world, m.context, true, range.va, range.slots, a_flags,
                                        full, region + (h.random() % 16) * kRangePages,
                                        region + (16 + h.random() % 16) * kRangePages, plain);
            break;
        }
      }
    }
  }

  // every response is checked against the model by the harness, and a
  // translation also against the pages that the test wrote
  std::vector<std::pair<int, const MixedRange*>> ids;
  auto submit_order = [&](const MixedRange& range, int core, const std::vector<int>& order,
                          bool wait) {
    bool virt = range.m->context.virt;
    for (size_t n = 0; n < order.size(); n++) {
      int access = n % 5 == 4 ? kStore : n % 7 == 6 ? kFetch : kLoad;
      if (virt && n % 11 == 10) access = kHlvx;
      Request request = make_request(range.m->context,
                                     range.va + ((uint64_t)order[n] << 12) + 8 * (h.random() % 512),
                                     access, virt ? kPrivU : kPrivS);
      int id = wait ? issue(h, core, request) : h.submit(core, request);
      ids.push_back({id, &range});
    }
  };
  int index = 0;
  for (const MixedRange& range : ranges) {
    if (index++ % 2 == 0) {
      // every core at once, two orders each
      for (int pass = 0; pass < 2; pass++) {
        for (int core = 0; core < Point::ncores; core++) {
          submit_order(range, core, page_order(h, core + 2 * pass, range.slots), false);
        }
      }
      h.drain(2000000);
    } else {
      // one core after another, one request at a time
      for (int core = 0; core < Point::ncores && core < 4; core++) {
        submit_order(range, core, page_order(h, 3 - core, range.slots), true);
      }
    }
  }
  h.drain(2000000);
  int translated = 0;
  for (const auto& [id, range] : ids) {
    const Completion& c = h.completion(id);
    if (!c.done) {
      h.fail("%s: no response, %s", range->name.c_str(), c.request.describe().c_str());
      continue;
    }
    uint64_t page = (c.request.va - range->va) >> 12;
    auto allowed = [&](uint64_t pa) {
      return range->allowed[page].count(pa >> 12) && (pa & 0xfff) == (c.request.va & 0xfff);
    };
    for (const Outcome& e : c.expected) {
      if (!e.fault && !allowed(e.pa)) {
        h.fail("%s: the model allows %s for page %llu (%s)", range->name.c_str(),
               hex(e.pa).c_str(), (unsigned long long)page, c.request.describe().c_str());
      }
    }
    if (c.seen.fault) continue;
    if (!allowed(c.seen.pa)) {
      std::string text;
      for (uint64_t allowed : range->allowed[page]) text += " " + hex(allowed);
      h.fail("%s: page %llu translated to %s, allowed pages%s (%s)", range->name.c_str(),
             (unsigned long long)page, hex(c.seen.pa).c_str(), text.c_str(),
             c.request.describe().c_str());
    } else {
      translated++;
    }
  }
  h.note("%d translations of mixed ranges", translated);
  if (translated == 0) h.fail("no mixed-range request translated");
}

GCR_TEST(ct_spread_napot, "constant time with NAPOT leaves at S, VS and G: response exactly at the deadline for every walk-cache hit pattern and memory latency 40 to 200") {
  start(h);
  Registers r(h);
  World world(h);
  uint32_t domain = 1 % Point::ndomains;
  Spread total;
  // every memory latency for one case of each stage, random latency for the rest
  ct_case(h, r, world, domain, kModeSv39, kModeBare, kCtFirst, total, "napot_sv39", true);
  ct_case(h, r, world, domain, kModeSv48, kModeBare, kCtFirst, total, "napot_sv48", false);
  ct_case(h, r, world, domain, kModeSv39, kModeSv39, kCtFirst, total, "napot_vs_sv39x4", false);
  ct_case(h, r, world, domain, kModeSv39, kModeSv39, kCtG, total, "napot_g_sv39x4", false);
  ct_case(h, r, world, domain, kModeSv39, kModeSv39, kCtBoth, total, "napot_both_sv39x4", false);
  ct_case(h, r, world, domain, kModeSv48, kModeSv48, kCtFirst, total, "napot_vs_sv48x4", false);
  ct_case(h, r, world, domain, kModeSv48, kModeSv48, kCtG, total, "napot_g_sv48x4", false);
  ct_case(h, r, world, domain, kModeSv48, kModeSv48, kCtBoth, total, "napot_both_sv48x4", true);
  ct_case(h, r, world, domain, kModeBare, kModeSv39, kCtG, total, "napot_kind_g_sv39x4", false);
  ct_case(h, r, world, domain, kModeBare, kModeSv48, kCtG, total, "napot_kind_g_sv48x4", true);
  std::printf("MEASURE ct_spread %lld target 0\n", (long long)total.value());
  if (total.count == 0) h.fail("no paced response measured");
  if (total.value() != 0) h.fail("constant-time spread %lld cycles, target 0", (long long)total.value());
}

// napot_g_tables

namespace {

constexpr uint64_t kFirstTableGppn = 0x800;

// one 16-page group of guest table pages under NAPOT G leaves
struct TableGroup {
  uint64_t host = 0;  // 64 KiB aligned host base
  uint64_t flags = 0;
  bool used = false;  // a request was expected to read a table page through it
};

struct TableGuest {
  Mapped* m = nullptr;
  int pair = 0;
  std::string role;
  bool split_gmxr = false;
  std::map<uint64_t, TableGroup> groups;  // guest group base -> remap
  std::vector<uint64_t> old_hosts;         // host pages no longer mapped
};

struct TableWindow {
  TableGuest* guest = nullptr;
  uint64_t va = 0;
  uint64_t bytes = 0;
  bool napot = false;
  std::string name;
};

// a request expected to translate, with the VS levels whose table page sat
// under a NAPOT G leaf
struct TableRequest {
  int id = 0;
  TableGuest* guest = nullptr;
  unsigned levels = 0;
};

bool implicit_read_ok(uint64_t flags, bool gmxr) {
  bool readable = (flags & kPteR) || ((flags & kPteX) && gmxr);
  return (flags & kPteV) && (flags & kPteU) && (flags & kPteA) && readable;
}

uint64_t last_table_gppn(GuestBuilder& builder) {
  uint64_t gppn = kFirstTableGppn;
  while (builder.host_of_gppn(gppn + 1)) gppn++;
  return gppn;
}

// a 4 KiB VS page over a 4 KiB G page
uint64_t small_page(World& world, Mapped& m, uint64_t va) {
  uint64_t gppn = world.fresh_gppn(m.context, 0);
  leaf_first(world, m, va, 0, gppn, kGuestLeaf);
  leaf_g(world, m, gppn << 12, 0, world.fresh_ppn(0), kGuestLeaf);
  return va;
}

// moves the guest's next table page to the start of a 16-page group; each
// step maps a 4 KiB page in a new 2 MiB slot of the deep page's region, which
// takes exactly one new level 0 table
void pad_tables(Harness& h, World& world, TableGuest& g, uint64_t deep, int& pads,
                std::vector<TableWindow>& windows) {
  Mapped& m = *g.m;
  GuestBuilder& builder = world.guest_builder(m.context);
  for (int n = 0; n < 20 && (last_table_gppn(builder) & 15) != 15; n++) {
    uint64_t va = deep + ((uint64_t)(8 + pads) << 21);
    small_page(world, m, va);
    if (pads++ % 8 == 0) windows.push_back(TableWindow{&g, va, kPageBytes, false, "4K padding"});
  }
  if ((last_table_gppn(builder) & 15) != 15) h.fail("%s: table padding did not reach a group end", g.role.c_str());
}

// the guest's VS mappings: a deep page first, data pages of every size, then
// one page for each level below the root whose new table starts a group of
// its own (late[level])
std::vector<uint64_t> build_table_guest(Harness& h, World& world, TableGuest& g, bool full,
                                        std::vector<TableWindow>& windows) {
  Mapped& m = *g.m;
  int levels = stage_levels(m.context.s1mode);
  uint64_t deep = world.fresh_va(m.context, levels - 1);
  windows.push_back(TableWindow{&g, small_page(world, m, deep), kPageBytes, false, "4K deep"});
  int count = full ? (m.context.gmode == kModeSv48 ? 7 : 6) : 3;
  std::vector<std::pair<uint64_t, bool>> extra;
  for (int which = 0; which < count; which++) {
    extra.clear();
    Combo combo = build_combo(h, world, m, full ? which : 2 * which, extra);
    windows.push_back(TableWindow{&g, combo.va, combo.bytes, true, combo.name});
  }
  if (full) {
    windows.push_back(TableWindow{&g, small_page(world, m, world.fresh_va(m.context, 0)),
                                  kPageBytes, false, "4K"});
    for (int level = 1; level <= 2; level++) {
      uint64_t va = world.fresh_va(m.context, level);
      uint64_t gppn = world.fresh_gppn(m.context, level);
      leaf_first(world, m, va, level, gppn, kGuestLeaf);
      leaf_g(world, m, gppn << 12, level, world.fresh_ppn(level), kGuestLeaf);
      windows.push_back(TableWindow{&g, va, level_bytes(level), false,
                                    level == 1 ? "2M over 2M" : "1G over 1G"});
    }
  }
  std::vector<uint64_t> late(levels - 1, 0);
  int pads = 0;
  for (int level = levels - 2; level >= 0; level--) {
    pad_tables(h, world, g, deep, pads, windows);
    uint64_t va = level == levels - 2 ? world.fresh_va(m.context, levels - 1)
                                      : deep + (1ull << (12 + 9 * (level + 1)));
    late[level] = small_page(world, m, va);
    char name[40];
    std::snprintf(name, sizeof(name), "4K, new level %d table", level);
    windows.push_back(TableWindow{&g, va, kPageBytes, false, name});
  }
  return late;
}

// the sixteen G leaves of the group holding `gppn` become one NAPOT leaf over
// a fresh 64 KiB host range that holds copies of the group's table pages
void remap_group(Harness& h, World& world, TableGuest& g, uint64_t gppn, uint64_t flags) {
  Mapped& m = *g.m;
  GuestBuilder& builder = world.guest_builder(m.context);
  uint64_t group = gppn & ~(kRangePages - 1);
  if (g.groups.count(group)) return;
  uint64_t host = world.fresh_napot_ppn();
  for (uint64_t j = 0; j < kRangePages; j++) h.memory.claim_table_page(host + j);
  int copied = 0;
  for (uint64_t j = 0; j < kRangePages; j++) {
    uint64_t old = builder.host_of_gppn(group + j);
    if (!old) continue;
    uint64_t slot = h.tables.pte_address(m.context.g, (group + j) << 12, 0, false);
    if (!slot || pte_ppn(h.memory.read(slot)) != old) {
      h.fail("%s: G leaf of table page %s does not map host page %s", g.role.c_str(),
             hex(group + j).c_str(), hex(old).c_str());
    }
    for (uint64_t k = 0; k < 512; k++) {
      uint64_t value = h.memory.read((old << 12) + 8 * k);
      if (value) h.memory.write(((host + j) << 12) + 8 * k, value);
    }
    g.old_hosts.push_back(old);
    copied++;
  }
  world.map_g_napot(m.context, group << 12, host, flags);
  // read back through the harness memory
  for (uint64_t j = 0; j < kRangePages; j++) {
    uint64_t slot = h.tables.pte_address(m.context.g, (group + j) << 12, 0, false);
    if (!slot || h.memory.read(slot) != make_napot_pte(host, flags)) {
      h.fail("%s: G leaf of guest page %s reads %s after the remap", g.role.c_str(),
             hex(group + j).c_str(), slot ? hex(h.memory.read(slot)).c_str() : "nothing");
    }
    uint64_t old = builder.host_of_gppn(group + j);
    for (uint64_t k = 0; old && k < 512; k++) {
      if (h.memory.read(((host + j) << 12) + 8 * k) != h.memory.read((old << 12) + 8 * k)) {
        h.fail("%s: copy of table page %s differs at word %llu", g.role.c_str(),
               hex(group + j).c_str(), (unsigned long long)k);
        break;
      }
    }
  }
  if (copied == 0) h.fail("%s: group %s holds no table page", g.role.c_str(), hex(group).c_str());
  g.groups[group] = TableGroup{host, flags, false};
}

}  // namespace

GCR_TEST(napot_g_tables, "VS walks whose table pages (root, intermediate, level 0) are mapped by 64 KiB NAPOT G leaves, Sv39/Sv48 over Sv39x4/Sv48x4, data pages of every size, implicit-read permissions with and without gmxr, A=0 and U=0 faults") {
  start(h);
  h.axi.latency_min = 10;
  h.axi.latency_max = 60;
  World world(h);
  Checker checker(h);
  ReservedRun run{h};
  if (&h.tables.memory() != &h.memory) h.fail("the table builder writes another memory than the harness reads");
  std::deque<Mapped> spaces;
  std::deque<TableGuest> guests;
  std::vector<TableWindow> windows;
  const int modes[][2] = {{kModeSv39, kModeSv39}, {kModeSv48, kModeSv48},
                          {kModeSv39, kModeSv48}, {kModeSv48, kModeSv39}};
  const uint64_t good_flags[] = {kGood | kPteR | kPteW | kPteU, kGood | kPteR | kPteU,
                                 kPteV | kPteA | kPteR | kPteU, kGuestLeaf};
  const uint64_t flags_no_a = kPteV | kPteD | kPteR | kPteW | kPteU;
  const uint64_t flags_no_u = kGood | kPteR | kPteW;
  const uint64_t flags_x = kGood | kPteX | kPteU;
  uint32_t domain = 0;
  for (int pair = 0; pair < 4; pair++) {
    int levels = stage_levels(modes[pair][0]);
    char name[64];
    std::snprintf(name, sizeof(name), "%s over %s", modes[pair][0] == kModeSv39 ? "Sv39" : "Sv48",
                  modes[pair][1] == kModeSv39 ? "Sv39x4" : "Sv48x4");
    // every group remapped, alternate groups, then one bad group at a chosen level
    const char* roles[] = {"all groups", "alternate groups", "A=0 group", "U=0 group", "X-only group"};
    for (int r = 0; r < 5; r++) {
      spaces.emplace_back();
      Mapped& m = spaces.back();
      m.context = world.guest(domain++ % Point::ndomains, modes[pair][0], modes[pair][1]);
      m.name = std::string(name) + ", " + roles[r];
      guests.emplace_back();
      TableGuest& g = guests.back();
      g.m = &m;
      g.pair = pair;
      g.role = m.name;
      g.split_gmxr = r == 4;
      std::vector<uint64_t> late = build_table_guest(h, world, g, r < 2, windows);
      GuestBuilder& builder = world.guest_builder(m.context);
      uint64_t last = last_table_gppn(builder);
      if (r == 0) {
        for (uint64_t group = kFirstTableGppn; group <= last; group += kRangePages) {
          remap_group(h, world, g, group, good_flags[h.random() % 4]);
        }
      } else if (r == 1) {
        for (uint64_t group = kFirstTableGppn; group <= last; group += kRangePages) {
          if (((group >> 4) + pair) % 2 == 0) remap_group(h, world, g, group, kGood | kPteR | kPteW | kPteU);
        }
      } else {
        int level = (pair + r - 2) % levels;
        uint64_t table = level == levels - 1 ? m.context.s1.root
                                             : builder.pte_gpa(m.context.s1, late[level], level, false) >> 12;
        const uint64_t bad[] = {flags_no_a, flags_no_u, flags_x};
        remap_group(h, world, g, table, bad[r - 2]);
        h.note("%s: level %d table %s in the remapped group", g.role.c_str(), level, hex(table).c_str());
      }
    }
  }

  // requests; the expected result of each follows from the walk's table pages
  std::vector<TableRequest> good;
  std::map<std::pair<int, int>, int> fault_levels;  // (pair, level) -> expected faults
  for (const TableWindow& w : windows) {
    TableGuest& g = *w.guest;
    Mapped& m = *g.m;
    GuestBuilder& builder = world.guest_builder(m.context);
    int levels = stage_levels(m.context.s1mode);
    int count = g.split_gmxr ? 8 : 5;
    for (int n = 0; n < count; n++) {
      uint64_t offset = n == 0 ? 0 : n == 1 ? w.bytes - 8 : (h.random() % w.bytes) & ~7ull;
      RequestBits bits = bits_for(h, m.context, true);
      if (g.split_gmxr) bits.gmxr = n & 1;
      Request request = make_request(m.context, w.va + offset, bits);
      unsigned through = 0;
      uint64_t fault_gpa = 0;
      int fault_level = -1;
      for (int level = levels - 1; level >= 0; level--) {
        uint64_t slot = builder.pte_gpa(m.context.s1, request.va, level, false);
        if (!slot) break;
        auto it = g.groups.find((slot >> 12) & ~(kRangePages - 1));
        if (it == g.groups.end()) continue;
        if (!implicit_read_ok(it->second.flags, bits.gmxr)) {
          fault_gpa = slot;
          fault_level = level;
          break;
        }
        it->second.used = true;
        through |= 1u << level;
      }
      int id = h.submit((int)(h.random() % Point::ncores), request);
      std::string what = g.role + ", " + w.name;
      if (fault_level >= 0) {
        char text[64];
        std::snprintf(text, sizeof(text), ", implicit fault at VS level %d", fault_level);
        run.expect(id, fault_of(bits.access, kGuestPageFault, fault_gpa, true), what + text);
        fault_levels[{g.pair, fault_level}]++;
      } else {
        checker.add(id, m, true, w.napot, what);
        good.push_back(TableRequest{id, &g, through});
      }
    }
  }
  h.drain(2000000);
  size_t requests = good.size() + run.cases.size();
  checker.check();
  run.check();

  // translations that walked through a NAPOT G leaf over a table page
  std::map<std::pair<int, int>, int> walked;
  std::set<const TableGuest*> translated;
  int total = 0;
  for (const TableRequest& r : good) {
    const Completion& c = h.completion(r.id);
    uint64_t pa = 0;
    if (!c.done || c.seen.fault || !c.matched || !expected_pa(*r.guest->m, c.request.va, pa) ||
        pa != c.seen.pa || !r.levels) {
      continue;
    }
    total++;
    translated.insert(r.guest);
    for (int level = 0; level < 4; level++) {
      if (r.levels >> level & 1) walked[{r.guest->pair, level}]++;
    }
  }
  for (int pair = 0; pair < 4; pair++) {
    int levels = stage_levels(modes[pair][0]);
    for (int level = 0; level < levels; level++) {
      if (walked[{pair, level}] == 0) {
        h.fail("%s over %s: no translation through a NAPOT G leaf over a VS level %d table",
               modes[pair][0] == kModeSv39 ? "Sv39" : "Sv48",
               modes[pair][1] == kModeSv39 ? "Sv39x4" : "Sv48x4", level);
      }
    }
  }

  // the walker read the copies and never the pages they replaced
  for (const TableGuest& g : guests) {
    for (const auto& [group, remap] : g.groups) {
      uint64_t first = remap.host << 12;
      uint64_t reads = 0;
      for (auto it = h.axi.reads_at.lower_bound(first);
           it != h.axi.reads_at.end() && it->first < first + kNapotBytes; ++it) {
        reads += it->second;
      }
      if (remap.used && reads == 0) {
        h.fail("%s: no read of the host range %s of guest table group %s", g.role.c_str(),
               hex(first).c_str(), hex(group).c_str());
      }
    }
    for (uint64_t old : g.old_hosts) {
      auto it = h.axi.reads_at.lower_bound(old << 12);
      if (it != h.axi.reads_at.end() && it->first < (old + 1) << 12) {
        h.fail("%s: read of %s, a table page that is no longer mapped", g.role.c_str(),
               hex(it->first).c_str());
      }
    }
  }
  std::string faults;
  for (const auto& [key, n] : fault_levels) {
    char text[48];
    std::snprintf(text, sizeof(text), " pair %d level %d: %d;", key.first, key.second, n);
    faults += text;
  }
  h.note("%d translations through NAPOT G leaves over table pages, %zu guests, %zu requests; implicit faults expected:%s",
         total, translated.size(), requests, faults.c_str());
  if (total == 0) h.fail("no request walked through a NAPOT G leaf over a table page");
}
