#include <cstdio>
#include <string>
#include <vector>

#include "apb.h"
#include "harness.h"
#include "port_bits.h"
#include "test_support.h"

using namespace gcr;

namespace {

constexpr int kCore = 0;
constexpr uint32_t kPlainDomain = 0;
constexpr uint32_t kPacedDomain = 1;
constexpr int kReadLatency = 40;

// deadlines of successive rounds, each covering two walks of three 40-cycle reads
const uint32_t kDeadlines[] = {1000, 777};

enum Blocker { kHit, kL2Hit };

// cycles from acceptance to the first valid cycle of the blocking response
int first_offer(int blocker) { return blocker == kL2Hit ? 7 : 1; }

struct Case {
  uint32_t deadline = 1000;
  int paced_access = kLoad;
  int blocker = kHit;
  int refused = 1;  // cycles before the first release in which the core refuses, 0 for none
};

std::string case_name(const Case& c) {
  char text[128];
  char refusal[32];
  if (c.refused) {
    std::snprintf(refusal, sizeof(refusal), "refused in R-%d", c.refused);
  } else {
    std::snprintf(refusal, sizeof(refusal), "always ready");
  }
  std::snprintf(text, sizeof(text), "deadline %u, paced %s, %s of the other L1, %s", c.deadline,
                c.paced_access == kFetch ? "fetches" : "loads", c.blocker == kL2Hit ? "L2 hit" : "hit",
                refusal);
  return text;
}

std::string at(uint64_t cycle, uint64_t release) {
  if (cycle == ~0ull) return "never";
  char text[32];
  std::snprintf(text, sizeof(text), "R%+lld", (long long)cycle - (long long)release);
  return text;
}

uint32_t overruns(Registers& r) {
  ApbResult result = r.apb.read(reg_count(kPacedDomain, kCountOverrun));
  if (!result.completed || result.error) r.h.fail("OVERRUN of domain %u: read failed", kPacedDomain);
  return result.data;
}

uint64_t mapped(World& world, Context& context) {
  uint64_t va = world.fresh_va(context, 0);
  world.map(context, va, 0, world.fresh_ppn(0), kGood | kRwx);
  return va;
}

// core 0 as seen in the cycles R-3 to R+3
struct Cycle {
  bool valid = false;
  uint32_t tag = 0;
  bool rsp_ready = false;
  bool request_ready = false;
};

struct Tally {
  int cases = 0;
  int late = 0;
  int counts_off = 0;
};

void run_case(Harness& h, Registers& r, World& world, Context& plain, Context& paced_context,
              const Case& c, Tally& tally) {
  std::string name = case_name(c);
  const char* what = name.c_str();
  CorePort& port = h.cores[kCore];
  port.readiness = Readiness::Always;
  h.drain();
  int own = c.paced_access;
  int other = own == kFetch ? kLoad : kFetch;
  uint32_t before = overruns(r);

  // blocking page: in the other L1, or in the L2 and the paced L1 only. The paced L1
  // takes no request while its two releases wait, so this comes first.
  uint64_t page = mapped(world, plain);
  int preload_access = c.blocker == kL2Hit ? own : other;
  expect_done(h, issue(h, kCore, make_request(plain, page, preload_access), 2000),
              (name + ": blocking page loaded").c_str());

  // two paced requests of one L1 accepted in consecutive cycles
  uint64_t first_page = mapped(world, paced_context);
  uint64_t second_page = mapped(world, paced_context);
  int first = h.submit(kCore, make_request(paced_context, first_page, own), h.now);
  int second = h.submit(kCore, make_request(paced_context, second_page + 0x08, own), h.now);
  h.run_until([&] { return h.completion(second).accepted; }, 100, name + ": paced requests accepted");
  uint64_t accept = h.completion(first).accept;
  if (!h.completion(first).accepted || !h.completion(second).accepted ||
      h.completion(second).accept != accept + 1) {
    h.fail("%s: stimulus: paced requests accepted in %llu and %llu, not in consecutive cycles", what,
           (unsigned long long)accept, (unsigned long long)h.completion(second).accept);
    h.drain();
    return;
  }
  uint64_t release = accept + c.deadline;

  // the blocking response is first offered in the cycle the core refuses it, or in R-1
  uint64_t offer_at = release - (uint64_t)(c.refused ? c.refused : 1);
  uint64_t blocking_accept = offer_at - (uint64_t)first_offer(c.blocker);
  int blocking = h.submit(kCore, make_request(plain, page + 0x10, other), blocking_accept);

  std::vector<Cycle> trace(7);
  h.on_cycle = [&] {
    if (h.now + 3 >= release && h.now <= release + 3) {
      Cycle& cycle = trace[h.now + 3 - release];
      cycle.valid = get_bits(h.top->s_xlat_rsp_valid, kCore, 1);
      cycle.tag = (uint32_t)get_bits(h.top->s_xlat_rsp_tag, kCore * 8, 8);
      cycle.rsp_ready = port.rsp_ready;
      cycle.request_ready = get_bits(h.top->s_xlat_ready, kCore, 1);
    }
    // ready is set here for the next cycle
    if (c.refused && h.now + 1 == offer_at) port.readiness = Readiness::Hold;
    if (h.now == offer_at) port.readiness = Readiness::Always;
  };
  h.run_until(
      [&] { return h.completion(first).done && h.completion(second).done && h.completion(blocking).done; },
      c.deadline + 2000, name + ": paced and blocking responses");
  h.on_cycle = nullptr;
  port.readiness = Readiness::Always;
  h.drain();
  r.settle();
  uint32_t after = overruns(r);
  tally.cases++;

  // no submission from here on, so the references stay valid
  const Completion& c1 = h.completion(first);
  const Completion& c2 = h.completion(second);
  const Completion& cb = h.completion(blocking);
  std::string shown;
  for (int n = 0; n < 7; n++) {
    char text[48];
    const Cycle& cycle = trace[n];
    std::snprintf(text, sizeof(text), " R%+d:%s%s", n - 3,
                  !cycle.valid           ? "-"
                  : cycle.tag == c1.tag  ? "first"
                  : cycle.tag == c2.tag  ? "second"
                  : cycle.tag == cb.tag  ? "blocking"
                                         : "other",
                  cycle.valid && !cycle.rsp_ready ? "(refused)" : "");
    shown += text;
  }
  h.note("%s: release in %llu, port%s, overruns %u", what, (unsigned long long)release, shown.c_str(),
         after - before);

  // stimulus: the blocking request goes in on time and its response is on offer as planned
  if (!cb.accepted || cb.accept != blocking_accept) {
    h.fail("%s: stimulus: blocking request accepted in %s, expected %s", what,
           at(cb.accept, release).c_str(), at(blocking_accept, release).c_str());
  }
  const Cycle& offer = trace[offer_at + 3 - release];
  if (!offer.valid || offer.tag != cb.tag) {
    h.fail("%s: stimulus: the blocking response is not offered in %s (port%s)", what,
           at(offer_at, release).c_str(), shown.c_str());
  }
  for (const Completion* done : {&c1, &c2, &cb}) {
    if (!done->done) {
      h.fail("%s: no response for tag %02x", what, done->tag);
      return;
    }
  }

  // the request channel is closed in the cycle before each release
  for (int n : {2, 3}) {
    if (trace[n].request_ready) h.fail("%s: request channel ready in R%+d, before a release", what, n - 3);
  }

  // refused in R-1: the port keeps the blocking response in R, the second release is on
  // time in R+1 and the first, late, follows in R+2. A refusal in R-2 leaves both releases
  // on time, because the core takes the response in R-1.
  bool blocked = c.refused == 1;
  uint64_t blocking_at = blocked ? release : release - 1;
  uint64_t first_at = blocked ? release + 2 : release;
  uint64_t second_at = release + 1;
  uint32_t expected = blocked ? 1 : 0;
  if (cb.respond != blocking_at || c1.respond != first_at || c2.respond != second_at) {
    tally.late++;
    h.fail("%s: responses left in %s (blocking), %s (first) and %s (second), expected %s, %s and %s; "
           "paced latencies %llu and %llu, deadline %u",
           what, at(cb.respond, release).c_str(), at(c1.respond, release).c_str(),
           at(c2.respond, release).c_str(), at(blocking_at, release).c_str(),
           at(first_at, release).c_str(), at(second_at, release).c_str(),
           (unsigned long long)c1.latency(), (unsigned long long)c2.latency(), c.deadline);
  }
  if (after - before != expected) {
    tally.counts_off++;
    h.fail("%s: OVERRUN of domain %u went up by %u, expected %u", what, kPacedDomain, after - before,
           expected);
  }
}

}  // namespace

GCR_TEST(ct_release_back_to_back, "constant time: two releases of one L1 in consecutive cycles behind a response of the other L1 that the core refuses in the cycle before the first; the second leaves on time, the first one cycle after it, and one overrun is counted") {
  start(h);
  h.axi.latency_min = kReadLatency;
  h.axi.latency_max = kReadLatency;
  Registers r(h);
  World world(h);
  Context plain = world.single(kPlainDomain, kModeSv39);
  Context paced = world.single(kPacedDomain, kModeSv39);

  Tally tally;
  for (uint32_t deadline : kDeadlines) {
    r.set_ct(kPacedDomain, true, deadline);
    for (int refused : {1, 2, 0}) {
      for (int access : {kLoad, kFetch}) {
        for (int blocker : {kHit, kL2Hit}) {
          Case c;
          c.deadline = deadline;
          c.paced_access = access;
          c.blocker = blocker;
          c.refused = refused;
          run_case(h, r, world, plain, paced, c, tally);
        }
      }
    }
  }
  std::printf("MEASURE ct_release_back_to_back %d of %d cases with a response off its expected cycle, "
              "%d with OVERRUN off the expected count (target 0)\n",
              tally.late, tally.cases, tally.counts_off);
  if (tally.cases == 0) h.fail("no case measured");
}
