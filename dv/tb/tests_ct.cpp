#include <algorithm>
#include <cstdio>
#include <string>

#include "apb.h"
#include "harness.h"
#include "port_bits.h"
#include "test_support.h"

using namespace gcr;

namespace {

int stage_levels(int mode) { return mode == kModeSv48 ? 4 : 3; }

// reads a constant-time walk issues for its modes
int full_reads(const Context& context) {
  int first = stage_levels(context.s1mode);
  if (!context.virt) return first;
  int g = stage_levels(context.gmode);
  return first * (g + 1) + g;
}

// deadline that covers the slowest memory of the tests (200 cycles a read,
// plus handshake stalls) with room for the pipeline
uint32_t budget(int reads) { return (uint32_t)(reads * 224 + 96); }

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

// one page per call, placed to share the top `shared` levels of the first
// stage with `base` (0: an unrelated region)
uint64_t place(Harness& h, int levels, uint64_t base, int shared) {
  uint64_t va = 0;
  for (int level = levels - 1; level >= 0; level--) {
    uint64_t index = h.random() & 0x1ff;
    if (level == levels - 1) index &= 0xff;  // lower half
    int depth = levels - 1 - level;          // 0 for the root level
    uint64_t base_index = (base >> (12 + 9 * level)) & 0x1ff;
    if (depth < shared) index = base_index;
    if (depth == shared && shared > 0) index = base_index ^ (1 + h.random() % 255);
    if (depth == shared && shared > 0 && level == levels - 1) index &= 0xff;
    va |= index << (12 + 9 * level);
  }
  return va;
}

void map_page(World& world, Context& context, uint64_t va, int level = 0) {
  world.reserve(context, va, level);
  if (context.virt) {
    uint64_t gppn = world.fresh_gppn(context, level);
    world.map(context, va, level, gppn, kGuestLeaf);
    for (uint64_t k = 0; k < (level ? 2u : 1u); k++) {
      world.map_g(context, (gppn + k) << 12, 0, world.fresh_ppn(0), kGuestLeaf);
    }
  } else {
    world.map(context, va, level, world.fresh_ppn(level), kGood | kRwx);
  }
}

Request paced_request(const Context& context, uint64_t va) {
  return make_request(context, va, kLoad, context.virt ? kPrivU : kPrivS);
}

// one request of a constant-time domain issued alone; checks the response
// time, the read count and order, and the ready gap before the release
struct Pacer {
  Harness& h;
  uint32_t deadline = 0;
  int reads = 0;
  int core = 0;
  Spread spread;
  bool check_reads = true;
  // with other walks on the read channel, only reads of this walk's own PTE
  // addresses are compared
  bool own_reads_only = false;

  int walk(const Request& request, const char* what) {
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
      h.fail("%s: response %llu cycles after acceptance, deadline %u (%s)", what,
             (unsigned long long)c.latency(), deadline, c.request.describe().c_str());
    }
    uint64_t before = c.accept + deadline - 1;
    if (offset >= 0 && before >= start && before - start < ready.size() && ready[before - start]) {
      h.fail("%s: request channel ready in the cycle before the release", what);
    }
    if (check_reads) {
      std::vector<uint64_t> expected = c.expected.front().reads;
      while (!expected.empty() && (int)expected.size() < reads) expected.push_back(expected.back());
      std::vector<uint64_t> seen;
      for (size_t n = log_start; n < h.axi.log.size(); n++) {
        uint64_t address = h.axi.log[n].address;
        bool own = std::find(expected.begin(), expected.end(), address) != expected.end();
        if (h.axi.log[n].accept <= c.respond && (own || !own_reads_only)) seen.push_back(address);
      }
      if (seen != expected) {
        std::string text;
        for (uint64_t address : seen) text += " " + hex(address);
        h.fail("%s: %zu reads (%s), expected %zu in walk order, padded with the last", what,
               seen.size(), text.c_str(), expected.size());
      }
    }
    return id;
  }
};

void modes_case(Harness& h, Registers& r, World& world, uint32_t domain, int s1mode, int gmode,
                Spread& total, const char* name) {
  const int latencies[][2] = {{40, 40}, {200, 200}, {40, 200}};
  int levels = stage_levels(s1mode);
  Pacer pacer{h};
  int other = 1 % Point::ncores;
  for (const auto& latency : latencies) {
    h.axi.latency_min = latency[0];
    h.axi.latency_max = latency[1];
    Context context = gmode == kModeBare ? world.single(domain, s1mode)
                                         : world.guest(domain, s1mode, gmode);
    pacer.reads = full_reads(context);
    pacer.deadline = budget(pacer.reads);
    r.set_ct(domain, true, pacer.deadline);
    char what[96];
    // nothing cached, then a walk-cache hit on the top 1 .. levels-1 levels
    uint64_t base = place(h, levels, 0, 0);
    map_page(world, context, base);
    std::vector<uint64_t> pages = {base};
    for (int shared = 1; shared < levels; shared++) {
      uint64_t va = place(h, levels, base, shared);
      map_page(world, context, va);
      pages.push_back(va);
    }
    for (size_t n = 0; n < pages.size(); n++) {
      std::snprintf(what, sizeof(what), "%s latency %d-%d, top %zu levels cached", name, latency[0],
                    latency[1], n);
      pacer.walk(paced_request(context, pages[n]), what);
      // hits are not paced
      expect_latency(h, issue(h, pacer.core, paced_request(context, pages[n] + 8)), 1, 1, "L1 hit not paced");
      if (other != pacer.core) {
        expect_latency(h, issue(h, other, paced_request(context, pages[n] + 16)), 7, 7, "L2 hit not paced");
      }
    }
    // a walk that ends early at a 2 MiB leaf is padded
    uint64_t early = place(h, levels, base, levels - 2) & ~((1ull << 21) - 1);
    map_page(world, context, early, 1);
    std::snprintf(what, sizeof(what), "%s latency %d-%d, 2 MiB leaf", name, latency[0], latency[1]);
    pacer.walk(paced_request(context, early + 0x1234), what);
  }
  r.set_ct(domain, false, 0);
  std::printf("MEASURE ct_spread_%s %lld cycles over %d walks (target 0)\n", name,
              (long long)pacer.spread.value(), pacer.spread.count);
  if (pacer.spread.count) {
    total.add(pacer.spread.low);
    total.add(pacer.spread.high);
  }
  h.axi.latency_min = 40;
  h.axi.latency_max = 200;
}

void report_spread(Harness& h, const Spread& spread) {
  std::printf("MEASURE ct_spread %lld target 0\n", (long long)spread.value());
  if (spread.count == 0) h.fail("no paced response measured");
  if (spread.value() != 0) h.fail("constant-time spread %lld cycles, target 0", (long long)spread.value());
}

void fence_on(Harness& h, int core, const FenceRequest& fence) {
  h.fence_ports[core].current = fence;
  h.fence_ports[core].presenting = true;
}

}  // namespace

GCR_TEST(ct_spread_single, "constant time, Sv39 and Sv48: response exactly at the deadline for every walk-cache hit pattern and memory latency 40 to 200") {
  start(h);
  Registers r(h);
  World world(h);
  uint32_t domain = 1 % Point::ndomains;
  Spread total;
  modes_case(h, r, world, domain, kModeSv39, kModeBare, total, "sv39");
  modes_case(h, r, world, domain, kModeSv48, kModeBare, total, "sv48");
  report_spread(h, total);
}

GCR_TEST(ct_spread_two_stage, "constant time, Sv39 over Sv39x4 and Sv48 over Sv48x4: response exactly at the deadline for every hit pattern and latency") {
  start(h);
  Registers r(h);
  World world(h);
  uint32_t domain = 1 % Point::ndomains;
  Spread total;
  modes_case(h, r, world, domain, kModeSv39, kModeSv39, total, "sv39x4");
  modes_case(h, r, world, domain, kModeSv48, kModeSv48, total, "sv48x4");
  report_spread(h, total);
}

GCR_TEST(ct_fault, "constant time: walk faults (invalid root, invalid leaf, bus error) are answered at the deadline after the full read count") {
  start(h);
  Registers r(h);
  World world(h);
  uint32_t domain = 1 % Point::ndomains;
  Context context = world.single(domain, kModeSv39);
  Pacer pacer{h};
  pacer.reads = 3;
  pacer.deadline = budget(3);
  r.set_ct(domain, true, pacer.deadline);
  for (int n = 0; n < 6; n++) {
    uint64_t va = place(h, 3, 0, 0);
    world.reserve(context, va, 0);
    if (n % 3 == 1) world.write_pte(context, va, 0, make_pte(world.fresh_ppn(0), kRwx | kPteA));
    if (n % 3 == 2) {
      world.map(context, va, 0, world.fresh_ppn(0), kGood | kRwx);
      h.memory.set_error(world.pte_address(context, va, 1), kRespDecerr);
    }
    int id = pacer.walk(make_request(context, va, n % 3), "paced walk fault");
    if (!model_outcome(h, h.completion(id)).fault) h.fail("case %d is not a fault in the model", n);
  }
  report_spread(h, pacer.spread);
}

GCR_TEST(ct_overrun, "constant time: memory slower than the deadline answers late and counts overruns; in-budget walks do not") {
  start(h);
  Registers r(h);
  World world(h);
  uint32_t domain = Point::ndomains - 1;
  Context context = world.single(domain, kModeSv39);
  h.axi.latency_min = 150;
  h.axi.latency_max = 200;
  uint32_t deadline = 100;
  r.set_ct(domain, true, deadline);
  int late = 0;
  for (int n = 0; n < 5; n++) {
    uint64_t va = place(h, 3, 0, 0);
    map_page(world, context, va);
    int id = issue(h, n % Point::ncores, make_request(context, va, n % 3));
    const Completion& c = h.completion(id);
    if (c.done && c.latency() <= deadline) {
      h.fail("overrun: response after %llu cycles, deadline %u, memory at least 150 a read",
             (unsigned long long)c.latency(), deadline);
    }
    late++;
    r.model.count(domain, kCountLookup);
    r.model.count(domain, kCountWalk);
    r.model.count(domain, kCountPteRead, 3);
    r.model.count(domain, kCountOverrun);
  }
  r.settle();
  r.expect(reg_count(domain, kCountOverrun), "overruns");
  // within budget: no overrun
  h.axi.latency_min = 40;
  r.set_ct(domain, true, budget(3));
  Pacer pacer{h};
  pacer.reads = 3;
  pacer.deadline = budget(3);
  for (int n = 0; n < 3; n++) {
    uint64_t va = place(h, 3, 0, 0);
    map_page(world, context, va);
    pacer.walk(make_request(context, va, kLoad), "in budget");
    r.model.count(domain, kCountLookup);
    r.model.count(domain, kCountWalk);
    r.model.count(domain, kCountPteRead, 3);
  }
  r.sync_keys_from_entropy();
  h.note("%d late responses", late);
  r.settle();
  for (int k : {kCountOverrun, kCountWalk, kCountPteRead}) r.expect(reg_count(domain, k), "after in-budget walks");
  for (int d = 0; d < Point::ndomains; d++) {
    if (d != (int)domain) r.expect(reg_count(d, kCountOverrun), "other domains");
  }
}

GCR_TEST(ct_traffic, "constant time beside other domains' walks, fills and L2 traffic (R7): every paced response exactly at the deadline") {
  start(h);
  Registers r(h);
  World world(h);
  PagePicker picker(h, world);
  uint32_t ct = 1 % Point::ndomains;
  Context context = world.single(ct, kModeSv39);
  uint32_t deadline = budget(3) + 200;
  r.set_ct(ct, true, deadline);

  // background: up to NWALKERS - 1 cores walk (one walk each at a time) and fill,
  // the rest look up resident pages of other domains, kept apart from the
  // walking domains so that no fill evicts them and no extra walk starts
  std::vector<Context> others;
  for (int d = 0; d < Point::ndomains; d++) {
    if (d != (int)ct) others.push_back(world.single(d, d & 1 ? kModeSv48 : kModeSv39));
  }
  size_t split = others.size() > 1 ? (others.size() + 1) / 2 : others.size();
  std::vector<Context> walkers(others.begin(), others.begin() + split);
  std::vector<Context> hitters(others.begin() + (split < others.size() ? split : 0), others.end());
  std::vector<std::vector<uint64_t>> resident(hitters.size());
  for (size_t k = 0; k < hitters.size() && k < 4; k++) {
    for (int n = 0; n < 8; n++) {
      uint64_t va = picker.mapped(hitters[k], -1, 1);
      resident[k].push_back(va);
      issue(h, 1 % Point::ncores, make_request(hitters[k], va, kLoad));
    }
  }
  int walking = 0;
  for (int c = 1; c < Point::ncores; c++) {
    bool walks = walking < Point::nwalkers - 1;
    walking += walks;
    CorePort& port = h.cores[c];
    port.pick_by_ready = true;
    port.source = [&, c, walks](int core, unsigned ready, Request& request) {
      if (!ready || h.random() % 3 == 0) return false;
      int access = (ready & 2) ? kLoad : kFetch;
      if (walks) {
        if (!h.cores[core].outstanding.empty()) return false;
        Context& target = walkers[(size_t)(c - 1) % walkers.size()];
        request = make_request(target, picker.mapped(target), access);
      } else {
        size_t k = (size_t)c % std::min<size_t>(hitters.size(), 4);
        uint64_t va = resident[k][h.random() % resident[k].size()];
        request = make_request(hitters[k], va + 8 * (h.random() % 512), access);
      }
      return true;
    };
  }
  if (Point::ncores < 2) h.fail("no core for background traffic");

  Pacer pacer{h};
  pacer.core = 0;
  pacer.deadline = deadline;
  pacer.reads = 3;
  pacer.own_reads_only = true;
  uint64_t base = place(h, 3, 0, 0);
  map_page(world, context, base);
  pacer.walk(paced_request(context, base), "beside traffic, nothing cached");
  for (int n = 0; n < 8; n++) {
    uint64_t va = place(h, 3, base, n % 3);
    map_page(world, context, va);
    pacer.walk(paced_request(context, va), "beside traffic");
  }
  for (CorePort& port : h.cores) {
    port.source = nullptr;
    port.pick_by_ready = false;
  }
  h.drain();
  report_spread(h, pacer.spread);
  r.settle();
  r.expect(reg_count(ct, kCountOverrun), "no overrun beside traffic");
}

GCR_TEST(ct_fence, "constant time beside fence scans of other domains, and a fence that matches a response held for its release (R15)") {
  start(h);
  Registers r(h);
  World world(h);
  uint32_t ct = 1 % Point::ndomains;
  uint32_t other_domain = 0;
  int fencer = 1 % Point::ncores;
  Context context = world.single(ct, kModeSv39);
  Context other = world.single(other_domain, kModeSv39);
  // the scans must not match the paced domain's walks
  context.asid = (other.asid + 1) & 0xffff;
  for (int n = 0; n < 8; n++) {
    uint64_t va = place(h, 3, 0, 0);
    map_page(world, other, va);
    issue(h, fencer, make_request(other, va, kLoad));
  }
  Pacer pacer{h};
  pacer.reads = 3;
  pacer.deadline = 2 * budget(3);
  r.set_ct(ct, true, pacer.deadline);

  // ASID-wide fences of the other domain scan the set array while paced walks run
  int fences = 0;
  h.on_response = nullptr;
  for (int n = 0; n < 6; n++) {
    FenceRequest fence;
    fence.type = 0;
    fence.asid = other.asid;
    fence.asid_valid = true;
    fence.domain = other_domain;
    fence.domain_only = n & 1;
    h.run_until([&] { return h.fence_ports[fencer].outstanding < 0; }, 5000, "previous fence done");
    fence_on(h, fencer, fence);
    uint64_t va = place(h, 3, 0, 0);
    map_page(world, context, va);
    pacer.walk(paced_request(context, va), "beside fence scans");
    if (h.fence_ports[fencer].presenting) {
      h.fail("fence %d not accepted during a paced walk", n);
      h.run_until([&] { return !h.fence_ports[fencer].presenting; }, 5000, "fence accepted");
    }
    fences++;
  }
  h.run_until([&] { return h.fence_ports[fencer].outstanding < 0; }, 5000, "last fence done");

  // a fence that matches a response waiting for its release: re-sent, still at the deadline
  pacer.check_reads = false;
  for (int n = 0; n < 3; n++) {
    uint64_t va = place(h, 3, 0, 0);
    map_page(world, context, va);
    uint64_t leaf = world.pte_address(context, va, 0);
    h.axi.latency_min = h.axi.latency_max = 40;
    bool fenced = false;
    int id = -1;
    h.on_cycle = [&] {
      if (id < 0 || fenced) return;
      const Completion& c = h.completion(id);
      if (!c.accepted || h.axi.reads_of(leaf) == 0) return;
      // three reads of 40 cycles and the pipeline are over well before this
      if (h.now < c.accept + 3 * 40 + 200) return;
      WriteScope scope;
      scope.kind = kKindS;
      scope.domain = ct;
      scope.asid = context.asid;
      scope.first = va;
      scope.last = va + 0xfff;
      int written = h.new_scope(scope);
      h.tables.map(context.s1, va, 0, world.fresh_ppn(0), kGood | kRwx, h.now, written);
      FenceRequest fence;
      fence.type = 0;
      fence.address = va;
      fence.address_valid = true;
      fence.asid = context.asid;
      fence.asid_valid = n & 1;
      fence.domain = ct;
      fence_on(h, fencer, fence);
      fenced = true;
    };
    id = h.submit(0, paced_request(context, va), h.now);
    h.run_until([&] { return h.completion(id).done; }, pacer.deadline + 20000, "held response");
    h.on_cycle = nullptr;
    const Completion& c = h.completion(id);
    if (!fenced) {
      h.fail("paced response left %llu cycles after acceptance, before the fence at 320 cycles",
             (unsigned long long)h.completion(id).latency());
    } else if (c.done) {
      pacer.spread.add((int64_t)c.latency() - (int64_t)pacer.deadline);
      if (c.latency() != pacer.deadline) {
        h.fail("re-sent paced response after %llu cycles, deadline %u", (unsigned long long)c.latency(),
               pacer.deadline);
      }
      if (h.fence_ports[fencer].presenting) h.fail("fence against a held response not accepted");
    }
    h.run_until([&] { return h.fence_ports[fencer].outstanding < 0 && !h.fence_ports[fencer].presenting; },
                5000, "fence done");
    h.axi.latency_min = 40;
    h.axi.latency_max = 200;
  }
  h.note("%d scan fences", fences);
  report_spread(h, pacer.spread);
}

GCR_TEST(ct_release_collision, "constant time: a request whose release would meet a pending release of its core waits one cycle; no request is taken in the cycle before a release") {
  start(h);
  Registers r(h);
  World world(h);
  uint32_t x = 0, y = 1 % Point::ndomains;
  Context cx = world.single(x, kModeSv39);
  Context cy = world.single(y, kModeSv39);
  uint32_t dx = budget(3) + 20, dy = dx - 10;
  r.set_ct(x, true, dx);
  r.set_ct(y, true, dy);
  for (int round = 0; round < 3; round++) {
    uint64_t va = place(h, 3, 0, 0);
    map_page(world, cx, va);
    uint64_t vb = place(h, 3, 0, 0);
    map_page(world, cy, vb);
    int a = h.submit(0, paced_request(cx, va), h.now);
    h.run_until([&] { return h.completion(a).accepted; }, 100, "first request accepted");
    uint64_t t = h.completion(a).accept;
    int b = h.submit(0, paced_request(cy, vb), t + 10);
    h.run_until([&] { return h.completion(a).done && h.completion(b).done; }, dx + 20000, "both responses");
    const Completion& ca = h.completion(a);
    const Completion& cb = h.completion(b);
    if (cb.accept != t + 11) {
      h.fail("round %d: second request presented at %llu with the same release cycle accepted at %llu, expected %llu",
             round, (unsigned long long)(t + 10), (unsigned long long)cb.accept, (unsigned long long)(t + 11));
    }
    if (ca.latency() != dx) h.fail("round %d: first response after %llu cycles, deadline %u", round, (unsigned long long)ca.latency(), dx);
    if (cb.latency() != dy) h.fail("round %d: second response after %llu cycles, deadline %u", round, (unsigned long long)cb.latency(), dy);

    // an L1 hit presented in the cycle before a release waits for the release cycle
    uint64_t vc = place(h, 3, 0, 0);
    map_page(world, cx, vc);
    int c = h.submit(0, paced_request(cx, vc), h.now);
    h.run_until([&] { return h.completion(c).accepted; }, 100, "paced request accepted");
    uint64_t release = h.completion(c).accept + dx;
    int hit = h.submit(0, paced_request(cx, va + 64), release - 1);
    h.run_until([&] { return h.completion(c).done && h.completion(hit).done; }, dx + 20000, "responses");
    if (h.completion(hit).accept != release) {
      h.fail("round %d: request presented in the cycle before a release accepted at %llu, expected %llu (the release)",
             round, (unsigned long long)h.completion(hit).accept, (unsigned long long)release);
    }
    expect_latency(h, hit, 1, 1, "L1 hit after the release");
  }
}

GCR_TEST(ct_release_merge, "constant time: a fetch L2 hit and data L1 hits offered in the cycles before a release, all taken, leave the release in its cycle") {
  start(h);
  Registers r(h);
  World world(h);
  uint32_t paced = 1 % Point::ndomains;
  Context plain = world.single(0, kModeSv39);
  Context context = world.single(paced, kModeSv39);
  const uint32_t deadline = 1000;
  const int core = 0;
  h.axi.latency_min = 40;
  h.axi.latency_max = 40;
  r.set_ct(paced, true, deadline);
  h.cores[core].readiness = Readiness::Always;

  Spread spread;
  int late = 0;
  for (int fetch_at = -10; fetch_at <= -6; fetch_at++) {
    for (int first_at = -6; first_at <= -3; first_at++) {
      for (int second_at = first_at + 1; second_at <= -2; second_at++) {
        // "shared" ends in the L2 and the data L1 only, "hit" in the data L1
        uint64_t shared = world.fresh_va(plain, 0);
        world.map(plain, shared, 0, world.fresh_ppn(0), kGood | kRwx);
        uint64_t hit = world.fresh_va(plain, 0);
        world.map(plain, hit, 0, world.fresh_ppn(0), kGood | kRwx);
        expect_done(h, issue(h, core, make_request(plain, shared, kLoad)), "shared page loaded");
        expect_done(h, issue(h, core, make_request(plain, hit, kLoad)), "hit page loaded");

        uint64_t va = world.fresh_va(context, 0);
        map_page(world, context, va);
        int walk = h.submit(core, paced_request(context, va), h.now);
        h.run_until([&] { return h.completion(walk).accepted; }, 100, "paced request accepted");
        uint64_t release = h.completion(walk).accept + deadline;
        int fetch = h.submit(core, make_request(plain, shared + 0x10, kFetch), release + fetch_at);
        int first = h.submit(core, make_request(plain, hit + 0x18, kLoad), release + first_at);
        int second = h.submit(core, make_request(plain, hit + 0x20, kLoad), release + second_at);
        std::vector<int> ids = {walk, fetch, first, second};
        h.run_until(
            [&] {
              for (int id : ids) {
                if (!h.completion(id).done) return false;
              }
              return true;
            },
            deadline + 20000, "paced response and hits");

        char what[64];
        std::snprintf(what, sizeof(what), "fetch %d, hits %d and %d", fetch_at, first_at, second_at);
        bool done = true;
        for (int id : ids) {
          expect_done(h, id, what);
          done = done && h.completion(id).done;
        }
        if (!done) continue;
        auto at = [&](uint64_t cycle) { return (long long)cycle - (long long)release; };
        const Completion& cw = h.completion(walk);
        const Completion& cf = h.completion(fetch);
        const Completion& c1 = h.completion(first);
        const Completion& c2 = h.completion(second);
        h.note("%s: fetch accepted %+lld answered %+lld, hit %+lld %+lld, hit %+lld %+lld, paced answered %+lld",
               what, at(cf.accept), at(cf.respond), at(c1.accept), at(c1.respond), at(c2.accept),
               at(c2.respond), at(cw.respond));
        int64_t offset = (int64_t)cw.latency() - (int64_t)deadline;
        spread.add(offset);
        if (offset != 0) {
          late++;
          h.fail("%s: paced response %llu cycles after acceptance, deadline %u", what,
                 (unsigned long long)cw.latency(), deadline);
        }
        for (const Completion* c : {&cf, &c1, &c2}) {
          if (c->accept + 1 == release) h.fail("%s: request accepted in the cycle before the release", what);
        }
        // a walk takes a 40-cycle read at least, and an L2 hit 7 cycles
        if (cf.latency() >= 40) {
          h.fail("%s: fetch answered after %llu cycles, not as an L2 hit", what, (unsigned long long)cf.latency());
        }
        if (c1.latency() >= 7 || c2.latency() >= 7) {
          h.fail("%s: loads answered after %llu and %llu cycles, not as L1 hits", what,
                 (unsigned long long)c1.latency(), (unsigned long long)c2.latency());
        }
      }
    }
  }
  std::printf("MEASURE ct_release_merge %d of %d paced responses off their release cycle, offsets %lld to %lld (target 0)\n",
              late, spread.count, (long long)spread.low, (long long)spread.high);
  if (spread.count == 0) h.fail("no paced response measured");
  r.settle();
  r.expect(reg_count(paced, kCountOverrun), "no overrun with every response taken");
}
