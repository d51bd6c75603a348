#include <algorithm>
#include <cstdio>
#include <string>

#include "apb.h"
#include "fence_support.h"
#include "harness.h"
#include "port_bits.h"
#include "test_support.h"

using namespace gcr;

namespace {

constexpr int kMemoryLatency = 40;
constexpr uint64_t kL1Hit = 1;
constexpr uint64_t kL2Hit = 7;

constexpr int kHolder = 0;
constexpr int kLoader = 1;
constexpr uint32_t kAsid = 5;

// core 1's load is accepted this long after the fence's check window has ended
constexpr uint64_t kPastWindow = 16;
// core 0 takes its held response this long after core 1's fetch is answered
constexpr uint64_t kReleaseAfter = 10;
constexpr uint64_t kStepLimit = 5000;

enum Variant { kWhole, kAsidWide, kAddress, kInval, kVariants };

const char* variant_name(int variant) {
  switch (variant) {
    case kWhole: return "FENCE without filters";
    case kAsidWide: return "ASID-wide FENCE";
    case kAddress: return "address FENCE of the page";
    default: return "INVAL without filters";
  }
}

struct Page {
  uint64_t va = 0;
  uint64_t pa = 0;
  uint64_t bytes = 0;
  uint64_t leaf = 0;
};

struct Counts {
  uint32_t lookup = 0;
  uint32_t hit = 0;
  uint32_t walk = 0;
};

std::string cycle_text(uint64_t cycle, uint64_t base) {
  if (cycle == ~0ull) return "never";
  char text[48];
  std::snprintf(text, sizeof(text), "%llu (A%+lld)", (unsigned long long)cycle,
                (long long)cycle - (long long)base);
  return text;
}

// whether an operation matches a non-global kind S translation of one page, as it
// would match an L1 entry of it or check a fill of it
bool matches_page(const FenceRequest& operation, const Request& request, uint64_t bytes) {
  PteScope scope;
  scope.kind = kKindS;
  scope.domain = request.domain;
  scope.asid = request.asid;
  scope.first = request.va & ~(bytes - 1);
  scope.last = scope.first + bytes - 1;
  Fence fence;
  fence.type = operation.type;
  fence.address = operation.address;
  fence.address_valid = operation.address_valid;
  fence.asid = operation.asid;
  fence.asid_valid = operation.asid_valid;
  fence.domain = operation.domain;
  fence.domain_only = operation.domain_only;
  return fence_effect(fence, scope, request.va) != kFenceKeeps;
}

class FillBeside {
 public:
  explicit FillBeside(Harness& harness) : h(harness), world_(harness), apb_(harness) {
    loader_ = world_.single(1, kModeSv39);
    loader_.asid = kAsid;
    // core 0 walks the same tables under its own domain tag
    holder_ = loader_;
    holder_.domain = 0;
  }

  void run_case(int variant, int level);

  void finish() {
    h.note("fill_beside_held_drain: %d cases, %d refills timed", cases_, refills_);
    if (cases_ != 2 * kVariants) {
      h.fail("fill_beside_held_drain: %d of %d cases ran", cases_, 2 * kVariants);
    }
  }

 private:
  Page new_page(int level) {
    Page page;
    page.va = world_.fresh_va(loader_, level);
    uint64_t ppn = world_.fresh_ppn(level);
    world_.map(loader_, page.va, level, ppn, kGood | kRwx);
    page.pa = ppn << 12;
    page.bytes = 1ull << (12 + 9 * level);
    page.leaf = world_.pte_address(loader_, page.va, level);
    return page;
  }

  uint64_t inside(const Page& page) { return page.va + ((h.random() % page.bytes) & ~7ull); }

  uint32_t counter(uint32_t kind) {
    ApbResult result = apb_.read(reg_count(loader_.domain, kind));
    if (!result.completed || result.error) {
      h.fail("counter %u of domain %u could not be read", kind, loader_.domain);
    }
    return result.data;
  }

  Counts counts() {
    h.run(Registers::kCounterSettle);
    Counts counts;
    counts.lookup = counter(kCountLookup);
    counts.hit = counter(kCountL2Hit);
    counts.walk = counter(kCountWalk);
    return counts;
  }

  bool answered(int id, const Page& page, const std::string& what) {
    const Completion& c = h.completion(id);
    if (!c.done) {
      h.fail("%s: no response to %s", what.c_str(), c.request.describe().c_str());
      return false;
    }
    uint64_t pa = page.pa + (c.request.va - page.va);
    if (!c.matched || c.seen.fault || c.seen.pa != pa) {
      h.fail("%s: %s gave %s, expected pa=%014llx%s", what.c_str(), c.request.describe().c_str(),
             c.seen.describe().c_str(), (unsigned long long)pa,
             c.matched ? "" : " (the reference model disagrees)");
    }
    return true;
  }

  // core 1 loads a page that no structure holds, which walks, and then fetches it, which
  // misses the instruction TLB and must hit the L2 that the load's walk filled. The walk
  // must begin after `after`. Returns the cycle in which the load was accepted.
  uint64_t refill(const Page& page, uint64_t after, const std::string& what) {
    Counts before = counts();
    uint64_t begin = h.now;
    uint64_t leaf_reads = h.axi.reads_of(page.leaf);
    int load = issue(h, kLoader, make_request(loader_, inside(page), kLoad));
    int fetch = issue(h, kLoader, make_request(loader_, inside(page), kFetch));
    uint64_t reads = h.axi.reads_of(page.leaf) - leaf_reads;
    Counts after_fetch = counts();
    if (!answered(load, page, what + ", load") || !answered(fetch, page, what + ", fetch")) {
      return ~0ull;
    }

    const Completion& l = h.completion(load);
    const Completion& f = h.completion(fetch);
    uint64_t first_read = ~0ull;
    for (const AxiRead& read : h.axi.log) {
      if (read.address == page.leaf && read.accept >= begin) {
        first_read = read.accept;
        break;
      }
    }
    uint32_t lookups = after_fetch.lookup - before.lookup;
    uint32_t hits = after_fetch.hit - before.hit;
    uint32_t walks = after_fetch.walk - before.walk;
    h.note("%s: load in %llu took %llu cycles, fetch in %llu took %llu, leaf read %llu times, "
           "LOOKUP +%u HIT +%u WALK +%u",
           what.c_str(), (unsigned long long)l.accept, (unsigned long long)l.latency(),
           (unsigned long long)f.accept, (unsigned long long)f.latency(), (unsigned long long)reads,
           lookups, hits, walks);
    refills_++;

    if (l.latency() <= kL2Hit || first_read == ~0ull || first_read <= after) {
      h.fail("%s: stimulus: the load took %llu cycles and its walk read the leaf first in %s, "
             "expected a walk after %llu",
             what.c_str(), (unsigned long long)l.latency(),
             first_read == ~0ull ? "no cycle" : std::to_string(first_read).c_str(),
             (unsigned long long)after);
    }
    if (f.latency() != kL2Hit) {
      h.fail("%s: the fetch of the page that core 1's load filled took %llu cycles, expected an "
             "L2 hit in %llu",
             what.c_str(), (unsigned long long)f.latency(), (unsigned long long)kL2Hit);
    }
    if (reads != 1 || walks != 1 || lookups != 2 || hits != 1) {
      h.fail("%s: the load and the fetch read the leaf %llu times and counted LOOKUP +%u, HIT +%u, "
             "WALK +%u, expected one walk: 1 read, LOOKUP +2, HIT +1, WALK +1",
             what.c_str(), (unsigned long long)reads, lookups, hits, walks);
    }
    return l.accept;
  }

  FenceRequest operation(int variant, uint64_t address) {
    FenceRequest fence;
    fence.op = variant == kInval ? kOpInval : kOpFence;
    fence.type = kSfenceVma;
    fence.domain = holder_.domain;
    fence.domain_only = false;
    if (variant == kAsidWide) {
      fence.asid = kAsid;
      fence.asid_valid = true;
    }
    if (variant == kAddress) {
      fence.address = address;
      fence.address_valid = true;
    }
    return fence;
  }

  Harness& h;
  World world_;
  ApbDriver apb_;
  Context loader_;
  Context holder_;
  int cases_ = 0;
  int refills_ = 0;
};

// core 0 holds an L1 hit that the operation matches, so the operation waits for it. Core 1
// loads a new page once the operation's check window has ended, and its fill must be
// written, so its fetch hits the L2.
void FillBeside::run_case(int variant, int level) {
  std::string name = std::string(variant_name(variant)) + ", " + (level ? "2 MiB" : "4 KiB");
  name += " page";
  Page control_before = new_page(level);
  Page page = new_page(level);
  Page control_after = new_page(level);
  // the address operation names a 4 KiB page inside core 1's page, and core 0 holds a
  // translation of that address
  uint64_t address = (page.va + ((h.random() % page.bytes) & ~0xfffull));
  FenceRequest op = operation(variant, address);

  uint64_t holder_va;
  uint64_t holder_bytes;
  uint64_t holder_leaf;
  if (variant == kAddress) {
    holder_va = address + ((h.random() & 0xfff) & ~7ull);
    holder_bytes = page.bytes;
    holder_leaf = page.leaf;
  } else {
    Page own = new_page(0);
    holder_va = inside(own);
    holder_bytes = own.bytes;
    holder_leaf = own.leaf;
  }
  Request held_request = make_request(holder_, holder_va, kLoad);
  Request loaded_request = make_request(loader_, page.va, kLoad);
  if (!matches_page(op, held_request, holder_bytes) ||
      !matches_page(op, loaded_request, page.bytes)) {
    h.fail("%s: case error: %s does not match both core 0's held translation and core 1's page",
           name.c_str(), describe(op).c_str());
    return;
  }

  // the end of the check window alone: A+4 for an operation that only clears, and the
  // cycle in which the same FENCE alone is complete otherwise
  uint64_t alone = 4;
  if (variant == kAsidWide || variant == kAddress) {
    int id = h.submit_fence(kHolder, op, h.now);
    wait_fence(h, id, kStepLimit);
    alone = fence_latency(h, id);
    if (alone == ~0ull) {
      h.fail("%s: %s alone raised no done", name.c_str(), describe(op).c_str());
      return;
    }
    h.note("%s: %s alone raised done in A+%llu", name.c_str(), describe(op).c_str(),
           (unsigned long long)alone);
    h.run(4);
  }

  refill(control_before, h.now, name + ", before the operation");
  h.drain();

  // core 0's L1 hit, held
  issue(h, kHolder, held_request);
  h.drain();
  uint64_t holder_reads = h.axi.reads_of(holder_leaf);
  h.cores[kHolder].readiness = Readiness::Hold;
  int held = h.submit(kHolder, held_request, h.now + 2);
  uint64_t first_valid = ~0ull;
  h.on_cycle = [&] {
    if (first_valid == ~0ull && get_bits(h.top->s_xlat_rsp_valid, kHolder, 1)) first_valid = h.now;
  };
  h.run_until([&] { return h.completion(held).accepted && h.cores[kHolder].rsp_pending; },
              kStepLimit, name + ": core 0's response held");
  h.on_cycle = nullptr;
  const Completion& hc = h.completion(held);
  if (first_valid != hc.accept + kL1Hit || h.axi.reads_of(holder_leaf) != holder_reads) {
    h.fail("%s: stimulus: core 0's request accepted in %llu was first valid in %llu after %llu "
           "leaf reads, expected an L1 hit",
           name.c_str(), (unsigned long long)hc.accept, (unsigned long long)first_valid,
           (unsigned long long)(h.axi.reads_of(holder_leaf) - holder_reads));
  }

  int fence = h.submit_fence(kHolder, op, h.now + 2);
  if (!h.run_until([&] { return h.fence_of(fence) != nullptr; }, kStepLimit,
                   name + ": operation accepted")) {
    h.cores[kHolder].readiness = Readiness::Always;
    return;
  }
  const FenceRecord* record = h.fence_of(fence);
  uint64_t a = record->accept;

  // core 1's refill, well after the check window and while core 0 holds
  uint64_t window = a + std::max<uint64_t>(alone, 4);
  h.run_until([&] { return h.now >= window + kPastWindow; }, kStepLimit,
              name + ": past the window");
  uint64_t load = refill(page, a, name + ", while core 0 holds");
  h.note("%s: %s accepted in %llu, check window alone to A+%llu, core 1's load accepted in %s",
         name.c_str(), describe(op).c_str(), (unsigned long long)a,
         (unsigned long long)(window - a), cycle_text(load, a).c_str());
  if (record->raised != ~0ull || h.completion(held).done) {
    h.fail("%s: stimulus: the operation raised done in %s, core 0's response left in %s, before "
           "core 1's fetch was answered",
           name.c_str(), cycle_text(record->raised, a).c_str(),
           h.completion(held).done ? cycle_text(h.completion(held).respond, a).c_str()
                                   : "no cycle");
  }

  // core 0 takes its response; an INVAL is followed by an ORDER offered in that cycle,
  // whose done shows when the INVAL is complete
  h.run(kReleaseAfter);
  uint64_t release = h.now;
  h.cores[kHolder].readiness = Readiness::Always;
  int order = -1;
  if (variant == kInval) {
    FenceRequest barrier;
    barrier.op = kOpOrder;
    order = h.submit_fence(kHolder, barrier, release);
  }
  h.run_until([&] { return h.completion(held).done; }, kStepLimit, name + ": core 0's response");
  int waited = order >= 0 ? order : fence;
  h.run_until([&] { return h.fence_of(waited) && h.fence_of(waited)->raised != ~0ull; }, kStepLimit,
              name + ": done");
  const Completion& taken = h.completion(held);
  if (!taken.done || !taken.matched) {
    h.fail("%s: core 0's held response %s", name.c_str(),
           taken.done ? "does not match the reference model" : "never left");
  }
  uint64_t t = taken.respond;
  if (taken.done && t != release) {
    h.fail("%s: stimulus: core 0's response left in %s, its channel was ready from %s",
           name.c_str(), cycle_text(t, a).c_str(), cycle_text(release, a).c_str());
  }

  // complete in the cycle after the first one from A+3 on without the held response,
  // which is t+1, and no earlier than the operation alone
  uint64_t complete = std::max(a + alone, t + 2);
  const FenceRecord* done = h.fence_of(waited);
  uint64_t low = complete;
  uint64_t high = complete;
  if (order >= 0 && done) {
    low = std::max(done->accept + 1, complete);
    high = std::max(done->accept + 2, complete + 1);
  }
  if (!done || done->raised == ~0ull) {
    h.fail("%s: no done", name.c_str());
  } else if (done->raised < low || done->raised > high) {
    h.fail("%s: %s raised done in %s, core 0 took its response in %s, expected done from %s to %s",
           name.c_str(), describe(done->request).c_str(), cycle_text(done->raised, a).c_str(),
           cycle_text(t, a).c_str(), cycle_text(low, a).c_str(), cycle_text(high, a).c_str());
  } else {
    h.note("%s: core 0 took its response in %s, %s raised done in %s", name.c_str(),
           cycle_text(t, a).c_str(), describe(done->request).c_str(),
           cycle_text(done->raised, a).c_str());
  }
  h.run_until([&] { return h.fences_idle(); }, kStepLimit, name + ": fences idle");
  h.drain();

  refill(control_after, h.now, name + ", after the operation");
  h.drain();
  cases_++;
}

}  // namespace

GCR_TEST(fill_beside_held_drain, "core 1 walks and fills a page while core 0 holds a response that a fence of core 0 matches, after the fence's check window: core 1's fetch of that page hits the L2 in seven cycles, for a FENCE without filters, an ASID-wide and an address FENCE and an INVAL, of 4 KiB and 2 MiB pages") {
  start(h);
  fixed_memory(h, kMemoryLatency, false);
  FillBeside cases(h);
  for (int level = 0; level <= 1; level++) {
    for (int variant = 0; variant < kVariants; variant++) cases.run_case(variant, level);
  }
  cases.finish();
}
