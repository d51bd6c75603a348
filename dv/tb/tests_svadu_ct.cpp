#include <algorithm>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "apb.h"
#include "harness.h"
#include "test_support.h"

using namespace gcr;

namespace {

constexpr uint64_t kHostLeaf = kGood | kRwx;

// worst time of one read or write of the tests (200 cycles and handshake
// stalls), and room for the queueing and the pipeline
constexpr uint32_t kWorstAccess = 224;
constexpr uint32_t kQueueing = 96;

int stage_levels(int mode) { return mode == kModeSv48 ? 4 : 3; }

struct ModeCase {
  const char* name;
  int s1mode;
  int gmode;
  bool virt;
};

const ModeCase kModes[] = {
    {"sv39", kModeSv39, kModeBare, false},      {"sv48", kModeSv48, kModeBare, false},
    {"g_sv39x4", kModeBare, kModeSv39, true},    {"g_sv48x4", kModeBare, kModeSv48, true},
    {"sv39_bare", kModeSv39, kModeBare, true},   {"sv39_sv39x4", kModeSv39, kModeSv39, true},
    {"sv48_sv48x4", kModeSv48, kModeSv48, true},
};

bool two_stage(const ModeCase& mode) { return mode.s1mode != kModeBare && mode.gmode != kModeBare; }

// the full read count of the mode, and the most exclusive pairs a walk can need:
// one for a single stage; for two stages the G leaf of each VS table page, D of
// the leaf's page, the VS leaf and the final G leaf
int full_reads(const ModeCase& mode) {
  if (mode.s1mode == kModeBare) return stage_levels(mode.gmode);
  if (!two_stage(mode)) return stage_levels(mode.s1mode);
  int first = stage_levels(mode.s1mode);
  int g = stage_levels(mode.gmode);
  return first * (g + 1) + g;
}

int most_pairs(const ModeCase& mode) { return two_stage(mode) ? stage_levels(mode.s1mode) + 3 : 1; }

uint32_t deadline_of(const ModeCase& mode) {
  return (uint32_t)(full_reads(mode) + 2 * most_pairs(mode)) * kWorstAccess + kQueueing;
}

// a VA that shares the top `shared` levels of its tree with `base`
uint64_t place(Harness& h, int levels, uint64_t base, int shared, bool g_tree) {
  uint64_t va = 0;
  for (int level = levels - 1; level >= 0; level--) {
    uint64_t index = h.random() & 0x1ff;
    if (level == levels - 1) index &= g_tree ? 0x7ff : 0xff;
    if (g_tree && level == levels - 1) index |= 0x100;
    int depth = levels - 1 - level;
    uint64_t base_index = (base >> (12 + 9 * level)) & (g_tree && level == levels - 1 ? 0x7ff : 0x1ff);
    if (depth < shared) index = base_index;
    if (depth == shared && shared > 0) index = base_index ^ (1 + h.random() % 255);
    va |= index << (12 + 9 * level);
  }
  return va;
}

enum State { kAllSet, kLeafAClear, kLeafDClear, kFinalGClear, kAllClear };

const char* state_name(int state) {
  static const char* names[] = {"A and D set", "leaf A=0", "leaf D=0", "final G leaf A=0 D=0", "every leaf A=0 D=0"};
  return names[state];
}

std::vector<int> states_of(const ModeCase& mode) {
  if (two_stage(mode)) return {kAllSet, kLeafAClear, kLeafDClear, kFinalGClear, kAllClear};
  return {kAllSet, kLeafAClear, kLeafDClear};
}

void clear_bits(Harness& h, uint64_t address, uint64_t bits) {
  if (!address) {
    h.fail("stimulus: no PTE to clear bits in");
    return;
  }
  h.memory.write(address, h.memory.read(address) & ~bits, h.now);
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
  int64_t value() const { return count ? high - low : 0; }
};

class Sweep {
 public:
  Sweep(Harness& harness, Registers& registers, World& world) : h(harness), r(registers), world_(world) {}

  void run(const ModeCase& mode, uint32_t domain) {
    const int latencies[][2] = {{40, 40}, {200, 200}, {40, 200}};
    bool g_tree = mode.s1mode == kModeBare;
    int levels = stage_levels(g_tree ? mode.gmode : mode.s1mode);
    uint32_t deadline = deadline_of(mode);
    r.set_ct(domain, true, deadline);
    Spread spread;
    // every state meets every hit pattern, under each memory latency in turn; the
    // state with the most writes walks from an empty walk cache at the slowest
    std::vector<int> states = states_of(mode);
    int turn = 0;
    for (int state : states) {
      turn++;
      Context context = mode.virt ? world_.guest(domain, mode.s1mode, mode.gmode) : world_.single(domain, mode.s1mode);
      uint64_t base = place(h, levels, 0, 0, g_tree);
      for (int shared = 0; shared < levels; shared++) {
        const int* latency = latencies[state == states.back() && shared == 0 ? 1 : (turn + shared) % 3];
        h.axi.latency_min = latency[0];
        h.axi.latency_max = latency[1];
        uint64_t va = shared == 0 ? base : place(h, levels, base, shared, g_tree);
        char what[160];
        std::snprintf(what, sizeof(what), "%s, memory %d-%d, %s, top %d levels shared", mode.name, latency[0],
                      latency[1], state_name(state), shared);
        walk(context, va, state, shared, deadline, spread, what);
      }
    }
    r.set_ct(domain, false, 0);
    std::printf("MEASURE svadu_ct_spread_%s %lld cycles over %d walks (target 0), deadline %u\n", mode.name,
                (long long)spread.value(), spread.count, deadline);
    if (spread.count) {
      total.add(spread.low);
      total.add(spread.high);
    }
  }

  Spread total;

 private:
  void walk(Context& context, uint64_t va, int state, int shared, uint32_t deadline, Spread& spread,
            const char* what) {
    bool g_tree = context.s1mode == kModeBare;
    bool stages = context.s1mode != kModeBare && context.gmode != kModeBare;
    world_.reserve(context, va, 0);
    uint64_t gpa = 0;
    if (stages) {
      uint64_t gppn = world_.fresh_gppn(context, 0);
      world_.map(context, va, 0, gppn, kHostLeaf);
      world_.map_g(context, gppn << 12, 0, world_.fresh_ppn(0), kGuestLeaf);
      gpa = gppn << 12;
    } else {
      world_.map(context, va, 0, world_.fresh_ppn(0), g_tree ? kGuestLeaf : kHostLeaf);
    }
    uint64_t leaf = world_.pte_address(context, va, 0);
    uint64_t final_g = stages ? h.tables.pte_address(context.g, gpa, 0, false) : 0;
    int access = kLoad;
    switch (state) {
      case kLeafAClear: clear_bits(h, leaf, kPteA | kPteD); break;
      case kLeafDClear:
        clear_bits(h, leaf, kPteD);
        access = kStore;
        break;
      case kFinalGClear:
        clear_bits(h, final_g, kPteA | kPteD);
        access = kStore;
        break;
      case kAllClear: {
        // only table pages new to this walk, which no walk cache can hold
        int levels = stage_levels(context.s1mode);
        for (int level = levels - 2 - shared; level >= 0; level--) {
          uint64_t table = world_.guest_builder(context).pte_gpa(context.s1, va, level, false);
          clear_bits(h, h.tables.pte_address(context.g, table & ~0xfffull, 0, false), kPteA | kPteD);
        }
        clear_bits(h, leaf, kPteA | kPteD);
        clear_bits(h, final_g, kPteA | kPteD);
        access = kStore;
        break;
      }
    }
    Request request = make_request(context, va + 8 * (h.random() % 512), access);
    request.adue = true;
    request.gadue = true;
    Outcome plan = translate(request, h.memory, h.model);
    if (state != kAllSet && plan.writes.empty()) h.fail("%s: stimulus: the model plans no write", what);
    if ((int)plan.writes.size() > most_pairs(ModeCase{"", context.s1mode, context.gmode, context.virt})) {
      h.fail("%s: the model plans %zu writes, more than the deadline covers", what, plan.writes.size());
    }

    size_t log_start = h.axi.log.size();
    size_t writes_start = h.axi.writes.size();
    int id = issue(h, core, request, deadline + 20000);
    const Completion& c = h.completion(id);
    if (!c.done) return;
    int64_t offset = (int64_t)c.latency() - (int64_t)deadline;
    spread.add(offset);
    if (offset != 0) {
      h.fail("%s: response %llu cycles after acceptance, deadline %u (%s)", what, (unsigned long long)c.latency(),
             deadline, c.request.describe().c_str());
    }

    int reads = 0, exclusive = 0;
    for (size_t n = log_start; n < h.axi.log.size(); n++) {
      if (h.axi.log[n].accept > c.respond) continue;
      if (h.axi.log[n].lock) {
        exclusive++;
      } else {
        reads++;
      }
    }
    int expected_reads = full_reads(ModeCase{"", context.s1mode, context.gmode, context.virt});
    if (reads != expected_reads || exclusive != (int)plan.writes.size()) {
      h.fail("%s: %d reads and %d exclusive reads, expected %d and %zu", what, reads, exclusive, expected_reads,
             plan.writes.size());
    }
    std::vector<std::pair<uint64_t, uint64_t>> seen;
    for (size_t n = writes_start; n < h.axi.writes.size(); n++) {
      seen.push_back({h.axi.writes[n].address, h.axi.writes[n].data});
    }
    std::vector<std::pair<uint64_t, uint64_t>> planned;
    std::map<uint64_t, uint64_t> last;
    for (const PteWrite& write : plan.writes) {
      planned.push_back({write.address, write.new_value});
      last[write.address] = write.new_value;
    }
    for (const auto& word : last) {
      if (h.memory.read(word.first) != word.second) {
        h.fail("%s: PTE at %s holds %s, the model wrote %s", what, hex(word.first).c_str(),
               hex(h.memory.read(word.first)).c_str(), hex(word.second).c_str());
      }
    }
    if (seen != planned) h.fail("%s: %zu writes, the model plans %zu in its order", what, seen.size(), planned.size());
    core = (core + 1) % Point::ncores;
  }

  Harness& h;
  Registers& r;
  World& world_;
  int core = 0;
};

}  // namespace

GCR_TEST(svadu_ct, "constant time with the enables set: response exactly at the deadline (n + 2p) L + Q across A/D states and walk-cache hit patterns, every mode, memory latency 40 to 200") {
  start(h);
  Registers r(h);
  World world(h);
  h.axi.keep_log = true;
  uint32_t domain = 1 % Point::ndomains;
  Sweep sweep(h, r, world);
  for (const ModeCase& mode : kModes) {
    sweep.run(mode, domain);
    if (h.failure_count() > 40) break;
  }
  std::printf("MEASURE svadu_ct_spread %lld target 0\n", (long long)sweep.total.value());
  if (sweep.total.count == 0) h.fail("no paced response measured");
  if (sweep.total.value() != 0) h.fail("constant-time spread %lld cycles, target 0", (long long)sweep.total.value());
  r.settle();
  r.expect(reg_count(domain, kCountOverrun), "no overrun within the deadline");
}
