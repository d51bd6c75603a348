#include <algorithm>
#include <cstdio>
#include <deque>
#include <string>
#include <vector>

#include "apb.h"
#include "harness.h"
#include "test_support.h"

using namespace gcr;

namespace {

constexpr uint64_t kL1Hit = 1;
constexpr uint64_t kL2Hit = 7;

// a domain flush requested by a register write is applied in a later cycle
// that the specification does not bound; the test waits this long
constexpr uint64_t kFlushCycles = 32;

// page sizes in order, 64 KiB being a NAPOT leaf at level 0
enum Size { k4K, k64K, k2M, k1G, k512G, k256T, kSizes };

const char* size_name(int size) {
  static const char* names[] = {"4 KiB", "64 KiB", "2 MiB", "1 GiB", "512 GiB", "256 TiB"};
  return names[size];
}

int level_of(int size) { return size <= k64K ? 0 : size - 1; }
uint64_t bytes_of(int size) { return size == k64K ? kNapotBytes : 1ull << (12 + 9 * level_of(size)); }
int largest_size(int mode) { return mode_levels(mode); }

const char* mode_name(int mode) {
  return mode == kModeSv39 ? "sv39" : (mode == kModeSv48 ? "sv48" : "sv57");
}

// one effective page: its first VA (a GPA for kind G) and first PA
struct Page {
  uint64_t va = 0;
  uint64_t pa = 0;
  uint64_t bytes = 0;
  uint64_t pa_of(uint64_t address) const { return pa + (address - va); }
};

// a first-stage leaf of kind S, or a G-stage leaf of kind G
Page single_page(World& world, Context& context, int size, uint64_t flags) {
  bool upper = context.s1mode != kModeBare && (world.h.random() & 1);
  Page page;
  page.bytes = bytes_of(size);
  uint64_t ppn;
  if (size == k64K) {
    page.va = world.fresh_napot_va(context, upper);
    ppn = world.fresh_napot_ppn();
    world.map_napot(context, page.va, ppn, flags);
  } else {
    page.va = world.fresh_va(context, level_of(size), upper);
    ppn = world.fresh_ppn(level_of(size));
    world.map(context, page.va, level_of(size), ppn, flags);
  }
  page.pa = ppn << 12;
  return page;
}

// a VS leaf of one size over a G leaf of another, both holding the effective page,
// which is the smaller of the two and lies at a random place in the larger
Page two_stage_page(World& world, Context& context, int vs_size, int g_size) {
  Harness& h = world.h;
  int large = std::max(vs_size, g_size);
  uint64_t large_bytes = bytes_of(large);
  uint64_t gppn = large == k64K ? world.fresh_napot_gppn(context) : world.fresh_gppn(context, level_of(large));
  Page page;
  page.bytes = bytes_of(std::min(vs_size, g_size));
  uint64_t target = (gppn << 12) + ((h.random() % large_bytes) & ~(page.bytes - 1));
  if (target + large_bytes > (1ull << 59)) h.fail("stimulus: guest page %llx past the Sv57x4 range",
                                                  (unsigned long long)target);

  uint64_t vs_gpa = target & ~(bytes_of(vs_size) - 1);
  bool upper = h.random() & 1;
  uint64_t vs_va;
  if (vs_size == k64K) {
    vs_va = world.fresh_napot_va(context, upper);
    world.map_napot(context, vs_va, vs_gpa >> 12, kGood | kRwx);
  } else {
    vs_va = world.fresh_va(context, level_of(vs_size), upper);
    world.map(context, vs_va, level_of(vs_size), vs_gpa >> 12, kGood | kRwx);
  }

  uint64_t g_gpa = target & ~(bytes_of(g_size) - 1);
  uint64_t host;
  if (g_size == k64K) {
    host = world.fresh_napot_ppn();
    world.map_g_napot(context, g_gpa, host, kGuestLeaf);
  } else {
    host = world.fresh_ppn(level_of(g_size));
    world.map_g(context, g_gpa, level_of(g_size), host, kGuestLeaf);
  }

  page.va = vs_va + (target - vs_gpa);
  page.pa = (host << 12) + (target - g_gpa);
  return page;
}

int random_size_from(Harness& h, int smallest) {
  return smallest + (int)(h.random() % (kSizes - smallest));
}

struct Case {
  Context* context = nullptr;
  Page page;
  std::string what;
};

class Refill {
 public:
  Refill(Harness& harness, bool l1, bool l2) : h(harness), l1_(l1), l2_(l2) {}

  void run(const Case& item, int core, int other) {
    const Page& page = item.page;
    // the walked 4 KiB page is the one that a 64 KiB L2 entry stands for
    uint64_t walked = page.va + ((h.random() % page.bytes) & ~0xfffull);

    int id = load(core, item, walked + offset(), kLoad);
    if (h.completion(id).done && h.completion(id).latency() <= kL2Hit) {
      h.fail("stimulus: the first load of a fresh page took %llu cycles (domain %u, %s)",
             (unsigned long long)h.completion(id).latency(), item.context->domain, item.what.c_str());
    }

    // the same core again, nothing in between
    if (l1_) {
      id = load(core, item, anywhere(page), kLoad);
      expect(id, kL1Hit, item, "second load from the same core");
    }

    // another core's data TLB, then that core again
    if (l2_) {
      uint64_t same = page.bytes <= kNapotBytes ? walked + offset() : anywhere(page);
      id = load(other, item, same, kLoad);
      expect(id, kL2Hit, item, "load from another core");
      id = load(other, item, anywhere(page), kLoad);
      expect(id, kL1Hit, item, "second load from the other core");

      // the same core's instruction TLB, then that TLB again
      same = page.bytes <= kNapotBytes ? walked + offset() : anywhere(page);
      id = load(core, item, same, kFetch);
      expect(id, kL2Hit, item, "fetch from the same core");
      id = load(core, item, anywhere(page), kFetch);
      expect(id, kL1Hit, item, "second fetch from the same core");
    }
    cases_++;
  }

  void finish(const char* test) {
    h.note("%s: %d cases, %d of %d timed requests late", test, cases_, late_, timed_);
    if (cases_ == 0 || timed_ == 0) h.fail("%s: no case was run", test);
  }

 private:
  uint64_t offset() { return (h.random() & 0xfff) & ~7ull; }
  uint64_t anywhere(const Page& page) { return page.va + ((h.random() % page.bytes) & ~7ull); }

  // one request alone, its PA by hand and by the model
  int load(int core, const Case& item, uint64_t address, int access) {
    Request request = make_request(*item.context, address, access);
    int id = issue(h, core, request);
    h.drain();
    const Completion& c = h.completion(id);
    if (!c.done) {
      h.fail("no response: domain %u, %s, %s", item.context->domain, item.what.c_str(),
             request.describe().c_str());
      return id;
    }
    uint64_t pa = item.page.pa_of(address);
    bool modelled = false;
    for (const Outcome& outcome : c.expected) modelled = modelled || (!outcome.fault && outcome.pa == pa);
    if (c.seen.fault || c.seen.pa != pa || !modelled) {
      h.fail("domain %u, %s: %s gave %s, expected pa=%014llx%s", item.context->domain, item.what.c_str(),
             request.describe().c_str(), c.seen.describe().c_str(), (unsigned long long)pa,
             modelled ? "" : " (the model disagrees)");
    }
    return id;
  }

  void expect(int id, uint64_t cycles, const Case& item, const char* step) {
    const Completion& c = h.completion(id);
    if (!c.done) return;
    timed_++;
    if (c.latency() == cycles) return;
    late_++;
    h.fail("domain %u, %s, va %llx: %s (core %d) took %llu cycles, expected %llu (%s)", item.context->domain,
           item.what.c_str(), (unsigned long long)item.page.va, step, c.core, (unsigned long long)c.latency(),
           (unsigned long long)cycles, cycles == kL1Hit ? "L1 hit" : "L2 hit");
  }

  Harness& h;
  bool l1_;
  bool l2_;
  int cases_ = 0;
  int timed_ = 0;
  int late_ = 0;
};

// every domain gets an equal share of each L1 TLB, so quotas never add up past
// L1_ENTRIES, and L2 ways of its own where there are enough of them. Domains
// that must share a way are run one after the other, and the earlier one is
// flushed before the later one starts.
struct Partition {
  uint32_t quota = 1;
  std::vector<uint32_t> mask;
  std::vector<bool> flush_after;
};

Partition partition(int domains) {
  Partition part;
  part.quota = (uint32_t)std::max(1, Point::l1_entries / domains);
  bool l1_shared = Point::l1_entries < domains;
  int ways = std::max(1, Point::l2_ways / domains);
  for (int d = 0; d < domains; d++) {
    int first = (d * ways) % Point::l2_ways;
    part.mask.push_back(((1u << ways) - 1) << first);
    part.flush_after.push_back(l1_shared || d + Point::l2_ways / ways < domains);
  }
  return part;
}

void refill_test(Harness& h, bool l1, bool l2, const char* test) {
  start(h);
  // short memory keeps the many two-stage walks cheap
  h.axi.latency_min = 4;
  h.axi.latency_max = 12;
  h.watchdog = 200000;
  Registers r(h);
  World world(h);
  Refill refill(h, l1, l2);
  int domains = (int)std::min<uint64_t>(Point::ndomains, plusarg_number("domains", Point::ndomains));

  Partition part = partition(Point::ndomains);
  for (int d = 0; d < Point::ndomains; d++) {
    r.set_l1_quota(d, part.quota);
    r.set_way_mask(d, part.mask[d]);
  }
  h.run(kFlushCycles);
  h.note("%s: L1 quota %u per domain, way masks from %x", test, part.quota, part.mask[0]);

  int turn = 0;
  for (int d = 0; d < domains; d++) {
    uint32_t domain = (uint32_t)d;
    std::deque<Context> contexts;
    std::vector<Case> cases;

    // single stage, every size of each mode
    for (int mode : {kModeSv57, kModeSv48, kModeSv39}) {
      contexts.push_back(world.single(domain, mode));
      Context& context = contexts.back();
      for (int size = k4K; size <= largest_size(mode); size++) {
        Case item;
        item.context = &context;
        item.page = single_page(world, context, size, kGood | kRwx);
        item.what = std::string(mode_name(mode)) + ", " + size_name(size) + ", single stage";
        cases.push_back(item);
      }
    }

    // kind G under Sv57x4
    contexts.push_back(world.guest(domain, kModeBare, kModeSv57));
    for (int size = k4K; size < kSizes; size++) {
      Case item;
      item.context = &contexts.back();
      item.page = single_page(world, contexts.back(), size, kGuestLeaf);
      item.what = std::string("sv57x4 kind G, ") + size_name(size) + ", G stage";
      cases.push_back(item);
    }

    // Sv57 over Sv57x4: each size at one stage, the other stage at least as large
    contexts.push_back(world.guest(domain, kModeSv57, kModeSv57));
    for (int vs_at_size = 1; vs_at_size >= 0; vs_at_size--) {
      for (int size = k4K; size < kSizes; size++) {
        int partner = random_size_from(h, size);
        int vs_size = vs_at_size ? size : partner;
        int g_size = vs_at_size ? partner : size;
        Case item;
        item.context = &contexts.back();
        item.page = two_stage_page(world, contexts.back(), vs_size, g_size);
        item.what = std::string("sv57 over sv57x4, ") + size_name(size) + ", " +
                    (vs_at_size ? "VS stage over a " : "G stage under a ") + size_name(partner) + " " +
                    (vs_at_size ? "G" : "VS") + " page";
        cases.push_back(item);
      }
    }

    for (const Case& item : cases) {
      int core = turn++ % Point::ncores;
      refill.run(item, core, (core + 1) % Point::ncores);
    }

    if (part.flush_after[d]) {
      r.set_way_mask(domain, part.mask[d]);
      h.run(kFlushCycles);
    }
  }
  refill.finish(test);
}

}  // namespace

GCR_TEST(l1_refill, "every domain, every page size at S (Sv39, Sv48, Sv57), at G alone and at each stage of two: a load answered by the L2 from a fresh page is in the L1 for the same core's next load, which hits in one cycle") {
  refill_test(h, true, false, "l1_refill");
}

GCR_TEST(l2_refill, "every domain, every page size at S, G and both stages: after one load walks a fresh page, another core's load and the same core's fetch hit the L2 in seven cycles, and each then hits its own L1") {
  refill_test(h, false, true, "l2_refill");
}
