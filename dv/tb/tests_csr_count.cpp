#include <algorithm>
#include <cstdio>
#include <map>

#include "apb.h"
#include "harness.h"
#include "port_bits.h"
#include "test_support.h"

using namespace gcr;

namespace {

// cores used where at most eight misses may be outstanding, so that no bank's
// miss table can fill: two data-TLB misses per core
int quiet_cores() { return std::min(Point::ncores, 4); }

// a domain flush requested by a register write is applied in a later cycle
// that the specification does not bound; the tests wait this long
constexpr uint64_t kFlushCycles = 32;

// counts of one request that reached the L2, from the model outcome and what
// the request was expected to find there
void count_request(Registers& r, const Completion& c, bool l2_hit, bool fill_dropped) {
  uint32_t d = c.request.domain;
  if (!c.done) return;
  const Outcome& model = model_outcome(r.h, c);
  r.model.count(d, kCountLookup);
  if (l2_hit) {
    r.model.count(d, kCountL2Hit);
    return;
  }
  r.model.count(d, kCountWalk);
  r.model.count(d, kCountPteRead, model.reads.size());
  if (model.fault) {
    r.model.count(d, kCountWalkFault);
    r.model.record_fault(fault_record(c));
  } else if (fill_dropped) {
    r.model.count(d, kCountFillDropped);
  }
}

void wait_all(Harness& h, const std::vector<int>& ids) {
  h.drain(400000);
  for (int id : ids) expect_done(h, id, "counted request");
}

// a leaf at the root level: the walk reads one PTE and leaves nothing in a walk cache
uint64_t root_leaf(Harness& h, World& world, PagePicker& picker, Context& context) {
  uint64_t va = picker.fresh_root(context);
  int top = context.s1mode == kModeSv48 ? 3 : 2;
  va &= ~((1ull << (12 + 9 * top)) - 1);
  world.map(context, va, top, world.fresh_ppn(top), kGood | kRwx);
  (void)h;
  return va;
}

}  // namespace

GCR_TEST(count_kinds, "every counter of every domain against the model: lookups, L2 hits, walks, PTE reads, walk faults, fills dropped") {
  start(h);
  Registers r(h);
  r.sync_keys_from_entropy();
  r.expect_counters("after reset");
  World world(h);
  PagePicker picker(h, world);
  // every request of these domains reaches the L2
  for (int d = 0; d < Point::ndomains; d++) r.set_l1_quota(d, 0);
  h.run(kFlushCycles);
  std::vector<Context> contexts;
  for (int d = 0; d < Point::ndomains; d++) {
    contexts.push_back(world.single(d, d & 1 ? kModeSv48 : kModeSv39));
  }
  uint64_t reads_before = h.axi.total_reads;
  int lanes = quiet_cores();

  // first touch: good pages walk and fill, fault pages walk and fault
  std::vector<uint64_t> good[16];
  std::vector<int> first, faults;
  for (int d = 0; d < Point::ndomains; d++) {
    Context& context = contexts[d];
    int pages = 2 + d % 3;
    for (int n = 0; n < pages; n++) {
      uint64_t va = picker.mapped(context, -1, 1);
      good[d].push_back(va);
      first.push_back(h.submit(d % lanes, make_request(context, va + 8 * n, kLoad)));
    }
    // a 2 MiB page, for the superpage array
    uint64_t big = picker.fresh_root(context) & ~((1ull << 21) - 1);
    world.map(context, big, 1, world.fresh_ppn(1), kGood | kRwx);
    good[d].push_back(big + 0x3000);
    first.push_back(h.submit(d % lanes, make_request(context, big + 0x3000, kLoad)));
    for (int n = 0; n < 1 + d % 2; n++) {
      uint64_t va = picker.fresh_root(context);
      if (n == 1) world.write_pte(context, va, 0, make_pte(world.fresh_ppn(0), kPteR | kPteA));
      faults.push_back(h.submit(d % lanes, make_request(context, va, n ? kStore : kLoad)));
    }
  }
  wait_all(h, first);
  wait_all(h, faults);
  for (int id : first) count_request(r, h.completion(id), false, false);
  for (int id : faults) count_request(r, h.completion(id), false, false);
  r.expect_counters("after first touch");

  // second touch: L2 hits
  std::vector<int> second;
  for (int d = 0; d < Point::ndomains; d++) {
    for (uint64_t va : good[d]) second.push_back(h.submit((d + 1) % lanes, make_request(contexts[d], va, kLoad)));
  }
  wait_all(h, second);
  for (int id : second) {
    expect_latency(h, id, 7, 40, "second touch is an L2 hit");
    count_request(r, h.completion(id), true, false);
  }
  r.expect_counters("after L2 hits");

  // way mask zero in every other domain: each touch walks and its fill is dropped
  for (int d = 1; d < Point::ndomains; d += 2) r.set_way_mask(d, 0);
  h.run(kFlushCycles);
  std::vector<uint64_t> leaves[16];
  for (int d = 1; d < Point::ndomains; d += 2) {
    for (int n = 0; n < 2; n++) leaves[d].push_back(root_leaf(h, world, picker, contexts[d]));
  }
  for (int round = 0; round < 2; round++) {
    std::vector<int> ids;
    for (int d = 1; d < Point::ndomains; d += 2) {
      for (uint64_t va : leaves[d]) ids.push_back(h.submit(d % lanes, make_request(contexts[d], va + 0x40, kLoad)));
    }
    wait_all(h, ids);
    for (int id : ids) count_request(r, h.completion(id), false, true);
  }
  r.expect_counters("after dropped fills");
  uint64_t reads_model = 0;
  for (int d = 0; d < Point::ndomains; d++) reads_model += r.model.counter(d, kCountPteRead);
  if (h.axi.total_reads - reads_before != reads_model) {
    h.fail("AXI carried %llu PTE reads, the model %llu", (unsigned long long)(h.axi.total_reads - reads_before),
           (unsigned long long)reads_model);
  }
}

GCR_TEST(count_four_lookups, "lookups and L2 hits of one domain when every bank takes a lookup in the same cycle") {
  start(h);
  Registers r(h);
  World world(h);
  PagePicker picker(h, world);
  uint32_t x = 0, y = 1 % Point::ndomains;
  r.set_l1_quota(x, 0);
  r.set_l1_quota(y, 0);
  h.run(kFlushCycles);
  Context cx = world.single(x, kModeSv39);
  Context cy = world.single(y, kModeSv39);
  const int per_bank = 8;
  std::vector<uint64_t> pages[2][4];
  std::vector<int> warm;
  int lanes = quiet_cores();
  for (int k = 0; k < 2; k++) {
    Context& context = k ? cy : cx;
    for (int bank = 0; bank < 4; bank++) {
      for (int n = 0; n < per_bank; n++) {
        uint64_t va = picker.mapped(context, bank, 1);
        pages[k][bank].push_back(va);
        warm.push_back(h.submit((int)(warm.size() % lanes), make_request(context, va, kLoad)));
      }
    }
  }
  wait_all(h, warm);
  for (int id : warm) count_request(r, h.completion(id), false, false);
  uint64_t reads_before = h.axi.total_reads;

  for (int phase = 0; phase < 2; phase++) {
    // phase 0: every core in domain x; phase 1: cores alternate between x and y
    std::vector<int> turn(Point::ncores, 0);
    std::vector<unsigned> type(Point::ncores, 0);
    size_t first_id = h.completions().size();
    for (CorePort& port : h.cores) {
      port.pick_by_ready = true;
      port.source = [&, phase](int core, unsigned ready, Request& request) {
        if (!ready) return false;
        unsigned want = type[core] ^ 1;
        if (!(ready & (1u << want))) want ^= 1;
        type[core] = want;
        int k = phase == 1 ? core & 1 : 0;
        const std::vector<uint64_t>& list = pages[k][core % 4];
        uint64_t va = list[turn[core]++ % list.size()];
        request = make_request(k ? cy : cx, va + 8 * (h.random() % 512), want ? kLoad : kFetch);
        return true;
      };
    }
    h.run(1500);
    for (CorePort& port : h.cores) {
      port.source = nullptr;
      port.pick_by_ready = false;
    }
    h.drain();
    std::map<uint64_t, std::map<uint32_t, unsigned>> banks_at;  // cycle -> domain -> banks
    for (size_t id = first_id; id < h.completions().size(); id++) {
      const Completion& c = h.completion((int)id);
      if (!c.done) continue;
      count_request(r, c, true, false);
      banks_at[c.accept][c.request.domain] |= 1u << h.index_of(c.request).bank;
    }
    int most = 0;
    for (const auto& cycle : banks_at) {
      for (const auto& domain : cycle.second) most = std::max(most, __builtin_popcount(domain.second));
    }
    std::printf("MEASURE count_same_domain_banks_per_cycle phase %d %d (4 needs at least 4 cores)\n", phase, most);
    if (phase == 0 && Point::ncores >= 4 && most < 4) {
      h.fail("stimulus: no cycle accepted L1 misses of one domain to all four banks");
    }
    r.expect_counters(phase ? "two domains on all banks" : "one domain on all banks");
  }
  if (h.axi.total_reads != reads_before) {
    h.fail("resident pages walked again (%llu reads)", (unsigned long long)(h.axi.total_reads - reads_before));
  }
}

GCR_TEST(count_retry, "retries when one bank's miss table is full: at least the misses beyond its eight entries; each retry is a lookup") {
  start(h);
  Registers r(h);
  World world(h);
  PagePicker picker(h, world);
  uint32_t x = Point::ndomains - 1;
  Context context = world.single(x, kModeSv39);
  r.set_l1_quota(x, 0);
  h.run(kFlushCycles);
  h.axi.latency_min = 150;
  h.axi.latency_max = 200;
  int bank = (int)(h.random() % 4);
  std::vector<int> ids;
  for (int c = 0; c < Point::ncores; c++) {
    for (int n = 0; n < 4; n++) {
      uint64_t va = picker.mapped(context, bank, Point::l2_ways);
      ids.push_back(h.submit(c, make_request(context, va, n & 1 ? kLoad : kFetch)));
    }
  }
  wait_all(h, ids);
  int misses = (int)ids.size();
  uint64_t last_accept = 0;
  for (int id : ids) {
    count_request(r, h.completion(id), false, false);
    last_accept = std::max(last_accept, h.completion(id).accept);
  }
  uint64_t first_accept = h.completion(ids[0]).accept;
  h.note("%d misses to bank %d accepted over %llu cycles", misses, bank,
         (unsigned long long)(last_accept - first_accept));
  r.settle();
  for (int k : {kCountL2Hit, kCountWalk, kCountPteRead, kCountFillDropped, kCountWalkFault,
                kCountOverrun, kCountFence}) {
    uint32_t seen = r.apb.read(reg_count(x, k)).data;
    if (seen != r.model.counter(x, k)) {
      h.fail("domain %u %s counter %u, expected %u", x, counter_name(k), seen, r.model.counter(x, k));
    }
  }
  uint32_t retries = r.apb.read(reg_count(x, kCountRetry)).data;
  uint32_t lookups = r.apb.read(reg_count(x, kCountLookup)).data;
  int floor = std::max(0, misses - 8);
  std::printf("MEASURE count_retries %u for %d misses to one bank (at least %d)\n", retries, misses, floor);
  if (misses <= 8 && retries != 0) h.fail("%u retries with %d misses, expected 0", retries, misses);
  if ((int)retries < floor) h.fail("%u retries, expected at least %d", retries, floor);
  if (lookups != (uint32_t)misses + retries) {
    h.fail("%u lookups, expected %d misses plus %u retries", lookups, misses, retries);
  }
  for (int d = 0; d < Point::ndomains; d++) {
    if (d == (int)x) continue;
    for (int k = 0; k < kCounterKinds; k++) {
      uint32_t seen = r.apb.read(reg_count(d, k)).data;
      if (seen != 0) h.fail("domain %d %s counter %u, expected 0", d, counter_name(k), seen);
    }
  }
}

GCR_TEST(count_fence, "fence counter of the issuing domain for every fence type, with and without domain_only") {
  start(h);
  Registers r(h);
  int total = 0;
  for (int n = 0; n < 12; n++) {
    int core = n % Point::ncores;
    FencePort& port = h.fence_ports[core];
    FenceRequest& f = port.current;
    f = FenceRequest();
    f.type = n % 3;
    f.address = h.random() & ((1ull << 39) - 1);
    f.address_valid = (n / 3) & 1;
    f.asid = (uint32_t)h.random() & 0xffff;
    f.asid_valid = (n / 2) & 1;
    f.vmid = (uint32_t)h.random() & 0x3fff;
    f.vmid_valid = n & 1;
    f.domain = (uint32_t)((n * 5) % Point::ndomains);
    f.domain_only = (n / 4) & 1;
    size_t before = h.fence_log.size();
    port.presenting = true;
    if (!h.run_until([&] { return h.fence_log.size() > before; }, 2000, "fence accepted")) {
      port.presenting = false;
      break;
    }
    h.run_until([&] { return h.fence_log.back().done != ~0ull; }, 5000, "fence done");
    r.model.count(f.domain, kCountFence);
    total++;
  }
  h.note("%d fences", total);
  r.expect_counters("fences");
}
