#include <algorithm>
#include <cstdio>

#include "harness.h"
#include "port_bits.h"
#include "test_support.h"

using namespace gcr;

namespace {

uint64_t mapped_page(World& world, Context& context, uint64_t flags = kGood | kRwx) {
  uint64_t va = world.fresh_va(context, 0);
  world.map(context, va, 0, world.fresh_ppn(0), flags);
  return va;
}

}  // namespace

GCR_TEST(l1_hit, "L1 hit in one cycle; back-to-back hits one per cycle") {
  start(h);
  World world(h);
  Context context = world.single(0, kModeSv39);
  std::vector<uint64_t> pages;
  for (int n = 0; n < 8; n++) pages.push_back(mapped_page(world, context));
  for (int core = 0; core < Point::ncores; core++) {
    for (uint64_t va : pages) {
      issue(h, core, make_request(context, va, kLoad));
      issue(h, core, make_request(context, va, kFetch));
    }
    std::vector<int> ids;
    for (int n = 0; n < 32; n++) {
      ids.push_back(h.submit(core, make_request(context, pages[n % pages.size()] + 8 * n,
                                                n % 3 == 0 ? kFetch : (n % 3 == 1 ? kLoad : kStore))));
    }
    h.drain();
    for (size_t n = 0; n < ids.size(); n++) {
      expect_latency(h, ids[n], 1, 1, "L1 hit");
      if (n > 0 && h.completion(ids[n]).accept != h.completion(ids[n - 1]).accept + 1) {
        h.fail("core %d: back-to-back hits %zu and %zu accepted %llu cycles apart", core, n - 1, n,
               (unsigned long long)(h.completion(ids[n]).accept - h.completion(ids[n - 1]).accept));
        break;
      }
    }
  }
}

GCR_TEST(hit_under_miss, "L1 hits return in one cycle while a miss of the same TLB walks") {
  start(h);
  World world(h);
  Context context = world.single(0, kModeSv48);
  uint64_t cached = mapped_page(world, context);
  uint64_t other = mapped_page(world, context);
  issue(h, 0, make_request(context, cached, kLoad));
  issue(h, 0, make_request(context, other, kFetch));
  uint64_t missing = mapped_page(world, context);
  int miss = h.submit(0, make_request(context, missing, kLoad));
  std::vector<int> hits;
  for (int n = 0; n < 10; n++) {
    hits.push_back(h.submit(0, make_request(context, n & 1 ? other : cached,
                                            n & 1 ? kFetch : kLoad)));
  }
  h.drain();
  for (int id : hits) {
    expect_latency(h, id, 1, 1, "hit under miss");
    if (h.completion(id).respond >= h.completion(miss).respond) {
      h.fail("hit answered after the miss it should pass");
    }
  }
  expect_latency(h, miss, 40, 20000, "miss under hits walks");
}

GCR_TEST(two_misses, "two misses outstanding per TLB; three misses and held responses at most") {
  start(h);
  World world(h);
  Context context = world.single(0, kModeSv39);
  uint64_t cached = mapped_page(world, context);
  issue(h, 0, make_request(context, cached, kFetch));
  uint64_t a = mapped_page(world, context), b = mapped_page(world, context),
           c = mapped_page(world, context);
  int id_a = h.submit(0, make_request(context, a, kLoad));
  int id_b = h.submit(0, make_request(context, b, kStore));
  int fetch = h.submit(0, make_request(context, cached, kFetch));
  int id_c = h.submit(0, make_request(context, c, kLoad));
  // while both data misses are outstanding the data TLB refuses and the
  // instruction TLB still answers
  h.drain();
  const Completion& ca = h.completion(id_a);
  const Completion& cb = h.completion(id_b);
  const Completion& cc = h.completion(id_c);
  if (!(cb.accept < ca.respond)) h.fail("second miss not accepted while the first was outstanding");
  uint64_t first_done = std::min(ca.respond, cb.respond);
  // the MSHR frees when the L2 response reaches the L1, one cycle before the core port
  if (cc.accept + 1 < first_done) {
    h.fail("third miss accepted at %llu while two were outstanding until %llu",
           (unsigned long long)cc.accept, (unsigned long long)first_done);
  }
  expect_latency(h, fetch, 1, 1, "fetch hit while the data TLB is full");
  if (h.completion(fetch).accept != cb.accept + 1) h.fail("instruction TLB stalled by the data TLB");

  // held responses: with the response channel held, exactly three misses enter
  CorePort& port = h.cores[1 % Point::ncores];
  port.readiness = Readiness::Hold;
  std::vector<int> ids;
  for (int n = 0; n < 4; n++) {
    ids.push_back(h.submit(port.core, make_request(context, mapped_page(world, context), kLoad)));
  }
  h.run(3000);
  int accepted = 0;
  for (int id : ids) accepted += h.completion(id).accepted;
  if (accepted != 3) h.fail("%d misses accepted with the response channel held, expected 3", accepted);
  port.readiness = Readiness::Always;
  h.drain();
  for (int id : ids) expect_done(h, id, "held miss");
}

GCR_TEST(l1_quota, "reset quota L1_ENTRIES: a full TLB keeps its owner's entries and another domain does not cache") {
  start(h);
  World world(h);
  Context owner = world.single(0, kModeSv39);
  Context other = world.single(1, kModeSv39);
  std::vector<uint64_t> pages;
  for (int n = 0; n < Point::l1_entries; n++) pages.push_back(mapped_page(world, owner));
  for (uint64_t va : pages) issue(h, 0, make_request(owner, va, kLoad));
  for (uint64_t va : pages) {
    int id = issue(h, 0, make_request(owner, va, kLoad));
    expect_latency(h, id, 1, 1, "owner hit in a full L1");
  }
  // the other domain gets L2 hits (its fetch walk filled the L2) but never an L1 entry
  uint64_t page = mapped_page(world, other);
  issue(h, 0, make_request(other, page, kFetch));
  for (int n = 0; n < 4; n++) {
    int id = issue(h, 0, make_request(other, page, kLoad));
    expect_latency(h, id, 7, 7, "other domain served by the L2, not cached in a full L1");
  }
  for (uint64_t va : pages) {
    int id = issue(h, 0, make_request(owner, va, kLoad));
    expect_latency(h, id, 1, 1, "owner entries kept");
  }
  // the owner replaces its own entry
  uint64_t extra = mapped_page(world, owner);
  issue(h, 0, make_request(owner, extra, kLoad));
  int id = issue(h, 0, make_request(owner, extra, kLoad));
  expect_latency(h, id, 1, 1, "owner fill over quota replaces its own entry");
}

GCR_TEST(key_late, "a domain used before its key arrives walks every time; after the key, L2 hits") {
  start(h, Supply::Held);
  World world(h);
  Context context = world.single(0, kModeSv39);
  uint64_t p = mapped_page(world, context);
  uint64_t leaf_p = world.pte_address(context, p, 0);
  issue(h, 0, make_request(context, p, kFetch));
  int id = issue(h, 0, make_request(context, p, kLoad));
  expect_latency(h, id, 40, 20000, "no key: the L2 never hits");
  if (h.axi.reads_of(leaf_p) != 2) {
    h.fail("no key: leaf read %llu times, expected 2", (unsigned long long)h.axi.reads_of(leaf_p));
  }
  id = issue(h, 0, make_request(context, p, kLoad));
  expect_latency(h, id, 1, 1, "no key: the L1 caches as usual");
  if (!h.idle()) h.fail("traffic left before the key");

  h.entropy.supply = Supply::Always;
  h.wait_for_key(0);
  uint64_t q = mapped_page(world, context);
  uint64_t leaf_q = world.pte_address(context, q, 0);
  int core = 1 % Point::ncores;
  issue(h, core, make_request(context, q, kFetch));
  id = issue(h, core, make_request(context, q, kLoad));
  expect_latency(h, id, 7, 7, "keyed: L2 hit");
  if (h.axi.reads_of(leaf_q) != 1) h.fail("keyed: leaf read %llu times", (unsigned long long)h.axi.reads_of(leaf_q));
  // p was never filled into the L2
  int other = 1 % Point::ncores;
  id = issue(h, other, make_request(context, p, kStore));
  expect_latency(h, id, 40, 20000, "page walked before the key is not in the L2");
  id = issue(h, other, make_request(context, p, kFetch));
  expect_latency(h, id, 7, 7, "page filled after the key");
}

GCR_TEST(perf_l2_latency, "measured: L2 hit latency after the L1 miss (target 6, response 7 cycles after acceptance)") {
  start(h);
  World world(h);
  Context context = world.single(0, kModeSv39);
  uint64_t low = ~0ull, high = 0;
  for (int n = 0; n < 32; n++) {
    uint64_t va = mapped_page(world, context);
    int core = n % Point::ncores;
    issue(h, core, make_request(context, va, kFetch));
    int id = issue(h, core, make_request(context, va, n & 1 ? kLoad : kStore));
    uint64_t latency = h.completion(id).latency();
    low = std::min(low, latency);
    high = std::max(high, latency);
  }
  std::printf("MEASURE l2_hit_latency_after_l1_miss min %llu max %llu cycles (target 6); "
              "response %llu cycles after acceptance (target 7)\n",
              (unsigned long long)(low - 1), (unsigned long long)(high - 1),
              (unsigned long long)high);
  if (high > 7) h.fail("L2 hit latency target missed: %llu cycles after acceptance, target 7",
                       (unsigned long long)high);
}

GCR_TEST(perf_l2_throughput, "measured: L2 lookups per cycle, every core interleaving fetch and data to L2-resident pages (target 3.2 at default)") {
  start(h);
  World world(h);
  Context context = world.single(0, kModeSv39);
  // pages spread so that no set holds more than its ways
  int page_count = Point::l2_entries / 2;
  std::vector<uint64_t> pages;
  std::map<uint32_t, int> per_set;
  while ((int)pages.size() < page_count) {
    uint64_t va = world.fresh_va(context, 0);
    BankSet where = h.index_of(make_request(context, va, kLoad));
    uint32_t slot = (where.bank << 9) | where.set;
    if (per_set[slot] >= Point::l2_ways) continue;
    per_set[slot]++;
    world.map(context, va, 0, world.fresh_ppn(0), kGood | kRwx);
    pages.push_back(va);
  }
  // walk every page once, with short memory latency to save time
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
      // alternate, taking whichever TLB can accept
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
  uint64_t lookups = 0, l1_hits = 0;
  for (const Completion& c : h.completions()) {
    if (!c.done || c.accept < window_start || c.accept >= window_start + window) continue;
    if (c.latency() >= 5) {
      lookups++;
    } else {
      l1_hits++;
    }
  }
  double rate = (double)lookups / (double)window;
  std::printf("MEASURE l2_lookups_per_cycle %.3f (target 3.2 at the default size) over %llu cycles, "
              "%llu L1 hits, %llu walk reads during the window\n",
              rate, (unsigned long long)window, (unsigned long long)l1_hits,
              (unsigned long long)(h.axi.total_reads - reads_before));
  if (h.axi.total_reads != reads_before) {
    h.fail("resident pages walked again during the measurement (%llu reads)",
           (unsigned long long)(h.axi.total_reads - reads_before));
  }
  if (Point::is_default() && rate < 3.2) {
    h.fail("L2 throughput target missed: %.3f lookups per cycle, target 3.2", rate);
  }
}

GCR_TEST(index_collision, "pages that the keyed index puts in one set evict each other; others stay") {
  start(h);
  World world(h);
  // a set that an earlier domain filled has no way left for a later one
  std::vector<BankSet> full_sets;
  for (uint32_t domain : {0u, (uint32_t)Point::ndomains - 1}) {
    Context context = world.single(domain, kModeSv39);
    int ways = Point::l2_ways;
    // target set from the first page; then more pages of that set and some of others
    std::vector<uint64_t> same, control;
    BankSet target;
    bool have_target = false;
    for (int tries = 0; tries < 200000 && ((int)same.size() < 2 * ways || (int)control.size() < ways);
         tries++) {
      uint64_t va = (h.random() & ((1ull << 38) - 1)) & ~0xfffull;
      BankSet where = h.index_of(make_request(context, va, kLoad));
      bool full = false;
      for (const BankSet& set : full_sets) full |= set.bank == where.bank && set.set == where.set;
      if (full) continue;
      if (!have_target) {
        target = where;
        have_target = true;
      }
      bool hit = where.bank == target.bank && where.set == target.set;
      if (hit && (int)same.size() < 2 * ways) {
        world.reserve(context, va, 0);
        same.push_back(va);
      } else if (!hit && where.bank != target.bank && (int)control.size() < ways) {
        world.reserve(context, va, 0);
        control.push_back(va);
      } else {
        continue;
      }
      world.map(context, va, 0, world.fresh_ppn(0), kGood | kRwx);
    }
    if ((int)same.size() < 2 * ways) {
      h.fail("could not find %d pages of one set", 2 * ways);
      return;
    }
    full_sets.push_back(target);
    int filler = 0, prober = 1 % Point::ncores;
    for (int n = 0; n < ways; n++) issue(h, filler, make_request(context, same[n], kFetch));
    for (uint64_t va : control) issue(h, filler, make_request(context, va, kFetch));
    for (int n = ways; n < 2 * ways; n++) issue(h, filler, make_request(context, same[n], kFetch));
    int misplaced = 0;
    for (int n = ways; n < 2 * ways; n++) {
      int id = issue(h, prober, make_request(context, same[n], kLoad));
      if (h.completion(id).latency() != 7) misplaced++;
    }
    for (uint64_t va : control) {
      int id = issue(h, prober, make_request(context, va, kLoad));
      expect_latency(h, id, 7, 7, "page of another bank stays in the L2");
    }
    int survivors = 0;
    for (int n = 0; n < ways; n++) {
      int id = issue(h, prober, make_request(context, same[n], kLoad));
      if (h.completion(id).latency() < 40) survivors++;
    }
    if (misplaced || survivors) {
      h.fail("domain %u bank %u set %u: %d of the last %d fills missing, %d of the first %d "
             "survived %d later fills of the same set (keyed index or replacement disagrees)",
             domain, target.bank, target.set, misplaced, ways, survivors, ways, ways);
    }
  }
}
