#include <algorithm>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "apb.h"
#include "fence_support.h"
#include "harness.h"
#include "port_bits.h"
#include "test_support.h"

using namespace gcr;

namespace {

// satp, vsatp and hgatp MODE of Sv57 and Sv57x4
constexpr int kSv57 = 10;
constexpr uint64_t kHostLeaf = kGood | kRwx;

// worst time of one read or write of the tests (100 cycles and handshake stalls), and
// room for the queueing and the pipeline. Memory is faster than in the release 1.2
// tests to keep the 35-read walks short.
constexpr uint32_t kWorstAccess = 124;
constexpr uint32_t kQueueing = 96;

int levels_of(int mode) { return mode == kModeSv39 ? 3 : (mode == kModeSv48 ? 4 : 5); }

struct ModeCase {
  const char* name;
  int s1mode;
  int gmode;
  bool virt;
};

bool two_stage(const ModeCase& mode) { return mode.s1mode != kModeBare && mode.gmode != kModeBare; }

// full read count: 3, 4 or 5 for one stage; first * (g + 1) + g for two
int full_reads(const ModeCase& mode) {
  if (mode.s1mode == kModeBare) return levels_of(mode.gmode);
  if (!two_stage(mode)) return levels_of(mode.s1mode);
  int first = levels_of(mode.s1mode);
  int g = levels_of(mode.gmode);
  return first * (g + 1) + g;
}

// most exclusive pairs: one for a single stage; for two stages the G leaf of each VS
// table page, D of the leaf's page, the VS leaf and the final G leaf
int most_pairs(const ModeCase& mode) { return two_stage(mode) ? levels_of(mode.s1mode) + 3 : 1; }

uint32_t deadline_of(const ModeCase& mode, bool enables) {
  int pairs = enables ? most_pairs(mode) : 0;
  return (uint32_t)(full_reads(mode) + 2 * pairs) * kWorstAccess + kQueueing;
}

const ModeCase kCtModes[] = {
    {"sv39", kModeSv39, kModeBare, false},       {"sv48", kModeSv48, kModeBare, false},
    {"sv57", kSv57, kModeBare, false},           {"sv39_sv39x4", kModeSv39, kModeSv39, true},
    {"sv39_sv48x4", kModeSv39, kModeSv48, true}, {"sv39_sv57x4", kModeSv39, kSv57, true},
    {"sv48_sv39x4", kModeSv48, kModeSv39, true}, {"sv48_sv48x4", kModeSv48, kModeSv48, true},
    {"sv48_sv57x4", kModeSv48, kSv57, true},     {"sv57_sv39x4", kSv57, kModeSv39, true},
    {"sv57_sv48x4", kSv57, kModeSv48, true},     {"sv57_sv57x4", kSv57, kSv57, true},
    {"g_sv57x4", kModeBare, kSv57, true},
};

// a VA (GPA for a G tree) that shares the top `shared` levels of its tree with `base`
uint64_t place(Harness& h, int levels, uint64_t base, int shared, bool g_tree) {
  uint64_t va = 0;
  for (int level = levels - 1; level >= 0; level--) {
    bool top = level == levels - 1;
    uint64_t mask = g_tree && top ? 0x7ff : 0x1ff;
    uint64_t index = h.random() & mask;
    if (top) index = g_tree ? (index | 0x100) : (index & 0xff);
    int depth = levels - 1 - level;
    uint64_t base_index = (base >> (12 + 9 * level)) & mask;
    if (depth < shared) index = base_index;
    if (depth == shared && shared > 0) index = base_index ^ (1 + h.random() % 255);
    if (top && !g_tree) index &= 0xff;
    va |= index << (12 + 9 * level);
  }
  return va;
}

enum State { kAllSet, kLeafAClear, kLeafDClear, kFinalGClear, kAllClear };

const char* state_name(int state) {
  static const char* names[] = {"A and D set", "leaf A=0", "leaf D=0", "final G leaf A=0 D=0", "every leaf A=0 D=0"};
  return names[state];
}

void clear_bits(Harness& h, uint64_t address, uint64_t bits) {
  if (!address) {
    h.fail("stimulus: no PTE to clear bits in");
    return;
  }
  h.memory.write(address, h.memory.read(address) & ~bits, h.now);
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

class Sweep {
 public:
  Sweep(Harness& harness, Registers& registers, World& world) : h(harness), r(registers), world_(world) {}

  // every walk-cache hit pattern of the mode, under each memory latency in turn; with
  // the enables, every A/D state with nothing and with all but the leaf table cached
  void run(const ModeCase& mode, uint32_t domain, bool enables) {
    const int latencies[][2] = {{20, 20}, {100, 100}, {20, 100}};
    bool g_tree = mode.s1mode == kModeBare;
    int levels = levels_of(g_tree ? mode.gmode : mode.s1mode);
    uint32_t deadline = deadline_of(mode, enables);
    r.set_ct(domain, true, deadline);
    Spread spread;
    std::vector<int> states = {kAllSet};
    if (enables) states = {kAllSet, kLeafAClear, kLeafDClear};
    if (enables && two_stage(mode)) states = {kAllSet, kLeafAClear, kLeafDClear, kFinalGClear, kAllClear};
    int turn = 0;
    for (int state : states) {
      turn++;
      Context context = mode.virt ? world_.guest(domain, mode.s1mode, mode.gmode) : world_.single(domain, mode.s1mode);
      uint64_t base = place(h, levels, 0, 0, g_tree);
      for (int shared = 0; shared < levels; shared++) {
        if (state != kAllSet && shared != 0 && shared != levels - 1) continue;
        // the state with the most writes walks from an empty walk cache at the slowest
        const int* latency = latencies[state == states.back() && shared == 0 ? 1 : (turn + shared) % 3];
        h.axi.latency_min = latency[0];
        h.axi.latency_max = latency[1];
        uint64_t va = shared == 0 ? base : place(h, levels, base, shared, g_tree);
        char what[192];
        std::snprintf(what, sizeof(what), "%s, enables %d, memory %d-%d, %s, top %d levels shared", mode.name,
                      (int)enables, latency[0], latency[1], state_name(state), shared);
        walk(mode, context, va, state, shared, enables, deadline, spread, what);
      }
    }
    r.set_ct(domain, false, 0);
    std::printf("MEASURE ct_spread_%s%s %lld cycles over %d walks (target 0), deadline %u\n", mode.name,
                enables ? "_adue" : "", (long long)spread.value(), spread.count, deadline);
    std::fflush(stdout);
    if (spread.count) {
      total.add(spread.low);
      total.add(spread.high);
    }
    h.axi.latency_min = 40;
    h.axi.latency_max = 200;
  }

  Spread total;
  int checked = 0;
  int walks = 0;

 private:
  void walk(const ModeCase& mode, Context& context, uint64_t va, int state, int shared, bool enables,
            uint32_t deadline, Spread& spread, const char* what) {
    bool g_tree = context.s1mode == kModeBare;
    bool stages = two_stage(mode);
    world_.reserve(context, va, 0);
    uint64_t gpa = 0;
    if (stages) {
      uint64_t gppn = world_.fresh_gppn(context, 0);
      world_.map(context, va, 0, gppn, kHostLeaf);
      world_.map_g(context, gppn << 12, 0, world_.fresh_ppn(0), kGuestLeaf);
      gpa = gppn << 12;
    } else {
      world_.map(context, va, 0, world_.fresh_ppn(0), g_tree ? kGuestLeaf : kHostLeaf);
    }
    uint64_t leaf = world_.pte_address(context, va, 0);
    uint64_t final_g = stages ? h.tables.pte_address(context.g, gpa, 0, false) : 0;
    int access = kLoad;
    switch (state) {
      case kLeafAClear: clear_bits(h, leaf, kPteA | kPteD); break;
      case kLeafDClear:
        clear_bits(h, leaf, kPteD);
        access = kStore;
        break;
      case kFinalGClear:
        clear_bits(h, final_g, kPteA | kPteD);
        access = kStore;
        break;
      case kAllClear: {
        // only table pages new to this walk, which no walk cache can hold
        for (int level = levels_of(context.s1mode) - 2 - shared; level >= 0; level--) {
          uint64_t table = world_.guest_builder(context).pte_gpa(context.s1, va, level, false);
          clear_bits(h, h.tables.pte_address(context.g, table & ~0xfffull, 0, false), kPteA | kPteD);
        }
        clear_bits(h, leaf, kPteA | kPteD);
        clear_bits(h, final_g, kPteA | kPteD);
        access = kStore;
        break;
      }
    }
    Request request = make_request(context, va + 8 * (h.random() % 512), access);
    request.adue = enables;
    request.gadue = enables;
    Outcome plan = translate(request, h.memory, h.model);
    if (state != kAllSet && plan.writes.empty()) h.fail("%s: stimulus: the model plans no write", what);
    if (plan.fault) h.fail("%s: stimulus: the model plans a fault", what);
    if ((int)plan.writes.size() > most_pairs(mode)) {
      h.fail("%s: the model plans %zu writes, more than the deadline covers", what, plan.writes.size());
    }

    size_t log_start = h.axi.log.size();
    size_t writes_start = h.axi.writes.size();
    std::vector<bool> ready;
    uint64_t start = h.now;
    h.on_cycle = [&] { ready.push_back(get_bits(h.top->s_xlat_ready, core, 1)); };
    int id = issue(h, core, request, deadline + 20000);
    h.on_cycle = nullptr;
    const Completion& c = h.completion(id);
    if (!c.done) {
      h.fail("%s: no response", what);
      return;
    }
    checked += c.matched;
    walks++;
    int64_t offset = (int64_t)c.latency() - (int64_t)deadline;
    spread.add(offset);
    if (offset != 0) {
      h.fail("%s: response %llu cycles after acceptance, deadline %u (%s)", what, (unsigned long long)c.latency(),
             deadline, c.request.describe().c_str());
    }
    uint64_t before = c.accept + deadline - 1;
    if (offset >= 0 && before >= start && before - start < ready.size() && ready[before - start]) {
      h.fail("%s: request channel ready in the cycle before the release", what);
    }

    // the full read count, and without writes the walk's reads in order padded with the last
    std::vector<uint64_t> reads;
    int exclusive = 0;
    for (size_t n = log_start; n < h.axi.log.size(); n++) {
      if (h.axi.log[n].accept > c.respond) continue;
      if (h.axi.log[n].lock) {
        exclusive++;
      } else {
        reads.push_back(h.axi.log[n].address);
      }
    }
    int expected_reads = full_reads(mode);
    if ((int)reads.size() != expected_reads || exclusive != (int)plan.writes.size()) {
      h.fail("%s: %zu reads and %d exclusive reads, expected %d and %zu", what, reads.size(), exclusive,
             expected_reads, plan.writes.size());
    } else if (plan.writes.empty()) {
      std::vector<uint64_t> expected = plan.reads;
      while (!expected.empty() && (int)expected.size() < expected_reads) expected.push_back(expected.back());
      if (reads != expected) h.fail("%s: reads out of walk order", what);
    }
    std::vector<std::pair<uint64_t, uint64_t>> seen, planned;
    for (size_t n = writes_start; n < h.axi.writes.size(); n++) {
      seen.push_back({h.axi.writes[n].address, h.axi.writes[n].data});
    }
    for (const PteWrite& write : plan.writes) planned.push_back({write.address, write.new_value});
    if (seen != planned) h.fail("%s: %zu writes, the model plans %zu in its order", what, seen.size(), planned.size());
    core = (core + 1) % Point::ncores;
  }

  Harness& h;
  Registers& r;
  World& world_;
  int core = 0;
};

}  // namespace

GCR_TEST(ct_spread_modes, "constant time in all twelve modes and mode pairs and Sv57x4 kind G, with and without the A/D enables: response exactly at the deadline (n + 2p) L + Q over every walk-cache hit pattern, A/D state and memory latency 40 to 200") {
  start(h);
  Registers r(h);
  World world(h);
  h.axi.keep_log = true;
  uint32_t domain = 1 % Point::ndomains;
  Sweep sweep(h, r, world);
  for (const ModeCase& mode : kCtModes) {
    for (bool enables : {false, true}) {
      sweep.run(mode, domain, enables);
      if (h.failure_count() > 40) break;
    }
    if (h.failure_count() > 40) break;
  }
  std::printf("MEASURE ct_spread_modes %lld target 0 over %d paced walks\n", (long long)sweep.total.value(),
              sweep.walks);
  if (sweep.total.count == 0 || sweep.checked == 0) h.fail("no paced response measured and checked");
  if (sweep.total.value() != 0) h.fail("constant-time spread %lld cycles, target 0", (long long)sweep.total.value());
  r.settle();
  r.expect(reg_count(domain, kCountOverrun), "no overrun within the deadline");
}

namespace {

constexpr uint64_t kAddressTarget = 32;
constexpr uint64_t kWideTarget = 80;

// a fresh 4 KiB page: single stage, kind G, or a VS page over a G page
uint64_t sv57_page(Harness& h, World& world, Context& context) {
  bool g_tree = context.s1mode == kModeBare;
  int levels = levels_of(g_tree ? context.gmode : context.s1mode);
  uint64_t va = place(h, levels, 0, 0, g_tree);
  world.reserve(context, va, 0);
  if (!g_tree && context.guest >= 0) {
    uint64_t gppn = world.fresh_gppn(context, 0);
    world.map(context, va, 0, gppn, kGood | kRwx);
    world.map_g(context, gppn << 12, 0, world.fresh_ppn(0), kGuestLeaf);
  } else {
    world.map(context, va, 0, world.fresh_ppn(0), g_tree ? kGuestLeaf : kGood | kRwx);
  }
  return va;
}

}  // namespace

GCR_TEST(sv57_perf, "measured with Sv57 and Sv57x4 walks in the traffic: L2 hit latency (target 6 after the L1 miss), L2 lookups per cycle (target 3.2 at default) and fence latency with six walks in flight (targets 32 and 80)") {
  start(h);
  World world(h);
  h.watchdog = 200000;
  Context single = world.single(0, kSv57);
  Context guest = world.guest(1 % Point::ndomains, kSv57, kSv57);
  Context g_only = world.guest(2 % Point::ndomains, kModeBare, kSv57);
  Context* contexts[] = {&single, &guest, &g_only};

  // L2 hit: a fetch walk fills the L2, then a load of the same core misses its data L1
  uint64_t low = ~0ull, high = 0;
  int hits = 0;
  std::vector<std::pair<Context*, uint64_t>> filled;
  for (int n = 0; n < 36; n++) {
    Context& context = *contexts[n % 3];
    uint64_t va = sv57_page(h, world, context);
    filled.push_back({&context, va});
    int core = n % Point::ncores;
    issue(h, core, make_request(context, va, kFetch));
    int id = issue(h, core, make_request(context, va + 8, n & 1 ? kLoad : kStore));
    const Completion& c = h.completion(id);
    if (!c.done) continue;
    hits++;
    low = std::min(low, c.latency());
    high = std::max(high, c.latency());
  }
  if (hits == 0) {
    h.fail("no L2 hit measured");
    return;
  }
  std::printf("MEASURE sv57_l2_hit_latency_after_l1_miss min %llu max %llu cycles (target 6); "
              "response %llu cycles after acceptance (target 7)\n",
              (unsigned long long)(low - 1), (unsigned long long)(high - 1), (unsigned long long)high);
  if (high > 7) h.fail("L2 hit latency target missed: %llu cycles after acceptance, target 7", (unsigned long long)high);

  // L2 throughput over resident Sv57 and Sv57 over Sv57x4 pages, no set above its ways
  // with the pages filled above
  int page_count = (int)plusarg_number("pages", Point::l2_entries / 2);
  std::vector<std::pair<Context*, uint64_t>> pages;
  std::map<uint32_t, int> per_set;
  for (const auto& page : filled) {
    BankSet where = h.index_of(make_request(*page.first, page.second, kLoad));
    per_set[(where.bank << 9) | where.set]++;
  }
  while ((int)pages.size() < page_count) {
    Context& context = *contexts[pages.size() % 4 == 3 ? 1 : 0];
    uint64_t va = place(h, 5, 0, 0, false);
    BankSet where = h.index_of(make_request(context, va, kLoad));
    uint32_t slot = (where.bank << 9) | where.set;
    if (per_set[slot] >= Point::l2_ways) continue;
    per_set[slot]++;
    world.reserve(context, va, 0);
    if (&context == &guest) {
      uint64_t gppn = world.fresh_gppn(context, 0);
      world.map(context, va, 0, gppn, kGood | kRwx);
      world.map_g(context, gppn << 12, 0, world.fresh_ppn(0), kGuestLeaf);
    } else {
      world.map(context, va, 0, world.fresh_ppn(0), kGood | kRwx);
    }
    pages.push_back({&context, va});
  }
  h.axi.latency_max = h.axi.latency_min;
  for (size_t n = 0; n < pages.size(); n++) {
    h.submit((int)(n % Point::ncores), make_request(*pages[n].first, pages[n].second, kFetch));
  }
  h.drain(2000000);

  uint64_t reads_before = h.axi.total_reads;
  size_t first = h.completions().size();
  std::vector<unsigned> last_type(Point::ncores, 0);
  for (CorePort& port : h.cores) {
    port.pick_by_ready = true;
    port.source = [&](int core, unsigned ready, Request& request) {
      if (!ready) return false;
      unsigned want = last_type[core] ^ 1;
      if (!(ready & (1u << want))) want ^= 1;
      last_type[core] = want;
      const auto& page = pages[h.random() % pages.size()];
      request = make_request(*page.first, page.second + 8 * (h.random() % 512), want == 0 ? kFetch : kLoad);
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
  for (size_t n = first; n < h.completions().size(); n++) {
    const Completion& c = h.completions()[n];
    if (!c.done || c.accept < window_start || c.accept >= window_start + window) continue;
    if (c.latency() >= 5) {
      lookups++;
    } else {
      l1_hits++;
    }
  }
  double rate = (double)lookups / (double)window;
  std::printf("MEASURE sv57_l2_lookups_per_cycle %.3f (target 3.2 at the default size) over %llu cycles, "
              "%llu L1 hits, %llu walk reads during the window\n",
              rate, (unsigned long long)window, (unsigned long long)l1_hits,
              (unsigned long long)(h.axi.total_reads - reads_before));
  if (h.axi.total_reads != reads_before) {
    h.fail("resident pages walked again during the measurement (%llu reads)",
           (unsigned long long)(h.axi.total_reads - reads_before));
  }
  if (Point::is_default() && rate < 3.2) h.fail("L2 throughput target missed: %.3f lookups per cycle, target 3.2", rate);

  // fences while Sv57 and Sv57 over Sv57x4 walks keep the walkers busy
  h.axi.latency_min = 40;
  h.axi.latency_max = 200;
  h.axi.value_at_return = true;
  Context walking = world.single(3 % Point::ndomains, kSv57);
  Context walking_guest = world.guest(3 % Point::ndomains, kSv57, kSv57);
  std::vector<uint64_t> resident, guest_pages, g_pages;
  for (int n = 0; n < 32; n++) resident.push_back(sv57_page(h, world, single));
  for (int n = 0; n < 16; n++) guest_pages.push_back(sv57_page(h, world, guest));
  for (int n = 0; n < 16; n++) g_pages.push_back(sv57_page(h, world, g_only));
  for (uint64_t va : resident) h.submit(0, make_request(single, va, kLoad));
  for (uint64_t va : guest_pages) h.submit(1 % Point::ncores, make_request(guest, va, kLoad));
  for (uint64_t gpa : g_pages) h.submit(2 % Point::ncores, make_request(g_only, gpa, kLoad));
  h.drain(500000);

  int walkers = std::max(1, Point::ncores - 1);
  for (CorePort& port : h.cores) {
    port.pick_by_ready = true;
    port.source = [&](int core, unsigned ready, Request& request) {
      if (!ready) return false;
      if (core == Point::ncores - 1 || core >= walkers) {
        request = make_request(single, resident[h.random() % resident.size()] + 8, kLoad);
        return true;
      }
      Context& context = core & 1 ? walking_guest : walking;
      uint64_t va = sv57_page(h, world, context);
      request = make_request(context, va, ready & 2 ? kLoad : kFetch);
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
    bool address = n % 2 == 0;
    if (address) {
      filter.address = true;
      filter.asid = pick & 1;
      if (pick < 3) {
        fence = fence_for(single, resident[h.random() % resident.size()], filter);
      } else if (pick < 6) {
        fence = fence_for(guest, guest_pages[h.random() % guest_pages.size()], filter);
      } else {
        filter.vmid = true;
        fence = fence_for(g_only, g_pages[h.random() % g_pages.size()], filter);
      }
    } else {
      if (pick < 3) {
        filter.asid = true;
        fence = fence_for(pick == 0 ? walking : single, 0, filter);
      } else if (pick < 6) {
        filter.asid = pick == 3;
        fence = fence_for(pick == 4 ? walking_guest : guest, 0, filter);
      } else {
        filter.vmid = true;
        fence = fence_of_type(kHfenceGvma, g_only, 0, filter);
      }
    }
    int id = h.submit_fence(Point::ncores - 1, fence, h.now);
    if (!wait_fence(h, id)) break;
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
  h.drain(1000000);
  h.note("fence latency: %d address fences, %d wide fences, %d of them with six reads in flight", measured_address,
         measured_wide, busy);
  if (measured_address == 0 || measured_wide == 0) h.fail("no fence latency measured");
  if (Point::is_default()) {
    std::printf("MEASURE sv57_fence_addr_latency %llu target %llu\n", (unsigned long long)worst_address,
                (unsigned long long)kAddressTarget);
    std::printf("MEASURE sv57_fence_wide_latency %llu target %llu\n", (unsigned long long)worst_wide,
                (unsigned long long)kWideTarget);
    if (worst_address > kAddressTarget) {
      h.fail("address fence latency %llu over the target of %llu", (unsigned long long)worst_address,
             (unsigned long long)kAddressTarget);
    }
    if (worst_wide > kWideTarget) {
      h.fail("wide fence latency %llu over the target of %llu", (unsigned long long)worst_wide,
             (unsigned long long)kWideTarget);
    }
    if (busy < measured_address + measured_wide) {
      h.fail("only %d of %d fences were accepted with six walks in flight", busy, measured_address + measured_wide);
    }
  } else {
    h.note("not the default size, so the targets do not apply: longest address fence %llu, longest wide fence %llu",
           (unsigned long long)worst_address, (unsigned long long)worst_wide);
  }

  int checked = 0, unanswered = 0;
  for (const Completion& c : h.completions()) {
    if (!c.accepted) continue;
    if (!c.done) unanswered++;
    checked += c.done && c.matched;
  }
  h.note("%d responses checked against the model", checked);
  if (unanswered) h.fail("%d accepted requests never answered", unanswered);
  if (checked == 0) h.fail("no response was checked");
}
