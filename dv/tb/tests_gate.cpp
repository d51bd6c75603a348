#include "apb.h"
#include "harness.h"
#include "test_support.h"

using namespace gcr;

// short enough for the synthesized netlist, which runs far slower than the RTL
GCR_TEST(gate_smoke, "APB access, two-stage walk, L2 hit from the other core, then an address fence and the new translation") {
  start(h);
  Registers r(h);
  r.expect(kRegId, "ID");
  r.expect(kRegParam0, "PARAM0");
  r.write(reg_way_mask(0), (1u << Point::l2_ways) - 1, "WAY_MASK");
  r.expect(reg_way_mask(0), "WAY_MASK read back");

  World world(h);
  Context guest = world.guest(0, kModeSv39, kModeSv39);
  uint64_t va = world.map_two_stage(guest, kGood | kRwx, kGood | kRwx | kPteU);

  // two-stage walk on core 0
  uint64_t reads = h.axi.total_reads;
  int walk = issue(h, 0, make_request(guest, va | 0x10, kLoad, kPrivS, false, false, false));
  expect_done(h, walk, "two-stage walk");
  if (h.axi.total_reads - reads < 3) {
    h.fail("two-stage walk made %llu reads, at least 3 expected",
           (unsigned long long)(h.axi.total_reads - reads));
  }

  // the same page from core 1 is an L2 hit: no read on the bus
  reads = h.axi.total_reads;
  int hit = issue(h, 1, make_request(guest, va | 0x20, kLoad));
  expect_done(h, hit, "L2 hit");
  if (h.axi.total_reads != reads) h.fail("the L2 hit read memory");

  // remap the page, fence it on core 1, and both cores see the new page
  Context host = world.single(0, kModeSv39);
  uint64_t host_va = world.fresh_va(host, 0);
  world.map(host, host_va, 0, world.fresh_ppn(0), kGood | kRwx);
  for (int core = 0; core < 2; core++) expect_done(h, issue(h, core, make_request(host, host_va, kLoad)), "host page");

  WriteScope scope;
  scope.kind = kKindS;
  scope.domain = host.domain;
  scope.asid = host.asid;
  scope.first = host_va;
  scope.last = host_va + 0xfff;
  int scope_id = h.new_scope(scope);
  uint64_t ppn = world.fresh_ppn(0);
  h.memory.write(world.pte_address(host, host_va, 0), make_pte(ppn, kGood | kRwx), h.now, scope_id);

  FenceRequest fence;
  fence.address = host_va;
  fence.address_valid = true;
  fence.asid = host.asid;
  fence.asid_valid = true;
  h.fence_ports[1].current = fence;
  h.fence_ports[1].presenting = true;
  size_t before = h.fence_log.size();
  h.run_until([&] { return h.fence_log.size() > before; }, 2000, "fence acceptance");
  h.run_until([&] { return h.fence_log.back().done != ~0ull; }, 2000, "fence done");

  for (int core = 0; core < 2; core++) {
    int id = issue(h, core, make_request(host, host_va | 0x40, kLoad));
    const Completion& c = h.completion(id);
    if (!c.done || c.seen.fault || c.seen.pa != ((ppn << 12) | 0x40)) {
      h.fail("after the fence core %d got pa %s, expected %s", core, hex(c.seen.pa).c_str(),
             hex((ppn << 12) | 0x40).c_str());
    }
  }
  h.drain();
}
