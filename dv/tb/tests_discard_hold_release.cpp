#include <algorithm>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "apb.h"
#include "fence_support.h"
#include "harness.h"
#include "port_bits.h"
#include "test_support.h"

using namespace gcr;

namespace {

constexpr int kFencer = 0;
constexpr int kHolder = 1;
constexpr uint32_t kOtherDomain = 0;
constexpr uint32_t kPacedDomain = 1;

// a walk of three 40-cycle reads takes about 150 cycles, so the deadline covers the first
// walk, the two walks re-sent after the discards and a blocking walk of another domain
constexpr uint32_t kDeadline = 900;
constexpr int kReadLatency = 40;
constexpr uint64_t kWalkLimit = 2000;

// core 1 takes its responses again this many cycles after the FENCE beside a due release
constexpr uint64_t kTakeDelay = 60;

enum Blocker { kBlockHit, kBlockWalk, kBlockNone };

const char* blocker_name(int blocker) {
  switch (blocker) {
    case kBlockHit: return "L1 hit";
    case kBlockWalk: return "walk result";
    default: return "no response";
  }
}

FenceRequest sfence(uint32_t domain, bool domain_only) {
  FenceRequest fence;
  fence.op = kOpFence;
  fence.type = kSfenceVma;
  fence.domain = domain;
  fence.domain_only = domain_only;
  return fence;
}

// HFENCE.GVMA without filters clears kinds VS and G in one cycle and matches no kind S response
FenceRequest gvma_all(uint32_t domain) {
  FenceRequest fence;
  fence.op = kOpFence;
  fence.type = kHfenceGvma;
  fence.domain = domain;
  fence.domain_only = true;
  return fence;
}

FenceRequest order() {
  FenceRequest fence;
  fence.op = kOpOrder;
  return fence;
}

uint64_t mapped(World& world, Context& context) {
  uint64_t va = world.fresh_va(context, 0);
  world.map(context, va, 0, world.fresh_ppn(0), kGood | kRwx);
  return va;
}

uint32_t counter(Registers& r, uint32_t domain, int kind) {
  ApbResult result = r.apb.read(reg_count(domain, kind));
  if (!result.completed || result.error) {
    r.h.fail("counter %d of domain %u: read failed", kind, domain);
  }
  return result.data;
}

// the matching rule for a held response of a kind S 4 KiB translation
bool matches(const FenceRequest& operation, const Request& request) {
  if (operation.op == kOpOrder || kind_of(request) != kKindS) return false;
  PteScope scope;
  scope.kind = kKindS;
  scope.domain = request.domain;
  scope.asid = request.asid;
  scope.first = request.va & ~0xfffull;
  scope.last = scope.first + 0xfff;
  Fence fence;
  fence.type = operation.type;
  fence.address = operation.address;
  fence.address_valid = operation.address_valid;
  fence.asid = operation.asid;
  fence.asid_valid = operation.asid_valid;
  fence.vmid = operation.vmid;
  fence.vmid_valid = operation.vmid_valid;
  fence.domain = operation.domain;
  fence.domain_only = operation.domain_only;
  return fence_effect(fence, scope, request.va) != kFenceKeeps;
}

std::string cycle_text(uint64_t cycle, uint64_t base, const char* name) {
  if (cycle == ~0ull) return "never";
  char text[64];
  std::snprintf(text, sizeof(text), "%llu (%s%+lld)", (unsigned long long)cycle, name,
                (long long)cycle - (long long)base);
  return text;
}

bool wait_walk(Harness& h, uint64_t leaf, uint64_t reads, const std::string& what) {
  bool ok = h.run_until(
      [&] { return h.axi.reads_of(leaf) >= reads && h.axi.pending.empty() && !h.axi.presenting; },
      kWalkLimit, what);
  h.run(30);
  return ok;
}

// a paced load of core 1, discarded twice by FENCEs of core 0 while it waits for its
// release, with core 1's response channel held from before the release
struct Release {
  std::string name;
  int blocker = kBlockHit;
  int discards = 2;
  Context* paced_context = nullptr;
  Context* other_context = nullptr;
  uint64_t page = 0;
  uint64_t leaf = 0;
  Request blocking_request;
  int paced = -1;
  int blocking = -1;
  uint64_t release = 0;
  uint32_t overruns = 0;
  uint64_t leaf_reads = 0;  // after the last walk before the release
  int64_t shown_tag = -1;   // response valid at core 1 in the release cycle
  uint64_t ready_from = ~0ull;
  uint64_t ready_high = ~0ull;  // first cycle of the discard hold with a fence port ready
};

bool hold_for_release(Harness& h, Registers& r, World& world, Release& rel) {
  CorePort& core = h.cores[kHolder];
  Context& paced_context = *rel.paced_context;
  Context& other = *rel.other_context;
  rel.page = mapped(world, paced_context);
  rel.leaf = world.pte_address(paced_context, rel.page, 0);
  if (rel.blocker == kBlockHit) {
    uint64_t va = mapped(world, other);
    issue(h, kHolder, make_request(other, va, kLoad));
    int hit = issue(h, kHolder, make_request(other, va + 0x20, kLoad));
    expect_latency(h, hit, 1, 1, (rel.name + ": stimulus: blocking page in the L1 of core 1").c_str());
    rel.blocking_request = make_request(other, va + 0x40, kLoad);
  } else if (rel.blocker == kBlockWalk) {
    rel.blocking_request = make_request(other, mapped(world, other) + 0x40, kLoad);
  }
  h.drain();
  rel.overruns = counter(r, kPacedDomain, kCountOverrun);

  Request request = make_request(paced_context, rel.page + 0x10, kLoad);
  FenceRequest marking = sfence(kPacedDomain, true);
  if (!matches(marking, request)) {
    h.fail("%s: case error: the FENCE misses the paced request", rel.name.c_str());
  }
  if (rel.blocker != kBlockNone && matches(gvma_all(kOtherDomain), rel.blocking_request)) {
    h.fail("%s: case error: the unrelated FENCE matches the blocking response", rel.name.c_str());
  }
  rel.paced = h.submit(kHolder, request, h.now);
  auto accepted = [&] { return h.completion(rel.paced).accepted; };
  if (!h.run_until(accepted, 100, rel.name + ": paced request accepted")) return false;
  const Completion& paced = h.completion(rel.paced);
  rel.release = paced.accept + kDeadline;

  // each FENCE comes while the response waits for its release, and its re-send walks again
  for (int n = 0; n < rel.discards; n++) {
    if (!wait_walk(h, rel.leaf, n + 1, rel.name + ": walk before the release")) return false;
    uint64_t offered = h.now;
    int fence = h.submit_fence(kFencer, marking, offered);
    if (!wait_fence(h, fence, 200)) return false;
    const FenceRecord* record = h.fence_of(fence);
    if (record->accept != offered) {
      h.fail("%s: FENCE %d of the paced domain offered in %llu, accepted in %llu, expected at once",
             rel.name.c_str(), n + 1, (unsigned long long)offered, (unsigned long long)record->accept);
    }
    if (paced.done) {
      h.fail("%s: stimulus: the paced response left in %llu, before its release in %llu",
             rel.name.c_str(), (unsigned long long)paced.respond, (unsigned long long)rel.release);
      return false;
    }
    // the second discard closes every fence port until the release; core 0 has taken done
    if (n == 1) rel.ready_from = record->done + 1;
  }
  h.on_cycle = [&] {
    if (h.now >= rel.ready_from && h.now < rel.release && rel.ready_high == ~0ull) {
      for (int c = 0; c < Point::ncores; c++) {
        if (get_bits(h.top->s_fence_ready, c, 1)) rel.ready_high = h.now;
      }
    }
    if (h.now == rel.release && get_bits(h.top->s_xlat_rsp_valid, kHolder, 1)) {
      rel.shown_tag = (int64_t)get_bits(h.top->s_xlat_rsp_tag, kHolder * 8, 8);
    }
  };
  uint64_t walks = (uint64_t)rel.discards + 1;
  if (!wait_walk(h, rel.leaf, walks, rel.name + ": last walk before the release")) return false;
  rel.leaf_reads = h.axi.reads_of(rel.leaf);
  if (rel.leaf_reads != walks || h.now + 60 > rel.release) {
    h.fail("%s: stimulus: %llu reads of the leaf by %llu, expected %llu well before the release in "
           "%llu", rel.name.c_str(), (unsigned long long)rel.leaf_reads, (unsigned long long)h.now,
           (unsigned long long)walks, (unsigned long long)rel.release);
    return false;
  }

  // the blocking response is offered before the release and not taken
  if (rel.blocker == kBlockHit) h.run_until([&] { return h.now + 40 >= rel.release; }, kDeadline, "");
  if (rel.blocker == kBlockNone) h.run_until([&] { return h.now + 20 >= rel.release; }, kDeadline, "");
  core.readiness = Readiness::Hold;
  if (rel.blocker != kBlockNone) {
    rel.blocking = h.submit(kHolder, rel.blocking_request, h.now);
    h.run_until([&] { return core.rsp_pending || h.now + 2 >= rel.release; }, kDeadline, "");
    const Completion& blocking = h.completion(rel.blocking);
    if (!blocking.accepted || !core.rsp_pending || core.rsp_last[0] != blocking.tag) {
      h.fail("%s: stimulus: the blocking %s is not offered at core 1 by %llu, two cycles before "
             "the release", rel.name.c_str(), blocker_name(rel.blocker), (unsigned long long)h.now);
      return false;
    }
  }
  h.run_until([&] { return h.now + 20 >= rel.release; }, kDeadline, "");
  return true;
}

// every check of the release once core 1 has taken it
void check_release(Harness& h, Registers& r, Release& rel) {
  const Completion& paced = h.completion(rel.paced);
  int64_t expected_tag = rel.blocker == kBlockNone ? paced.tag : h.completion(rel.blocking).tag;
  if (rel.shown_tag != expected_tag) {
    h.fail("%s: stimulus: core 1 showed tag %lld in the release cycle, expected the %s (%lld)",
           rel.name.c_str(), (long long)rel.shown_tag,
           rel.blocker == kBlockNone ? "release" : "blocking response", (long long)expected_tag);
  }
  if (rel.ready_high != ~0ull) {
    h.fail("%s: a fence port was ready in %s, during the discard hold of a request released in %llu",
           rel.name.c_str(), cycle_text(rel.ready_high, rel.release, "R").c_str(),
           (unsigned long long)rel.release);
  }
  if (!paced.done) {
    h.fail("%s: the paced response never left", rel.name.c_str());
    return;
  }
  if (!paced.matched) h.fail("%s: the paced response differs from the reference model", rel.name.c_str());
  if (paced.respond <= rel.release) {
    h.fail("%s: stimulus: the paced response left in %s, with core 1 holding its channel",
           rel.name.c_str(), cycle_text(paced.respond, rel.release, "R").c_str());
  }
  if (rel.blocking >= 0 && h.completion(rel.blocking).done &&
      h.completion(rel.blocking).respond >= paced.respond) {
    h.fail("%s: the blocking response left in %llu, not before the release in %llu", rel.name.c_str(),
           (unsigned long long)h.completion(rel.blocking).respond, (unsigned long long)paced.respond);
  }
  // a release that cannot be offered in its cycle counts as an overrun; one offered in its
  // cycle and taken later is counted by ct_overrun_held_release
  r.settle();
  uint32_t overruns = counter(r, kPacedDomain, kCountOverrun);
  if (rel.blocker != kBlockNone && overruns != rel.overruns + 1) {
    h.fail("%s: OVERRUN of domain %u went from %u to %u, expected one more", rel.name.c_str(),
           kPacedDomain, rel.overruns, overruns);
  }
  h.note("%s: paced response taken in %s, overruns %u", rel.name.c_str(),
         cycle_text(paced.respond, rel.release, "R").c_str(), overruns - rel.overruns);
}

void finish(Harness& h) {
  h.on_cycle = nullptr;
  for (CorePort& port : h.cores) port.readiness = Readiness::Always;
  h.drain(20000);
  h.run_until([&] { return h.fences_idle(); }, 20000, "fences to finish");
}

}  // namespace

GCR_TEST(ct_overrun_held_release, "OVERRUN counts a paced response first offered after its release cycle: taken in its cycle, offered in its cycle and taken later, and not offered because an earlier response waits") {
  start(h);
  fixed_memory(h, kReadLatency, false);
  Registers r(h);
  World world(h);
  r.set_ct(kPacedDomain, true, kDeadline);
  Context paced_context = world.single(kPacedDomain, kModeSv39);
  Context other = world.single(kOtherDomain, kModeSv39);
  uint64_t resident = mapped(world, other);
  issue(h, kHolder, make_request(other, resident, kLoad));
  CorePort& core = h.cores[kHolder];
  struct Variant {
    const char* name;
    bool hold;
    bool blocked;
  };
  const Variant variants[] = {{"taken in its cycle", false, false},
                              {"offered in its cycle, taken 50 cycles later", true, false},
                              {"not offered behind an untaken L1 hit", true, true}};
  for (const Variant& variant : variants) {
    uint32_t before = counter(r, kPacedDomain, kCountOverrun);
    uint64_t page = mapped(world, paced_context);
    int paced = h.submit(kHolder, make_request(paced_context, page, kLoad), h.now);
    h.run_until([&] { return h.completion(paced).accepted; }, 100, "paced request accepted");
    uint64_t release = h.completion(paced).accept + kDeadline;
    h.run_until([&] { return h.now + 40 >= release; }, kDeadline, "");
    int blocking = -1;
    if (variant.hold) core.readiness = Readiness::Hold;
    if (variant.blocked) blocking = h.submit(kHolder, make_request(other, resident + 0x40, kLoad), h.now);
    int64_t shown = -1;
    h.on_cycle = [&] {
      if (h.now == release && get_bits(h.top->s_xlat_rsp_valid, kHolder, 1)) {
        shown = (int64_t)get_bits(h.top->s_xlat_rsp_tag, kHolder * 8, 8);
      }
    };
    h.run_until([&] { return h.now >= release + 50; }, kDeadline, "");
    core.readiness = Readiness::Always;
    h.run_until([&] { return h.completion(paced).done; }, 200, std::string(variant.name) + ": response");
    h.on_cycle = nullptr;
    h.drain();
    const Completion& c = h.completion(paced);
    int64_t expected_tag = blocking >= 0 ? h.completion(blocking).tag : c.tag;
    if (shown != expected_tag) {
      h.fail("%s: stimulus: tag %lld valid at core 1 in the release cycle, expected %lld", variant.name,
             (long long)shown, (long long)expected_tag);
    }
    r.settle();
    uint32_t after = counter(r, kPacedDomain, kCountOverrun);
    // late means first offered after the release cycle, not taken after it
    uint32_t expected = shown != c.tag ? 1 : 0;
    if (after - before != expected) {
      h.fail("%s: response left the core port in %s, OVERRUN of domain %u went up by %u, expected %u",
             variant.name, cycle_text(c.respond, release, "R").c_str(), kPacedDomain, after - before,
             expected);
    } else {
      h.note("%s: response left in %s, OVERRUN up by %u", variant.name,
             cycle_text(c.respond, release, "R").c_str(), after - before);
    }
  }
}

GCR_TEST(discard_hold_port_busy, "a paced request discarded twice ends its discard hold in its release cycle while its core holds the response channel, with the port busy or not: an unrelated FENCE is accepted in the release cycle and done in A+4") {
  start(h);
  fixed_memory(h, kReadLatency, false);
  Registers r(h);
  World world(h);
  r.set_ct(kPacedDomain, true, kDeadline);
  Context paced_context = world.single(kPacedDomain, kModeSv39);
  Context other = world.single(kOtherDomain, kModeSv39);
  for (int blocker : {kBlockHit, kBlockWalk, kBlockNone}) {
    Release rel;
    rel.name = std::string("blocked by ") + blocker_name(blocker);
    rel.blocker = blocker;
    rel.paced_context = &paced_context;
    rel.other_context = &other;
    if (!hold_for_release(h, r, world, rel)) {
      finish(h);
      continue;
    }

    // offered before the release, refused through R-1, accepted in R; core 1 takes
    // everything well after the release
    int unrelated = h.submit_fence(kFencer, gvma_all(kOtherDomain), rel.release - 16);
    h.run_until([&] { return h.fence_of(unrelated) || h.now >= rel.release + 200; }, kDeadline, "");
    h.run_until([&] { return h.now >= rel.release + 200; }, kDeadline, "");
    const Completion& paced = h.completion(rel.paced);
    if (paced.done) h.fail("%s: stimulus: the paced response left while held", rel.name.c_str());
    h.cores[kHolder].readiness = Readiness::Always;
    h.run_until([&] { return paced.done; }, 200, rel.name + ": paced response taken");
    h.on_cycle = nullptr;
    h.run_until([&] { return h.fence_of(unrelated) != nullptr; }, 2000,
                rel.name + ": unrelated FENCE accepted");
    const FenceRecord* record = h.fence_of(unrelated);
    if (record) {
      if (record->accept != rel.release) {
        h.fail("%s: unrelated FENCE offered from R-16 accepted in %s, expected R (paced response "
               "taken in %s)", rel.name.c_str(), cycle_text(record->accept, rel.release, "R").c_str(),
               cycle_text(paced.respond, rel.release, "R").c_str());
      }
      h.run_until([&] { return record->raised != ~0ull; }, 200, rel.name + ": unrelated done");
      if (record->raised != record->accept + 4) {
        h.fail("%s: unrelated FENCE accepted in %s raised done in %s, expected A+4", rel.name.c_str(),
               cycle_text(record->accept, rel.release, "R").c_str(),
               cycle_text(record->raised, record->accept, "A").c_str());
      } else {
        h.note("%s: unrelated FENCE accepted in %s, done in A+4", rel.name.c_str(),
               cycle_text(record->accept, rel.release, "R").c_str());
      }
    }
    check_release(h, r, rel);
    finish(h);
  }
}

GCR_TEST(fence_drain_release_due, "an operation matching a release whose cycle has passed while its core holds the channel drains it without fetching it again, and a load after done sees the new PTE") {
  start(h);
  fixed_memory(h, kReadLatency, false);
  Registers r(h);
  World world(h);
  r.set_ct(kPacedDomain, true, kDeadline);
  Context paced_context = world.single(kPacedDomain, kModeSv39);
  Context other = world.single(kOtherDomain, kModeSv39);

  // an address FENCE alone, for the terms of its completion other than the drain
  uint64_t probe_alone = 0;
  {
    uint64_t va = mapped(world, paced_context);
    issue(h, kFencer, make_request(paced_context, va, kLoad), 2 * kDeadline);
    FenceRequest fence = sfence(kPacedDomain, false);
    fence.address = va;
    fence.address_valid = true;
    fence.asid = paced_context.asid;
    fence.asid_valid = true;
    int id = fence_and_wait(h, kFencer, fence, 2000);
    probe_alone = fence_latency(h, id);
    if (probe_alone == ~0ull) {
      h.fail("address FENCE alone never raised done");
      return;
    }
    h.note("address FENCE alone raised done in A+%llu", (unsigned long long)probe_alone);
  }

  struct Variant {
    const char* name;
    int blocker;
    int kind;  // 0 FENCE without filters, 1 address FENCE, 2 INVAL and ORDER
    int discards;
  };
  const Variant variants[] = {{"FENCE behind an L1 hit", kBlockHit, 0, 2},
                              {"address FENCE behind a walk result", kBlockWalk, 1, 2},
                              {"INVAL and ORDER behind an L1 hit", kBlockHit, 2, 2},
                              {"FENCE beside an offered release", kBlockNone, 0, 2},
                              {"FENCE behind an L1 hit without a discard hold", kBlockHit, 0, 0}};
  for (const Variant& variant : variants) {
    Release rel;
    rel.name = variant.name;
    rel.blocker = variant.blocker;
    rel.discards = variant.discards;
    rel.paced_context = &paced_context;
    rel.other_context = &other;
    if (!hold_for_release(h, r, world, rel)) {
      finish(h);
      continue;
    }
    h.run_until([&] { return h.now >= rel.release + 5; }, 100, "");
    const Completion& paced = h.completion(rel.paced);
    if (paced.done) {
      h.fail("%s: stimulus: the paced response left in %llu", rel.name.c_str(),
             (unsigned long long)paced.respond);
      finish(h);
      continue;
    }
    uint32_t lookups = counter(r, kPacedDomain, kCountLookup);
    uint32_t walks = counter(r, kPacedDomain, kCountWalk);
    uint64_t total_reads = h.axi.total_reads;

    // the PTE changes before the operation, so only a response after done must be new
    scoped_write(h, world, paced_context, rel.page, 0, make_pte(world.fresh_ppn(0), kGood | kRwx), true);
    std::vector<FenceRequest> ops;
    uint64_t alone = 4;
    if (variant.kind == 1) {
      FenceRequest fence = sfence(kPacedDomain, false);
      fence.address = rel.page;
      fence.address_valid = true;
      fence.asid = paced_context.asid;
      fence.asid_valid = true;
      ops.push_back(fence);
      alone = probe_alone;
    } else if (variant.kind == 2) {
      FenceRequest inval = sfence(kPacedDomain, true);
      inval.op = kOpInval;
      ops = {inval, order()};
    } else {
      ops.push_back(sfence(kPacedDomain, true));
    }
    for (const FenceRequest& op : ops) {
      if (op.op != kOpOrder && !matches(op, paced.request)) {
        h.fail("%s: case error: %s misses the paced request", rel.name.c_str(), describe(op).c_str());
      }
    }
    uint64_t offered = h.now;
    std::vector<int> ids;
    for (const FenceRequest& op : ops) ids.push_back(h.submit_fence(kFencer, op, offered));
    bool in_time = h.run_until([&] { return h.fence_of(ids.back()) != nullptr; }, kTakeDelay,
                               rel.name + ": operations accepted while core 1 holds its channel");
    if (!in_time) {
      // still check below that the release is not fetched again once core 1 takes it
      h.cores[kHolder].readiness = Readiness::Always;
      h.run_until([&] { return paced.done; }, 200, rel.name + ": paced response taken");
      h.run_until([&] { return h.fence_of(ids.back()) != nullptr; }, 2000,
                  rel.name + ": operations accepted");
    }
    if (!h.fence_of(ids.back())) {
      finish(h);
      continue;
    }
    const FenceRecord* first = h.fence_of(ids.front());
    const FenceRecord* last = h.fence_of(ids.back());
    uint64_t a = first->accept;
    if (a != offered) {
      h.fail("%s: %s offered in %s accepted in %s, expected at once after the release",
             rel.name.c_str(), describe(ops.front()).c_str(), cycle_text(offered, rel.release, "R").c_str(),
             cycle_text(a, rel.release, "R").c_str());
    }

    // done waits for the take of the release
    if (in_time) {
      h.run_until([&] { return h.now >= a + kTakeDelay || last->raised != ~0ull; }, 2 * kTakeDelay, "");
    }
    if (in_time && last->raised != ~0ull) {
      h.fail("%s: done raised in %s while core 1 held the matching release", rel.name.c_str(),
             cycle_text(last->raised, a, "A").c_str());
    }
    h.cores[kHolder].readiness = Readiness::Always;
    h.run_until([&] { return paced.done; }, 200, rel.name + ": paced response taken");
    h.run_until([&] { return last->raised != ~0ull; }, 200, rel.name + ": done");
    h.on_cycle = nullptr;
    if (in_time && paced.done && last->raised != ~0ull) {
      // complete in the cycle after the first cycle without the release held, T+1
      uint64_t complete = std::max(a + alone, paced.respond + 2);
      uint64_t low = complete, high = complete;
      if (variant.kind == 2) {
        low = std::max(last->accept + 1, complete);
        high = std::max(last->accept + 2, complete + 1);
      }
      if (last->raised < low || last->raised > high || last->raised <= paced.respond) {
        h.fail("%s: release taken in %s, done raised in %s, expected %s to %s", rel.name.c_str(),
               cycle_text(paced.respond, a, "A").c_str(), cycle_text(last->raised, a, "A").c_str(),
               cycle_text(low, a, "A").c_str(), cycle_text(high, a, "A").c_str());
      } else {
        h.note("%s: release taken in %s, done raised in %s", rel.name.c_str(),
               cycle_text(paced.respond, a, "A").c_str(), cycle_text(last->raised, a, "A").c_str());
      }
    }

    // not fetched again: no read, lookup or walk since the release
    if (h.axi.total_reads != total_reads || h.axi.reads_of(rel.leaf) != rel.leaf_reads) {
      h.fail("%s: %llu reads (%llu of the leaf) between the release and done, expected none",
             rel.name.c_str(), (unsigned long long)(h.axi.total_reads - total_reads),
             (unsigned long long)(h.axi.reads_of(rel.leaf) - rel.leaf_reads));
    }
    uint32_t lookups_after = counter(r, kPacedDomain, kCountLookup);
    uint32_t walks_after = counter(r, kPacedDomain, kCountWalk);
    if (lookups_after != lookups || walks_after != walks) {
      h.fail("%s: LOOKUP of domain %u went from %u to %u and WALK from %u to %u after the release, "
             "expected no change", rel.name.c_str(), kPacedDomain, lookups, lookups_after, walks,
             walks_after);
    }
    check_release(h, r, rel);
    h.run_until([&] { return h.fences_idle(); }, 2000, rel.name + ": fences idle");

    // after done both cores see the new PTE
    int again = issue(h, kFencer, make_request(paced_context, rel.page + 0x30, kLoad), 2 * kDeadline);
    int again_held = issue(h, kHolder, make_request(paced_context, rel.page + 0x38, kLoad), 2 * kDeadline);
    if (!is_current(h, again) || !is_current(h, again_held)) {
      h.fail("%s: a load after done did not see the new PTE", rel.name.c_str());
    }
    finish(h);
  }
}

namespace {

// the stream's kinds, all domain_only and of domains that the holding cores never use
enum StreamKind { kClearS, kClearG, kProbe, kScanAsid, kScanVmid, kStreamKinds };

struct StreamOp {
  int core = 0;
  FenceRequest request;
  uint64_t offset = 0;
  bool clears = false;
  int batch = -1;  // ORDER: index of the first INVAL before it
};

struct OwnOp {
  FenceRequest request;
  uint64_t offset = 0;
};

struct Episode {
  int core = 0;
  uint64_t start = 0;
  uint32_t deadline = 0;
  Request request;
  std::vector<OwnOp> own;
  int64_t blocker = -1;
  uint64_t hold_from = 0;
  uint64_t hold_to = 0;
};

struct Phase {
  uint64_t start = 0;
  uint32_t deadline = 0;
  std::vector<Episode> episodes;
};

struct Plan {
  std::vector<int> holders;
  std::vector<int> streamers;
  std::vector<StreamOp> stream;
  std::vector<Phase> phases;
  uint64_t length = 0;
};

struct Outcomes {
  std::vector<uint64_t> offered;
  std::vector<uint64_t> accepted;
  std::vector<uint64_t> raised;
  int held_episodes = 0;  // two own operations before the release, taken after it
  int late_releases = 0;
  uint64_t longest_wait = 0;
  uint64_t cycles = 0;
};

uint64_t draw(std::mt19937_64& gen, uint64_t low, uint64_t high) {
  return low + gen() % (high - low + 1);
}

FenceRequest stream_request(std::mt19937_64& gen, int kind, const std::vector<uint32_t>& domains) {
  FenceRequest fence;
  fence.domain = domains[gen() % domains.size()];
  fence.domain_only = true;
  switch (kind) {
    case kClearS: break;
    case kClearG: fence.type = kHfenceGvma; break;
    case kProbe:
      fence.address = (gen() & 0x3fffffff) << 12;
      fence.address_valid = true;
      fence.asid = (uint32_t)(gen() & 0xffff);
      fence.asid_valid = gen() & 1;
      break;
    case kScanAsid:
      fence.asid = (uint32_t)(gen() & 0xffff);
      fence.asid_valid = true;
      break;
    default:
      fence.type = kHfenceVvma;
      fence.vmid = (uint32_t)(gen() & 0x3fff);
      fence.vmid_valid = true;
      break;
  }
  return fence;
}

// an operation of a holding core's own ASID: a scan, or a probe of another page, which
// marks every request of the ASID all the same
FenceRequest own_request(std::mt19937_64& gen, const Context& context, uint64_t page, bool same_page) {
  FenceRequest fence = sfence(kPacedDomain, gen() & 1);
  fence.asid = context.asid;
  fence.asid_valid = true;
  if (same_page || gen() % 2) {
    fence.address = same_page ? page : page + ((1 + gen() % 255) << 21);
    fence.address_valid = true;
  }
  return fence;
}

Plan make_plan(std::mt19937_64& gen, World& world, std::vector<Context>& contexts, int phases) {
  Plan plan;
  for (int c = 0; c < Point::ncores; c++) {
    bool holds = c == 1 || (c == 2 && Point::ncores >= 4);
    (holds ? plan.holders : plan.streamers).push_back(c);
  }
  std::vector<uint32_t> domains;
  for (uint32_t d = 0; d < (uint32_t)Point::ndomains; d++) {
    if (d != kPacedDomain) domains.push_back(d);
  }
  for (size_t n = 0; n < plan.holders.size(); n++) contexts.push_back(world.single(kPacedDomain, kModeSv39));

  uint64_t at = 40;
  for (int p = 0; p < phases; p++) {
    Phase phase;
    phase.start = at;
    phase.deadline = (uint32_t)(p & 1 ? draw(gen, 120, 300) : draw(gen, 600, 900));
    uint64_t end = at;
    for (size_t n = 0; n < plan.holders.size(); n++) {
      Episode episode;
      episode.core = plan.holders[n];
      episode.deadline = phase.deadline;
      episode.start = at + 20 + draw(gen, 0, 60);
      if (n) episode.start += draw(gen, 0, phase.deadline / 2);
      uint64_t page = mapped(world, contexts[n]);
      episode.request = make_request(contexts[n], page + 8 * draw(gen, 0, 511), kLoad);
      uint64_t release = episode.start + phase.deadline;

      // mostly two operations of its own ASID before the release
      int before = gen() % 4 ? 2 : 1;
      uint64_t span = phase.deadline - 20;
      std::vector<uint64_t> offsets;
      for (int k = 0; k < before; k++) offsets.push_back(episode.start + 10 + gen() % span);
      std::sort(offsets.begin(), offsets.end());
      for (uint64_t offset : offsets) {
        OwnOp own;
        own.request = own_request(gen, contexts[n], page, false);
        own.offset = offset;
        if (gen() % 3 == 0) {
          own.request.op = kOpInval;
          episode.own.push_back(own);
          own.request = order();
        }
        episode.own.push_back(own);
      }

      uint64_t hold = draw(gen, 300, 1500);
      if (gen() % 5 < 3) {
        episode.blocker = (int64_t)(release - draw(gen, 3, 40));
        episode.hold_from = (uint64_t)episode.blocker - 2;
      } else {
        episode.hold_from = release - draw(gen, 1, 30);
      }
      episode.hold_to = release + hold;
      if (gen() & 1) {
        OwnOp drain;
        bool same_page = gen() & 1;
        drain.request = own_request(gen, contexts[n], page, same_page);
        drain.offset = release + draw(gen, 5, hold / 2);
        episode.own.push_back(drain);
      }
      end = std::max(end, episode.hold_to);
      phase.episodes.push_back(episode);
    }
    plan.phases.push_back(phase);
    at = end + 700;
  }
  plan.length = at;

  for (int c : plan.streamers) {
    uint64_t offset = draw(gen, 0, 40);
    while (offset < plan.length) {
      int kind = (int)(gen() % (kStreamKinds + 1));
      if (kind < kStreamKinds) {
        StreamOp op;
        op.core = c;
        op.request = stream_request(gen, kind, domains);
        op.offset = offset;
        op.clears = kind == kClearS || kind == kClearG;
        plan.stream.push_back(op);
      } else {
        int first = (int)plan.stream.size();
        bool clears = true;
        int invals = 1 + (int)(gen() % 2);
        for (int k = 0; k < invals; k++) {
          StreamOp op;
          op.core = c;
          int inval_kind = (int)(gen() % kStreamKinds);
          op.request = stream_request(gen, inval_kind, domains);
          op.request.op = kOpInval;
          op.offset = offset;
          op.clears = inval_kind == kClearS || inval_kind == kClearG;
          clears = clears && op.clears;
          plan.stream.push_back(op);
        }
        StreamOp op;
        op.core = c;
        op.request = order();
        op.offset = offset;
        op.clears = clears;
        op.batch = first;
        plan.stream.push_back(op);
      }
      offset += draw(gen, 0, 80);
    }
  }
  return plan;
}

// operations of lower cores accepted in the same cycle are broadcast ahead
uint64_t broadcast_ahead(const Harness& h, const FenceRecord& record) {
  uint64_t ahead = 0;
  for (const FenceRecord& other : h.fence_log) {
    if (other.accept == record.accept && other.core < record.core && other.request.op != kOpOrder) {
      ahead++;
    }
  }
  return ahead;
}

Outcomes run_plan(Harness& h, Registers& r, const Plan& plan, uint64_t seed, bool hold) {
  Outcomes out;
  // the entropy word left on offer by the last run would shift every key
  h.random.seed(seed);
  h.entropy.valid = false;
  h.entropy.script.clear();
  for (CorePort& port : h.cores) {
    port.next_tag = 0;
    port.readiness = Readiness::Always;
  }
  start(h);
  uint64_t t0 = h.now;

  std::vector<int> ids;
  for (const StreamOp& op : plan.stream) ids.push_back(h.submit_fence(op.core, op.request, t0 + op.offset));
  int base = ids.empty() ? 0 : ids.front();
  std::vector<uint64_t> first(ids.size(), ~0ull);
  struct Window {
    int core;
    uint64_t from;
    uint64_t to;
  };
  std::vector<Window> windows;
  for (const Phase& phase : plan.phases) {
    for (const Episode& episode : phase.episodes) {
      windows.push_back(Window{episode.core, t0 + episode.hold_from, t0 + episode.hold_to});
    }
  }
  h.on_cycle = [&] {
    for (int c : plan.streamers) {
      const FencePort& port = h.fence_ports[c];
      int k = port.current_id - base;
      if (port.presenting && k >= 0 && k < (int)first.size() && first[k] == ~0ull) first[k] = h.now;
    }
    if (!hold) return;
    for (int c : plan.holders) {
      bool held = false;
      for (const Window& window : windows) {
        held = held || (window.core == c && h.now + 1 >= window.from && h.now + 1 < window.to);
      }
      h.cores[c].readiness = held ? Readiness::Hold : Readiness::Always;
    }
  };

  struct Placed {
    const Episode* episode;
    int paced;
    std::vector<int> own;
  };
  std::vector<Placed> placed;
  for (size_t p = 0; p < plan.phases.size(); p++) {
    const Phase& phase = plan.phases[p];
    h.run_until([&] { return h.now >= t0 + phase.start; }, plan.length, "phase start");
    for (int c : plan.holders) {
      const FencePort& port = h.fence_ports[c];
      if (!h.cores[c].outstanding.empty() || port.presenting || port.outstanding >= 0 ||
          !port.queue.empty() || !port.invals.empty()) {
        h.fail("stimulus: core %d still busy at the start of phase %zu", c, p);
      }
    }
    r.set_ct(kPacedDomain, true, phase.deadline);
    for (const Episode& episode : phase.episodes) {
      Placed one{&episode, h.submit(episode.core, episode.request, t0 + episode.start), {}};
      if (episode.blocker >= 0) {
        Request blocking = episode.request;
        blocking.priv = kPrivM;
        h.submit(episode.core, blocking, t0 + (uint64_t)episode.blocker);
      }
      for (const OwnOp& own : episode.own) {
        one.own.push_back(h.submit_fence(episode.core, own.request, t0 + own.offset));
      }
      placed.push_back(one);
    }
  }
  h.run_until([&] { return h.now >= t0 + plan.length; }, 2 * plan.length, "end of the plan");
  h.run_until([&] { return h.fences_idle() && h.idle(); }, 20000, "stream to finish");
  h.on_cycle = nullptr;
  for (CorePort& port : h.cores) port.readiness = Readiness::Always;
  out.cycles = h.now - t0;

  for (size_t k = 0; k < ids.size(); k++) {
    const FenceRecord* record = h.fence_of(ids[k]);
    uint64_t accept = record ? record->accept - t0 : ~0ull;
    out.accepted.push_back(accept);
    out.offered.push_back(record ? (first[k] == ~0ull ? record->accept : first[k]) - t0 : ~0ull);
    out.raised.push_back(record && record->raised != ~0ull && plan.stream[k].request.op != kOpInval
                             ? record->raised - t0 : ~0ull);
    if (record) out.longest_wait = std::max(out.longest_wait, out.accepted[k] - out.offered[k]);
  }

  // episodes that reached the case: marked twice before the release, and not taken in it
  for (const Placed& one : placed) {
    const Completion& paced = h.completion(one.paced);
    if (!paced.done) continue;
    uint64_t release = paced.accept + one.episode->deadline;
    int before = 0;
    for (int id : one.own) {
      const FenceRecord* record = h.fence_of(id);
      before += record && record->request.op != kOpOrder && record->accept > paced.accept &&
                record->accept + 1 < release;
    }
    out.held_episodes += before >= 2 && paced.respond > release;
    out.late_releases += paced.respond > release;
  }

  // a FENCE or a batch of INVALs that only clears completes in A+4 of its broadcast
  for (size_t k = 0; k < ids.size(); k++) {
    const StreamOp& op = plan.stream[k];
    const FenceRecord* record = h.fence_of(ids[k]);
    if (!record || !op.clears || op.request.op == kOpInval) continue;
    uint64_t low, high;
    if (op.request.op == kOpOrder) {
      uint64_t complete = 0;
      for (size_t i = (size_t)op.batch; i < k; i++) {
        const FenceRecord* inval = h.fence_of(ids[i]);
        if (inval) complete = std::max(complete, inval->accept + broadcast_ahead(h, *inval) + 4);
      }
      low = std::max(record->accept + 1, complete);
      high = std::max(record->accept + 2, complete + 1);
    } else {
      low = high = record->accept + broadcast_ahead(h, *record) + 4;
    }
    if (record->raised < low || record->raised > high) {
      h.fail("%s run: core %d %s accepted in %llu raised done in %s, expected A%+lld to A%+lld",
             hold ? "held" : "reference", op.core, describe(op.request).c_str(),
             (unsigned long long)(record->accept - t0),
             cycle_text(record->raised, record->accept, "A").c_str(),
             (long long)(low - record->accept), (long long)(high - record->accept));
    }
  }
  return out;
}

}  // namespace

// Release cycles, walks, marks and holds do not depend on response channels, but the
// specification bounds a walk hold and a late release only by terms of thousands of cycles
// (Tr, Tb and TR), more than the stretches that the channels are held here. So the same plan
// is run twice from reset with the same keys, first with every core always taking its
// responses, and each unrelated operation may wait for acceptance, and take from acceptance
// to done, at most kSlack cycles more with the channels held than without. One cycle is the
// freedom of a done raised in the cycle of completion or the cycle after, and one is the end
// of a discard hold, which the words "until that request has been answered" leave at the
// release cycle or the cycle after it. Operations that only clear are also checked against
// their exact completion cycle in both runs.
GCR_TEST(discard_hold_random, "random: paced requests of one or two cores discarded by their own operations while those cores hold their response channels for long stretches; every other core's unrelated FENCEs and INVALs are accepted and done as with the channels always ready") {
  constexpr uint64_t kSlack = 2;
  std::mt19937_64 gen(h.random());
  uint64_t run_seed = h.random();
  int phases = (int)plusarg_number("phases", 8);
  start(h);
  fixed_memory(h, 30, false);
  h.axi.keep_log = false;
  Registers r(h);
  World world(h);
  std::vector<Context> contexts;
  contexts.reserve(2);
  Plan plan = make_plan(gen, world, contexts, phases);

  Outcomes reference = run_plan(h, r, plan, run_seed, false);
  Outcomes held = run_plan(h, r, plan, run_seed, true);

  int over = 0;
  int noted = 0;
  int waited = 0;
  int64_t worst_wait = 0, worst_done = 0;
  for (size_t k = 0; k < plan.stream.size(); k++) {
    const StreamOp& op = plan.stream[k];
    if (reference.accepted[k] == ~0ull || held.accepted[k] == ~0ull) {
      h.fail("core %d operation %zu (%s) never accepted in the %s run", op.core, k,
             describe(op.request).c_str(), held.accepted[k] == ~0ull ? "held" : "reference");
      continue;
    }
    int64_t wait = (int64_t)(held.accepted[k] - held.offered[k]);
    int64_t wait_ref = (int64_t)(reference.accepted[k] - reference.offered[k]);
    waited += wait_ref > 0;
    worst_wait = std::max(worst_wait, wait - wait_ref);
    bool late = wait > wait_ref + (int64_t)kSlack;
    int64_t done = 0, done_ref = 0;
    if (op.request.op != kOpInval) {
      if (held.raised[k] == ~0ull || reference.raised[k] == ~0ull) {
        h.fail("core %d operation %zu (%s) never raised done", op.core, k, describe(op.request).c_str());
        continue;
      }
      done = (int64_t)(held.raised[k] - held.accepted[k]);
      done_ref = (int64_t)(reference.raised[k] - reference.accepted[k]);
      worst_done = std::max(worst_done, done - done_ref);
      late = late || done > done_ref + (int64_t)kSlack;
    }
    if (!late && (wait > wait_ref || done > done_ref) && noted++ < 10) {
      h.note("core %d operation %zu (%s) offered in %llu: waited %lld and done in A+%lld with the "
             "channels held, %lld and A+%lld without", op.core, k, describe(op.request).c_str(),
             (unsigned long long)held.offered[k], (long long)wait, (long long)done, (long long)wait_ref,
             (long long)done_ref);
    }
    if (late && over++ < 20) {
      h.fail("core %d operation %zu (%s): offered in %llu, waited %lld cycles for acceptance and "
             "raised done in A+%lld with the channels held, %lld and A+%lld without",
             op.core, k, describe(op.request).c_str(), (unsigned long long)held.offered[k],
             (long long)wait, (long long)done, (long long)wait_ref, (long long)done_ref);
    }
  }
  if (held.held_episodes == 0) {
    h.fail("stimulus: no paced request marked twice before its release was held past it");
  }
  std::printf("MEASURE discard_hold_random operations %zu (%d refused at first in the reference "
              "run), episodes %zu x %zu, held past release %d (%d marked twice before it), longest wait %llu "
              "held, %llu reference, most added %lld wait, %lld done (slack %llu), cycles %llu and "
              "%llu\n",
              plan.stream.size(), waited, plan.phases.size(), plan.holders.size(), held.late_releases,
              held.held_episodes, (unsigned long long)held.longest_wait,
              (unsigned long long)reference.longest_wait, (long long)worst_wait, (long long)worst_done,
              (unsigned long long)kSlack, (unsigned long long)held.cycles,
              (unsigned long long)reference.cycles);
  if (over) h.fail("%d unrelated operations waited longer with the channels held", over);
}
