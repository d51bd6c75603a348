#include <algorithm>
#include <cstdio>
#include <string>

#include "apb.h"
#include "fence_support.h"
#include "harness.h"
#include "test_support.h"

using namespace gcr;

namespace {

constexpr int kMemoryLatency = 20;

// which of the allowed outcomes a request of the fence's context had
enum class Seen { Before, Accepted, Restarted, Discarded, FreshDiscarded };

const char* seen_name(Seen seen) {
  switch (seen) {
    case Seen::Before: return "left before A+2";
    case Seen::Accepted: return "accepted";
    case Seen::Restarted: return "walk restarted";
    case Seen::Discarded: return "discarded and re-sent";
    default: return "fresh fill discarded and re-sent";
  }
}

struct Probe {
  Harness& h;
  Registers& r;
  World& world;
  Context& context;
  PagePicker& picker;

  uint32_t lookups() {
    r.settle();
    ApbResult result = r.apb.read(reg_count(context.domain, kCountLookup));
    if (result.error) h.fail("LOOKUP counter read returned PSLVERR");
    return result.data;
  }

  FenceRequest fence(int variant, uint64_t va) {
    FenceFilter filter;
    switch (variant % 3) {
      case 0: filter.address = true; filter.asid = true; break;
      case 1: filter.asid = true; break;
      default: break;
    }
    return fence_for(context, va, filter);
  }

  void rewrite(uint64_t va) {
    scoped_write(h, world, context, va, 0, make_pte(world.fresh_ppn(0), kGood | kRwx), true);
  }

  // poll the LOOKUP counter until the response and done have been taken; `second`
  // is the last cycle by which the second lookup had happened (a read set up in s
  // holds every event up to s-3)
  bool wait(int id, int fence, uint32_t before, uint64_t& second) {
    second = ~0ull;
    uint64_t limit = h.now + 20000;
    while (h.now < limit) {
      const FenceRecord* record = h.fence_of(fence);
      if (h.completion(id).done && record && record->done != ~0ull) {
        if (second == ~0ull) {
          r.settle();
          ApbResult result = r.apb.read(reg_count(context.domain, kCountLookup));
          if (result.data - before >= 2) second = result.setup - 3;
        }
        return true;
      }
      ApbResult result = r.apb.read(reg_count(context.domain, kCountLookup));
      if (second == ~0ull && result.data - before >= 2) second = result.setup - 3;
    }
    h.fail("timeout waiting for the response and fence done");
    return false;
  }
};

uint64_t first_read(const Harness& h, uint64_t address, uint64_t after) {
  for (const AxiRead& read : h.axi.log) {
    if (read.address == address && read.accept > after) return read.accept;
  }
  return ~0ull;
}

// outcome of one request against a fence accepted in A, from the port, the walk
// reads of its leaf and the lookups counted for its domain
// a re-send after the first leaf read of the request means the response discarded was
// the walk's; a re-send before it means an L2 hit was discarded
Seen classify(Harness& h, int id, uint64_t a, uint32_t lookups, uint64_t leaf_reads,
              uint64_t second, uint64_t leaf_first, bool walk_began_after,
              const std::string& what) {
  const Completion& c = h.completion(id);
  if (c.respond <= a + 1) return Seen::Before;
  if (!is_current(h, id)) {
    h.fail("%s: response in %llu (fence in %llu) is not the translation after the fence: %s",
           what.c_str(), (unsigned long long)c.respond, (unsigned long long)a,
           c.seen.describe().c_str());
  }
  if (lookups == 2) {
    if (walk_began_after && second != ~0ull && leaf_first != ~0ull && second > leaf_first) {
      return Seen::FreshDiscarded;
    }
    return Seen::Discarded;
  }
  if (lookups != 1) {
    h.fail("%s: %u L2 lookups counted for one request, expected 1 or 2", what.c_str(), lookups);
  }
  return leaf_reads >= 2 ? Seen::Restarted : Seen::Accepted;
}

}  // namespace

GCR_TEST(fence_fresh_fill, "a stale MSHR accepts the fill of a walk that began after the fence and discards a pre-fence walk response and a pre-fence L2 hit") {
  start(h);
  Registers r(h);
  World world(h);
  PagePicker picker(h, world);
  fixed_memory(h, kMemoryLatency, true);
  Context context = world.single(Point::ndomains - 1, kModeSv39);
  Probe probe{h, r, world, context, picker};
  int fencing = 1 % Point::ncores;

  // a request accepted in A-1 or A misses in the L2, so its walk begins after the
  // fence and its fill enters the bank after A+1: one lookup, one walk, no re-send.
  // In the later variants a request of another core accepted in A+1, whose MSHR is
  // not marked, is answered alike by a walk of its own: the first request's MSHR is
  // marked, so its walk is detached and no lookup joins it
  int fresh = 0;
  for (int variant = 0; variant < 6; variant++) {
    for (int offset = -1; offset <= 0; offset++) {
      uint64_t va = picker.mapped(context);
      uint64_t leaf = world.pte_address(context, va, 0);
      uint32_t before = probe.lookups();
      uint64_t when = h.now + 4;
      probe.rewrite(va);
      uint64_t begin = h.now;
      int fence = h.submit_fence(fencing, probe.fence(variant, va), when);
      int id = h.submit(0, make_request(context, va + 8 * (variant + 1), variant & 1 ? kFetch : kLoad),
                        when + offset);
      bool joined = variant >= 3;
      int joiner = joined ? h.submit(1, make_request(context, va + 0x100, kLoad), when + 1) : -1;
      uint64_t second = ~0ull;
      if (!probe.wait(id, fence, before + joined, second)) return;
      if (joined && !h.run_until([&] { return h.completion(joiner).done; }, 20000, "joined request")) {
        return;
      }
      uint32_t lookups = probe.lookups() - before - joined;
      const FenceRecord* record = h.fence_of(fence);
      const Completion& c = h.completion(id);
      char what[160];
      std::snprintf(what, sizeof(what), "fresh fill, %s, request in A%+d",
                    describe(record->request).c_str(), offset);
      if (record->accept != when || c.accept != when + offset) {
        h.fail("%s: stimulus: fence accepted in %llu and request in %llu, planned %llu and %llu",
               what, (unsigned long long)record->accept, (unsigned long long)c.accept,
               (unsigned long long)when, (unsigned long long)(when + offset));
        continue;
      }
      uint64_t leaf_reads = reads_after(h, leaf, begin);
      h.note("%s: response in A%+lld, %u lookups, %llu leaf reads, done in A%+lld", what,
             (long long)(c.respond - record->accept), lookups, (unsigned long long)leaf_reads,
             (long long)(record->raised - record->accept));
      if (!is_current(h, id)) {
        h.fail("%s: answered %s, expected the translation after the fence %s", what,
               c.seen.describe().c_str(), current_outcome(h, c.request).describe().c_str());
      }
      if (joined) {
        const Completion& other = h.completion(joiner);
        if (other.accept != when + 1) {
          h.fail("%s: stimulus: the joining request was accepted in %llu, planned %llu", what,
                 (unsigned long long)other.accept, (unsigned long long)(when + 1));
        }
        if (!is_current(h, joiner)) {
          h.fail("%s: the request accepted in A+1 was answered %s, expected %s", what,
                 other.seen.describe().c_str(), current_outcome(h, other.request).describe().c_str());
        }
      }
      uint64_t leaf_first = first_read(h, leaf, begin);
      if (leaf_first != ~0ull && leaf_first <= record->accept) {
        h.fail("%s: stimulus: the walk read its leaf in %llu, before the fence", what,
               (unsigned long long)leaf_first);
      }
      if (lookups != 1) {
        h.fail("%s: %u L2 lookups for the request%s, expected 1; the extra one by cycle %lld, "
               "the walk's leaf read in %lld, so the response of the walk that began after the "
               "fence was discarded", what, lookups,
               joined ? " (beyond the one of the request accepted in A+1)" : "", (long long)second,
               (long long)leaf_first);
      }
      uint64_t walks = joined ? 2 : 1;
      if (leaf_reads != walks) {
        h.fail("%s: %llu walks read the leaf, expected %llu", what, (unsigned long long)leaf_reads,
               (unsigned long long)walks);
      }
      fresh++;
    }
  }

  // a walk whose last read returned before the fence: from the fence offset where
  // its fill has entered the bank until its response reaches the L1, the stale
  // MSHR discards the response and re-sends
  int baseline = -1;
  {
    uint64_t va = picker.mapped(context);
    uint64_t leaf = world.pte_address(context, va, 0);
    int id = h.submit(0, make_request(context, va, kLoad), h.now);
    uint64_t returned = wait_read_issued(h, leaf, h.now);
    h.run_until([&] { return h.completion(id).done; }, 20000, "baseline walk");
    if (returned == ~0ull || !h.completion(id).done) return;
    baseline = (int)(h.completion(id).respond - returned);
    h.note("walk response %d cycles after its leaf read returns", baseline);
  }
  int walk_tally[5] = {0, 0, 0, 0, 0};
  for (int k = 1; k <= baseline + 1; k++) {
    for (int variant = 0; variant < 2; variant++) {
      uint64_t va = picker.mapped(context);
      uint64_t leaf = world.pte_address(context, va, 0);
      uint32_t before = probe.lookups();
      uint64_t begin = h.now;
      int id = h.submit(0, make_request(context, va + 0x10, kLoad), h.now);
      uint64_t returned = wait_read_issued(h, leaf, h.now);
      if (returned == ~0ull) return;
      uint64_t when = returned + k;
      h.run_until([&] { return h.now > returned; }, 1000, "leaf read returned");
      probe.rewrite(va);
      int fence = h.submit_fence(fencing, probe.fence(variant, va), when);
      uint64_t second = ~0ull;
      if (!probe.wait(id, fence, before, second)) return;
      uint32_t lookups = probe.lookups() - before;
      const FenceRecord* record = h.fence_of(fence);
      const Completion& c = h.completion(id);
      char what[160];
      std::snprintf(what, sizeof(what), "pre-fence walk, %s, fence %d after the leaf return",
                    describe(record->request).c_str(), k);
      if (record->accept != when) {
        h.fail("%s: stimulus: fence accepted in %llu, planned %llu", what,
               (unsigned long long)record->accept, (unsigned long long)when);
        continue;
      }
      Seen seen = classify(h, id, record->accept, lookups, reads_after(h, leaf, begin), second,
                           first_read(h, leaf, begin), false, what);
      h.note("%s: response in A%+lld, %u lookups, %s", what, (long long)(c.respond - record->accept),
             lookups, seen_name(seen));
      walk_tally[(int)seen]++;
      int again = issue(h, fencing, make_request(context, va + 0x18, kLoad));
      if (!is_current(h, again)) h.fail("%s: a request after done got the old translation", what);
    }
  }

  // a lookup that hits the old L2 entry before the fence's probe or scan clears it:
  // the stale MSHR discards the hit and re-sends
  int hit_tally[5] = {0, 0, 0, 0, 0};
  int hitting = Point::ncores - 1;
  int warming = (hitting + 1) % Point::ncores;
  if (warming == fencing) warming = (warming + 1) % Point::ncores;
  for (int j = 0; j <= 7; j++) {
    for (int variant = 0; variant < 2; variant++) {
      uint64_t va = picker.mapped(context);
      issue(h, warming, make_request(context, va, kLoad));
      probe.rewrite(va);
      uint32_t before = probe.lookups();
      uint64_t begin = h.now;
      uint64_t when = h.now + 12;
      int fence = h.submit_fence(fencing, probe.fence(variant, va), when);
      int id = h.submit(hitting, make_request(context, va + 0x20, kLoad), when - j);
      uint64_t second = ~0ull;
      if (!probe.wait(id, fence, before, second)) return;
      uint32_t lookups = probe.lookups() - before;
      const FenceRecord* record = h.fence_of(fence);
      const Completion& c = h.completion(id);
      char what[160];
      std::snprintf(what, sizeof(what), "pre-fence L2 hit, %s, request in A-%d",
                    describe(record->request).c_str(), j);
      if (record->accept != when || c.accept != when - j) {
        h.fail("%s: stimulus: fence accepted in %llu and request in %llu, planned %llu and %llu",
               what, (unsigned long long)record->accept, (unsigned long long)c.accept,
               (unsigned long long)when, (unsigned long long)(when - j));
        continue;
      }
      uint64_t leaf = world.pte_address(context, va, 0);
      uint64_t leaf_reads = reads_after(h, leaf, begin);
      Seen seen = classify(h, id, record->accept, lookups, leaf_reads, second,
                           first_read(h, leaf, begin), true, what);
      if (seen == Seen::FreshDiscarded) {
        h.fail("%s: the lookup missed after the clear, and the response of the walk that "
               "followed was discarded and re-sent", what);
      }
      if (seen == Seen::Accepted && leaf_reads != 1) {
        h.fail("%s: the lookup missed after the clear but %llu walks read the leaf", what,
               (unsigned long long)leaf_reads);
      }
      h.note("%s: response in A%+lld, %u lookups, %llu leaf reads, %s", what,
             (long long)(c.respond - record->accept), lookups, (unsigned long long)leaf_reads,
             seen_name(seen));
      hit_tally[(int)seen]++;
    }
  }

  h.note("fresh fills: %d; pre-fence walks: %d before, %d restarted, %d discarded, "
         "%d accepted; pre-fence hits: %d before, %d discarded, %d missed after the clear, %d "
         "missed and then discarded the fresh fill",
         fresh, walk_tally[(int)Seen::Before], walk_tally[(int)Seen::Restarted],
         walk_tally[(int)Seen::Discarded], walk_tally[(int)Seen::Accepted],
         hit_tally[(int)Seen::Before], hit_tally[(int)Seen::Discarded],
         hit_tally[(int)Seen::Accepted] + hit_tally[(int)Seen::Restarted],
         hit_tally[(int)Seen::FreshDiscarded]);
  if (walk_tally[(int)Seen::Accepted]) {
    h.fail("pre-fence walk: %d responses of a walk whose reads all returned before the fence "
           "were taken after A+1 without a re-send or a restart", walk_tally[(int)Seen::Accepted]);
  }
  if (walk_tally[(int)Seen::Discarded] == 0) {
    h.fail("stimulus: no fence offset made a stale MSHR discard a pre-fence walk response");
  }
  if (hit_tally[(int)Seen::Discarded] == 0) {
    h.fail("stimulus: no request offset made a stale MSHR discard a pre-fence L2 hit");
  }
}
