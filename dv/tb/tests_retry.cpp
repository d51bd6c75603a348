#include <algorithm>
#include <cstdio>
#include <map>
#include <set>
#include <vector>

#include "apb.h"
#include "harness.h"
#include "port_bits.h"
#include "test_support.h"

using namespace gcr;

namespace {

// memory slow enough that a bank's miss entries stay taken for the whole walk
constexpr int kSlowMin = 150;
constexpr int kSlowMax = 200;

// retries need more L1 misses in flight than one bank has miss entries
constexpr int kBankEntries = 8;
constexpr bool kRetryPossible = 4 * Point::ncores > kBankEntries;

// fresh 4 KiB pages of one address space whose keyed index selects one bank
struct Pool {
  Context context;
  std::vector<uint64_t> pages;
  std::set<uint64_t> leaves;  // leaf PTE addresses
  std::set<uint64_t> ptes;    // every PTE a walk of the pool can read
  size_t next = 0;
  bool empty() const { return next >= pages.size(); }
};

// response-time bound of the Latency and progress section, from the memory
// timing seen in the run
struct SpecBound {
  uint64_t lmem = 0;
  uint64_t lar = 0;
  int n = 3;
  int nmax = 3;

  uint64_t tr() const { return lmem + Point::nwalkers * (lar + 3) + 12; }
  uint64_t tw(int reads) const { return (uint64_t)(Point::ncores + 3) * reads * tr(); }
  uint64_t tb() const {
    return (uint64_t)(4 * Point::ncores + Point::nwalkers) *
           (3 * Point::sets_per_bank + Point::ncores * (Point::ndomains + 1) + 16);
  }
  uint64_t tq() const {
    uint64_t turns = (32 * Point::ndomains + Point::nwalkers - 1) / Point::nwalkers;
    return turns * (tw(nmax) + tb() + 4);
  }
  uint64_t t() const { return (uint64_t)(Point::ncores + 3) * (2 * tb() + tq() + tw(n) + 24); }

  // retried requests
  uint64_t tres() const { return tb() + 40; }
  uint64_t te() const { return 2 * tb() + tq() + tw(nmax) + 52; }
  uint64_t tm() const {
    uint64_t turns = (4 * Point::ncores * Point::ndomains + kBankEntries - 1) / kBankEntries;
    return turns * te() + tres();
  }
  uint64_t t_retried() const {
    return (uint64_t)(Point::ncores + 3) * (2 * tb() + tq() + tw(n) + tm() + 24);
  }

  // a request that may have been retried; none can be at the sizes where every
  // L1 miss fits one bank's miss table
  uint64_t limit() const { return kRetryPossible ? t_retried() : t(); }
};

class RetryRig {
 public:
  explicit RetryRig(Harness& harness)
      : h(harness), world(harness), regs(harness), fetch_domain(Point::ncores, -1),
        load_domain(Point::ncores, -1), one_at_a_time(Point::ncores, false),
        last_type(Point::ncores, 1) {}

  Harness& h;
  World world;
  Registers regs;
  int bank = 0;
  std::map<int, Pool> pools;  // by domain, or any other key for a second space
  std::vector<int> fetch_domain;
  std::vector<int> load_domain;
  std::vector<bool> one_at_a_time;
  std::vector<unsigned> last_type;

  void setup_memory() {
    h.axi.latency_min = kSlowMin;
    h.axi.latency_max = kSlowMax;
    h.axi.arready_probability = 1.0;
    h.axi.rvalid_stall = 0.0;
    h.axi.keep_log = true;
  }

  // pages of `domain` in the chosen bank, taken from 1 GiB regions of a new
  // Sv39 space so that walks share their upper tables
  void add_domain(uint32_t domain, int count) { add_pool((int)domain, domain, count); }

  void add_pool(int key, uint32_t domain, int count) {
    Pool& pool = pools[key];
    pool.context = world.single(domain, kModeSv39);
    while ((int)pool.pages.size() < count) {
      uint64_t base = world.fresh_va(pool.context, 2);
      for (uint64_t page = 0; page < (1u << 18) && (int)pool.pages.size() < count; page++) {
        uint64_t va = base + (page << 12);
        if ((int)h.index_of(make_request(pool.context, va, kLoad)).bank != bank) continue;
        world.map(pool.context, va, 0, world.fresh_ppn(0), kGood | kRwx);
        pool.pages.push_back(va);
        pool.leaves.insert(world.pte_address(pool.context, va, 0));
        for (int level = 0; level < 3; level++) {
          pool.ptes.insert(world.pte_address(pool.context, va, level));
        }
      }
    }
  }

  bool next_request(int key, int access, Request& request) {
    Pool& pool = pools[key];
    if (pool.empty()) return false;
    request = make_request(pool.context, pool.pages[pool.next++], access);
    return true;
  }

  bool is_leaf(uint64_t address) const {
    for (const auto& entry : pools) {
      if (entry.second.leaves.count(address)) return true;
    }
    return false;
  }

  // open-loop misses on a core, fetch and data TLB alternating
  void drive(int core, int fetch, int load, bool single = false) {
    fetch_domain[core] = fetch;
    load_domain[core] = load;
    one_at_a_time[core] = single;
    CorePort& port = h.cores[core];
    port.pick_by_ready = true;
    port.source = [this](int c, unsigned ready, Request& request) {
      if (one_at_a_time[c] && !h.cores[c].outstanding.empty()) return false;
      for (int turn = 0; turn < 2; turn++) {
        unsigned type = last_type[c] ^ 1 ^ (unsigned)turn;
        int domain = type == 0 ? fetch_domain[c] : load_domain[c];
        if (domain < 0 || !(ready & (1u << type))) continue;
        if (!next_request(domain, type == 0 ? kFetch : kLoad, request)) continue;
        last_type[c] = type;
        return true;
      }
      return false;
    };
  }

  void stop(int core) {
    h.cores[core].source = nullptr;
    h.cores[core].pick_by_ready = false;
  }

  void stop_all() {
    for (int c = 0; c < Point::ncores; c++) stop(c);
  }

  uint32_t counter(uint32_t domain, int kind) {
    ApbResult result = regs.apb.read(reg_count(domain, kind));
    if (!result.completed || result.error) {
      h.fail("counter %s of domain %u not readable", counter_name(kind), domain);
    }
    return result.data;
  }

  // bound inputs seen so far: longest read address to data beat
  SpecBound bound() const {
    SpecBound b;
    for (const AxiRead& read : h.axi.return_log) {
      b.lmem = std::max(b.lmem, read.returned - read.accept);
    }
    b.lar = 0;
    return b;
  }

  std::set<int> unbounded;  // requests of cores that held their responses

  // every response in the bound and every counter against what the requests imply;
  // the bound is far longer than these runs, so a request left unanswered is
  // caught by the harness watchdog and the drain instead
  void check_all(const char* what) {
    SpecBound b = bound();
    uint64_t limit = b.limit();
    uint64_t worst = 0;
    std::map<uint32_t, uint64_t> requests;
    for (const Completion& c : h.completions()) {
      if (!c.done) {
        h.fail("%s: request %d on core %d never answered: %s", what, c.id, c.core,
               c.request.describe().c_str());
        continue;
      }
      requests[c.request.domain]++;
      if (unbounded.count(c.id)) continue;
      worst = std::max(worst, c.latency());
      if (c.latency() > limit) {
        h.fail("%s: core %d %s answered after %llu cycles, bound %llu", what, c.core,
               c.request.describe().c_str(), (unsigned long long)c.latency(),
               (unsigned long long)limit);
      }
    }
    std::printf("MEASURE retry_latency %s max %llu (bound %llu, Lmem %llu)\n", what,
                (unsigned long long)worst, (unsigned long long)limit,
                (unsigned long long)b.lmem);

    regs.settle();
    uint64_t reads = 0;
    for (int d = 0; d < Point::ndomains; d++) {
      uint32_t n = (uint32_t)requests[(uint32_t)d];
      uint32_t count[kCounterKinds];
      for (int k = 0; k < kCounterKinds; k++) count[k] = counter((uint32_t)d, k);
      reads += count[kCountPteRead];
      if (count[kCountLookup] != n + count[kCountRetry]) {
        h.fail("%s: domain %d LOOKUP %u, expected %u misses plus %u retries", what, d,
               count[kCountLookup], n, count[kCountRetry]);
      }
      if (count[kCountWalk] != n) {
        h.fail("%s: domain %d WALK %u, expected %u", what, d, count[kCountWalk], n);
      }
      for (int k : {kCountL2Hit, kCountWalkFault, kCountOverrun, kCountFence}) {
        if (count[k] != 0) h.fail("%s: domain %d %s %u, expected 0", what, d, counter_name(k), count[k]);
      }
      if (count[kCountFillDropped] > n) {
        h.fail("%s: domain %d DROP %u above its %u fills", what, d, count[kCountFillDropped], n);
      }
      if (!kRetryPossible && count[kCountRetry] != 0) {
        h.fail("%s: domain %d RETRY %u with %d MSHRs in all L1s, expected 0", what, d,
               count[kCountRetry], 4 * Point::ncores);
      }
      if (n) {
        std::printf("MEASURE retry_count %s domain %d requests %u retries %u\n", what, d, n,
                    count[kCountRetry]);
      }
    }
    if (reads != h.axi.total_reads) {
      h.fail("%s: PTE counters add up to %llu, %llu reads seen on the AXI port", what,
             (unsigned long long)reads, (unsigned long long)h.axi.total_reads);
    }
  }
};

}  // namespace

namespace {

// domains spread over the range, as many as the point has up to `count`
std::vector<uint32_t> pick_domains(int count) {
  std::vector<uint32_t> domains;
  int n = std::min(count, Point::ndomains);
  for (int d = 0; d < n; d++) domains.push_back((uint32_t)(d * Point::ndomains / n));
  return domains;
}

// pages one domain can use up in `cycles`: every walker busy on one-read walks
int pool_size(uint64_t cycles) {
  return (int)(cycles * Point::nwalkers / kSlowMin) + 8 * Point::ncores;
}

// retry counters of some domains
std::vector<uint32_t> retries(RetryRig& rig, const std::vector<uint32_t>& domains) {
  std::vector<uint32_t> counts;
  for (uint32_t d : domains) counts.push_back(rig.counter(d, kCountRetry));
  return counts;
}

// requests of one domain answered since `from`, and the longest of them
struct Served {
  uint64_t count = 0;
  uint64_t worst = 0;
};

Served served(Harness& h, uint32_t domain, uint64_t from, uint64_t to) {
  Served result;
  for (const Completion& c : h.completions()) {
    if (!c.done || c.request.domain != domain || c.respond < from || c.respond >= to) continue;
    result.count++;
    result.worst = std::max(result.worst, c.latency());
  }
  return result;
}

}  // namespace

GCR_TEST(retry_storm, "every core misses with both TLBs into one bank under slow memory, two or more domains; responses against the model and the retried-request bound, RETRY per domain, and a lone domain that keeps the table full against another's retried misses") {
  uint64_t cycles = plusarg_number("cycles", 3000);
  uint64_t window = 500;
  start(h);
  RetryRig rig(h);
  rig.setup_memory();
  rig.bank = (int)(h.random() % 4);
  // no more domains than cores, so that every domain has MSHRs on two TLBs
  std::vector<uint32_t> domains = pick_domains(std::min(4, Point::ncores));
  for (uint32_t d : domains) rig.add_domain(d, pool_size(2 * cycles));
  h.note("bank %d, %zu domains, %d MSHRs missing into it", rig.bank, domains.size(),
         4 * Point::ncores);

  // both TLBs of every core, the domains interleaved over cores and TLBs
  int k = (int)domains.size();
  for (int c = 0; c < Point::ncores; c++) {
    rig.drive(c, (int)domains[c % k], (int)domains[(c + 1) % k]);
  }
  std::vector<uint32_t> before = retries(rig, domains);
  int quiet_windows = 0;
  for (uint64_t n = 0; n < cycles / window; n++) {
    h.run(window);
    std::vector<uint32_t> now = retries(rig, domains);
    uint64_t added = 0;
    for (size_t i = 0; i < domains.size(); i++) added += now[i] - before[i];
    // the first window fills the table
    if (n > 0 && added == 0) quiet_windows++;
    before = now;
  }
  rig.stop_all();
  h.drain(200000);
  if (kRetryPossible && quiet_windows) {
    h.fail("stimulus: %d windows of %llu cycles without a retry", quiet_windows,
           (unsigned long long)window);
  }
  if (kRetryPossible) {
    for (size_t i = 0; i < domains.size(); i++) {
      if (before[i] == 0) h.fail("stimulus: domain %u was never retried", domains[i]);
    }
  }
  rig.check_all("storm");

  // one domain alone keeps the table full; another sends one miss at a time
  uint32_t lone = domains[0], other = domains[1];
  uint32_t other_before = rig.counter(other, kCountRetry);
  int probe = Point::ncores - 1;
  for (int c = 0; c < probe; c++) rig.drive(c, (int)lone, (int)lone);
  uint64_t from = h.now;
  // the retries of each miss of the other domain, read around it; once the
  // lone domain's misses outnumber the entries they are normally recorded, and
  // a new miss then never takes a free entry
  uint64_t settled = from + 1000;
  int direct = 0, measured = 0;
  while (h.now < from + cycles) {
    Request request;
    if (!rig.next_request((int)other, kLoad, request)) break;
    uint32_t before = rig.counter(other, kCountRetry);
    int id = h.submit(probe, request);
    if (!h.run_until([&] { return h.completion(id).done; }, 200000, "miss beside the lone domain")) break;
    rig.regs.settle();
    uint32_t count = rig.counter(other, kCountRetry) - before;
    if (h.completion(id).accept >= settled) {
      measured++;
      direct += count == 0;
    }
  }
  rig.stop_all();
  h.drain(200000);
  std::printf("MEASURE retry_isolation_direct %d of %d misses of domain %u took an entry without "
              "a retry beside domain %u on %d cores\n",
              direct, measured, other, lone, probe);
  Served probe_served = served(h, other, from, h.now);
  uint32_t other_retries = rig.counter(other, kCountRetry) - other_before;
  std::printf("MEASURE retry_isolation domain %u alone on %d cores, domain %u: %llu misses, "
              "%u retries, longest %llu cycles\n",
              lone, probe, other, (unsigned long long)probe_served.count, other_retries,
              (unsigned long long)probe_served.worst);
  if (probe_served.count < 4) {
    h.fail("stimulus: domain %u was answered only %llu times beside domain %u", other,
           (unsigned long long)probe_served.count, lone);
  }
  if (4 * probe > kBankEntries && other_retries == 0) {
    h.fail("stimulus: domain %u was never retried beside domain %u", other, lone);
  }
  rig.check_all("lone domain");
}

GCR_TEST(retry_race, "a retried miss races new misses of its own domain sent at every offset after each walk's leaf data in its bank; it is answered within the retried-request bound") {
  uint64_t trial_limit = plusarg_number("trial", 30000);
  int offsets = (int)plusarg_number("offsets", 8);
  start(h);
  RetryRig rig(h);
  rig.setup_memory();
  rig.bank = (int)(h.random() % 4);
  std::vector<uint32_t> domains = pick_domains(2);
  uint32_t filler = domains[0], racer = domains[1];
  int victim = Point::ncores - 1;
  int racer_cores = Point::ncores >= 4 ? std::max(1, (Point::ncores - 2) / 3) : 0;
  int fillers = Point::ncores - 1 - racer_cores;
  // the retried request walks a space of its own, so its reads are told apart
  const int kOwn = 1000;
  uint64_t expected_cycles = (uint64_t)offsets * 4000;
  rig.add_domain(filler, pool_size(expected_cycles));
  rig.add_domain(racer, pool_size(expected_cycles));
  rig.add_pool(kOwn, racer, offsets * 4);
  h.note("bank %d: domain %u on %d cores fills the table, domain %u races on %d cores and the "
         "fetch TLB of core %d",
         rig.bank, filler, fillers, racer, racer_cores, victim);

  for (int c = 0; c < fillers; c++) rig.drive(c, (int)filler, (int)filler);

  // racers: a new miss from each racer TLB `offset` + 1 cycles after every leaf data beat
  bool racing = false;
  int offset = 0;
  std::set<uint64_t> fire;
  std::vector<unsigned> turn(Point::ncores, 0);
  auto racer_source = [&](int core, unsigned ready, Request& request) {
    if (!racing || !fire.count(h.now)) return false;
    for (int n = 0; n < 2; n++) {
      unsigned type = core == victim ? 0 : (turn[core] ^ (unsigned)n) & 1;
      if (!(ready & (1u << type))) continue;
      if (!rig.next_request((int)racer, type == 0 ? kFetch : kLoad, request)) return false;
      turn[core] = type ^ 1;
      return true;
    }
    return false;
  };
  for (int c = fillers; c <= victim; c++) {
    h.cores[c].pick_by_ready = true;
    h.cores[c].source = racer_source;
  }
  size_t beats = 0;
  h.on_cycle = [&] {
    for (; beats < h.axi.return_log.size(); beats++) {
      const AxiRead& read = h.axi.return_log[beats];
      if (racing && rig.is_leaf(read.address)) fire.insert(h.now + 1 + (uint64_t)offset);
    }
  };

  h.run(2000);
  auto racer_idle = [&] {
    for (int c = fillers; c <= victim; c++) {
      if (!h.cores[c].outstanding.empty() || h.cores[c].presenting) return false;
    }
    return true;
  };
  int retried_trials = 0;
  uint64_t worst = 0, worst_ahead = 0;
  const Pool& own = rig.pools[kOwn];
  for (offset = 0; offset < offsets; offset++) {
    h.run_until(racer_idle, 200000, "racer domain idle");
    uint32_t before = rig.counter(racer, kCountRetry);
    Request request;
    if (!rig.next_request(kOwn, kLoad, request)) break;
    int id = h.submit(victim, request);
    h.run_until([&] { return h.completion(id).accepted; }, 20000, "retried request accepted");
    uint64_t accept = h.completion(id).accept;
    // a retry is counted at the end of the bank pipeline, seen by a read set up 3 cycles later
    h.run(12);
    bool retried = rig.counter(racer, kCountRetry) != before;
    retried_trials += retried;
    fire.clear();
    racing = true;
    h.run_until([&] { return h.completion(id).done; }, trial_limit, "retried request answered");
    racing = false;
    const Completion& done = h.completion(id);
    // leaf reads of other walks issued before this request's first read
    uint64_t first_read = ~0ull, ahead = 0;
    for (const AxiRead& read : h.axi.log) {
      if (read.accept < accept) continue;
      if (own.ptes.count(read.address)) {
        first_read = std::min(first_read, read.accept);
      }
    }
    for (const AxiRead& read : h.axi.log) {
      if (read.accept >= accept && read.accept < first_read && rig.is_leaf(read.address) &&
          !own.leaves.count(read.address)) {
        ahead++;
      }
    }
    h.note("offset %d: %s, answered after %llu cycles, %llu other walks read their leaf first",
           offset, retried ? "retried" : "not retried", (unsigned long long)done.latency(),
           (unsigned long long)ahead);
    if (retried) {
      worst = std::max(worst, done.latency());
      worst_ahead = std::max(worst_ahead, ahead);
    }
  }
  for (int c = 0; c <= victim; c++) rig.stop(c);
  h.on_cycle = nullptr;
  h.drain(200000);
  std::printf("MEASURE retry_race %d of %d trials retried, longest retried request %llu cycles, "
              "at most %llu other leaf reads ahead of its first read\n",
              retried_trials, offsets, (unsigned long long)worst, (unsigned long long)worst_ahead);
  if (kRetryPossible && retried_trials * 2 < offsets) {
    h.fail("stimulus: only %d of %d trials were retried", retried_trials, offsets);
  }
  rig.check_all("race");
}

GCR_TEST(retry_lapse, "cores that hold their response channel while their domain's misses wait for retried entries; the other domains keep their throughput and bound, and the held requests are answered once taken") {
  uint64_t window = plusarg_number("cycles", 3000);
  // the held cores keep their responses on purpose
  h.watchdog = 1000000;
  start(h);
  RetryRig rig(h);
  rig.setup_memory();
  rig.bank = (int)(h.random() % 4);
  std::vector<uint32_t> domains = pick_domains(3);
  uint32_t filler = domains[0], held_domain = domains[1];
  int held = Point::ncores >= 4 ? 2 : 1;
  int probe = Point::ncores >= 4 ? Point::ncores - 1 : -1;
  uint32_t probe_domain = domains.size() > 2 ? domains[2] : filler;
  int last_filler = probe >= 0 ? probe - 1 : Point::ncores - 1;
  rig.add_domain(filler, pool_size(3 * window));
  rig.add_domain(held_domain, 8 * held);
  if (probe >= 0) rig.add_domain(probe_domain, pool_size(3 * window));
  h.note("bank %d: domain %u on cores %d to %d, domain %u held on %d cores, probe core %d",
         rig.bank, filler, held, last_filler, held_domain, held, probe);

  for (int c = held; c <= last_filler; c++) rig.drive(c, (int)filler, (int)filler);
  if (probe >= 0) rig.drive(probe, -1, (int)probe_domain, true);
  h.run(2000);

  // every MSHR of the held cores misses into the full bank, first with its
  // responses taken and then with them held, so both windows carry the same misses
  std::vector<int> held_ids;
  auto held_misses = [&] {
    for (int c = 0; c < held; c++) {
      for (int n = 0; n < 4; n++) {
        Request request;
        rig.next_request((int)held_domain, n & 1 ? kLoad : kFetch, request);
        held_ids.push_back(h.submit(c, request));
      }
    }
  };
  uint64_t base_from = h.now;
  held_misses();
  h.run(window);
  Served base = served(h, filler, base_from, h.now);
  Served base_probe = served(h, probe_domain, base_from, h.now);
  h.run_until([&] {
    for (int c = 0; c < held; c++) {
      if (!h.cores[c].outstanding.empty() || h.cores[c].presenting) return false;
    }
    return true;
  }, 200000, "held cores idle");
  held_ids.clear();

  uint32_t held_retries = rig.counter(held_domain, kCountRetry);
  for (int c = 0; c < held; c++) h.cores[c].readiness = Readiness::Hold;
  uint64_t held_from = h.now;
  held_misses();
  uint64_t offered = 0;
  h.on_cycle = [&] {
    for (int c = 0; c < held; c++) offered += get_bits(h.top->s_xlat_rsp_valid, c, 1);
  };
  h.run(window);
  h.on_cycle = nullptr;
  Served during = served(h, filler, held_from, h.now);
  Served during_probe = served(h, probe_domain, held_from, h.now);
  held_retries = rig.counter(held_domain, kCountRetry) - held_retries;
  uint64_t held_walked = 0;
  for (const AxiRead& read : h.axi.log) {
    held_walked += read.accept >= held_from && rig.pools[(int)held_domain].leaves.count(read.address);
  }
  std::printf("MEASURE retry_lapse domain %u answered %llu misses in %llu cycles without the hold "
              "and %llu with it (longest %llu, %llu); held domain: %u retries, %llu of %zu "
              "walks read their leaf, a response offered in %llu cycles\n",
              filler, (unsigned long long)base.count, (unsigned long long)window,
              (unsigned long long)during.count, (unsigned long long)base.worst,
              (unsigned long long)during.worst, held_retries, (unsigned long long)held_walked,
              held_ids.size(), (unsigned long long)offered);
  if (probe >= 0) {
    std::printf("MEASURE retry_lapse probe domain %u answered %llu without and %llu with the "
                "hold (longest %llu, %llu)\n",
                probe_domain, (unsigned long long)base_probe.count,
                (unsigned long long)during_probe.count, (unsigned long long)base_probe.worst,
                (unsigned long long)during_probe.worst);
  }
  // a core that holds its response channel stalls only its own L1 TLBs; the
  // margin is for the spread of walk times between the two windows
  if (during.count * 10 < base.count * 7) {
    h.fail("domain %u slowed by held cores: %llu misses answered against %llu without the hold",
           filler, (unsigned long long)during.count, (unsigned long long)base.count);
  }
  if (probe >= 0 && during_probe.count * 10 < base_probe.count * 7) {
    h.fail("domain %u slowed by held cores: %llu misses answered against %llu without the hold",
           probe_domain, (unsigned long long)during_probe.count,
           (unsigned long long)base_probe.count);
  }
  if (kRetryPossible && held_retries == 0) {
    h.fail("stimulus: the held domain's misses were never retried");
  }

  for (int c = 0; c < Point::ncores; c++) rig.stop(c);
  for (int c = 0; c < held; c++) h.cores[c].readiness = Readiness::Always;
  h.drain(200000);
  for (int id : held_ids) {
    expect_done(h, id, "held request after release");
    rig.unbounded.insert(id);
  }
  rig.check_all("lapse");
}
