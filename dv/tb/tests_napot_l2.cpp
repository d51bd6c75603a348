#include <algorithm>
#include <cstdio>
#include <map>
#include <set>
#include <tuple>

#include "apb.h"
#include "fence_support.h"
#include "harness.h"
#include "port_bits.h"
#include "test_support.h"

using namespace gcr;

namespace {

constexpr int kRangePages = 16;
constexpr uint64_t kRangeBytes = kRangePages * kPageBytes;
constexpr uint64_t kNapotLow = 0x8;
constexpr int kRangesPerBlock = 32;
constexpr uint64_t kGuestData = kGood | kRwx | kPteU;
constexpr uint64_t kAddressTarget = 32;
constexpr uint64_t kWideTarget = 80;

// a domain flush requested by a register write is applied in a later cycle
// that the specification does not bound; the tests wait this long
constexpr uint64_t kFlushCycles = 32;

// every walk waits at least one memory read
constexpr uint64_t kWalkCycles = 40;

// how the guest pages of a VS range are mapped by the G stage
enum class Backing { Superpage, Napot, Pages, Scattered };

// one 64 KiB range: sixteen identical NAPOT leaves
struct Range {
  uint64_t va = 0;    // first address, a GPA for kind G
  uint64_t leaf = 0;  // ppn named by the leaves, bits 3:0 clear (a guest ppn for VS)
  uint64_t host[kRangePages] = {};
  uint64_t page(int n) const { return va + (uint64_t)n * kPageBytes; }
  uint64_t pa(uint64_t address) const {
    int n = (int)((address - va) / kPageBytes);
    return host[n] << 12 | (address & 0xfff);
  }
};

uint64_t napot_pte(uint64_t ppn, uint64_t flags) { return make_pte(ppn | kNapotLow, flags | kPteN); }

// 64 KiB ranges of addresses and pages, carved from 2 MiB blocks
class Napot {
 public:
  explicit Napot(World& world) : world_(world) {}

  uint64_t fresh_va(Context& context) {
    bool g_tree = context.s1mode == kModeBare;
    uint64_t root = g_tree ? context.g.root : context.s1.root;
    Block& block = va_blocks_[std::make_tuple(root, context.guest, g_tree)];
    if (block.used == kRangesPerBlock) {
      block.base = world_.fresh_va(context, 1);
      block.used = 0;
    }
    return block.base + kRangeBytes * block.used++;
  }

  uint64_t fresh_ppn() {
    if (host_.used == kRangesPerBlock) {
      host_.base = world_.fresh_ppn(1);
      host_.used = 0;
    }
    return host_.base + kRangePages * host_.used++;
  }

  // guest pages of a range; a superpage block is mapped by one 2 MiB G leaf
  uint64_t fresh_gppn(Context& context, bool superpage, uint64_t& host) {
    Block& block = guest_blocks_[std::make_pair(context.guest, superpage)];
    if (block.used == kRangesPerBlock) {
      block.base = world_.fresh_gppn(context, 1);
      block.used = 0;
      if (superpage) {
        block.host = world_.fresh_ppn(1);
        world_.map_g(context, block.base << 12, 1, block.host, kGuestData);
      }
    }
    uint64_t gppn = block.base + kRangePages * block.used++;
    host = block.host + (gppn - block.base);
    return gppn;
  }

  // first-stage range of kind S, or a G-stage range of kind G
  Range single(Context& context, uint64_t flags) {
    Range range;
    range.va = fresh_va(context);
    range.leaf = fresh_ppn();
    for (int n = 0; n < kRangePages; n++) {
      world_.map(context, range.page(n), 0, range.leaf | kNapotLow, flags | kPteN);
      range.host[n] = range.leaf + n;
    }
    return range;
  }

  // VS range over guest pages that the G stage maps as `backing` says
  Range guest(Context& context, Backing backing, uint64_t flags = kGood | kRwx) {
    Range range;
    range.va = fresh_va(context);
    uint64_t host = 0;
    range.leaf = fresh_gppn(context, backing == Backing::Superpage, host);
    uint64_t g_host = backing == Backing::Napot || backing == Backing::Pages ? fresh_ppn() : 0;
    for (int n = 0; n < kRangePages; n++) {
      uint64_t gpa = (range.leaf + n) << 12;
      switch (backing) {
        case Backing::Superpage:
          range.host[n] = host + n;
          break;
        case Backing::Napot:
          world_.map_g(context, gpa, 0, g_host | kNapotLow, kGuestData | kPteN);
          range.host[n] = g_host + n;
          break;
        case Backing::Pages:
          world_.map_g(context, gpa, 0, g_host + n, kGuestData);
          range.host[n] = g_host + n;
          break;
        case Backing::Scattered:
          range.host[n] = world_.fresh_ppn(0);
          world_.map_g(context, gpa, 0, range.host[n], kGuestData);
          break;
      }
      world_.map(context, range.page(n), 0, range.leaf | kNapotLow, flags | kPteN);
    }
    return range;
  }

  // a plain 4 KiB page of any kind, full permissions
  uint64_t plain(Context& context) {
    if (context.virt && context.s1mode != kModeBare && context.gmode != kModeBare) {
      return world_.map_two_stage(context, kGood | kRwx, kGuestData);
    }
    uint64_t va = world_.fresh_va(context, 0);
    world_.map(context, va, 0, world_.fresh_ppn(0), context.virt ? kGuestData : kGood | kRwx);
    return va;
  }

 private:
  struct Block {
    uint64_t base = 0;
    uint64_t host = 0;
    int used = kRangesPerBlock;
  };
  World& world_;
  std::map<std::tuple<uint64_t, int, bool>, Block> va_blocks_;
  std::map<std::pair<int, bool>, Block> guest_blocks_;
  Block host_;
};

uint64_t leaf_flags(const Context& context) {
  return context.virt && context.s1mode == kModeBare ? kGuestData : kGood | kRwx;
}

uint32_t slot_of(Harness& h, const Context& context, uint64_t va) {
  BankSet where = h.index_of(make_request(context, va, kLoad));
  return where.bank << 16 | where.set;
}

// the response of a request to an unchanged range against the range's own mapping
void expect_range_pa(Harness& h, int id, const Range& range, const char* what) {
  const Completion& c = h.completion(id);
  if (!c.done) {
    h.fail("%s: no response", what);
    return;
  }
  uint64_t want = range.pa(c.request.va);
  if (c.seen.fault || c.seen.pa != want) {
    h.fail("%s: %s gave %s, the range maps it to pa=%014llx", what, c.request.describe().c_str(),
           c.seen.describe().c_str(), (unsigned long long)want);
  }
}

// lookups, hits, walks and PTE reads of one domain
struct Counts {
  uint32_t lookup = 0, hit = 0, walk = 0, pte = 0;
};

Counts read_counts(Registers& r, uint32_t domain) {
  r.settle();
  Counts counts;
  counts.lookup = r.apb.read(reg_count(domain, kCountLookup)).data;
  counts.hit = r.apb.read(reg_count(domain, kCountL2Hit)).data;
  counts.walk = r.apb.read(reg_count(domain, kCountWalk)).data;
  counts.pte = r.apb.read(reg_count(domain, kCountPteRead)).data;
  return counts;
}

void expect_counts(Harness& h, const char* what, const Counts& before, const Counts& after,
                   uint32_t lookup, uint32_t hit, uint32_t walk, uint32_t pte) {
  uint32_t seen[4] = {after.lookup - before.lookup, after.hit - before.hit, after.walk - before.walk,
                      after.pte - before.pte};
  uint32_t want[4] = {lookup, hit, walk, pte};
  static const char* names[4] = {"LOOKUP", "HIT", "WALK", "PTE"};
  for (int k = 0; k < 4; k++) {
    if (seen[k] != want[k]) h.fail("%s: %s rose by %u, expected %u", what, names[k], seen[k], want[k]);
  }
}

int random_page(Harness& h) { return (int)(h.random() % kRangePages); }
uint64_t random_offset(Harness& h) { return (h.random() % 512) * 8; }

// a request that the model must translate, to catch a broken stimulus
void expect_translates(Harness& h, int id, const char* what) {
  const Completion& c = h.completion(id);
  if (c.done && !c.expected.empty() && c.expected.front().fault) {
    h.fail("%s: the model faults %s (%s)", what, c.request.describe().c_str(),
           c.expected.front().describe().c_str());
  }
}

struct ReachCase {
  const char* name;
  int kind;
  int s1mode;
  int gmode;
  Backing backing;
};

}  // namespace

GCR_TEST(napot_l1_reach, "64 KiB NAPOT page at S, VS and G: one walk serves all sixteen pages from the L1; pushed out of the L1, one L2 hit on the walked page covers the range again") {
  start(h);
  Registers r(h);
  World world(h);
  Napot napot(world);
  const ReachCase cases[] = {
      {"S", kKindS, kModeSv48, kModeBare, Backing::Superpage},
      {"VS over a 2 MiB G page", kKindVS, kModeSv39, kModeSv39, Backing::Superpage},
      {"VS over a 64 KiB G page", kKindVS, kModeSv48, kModeSv48, Backing::Napot},
      {"G", kKindG, kModeBare, kModeSv39, Backing::Superpage},
  };
  // one entry per L1 TLB, so a single other page pushes the range out
  for (int d = 0; d < Point::ndomains && d < 4; d++) r.set_l1_quota(d, 1);
  h.run(kFlushCycles);
  int core = 0;
  int index = 0;
  for (const ReachCase& item : cases) {
    uint32_t domain = (uint32_t)(index++ % std::min(Point::ndomains, 4));
    Context context;
    if (item.kind == kKindS) {
      context = world.single(domain, item.s1mode);
    } else {
      context = world.guest(domain, item.s1mode, item.gmode);
    }
    Range range = item.kind == kKindVS ? napot.guest(context, item.backing)
                                       : napot.single(context, leaf_flags(context));
    uint64_t filler = napot.plain(context);
    int walked = random_page(h);
    char what[160];

    // one walk
    Counts before = read_counts(r, domain);
    int id = issue(h, core, make_request(context, range.page(walked) + random_offset(h), kLoad));
    std::snprintf(what, sizeof(what), "%s: first access to page %d", item.name, walked);
    expect_translates(h, id, what);
    expect_range_pa(h, id, range, what);
    Counts after = read_counts(r, domain);
    const Completion& first = h.completion(id);
    uint32_t reads = first.expected.empty() ? 0 : (uint32_t)first.expected.front().reads.size();
    if (item.kind == kKindVS) {
      // the G-stage walk cache fills during the walk, so later G-stage walks of
      // the same walk may read less; every VS PTE is still read once
      int vs_levels = item.s1mode == kModeSv48 ? 4 : 3;
      uint32_t pte = after.pte - before.pte;
      if (pte < (uint32_t)vs_levels + 1 || pte > reads) {
        h.fail("%s: PTE rose by %u, expected %d to %u", what, pte, vs_levels + 1, reads);
      }
      expect_counts(h, what, before, after, 1, 0, 1, pte);
    } else {
      expect_counts(h, what, before, after, 1, 0, 1, reads);
    }

    // the other fifteen from the L1
    before = after;
    for (int n = 0; n < kRangePages; n++) {
      if (n == walked) continue;
      id = issue(h, core, make_request(context, range.page(n) + random_offset(h), kLoad));
      std::snprintf(what, sizeof(what), "%s: page %d after the walk of page %d", item.name, n, walked);
      expect_latency(h, id, 1, 1, what);
      expect_range_pa(h, id, range, what);
    }
    after = read_counts(r, domain);
    std::snprintf(what, sizeof(what), "%s: fifteen pages after the walk", item.name);
    expect_counts(h, what, before, after, 0, 0, 0, 0);

    // another page takes the only L1 entry
    id = issue(h, core, make_request(context, filler, kLoad));
    std::snprintf(what, sizeof(what), "%s: page outside the range", item.name);
    expect_latency(h, id, kWalkCycles, 20000, what);

    // the walked page hits the marked L2 entry, which covers the range again
    before = read_counts(r, domain);
    id = issue(h, core, make_request(context, range.page(walked) + random_offset(h), kLoad));
    std::snprintf(what, sizeof(what), "%s: walked page %d after the L1 entry was replaced", item.name,
                  walked);
    expect_latency(h, id, 7, 7, what);
    expect_range_pa(h, id, range, what);
    for (int n = 0; n < kRangePages; n++) {
      if (n == walked) continue;
      id = issue(h, core, make_request(context, range.page(n) + random_offset(h), kLoad));
      std::snprintf(what, sizeof(what), "%s: page %d after the L2 hit on page %d", item.name, n, walked);
      expect_latency(h, id, 1, 1, what);
      expect_range_pa(h, id, range, what);
    }
    after = read_counts(r, domain);
    std::snprintf(what, sizeof(what), "%s: sixteen pages after the L1 entry was replaced", item.name);
    expect_counts(h, what, before, after, 1, 1, 0, 0);
    core = (core + 1) % Point::ncores;
  }
}

GCR_TEST(napot_l2_reach, "N1: twice SP_ENTRIES NAPOT ranges fit half the ways of the set array and hit in the L2 after warm-up as often as as many 4 KiB pages in the other half") {
  start(h);
  Registers r(h);
  World world(h);
  Napot napot(world);
  uint32_t a = 0, b = 1 % Point::ndomains;
  // every request reaches the L2; each domain owns half the ways
  int half = Point::l2_ways / 2;
  r.set_l1_quota(a, 0);
  r.set_l1_quota(b, 0);
  r.set_way_mask(a, (1u << half) - 1);
  r.set_way_mask(b, ((1u << Point::l2_ways) - 1) & ~((1u << half) - 1));
  h.run(kFlushCycles);
  Context ca = world.single(a, kModeSv39);
  Context cb = world.single(b, kModeSv48);
  int footprint = std::min(2 * Point::sp_entries, Point::l2_entries / 4);

  // one walked page per range and as many 4 KiB pages, each domain at most its
  // ways in any set
  std::map<uint32_t, int> per_set, per_set_b;
  std::vector<uint64_t> napot_pages, plain_pages;
  std::map<uint64_t, Range> range_of;
  int ranges_made = 0;
  while ((int)napot_pages.size() < footprint && ranges_made < 8 * footprint) {
    Range range = napot.single(ca, kGood | kRwx);
    ranges_made++;
    int first = random_page(h);
    for (int k = 0; k < kRangePages; k++) {
      uint64_t va = range.page((first + k) % kRangePages);
      int& count = per_set[slot_of(h, ca, va)];
      if (count >= half) continue;
      count++;
      napot_pages.push_back(va);
      range_of[va] = range;
      break;
    }
  }
  for (int tries = 0; (int)plain_pages.size() < footprint && tries < 200000; tries++) {
    uint64_t va = world.fresh_va(cb, 0);
    int& count = per_set_b[slot_of(h, cb, va)];
    if (count >= Point::l2_ways - half) continue;
    count++;
    world.map(cb, va, 0, world.fresh_ppn(0), kGood | kRwx);
    plain_pages.push_back(va);
  }
  if ((int)napot_pages.size() < footprint || (int)plain_pages.size() < footprint) {
    h.fail("stimulus: %zu ranges and %zu pages placed, %d wanted", napot_pages.size(), plain_pages.size(),
           footprint);
    return;
  }

  // warm-up: one walk each
  int lanes = std::min(Point::ncores, 4);
  h.axi.latency_max = h.axi.latency_min;
  std::vector<int> warm;
  for (int n = 0; n < footprint; n++) {
    warm.push_back(h.submit(n % lanes, make_request(ca, napot_pages[n], kLoad)));
    warm.push_back(h.submit((n + 1) % lanes, make_request(cb, plain_pages[n], kLoad)));
  }
  h.drain(1000000);
  for (int id : warm) {
    expect_done(h, id, "warm-up");
    if (h.completion(id).request.domain == a) {
      auto it = range_of.find(h.completion(id).request.va & ~0xfffull);
      if (it != range_of.end()) expect_range_pa(h, id, it->second, "warm-up of a range");
    }
  }

  // measurement: loads only on at most four cores, so no miss table fills and
  // every lookup is counted once
  Counts a_before = read_counts(r, a), b_before = read_counts(r, b);
  uint64_t reads_before = h.axi.total_reads;
  size_t first_id = h.completions().size();
  const int passes = 3;
  for (int pass = 0; pass < passes; pass++) {
    std::vector<std::pair<const Context*, uint64_t>> order;
    for (uint64_t va : napot_pages) order.push_back({&ca, va});
    for (uint64_t va : plain_pages) order.push_back({&cb, va});
    std::shuffle(order.begin(), order.end(), h.random);
    for (size_t n = 0; n < order.size(); n++) {
      h.submit((int)(n % lanes), make_request(*order[n].first, order[n].second + random_offset(h), kLoad));
    }
    h.drain(1000000);
  }
  Counts a_after = read_counts(r, a), b_after = read_counts(r, b);
  uint64_t napot_requests = 0, plain_requests = 0;
  for (size_t id = first_id; id < h.completions().size(); id++) {
    const Completion& c = h.completion((int)id);
    expect_done(h, (int)id, "measured request");
    if (c.request.domain == a) {
      napot_requests++;
      expect_range_pa(h, (int)id, range_of[c.request.va & ~0xfffull], "measured range page");
    } else {
      plain_requests++;
    }
  }
  double napot_rate = 0, plain_rate = 0;
  uint32_t a_lookups = a_after.lookup - a_before.lookup, a_hits = a_after.hit - a_before.hit;
  uint32_t b_lookups = b_after.lookup - b_before.lookup, b_hits = b_after.hit - b_before.hit;
  if (a_lookups) napot_rate = (double)a_hits / a_lookups;
  if (b_lookups) plain_rate = (double)b_hits / b_lookups;
  std::printf("MEASURE napot_l2_hit_rate %.4f (%u of %u lookups) over %d ranges, SP_ENTRIES %d; "
              "4 KiB pages %.4f (%u of %u lookups) over %d pages\n",
              napot_rate, a_hits, a_lookups, footprint, Point::sp_entries, plain_rate, b_hits, b_lookups,
              footprint);
  if (a_lookups != napot_requests || b_lookups != plain_requests) {
    h.fail("lookups %u and %u for %llu and %llu requests that all miss the L1 (no retry can happen with "
           "eight misses outstanding)",
           a_lookups, b_lookups, (unsigned long long)napot_requests, (unsigned long long)plain_requests);
  }
  // both footprints fit their domains' ways of the set array and nothing else
  // fills those ways, so no measured lookup may miss: the NAPOT rate must equal
  // the 4 KiB rate, and both must be 1
  if (napot_rate < plain_rate || plain_rate < 1.0 || napot_rate < 1.0) {
    h.fail("L2 hit rate %.4f for %d NAPOT ranges against %.4f for %d 4 KiB pages; both fit the set "
           "array, so every lookup must hit",
           napot_rate, footprint, plain_rate, footprint);
  }
  if (h.axi.total_reads != reads_before) {
    h.fail("resident pages walked again during the measurement (%llu reads)",
           (unsigned long long)(h.axi.total_reads - reads_before));
  }
}

namespace {

struct FenceRound {
  int type;
  bool asid;
  bool vmid;
  bool domain_only;
};

// TLB slots: fetch and data TLB of every core
int slot_core(int slot) { return slot / 2; }
int slot_access(int slot) { return slot & 1 ? kLoad : kFetch; }

}  // namespace

GCR_TEST(napot_fence_page, "ranges held as marked L2 entries from several sets and as L1 entries; one page's PTE (then all sixteen alike) rewritten and one page fenced by address under every fence type, with and without domain_only; all sixteen pages checked against the model") {
  start(h);
  World world(h);
  Napot napot(world);
  const FenceRound rounds[] = {
      {kSfenceVma, false, false, false},  {kSfenceVma, true, false, true},
      {kHfenceVvma, false, false, false}, {kHfenceVvma, true, false, true},
      {kHfenceGvma, false, true, false},  {kHfenceGvma, false, true, true},
      {kHfenceGvma, false, false, false}, {kHfenceGvma, false, false, true},
  };
  // fetch and data TLB of each core that takes part, all of them unless +slots= says fewer
  int slots = (int)std::min<uint64_t>(2 * Point::ncores, std::max<uint64_t>(2, plusarg_number("slots", 32)));
  int walkers = std::min(4, slots - 1);
  int fence_core = Point::ncores - 1;
  int index = 0;
  for (const FenceRound& round : rounds) {
    // empty TLBs for each round: entries of other domains could fill an L1 and
    // leave this round's domain no entry to fill
    if (index) restart(h);
    uint32_t domain = (uint32_t)(index % Point::ndomains);
    Context context;
    Backing backing = index & 2 ? Backing::Napot : Backing::Superpage;
    if (round.type == kSfenceVma) {
      context = world.single(domain, index & 1 ? kModeSv48 : kModeSv39);
    } else if (round.type == kHfenceVvma) {
      context = world.guest(domain, kModeSv39, index & 1 ? kModeSv48 : kModeSv39);
    } else {
      context = world.guest(domain, kModeBare, index & 1 ? kModeSv48 : kModeSv39);
    }
    bool vs = round.type == kHfenceVvma;
    uint64_t flags = leaf_flags(context);

    // a leaf target for a rewrite: a 4 KiB page, or the base of another range
    auto fresh_target = [&](bool range) {
      uint64_t host = 0;
      if (vs) return napot.fresh_gppn(context, true, host) + (range ? 0 : 3);
      return range ? napot.fresh_ppn() : world.fresh_ppn(0);
    };

    // step 0 rewrites one page of range 0 (a 4 KiB page elsewhere, a NAPOT leaf
    // of another range, or an invalid PTE); step 1 rewrites all sixteen alike to
    // another range and fences one of them
    for (int step = 0; step < 2; step++) {
      // ranges, each walked from pages of different sets through different TLBs
      std::vector<Range> ranges;
      std::vector<std::vector<int>> walked;
      for (int k = 0; k < 3; k++) {
        ranges.push_back(vs ? napot.guest(context, backing) : napot.single(context, flags));
        std::vector<int> pages;
        std::set<uint32_t> used;
        int first = random_page(h);
        for (int n = 0; n < kRangePages && (int)pages.size() < walkers; n++) {
          int page = (first + n) % kRangePages;
          if (used.insert(slot_of(h, context, ranges.back().page(page))).second) pages.push_back(page);
        }
        walked.push_back(pages);
      }
      for (size_t k = 0; k < ranges.size(); k++) {
        for (size_t j = 0; j < walked[k].size(); j++) {
          int slot = (int)((j + k) % slots);
          uint64_t address = ranges[k].page(walked[k][j]) + random_offset(h);
          int id = issue(h, slot_core(slot), make_request(context, address, slot_access(slot)));
          char what[96];
          std::snprintf(what, sizeof(what), "round %d step %d: warm-up of range %zu page %d", index, step, k,
                        walked[k][j]);
          expect_translates(h, id, what);
          expect_range_pa(h, id, ranges[k], what);
        }
      }

      // the fenced page was walked in odd rounds
      const Range& target = ranges[0];
      int page = index & 1 ? walked[0][0]
                           : (walked[0][0] + 1 + (int)(h.random() % (kRangePages - 1))) % kRangePages;
      uint64_t va = target.page(page);
      int change = step ? 3 : index % 3;
      if (change == 3) {
        uint64_t base = fresh_target(true);
        for (int n = 0; n < kRangePages; n++) {
          scoped_write(h, world, context, target.page(n), 0, napot_pte(base, flags), true);
        }
      } else {
        uint64_t value = 0;
        if (change == 0) value = make_pte(fresh_target(false), flags);
        if (change == 1) value = napot_pte(fresh_target(true), flags);
        scoped_write(h, world, context, va, 0, value, true);
      }
      FenceFilter filter;
      filter.address = true;
      filter.asid = round.asid;
      filter.vmid = round.vmid;
      filter.domain_only = round.domain_only;
      FenceRequest fence = fence_of_type(round.type, context, va + random_offset(h), filter);
      int fence_id = h.submit_fence(fence_core, fence, h.now);

      // racing accesses from the TLBs that did not walk range 0, starting past the
      // walked pages so that no racing walk refills their marked entries. After
      // done, each TLB that walked range 0 looks up its walked page first, all at
      // once: its L1 lost the range and the fence cleared the marked entries, so
      // each of these lookups walks
      auto sweep = [&](const Range& range, int slot, int first, std::vector<int>& ids) {
        for (int n = 0; n < kRangePages; n++) {
          uint64_t address = range.page((first + n) % kRangePages) + random_offset(h);
          ids.push_back(h.submit(slot_core(slot), make_request(context, address, slot_access(slot))));
        }
      };
      int probed = (int)walked[0].size();
      std::vector<int> racing, after, probes;
      for (int slot = probed; slot < slots; slot++) sweep(target, slot, walked[0].back() + 1, racing);
      if (!wait_fence(h, fence_id)) return;
      h.drain();
      for (int slot = 0; slot < probed; slot++) {
        uint64_t address = target.page(walked[0][slot]) + random_offset(h);
        probes.push_back(h.submit(slot_core(slot), make_request(context, address, slot_access(slot))));
      }
      h.drain();
      // a range of sixteen alike PTEs reaches the L2 at most three times from one
      // TLB (its misses before the first fill takes effect); the L1 covers the rest
      struct Span {
        size_t range;
        int slot;
        size_t first;
      };
      std::vector<Span> spans;
      for (size_t k = 0; k < ranges.size(); k++) {
        for (int slot = 0; slot < slots; slot++) {
          spans.push_back(Span{k, slot, after.size()});
          sweep(ranges[k], slot, 0, after);
        }
      }
      h.drain();
      for (int id : probes) {
        char what[128];
        std::snprintf(what, sizeof(what), "round %d step %d: a page walked before the fence, looked up after "
                      "done, did not walk", index, step);
        expect_latency(h, id, kWalkCycles, 20000, what);
      }
      for (const Span& span : spans) {
        if (span.range == 0 && change != 3) continue;
        int lookups = 0;
        for (int n = 0; n < kRangePages; n++) lookups += h.completion(after[span.first + n]).latency() >= 7;
        if (lookups > 3) {
          h.fail("round %d step %d: range %zu swept by core %d %s after done reached the L2 %d times of "
                 "%d, at most 3 expected (the L1 did not keep the 64 KiB entry)",
                 index, step, span.range, slot_core(span.slot),
                 slot_access(span.slot) == kFetch ? "fetches" : "loads", lookups, kRangePages);
        }
      }
      after.insert(after.end(), probes.begin(), probes.end());
      for (int id : racing) expect_done(h, id, "access racing the fence");
      for (int id : after) {
        const Completion& c = h.completion(id);
        expect_done(h, id, "access after done");
        // the test can see a stale 64 KiB entry only if the model refuses the old range
        if (change == 3 && c.request.va - target.va < kRangeBytes) {
          for (const Outcome& allowed : c.expected) {
            if (!allowed.fault && allowed.pa == target.pa(c.request.va)) {
              h.fail("round %d: after done the model still admits the old range for %s", index,
                     c.request.describe().c_str());
              break;
            }
          }
        }
        for (size_t k = 1; k < ranges.size(); k++) {
          if (c.request.va - ranges[k].va < kRangeBytes) expect_range_pa(h, id, ranges[k], "unchanged range");
        }
      }
      h.note("round %d step %d: %s page %d of range 0 (walked %s), change %d, %zu racing and %zu later "
             "accesses, fence latency %llu",
             index, step, describe(fence).c_str(), page, index & 1 ? "yes" : "no", change, racing.size(),
             after.size(), (unsigned long long)fence_latency(h, fence_id));
    }
    index++;
  }
}

GCR_TEST(napot_n2, "N2: NAPOT first stage over 4 KiB G-stage pages is a 4 KiB translation of its own page; HFENCE.VVMA of one page, then the other fifteen, checked against the model") {
  start(h);
  Registers r(h);
  World world(h);
  Napot napot(world);
  uint32_t domain = 1 % Point::ndomains;
  int core = 0;
  int fence_core = Point::ncores - 1;
  for (int round = 0; round < 4; round++) {
    Context context = world.guest(domain, round & 1 ? kModeSv48 : kModeSv39, kModeSv39);
    // scattered G pages show a wrong size as a wrong PA; contiguous ones only
    // in the counters
    Backing backing = round < 2 ? Backing::Scattered : Backing::Pages;
    bool rewrite = round & 1;
    Range range = napot.guest(context, backing);
    int walked = random_page(h);
    char what[128];
    const char* name = backing == Backing::Scattered ? "scattered G pages" : "contiguous G pages";

    Counts before = read_counts(r, domain);
    int id = issue(h, core, make_request(context, range.page(walked) + random_offset(h), kLoad));
    std::snprintf(what, sizeof(what), "%s: walk of page %d", name, walked);
    expect_translates(h, id, what);
    expect_range_pa(h, id, range, what);
    for (int n = 0; n < kRangePages; n++) {
      if (n == walked) continue;
      id = issue(h, core, make_request(context, range.page(n) + random_offset(h), kLoad));
      std::snprintf(what, sizeof(what), "%s: page %d after the walk of page %d", name, n, walked);
      expect_range_pa(h, id, range, what);
    }
    Counts after = read_counts(r, domain);
    // each page is its own 4 KiB translation: every page looks up the L2 and walks
    std::snprintf(what, sizeof(what), "%s: sixteen pages, each walked once", name);
    if (after.lookup - before.lookup != kRangePages || after.walk - before.walk != kRangePages ||
        after.hit != before.hit) {
      h.fail("%s: LOOKUP rose by %u, WALK by %u, HIT by %u; expected %d, %d, 0", what,
             after.lookup - before.lookup, after.walk - before.walk, after.hit - before.hit, kRangePages,
             kRangePages);
    }

    // fence one page, its VS leaf rewritten to a 4 KiB page in odd rounds
    int page = (walked + 1 + (int)(h.random() % (kRangePages - 1))) % kRangePages;
    if (rewrite) {
      uint64_t gppn = world.fresh_gppn(context, 0);
      world.map_g(context, gppn << 12, 0, world.fresh_ppn(0), kGuestData);
      scoped_write(h, world, context, range.page(page), 0, make_pte(gppn, kGood | kRwx), true);
    }
    FenceFilter filter;
    filter.address = true;
    filter.asid = round == 1;
    FenceRequest fence = fence_of_type(kHfenceVvma, context, range.page(page), filter);
    int fence_id = fence_and_wait(h, fence_core, fence);
    if (fence_latency(h, fence_id) == ~0ull) return;
    for (int slot = 0; slot < 2 * Point::ncores && slot < 4; slot++) {
      int c = slot / 2 == 0 ? core : fence_core;
      for (int n = 0; n < kRangePages; n++) {
        if (n == page) continue;
        id = issue(h, c, make_request(context, range.page(n) + random_offset(h), slot_access(slot)));
        std::snprintf(what, sizeof(what), "%s: page %d after HFENCE.VVMA of page %d", name, n, page);
        expect_range_pa(h, id, range, what);
      }
    }
    id = issue(h, core, make_request(context, range.page(page) + random_offset(h), kLoad));
    if (!rewrite) {
      std::snprintf(what, sizeof(what), "%s: fenced page %d", name, page);
      expect_range_pa(h, id, range, what);
    }
    core = (core + 1) % Point::ncores;
  }
}

GCR_TEST(napot_perf, "measured with NAPOT pages in the mix: L2 hit latency (target 6 after the L1 miss), L2 lookups per cycle (target 3.2 at default) and fence latency (32 and 80 at default)") {
  start(h);
  World world(h);
  Napot napot(world);

  // L2 hit latency: 4 KiB, and NAPOT of kinds S, VS and G
  {
    Context single = world.single(0, kModeSv39);
    Context guest = world.guest(1 % Point::ndomains, kModeSv39, kModeSv39);
    Context g_only = world.guest(2 % Point::ndomains, kModeBare, kModeSv39);
    uint64_t low = ~0ull, high = 0, napot_high = 0;
    for (int n = 0; n < 32; n++) {
      int core = n % Point::ncores;
      int pick = n % 4;
      Context& context = pick < 2 ? single : (pick == 2 ? guest : g_only);
      Range range;
      uint64_t va;
      if (pick == 0) {
        va = napot.plain(context);
      } else {
        range = pick == 2 ? napot.guest(context, Backing::Superpage)
                          : napot.single(context, leaf_flags(context));
        va = range.page(random_page(h));
      }
      issue(h, core, make_request(context, va, kFetch));
      int id = issue(h, core, make_request(context, va + random_offset(h), n & 4 ? kLoad : kStore));
      uint64_t latency = h.completion(id).latency();
      low = std::min(low, latency);
      high = std::max(high, latency);
      if (pick) {
        napot_high = std::max(napot_high, latency);
        expect_range_pa(h, id, range, "L2 hit on a NAPOT page");
        // the L2 returned 64 KiB
        uint64_t other = range.page((int)((va - range.va) / kPageBytes + 1 + h.random() % 15) % kRangePages);
        id = issue(h, core, make_request(context, other + random_offset(h), kLoad));
        expect_latency(h, id, 1, 1, "another page of the range after the L2 hit");
        expect_range_pa(h, id, range, "another page of the range after the L2 hit");
      }
    }
    std::printf("MEASURE napot_l2_hit_latency_after_l1_miss min %llu max %llu cycles (target 6), "
                "NAPOT max %llu; response %llu cycles after acceptance (target 7)\n",
                (unsigned long long)(low - 1), (unsigned long long)(high - 1),
                (unsigned long long)(napot_high - 1), (unsigned long long)high);
    if (high > 7) {
      h.fail("L2 hit latency target missed with NAPOT pages: %llu cycles after acceptance, target 7",
             (unsigned long long)high);
    }
  }

  // L2 throughput: half the resident pages are walked pages of NAPOT ranges
  restart(h);
  {
    Context context = world.single(0, kModeSv39);
    int page_count = Point::l2_entries / 2;
    std::vector<uint64_t> pages;
    std::map<uint64_t, Range> range_of;
    std::map<uint32_t, int> per_set;
    int tries = 0;
    while ((int)pages.size() < page_count && tries++ < 8 * page_count) {
      bool use_napot = pages.size() % 2 == 0;
      if (use_napot) {
        Range range = napot.single(context, kGood | kRwx);
        int first = random_page(h);
        for (int k = 0; k < kRangePages; k++) {
          uint64_t va = range.page((first + k) % kRangePages);
          int& count = per_set[slot_of(h, context, va)];
          if (count >= Point::l2_ways) continue;
          count++;
          pages.push_back(va);
          range_of[va] = range;
          break;
        }
      } else {
        uint64_t va = world.fresh_va(context, 0);
        int& count = per_set[slot_of(h, context, va)];
        if (count >= Point::l2_ways) continue;
        count++;
        world.map(context, va, 0, world.fresh_ppn(0), kGood | kRwx);
        pages.push_back(va);
      }
    }
    if ((int)pages.size() < page_count) {
      h.fail("stimulus: %zu resident pages placed of %d", pages.size(), page_count);
    }
    h.axi.latency_max = h.axi.latency_min;
    for (size_t n = 0; n < pages.size(); n++) {
      h.submit(n % Point::ncores, make_request(context, pages[n], kFetch));
    }
    h.drain(500000);

    uint64_t reads_before = h.axi.total_reads;
    std::vector<unsigned> last_type(Point::ncores, 0);
    for (CorePort& port : h.cores) {
      port.pick_by_ready = true;
      port.source = [&](int core, unsigned ready, Request& request) {
        if (!ready) return false;
        unsigned want = last_type[core] ^ 1;
        if (!(ready & (1u << want))) want ^= 1;
        last_type[core] = want;
        request = make_request(context, pages[h.random() % pages.size()] + 8 * (h.random() % 512),
                               want == 0 ? kFetch : kLoad);
        return true;
      };
    }
    uint64_t warm = 300, window = 4000;
    h.run(warm);
    uint64_t window_start = h.now;
    h.run(window);
    for (CorePort& port : h.cores) {
      port.source = nullptr;
      port.pick_by_ready = false;
    }
    h.drain();
    uint64_t lookups = 0, napot_lookups = 0, l1_hits = 0;
    for (const Completion& c : h.completions()) {
      if (!c.done || c.accept < window_start || c.accept >= window_start + window) continue;
      bool in_range = range_of.count(c.request.va & ~0xfffull) != 0;
      if (c.latency() >= 5) {
        lookups++;
        napot_lookups += in_range;
      } else {
        l1_hits++;
      }
    }
    double rate = (double)lookups / (double)window;
    std::printf("MEASURE napot_l2_lookups_per_cycle %.3f (target 3.2 at the default size) over %llu cycles, "
                "%llu of the lookups to NAPOT pages, %llu L1 hits, %llu walk reads during the window\n",
                rate, (unsigned long long)window, (unsigned long long)napot_lookups,
                (unsigned long long)l1_hits, (unsigned long long)(h.axi.total_reads - reads_before));
    if (h.axi.total_reads != reads_before) {
      h.fail("resident pages walked again during the measurement (%llu reads)",
             (unsigned long long)(h.axi.total_reads - reads_before));
    }
    if (napot_lookups == 0) h.fail("stimulus: no lookup of a NAPOT page in the window");
    if (Point::is_default() && rate < 3.2) {
      h.fail("L2 throughput target missed with NAPOT pages: %.3f lookups per cycle, target 3.2", rate);
    }
  }

  // fence latency with six walks in flight, NAPOT pages resident, walked and fenced
  restart(h);
  {
    h.axi.latency_min = 40;
    h.axi.latency_max = 200;
    h.axi.value_at_return = true;
    Context walking = world.single(1 % Point::ndomains, kModeSv48);
    Context single = world.single(0, kModeSv39);
    Context guest = world.guest(2 % Point::ndomains, kModeSv39, kModeSv39);
    std::vector<uint64_t> resident, guest_pages, guest_gpas;
    for (int n = 0; n < 64; n++) {
      if (n & 1) {
        Range range = napot.single(single, kGood | kRwx);
        resident.push_back(range.page(random_page(h)));
      } else {
        resident.push_back(napot.plain(single));
      }
    }
    for (int n = 0; n < 16; n++) {
      Range range = napot.guest(guest, n & 1 ? Backing::Napot : Backing::Superpage);
      int page = random_page(h);
      guest_pages.push_back(range.page(page));
      guest_gpas.push_back((range.leaf + page) << 12);
    }
    for (uint64_t va : resident) h.submit(0, make_request(single, va, kLoad));
    for (uint64_t va : guest_pages) h.submit(1 % Point::ncores, make_request(guest, va, kLoad));
    h.drain();

    // walks from every core but the last, half of them NAPOT, L2 hits from the last
    int walkers = std::max(1, Point::ncores - 1);
    for (CorePort& port : h.cores) {
      port.pick_by_ready = true;
      port.source = [&](int core, unsigned ready, Request& request) {
        if (!ready) return false;
        if (core == Point::ncores - 1 || core >= walkers) {
          request = make_request(single, resident[h.random() % resident.size()] + 8, kLoad);
          return true;
        }
        uint64_t va;
        if (h.random() & 1) {
          va = napot.single(walking, kGood | kRwx).page(random_page(h));
        } else {
          va = napot.plain(walking);
        }
        request = make_request(walking, va, ready & 2 ? kLoad : kFetch);
        return true;
      };
    }
    uint64_t worst_address = 0, worst_wide = 0;
    int measured_address = 0, measured_wide = 0, busy = 0;
    int want = (int)plusarg_number("fences", 24);
    for (int n = 0; n < 2 * want; n++) {
      uint64_t in_flight = 0;
      h.run_until([&] {
        in_flight = h.axi.pending.size() + (h.axi.presenting ? 1 : 0);
        return in_flight >= (uint64_t)std::min(Point::nwalkers, 6);
      }, 20000, "walks in flight");
      busy += in_flight >= 6;
      FenceFilter filter;
      FenceRequest fence;
      int pick = (int)(h.random() % 8);
      uint64_t gpa = guest_gpas[h.random() % guest_gpas.size()];
      bool address = n % 2 == 0;
      if (address) {
        filter.address = true;
        filter.asid = pick & 1;
        if (pick < 3) fence = fence_for(single, resident[h.random() % resident.size()], filter);
        else if (pick < 6) fence = fence_for(guest, guest_pages[h.random() % guest_pages.size()], filter);
        else {
          filter.vmid = true;
          fence = fence_of_type(kHfenceGvma, guest, gpa, filter);
        }
      } else {
        if (pick < 3) {
          filter.asid = true;
          fence = fence_for(pick == 0 ? walking : single, 0, filter);
        } else if (pick < 6) {
          filter.asid = pick == 3;
          fence = fence_for(guest, 0, filter);
        } else {
          filter.vmid = true;
          fence = fence_of_type(kHfenceGvma, guest, 0, filter);
        }
      }
      int id = h.submit_fence(Point::ncores - 1, fence, h.now);
      if (!wait_fence(h, id)) return;
      uint64_t latency = fence_latency(h, id);
      if (address) {
        worst_address = std::max(worst_address, latency);
        measured_address++;
      } else {
        worst_wide = std::max(worst_wide, latency);
        measured_wide++;
      }
      if (h.verbose) h.note("fence %s latency %llu", describe(fence).c_str(), (unsigned long long)latency);
    }
    for (CorePort& port : h.cores) {
      port.source = nullptr;
      port.pick_by_ready = false;
    }
    h.drain(500000);
    h.note("fence latency: %d address fences, %d wide fences, %d of them with six reads in flight",
           measured_address, measured_wide, busy);
    if (Point::is_default()) {
      std::printf("MEASURE napot_fence_addr_latency %llu target %llu\n", (unsigned long long)worst_address,
                  (unsigned long long)kAddressTarget);
      std::printf("MEASURE napot_fence_wide_latency %llu target %llu\n", (unsigned long long)worst_wide,
                  (unsigned long long)kWideTarget);
      if (worst_address > kAddressTarget) {
        h.fail("address fence latency %llu over the target of %llu with NAPOT pages",
               (unsigned long long)worst_address, (unsigned long long)kAddressTarget);
      }
      if (worst_wide > kWideTarget) {
        h.fail("wide fence latency %llu over the target of %llu with NAPOT pages",
               (unsigned long long)worst_wide, (unsigned long long)kWideTarget);
      }
      if (busy < measured_address + measured_wide) {
        h.fail("only %d of %d fences were accepted with six walks in flight", busy,
               measured_address + measured_wide);
      }
    } else {
      h.note("not the default size, so the targets do not apply: longest address fence %llu, "
             "longest wide fence %llu",
             (unsigned long long)worst_address, (unsigned long long)worst_wide);
    }
  }
}
