#include <algorithm>
#include <cstdio>
#include <random>
#include <string>

#include "apb.h"
#include "fence_support.h"
#include "harness.h"
#include "port_bits.h"
#include "test_support.h"

using namespace gcr;

namespace {

constexpr uint64_t kGuestData = kGood | kRwx | kPteU;
constexpr uint64_t kAddressTarget = 32;
constexpr uint64_t kWideTarget = 80;

uint64_t mapped(World& world, Context& context, int level, uint64_t flags = kGood | kRwx) {
  uint64_t va = world.fresh_va(context, level);
  world.map(context, va, level, world.fresh_ppn(level), flags);
  return va;
}

// a VS page of a guest with its G leaf; returns the VA and sets the guest page
uint64_t guest_page(World& world, Context& context, int level, uint64_t& gppn,
                    uint64_t flags = kGood | kRwx) {
  uint64_t va = world.fresh_va(context, level);
  gppn = world.fresh_gppn(context, level);
  world.map(context, va, level, gppn, flags);
  world.map_g(context, gppn << 12, level, world.fresh_ppn(level), kGuestData);
  return va;
}

bool idle_port(const FencePort& port) {
  return port.queue.empty() && !port.presenting && port.outstanding < 0;
}

// the queues go, and an ORDER completes the INVALs that were already sent
bool stop_fences(Harness& h) {
  for (FencePort& port : h.fence_ports) {
    port.queue.clear();
    bool inval = port.presenting && port.current.op == kOpInval;
    if (!port.invals.empty() || inval) {
      FenceRequest order;
      order.op = kOpOrder;
      h.submit_fence((int)(&port - h.fence_ports.data()), order, h.now);
    }
  }
  return h.run_until([&] { return h.fences_idle(); }, 20000, "fences to finish");
}

bool wide(const FenceRequest& fence) { return !fence.address_valid; }

const int kModes[3] = {kModeSv57, kModeSv48, kModeSv39};

// translation spaces of several domains with pages that are rewritten and fenced
struct FenceWorld {
  struct Page {
    uint64_t va;
    int level;
    bool global;
    uint64_t gppn;        // guest page of a VS page
    bool napot = false;    // a first-stage 64 KiB range (the G range of a kind G space)
    bool g_napot = false;  // the guest page of a VS page lies in a G 64 KiB range
  };
  struct Space {
    Context context;
    std::vector<Page> pages;
  };
  struct Rewrite {
    WriteScope scope;
    uint64_t time;
  };

  Harness& h;
  World world;
  bool guests;
  std::vector<Space> spaces;
  std::vector<Rewrite> rewrites;
  uint64_t napot_requests = 0;
  uint64_t requests_at[5] = {0, 0, 0, 0, 0};

  FenceWorld(Harness& harness, bool two_stage, int pages) : h(harness), world(harness), guests(two_stage) {
    std::vector<uint32_t> domains = {0, (uint32_t)Point::ndomains / 2, (uint32_t)Point::ndomains - 1};
    std::sort(domains.begin(), domains.end());
    domains.erase(std::unique(domains.begin(), domains.end()), domains.end());
    // every mode at each stage, in turn over the domains and then at random
    auto mode = [&](size_t turn) { return turn < 3 ? kModes[turn] : kModes[h.random() % 3]; };
    size_t turn = 0;
    for (uint32_t domain : domains) {
      size_t first = spaces.size();
      if (!two_stage) {
        for (int s = 0; s < 2; s++) {
          Space space;
          space.context = world.single(domain, mode(turn++));
          spaces.push_back(space);
        }
      } else {
        // turns 0 and 1 hold Sv57 over Sv57x4, Sv57 over Sv39x4 and kind G under Sv57x4
        Space root;
        root.context = world.guest(domain, mode(turn), mode(turn < 3 ? 2 * turn % 3 : 3));
        spaces.push_back(root);
        Space sibling;
        sibling.context = world.guest_space(root.context, mode(turn < 3 ? (turn + 2) % 3 : 3));
        spaces.push_back(sibling);
        Space g_only;
        g_only.context = world.guest(domain, kModeBare, mode(turn < 3 ? (3 - turn) % 3 : 3));
        spaces.push_back(g_only);
        turn++;
      }
      // global pages shared by the domain's first-stage spaces, with A and D as given
      AdClearing clearing = h.tables.ad_clearing();
      h.tables.set_ad_clearing(AdClearing());
      for (int n = 0; n < 3; n++) {
        uint64_t va = (h.random() & ((1ull << 37) - 1)) & ~0xfffull;
        uint64_t target = two_stage ? world.fresh_gppn(spaces[first].context, 0) : world.fresh_ppn(0);
        if (two_stage) {
          world.map_g(spaces[first].context, target << 12, 0, world.fresh_ppn(0), kGuestData);
        }
        for (size_t s = first; s < spaces.size(); s++) {
          Context& context = spaces[s].context;
          if (context.s1mode == kModeBare) continue;
          world.reserve(context, va, 0);
          world.map(context, va, 0, target, kGood | kRwx | kPteG);
          spaces[s].pages.push_back(Page{va, 0, true, target});
        }
      }
      if (clearing.enabled()) clearing.seed = h.random();
      h.tables.set_ad_clearing(clearing);
      for (size_t s = first; s < spaces.size(); s++) {
        for (int n = 0; n < pages; n++) add_page(spaces[s]);
      }
    }
  }

  static uint64_t random_flags(Harness& h) {
    static const uint64_t kinds[] = {kPteR, kPteR | kPteW, kPteX, kRwx, kRwx};
    uint64_t flags = kGood | kinds[h.random() % 5];
    if (h.random() % 4 == 0) flags |= kPteU;
    return flags;
  }

  // largest leaf level that a page of the space may take, so that its guest page
  // fits the G stage
  static int top_level(const Context& context) {
    bool vs = context.virt && context.s1mode != kModeBare;
    int first = context.s1mode == kModeBare ? 9 : mode_levels(context.s1mode) - 1;
    int g = context.virt ? mode_levels(context.gmode) - 1 : 9;
    if (vs && context.gmode == kModeSv39) g = 2;
    return std::min(first, g);
  }

  void add_page(Space& space) {
    Context& context = space.context;
    int level = h.random() % 8 == 0 ? 1 : 0;
    // now and then a 512 GiB or 256 TiB leaf where the modes allow it
    int top = top_level(context);
    if (top >= 3 && h.random() % 24 == 0) level = 3 + (int)(h.random() % (top - 2));
    if (space.pages.size() == 3 && top >= 3) level = top;
    Page page{0, level, false, 0};
    // one in six 4 KiB mappings is a 64 KiB range, at each stage
    page.napot = level == 0 && h.random() % 6 == 0;
    bool vs = context.virt && context.s1mode != kModeBare;
    page.g_napot = vs && level == 0 && h.random() % 6 == 0;
    if (vs && (page.napot || page.g_napot)) {
      page.va = world.map_two_stage_napot(context, random_flags(h), kGuestData, page.napot,
                                          page.g_napot);
      page.gppn = pte_ppn(h.memory.read(world.pte_address(context, page.va, 0)));
      if (page.napot) page.gppn &= ~kNapotPpnMask;
    } else if (vs) {
      page.va = guest_page(world, context, level, page.gppn, random_flags(h));
    } else if (page.napot) {
      page.va = world.fresh_napot_va(context);
      world.map_napot(context, page.va, world.fresh_napot_ppn(),
                      context.virt ? kGuestData : random_flags(h));
    } else {
      page.va = mapped(world, context, level, context.virt ? kGuestData : random_flags(h));
    }
    space.pages.push_back(page);
  }

  Request random_request() {
    Space& space = spaces[h.random() % spaces.size()];
    const Page& page = space.pages[h.random() % space.pages.size()];
    RequestBits bits;
    bits.access = (int)(h.random() % 3);
    bits.priv = h.random() & 1 ? kPrivS : kPrivU;
    bits.sum = h.random() & 1;
    bits.mxr = h.random() & 1;
    uint64_t span = page.napot ? kNapotBytes : 1ull << (12 + 9 * page.level);
    napot_requests += page.napot || page.g_napot;
    requests_at[page.level]++;
    Request request = make_request(space.context, page.va + (h.random() % span & ~7ull), bits);
    h.random_enables(request);
    return request;
  }

  // rewrite one leaf (first stage, or G stage of a VS page or kind G space)
  // global pages stay the same in every space, so only their G leaf changes
  // a rewritten leaf gets A or D clear as often as a built one
  uint64_t thinned(uint64_t flags, bool g_stage) {
    const AdClearing& clearing = h.tables.ad_clearing();
    return h.tables.thin_ad(flags, g_stage ? clearing.g_leaf : clearing.first);
  }

  WriteScope rewrite() {
    Space* chosen = nullptr;
    Page* chosen_page = nullptr;
    while (!chosen) {
      Space& space = spaces[h.random() % spaces.size()];
      Page& page = space.pages[h.random() % space.pages.size()];
      if (page.global && !space.context.virt) continue;
      chosen = &space;
      chosen_page = &page;
    }
    Space& space = *chosen;
    Page& page = *chosen_page;
    Context& context = space.context;
    bool g_write = context.virt && context.s1mode != kModeBare && (page.global || h.random() % 3 == 0);
    // a 64 KiB range is rewritten whole, its sixteen PTEs alike
    bool range = g_write ? page.g_napot : page.napot;
    if (g_write && range) {
      uint64_t value = make_napot_pte(world.fresh_napot_ppn(), thinned(kGuestData, true));
      for (uint64_t k = 0; k < 16; k++) {
        scoped_write_g(h, world, context, ((page.gppn & ~kNapotPpnMask) + k) << 12, 0, value);
      }
    } else if (g_write) {
      scoped_write_g(h, world, context, page.gppn << 12, page.level,
                     make_pte(world.fresh_ppn(page.level), thinned(kGuestData, true)));
    } else if (context.virt && context.s1mode != kModeBare && range) {
      uint64_t gppn = world.fresh_napot_gppn(context);
      if (page.g_napot) {
        world.map_g_napot(context, gppn << 12, world.fresh_napot_ppn(), kGuestData);
      } else {
        for (uint64_t k = 0; k < 16; k++) {
          world.map_g(context, (gppn + k) << 12, 0, world.fresh_ppn(0), kGuestData);
        }
      }
      scoped_write_range(h, world, context, page.va,
                         make_napot_pte(gppn, thinned(random_flags(h), false)));
      page.gppn = gppn;
    } else if (context.virt && context.s1mode != kModeBare) {
      uint64_t gppn = world.fresh_gppn(context, page.level);
      world.map_g(context, gppn << 12, page.level, world.fresh_ppn(page.level), kGuestData);
      scoped_write(h, world, context, page.va, page.level,
                   make_pte(gppn, thinned(random_flags(h), false)), true);
      page.gppn = gppn;
      page.g_napot = false;
    } else if (range) {
      uint64_t flags = thinned(context.virt ? kGuestData : random_flags(h), context.virt);
      uint64_t value = make_napot_pte(world.fresh_napot_ppn(), flags);
      scoped_write_range(h, world, context, page.va, value);
    } else {
      uint64_t flags = thinned(context.virt ? kGuestData : random_flags(h), context.virt);
      scoped_write(h, world, context, page.va, page.level,
                   make_pte(world.fresh_ppn(page.level), flags), true);
    }
    WriteScope written;
    written.kind = g_write ? kKindG : (context.virt ? (context.s1mode == kModeBare ? kKindG : kKindVS) : kKindS);
    written.domain = context.domain;
    written.asid = context.asid;
    written.global = page.global && !g_write;
    written.vmid = context.vmid;
    uint64_t span = range ? kNapotBytes : 1ull << (12 + 9 * page.level);
    uint64_t base = g_write ? page.gppn << 12 : page.va;
    written.first = base & ~(span - 1);
    written.last = written.first + span - 1;
    rewrites.push_back(Rewrite{written, h.now});
    return written;
  }

  // a fence that retires the write, with a random choice among the filters that still match
  FenceRequest covering(const WriteScope& scope) {
    FenceRequest fence;
    fence.domain = h.random() & 1 ? scope.domain : (uint32_t)(h.random() % Point::ndomains);
    fence.domain_only = fence.domain == scope.domain && (h.random() & 1);
    fence.asid = scope.asid;
    fence.vmid = scope.vmid;
    fence.address_valid = h.random() & 1;
    uint64_t span = scope.last - scope.first + 1;
    fence.address = scope.first + (h.random() % span & ~0xfffull);
    if (scope.kind == kKindS) {
      fence.type = kSfenceVma;
      fence.asid_valid = !scope.global && (h.random() & 1);
    } else if (scope.kind == kKindVS && h.random() % 3) {
      fence.type = kHfenceVvma;
      fence.vmid_valid = h.random() & 1;
      fence.asid_valid = !scope.global && (h.random() & 1);
    } else {
      fence.type = h.random() % 4 == 0 ? 3 : kHfenceGvma;
      fence.vmid_valid = h.random() & 1;
      fence.asid_valid = h.random() & 1;
      fence.asid = (uint32_t)h.random() & 0xffff;
      if (scope.kind == kKindVS) fence.address = (h.random() & ((1ull << 40) - 1)) & ~0xfffull;
    }
    return fence;
  }

  FenceRequest random_fence() {
    Space& space = spaces[h.random() % spaces.size()];
    const Page& page = space.pages[h.random() % space.pages.size()];
    FenceRequest fence;
    fence.type = (int)(h.random() % 4);
    fence.address_valid = h.random() & 1;
    fence.address = h.random() & 1 ? page.va : (page.gppn << 12);
    fence.asid_valid = h.random() & 1;
    fence.asid = space.context.asid;
    fence.vmid_valid = h.random() & 1;
    fence.vmid = h.random() % 8 ? space.context.vmid : (uint32_t)h.random() & 0x3fff;
    fence.domain = h.random() % 8 ? space.context.domain : (uint32_t)(h.random() % 16);
    fence.domain_only = h.random() & 1;
    return fence;
  }

  uint64_t retired() const {
    uint64_t count = 0;
    for (const Rewrite& rewrite : rewrites) {
      for (const FenceRecord& record : h.fence_log) {
        if (record.request.op == kOpOrder) continue;
        if (record.accept < rewrite.time || record.raised == ~0ull) continue;
        Fence fence;
        fence.type = record.request.type;
        fence.address = record.request.address;
        fence.address_valid = record.request.address_valid;
        fence.asid = record.request.asid;
        fence.asid_valid = record.request.asid_valid;
        fence.vmid = record.request.vmid;
        fence.vmid_valid = record.request.vmid_valid;
        fence.domain = record.request.domain;
        fence.domain_only = record.request.domain_only;
        PteScope scope;
        scope.kind = rewrite.scope.kind;
        scope.domain = rewrite.scope.domain;
        scope.asid = rewrite.scope.asid;
        scope.global = rewrite.scope.global;
        scope.vmid = rewrite.scope.vmid;
        scope.first = rewrite.scope.first;
        scope.last = rewrite.scope.last;
        scope.leaf = rewrite.scope.leaf;
        if (fence_retires(fence, scope)) {
          count++;
          break;
        }
      }
    }
    return count;
  }
};

// PTE reads of one attempt in the request's modes, as for constant-time walks
uint64_t attempt_reads(const Request& request) {
  auto levels = [](int mode) -> uint64_t { return mode == kModeBare ? 0 : mode_levels(mode); };
  uint64_t first = levels(request.s1mode);
  uint64_t g = request.virt ? levels(request.gmode) : 0;
  if (!request.virt) return first;
  if (request.s1mode == kModeBare) return g;
  return first * (g + 1) + g;
}

// exclusive pairs that the updates of one walk can take, as for constant-time walks
uint64_t update_pairs(const Request& request) {
  if (!request.adue && !request.gadue) return 0;
  if (!request.virt || request.s1mode == kModeBare) return 1;
  return mode_levels(request.s1mode) + 3;
}

// reads and writes of one attempt; the slave answers a write as late as a read
uint64_t attempt_accesses(const Request& request) {
  return attempt_reads(request) + 2 * update_pairs(request);
}

// a write of the slave answered OKAY (lost monitor) while the request was in flight: the
// pair is repeated, which the bound does not cover
bool saw_lost_write(const Harness& h, const Completion& c) {
  for (const AxiWrite& write : h.axi.writes) {
    bool during = write.accept >= c.accept && write.accept <= c.respond;
    if (during && write.resp == kRespOkay) return true;
  }
  return false;
}

// response-time bound under fences (Fences, Latency and progress) for a request
// whose core takes every response in the cycle it is offered and that is never
// answered with a retry
struct ResponseBound {
  uint64_t lmem = 0;
  uint64_t lar = 0;
  uint64_t nmax = 0;
  // with INVALs in the mix, the wait behind fence work takes its form for two slots per core
  bool two_slots = false;
  uint64_t tr() const { return lmem + Point::nwalkers * (lar + 3) + 12; }
  uint64_t tw(uint64_t n) const { return (Point::ncores + 3) * n * tr(); }
  uint64_t tf() const {
    uint64_t s = Point::sets_per_bank;
    if (two_slots) return 4 * s + Point::ncores * (2 * Point::ndomains + 3) + 16;
    return 3 * s + Point::ncores * (Point::ndomains + 1) + 16;
  }
  uint64_t tb() const { return (4 * Point::ncores + Point::nwalkers) * tf(); }
  uint64_t tq() const {
    uint64_t walks = (32 * Point::ndomains + Point::nwalkers - 1) / Point::nwalkers;
    return walks * (tw(nmax) + tb() + 4);
  }
  uint64_t t(uint64_t n) const { return (Point::ncores + 3) * (2 * tb() + tq() + tw(n) + 24); }
};

void random_fences(Harness& h, FenceWorld& fw, uint64_t count) {
  h.axi.value_at_return = true;
  // memory with a worst case of 200 cycles from address to data beat: no data stall,
  // and reads due together return one a cycle, so the latest is NWALKERS - 1 behind;
  // a read or write address, and write data, waits at most four cycles for its ready
  h.axi.rvalid_stall = 0.0;
  h.axi.bvalid_stall = 0.0;
  h.axi.latency_max = 200 - (Point::nwalkers - 1);
  h.axi.arready_max_wait = 4;
  // with svinval set, part of the fences go as INVALs behind which the core sends an ORDER,
  // with a second INVAL now and then, and part as code 3; the draws come from a stream of
  // their own, so that without svinval the test is that of release 1.3
  bool svinval = plusarg_number("svinval", 1) != 0;
  std::mt19937_64 ops(plusarg_number("seed", 1) * 0x2545F4914F6CDD1Dull + 11);
  uint64_t batches = 0, pairs = 0, reserved = 0;
  auto send = [&](int core, FenceRequest fence, uint64_t when) {
    int pick = svinval ? (int)(ops() % 10) : 0;
    if (pick < 4) {
      h.submit_fence(core, fence, when);
      return;
    }
    if (pick == 4) {
      fence.op = kOpReserved;
      h.submit_fence(core, fence, when);
      reserved++;
      return;
    }
    fence.op = kOpInval;
    h.submit_fence(core, fence, when);
    if (ops() % 3 == 0) {
      FenceRequest second = ops() & 1 ? fw.random_fence() : fw.covering(fw.rewrite());
      second.op = kOpInval;
      h.submit_fence(core, second, when);
      pairs++;
    }
    FenceRequest order;
    order.op = kOpOrder;
    order.type = (int)(ops() % 4);
    order.address = ops();
    order.address_valid = ops() & 1;
    order.asid_valid = ops() & 1;
    order.domain = (uint32_t)(ops() % 16);
    h.submit_fence(core, order, when);
    batches++;
  };
  ResponseBound bound;
  bound.lmem = 200;
  bound.lar = 4;
  bound.two_slots = svinval;
  for (const FenceWorld::Space& space : fw.spaces) {
    Request probe = make_request(space.context, 0, kLoad);
    probe.adue = true;
    probe.gadue = true;
    bound.nmax = std::max(bound.nmax, attempt_accesses(probe));
  }
  h.watchdog = bound.t(bound.nmax);
  h.note("response-time bound: Tr %llu, Tw(Nmax) %llu, Tb %llu, Tq %llu, T(Nmax %llu) %llu; "
         "the watchdog is set at T", (unsigned long long)bound.tr(),
         (unsigned long long)bound.tw(bound.nmax), (unsigned long long)bound.tb(),
         (unsigned long long)bound.tq(), (unsigned long long)bound.nmax,
         (unsigned long long)h.watchdog);
  std::vector<uint64_t> issued(Point::ncores, 0);
  // even cores take every response when offered, so the bound applies to their
  // requests; odd cores hold theirs at random
  for (CorePort& port : h.cores) {
    port.readiness = port.core % 2 ? Readiness::Random : Readiness::Always;
    port.ready_probability = 0.5 + 0.06 * (port.core % 7);
    port.pick_by_ready = true;
    port.source = [&, count](int core, unsigned ready, Request& request) {
      if (issued[core] >= count || !ready || h.random() % 3 == 0) return false;
      request = fw.random_request();
      issued[core]++;
      return true;
    };
  }
  for (FencePort& port : h.fence_ports) {
    port.done_readiness = Readiness::Random;
    port.done_probability = 0.6;
  }
  uint64_t next_write = h.now + 200;
  uint64_t next_burst = h.now + 700;
  uint64_t fences = 0, bursts = 0;
  h.run_until([&] {
    if (h.now >= next_write) {
      WriteScope scope = fw.rewrite();
      if (h.random() % 5 < 3) {
        int core = (int)(h.random() % Point::ncores);
        send(core, fw.covering(scope), h.now + h.random() % 8);
        fences++;
      }
      next_write = h.now + 40 + h.random() % 120;
    }
    if (h.now >= next_burst) {
      // fences of every core in one cycle
      for (int c = 0; c < Point::ncores; c++) {
        if (!idle_port(h.fence_ports[c])) continue;
        send(c, h.random() & 1 ? fw.random_fence() : fw.covering(fw.rewrite()), h.now + 2);
        fences++;
      }
      bursts++;
      next_burst = h.now + 500 + h.random() % 1000;
    }
    for (int c = 0; c < Point::ncores; c++) {
      FencePort& port = h.fence_ports[c];
      if (port.queue.size() < 2 && h.random() % 200 == 0) {
        send(c, fw.random_fence(), h.now);
        fences++;
      }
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
  if (!stop_fences(h)) return;
  for (CorePort& port : h.cores) port.readiness = Readiness::Always;
  uint64_t done = 0, worst = 0;
  for (const Completion& c : h.completions()) {
    if (!c.done) continue;
    done++;
    worst = std::max(worst, c.latency());
  }
  // every request of a core that took each response when offered, against T
  Registers r(h);
  std::vector<uint32_t> retries(Point::ndomains, 0);
  for (int d = 0; d < Point::ndomains; d++) retries[d] = r.apb.read(reg_count(d, kCountRetry)).data;
  uint64_t checked = 0, over = 0, uncovered = 0, worst_ratio_num = 0, worst_ratio_den = 1;
  for (const Completion& c : h.completions()) {
    if (!c.done || c.core % 2) continue;
    uint64_t limit = bound.t(attempt_accesses(c.request));
    checked++;
    if (c.latency() * worst_ratio_den > worst_ratio_num * limit) {
      worst_ratio_num = c.latency();
      worst_ratio_den = limit;
    }
    if (c.latency() <= limit) continue;
    if (saw_lost_write(h, c)) {
      uncovered++;
      h.note("NOT CHECKED: core %d tag %02x answered after %llu cycles, over T %llu, and an A/D "
             "write lost its monitor while it was in flight", c.core, c.tag,
             (unsigned long long)c.latency(), (unsigned long long)limit);
      continue;
    }
    if (retries[c.request.domain]) {
      uncovered++;
      h.note("NOT CHECKED: core %d tag %02x answered after %llu cycles, over T %llu, and its "
             "domain had %u retries, for which the specification gives no bound", c.core, c.tag,
             (unsigned long long)c.latency(), (unsigned long long)limit, retries[c.request.domain]);
      continue;
    }
    over++;
    h.fail("core %d tag %02x accepted %llu answered after %llu cycles, over the bound T %llu: %s",
           c.core, c.tag, (unsigned long long)c.accept, (unsigned long long)c.latency(),
           (unsigned long long)limit, c.request.describe().c_str());
  }
  h.note("response-time bound: %llu requests of cores that take every response checked, %llu "
         "over T, %llu over T in a domain with retries; longest %llu of its T %llu",
         (unsigned long long)checked, (unsigned long long)over, (unsigned long long)uncovered,
         (unsigned long long)worst_ratio_num, (unsigned long long)worst_ratio_den);
  if (checked == 0) h.fail("no request of a core that takes every response was answered");
  uint64_t retired = fw.retired();
  h.note("random fences: %llu responses, %llu rewrites, %llu retired by a fence, %zu fences "
         "accepted (%llu planned, %llu bursts), longest latency %llu",
         (unsigned long long)done, (unsigned long long)fw.rewrites.size(),
         (unsigned long long)retired, h.fence_log.size(), (unsigned long long)fences,
         (unsigned long long)bursts, (unsigned long long)worst);
  if (retired == 0) h.fail("no rewrite was retired by a fence, so the old-or-new rule never narrowed");
  h.note("random fences: %llu exclusive reads, %llu A/D writes accepted, %llu landed, %llu lost, "
         "%llu not allowed by the model", (unsigned long long)h.axi.exclusive_reads,
         (unsigned long long)h.axi.writes_accepted, (unsigned long long)h.writes_landed(),
         (unsigned long long)h.axi.writes_lost, (unsigned long long)h.write_failures());
  if (h.writes_landed() == 0) h.fail("no A/D write landed");
  h.note("random fences: %llu requests to 64 KiB ranges", (unsigned long long)fw.napot_requests);
  if (fw.napot_requests == 0) h.fail("no request went to a 64 KiB range");
  std::string modes;
  bool sv57 = false, sv57x4 = false;
  for (const FenceWorld::Space& space : fw.spaces) {
    modes += " " + std::to_string(space.context.s1mode) + "/" + std::to_string(space.context.gmode);
    sv57 = sv57 || space.context.s1mode == kModeSv57;
    sv57x4 = sv57x4 || (space.context.virt && space.context.gmode == kModeSv57);
  }
  h.note("random fences: spaces by first-stage/G-stage mode%s; requests by leaf level %llu %llu "
         "%llu %llu %llu", modes.c_str(), (unsigned long long)fw.requests_at[0],
         (unsigned long long)fw.requests_at[1], (unsigned long long)fw.requests_at[2],
         (unsigned long long)fw.requests_at[3], (unsigned long long)fw.requests_at[4]);
  if (!sv57 || (fw.guests && !sv57x4)) h.fail("no space in Sv57 or no guest in Sv57x4");
  if (fw.requests_at[3] == 0 || fw.requests_at[4] == 0) {
    h.fail("no request went to a 512 GiB or to a 256 TiB leaf");
  }
  for (int c = 0; c < Point::ncores; c++) {
    const FencePort& port = h.fence_ports[c];
    if (port.accepted_count != port.done_count) {
      h.fail("core %d: %llu fences accepted, %llu done", c, (unsigned long long)port.accepted_count,
             (unsigned long long)port.done_count);
    }
  }
  if (svinval) {
    uint64_t invals = 0, incomplete = 0, code3 = 0;
    for (const FenceRecord& record : h.fence_log) {
      code3 += record.request.op == kOpReserved;
      if (record.request.op != kOpInval) continue;
      invals++;
      incomplete += record.completed_by < 0 || record.done == ~0ull;
    }
    h.note("random fences: %llu INVALs accepted; %llu batches planned (%llu of two INVALs), %llu "
           "fences planned as code 3", (unsigned long long)invals, (unsigned long long)batches,
           (unsigned long long)pairs, (unsigned long long)reserved);
    if (invals == 0 || code3 == 0) h.fail("no INVAL or no code 3 was accepted");
    if (incomplete) h.fail("%llu INVALs never completed by a FENCE or ORDER", (unsigned long long)incomplete);
  }
}

}  // namespace

GCR_TEST(fence_r6_progress, "R6: back-to-back fences from one core while another domain walks; the walk completes") {
  start(h);
  World world(h);
  h.axi.keep_log = true;
  h.axi.value_at_return = true;
  Context fencing = world.single(0, kModeSv39);
  Context other_space = world.single(0, kModeSv39);
  Context walking = world.single(1, kModeSv48);
  if (other_space.asid == walking.asid) other_space = world.single(0, kModeSv39);
  const char* phases[4] = {"domain-only fences of domain 0", "fences of another ASID",
                           "fences without filters", "fences without filters every 23 cycles"};
  for (int phase = 0; phase < 4; phase++) {
    for (int n = 0; n < 3; n++) {
      uint64_t region = world.fresh_va(walking, 3);
      uint64_t va = region + ((h.random() % 512) << 30) + ((h.random() % 512) << 12);
      world.map(walking, va, 0, world.fresh_ppn(0), kGood | kRwx);
      uint64_t root = world.pte_address(walking, va, 3);
      uint64_t leaf = world.pte_address(walking, va, 0);
      uint64_t begin = h.now;
      int id = h.submit(1, make_request(walking, va, kLoad), begin);
      uint64_t next = h.now;
      h.run_until([&] {
        if (h.completion(id).done) return true;
        if (idle_port(h.fence_ports[0]) && h.now >= next) {
          FenceFilter filter;
          Context& context = phase == 1 ? other_space : fencing;
          filter.domain_only = phase == 0;
          filter.asid = phase == 1;
          h.submit_fence(0, fence_for(context, 0, filter), h.now);
          next = phase == 3 ? h.now + 23 : h.now;
        }
        return false;
      }, 400000, "walk under the fence stream");
      if (!stop_fences(h)) return;
      uint64_t attempts = reads_after(h, root, begin - 1);
      uint64_t leaves = reads_after(h, leaf, begin - 1);
      h.note("R6 %s: walk %d took %llu attempts, %llu leaf reads, latency %llu", phases[phase], n,
             (unsigned long long)attempts, (unsigned long long)leaves,
             (unsigned long long)h.completion(id).latency());
      if (!h.completion(id).done) {
        h.fail("R6 %s: the walk never completed", phases[phase]);
        return;
      }
      if (phase < 2 && (attempts != 1 || leaves != 1)) {
        h.fail("R6 %s: a walk of another context restarted (%llu root reads, %llu leaf reads)",
               phases[phase], (unsigned long long)attempts, (unsigned long long)leaves);
      }
      // at most NCORES + 3 attempts per walk and NCORES + 3 walks per request
      uint64_t limit = (uint64_t)(Point::ncores + 3) * (Point::ncores + 3);
      if (attempts > limit) {
        h.fail("R6 %s: %llu attempts, bound %llu", phases[phase], (unsigned long long)attempts,
               (unsigned long long)limit);
      }
    }
  }
}

GCR_TEST(fence_r9_fractured, "R9: fences inside a guest superpage mapped by 4 KiB G-stage pages, then every 4 KiB page of it") {
  start(h);
  World world(h);
  fixed_memory(h, 3, true);
  Context context = world.guest(1 % Point::ndomains, kModeSv39, kModeSv39);
  uint64_t va = world.fresh_va(context, 1);
  auto back_with_g_pages = [&](uint64_t gppn) {
    for (uint64_t k = 0; k < 512; k++) {
      world.map_g(context, (gppn + k) << 12, 0, world.fresh_ppn(0), kGuestData);
    }
  };
  uint64_t gppn = world.fresh_gppn(context, 1);
  back_with_g_pages(gppn);
  world.map(context, va, 1, gppn, kGood | kRwx);
  auto every_page = [&](const char* what) {
    std::vector<int> ids;
    for (uint64_t k = 0; k < 512; k++) {
      ids.push_back(h.submit((int)(k % Point::ncores),
                             make_request(context, va + (k << 12) + 8 * (k & 7), k & 1 ? kFetch : kLoad)));
    }
    h.drain(2000000);
    int stale = 0;
    for (int id : ids) stale += !is_current(h, id);
    if (stale) h.fail("R9 %s: %d of 512 pages answered with an old translation", what, stale);
  };
  every_page("fill");

  // the guest superpage moves to another guest page; an address fence anywhere inside
  for (int round = 0; round < 2; round++) {
    uint64_t moved = world.fresh_gppn(context, 1);
    back_with_g_pages(moved);
    scoped_write(h, world, context, va, 1, make_pte(moved, kGood | kRwx), true);
    FenceFilter filter;
    filter.address = true;
    filter.asid = round == 1;
    int fence = h.submit_fence(0, fence_for(context, va + ((h.random() % 512) << 12), filter), h.now);
    if (!wait_fence(h, fence)) return;
    h.note("R9 HFENCE.VVMA by address: latency %llu", (unsigned long long)fence_latency(h, fence));
    every_page(round ? "after HFENCE.VVMA with address and ASID" : "after HFENCE.VVMA with address");
    gppn = moved;
  }

  // one G-stage page under it changes; HFENCE.GVMA by its GPA with and without VMID
  for (int round = 0; round < 2; round++) {
    uint64_t gpa = (gppn + h.random() % 512) << 12;
    scoped_write_g(h, world, context, gpa, 0, make_pte(world.fresh_ppn(0), kGuestData));
    FenceFilter filter;
    filter.address = true;
    filter.vmid = round == 0;
    int fence = h.submit_fence(Point::ncores - 1, fence_of_type(kHfenceGvma, context, gpa, filter), h.now);
    if (!wait_fence(h, fence)) return;
    h.note("R9 HFENCE.GVMA by address: latency %llu", (unsigned long long)fence_latency(h, fence));
    every_page(round ? "after HFENCE.GVMA with address only" : "after HFENCE.GVMA with address and VMID");
  }
}

GCR_TEST(fence_r10_all_cores, "R10: every core sends a fence in one cycle; each is applied and gets its own done") {
  start(h);
  World world(h);
  h.axi.value_at_return = true;
  Context single = world.single(0, kModeSv39);
  Context guest = world.guest(1 % Point::ndomains, kModeSv39, kModeSv39);
  std::vector<uint64_t> s_pages, v_pages, g_pages;
  for (int c = 0; c < Point::ncores; c++) {
    s_pages.push_back(mapped(world, single, 0));
    uint64_t gppn = 0;
    v_pages.push_back(guest_page(world, guest, 0, gppn));
    g_pages.push_back(gppn);
  }
  auto touch = [&] {
    std::vector<int> ids;
    for (int c = 0; c < Point::ncores; c++) {
      for (int n = 0; n < Point::ncores; n++) {
        ids.push_back(h.submit(c, make_request(single, s_pages[n] + 8 * c, kLoad)));
        ids.push_back(h.submit(c, make_request(guest, v_pages[n] + 8 * c, kLoad)));
      }
    }
    h.drain(2000000);
    return ids;
  };
  touch();
  auto move_guest_page = [&](int c) {
    g_pages[c] = world.fresh_gppn(guest, 0);
    world.map_g(guest, g_pages[c] << 12, 0, world.fresh_ppn(0), kGuestData);
    scoped_write(h, world, guest, v_pages[c], 0, make_pte(g_pages[c], kGood | kRwx), true);
  };
  uint64_t worst_address = 0, worst_wide = 0;
  for (int round = 0; round < 6; round++) {
    std::vector<int> fences;
    uint64_t when = h.now + 3;
    for (int c = 0; c < Point::ncores; c++) {
      FenceFilter filter;
      FenceRequest fence;
      switch ((c + round) % 6) {
        case 0:
          scoped_write(h, world, single, s_pages[c], 0, make_pte(world.fresh_ppn(0), kGood | kRwx), true);
          filter.address = true;
          fence = fence_for(single, s_pages[c], filter);
          break;
        case 1:
          scoped_write(h, world, single, s_pages[c], 0, make_pte(world.fresh_ppn(0), kGood | kRwx), true);
          filter.asid = true;
          fence = fence_for(single, 0, filter);
          break;
        case 2:
          move_guest_page(c);
          filter.address = true;
          fence = fence_for(guest, v_pages[c], filter);
          break;
        case 3:
          move_guest_page(c);
          filter.asid = round & 1;
          fence = fence_for(guest, 0, filter);
          break;
        case 4:
          scoped_write_g(h, world, guest, g_pages[c] << 12, 0, make_pte(world.fresh_ppn(0), kGuestData));
          filter.vmid = true;
          fence = fence_of_type(kHfenceGvma, guest, 0, filter);
          break;
        default:
          scoped_write_g(h, world, guest, g_pages[c] << 12, 0, make_pte(world.fresh_ppn(0), kGuestData));
          filter.address = true;
          filter.vmid = true;
          fence = fence_of_type(kHfenceGvma, guest, g_pages[c] << 12, filter);
          break;
      }
      fence.domain_only = round >= 3;
      fences.push_back(h.submit_fence(c, fence, when));
    }
    for (int id : fences) {
      if (!wait_fence(h, id)) return;
    }
    for (int c = 0; c < Point::ncores; c++) {
      const FenceRecord* record = h.fence_of(fences[c]);
      uint64_t latency = fence_latency(h, fences[c]);
      h.note("R10 round %d core %d %s: accepted %llu, latency %llu", round, c,
             describe(record->request).c_str(), (unsigned long long)record->accept,
             (unsigned long long)latency);
      if (record->accept != when) {
        h.fail("R10 round %d: core %d's fence accepted in %llu, presented with the others in %llu",
               round, c, (unsigned long long)record->accept, (unsigned long long)when);
      }
      if (wide(record->request)) {
        worst_wide = std::max(worst_wide, latency);
      } else {
        worst_address = std::max(worst_address, latency);
      }
    }
    std::vector<int> ids = touch();
    int stale = 0;
    for (int id : ids) stale += !is_current(h, id);
    if (stale) h.fail("R10 round %d: %d translations after done were old", round, stale);
  }
  h.note("R10: longest address fence %llu cycles, longest wide fence %llu cycles",
         (unsigned long long)worst_address, (unsigned long long)worst_wide);
  if (Point::is_default() && (worst_address > kAddressTarget || worst_wide > kWideTarget)) {
    h.fail("R10: latency targets missed with every core fencing at once (address %llu of %llu, "
           "wide %llu of %llu)",
           (unsigned long long)worst_address, (unsigned long long)kAddressTarget,
           (unsigned long long)worst_wide, (unsigned long long)kWideTarget);
  }
}

GCR_TEST(fence_global, "global entries: ASID fences keep them, fences without ASID remove them, VMID-wide fences clear guest globals") {
  start(h);
  World world(h);
  h.axi.value_at_return = true;
  auto expect_current = [&](const Context& context, uint64_t va, const char* what) {
    for (int c = 0; c < Point::ncores; c++) {
      int id = issue(h, c, make_request(context, va + 8 * c, kLoad));
      if (!is_current(h, id)) h.fail("%s: core %d got an old translation", what, c);
    }
  };
  auto touch = [&](const Context& context, uint64_t va) {
    for (int c = 0; c < Point::ncores; c++) h.submit(c, make_request(context, va + 16 * c, kLoad));
    h.drain();
  };

  // kind S
  Context a = world.single(0, kModeSv39);
  Context b = world.single(0, kModeSv39);
  uint64_t shared = world.fresh_va(a, 0);
  world.reserve(b, shared, 0);
  uint64_t ppn = world.fresh_ppn(0);
  world.map(a, shared, 0, ppn, kGood | kRwx | kPteG);
  world.map(b, shared, 0, ppn, kGood | kRwx | kPteG);
  uint64_t own = mapped(world, a, 0);
  touch(a, shared);
  touch(b, shared);
  touch(a, own);
  uint64_t moved = world.fresh_ppn(0);
  scoped_write(h, world, a, shared, 0, make_pte(moved, kGood | kRwx | kPteG), true, true);
  scoped_write(h, world, b, shared, 0, make_pte(moved, kGood | kRwx | kPteG), true, true);
  scoped_write(h, world, a, own, 0, make_pte(world.fresh_ppn(0), kGood | kRwx), true);
  FenceFilter asid_only;
  asid_only.asid = true;
  if (!fenced(h, 0, fence_for(a, 0, asid_only))) return;
  expect_current(a, own, "SFENCE.VMA by ASID, own page");
  if (!fenced(h, 1, fence_for(a, 0, FenceFilter()))) return;
  expect_current(a, shared, "SFENCE.VMA without ASID, global page in space a");
  expect_current(b, shared, "SFENCE.VMA without ASID, global page in space b");

  // kind VS: globals of one VMID under VVMA by ASID, VVMA by VMID and GVMA by VMID
  Context guest = world.guest(1 % Point::ndomains, kModeSv39, kModeSv39);
  Context sibling = world.guest_space(guest, kModeSv39);
  Context other = world.guest(1 % Point::ndomains, kModeSv39, kModeSv39);
  uint64_t gva = world.fresh_va(guest, 0);
  world.reserve(sibling, gva, 0);
  world.reserve(other, gva, 0);
  auto map_global = [&](Context& context, uint64_t gppn) {
    world.map(context, gva, 0, gppn, kGood | kRwx | kPteG);
  };
  uint64_t gppn = world.fresh_gppn(guest, 0);
  world.map_g(guest, gppn << 12, 0, world.fresh_ppn(0), kGuestData);
  map_global(guest, gppn);
  map_global(sibling, gppn);
  uint64_t other_gppn = world.fresh_gppn(other, 0);
  world.map_g(other, other_gppn << 12, 0, world.fresh_ppn(0), kGuestData);
  map_global(other, other_gppn);
  for (int step = 0; step < 3; step++) {
    touch(guest, gva);
    touch(sibling, gva);
    touch(other, gva);
    uint64_t next = world.fresh_gppn(guest, 0);
    world.map_g(guest, next << 12, 0, world.fresh_ppn(0), kGuestData);
    scoped_write(h, world, guest, gva, 0, make_pte(next, kGood | kRwx | kPteG), true, true);
    scoped_write(h, world, sibling, gva, 0, make_pte(next, kGood | kRwx | kPteG), true, true);
    uint64_t other_next = world.fresh_gppn(other, 0);
    world.map_g(other, other_next << 12, 0, world.fresh_ppn(0), kGuestData);
    scoped_write(h, world, other, gva, 0, make_pte(other_next, kGood | kRwx | kPteG), true, true);
    // an ASID filter keeps the globals; the fence that follows must remove them
    if (!fenced(h, 0, fence_for(guest, 0, asid_only))) return;
    FenceFilter vmid_only;
    vmid_only.vmid = true;
    FenceRequest wide_fence = step == 0   ? fence_for(guest, 0, FenceFilter())
                              : step == 1 ? fence_of_type(kHfenceGvma, guest, 0, vmid_only)
                                          : fence_of_type(kHfenceGvma, guest, 0, FenceFilter());
    if (!fenced(h, 1, wide_fence)) return;
    const char* names[3] = {"HFENCE.VVMA by VMID", "HFENCE.GVMA by VMID", "HFENCE.GVMA without filters"};
    expect_current(guest, gva, names[step]);
    expect_current(sibling, gva, names[step]);
    if (step == 2) expect_current(other, gva, "HFENCE.GVMA without filters, other VMID");
  }
}

GCR_TEST(fence_random, "random single-stage traffic from every core with page-table rewrites, hardware A/D updates and fences of every type and filter from several cores at once") {
  start(h);
  h.clear_ad_share(30, 40);
  FenceWorld fw(h, false, 24);
  random_fences(h, fw, plusarg_number("count", 150));
}

GCR_TEST(fence_random_guest, "random two-stage and G-stage traffic with VS and G rewrites, hardware A/D updates and fences of every type and filter from several cores at once") {
  start(h);
  h.clear_ad_share(30, 40);
  FenceWorld fw(h, true, 16);
  random_fences(h, fw, plusarg_number("count", 100));
}

GCR_TEST(fence_reset, "reset while fences are outstanding, and a fence presented in the first cycle after reset") {
  start(h);
  World world(h);
  h.axi.value_at_return = true;
  Context context = world.single(0, kModeSv39);
  for (int round = 0; round < 6; round++) {
    uint64_t va = mapped(world, context, 0);
    for (int c = 0; c < Point::ncores; c++) issue(h, c, make_request(context, va + 8 * c, kLoad));
    scoped_write(h, world, context, va, 0, make_pte(world.fresh_ppn(0), kGood | kRwx), true);
    // fences of every core, some wide; reset a few cycles after acceptance
    std::vector<int> fences;
    for (int c = 0; c < Point::ncores; c++) {
      FenceFilter filter;
      filter.address = c & 1;
      filter.asid = c % 3 == 0;
      fences.push_back(h.submit_fence(c, fence_for(context, va, filter), h.now + 2));
    }
    h.run_until([&] { return h.fence_of(fences[0]) != nullptr; }, 2000, "fence accepted");
    h.run(round);
    int cycles = 1 + round % 3;
    // the fence after reset is presented in the first cycle out of reset
    h.hold_reset(true);
    h.run(cycles);
    int after = h.submit_fence(0, fence_for(context, va, FenceFilter()), h.now);
    h.hold_reset(false);
    uint64_t first_cycle = h.now;
    h.run_until([&] { return h.fence_of(after) != nullptr; }, 2000, "fence after reset accepted");
    const FenceRecord* record = h.fence_of(after);
    if (!record) return;
    if (record->accept != first_cycle) {
      h.fail("reset round %d: fence presented in the first cycle after reset accepted %llu cycles "
             "later", round, (unsigned long long)(record->accept - first_cycle));
    }
    // a done for a fence abandoned by reset shows as a done with none outstanding
    if (!wait_fence(h, after)) return;
    h.wait_for_key(Point::ndomains - 1, 20000);
    for (int c = 0; c < Point::ncores; c++) {
      int id = issue(h, c, make_request(context, va + 16 * c, kLoad));
      if (!is_current(h, id)) h.fail("reset round %d: core %d got the old translation", round, c);
    }
  }
}

GCR_TEST(fence_handshake, "fence port rules: one fence outstanding per core, done held until taken, exactly one done per fence") {
  start(h);
  World world(h);
  h.axi.value_at_return = true;
  Context context = world.single(0, kModeSv39);
  std::vector<uint64_t> pages;
  for (int n = 0; n < 16; n++) pages.push_back(mapped(world, context, 0));
  for (int round = 0; round < 4; round++) {
    for (int c = 0; c < Point::ncores; c++) {
      FencePort& port = h.fence_ports[c];
      port.done_readiness = round == 1 && c == 0 ? Readiness::Hold : Readiness::Random;
      port.done_probability = 0.2 + 0.2 * round;
      uint64_t when = h.now;
      for (int n = 0; n < 8; n++) {
        FenceFilter filter;
        filter.address = h.random() & 1;
        filter.asid = h.random() & 1;
        filter.domain_only = h.random() & 1;
        when += h.random() % 6;
        h.submit_fence(c, fence_of_type((int)(h.random() % 4), context,
                                        pages[h.random() % pages.size()], filter), when);
      }
    }
    for (int n = 0; n < 40; n++) h.submit(n % Point::ncores, make_request(context, pages[n % 16] + 8 * n, kLoad));
    if (round == 1) {
      // a done held for 300 cycles stays valid and blocks only its own core
      h.run(300);
      FencePort& held = h.fence_ports[0];
      if (held.outstanding < 0) {
        h.fail("core 0: no fence outstanding while its done was held");
      } else if (held.accepted_count != held.done_count + 1) {
        h.fail("core 0: %llu fences accepted and %llu done while done was held",
               (unsigned long long)held.accepted_count, (unsigned long long)held.done_count);
      }
      held.done_readiness = Readiness::Random;
    }
    if (!h.run_until([&] { return h.fences_idle() && h.idle(); }, 200000, "fences and requests")) {
      return;
    }
  }
  for (const FenceRecord& record : h.fence_log) {
    if (record.raised == ~0ull || record.done == ~0ull) {
      h.fail("core %d: fence accepted %llu never done", record.core, (unsigned long long)record.accept);
      continue;
    }
    if (record.raised <= record.accept || record.done < record.raised) {
      h.fail("core %d: fence accepted %llu raised done %llu taken %llu", record.core,
             (unsigned long long)record.accept, (unsigned long long)record.raised,
             (unsigned long long)record.done);
    }
  }
  for (int c = 0; c < Point::ncores; c++) {
    const FencePort& port = h.fence_ports[c];
    if (port.accepted_count != 32 || port.done_count != 32) {
      h.fail("core %d: %llu fences accepted, %llu done, expected 32", c,
             (unsigned long long)port.accepted_count, (unsigned long long)port.done_count);
    }
  }
}

GCR_TEST(fence_latency, "address and ASID- or VMID-wide fence latency with six walks in flight") {
  start(h);
  World world(h);
  h.axi.value_at_return = true;
  Context walking = world.single(1 % Point::ndomains, kModeSv48);
  Context single = world.single(0, kModeSv39);
  Context guest = world.guest(2 % Point::ndomains, kModeSv39, kModeSv39);
  std::vector<uint64_t> resident, guest_pages, guest_gppns;
  for (int n = 0; n < 64; n++) resident.push_back(mapped(world, single, 0));
  for (int n = 0; n < 16; n++) {
    uint64_t gppn = 0;
    guest_pages.push_back(guest_page(world, guest, 0, gppn));
    guest_gppns.push_back(gppn);
  }
  for (uint64_t va : resident) h.submit(0, make_request(single, va, kLoad));
  for (uint64_t va : guest_pages) h.submit(1 % Point::ncores, make_request(guest, va, kLoad));
  h.drain();

  // walks from every core but the last, L2 hits from the last
  int walkers = std::max(1, Point::ncores - 1);
  for (CorePort& port : h.cores) {
    port.pick_by_ready = true;
    port.source = [&](int core, unsigned ready, Request& request) {
      if (!ready) return false;
      if (core == Point::ncores - 1 || core >= walkers) {
        request = make_request(single, resident[h.random() % resident.size()] + 8, kLoad);
        return true;
      }
      uint64_t va = world.fresh_va(walking, 0);
      world.map(walking, va, 0, world.fresh_ppn(0), kGood | kRwx);
      request = make_request(walking, va, ready & 2 ? kLoad : kFetch);
      return true;
    };
  }
  uint64_t worst_address = 0, worst_wide = 0;
  int measured_address = 0, measured_wide = 0, busy = 0;
  int want = (int)plusarg_number("fences", 24);
  for (int n = 0; n < 2 * want; n++) {
    // wait for the walks to be in flight
    uint64_t in_flight = 0;
    h.run_until([&] {
      in_flight = h.axi.pending.size() + (h.axi.presenting ? 1 : 0);
      return in_flight >= (uint64_t)std::min(Point::nwalkers, 6);
    }, 20000, "walks in flight");
    busy += in_flight >= 6;
    FenceFilter filter;
    FenceRequest fence;
    int pick = (int)(h.random() % 8);
    uint64_t gpa = guest_gppns[h.random() % guest_gppns.size()] << 12;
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
    std::printf("MEASURE fence_addr_latency %llu target %llu\n", (unsigned long long)worst_address,
                (unsigned long long)kAddressTarget);
    std::printf("MEASURE fence_wide_latency %llu target %llu\n", (unsigned long long)worst_wide,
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
      h.fail("only %d of %d fences were accepted with six walks in flight", busy,
             measured_address + measured_wide);
    }
  } else {
    h.note("not the default size, so the targets do not apply: longest address fence %llu, "
           "longest wide fence %llu",
           (unsigned long long)worst_address, (unsigned long long)worst_wide);
  }
}
