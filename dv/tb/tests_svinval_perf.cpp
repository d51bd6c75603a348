#include <algorithm>
#include <cstdio>
#include <functional>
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

// figures of the default size
constexpr uint64_t kAddressTarget = 32;
constexpr uint64_t kWideTarget = 80;
constexpr uint64_t kProbeTurn = 16;
constexpr uint64_t kAddressBatchTarget = 8 * kProbeTurn + kProbeTurn;
constexpr uint64_t kWideBatchTarget = 4 * kWideTarget;
constexpr uint64_t kOrderTarget = 2;
constexpr uint64_t kAddressBesideTarget = kAddressTarget + 2 * kProbeTurn;
constexpr uint64_t kWideBesideTarget = 2 * kAddressBesideTarget + kProbeTurn;

constexpr uint64_t kHostLeaf = kGood | kRwx;

FenceRequest as_op(FenceRequest request, int op) {
  request.op = op;
  return request;
}

FenceRequest order() {
  FenceRequest request;
  request.op = kOpOrder;
  return request;
}

uint64_t reads_in_flight(const Harness& h) { return h.axi.pending.size() + (h.axi.presenting ? 1 : 0); }

uint64_t six_walks() { return (uint64_t)std::min(Point::nwalkers, 6); }

// a figure and its target, marked when the target is one of the default size only
void measure(const char* name, uint64_t value, uint64_t target, bool every_size = false) {
  std::printf("MEASURE %s %llu cycles target %llu%s\n", name, (unsigned long long)value, (unsigned long long)target,
              Point::is_default() || every_size ? "" : " (the target is for the default size)");
  std::fflush(stdout);
}

// per-cycle work of the test's own fence streams, run beside any other hook
struct Streams {
  std::vector<std::function<void()>> steps;
  void install(Harness& h) {
    h.on_cycle = [this] {
      for (auto& step : steps) step();
    };
  }
};

// keeps one core's fence port busy: a new operation is queued whenever none waits to
// be presented, so the next one is offered in the cycle after each acceptance
struct Feeder {
  int core = 0;
  bool on = false;
  std::function<FenceRequest()> next;
  uint64_t sent = 0;

  void step(Harness& h) {
    FencePort& port = h.fence_ports[core];
    if (!on || port.presenting || !port.queue.empty()) return;
    h.submit_fence(core, next(), h.now);
    sent++;
  }
};

// stop a feeder and complete its invalidations with an ORDER
bool close_feeder(Harness& h, Feeder& feeder) {
  feeder.on = false;
  int id = h.submit_fence(feeder.core, order(), h.now);
  return wait_fence(h, id, 50000);
}

// background of the figures: every core but the last walks fresh pages of its own
// context, the last core hits resident pages of another, and the operations measured
// come from contexts without traffic, so that no walk in flight matches them
struct Background {
  Harness& h;
  World& world;
  Context walking;
  Context hits;
  Context single;
  Context guest;
  std::vector<uint64_t> resident;
  std::vector<uint64_t> single_pages;
  std::vector<uint64_t> guest_pages;
  std::vector<uint64_t> guest_gpas;
  int busy = 0;
  int waits = 0;

  Background(Harness& harness, World& w) : h(harness), world(w) {
    walking = world.single(1 % Point::ndomains, kModeSv48);
    hits = world.single(Point::ndomains - 1, kModeSv39);
    single = world.single(0, kModeSv39);
    guest = world.guest(2 % Point::ndomains, kModeSv39, kModeSv39);
    // every context its own ASID, because a fence without domain_only matches every domain
    walking.asid = 0x0a11;
    hits.asid = 0x0b22;
    single.asid = 0x0c33;
    for (int n = 0; n < 64; n++) {
      uint64_t va = world.fresh_va(hits, 0);
      world.map(hits, va, 0, world.fresh_ppn(0), kHostLeaf);
      resident.push_back(va);
    }
    for (int n = 0; n < 64; n++) {
      uint64_t va = world.fresh_va(single, 0);
      world.map(single, va, 0, world.fresh_ppn(0), kHostLeaf);
      single_pages.push_back(va);
    }
    for (int n = 0; n < 16; n++) {
      uint64_t va = world.map_two_stage(guest, kHostLeaf, kGuestLeaf);
      guest_pages.push_back(va);
      guest_gpas.push_back(pte_ppn(h.memory.read(world.pte_address(guest, va, 0))) << 12);
    }
  }

  void warm() {
    for (uint64_t va : resident) h.submit(Point::ncores - 1, make_request(hits, va, kLoad));
    for (uint64_t va : single_pages) h.submit(0, make_request(single, va, kLoad));
    for (uint64_t va : guest_pages) h.submit(1 % Point::ncores, make_request(guest, va, kLoad));
    h.drain(500000);
  }

  void start() {
    int walkers = std::max(1, Point::ncores - 1);
    for (CorePort& port : h.cores) {
      port.pick_by_ready = true;
      port.source = [this, walkers](int core, unsigned ready, Request& request) {
        if (!ready) return false;
        if (core == Point::ncores - 1 && Point::ncores > 1) {
          request = make_request(hits, resident[h.random() % resident.size()] + 8, kLoad);
          return true;
        }
        if (core >= walkers) return false;
        uint64_t va = world.fresh_va(walking, 0);
        world.map(walking, va, 0, world.fresh_ppn(0), kHostLeaf);
        request = make_request(walking, va, ready & 2 ? kLoad : kFetch);
        return true;
      };
    }
  }

  void stop() {
    for (CorePort& port : h.cores) {
      port.source = nullptr;
      port.pick_by_ready = false;
    }
    h.drain(500000);
  }

  // six walks with a read on the bus
  bool wait_walks() {
    uint64_t in_flight = 0;
    bool ok = h.run_until([&] {
      in_flight = reads_in_flight(h);
      return in_flight >= six_walks();
    }, 20000, "walks in flight");
    waits++;
    busy += in_flight >= 6;
    return ok;
  }

  // an operation of an idle context: address (probes, or a one-cycle clear and a probe
  // for HFENCE.GVMA) or ASID- or VMID-wide (a scan)
  FenceRequest pick(bool address) {
    FenceFilter filter;
    int choice = (int)(h.random() % 8);
    if (address) {
      filter.address = true;
      filter.asid = choice & 1;
      if (choice < 3) return fence_for(single, single_pages[h.random() % single_pages.size()], with_asid(filter));
      if (choice < 6) return fence_for(guest, guest_pages[h.random() % guest_pages.size()], filter);
      filter.vmid = true;
      return fence_of_type(kHfenceGvma, guest, guest_gpas[h.random() % guest_gpas.size()], filter);
    }
    if (choice < 3) {
      filter.asid = true;
      return fence_for(single, 0, filter);
    }
    if (choice < 6) {
      filter.asid = choice == 3;
      return fence_for(guest, 0, filter);
    }
    filter.vmid = true;
    return fence_of_type(kHfenceGvma, guest, 0, filter);
  }

  // SFENCE.VMA without an ASID would match the walking context
  static FenceFilter with_asid(FenceFilter filter) {
    filter.asid = true;
    return filter;
  }
};

}  // namespace

GCR_TEST(svinval_perf, "Svinval figures with six non-matching walks in flight: a FENCE alone (32 and 80), eight address INVALs and an ORDER (144), eight ASID-wide INVALs and an ORDER (320), an ORDER with nothing in flight (2)") {
  start(h);
  World world(h);
  h.axi.value_at_return = true;
  Background background(h, world);
  background.warm();
  background.start();
  int fencer = Point::ncores - 1;
  int want = (int)plusarg_number("fences", 16);
  int batches = (int)plusarg_number("batches", 8);

  // a FENCE alone
  uint64_t worst_address = 0, worst_wide = 0;
  for (int n = 0; n < 2 * want; n++) {
    if (!background.wait_walks()) return;
    bool address = n % 2 == 0;
    int id = h.submit_fence(fencer, background.pick(address), h.now);
    if (!wait_fence(h, id)) return;
    uint64_t& worst = address ? worst_address : worst_wide;
    worst = std::max(worst, fence_latency(h, id));
  }

  // batches of eight INVALs, each offered in the cycle after the one before was taken
  uint64_t worst_batch[2] = {0, 0};
  uint64_t slowest_accept[2] = {0, 0};
  for (int n = 0; n < 2 * batches; n++) {
    bool address = n % 2 == 0;
    if (!background.wait_walks()) return;
    std::vector<int> ids;
    for (int k = 0; k < 8; k++) {
      ids.push_back(h.submit_fence(fencer, as_op(background.pick(address), kOpInval), h.now));
    }
    int last = h.submit_fence(fencer, order(), h.now);
    if (!wait_fence(h, last)) return;
    const FenceRecord* first = h.fence_of(ids.front());
    const FenceRecord* closing = h.fence_of(last);
    if (!first) {
      h.fail("batch %d: ORDER done before its first INVAL was accepted", n);
      return;
    }
    uint64_t figure = closing->raised - first->accept;
    worst_batch[address ? 0 : 1] = std::max(worst_batch[address ? 0 : 1], figure);
    slowest_accept[address ? 0 : 1] = std::max(slowest_accept[address ? 0 : 1], closing->accept - first->accept);
    if (h.verbose) {
      h.note("%s batch: first INVAL accepted %llu, ORDER accepted %llu, done %llu", address ? "address" : "wide",
             (unsigned long long)first->accept, (unsigned long long)closing->accept,
             (unsigned long long)closing->raised);
    }
  }

  // an ORDER with no invalidation in flight, beside the walks and then with nothing else
  uint64_t worst_order = 0;
  for (int n = 0; n < 8; n++) {
    if (!background.wait_walks()) return;
    int id = h.submit_fence(n % Point::ncores, order(), h.now);
    if (!wait_fence(h, id)) return;
    worst_order = std::max(worst_order, fence_latency(h, id));
  }
  int counted = background.waits;
  background.stop();
  for (int c = 0; c < Point::ncores; c++) {
    int id = h.submit_fence(c, order(), h.now + 3);
    if (!wait_fence(h, id)) return;
    worst_order = std::max(worst_order, fence_latency(h, id));
  }

  h.note("svinval_perf: %d waits for walks, %d of them with six reads in flight; ORDERs of the batches accepted "
         "up to %llu (address) and %llu (wide) cycles after the first INVAL",
         counted, background.busy, (unsigned long long)slowest_accept[0], (unsigned long long)slowest_accept[1]);
  measure("svinval_fence_addr_latency", worst_address, kAddressTarget);
  measure("svinval_fence_wide_latency", worst_wide, kWideTarget);
  measure("svinval_addr_batch_order_done", worst_batch[0], kAddressBatchTarget);
  measure("svinval_wide_batch_order_done", worst_batch[1], kWideBatchTarget);
  measure("svinval_order_alone", worst_order, kOrderTarget, true);
  if (worst_order > kOrderTarget) {
    h.fail("ORDER with no INVAL in flight done after %llu cycles, at most %llu", (unsigned long long)worst_order,
           (unsigned long long)kOrderTarget);
  }
  if (!Point::is_default()) return;
  if (worst_address > kAddressTarget) {
    h.fail("FENCE by address took %llu cycles, target %llu", (unsigned long long)worst_address,
           (unsigned long long)kAddressTarget);
  }
  if (worst_wide > kWideTarget) {
    h.fail("ASID- or VMID-wide FENCE took %llu cycles, target %llu", (unsigned long long)worst_wide,
           (unsigned long long)kWideTarget);
  }
  if (worst_batch[0] > kAddressBatchTarget) {
    h.fail("ORDER after eight address INVALs done %llu cycles after the first INVAL, target %llu",
           (unsigned long long)worst_batch[0], (unsigned long long)kAddressBatchTarget);
  }
  if (worst_batch[1] > kWideBatchTarget) {
    h.fail("ORDER after eight wide INVALs done %llu cycles after the first INVAL, target %llu",
           (unsigned long long)worst_batch[1], (unsigned long long)kWideBatchTarget);
  }
  if (background.busy < counted) {
    h.fail("only %d of %d operations were sent with six walks in flight", background.busy, counted);
  }
}

namespace {

// terms of the Latency and progress section
uint64_t sets_per_bank() { return (uint64_t)Point::sets_per_bank; }

uint64_t fence_wait() {
  return 4 * sets_per_bank() + (uint64_t)Point::ncores * (2 * Point::ndomains + 3) + 16;
}

uint64_t bank_wait() { return (uint64_t)(4 * Point::ncores + Point::nwalkers) * fence_wait(); }

uint64_t read_time(uint64_t lmem, uint64_t lar) { return lmem + (uint64_t)Point::nwalkers * (lar + 3) + 12; }

// what walks in flight that a batch matches add to its ORDER's done
uint64_t batch_stretch(int reads, uint64_t lmem, uint64_t lar) {
  return 2 * (uint64_t)(reads + 1) * read_time(lmem, lar) + fence_wait();
}

// longest time from a read's address handshake to its data beat so far
uint64_t longest_read(const Harness& h) {
  uint64_t longest = 0;
  for (const AxiRead& read : h.axi.return_log) longest = std::max(longest, read.returned - read.accept);
  return longest;
}

}  // namespace

GCR_TEST(svinval_v1, "V1: eight address INVALs of one ASID and an ORDER while every walker walks for that ASID on 40-cycle memory and no request of it is taken; ORDER's done within the batch figure and the stretch bound, and no old translation after it") {
  start(h);
  World world(h);
  fixed_memory(h, 40, false);
  Context target = world.single(0, kModeSv39);
  int sender = Point::ncores - 1;
  int walkers = std::max(1, Point::ncores - 1);
  int rounds = (int)plusarg_number("rounds", 8);
  uint64_t worst = 0, worst_bound = 0, worst_read = 0;
  int stale = 0, short_rounds = 0;
  for (int round = 0; round < rounds; round++) {
    auto fresh_page = [&] {
      uint64_t va = world.fresh_va(target, 0);
      world.map(target, va, 0, world.fresh_ppn(0), kHostLeaf);
      return va;
    };
    // four pages cached with the old translation
    std::vector<uint64_t> pages;
    std::vector<int> cached;
    for (int k = 0; k < 4; k++) {
      pages.push_back(fresh_page());
      for (int c = 0; c < Point::ncores; c++) {
        cached.push_back(h.submit(c, make_request(target, pages[k] + 8 * c, kLoad)));
      }
    }
    h.run_until([&] {
      for (int id : cached) {
        if (!h.completion(id).done) return false;
      }
      return true;
    }, 50000, "cached pages");

    // one walk for every walker, all of the batch's context and taken before the batch,
    // and the first four of them among the pages the batch removes
    std::vector<int> walking;
    for (int k = 0; k < Point::nwalkers; k++) {
      uint64_t va = fresh_page();
      if (k < 4) pages.push_back(va);
      int access = (k / walkers) % 2 ? kFetch : kLoad;
      walking.push_back(h.submit(k % walkers, make_request(target, va, access)));
    }
    bool ready = h.run_until([&] {
      for (int id : walking) {
        if (!h.completion(id).accepted) return false;
      }
      return reads_in_flight(h) >= (uint64_t)Point::nwalkers;
    }, 20000, "every walker reading for the batch's context");
    if (!ready) {
      short_rounds++;
      continue;
    }
    for (uint64_t va : pages) scoped_write(h, world, target, va, 0, make_pte(world.fresh_ppn(0), kHostLeaf), true);
    std::vector<int> ids;
    for (uint64_t va : pages) {
      FenceFilter filter;
      filter.address = true;
      filter.asid = round & 1;
      filter.domain_only = round & 2;
      ids.push_back(h.submit_fence(sender, as_op(fence_for(target, va, filter), kOpInval), h.now));
    }
    int closing_id = h.submit_fence(sender, order(), h.now);
    if (!wait_fence(h, closing_id, 50000)) return;
    const FenceRecord* first = h.fence_of(ids.front());
    const FenceRecord* closing = h.fence_of(closing_id);
    uint64_t figure = closing->raised - first->accept;
    uint64_t lmem = std::max<uint64_t>(40, longest_read(h));
    uint64_t bound = kAddressBatchTarget + batch_stretch(3, lmem, 0);
    worst_read = std::max(worst_read, lmem);
    worst = std::max(worst, figure);
    worst_bound = std::max(worst_bound, bound);
    if (Point::is_default() && figure > bound) {
      h.fail("round %d: ORDER done %llu cycles after the first INVAL, bound %llu (144 and the stretch with Lmem %llu)",
             round, (unsigned long long)figure, (unsigned long long)bound, (unsigned long long)lmem);
    }
    if (h.verbose) {
      h.note("round %d: first INVAL %llu, ORDER accepted %llu, done %llu (%llu cycles)", round,
             (unsigned long long)first->accept, (unsigned long long)closing->accept,
             (unsigned long long)closing->raised, (unsigned long long)figure);
    }

    // the walks answer, and after the done every core gets the new translations
    for (int id : walking) h.run_until([&] { return h.completion(id).done; }, 20000, "walk of the batch");
    for (int c = 0; c < Point::ncores; c++) {
      for (uint64_t va : pages) {
        int id = issue(h, c, make_request(target, va + 16 * c, kLoad));
        if (!is_current(h, id)) stale++;
      }
    }
  }
  h.note("svinval_v1: %d rounds, %d without every walker reading; longest read %llu cycles", rounds, short_rounds,
         (unsigned long long)worst_read);
  measure("svinval_v1_batch_order_done", worst, worst_bound);
  if (short_rounds) h.fail("stimulus: %d rounds did not have every walker reading when the batch began", short_rounds);
  if (stale) h.fail("%d translations after the ORDER's done were old", stale);
}

namespace {

constexpr int kRespExokay = 1;

Request enabled(Request request) {
  request.adue = true;
  request.gadue = true;
  return request;
}

// a page with A and D clear in a fresh context, and an operation that matches its walk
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

}  // namespace

GCR_TEST(svinval_v3, "V3: while a marked walker's A/D write waits for its B response, one core's matching INVAL and ORDER and another core's FENCE broadcast after it (matching, or of another context) complete only after that response") {
  start(h);
  World world(h);
  fixed_memory(h, 20, false);
  h.axi.bvalid_stall = 0.0;
  h.axi.awready_probability = 1.0;
  h.axi.wready_probability = 1.0;
  int inval_core = 0;
  int fence_core = 1 % Point::ncores;
  int requester = Point::ncores - 1;
  uint64_t hold = plusarg_number("hold", 150);
  int rounds = (int)plusarg_number("rounds", 16);
  Context unrelated = world.single(Point::ndomains - 1, kModeSv39);
  unrelated.asid = 0x0d44;
  uint64_t longest = 0;
  for (int round = 0; round < rounds; round++) {
    bool guest = round & 1;
    bool address = round & 2;
    int offset = (round >> 2) % 4;
    bool other_context = round % 8 == 7;
    WriteCase target = write_case(h, world, (uint32_t)(round % Point::ndomains), guest, address);
    FenceRequest fence = target.fence;
    if (other_context) {
      FenceFilter filter;
      filter.address = address;
      filter.asid = true;
      fence = fence_for(unrelated, world.fresh_va(unrelated, 0), filter);
    }
    int inval_id = -1, order_id = -1, fence_id = -1, write_index = -1;
    h.on_exclusive_write = [&](const AxiWrite& write) {
      if (write_index >= 0) return;
      h.axi.bvalid_stall = 1.0;
      write_index = (int)(&write - h.axi.writes.data());
      inval_id = h.submit_fence(inval_core, as_op(target.fence, kOpInval), h.now);
      order_id = h.submit_fence(inval_core, order(), h.now);
      fence_id = h.submit_fence(fence_core, fence, h.now + offset);
    };
    size_t writes_before = h.axi.writes.size();
    uint64_t locks_before = h.axi.exclusive_reads;
    int id = h.submit(requester, enabled(make_request(target.context, target.va + 0x20, round & 4 ? kStore : kLoad)));
    h.run_until([&] { return fence_id >= 0 && h.fence_of(fence_id) && h.fence_of(inval_id); }, 20000,
                "INVAL and FENCE during the write");
    if (fence_id < 0 || !h.fence_of(fence_id) || !h.fence_of(inval_id)) return;
    uint64_t accepted = h.fence_of(inval_id)->accept;
    h.run_until([&] { return h.now >= accepted + hold; }, hold + 10, "B held");
    h.axi.bvalid_stall = 0.0;
    wait_fence(h, fence_id);
    wait_fence(h, order_id);
    h.run_until([&] { return h.completion(id).done; }, 20000, "response");
    h.on_exclusive_write = nullptr;

    const FenceRecord* inval = h.fence_of(inval_id);
    const FenceRecord* closing = h.fence_of(order_id);
    const FenceRecord* record = h.fence_of(fence_id);
    const AxiWrite& write = h.axi.writes[write_index];
    char what[160];
    std::snprintf(what, sizeof(what), "round %d, INVAL %s, FENCE %s %d cycles later", round,
                  describe(target.fence).c_str(), describe(fence).c_str(), offset);
    bool inval_first = inval->accept < record->accept || (inval->accept == record->accept && inval_core < fence_core);
    if (inval->accept <= write.accept || write.returned == ~0ull || record->accept >= write.returned || !inval_first) {
      h.fail("%s: stimulus: INVAL accepted in %llu, FENCE in %llu, write taken in %llu and answered in %llu", what,
             (unsigned long long)inval->accept, (unsigned long long)record->accept,
             (unsigned long long)write.accept, (unsigned long long)write.returned);
      continue;
    }
    if (record->raised == ~0ull || record->raised <= write.returned) {
      h.fail("%s: FENCE done raised in %llu, the write's B response came in %llu", what,
             (unsigned long long)record->raised, (unsigned long long)write.returned);
    }
    if (closing->raised == ~0ull || closing->raised <= write.returned) {
      h.fail("%s: ORDER done raised in %llu, the write's B response came in %llu", what,
             (unsigned long long)closing->raised, (unsigned long long)write.returned);
    }
    if (write.resp != kRespExokay || !write.checked) {
      h.fail("%s: write answered %d, checked %d", what, write.resp, (int)write.checked);
    }
    // the restarted walk finds the bits set, so the one pair is all
    if (h.axi.writes.size() - writes_before != 1 || h.axi.exclusive_reads - locks_before != 1) {
      h.fail("%s: %zu writes and %llu exclusive reads, expected one of each", what,
             h.axi.writes.size() - writes_before, (unsigned long long)(h.axi.exclusive_reads - locks_before));
    }
    longest = std::max(longest, record->raised - record->accept);
    h.note("%s: write B %llu cycles after the INVAL, FENCE done %llu and ORDER done %llu cycles after it", what,
           (unsigned long long)(write.returned - inval->accept), (unsigned long long)(record->raised - write.returned),
           (unsigned long long)(closing->raised - write.returned));
  }
  std::printf("MEASURE svinval_v3_fence_with_write_held %llu cycles (B held %llu cycles after the INVAL)\n",
              (unsigned long long)longest, (unsigned long long)hold);
}

GCR_TEST(svinval_v4, "V4: one core keeps both fence slots full of address INVALs while another core's FENCE completes (ASID-wide 144, address 64); two cores send address FENCEs back to back while a third core's ASID-wide FENCE completes (144)") {
  start(h);
  World world(h);
  h.axi.value_at_return = true;
  Background background(h, world);
  background.warm();
  background.start();
  int want = (int)plusarg_number("fences", 12);
  int fencer = Point::ncores - 1;
  Streams streams;
  streams.install(h);

  // (a) a stream of address INVALs from core 0
  Feeder flood;
  flood.core = 0;
  flood.next = [&] { return as_op(background.pick(true), kOpInval); };
  streams.steps.push_back([&] { flood.step(h); });
  flood.on = true;
  h.run(50);
  uint64_t worst_address = 0, worst_wide = 0;
  uint64_t fewest = ~0ull;
  int idle = 0;
  for (int n = 0; n < 2 * want; n++) {
    if (!background.wait_walks()) return;
    bool address = n % 2 == 1;
    int id = h.submit_fence(fencer, background.pick(address), h.now);
    uint64_t before = h.fence_ports[flood.core].inval_count;
    if (!wait_fence(h, id)) return;
    // INVALs taken while the FENCE ran, each into a slot that had just freed
    uint64_t taken = h.fence_ports[flood.core].inval_count - before;
    fewest = std::min(fewest, taken);
    idle += taken == 0;
    uint64_t& worst = address ? worst_address : worst_wide;
    worst = std::max(worst, fence_latency(h, id));
  }
  uint64_t streamed = h.fence_ports[flood.core].inval_count;
  if (!close_feeder(h, flood)) return;
  h.note("svinval_v4: at least %llu INVALs taken while each FENCE ran", (unsigned long long)fewest);
  if (idle == 2 * want) h.fail("stimulus: no INVAL was taken while any of the FENCEs ran");

  // (b) back-to-back address FENCEs from two cores beside a third core's wide FENCE
  uint64_t worst_beside = 0;
  int measured = 0;
  if (Point::ncores >= 3) {
    std::vector<Feeder> pair(2);
    for (int k = 0; k < 2; k++) {
      pair[k].core = k;
      pair[k].next = [&] { return background.pick(true); };
    }
    streams.steps.push_back([&] { pair[0].step(h); });
    streams.steps.push_back([&] { pair[1].step(h); });
    pair[0].on = pair[1].on = true;
    h.run(50);
    for (int n = 0; n < want; n++) {
      if (!background.wait_walks()) return;
      int id = h.submit_fence(fencer, background.pick(false), h.now);
      if (!wait_fence(h, id)) return;
      worst_beside = std::max(worst_beside, fence_latency(h, id));
      measured++;
    }
    pair[0].on = pair[1].on = false;
    h.run_until([&] { return h.fences_idle(); }, 20000, "address FENCEs to finish");
    h.note("svinval_v4: %llu and %llu address FENCEs beside the wide ones", (unsigned long long)pair[0].sent,
           (unsigned long long)pair[1].sent);
  } else {
    h.note("svinval_v4: part (b) needs three cores");
  }
  h.on_cycle = nullptr;
  background.stop();

  h.note("svinval_v4: %llu INVALs streamed, %d waits for walks, %d with six reads in flight",
         (unsigned long long)streamed, background.waits, background.busy);
  measure("svinval_v4_addr_fence_beside_invals", worst_address, kAddressBesideTarget);
  measure("svinval_v4_wide_fence_beside_invals", worst_wide, kWideBesideTarget);
  if (measured) measure("svinval_v4_wide_fence_beside_addr_fences", worst_beside, kWideBesideTarget);
  if (!Point::is_default()) return;
  if (worst_address > kAddressBesideTarget) {
    h.fail("address FENCE beside a full stream of address INVALs took %llu cycles, target %llu",
           (unsigned long long)worst_address, (unsigned long long)kAddressBesideTarget);
  }
  if (worst_wide > kWideBesideTarget) {
    h.fail("ASID- or VMID-wide FENCE beside a full stream of address INVALs took %llu cycles, target %llu",
           (unsigned long long)worst_wide, (unsigned long long)kWideBesideTarget);
  }
  if (worst_beside > kWideBesideTarget) {
    h.fail("ASID- or VMID-wide FENCE beside two cores' back-to-back address FENCEs took %llu cycles, target %llu",
           (unsigned long long)worst_beside, (unsigned long long)kWideBesideTarget);
  }
}

// responses of the requests accepted in [first, last): the worst, the lookups (not an L1
// hit) and those over the bound, each of which fails
struct Responses {
  uint64_t worst = 0;
  uint64_t lookups = 0;
  uint64_t over = 0;
};

Responses check_responses(Harness& h, uint64_t first, uint64_t last, uint64_t bound, const char* what) {
  Responses result;
  for (const Completion& c : h.completions()) {
    if (!c.accepted || c.accept < first || c.accept >= last) continue;
    if (!c.done) {
      h.fail("%s: core %d request accepted %llu has no response", what, c.core, (unsigned long long)c.accept);
      continue;
    }
    result.lookups += c.latency() > 1;
    result.worst = std::max(result.worst, c.latency());
    if (c.latency() > bound && result.over++ < 8) {
      h.fail("%s: core %d request accepted %llu answered after %llu cycles, bound %llu", what, c.core,
             (unsigned long long)c.accept, (unsigned long long)c.latency(), (unsigned long long)bound);
    }
  }
  return result;
}

GCR_TEST(svinval_v5, "V5: every core keeps both fence slots full of address INVALs while lookups of L2-resident pages wait at one bank: a lone lookup enters S1 within Tf (response within Tf and the L2 hit time), and with every core looking up each response within Tb and the L2 hit time") {
  start(h);
  World world(h);
  h.axi.value_at_return = true;
  Context looked = world.single(0, kModeSv39);
  Context fenced = world.single(Point::ndomains - 1, kModeSv39);
  looked.asid = 0x0e55;
  fenced.asid = 0x0f66;

  // pages of bank 0, no set holding more than half its ways
  int page_count = std::min(256, Point::sets_per_bank * Point::l2_ways / 2);
  std::vector<uint64_t> pages;
  std::map<uint32_t, int> per_set;
  for (int tries = 0; (int)pages.size() < page_count && tries < 64 * page_count; tries++) {
    uint64_t va = world.fresh_va(looked, 0);
    BankSet where = h.index_of(make_request(looked, va, kLoad));
    if (where.bank != 0 || per_set[where.set] >= Point::l2_ways / 2) continue;
    per_set[where.set]++;
    world.map(looked, va, 0, world.fresh_ppn(0), kHostLeaf);
    pages.push_back(va);
  }
  if ((int)pages.size() < page_count) h.fail("stimulus: %zu pages of bank 0 placed of %d", pages.size(), page_count);
  h.axi.latency_max = h.axi.latency_min;
  for (size_t n = 0; n < pages.size(); n++) h.submit(n % Point::ncores, make_request(looked, pages[n], kFetch));
  h.drain(500000);

  // address INVALs of a context without entries, so that the lookups keep hitting
  Streams streams;
  std::vector<Feeder> floods(Point::ncores);
  for (int c = 0; c < Point::ncores; c++) {
    floods[c].core = c;
    floods[c].next = [&] {
      FenceFilter filter;
      filter.address = true;
      filter.asid = true;
      return as_op(fence_for(fenced, (h.random() & ((1ull << 38) - 1)) & ~0xfffull, filter), kOpInval);
    };
    floods[c].on = true;
  }
  for (int c = 0; c < Point::ncores; c++) streams.steps.push_back([&, c] { floods[c].step(h); });
  streams.install(h);
  h.run(100);
  uint64_t reads_before = h.axi.total_reads;
  auto random_load = [&](int access) {
    return make_request(looked, pages[h.random() % pages.size()] + 8 * (h.random() % 512), access);
  };

  // one lookup at a time, so that none waits behind another
  uint64_t alone_start = h.now;
  int alone = (int)plusarg_number("lookups", 32);
  for (int n = 0; n < alone; n++) issue(h, n % Point::ncores, random_load(n & 1 ? kFetch : kLoad), 50000);
  uint64_t alone_bound = fence_wait() + 7;
  Responses lone = check_responses(h, alone_start, h.now, alone_bound, "lone lookup");

  // every core's fetch and data TLBs looking up at once (+cycles=0 leaves this out), with
  // the watchdog beyond the bound
  uint64_t window = plusarg_number("cycles", 2000);
  uint64_t crowd_bound = bank_wait() + 7;
  h.watchdog = std::max(h.watchdog, crowd_bound + 1000);
  std::vector<unsigned> last_type(Point::ncores, 0);
  for (CorePort& port : h.cores) {
    port.pick_by_ready = window > 0;
    port.source = [&](int core, unsigned ready, Request& request) {
      if (!ready) return false;
      unsigned type = last_type[core] ^ 1;
      if (!(ready & (1u << type))) type ^= 1;
      last_type[core] = type;
      request = random_load(type ? kLoad : kFetch);
      return true;
    };
  }
  uint64_t window_start = h.now;
  h.run(window);
  uint64_t window_end = h.now;
  for (CorePort& port : h.cores) {
    port.source = nullptr;
    port.pick_by_ready = false;
  }
  h.drain(10 * crowd_bound);
  uint64_t invals = 0;
  for (int c = 0; c < Point::ncores; c++) invals += h.fence_ports[c].inval_count;
  h.on_cycle = nullptr;
  Responses crowd = check_responses(h, window_start, window_end, crowd_bound, "lookup among every core's");

  h.note("svinval_v5: %llu lone lookups and %llu lookups of every core at bank 0 beside %llu INVALs, %llu walk reads",
         (unsigned long long)lone.lookups, (unsigned long long)crowd.lookups, (unsigned long long)invals,
         (unsigned long long)(h.axi.total_reads - reads_before));
  measure("svinval_v5_lone_lookup_response_worst", lone.worst, alone_bound, true);
  if (window) measure("svinval_v5_crowded_lookup_response_worst", crowd.worst, crowd_bound, true);
  if (lone.over) h.fail("%llu lone lookups over Tf and the L2 hit time", (unsigned long long)lone.over);
  if (crowd.over) h.fail("%llu lookups over Tb and the L2 hit time", (unsigned long long)crowd.over);
  if (lone.lookups == 0 || (window && crowd.lookups == 0)) h.fail("stimulus: no lookup reached the L2");
  if (h.axi.total_reads != reads_before) {
    h.fail("stimulus: resident pages walked during the measurement (%llu reads)",
           (unsigned long long)(h.axi.total_reads - reads_before));
  }
  for (int c = 0; c < Point::ncores; c++) {
    if (!close_feeder(h, floods[c])) return;
  }
}

namespace {

int stage_levels(int mode) { return mode == kModeSv48 ? 4 : 3; }

int full_reads(const Context& context) {
  int first = stage_levels(context.s1mode);
  if (!context.virt) return first;
  int g = stage_levels(context.gmode);
  return first * (g + 1) + g;
}

// worst read of the test (200 cycles and handshake stalls) and the queueing of a walk
// beside other domains' traffic, as in the release 1.3 constant-time tests
constexpr uint32_t kWorstRead = 224;
constexpr uint32_t kQueueing = 96;

// the fence allowance of the restated budget: the walk's lookup and its fill can each
// wait Tf at their bank behind other domains' operations
uint32_t fence_allowance() { return (uint32_t)(2 * fence_wait()); }

uint32_t ct_deadline(int reads) { return (uint32_t)reads * kWorstRead + kQueueing + fence_allowance(); }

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

// a page sharing the top `shared` levels of the first stage with `base` (0: unrelated)
uint64_t place(Harness& h, int levels, uint64_t base, int shared) {
  uint64_t va = 0;
  for (int level = levels - 1; level >= 0; level--) {
    uint64_t index = h.random() & 0x1ff;
    if (level == levels - 1) index &= 0xff;
    int depth = levels - 1 - level;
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
    world.map(context, va, level, world.fresh_ppn(level), kHostLeaf);
  }
}

Request paced_request(const Context& context, uint64_t va) {
  return make_request(context, va, kLoad, context.virt ? kPrivU : kPrivS);
}

// batches of INVALs of another domain and an ORDER, sent from one core: a batch of one
// to eight operations, address or ASID- or VMID-wide, then a gap after the ORDER's done
struct Batcher {
  Harness& h;
  int core = 0;
  std::vector<FenceRequest> kinds;
  int order_id = -1;
  uint64_t batches = 0;
  uint64_t invals = 0;
  bool on = true;

  void step() {
    FencePort& port = h.fence_ports[core];
    if (!on || port.presenting || !port.queue.empty() || port.outstanding >= 0) return;
    uint64_t when = h.now + h.random() % 24;
    int count = 1 + (int)(h.random() % 8);
    for (int k = 0; k < count; k++) {
      FenceRequest request = kinds[h.random() % kinds.size()];
      request.op = kOpInval;
      if (request.address_valid) request.address = (h.random() & ((1ull << 38) - 1)) & ~0xfffull;
      h.submit_fence(core, request, when);
    }
    order_id = h.submit_fence(core, order(), when);
    batches++;
    invals += count;
  }
};

// a paced walk issued alone on one core: response time, read count and order, and the
// ready gap before the release
struct Pacer {
  Harness& h;
  std::function<void()> background;
  uint32_t deadline = 0;
  int reads = 0;
  int core = 0;
  Spread spread;

  int walk(const Request& request, const char* what) {
    h.axi.keep_log = true;
    size_t log_start = h.axi.log.size();
    std::vector<bool> ready;
    uint64_t start = h.now;
    h.on_cycle = [&] {
      ready.push_back(get_bits(h.top->s_xlat_ready, core, 1));
      if (background) background();
    };
    int id = issue(h, core, request, deadline + 20000);
    h.on_cycle = background;
    const Completion& c = h.completion(id);
    if (!c.done) return id;
    int64_t offset = (int64_t)c.latency() - (int64_t)deadline;
    spread.add(offset);
    if (offset != 0) {
      // where the time went: before the first read, and after the last data beat
      uint64_t first_read = ~0ull, last_beat = 0;
      for (const AxiRead& read : h.axi.return_log) {
        if (read.accept < c.accept || read.returned > c.respond) continue;
        first_read = std::min(first_read, read.accept);
        last_beat = std::max(last_beat, read.returned);
      }
      h.fail("%s: response %llu cycles after acceptance, deadline %u, first read %lld cycles after acceptance, "
             "response %lld cycles after the last data beat (%s)",
             what, (unsigned long long)c.latency(), deadline, (long long)(first_read - c.accept),
             (long long)(c.respond - last_beat), c.request.describe().c_str());
    }
    uint64_t before = c.accept + deadline - 1;
    if (offset >= 0 && before >= start && before - start < ready.size() && ready[before - start]) {
      h.fail("%s: request channel ready in the cycle before the release", what);
    }
    std::vector<uint64_t> expected = c.expected.front().reads;
    while (!expected.empty() && (int)expected.size() < reads) expected.push_back(expected.back());
    std::vector<uint64_t> seen;
    for (size_t n = log_start; n < h.axi.log.size(); n++) {
      if (h.axi.log[n].accept <= c.respond) seen.push_back(h.axi.log[n].address);
    }
    if (seen != expected) {
      std::string text;
      for (uint64_t address : seen) text += " " + hex(address);
      h.fail("%s: %zu reads (%s), expected %zu in walk order, padded with the last", what, seen.size(), text.c_str(),
             expected.size());
    }
    return id;
  }
};

}  // namespace

GCR_TEST(ct_spread_svinval, "constant time, Sv39 and Sv39 over Sv39x4, beside another domain's batches of INVALs and ORDERs from every other core: every paced response exactly at a deadline with the restated fence allowance, over every walk-cache hit pattern and memory latency 40 to 200") {
  start(h);
  Registers r(h);
  World world(h);
  uint32_t ct = 1 % Point::ndomains;
  uint32_t other_domain = 0;
  Context other = world.single(other_domain, kModeSv39);
  Context other_guest = world.guest(other_domain, kModeSv39, kModeSv39);
  other.asid = 0x0a77;
  for (int n = 0; n < 16; n++) {
    uint64_t va = world.fresh_va(other, 0);
    world.map(other, va, 0, world.fresh_ppn(0), kHostLeaf);
    issue(h, n % Point::ncores, make_request(other, va, kLoad));
  }

  // the batches never match the paced walks: kind S with the other ASID, or the other
  // VMID. +kinds picks some of them by a mask, bit k for the k-th below: 0 SFENCE.VMA
  // by ASID, 1 by address and ASID, 2 the same for the issuing domain only, 3
  // HFENCE.VVMA by address, 4 HFENCE.VVMA of the VMID, 5 HFENCE.GVMA by VMID, 6
  // HFENCE.GVMA by address and VMID
  std::vector<FenceRequest> kinds;
  FenceFilter filter;
  filter.asid = true;
  kinds.push_back(fence_for(other, 0, filter));
  filter.address = true;
  kinds.push_back(fence_for(other, 0, filter));
  filter.domain_only = true;
  kinds.push_back(fence_for(other, 0, filter));
  FenceFilter guest_filter;
  guest_filter.address = true;
  kinds.push_back(fence_for(other_guest, 0, guest_filter));
  guest_filter.address = false;
  kinds.push_back(fence_for(other_guest, 0, guest_filter));
  guest_filter.vmid = true;
  kinds.push_back(fence_of_type(kHfenceGvma, other_guest, 0, guest_filter));
  guest_filter.address = true;
  kinds.push_back(fence_of_type(kHfenceGvma, other_guest, 0, guest_filter));
  uint64_t mask = plusarg_number("kinds", 0x7f);
  std::vector<FenceRequest> chosen;
  for (size_t k = 0; k < kinds.size(); k++) {
    if (mask >> k & 1) chosen.push_back(kinds[k]);
  }
  if (chosen.empty()) {
    h.fail("no batch kind chosen by +kinds=%llx", (unsigned long long)mask);
    return;
  }

  std::vector<Batcher> batchers;
  for (int c = 1; c < Point::ncores; c++) {
    Batcher batcher{h};
    batcher.core = c;
    batcher.kinds = chosen;
    batchers.push_back(batcher);
  }
  if (batchers.empty()) h.fail("no core to send the batches");
  std::function<void()> background = [&] {
    for (Batcher& batcher : batchers) batcher.step();
  };
  h.on_cycle = background;

  Pacer pacer{h};
  pacer.background = background;
  pacer.core = 0;
  Spread total;
  // the two-stage walks are long, so they run under the mixed latency only
  struct ModeCase {
    const char* name;
    int s1mode;
    int gmode;
    int latencies;
  };
  const ModeCase modes[] = {{"sv39", kModeSv39, kModeBare, 3}, {"sv39x4", kModeSv39, kModeSv39, 1}};
  const int latencies[][2] = {{40, 200}, {40, 40}, {200, 200}};
  for (const ModeCase& mode : modes) {
    Spread spread;
    int levels = stage_levels(mode.s1mode);
    for (int turn = 0; turn < mode.latencies; turn++) {
      const int* latency = latencies[turn];
      h.axi.latency_min = latency[0];
      h.axi.latency_max = latency[1];
      Context context =
          mode.gmode == kModeBare ? world.single(ct, mode.s1mode) : world.guest(ct, mode.s1mode, mode.gmode);
      pacer.reads = full_reads(context);
      pacer.deadline = ct_deadline(pacer.reads);
      r.set_ct(ct, true, pacer.deadline);
      pacer.spread = Spread();
      uint64_t base = place(h, levels, 0, 0);
      map_page(world, context, base);
      std::vector<uint64_t> pages = {base};
      for (int shared = 1; shared < levels; shared++) {
        uint64_t va = place(h, levels, base, shared);
        map_page(world, context, va);
        pages.push_back(va);
      }
      char what[96];
      for (size_t n = 0; n < pages.size(); n++) {
        std::snprintf(what, sizeof(what), "%s latency %d-%d, top %zu levels cached", mode.name, latency[0],
                      latency[1], n);
        pacer.walk(paced_request(context, pages[n]), what);
      }
      uint64_t early = place(h, levels, base, levels - 2) & ~((1ull << 21) - 1);
      map_page(world, context, early, 1);
      std::snprintf(what, sizeof(what), "%s latency %d-%d, 2 MiB leaf", mode.name, latency[0], latency[1]);
      pacer.walk(paced_request(context, early + 0x1234), what);
      if (pacer.spread.count) {
        spread.add(pacer.spread.low);
        spread.add(pacer.spread.high);
      }
    }
    std::printf("MEASURE ct_spread_svinval_%s %lld cycles (target 0), deadline %u\n", mode.name,
                (long long)spread.value(), pacer.deadline);
    if (spread.count) {
      total.add(spread.low);
      total.add(spread.high);
    }
  }
  for (Batcher& batcher : batchers) batcher.on = false;
  h.run_until([&] { return h.fences_idle(); }, 50000, "batches to finish");
  h.on_cycle = nullptr;
  r.set_ct(ct, false, 0);
  h.axi.latency_min = 40;
  h.axi.latency_max = 200;

  uint64_t batches = 0, invals = 0;
  for (const Batcher& batcher : batchers) {
    batches += batcher.batches;
    invals += batcher.invals;
  }
  h.note("ct_spread_svinval: %llu batches with %llu INVALs, fence allowance %u cycles", (unsigned long long)batches,
         (unsigned long long)invals, fence_allowance());
  std::printf("MEASURE ct_spread_svinval %lld target 0\n", (long long)total.value());
  if (total.count == 0) h.fail("no paced response measured");
  if (total.value() != 0) h.fail("constant-time spread %lld cycles, target 0", (long long)total.value());
  if (batches == 0) h.fail("stimulus: no batch sent");
  r.settle();
  r.expect(reg_count(ct, kCountOverrun), "no overrun beside the batches");
}
