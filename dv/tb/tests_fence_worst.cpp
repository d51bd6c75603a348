#include <algorithm>
#include <cstdio>
#include <set>
#include <string>
#include <vector>

#include "apb.h"
#include "fence_support.h"
#include "harness.h"
#include "test_support.h"

using namespace gcr;

namespace {

constexpr uint64_t kAddressTarget = 32;
constexpr uint64_t kWideTarget = 80;
constexpr uint32_t kFencedAsid = 0x40;
constexpr uint32_t kOtherAsid = 0x41;
constexpr int kRootLevel = 3;

// walks in flight when the operations are accepted: none, of another ASID (not
// restarted), of the fenced ASID (restarted by every operation), or alternating
enum class Walks { None, Unmatched, Matched, Half };

const char* walks_name(Walks walks) {
  switch (walks) {
    case Walks::None: return "no walk";
    case Walks::Unmatched: return "walks not restarted";
    case Walks::Matched: return "walks restarted";
    default: return "walks half restarted";
  }
}

struct Round {
  std::string pattern;
  unsigned wide = 0;  // bit c: core c sends an ASID-wide operation
  bool domain_only = false;
  Walks walks = Walks::None;
  int op = kOpFence;
  std::string label() const {
    return std::string(op == kOpInval ? "INVAL, " : "FENCE, ") + pattern + ", " + walks_name(walks) +
           (domain_only ? ", domain_only 1" : ", domain_only 0");
  }
};

struct Worst {
  uint64_t cycles = 0;
  std::string where;
  void add(uint64_t value, const std::string& label, int core) {
    if (value < cycles || (value == cycles && !where.empty())) return;
    cycles = value;
    where = label + ", core " + std::to_string(core);
  }
};

struct Figures {
  Worst address;
  Worst wide;
};

uint64_t walk_count() { return (uint64_t)std::min(Point::nwalkers, 6); }

uint64_t walkers_busy(const Harness& h) {
  uint64_t busy = 0;
  for (size_t id = 0; id < h.axi.busy.size(); id++) busy += h.axi.busy[id];
  return busy;
}

// walker IDs with a read accepted in `cycle` or earlier whose data beat comes later
uint64_t walkers_in_flight_at(const Harness& h, uint64_t cycle) {
  std::set<uint32_t> ids;
  for (const AxiRead& read : h.axi.return_log) {
    if (read.accept <= cycle && read.returned > cycle) ids.insert(read.id);
  }
  for (const AxiRead& read : h.axi.pending) {
    if (read.accept <= cycle) ids.insert(read.id);
  }
  if (h.axi.presenting && h.axi.current.accept <= cycle) ids.insert(h.axi.current.id);
  return ids.size();
}

class Bench {
 public:
  explicit Bench(Harness& harness) : h(harness), world(harness) {
    for (int c = 0; c < Point::ncores; c++) {
      Context fenced_context = world.single((uint32_t)(c % Point::ndomains), kModeSv48);
      fenced_context.asid = kFencedAsid;
      fenced.push_back(fenced_context);
      Context other_context = world.single((uint32_t)(c % Point::ndomains), kModeSv48);
      other_context.asid = kOtherAsid;
      other.push_back(other_context);
    }
  }

  uint64_t mapped(Context& context) {
    uint64_t va = world.fresh_va(context, 0);
    world.map(context, va, 0, world.fresh_ppn(0), kGood | kRwx);
    return va;
  }

  // one round: every core's operation offered in the same cycle; false when it could
  // not be run as planned
  bool run(const Round& round, Figures& figures) {
    std::string label = round.label();
    int n = Point::ncores;

    // every core's page cached in every L1 and in the L2, then remapped
    std::vector<uint64_t> pages;
    for (int c = 0; c < n; c++) pages.push_back(mapped(fenced[c]));
    touch(pages);
    for (int c = 0; c < n; c++) {
      scoped_write(h, world, fenced[c], pages[c], 0, make_pte(world.fresh_ppn(0), kGood | kRwx), true);
    }

    // walks of fresh pages, one per walker and each in a context of its own
    struct Walk {
      int id = -1;
      bool matched = false;
      uint64_t root_pte = 0;
    };
    std::vector<Walk> walks;
    if (round.walks != Walks::None) {
      for (uint64_t w = 0; w < walk_count(); w++) {
        int core = (int)(w % n);
        Walk walk;
        walk.matched = round.walks == Walks::Matched || (round.walks == Walks::Half && w % 2 == 0);
        Context& context = walk.matched ? fenced[core] : other[core];
        uint64_t va = mapped(context);
        walk.root_pte = world.pte_address(context, va, kRootLevel);
        walk.id = h.submit(core, make_request(context, va, kLoad), h.now);
        walks.push_back(walk);
      }
      if (!h.run_until([&] { return walkers_busy(h) >= walk_count(); }, 20000, "walks in flight")) return false;
    }

    // the operations, and an ORDER behind each INVAL
    uint64_t when = h.now + 1;
    std::vector<int> ops, closers;
    for (int c = 0; c < n; c++) {
      bool wide = round.wide >> c & 1;
      FenceFilter filter;
      filter.address = !wide;
      filter.asid = true;
      filter.domain_only = round.domain_only;
      FenceRequest request = fence_for(fenced[c], wide ? 0 : pages[c] + 8 * c, filter);
      request.op = round.op;
      ops.push_back(h.submit_fence(c, request, when));
      if (round.op == kOpInval) {
        FenceRequest order;
        order.op = kOpOrder;
        closers.push_back(h.submit_fence(c, order, when));
      } else {
        closers.push_back(ops.back());
      }
    }
    for (int id : closers) {
      if (!wait_fence(h, id)) return false;
    }

    // acceptance, walks in flight, and each operation's latency
    bool planned = true;
    for (int c = 0; c < n; c++) {
      const FenceRecord* record = h.fence_of(ops[c]);
      if (record->accept != when) {
        h.fail("%s: core %d's operation accepted in %llu, offered with the others in %llu", label.c_str(), c,
               (unsigned long long)record->accept, (unsigned long long)when);
        planned = false;
      }
    }
    uint64_t in_flight = walkers_in_flight_at(h, when);
    uint64_t wanted = round.walks == Walks::None ? 0 : walk_count();
    if (in_flight != wanted) {
      h.fail("%s: %llu walkers had a read on the bus when the operations were accepted, %llu planned",
             label.c_str(), (unsigned long long)in_flight, (unsigned long long)wanted);
      planned = false;
    }
    uint64_t round_address = 0, round_wide = 0;
    for (int c = 0; c < n; c++) {
      bool wide = round.wide >> c & 1;
      uint64_t latency = fence_latency(h, ops[c]);
      const FenceRecord* record = h.fence_of(ops[c]);
      // the c-th operation of the cycle is broadcast in A+c+1 and complete from A+c+4 on
      if (round.op == kOpFence && record->raised < record->accept + c + 4) {
        h.fail("%s: core %d's FENCE raised done %llu cycles after acceptance, broadcast in A+%d",
               label.c_str(), c, (unsigned long long)latency, c + 1);
      }
      (wide ? round_wide : round_address) = std::max(wide ? round_wide : round_address, latency);
      if (planned) (wide ? figures.wide : figures.address).add(latency, label, c);
    }

    // the walks finish; those of the fenced ASID begin again from their root
    if (!h.drain(500000)) return false;
    for (const Walk& walk : walks) {
      if (!h.completion(walk.id).done) h.fail("%s: a walk's request was never answered", label.c_str());
      uint64_t again = reads_after(h, walk.root_pte, when);
      if (walk.matched && again == 0) {
        h.fail("%s: a walk of the fenced ASID did not read its root again", label.c_str());
      } else if (!walk.matched && again != 0) {
        h.fail("%s: a walk of another ASID read its root again (%llu reads)", label.c_str(),
               (unsigned long long)again);
      }
    }

    // every core sees the new translation of every page
    std::vector<int> ids = touch(pages);
    int stale = 0;
    for (int id : ids) stale += !is_current(h, id);
    if (stale) h.fail("%s: %d of %zu translations after done were old", label.c_str(), stale, ids.size());

    h.note("%s: address %llu, wide %llu cycles", label.c_str(), (unsigned long long)round_address,
           (unsigned long long)round_wide);
    return true;
  }

  Harness& h;
  World world;
  std::vector<Context> fenced;
  std::vector<Context> other;

 private:
  std::vector<int> touch(const std::vector<uint64_t>& pages) {
    std::vector<int> ids;
    for (int c = 0; c < Point::ncores; c++) {
      for (size_t p = 0; p < pages.size(); p++) {
        ids.push_back(h.submit(c, make_request(fenced[p], pages[p] + 8 * c, kLoad)));
      }
    }
    h.drain(500000);
    return ids;
  }
};

// which cores send the wide operations: first and last cores, alternating, one wide
// among address ones and one address among wide ones, and all wide
std::vector<std::pair<std::string, unsigned>> mixes() {
  int n = Point::ncores;
  unsigned all = (1u << n) - 1;
  std::vector<std::pair<std::string, unsigned>> list;
  std::set<unsigned> seen;
  auto add = [&](const std::string& name, unsigned mask) {
    if (mask == 0 || !seen.insert(mask).second) return;
    list.push_back({name, mask});
  };
  auto cores = [](int first, int last) {
    if (first == last) return "wide on core " + std::to_string(first);
    return "wide on cores " + std::to_string(first) + " to " + std::to_string(last);
  };
  for (int k = 1; k < n; k++) add(cores(0, k - 1), (1u << k) - 1);
  for (int k = 1; k < n; k++) add(cores(n - k, n - 1), all & ~((1u << (n - k)) - 1));
  add("wide on even cores", all & 0x55555555u);
  add("wide on odd cores", all & 0xaaaaaaaau);
  for (int c = 0; c < n; c++) add("wide on core " + std::to_string(c) + " alone", 1u << c);
  for (int c = 0; c < n; c++) add("address on core " + std::to_string(c) + " alone", all & ~(1u << c));
  add("wide on every core", all);
  return list;
}

void measure(const char* name, const Worst& worst, uint64_t target) {
  std::printf("MEASURE %s %llu cycles target %llu (%s)\n", name, (unsigned long long)worst.cycles,
              (unsigned long long)target, worst.where.empty() ? "none measured" : worst.where.c_str());
  std::fflush(stdout);
}

}  // namespace

GCR_TEST(fence_all_cores_worst, "every core offers a FENCE in one cycle, all by address and mixed with ASID-wide ones, with and without six walks in flight; worst acceptance-to-done against 32 and 80") {
  start(h);
  fixed_memory(h, 200, true);
  h.axi.latency_min = 150;

  // every key drawn before the first operation
  Registers registers(h);
  registers.sync_keys_from_entropy();
  uint32_t status = registers.expect(kRegKeyStatus, "KEY_STATUS before the fences");
  uint32_t every_key = (uint32_t)((1ull << Point::ndomains) - 1);
  if ((status & GCR_KEY_STATUS_VALID_MASK) != every_key) {
    h.fail("KEY_STATUS %08x before the fences, every one of %d keys expected", status, Point::ndomains);
    return;
  }

  Bench bench(h);
  int repeats = (int)plusarg_number("repeats", 1);
  bool every_walk_mix = plusarg_number("walks", 0) != 0;
  bool with_invals = plusarg_number("invals", 1) != 0;
  Figures alone, mixed, invals;
  auto run = [&](Round round, Figures& figures) { return bench.run(round, figures); };

  // every core by address, with no walk and then with walks in flight
  for (int repeat = 0; repeat < repeats; repeat++) {
    for (Walks walks : {Walks::None, Walks::Unmatched, Walks::Matched, Walks::Half}) {
      for (bool domain_only : {false, true}) {
        Round round;
        round.pattern = "address on every core";
        round.walks = walks;
        round.domain_only = domain_only;
        if (!run(round, alone)) return;
      }
    }
  }

  // address and ASID-wide mixed, with walks in flight (restarted and not in one round,
  // or each kind alone with +walks=1)
  std::vector<Walks> mix_walks = {Walks::Half};
  if (every_walk_mix) mix_walks = {Walks::Unmatched, Walks::Matched, Walks::Half};
  for (const auto& mix : mixes()) {
    for (Walks walks : mix_walks) {
      for (bool domain_only : {false, true}) {
        Round round;
        round.pattern = mix.first;
        round.wide = mix.second;
        round.walks = walks;
        round.domain_only = domain_only;
        if (!run(round, mixed)) return;
      }
    }
  }

  // the same as INVALs, each completed by an ORDER of its core
  if (with_invals) {
    std::vector<std::pair<std::string, unsigned>> list = mixes();
    list.insert(list.begin(), {"address on every core", 0u});
    for (const auto& mix : list) {
      Round round;
      round.pattern = mix.first;
      round.wide = mix.second;
      round.walks = Walks::Half;
      round.op = kOpInval;
      if (!run(round, invals)) return;
    }
  }

  measure("fence_all_cores_addr_alone", alone.address, kAddressTarget);
  measure("fence_all_cores_addr_mixed", mixed.address, kAddressTarget);
  measure("fence_all_cores_wide_mixed", mixed.wide, kWideTarget);
  if (with_invals) {
    std::printf("MEASURE fence_all_cores_inval_addr %llu cycles to the ORDER's done (%s)\n",
                (unsigned long long)invals.address.cycles, invals.address.where.c_str());
    std::printf("MEASURE fence_all_cores_inval_wide %llu cycles to the ORDER's done (%s)\n",
                (unsigned long long)invals.wide.cycles, invals.wide.where.c_str());
  }
  Worst address = alone.address.cycles >= mixed.address.cycles ? alone.address : mixed.address;
  h.note("worst address FENCE %llu cycles (%s)", (unsigned long long)address.cycles, address.where.c_str());
  h.note("worst wide FENCE %llu cycles (%s)", (unsigned long long)mixed.wide.cycles, mixed.wide.where.c_str());
  if (address.cycles > kAddressTarget) {
    h.fail("address FENCE done %llu cycles after acceptance, target %llu (%s)", (unsigned long long)address.cycles,
           (unsigned long long)kAddressTarget, address.where.c_str());
  }
  if (mixed.wide.cycles > kWideTarget) {
    h.fail("ASID-wide FENCE done %llu cycles after acceptance, target %llu (%s)",
           (unsigned long long)mixed.wide.cycles, (unsigned long long)kWideTarget, mixed.wide.where.c_str());
  }
}
