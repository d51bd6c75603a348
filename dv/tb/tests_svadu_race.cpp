#include <algorithm>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "apb.h"
#include "fence_support.h"
#include "harness.h"
#include "test_support.h"

using namespace gcr;

namespace {

constexpr int kRespExokay = 1;
constexpr uint64_t kHostLeaf = kGood | kRwx;
constexpr uint64_t kAddressTarget = 32;
constexpr uint64_t kWideTarget = 80;

uint32_t read_counter(Registers& r, uint32_t domain, uint32_t kind) {
  r.settle();
  ApbResult result = r.apb.read(reg_count(domain, kind));
  if (!result.completed || result.error) {
    r.h.fail("counter %u of domain %u not readable", kind, domain);
    return 0;
  }
  return result.data;
}

Request enabled(Request request, bool adue, bool gadue) {
  request.adue = adue;
  request.gadue = gadue;
  return request;
}

struct Counts {
  uint32_t walk = 0;
  uint32_t written = 0;
  uint32_t retried = 0;
};

Counts read_counts(Registers& r, uint32_t domain) {
  Counts counts;
  counts.walk = read_counter(r, domain, kCountWalk);
  counts.written = read_counter(r, domain, kCountAdWrite);
  counts.retried = read_counter(r, domain, kCountAdRetry);
  return counts;
}

Counts operator-(const Counts& a, const Counts& b) {
  Counts delta;
  delta.walk = a.walk - b.walk;
  delta.written = a.written - b.written;
  delta.retried = a.retried - b.retried;
  return delta;
}

// response-time bound T of the Latency and progress section. An A/D update adds
// at most two exclusive pairs to a walk, each counted here as two reads, Lmem is
// the longer of the read and the write latency, and Tq counts the walks of the
// domains that have misses, since the walker round robin skips the others.
struct SpecBound {
  uint64_t lmem = 0;
  uint64_t lar = 0;
  int n = 3;
  int nmax = 3;
  int domains = Point::ndomains;

  uint64_t tr() const { return lmem + Point::nwalkers * (lar + 3) + 12; }
  uint64_t tw(int reads) const { return (uint64_t)(Point::ncores + 3) * reads * tr(); }
  uint64_t tb() const {
    return (uint64_t)(4 * Point::ncores + Point::nwalkers) *
           (3 * Point::sets_per_bank + Point::ncores * (Point::ndomains + 1) + 16);
  }
  uint64_t tq() const {
    uint64_t turns = (32 * domains + Point::nwalkers - 1) / Point::nwalkers;
    return turns * (tw(nmax) + tb() + 4);
  }
  uint64_t t() const { return (uint64_t)(Point::ncores + 3) * (2 * tb() + tq() + tw(n) + 24); }
};

// fence latency with six reading walks in flight and requests with the enables
// set among them; every page has A and D set, so no walk writes
struct FenceFigures {
  uint64_t address = 0;
  uint64_t wide = 0;
  int measured = 0;
  int busy = 0;
};

FenceFigures fence_targets(Harness& h, World& world, int fences) {
  FenceFigures figures;
  h.axi.latency_min = 40;
  h.axi.latency_max = 200;
  h.axi.value_at_return = true;
  Context walking = world.single(1 % Point::ndomains, kModeSv48);
  Context single = world.single(0, kModeSv39);
  Context guest = world.guest(2 % Point::ndomains, kModeSv39, kModeSv39);
  std::vector<uint64_t> resident, guest_pages, guest_gpas;
  for (int n = 0; n < 64; n++) {
    uint64_t va = world.fresh_va(single, 0);
    world.map(single, va, 0, world.fresh_ppn(0), n % 4 ? kHostLeaf : kHostLeaf & ~kPteD);
    resident.push_back(va);
  }
  for (int n = 0; n < 16; n++) {
    uint64_t va = world.map_two_stage(guest, kHostLeaf, kGuestLeaf);
    guest_pages.push_back(va);
    guest_gpas.push_back(pte_ppn(h.memory.read(world.pte_address(guest, va, 0))) << 12);
  }
  for (uint64_t va : resident) h.submit(0, enabled(make_request(single, va, kLoad), true, true));
  for (uint64_t va : guest_pages) h.submit(1 % Point::ncores, enabled(make_request(guest, va, kLoad), true, true));
  h.drain();
  size_t writes_before = h.axi.writes.size();

  int walkers = std::max(1, Point::ncores - 1);
  for (CorePort& port : h.cores) {
    port.pick_by_ready = true;
    port.source = [&](int core, unsigned ready, Request& request) {
      if (!ready) return false;
      if (core == Point::ncores - 1 || core >= walkers) {
        request = make_request(single, resident[h.random() % resident.size()] + 8, kLoad);
      } else {
        uint64_t va = world.fresh_va(walking, 0);
        world.map(walking, va, 0, world.fresh_ppn(0), kHostLeaf);
        request = make_request(walking, va, ready & 2 ? kLoad : kFetch);
      }
      h.random_enables(request);
      return true;
    };
  }
  for (int n = 0; n < 2 * fences; n++) {
    uint64_t in_flight = 0;
    h.run_until([&] {
      in_flight = h.axi.pending.size() + (h.axi.presenting ? 1 : 0);
      return in_flight >= (uint64_t)std::min(Point::nwalkers, 6);
    }, 20000, "walks in flight");
    figures.busy += in_flight >= 6;
    FenceFilter filter;
    FenceRequest fence;
    int pick = (int)(h.random() % 8);
    bool address = n % 2 == 0;
    filter.address = address;
    if (address) {
      filter.asid = pick & 1;
      if (pick < 3) {
        fence = fence_for(single, resident[h.random() % resident.size()], filter);
      } else if (pick < 6) {
        fence = fence_for(guest, guest_pages[h.random() % guest_pages.size()], filter);
      } else {
        filter.vmid = true;
        fence = fence_of_type(kHfenceGvma, guest, guest_gpas[h.random() % guest_gpas.size()], filter);
      }
    } else if (pick < 3) {
      filter.asid = true;
      fence = fence_for(pick == 0 ? walking : single, 0, filter);
    } else if (pick < 6) {
      filter.asid = pick == 3;
      fence = fence_for(guest, 0, filter);
    } else {
      filter.vmid = true;
      fence = fence_of_type(kHfenceGvma, guest, 0, filter);
    }
    int id = h.submit_fence(Point::ncores - 1, fence, h.now);
    if (!wait_fence(h, id)) break;
    uint64_t latency = fence_latency(h, id);
    uint64_t& worst = address ? figures.address : figures.wide;
    worst = std::max(worst, latency);
    figures.measured++;
  }
  for (CorePort& port : h.cores) {
    port.source = nullptr;
    port.pick_by_ready = false;
  }
  h.drain(500000);
  if (h.axi.writes.size() != writes_before) {
    h.fail("%zu A/D writes while fence latency was measured over pages with A and D set",
           h.axi.writes.size() - writes_before);
  }
  return figures;
}

// a page with A and D clear in a fresh context, and a fence that marks its walk
struct WriteCase {
  Context context;
  uint64_t va = 0;
  FenceRequest fence;
};

WriteCase write_case(Harness& h, World& world, uint32_t domain, bool guest, bool address) {
  WriteCase target;
  Context& context = target.context;
  context = guest ? world.guest(domain, kModeSv39, kModeSv39) : world.single(domain, kModeSv39);
  if (guest) {
    target.va = world.map_two_stage(context, kPteV | kRwx, kGuestLeaf);
  } else {
    target.va = world.fresh_va(context, 0);
    world.map(context, target.va, 0, world.fresh_ppn(0), kPteV | kRwx);
  }
  FenceFilter filter;
  filter.address = address;
  if (guest) {
    filter.vmid = true;
    uint64_t gpa = pte_ppn(h.memory.read(world.pte_address(context, target.va, 0))) << 12;
    target.fence = fence_of_type(kHfenceGvma, context, gpa, filter);
  } else {
    filter.asid = true;
    target.fence = fence_for(context, target.va, filter);
  }
  return target;
}

void report_fences(Harness& h, const FenceFigures& figures, const char* name) {
  h.note("%s: %d fences, %d of them with six reads in flight", name, figures.measured, figures.busy);
  if (!Point::is_default()) {
    h.note("not the default size, so the targets do not apply: longest address fence %llu, longest wide fence %llu",
           (unsigned long long)figures.address, (unsigned long long)figures.wide);
    return;
  }
  std::printf("MEASURE %s_fence_addr_latency %llu target %llu\n", name, (unsigned long long)figures.address,
              (unsigned long long)kAddressTarget);
  std::printf("MEASURE %s_fence_wide_latency %llu target %llu\n", name, (unsigned long long)figures.wide,
              (unsigned long long)kWideTarget);
  if (figures.address > kAddressTarget) {
    h.fail("address fence latency %llu over %llu with the enables set", (unsigned long long)figures.address,
           (unsigned long long)kAddressTarget);
  }
  if (figures.wide > kWideTarget) {
    h.fail("wide fence latency %llu over %llu with the enables set", (unsigned long long)figures.wide,
           (unsigned long long)kWideTarget);
  }
  if (figures.busy < figures.measured) {
    h.fail("only %d of %d fences were accepted with six walks in flight", figures.busy, figures.measured);
  }
}

}  // namespace

GCR_TEST(svadu_coalesce, "every core loads or stores one page with A and D clear in the same cycle under ADUE and GADUE: responses, WALK, ADWRITE and ADRETRY against the rules, A and D in memory") {
  start(h);
  Registers r(h);
  World world(h);
  h.axi.latency_min = 40;
  h.axi.latency_max = 120;
  int rounds = (int)plusarg_number("rounds", 8);
  for (int round = 0; round < rounds; round++) {
    uint32_t domain = (uint32_t)(round % Point::ndomains);
    bool two_stage = round & 1;
    Context context = two_stage ? world.guest(domain, kModeSv39, round & 2 ? kModeSv48 : kModeSv39)
                                : world.single(domain, round & 2 ? kModeSv48 : kModeSv39);
    uint64_t va;
    std::vector<uint64_t> leaves;
    if (two_stage) {
      va = world.map_two_stage(context, kPteV | kRwx, kPteV | kRwx | kPteU);
      leaves.push_back(world.pte_address(context, va, 0));
      uint64_t gpa = pte_ppn(h.memory.read(leaves[0])) << 12;
      leaves.push_back(h.tables.pte_address(context.g, gpa, 0, false));
    } else {
      va = world.fresh_va(context, 0);
      world.map(context, va, 0, world.fresh_ppn(0), kPteV | kRwx);
      leaves.push_back(world.pte_address(context, va, 0));
    }
    std::vector<uint64_t> old_values;
    for (uint64_t leaf : leaves) old_values.push_back(h.memory.read(leaf));

    bool stores = false;
    std::vector<std::pair<int, Request>> requests;
    for (int core = 0; core < Point::ncores; core++) {
      bool store = (core + round) % 3 == 0;
      stores = stores || store;
      Request request = make_request(context, va + 8 * (h.random() % 512), store ? kStore : kLoad);
      requests.push_back({core, enabled(request, true, true)});
    }
    Counts before = read_counts(r, domain);
    uint64_t landed = h.writes_landed();
    std::vector<int> ids;
    if (!issue_together(h, requests, ids)) h.fail("round %d: requests not accepted in one cycle", round);
    h.run(8);
    Counts delta = read_counts(r, domain) - before;
    landed = h.writes_landed() - landed;

    int n = Point::ncores;
    int ptes = (int)leaves.size();
    h.note("round %d (%s, %d stores): WALK +%u, ADWRITE +%u, ADRETRY +%u", round, two_stage ? "VS" : "S",
           (int)std::count_if(requests.begin(), requests.end(), [](const std::pair<int, Request>& entry) {
             return entry.second.access == kStore;
           }),
           delta.walk, delta.written, delta.retried);
    for (int id : ids) expect_done(h, id, "request to the shared clean page");
    if (delta.written != landed) {
      h.fail("round %d: ADWRITE rose by %u, %llu writes answered EXOKAY", round, delta.written,
             (unsigned long long)landed);
    }
    // at most one landed write of each leaf per private walk
    uint32_t most = delta.walk ? (delta.walk - 1) * ptes : 0;
    if (delta.written < (uint32_t)ptes || delta.written > most) {
      h.fail("round %d: %u A/D writes landed, expected %d to %u", round, delta.written, ptes, most);
    }
    // every request sees A clear from the shared walk and walks again privately;
    // a retry response adds a walk and needs two retry events
    if (delta.walk < (uint32_t)(1 + n) || delta.walk > (uint32_t)(1 + n) + delta.retried / 2) {
      h.fail("round %d: WALK rose by %u, expected %d to %u", round, delta.walk, 1 + n, 1 + n + delta.retried / 2);
    }
    // an update ends at its second change or second lost monitor, so it meets three events at most
    if (delta.walk && delta.retried > 3 * (uint32_t)ptes * (delta.walk - 1)) {
      h.fail("round %d: ADRETRY rose by %u, more than three for each update of %u private walks", round,
             delta.retried, delta.walk - 1);
    }
    for (size_t k = 0; k < leaves.size(); k++) {
      uint64_t expected = old_values[k] | kPteA | (stores ? kPteD : 0);
      if (h.memory.read(leaves[k]) != expected) {
        h.fail("round %d: leaf at %s holds %s, expected %s", round, hex(leaves[k]).c_str(),
               hex(h.memory.read(leaves[k])).c_str(), hex(expected).c_str());
      }
    }
  }
}

GCR_TEST(svadu_retry, "the PTE is written, or the monitor dropped, between the exclusive read and write of an update: same value, permission kept or lost, PPN changed, now a pointer, now invalid, twice; results, walks, ADWRITE and ADRETRY; then one domain's PTEs under constant writes beside another domain's walks and a fence") {
  start(h);
  Registers r(h);
  World world(h);
  fixed_memory(h, 30, false);

  enum Change { kSame, kDrop, kKeeps, kLoses, kPpn, kPointer, kInvalid };
  struct Variant {
    const char* name;
    int change;
    int times;  // exclusive reads that meet the change
    uint32_t retried;
    uint32_t walks;
    uint32_t written;
  };
  // counts from the update steps: a lost monitor and a changed value each count a
  // retry event, and the second of either ends the walk with a retry response,
  // after which the request walks privately once more
  const Variant variants[] = {
      {"same value written", kSame, 1, 1, 2, 1},
      {"monitor dropped", kDrop, 1, 1, 2, 1},
      {"permission changed, still passes", kKeeps, 1, 2, 2, 1},
      {"permission changed, now fails", kLoses, 1, 2, 3, 0},
      {"PPN changed", kPpn, 1, 2, 2, 1},
      {"now a pointer", kPointer, 1, 2, 3, 1},
      {"now invalid", kInvalid, 1, 2, 3, 0},
      {"same value written twice", kSame, 2, 2, 3, 1},
      {"monitor dropped twice", kDrop, 2, 2, 3, 1},
      {"PPN changed twice", kPpn, 2, 3, 3, 1},
  };
  int core = 0;
  for (const Variant& variant : variants) {
    for (int access : {kLoad, kStore}) {
      uint32_t domain = (uint32_t)((core + 1) % Point::ndomains);
      Context context = world.single(domain, access == kStore ? kModeSv48 : kModeSv39);
      int level = variant.change == kPointer ? 1 : 0;
      uint64_t va = world.fresh_va(context, level);
      world.map(context, va, level, world.fresh_ppn(level), kPteV | kRwx);
      uint64_t leaf = world.pte_address(context, va, level);
      uint64_t request_va = va + 0x238;
      uint64_t lower_leaf = 0;
      int left = variant.times;

      h.on_exclusive_read = [&](const ExclusiveRead& read) {
        if (read.address != leaf || left == 0) return;
        left--;
        uint64_t value = h.memory.read(leaf);
        switch (variant.change) {
          case kSame: h.memory.write(leaf, value, h.now); break;
          case kDrop: h.drop_monitor(read.id); break;
          case kKeeps: scoped_write(h, world, context, va, level, value & ~kPteX, true); break;
          case kLoses:
            scoped_write(h, world, context, va, level, value & ~(access == kStore ? kPteW : kPteR | kPteW), true);
            break;
          case kPpn: scoped_write(h, world, context, va, level, make_pte(world.fresh_ppn(level), value & 0x3ff), true); break;
          case kPointer: {
            uint64_t table = h.tables.alloc_table_pages(1, 1);
            lower_leaf = (table << 12) + ((request_va >> 12) & 0x1ff) * 8;
            h.memory.write(lower_leaf, make_pte(world.fresh_ppn(0), kPteV | kRwx), h.now);
            scoped_write(h, world, context, va, level, make_pte(table, kPteV), false);
            break;
          }
          case kInvalid: scoped_write(h, world, context, va, level, 0, true); break;
        }
      };
      char what[128];
      std::snprintf(what, sizeof(what), "%s, %s", variant.name, access == kStore ? "store" : "load");
      Counts before = read_counts(r, domain);
      int id = issue(h, core, enabled(make_request(context, request_va, access), true, false));
      h.run(8);
      h.on_exclusive_read = nullptr;
      Counts delta = read_counts(r, domain) - before;
      const Completion& c = h.completion(id);
      if (left) h.fail("%s: stimulus: %d changes never made", what, left);
      if (!c.done) continue;
      if (!is_current(h, id)) {
        h.fail("%s: response %s, the translation from the PTE as last written is %s", what, c.seen.describe().c_str(),
               current_outcome(h, c.request).describe().c_str());
      }
      if (delta.retried != variant.retried || delta.walk != variant.walks || delta.written != variant.written) {
        h.fail("%s: ADRETRY +%u, WALK +%u, ADWRITE +%u; expected +%u, +%u, +%u", what, delta.retried, delta.walk,
               delta.written, variant.retried, variant.walks, variant.written);
      }
      uint64_t updated = variant.change == kPointer ? lower_leaf : leaf;
      uint64_t value = h.memory.read(updated);
      bool needs = !current_outcome(h, c.request).fault;
      uint64_t bits = kPteA | (access == kStore ? kPteD : 0);
      if (needs && (value & bits) != bits) h.fail("%s: PTE %s holds %s without A/D", what, hex(updated).c_str(), hex(value).c_str());
      if (!needs && (value & kPteA)) h.fail("%s: PTE %s holds %s, A set for a fault", what, hex(updated).c_str(), hex(value).c_str());
      h.note("%s: %s, ADRETRY +%u, WALK +%u, ADWRITE +%u", what, c.seen.describe().c_str(), delta.retried,
             delta.walk, delta.written);
      core = (core + 1) % Point::ncores;
    }
  }

  // constant writes to one domain's leaves: its updates never finish while they go on
  h.axi.latency_min = 40;
  h.axi.latency_max = 120;
  h.axi.rvalid_stall = 0.0;
  h.axi.bvalid_stall = 0.0;
  h.axi.arready_probability = 1.0;
  h.axi.awready_probability = 1.0;
  h.axi.wready_probability = 1.0;
  uint32_t busy_domain = 0;
  uint32_t quiet_domain = 1 % Point::ndomains;
  Context busy = world.single(busy_domain, kModeSv39);
  Context quiet = world.single(quiet_domain, kModeSv39);
  int busy_cores = std::max(1, Point::ncores / 2);
  std::vector<uint64_t> busy_leaves;
  std::vector<int> busy_ids;
  for (int c = 0; c < busy_cores; c++) {
    uint64_t va = world.fresh_va(busy, 0);
    world.map(busy, va, 0, world.fresh_ppn(0), kPteV | kRwx);
    busy_leaves.push_back(world.pte_address(busy, va, 0));
    busy_ids.push_back(h.submit(c, enabled(make_request(busy, va, c & 1 ? kStore : kLoad), true, false)));
  }
  uint64_t rewrites = 0;
  h.on_exclusive_read = [&](const ExclusiveRead& read) {
    if (std::find(busy_leaves.begin(), busy_leaves.end(), read.address) == busy_leaves.end()) return;
    h.memory.write(read.address, h.memory.read(read.address), h.now);
    rewrites++;
  };
  Counts busy_before = read_counts(r, busy_domain);
  uint32_t quiet_retried = read_counter(r, quiet_domain, kCountAdRetry);

  SpecBound bound;
  bound.lmem = (uint64_t)h.axi.latency_max + Point::nwalkers;
  bound.n = 3;
  bound.nmax = 3 + 4;
  bound.domains = 2;
  uint64_t limit = bound.t();
  uint64_t worst = 0;
  int quiet_count = 0;
  int fence_id = -1;
  for (int n = 0; n < 12; n++) {
    std::vector<int> ids;
    for (int c = busy_cores; c < Point::ncores; c++) {
      uint64_t va = world.fresh_va(quiet, 0);
      world.map(quiet, va, 0, world.fresh_ppn(0), kHostLeaf);
      ids.push_back(h.submit(c, enabled(make_request(quiet, va, kLoad), true, false)));
    }
    if (n == 6) {
      FenceFilter filter;
      filter.asid = true;
      fence_id = h.submit_fence(0, fence_for(busy, 0, filter), h.now);
    }
    h.run_until([&] {
      for (int id : ids) {
        if (!h.completion(id).done) return false;
      }
      return true;
    }, 20000, "walks of the other domain");
    for (int id : ids) {
      const Completion& c = h.completion(id);
      if (!c.done) continue;
      worst = std::max(worst, c.latency());
      quiet_count++;
      if (c.latency() > limit) {
        h.fail("walk of the other domain answered after %llu cycles, bound T = %llu", (unsigned long long)c.latency(),
               (unsigned long long)limit);
      }
    }
  }
  if (!wait_fence(h, fence_id)) h.fail("fence of the rewritten domain never done");
  uint64_t fence_cycles = fence_latency(h, fence_id);
  for (int id : busy_ids) {
    if (h.completion(id).done) h.fail("request %d of the rewritten domain answered while its PTE kept changing", id);
  }
  h.note("other domain: %d walks, longest %llu cycles, bound T = %llu; %llu rewrites; fence of the rewritten "
         "domain %llu cycles",
         quiet_count, (unsigned long long)worst, (unsigned long long)limit, (unsigned long long)rewrites,
         (unsigned long long)fence_cycles);
  if (Point::is_default() && fence_cycles > kWideTarget + bound.lmem) {
    h.fail("fence of the rewritten domain took %llu cycles, more than %llu and one write latency (%llu)",
           (unsigned long long)fence_cycles, (unsigned long long)kWideTarget, (unsigned long long)bound.lmem);
  }

  h.on_exclusive_read = nullptr;
  h.drain(100000);
  Counts busy_delta = read_counts(r, busy_domain) - busy_before;
  for (int id : busy_ids) {
    expect_done(h, id, "request of the rewritten domain after the writes stop");
    if (h.completion(id).done && !is_current(h, id)) h.fail("request %d of the rewritten domain: stale result", id);
  }
  if (busy_delta.retried < 2 * (uint32_t)busy_cores || busy_delta.written != (uint32_t)busy_cores) {
    h.fail("rewritten domain: ADRETRY +%u, ADWRITE +%u; expected at least %d and exactly %d", busy_delta.retried,
           busy_delta.written, 2 * busy_cores, busy_cores);
  }
  if (read_counter(r, quiet_domain, kCountAdRetry) != quiet_retried) h.fail("ADRETRY of the other domain moved");
}

GCR_TEST(svadu_fence_write, "HFENCE.GVMA and SFENCE.VMA accepted while an A/D write of a walk they mark waits for its B response: done only after it; then fence latency with six reading walks in flight and the enables set") {
  start(h);
  World world(h);
  fixed_memory(h, 20, false);
  h.axi.bvalid_stall = 0.0;
  h.axi.awready_probability = 1.0;
  h.axi.wready_probability = 1.0;
  int fence_core = Point::ncores - 1;
  uint64_t longest = 0;
  for (int round = 0; round < 8; round++) {
    WriteCase target = write_case(h, world, (uint32_t)(round % Point::ndomains), round & 1, round & 2);
    const Context& context = target.context;
    uint64_t va = target.va;
    const FenceRequest& fence = target.fence;
    uint64_t hold = 300 + 100 * (round % 3);
    int fence_id = -1;
    int write_index = -1;
    h.on_exclusive_write = [&](const AxiWrite& write) {
      if (fence_id >= 0) return;
      h.axi.bvalid_stall = 1.0;
      write_index = (int)(&write - h.axi.writes.data());
      fence_id = h.submit_fence(fence_core, fence, h.now);
    };
    size_t writes_before = h.axi.writes.size();
    uint64_t locks_before = h.axi.exclusive_reads;
    int id = h.submit(0, enabled(make_request(context, va + 0x10, round & 4 ? kStore : kLoad), true, true));
    h.run_until([&] { return fence_id >= 0 && h.fence_of(fence_id); }, 20000, "fence during the write");
    if (fence_id < 0 || !h.fence_of(fence_id)) return;
    uint64_t accepted = h.fence_of(fence_id)->accept;
    h.run_until([&] { return h.now >= accepted + hold; }, hold + 10, "B held");
    h.axi.bvalid_stall = 0.0;
    wait_fence(h, fence_id);
    h.run_until([&] { return h.completion(id).done; }, 20000, "response");
    h.on_exclusive_write = nullptr;

    const FenceRecord* record = h.fence_of(fence_id);
    const AxiWrite& write = h.axi.writes[write_index];
    char what[96];
    std::snprintf(what, sizeof(what), "round %d, %s", round, describe(fence).c_str());
    if (record->accept <= write.accept || write.returned == ~0ull || record->accept >= write.returned) {
      h.fail("%s: stimulus: fence accepted in %llu, write taken in %llu and answered in %llu", what,
             (unsigned long long)record->accept, (unsigned long long)write.accept, (unsigned long long)write.returned);
      continue;
    }
    if (record->raised == ~0ull || record->raised <= write.returned) {
      h.fail("%s: done raised in %llu, the write's B response came in %llu", what, (unsigned long long)record->raised,
             (unsigned long long)write.returned);
    }
    // the restarted walk finds the bit set, so the one pair is all
    if (h.axi.writes.size() - writes_before != 1 || h.axi.exclusive_reads - locks_before != 1) {
      h.fail("%s: %zu writes and %llu exclusive reads, expected one of each", what, h.axi.writes.size() - writes_before,
             (unsigned long long)(h.axi.exclusive_reads - locks_before));
    }
    uint64_t latency = fence_latency(h, fence_id);
    longest = std::max(longest, latency == ~0ull ? 0 : latency);
    h.note("fence with write in flight: %llu cycles (%s, B %llu cycles after acceptance)", (unsigned long long)latency,
           what, (unsigned long long)(write.returned - record->accept));
  }
  std::printf("MEASURE svadu_fence_write_in_flight %llu cycles (B response held up to 500 cycles)\n",
              (unsigned long long)longest);

  // AWREADY is held low until the AW handshake falls in A, A+1 or A+2 for the fence
  // accepted in A; in A+1 the broadcast marks the walk in the very cycle its write is taken
  for (int round = 0; round < 6; round++) {
    int offset = round % 3;
    WriteCase target = write_case(h, world, (uint32_t)((round + 1) % Point::ndomains), round >= 3, round & 1);
    uint64_t leaf = world.pte_address(target.context, target.va, 0);
    uint64_t planned = ~0ull;
    int fence_id = -1;
    int write_index = -1;
    h.axi.bvalid_stall = 0.0;
    h.axi.awready_probability = 0.0;
    h.on_cycle = [&] {
      if (fence_id < 0 && h.top->m_axi_awvalid) {
        planned = h.now + 4;
        fence_id = h.submit_fence(fence_core, target.fence, planned);
      }
      if (fence_id >= 0 && h.now + 1 == planned + offset) h.axi.awready_probability = 1.0;
    };
    h.on_exclusive_write = [&](const AxiWrite& write) {
      if (write_index >= 0) return;
      h.axi.bvalid_stall = 1.0;
      write_index = (int)(&write - h.axi.writes.data());
    };
    size_t writes_before = h.axi.writes.size();
    uint64_t locks_before = h.axi.exclusive_reads;
    uint64_t failures_before = h.write_failures();
    size_t log_before = h.axi.log.size();
    int access = round & 2 ? kStore : kLoad;
    int id = h.submit(0, enabled(make_request(target.context, target.va + 0x18, access), true, true));
    h.run_until([&] { return write_index >= 0; }, 20000, "write under the held AW");
    uint64_t taken = write_index >= 0 ? h.axi.writes[write_index].accept : h.now;
    h.run_until([&] { return h.now >= taken + 200; }, 210, "B held");
    h.axi.bvalid_stall = 0.0;
    if (fence_id >= 0) wait_fence(h, fence_id);
    h.run_until([&] { return h.completion(id).done; }, 20000, "response");
    h.on_cycle = nullptr;
    h.on_exclusive_write = nullptr;
    h.axi.awready_probability = 1.0;
    const FenceRecord* record = fence_id >= 0 ? h.fence_of(fence_id) : nullptr;
    if (!record || write_index < 0) return;

    const AxiWrite& write = h.axi.writes[write_index];
    char what[128];
    std::snprintf(what, sizeof(what), "AW at A+%d, %s %s", offset, access == kStore ? "store" : "load",
                  describe(target.fence).c_str());
    if (record->accept != planned || write.aw_accept != record->accept + offset) {
      h.fail("%s: stimulus: fence planned for %llu, accepted in %llu, AW taken in %llu", what,
             (unsigned long long)planned, (unsigned long long)record->accept, (unsigned long long)write.aw_accept);
      continue;
    }
    if (record->raised == ~0ull || write.returned == ~0ull || record->raised <= write.returned) {
      h.fail("%s: done raised in %llu, the write's B response came in %llu", what, (unsigned long long)record->raised,
             (unsigned long long)write.returned);
    }
    if (write.address != leaf || write.resp != kRespExokay || !write.checked || h.write_failures() != failures_before) {
      h.fail("%s: write of %s to %s answered %d, checked %d, %llu writes the model refused; expected the leaf %s",
             what, hex(write.data).c_str(), hex(write.address).c_str(), write.resp, (int)write.checked,
             (unsigned long long)(h.write_failures() - failures_before), hex(leaf).c_str());
    }
    uint64_t expected_bits = access == kStore ? kPteA | kPteD : kPteA;
    if ((h.memory.read(leaf) & expected_bits) != expected_bits) {
      h.fail("%s: leaf holds %s after the write landed", what, hex(h.memory.read(leaf)).c_str());
    }
    if (h.axi.writes.size() - writes_before != 1 || h.axi.exclusive_reads - locks_before != 1) {
      h.fail("%s: %zu writes and %llu exclusive reads, expected one of each", what, h.axi.writes.size() - writes_before,
             (unsigned long long)(h.axi.exclusive_reads - locks_before));
    }

    // the walk begins again after the B response and reads the leaf once more
    const Completion& c = h.completion(id);
    uint64_t restart_read = ~0ull;
    int leaf_reads = 0;
    for (size_t n = log_before; n < h.axi.log.size(); n++) {
      const AxiRead& read = h.axi.log[n];
      if (read.lock || read.accept <= write.returned || read.accept >= c.respond) continue;
      restart_read = std::min(restart_read, read.accept);
      leaf_reads += read.address == leaf;
    }
    if (restart_read == ~0ull || leaf_reads == 0) {
      h.fail("%s: no walk read of the leaf between the B response in %llu and the response in %llu", what,
             (unsigned long long)write.returned, (unsigned long long)c.respond);
      continue;
    }
    h.note("fence at AW handshake, %s: fence accepted at A=%llu, AW taken at A+%d=%llu, B at %llu, done at %llu, "
           "walk restarted with a read at %llu",
           what, (unsigned long long)record->accept, offset, (unsigned long long)write.aw_accept,
           (unsigned long long)write.returned, (unsigned long long)record->raised, (unsigned long long)restart_read);
  }

  restart(h);
  report_fences(h, fence_targets(h, world, (int)plusarg_number("fences", 24)), "svadu");
}

GCR_TEST(svadu_perf, "measured with the enables set in the traffic mix: L2 hit latency (target 6 after the L1 miss), L2 lookups per cycle (target 3.2 at default) and fence latency (32 and 80 at default)") {
  start(h);
  World world(h);

  // L2 hit latency, pages with A and D set and pages with D clear
  {
    Context single = world.single(0, kModeSv39);
    Context guest = world.guest(1 % Point::ndomains, kModeSv39, kModeSv39);
    uint64_t low = ~0ull, high = 0;
    for (int n = 0; n < 32; n++) {
      int core = n % Point::ncores;
      bool two_stage = n & 1;
      bool clean = n & 2;
      Context& context = two_stage ? guest : single;
      uint64_t va;
      if (two_stage) {
        va = world.map_two_stage(context, clean ? kHostLeaf & ~kPteD : kHostLeaf, kGuestLeaf);
      } else {
        va = world.fresh_va(context, 0);
        world.map(context, va, 0, world.fresh_ppn(0), clean ? kHostLeaf & ~kPteD : kHostLeaf);
      }
      issue(h, core, enabled(make_request(context, va, kFetch), true, true));
      int access = clean ? kLoad : (n & 4 ? kLoad : kStore);
      int id = issue(h, core, enabled(make_request(context, va + 0x100, access), true, n & 8));
      low = std::min(low, h.completion(id).latency());
      high = std::max(high, h.completion(id).latency());
    }
    std::printf("MEASURE svadu_l2_hit_latency_after_l1_miss min %llu max %llu cycles (target 6); response %llu "
                "cycles after acceptance (target 7)\n",
                (unsigned long long)(low - 1), (unsigned long long)(high - 1), (unsigned long long)high);
    if (high > 7) h.fail("L2 hit latency %llu cycles after acceptance with the enables set, target 7", (unsigned long long)high);
  }

  // L2 throughput over resident pages, a quarter of them with D clear
  restart(h);
  {
    Context context = world.single(0, kModeSv39);
    int page_count = Point::l2_entries / 2;
    std::vector<uint64_t> pages;
    std::map<uint32_t, int> per_set;
    for (int tries = 0; (int)pages.size() < page_count && tries < 8 * page_count; tries++) {
      uint64_t va = world.fresh_va(context, 0);
      BankSet where = h.index_of(make_request(context, va, kLoad));
      int& count = per_set[where.bank << 16 | where.set];
      if (count >= Point::l2_ways) continue;
      count++;
      world.map(context, va, 0, world.fresh_ppn(0), pages.size() % 4 ? kHostLeaf : kHostLeaf & ~kPteD);
      pages.push_back(va);
    }
    if ((int)pages.size() < page_count) h.fail("stimulus: %zu resident pages placed of %d", pages.size(), page_count);
    h.axi.latency_max = h.axi.latency_min;
    for (size_t n = 0; n < pages.size(); n++) h.submit(n % Point::ncores, make_request(context, pages[n], kFetch));
    h.drain(500000);

    uint64_t reads_before = h.axi.total_reads;
    size_t writes_before = h.axi.writes.size();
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
        h.random_enables(request);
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
    uint64_t lookups = 0, enabled_lookups = 0, l1_hits = 0;
    for (const Completion& c : h.completions()) {
      if (!c.done || c.accept < window_start || c.accept >= window_start + window) continue;
      if (c.latency() >= 5) {
        lookups++;
        enabled_lookups += c.request.adue || c.request.gadue;
      } else {
        l1_hits++;
      }
    }
    double rate = (double)lookups / (double)window;
    std::printf("MEASURE svadu_l2_lookups_per_cycle %.3f (target 3.2 at the default size) over %llu cycles, %llu of "
                "them with an enable set, %llu L1 hits\n",
                rate, (unsigned long long)window, (unsigned long long)enabled_lookups, (unsigned long long)l1_hits);
    if (h.axi.total_reads != reads_before || h.axi.writes.size() != writes_before) {
      h.fail("resident pages walked or written during the measurement (%llu reads, %zu writes)",
             (unsigned long long)(h.axi.total_reads - reads_before), h.axi.writes.size() - writes_before);
    }
    if (enabled_lookups == 0) h.fail("stimulus: no lookup with an enable set in the window");
    if (Point::is_default() && rate < 3.2) h.fail("L2 throughput %.3f lookups per cycle with the enables set, target 3.2", rate);
  }

  restart(h);
  report_fences(h, fence_targets(h, world, (int)plusarg_number("fences", 24)), "svadu_perf");
}

GCR_TEST(svadu_fence_issue, "a fence of the walk's context broadcast in every cycle from before the exclusive read of an A/D update returns to after its write leaves on AW, so that one meets the walker handing the write to the AXI master; done waits for the B response of every write of the marked attempt") {
  start(h);
  World world(h);
  const int latency = 20;
  fixed_memory(h, latency, false);
  h.axi.bvalid_stall = 0.0;
  h.axi.awready_probability = 1.0;
  h.axi.wready_probability = 1.0;
  int fence_core = Point::ncores - 1;
  auto locked_read = [&](size_t from, int which) -> uint64_t {
    for (size_t n = from; n < h.axi.log.size(); n++) {
      if (h.axi.log[n].lock && which-- == 0) return h.axi.log[n].accept;
    }
    return ~0ull;
  };

  // cycles from the exclusive read's AR handshake to its data beat and to AW valid,
  // from one update of each kind without a fence
  int to_data[2] = {0, 0};
  int to_aw[2] = {0, 0};
  for (int guest = 0; guest < 2; guest++) {
    WriteCase target = write_case(h, world, 0, guest, false);
    size_t log_before = h.axi.log.size();
    uint64_t data = ~0ull, aw = ~0ull;
    h.on_exclusive_read = [&](const ExclusiveRead&) {
      if (data == ~0ull) data = h.now;
    };
    h.on_cycle = [&] {
      if (aw == ~0ull && h.top->m_axi_awvalid) aw = h.now;
    };
    issue(h, 0, enabled(make_request(target.context, target.va, kLoad), true, true));
    h.drain();
    h.on_exclusive_read = nullptr;
    h.on_cycle = nullptr;
    uint64_t ar = locked_read(log_before, 0);
    if (ar == ~0ull || data == ~0ull || aw == ~0ull || aw <= data) {
      h.fail("stimulus: no exclusive read and write of an update (%s)", guest ? "VS" : "S");
      return;
    }
    to_data[guest] = (int)(data - ar);
    to_aw[guest] = (int)(aw - ar);
    h.note("%s update without a fence: data beat %d and AW valid %d cycles after the exclusive AR",
           guest ? "two-stage" : "single-stage", to_data[guest], to_aw[guest]);
  }

  // broadcast in R+k for the data beat in R, up to two cycles past AW valid
  OffsetTally tally;
  int last = std::max(to_aw[0] - to_data[0], to_aw[1] - to_data[1]) + 2;
  int round = 0;
  for (int k = -2; k <= last; k++) {
    for (int variant = 0; variant < 4; variant++) {
      int guest = variant & 1;
      if (k > to_aw[guest] - to_data[guest] + 2) continue;
      WriteCase target = write_case(h, world, (uint32_t)(round++ % Point::ndomains), guest, variant & 2);
      size_t log_before = h.axi.log.size();
      size_t writes_before = h.axi.writes.size();
      uint64_t planned = ~0ull;
      int fence_id = -1;
      int write_index = -1;
      h.on_cycle = [&] {
        if (fence_id < 0) {
          uint64_t ar = locked_read(log_before, 0);
          if (ar != ~0ull) {
            planned = ar + to_data[guest] + k - 1;
            fence_id = h.submit_fence(fence_core, target.fence, planned);
          }
        }
        if (write_index >= 0 && h.now >= h.axi.writes[write_index].accept + 60) h.axi.bvalid_stall = 0.0;
      };
      h.on_exclusive_write = [&](const AxiWrite& write) {
        if (write_index >= 0) return;
        write_index = (int)(&write - h.axi.writes.data());
        h.axi.bvalid_stall = 1.0;
      };
      int access = variant & 2 ? kStore : kLoad;
      int id = h.submit(0, enabled(make_request(target.context, target.va + 0x28, access), true, true));
      h.run_until([&] { return fence_id >= 0; }, 20000, "exclusive read of the update");
      if (fence_id >= 0) wait_fence(h, fence_id);
      h.run_until([&] { return h.completion(id).done; }, 20000, "response");
      h.drain();
      h.on_cycle = nullptr;
      h.on_exclusive_write = nullptr;
      h.axi.bvalid_stall = 0.0;
      const FenceRecord* record = fence_id >= 0 ? h.fence_of(fence_id) : nullptr;
      expect_done(h, id, "request whose update met the fence");
      if (!record) continue;

      char what[160];
      std::snprintf(what, sizeof(what), "broadcast at R%+d, %s %s", k, access == kStore ? "store" : "load",
                    describe(target.fence).c_str());
      if (record->accept != planned) {
        h.fail("%s: stimulus: fence planned for %llu, accepted in %llu", what, (unsigned long long)planned,
               (unsigned long long)record->accept);
        continue;
      }
      tally.add(k);
      // writes of the marked attempt come before the next exclusive read
      uint64_t restart = locked_read(log_before, 1);
      uint64_t first_aw = ~0ull;
      for (size_t n = writes_before; n < h.axi.writes.size(); n++) {
        const AxiWrite& write = h.axi.writes[n];
        if (write.accept >= restart) continue;
        first_aw = std::min(first_aw, write.aw_accept);
        if (write.returned == ~0ull || record->raised == ~0ull || record->raised <= write.returned) {
          h.fail("%s: done raised in %llu, the B response of a write of the marked attempt came in %llu", what,
                 (unsigned long long)record->raised, (unsigned long long)write.returned);
        }
      }
      if (h.verbose || k >= 0) {
        h.note("%s: fence accepted %llu, data beat about %llu, first write of the attempt on AW %s, done %llu",
               what, (unsigned long long)record->accept,
               (unsigned long long)(locked_read(log_before, 0) + to_data[guest]),
               first_aw == ~0ull ? "none" : std::to_string(first_aw).c_str(), (unsigned long long)record->raised);
      }
    }
  }
  tally.require(h, -2, last, "fence broadcast offset from the exclusive read's data beat");
}
