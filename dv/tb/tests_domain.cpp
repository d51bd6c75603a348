#include <algorithm>
#include <cstdio>
#include <map>
#include <set>

#include "apb.h"
#include "fence_support.h"
#include "harness.h"
#include "port_bits.h"
#include "test_support.h"

using namespace gcr;

namespace {

// every read returns this many cycles after its address, so that a walk takes
// at least this long per read
constexpr int kMemLatency = 6;

constexpr uint64_t kL2Hit = 7;

constexpr uint64_t kVpnMask = (1ull << 38) - 1;

// a domain flush requested by a register write is applied in a later cycle
// that the specification does not bound; the tests wait this long
constexpr uint64_t kFlushCycles = 32;

enum class Where { L1, L2, Walk, Cached, Refetch, Error };

const char* where_name(Where where) {
  switch (where) {
    case Where::L1: return "an L1 hit";
    case Where::L2: return "an L2 hit";
    case Where::Walk: return "a full walk";
    case Where::Cached: return "a walk shortened by the walk cache";
    case Where::Refetch: return "a walk";
    case Where::Error: return "a request error";
  }
  return "?";
}

// one request alone on the block: checks where it was answered from its
// latency and the PTE reads on the AXI port, and counts its events
int expect_at(Harness& h, Registers& r, int core, const Request& request, Where where, const char* what) {
  uint64_t before = h.axi.total_reads;
  int id = issue(h, core, request);
  const Completion& c = h.completion(id);
  if (!c.done) {
    h.fail("%s: no response to %s", what, request.describe().c_str());
    return id;
  }
  const Outcome& model = model_outcome(h, c);
  uint64_t reads = h.axi.total_reads - before;
  uint64_t full = model.reads.size();
  uint64_t latency = c.latency();
  uint32_t d = request.domain;
  bool ok = false;
  switch (where) {
    case Where::L1:
      ok = latency == 1 && reads == 0;
      break;
    case Where::L2:
      ok = latency == kL2Hit && reads == 0;
      r.model.count(d, kCountLookup);
      r.model.count(d, kCountL2Hit);
      break;
    case Where::Walk:
      ok = reads == full && latency >= full * kMemLatency;
      r.model.count(d, kCountLookup);
      r.model.count(d, kCountWalk);
      r.model.count(d, kCountPteRead, full);
      break;
    case Where::Cached:
    case Where::Refetch:
      ok = reads >= 1 && (where == Where::Refetch ? reads <= full : reads < full) && latency > kL2Hit;
      r.model.count(d, kCountLookup);
      r.model.count(d, kCountWalk);
      r.model.count(d, kCountPteRead, reads);
      break;
    case Where::Error:
      ok = latency == 1 && reads == 0 && model.request_error && c.seen.fault;
      break;
  }
  if (!ok) {
    h.fail("%s: domain %u va %s core %d %s: latency %llu and %llu PTE reads, expected %s (a full walk reads %llu)",
           what, d, hex(request.va).c_str(), core, request.access == kFetch ? "fetch" : "load",
           (unsigned long long)latency, (unsigned long long)reads, where_name(where),
           (unsigned long long)full);
  }
  return id;
}

Request with_access(Request request, int access) {
  request.access = access;
  return request;
}

Context in_domain(const Context& context, uint32_t domain) {
  Context copy = context;
  copy.domain = domain;
  return copy;
}

bool kind_g(const Context& context) { return context.virt && context.s1mode == kModeBare; }

// levels of the tree that the test maps pages into (the G tree for kind G)
int levels_of(const Context& context) {
  int mode = kind_g(context) ? context.gmode : context.s1mode;
  return mode == kModeSv48 ? 4 : 3;
}

// a G-stage leaf needs U
uint64_t leaf_flags(const Context& context) { return kGood | kRwx | (kind_g(context) ? kPteU : 0); }

// root-level indices taken in each context, so that no two chosen pages share a
// walk-cache entry unless the test means them to
class Regions {
 public:
  Regions(Harness& harness, World& world) : h(harness), world_(world) {}

  // a page of `level` in a root-level region of its own, mapped with full
  // permissions, whose L2 bank and set are the same under the key of every
  // domain in `domains`; returns the VA to request (4 KiB aligned, inside the page)
  uint64_t page(Context& context, int level, const std::vector<uint32_t>& domains) {
    int top_shift = 12 + 9 * (levels_of(context) - 1);
    auto& used = used_[{context.s1.root, context.g.root}];
    uint32_t vmid = context.virt ? context.vmid : 0;
    for (long tries = 0; tries < 400000; tries++) {
      // the lowest region is left out, where a guest's own tables may sit
      uint64_t top = 1 + h.random() % 255;
      if (used.count(top)) continue;
      uint64_t base = (top << top_shift | (h.random() & ((1ull << top_shift) - 1))) & ~((1ull << (12 + 9 * level)) - 1);
      uint64_t va = base | ((h.random() & ((1ull << (12 + 9 * level)) - 1)) & ~0xfffull);
      bool same = true;
      for (size_t n = 1; n < domains.size() && same; n++) {
        BankSet first = keyed_bank_set(h.key(domains[0]), (va >> 12) & kVpnMask, vmid, Point::set_bits());
        BankSet other = keyed_bank_set(h.key(domains[n]), (va >> 12) & kVpnMask, vmid, Point::set_bits());
        same = first.bank == other.bank && first.set == other.set;
      }
      if (!same) continue;
      used.insert(top);
      world_.map(context, base, level, world_.fresh_ppn(level), leaf_flags(context));
      return va;
    }
    h.fail("no page with one L2 set under the keys of %zu domains", domains.size());
    return 0;
  }

  // another 4 KiB page in the same leaf table as `va`
  uint64_t sibling(Context& context, uint64_t va, int number) {
    uint64_t other = (va & ~0x1fffffull) | ((((va >> 12) + number) & 0x1ff) << 12);
    world_.map(context, other, 0, world_.fresh_ppn(0), leaf_flags(context));
    return other;
  }

 private:
  Harness& h;
  World& world_;
  std::map<std::pair<uint64_t, uint64_t>, std::set<uint64_t>> used_;
};

// walks issued together: every PTE address of each request must be read once
// for each request whose model walk reads it, so a walk that used another
// domain's L2 entry, walk-cache entry or walk reads too little
class WalkBatch {
 public:
  WalkBatch(Harness& harness, Registers& registers) : h(harness), r(registers), before_(harness.axi.reads_at) {}

  void add(int core, const Request& request) { ids_.push_back(h.submit(core, request)); }

  void check(const char* what) {
    h.drain(200000);
    std::map<uint64_t, uint64_t> expected;
    for (int id : ids_) {
      const Completion& c = h.completion(id);
      if (!c.done) {
        h.fail("%s: no response to %s", what, c.request.describe().c_str());
        continue;
      }
      const Outcome& model = model_outcome(h, c);
      for (uint64_t address : model.reads) expected[address]++;
      if (c.latency() < model.reads.size() * kMemLatency || c.latency() <= kL2Hit) {
        h.fail("%s: domain %u va %s answered in %llu cycles, too soon for a walk of %zu reads", what,
               c.request.domain, hex(c.request.va).c_str(), (unsigned long long)c.latency(), model.reads.size());
      }
      uint32_t d = c.request.domain;
      r.model.count(d, kCountLookup);
      r.model.count(d, kCountWalk);
      r.model.count(d, kCountPteRead, model.reads.size());
    }
    for (const auto& entry : expected) {
      auto it = before_.find(entry.first);
      uint64_t was = it == before_.end() ? 0 : it->second;
      uint64_t seen = h.axi.reads_of(entry.first) - was;
      if (seen != entry.second) {
        h.fail("%s: PTE at %s read %llu times by %zu walks, expected %llu", what, hex(entry.first).c_str(),
               (unsigned long long)seen, ids_.size(), (unsigned long long)entry.second);
      }
    }
  }

 private:
  Harness& h;
  Registers& r;
  std::map<uint64_t, uint64_t> before_;
  std::vector<int> ids_;
};

// SFENCE.VMA and HFENCE.GVMA without filters for every domain: empty every
// structure, so that earlier cases take no L1 entry that a later one needs
void clear_all(Harness& h, Registers& r, uint32_t domain) {
  for (int type : {kSfenceVma, kHfenceGvma}) {
    FenceRequest fence;
    fence.type = type;
    fence.domain = domain;
    if (!fenced(h, 0, fence)) h.fail("fence without filters never done");
    r.model.count(domain, kCountFence);
  }
}

// walk caches: for each domain a and b = a + step, a walks a page in a region
// of its own, b walks a page of the same leaf table, then a walks a third one,
// which its own entries shorten. Pairs of one group have no domain in common,
// so no walk evicts an entry that a later walk of the group relies on.
int walk_cache_pairs(Harness& h, Registers& r, Regions& regions, Context& shared, uint32_t step, int lanes) {
  uint32_t n = (uint32_t)Point::ndomains;
  int pairs = 0;
  // empty L2 sets, so that no fill finds its set full of other domains' entries
  clear_all(h, r, step % n);
  std::vector<uint32_t> pending;
  for (uint32_t a = 0; a < n; a++) pending.push_back(a);
  while (!pending.empty()) {
    std::vector<std::pair<uint32_t, uint32_t>> group;
    std::set<uint32_t> busy;
    std::vector<uint32_t> later;
    for (uint32_t a : pending) {
      uint32_t b = (a + step) % n;
      if ((int)group.size() < lanes && !busy.count(a) && !busy.count(b)) {
        group.push_back({a, b});
        busy.insert(a);
        busy.insert(b);
      } else {
        later.push_back(a);
      }
    }
    pending = later;
    std::vector<uint64_t> first;
    for (size_t g = 0; g < group.size(); g++) first.push_back(regions.page(shared, 0, {}));
    WalkBatch owner(h, r);
    for (size_t g = 0; g < group.size(); g++) owner.add((int)g, make_request(in_domain(shared, group[g].first), first[g], kLoad));
    owner.check("walk-cache owner walks");
    WalkBatch other(h, r);
    for (size_t g = 0; g < group.size(); g++) {
      uint64_t va = regions.sibling(shared, first[g], 1);
      other.add((int)g, make_request(in_domain(shared, group[g].second), va, kLoad));
    }
    other.check("other domain in the owner's leaf table must walk in full");
    for (size_t g = 0; g < group.size(); g++) {
      uint64_t va = regions.sibling(shared, first[g], 2);
      expect_at(h, r, (int)g, make_request(in_domain(shared, group[g].first), va, kLoad), Where::Cached,
                "owner's own walk-cache entries were in place");
      pairs++;
    }
  }
  return pairs;
}

std::vector<uint32_t> in_range() {
  std::vector<uint32_t> all;
  for (int d = 0; d < Point::ndomains; d++) all.push_back((uint32_t)d);
  return all;
}

// in-range domains that an out-of-range tag would become if its high bits
// were dropped at any stored width
std::vector<uint32_t> low_bit_twins(uint32_t tag) {
  std::vector<uint32_t> twins;
  for (uint32_t width = 1; width < 4; width++) {
    uint32_t twin = tag & ((1u << width) - 1);
    if (twin < (uint32_t)Point::ndomains && std::find(twins.begin(), twins.end(), twin) == twins.end()) {
      twins.push_back(twin);
    }
  }
  return twins;
}

// the translate TLBs in turn, as (core, access), leaving out those of core 0
std::vector<std::pair<int, int>> spare_tlbs() {
  std::vector<std::pair<int, int>> tlbs;
  for (int core = 1; core < Point::ncores; core++) {
    tlbs.push_back({core, kLoad});
    tlbs.push_back({core, kFetch});
  }
  return tlbs;
}

}  // namespace

GCR_TEST(dom_alias, "for every ordered pair of domains, the same VA, ASID and tables: one domain's L1, L2, superpage and walk-cache entries never answer the other; out-of-range tags fault with no read and leave the in-range domain of the same low bits alone") {
  start(h);
  fixed_memory(h, kMemLatency, false);
  Registers r(h);
  r.sync_keys_from_entropy();
  World world(h);
  Regions regions(h, world);
  int lanes = std::min(Point::ncores, 4);
  uint32_t n = (uint32_t)Point::ndomains;
  int pairs_done = 0;

  // L1, L2 set array and superpage array: a fills, b asks for the same
  // address from the TLBs that hold a's entries, in a set that both keys pick
  for (uint32_t a = 0; a < n; a++) {
    clear_all(h, r, a);
    Context ca = world.single(a, a % 2 ? kModeSv48 : kModeSv39);
    struct Pair {
      uint32_t b;
      uint64_t small, big;
      int core_small, core_big;
    };
    std::vector<Pair> pairs;
    for (uint32_t b = 0; b < n; b++) {
      if (b == a) continue;
      Pair pair;
      pair.b = b;
      pair.small = regions.page(ca, 0, {a, b});
      pair.big = regions.page(ca, 1, {a, b});
      pair.core_small = (int)pairs.size() % lanes;
      pair.core_big = (pair.core_small + 1) % lanes;
      pairs.push_back(pair);
    }
    {
      WalkBatch batch(h, r);
      for (const Pair& p : pairs) {
        batch.add(p.core_small, make_request(ca, p.small, kLoad));
        batch.add(p.core_big, make_request(ca, p.big, kLoad));
      }
      batch.check("first domain fills");
    }
    {
      WalkBatch batch(h, r);
      for (const Pair& p : pairs) {
        Context cb = in_domain(ca, p.b);
        batch.add(p.core_small, make_request(cb, p.small, kLoad));
        batch.add(p.core_big, make_request(cb, p.big, kLoad));
      }
      batch.check("second domain, same address, must walk");
    }
    // a's entries were there and survive b's fills
    for (const Pair& p : pairs) {
      expect_at(h, r, p.core_small, make_request(ca, p.small, kLoad), Where::L1, "first domain keeps its L1 entry");
      expect_at(h, r, p.core_big, make_request(ca, p.small, kLoad), Where::L2, "first domain keeps its L2 entry");
      expect_at(h, r, p.core_small, make_request(ca, p.big, kLoad), Where::L2, "first domain keeps its superpage entry");
      expect_at(h, r, p.core_small, make_request(in_domain(ca, p.b), p.small, kLoad), Where::L1, "second domain hits its own L1 entry");
      pairs_done++;
    }
  }
  h.note("%d ordered pairs: L1, L2 set and superpage entries", pairs_done);
  r.expect_counters("after the L1 and L2 pairs");

  // first-stage and G-stage walk caches
  int walk_pairs = 0;
  for (uint32_t step = 1; step < n; step++) {
    for (int g_stage = 0; g_stage < 2; g_stage++) {
      int mode = step % 2 ? kModeSv39 : kModeSv48;
      Context shared = g_stage ? world.guest(0, kModeBare, mode) : world.single(0, mode);
      walk_pairs += walk_cache_pairs(h, r, regions, shared, step, lanes);
    }
  }
  h.note("%d ordered pairs of the first-stage and G-stage walk caches", walk_pairs);
  r.expect_counters("after the walk-cache pairs");

  // out-of-range tags: an access fault at once, no read, no counter, and the
  // in-range domain with the same low bits keeps and finds its own entries
  int tags = 0;
  for (uint32_t tag = n; tag < 16; tag++) {
    for (uint32_t d : low_bit_twins(tag)) {
      clear_all(h, r, d);
      Context cd = world.single(d, kModeSv39);
      Context ct = in_domain(cd, tag);
      uint64_t small = regions.page(cd, 0, {d});
      uint64_t big = regions.page(cd, 1, {d});
      uint64_t cold = regions.page(cd, 0, {d});
      int x = 0, y = 1 % Point::ncores;
      expect_at(h, r, x, make_request(cd, small, kLoad), Where::Walk, "in-range domain fills");
      expect_at(h, r, y, make_request(cd, big, kLoad), Where::Walk, "in-range domain fills a superpage");
      expect_at(h, r, x, make_request(ct, small, kLoad), Where::Error, "out-of-range tag, address in the L1");
      expect_at(h, r, y, make_request(ct, small, kFetch), Where::Error, "out-of-range tag, address in the L2");
      expect_at(h, r, y, make_request(ct, big, kLoad), Where::Error, "out-of-range tag, superpage address");
      expect_at(h, r, x, make_request(ct, cold, kStore), Where::Error, "out-of-range tag, address not cached");
      Request machine = make_request(ct, cold, kLoad, kPrivM);
      expect_at(h, r, x, machine, Where::Error, "out-of-range tag in M mode");
      expect_at(h, r, x, make_request(cd, small, kLoad), Where::L1, "in-range domain keeps its L1 entry");
      expect_at(h, r, x, make_request(cd, small, kFetch), Where::L2, "in-range domain keeps its L2 entry");
      expect_at(h, r, x, make_request(cd, big, kLoad), Where::L2, "in-range domain keeps its superpage entry");
      expect_at(h, r, x, make_request(cd, cold, kLoad), Where::Walk, "nothing was filled for the out-of-range tag");
      tags++;
    }
  }
  h.note("%d out-of-range tag and in-range domain pairs", tags);
  r.expect_counters("after the out-of-range tags");
  if (n < 16 && tags == 0) h.fail("no out-of-range tag was tried");
}

GCR_TEST(dom_flush, "a way-mask write, a rekey or a lowered quota of one domain drops exactly that domain's L1, L2, superpage and walk-cache entries; every other domain, at the same VA, ASID and tables, keeps its own") {
  start(h);
  fixed_memory(h, kMemLatency, false);
  Registers r(h);
  r.sync_keys_from_entropy();
  World world(h);
  Regions regions(h, world);
  uint32_t n = (uint32_t)Point::ndomains;
  enum Kind { kMask, kRekey, kQuota };
  static const char* kind_names[3] = {"way-mask write", "rekey", "lowered quota"};
  struct Round {
    int kind;
    uint32_t domain;
  };
  std::vector<Round> plan;
  for (uint32_t f = 0; f < n; f++) plan.push_back({f % 2 ? kRekey : kMask, f});
  plan.push_back({kRekey, 0});
  plan.push_back({kMask, 1});
  plan.push_back({kQuota, n - 1});
  plan.push_back({kQuota, 0});
  std::vector<std::pair<int, int>> tlbs = spare_tlbs();
  uint64_t drop_round = plusarg_number("drop_round", ~0ull);

  size_t next = 0;
  for (int phase = 0; next < plan.size(); phase++) {
    if (phase > 0) {
      r.expect_counters("end of a phase");
      start(h);
      r.model.reset();
      r.sync_keys_from_entropy();
    }
    // every domain holds the same small page in core 0's data TLB, the L2 and
    // the walk cache, and the same superpage in the superpage array
    Context base = world.single(0, kModeSv39);
    uint64_t small = regions.page(base, 0, {});
    uint64_t big = regions.page(base, 1, {});
    {
      WalkBatch batch(h, r);
      for (uint32_t d = 0; d < n; d++) {
        batch.add(0, make_request(in_domain(base, d), small, kLoad));
        batch.add(0, make_request(in_domain(base, d), big, kFetch));
      }
      batch.check("every domain fills");
    }
    // L2 entries of each domain as filled, and the keys they were indexed with.
    // Each sibling page is picked where its domain's set has room, because the
    // keyed index can put many neighbouring pages of one domain into one set,
    // and a fill into a set full of other domains' entries is dropped.
    std::vector<std::vector<uint64_t>> resident(n, std::vector<uint64_t>{small});
    std::vector<DomainKey> keys(n);
    for (uint32_t d = 0; d < n; d++) keys[d] = h.key(d);
    std::map<int, uint64_t> siblings;
    std::vector<std::set<int>> used(n);
    auto sibling = [&](uint32_t d) -> uint64_t {
      BankSet at;
      for (int number = 1; number < 512; number++) {
        if (used[d].count(number)) continue;
        uint64_t va = (small & ~0x1fffffull) | ((((small >> 12) + number) & 0x1ff) << 12);
        at = keyed_bank_set(keys[d], (va >> 12) & kVpnMask, 0, Point::set_bits());
        int held = 0;
        for (uint32_t e = 0; e < n; e++) {
          for (uint64_t page : resident[e]) {
            BankSet other = keyed_bank_set(keys[e], (page >> 12) & kVpnMask, 0, Point::set_bits());
            held += other.bank == at.bank && other.set == at.set;
          }
        }
        if (held >= Point::l2_ways - 1) continue;
        used[d].insert(number);
        if (!siblings.count(number)) siblings[number] = regions.sibling(base, small, number);
        resident[d].push_back(va);
        return va;
      }
      h.fail("no sibling page of domain %u in a set with room", d);
      return small;
    };
    for (uint32_t d = 0; d < n; d++) {
      expect_at(h, r, 0, make_request(in_domain(base, d), sibling(d), kFetch), Where::Cached,
                "walk-cache entries in place before the flush");
    }

    for (size_t t = 0; t < tlbs.size() && next < plan.size(); t++, next++) {
      const Round& round = plan[next];
      uint32_t f = round.domain;
      int core = tlbs[t].first, access = tlbs[t].second;
      switch (round.kind) {
        case kMask:
          r.set_way_mask(f, (1u << Point::l2_ways) - 1);
          h.run(kFlushCycles);
          break;
        case kQuota:
          r.set_l1_quota(f, Point::l1_entries - 1);
          h.run(kFlushCycles);
          break;
        case kRekey: {
          ApbResult write = r.apb.write(kRegRekey, f);
          if (!write.completed || write.error) h.fail("REKEY write refused");
          bool switched = false;
          for (int poll = 0; poll < 1000 && !switched; poll++) {
            ApbResult status = r.apb.read(kRegKeyStatus);
            switched = status.completed && !status.error && !(status.data >> 16 & (1u << f));
          }
          if (!switched) h.fail("rekey of domain %u never switched in", f);
          size_t words = h.entropy.words.size();
          keys[f].w0 = h.entropy.words[words - 3];
          keys[f].w1 = h.entropy.words[words - 2];
          keys[f].p = h.entropy.words[words - 1];
          h.run(4);
          break;
        }
      }
      char what[160];
      for (uint32_t d = 0; d < n; d++) {
        if (d == f) continue;
        Context cd = in_domain(base, d);
        std::snprintf(what, sizeof(what), "%s of domain %u, domain %u", kind_names[round.kind], f, d);
        expect_at(h, r, 0, make_request(cd, small, kLoad), Where::L1, what);
        expect_at(h, r, core, make_request(cd, small, access), Where::L2, what);
        expect_at(h, r, core, make_request(cd, big, access), Where::L2, what);
        expect_at(h, r, core, make_request(cd, sibling(d), access), Where::Cached, what);
      }
      std::snprintf(what, sizeof(what), "%s of domain %u, the domain itself", kind_names[round.kind], f);
      Context cf = in_domain(base, f);
      resident[f] = {small};
      expect_at(h, r, 0, make_request(cf, small, kLoad), Where::Walk, what);
      expect_at(h, r, core, make_request(cf, big, access), Where::Walk, what);
      expect_at(h, r, core, make_request(cf, sibling(f), access), Where::Cached, what);
      if (round.kind == kQuota) r.set_l1_quota(f, Point::l1_entries);
      h.note("%s of domain %u checked against %u other domains", kind_names[round.kind], f, n - 1);

      // no fill finds a full set, so none is dropped. Every counter is read at
      // the end of a phase, and +drop_round=K also reads the dropped fills
      // after round K alone, which keeps the timing of the rounds before it.
      if (drop_round != next) continue;
      r.settle();
      for (uint32_t d = 0; d < n; d++) {
        uint32_t dropped = r.apb.read(reg_count(d, kCountFillDropped)).data;
        if (dropped != r.model.counter(d, kCountFillDropped)) {
          h.fail("%s of domain %u: domain %u fills dropped counter %u, expected %u", kind_names[round.kind], f, d,
                 dropped, r.model.counter(d, kCountFillDropped));
        }
      }
    }
  }
  r.expect_counters("end of the last phase");
}

GCR_TEST(dom_fence, "address and ASID fences issued with one domain's context: with domain_only only that domain's entries go, otherwise every domain's matching entries go; an out-of-range issuing domain removes no in-range entry") {
  start(h);
  fixed_memory(h, kMemLatency, false);
  Registers r(h);
  r.sync_keys_from_entropy();
  World world(h);
  Regions regions(h, world);
  uint32_t n = (uint32_t)Point::ndomains;
  int lanes = std::min(Point::ncores, 4);

  std::vector<uint32_t> issuers;
  for (uint32_t d : {0u, 1u, 3u, 5u, n - 1}) {
    if (d < n && std::find(issuers.begin(), issuers.end(), d) == issuers.end()) issuers.push_back(d);
  }
  if (n <= 5) issuers = in_range();
  for (uint32_t tag : {n, n + 1, 8u, 9u, 12u, 13u}) {
    if (tag >= n && tag < 16 && std::find(issuers.begin(), issuers.end(), tag) == issuers.end()) issuers.push_back(tag);
  }

  int cases = 0;
  for (uint32_t a : issuers) {
    for (int shape = 0; shape < 8; shape++) {
      bool by_address = shape & 1;
      bool only = !(shape & 2);
      bool g_stage = shape & 4;
      if (a >= n && !only) continue;
      // the partner whose entry shares the probed set differs from a in its
      // highest bit that stays in range, else in its lowest
      uint32_t low = a & ((1u << 4) - 1);
      uint32_t partner = low ^ 1;
      for (int bit = 3; bit >= 0; bit--) {
        if ((low ^ (1u << bit)) < n && (low ^ (1u << bit)) != low) {
          partner = low ^ (1u << bit);
          break;
        }
      }
      if (partner >= n) partner = 0;
      clear_all(h, r, a < n ? a : 0);
      Context base = g_stage ? world.guest(0, kModeBare, kModeSv39) : world.single(0, kModeSv39);
      std::vector<uint32_t> keyed = {partner};
      if (a < n) keyed.push_back(a);
      uint64_t small = regions.page(base, 0, keyed);
      uint64_t big = regions.page(base, 1, keyed);
      {
        WalkBatch batch(h, r);
        for (uint32_t d = 0; d < n; d++) {
          batch.add((int)d % lanes, make_request(in_domain(base, d), small, kLoad));
          batch.add((int)(d + 1) % lanes, make_request(in_domain(base, d), big, kLoad));
        }
        batch.check("every domain fills");
      }
      FenceRequest fence = fence_for(in_domain(base, a), small, FenceFilter{by_address, !g_stage, g_stage, only});
      if (!fenced(h, 0, fence)) h.fail("%s never done", describe(fence).c_str());
      if (a < n) r.model.count(a, kCountFence);

      char what[200];
      for (uint32_t d = 0; d < n; d++) {
        Context cd = in_domain(base, d);
        int small_core = (int)d % lanes, big_core = (int)(d + 1) % lanes;
        bool removed = !only || d == a;
        std::snprintf(what, sizeof(what), "%s, domain %u%s", describe(fence).c_str(), d, d == partner ? " (same set)" : "");
        if (removed) {
          expect_at(h, r, small_core, make_request(cd, small, kLoad), Where::Refetch, what);
          expect_at(h, r, big_core, make_request(cd, big, kLoad), by_address ? Where::L1 : Where::Refetch, what);
        } else {
          expect_at(h, r, small_core, make_request(cd, small, kLoad), Where::L1, what);
          expect_at(h, r, small_core, make_request(cd, small, kFetch), Where::L2, what);
          expect_at(h, r, big_core, make_request(cd, big, kLoad), Where::L1, what);
          expect_at(h, r, big_core, make_request(cd, big, kFetch), Where::L2, what);
        }
      }
      cases++;
    }
  }
  h.note("%d fences checked against every domain", cases);
  r.expect_counters("after the fences");
}
