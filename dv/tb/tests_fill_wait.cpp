#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "apb.h"
#include "fence_support.h"
#include "harness.h"
#include "port_bits.h"
#include "test_support.h"

using namespace gcr;

namespace {

constexpr uint64_t kHostLeaf = kGood | kRwx;

// terms of the interface specification, Latency and progress: S, Tf (the wait of one
// lookup or fill at a bank input behind fence work) and Tb
uint64_t sets_per_bank() { return (uint64_t)Point::sets_per_bank; }

uint64_t fence_wait() {
  return 4 * sets_per_bank() + (uint64_t)Point::ncores * (2 * Point::ndomains + 3) + 16;
}

uint64_t bank_wait() { return (uint64_t)(4 * Point::ncores + Point::nwalkers) * fence_wait(); }

// first cycle a response can be valid, from the interface specification, Timing: a
// walk's about 8 cycles after its reads, an L2 hit's in cycle 7 after acceptance. No
// exact path from the last data beat through the fill to the core port is given, so
// the fill bound takes the walk figure.
constexpr uint64_t kWalkPath = 8;
constexpr uint64_t kHitPath = 7;

// a request left unanswered this long has waited beyond Tb as well, which is enough to
// report and keeps a failing run short
uint64_t response_limit() { return bank_wait() + 4000; }

uint64_t fill_bound() { return fence_wait() + kWalkPath; }
uint64_t lookup_bound() { return fence_wait() + kHitPath; }

FenceRequest order() {
  FenceRequest request;
  request.op = kOpOrder;
  return request;
}

// ASID- and VMID-wide operations of another domain, none of which matches the walks
// and lookups measured: each of them scans every set of the set array. +kinds picks
// some by a mask, bit k for the k-th below: 0 SFENCE.VMA by ASID, 1 the same for the
// issuing domain only, 2 HFENCE.VVMA of the VMID, 3 HFENCE.VVMA by ASID, 4 HFENCE.GVMA
// by VMID
std::vector<FenceRequest> wide_kinds(Harness& h, World& world) {
  uint32_t domain = Point::ndomains - 1;
  Context single = world.single(domain, kModeSv39);
  Context guest = world.guest(domain, kModeSv39, kModeSv39);
  single.asid = 0x0a77;
  guest.asid = 0x0b88;
  std::vector<FenceRequest> kinds;
  FenceFilter filter;
  filter.asid = true;
  kinds.push_back(fence_for(single, 0, filter));
  filter.domain_only = true;
  kinds.push_back(fence_for(single, 0, filter));
  FenceFilter guest_filter;
  kinds.push_back(fence_for(guest, 0, guest_filter));
  guest_filter.asid = true;
  kinds.push_back(fence_for(guest, 0, guest_filter));
  guest_filter.asid = false;
  guest_filter.vmid = true;
  kinds.push_back(fence_of_type(kHfenceGvma, guest, 0, guest_filter));

  uint64_t mask = plusarg_number("kinds", 0x1f);
  std::vector<FenceRequest> chosen;
  for (size_t k = 0; k < kinds.size(); k++) {
    if (mask >> k & 1) chosen.push_back(kinds[k]);
  }
  if (chosen.empty()) h.fail("no operation kind chosen by +kinds=%llx", (unsigned long long)mask);
  return chosen;
}

// one core's fence port kept busy with wide operations, each offered in the cycle after
// the port took the one before: INVALs in batches of two to eight closed by an ORDER,
// or FENCEs one after another
struct WideStream {
  Harness* h = nullptr;
  const std::vector<FenceRequest>* kinds = nullptr;
  int core = 0;
  bool invals = true;
  bool on = false;
  bool batch_open = false;
  int left = 0;
  uint64_t operations = 0;
  uint64_t batches = 0;

  void step() {
    FencePort& port = h->fence_ports[core];
    if (port.presenting || !port.queue.empty()) return;
    if (invals && batch_open && (left == 0 || !on)) {
      h->submit_fence(core, order(), h->now);
      batch_open = false;
      batches++;
      return;
    }
    if (!on) return;
    FenceRequest request = (*kinds)[h->random() % kinds->size()];
    if (invals) {
      if (!batch_open) {
        batch_open = true;
        left = 2 + (int)(h->random() % 7);
      }
      request.op = kOpInval;
      left--;
    } else {
      request.op = kOpFence;
    }
    h->submit_fence(core, request, h->now);
    operations++;
  }
};

// every core but core 0 streams wide operations
struct Streams {
  Harness& h;
  std::vector<WideStream> streams;

  Streams(Harness& harness, const std::vector<FenceRequest>& kinds, bool invals) : h(harness) {
    for (int c = 1; c < Point::ncores; c++) {
      WideStream stream;
      stream.h = &h;
      stream.kinds = &kinds;
      stream.core = c;
      stream.invals = invals;
      streams.push_back(stream);
    }
  }

  void start() {
    for (WideStream& stream : streams) stream.on = true;
    h.on_cycle = [this] {
      for (WideStream& stream : streams) stream.step();
    };
  }

  // close open batches and let every operation finish
  void stop() {
    for (WideStream& stream : streams) stream.on = false;
    h.run_until([&] { return h.fences_idle(); }, 20 * bank_wait(), "wide operations to finish");
    h.on_cycle = nullptr;
  }

  uint64_t operations() const {
    uint64_t sum = 0;
    for (const WideStream& stream : streams) sum += stream.operations;
    return sum;
  }
};

// cycles of [first, last) in which some wide operation was running. An operation that
// scans is finished only once every bank has read each of its S sets after its broadcast,
// so it runs at least from its broadcast B to B+S-1. Broadcasts follow acceptance order,
// one per cycle, from the cycle after acceptance.
uint64_t scanned_cycles(const Harness& h, uint64_t first, uint64_t last) {
  std::vector<std::pair<uint64_t, uint64_t>> spans;
  uint64_t broadcast = 0;
  for (const FenceRecord& fence : h.fence_log) {
    if (fence.request.op == kOpOrder) continue;
    broadcast = std::max(fence.accept + 1, broadcast + 1);
    uint64_t from = std::max(broadcast, first);
    uint64_t to = std::min(broadcast + sets_per_bank(), last);
    if (from < to) spans.push_back({from, to});
  }
  std::sort(spans.begin(), spans.end());
  uint64_t covered = 0, reach = first;
  for (const auto& span : spans) {
    uint64_t from = std::max(span.first, reach);
    if (span.second > from) covered += span.second - from;
    reach = std::max(reach, span.second);
  }
  return covered;
}

struct WalkCase {
  const char* name;
  Context context;
  int priv;
};

struct Tally {
  uint64_t worst = 0;
  uint64_t best = ~0ull;
  int walks = 0;
  int over = 0;
  void add(uint64_t wait) {
    worst = std::max(worst, wait);
    best = std::min(best, wait);
    walks++;
  }
};

// one walk of a fresh page from core 0: the time from the data beat of its last PTE read
// to its response. Every read in between is the walk's own, because no other core
// translates, and it must be one of the reads that the model walks.
bool walk_wait(Harness& h, World& world, WalkCase& walk, uint64_t& last_beat, uint64_t& wait) {
  uint64_t va = 0;
  if (walk.context.virt) {
    va = world.map_two_stage(walk.context, kGuestLeaf, kGuestLeaf);
  } else {
    va = world.fresh_va(walk.context, 0);
    world.map(walk.context, va, 0, world.fresh_ppn(0), kHostLeaf);
  }
  va += 8 * (h.random() % 512);
  size_t log_start = h.axi.return_log.size();
  int id = issue(h, 0, make_request(walk.context, va, kLoad, walk.priv), response_limit());
  const Completion& c = h.completion(id);
  if (!c.done) {
    last_beat = 0;
    for (size_t n = log_start; n < h.axi.return_log.size(); n++) {
      if (c.accepted && h.axi.return_log[n].accept >= c.accept) last_beat = h.axi.return_log[n].returned;
    }
    if (last_beat) {
      h.fail("%s: no response %llu cycles after the walk's last data beat, bound %llu", walk.name,
             (unsigned long long)(h.now - last_beat), (unsigned long long)fill_bound());
    }
    return false;
  }

  std::set<uint64_t> walked;
  for (const Outcome& outcome : c.expected) walked.insert(outcome.reads.begin(), outcome.reads.end());
  last_beat = 0;
  int reads = 0;
  for (size_t n = log_start; n < h.axi.return_log.size(); n++) {
    const AxiRead& read = h.axi.return_log[n];
    if (read.accept < c.accept || read.returned > c.respond) continue;
    if (!walked.count(read.address)) {
      h.fail("%s: read of %s during the walk of %s is not one of its PTEs", walk.name, hex(read.address).c_str(),
             c.request.describe().c_str());
    }
    last_beat = std::max(last_beat, read.returned);
    reads++;
  }
  if (reads == 0) {
    h.fail("stimulus: %s page %s was answered without a walk", walk.name, hex(va).c_str());
    return false;
  }
  wait = c.respond - last_beat;
  return true;
}

std::vector<WalkCase> walk_cases(World& world) {
  Context sv39 = world.single(0, kModeSv39);
  Context sv48 = world.single(0, kModeSv48);
  Context guest = world.guest(0, kModeSv39, kModeSv39);
  sv39.asid = 0x0101;
  sv48.asid = 0x0102;
  guest.asid = 0x0103;
  return {{"sv39", sv39, kPrivS}, {"sv48", sv48, kPrivS}, {"sv39x4", guest, kPrivU}};
}

// core 0 walks fresh pages of its own domain on fixed-latency memory, first with no
// fence traffic and then while every other core streams wide operations of another
// domain; each result must reach the core port within Tf and the walk path of its last
// data beat
void fill_wait(Harness& h, bool invals, const char* test) {
  start(h);
  World world(h);
  fixed_memory(h, (int)plusarg_number("latency", 40), false);
  h.watchdog = std::max(h.watchdog, response_limit());
  std::vector<FenceRequest> kinds = wide_kinds(h, world);
  if (kinds.empty()) return;
  std::vector<WalkCase> cases = walk_cases(world);
  int count = (int)plusarg_number("walks", 6);
  uint64_t bound = fill_bound();

  // unloaded path, for the notes only
  Tally quiet;
  for (WalkCase& walk : cases) {
    uint64_t beat = 0, wait = 0;
    if (walk_wait(h, world, walk, beat, wait)) quiet.add(wait);
  }

  Streams streams(h, kinds, invals);
  if (streams.streams.empty()) {
    h.fail("stimulus: no core to send the wide operations");
    return;
  }
  streams.start();
  h.run(4 * sets_per_bank());
  std::map<std::string, Tally> tallies;
  uint64_t window = 0, scanned = 0;
  int measured = 0;
  for (int n = 0; n < count; n++) {
    for (WalkCase& walk : cases) {
      uint64_t beat = 0, wait = 0;
      if (!walk_wait(h, world, walk, beat, wait)) {
        streams.stop();
        return;
      }
      Tally& tally = tallies[walk.name];
      tally.add(wait);
      measured++;
      uint64_t covered = scanned_cycles(h, beat + 1, beat + wait);
      window += wait - 1;
      scanned += covered;
      if (wait > bound && tally.over++ < 4) {
        h.fail("%s walk %d: response %llu cycles after its last data beat, bound %llu (Tf %llu and the walk path "
               "%llu), a wide operation running in %llu of the cycles between",
               walk.name, n, (unsigned long long)wait, (unsigned long long)bound, (unsigned long long)fence_wait(),
               (unsigned long long)kWalkPath, (unsigned long long)covered);
      }
    }
  }
  streams.stop();

  h.note("%s: %llu %s from %d cores, %d walks; unloaded path %llu to %llu cycles; a wide operation running in "
         "%llu of %llu cycles of the waits",
         test, (unsigned long long)streams.operations(), invals ? "wide INVALs" : "wide FENCEs",
         Point::ncores - 1, measured, (unsigned long long)quiet.best, (unsigned long long)quiet.worst,
         (unsigned long long)scanned, (unsigned long long)window);
  for (const auto& entry : tallies) {
    std::printf("MEASURE %s_%s %llu cycles target %llu\n", test, entry.first.c_str(),
                (unsigned long long)entry.second.worst, (unsigned long long)bound);
  }
  std::fflush(stdout);
  if (streams.operations() == 0) h.fail("stimulus: no wide operation was accepted");
  if (scanned == 0) h.fail("stimulus: no wide operation ran while any walk result waited");
}

}  // namespace

GCR_TEST(fill_wait_scans, "every core but core 0 keeps both fence slots full of another domain's ASID- and VMID-wide INVALs, each batch closed by an ORDER, while core 0 walks fresh Sv39, Sv48 and Sv39 over Sv39x4 pages: each response within Tf and the walk path of the walk's last data beat") {
  fill_wait(h, true, "fill_wait_scans");
}

GCR_TEST(fill_wait_fences, "every core but core 0 sends another domain's ASID- and VMID-wide FENCEs, each as soon as the port takes it, while core 0 walks fresh Sv39, Sv48 and Sv39 over Sv39x4 pages: each response within Tf and the walk path of the walk's last data beat") {
  fill_wait(h, false, "fill_wait_fences");
}

GCR_TEST(lookup_wait_scans, "every core but core 0 streams another domain's ASID- and VMID-wide INVALs in batches closed by an ORDER, then wide FENCEs, while core 0 looks up L2-resident pages one at a time: each L2 hit within Tf and the L2 hit time") {
  start(h);
  World world(h);
  fixed_memory(h, 40, false);
  h.watchdog = std::max(h.watchdog, response_limit());
  std::vector<FenceRequest> kinds = wide_kinds(h, world);
  if (kinds.empty()) return;
  Context looked = world.single(0, kModeSv39);
  looked.asid = 0x0e55;

  // more pages than both L1 TLBs of core 0 hold, no set filled beyond half its ways
  int page_count = std::min(4 * Point::l1_entries, Point::sets_per_bank * 4 * Point::l2_ways / 2);
  std::vector<uint64_t> pages;
  std::map<std::pair<uint32_t, uint32_t>, int> per_set;
  for (int tries = 0; (int)pages.size() < page_count && tries < 64 * page_count; tries++) {
    uint64_t va = world.fresh_va(looked, 0);
    BankSet where = h.index_of(make_request(looked, va, kLoad));
    int& used = per_set[{where.bank, where.set}];
    if (used >= Point::l2_ways / 2) continue;
    used++;
    world.map(looked, va, 0, world.fresh_ppn(0), kHostLeaf);
    pages.push_back(va);
  }
  if ((int)pages.size() < page_count) h.fail("stimulus: %zu pages placed of %d", pages.size(), page_count);
  for (uint64_t va : pages) h.submit(0, make_request(looked, va, kLoad));
  h.drain(500000);

  int count = (int)plusarg_number("lookups", 24);
  uint64_t bound = lookup_bound();
  const char* phases[] = {"INVAL batches", "FENCEs"};
  size_t visit = 0;
  for (int phase = 0; phase < 2; phase++) {
    Streams streams(h, kinds, phase == 0);
    if (streams.streams.empty()) {
      h.fail("stimulus: no core to send the wide operations");
      return;
    }
    streams.start();
    h.run(4 * sets_per_bank());
    uint64_t reads_before = h.axi.total_reads;
    uint64_t worst = 0, window = 0, scanned = 0;
    int lookups = 0, over = 0;
    for (int n = 0; n < count; n++) {
      uint64_t va = pages[visit++ * 7 % pages.size()] + 8 * (h.random() % 512);
      int id = issue(h, 0, make_request(looked, va, n & 1 ? kFetch : kLoad), response_limit());
      const Completion& c = h.completion(id);
      if (!c.done) break;
      if (c.latency() <= 1) continue;
      lookups++;
      worst = std::max(worst, c.latency());
      window += c.latency();
      scanned += scanned_cycles(h, c.accept, c.respond);
      if (c.latency() > bound && over++ < 4) {
        h.fail("lookup beside %s: response %llu cycles after acceptance, bound %llu (Tf %llu and the L2 hit time "
               "%llu): %s",
               phases[phase], (unsigned long long)c.latency(), (unsigned long long)bound,
               (unsigned long long)fence_wait(), (unsigned long long)kHitPath, c.request.describe().c_str());
      }
    }
    uint64_t walked = h.axi.total_reads - reads_before;
    streams.stop();
    h.note("lookup_wait_scans: %d L2 lookups beside %llu operations in %s, a wide operation running in %llu of "
           "%llu cycles of their waits",
           lookups, (unsigned long long)streams.operations(), phases[phase], (unsigned long long)scanned,
           (unsigned long long)window);
    std::printf("MEASURE lookup_wait_scans_%s %llu cycles target %llu\n", phase == 0 ? "invals" : "fences",
                (unsigned long long)worst, (unsigned long long)bound);
    std::fflush(stdout);
    if (lookups == 0) h.fail("stimulus: no lookup beside %s reached the L2", phases[phase]);
    if (walked) h.fail("stimulus: resident pages walked beside %s (%llu reads)", phases[phase], (unsigned long long)walked);
    if (streams.operations() == 0) h.fail("stimulus: no wide operation accepted in %s", phases[phase]);
    if (scanned == 0 && lookups) h.fail("stimulus: no wide operation ran while a lookup waited in %s", phases[phase]);
  }
}
