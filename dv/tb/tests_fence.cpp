#include <algorithm>
#include <cstdio>
#include <map>

#include "apb.h"
#include "fence_support.h"
#include "harness.h"
#include "port_bits.h"
#include "test_support.h"

using namespace gcr;

namespace {

constexpr int kDiscardHold = 2;
constexpr int kRestartHold = 2;

uint64_t mapped(World& world, Context& context, int level) {
  uint64_t va = world.fresh_va(context, level);
  world.map(context, va, level, world.fresh_ppn(level), kGood | kRwx);
  return va;
}

FenceFilter address_filter(bool asid = false) {
  FenceFilter filter;
  filter.address = true;
  filter.asid = asid;
  return filter;
}

// a level-1 table that maps the 2 MiB page of `va` as one new leaf
uint64_t replacement_table(Harness& h, World& world, uint64_t va) {
  uint64_t table = h.tables.alloc_table_pages(1, 1);
  h.memory.write((table << 12) + ((va >> 21) & 0x1ff) * 8,
                 make_pte(world.fresh_ppn(1), kGood | kRwx));
  return table;
}

bool idle_port(const FencePort& port) {
  return port.queue.empty() && !port.presenting && port.outstanding < 0;
}

bool stop_fences(Harness& h) {
  for (FencePort& port : h.fence_ports) port.queue.clear();
  return h.run_until([&] { return h.fences_idle(); }, 20000, "fences to finish");
}

}  // namespace

GCR_TEST(fence_c1_held, "C1: a walk response held at core 1 leaves the port before done of a matching SFENCE.VMA") {
  start(h);
  h.axi.value_at_return = true;
  World world(h);
  Context context = world.single(0, kModeSv39);
  CorePort& held = h.cores[1];
  for (int round = 0; round < 4; round++) {
    int level = round == 3 ? 1 : 0;
    uint64_t va = mapped(world, context, level);
    held.readiness = Readiness::Hold;
    int miss = h.submit(1, make_request(context, va + 0x18, round & 1 ? kFetch : kLoad));
    h.run_until([&] { return held.rsp_pending; }, 20000, "response held at core 1");
    scoped_write(h, world, context, va, level, make_pte(world.fresh_ppn(level), kGood | kRwx),
                 true);
    FenceFilter filter = address_filter(round & 1);
    filter.domain_only = round == 2;
    int fence = h.submit_fence(0, fence_for(context, va + 0x800, filter), h.now);
    h.run(200);
    const FenceRecord* record = h.fence_of(fence);
    if (!record) {
      h.fail("C1 round %d: fence not accepted while core 1 held a response", round);
    } else if (record->raised != ~0ull) {
      h.fail("C1 round %d: done raised in %llu while core 1 held a matching response", round,
             (unsigned long long)record->raised);
    }
    held.readiness = Readiness::Always;
    if (!wait_fence(h, fence)) return;
    record = h.fence_of(fence);
    const Completion& c = h.completion(miss);
    if (!c.done) {
      h.fail("C1 round %d: the held response never left", round);
    } else if (record && record->raised <= c.respond) {
      h.fail("C1 round %d: done raised in %llu, the held response left in %llu", round,
             (unsigned long long)record->raised, (unsigned long long)c.respond);
    }
    int again1 = issue(h, 1, make_request(context, va + 0x20, kLoad));
    int again0 = issue(h, 0, make_request(context, va + 0x28, kLoad));
    if (!is_current(h, again1) || !is_current(h, again0)) {
      h.fail("C1 round %d: a translation after done did not use the new table", round);
    }
  }
}

GCR_TEST(fence_c2_hit_a1, "C2: core 1 hits an old L1 entry from A-1 to A+2 with its responses held; done waits for every old one") {
  start(h);
  h.axi.value_at_return = true;
  World world(h);
  Context context = world.single(0, kModeSv39);
  OffsetTally tally;
  CorePort& held = h.cores[1];
  for (int target = -1; target <= 2; target++) {
    for (int attempt = 0; attempt < 3 && !tally.reached.count(target); attempt++) {
      uint64_t va = mapped(world, context, 0);
      Request request = make_request(context, va + 0x40, kLoad);
      issue(h, 1, request);
      Outcome old = current_outcome(h, request);
      scoped_write(h, world, context, va, 0, make_pte(world.fresh_ppn(0), kGood | kRwx), true);
      held.readiness = Readiness::Hold;
      uint64_t when = h.now + 4;
      int fence = h.submit_fence(0, fence_for(context, va, address_filter(attempt & 1)), when);
      int id = h.submit(1, request, when + target);
      h.run_until([&] { return h.fence_of(fence) && h.completion(id).accepted; }, 2000,
                  "fence and hit accepted");
      h.run(200);
      const FenceRecord* record = h.fence_of(fence);
      if (record && record->raised != ~0ull && held.rsp_pending && held.rsp_last[1] == old.pa &&
          !old.fault) {
        h.fail("C2 offset %d: done raised in %llu while core 1 held the old translation", target,
               (unsigned long long)record->raised);
      }
      held.readiness = Readiness::Always;
      if (!wait_fence(h, fence)) return;
      h.drain();
      record = h.fence_of(fence);
      const Completion& c = h.completion(id);
      if (!record || !c.accepted) continue;
      int offset = (int)((int64_t)c.accept - (int64_t)record->accept);
      tally.add(offset);
      if (c.done && same_response(c.seen, old) && !is_current(h, id) && record->raised <= c.respond) {
        h.fail("C2 offset %d: old translation left in %llu, done raised in %llu", offset,
               (unsigned long long)c.respond, (unsigned long long)record->raised);
      }
      int again = issue(h, 1, request);
      if (!is_current(h, again)) h.fail("C2 offset %d: core 1 hit the old entry after done", offset);
    }
  }
  tally.require(h, -1, 2, "C2 hit offset from A");
}

GCR_TEST(fence_c3_insert, "C3: root PTEs of every walker return together, one walk ends on a superpage, and SFENCE.VMA without address replaces the level-1 tables") {
  start(h);
  World world(h);
  fixed_memory(h, 24, true);
  int walks = std::min(Point::nwalkers, 6);
  OffsetTally tally;
  for (int d = -1; d <= walks + 6; d++) {
    restart(h);
    Context context = world.single(0, kModeSv39);
    std::vector<uint64_t> vas, roots, old_tables, new_tables;
    for (int k = 0; k < walks; k++) {
      uint64_t region = world.fresh_va(context, 2);
      int level = k == 0 ? 1 : 0;
      uint64_t va = region + ((h.random() % 512) << 21);
      if (level == 0) va += (h.random() % 512) << 12;
      world.map(context, va, level, world.fresh_ppn(level), kGood | kRwx);
      roots.push_back(world.pte_address(context, va, 2));
      old_tables.push_back(pte_ppn(h.memory.read(roots.back())));
      new_tables.push_back(replacement_table(h, world, va));
      vas.push_back(va);
    }
    std::vector<int> ids;
    uint64_t when = h.now + 2;
    for (int k = 0; k < walks; k++) {
      int access = (k / Point::ncores) & 1 ? kFetch : kLoad;
      ids.push_back(h.submit(k % Point::ncores, make_request(context, vas[k], access), when));
    }
    uint64_t first = ~0ull;
    for (int k = 0; k < walks; k++) first = std::min(first, wait_read_issued(h, roots[k], when));
    if (first == ~0ull) continue;
    h.run_until([&] { return h.now >= first + d; }, 1000, "fence cycle");
    for (int k = 0; k < walks; k++) {
      scoped_write(h, world, context, vas[k], 2, make_pte(new_tables[k], kPteV), false);
    }
    int fence = h.submit_fence(Point::ncores - 1, fence_for(context, 0, FenceFilter()), h.now);
    if (!wait_fence(h, fence)) return;
    h.drain();
    const FenceRecord* record = h.fence_of(fence);
    if (!record) continue;
    tally.add((int)((int64_t)record->accept - (int64_t)first));
    for (int k = 0; k < walks; k++) expect_new_after_a1(h, ids[k], record->accept, "C3 walk");
    std::vector<int> after;
    for (int k = 0; k < walks; k++) {
      after.push_back(h.submit((k + 1) % Point::ncores,
                               make_request(context, (vas[k] & ~0x1fffffull) + 0x3000, kLoad)));
    }
    h.drain();
    for (int id : after) {
      if (!is_current(h, id)) h.fail("C3 offset %d: a walk after done used the old table", d);
    }
    for (const AxiRead& read : h.axi.log) {
      if (read.accept <= record->raised) continue;
      for (uint64_t table : old_tables) {
        if ((read.address >> 12) == table) {
          h.fail("C3 offset %d: read %s of a replaced level-1 table in %llu, after done in %llu",
                 d, hex(read.address).c_str(), (unsigned long long)read.accept,
                 (unsigned long long)record->raised);
        }
      }
    }
  }
  tally.require(h, -1, walks + 6, "C3 fence offset from the first root PTE return");
}

GCR_TEST(fence_c4_valid_s3, "C4: misses on page P accepted from A to A+4 while P's fill meets its address fence in the bank") {
  start(h);
  World world(h);
  fixed_memory(h, 20, true);
  Context context = world.single(0, kModeSv39);
  OffsetTally fill_tally, miss_tally;
  for (int d = 0; d <= 10; d++) {
    for (int k = 0; k <= 4; k++) {
      uint64_t va = mapped(world, context, 0);
      uint64_t leaf = world.pte_address(context, va, 0);
      int walk = h.submit(0, make_request(context, va, kLoad), h.now);
      uint64_t returned = wait_read_issued(h, leaf, h.now);
      if (returned == ~0ull) continue;
      uint64_t when = returned + 1 + d;
      h.run_until([&] { return h.now >= when; }, 1000, "fence cycle");
      scoped_write(h, world, context, va, 0, make_pte(world.fresh_ppn(0), kGood | kRwx), true);
      int fence = h.submit_fence(0, fence_for(context, va, address_filter(k & 1)), when);
      int miss = h.submit(1, make_request(context, va + 8, kLoad), when + k);
      if (!wait_fence(h, fence)) return;
      h.drain();
      const FenceRecord* record = h.fence_of(fence);
      if (!record) continue;
      fill_tally.add((int)(record->accept - returned));
      miss_tally.add((int)((int64_t)h.completion(miss).accept - (int64_t)record->accept));
      expect_new_after_a1(h, walk, record->accept, "C4 walking request");
      expect_new_after_a1(h, miss, record->accept, "C4 miss");
    }
  }
  fill_tally.require(h, 1, 11, "C4 fence offset from the leaf return");
  miss_tally.require(h, 0, 4, "C4 miss offset from A");
}

GCR_TEST(fence_c5_walk_cache, "C5: a walk's last read returns from A-1 to A+2 of SFENCE.VMA without address that replaces the root PTE, with a second walk starting near A+1") {
  start(h);
  World world(h);
  fixed_memory(h, 24, true);
  Context context = world.single(0, kModeSv39);
  OffsetTally leaf_tally, second_tally;
  for (int m = -1; m <= 2; m++) {
    for (int j = -5; j <= 1; j++) {
      uint64_t region = world.fresh_va(context, 2);
      uint64_t x = region + ((h.random() % 256) << 21) + ((h.random() % 256) << 12);
      uint64_t y = x + 0x1000 * (1 + h.random() % 200);
      world.map(context, x, 0, world.fresh_ppn(0), kGood | kRwx);
      world.map(context, y, 0, world.fresh_ppn(0), kGood | kRwx);
      uint64_t leaf = world.pte_address(context, x, 0);
      uint64_t table = replacement_table(h, world, x);
      int first = h.submit(0, make_request(context, x, kLoad), h.now);
      uint64_t returned = wait_read_issued(h, leaf, h.now);
      if (returned == ~0ull) continue;
      uint64_t when = returned - m;
      int second = h.submit(1, make_request(context, y, kLoad), when + j);
      h.run_until([&] { return h.now >= when; }, 1000, "fence cycle");
      scoped_write(h, world, context, x, 2, make_pte(table, kPteV), false);
      FenceFilter filter;
      filter.asid = j & 1;
      int fence = h.submit_fence(0, fence_for(context, 0, filter), when);
      if (!wait_fence(h, fence)) return;
      h.drain();
      const FenceRecord* record = h.fence_of(fence);
      if (!record) continue;
      leaf_tally.add((int)((int64_t)returned - (int64_t)record->accept));
      second_tally.add((int)((int64_t)h.completion(second).accept - (int64_t)record->accept));
      expect_new_after_a1(h, first, record->accept, "C5 first walk");
      expect_new_after_a1(h, second, record->accept, "C5 second walk");
      int again_x = issue(h, 1, make_request(context, x + 8, kLoad));
      int again_y = issue(h, 0, make_request(context, y + 8, kLoad));
      if (!is_current(h, again_x) || !is_current(h, again_y)) {
        h.fail("C5 leaf offset %d second offset %d: a translation after done used the old root PTE",
               m, j);
      }
    }
  }
  leaf_tally.require(h, -1, 2, "C5 leaf return offset from A");
  second_tally.require(h, -5, 1, "C5 second request offset from A");
}

GCR_TEST(fence_c6_starve, "C6: core 0 loops on loads while every other core sends SFENCE.VMA without filters back to back") {
  start(h);
  World world(h);
  h.axi.latency_min = 40;
  h.axi.latency_max = 60;
  h.axi.value_at_return = true;
  Context context = world.single(0, kModeSv39);
  std::vector<uint64_t> pages;
  for (int n = 0; n < 2 * Point::l1_entries + 4; n++) pages.push_back(mapped(world, context, 0));
  for (uint64_t va : pages) h.submit(0, make_request(context, va, kLoad));
  h.drain();

  uint64_t count = plusarg_number("count", 60);
  uint64_t issued = 0;
  CorePort& port = h.cores[0];
  port.pick_by_ready = true;
  port.source = [&](int, unsigned ready, Request& request) {
    if (issued >= count || !(ready & 2)) return false;
    request = make_request(context, pages[issued % pages.size()] + 8 * (issued % 512), kLoad);
    issued++;
    return true;
  };
  ReadyWatch watch;
  h.on_cycle = [&] { watch.sample(h); };
  uint64_t next_write = h.now + 100;
  uint64_t first = h.completions().size();
  h.run_until([&] {
    if (issued >= count) return true;
    for (int c = 1; c < Point::ncores; c++) {
      if (idle_port(h.fence_ports[c])) h.submit_fence(c, fence_for(context, 0, FenceFilter()), h.now);
    }
    if (h.now >= next_write) {
      uint64_t va = pages[h.random() % pages.size()];
      scoped_write(h, world, context, va, 0, make_pte(world.fresh_ppn(0), kGood | kRwx), true);
      next_write = h.now + 150;
    }
    return false;
  }, 2000000, "core 0 loads issued");
  port.source = nullptr;
  port.pick_by_ready = false;
  h.run_until([&] {
    for (int c = 1; c < Point::ncores; c++) {
      if (idle_port(h.fence_ports[c]) && !h.idle()) {
        h.submit_fence(c, fence_for(context, 0, FenceFilter()), h.now);
      }
    }
    return h.idle();
  }, 2000000, "core 0 loads answered");
  h.on_cycle = nullptr;
  if (!stop_fences(h)) return;

  // each discard costs at most one more attempt, and each attempt at most a walk
  // of NCORES + 3 tries of three reads
  uint64_t per_walk = (uint64_t)(Point::ncores + 3) * 3 * (h.axi.latency_max + 16) + 64;
  uint64_t bound = (uint64_t)(kDiscardHold + Point::ncores + 1) * per_walk;
  uint64_t worst = 0;
  for (size_t n = first; n < h.completions().size(); n++) {
    const Completion& c = h.completions()[n];
    if (c.core != 0) continue;
    if (!c.done) h.fail("C6: core 0 request %zu never answered", n);
    worst = std::max(worst, c.latency());
  }
  h.note("C6: %llu core 0 loads, longest latency %llu (bound %llu), %llu cycles with a fence "
         "refused at its port, %zu fences",
         (unsigned long long)issued, (unsigned long long)worst, (unsigned long long)bound,
         (unsigned long long)watch.refusals, h.fence_log.size());
  if (worst > bound) h.fail("C6: core 0 latency %llu over the progress bound %llu",
                            (unsigned long long)worst, (unsigned long long)bound);
  if (watch.refusals == 0) h.fail("C6: fence ready never dropped under the fence stream");
}

namespace {

// fence ready of a core that never fences, sampled in the cycles where no fence of
// an earlier cycle waits for its broadcast, so that low means a progress hold
struct HoldWatch {
  int observer = 0;
  std::map<uint64_t, bool> open;
  uint64_t last_broadcast = 0;
  size_t base = 0;
  size_t seen = 0;
  std::vector<uint64_t> broadcast;  // per fence log entry from `base`
  void start(const Harness& h) {
    base = seen = h.fence_log.size();
    for (const FenceRecord& record : h.fence_log) last_broadcast = std::max(last_broadcast, record.accept + 1);
  }
  void sample(Harness& h) {
    bool backlog = last_broadcast >= h.now;
    for (; seen < h.fence_log.size(); seen++) {
      uint64_t accept = h.fence_log[seen].accept;
      last_broadcast = std::max(accept + 1, last_broadcast + 1);
      broadcast.push_back(last_broadcast);
      backlog = backlog || accept < h.now;
    }
    if (!backlog) open[h.now] = get_bits(h.top->s_fence_ready, observer, 1);
  }
  uint64_t first_closed(uint64_t from) const {
    for (auto it = open.lower_bound(from); it != open.end(); ++it) {
      if (!it->second) return it->first;
    }
    return ~0ull;
  }
};

struct WalkRead {
  uint64_t arvalid;
  uint64_t beat;
};

// reads of the walk's PTEs from `after` on, with their data beats
std::vector<WalkRead> walk_reads(const Harness& h, const std::vector<uint64_t>& addresses,
                                 uint64_t after) {
  std::vector<WalkRead> reads;
  for (const AxiRead& read : h.axi.return_log) {
    if (read.accept < after) continue;
    if (std::find(addresses.begin(), addresses.end(), read.address) == addresses.end()) continue;
    reads.push_back(WalkRead{read.accept, read.returned});
  }
  std::sort(reads.begin(), reads.end(),
            [](const WalkRead& a, const WalkRead& b) { return a.arvalid < b.arvalid; });
  return reads;
}

// earliest cycle by which two fences of the walk's context, broadcast at least two
// cycles apart and after the request was accepted, have been broadcast
uint64_t second_fence(const HoldWatch& watch, uint64_t accept) {
  uint64_t first = ~0ull;
  for (uint64_t b : watch.broadcast) {
    if (b <= accept) continue;
    if (first == ~0ull) first = b;
    else if (b >= first + 2) return b;
  }
  return ~0ull;
}

// probes or scans the set array
bool uses_set_array(const FenceRequest& f) {
  int type = f.type == 3 ? kHfenceGvma : f.type;
  if (type == kSfenceVma) return f.address_valid || f.asid_valid;
  if (type == kHfenceVvma) return f.address_valid || f.asid_valid || f.vmid_valid;
  return f.vmid_valid;
}

}  // namespace

GCR_TEST(fence_restart_bound, "walk hold and lookup-starvation hold: one walk under fences of its context from every core but one, checked at the fence port of that core") {
  start(h);
  World world(h);
  h.axi.keep_log = true;
  h.axi.value_at_return = true;
  h.axi.arready_probability = 1.0;
  Context context = world.single(0, kModeSv39);
  Registers r(h);
  int observer = Point::ncores - 1;
  int sets = Point::sets_per_bank;
  int walk_holds = 0;
  for (int round = 0; round < 7; round++) {
    // rounds 0 to 3 send fences that only clear, so only the walk hold can close the
    // ports, and stop once it has; rounds 1 to 3 start them at the walk's first read, so
    // that the restarts counted from that read close the ports. The later rounds mix
    // probes, scans and clears
    bool clears_only = round < 4;
    bool from_first_read = round >= 1 && round < 4;
    uint64_t region = world.fresh_va(context, 2);
    uint64_t x = region + ((h.random() % 512) << 21) + ((h.random() % 512) << 12);
    uint64_t z = x ^ 0x1000;
    world.map(context, x, 0, world.fresh_ppn(0), kGood | kRwx);
    world.map(context, z, 0, world.fresh_ppn(0), kGood | kRwx);
    std::vector<uint64_t> addresses = {world.pte_address(context, x, 2),
                                       world.pte_address(context, x, 1),
                                       world.pte_address(context, x, 0)};
    HoldWatch watch;
    watch.observer = observer;
    watch.start(h);
    h.on_cycle = [&] { watch.sample(h); };
    uint64_t begin = h.now;
    int id = h.submit(0, make_request(context, x, kLoad), begin);
    bool stopped = false;
    int turn = 0;
    auto drive_fences = [&] {
      if (h.completion(id).done) return true;
      if (from_first_read && !reads_after(h, addresses[0], begin - 1)) return false;
      if (clears_only && !stopped && h.completion(id).accepted &&
          watch.first_closed(h.completion(id).accept) != ~0ull) {
        stopped = true;
        for (FencePort& port : h.fence_ports) port.queue.clear();
      }
      for (int c = 0; c < Point::ncores && !stopped; c++) {
        if (c == observer || !idle_port(h.fence_ports[c])) continue;
        FenceFilter filter;
        uint64_t va = x;
        switch (clears_only ? 0 : turn++ % 4) {
          case 0: break;
          case 1: filter.asid = true; break;
          case 2: filter = address_filter(true); va = z; break;
          default: filter = address_filter(false); break;
        }
        h.submit_fence(c, fence_for(context, va, filter), h.now);
      }
      return false;
    };
    // in the clear rounds the LOOKUP counter is read throughout: a response discarded
    // after the walk hold (by a fence that waited at its port through the hold) is
    // re-sent, and the walk of the re-send is told apart by that second lookup
    uint32_t lookups_base = r.apb.read(reg_count(context.domain, kCountLookup)).data;
    uint64_t resent_after = ~0ull;
    uint64_t previous_setup = h.now;
    while (!drive_fences()) {
      if (h.now > begin + 400000) {
        h.fail("round %d: timeout waiting for the walk under the fence stream", round);
        break;
      }
      if (!clears_only) {
        h.step();
        continue;
      }
      ApbResult result = r.apb.read(reg_count(context.domain, kCountLookup));
      if (resent_after == ~0ull && result.data - lookups_base >= 2) resent_after = previous_setup - 3;
      previous_setup = result.setup;
    }
    if (!stop_fences(h)) return;
    h.on_cycle = nullptr;
    const Completion& c = h.completion(id);
    if (!c.done) return;
    uint64_t attempts = reads_after(h, addresses[0], begin - 1);
    std::vector<WalkRead> reads = walk_reads(h, addresses, c.accept);
    uint64_t walk_end = std::min(c.respond, resent_after);
    while (!reads.empty() && reads.back().arvalid >= walk_end) reads.pop_back();
    if (resent_after != ~0ull) {
      h.note("round %d: the walk's response was discarded and re-sent by A%+lld; the walk hold is "
             "checked on the reads before that", round, (long long)(resent_after - c.accept));
    }
    uint64_t closed = watch.first_closed(c.accept);
    uint64_t earliest = second_fence(watch, c.accept);
    size_t fences = watch.broadcast.size();
    auto fence_at = [&](size_t n) -> const FenceRecord& { return h.fence_log[watch.base + n]; };
    h.note("restart bound round %d (%s): %llu attempts, %zu PTE reads, latency %llu, %zu fences, "
           "ports first closed in A%+lld, second fence two cycles apart in A%+lld",
           round, clears_only ? "clears" : "mixed", (unsigned long long)attempts, reads.size(),
           (unsigned long long)c.latency(), fences,
           closed == ~0ull ? -1ll : (long long)(closed - c.accept),
           earliest == ~0ull ? -1ll : (long long)(earliest - c.accept));
    if (attempts > (uint64_t)(Point::ncores + 3) * (Point::ncores + 3)) {
      h.fail("round %d: %llu walk attempts for one request, bound (NCORES+3)^2", round,
             (unsigned long long)attempts);
    }
    if (!is_current(h, id)) h.fail("round %d: the walk did not return the current translation", round);

    // no hold closes the ports before the cycle after two fences of the context
    // broadcast two cycles apart, unless the lookup-starvation rule allows it
    int starved_cycles = 0;
    for (const auto& entry : watch.open) {
      uint64_t x_cycle = entry.first;
      if (entry.second || x_cycle <= c.accept || x_cycle > c.respond) continue;
      if (earliest != ~0ull && x_cycle >= earliest + 1) continue;
      bool starved = !clears_only && x_cycle >= (uint64_t)2 * sets && c.accept < x_cycle - 2 * sets;
      for (uint64_t y = x_cycle - 2 * sets; starved && y < x_cycle; y++) {
        bool busy = false;
        for (size_t n = 0; n < fences && !busy; n++) {
          busy = uses_set_array(fence_at(n).request) && watch.broadcast[n] <= y && fence_at(n).raised > y;
        }
        starved = busy;
      }
      starved_cycles += starved;
      if (!starved) {
        h.fail("round %d: fence ports closed in A%+lld of the request, before the cycle after a "
               "second fence of its context (A%+lld) and not by the lookup-starvation rule", round,
               (long long)(x_cycle - c.accept),
               earliest == ~0ull ? -1ll : (long long)(earliest + 1 - c.accept));
      }
    }
    if (starved_cycles) {
      h.note("round %d: %d closed cycles before the second fence, each after 2S cycles of probes "
             "or scans", round, starved_cycles);
    }
    if (!clears_only || reads.empty()) continue;

    // restarts by the rule, from the walk's first read on
    uint64_t first = reads.front().arvalid;
    uint64_t last_beat = reads.back().beat;
    int restarts = 0;
    uint64_t pending_until = 0, second_restart = ~0ull;
    for (size_t n = 0; n < fences && second_restart == ~0ull; n++) {
      uint64_t b = watch.broadcast[n];
      if (b < first || b > last_beat + 2 || b >= walk_end || b <= pending_until) continue;
      uint64_t resume = b + 2;
      for (const WalkRead& read : reads) {
        if (read.arvalid <= b + 1 && read.beat >= b) resume = std::max(resume, read.beat + 2);
      }
      pending_until = resume;
      if (++restarts == 2) second_restart = b;
    }
    if (second_restart == ~0ull) {
      h.note("round %d: fewer than two restarts counted from the first read; walk hold not checked",
             round);
      continue;
    }
    walk_holds++;
    h.note("round %d: second restart counted in A%+lld, ports closed in A%+lld, last data beat in "
           "A%+lld, response in A%+lld", round, (long long)(second_restart - c.accept),
           (long long)(closed - c.accept), (long long)(last_beat - c.accept),
           (long long)(c.respond - c.accept));
    uint64_t by = watch.first_closed(second_restart + 1);
    auto observed = watch.open.lower_bound(second_restart + 1);
    if (observed != watch.open.end() && observed->first <= last_beat + 3 && observed->second) {
      h.fail("round %d: fence ports open in A%+lld, after the second restart counted in A%+lld",
             round, (long long)(observed->first - c.accept), (long long)(second_restart - c.accept));
    }
    uint64_t from = std::min(closed, by);
    for (auto it = watch.open.lower_bound(from); it != watch.open.end() && it->first <= last_beat + 3; ++it) {
      if (it->second) {
        h.fail("round %d: fence ports open again in A%+lld, before the third cycle after the walk's "
               "last data beat (A%+lld)", round, (long long)(it->first - c.accept),
               (long long)(last_beat + 3 - c.accept));
        break;
      }
    }
    auto at_response = watch.open.lower_bound(c.respond);
    if (at_response == watch.open.end() || !at_response->second || at_response->first != c.respond) {
      h.fail("round %d: fence ports not open in A%+lld, the cycle in which the response is valid",
             round, (long long)(c.respond - c.accept));
    }
  }
  if (walk_holds == 0) h.fail("stimulus: no round counted two restarts of the walk");
}
