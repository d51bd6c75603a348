#include <algorithm>
#include <cstdio>
#include <functional>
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

// fence allowance of the restated budget: the walk's lookup and its fill can each wait
// Tf = 4S + NCORES (2 NDOMAINS + 3) + 16 at their bank behind other domains' operations
uint64_t fence_wait() {
  return 4 * (uint64_t)Point::sets_per_bank + (uint64_t)Point::ncores * (2 * Point::ndomains + 3) + 16;
}

uint32_t fence_allowance() { return (uint32_t)(2 * fence_wait()); }

// worst read of the test (200 cycles and handshake stalls) and the queueing of a walk
// beside other domains' traffic, as in the other constant-time tests
constexpr uint32_t kWorstRead = 224;
constexpr uint32_t kQueueing = 96;

uint32_t ct_deadline(int reads) { return (uint32_t)reads * kWorstRead + kQueueing + fence_allowance(); }

int stage_levels(int mode) {
  if (mode == kModeSv57) return 5;
  return mode == kModeSv48 ? 4 : 3;
}

int full_reads(const Context& context) {
  int first = stage_levels(context.s1mode);
  if (!context.virt) return first;
  int g = stage_levels(context.gmode);
  return first * (g + 1) + g;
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
  void join(const Spread& other) {
    if (!other.count) return;
    low = std::min(low, other.low);
    high = std::max(high, other.high);
    count += other.count;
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

FenceRequest order() {
  FenceRequest request;
  request.op = kOpOrder;
  return request;
}

// the scanning kinds of another domain, none of which matches the paced walks; +kinds
// picks some by a mask, bit k for the k-th: 0 SFENCE.VMA by ASID, 1 HFENCE.VVMA by
// ASID, 2 HFENCE.VVMA of the VMID, 3 HFENCE.GVMA by VMID
std::vector<FenceRequest> wide_kinds(Harness& h, World& world) {
  uint32_t other_domain = 0;
  Context other = world.single(other_domain, kModeSv39);
  Context other_guest = world.guest(other_domain, kModeSv39, kModeSv39);
  other.asid = 0x0a77;

  // a few of the other domain's pages in the L2 (+warm of them), so that the scans find entries
  int warm = (int)plusarg_number("warm", 16);
  for (int n = 0; n < warm; n++) {
    uint64_t va = world.fresh_va(other, 0);
    world.map(other, va, 0, world.fresh_ppn(0), kHostLeaf);
    issue(h, n % Point::ncores, make_request(other, va, kLoad));
  }

  std::vector<FenceRequest> kinds;
  FenceFilter filter;
  filter.asid = true;
  kinds.push_back(fence_for(other, 0, filter));
  kinds.push_back(fence_for(other_guest, 0, filter));
  kinds.push_back(fence_for(other_guest, 0, FenceFilter()));
  FenceFilter vmid_filter;
  vmid_filter.vmid = true;
  kinds.push_back(fence_of_type(kHfenceGvma, other_guest, 0, vmid_filter));

  uint64_t mask = plusarg_number("kinds", 0xf);
  std::vector<FenceRequest> chosen;
  for (size_t k = 0; k < kinds.size(); k++) {
    if (mask >> k & 1) chosen.push_back(kinds[k]);
  }
  if (chosen.empty()) h.fail("no fence kind chosen by +kinds=%llx", (unsigned long long)mask);
  return chosen;
}

// FENCEs sent back to back from one core, each in the cycle after the previous done
struct Streamer {
  Harness& h;
  int core = 0;
  std::vector<FenceRequest> kinds;
  uint64_t sent = 0;
  bool on = true;

  void step() {
    FencePort& port = h.fence_ports[core];
    if (!on || port.presenting || !port.queue.empty() || port.outstanding >= 0) return;
    FenceRequest request = kinds[h.random() % kinds.size()];
    request.op = kOpFence;
    h.submit_fence(core, request, h.now);
    sent++;
  }
};

// batches of one to eight wide operations, each an INVAL or (one in four) a code 3
// operation, closed by an ORDER, then a gap of up to 24 cycles
struct Batcher {
  Harness& h;
  int core = 0;
  std::vector<FenceRequest> kinds;
  uint64_t batches = 0;
  uint64_t invals = 0;
  uint64_t reserved = 0;
  bool on = true;

  void step() {
    FencePort& port = h.fence_ports[core];
    if (!on || port.presenting || !port.queue.empty() || port.outstanding >= 0) return;
    uint64_t when = h.now + h.random() % 24;
    int count = 1 + (int)(h.random() % 8);
    for (int k = 0; k < count; k++) {
      FenceRequest request = kinds[h.random() % kinds.size()];
      request.op = h.random() % 4 == 0 ? kOpReserved : kOpInval;
      if (request.op == kOpInval) {
        invals++;
      } else {
        reserved++;
      }
      h.submit_fence(core, request, when);
    }
    h.submit_fence(core, order(), when);
    batches++;
  }
};

// a paced walk issued alone on one core: response time, read count and order, the ready
// gap before the release, and the other cores' operations accepted while it ran
struct Pacer {
  Harness& h;
  std::function<void()> background;
  uint32_t deadline = 0;
  int reads = 0;
  int core = 0;
  Spread spread;
  uint64_t fewest_beside = ~0ull;

  void walk(const Request& request, const char* what) {
    h.axi.keep_log = true;
    size_t log_start = h.axi.log.size();
    size_t fence_start = h.fence_log.size();
    std::vector<bool> ready;
    uint64_t start = h.now;
    h.on_cycle = [&] {
      ready.push_back(get_bits(h.top->s_xlat_ready, core, 1));
      if (background) background();
    };
    int id = issue(h, core, request, deadline + 20000);
    h.on_cycle = background;
    const Completion& c = h.completion(id);
    if (!c.done) return;

    uint64_t beside = 0;
    for (size_t n = fence_start; n < h.fence_log.size(); n++) {
      const FenceRecord& record = h.fence_log[n];
      if (record.core != core && record.request.op != kOpOrder && record.accept >= c.accept &&
          record.accept <= c.respond) {
        beside++;
      }
    }
    fewest_beside = std::min(fewest_beside, beside);
    if (beside == 0) h.fail("%s: no operation of another core accepted while the walk ran", what);

    int64_t offset = (int64_t)c.latency() - (int64_t)deadline;
    spread.add(offset);
    if (offset != 0) {
      uint64_t first_read = ~0ull, last_beat = 0;
      for (const AxiRead& read : h.axi.return_log) {
        if (read.accept < c.accept || read.returned > c.respond) continue;
        first_read = std::min(first_read, read.accept);
        last_beat = std::max(last_beat, read.returned);
      }
      h.fail("%s: response %llu cycles after acceptance, deadline %u, first read %lld cycles after acceptance, "
             "response %lld cycles after the last data beat, %llu operations beside it (%s)",
             what, (unsigned long long)c.latency(), deadline, (long long)(first_read - c.accept),
             (long long)(c.respond - last_beat), (unsigned long long)beside, c.request.describe().c_str());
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
  }
};

struct ModeCase {
  const char* name;
  int s1mode;
  int gmode;
  int latencies;
};

// paced walks of domain 1 in each mode chosen by +modes (bit per entry of `modes`): one
// walk per number of cached levels and one 2 MiB leaf, under each memory latency range;
// +turns caps the latency ranges of every mode and +walks the walks of each range
Spread paced_walks(Harness& h, Registers& r, World& world, Pacer& pacer, const std::vector<ModeCase>& modes,
                   const char* test) {
  uint32_t ct = 1 % Point::ndomains;
  uint64_t mask = plusarg_number("modes", ~0ull);
  int turns = (int)plusarg_number("turns", 3);
  size_t walks = (size_t)plusarg_number("walks", 8);
  const int latencies[][2] = {{40, 200}, {40, 40}, {200, 200}};
  Spread total;
  for (size_t m = 0; m < modes.size(); m++) {
    const ModeCase& mode = modes[m];
    if (!(mask >> m & 1)) continue;
    Spread spread;
    int levels = stage_levels(mode.s1mode);
    for (int turn = 0; turn < std::min(mode.latencies, turns); turn++) {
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
      int privilege = context.virt ? kPrivU : kPrivS;
      char what[96];
      for (size_t n = 0; n < pages.size() && n < walks; n++) {
        std::snprintf(what, sizeof(what), "%s latency %d-%d, top %zu levels cached", mode.name, latency[0],
                      latency[1], n);
        pacer.walk(make_request(context, pages[n], kLoad, privilege), what);
      }
      if (pages.size() >= walks) {
        spread.join(pacer.spread);
        continue;
      }
      uint64_t early = place(h, levels, base, levels - 2) & ~((1ull << 21) - 1);
      map_page(world, context, early, 1);
      std::snprintf(what, sizeof(what), "%s latency %d-%d, 2 MiB leaf", mode.name, latency[0], latency[1]);
      pacer.walk(make_request(context, early + 0x1234, kLoad, privilege), what);
      spread.join(pacer.spread);
    }
    std::printf("MEASURE %s_%s %lld cycles over %d walks (target 0), deadline %u\n", test, mode.name,
                (long long)spread.value(), spread.count, pacer.deadline);
    total.join(spread);
  }
  h.axi.latency_min = 40;
  h.axi.latency_max = 200;
  return total;
}

// spread, overruns and the allowance against the figure of the specification
void close_out(Harness& h, Registers& r, const Spread& total, const Pacer& pacer, const char* test) {
  uint32_t ct = 1 % Point::ndomains;
  r.set_ct(ct, false, 0);
  std::printf("MEASURE %s %lld target 0\n", test, (long long)total.value());
  if (total.count == 0) h.fail("no paced response measured");
  if (total.value() != 0) h.fail("constant-time spread %lld cycles, target 0", (long long)total.value());
  if (Point::is_default() && fence_allowance() != 1104) {
    h.fail("fence allowance %u cycles at the default size, the specification gives 1,104", fence_allowance());
  }
  h.note("%s: fewest operations of other cores beside one walk %llu", test,
         (unsigned long long)(pacer.fewest_beside == ~0ull ? 0 : pacer.fewest_beside));
  r.settle();
  uint32_t overruns = r.expect(reg_count(ct, kCountOverrun), "no overrun beside the fence stream");
  if (overruns != 0) h.fail("%u overruns counted for the paced domain", overruns);
}

}  // namespace

GCR_TEST(ct_spread_fence_stream, "constant time, Sv39 and Sv39 over Sv39x4, while every other core sends another domain's ASID- and VMID-wide FENCEs back to back: every paced response exactly at a deadline with the fence allowance 2 x Tf, and no overrun") {
  start(h);
  Registers r(h);
  World world(h);
  std::vector<FenceRequest> kinds = wide_kinds(h, world);
  if (kinds.empty()) return;

  std::vector<Streamer> streamers;
  for (int c = 1; c < Point::ncores; c++) {
    Streamer streamer{h};
    streamer.core = c;
    streamer.kinds = kinds;
    streamers.push_back(streamer);
  }
  if (streamers.empty()) h.fail("no core to send the fences");
  std::function<void()> background = [&] {
    for (Streamer& streamer : streamers) streamer.step();
  };
  h.on_cycle = background;

  Pacer pacer{h};
  pacer.background = background;
  const std::vector<ModeCase> modes = {{"sv39", kModeSv39, kModeBare, 3}, {"sv39x4", kModeSv39, kModeSv39, 1}};
  Spread total = paced_walks(h, r, world, pacer, modes, "ct_spread_fence_stream");

  for (Streamer& streamer : streamers) streamer.on = false;
  h.run_until([&] { return h.fences_idle(); }, 50000, "fences to finish");
  h.on_cycle = nullptr;

  uint64_t sent = 0, done = 0;
  for (const Streamer& streamer : streamers) {
    sent += streamer.sent;
    done += h.fence_ports[streamer.core].done_count;
  }
  h.note("ct_spread_fence_stream: %llu FENCEs sent, %llu done, fence allowance %u cycles", (unsigned long long)sent,
         (unsigned long long)done, fence_allowance());
  if (done == 0 || done != sent) {
    h.fail("stimulus: %llu FENCEs sent, %llu done", (unsigned long long)sent, (unsigned long long)done);
  }
  close_out(h, r, total, pacer, "ct_spread_fence_stream");
}

GCR_TEST(ct_spread_wide_inval, "constant time, Sv39, Sv39 over Sv39x4, Sv48 and Sv57, beside batches of another domain's ASID- and VMID-wide INVALs and code 3 operations, each closed by an ORDER, from every other core: every paced response exactly at a deadline with the fence allowance 2 x Tf, and no overrun") {
  start(h);
  Registers r(h);
  World world(h);
  std::vector<FenceRequest> kinds = wide_kinds(h, world);
  if (kinds.empty()) return;

  std::vector<Batcher> batchers;
  for (int c = 1; c < Point::ncores; c++) {
    Batcher batcher{h};
    batcher.core = c;
    batcher.kinds = kinds;
    batchers.push_back(batcher);
  }
  if (batchers.empty()) h.fail("no core to send the batches");
  std::function<void()> background = [&] {
    for (Batcher& batcher : batchers) batcher.step();
  };
  h.on_cycle = background;

  Pacer pacer{h};
  pacer.background = background;
  const std::vector<ModeCase> modes = {{"sv39", kModeSv39, kModeBare, 3},
                                       {"sv39x4", kModeSv39, kModeSv39, 1},
                                       {"sv48", kModeSv48, kModeBare, 1},
                                       {"sv57", kModeSv57, kModeBare, 1}};
  Spread total = paced_walks(h, r, world, pacer, modes, "ct_spread_wide_inval");

  for (Batcher& batcher : batchers) batcher.on = false;
  h.run_until([&] { return h.fences_idle(); }, 50000, "batches to finish");
  h.on_cycle = nullptr;

  uint64_t batches = 0, invals = 0, reserved = 0, accepted_invals = 0, done = 0;
  for (const Batcher& batcher : batchers) {
    batches += batcher.batches;
    invals += batcher.invals;
    reserved += batcher.reserved;
    accepted_invals += h.fence_ports[batcher.core].inval_count;
    done += h.fence_ports[batcher.core].done_count;
  }
  h.note("ct_spread_wide_inval: %llu batches with %llu INVALs and %llu code 3 operations, %llu dones, fence "
         "allowance %u cycles",
         (unsigned long long)batches, (unsigned long long)invals, (unsigned long long)reserved,
         (unsigned long long)done, fence_allowance());
  if (batches == 0 || invals == 0 || reserved == 0) {
    h.fail("stimulus: %llu batches, %llu INVALs, %llu code 3 operations", (unsigned long long)batches,
           (unsigned long long)invals, (unsigned long long)reserved);
  }
  if (accepted_invals != invals || done != batches + reserved) {
    h.fail("stimulus: %llu of %llu INVALs accepted, %llu dones for %llu ORDERs and code 3 operations",
           (unsigned long long)accepted_invals, (unsigned long long)invals, (unsigned long long)done,
           (unsigned long long)(batches + reserved));
  }
  close_out(h, r, total, pacer, "ct_spread_wide_inval");
}
