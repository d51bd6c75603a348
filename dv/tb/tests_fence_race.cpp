#include <algorithm>
#include <cstdio>

#include "fence_support.h"
#include "harness.h"
#include "test_support.h"

using namespace gcr;

namespace {

uint64_t mapped(World& world, Context& context, int level) {
  uint64_t va = world.fresh_va(context, level);
  world.map(context, va, level, world.fresh_ppn(level), kGood | kRwx);
  return va;
}

FenceFilter address_filter(bool asid) {
  FenceFilter filter;
  filter.address = true;
  filter.asid = asid;
  return filter;
}

}  // namespace

GCR_TEST(fence_r2_superpage_fill, "R2: an address fence inside a superpage or a 64 KiB range accepted in every cycle around its fill") {
  start(h);
  World world(h);
  // the leaf is the last read in flight and returns by A, so its data may be taken early
  fixed_memory(h, 20, false);
  Context context = world.single(0, kModeSv48);
  OffsetTally tally;
  for (int d = 0; d <= 12; d++) {
    // level 0 stands for a 64 KiB range, rewritten whole
    for (int level = 0; level <= 2; level++) {
      uint64_t va;
      uint64_t span;
      if (level == 0) {
        va = world.fresh_napot_va(context);
        world.map_napot(context, va, world.fresh_napot_ppn(), kGood | kRwx);
        span = kNapotBytes;
      } else {
        va = mapped(world, context, level);
        span = 1ull << (12 + 9 * level);
      }
      uint64_t leaf = world.pte_address(context, va + 0x2000, level);
      int walk = h.submit(0, make_request(context, va + 0x2008, kLoad), h.now);
      uint64_t returned = wait_read_issued(h, leaf, h.now);
      if (returned == ~0ull) continue;
      uint64_t when = returned + d;
      h.run_until([&] { return h.now >= when; }, 1000, "fence cycle");
      if (level == 0) {
        uint64_t value = make_napot_pte(world.fresh_napot_ppn(), kGood | kRwx);
        scoped_write_range(h, world, context, va, value);
      } else {
        scoped_write(h, world, context, va, level, make_pte(world.fresh_ppn(level), kGood | kRwx),
                     true);
      }
      uint64_t inside = va + ((h.random() % (span >> 12)) << 12);
      int fence = h.submit_fence(1, fence_for(context, inside, address_filter(d & 1)), when);
      if (!wait_fence(h, fence)) return;
      h.drain();
      const FenceRecord* record = h.fence_of(fence);
      tally.add((int)(record->accept - returned));
      expect_new_after_a1(h, walk, record->accept, "R2 walking request");
      // other 4 KiB pages of the superpage, from both cores
      int again0 = issue(h, 0, make_request(context, va + span - 0x1000, kLoad));
      int again1 = issue(h, 1, make_request(context, va + span / 2 + 0x10, kLoad));
      if (!is_current(h, again0) || !is_current(h, again1)) {
        h.fail("R2 offset %d level %d: the superpage was still cached after done", d, level);
      }
    }
  }
  tally.require(h, 0, 12, "R2 fence offset from the leaf return");
}

GCR_TEST(fence_r3_insert_a1, "R3: a walk's root PTE returns in A and its walk-cache insert follows in A+1 of SFENCE.VMA without address") {
  start(h);
  World world(h);
  fixed_memory(h, 20, false);
  Context context = world.single(0, kModeSv39);
  OffsetTally tally;
  for (int k = -1; k <= 2; k++) {
    for (int repeat = 0; repeat < 2; repeat++) {
      uint64_t region = world.fresh_va(context, 2);
      uint64_t x = region + ((h.random() % 512) << 21) + ((h.random() % 256) << 12);
      world.map(context, x, 0, world.fresh_ppn(0), kGood | kRwx);
      uint64_t root = world.pte_address(context, x, 2);
      uint64_t old_table = pte_ppn(h.memory.read(root));
      uint64_t table = h.tables.alloc_table_pages(1, 1);
      h.memory.write((table << 12) + ((x >> 21) & 0x1ff) * 8,
                     make_pte(world.fresh_ppn(1), kGood | kRwx));
      // data is taken when the address is accepted, so a root read returning in A
      // carries the old pointer; a read returning after A must see the new one
      h.axi.value_at_return = k < 0;
      int walk = h.submit(0, make_request(context, x, kLoad), h.now);
      uint64_t returned = wait_read_issued(h, root, h.now);
      if (returned == ~0ull) continue;
      uint64_t when = returned + k;
      h.run_until([&] { return h.now >= when; }, 1000, "fence cycle");
      scoped_write(h, world, context, x, 2, make_pte(table, kPteV), false);
      FenceFilter filter;
      filter.asid = repeat;
      int fence = h.submit_fence(1, fence_for(context, 0, filter), when);
      if (!wait_fence(h, fence)) return;
      h.drain();
      const FenceRecord* record = h.fence_of(fence);
      tally.add((int)((int64_t)record->accept - (int64_t)returned));
      expect_new_after_a1(h, walk, record->accept, "R3 walking request");
      uint64_t done = record->raised;
      int after = issue(h, 1, make_request(context, (x & ~0x1fffffull) + 0x7000, kLoad));
      if (!is_current(h, after)) h.fail("R3 offset %d: a walk after done used the old root PTE", k);
      for (const AxiRead& read : h.axi.log) {
        if (read.accept > done && (read.address >> 12) == old_table) {
          h.fail("R3 offset %d: read %s of the old level-1 table in %llu, after done in %llu", k,
                 hex(read.address).c_str(), (unsigned long long)read.accept,
                 (unsigned long long)done);
        }
      }
    }
  }
  tally.require(h, -1, 2, "R3 fence offset from the root PTE return");
}

GCR_TEST(fence_r4_response_a1, "R4: an L2 hit response reaches core 1's L1 in each cycle from A-2 to A+3 of an address fence for its page") {
  start(h);
  World world(h);
  h.axi.value_at_return = true;
  Context context = world.single(0, kModeSv39);

  // L2 hit latency at the port; the response reaches the L1 a cycle earlier
  uint64_t probe = mapped(world, context, 0);
  issue(h, 0, make_request(context, probe, kLoad));
  int measured = issue(h, 1, make_request(context, probe + 8, kLoad));
  uint64_t latency = h.completion(measured).latency();
  h.note("R4: L2 hit latency %llu", (unsigned long long)latency);
  if (latency != 7) h.fail("R4: L2 hit latency %llu, expected 7", (unsigned long long)latency);

  OffsetTally tally;
  for (int k = -2; k <= 3; k++) {
    for (int repeat = 0; repeat < 2; repeat++) {
      uint64_t va = mapped(world, context, 0);
      issue(h, 0, make_request(context, va, kLoad));
      scoped_write(h, world, context, va, 0, make_pte(world.fresh_ppn(0), kGood | kRwx), true);
      uint64_t when = h.now + 20;
      int fence = h.submit_fence(0, fence_for(context, va, address_filter(repeat)), when);
      Request request = make_request(context, va + 0x30, repeat ? kFetch : kLoad);
      int id = h.submit(1, request, when + k - (int64_t)(latency - 1));
      if (!wait_fence(h, fence)) return;
      h.drain();
      const FenceRecord* record = h.fence_of(fence);
      const Completion& c = h.completion(id);
      int reach = (int)((int64_t)c.accept + (int64_t)latency - 1 - (int64_t)record->accept);
      tally.add(reach);
      if (reach >= 1 && !is_current(h, id)) {
        h.fail("R4 offset %d: the response reaching the L1 in A%+d kept the old translation", k,
               reach);
      }
      expect_new_after_a1(h, id, record->accept, "R4 request");
      int again = issue(h, 1, request);
      if (!is_current(h, again)) h.fail("R4 offset %d: core 1's L1 kept the old entry after done", k);
    }
  }
  tally.require(h, -2, 3, "R4 L1 arrival offset from A");
}

namespace {

// an address fence accepted `d` cycles after a walk's last PTE read, for d from 0 to
// `last`; with `updates` the leaves have A and D clear and the requests set adue, so the
// walk's exclusive read and write of the leaf lie in the swept window too
void last_read_sweep(Harness& h, bool updates, int last, const char* name) {
  World world(h);
  fixed_memory(h, 20, false);
  Context context = world.single(0, kModeSv39);
  uint64_t leaf_flags = updates ? kPteV | kRwx : kGood | kRwx;
  OffsetTally tally;
  for (int d = 0; d <= last; d++) {
    // kind 2 is a 64 KiB range, rewritten whole and fenced at another page of it
    for (int kind = 0; kind <= 2; kind++) {
      int level = kind == 2 ? 0 : kind;
      uint64_t va;
      if (kind == 2) {
        va = world.fresh_napot_va(context);
        world.map_napot(context, va, world.fresh_napot_ppn(), leaf_flags);
      } else {
        va = world.fresh_va(context, level);
        world.map(context, va, level, world.fresh_ppn(level), leaf_flags);
      }
      uint64_t leaf = world.pte_address(context, va, level);
      Request walking = make_request(context, va + 0x10, updates && (d & 1) ? kStore : kLoad);
      walking.adue = updates;
      int walk = h.submit(0, walking, h.now);
      uint64_t returned = wait_read_issued(h, leaf, h.now);
      if (returned == ~0ull) continue;
      uint64_t when = returned + d;
      h.run_until([&] { return h.now >= when; }, 1000, "fence cycle");
      uint64_t fenced_va = va;
      if (kind == 2) {
        uint64_t value = make_napot_pte(world.fresh_napot_ppn(), leaf_flags);
        scoped_write_range(h, world, context, va, value);
        fenced_va = va + ((1 + h.random() % 15) << 12);
      } else {
        scoped_write(h, world, context, va, level, make_pte(world.fresh_ppn(level), leaf_flags),
                     true);
      }
      int fence = h.submit_fence(1, fence_for(context, fenced_va, address_filter(d & 1)), when);
      if (!wait_fence(h, fence)) return;
      h.drain();
      const FenceRecord* record = h.fence_of(fence);
      const Completion& c = h.completion(walk);
      int offset = (int)((int64_t)record->accept - (int64_t)returned);
      tally.add(offset);
      h.note("%s: fence in R%+d, walk response in R%+lld, done in R%+lld", name, offset,
             (long long)c.respond - (long long)returned,
             (long long)record->raised - (long long)returned);
      // accepted in the cycle of the last read or the next, the walk has not filled yet
      if (offset <= 1 && !is_current(h, walk)) {
        h.fail("%s offset %d kind %d: the walk returned its old result", name, offset, kind);
      }
      expect_new_after_a1(h, walk, record->accept, name);
      Request other_request = make_request(context, va + 0x18, kLoad);
      Request same_request = make_request(context, va + 0x20, kLoad);
      other_request.adue = updates;
      same_request.adue = updates;
      int other = issue(h, 1, other_request);
      int same = issue(h, 0, same_request);
      if (!is_current(h, other) || !is_current(h, same)) {
        h.fail("%s offset %d kind %d: the old result was cached", name, offset, kind);
      }
      if (kind == 2) {
        Request neighbour_request = make_request(context, va + 0xf028, kLoad);
        neighbour_request.adue = updates;
        int neighbour = issue(h, 0, neighbour_request);
        if (!is_current(h, neighbour)) {
          h.fail("%s offset %d: another page of the range kept the old result", name, offset);
        }
      }
    }
  }
  tally.require(h, 0, last, name);
  if (updates) {
    h.note("%s: %llu exclusive reads, %llu A/D writes accepted, %llu landed, %llu lost, %llu not "
           "allowed by the model", name, (unsigned long long)h.axi.exclusive_reads,
           (unsigned long long)h.axi.writes_accepted, (unsigned long long)h.writes_landed(),
           (unsigned long long)h.axi.writes_lost, (unsigned long long)h.write_failures());
    if (h.writes_landed() == 0) h.fail("%s: no A/D write landed", name);
  }
}

}  // namespace

GCR_TEST(fence_last_read, "an address fence accepted in every cycle between a walk's last PTE read and the response, for 4K, 2M and 64K pages; the old result is neither filled nor returned") {
  start(h);
  last_read_sweep(h, false, 12, "fence offset from the last PTE read");
}

GCR_TEST(fence_last_read_ad, "fence_last_read with the leaves' A and D clear and adue set: an address fence accepted in every cycle from the walk's last ordinary PTE read through its exclusive read and A/D write to the response") {
  start(h);
  last_read_sweep(h, true, 56, "fence offset from the last PTE read, A/D update");
}
