#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <string>

#include "harness.h"
#include "port_bits.h"
#include "test_support.h"

using namespace gcr;

namespace {

// every first-stage mode, and every G-stage mode by the same codes
const int random_modes[3] = {kModeSv57, kModeSv39, kModeSv48};

int random_mode(Harness& h) { return random_modes[h.random() % 3]; }

// address spaces with random pages, faults, bus errors and global pages
struct RandomWorld {
  struct Page {
    uint64_t va;
    int level;
    bool global;
    bool napot = false;  // a 64 KiB range at either stage
  };
  struct Address {
    Context context;
    std::vector<Page> pages;
  };

  Harness& h;
  World world;
  std::vector<Address> spaces;
  bool two_stage = false;
  bool updates = false;  // adue and gadue drawn per request
  uint64_t napot_ranges = 0;
  uint64_t napot_requests = 0;
  // leaves by level (level 3 is 512 GiB, level 4 is 256 TiB), and contexts by mode
  uint64_t leaves_at[5] = {0, 0, 0, 0, 0};
  uint64_t requests_at[5] = {0, 0, 0, 0, 0};
  std::map<std::pair<int, int>, int> mode_pairs;

  RandomWorld(Harness& harness, int domains, int spaces_per_domain, int pages, bool virt = false)
      : h(harness), world(harness), two_stage(virt) {
    std::vector<uint32_t> domain_ids;
    for (int d = 0; d < domains && d < Point::ndomains; d++) {
      domain_ids.push_back((uint32_t)(d * Point::ndomains / domains));
    }
    int guests = 0;
    for (uint32_t domain : domain_ids) {
      size_t first = spaces.size();
      Context guest_root;
      for (int s = 0; s < spaces_per_domain; s++) {
        // the first spaces take every mode in turn, so that each one is drawn
        int mode = spaces.size() < 3 ? random_modes[spaces.size()] : random_mode(h);
        Address space;
        if (!virt) {
          space.context = world.single(domain, mode);
        } else if (s == 0) {
          // the first guests take Sv57x4, Sv39x4 and Sv48x4, the first of them under Sv57
          int g_mode = guests < 3 ? random_modes[guests] : random_mode(h);
          guests++;
          guest_root = world.guest(domain, mode, g_mode);
          space.context = guest_root;
        } else {
          space.context = world.guest_space(guest_root, mode);
        }
        mode_pairs[{space.context.s1mode, space.context.gmode}]++;
        spaces.push_back(space);
      }
      // global pages: the same leaf in every space of the domain, so A and D are never
      // thinned there
      AdClearing clearing = h.tables.ad_clearing();
      h.tables.set_ad_clearing(AdClearing());
      if (!virt) {
        for (int n = 0; n < 4; n++) {
          uint64_t va = (h.random() & ((1ull << 37) - 1)) & ~0xfffull;
          uint64_t ppn = world.fresh_ppn(0);
          uint64_t flags = kGood | kRwx | kPteG | ((h.random() & 1) ? kPteU : 0);
          for (size_t s = first; s < spaces.size(); s++) {
            world.reserve(spaces[s].context, va, 0);
            world.map(spaces[s].context, va, 0, ppn, flags);
            spaces[s].pages.push_back(Page{va, 0, true});
          }
        }
      }
      if (clearing.enabled()) clearing.seed = h.random();
      h.tables.set_ad_clearing(clearing);
      for (size_t s = first; s < spaces.size(); s++) fill(spaces[s], pages);
    }
  }

  uint64_t random_flags() {
    static const uint64_t kinds[] = {kPteR, kPteR | kPteW, kPteX, kPteR | kPteX, kRwx};
    uint64_t flags = kPteV | kinds[h.random() % 5];
    if (h.random() % 3 == 0) flags |= kPteU;
    if (h.random() % 10) flags |= kPteA;
    if (h.random() % 4) flags |= kPteD;
    if (h.random() % 3 == 0) flags = kGood | kRwx;
    return flags;
  }

  void fill(Address& space, int pages) {
    Context& context = space.context;
    int levels = mode_levels(context.s1mode);
    for (int n = 0; n < pages; n++) {
      int level = 0;
      uint64_t roll = h.random() % 100;
      if (roll < 8) level = 1;
      if (roll == 8) level = 2;
      // a guest page of 512 GiB or 256 TiB is placed only where the G stage reaches it
      bool wide_guest = !two_stage || context.gmode != kModeSv39;
      if (roll == 9 && levels >= 4 && wide_guest) level = 3;
      bool widest_guest = !two_stage || context.gmode == kModeSv57;
      if (roll == 10 && levels == 5 && widest_guest) level = 4;
      // and one of each in every space that has them
      if (n == 0 && levels >= 4 && wide_guest) level = 3;
      if (n == 1 && levels == 5 && widest_guest) level = 4;
      if (n == 2 && levels == 5 && widest_guest && two_stage) level = 4;
      // one in six 4 KiB mappings is a whole 64 KiB range
      bool napot = level == 0 && h.random() % 6 == 0;
      bool upper = h.random() % 4 == 0;
      uint64_t va = napot ? world.fresh_napot_va(context, upper)
                          : world.fresh_va(context, level, upper);
      if (!va) continue;
      bool g_napot = two_stage && level == 0 && h.random() % 6 == 0;
      if (two_stage && (napot || g_napot)) {
        uint64_t gppn = world.fresh_napot_gppn(context);
        uint64_t g_flags = random_flags() | (h.random() % 8 ? kPteU : 0);
        if (napot) {
          world.map_napot(context, va, gppn, random_flags());
        } else {
          world.map(context, va, 0, gppn | (h.random() & kNapotPpnMask), random_flags());
        }
        if (g_napot) {
          world.map_g_napot(context, gppn << 12, world.fresh_napot_ppn(), g_flags);
        } else {
          for (uint64_t k = 0; k < 16; k++) {
            world.map_g(context, (gppn + k) << 12, 0, world.fresh_ppn(0), g_flags);
          }
        }
      } else if (two_stage) {
        uint64_t gppn = world.fresh_gppn(context, level);
        int g_level = (int)(h.random() % (level + 1));
        if (h.random() % 3) g_level = 0;
        uint64_t g_flags = random_flags() | (h.random() % 8 ? kPteU : 0);
        world.map(context, va, level, gppn, random_flags());
        // G leaves cover the whole guest page
        uint64_t pages_below = 1ull << (9 * (level - g_level));
        for (uint64_t k = 0; k < pages_below && k < 4; k++) {
          uint64_t gpa = (gppn << 12) + (k << (12 + 9 * g_level));
          world.map_g(context, gpa, g_level, world.fresh_ppn(g_level), g_flags);
        }
      } else if (napot) {
        uint64_t flags = random_flags();
        if (h.random() % 40 == 0) flags |= 1ull << (54 + h.random() % 7);  // malformed
        world.map_napot(context, va, world.fresh_napot_ppn(), flags);
      } else {
        uint64_t ppn = world.fresh_ppn(level);
        uint64_t flags = random_flags();
        if (h.random() % 40 == 0) flags |= 1ull << (54 + h.random() % 9);  // malformed
        if (level > 0 && h.random() % 20 == 0) ppn |= 1;                  // misaligned
        // N on a superpage, or on a 4 KiB leaf whose ppn[3:0] is not 1000
        if (h.random() % 40 == 0) {
          flags |= kPteN;
          if (level == 0 && (ppn & kNapotPpnMask) == kNapotPpn) ppn ^= 1;
        }
        world.map(context, va, level, ppn, flags);
      }
      space.pages.push_back(Page{va, level, false, napot || g_napot});
      napot_ranges += napot || g_napot;
      leaves_at[level]++;
      // bus errors on a few leaves and pointers
      if (h.random() % 50 == 0) {
        int at = (int)(h.random() % (levels - level)) + level;
        uint64_t address = world.pte_address(context, va, at);
        if (address) {
          int resp = h.random() & 1 ? kRespSlverr : kRespDecerr;
          if (!on_global_path(space, address, at)) h.memory.set_error(address, resp);
        }
      }
    }
  }

  // a global page must read alike in every space of its domain, because a global
  // entry filled from one space may serve another, so its pointers get no bus error
  bool on_global_path(Address& space, uint64_t address, int level) {
    if (level == 0) return false;
    for (const Page& page : space.pages) {
      if (page.global && world.pte_address(space.context, page.va, level) == address) return true;
    }
    return false;
  }

  Request random_request() {
    Address& space = spaces[h.random() % spaces.size()];
    RequestBits bits;
    bits.access = h.random() % 16 == 0 ? kHlvx : (int)(h.random() % 3);
    uint64_t roll = h.random() % 100;
    bits.priv = roll < 45 ? kPrivS : (roll < 90 ? kPrivU : (roll < 95 ? 2 : kPrivM));
    bits.sum = h.random() & 1;
    bits.mxr = h.random() & 1;
    bits.gmxr = h.random() & 1;
    uint64_t va;
    uint64_t pick = h.random() % 100;
    // one request in 32 goes to a page of 512 GiB or more, where the space has one
    std::vector<const Page*> large;
    if (h.random() % 32 == 0) {
      for (const Page& page : space.pages) {
        if (page.level >= 3) large.push_back(&page);
      }
    }
    if (pick < 88 && !space.pages.empty()) {
      const Page& page = large.empty() ? space.pages[h.random() % space.pages.size()]
                                       : *large[h.random() % large.size()];
      uint64_t span = page.napot ? kNapotBytes : 1ull << (12 + 9 * page.level);
      va = page.va + (h.random() % std::min<uint64_t>(span, 1ull << 22));
      // and now and then far into a large page
      if (page.level >= 3 && h.random() % 4 == 0) va = page.va + ((h.random() % span) & ~7ull);
      napot_requests += page.napot;
      requests_at[page.level]++;
    } else if (pick < 96) {
      va = h.random() & ((1ull << (mode_va_bits(space.context.s1mode) - 1)) - 1);  // most likely unmapped
    } else {
      va = h.random();  // most likely non-canonical
    }
    Request request = make_request(space.context, va, bits);
    if (updates) h.random_enables(request);
    if (Point::ndomains < 16 && h.random() % 200 == 0) request.domain = 15;
    return request;
  }

  // rewrite a random leaf without a fence: old and new both stay admissible. In a
  // 64 KiB range one PTE is rewritten, so the range is no longer alike.
  void remap() {
    Address& space = spaces[h.random() % spaces.size()];
    if (space.pages.empty()) return;
    const Page& page = space.pages[h.random() % space.pages.size()];
    if (page.global) return;
    Context& context = space.context;
    uint64_t va = page.va;
    if (page.napot && page.level == 0) va += (h.random() % 16) << 12;
    uint64_t address = world.pte_address(context, va, page.level);
    if (!address) return;
    WriteScope scope;
    scope.kind = context.virt ? kKindVS : kKindS;
    scope.domain = context.domain;
    scope.asid = context.asid;
    scope.vmid = context.vmid;
    scope.first = va;
    scope.last = va + (1ull << (12 + 9 * page.level)) - 1;
    int id = h.new_scope(scope);
    uint64_t old = h.memory.read(address);
    uint64_t value;
    if (h.random() % 4 == 0) {
      h.memory.set_error(address, kRespSlverr, h.now, id);
      return;
    }
    if (h.random() & 1) {
      value = make_pte(pte_ppn(old), random_flags() | (old & kPteN));
    } else if (old & kPteN) {
      value = make_napot_pte(world.fresh_napot_ppn(), old & 0x3ff);
    } else {
      value = make_pte(world.fresh_ppn(page.level), old & 0x3ff);
    }
    h.memory.write(address, value, h.now, id);
  }
};

// open-loop random traffic on every core until `count` requests per core
void random_run(Harness& h, RandomWorld& rw, uint64_t count, bool remaps) {
  std::vector<uint64_t> issued(Point::ncores, 0);
  for (CorePort& port : h.cores) {
    port.readiness = Readiness::Random;
    port.ready_probability = 0.3 + 0.1 * (port.core % 7);
    port.pick_by_ready = true;
    port.source = [&, count](int core, unsigned ready, Request& request) {
      if (issued[core] >= count || !ready) return false;
      if (h.random() % 4 == 0) return false;
      request = rw.random_request();
      issued[core]++;
      return true;
    };
  }
  uint64_t next_remap = h.now + 500;
  h.run_until([&] {
    if (remaps && h.now >= next_remap) {
      rw.remap();
      next_remap = h.now + 200 + h.random() % 600;
    }
    for (int c = 0; c < Point::ncores; c++) {
      if (issued[c] < count) return false;
    }
    return true;
  }, 50000000, "random traffic issued");
  for (CorePort& port : h.cores) {
    port.source = nullptr;
    port.pick_by_ready = false;
  }
  h.drain(500000);
  for (CorePort& port : h.cores) port.readiness = Readiness::Always;
}

// the share of the traffic that went to 64 KiB ranges
void report_napot(Harness& h, const RandomWorld& rw, const char* what) {
  h.note("%s: %llu 64 KiB ranges, %llu requests to them", what,
         (unsigned long long)rw.napot_ranges, (unsigned long long)rw.napot_requests);
  if (rw.napot_requests == 0) h.fail("%s: no request went to a 64 KiB range", what);
}

// modes and leaf sizes of a run: every mode, and 512 GiB and 256 TiB leaves with requests
// a short run may miss the few requests that go to the largest pages, so it only reports them
void report_modes(Harness& h, const RandomWorld& rw, const char* what, bool need_large = true) {
  std::string pairs;
  bool sv57 = false, sv57x4 = false;
  for (const auto& entry : rw.mode_pairs) {
    pairs += " " + std::to_string(entry.first.first) + "/" + std::to_string(entry.first.second) + ":" +
             std::to_string(entry.second);
    sv57 = sv57 || entry.first.first == kModeSv57;
    sv57x4 = sv57x4 || entry.first.second == kModeSv57;
  }
  h.note("%s: spaces by first-stage/G-stage mode%s; leaves by level %llu %llu %llu %llu %llu, "
         "requests by level %llu %llu %llu %llu %llu", what, pairs.c_str(),
         (unsigned long long)rw.leaves_at[0], (unsigned long long)rw.leaves_at[1],
         (unsigned long long)rw.leaves_at[2], (unsigned long long)rw.leaves_at[3],
         (unsigned long long)rw.leaves_at[4], (unsigned long long)rw.requests_at[0],
         (unsigned long long)rw.requests_at[1], (unsigned long long)rw.requests_at[2],
         (unsigned long long)rw.requests_at[3], (unsigned long long)rw.requests_at[4]);
  if (!sv57) h.fail("%s: no Sv57 first stage", what);
  if (rw.two_stage && !sv57x4) h.fail("%s: no Sv57x4 G stage", what);
  if (need_large && rw.requests_at[3] == 0) h.fail("%s: no request went to a 512 GiB leaf", what);
  if (need_large && rw.requests_at[4] == 0) h.fail("%s: no request went to a 256 TiB leaf", what);
}

// A/D writes of a run with updates, which must have landed some
void report_updates(Harness& h, const char* what) {
  uint64_t enabled = 0;
  for (const Completion& c : h.completions()) {
    enabled += c.done && (c.request.adue || (c.request.virt && c.request.gadue));
  }
  h.note("%s: %llu responses with an enable set, %llu exclusive reads, %llu writes accepted, "
         "%llu landed, %llu lost, %llu answered with an error, %llu not allowed by the model",
         what, (unsigned long long)enabled, (unsigned long long)h.axi.exclusive_reads,
         (unsigned long long)h.axi.writes_accepted, (unsigned long long)h.writes_landed(),
         (unsigned long long)h.axi.writes_lost, (unsigned long long)h.axi.write_errors,
         (unsigned long long)h.write_failures());
  if (h.writes_landed() == 0) h.fail("%s: no A/D write landed", what);
}

void report_traffic(Harness& h, const char* what) {
  uint64_t done = 0, faults = 0, walks = 0, worst = 0;
  for (const Completion& c : h.completions()) {
    if (!c.done) continue;
    done++;
    worst = std::max(worst, c.latency());
    faults += c.seen.fault;
    walks += c.latency() >= 40;
  }
  h.note("%s: %llu responses, %llu faults, %llu slow enough to have walked, %llu PTE reads, "
         "%llu reads in flight at most, longest latency %llu",
         what, (unsigned long long)done, (unsigned long long)faults, (unsigned long long)walks,
         (unsigned long long)h.axi.total_reads, (unsigned long long)h.axi.max_in_flight,
         (unsigned long long)worst);
}

}  // namespace

GCR_TEST(random_traffic, "random single-stage traffic: backpressure, random memory latency, bus errors, table changes without a fence, hardware A/D updates") {
  h.entropy.supply = Supply::Random;
  h.entropy.probability = 0.3;
  h.reset();
  h.clear_ad_share(25, 35);
  RandomWorld rw(h, 4, 2, 40);
  rw.updates = true;
  random_run(h, rw, plusarg_number("count", 250), true);
  report_traffic(h, "random_traffic");
  report_napot(h, rw, "random_traffic");
  report_modes(h, rw, "random_traffic");
  report_updates(h, "random_traffic");
}

GCR_TEST(vs_random_modes, "random two-stage traffic over every pair of first-stage and G-stage modes, Sv57 and Sv57x4 included, with 512 GiB and 256 TiB leaves, table changes without a fence and hardware A/D updates") {
  h.watchdog = 400000;
  h.entropy.supply = Supply::Random;
  h.entropy.probability = 0.3;
  h.reset();
  h.clear_ad_share(25, 35);
  RandomWorld rw(h, 3, 2, 24, true);
  rw.updates = true;
  random_run(h, rw, plusarg_number("count", 150), true);
  report_traffic(h, "vs_random_modes");
  report_napot(h, rw, "vs_random_modes");
  report_modes(h, rw, "vs_random_modes");
  report_updates(h, "vs_random_modes");
}

GCR_TEST(random_init, "random traffic from a random initial state (all state randomized before reset)") {
  h.entropy.supply = Supply::Random;
  h.reset(6);
  RandomWorld rw(h, 3, 2, 30);
  random_run(h, rw, plusarg_number("count", 80), false);
  report_traffic(h, "random_init");
  report_napot(h, rw, "random_init");
  report_modes(h, rw, "random_init", false);
}

GCR_TEST(reset_midtraffic, "reset in the middle of traffic, ports quiet in reset, and accesses in the first cycle after reset") {
  h.entropy.supply = Supply::Random;
  h.reset();
  RandomWorld rw(h, 3, 2, 30);
  Context context = rw.world.single(0, kModeSv39);
  uint64_t page = rw.world.fresh_va(context, 0);
  rw.world.map(context, page, 0, rw.world.fresh_ppn(0), kGood | kRwx);
  for (CorePort& port : h.cores) {
    port.readiness = Readiness::Random;
    port.pick_by_ready = true;
    port.valid_in_reset = true;
    port.source = [&](int, unsigned ready, Request& request) {
      if (!ready || h.random() % 3 == 0) return false;
      request = rw.random_request();
      return true;
    };
  }
  for (int round = 0; round < 4; round++) {
    h.run(1500 + h.random() % 3000);
    // the model must not see responses to abandoned requests
    h.reset(1 + (int)(h.random() % 6));
    // first cycle after reset: a walk on core 0 and M mode on core 1
    for (CorePort& port : h.cores) port.source = nullptr;
    for (CorePort& port : h.cores) {
      port.queue.clear();
    }
    Request bare;
    bare.priv = kPrivM;
    bare.va = h.random();
    int walk = -1, direct = -1;
    if (!h.cores[0].presenting) walk = h.submit(0, make_request(context, page + 8 * round, kLoad), h.now);
    if (!h.cores[1].presenting) direct = h.submit(1, bare, h.now);
    uint64_t first_cycle = h.now;
    std::vector<bool> ready_first(Point::ncores, false);
    std::vector<bool> presented(Point::ncores, false);
    h.on_cycle = [&] {
      if (h.now != first_cycle) return;
      for (int c = 0; c < Point::ncores; c++) {
        ready_first[c] = get_bits(h.top->s_xlat_ready, c, 1);
        presented[c] = get_bits(h.top->s_xlat_valid, c, 1);
      }
    };
    h.step();
    h.on_cycle = nullptr;
    int presented_count = 0, accepted_count = 0;
    for (int c = 0; c < Point::ncores; c++) {
      presented_count += presented[c];
      accepted_count += presented[c] && ready_first[c];
    }
    h.note("reset %d: %d of %d cores presented a request in the first cycle after reset, %d accepted",
           round, presented_count, Point::ncores, accepted_count);
    if (walk >= 0 && h.completion(walk).accepted && h.completion(walk).accept != first_cycle) {
      h.fail("walk presented in the first cycle after reset accepted only at %llu",
             (unsigned long long)h.completion(walk).accept);
    }
    if (!ready_first[0] || !ready_first[1]) {
      h.note("ready low in the first cycle after reset (core 0 %d, core 1 %d)",
             (int)ready_first[0], (int)ready_first[1]);
    }
    for (CorePort& port : h.cores) {
      port.source = [&](int, unsigned ready, Request& request) {
        if (!ready || h.random() % 3 == 0) return false;
        request = rw.random_request();
        return true;
      };
    }
    if (walk >= 0) h.run_until([&] { return h.completion(walk).done; }, 20000, "walk after reset");
    if (direct >= 0) {
      h.run_until([&] { return h.completion(direct).done; }, 200, "M mode after reset");
      expect_latency(h, direct, 1, 4, "M mode in the first cycle after reset");
    }
  }
  for (CorePort& port : h.cores) {
    port.source = nullptr;
    port.pick_by_ready = false;
    port.readiness = Readiness::Always;
  }
  h.drain();
  report_traffic(h, "reset_midtraffic");
}

GCR_TEST(same_page_mixed, "two cores miss on one page in one cycle with mixed accesses; one walk serves both") {
  start(h);
  World world(h);
  Context context = world.single(0, kModeSv39);
  int third = 2 % Point::ncores;
  struct Case {
    const char* name;
    uint64_t flags;
    int error_level;
    std::vector<RequestBits> bits;
  };
  auto bits = [](int access, int priv, bool sum, bool mxr) {
    RequestBits b;
    b.access = access;
    b.priv = priv;
    b.sum = sum;
    b.mxr = mxr;
    return b;
  };
  std::vector<Case> cases = {
      {"store and load, D clear", kPteV | kPteA | kRwx, -1,
       {bits(kStore, kPrivS, 0, 0), bits(kLoad, kPrivS, 0, 0)}},
      {"load and store, D clear", kPteV | kPteA | kRwx, -1,
       {bits(kLoad, kPrivS, 0, 0), bits(kStore, kPrivS, 0, 0)}},
      {"U and S without SUM on a U page", kGood | kRwx | kPteU, -1,
       {bits(kLoad, kPrivU, 0, 0), bits(kLoad, kPrivS, 0, 0)}},
      {"S with SUM load and S fetch on a U page", kGood | kRwx | kPteU, -1,
       {bits(kLoad, kPrivS, 1, 0), bits(kFetch, kPrivS, 1, 0)}},
      {"execute-only: load with and without MXR", kGood | kPteX, -1,
       {bits(kLoad, kPrivS, 0, 1), bits(kLoad, kPrivS, 0, 0), bits(kFetch, kPrivS, 0, 0)}},
      {"S page: U store and S store", kGood | kPteR | kPteW, -1,
       {bits(kStore, kPrivU, 1, 0), bits(kStore, kPrivS, 0, 0)}},
      {"bus error on the leaf: fetch and load", kGood | kRwx, 0,
       {bits(kFetch, kPrivS, 0, 0), bits(kLoad, kPrivS, 0, 0)}},
      {"bus error on a pointer: fetch and store", kGood | kRwx, 1,
       {bits(kFetch, kPrivS, 0, 0), bits(kStore, kPrivU, 0, 0)}},
  };
  for (const Case& test : cases) {
    for (int order = 0; order < 2; order++) {
      uint64_t va = world.fresh_va(context, 2);
      world.map(context, va, 0, world.fresh_ppn(0), test.flags);
      // the PTE where the walk ends is read once by the shared walk
      uint64_t last = world.pte_address(context, va, test.error_level > 0 ? test.error_level : 0);
      if (test.error_level >= 0) {
        h.memory.set_error(world.pte_address(context, va, test.error_level),
                           order ? kRespDecerr : kRespSlverr);
      }
      std::vector<std::pair<int, Request>> requests;
      for (size_t n = 0; n < test.bits.size() && (int)n < Point::ncores; n++) {
        size_t which = order ? test.bits.size() - 1 - n : n;
        int core = n == 2 ? third : (int)((n + order) % 2);
        requests.push_back({core, make_request(context, va + 8 * n, test.bits[which])});
      }
      std::vector<int> ids;
      if (!issue_together(h, requests, ids)) {
        h.fail("%s: requests not accepted in one cycle", test.name);
      }
      if (h.axi.reads_of(last) != 1) {
        h.fail("%s: last PTE of the walk read %llu times, expected once (one shared walk)",
               test.name, (unsigned long long)h.axi.reads_of(last));
      }
    }
  }
}

GCR_TEST(many_waiters, "every L1 of every core waits on one walk; one walk, one response each") {
  start(h);
  World world(h);
  Context context = world.single(0, kModeSv48);
  for (int round = 0; round < 4; round++) {
    uint64_t va = world.fresh_va(context, round == 3 ? 1 : 0);
    world.map(context, va, round == 3 ? 1 : 0, world.fresh_ppn(round == 3 ? 1 : 0),
              kGood | kRwx | (round == 2 ? kPteU : 0));
    uint64_t leaf = world.pte_address(context, va, round == 3 ? 1 : 0);
    std::vector<int> ids;
    uint64_t when = h.now + 2;
    for (int c = 0; c < Point::ncores; c++) {
      ids.push_back(h.submit(c, make_request(context, va + 64 * c, kFetch, c & 1 ? kPrivU : kPrivS), when));
      ids.push_back(h.submit(c, make_request(context, va + 64 * c + 8, c % 3 == 0 ? kStore : kLoad,
                                             c & 2 ? kPrivU : kPrivS, c & 4),
                             when + 1 + (c % 3)));
    }
    if (round == 1) h.cores[0].readiness = Readiness::Hold;
    h.run(3000);
    h.cores[0].readiness = Readiness::Always;
    h.drain();
    for (int id : ids) expect_done(h, id, "waiter");
    if (h.axi.reads_of(leaf) != 1) {
      h.fail("round %d: leaf read %llu times by %d waiters, expected one walk", round,
             (unsigned long long)h.axi.reads_of(leaf), 2 * Point::ncores);
    }
  }
}

GCR_TEST(rsp_hold, "one core holds its response channel; other domains keep L2-hit latency and progress") {
  // core 0 holds its responses for the whole test on purpose
  h.watchdog = 1000000;
  start(h);
  World world(h);
  std::vector<Context> contexts;
  for (int c = 0; c < Point::ncores; c++) contexts.push_back(world.single(c % Point::ndomains, kModeSv39));
  // core 0 stops taking responses with misses and a hit pending
  CorePort& held = h.cores[0];
  held.readiness = Readiness::Hold;
  std::vector<int> held_ids;
  for (int n = 0; n < 5; n++) {
    uint64_t va = world.fresh_va(contexts[0], 0);
    world.map(contexts[0], va, 0, world.fresh_ppn(0), kGood | kRwx);
    held_ids.push_back(h.submit(0, make_request(contexts[0], va, n & 1 ? kFetch : kLoad)));
  }
  h.run(2000);
  // every other core: walk then L2 hit, one core at a time
  for (int c = 1; c < Point::ncores; c++) {
    for (int n = 0; n < 3; n++) {
      uint64_t va = world.fresh_va(contexts[c], 0);
      world.map(contexts[c], va, 0, world.fresh_ppn(0), kGood | kRwx);
      issue(h, c, make_request(contexts[c], va, kFetch));
      int id = issue(h, c, make_request(contexts[c], va, kLoad));
      expect_latency(h, id, 7, 7, "L2 hit of another core while core 0 holds");
    }
  }
  // throughput of the others against a run without the hold
  auto measure = [&](bool hold) {
    std::vector<std::vector<uint64_t>> pages(Point::ncores);
    for (int c = 1; c < Point::ncores; c++) {
      for (int n = 0; n < 64; n++) {
        uint64_t va = world.fresh_va(contexts[c], 0);
        world.map(contexts[c], va, 0, world.fresh_ppn(0), kGood | kRwx);
        pages[c].push_back(va);
      }
    }
    held.readiness = hold ? Readiness::Hold : Readiness::Always;
    uint64_t before = 0;
    for (int c = 1; c < Point::ncores; c++) before += h.cores[c].completed_count;
    for (int c = 1; c < Point::ncores; c++) {
      h.cores[c].pick_by_ready = true;
      h.cores[c].source = [&, pages](int core, unsigned ready, Request& request) {
        if (!ready) return false;
        const auto& list = pages[core];
        request = make_request(contexts[core], list[h.random() % list.size()],
                               (ready & 1) ? kFetch : kLoad);
        return true;
      };
    }
    h.run(6000);
    for (int c = 1; c < Point::ncores; c++) {
      h.cores[c].source = nullptr;
      h.cores[c].pick_by_ready = false;
    }
    uint64_t after = 0;
    for (int c = 1; c < Point::ncores; c++) after += h.cores[c].completed_count;
    return after - before;
  };
  uint64_t with_hold = measure(true);
  held.readiness = Readiness::Always;
  h.drain();
  uint64_t without_hold = measure(false);
  h.drain();
  h.note("other cores completed %llu requests in 6000 cycles with core 0 held, %llu without",
         (unsigned long long)with_hold, (unsigned long long)without_hold);
  if (with_hold * 10 < without_hold * 8) {
    h.fail("other cores slowed by a held response channel: %llu against %llu",
           (unsigned long long)with_hold, (unsigned long long)without_hold);
  }
  for (int id : held_ids) expect_done(h, id, "held request after release");
}

GCR_TEST(walker_saturation, "one domain saturates the walkers; another domain's miss latency stays bounded") {
  start(h);
  World world(h);
  uint32_t busy_domain = 0, quiet_domain = (uint32_t)Point::ndomains - 1;
  Context busy = world.single(busy_domain, kModeSv48);
  Context quiet = world.single(quiet_domain, kModeSv48);
  int quiet_core = Point::ncores - 1;
  std::vector<uint64_t> busy_pages, quiet_pages;
  for (int n = 0; n < 3000; n++) {
    uint64_t va = world.fresh_va(busy, 0);
    world.map(busy, va, 0, world.fresh_ppn(0), kGood | kRwx);
    busy_pages.push_back(va);
  }
  for (int n = 0; n < 200; n++) {
    uint64_t va = world.fresh_va(quiet, 0);
    world.map(quiet, va, 0, world.fresh_ppn(0), kGood | kRwx);
    quiet_pages.push_back(va);
  }
  h.axi.latency_min = 40;
  h.axi.latency_max = 200;
  size_t next_busy = 0;
  for (int c = 0; c < quiet_core; c++) {
    h.cores[c].pick_by_ready = true;
    h.cores[c].source = [&](int, unsigned ready, Request& request) {
      if (!ready || next_busy >= busy_pages.size()) return false;
      request = make_request(busy, busy_pages[next_busy++], (ready & 1) ? kFetch : kLoad);
      return true;
    };
  }
  size_t next_quiet = 0;
  std::vector<int> quiet_ids;
  h.cores[quiet_core].pick_by_ready = true;
  h.cores[quiet_core].source = [&](int core, unsigned ready, Request& request) {
    if (!(ready & 2) || !h.cores[core].outstanding.empty() || next_quiet >= quiet_pages.size()) return false;
    request = make_request(quiet, quiet_pages[next_quiet++], kLoad);
    quiet_ids.push_back((int)h.completions().size());
    return true;
  };
  h.run(40000);
  for (CorePort& port : h.cores) {
    port.source = nullptr;
    port.pick_by_ready = false;
  }
  h.drain(500000);
  uint64_t worst = 0, total = 0, count = 0;
  for (int id : quiet_ids) {
    const Completion& c = h.completion(id);
    if (!c.done) continue;
    worst = std::max(worst, c.latency());
    total += c.latency();
    count++;
  }
  // a bank entry, a walker and the walk itself each within about one walk of
  // the busy domain, which reads 4 PTEs at up to 200 cycles each
  uint64_t walk = 4 * (uint64_t)h.axi.latency_max + 50;
  uint64_t bound = 6 * walk;
  std::printf("MEASURE quiet_domain_miss_latency max %llu mean %.1f over %llu misses (bound %llu); "
              "busy domain issued %zu misses, %llu reads in flight at most (NWALKERS %d)\n",
              (unsigned long long)worst, count ? (double)total / count : 0.0,
              (unsigned long long)count, (unsigned long long)bound, next_busy,
              (unsigned long long)h.axi.max_in_flight, Point::nwalkers);
  if (count < 10) h.fail("quiet domain completed only %llu misses", (unsigned long long)count);
  if (worst > bound) h.fail("quiet domain miss latency %llu above the bound %llu",
                            (unsigned long long)worst, (unsigned long long)bound);
  if (h.axi.max_in_flight < (uint64_t)Point::nwalkers) {
    h.fail("walkers never saturated: %llu reads in flight at most",
           (unsigned long long)h.axi.max_in_flight);
  }
}

GCR_TEST(fill_race, "lookups of a page in every cycle around its fill hit or join the walk; never a second walk") {
  start(h);
  World world(h);
  Context context = world.single(0, kModeSv39);
  const int latency = 100;
  h.axi.latency_min = latency;
  h.axi.latency_max = latency;
  h.axi.rvalid_stall = 0.0;
  h.axi.arready_probability = 1.0;
  for (int offset = -4; offset <= 14; offset++) {
    uint64_t va = world.fresh_va(context, 0);
    world.map(context, va, 0, world.fresh_ppn(0), kGood | kRwx);
    uint64_t leaf = world.pte_address(context, va, 0);
    h.submit(0, make_request(context, va, kFetch));
    h.run_until([&] { return h.axi.reads_of(leaf) == 1; }, 5000, "leaf read");
    // the leaf data returns `latency` cycles after its read was accepted
    uint64_t data_cycle = h.now - 1 + latency;
    for (int c = 1; c < Point::ncores; c++) {
      int when = offset + (c - 1) % 3;
      h.submit(c, make_request(context, va + 8 * c, c & 1 ? kLoad : kFetch),
               (uint64_t)((int64_t)data_cycle + when));
    }
    h.drain();
    if (h.axi.reads_of(leaf) != 1) {
      h.fail("lookups %d cycles after the leaf data: leaf read %llu times", offset,
             (unsigned long long)h.axi.reads_of(leaf));
    }
  }
}
