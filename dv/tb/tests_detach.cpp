#include <algorithm>
#include <functional>
#include <random>
#include <cstdio>
#include <string>
#include <vector>

#include "apb.h"
#include "fence_support.h"
#include "harness.h"
#include "test_support.h"

using namespace gcr;

namespace {

constexpr uint64_t kGuestData = kGood | kRwx | kPteU;

// leaf flags of the old context, of the new one, and of the old tables once overwritten,
// so that each of the three gives another PA and another fault for some access
constexpr uint64_t kOldFlags = kGood | kRwx;
constexpr uint64_t kNewFlags = kGood | kPteR | kPteW;
constexpr uint64_t kOverFlags = kGood | kPteR | kPteX;

constexpr int kMemoryLatency = 30;
constexpr int kLeafOffsets = 13;

const int kModes[3] = {kModeSv39, kModeSv48, kModeSv57};

enum class Target { Satp, Vsatp, Hgatp };

const char* mode_name(int mode, bool g_stage) {
  switch (mode) {
    case kModeBare: return "Bare";
    case kModeSv39: return g_stage ? "Sv39x4" : "Sv39";
    case kModeSv48: return g_stage ? "Sv48x4" : "Sv48";
    case kModeSv57: return g_stage ? "Sv57x4" : "Sv57";
    default: return "?";
  }
}

// a page that both contexts map, and the PTEs that only the old context's walk of it reads
struct SwitchPage {
  uint64_t va = 0;    // VA, or GPA for kind G
  uint64_t gppn = 0;  // old guest page of a VS page
  std::vector<uint64_t> own_ptes;
  bool last_only = false;  // own_ptes holds the walk's last read only
  uint64_t last_read = 0;  // the old walk's last PTE
};

// software changes satp, vsatp or hgatp and keeps the ASID and VMID
struct Switch {
  Target target = Target::Satp;
  Context before;
  Context after;
  std::vector<SwitchPage> pages;
  std::string name;
};

// round-by-round evidence that the fence met each kind of work in flight
struct Sources {
  int walking = 0;   // a walk of the old context had read a PTE of its own before A and answered after A+1
  int queued = 0;    // a request accepted before A whose walk read nothing of its own until after A+1
  int resent = 0;    // lookups of the old context beyond one per request: a stale MSHR re-sent
  int raced = 0;     // a new-context request of a page accepted while the old walk of it was in flight
  int old_checked = 0;
  int new_checked = 0;
};

class Detach {
 public:
  explicit Detach(Harness& harness) : h(harness), world(harness), r(harness) {}

  Harness& h;
  World world;
  Registers r;
  Sources sources;
  OffsetTally offsets;
  OffsetTally leaf_offsets;

  // a 1 GiB aligned region per page, so that its PTEs at levels 0 to 2 are its own
  uint64_t fresh_page(Context& narrow, Context& other) {
    uint64_t region = world.fresh_va(narrow, 2);
    uint64_t va = region + ((h.random() % 512) << 21) + ((h.random() % 512) << 12);
    world.reserve(other, va, 0);
    return va;
  }

  Switch build_satp(uint32_t domain, int old_mode, int new_mode, int count) {
    Switch change;
    change.target = Target::Satp;
    change.before = world.single(domain, old_mode);
    change.after = world.single(domain, new_mode);
    change.after.asid = change.before.asid;
    bool old_narrow = mode_levels(old_mode) <= mode_levels(new_mode);
    Context& narrow = old_narrow ? change.before : change.after;
    Context& other = old_narrow ? change.after : change.before;
    for (int n = 0; n < count; n++) {
      SwitchPage page;
      page.va = fresh_page(narrow, other);
      world.map(change.before, page.va, 0, world.fresh_ppn(0), kOldFlags);
      world.map(change.after, page.va, 0, world.fresh_ppn(0), kNewFlags);
      for (int level = 0; level <= 2; level++) {
        page.own_ptes.push_back(world.pte_address(change.before, page.va, level));
      }
      page.last_read = page.own_ptes[0];
      change.pages.push_back(page);
    }
    change.name = std::string("satp ") + mode_name(old_mode, false) + " to " + mode_name(new_mode, false);
    return change;
  }

  Switch build_vsatp(uint32_t domain, int old_mode, int new_mode, int g_mode, int count) {
    Switch change;
    change.target = Target::Vsatp;
    change.before = world.guest(domain, old_mode, g_mode);
    change.after = world.guest_space(change.before, new_mode);
    change.after.asid = change.before.asid;
    bool old_narrow = mode_levels(old_mode) <= mode_levels(new_mode);
    Context& narrow = old_narrow ? change.before : change.after;
    Context& other = old_narrow ? change.after : change.before;
    for (int n = 0; n < count; n++) {
      SwitchPage page;
      page.va = fresh_page(narrow, other);
      page.gppn = world.fresh_gppn(change.before, 0);
      world.map_g(change.before, page.gppn << 12, 0, world.fresh_ppn(0), kGuestData);
      world.map(change.before, page.va, 0, page.gppn, kOldFlags);
      uint64_t gppn = world.fresh_gppn(change.after, 0);
      world.map_g(change.after, gppn << 12, 0, world.fresh_ppn(0), kGuestData);
      world.map(change.after, page.va, 0, gppn, kNewFlags);
      for (int level = 0; level <= 2; level++) {
        page.own_ptes.push_back(world.pte_address(change.before, page.va, level));
      }
      page.own_ptes.push_back(h.tables.pte_address(change.before.g, page.gppn << 12, 0, false));
      page.last_read = page.own_ptes.back();
      change.pages.push_back(page);
    }
    change.name = std::string("vsatp ") + mode_name(old_mode, false) + " to " +
                  mode_name(new_mode, false) + " over " + mode_name(g_mode, true);
    return change;
  }

  // the new G stage maps the guest's table pages where the old one does and every
  // data page elsewhere; kind G when vs_mode is Bare
  Switch build_hgatp(uint32_t domain, int vs_mode, int old_mode, int new_mode, int count) {
    Switch change;
    change.target = Target::Hgatp;
    change.before = world.guest(domain, vs_mode, old_mode);
    change.after = change.before;
    change.after.g = h.tables.new_space(new_mode, true);
    change.after.gmode = new_mode;
    bool kind_g = vs_mode == kModeBare;
    uint64_t g_flags = kGood | kPteR | kPteW | kPteU;
    for (int n = 0; n < count; n++) {
      SwitchPage page;
      if (kind_g) {
        bool old_narrow = mode_levels(old_mode) <= mode_levels(new_mode);
        Context& narrow = old_narrow ? change.before : change.after;
        Context& other = old_narrow ? change.after : change.before;
        page.va = fresh_page(narrow, other);
        world.map(change.before, page.va, 0, world.fresh_ppn(0), kGuestData);
        h.tables.map(change.after.g, page.va, 0, world.fresh_ppn(0), g_flags);
        for (int level = 0; level <= 2; level++) {
          page.own_ptes.push_back(h.tables.pte_address(change.before.g, page.va, level, false));
        }
      } else {
        // both walks read the same VS tables, so only the last G-stage leaf is the old walk's own
        page.va = world.fresh_va(change.before, 2);
        page.va += ((h.random() % 512) << 21) + ((h.random() % 512) << 12);
        page.gppn = world.fresh_gppn(change.before, 0);
        world.map(change.before, page.va, 0, page.gppn, kOldFlags);
        world.map_g(change.before, page.gppn << 12, 0, world.fresh_ppn(0), kGuestData);
        h.tables.map(change.after.g, page.gppn << 12, 0, world.fresh_ppn(0), g_flags);
        page.own_ptes.push_back(h.tables.pte_address(change.before.g, page.gppn << 12, 0, false));
        page.last_only = true;
      }
      page.last_read = page.own_ptes[0];
      change.pages.push_back(page);
    }
    if (!kind_g) {
      GuestBuilder& guest = world.guest_builder(change.before);
      uint64_t table_flags = kPteV | kPteR | kPteW | kPteU | kPteA | kPteD;
      for (uint64_t gppn = 0x800; guest.host_of_gppn(gppn); gppn++) {
        h.tables.map_exact(change.after.g, gppn << 12, 0, guest.host_of_gppn(gppn), table_flags);
      }
    }
    change.name = std::string("hgatp ") + mode_name(old_mode, true) + " to " +
                  mode_name(new_mode, true) + (kind_g ? ", kind G" : " under ") +
                  (kind_g ? "" : mode_name(vs_mode, false));
    return change;
  }

  FenceRequest switch_fence(const Switch& change, int pick) {
    FenceFilter filter;
    switch (change.target) {
      case Target::Satp:
        filter.asid = pick % 3 != 1;
        filter.domain_only = pick % 3 == 2;
        return fence_for(change.before, 0, filter);
      case Target::Vsatp:
        filter.asid = pick % 3 != 1;
        filter.vmid = true;
        filter.domain_only = pick % 3 == 2;
        return fence_of_type(kHfenceVvma, change.before, 0, filter);
      case Target::Hgatp:
      default:
        filter.vmid = pick % 3 != 1;
        filter.domain_only = pick % 3 == 2;
        return fence_of_type(kHfenceGvma, change.before, 0, filter);
    }
  }

  // the old tables get other PPNs and permissions once the fence is done
  void overwrite(Switch& change) {
    for (SwitchPage& page : change.pages) {
      switch (change.target) {
        case Target::Satp:
          scoped_write(h, world, change.before, page.va, 0,
                       make_pte(world.fresh_ppn(0), kOverFlags), true);
          break;
        case Target::Vsatp: {
          uint64_t gppn = world.fresh_gppn(change.before, 0);
          world.map_g(change.before, gppn << 12, 0, world.fresh_ppn(0), kGuestData);
          scoped_write(h, world, change.before, page.va, 0, make_pte(gppn, kOverFlags), true);
          break;
        }
        case Target::Hgatp: {
          uint64_t gpa = change.before.s1mode == kModeBare ? page.va : page.gppn << 12;
          scoped_write_g(h, world, change.before, gpa, 0,
                         make_pte(world.fresh_ppn(0), kOverFlags | kPteU));
          break;
        }
      }
    }
  }

  uint32_t counter(uint32_t domain, uint32_t kind) {
    r.settle();
    ApbResult result = r.apb.read(reg_count(domain, kind));
    if (!result.completed || result.error) h.fail("counter %u of domain %u not readable", kind, domain);
    return result.data;
  }

  static int access_of(int n) {
    static const int accesses[4] = {kLoad, kFetch, kStore, kLoad};
    return accesses[n & 3];
  }

  // one fence placement: old-context misses from every core, the fence, then
  // new-context requests of every page at done and again once all is quiet. The fence
  // is accepted `offset` cycles after the misses are presented or, with `leaf_offset` at
  // zero or more, that many cycles after the data beat of the first page's last PTE,
  // around the walk's handoff to the bank.
  void round(Switch& change, int pick, int slot, int offset, int leaf_offset, bool late_new) {
    uint32_t domain = change.before.domain;
    uint32_t lookups_before = 0, retries_before = 0;
    if (late_new) {
      lookups_before = counter(domain, kCountLookup);
      retries_before = counter(domain, kCountRetry);
    }
    h.axi.log.clear();
    h.axi.return_log.clear();
    // one data miss and one fetch miss per core at most, so that every L1 takes its
    // miss at once; the fetch misses left over join a page of another core
    uint64_t start = h.now + 2;
    std::vector<int> old_ids;
    std::vector<int> old_page;
    int pages = (int)change.pages.size();
    for (int place = 0; place < 2 * Point::ncores; place++) {
      bool fetch = place >= Point::ncores;
      int core = place % Point::ncores;
      int p = place < pages ? place : (core + 1) % pages;
      int access = fetch ? kFetch : (place & 1 ? kStore : kLoad);
      Request request = make_request(change.before, change.pages[p].va + 8 * (place & 31), access);
      old_ids.push_back(h.submit(core, request, start + (fetch ? 1 : 0)));
      old_page.push_back(p);
    }
    FenceRequest fence = switch_fence(change, pick);
    uint64_t when = start + offset;
    if (leaf_offset >= 0) {
      uint64_t data = wait_read_issued(h, change.pages[0].last_read, start);
      if (data == ~0ull) return;
      when = data + leaf_offset;
      offset = (int)(when - start);
    }
    int fence_id = h.submit_fence(Point::ncores - 1, fence, when);
    if (!wait_fence(h, fence_id)) return;
    const FenceRecord* record = h.fence_of(fence_id);
    uint64_t accept = record->accept;

    // nothing of the old context may be presented once the fence is in
    for (int id : old_ids) {
      const Completion& c = h.completion(id);
      if (!c.accepted || c.accept >= accept) {
        h.note("%s offset %d: an old-context request was accepted at %llu, not before the fence at %llu; "
               "the round is not counted", change.name.c_str(), offset,
               c.accepted ? (unsigned long long)c.accept : 0ull, (unsigned long long)accept);
        h.drain();
        return;
      }
    }
    if (leaf_offset >= 0) {
      leaf_offsets.add(leaf_offset);
    } else {
      offsets.add(slot);
    }

    overwrite(change);
    std::vector<int> new_ids;
    std::vector<int> new_page;
    auto issue_new = [&](int salt) {
      for (size_t p = 0; p < change.pages.size(); p++) {
        for (int k = 0; k < 2; k++) {
          int core = (int)((p + 2 * k + salt) % Point::ncores);
          Request request = make_request(change.after, change.pages[p].va + 0x200 + 8 * k,
                                         access_of((int)p + k + salt));
          new_ids.push_back(h.submit(core, request, h.now));
          new_page.push_back((int)p);
        }
      }
    };
    if (!late_new) issue_new(0);
    h.drain();
    if (late_new) {
      uint32_t lookups = counter(domain, kCountLookup) - lookups_before;
      uint32_t retries = counter(domain, kCountRetry) - retries_before;
      if (lookups > old_ids.size() + retries) sources.resent++;
      if (h.verbose) {
        h.note("%s offset %d: %u lookups and %u retries for %zu old-context requests",
               change.name.c_str(), offset, lookups, retries, old_ids.size());
      }
    }
    issue_new(1);
    h.drain();

    // responses
    for (int id : old_ids) {
      expect_done(h, id, "old-context request accepted before the fence");
      sources.old_checked += h.completion(id).done;
    }
    for (size_t k = 0; k < new_ids.size(); k++) {
      const Completion& c = h.completion(new_ids[k]);
      if (!c.done) {
        h.fail("%s offset %d: no response to a new-context request", change.name.c_str(), offset);
        continue;
      }
      sources.new_checked++;
      if (!is_current(h, new_ids[k])) {
        h.fail("%s offset %d (fence %s accepted %llu, done %llu): new-context request accepted %llu "
               "answered %s, the new tables give %s",
               change.name.c_str(), offset, describe(fence).c_str(), (unsigned long long)accept,
               (unsigned long long)record->raised, (unsigned long long)c.accept,
               c.seen.describe().c_str(), current_outcome(h, c.request).describe().c_str());
      }
    }

    // what the fence met, from the reads of each page's own PTEs
    for (size_t p = 0; p < change.pages.size(); p++) {
      const std::vector<uint64_t>& own = change.pages[p].own_ptes;
      uint64_t first_read = ~0ull, last_return = 0;
      bool read_before = false;
      for (const AxiRead& read : h.axi.return_log) {
        if (std::find(own.begin(), own.end(), read.address) == own.end()) continue;
        first_read = std::min(first_read, read.accept);
        last_return = std::max(last_return, read.returned);
        read_before = read_before || read.accept <= accept;
      }
      uint64_t answered = 0;
      bool early = false;
      for (size_t k = 0; k < old_ids.size(); k++) {
        if (old_page[k] != (int)p) continue;
        const Completion& c = h.completion(old_ids[k]);
        answered = std::max(answered, c.respond);
        early = early || c.accept < accept;
      }
      bool whole = !change.pages[p].last_only;
      if (whole && read_before && answered >= accept + 2) sources.walking++;
      if (whole && early && (first_read == ~0ull || first_read > accept + 1)) sources.queued++;
      for (size_t k = 0; k < new_ids.size(); k++) {
        const Completion& c = h.completion(new_ids[k]);
        if (new_page[k] == (int)p && c.accept <= last_return && c.accept > accept) {
          sources.raced++;
          break;
        }
      }
    }
  }

  void report(const char* name, int rounds, int slots) {
    h.note("%s: %d rounds, %d old-context and %d new-context responses checked; the fence met "
           "%d walking old-context walks, %d queued old-context misses and %d rounds with "
           "re-sent lookups, and %d new-context requests raced an old walk of their page",
           name, rounds, sources.old_checked, sources.new_checked, sources.walking, sources.queued,
           sources.resent, sources.raced);
    offsets.require(h, 0, slots - 1, (std::string(name) + " fence slot over the walks").c_str());
    leaf_offsets.require(h, 0, kLeafOffsets - 1,
                         (std::string(name) + " fence offset from a leaf's data beat").c_str());
    if (sources.old_checked == 0 || sources.new_checked == 0) h.fail("%s: no response checked", name);
    if (sources.walking == 0) h.fail("%s: stimulus: no fence met a walking walk of the old context", name);
    if (sources.queued == 0) h.fail("%s: stimulus: no fence met a queued miss of the old context", name);
    if (sources.resent == 0) h.fail("%s: stimulus: no stale MSHR re-sent its lookup", name);
    if (sources.raced == 0) {
      h.fail("%s: stimulus: no new-context request met an old-context walk of its page", name);
    }
  }
};

// more misses than walkers, within one data and one fetch miss per core
int pages_per_round() { return std::max(1, std::min(Point::nwalkers + 3, 2 * Point::ncores - 1)); }

// reads of one old-context walk, for the fence sweep: every PTE after `memory` cycles, and
// the misses that wait for a walker behind the others
int sweep_span(const Switch& change) {
  const Context& c = change.before;
  int first = c.s1mode == kModeBare ? 0 : mode_levels(c.s1mode);
  int g = c.virt && c.gmode != kModeBare ? mode_levels(c.gmode) : 0;
  int reads = !c.virt ? first : (first ? first * (g + 1) + g : g);
  int waves = (pages_per_round() + Point::nwalkers - 1) / Point::nwalkers;
  return reads * (kMemoryLatency + 4) * waves + 16;
}

void run_sweep(Harness& h, Detach& detach, const char* name,
               const std::function<Switch(int round)>& build) {
  fixed_memory(h, kMemoryLatency, false);
  // five switches in turn; even rounds place the fence at every slot of the walks,
  // odd rounds at every cycle from a leaf's data beat
  int rounds = (int)plusarg_number("rounds", 60);
  int slots = std::max(1, (rounds / 2 + 4) / 5);
  for (int round = 0; round < rounds; round++) {
    Switch change = build(round);
    int span = sweep_span(change);
    int slot = round / 10;
    int offset = 4 + (int)(((int64_t)span * slot) / slots + (int64_t)(h.random() % 8));
    int leaf_offset = round % 2 ? (round / 2) % kLeafOffsets : -1;
    if (h.verbose) {
      h.note("round %d: %s, fence %d cycles after the misses or %d after a leaf", round,
             change.name.c_str(), offset, leaf_offset);
    }
    detach.round(change, round, slot, offset, leaf_offset, round % 3 == 2);
    if (h.failure_count() > 20) break;
  }
  detach.report(name, rounds, slots);
}

}  // namespace

GCR_TEST(detach_satp, "satp changes mode or root with the ASID kept, then SFENCE.VMA while old-context walks read slow memory, misses wait for a walker and L1 misses are outstanding; old requests get old translations, nothing of them is filled or joined after done") {
  start(h);
  Detach detach(h);
  // old mode to new mode, each switch in turn
  const int pairs[5][2] = {{kModeSv39, kModeSv57}, {kModeSv48, kModeSv39}, {kModeSv48, kModeSv48},
                           {kModeSv57, kModeSv57}, {kModeSv57, kModeSv48}};
  run_sweep(h, detach, "detach_satp", [&](int round) {
    const int* pair = pairs[round % 5];
    return detach.build_satp((uint32_t)(round % Point::ndomains), pair[0], pair[1], pages_per_round());
  });
}

GCR_TEST(detach_vsatp, "vsatp changes mode or root with the ASID and VMID kept, then HFENCE.VVMA while two-stage walks of the old context are in flight; old requests get old translations, nothing of them is filled or joined after done") {
  start(h);
  Detach detach(h);
  const int pairs[5][2] = {{kModeSv39, kModeSv57}, {kModeSv48, kModeSv39}, {kModeSv39, kModeSv39},
                           {kModeSv57, kModeSv48}, {kModeSv57, kModeSv57}};
  run_sweep(h, detach, "detach_vsatp", [&](int round) {
    const int* pair = pairs[round % 5];
    int g_mode = kModes[(round / 5) % 3];
    return detach.build_vsatp((uint32_t)(round % Point::ndomains), pair[0], pair[1], g_mode,
                              pages_per_round());
  });
}

GCR_TEST(detach_hgatp, "hgatp changes mode or root with the VMID kept, then HFENCE.GVMA while kind G and two-stage walks of the old context are in flight; old requests get old translations, nothing of them is filled or joined after done") {
  start(h);
  Detach detach(h);
  const int pairs[5][2] = {{kModeSv48, kModeSv57}, {kModeSv57, kModeSv39}, {kModeSv39, kModeSv39},
                           {kModeSv57, kModeSv57}, {kModeSv39, kModeSv48}};
  run_sweep(h, detach, "detach_hgatp", [&](int round) {
    const int* pair = pairs[round % 5];
    int vs_mode = round % 2 ? kModes[(round / 2) % 3] : kModeBare;
    return detach.build_hgatp((uint32_t)(round % Point::ndomains), vs_mode, pair[0], pair[1],
                              pages_per_round());
  });
}

GCR_TEST(detach_random, "Sv39, Sv48 and Sv57 address spaces of one domain and one ASID under random traffic from every core, with context switches, each behind SFENCE.VMA, table rewrites under fences and hardware A/D updates; the old space's tables are overwritten after each switch") {
  start(h);
  World world(h);
  h.clear_ad_share(15, 20);
  h.axi.value_at_return = true;
  uint32_t domain = 1 % Point::ndomains;
  uint64_t count = plusarg_number("count", 250);

  // one ASID, every mode, and two more spaces of random modes
  std::vector<Context> spaces;
  for (int k = 0; k < 5; k++) {
    Context context = world.single(domain, k < 3 ? kModes[k] : kModes[h.random() % 3]);
    if (k) context.asid = spaces[0].asid;
    spaces.push_back(context);
  }
  struct Page {
    uint64_t va;
    int level;
  };
  // pages that every space maps in its own way, then large pages of each space
  std::vector<uint64_t> shared;
  for (int n = 0; n < 24; n++) {
    uint64_t va = world.fresh_va(spaces[0], 0);
    shared.push_back(va);
    for (size_t k = 1; k < spaces.size(); k++) world.reserve(spaces[k], va, 0);
  }
  static const uint64_t kinds[] = {kPteR, kPteR | kPteW, kPteX, kPteR | kPteX, kRwx, kRwx};
  auto random_flags = [&] {
    uint64_t flags = kGood | kinds[h.random() % 6];
    if (h.random() % 4 == 0) flags |= kPteU;
    return flags;
  };
  // a rewritten leaf gets A or D clear as often as a built one
  auto rewritten_flags = [&] { return h.tables.thin_ad(random_flags(), h.tables.ad_clearing().first); };
  std::vector<std::vector<Page>> pages(spaces.size());
  for (size_t k = 0; k < spaces.size(); k++) {
    Context& context = spaces[k];
    for (uint64_t va : shared) {
      if (h.random() % 10 == 0) continue;
      world.map(context, va, 0, world.fresh_ppn(0), random_flags());
      pages[k].push_back(Page{va, 0});
    }
    for (int level = 1; level < mode_levels(context.s1mode); level++) {
      for (int n = 0; n < 2; n++) {
        uint64_t va = world.fresh_va(context, level, n == 1);
        world.map(context, va, level, world.fresh_ppn(level), random_flags());
        pages[k].push_back(Page{va, level});
      }
    }
  }
  // every space's large pages are requested in every space
  std::vector<Page> all_large;
  for (const auto& list : pages) {
    for (const Page& page : list) {
      if (page.level) all_large.push_back(page);
    }
  }

  size_t current = 0;
  bool paused = false;
  std::vector<uint64_t> issued(Point::ncores, 0);
  auto random_request = [&] {
    Context& context = spaces[current];
    RequestBits bits;
    bits.access = (int)(h.random() % 3);
    bits.priv = h.random() % 3 ? kPrivS : kPrivU;
    bits.sum = h.random() & 1;
    bits.mxr = h.random() & 1;
    uint64_t va;
    uint64_t pick = h.random() % 10;
    if (pick < 6) {
      va = shared[h.random() % shared.size()];
    } else if (pick < 9 || all_large.empty()) {
      const std::vector<Page>& own = pages[current];
      const Page& page = own[h.random() % own.size()];
      va = page.va + ((h.random() % (1ull << (12 + 9 * page.level))) & ~0xfffull);
    } else {
      const Page& page = all_large[h.random() % all_large.size()];
      va = page.va + ((h.random() % (1ull << (12 + 9 * page.level))) & ~0xfffull);
    }
    Request request = make_request(context, va + 8 * (h.random() % 512), bits);
    h.random_enables(request);
    return request;
  };
  for (CorePort& port : h.cores) {
    port.readiness = port.core % 2 ? Readiness::Random : Readiness::Always;
    port.pick_by_ready = true;
    port.source = [&, count](int core, unsigned ready, Request& request) {
      if (paused || issued[core] >= count || !ready || h.random() % 3 == 0) return false;
      request = random_request();
      issued[core]++;
      return true;
    };
  }

  // with svinval set, half of the fences go as an INVAL and an ORDER, drawn from a stream
  // of their own so that without it the test is that of release 1.3
  bool svinval = plusarg_number("svinval", 1) != 0;
  std::mt19937_64 ops(plusarg_number("seed", 1) * 0x2545F4914F6CDD1Dull + 13);
  uint64_t batches = 0;
  // the id whose record gives the acceptance of the fence, or of the INVAL
  auto send = [&](int core, FenceRequest fence, uint64_t when) {
    if (!svinval || ops() % 2) return h.submit_fence(core, fence, when);
    fence.op = kOpInval;
    int id = h.submit_fence(core, fence, when);
    FenceRequest order;
    order.op = kOpOrder;
    order.type = (int)(ops() % 4);
    order.address = ops();
    order.asid_valid = ops() & 1;
    h.submit_fence(core, order, when);
    batches++;
    return id;
  };

  // rewrite a leaf of the space in use, with a fence that covers it most of the time
  auto rewrite = [&] {
    Context& context = spaces[current];
    const std::vector<Page>& own = pages[current];
    const Page& page = own[h.random() % own.size()];
    uint64_t ppn = page.level >= 3 ? pte_ppn(h.memory.read(world.pte_address(context, page.va, page.level)))
                                   : world.fresh_ppn(page.level);
    scoped_write(h, world, context, page.va, page.level, make_pte(ppn, rewritten_flags()), true);
    if (h.random() % 4 == 0) return;
    FenceFilter filter;
    filter.address = h.random() & 1;
    filter.asid = h.random() & 1;
    filter.domain_only = h.random() & 1;
    send((int)(h.random() % Point::ncores), fence_for(context, page.va, filter),
         h.now + h.random() % 8);
  };
  // the old space's leaves after its switch is done
  auto overwrite = [&](size_t space) {
    Context& context = spaces[space];
    for (const Page& page : pages[space]) {
      if (h.random() % 3 == 0) continue;
      // a 512 GiB or 256 TiB page keeps its PPN, so that the PPNs handed out stay in range
      uint64_t ppn = page.level >= 3 ? pte_ppn(h.memory.read(world.pte_address(context, page.va, page.level)))
                                     : world.fresh_ppn(page.level);
      scoped_write(h, world, context, page.va, page.level, make_pte(ppn, rewritten_flags()), true);
    }
  };

  enum { kRunning, kDraining, kFencing } state = kRunning;
  uint64_t next_switch = h.now + 400;
  uint64_t next_rewrite = h.now + 150;
  int switch_fence = -1;
  bool counted = false;
  size_t old_space = 0;
  uint64_t switches = 0, detached = 0, detached_walks = 0;
  h.run_until([&] {
    if (state == kRunning) {
      if (h.now >= next_rewrite) {
        rewrite();
        next_rewrite = h.now + 100 + h.random() % 300;
      }
      if (h.now >= next_switch) {
        paused = true;
        state = kDraining;
      }
    } else if (state == kDraining) {
      bool quiet = true;
      for (const CorePort& port : h.cores) quiet = quiet && !port.presenting && port.queue.empty();
      if (quiet) {
        FenceFilter filter;
        int pick = (int)(h.random() % 4);
        filter.asid = pick != 1;
        filter.domain_only = pick == 2;
        switch_fence = send((int)(h.random() % Point::ncores),
                            fence_for(spaces[current], 0, filter), h.now);
        counted = false;
        state = kFencing;
      }
    } else {
      const FenceRecord* record = h.fence_of(switch_fence);
      if (record && !counted) {
        // requests of the old space still unanswered when the fence was taken
        uint64_t in_flight = 0;
        for (const Completion& c : h.completions()) {
          in_flight += c.accepted && c.accept < record->accept && (!c.done || c.respond > record->accept + 1) &&
                       c.request.s1ppn == spaces[current].s1.root;
        }
        detached += in_flight;
        detached_walks += in_flight && h.axi.pending.size() + (h.axi.presenting ? 1 : 0) > 0;
        counted = true;
      }
      if (record && record->done != ~0ull) {
        old_space = current;
        overwrite(old_space);
        size_t next = (current + 1 + h.random() % (spaces.size() - 1)) % spaces.size();
        current = next;
        switches++;
        paused = false;
        state = kRunning;
        next_switch = h.now + 400 + h.random() % 1200;
      }
    }
    for (int c = 0; c < Point::ncores; c++) {
      if (issued[c] < count) return false;
    }
    return state == kRunning;
  }, 50000000, "random traffic over switches issued");
  for (CorePort& port : h.cores) {
    port.source = nullptr;
    port.pick_by_ready = false;
  }
  h.drain(500000);
  h.run_until([&] { return h.fences_idle(); }, 20000, "fences to finish");
  for (CorePort& port : h.cores) port.readiness = Readiness::Always;

  uint64_t done = 0;
  for (const Completion& c : h.completions()) done += c.done;
  std::string modes;
  for (const Context& context : spaces) modes += std::string(" ") + mode_name(context.s1mode, false);
  h.note("detach_random: spaces%s of ASID %x; %llu responses, %llu switches, %llu requests in "
         "flight at a switch fence (%llu switches with reads outstanding), %zu fences, %llu A/D "
         "writes landed", modes.c_str(), spaces[0].asid, (unsigned long long)done,
         (unsigned long long)switches, (unsigned long long)detached,
         (unsigned long long)detached_walks, h.fence_log.size(),
         (unsigned long long)h.writes_landed());
  if (done == 0) h.fail("detach_random: no response checked");
  if (switches < 3) h.fail("detach_random: only %llu context switches", (unsigned long long)switches);
  if (detached == 0) h.fail("detach_random: stimulus: no request in flight at a switch fence");
  if (h.writes_landed() == 0) h.fail("detach_random: no A/D write landed");
  if (svinval) {
    h.note("detach_random: %llu fences sent as an INVAL and an ORDER", (unsigned long long)batches);
    if (batches == 0) h.fail("detach_random: no INVAL was sent");
  }
  for (int c = 0; c < Point::ncores; c++) {
    const FencePort& port = h.fence_ports[c];
    if (port.accepted_count != port.done_count) {
      h.fail("core %d: %llu fences accepted, %llu done", c, (unsigned long long)port.accepted_count,
             (unsigned long long)port.done_count);
    }
  }
}
