#include <algorithm>
#include <cstdio>
#include <set>

#include "apb.h"
#include "harness.h"
#include "port_bits.h"
#include "test_support.h"

using namespace gcr;

namespace {

// a domain flush requested by a register write is applied in a later cycle
// that the specification does not bound; the tests allow this many
constexpr uint64_t kFlushCycles = 32;

// every walk waits at least one memory read, 40 cycles or more in these tests
constexpr uint64_t kWalkCycles = 40;

// loop a core over a list of pages, loads only, so that its data TLB never has
// two misses on one page
void loop_pages(Harness& h, int core, const Context& context, const std::vector<uint64_t>& pages,
                std::vector<size_t>& turn) {
  CorePort& port = h.cores[core];
  port.pick_by_ready = true;
  port.source = [&h, &context, &pages, &turn](int c, unsigned ready, Request& request) {
    if (!(ready & 2) || h.random() % 4 == 0) return false;
    uint64_t va = pages[turn[c]++ % pages.size()];
    request = make_request(context, va + 8 * (h.random() % 512), kLoad);
    return true;
  };
}

void stop_sources(Harness& h) {
  for (CorePort& port : h.cores) {
    port.source = nullptr;
    port.pick_by_ready = false;
  }
}

uint64_t leaf_reads(Harness& h, World& world, Context& context, const std::vector<uint64_t>& pages) {
  uint64_t total = 0;
  for (uint64_t va : pages) total += h.axi.reads_of(world.pte_address(context, va, 0));
  return total;
}

int l2_probe(Harness& h, int core, const Context& context, uint64_t va) {
  return issue(h, core, make_request(context, va, kLoad));
}

// pages of a context whose set, under `key`, is one of `slots` (bank << 16 | set)
std::vector<uint64_t> pages_in_slots(Harness& h, World& world, Context& context, const DomainKey& key,
                                     const std::vector<uint32_t>& slots, int per_slot,
                                     std::set<uint64_t>& taken) {
  std::vector<uint64_t> pages;
  std::map<uint32_t, int> count;
  for (long tries = 0; tries < 4000000 && (int)pages.size() < per_slot * (int)slots.size(); tries++) {
    uint64_t va = (h.random() & ((1ull << 38) - 1)) & ~0xfffull;
    if (taken.count(va >> 12)) continue;
    BankSet where = keyed_bank_set(key, va >> 12, 0, Point::set_bits());
    uint32_t slot = where.bank << 16 | where.set;
    if (std::find(slots.begin(), slots.end(), slot) == slots.end() || count[slot] >= per_slot) continue;
    count[slot]++;
    taken.insert(va >> 12);
    world.reserve(context, va, 0);
    world.map(context, va, 0, world.fresh_ppn(0), kGood | kRwx);
    pages.push_back(va);
  }
  if ((int)pages.size() < per_slot * (int)slots.size()) h.fail("could not find pages for the chosen sets");
  return pages;
}

}  // namespace

GCR_TEST(part_mask_zero, "way mask set to zero during traffic: translations stay correct, every access walks, fills dropped; another domain keeps hitting") {
  start(h);
  Registers r(h);
  World world(h);
  PagePicker picker(h, world);
  uint32_t a = 0, b = 1 % Point::ndomains;
  int core_a = 0, core_b = 1 % Point::ncores;
  r.set_l1_quota(a, 0);
  r.set_l1_quota(b, 0);
  h.run(kFlushCycles);
  Context ca = world.single(a, kModeSv39);
  Context cb = world.single(b, kModeSv48);
  std::vector<uint64_t> pa, pb;
  for (int n = 0; n < 6; n++) pa.push_back(picker.mapped(ca, -1, 1));
  for (int n = 0; n < 6; n++) pb.push_back(picker.mapped(cb, -1, 1));
  uint64_t pte_a = 0, pte_b = 0;
  for (uint64_t va : pa) pte_a += model_outcome(h, h.completion(issue(h, core_a, make_request(ca, va, kLoad)))).reads.size();
  for (uint64_t va : pb) pte_b += model_outcome(h, h.completion(issue(h, core_b, make_request(cb, va, kLoad)))).reads.size();
  for (uint64_t va : pa) expect_latency(h, l2_probe(h, core_a, ca, va), 7, 7, "domain a resident");
  for (uint64_t va : pb) expect_latency(h, l2_probe(h, core_b, cb, va), 7, 7, "domain b resident");
  uint64_t warm_reads = h.axi.total_reads;
  uint64_t leaves_a = leaf_reads(h, world, ca, pa);

  // both domains loop over their resident pages; a's mask goes to zero midway
  std::vector<size_t> turn(Point::ncores, 0);
  size_t first_id = h.completions().size();
  loop_pages(h, core_a, ca, pa, turn);
  if (core_b != core_a) loop_pages(h, core_b, cb, pb, turn);
  h.run(400);
  ApbResult write = r.apb.write(reg_way_mask(a), 0);
  if (!write.completed || write.error) h.fail("way mask write refused");
  r.model.write(reg_way_mask(a), 0);
  uint64_t written = write.cycle;
  h.run(3000);
  stop_sources(h);
  h.drain();

  int a_after = 0, a_walked = 0, b_requests = 0;
  for (size_t id = first_id; id < h.completions().size(); id++) {
    const Completion& c = h.completion((int)id);
    if (!c.done) continue;
    if (c.request.domain == a) {
      if (c.accept > written + kFlushCycles) {
        a_after++;
        if (c.latency() >= 40) a_walked++;
      } else if (c.accept + 10 < written && c.latency() >= kWalkCycles) {
        h.fail("domain a request accepted at %llu, before the mask write, took %llu cycles",
               (unsigned long long)c.accept, (unsigned long long)c.latency());
      }
    } else {
      b_requests++;
      if (c.latency() >= kWalkCycles) {
        h.fail("domain b request accepted at %llu took %llu cycles; its pages are resident",
               (unsigned long long)c.accept, (unsigned long long)c.latency());
      }
    }
  }
  h.note("domain a: %d requests after the mask write, %d walked; domain b: %d requests", a_after, a_walked, b_requests);
  if (a_after == 0 || a_walked != a_after) {
    h.fail("domain a with a zero mask: %d of %d requests after the write walked", a_walked, a_after);
  }
  uint64_t walks_after = leaf_reads(h, world, ca, pa) - leaves_a;
  for (uint64_t va : pb) {
    if (h.axi.reads_of(world.pte_address(cb, va, 0)) != 1) h.fail("domain b page %s walked again", hex(va).c_str());
  }

  // one at a time: each repeated access walks
  for (int round = 0; round < 2; round++) {
    for (uint64_t va : pa) {
      uint64_t before = h.axi.reads_of(world.pte_address(ca, va, 0));
      int id = l2_probe(h, core_a, ca, va);
      expect_latency(h, id, 40, 20000, "zero mask: repeated access walks");
      if (h.axi.reads_of(world.pte_address(ca, va, 0)) != before + 1) h.fail("zero mask: leaf not read again");
      walks_after++;
    }
  }
  for (uint64_t va : pb) expect_latency(h, l2_probe(h, core_b, cb, va), 7, 7, "domain b still resident");

  // counters: every request reached the L2; a's walks after the write dropped their fills
  uint64_t lookups_a = 0, lookups_b = 0;
  for (const Completion& c : h.completions()) {
    if (!c.done) continue;
    (c.request.domain == a ? lookups_a : lookups_b)++;
  }
  uint64_t walks_a = pa.size() + walks_after;
  uint64_t reads_all = h.axi.total_reads;
  struct Expect {
    uint32_t domain;
    int kind;
    uint64_t value;
  };
  std::vector<Expect> expected = {
      {a, kCountLookup, lookups_a},           {a, kCountWalk, walks_a},
      {a, kCountL2Hit, lookups_a - walks_a},  {a, kCountFillDropped, walks_after},
      {a, kCountPteRead, reads_all - pte_b},  {b, kCountLookup, lookups_b},
      {b, kCountWalk, pb.size()},             {b, kCountL2Hit, lookups_b - pb.size()},
      {b, kCountFillDropped, 0},              {b, kCountPteRead, pte_b},
  };
  if (b == a) expected.clear();
  r.settle();
  for (const Expect& e : expected) {
    uint32_t seen = r.apb.read(reg_count(e.domain, e.kind)).data;
    if (seen != (uint32_t)e.value) {
      h.fail("domain %u %s counter %u, expected %llu", e.domain, counter_name(e.kind), seen, (unsigned long long)e.value);
    }
  }
  (void)warm_reads;
  (void)pte_a;

  // the full mask again: one walk, then L2 hits
  r.set_way_mask(a, (1u << Point::l2_ways) - 1);
  h.run(kFlushCycles);
  for (uint64_t va : pa) {
    expect_latency(h, l2_probe(h, core_a, ca, va), 40, 20000, "mask restored: first access walks");
    expect_latency(h, l2_probe(h, core_a, ca, va), 7, 7, "mask restored: cached again");
  }
}

GCR_TEST(part_quota_flush, "lowering an L1 quota flushes the domain from every L1 and lets another domain cache (R12)") {
  start(h);
  Registers r(h);
  World world(h);
  PagePicker picker(h, world);
  uint32_t a = 0, b = 1 % Point::ndomains;
  int other = 1 % Point::ncores;
  Context ca = world.single(a, kModeSv39);
  Context cb = world.single(b, kModeSv39);
  std::vector<uint64_t> pages;
  for (int n = 0; n < 2 * Point::l1_entries; n++) pages.push_back(picker.mapped(ca));
  // a fills the data TLB of core 0 and the instruction TLB of another core
  for (int n = 0; n < Point::l1_entries; n++) {
    issue(h, 0, make_request(ca, pages[n], kLoad));
    issue(h, other, make_request(ca, pages[n], kFetch));
  }
  for (int n = 0; n < Point::l1_entries; n++) {
    expect_latency(h, issue(h, 0, make_request(ca, pages[n], kLoad)), 1, 1, "a fills the data TLB");
    expect_latency(h, issue(h, other, make_request(ca, pages[n], kFetch)), 1, 1, "a fills the instruction TLB");
  }
  uint64_t pb = picker.mapped(cb);
  issue(h, 0, make_request(cb, pb, kLoad));
  expect_latency(h, issue(h, 0, make_request(cb, pb, kLoad)), 7, 7, "b not cached in a full L1");

  int quota = Point::l1_entries / 2;
  r.set_l1_quota(a, quota);
  r.expect(reg_l1_quota(a), "lowered quota");
  h.run(kFlushCycles);
  // every entry of a is gone from both TLBs and from the L2
  for (int n = 0; n < quota; n++) {
    expect_latency(h, issue(h, 0, make_request(ca, pages[n], kLoad)), 40, 20000, "a flushed from the data TLB and the L2");
  }
  expect_latency(h, issue(h, other, make_request(ca, pages[0], kFetch)), 7, 7, "a flushed from the instruction TLB");
  // b now caches; its L2 entry was not flushed
  expect_latency(h, issue(h, 0, make_request(cb, pb, kLoad)), 7, 7, "b fills after the flush");
  expect_latency(h, issue(h, 0, make_request(cb, pb, kLoad)), 1, 1, "b cached after the flush");
  for (int n = 0; n < quota; n++) {
    expect_latency(h, issue(h, 0, make_request(ca, pages[n], kLoad)), 1, 1, "a within its new quota");
  }
  // a past its quota replaces its own entries, never b's
  for (int n = quota; n < 2 * quota; n++) issue(h, 0, make_request(ca, pages[n], kLoad));
  expect_latency(h, issue(h, 0, make_request(cb, pb, kLoad)), 1, 1, "b kept while a replaces its own");
  int hits = 0;
  for (int n = 0; n < 2 * quota; n++) hits += h.completion(issue(h, 0, make_request(ca, pages[n], kLoad))).latency() == 1;
  if (hits > quota) h.fail("a holds %d entries, quota %d", hits, quota);
  // raising the quota flushes nothing
  r.set_l1_quota(a, Point::l1_entries);
  expect_latency(h, issue(h, 0, make_request(cb, pb, kLoad)), 1, 1, "b kept after a quota increase");
}

GCR_TEST(part_rekey, "rekey with the domain's lookups in flight: correct translations, old-key walks not filled, other domain keeps its entries; KEY_STATUS") {
  start(h);
  Registers r(h);
  World world(h);
  PagePicker picker(h, world);
  uint32_t a = 0, b = 1 % Point::ndomains;
  int core_a = 0, core_b = 1 % Point::ncores;
  r.set_l1_quota(a, 0);
  r.set_l1_quota(b, 0);
  h.run(kFlushCycles);
  Context ca = world.single(a, kModeSv39);
  Context cb = world.single(b, kModeSv39);
  std::vector<uint64_t> traffic_a, idle_a, pb;
  for (int n = 0; n < 6; n++) traffic_a.push_back(picker.mapped(ca, -1, 1));
  for (int n = 0; n < 6; n++) idle_a.push_back(picker.mapped(ca, -1, 1));
  for (int n = 0; n < 6; n++) pb.push_back(picker.mapped(cb, -1, 1));
  for (auto* list : {&traffic_a, &idle_a}) {
    for (uint64_t va : *list) issue(h, core_a, make_request(ca, va, kLoad));
  }
  for (uint64_t va : pb) issue(h, core_b, make_request(cb, va, kLoad));

  // the next key of a: the word already on the port, then two chosen words
  DomainKey old_key = h.key(a);
  if (!h.entropy.valid) h.run_until([&] { return h.entropy.valid; }, 10, "entropy word presented");
  DomainKey new_key;
  new_key.w0 = h.entropy.data;
  new_key.w1 = h.random();
  new_key.p = h.random();
  h.entropy.script = {new_key.w1, new_key.p};
  // pages whose set is the same under both keys: a fill of an old-key walk
  // would be found by a new-key lookup
  std::vector<uint64_t> same_set;
  std::set<uint64_t> taken;
  for (long tries = 0; tries < 2000000 && same_set.size() < 3; tries++) {
    uint64_t va = (h.random() & ((1ull << 38) - 1)) & ~0xfffull;
    BankSet old_at = keyed_bank_set(old_key, va >> 12, 0, Point::set_bits());
    BankSet new_at = keyed_bank_set(new_key, va >> 12, 0, Point::set_bits());
    if (old_at.bank != new_at.bank || old_at.set != new_at.set || taken.count(va >> 12)) continue;
    taken.insert(va >> 12);
    world.reserve(ca, va, 0);
    // the first page has D clear: its store sets D by a forced walk, re-sent with the old index
    uint64_t flags = same_set.empty() ? ((kGood & ~kPteD) | kRwx) : (kGood | kRwx);
    world.map(ca, va, 0, world.fresh_ppn(0), flags);
    same_set.push_back(va);
  }
  if (same_set.size() < 3) {
    h.fail("no page with the same set under both keys");
    return;
  }

  std::vector<size_t> turn(Point::ncores, 0);
  size_t first_id = h.completions().size();
  uint64_t leaf_b = leaf_reads(h, world, cb, pb);
  loop_pages(h, core_a, ca, traffic_a, turn);
  if (core_b != core_a) loop_pages(h, core_b, cb, pb, turn);
  h.run(300);
  // slow walks looked up with the old key, answered after the switch
  h.axi.latency_min = h.axi.latency_max = 200;
  // one per L1 TLB, so that none waits for a free miss register
  std::vector<int> old_walks;
  Request clean_store = make_request(ca, same_set[0], kStore);
  clean_store.adue = true;
  old_walks.push_back(h.submit(core_a, clean_store));
  old_walks.push_back(h.submit(core_a, make_request(ca, same_set[1], kFetch)));
  old_walks.push_back(h.submit(core_b, make_request(ca, same_set[2], kFetch)));
  h.run_until(
      [&] {
        for (int id : old_walks) {
          if (!h.completion(id).accepted) return false;
        }
        return true;
      },
      200, "old-key walks accepted");
  h.run(12);
  size_t words_before = h.entropy.words.size();
  uint64_t rekey_written = h.now;
  r.write(kRegRekey, a, "REKEY");
  h.run_until([&] { return h.entropy.words.size() >= words_before + 3; }, 200, "rekey words");
  h.run(1500);
  stop_sources(h);
  h.axi.latency_min = 40;
  h.drain();
  if (h.entropy.words.size() >= words_before + 3) {
    h.note("REKEY written at %llu, new key words taken at %llu, %llu and %llu",
           (unsigned long long)rekey_written, (unsigned long long)h.entropy.word_cycle[words_before],
           (unsigned long long)h.entropy.word_cycle[words_before + 1],
           (unsigned long long)h.entropy.word_cycle[words_before + 2]);
  }
  for (int id : old_walks) {
    if (h.completion(id).respond <= h.entropy.word_cycle.back()) {
      h.fail("old-key walk accepted at %llu answered at %llu, before the third word of the new key; the case is not exercised",
             (unsigned long long)h.completion(id).accept, (unsigned long long)h.completion(id).respond);
    }
  }
  if (h.entropy.words.size() != words_before + 3) {
    h.fail("rekey drew %zu words, expected 3", h.entropy.words.size() - words_before);
  } else if (h.entropy.words[words_before] != new_key.w0 || h.entropy.words[words_before + 2] != new_key.p) {
    h.fail("test error: the new key is not the one planned");
  }
  r.sync_keys_from_entropy();
  r.model.rekey_pending = 0;
  r.expect(kRegKeyStatus, "after the rekey");

  for (size_t id = first_id; id < h.completions().size(); id++) {
    const Completion& c = h.completion((int)id);
    if (c.request.domain == b && c.done && c.latency() >= kWalkCycles) {
      h.fail("domain b request at %llu took %llu cycles across a rekey of domain a",
             (unsigned long long)c.accept, (unsigned long long)c.latency());
    }
  }
  if (leaf_reads(h, world, cb, pb) != leaf_b) h.fail("domain b walked during the rekey of domain a");
  for (uint64_t va : pb) expect_latency(h, l2_probe(h, core_b, cb, va), 7, 7, "domain b entries kept");

  // old-key walks were not filled: the new-key lookup of the same set misses
  for (uint64_t va : same_set) {
    expect_latency(h, l2_probe(h, core_a, ca, va), 40, 20000, "old-key walk not filled");
    expect_latency(h, l2_probe(h, core_a, ca, va), 7, 7, "filled under the new key");
  }
  // pages not touched since the rekey were flushed with the switch: they walk, then hit
  for (uint64_t va : idle_a) {
    expect_latency(h, l2_probe(h, core_a, ca, va), 40, 20000, "new key: flushed page walks");
    expect_latency(h, l2_probe(h, core_a, ca, va), 7, 7, "new key: then hits");
  }
}

GCR_TEST(part_disjoint, "no fill evicts another domain's entry: a's resident pages still hit after b, with a disjoint mask, fills the same sets") {
  start(h);
  Registers r(h);
  World world(h);
  uint32_t a = 0, b = 1 % Point::ndomains;
  if (a == b) return;
  int core_a = 0, core_b = 1 % Point::ncores;
  r.set_l1_quota(a, 0);
  r.set_l1_quota(b, 0);
  int half = Point::l2_ways / 2;
  uint32_t mask_a = (1u << half) - 1;
  uint32_t mask_b = ((1u << Point::l2_ways) - 1) & ~mask_a;
  r.set_way_mask(a, mask_a);
  r.set_way_mask(b, mask_b);
  h.run(kFlushCycles);
  Context ca = world.single(a, kModeSv39);
  Context cb = world.single(b, kModeSv39);
  std::vector<uint32_t> slots;
  while (slots.size() < 4) {
    uint32_t slot = (uint32_t)(h.random() % 4) << 16 | (uint32_t)(h.random() % Point::sets_per_bank);
    if (std::find(slots.begin(), slots.end(), slot) == slots.end()) slots.push_back(slot);
  }
  std::set<uint64_t> taken;
  std::vector<uint64_t> pa = pages_in_slots(h, world, ca, h.key(a), slots, half, taken);
  std::vector<uint64_t> pb = pages_in_slots(h, world, cb, h.key(b), slots, 3 * (Point::l2_ways - half), taken);
  for (uint64_t va : pa) issue(h, core_a, make_request(ca, va, kLoad));
  for (uint64_t va : pa) expect_latency(h, l2_probe(h, core_a, ca, va), 7, 7, "a fills its own ways");
  uint64_t leaves_a = leaf_reads(h, world, ca, pa);

  // b fills the same sets three times over, from every core
  std::vector<int> ids;
  for (size_t n = 0; n < pb.size(); n++) ids.push_back(h.submit((int)(n % Point::ncores), make_request(cb, pb[n], n % 2 ? kLoad : kFetch)));
  h.drain();
  for (int round = 0; round < 2; round++) {
    for (size_t n = 0; n < pb.size(); n++) h.submit(core_b, make_request(cb, pb[(n * 7 + round) % pb.size()], kLoad));
    h.drain();
  }
  for (uint64_t va : pa) expect_latency(h, l2_probe(h, core_a, ca, va), 7, 7, "a's entry survives b's fills");
  if (leaf_reads(h, world, ca, pa) != leaves_a) h.fail("a's pages walked again after b filled the same sets");
  // superpages: b fills its groups of the superpage array three times over
  std::vector<uint64_t> big_a, big_b;
  int group = Point::sp_entries / Point::l2_ways;
  for (int n = 0; n < 4 && n < half * group; n++) {
    uint64_t va = world.fresh_va(ca, 1);
    world.map(ca, va, 1, world.fresh_ppn(1), kGood | kRwx);
    big_a.push_back(va);
    issue(h, core_a, make_request(ca, va, kLoad));
  }
  for (int n = 0; n < 3 * (Point::l2_ways - half) * group; n++) {
    uint64_t va = world.fresh_va(cb, 1);
    world.map(cb, va, 1, world.fresh_ppn(1), kGood | kRwx);
    big_b.push_back(va);
    h.submit(n % Point::ncores, make_request(cb, va + 0x5000, n % 2 ? kLoad : kFetch));
  }
  h.drain();
  uint64_t big_reads = 0;
  for (uint64_t va : big_a) big_reads += h.axi.reads_of(world.pte_address(ca, va, 1));
  for (uint64_t va : big_a) expect_latency(h, l2_probe(h, core_a, ca, va + 0x7000), 7, 7, "a's superpage survives b's fills");
  for (uint64_t va : big_a) big_reads -= h.axi.reads_of(world.pte_address(ca, va, 1));
  if (big_reads != 0) h.fail("a's superpages walked again after b filled the superpage array");

  // b keeps using its own ways: its last fills of each set hit
  int b_hits = 0;
  for (uint64_t va : pb) b_hits += h.completion(l2_probe(h, core_b, cb, va)).latency() == 7;
  h.note("%d of %zu b pages resident after the fills (its ways hold %d per set)", b_hits, pb.size(), Point::l2_ways - half);
  if (b_hits > (int)slots.size() * (Point::l2_ways - half)) h.fail("b holds more entries than its ways in the shared sets");
  r.settle();
  for (uint32_t d : {a, b}) {
    uint32_t seen = r.apb.read(reg_count(d, kCountFillDropped)).data;
    if (seen != 0) h.fail("domain %u: %u fills dropped, expected 0", d, seen);
  }
}
