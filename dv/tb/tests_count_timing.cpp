#include <algorithm>
#include <cstdio>
#include <functional>
#include <vector>

#include "apb.h"
#include "fence_support.h"
#include "harness.h"
#include "test_support.h"

using namespace gcr;

namespace {

constexpr uint64_t kFlushCycles = 32;
constexpr uint64_t kCounterDelay = 3;

// cycles in which one counted event can have happened; first == last where the
// ports show the event cycle
struct Window {
  int kind;
  uint64_t first;
  uint64_t last;
};

struct CounterRead {
  int kind;
  uint64_t setup;
  uint32_t value;
};

struct TimingCheck {
  Harness& h;
  Registers& r;
  uint32_t domain;
  uint32_t base[kCounterKinds] = {};
  std::vector<CounterRead> reads;
  std::vector<Window> events;
  // counters whose event count is not known, only that every event lies in a window
  std::vector<Window> uncounted;
  int edge_before[kCounterKinds] = {};
  int edge_at[kCounterKinds] = {};

  void read_base() {
    r.settle();
    for (int k = 0; k < kCounterKinds; k++) base[k] = read(k, false);
    reads.clear();
    events.clear();
    uncounted.clear();
  }

  uint32_t read(int kind, bool keep = true) {
    ApbResult result = r.apb.read(reg_count(domain, kind));
    if (result.error) h.fail("%s counter read returned PSLVERR", counter_name(kind));
    if (keep) reads.push_back(CounterRead{kind, result.setup, result.data});
    return result.data;
  }

  // read the given counters in turn until `done`, with a random idle cycle between
  // reads so that setup phases fall on both parities of the event cycles
  void poll(const std::vector<int>& kinds, const std::function<bool()>& done, uint64_t limit,
            const char* what) {
    uint64_t end = h.now + limit;
    size_t turn = 0;
    while (!done()) {
      if (h.now > end) {
        h.fail("%s: timeout", what);
        return;
      }
      if (h.random() & 1) h.step();
      read(kinds[turn++ % kinds.size()]);
    }
  }

  void check(const char* what) {
    auto unknown_count = [&](int kind) {
      for (const Window& window : uncounted) {
        if (window.kind == kind) return true;
      }
      return false;
    };
    for (const CounterRead& read : reads) {
      if (unknown_count(read.kind)) continue;
      uint64_t seen_by = read.setup - kCounterDelay;
      uint32_t must = 0, may = 0;
      for (const Window& event : events) {
        if (event.kind != read.kind) continue;
        must += event.last <= seen_by;
        may += event.first <= seen_by;
        if (event.first == event.last) {
          edge_before[read.kind] += read.setup + 1 == event.first + kCounterDelay;
          edge_at[read.kind] += read.setup == event.first + kCounterDelay;
        }
      }
      uint32_t delta = read.value - base[read.kind];
      if (delta < must || delta > may) {
        h.fail("%s: %s counter read set up in %llu shows %u events, expected %u to %u", what,
               counter_name(read.kind), (unsigned long long)read.setup, delta, must, may);
      }
    }
    // with an unknown count, a read before the first window shows none and a read after
    // the last shows all, and the count never falls
    for (const Window& window : uncounted) {
      uint32_t last_value = base[window.kind];
      uint32_t final_value = 0;
      for (const CounterRead& read : reads) {
        if (read.kind == window.kind) final_value = read.value;
      }
      for (const CounterRead& read : reads) {
        if (read.kind != window.kind) continue;
        uint64_t seen_by = read.setup - kCounterDelay;
        if (seen_by < window.first && read.value != base[window.kind]) {
          h.fail("%s: %s counter read set up in %llu shows %u events before the first could "
                 "happen in %llu", what, counter_name(window.kind), (unsigned long long)read.setup,
                 read.value - base[window.kind], (unsigned long long)window.first);
        }
        if (seen_by >= window.last && read.value != final_value) {
          h.fail("%s: %s counter read set up in %llu shows %u, after the last event in %llu the "
                 "counter reads %u", what, counter_name(window.kind), (unsigned long long)read.setup,
                 read.value - base[window.kind], (unsigned long long)window.last,
                 final_value - base[window.kind]);
        }
        if (read.value - base[window.kind] < last_value - base[window.kind]) {
          h.fail("%s: %s counter fell from %u to %u", what, counter_name(window.kind), last_value,
                 read.value);
        }
        last_value = read.value;
      }
    }
    // every counter after the phase: the events counted, nothing else
    r.settle();
    for (int k = 0; k < kCounterKinds; k++) {
      bool unknown = false;
      for (const Window& window : uncounted) unknown = unknown || window.kind == k;
      uint32_t expected = 0;
      for (const Window& event : events) expected += event.kind == k;
      uint32_t delta = read(k, false) - base[k];
      if (unknown) {
        if (delta == 0) h.fail("%s: %s counter did not move", what, counter_name(k));
      } else if (delta != expected) {
        h.fail("%s: %s counter moved by %u after the phase, expected %u", what, counter_name(k),
               delta, expected);
      }
    }
  }

  void report() {
    std::string text;
    for (int k = 0; k < kCounterKinds; k++) {
      char item[64];
      std::snprintf(item, sizeof(item), " %s %d/%d", counter_name(k), edge_before[k], edge_at[k]);
      text += item;
    }
    h.note("reads set up in t+2 and t+3 of an exact event cycle t:%s", text.c_str());
    for (int k : exact_kinds) {
      if (!edge_before[k] || !edge_at[k]) {
        h.fail("stimulus: no %s counter read was set up in both t+2 and t+3 of an event", counter_name(k));
      }
    }
  }
  std::vector<int> exact_kinds = {kCountPteRead, kCountWalkFault, kCountOverrun, kCountFence};
};

uint64_t first_read_of(const Harness& h, uint64_t address, uint64_t after) {
  for (const AxiRead& read : h.axi.log) {
    if (read.address == address && read.accept >= after) return read.accept;
  }
  return ~0ull;
}

uint64_t last_return_before(const Harness& h, uint32_t id, uint64_t after, uint64_t before) {
  uint64_t last = 0;
  for (const AxiRead& read : h.axi.return_log) {
    if (read.id == id && read.returned >= after && read.returned < before) {
      last = std::max(last, read.returned);
    }
  }
  return last;
}

// data reads of the busiest cores only, so that no bank's miss table fills
int quiet_cores() { return std::min(Point::ncores, 4); }

bool all_done(Harness& h, const std::vector<int>& ids) {
  for (int id : ids) {
    if (!h.completion(id).done) return false;
  }
  return true;
}

// the walk-fault and overrun phases are left out when `l1_events` is clear
void count_timing(Harness& h, bool l1_events) {
  start(h);
  Registers r(h);
  World world(h);
  PagePicker picker(h, world);
  uint32_t d = Point::ndomains - 1;
  Context context = world.single(d, kModeSv48);
  h.axi.arready_probability = 1.0;
  h.axi.keep_log = true;
  TimingCheck check{h, r, d};
  r.set_l1_quota(d, 0);
  h.run(kFlushCycles);
  int lanes = quiet_cores();

  // walks and PTE reads; a walk starts after the L1 miss and no later than its root
  // read, and its lookup ends in the same window
  std::vector<uint64_t> resident;
  for (int round = 0; round < 3; round++) {
    check.read_base();
    uint64_t begin = h.now;
    std::vector<int> ids;
    std::vector<uint64_t> roots;
    for (int n = 0; n < 6; n++) {
      uint64_t va = picker.mapped(context);
      resident.push_back(va);
      roots.push_back(world.pte_address(context, va, 3));
      ids.push_back(h.submit(n % lanes, make_request(context, va, kLoad), h.now + 5 * n));
    }
    check.poll({kCountPteRead, kCountWalk, kCountLookup}, [&] { return all_done(h, ids); }, 20000,
               "walks");
    for (size_t n = 0; n < ids.size(); n++) {
      const Completion& c = h.completion(ids[n]);
      uint64_t root = first_read_of(h, roots[n], c.accept);
      check.events.push_back(Window{kCountWalk, c.accept + 1, root});
      check.events.push_back(Window{kCountLookup, c.accept + 1, root});
    }
    for (const AxiRead& read : h.axi.log) {
      if (read.accept >= begin) check.events.push_back(Window{kCountPteRead, read.accept, read.accept});
    }
    check.check("walks");
  }

  // L2 hits: the lookup ends after the L1 miss and before the response
  {
    check.read_base();
    std::vector<int> ids;
    for (int n = 0; n < 24; n++) {
      ids.push_back(h.submit(n % lanes, make_request(context, resident[n % resident.size()] + 8 * n, kLoad),
                             h.now + 3 * n + h.random() % 3));
    }
    check.poll({kCountLookup, kCountL2Hit}, [&] { return all_done(h, ids); }, 20000, "L2 hits");
    for (int id : ids) {
      const Completion& c = h.completion(id);
      if (c.latency() != 7) h.note("L2 hit answered after %llu cycles", (unsigned long long)c.latency());
      check.events.push_back(Window{kCountLookup, c.accept + 1, c.respond - 1});
      check.events.push_back(Window{kCountL2Hit, c.accept + 1, c.respond - 1});
    }
    check.check("L2 hits");
  }

  // fills dropped with a zero way mask: after the leaf returns and before the response
  {
    r.set_way_mask(d, 0);
    h.run(kFlushCycles);
    check.read_base();
    uint64_t begin = h.now;
    std::vector<int> ids;
    std::vector<uint64_t> roots;
    for (int n = 0; n < 4; n++) {
      uint64_t va = picker.mapped(context);
      roots.push_back(world.pte_address(context, va, 3));
      ids.push_back(h.submit(n % lanes, make_request(context, va, kLoad), h.now + 7 * n));
    }
    check.poll({kCountFillDropped, kCountLookup}, [&] { return all_done(h, ids); }, 20000,
               "dropped fills");
    for (size_t n = 0; n < ids.size(); n++) {
      const Completion& c = h.completion(ids[n]);
      uint64_t root = first_read_of(h, roots[n], c.accept);
      uint32_t walker = 0;
      for (const AxiRead& read : h.axi.log) {
        if (read.address == roots[n] && read.accept == root) walker = read.id;
      }
      uint64_t leaf = last_return_before(h, walker, root, c.respond);
      check.events.push_back(Window{kCountWalk, c.accept + 1, root});
      check.events.push_back(Window{kCountLookup, c.accept + 1, root});
      check.events.push_back(Window{kCountFillDropped, leaf + 1, c.respond - 1});
    }
    for (const AxiRead& read : h.axi.log) {
      if (read.accept >= begin) check.events.push_back(Window{kCountPteRead, read.accept, read.accept});
    }
    check.check("dropped fills");
    r.set_way_mask(d, (1u << Point::l2_ways) - 1);
    h.run(kFlushCycles);
  }

  // walk faults: an invalid leaf, one record per request, in the cycle before the
  // response is valid; one request per core at a time, so nothing competes for the
  // L1 response path
  for (int round = 0; l1_events && round < (12 + lanes - 1) / lanes; round++) {
    check.read_base();
    uint64_t begin = h.now;
    std::vector<int> ids;
    std::vector<uint64_t> roots;
    for (int n = 0; n < lanes; n++) {
      uint64_t va = picker.fresh_root(context);
      world.write_pte(context, va, 0, make_pte(world.fresh_ppn(0), kRwx | kPteA));
      roots.push_back(world.pte_address(context, va, 3));
      ids.push_back(h.submit(n, make_request(context, va, n & 1 ? kFetch : kLoad), h.now + 9 * n));
    }
    check.poll({kCountWalkFault}, [&] { return all_done(h, ids); }, 20000,
               "walk faults");
    for (size_t n = 0; n < ids.size(); n++) {
      const Completion& c = h.completion(ids[n]);
      if (!c.seen.fault) h.fail("walk faults: request %zu was not answered with a fault", n);
      uint64_t root = first_read_of(h, roots[n], c.accept);
      check.events.push_back(Window{kCountWalk, c.accept + 1, root});
      check.events.push_back(Window{kCountLookup, c.accept + 1, root});
      check.events.push_back(Window{kCountWalkFault, c.respond - 1, c.respond - 1});
    }
    for (const AxiRead& read : h.axi.log) {
      if (read.accept >= begin) check.events.push_back(Window{kCountPteRead, read.accept, read.accept});
    }
    check.check("walk faults");
    while (true) {
      ApbResult status = r.apb.read(kRegFqStatus);
      if ((status.data & GCR_FQ_STATUS_COUNT_MASK) == 0) break;
      r.apb.write(kRegFqPop, 1);
    }
  }

  // overruns: with a deadline of 1 every paced response is late, and the event is in
  // the cycle in which the response leaves the core port
  if (l1_events) {
    r.set_ct(d, true, 1);
    check.read_base();
    uint64_t begin = h.now;
    std::vector<int> ids;
    std::vector<uint64_t> roots;
    for (int n = 0; n < 12; n++) {
      uint64_t va = picker.mapped(context);
      roots.push_back(world.pte_address(context, va, 3));
      ids.push_back(h.submit(n % lanes, make_request(context, va, kLoad), h.now + 11 * n));
    }
    check.poll({kCountOverrun}, [&] { return all_done(h, ids); }, 20000, "overruns");
    for (size_t n = 0; n < ids.size(); n++) {
      const Completion& c = h.completion(ids[n]);
      uint64_t root = first_read_of(h, roots[n], c.accept);
      check.events.push_back(Window{kCountWalk, c.accept + 1, root});
      check.events.push_back(Window{kCountLookup, c.accept + 1, root});
      check.events.push_back(Window{kCountOverrun, c.respond, c.respond});
    }
    for (const AxiRead& read : h.axi.log) {
      if (read.accept >= begin) check.events.push_back(Window{kCountPteRead, read.accept, read.accept});
    }
    check.check("overruns");
    r.set_ct(d, false, 0);
  }

  // retries: one bank's miss table held full by slow walks of another domain; the
  // retry of the next miss to that bank lies between its L1 miss and its response
  if (4 * Point::ncores > 8 && Point::ndomains > 1) {
    uint32_t x = 0;
    Context blocker = world.single(x, kModeSv39);
    r.set_l1_quota(x, 0);
    h.run(kFlushCycles);
    fixed_memory(h, 150, false);
    int bank = (int)(h.random() % 4);
    check.read_base();
    std::vector<int> blocking;
    for (int n = 0; n < 8; n++) {
      uint64_t va = picker.mapped(blocker, bank, Point::l2_ways);
      int access = (n / Point::ncores) % 2 ? kFetch : kLoad;
      blocking.push_back(h.submit(n % Point::ncores, make_request(blocker, va, access), h.now));
    }
    h.run_until([&] {
      for (int id : blocking) {
        if (!h.completion(id).accepted) return false;
      }
      return true;
    }, 2000, "blocking misses accepted");
    h.run(20);
    // a core with a free data TLB miss place
    int core = std::min(Point::ncores - 1, 8 / 2);
    for (int c = 0; c < Point::ncores; c++) {
      int held = 0;
      for (int id : blocking) held += h.completion(id).core == c && h.completion(id).request.access != kFetch;
      if (held < 2) core = c;
    }
    uint64_t va = picker.mapped(context, bank, Point::l2_ways);
    int id = h.submit(core, make_request(context, va, kLoad), h.now);
    check.poll({kCountRetry, kCountLookup}, [&] { return h.completion(id).done; }, 40000, "retry");
    h.drain();
    const Completion& c = h.completion(id);
    check.uncounted.push_back(Window{kCountRetry, c.accept + 1, c.respond - 1});
    check.uncounted.push_back(Window{kCountLookup, c.accept + 1, c.respond - 1});
    check.uncounted.push_back(Window{kCountWalk, c.accept + 1, c.respond - 1});
    check.uncounted.push_back(Window{kCountPteRead, c.accept + 1, c.respond - 1});
    check.check("retry");
    h.axi.latency_min = 40;
    h.axi.latency_max = 200;
  } else {
    h.note("retry: skipped, %d cores cannot hold a bank's eight miss entries and one more miss",
           Point::ncores);
  }

  // fences: counted in their handshake cycle for the issuing domain
  {
    check.read_base();
    uint64_t begin = h.now;
    int planned = 0;
    for (int round = 0; round < 12; round++) {
      for (int c = 0; c < Point::ncores; c++) {
        if (h.random() % 3 == 0) continue;
        FenceRequest fence;
        fence.type = (int)(h.random() % 3);
        fence.domain = h.random() & 1 ? d : (uint32_t)(h.random() % Point::ndomains);
        fence.domain_only = true;
        h.submit_fence(c, fence, h.now + 3 * round + (h.random() & 1));
        planned++;
      }
    }
    check.poll({kCountFence}, [&] { return h.fences_idle(); }, 20000, "fences");
    for (const FenceRecord& record : h.fence_log) {
      if (record.accept >= begin && record.request.domain == d) {
        check.events.push_back(Window{kCountFence, record.accept, record.accept});
      }
    }
    h.note("fences: %d planned, %zu of domain %u", planned, check.events.size(), d);
    check.check("fences");
  }
  if (!l1_events) check.exact_kinds = {kCountPteRead, kCountFence};
  check.report();
}

}  // namespace

GCR_TEST(count_timing, "every counter: an event in cycle t is in every counter read set up in t+3 or later and in no earlier one") {
  count_timing(h, true);
}

GCR_TEST(count_timing_seven, "the seven counters not raised by the L1 TLBs: an event in cycle t is in every counter read set up in t+3 or later and in no earlier one") {
  count_timing(h, false);
}
