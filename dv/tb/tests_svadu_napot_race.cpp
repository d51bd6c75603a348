#include <cstdio>
#include <vector>

#include "apb.h"
#include "fence_support.h"
#include "harness.h"
#include "test_support.h"

using namespace gcr;

namespace {

constexpr int kRespExokay = 1;
constexpr int kMemoryLatency = 10;
constexpr uint64_t kNapotPpnField = kNapotPpnMask << kPtePpnShift;
constexpr uint64_t kReservedNapot = 0x3;

// what another master does to the walked PTE of an A/D update
enum Change { kClearN, kClearV, kReservedN, kLostTwice, kToNapot };

// expected figures of one change, from the update steps: a changed PTE and a lost
// monitor each count one ADRETRY event, an abandoned update walks the request
// privately once more, and the first walk of a clear A is followed by a private one
struct Expected {
  uint32_t retried = 0;
  uint32_t walks = 0;
  uint32_t written = 0;
  uint64_t exclusive_reads = 0;
  uint64_t writes = 0;
};

Expected expected_for(int change) {
  switch (change) {
    case kClearN: return {1, 2, 1, 1, 1};
    case kClearV:
    case kReservedN: return {1, 3, 0, 1, 0};
    case kLostTwice: return {2, 3, 1, 3, 3};
    default: return {1, 2, 1, 1, 1};
  }
}

const char* change_name(int change) {
  switch (change) {
    case kClearN: return "N cleared";
    case kClearV: return "V cleared";
    case kReservedN: return "ppn[3:0] 0011 under N";
    case kLostTwice: return "monitor lost twice";
    default: return "4 KiB leaf made NAPOT";
  }
}

struct Counts {
  uint32_t walk = 0;
  uint32_t hit = 0;
  uint32_t written = 0;
  uint32_t retried = 0;
};

uint32_t read_counter(Registers& r, uint32_t domain, uint32_t kind) {
  ApbResult result = r.apb.read(reg_count(domain, kind));
  if (!result.completed || result.error) {
    r.h.fail("counter %u of domain %u not readable", kind, domain);
    return 0;
  }
  return result.data;
}

Counts read_counts(Registers& r, uint32_t domain) {
  r.settle();
  Counts counts;
  counts.walk = read_counter(r, domain, kCountWalk);
  counts.hit = read_counter(r, domain, kCountL2Hit);
  counts.written = read_counter(r, domain, kCountAdWrite);
  counts.retried = read_counter(r, domain, kCountAdRetry);
  return counts;
}

Counts operator-(const Counts& a, const Counts& b) {
  Counts delta;
  delta.walk = a.walk - b.walk;
  delta.hit = a.hit - b.hit;
  delta.written = a.written - b.written;
  delta.retried = a.retried - b.retried;
  return delta;
}

// physical address of `va` through a 64 KiB leaf: page bits 15:12 come from the address
uint64_t napot_pa(uint64_t pte, uint64_t va) {
  uint64_t ppn = (pte_ppn(pte) & ~kNapotPpnMask) | ((va >> 12) & kNapotPpnMask);
  return (ppn << 12) | (va & (kPageBytes - 1));
}

// a load that must be served without a walk by the translation just cached
void expect_hit(Harness& h, Registers& r, uint32_t domain, const Request& request, uint64_t pa,
                const char* what) {
  Counts before = read_counts(r, domain);
  uint64_t reads = h.axi.total_reads;
  size_t writes = h.axi.writes.size();
  int id = issue(h, 0, request);
  Counts delta = read_counts(r, domain) - before;
  const Completion& c = h.completion(id);
  if (!c.done) {
    h.fail("%s: no response", what);
    return;
  }
  if (!is_current(h, id)) {
    h.fail("%s: response %s, the model gives %s", what, c.seen.describe().c_str(),
           current_outcome(h, request).describe().c_str());
  }
  if (c.seen.fault || c.seen.pa != pa) {
    h.fail("%s: response %s, expected PA %s", what, c.seen.describe().c_str(), hex(pa).c_str());
  }
  if (delta.walk || h.axi.total_reads != reads || h.axi.writes.size() != writes) {
    h.fail("%s: WALK +%u, %llu reads and %zu writes, expected a hit", what, delta.walk,
           (unsigned long long)(h.axi.total_reads - reads), h.axi.writes.size() - writes);
    return;
  }
  bool l1 = c.latency() == 1 && delta.hit == 0;
  bool l2 = c.latency() > 1 && delta.hit == 1;
  if (!l1 && !l2) {
    h.fail("%s: latency %llu with HIT +%u, neither an L1 nor an L2 hit", what, (unsigned long long)c.latency(),
           delta.hit);
  }
  h.note("%s: %s hit after %llu cycles, %s", what, l1 ? "L1" : "L2", (unsigned long long)c.latency(),
         c.seen.describe().c_str());
}

void napot_race(Harness& h, bool g_stage, int change) {
  start(h);
  Registers r(h);
  World world(h);
  fixed_memory(h, kMemoryLatency, true);
  h.axi.bvalid_stall = 0.0;
  h.axi.awready_probability = 1.0;
  h.axi.wready_probability = 1.0;

  uint32_t domain = 1 % Point::ndomains;
  Context context = g_stage ? world.guest(domain, kModeBare, kModeSv39) : world.single(domain, kModeSv39);
  uint64_t flags = kPteV | kRwx | (g_stage ? kPteU : 0);
  uint64_t base = world.fresh_napot_va(context);
  uint64_t ppn = world.fresh_napot_ppn();
  uint64_t napot = make_napot_pte(ppn, flags);

  // page 8 would give the same PA through a 4 KiB leaf with ppn[3:0] 1000
  uint64_t page = h.random() % (kNapotBytes / kPageBytes - 1);
  if (page >= kNapotPpn) page++;
  uint64_t page_va = base + page * kPageBytes;
  uint64_t va = page_va + 8 * (h.random() % (kPageBytes / 8));
  if (change == kToNapot) {
    world.map(context, page_va, 0, world.fresh_ppn(0), flags);
  } else {
    world.map_napot(context, base, ppn, flags);
  }
  uint64_t leaf = world.pte_address(context, page_va, 0);
  uint64_t old_value = h.memory.read(leaf);
  uint64_t new_value = old_value;
  switch (change) {
    case kClearN: new_value = old_value & ~kPteN; break;
    case kClearV: new_value = old_value & ~kPteV; break;
    case kReservedN: new_value = (old_value & ~kNapotPpnField) | (kReservedNapot << kPtePpnShift); break;
    case kToNapot: new_value = napot; break;
    default: break;
  }

  Request request = make_request(context, va, kLoad);
  request.adue = !g_stage;
  request.gadue = g_stage;
  char what[128];
  std::snprintf(what, sizeof(what), "%s stage, %s, page %llu of %s", g_stage ? "G" : "S", change_name(change),
                (unsigned long long)page, hex(base).c_str());
  std::vector<PteWrite> plan = h.next_writes(request);
  if (plan.size() != 1 || plan[0].address != leaf) {
    h.fail("%s: stimulus: the model plans %zu writes, expected one of the leaf %s", what, plan.size(),
           hex(leaf).c_str());
    return;
  }

  // the change lands between the AR handshake of the exclusive read and its data beat
  int changes = 0;
  int drops = 0;
  std::vector<ExclusiveRead> seen_reads;
  h.on_cycle = [&] {
    if (change == kLostTwice || changes) return;
    for (const AxiRead& read : h.axi.pending) {
      if (!read.lock || read.address != leaf) continue;
      if (change == kToNapot) {
        scoped_write_range(h, world, context, base, napot);
      } else {
        scoped_write(h, world, context, page_va, 0, new_value, true);
      }
      changes++;
      h.note("%s: PTE %s written in %llu, exclusive read taken in %llu and due in %llu", what,
             hex(new_value).c_str(), (unsigned long long)h.now, (unsigned long long)read.accept,
             (unsigned long long)read.due);
      break;
    }
  };
  h.on_exclusive_read = [&](const ExclusiveRead& read) {
    if (read.address != leaf) return;
    seen_reads.push_back(read);
    if (change == kLostTwice && drops < 2) {
      h.drop_monitor(read.id);
      drops++;
    }
  };

  std::vector<uint64_t> others;
  for (uint64_t n = 0; n < kNapotBytes / kPageBytes; n++) {
    others.push_back(h.memory.read(world.pte_address(context, base + n * kPageBytes, 0)));
  }
  Counts before = read_counts(r, domain);
  uint64_t exclusive_before = h.axi.exclusive_reads;
  size_t writes_before = h.axi.writes.size();
  uint64_t landed_before = h.writes_landed();
  uint64_t assertions_before = h.assertion_failures();
  int id = issue(h, 0, request);
  h.run(8);
  h.on_cycle = nullptr;
  h.on_exclusive_read = nullptr;
  Counts delta = read_counts(r, domain) - before;
  const Completion& c = h.completion(id);

  // stimulus
  if (change == kLostTwice) {
    if (drops != 2) h.fail("%s: stimulus: %d monitors dropped, expected 2", what, drops);
  } else if (changes != 1) {
    h.fail("%s: stimulus: the PTE was never changed", what);
  } else if (seen_reads.empty() || seen_reads[0].value != new_value || seen_reads[0].resp != kRespExokay) {
    h.fail("%s: stimulus: the exclusive read did not return the new value %s with EXOKAY", what,
           hex(new_value).c_str());
  }
  if (!c.done) {
    h.fail("%s: no response", what);
    return;
  }

  // the response from the PTE as the walk saw it
  Outcome model = current_outcome(h, request);
  if (!is_current(h, id)) {
    h.fail("%s: response %s, the model gives %s for the memory as the walk saw it", what,
           c.seen.describe().c_str(), model.describe().c_str());
  }
  bool fault = change == kClearV || change == kReservedN;
  bool napot_after = change != kClearN && !fault;
  uint64_t final_value = change == kLostTwice ? old_value : new_value;
  uint64_t pa = napot_after ? napot_pa(final_value, va) : (pte_ppn(final_value) << 12) | (va & (kPageBytes - 1));
  if (fault != c.seen.fault || (!fault && c.seen.pa != pa)) {
    h.fail("%s: response %s, expected %s", what, c.seen.describe().c_str(),
           fault ? "a fault" : ("PA " + hex(pa)).c_str());
  }
  if (!fault && napot_after != model.napot) {
    h.fail("%s: the model gives a %s translation, expected %s", what, model.napot ? "64 KiB" : "4 KiB",
           napot_after ? "64 KiB" : "4 KiB");
  }

  // A/D bits in memory: only the walked PTE, and only when the update was made
  uint64_t expected_leaf = fault ? final_value : final_value | kPteA;
  if (h.memory.read(leaf) != expected_leaf) {
    h.fail("%s: leaf holds %s, expected %s", what, hex(h.memory.read(leaf)).c_str(), hex(expected_leaf).c_str());
  }
  for (uint64_t n = 0; n < kNapotBytes / kPageBytes; n++) {
    if (n == page) continue;
    uint64_t expected = change == kToNapot ? napot : others[n];
    uint64_t value = h.memory.read(world.pte_address(context, base + n * kPageBytes, 0));
    if (value != expected) {
      h.fail("%s: PTE of page %llu holds %s, expected %s", what, (unsigned long long)n, hex(value).c_str(),
             hex(expected).c_str());
    }
  }

  // counters and bus traffic
  Expected want = expected_for(change);
  uint64_t exclusive = h.axi.exclusive_reads - exclusive_before;
  size_t writes = h.axi.writes.size() - writes_before;
  uint64_t landed = h.writes_landed() - landed_before;
  if (delta.retried != want.retried || delta.walk != want.walks || delta.written != want.written) {
    h.fail("%s: ADRETRY +%u, WALK +%u, ADWRITE +%u; expected +%u, +%u, +%u", what, delta.retried, delta.walk,
           delta.written, want.retried, want.walks, want.written);
  }
  if (exclusive != want.exclusive_reads || writes != want.writes || landed != want.written) {
    h.fail("%s: %llu exclusive reads and %zu writes, %llu landed; expected %llu, %llu and %u", what,
           (unsigned long long)exclusive, writes, (unsigned long long)landed,
           (unsigned long long)want.exclusive_reads, (unsigned long long)want.writes, want.written);
  }
  h.note("%s: %s, ADRETRY +%u, WALK +%u, ADWRITE +%u, %llu exclusive reads, %zu writes, leaf %s, %llu assertion "
         "failures",
         what, c.seen.describe().c_str(), delta.retried, delta.walk, delta.written, (unsigned long long)exclusive,
         writes, hex(h.memory.read(leaf)).c_str(), (unsigned long long)(h.assertion_failures() - assertions_before));

  // the same load again
  std::string again = std::string(what) + ", same load again";
  if (!fault) {
    expect_hit(h, r, domain, request, pa, again.c_str());
  } else {
    // a leaf with A clear is never cached, so the fault is walked again
    Counts second_before = read_counts(r, domain);
    size_t second_writes = h.axi.writes.size();
    int second = issue(h, 0, request);
    Counts second_delta = read_counts(r, domain) - second_before;
    const Completion& s = h.completion(second);
    if (!s.done || !same_response(s.seen, c.seen) || !is_current(h, second)) {
      h.fail("%s: response %s, expected %s", again.c_str(), s.done ? s.seen.describe().c_str() : "none",
             c.seen.describe().c_str());
    }
    if (second_delta.walk != 1 || second_delta.written || h.axi.writes.size() != second_writes) {
      h.fail("%s: WALK +%u, ADWRITE +%u, %zu writes; expected one walk and no write", again.c_str(),
             second_delta.walk, second_delta.written, h.axi.writes.size() - second_writes);
    }
    h.note("%s: %s after %llu cycles, WALK +%u", again.c_str(), s.seen.describe().c_str(),
           (unsigned long long)s.latency(), second_delta.walk);
  }

  // the 64 KiB translation serves another page of the range
  if (napot_after) {
    uint64_t other_page = (page + 1 + h.random() % 15) % (kNapotBytes / kPageBytes);
    Request other = request;
    other.va = base + other_page * kPageBytes + 8 * (h.random() % (kPageBytes / 8));
    std::string text = std::string(what) + ", load of page " + std::to_string(other_page);
    expect_hit(h, r, domain, other, napot_pa(final_value, other.va), text.c_str());
  }
}

}  // namespace

GCR_TEST(svadu_napot_race_s_clear_n, "kind S load, A clear on a level-0 NAPOT leaf: another master clears N before the exclusive read's data beat, and the update goes on with the 4 KiB leaf") {
  napot_race(h, false, kClearN);
}

GCR_TEST(svadu_napot_race_s_clear_v, "kind S load, A clear on a level-0 NAPOT leaf: another master clears V before the exclusive read's data beat, the update is abandoned and the request walked again to a page fault") {
  napot_race(h, false, kClearV);
}

GCR_TEST(svadu_napot_race_s_reserved, "kind S load, A clear on a level-0 NAPOT leaf: another master writes the reserved ppn[3:0] 0011 before the exclusive read's data beat, the update is abandoned and the request walked again to a page fault") {
  napot_race(h, false, kReservedN);
}

GCR_TEST(svadu_napot_race_s_lost_twice, "kind S load, A clear on a level-0 NAPOT leaf: the exclusive write loses its monitor twice, the walk is abandoned and walked again to the 64 KiB translation") {
  napot_race(h, false, kLostTwice);
}

GCR_TEST(svadu_napot_race_s_to_napot, "kind S load, A clear on a 4 KiB leaf: another master makes its range NAPOT before the exclusive read's data beat, and the update goes on with the 64 KiB leaf") {
  napot_race(h, false, kToNapot);
}

GCR_TEST(svadu_napot_race_g_clear_n, "kind G load under Sv39x4, A clear on a level-0 NAPOT G-stage leaf: another master clears N before the exclusive read's data beat, and the update goes on with the 4 KiB leaf") {
  napot_race(h, true, kClearN);
}

GCR_TEST(svadu_napot_race_g_clear_v, "kind G load under Sv39x4, A clear on a level-0 NAPOT G-stage leaf: another master clears V before the exclusive read's data beat, the update is abandoned and the request walked again to a guest-page fault") {
  napot_race(h, true, kClearV);
}

GCR_TEST(svadu_napot_race_g_reserved, "kind G load under Sv39x4, A clear on a level-0 NAPOT G-stage leaf: another master writes the reserved ppn[3:0] 0011 before the exclusive read's data beat, the update is abandoned and the request walked again to a guest-page fault") {
  napot_race(h, true, kReservedN);
}

GCR_TEST(svadu_napot_race_g_lost_twice, "kind G load under Sv39x4, A clear on a level-0 NAPOT G-stage leaf: the exclusive write loses its monitor twice, the walk is abandoned and walked again to the 64 KiB translation") {
  napot_race(h, true, kLostTwice);
}

GCR_TEST(svadu_napot_race_g_to_napot, "kind G load under Sv39x4, A clear on a 4 KiB G-stage leaf: another master makes its range NAPOT before the exclusive read's data beat, and the update goes on with the 64 KiB leaf") {
  napot_race(h, true, kToNapot);
}
