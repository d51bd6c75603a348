#include <algorithm>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "apb.h"
#include "fence_support.h"
#include "harness.h"
#include "test_support.h"

using namespace gcr;

namespace {

constexpr int kRespExokay = 1;

constexpr uint64_t kHostLeaf = kGood | kRwx;

uint32_t read_counter(Registers& r, uint32_t domain, uint32_t kind) {
  r.settle();
  ApbResult result = r.apb.read(reg_count(domain, kind));
  if (!result.completed || result.error) {
    r.h.fail("counter %u of domain %u not readable", kind, domain);
    return 0;
  }
  return result.data;
}

Request enabled(Request request, bool adue, bool gadue) {
  request.adue = adue;
  request.gadue = gadue;
  return request;
}

std::string describe_writes(const std::vector<PteWrite>& writes) {
  std::string text;
  for (const PteWrite& write : writes) text += " [" + write.describe() + "]";
  return text.empty() ? " none" : text;
}

// one request with the memory words its walk can touch, taken before it is sent
struct Probe {
  std::string name;
  Request request;
  Outcome plan;
  std::map<uint64_t, uint64_t> before;
  int id = -1;
};

Probe make_probe(Harness& h, const std::string& name, const Request& request) {
  Probe probe;
  probe.name = name;
  probe.request = request;
  probe.plan = translate(request, h.memory, h.model);
  for (uint64_t address : probe.plan.reads) probe.before[address & ~7ull] = h.memory.read(address);
  std::map<uint64_t, uint64_t> written;
  for (const PteWrite& write : probe.plan.writes) {
    probe.before[write.address] = h.memory.read(write.address);
    uint64_t holds = written.count(write.address) ? written[write.address] : h.memory.read(write.address);
    if (write.old_value != holds) {
      h.fail("%s: the model plans a write over %s, the PTE holds %s", name.c_str(), hex(write.old_value).c_str(),
             hex(holds).c_str());
    }
    written[write.address] = write.new_value;
  }
  return probe;
}

// every word the walk read holds its old value or the model's planned write
void expect_memory(Harness& h, const Probe& probe) {
  std::map<uint64_t, uint64_t> expected = probe.before;
  for (const PteWrite& write : probe.plan.writes) expected[write.address] = write.new_value;
  for (const auto& word : expected) {
    uint64_t seen = h.memory.read(word.first);
    if (seen != word.second) {
      h.fail("%s: PTE at %s holds %s, expected %s (model writes:%s)", probe.name.c_str(),
             hex(word.first).c_str(), hex(seen).c_str(), hex(word.second).c_str(),
             describe_writes(probe.plan.writes).c_str());
    }
  }
}

// the writes from `first` on are the probes' planned writes, each once, in
// each probe's planned order, all answered EXOKAY
void expect_writes(Harness& h, size_t first, const std::vector<Probe>& probes, const char* what) {
  const std::vector<AxiWrite>& writes = h.axi.writes;
  std::vector<bool> used(writes.size(), false);
  for (const Probe& probe : probes) {
    size_t last = first;
    bool in_order = true;
    for (const PteWrite& write : probe.plan.writes) {
      size_t match = writes.size();
      for (size_t n = first; n < writes.size() && match == writes.size(); n++) {
        if (!used[n] && writes[n].address == write.address && writes[n].data == write.new_value) match = n;
      }
      if (match == writes.size()) {
        h.fail("%s, %s: planned write %s never seen", what, probe.name.c_str(), write.describe().c_str());
        continue;
      }
      used[match] = true;
      in_order = in_order && match >= last;
      last = match;
      if (writes[match].resp != kRespExokay) {
        h.fail("%s, %s: write of %s answered %d, expected EXOKAY", what, probe.name.c_str(),
               hex(write.address).c_str(), writes[match].resp);
      }
    }
    if (!in_order) {
      h.fail("%s, %s: writes not in the order of the translation algorithm:%s", what,
             probe.name.c_str(), describe_writes(probe.plan.writes).c_str());
    }
  }
  for (size_t n = first; n < writes.size(); n++) {
    if (used[n]) continue;
    h.fail("%s: write of %s to %s that no request needs", what, hex(writes[n].data).c_str(),
           hex(writes[n].address).c_str());
  }
}

// send the probes together, one per core and at most NCORES at once, and check
// responses (the harness), memory and writes
void run_probes(Harness& h, std::vector<Probe>& probes, const char* what, bool writes_allowed = true,
                int first_core = 0) {
  size_t first_write = h.axi.writes.size();
  uint64_t first_lock = h.axi.exclusive_reads;
  for (size_t n = 0; n < probes.size(); n++) {
    probes[n].id = h.submit((int)((first_core + n) % Point::ncores), probes[n].request);
  }
  h.drain(400000);
  h.run(8);
  for (Probe& probe : probes) {
    expect_done(h, probe.id, probe.name.c_str());
    expect_memory(h, probe);
    if (!writes_allowed && !probe.plan.writes.empty()) {
      h.fail("%s, %s: the model plans writes with both enables zero:%s", what, probe.name.c_str(),
             describe_writes(probe.plan.writes).c_str());
    }
  }
  expect_writes(h, first_write, probes, what);
  if (!writes_allowed && h.axi.exclusive_reads != first_lock) {
    h.fail("%s: %llu exclusive reads with both enables zero", what,
           (unsigned long long)(h.axi.exclusive_reads - first_lock));
  }
}

// where a case clears bits
enum Target { kFirstLeaf, kFinalG, kTableG, kLeafPageG, kEveryLeaf };

struct Shape {
  int target = kFirstLeaf;
  int level = 0;  // VS level of the table page, for kTableG
  uint64_t clear = 0;
  int access = kLoad;
  std::string name;
};

struct ModeCase {
  const char* name;
  int s1mode;
  int gmode;
  bool virt;
};

const ModeCase kModes[] = {
    {"sv39", kModeSv39, kModeBare, false},      {"sv48", kModeSv48, kModeBare, false},
    {"sv39/sv39x4", kModeSv39, kModeSv39, true}, {"sv48/sv48x4", kModeSv48, kModeSv48, true},
    {"sv39/bare", kModeSv39, kModeBare, true},   {"sv48/bare", kModeSv48, kModeBare, true},
    {"g sv39x4", kModeBare, kModeSv39, true},    {"g sv48x4", kModeBare, kModeSv48, true},
};

const char* access_name(int access) {
  static const char* names[] = {"fetch", "load", "store", "hlvx"};
  return names[access & 3];
}

std::vector<Shape> shapes_of(const ModeCase& mode) {
  std::vector<Shape> shapes;
  bool first_stage = mode.s1mode != kModeBare;
  bool g_stage = mode.gmode != kModeBare;
  auto add = [&](int target, int level, uint64_t clear, int access, const std::string& name) {
    Shape shape;
    shape.target = target;
    shape.level = level;
    shape.clear = clear;
    shape.access = access;
    shape.name = name + " " + access_name(access);
    shapes.push_back(shape);
  };
  for (int target : {kFirstLeaf, kFinalG}) {
    if (target == kFirstLeaf && !first_stage) continue;
    if (target == kFinalG && (!g_stage || !first_stage)) continue;
    const char* where = target == kFirstLeaf ? (first_stage ? "leaf" : "g leaf") : "final g leaf";
    for (int access : {kFetch, kLoad, kHlvx, kStore}) {
      add(target, 0, kPteA | kPteD, access, std::string(where) + " A=0");
    }
    add(target, 0, kPteD, kStore, std::string(where) + " D=0");
  }
  if (!first_stage) {
    for (int access : {kFetch, kLoad, kHlvx, kStore}) add(kFirstLeaf, 0, kPteA | kPteD, access, "g leaf A=0");
    add(kFirstLeaf, 0, kPteD, kStore, "g leaf D=0");
  }
  if (first_stage && g_stage) {
    int levels = mode.s1mode == kModeSv48 ? 4 : 3;
    for (int level = levels - 1; level >= 0; level--) {
      add(kTableG, level, kPteA | kPteD, level & 1 ? kStore : kLoad,
          "g leaf of the level " + std::to_string(level) + " table page A=0");
    }
    for (int access : {kLoad, kStore}) {
      add(kLeafPageG, 0, kPteW, access, "vs leaf A=0, its page's g leaf W=0");
      add(kLeafPageG, 0, kPteD, access, "vs leaf A=0, its page's g leaf D=0");
    }
    for (int access : {kFetch, kLoad, kHlvx, kStore}) {
      add(kEveryLeaf, 0, kPteA | kPteD, access, "every leaf and table page g leaf A=0 D=0");
    }
  }
  return shapes;
}

void clear_bits(Harness& h, uint64_t address, uint64_t bits) {
  if (!address) {
    h.fail("stimulus: no PTE to clear bits in");
    return;
  }
  h.memory.write(address, h.memory.read(address) & ~bits, h.now);
}

// a fresh context and page shaped by `shape`; returns the request's address
uint64_t build_case(Harness& h, World& world, Context& context, const Shape& shape) {
  uint64_t va;
  uint64_t gpa = 0;
  if (context.s1mode == kModeBare) {
    va = world.fresh_va(context, 0);
    world.map(context, va, 0, world.fresh_ppn(0), kGuestLeaf);
  } else if (context.guest >= 0) {
    va = world.map_two_stage(context, kHostLeaf, kGuestLeaf);
    gpa = pte_ppn(h.memory.read(world.pte_address(context, va, 0))) << 12;
  } else {
    va = world.fresh_va(context, 0);
    world.map(context, va, 0, world.fresh_ppn(0), kHostLeaf);
  }
  uint64_t first_leaf = world.pte_address(context, va, 0);
  switch (shape.target) {
    case kFirstLeaf: clear_bits(h, first_leaf, shape.clear); break;
    case kFinalG: clear_bits(h, h.tables.pte_address(context.g, gpa, 0, false), shape.clear); break;
    case kTableG:
    case kLeafPageG: {
      uint64_t table = world.guest_builder(context).pte_gpa(context.s1, va, shape.level, false);
      clear_bits(h, h.tables.pte_address(context.g, table & ~0xfffull, 0, false), shape.clear);
      if (shape.target == kLeafPageG) clear_bits(h, first_leaf, kPteA | kPteD);
      break;
    }
    case kEveryLeaf: {
      int levels = context.s1mode == kModeSv48 ? 4 : 3;
      for (int level = 0; level < levels; level++) {
        uint64_t table = world.guest_builder(context).pte_gpa(context.s1, va, level, false);
        clear_bits(h, h.tables.pte_address(context.g, table & ~0xfffull, 0, false), shape.clear);
      }
      clear_bits(h, first_leaf, shape.clear);
      clear_bits(h, h.tables.pte_address(context.g, gpa, 0, false), shape.clear);
      break;
    }
  }
  return va;
}

Context fresh_context(World& world, uint32_t domain, const ModeCase& mode) {
  if (!mode.virt) return world.single(domain, mode.s1mode);
  return world.guest(domain, mode.s1mode, mode.gmode);
}

// every shape of every mode under the given enable combinations
void sweep_modes(Harness& h, const std::vector<std::pair<bool, bool>>& enables,
                 bool writes_allowed, int& cases) {
  World world(h);
  for (const ModeCase& mode : kModes) {
    for (const auto& enable : enables) {
      std::vector<Probe> batch;
      char what[96];
      std::snprintf(what, sizeof(what), "%s adue %d gadue %d", mode.name, (int)enable.first,
                    (int)enable.second);
      for (const Shape& shape : shapes_of(mode)) {
        uint32_t domain = (uint32_t)(cases % Point::ndomains);
        Context context = fresh_context(world, domain, mode);
        uint64_t va = build_case(h, world, context, shape);
        Request request = make_request(context, va + 8 * (h.random() % 512), shape.access);
        batch.push_back(make_probe(h, std::string(what) + ": " + shape.name,
                                   enabled(request, enable.first, enable.second)));
        cases++;
        if ((int)batch.size() == Point::ncores) {
          run_probes(h, batch, what, writes_allowed);
          batch.clear();
        }
      }
      if (!batch.empty()) run_probes(h, batch, what, writes_allowed);
      if (h.failure_count() > 40) return;
    }
  }
}

}  // namespace

GCR_TEST(svadu_modes, "hardware A/D update in every mode and enable combination: A clear on fetch, load, HLVX and store, D clear on store, G leaves of table pages and of the VS leaf's page; responses, port writes and memory against the model") {
  start(h);
  fixed_memory(h, 12, false);
  int cases = 0;
  sweep_modes(h, {{false, false}, {true, false}, {false, true}, {true, true}}, true, cases);
  uint64_t written = h.writes_landed();
  h.note("%d cases, %llu A/D writes, %llu exclusive reads", cases, (unsigned long long)written,
         (unsigned long long)h.axi.exclusive_reads);
  if (written == 0) h.fail("stimulus: no A/D write in the whole sweep");
}

GCR_TEST(svadu_zero, "both enables zero on tables with A or D clear at every leaf kind: release 1.1 faults, no exclusive read, no AXI write and no A/D counter event") {
  start(h);
  Registers r(h);
  h.axi.latency_min = 20;
  h.axi.latency_max = 80;
  uint64_t aw_cycles = 0;
  h.on_cycle = [&] { aw_cycles += h.top->m_axi_awvalid || h.top->m_axi_wvalid; };
  int cases = 0;
  sweep_modes(h, {{false, false}}, false, cases);
  h.on_cycle = nullptr;
  int faults = 0;
  for (const Completion& c : h.completions()) faults += c.done && c.seen.fault;
  h.note("%d cases, %d faults", cases, faults);
  if (faults == 0) h.fail("stimulus: no fault from a clear A or D");
  if (aw_cycles || !h.axi.writes.empty()) {
    h.fail("AW or W valid in %llu cycles, %zu writes, with both enables zero", (unsigned long long)aw_cycles,
           h.axi.writes.size());
  }
  for (int d = 0; d < Point::ndomains; d++) {
    for (uint32_t kind : {kCountAdWrite, kCountAdRetry}) {
      uint32_t count = read_counter(r, d, kind);
      if (count) h.fail("domain %d: counter %u reads %u with both enables zero", d, kind, count);
    }
  }
}

GCR_TEST(svadu_newest_fill, "a D=0 entry in the L1, the set array and the superpage array, then a store under ADUE: the D=1 fill replaces it and the next store hits without a walk") {
  start(h);
  Registers r(h);
  World world(h);
  fixed_memory(h, 30, false);
  uint32_t domain = 1 % Point::ndomains;
  Context context = world.single(domain, kModeSv39);
  int core = 0;

  // the L2 cases fill the L2 from an instruction TLB and store from two data TLBs
  // that never held the page; a domain flush would empty the L2 as well
  struct Where {
    const char* name;
    int level;
    bool l2;
  };
  const Where places[] = {{"L1", 0, false}, {"set array", 0, true}, {"superpage array", 1, true}};
  for (const Where& where : places) {
    for (int round = 0; round < 3; round++) {
      uint64_t va = world.fresh_va(context, where.level);
      world.map(context, va, where.level, world.fresh_ppn(where.level), kPteV | kPteA | kRwx);
      uint64_t leaf = world.pte_address(context, va, where.level);
      int other = where.l2 ? (core + 1) % Point::ncores : core;
      auto access = [&](int on, uint64_t offset, int type) {
        return issue(h, on, enabled(make_request(context, va + offset, type), true, false));
      };
      char what[128];
      std::snprintf(what, sizeof(what), "%s round %d", where.name, round);

      expect_latency(h, access(core, 0x10, where.l2 ? kFetch : kLoad), 8, 20000, "first access walks");
      size_t writes_before = h.axi.writes.size();
      uint32_t hits = read_counter(r, domain, kCountL2Hit);
      Probe store = make_probe(h, what, enabled(make_request(context, va + 0x40, kStore), true, false));
      store.id = issue(h, other, store.request);
      expect_memory(h, store);
      uint32_t store_hits = read_counter(r, domain, kCountL2Hit) - hits;
      if (where.l2 && store_hits != 1) h.fail("%s: the store to the D=0 entry had %u L2 hits, expected 1", what, store_hits);
      if (h.axi.writes.size() != writes_before + 1) {
        h.fail("%s: %zu writes for the store to a D=0 page, expected 1", what, h.axi.writes.size() - writes_before);
      }
      if (!(h.memory.read(leaf) & kPteD)) h.fail("%s: D not set in memory after the store", what);

      uint32_t walks = read_counter(r, domain, kCountWalk);
      hits = read_counter(r, domain, kCountL2Hit);
      int next = access(core, 0x80, kStore);
      uint32_t walks_after = read_counter(r, domain, kCountWalk);
      uint32_t hits_after = read_counter(r, domain, kCountL2Hit);
      std::snprintf(what, sizeof(what), "%s round %d: store after the D=1 fill hits", where.name, round);
      uint64_t hit = where.l2 ? 7 : 1;
      expect_latency(h, next, hit, hit, what);
      if (walks_after != walks) {
        h.fail("%s: %u walks, expected none (%u L2 hits)", what, walks_after - walks, hits_after - hits);
      }
      if (h.axi.writes.size() != writes_before + 1) h.fail("%s: wrote again", what);
      core = (core + 1) % Point::ncores;
    }
  }

  // a store hits an L1 entry whose G-stage leaf has D clear; GADUE lets the forced walk set it
  const ModeCase guests[] = {kModes[2], kModes[3]};
  for (const ModeCase& mode : guests) {
    Context guest = world.guest(domain, mode.s1mode, mode.gmode);
    uint64_t va = world.map_two_stage(guest, kHostLeaf, kGuestLeaf & ~kPteD);
    uint64_t gpa = pte_ppn(h.memory.read(world.pte_address(guest, va, 0))) << 12;
    uint64_t g_leaf = h.tables.pte_address(guest.g, gpa, 0, false);
    bool adue = mode.s1mode == kModeSv39;
    char what[128];
    std::snprintf(what, sizeof(what), "%s, g leaf D=0 under an L1 entry", mode.name);

    issue(h, core, enabled(make_request(guest, va + 0x20, kLoad), adue, true));
    int again = issue(h, core, enabled(make_request(guest, va + 0x28, kLoad), adue, true));
    expect_latency(h, again, 1, 1, "stimulus: the load's fill hits the L1");
    uint64_t load_hit = h.completion(again).accept;

    size_t writes_before = h.axi.writes.size();
    uint32_t walks = read_counter(r, domain, kCountWalk);
    uint32_t hits = read_counter(r, domain, kCountL2Hit);
    Probe store = make_probe(h, what, enabled(make_request(guest, va + 0x40, kStore), adue, true));
    if (store.plan.fault || store.plan.writes.size() != 1 || store.plan.writes[0].address != g_leaf ||
        store.plan.writes[0].stage != kStageG || !(store.plan.writes[0].new_value & kPteD)) {
      h.fail("%s: stimulus: the model plans%s, expected D set in the g leaf %s alone", what,
             describe_writes(store.plan.writes).c_str(), hex(g_leaf).c_str());
    }
    store.id = issue(h, core, store.request);
    expect_done(h, store.id, what);
    expect_memory(h, store);
    uint32_t store_walks = read_counter(r, domain, kCountWalk) - walks;
    uint32_t store_hits = read_counter(r, domain, kCountL2Hit) - hits;
    if (store_walks != 1 || store_hits != 0) {
      h.fail("%s: the store took %u walks and %u L2 hits, expected the one forced walk", what, store_walks,
             store_hits);
    }
    if (h.axi.writes.size() != writes_before + 1) {
      h.fail("%s: %zu writes for the store, expected 1", what, h.axi.writes.size() - writes_before);
    } else {
      const AxiWrite& write = h.axi.writes[writes_before];
      if (write.address == g_leaf && (write.data & kPteD) && write.resp == kRespExokay &&
          store_walks == 1 && store_hits == 0) {
        h.note("gstage D hit case, %s: load hit the L1 at cycle %llu, the store accepted at %llu hit the L1 and "
               "was re-sent, g leaf D set at %llu (B at %llu), response at %llu",
               mode.name, (unsigned long long)load_hit, (unsigned long long)h.completion(store.id).accept,
               (unsigned long long)write.accept, (unsigned long long)write.returned,
               (unsigned long long)h.completion(store.id).respond);
      } else {
        h.fail("%s: write of %s to %s answered %d, expected D set in the g leaf %s", what, hex(write.data).c_str(),
               hex(write.address).c_str(), write.resp, hex(g_leaf).c_str());
      }
    }

    walks = read_counter(r, domain, kCountWalk);
    int next = issue(h, core, enabled(make_request(guest, va + 0x80, kStore), adue, true));
    std::snprintf(what, sizeof(what), "%s: store after the D=1 fill hits", mode.name);
    expect_latency(h, next, 1, 1, what);
    uint32_t walks_after = read_counter(r, domain, kCountWalk);
    if (walks_after != walks) h.fail("%s: %u walks, expected none", what, walks_after - walks);
    if (h.axi.writes.size() != writes_before + 1) h.fail("%s: wrote again", what);
    core = (core + 1) % Point::ncores;
  }
}

GCR_TEST(svadu_napot, "64 KiB NAPOT ranges with A or D clear at S, G and VS over G: only the walked PTE is written and the 64 KiB entry then serves the other fifteen pages without a walk") {
  start(h);
  Registers r(h);
  World world(h);
  fixed_memory(h, 20, false);
  uint32_t domain = 2 % Point::ndomains;
  int core = 0;
  for (int kind : {kKindS, kKindG, kKindVS}) {
    for (int round = 0; round < 4; round++) {
      bool d_only = round & 1;
      int access = d_only ? kStore : (round & 2 ? kLoad : kFetch);
      Context context = kind == kKindS   ? world.single(domain, round & 2 ? kModeSv48 : kModeSv39)
                        : kind == kKindG ? world.guest(domain, kModeBare, round & 2 ? kModeSv48 : kModeSv39)
                                         : world.guest(domain, kModeSv39, kModeSv39);
      uint64_t clear = d_only ? kPteD : kPteA | kPteD;
      uint64_t va;
      uint64_t flags = kind == kKindS ? kHostLeaf : kGuestLeaf;
      if (kind == kKindVS) {
        va = world.map_two_stage_napot(context, (kHostLeaf | kPteU) & ~clear, kGuestLeaf, true, true);
      } else {
        va = world.fresh_napot_va(context);
        world.map_napot(context, va, world.fresh_napot_ppn(), flags & ~clear);
      }
      std::vector<uint64_t> ptes, values;
      for (int page = 0; page < 16; page++) {
        ptes.push_back(world.pte_address(context, va + page * kPageBytes, 0));
        values.push_back(h.memory.read(ptes.back()));
      }
      int walked = (int)(h.random() % 16);
      bool adue = kind != kKindG;
      Request request = enabled(make_request(context, va + walked * kPageBytes + 0x18, access,
                                             kind == kKindVS ? kPrivU : kPrivS),
                                adue, !adue);
      char what[96];
      std::snprintf(what, sizeof(what), "%s round %d, page %d", kind == kKindS ? "S" : kind == kKindG ? "G" : "VS", round,
                    walked);
      std::vector<Probe> probes{make_probe(h, what, request)};
      if (probes[0].plan.writes.size() != 1 || probes[0].plan.writes[0].address != ptes[walked]) {
        h.fail("%s: the model plans%s, expected one write of the walked PTE %s", what,
               describe_writes(probes[0].plan.writes).c_str(), hex(ptes[walked]).c_str());
      }
      run_probes(h, probes, what, true, core);
      for (int page = 0; page < 16; page++) {
        if (page != walked && h.memory.read(ptes[page]) != values[page]) {
          h.fail("%s: PTE of page %d changed to %s", what, page, hex(h.memory.read(ptes[page])).c_str());
        }
      }

      size_t writes_before = h.axi.writes.size();
      uint32_t walks = read_counter(r, domain, kCountWalk);
      std::vector<int> others;
      for (int page = 0; page < 16; page++) {
        if (page == walked) continue;
        Request other = request;
        other.va = va + page * kPageBytes + 8 * (h.random() % 512);
        others.push_back(issue(h, core, other));
      }
      uint32_t walks_after = read_counter(r, domain, kCountWalk);
      for (int id : others) expect_latency(h, id, 1, 1, "another page of the updated range hits the L1");
      if (walks_after != walks) h.fail("%s: %u walks for the other fifteen pages, expected none", what, walks_after - walks);
      if (h.axi.writes.size() != writes_before) h.fail("%s: %zu writes for the other fifteen pages", what, h.axi.writes.size() - writes_before);
      core = (core + 1) % Point::ncores;
    }
  }
}

GCR_TEST(svadu_bus_errors, "A/D updates that meet a region without exclusive support, an RRESP error on the exclusive read or a BRESP error: access fault for the access type, the PTE not written") {
  start(h);
  fixed_memory(h, 16, false);
  World world(h);
  enum Error { kNoExclusive, kReadSlverr, kReadDecerr, kWriteSlverr, kWriteDecerr, kErrorKinds };
  static const char* error_names[] = {"no exclusive support", "exclusive read SLVERR", "exclusive read DECERR",
                                      "BRESP SLVERR", "BRESP DECERR"};
  const ModeCase modes[] = {kModes[0], kModes[3], kModes[2], kModes[6]};
  int cases = 0, faults = 0;
  for (const ModeCase& mode : modes) {
    for (int error = 0; error < kErrorKinds; error++) {
      for (int access : {kFetch, kLoad, kStore}) {
        // the first write of the plan meets the error; two-stage plans start at a G leaf
        Shape shape;
        shape.target = kFirstLeaf;
        shape.clear = access == kStore && (cases & 1) ? kPteD : kPteA | kPteD;
        if (mode.virt && mode.s1mode != kModeBare && (cases & 2)) {
          shape.target = kTableG;
          shape.level = 0;
          shape.clear = kPteA | kPteD;
        }
        Context context = fresh_context(world, (uint32_t)(cases % Point::ndomains), mode);
        uint64_t va = build_case(h, world, context, shape);
        Request request = enabled(make_request(context, va + 0x30, access), true, true);
        char name[160];
        std::snprintf(name, sizeof(name), "%s, %s, %s, %s", mode.name, error_names[error], access_name(access),
                      shape.target == kTableG ? "table page g leaf A=0" : "leaf clean");
        Probe probe = make_probe(h, name, request);
        if (probe.plan.writes.empty()) {
          h.fail("%s: stimulus: the model plans no write", name);
          continue;
        }
        uint64_t target = probe.plan.writes[0].address;
        switch (error) {
          case kNoExclusive: h.no_exclusive_support(target, target + 7); break;
          case kReadSlverr: h.axi.exclusive_read_error[target] = kRespSlverr; break;
          case kReadDecerr: h.axi.exclusive_read_error[target] = kRespDecerr; break;
          case kWriteSlverr: h.axi.write_error[target] = kRespSlverr; break;
          case kWriteDecerr: h.axi.write_error[target] = kRespDecerr; break;
        }
        if (h.faulting_write(probe.plan) != 0) h.fail("%s: stimulus: the error is not on the first write", name);
        size_t first_write = h.axi.writes.size();
        probe.id = issue(h, cases % Point::ncores, request);
        h.run(8);
        cases++;
        const Completion& c = h.completion(probe.id);
        if (!c.done) continue;
        faults += c.seen.fault;
        if (!c.seen.fault || c.seen.cause != cause_for(access, kAccessFault)) {
          h.fail("%s: response %s, expected an access fault with cause %u", name, c.seen.describe().c_str(),
                 cause_for(access, kAccessFault));
        }
        for (const auto& word : probe.before) {
          if (h.memory.read(word.first) != word.second) {
            h.fail("%s: PTE at %s changed from %s to %s", name, hex(word.first).c_str(), hex(word.second).c_str(),
                   hex(h.memory.read(word.first)).c_str());
          }
        }
        int attempts = 0;
        for (size_t n = first_write; n < h.axi.writes.size(); n++) {
          const AxiWrite& write = h.axi.writes[n];
          if (write.address != target || write.resp == kRespExokay) {
            h.fail("%s: write of %s to %s answered %d", name, hex(write.data).c_str(), hex(write.address).c_str(),
                   write.resp);
          }
          attempts++;
        }
        int expected = error >= kWriteSlverr ? 1 : 0;
        if (attempts != expected) h.fail("%s: %d write attempts, expected %d", name, attempts, expected);
      }
    }
  }
  h.note("%d cases, %d access faults", cases, faults);
}
