#include <algorithm>
#include <cstdio>
#include <deque>
#include <map>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "apb.h"
#include "fence_support.h"
#include "harness.h"
#include "test_support.h"

using namespace gcr;

namespace {

// satp, vsatp and hgatp MODE of Sv57 and Sv57x4
constexpr int kSv57 = 10;
constexpr uint64_t kHostLeaf = kGood | kRwx;
constexpr int kRespExokay = 1;

int levels_of(int mode) { return mode == kModeSv39 ? 3 : (mode == kModeSv48 ? 4 : 5); }
int va_bits(int mode) { return 12 + 9 * levels_of(mode); }
int gpa_bits(int mode) { return va_bits(mode) + 2; }
uint64_t span(int level) { return 1ull << (12 + 9 * level); }
uint64_t low_bits(int bits) { return bits >= 64 ? ~0ull : (1ull << bits) - 1; }

const char* mode_name(int mode, bool g_stage) {
  if (mode == kModeBare) return "bare";
  if (mode == kModeSv39) return g_stage ? "sv39x4" : "sv39";
  if (mode == kModeSv48) return g_stage ? "sv48x4" : "sv48";
  return g_stage ? "sv57x4" : "sv57";
}

const char* access_name(int access) {
  static const char* names[] = {"fetch", "load", "store", "hlvx"};
  return names[access & 3];
}

// exception codes by fault class, from the causes table
uint32_t cause_of(int access, int status) {
  int column = access == kFetch ? 0 : (access == kStore ? 2 : 1);
  static const uint32_t codes[3][3] = {{1, 5, 7}, {12, 13, 15}, {20, 21, 23}};
  int row = status == kAccessFault ? 0 : (status == kPageFault ? 1 : 2);
  return codes[row][column];
}

// address of a leaf at `level` whose page number is `ppn` (napot: a 64 KiB range)
uint64_t leaf_pa(uint64_t ppn, int level, uint64_t address, bool napot = false) {
  uint64_t low = napot ? kNapotPpnMask : low_bits(9 * level);
  return (((ppn & ~low) | ((address >> 12) & low)) << 12) | (address & 0xfff);
}

// free, naturally aligned ranges of a tree, drawn over the whole reach of its mode so
// that the upper table indices vary; the lowest 4 GiB of a G tree holds guest tables
class Addresses {
 public:
  Addresses(Harness& harness, World& world) : h(harness), world_(world) {}

  uint64_t take(Context& context, uint64_t bytes, bool upper_half = false) {
    bool g_tree = context.s1mode == kModeBare;
    int mode = g_tree ? context.gmode : context.s1mode;
    int bits = g_tree ? gpa_bits(mode) : va_bits(mode) - 1;
    uint64_t root = g_tree ? context.g.root : context.s1.root;
    auto& used = used_[{root, g_tree}];
    for (int tries = 0; tries < 100000; tries++) {
      uint64_t first = (h.random() & low_bits(bits)) & ~(bytes - 1);
      if (g_tree && first < (1ull << 32)) continue;
      uint64_t last = first + bytes - 1;
      bool clash = false;
      for (const auto& range : used) clash = clash || (first <= range.second && range.first <= last);
      if (clash) continue;
      used.push_back({first, last});
      for (int level = 0; level < 5; level++) {
        if (span(level) == bytes) world_.reserve(context, first, level);
      }
      if (upper_half && !g_tree) first |= ~low_bits(bits);
      return first;
    }
    h.fail("no free range of %llu bytes", (unsigned long long)bytes);
    return 0;
  }

  uint64_t page(Context& context, int level, bool upper_half = false) {
    return take(context, span(level), upper_half);
  }

 private:
  Harness& h;
  World& world_;
  std::map<std::pair<uint64_t, bool>, std::vector<std::pair<uint64_t, uint64_t>>> used_;
};

// expected responses worked out by hand from the specification, next to the
// model's check that the harness makes on every response
class Checker {
 public:
  explicit Checker(Harness& harness) : h(harness) {}

  int translate(int core, const Request& request, uint64_t pa, const std::string& what) {
    int id = h.submit(core, request);
    translated(id, pa, what);
    return id;
  }

  int faulting(int core, const Request& request, int status, uint64_t gpa, bool implicit,
               const std::string& what) {
    int id = h.submit(core, request);
    faulted(id, status, gpa, implicit, what);
    return id;
  }

  void translated(int id, uint64_t pa, const std::string& what) {
    Hand hand;
    hand.id = id;
    hand.pa = pa;
    hand.what = what;
    hands_.push_back(hand);
    ids_.push_back(id);
  }

  void faulted(int id, int status, uint64_t gpa, bool implicit, const std::string& what) {
    Hand hand;
    hand.id = id;
    hand.fault = true;
    hand.status = status;
    hand.gpa = status == kGuestPageFault ? gpa : 0;
    hand.implicit = implicit;
    hand.what = what;
    hands_.push_back(hand);
    ids_.push_back(id);
  }

  // every response arrived, matched the model and, where given, the hand values
  int finish(const char* test) {
    int checked = 0;
    for (int id : ids_) {
      const Completion& c = h.completion(id);
      if (!c.done) {
        h.fail("%s: no response to %s (core %d)", test, c.request.describe().c_str(), c.core);
        continue;
      }
      if (c.matched) checked++;
    }
    for (const Hand& hand : hands_) {
      const Completion& c = h.completion(hand.id);
      if (!c.done) continue;
      const Outcome& seen = c.seen;
      uint32_t cause = hand.fault ? cause_of(c.request.access, hand.status) : 0;
      bool same = seen.fault == hand.fault && seen.cause == cause &&
                  seen.pa == (hand.fault ? 0 : hand.pa) && seen.gpa == hand.gpa &&
                  seen.implicit == hand.implicit;
      char expected[160];
      if (hand.fault) {
        std::snprintf(expected, sizeof(expected), "fault cause=%u gpa=%016llx implicit=%d", cause,
                      (unsigned long long)hand.gpa, (int)hand.implicit);
      } else {
        std::snprintf(expected, sizeof(expected), "pa=%014llx", (unsigned long long)hand.pa);
      }
      if (!same) {
        h.fail("%s: %s: %s\n    expected %s\n    seen     %s", test, hand.what.c_str(),
               c.request.describe().c_str(), expected, seen.describe().c_str());
      }
      // the hand value is one of the model's outcomes, or one of the two is wrong
      bool modelled = false;
      for (const Outcome& outcome : c.expected) {
        modelled = modelled || (outcome.fault == hand.fault && outcome.cause == cause &&
                                outcome.pa == (hand.fault ? 0 : hand.pa) && outcome.gpa == hand.gpa &&
                                outcome.implicit == hand.implicit);
      }
      if (!modelled) {
        h.fail("%s: %s: the model and the hand value disagree: %s\n    hand  %s\n    model %s", test,
               hand.what.c_str(), c.request.describe().c_str(), expected,
               c.expected.empty() ? "none" : c.expected.front().describe().c_str());
      }
    }
    h.note("%s: %d responses checked against the model, %zu of them also by hand", test, checked,
           hands_.size());
    if (checked == 0) h.fail("%s: no response was checked", test);
    return checked;
  }

  std::vector<int>& ids() { return ids_; }

 private:
  struct Hand {
    int id = 0;
    bool fault = false;
    int status = kOk;
    uint64_t pa = 0;
    uint64_t gpa = 0;
    bool implicit = false;
    std::string what;
  };
  Harness& h;
  std::vector<Hand> hands_;
  std::vector<int> ids_;
};

int any_core(Harness& h) { return (int)(h.random() % Point::ncores); }

Request with_enables(Request request, bool adue, bool gadue) {
  request.adue = adue;
  request.gadue = gadue;
  return request;
}

// a sign-extended VA that is canonical for Sv57 but not for Sv48
bool beyond_sv48(uint64_t va) {
  uint64_t top = va >> 47;
  return top != 0 && top != (~0ull >> 47);
}

// Sv57 walks run with memory of 10 to 60 cycles to keep runs short
void quick_memory(Harness& h) {
  h.axi.latency_min = 10;
  h.axi.latency_max = 60;
}

}  // namespace

GCR_TEST(sv57_single, "Sv57 single stage: loads, stores and fetches on 4K to 256T pages in both halves, misaligned level-4 leaves, non-canonical VAs, reserved encodings at levels 4 and 3, A/D clear faults") {
  start(h);
  quick_memory(h);
  World world(h);
  Addresses addresses(h, world);
  Checker check(h);
  int per_page = (int)plusarg_number("requests", 6);
  int wide = 0;
  std::vector<std::pair<Context, std::pair<uint64_t, uint64_t>>> largest;

  for (uint32_t domain = 0; domain < 2; domain++) {
    Context context = world.single(domain % Point::ndomains, kSv57);
    // every leaf size, lower half, U pages and upper half
    for (int level = 0; level < 5; level++) {
      for (int n = 0; n < 3; n++) {
        uint64_t va = addresses.page(context, level, n == 2);
        uint64_t ppn = world.fresh_ppn(level);
        uint64_t flags = kGood | kRwx | (n == 1 ? kPteU : 0);
        world.map(context, va, level, ppn, flags);
        int priv = n == 1 ? kPrivU : kPrivS;
        wide += beyond_sv48(va);
        if (level == 4 && n == 0) largest.push_back({context, {va, ppn}});
        for (int k = 0; k < per_page; k++) {
          uint64_t address = va + (h.random() & (span(level) - 1));
          check.translate(any_core(h), make_request(context, address, k % 3, priv),
                          leaf_pa(ppn, level, address), "leaf at level " + std::to_string(level));
        }
        uint64_t last = va + span(level) - 1;
        check.translate(any_core(h), make_request(context, last, kLoad, priv), leaf_pa(ppn, level, last),
                        "last byte of a level " + std::to_string(level) + " page");
      }
    }
    // 64 KiB ranges
    for (int n = 0; n < 2; n++) {
      uint64_t va = addresses.take(context, kNapotBytes, n == 1);
      uint64_t ppn = world.fresh_napot_ppn();
      world.map_napot(context, va, ppn, kGood | kRwx);
      for (int k = 0; k < per_page; k++) {
        uint64_t address = va + (h.random() & (kNapotBytes - 1));
        check.translate(any_core(h), make_request(context, address, k % 3), leaf_pa(ppn, 0, address, true),
                        "64 KiB range");
      }
    }
  }
  h.drain(400000);
  if (wide == 0) h.fail("stimulus: no translated VA had bits 56:47 beyond the Sv48 range");

  // one core alone, one request at a time, so the second load of a 256 TiB page hits its L1 entry.
  // the reset quotas let the first domain take every entry of core 0's data TLB, and a domain that
  // holds none is not cached, so both domains get half of each L1 first
  Registers r(h);
  for (uint32_t domain = 0; domain < 2; domain++) {
    r.set_l1_quota(domain % Point::ndomains, (uint32_t)std::max(1, Point::l1_entries / 2));
  }
  h.run(32);
  for (const auto& page : largest) {
    for (int k = 0; k < 2; k++) {
      uint64_t address = page.second.first + ((h.random() & (span(4) - 1)) & ~7ull);
      int id = check.translate(0, make_request(page.first, address, kLoad), leaf_pa(page.second.second, 4, address),
                               "load of a level-4 page from one core, " + std::string(k ? "again" : "first"));
      h.drain(400000);
      if (k == 1 && h.completion(id).done && h.completion(id).latency() >= 5) {
        h.fail("the second load of the 256 TiB page at %llx took %llu cycles, expected an L1 hit",
               (unsigned long long)page.second.first, (unsigned long long)h.completion(id).latency());
      }
    }
  }

  Context context = world.single(2 % Point::ndomains, kSv57);
  std::vector<std::pair<uint64_t, std::string>> rewritten;

  // a level-4 leaf whose ppn[35:0] is not zero is misaligned
  for (int bit : {0, 8, 9, 17, 18, 26, 27, 35}) {
    uint64_t va = addresses.page(context, 4);
    uint64_t ppn = (3ull << 36) | (1ull << bit);
    std::string what = "level-4 leaf with ppn bit " + std::to_string(bit) + " set";
    rewritten.push_back({world.write_pte(context, va, 4, make_pte(ppn, kGood | kRwx)), what});
    for (int access = 0; access < 3; access++) {
      uint64_t address = va + (h.random() & (span(4) - 1) & ~7ull);
      check.faulting(any_core(h), make_request(context, address, access), kPageFault, 0, false, what);
    }
  }
  // an aligned level-4 leaf next to them translates
  {
    uint64_t va = addresses.page(context, 4);
    uint64_t ppn = world.fresh_ppn(4);
    world.map(context, va, 4, ppn, kGood | kRwx);
    uint64_t address = va + (h.random() & (span(4) - 1));
    check.translate(any_core(h), make_request(context, address, kLoad), leaf_pa(ppn, 4, address),
                    "aligned level-4 leaf");
  }

  // reserved encodings at levels 4 and 3, each under its own root entry
  const uint64_t leaf = kGood | kRwx;
  const std::vector<std::pair<uint64_t, const char*>> leaves = {
      {leaf | (1ull << 54), "reserved bit 54"}, {leaf | (1ull << 57), "reserved bit 57"},
      {leaf | (1ull << 60), "reserved bit 60"}, {leaf | (1ull << 61), "PBMT 1"},
      {leaf | (3ull << 61), "PBMT 3"},          {leaf | kPteN, "N above level 0"},
      {kGood | kPteW, "W without R"},           {kPteV | kPteA | kPteD | kPteW | kPteX, "W and X without R"},
      {leaf & ~kPteV, "V clear"}};
  const std::vector<std::pair<uint64_t, const char*>> pointers = {
      {kPteV | kPteA, "pointer with A"},      {kPteV | kPteD, "pointer with D"},
      {kPteV | kPteU, "pointer with U"},      {kPteV | (1ull << 56), "pointer with reserved bit 56"},
      {kPteV | (2ull << 61), "pointer with PBMT"}, {kPteV | kPteN, "pointer with N"}};
  for (int level : {4, 3}) {
    for (const auto& variant : leaves) {
      uint64_t va = addresses.page(context, 4);
      std::string what = std::string(variant.second) + " at level " + std::to_string(level);
      uint64_t ppn = world.fresh_ppn(level);
      rewritten.push_back({world.write_pte(context, va, level, make_pte(ppn, variant.first)), what});
      for (int access = 0; access < 3; access++) {
        uint64_t address = va + (h.random() & (span(level) - 1) & ~7ull);
        check.faulting(any_core(h), make_request(context, address, access), kPageFault, 0, false, what);
      }
    }
    for (const auto& variant : pointers) {
      uint64_t va = addresses.page(context, 4);
      std::string what = std::string(variant.second) + " at level " + std::to_string(level);
      uint64_t table = h.tables.alloc_table_pages(1, 1);
      rewritten.push_back({world.write_pte(context, va, level, make_pte(table, variant.first)), what});
      // a good leaf below, so that only the pointer is wrong
      uint64_t below = (table << 12) + TableBuilder::index(context.s1, va, level - 1) * 8;
      h.memory.write(below, make_pte(world.fresh_ppn(level - 1), leaf));
      for (int access = 0; access < 3; access++) {
        check.faulting(any_core(h), make_request(context, va + 8 * access, access), kPageFault, 0, false,
                       what);
      }
    }
  }

  // A or D clear with both enables zero
  for (int level : {0, 3, 4}) {
    uint64_t va = addresses.page(context, level);
    uint64_t ppn = world.fresh_ppn(level);
    world.map(context, va, level, ppn, (kGood | kRwx) & ~kPteA);
    std::string what = "A clear at level " + std::to_string(level);
    for (int access = 0; access < 3; access++) {
      check.faulting(any_core(h), make_request(context, va + 16 * access, access), kPageFault, 0, false, what);
    }
    va = addresses.page(context, level);
    ppn = world.fresh_ppn(level);
    world.map(context, va, level, ppn, (kGood | kRwx) & ~kPteD);
    what = "D clear at level " + std::to_string(level);
    check.faulting(any_core(h), make_request(context, va + 0x40, kStore), kPageFault, 0, false, what);
    check.translate(any_core(h), make_request(context, va + 0x48, kLoad), leaf_pa(ppn, level, va + 0x48),
                    what + ", load");
    check.translate(any_core(h), make_request(context, va + 0x50, kFetch), leaf_pa(ppn, level, va + 0x50),
                    what + ", fetch");
  }
  h.drain(400000);
  for (const auto& [address, what] : rewritten) {
    if (h.axi.reads_of(address) == 0) h.fail("the PTE of case %s at %llx was never read", what.c_str(),
                                             (unsigned long long)address);
  }

  // non-canonical: bits 63:57 not all equal to bit 56, answered in one cycle without a read
  uint64_t va = addresses.page(context, 0);
  world.map(context, va, 0, world.fresh_ppn(0), kGood | kRwx);
  uint64_t reads = h.axi.total_reads;
  uint64_t upper = va | ~low_bits(56);
  std::vector<uint64_t> bad = {va | (1ull << 57),
                               va | (1ull << 63),
                               va | (1ull << 56),
                               upper & ~(1ull << 57),
                               upper & ~(1ull << 63),
                               va ^ (1ull << (57 + h.random() % 7))};
  for (uint64_t address : bad) {
    for (int access = 0; access < 3; access++) {
      int id = issue(h, any_core(h), make_request(context, address, access));
      expect_latency(h, id, 1, 1, "non-canonical Sv57 VA");
      check.faulted(id, kPageFault, 0, false, "non-canonical Sv57 VA " + hex(address));
    }
  }
  if (h.axi.total_reads != reads) h.fail("a non-canonical Sv57 VA started a walk");
  check.finish("sv57_single");
}

namespace {

// a VS leaf at vs_level over a G leaf at g_level: the VA of the G leaf's first byte,
// its GPA and host page, the bytes reachable from that VA, and an unmapped guest page
// inside the same VS leaf (0 if none)
struct TwoStagePage {
  uint64_t va = 0;
  uint64_t gpa = 0;
  uint64_t host = 0;
  uint64_t reach = 0;
  uint64_t outside = 0;
  uint64_t outside_va = 0;
  bool beyond = false;  // the GPA is past the G range and left unmapped
};

// the G leaf takes a free guest page of its own size, and the VS leaf the G leaf's
// address rounded down to the VS size
TwoStagePage two_stage_page(World& world, Addresses& addresses, Context& context, int vs_level, int g_level) {
  TwoStagePage page;
  uint64_t va = addresses.page(context, vs_level);
  page.gpa = world.fresh_gppn(context, g_level) << 12;
  uint64_t vs_base = page.gpa & ~(span(vs_level) - 1);
  page.host = world.fresh_ppn(g_level);
  world.map(context, va, vs_level, vs_base >> 12, kGood | kRwx | kPteU);
  page.beyond = page.gpa + span(g_level) > (1ull << gpa_bits(context.gmode));
  if (page.beyond) return page;
  world.map_g(context, page.gpa, g_level, page.host, kGuestLeaf);
  page.va = va + (page.gpa - vs_base);
  page.reach = span(std::min(vs_level, g_level));
  if (vs_level > g_level) {
    // the next guest page of this size is never mapped: later ones come after it
    uint64_t next = world.fresh_gppn(context, g_level) << 12;
    if (next < vs_base + span(vs_level)) {
      page.outside = next;
      page.outside_va = va + (next - vs_base);
    }
  }
  return page;
}

}  // namespace

GCR_TEST(sv57_two_stage, "two stages in all nine pairs of Sv39, Sv48 and Sv57 over Sv39x4, Sv48x4 and Sv57x4, Sv57 over Bare and Sv57x4 kind G: every pair of leaf sizes, misaligned level-4 leaves at each stage, GPAs out of range, effective size the smaller") {
  start(h);
  quick_memory(h);
  h.watchdog = 200000;
  World world(h);
  Addresses addresses(h, world);
  Checker check(h);
  int per_page = (int)plusarg_number("requests", 3);
  const int modes[] = {kModeSv39, kModeSv48, kSv57};
  // core of the translation, and a load of the unmapped guest page beside it
  std::vector<std::pair<int, Request>> beside;
  std::vector<uint64_t> beside_gpa;
  int domain = 0;

  for (int vs_mode : modes) {
    for (int g_mode : modes) {
      Context context = world.guest((uint32_t)(domain++ % Point::ndomains), vs_mode, g_mode);
      std::string pair = std::string(mode_name(vs_mode, false)) + " over " + mode_name(g_mode, true);
      for (int vs_level = 0; vs_level < levels_of(vs_mode); vs_level++) {
        for (int g_level = 0; g_level < levels_of(g_mode); g_level++) {
          TwoStagePage page = two_stage_page(world, addresses, context, vs_level, g_level);
          std::string what = pair + ", vs level " + std::to_string(vs_level) + " over g level " +
                             std::to_string(g_level);
          if (page.beyond) {
            check.faulting(any_core(h), make_request(context, page.va, kLoad, kPrivU), kGuestPageFault, page.gpa,
                           false, what + ", GPA beyond the G range");
            continue;
          }
          int core = any_core(h);
          for (int n = 0; n < per_page; n++) {
            uint64_t offset = h.random() & (page.reach - 1);
            // the first is a load, so the check beside it below meets the same L1
            int access = (n + 1) % 4;
            check.translate(n == 0 ? core : any_core(h), make_request(context, page.va + offset, access, kPrivU),
                            leaf_pa(page.host, g_level, page.gpa + offset), what);
          }
          if (page.outside) {
            beside.push_back({core, make_request(context, page.outside_va + 0x10, kLoad, kPrivU)});
            beside_gpa.push_back(page.outside + 0x10);
          }
        }
      }
      // a misaligned level-4 VS leaf
      if (vs_mode == kSv57) {
        uint64_t va = addresses.page(context, 4);
        world.map(context, va, 4, (1ull << 20) | (1ull << (h.random() % 20)), kGood | kRwx | kPteU);
        for (int access = 0; access < 3; access++) {
          check.faulting(any_core(h), make_request(context, va + 32 * access, access, kPrivU), kPageFault, 0,
                         false, pair + ", misaligned level-4 VS leaf");
        }
      }
      // a misaligned level-4 G leaf: a guest-page fault on the final GPA
      if (g_mode == kSv57) {
        uint64_t va = addresses.page(context, 0);
        uint64_t gppn = world.fresh_gppn(context, 4);
        world.map(context, va, 0, gppn, kGood | kRwx | kPteU);
        h.tables.map(context.g, gppn << 12, 4, (2ull << 36) | (1ull << (h.random() % 36)), kGuestLeaf);
        for (int access = 0; access < 3; access++) {
          check.faulting(any_core(h), make_request(context, va + 32 * access, access, kPrivU), kGuestPageFault,
                         (gppn << 12) + 32 * access, false, pair + ", misaligned level-4 G leaf");
        }
      }
      // a VS leaf to a GPA just past the G range, or, under Sv57x4, one with bits 55:50 set
      {
        uint64_t va = addresses.page(context, 0);
        if (g_mode == kSv57) {
          uint64_t gpa = (0x2aull << 50) | (world.fresh_gppn(context, 0) << 12);
          uint64_t host = world.fresh_ppn(0);
          world.map(context, va, 0, gpa >> 12, kGood | kRwx | kPteU);
          world.map_g(context, gpa, 0, host, kGuestLeaf);
          check.translate(any_core(h), make_request(context, va + 0x88, kLoad, kPrivU), leaf_pa(host, 0, gpa + 0x88),
                          pair + ", GPA with bits 55:50 set");
        } else {
          uint64_t gpa = (1ull << gpa_bits(g_mode)) | ((h.random() & 0xffff) << 12);
          world.map(context, va, 0, gpa >> 12, kGood | kRwx | kPteU);
          for (int access = 0; access < 3; access++) {
            check.faulting(any_core(h), make_request(context, va + 8 * access, access, kPrivU), kGuestPageFault,
                           gpa + 8 * access, false, pair + ", GPA past the G range");
          }
        }
      }
    }
  }

  // Sv57 over Bare: the guest physical address is the host physical address
  {
    Context context = world.guest((uint32_t)(domain++ % Point::ndomains), kSv57, kModeBare);
    for (int level = 0; level < 5; level++) {
      uint64_t va = addresses.page(context, level, level == 2);
      uint64_t ppn = world.fresh_ppn(level);
      world.map(context, va, level, ppn, kGood | kRwx | kPteU);
      for (int n = 0; n < per_page; n++) {
        uint64_t address = va + (h.random() & (span(level) - 1));
        check.translate(any_core(h), make_request(context, address, n % 4, kPrivU), leaf_pa(ppn, level, address),
                        "sv57 over bare, level " + std::to_string(level));
      }
    }
  }

  // Sv57x4 kind G: every leaf size, a misaligned level-4 leaf, and GPAs past bit 58
  {
    Context g_only = world.guest((uint32_t)(domain++ % Point::ndomains), kModeBare, kSv57);
    for (int level = 0; level < 5; level++) {
      for (int n = 0; n < 2; n++) {
        uint64_t gpa = addresses.page(g_only, level);
        uint64_t ppn = world.fresh_ppn(level);
        world.map(g_only, gpa, level, ppn, kGuestLeaf);
        for (int k = 0; k < per_page + 1; k++) {
          uint64_t address = gpa + (h.random() & (span(level) - 1));
          check.translate(any_core(h), make_request(g_only, address, k % 4), leaf_pa(ppn, level, address),
                          "sv57x4 kind G, level " + std::to_string(level));
        }
      }
    }
    uint64_t gpa = addresses.page(g_only, 4);
    h.tables.map(g_only.g, gpa, 4, (1ull << 36) | (1ull << 35), kGuestLeaf);
    for (int access = 0; access < 3; access++) {
      check.faulting(any_core(h), make_request(g_only, gpa + 24 * access, access), kGuestPageFault,
                     gpa + 24 * access, false, "sv57x4 kind G, misaligned level-4 leaf");
    }
    h.drain(400000);
    uint64_t reads = h.axi.total_reads;
    const uint64_t wide[] = {1ull << 59, 1ull << 63, ~0ull & ~0xfffull, (0x15ull << 59) | (gpa & low_bits(59))};
    for (uint64_t address : wide) {
      for (int access = 0; access < 3; access++) {
        int id = issue(h, any_core(h), make_request(g_only, address + 8 * access, access));
        expect_latency(h, id, 1, 1, "sv57x4 kind G GPA past bit 58");
        check.faulted(id, kGuestPageFault, address + 8 * access, false, "sv57x4 kind G GPA " + hex(address));
      }
    }
    if (h.axi.total_reads != reads) h.fail("a kind-G GPA past bit 58 started a walk");
  }
  h.drain(1000000);

  // the smaller size decides: a guest page beside a translated one, inside the same VS
  // leaf but with no G leaf, faults on the core that holds the translation
  int smaller = 0;
  for (size_t n = 0; n < beside.size(); n++) {
    int id = issue(h, beside[n].first, beside[n].second);
    check.faulted(id, kGuestPageFault, beside_gpa[n], false, "unmapped guest page beside a smaller G leaf");
    smaller++;
  }
  h.note("%d checks of the smaller leaf size", smaller);
  if (smaller == 0) h.fail("stimulus: no VS leaf larger than its G leaf had an unmapped guest page");
  h.drain();
  check.finish("sv57_two_stage");
}

namespace {

// one request with the words its walk can touch, taken before it is sent
struct Probe {
  std::string name;
  Request request;
  Outcome plan;
  std::map<uint64_t, uint64_t> before;
  int id = -1;
};

std::string describe_writes(const std::vector<PteWrite>& writes) {
  std::string text;
  for (const PteWrite& write : writes) text += " [" + write.describe() + "]";
  return text.empty() ? " none" : text;
}

Probe make_probe(Harness& h, const std::string& name, const Request& request) {
  Probe probe;
  probe.name = name;
  probe.request = request;
  probe.plan = translate(request, h.memory, h.model);
  for (uint64_t address : probe.plan.reads) probe.before[address & ~7ull] = h.memory.read(address);
  for (const PteWrite& write : probe.plan.writes) probe.before[write.address] = h.memory.read(write.address);
  return probe;
}

// each probe's planned writes once, in its planned order, answered EXOKAY, and no other
// write; memory then holds the last planned value of every word
void check_probes(Harness& h, size_t first_write, uint64_t first_lock, const std::vector<Probe>& probes,
                  const char* what) {
  const std::vector<AxiWrite>& writes = h.axi.writes;
  std::vector<bool> used(writes.size(), false);
  size_t planned = 0;
  for (const Probe& probe : probes) {
    expect_done(h, probe.id, probe.name.c_str());
    size_t last = first_write;
    bool in_order = true;
    std::map<uint64_t, uint64_t> expected = probe.before;
    for (const PteWrite& write : probe.plan.writes) {
      planned++;
      expected[write.address] = write.new_value;
      size_t match = writes.size();
      for (size_t n = first_write; n < writes.size() && match == writes.size(); n++) {
        if (!used[n] && writes[n].address == write.address && writes[n].data == write.new_value) match = n;
      }
      if (match == writes.size()) {
        h.fail("%s, %s: planned write %s never seen", what, probe.name.c_str(), write.describe().c_str());
        continue;
      }
      used[match] = true;
      in_order = in_order && match >= last;
      last = match;
      if (writes[match].resp != kRespExokay) {
        h.fail("%s, %s: write to %s answered %d, expected EXOKAY", what, probe.name.c_str(),
               hex(write.address).c_str(), writes[match].resp);
      }
    }
    if (!in_order) {
      h.fail("%s, %s: writes out of the order of the translation algorithm:%s", what, probe.name.c_str(),
             describe_writes(probe.plan.writes).c_str());
    }
    for (const auto& word : expected) {
      if (h.memory.read(word.first) != word.second) {
        h.fail("%s, %s: PTE at %s holds %s, expected %s (model writes:%s)", what, probe.name.c_str(),
               hex(word.first).c_str(), hex(h.memory.read(word.first)).c_str(), hex(word.second).c_str(),
               describe_writes(probe.plan.writes).c_str());
      }
    }
  }
  for (size_t n = first_write; n < writes.size(); n++) {
    if (!used[n]) {
      h.fail("%s: write of %s to %s that no request needs", what, hex(writes[n].data).c_str(),
             hex(writes[n].address).c_str());
    }
  }
  uint64_t locks = h.axi.exclusive_reads - first_lock;
  if (locks != planned) {
    h.fail("%s: %llu exclusive reads for %zu planned writes", what, (unsigned long long)locks, planned);
  }
}

enum Target { kFirstLeaf, kFinalG, kTableG, kLeafPageG, kEveryLeaf };

struct Shape {
  int target = kFirstLeaf;
  int level = 0;
  uint64_t clear = 0;
  int access = kLoad;
  std::string name;
};

struct ModeCase {
  const char* name;
  int s1mode;
  int gmode;
  bool virt;
};

const ModeCase kSvaduModes[] = {
    {"sv57", kSv57, kModeBare, false},          {"g sv57x4", kModeBare, kSv57, true},
    {"sv57/bare", kSv57, kModeBare, true},      {"sv57/sv57x4", kSv57, kSv57, true},
    {"sv39/sv57x4", kModeSv39, kSv57, true},    {"sv48/sv57x4", kModeSv48, kSv57, true},
    {"sv57/sv39x4", kSv57, kModeSv39, true},    {"sv57/sv48x4", kSv57, kModeSv48, true},
};

std::vector<Shape> shapes_of(const ModeCase& mode) {
  std::vector<Shape> shapes;
  bool first_stage = mode.s1mode != kModeBare;
  bool g_stage = mode.gmode != kModeBare;
  auto add = [&](int target, int level, uint64_t clear, int access, const std::string& name) {
    Shape shape;
    shape.target = target;
    shape.level = level;
    shape.clear = clear;
    shape.access = access;
    shape.name = name + " " + access_name(access);
    shapes.push_back(shape);
  };
  for (int target : {kFirstLeaf, kFinalG}) {
    if (target == kFinalG && !(first_stage && g_stage)) continue;
    const char* where = target == kFinalG ? "final g leaf" : (first_stage ? "leaf" : "g leaf");
    for (int access : {kFetch, kLoad, kHlvx, kStore}) add(target, 0, kPteA | kPteD, access, std::string(where) + " A=0");
    add(target, 0, kPteD, kStore, std::string(where) + " D=0");
  }
  if (first_stage && g_stage) {
    for (int level = levels_of(mode.s1mode) - 1; level >= 0; level--) {
      add(kTableG, level, kPteA | kPteD, level & 1 ? kStore : kLoad,
          "g leaf of the level " + std::to_string(level) + " table page A=0");
    }
    for (int access : {kLoad, kStore}) {
      add(kLeafPageG, 0, kPteW, access, "vs leaf A=0, its page's g leaf W=0");
      add(kLeafPageG, 0, kPteD, access, "vs leaf A=0, its page's g leaf D=0");
    }
    for (int access : {kFetch, kLoad, kHlvx, kStore}) {
      add(kEveryLeaf, 0, kPteA | kPteD, access, "every leaf and table page g leaf A=0 D=0");
    }
  }
  return shapes;
}

void clear_bits(Harness& h, uint64_t address, uint64_t bits) {
  if (!address) {
    h.fail("stimulus: no PTE to clear bits in");
    return;
  }
  h.memory.write(address, h.memory.read(address) & ~bits, h.now);
}

uint64_t build_case(Harness& h, World& world, Addresses& addresses, Context& context, const Shape& shape) {
  uint64_t va = addresses.page(context, 0, h.random() & 1);
  uint64_t gpa = 0;
  bool stages = context.s1mode != kModeBare && context.guest >= 0;
  if (context.s1mode == kModeBare) {
    world.map(context, va, 0, world.fresh_ppn(0), kGuestLeaf);
  } else if (stages) {
    uint64_t gppn = world.fresh_gppn(context, 0);
    world.map(context, va, 0, gppn, kHostLeaf);
    world.map_g(context, gppn << 12, 0, world.fresh_ppn(0), kGuestLeaf);
    gpa = gppn << 12;
  } else {
    world.map(context, va, 0, world.fresh_ppn(0), kHostLeaf);
  }
  uint64_t first_leaf = world.pte_address(context, va, 0);
  auto table_g = [&](int level) {
    uint64_t table = world.guest_builder(context).pte_gpa(context.s1, va, level, false);
    return h.tables.pte_address(context.g, table & ~0xfffull, 0, false);
  };
  switch (shape.target) {
    case kFirstLeaf: clear_bits(h, first_leaf, shape.clear); break;
    case kFinalG: clear_bits(h, h.tables.pte_address(context.g, gpa, 0, false), shape.clear); break;
    case kTableG:
    case kLeafPageG:
      clear_bits(h, table_g(shape.level), shape.clear);
      if (shape.target == kLeafPageG) clear_bits(h, first_leaf, kPteA | kPteD);
      break;
    case kEveryLeaf:
      for (int level = 0; level < levels_of(context.s1mode); level++) clear_bits(h, table_g(level), shape.clear);
      clear_bits(h, first_leaf, shape.clear);
      clear_bits(h, h.tables.pte_address(context.g, gpa, 0, false), shape.clear);
      break;
  }
  return va;
}

}  // namespace

GCR_TEST(sv57_svadu, "hardware A/D update under Sv57 and Sv57x4 in every enable combination, Sv57 over Sv57x4 with every A/D bit clear (eight exclusive pairs): responses, ordered port writes and memory against the model") {
  start(h);
  fixed_memory(h, 12, false);
  World world(h);
  Addresses addresses(h, world);
  int cases = 0, eight = 0;
  const std::pair<bool, bool> enables[] = {{false, false}, {true, false}, {false, true}, {true, true}};
  for (const ModeCase& mode : kSvaduModes) {
    for (const auto& enable : enables) {
      char what[96];
      std::snprintf(what, sizeof(what), "%s adue %d gadue %d", mode.name, (int)enable.first, (int)enable.second);
      std::vector<Probe> batch;
      auto run_batch = [&] {
        size_t first_write = h.axi.writes.size();
        uint64_t first_lock = h.axi.exclusive_reads;
        for (size_t n = 0; n < batch.size(); n++) batch[n].id = h.submit((int)(n % Point::ncores), batch[n].request);
        h.drain(400000);
        h.run(8);
        check_probes(h, first_write, first_lock, batch, what);
        batch.clear();
      };
      for (const Shape& shape : shapes_of(mode)) {
        uint32_t domain = (uint32_t)(cases % Point::ndomains);
        Context context = mode.virt ? world.guest(domain, mode.s1mode, mode.gmode) : world.single(domain, mode.s1mode);
        uint64_t va = build_case(h, world, addresses, context, shape);
        Request request = with_enables(make_request(context, va + 8 * (h.random() % 512), shape.access),
                                       enable.first, enable.second);
        Probe probe = make_probe(h, std::string(what) + ": " + shape.name, request);
        if (!enable.first && !enable.second && !probe.plan.writes.empty()) {
          h.fail("%s: the model plans writes with both enables zero:%s", probe.name.c_str(),
                 describe_writes(probe.plan.writes).c_str());
        }
        // the G leaf of each of the five VS table pages, D of the leaf's page, the VS leaf
        // and the final G leaf
        if (shape.target == kEveryLeaf && enable.first && enable.second) {
          size_t pairs = (size_t)levels_of(mode.s1mode) + 3;
          if (probe.plan.fault || probe.plan.writes.size() != pairs) {
            h.fail("%s: the model plans %zu writes%s, expected %zu:%s", probe.name.c_str(), probe.plan.writes.size(),
                   probe.plan.fault ? " and a fault" : "", pairs, describe_writes(probe.plan.writes).c_str());
          }
          if (mode.s1mode == kSv57 && mode.gmode == kSv57) eight++;
        }
        batch.push_back(probe);
        cases++;
        if ((int)batch.size() == Point::ncores) run_batch();
      }
      if (!batch.empty()) run_batch();
      if (h.failure_count() > 40) break;
    }
    if (h.failure_count() > 40) break;
  }
  int checked = 0;
  for (const Completion& c : h.completions()) checked += c.done && c.matched;
  h.note("%d cases, %d with eight exclusive pairs, %llu A/D writes, %llu exclusive reads, %d responses checked",
         cases, eight, (unsigned long long)h.writes_landed(), (unsigned long long)h.axi.exclusive_reads, checked);
  if (checked == 0) h.fail("no response was checked");
  if (h.writes_landed() == 0) h.fail("stimulus: no A/D write in the whole sweep");
  if (eight == 0) h.fail("stimulus: no Sv57 over Sv57x4 case with every A/D bit clear");
}

namespace {

void record_walk_faults(Registers& r, const std::vector<int>& ids) {
  r.h.run(8);
  std::vector<int> order(ids);
  std::stable_sort(order.begin(), order.end(),
                   [&](int a, int b) { return r.h.completion(a).respond < r.h.completion(b).respond; });
  for (int id : order) {
    const Completion& c = r.h.completion(id);
    if (c.done && !c.expected.empty() && c.expected.front().fault) {
      r.model.record_fault(fault_record(c));
      r.model.count(c.request.domain, kCountWalkFault);
    }
  }
}

}  // namespace

GCR_TEST(gpa_wide, "guest-page faults with GPA bits 58:50 set under Sv57x4 (kind G, final VS GPA, implicit VS PTE read), bits 55:50 under Sv48x4, kind-G GPAs with high bits: the port's 64-bit GPA and FQ_GPA_LO/HI against the model and by hand") {
  start(h);
  quick_memory(h);
  Registers r(h);
  World world(h);
  Addresses addresses(h, world);
  Checker check(h);
  std::vector<int> walked;
  std::vector<uint64_t> walked_gpa;
  int core = 0;
  auto fault_case = [&](const Context& context, uint64_t va, int access, uint64_t gpa, bool implicit,
                        bool walks, const std::string& what) {
    int id = issue(h, core++ % Point::ncores, make_request(context, va, access, context.s1mode == kModeBare ? kPrivS : kPrivU));
    check.faulted(id, kGuestPageFault, gpa, implicit, what);
    if (walks) {
      walked.push_back(id);
      walked_gpa.push_back(gpa);
      expect_latency(h, id, 8, 200000, what.c_str());
    } else {
      expect_latency(h, id, 1, 1, what.c_str());
    }
  };
  const uint64_t high_55_50 = 0x3full << 50;
  // the fault queue holds the walked faults of a group in order, each with its whole GPA
  size_t compared = 0;
  auto empty_queue = [&](const std::string& what) {
    h.drain();
    if (walked.size() > 16) h.fail("stimulus: %zu walked faults overflow the queue", walked.size());
    record_walk_faults(r, walked);
    size_t position = 0;
    while (r.model.fault_count() > 0) {
      const FaultRecord& head = r.model.faults().front();
      r.expect(kRegFqStatus, what.c_str());
      r.expect(kRegFqInfo, what.c_str());
      r.expect(kRegFqVaLo, what.c_str());
      r.expect(kRegFqVaHi, what.c_str());
      uint64_t low = r.expect(kRegFqGpaLo, what.c_str());
      uint64_t high = r.expect(kRegFqGpaHi, what.c_str());
      uint64_t seen = low | high << 32;
      if (position < walked_gpa.size() && seen != walked_gpa[position]) {
        h.fail("%s: fault queue record %zu has FQ_GPA %016llx, by hand %016llx (model %016llx)", what.c_str(),
               position, (unsigned long long)seen, (unsigned long long)walked_gpa[position],
               (unsigned long long)head.gpa);
      }
      r.write(kRegFqPop, 1, what.c_str());
      position++;
    }
    r.expect(kRegFqStatus, what.c_str());
    if (position != walked.size()) h.fail("%s: %zu records for %zu walked faults", what.c_str(), position, walked.size());
    compared += position;
    walked.clear();
    walked_gpa.clear();
  };

  for (int g_mode : {kSv57, (int)kModeSv48}) {
    bool wide = g_mode == kSv57;
    std::string g_name = mode_name(g_mode, true);
    // kind G: a GPA with bits 58:50 set (Sv57x4, walked) or 55:50 set (Sv48x4, out of range)
    Context g_only = world.guest(1 % Point::ndomains, kModeBare, g_mode);
    for (int n = 0; n < 3; n++) {
      uint64_t high = wide ? (0x1ffull << 50) : high_55_50;
      uint64_t gpa = high | ((h.random() & low_bits(50)) & ~7ull);
      fault_case(g_only, gpa, n, gpa, false, wide, g_name + " kind G, unmapped GPA " + hex(gpa));
    }
    if (wide) {
      // a mapped neighbour, so that the walk reaches the leaf table
      uint64_t gpa = (0x155ull << 50) | (addresses.page(g_only, 0) & low_bits(50) & ~low_bits(13));
      uint64_t ppn = world.fresh_ppn(0);
      world.map(g_only, gpa, 0, ppn, kGuestLeaf);
      int id = issue(h, core++ % Point::ncores, make_request(g_only, gpa + 0x30, kLoad));
      check.translated(id, leaf_pa(ppn, 0, gpa + 0x30), "sv57x4 kind G, GPA with bits 58:50 set, mapped");
      fault_case(g_only, gpa + 0x1038, kStore, gpa + 0x1038, false, true, "sv57x4 kind G, next page unmapped");
    }
    empty_queue(g_name + " kind G");

    for (int vs_mode : {(int)kModeSv39, kSv57}) {
      Context guest = world.guest(2 % Point::ndomains, vs_mode, g_mode);
      std::string pair = std::string(mode_name(vs_mode, false)) + " over " + g_name;
      // final GPA with bits 55:50 set
      uint64_t va = addresses.page(guest, 0);
      uint64_t gppn = (high_55_50 >> 12) | (h.random() & 0xfff);
      world.map(guest, va, 0, gppn, kGood | kRwx | kPteU);
      for (int access = 0; access < 3; access++) {
        uint64_t offset = 0x100 + 8 * access;
        fault_case(guest, va + offset, access, (gppn << 12) + offset, false, true, pair + ", final GPA bits 55:50");
      }
      if (wide) {
        // mapped at the G stage it translates
        uint64_t host = world.fresh_ppn(0);
        world.map_g(guest, gppn << 12, 0, host, kGuestLeaf);
        int id = issue(h, core++ % Point::ncores, make_request(guest, va + 0x200, kLoad, kPrivU));
        check.translated(id, leaf_pa(host, 0, (gppn << 12) + 0x200), pair + ", final GPA bits 55:50 mapped");
      }
      // implicit: the root PTE points at a VS table page at a guest address with bits
      // 55:50 set that the G stage does not map
      int levels = levels_of(vs_mode);
      uint64_t inner = addresses.page(guest, levels - 1);
      uint64_t root_slot = world.guest_builder(guest).pte_host_address(guest.s1, inner, levels - 1, true);
      uint64_t table = (high_55_50 >> 12) | 0x1000 | (h.random() & 0xfff);
      h.memory.write(root_slot, make_pte(table, kPteV));
      uint64_t pte_gpa = (table << 12) + TableBuilder::index(guest.s1, inner, levels - 2) * 8;
      for (int access = 0; access < 3; access++) {
        fault_case(guest, inner + 64 * access, access, pte_gpa, true, true, pair + ", implicit read of a VS PTE at " + hex(pte_gpa));
      }
      empty_queue(pair);
    }
  }
  // kind-G GPAs past every G range, reported exactly as the request carried them
  for (int g_mode : {(int)kModeSv39, (int)kModeSv48, kSv57}) {
    Context g_only = world.guest(3 % Point::ndomains, kModeBare, g_mode);
    const uint64_t high[] = {1ull << 63, (0x1full << 59) | 0x123456789ab8ull, ~0ull & ~7ull,
                             (1ull << gpa_bits(g_mode)) | 0x2468ull};
    for (uint64_t gpa : high) {
      fault_case(g_only, gpa, (int)(h.random() % 3), gpa, false, false,
                 std::string(mode_name(g_mode, true)) + " kind G, GPA out of range " + hex(gpa));
    }
  }
  empty_queue("kind G out of range");
  h.note("%zu fault queue records compared", compared);
  if (compared == 0) h.fail("no fault queue record was compared");
  r.settle();
  for (int d = 0; d < Point::ndomains; d++) r.expect(reg_count(d, kCountWalkFault), "WFAULT");
  check.finish("gpa_wide");
}

// sv57_g_tables

namespace {

// a G leaf over guest memory that holds VS table pages
struct TableRegion {
  uint64_t gpa = 0;
  int level = 0;
  uint64_t host = 0;
  uint64_t flags = 0;
  uint64_t slot = 0;  // host address of the G leaf
  std::set<uint64_t> pages;
  bool walked = false;
  bool faulted = false;
};

struct TableSpace {
  Context context;
  std::string name;
  int pair = 0;
  int role = 0;
  std::vector<TableRegion> regions;
  std::vector<int> region_of_level;
  std::map<uint64_t, int> region_of_page;            // guest table ppn -> region
  std::set<uint64_t> read_pages;                     // table pages a translation must read
  std::vector<std::pair<uint64_t, uint64_t>> taken;  // guest ranges in use
};

// a VS leaf over a G leaf: the VA of the G leaf's first byte, its GPA and host page
struct GuestPage {
  uint64_t va = 0;
  uint64_t gpa = 0;
  uint64_t host = 0;
  int vs_level = 0;
  int g_level = 0;
  uint64_t g_flags = 0;
  uint64_t reach = 0;
  std::string name;
};

enum TableRole { kOneLeaf, kLeafPerLevel, kNoA, kNoU, kXOnly, kWxNoR, kRoles };

const char* const kRoleNames[] = {"one leaf over every table", "a leaf per VS level", "A=0 leaf",
                                  "U=0 leaf", "X-only leaf", "W and X without R leaf"};

bool leaf_usable(uint64_t flags) {
  bool reserved = (flags & kPteW) && !(flags & kPteR);
  return (flags & kPteV) && !reserved && (flags & kPteU) && (flags & kPteA);
}

// a G leaf may serve the implicit read of a VS PTE
bool implicit_allowed(uint64_t flags, bool gmxr) {
  return leaf_usable(flags) && ((flags & kPteR) || ((flags & kPteX) && gmxr));
}

bool final_allowed(uint64_t flags, int access, bool gmxr) {
  if (!leaf_usable(flags)) return false;
  switch (access) {
    case kFetch:
    case kHlvx: return flags & kPteX;
    case kLoad: return (flags & kPteR) || ((flags & kPteX) && gmxr);
    default: return (flags & kPteW) && (flags & kPteD);
  }
}

// a VS PTE holds a 44-bit PPN, so tables and data stay below 2^56
int guest_bits(const TableSpace& space) { return std::min(gpa_bits(space.context.gmode), 56); }

uint64_t take_guest(Harness& h, TableSpace& space, int level) {
  uint64_t bytes = span(level);
  for (int tries = 0; tries < 100000; tries++) {
    uint64_t first = (h.random() & low_bits(guest_bits(space))) & ~(bytes - 1);
    uint64_t last = first + bytes - 1;
    bool clash = false;
    for (const auto& range : space.taken) clash = clash || (first <= range.second && range.first <= last);
    if (clash) continue;
    space.taken.push_back({first, last});
    return first;
  }
  h.fail("%s: no free guest range at level %d", space.name.c_str(), level);
  return 0;
}

uint64_t host_page(Harness& h, World& world, int level) {
  uint64_t ppn = world.fresh_ppn(level);
  if (ppn + (span(level) >> 12) > (1ull << 44)) h.fail("stimulus: host page %s past 56 bits", hex(ppn).c_str());
  return ppn;
}

int add_region(Harness& h, World& world, TableSpace& space, int level, uint64_t flags) {
  TableRegion region;
  region.level = level;
  region.gpa = take_guest(h, space, level);
  region.host = host_page(h, world, level);
  region.flags = flags;
  region.slot = h.tables.map_exact(space.context.g, region.gpa, level, region.host, flags);
  space.regions.push_back(region);
  return (int)space.regions.size() - 1;
}

// a fresh page for the PTEs of a VS level, inside the G leaf of that level
uint64_t table_page(Harness& h, TableSpace& space, int level) {
  int index = space.region_of_level[level];
  TableRegion& region = space.regions[index];
  uint64_t pages = span(region.level) >> 12;
  uint64_t page = h.random() % pages;
  while (region.pages.count(page)) page = h.random() % pages;
  region.pages.insert(page);
  h.memory.claim_table_page(region.host + page);
  uint64_t gppn = (region.gpa >> 12) + page;
  space.region_of_page[gppn] = index;
  return gppn;
}

uint64_t table_host(const TableSpace& space, uint64_t gpa) {
  const TableRegion& region = space.regions[space.region_of_page.at(gpa >> 12)];
  return (region.host << 12) + (gpa - region.gpa);
}

// guest address of the VS PTE at `level` for `va`, making the tables above it
uint64_t vs_slot(Harness& h, TableSpace& space, uint64_t va, int level) {
  const Space& vs = space.context.s1;
  uint64_t table = vs.root;
  for (int current = vs.levels() - 1;; current--) {
    uint64_t slot = (table << 12) + TableBuilder::index(vs, va, current) * 8;
    if (current == level) return slot;
    uint64_t host = table_host(space, slot);
    uint64_t pte = h.memory.read(host);
    if (!(pte & kPteV)) {
      pte = make_pte(table_page(h, space, current - 1), kPteV);
      h.memory.write(host, pte);
    } else if (pte & (kPteR | kPteX)) {
      h.fail("%s: a VS leaf at level %d blocks %s", space.name.c_str(), current, hex(va).c_str());
      return slot;
    }
    table = pte_ppn(pte);
  }
}

void vs_map(Harness& h, TableSpace& space, uint64_t va, int level, uint64_t gppn) {
  h.memory.write(table_host(space, vs_slot(h, space, va, level)), make_pte(gppn, kGood | kRwx | kPteU));
}

std::string page_name(const GuestPage& page, const char* where) {
  return "vs level " + std::to_string(page.vs_level) + " over g level " + std::to_string(page.g_level) + where;
}

// a VS leaf over a G leaf of data outside the table regions
GuestPage data_page(Harness& h, World& world, Addresses& addresses, TableSpace& space, int vs_level,
                    int g_level) {
  GuestPage page;
  page.vs_level = vs_level;
  page.g_level = g_level;
  page.g_flags = kGuestLeaf;
  page.gpa = take_guest(h, space, g_level);
  page.host = host_page(h, world, g_level);
  h.tables.map_exact(space.context.g, page.gpa, g_level, page.host, kGuestLeaf);
  uint64_t base = page.gpa & ~(span(vs_level) - 1);
  uint64_t va = addresses.page(space.context, vs_level);
  vs_map(h, space, va, vs_level, base >> 12);
  page.va = va + (page.gpa - base);
  page.reach = span(std::min(vs_level, g_level));
  page.name = page_name(page, "");
  return page;
}

// a VS leaf into a table region, whose G leaf then also maps the final GPA
GuestPage region_page(Harness& h, Addresses& addresses, TableSpace& space, int index, int vs_level) {
  const TableRegion& region = space.regions[index];
  GuestPage page;
  page.vs_level = vs_level;
  page.g_level = region.level;
  page.g_flags = region.flags;
  page.host = region.host;
  page.gpa = region.gpa + ((h.random() & low_bits(12 + 9 * region.level)) & ~(span(vs_level) - 1));
  page.va = addresses.page(space.context, vs_level);
  vs_map(h, space, page.va, vs_level, page.gpa >> 12);
  page.reach = span(vs_level);
  page.name = page_name(page, ", the leaf of the tables");
  return page;
}

}  // namespace

GCR_TEST(sv57_g_tables, "VS walks whose table pages (root, intermediate, leaf level) are mapped by 256 TiB and 512 GiB G leaves, Sv39, Sv48 and Sv57 over Sv57x4 and Sv48x4, data pages of several sizes, implicit-read permissions with and without gmxr, A=0 and U=0 faults") {
  start(h);
  quick_memory(h);
  h.watchdog = 200000;
  World world(h);
  Addresses addresses(h, world);
  Checker check(h);
  int per_page = (int)plusarg_number("requests", 3);
  const int vs_modes[] = {kModeSv39, kModeSv48, kSv57};
  const int g_modes[] = {kSv57, kModeSv48};
  const uint64_t good_flags[] = {kGood | kPteR | kPteW | kPteU, kPteV | kPteA | kPteR | kPteU,
                                 kGood | kPteR | kPteU, kGuestLeaf};
  const uint64_t bad_flags[] = {kPteV | kPteD | kPteR | kPteW | kPteU, kGood | kPteR | kPteW,
                                kGood | kPteX | kPteU, kGood | kPteW | kPteX | kPteU};
  std::deque<TableSpace> spaces;
  std::vector<std::pair<TableSpace*, std::vector<GuestPage>>> built;
  uint32_t domain = 0;
  int pair = 0;

  // address spaces: tables under one or more big G leaves, with data pages of several sizes
  for (int g_mode : g_modes) {
    int top = levels_of(g_mode) - 1;
    for (int vs_mode : vs_modes) {
      int levels = levels_of(vs_mode);
      std::string pair_name = std::string(mode_name(vs_mode, false)) + " over " + mode_name(g_mode, true);
      for (int role = 0; role < kRoles; role++) {
        spaces.emplace_back();
        TableSpace& space = spaces.back();
        space.context = world.guest(domain++ % Point::ndomains, kModeBare, g_mode);
        space.context.s1mode = vs_mode;
        space.context.s1.mode = vs_mode;
        space.context.s1.g_stage = false;
        space.context.asid = (0x135 * (uint32_t)spaces.size()) & 0xffff;
        space.name = pair_name + ", " + kRoleNames[role];
        space.pair = pair;
        space.role = role;
        space.region_of_level.assign(levels, 0);
        int bad_level = (pair + role) % levels;
        if (role == kOneLeaf) {
          add_region(h, world, space, top, good_flags[h.random() % 4]);
        } else if (role == kLeafPerLevel) {
          for (int level = 0; level < levels; level++) {
            int leaf = top == 4 && (level + pair) % 2 ? 3 : top;
            space.region_of_level[level] = add_region(h, world, space, leaf, good_flags[h.random() % 4]);
          }
        } else {
          add_region(h, world, space, top, good_flags[h.random() % 4]);
          space.region_of_level[bad_level] = add_region(h, world, space, top, bad_flags[role - kNoA]);
        }
        space.context.s1.root = table_page(h, space, levels - 1);

        std::vector<std::pair<int, int>> sizes = {{0, 0}, {1, 1}, {levels - 1, top}};
        if (role <= kLeafPerLevel) {
          sizes.insert(sizes.end(), {{0, top}, {levels - 1, 0}, {2, 3}});
        }
        std::vector<GuestPage> pages;
        for (const auto& size : sizes) pages.push_back(data_page(h, world, addresses, space, size.first, size.second));
        if (role <= kLeafPerLevel) {
          int index = space.region_of_level[h.random() % levels];
          int vs_level = (int)(h.random() % (std::min(levels - 1, space.regions[index].level) + 1));
          pages.push_back(region_page(h, addresses, space, index, vs_level));
        }
        if (role >= kNoA) {
          h.note("%s: level %d tables under the G leaf at %s", space.name.c_str(), bad_level,
                 hex(space.regions[space.region_of_level[bad_level]].slot).c_str());
        }
        built.push_back({&space, pages});
      }
      pair++;
    }
  }

  // requests, each expected result worked out from the tables as built
  std::map<std::pair<int, int>, int> through_top;  // (pair, VS level) -> translations
  std::map<int, int> role_faults;
  int translations = 0, faults = 0, x_only = 0;
  for (auto& [space_pointer, pages] : built) {
    TableSpace& space = *space_pointer;
    int levels = levels_of(space.context.s1mode);
    int top = levels_of(space.context.gmode) - 1;
    for (size_t p = 0; p < pages.size(); p++) {
      const GuestPage& page = pages[p];
      int count = space.role == kXOnly ? per_page + 1 : per_page;
      for (int n = 0; n < count; n++) {
        uint64_t offset = n == 0 ? 0 : (h.random() & (page.reach - 1)) & ~7ull;
        RequestBits bits;
        bits.access = (int)((n + p) % 4);
        bits.priv = kPrivU;
        bits.gmxr = space.role == kXOnly ? (n & 1) : (h.random() & 1);
        Request request = make_request(space.context, page.va + offset, bits);
        std::string what = space.name + ", " + page.name;
        uint64_t fault_gpa = 0;
        int fault_level = -1;
        std::vector<std::pair<int, uint64_t>> read;
        for (int level = levels - 1; level >= page.vs_level; level--) {
          uint64_t slot = vs_slot(h, space, request.va, level);
          int index = space.region_of_page.at(slot >> 12);
          if (!implicit_allowed(space.regions[index].flags, bits.gmxr)) {
            space.regions[index].faulted = true;
            fault_gpa = slot;
            fault_level = level;
            break;
          }
          read.push_back({index, slot >> 12});
        }
        if (fault_level >= 0) {
          check.faulting(any_core(h), request, kGuestPageFault, fault_gpa, true,
                         what + ", implicit read at VS level " + std::to_string(fault_level));
          role_faults[space.role]++;
          faults++;
          continue;
        }
        uint64_t gpa = page.gpa + offset;
        if (!final_allowed(page.g_flags, bits.access, bits.gmxr)) {
          check.faulting(any_core(h), request, kGuestPageFault, gpa, false, what + ", final G leaf denies");
          faults++;
          continue;
        }
        check.translate(any_core(h), request, leaf_pa(page.host, page.g_level, gpa), what);
        translations++;
        for (size_t k = 0; k < read.size(); k++) {
          TableRegion& region = space.regions[read[k].first];
          region.walked = true;
          if (!(region.flags & kPteR)) x_only++;
          space.read_pages.insert(read[k].second);
          if (region.level == top) through_top[{space.pair, levels - 1 - (int)k}]++;
        }
      }
    }
  }
  h.drain(2000000);
  check.finish("sv57_g_tables");

  // the walker read every G leaf a case depends on, and the table pages through them
  for (const TableSpace& space : spaces) {
    for (const TableRegion& region : space.regions) {
      if ((region.walked || region.faulted) && h.axi.reads_of(region.slot) == 0) {
        h.fail("%s: the level %d G leaf at %s was never read", space.name.c_str(), region.level,
               hex(region.slot).c_str());
      }
    }
    for (uint64_t gppn : space.read_pages) {
      uint64_t first = table_host(space, gppn << 12);
      auto it = h.axi.reads_at.lower_bound(first);
      if (it == h.axi.reads_at.end() || it->first >= first + kPageBytes) {
        h.fail("%s: no read of the table page at GPA %s (host %s)", space.name.c_str(), hex(gppn << 12).c_str(),
               hex(first).c_str());
      }
    }
  }

  // stimulus: every VS level under a top-level G leaf in every pair, and every fault role
  for (int p = 0; p < pair; p++) {
    int vs_mode = vs_modes[p % 3];
    for (int level = 0; level < levels_of(vs_mode); level++) {
      if (through_top[{p, level}] == 0) {
        h.fail("stimulus: %s over %s: no translation read a VS level %d table through a %s G leaf",
               mode_name(vs_mode, false), mode_name(g_modes[p / 3], true), level,
               g_modes[p / 3] == kSv57 ? "256 TiB" : "512 GiB");
      }
    }
  }
  for (int role = kNoA; role < kRoles; role++) {
    if (role_faults[role] == 0) h.fail("stimulus: no implicit fault under a %s", kRoleNames[role]);
  }
  if (x_only == 0) h.fail("stimulus: no translation read a VS table through an X-only leaf with gmxr");
  h.note("%zu address spaces, %d translations (%d VS table reads through X-only leaves), %d faults expected "
         "(implicit: A=0 %d, U=0 %d, X-only %d, W and X %d)",
         spaces.size(), translations, x_only, faults, role_faults[kNoA], role_faults[kNoU], role_faults[kXOnly],
         role_faults[kWxNoR]);
}
