#include <cstdio>
#include <string>
#include <vector>

#include "apb.h"
#include "fence_support.h"
#include "harness.h"
#include "port_bits.h"
#include "test_support.h"

using namespace gcr;

namespace {

constexpr uint32_t kDeadline = 700;
constexpr int kMemoryLatency = 10;
constexpr uint64_t kFirstFence = 150;
constexpr uint64_t kSecondFence = 300;
constexpr uint64_t kHoldCycles = 600;
constexpr uint64_t kLastFence = kDeadline + 5;
constexpr unsigned kTagWidth = 8;

// a walk result must reach the L1 this long before the operation that discards it
constexpr uint64_t kWalkMargin = 20;

struct Cycle {
  uint32_t fence_ready = 0;
  bool rsp_valid = false;
  uint32_t rsp_tag = 0;
};

FenceRequest domain_fence(uint32_t domain) {
  FenceRequest fence;
  fence.op = kOpFence;
  fence.type = kSfenceVma;
  fence.domain = domain;
  fence.domain_only = true;
  return fence;
}

std::string at(uint64_t cycle, uint64_t t0) {
  if (cycle == ~0ull) return "never";
  char text[48];
  std::snprintf(text, sizeof(text), "%llu (t0%+lld)", (unsigned long long)cycle,
                (long long)cycle - (long long)t0);
  return text;
}

}  // namespace

GCR_TEST(discard_hold_rsp_held, "a discard hold ends in the release cycle of its paced request: a FENCE of core 0 is accepted at once while core 1 holds that release on its response channel") {
  start(h);
  for (int d = 0; d < Point::ndomains; d++) {
    if (!h.key_valid(d)) h.fail("stimulus: key of domain %d not drawn", d);
  }
  fixed_memory(h, kMemoryLatency, false);
  Registers r(h);
  World world(h);
  const uint32_t paced = 1;
  const int fencer = 0;
  const int holder = 1;
  Context context = world.single(paced, kModeSv39);
  context.asid = 7;
  uint64_t va = world.fresh_va(context, 0) + 8 * (h.random() % 512);
  world.map(context, va, 0, world.fresh_ppn(0), kGood | kRwx);
  uint64_t leaf = world.pte_address(context, va, 0);
  r.set_ct(paced, true, kDeadline);
  uint32_t lookups = r.apb.read(reg_count(paced, kCountLookup)).data;
  uint32_t ptes = r.apb.read(reg_count(paced, kCountPteRead)).data;
  size_t log_start = h.axi.log.size();

  // trace from the acceptance cycle t0, and core 1's response channel held from the release
  int id = h.submit(holder, make_request(context, va, kLoad, kPrivS), h.now);
  uint64_t t0 = ~0ull;
  std::vector<Cycle> trace;
  h.on_cycle = [&] {
    const Completion& c = h.completion(id);
    if (t0 == ~0ull && c.accepted) t0 = c.accept;
    if (t0 == ~0ull) return;
    Cycle cycle;
    for (int core = 0; core < Point::ncores; core++) {
      if (get_bits(h.top->s_fence_ready, core, 1)) cycle.fence_ready |= 1u << core;
    }
    cycle.rsp_valid = get_bits(h.top->s_xlat_rsp_valid, holder, 1);
    cycle.rsp_tag = (uint32_t)get_bits(h.top->s_xlat_rsp_tag, holder * kTagWidth, kTagWidth);
    trace.push_back(cycle);
    if (h.now == t0 + kDeadline - 1) h.cores[holder].readiness = Readiness::Hold;
    if (h.now == t0 + kDeadline + kHoldCycles - 1) h.cores[holder].readiness = Readiness::Always;
  };
  h.run_until([&] { return h.completion(id).accepted; }, 100, "paced request accepted");
  if (t0 == ~0ull) {
    h.on_cycle = nullptr;
    return;
  }
  int first = h.submit_fence(fencer, domain_fence(paced), t0 + kFirstFence);
  int second = h.submit_fence(fencer, domain_fence(paced), t0 + kSecondFence);
  int last = h.submit_fence(fencer, domain_fence(0), t0 + kLastFence);
  h.run_until(
      [&] {
        const FenceRecord* record = h.fence_of(last);
        return h.completion(id).done && record && record->done != ~0ull;
      },
      kDeadline + kHoldCycles + 1000, "response taken and last FENCE done");
  h.on_cycle = nullptr;
  r.settle();
  uint32_t lookups_seen = r.apb.read(reg_count(paced, kCountLookup)).data - lookups;
  uint32_t ptes_seen = r.apb.read(reg_count(paced, kCountPteRead)).data - ptes;
  auto cycle_of = [&](uint64_t cycle) -> const Cycle* {
    return cycle >= t0 && cycle - t0 < trace.size() ? &trace[cycle - t0] : nullptr;
  };
  uint32_t all_ports = (1u << Point::ncores) - 1;

  // the first two FENCEs, each accepted when offered and done in A+4
  uint64_t offered[2] = {t0 + kFirstFence, t0 + kSecondFence};
  int fences[2] = {first, second};
  uint64_t accepted[2] = {~0ull, ~0ull};
  for (int n = 0; n < 2; n++) {
    const FenceRecord* record = h.fence_of(fences[n]);
    if (!record) {
      h.fail("FENCE %d of domain %u offered in %s never accepted", n + 1, paced,
             at(offered[n], t0).c_str());
      continue;
    }
    accepted[n] = record->accept;
    if (record->accept != offered[n]) {
      h.fail("FENCE %d of domain %u offered in %s accepted in %s", n + 1, paced,
             at(offered[n], t0).c_str(), at(record->accept, t0).c_str());
    }
    if (record->raised != record->accept + 4) {
      h.fail("FENCE %d of domain %u accepted in %s raised done in %s, expected A+4 for an "
             "operation that only clears", n + 1, paced, at(record->accept, t0).c_str(),
             at(record->raised, t0).c_str());
    }
  }
  if (accepted[0] == ~0ull || accepted[1] == ~0ull) return;

  // the walk, then a walk after each FENCE, each of the full three reads and each back
  // in time to be held for the release again
  uint64_t window[4] = {t0, accepted[0] + 1, accepted[1] + 1, t0 + kDeadline};
  std::vector<std::vector<AxiRead>> walks(3);
  std::vector<AxiRead> after;
  for (size_t n = log_start; n < h.axi.log.size(); n++) {
    const AxiRead& read = h.axi.log[n];
    int w = -1;
    for (int k = 0; k < 3; k++) {
      if (read.accept >= window[k] && read.accept < window[k + 1]) w = k;
    }
    if (w < 0) {
      after.push_back(read);
    } else {
      walks[w].push_back(read);
    }
  }
  const char* walk_name[3] = {"the first walk", "the walk after FENCE 1", "the walk after FENCE 2"};
  for (int k = 0; k < 3; k++) {
    uint64_t leaf_reads = 0;
    uint64_t leaf_beat = ~0ull;
    for (const AxiRead& read : walks[k]) {
      if (read.address != leaf) continue;
      leaf_reads++;
      for (const AxiRead& beat : h.axi.return_log) {
        if (beat.id == read.id && beat.accept == read.accept) leaf_beat = beat.returned;
      }
    }
    h.note("%s: %zu PTE reads, leaf data beat in %s", walk_name[k], walks[k].size(),
           at(leaf_beat, t0).c_str());
    if (walks[k].size() != 3 || leaf_reads != 1) {
      h.fail("stimulus: %s made %zu PTE reads and read the leaf %llu times between %s and %s, "
             "expected 3 reads with one of the leaf, so the release was not fetched again as "
             "planned", walk_name[k], walks[k].size(), (unsigned long long)leaf_reads,
             at(window[k], t0).c_str(), at(window[k + 1], t0).c_str());
    } else if (leaf_beat + kWalkMargin > (k < 2 ? offered[k] : t0 + kDeadline)) {
      h.fail("stimulus: %s read its leaf until %s, too late to be held for the release before "
             "%s", walk_name[k], at(leaf_beat, t0).c_str(),
             at(k < 2 ? offered[k] : t0 + kDeadline, t0).c_str());
    }
  }
  if (!after.empty()) {
    h.fail("%zu PTE reads from the release cycle on, the first of %s in %s; nothing after it "
           "matches the request", after.size(), hex(after.front().address).c_str(),
           at(after.front().accept, t0).c_str());
  }
  h.note("LOOKUP of domain %u counted %u lookups, PTE %u reads", paced, lookups_seen, ptes_seen);
  if (lookups_seen != 3) {
    h.fail("stimulus: LOOKUP of domain %u counted %u lookups, expected 3 (the lookup and one "
           "re-send for each discard)", paced, lookups_seen);
  }
  if (ptes_seen != 9) {
    h.fail("PTE of domain %u counted %u reads, expected 9 (three walks of three reads)", paced,
           ptes_seen);
  }

  // the ports open after one discard, and closed by the discard hold after the second,
  // from the cycle after the second FENCE's done up to the release cycle
  uint64_t open_from = accepted[0] + 5;
  uint64_t closed_from = accepted[1] + 5;
  uint64_t release = t0 + kDeadline;
  for (uint64_t cycle = open_from; cycle < accepted[1]; cycle++) {
    const Cycle* seen = cycle_of(cycle);
    if (seen && seen->fence_ready != all_ports) {
      h.fail("fence ports %x ready in %s, after a single discard, expected all open",
             seen->fence_ready, at(cycle, t0).c_str());
      break;
    }
  }
  uint64_t first_closed = ~0ull;
  for (uint64_t cycle = accepted[1] + 1; cycle < release && first_closed == ~0ull; cycle++) {
    const Cycle* seen = cycle_of(cycle);
    if (seen && (seen->fence_ready & ~(1u << fencer)) == 0) first_closed = cycle;
  }
  uint64_t open_cycles = 0;
  uint64_t first_open = ~0ull;
  for (uint64_t cycle = closed_from; cycle < release; cycle++) {
    const Cycle* seen = cycle_of(cycle);
    if (seen && seen->fence_ready != 0) {
      open_cycles++;
      if (first_open == ~0ull) first_open = cycle;
    }
  }
  std::printf("MEASURE discard_hold_closed %s (FENCE 2 accepted in %s)\n",
              at(first_closed, t0).c_str(), at(accepted[1], t0).c_str());
  if (open_cycles) {
    h.fail("a fence port was ready in %llu cycles between %s and the release in %s, the first in "
           "%s, while the MSHR had discarded two responses of its request",
           (unsigned long long)open_cycles, at(closed_from, t0).c_str(), at(release, t0).c_str(),
           at(first_open, t0).c_str());
  }

  // the release offered in its cycle with its tag, held, and taken when core 1 is ready
  const Completion& c = h.completion(id);
  uint64_t first_valid = ~0ull;
  for (size_t n = 0; n < trace.size() && first_valid == ~0ull; n++) {
    if (trace[n].rsp_valid) first_valid = t0 + n;
  }
  if (first_valid != release) {
    h.fail("core %d's response first valid in %s, expected the release cycle %s", holder,
           at(first_valid, t0).c_str(), at(release, t0).c_str());
  }
  const Cycle* offer = cycle_of(release);
  if (offer && offer->rsp_valid && offer->rsp_tag != c.tag) {
    h.fail("release offered with tag %02x, the request's tag is %02x", offer->rsp_tag, c.tag);
  }
  uint64_t taken = release + kHoldCycles;
  if (!c.done) {
    h.fail("core %d's response never taken", holder);
  } else {
    if (c.respond != taken) {
      h.fail("core %d's response taken in %s, expected %s, the first cycle its channel is ready",
             holder, at(c.respond, t0).c_str(), at(taken, t0).c_str());
    }
    if (!c.matched || !same_response(current_outcome(h, c.request), c.seen)) {
      h.fail("core %d's response %s is not the reference model's translation %s", holder,
             c.seen.describe().c_str(), current_outcome(h, c.request).describe().c_str());
    }
  }
  for (uint64_t cycle = release; cycle < taken; cycle++) {
    const Cycle* seen = cycle_of(cycle);
    if (seen && !seen->rsp_valid) {
      h.fail("core %d's release not valid in %s while its channel was held", holder,
             at(cycle, t0).c_str());
      break;
    }
  }

  // the FENCE of domain 0 while core 1 holds the release: accepted at once, done in A+4
  uint64_t last_offered = t0 + kLastFence;
  const FenceRecord* record = h.fence_of(last);
  uint64_t reopened = ~0ull;
  for (uint64_t cycle = release; cycle < taken && reopened == ~0ull; cycle++) {
    const Cycle* seen = cycle_of(cycle);
    if (seen && (seen->fence_ready & ~(1u << fencer)) == (all_ports & ~(1u << fencer))) {
      reopened = cycle;
    }
  }
  std::printf("MEASURE discard_hold_reopened %s (release in %s, response taken in %s)\n",
              at(reopened, t0).c_str(), at(release, t0).c_str(),
              at(c.done ? c.respond : ~0ull, t0).c_str());
  if (!record) {
    h.fail("FENCE of domain 0 offered in %s never accepted", at(last_offered, t0).c_str());
    return;
  }
  std::printf("MEASURE discard_hold_last_fence accepted %s done %s\n",
              at(record->accept, t0).c_str(), at(record->raised, t0).c_str());
  if (record->accept != last_offered) {
    h.fail("FENCE of domain 0 offered in %s accepted in %s, while core %d held its response "
           "channel from %s to %s", at(last_offered, t0).c_str(), at(record->accept, t0).c_str(),
           holder, at(release, t0).c_str(), at(taken, t0).c_str());
  }
  if (record->raised != record->accept + 4) {
    h.fail("FENCE of domain 0 accepted in %s raised done in %s, expected A+4 for an operation "
           "that only clears", at(record->accept, t0).c_str(), at(record->raised, t0).c_str());
  }

  // every port stays open while core 1 holds its channel, core 0's once its done is taken
  uint64_t closed_cycles = 0;
  uint64_t first_refused = ~0ull;
  for (uint64_t cycle = last_offered; cycle < taken; cycle++) {
    const Cycle* seen = cycle_of(cycle);
    if (!seen) continue;
    uint32_t expected = all_ports;
    if (cycle >= record->accept && (record->done == ~0ull || cycle <= record->done)) {
      expected &= ~(1u << fencer);
    }
    if ((seen->fence_ready & expected) != expected) {
      closed_cycles++;
      if (first_refused == ~0ull) first_refused = cycle;
    }
  }
  if (closed_cycles) {
    h.fail("fence ports closed in %llu cycles between %s and %s, the first in %s, while only "
           "core %d held its response channel", (unsigned long long)closed_cycles,
           at(last_offered, t0).c_str(), at(taken, t0).c_str(), at(first_refused, t0).c_str(),
           holder);
  }
}
