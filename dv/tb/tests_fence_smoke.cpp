#include "harness.h"
#include "port_bits.h"
#include "test_support.h"

using namespace gcr;

namespace {

constexpr int kSetsPerBank = Point::l2_entries / Point::l2_ways / 4;

// present a fence on one core and wait for its done; returns the fence log index
int fence(Harness& h, int core, const FenceRequest& request, uint64_t limit = 2000) {
  h.fence_ports[core].current = request;
  h.fence_ports[core].presenting = true;
  size_t before = h.fence_log.size();
  h.run_until([&] { return h.fence_log.size() > before; }, limit, "fence acceptance");
  int index = (int)h.fence_log.size() - 1;
  h.run_until([&] { return h.fence_log[index].done != ~0ull; }, limit, "fence done");
  return index;
}

uint64_t fence_latency(const Harness& h, int index) {
  return h.fence_log[index].done - h.fence_log[index].accept;
}

// point a 4 KiB leaf at a new page; the old translation stays admissible until a
// covering fence is done
uint64_t remap(Harness& h, World& world, Context& context, uint64_t va) {
  WriteScope scope;
  scope.kind = kKindS;
  scope.domain = context.domain;
  scope.asid = context.asid;
  scope.first = va;
  scope.last = va + 0xfff;
  int id = h.new_scope(scope);
  uint64_t address = world.pte_address(context, va, 0);
  uint64_t ppn = world.fresh_ppn(0);
  h.memory.write(address, make_pte(ppn, kGood | kRwx), h.now, id);
  return ppn;
}

// translate on two cores, so that one fills the L2 and the other can hit it
void touch(Harness& h, const Context& context, uint64_t va) {
  for (int core = 0; core < 2; core++) {
    int id = issue(h, core, make_request(context, va, kLoad));
    expect_done(h, id, "translation before the fence");
  }
}

void expect_new(Harness& h, const Context& context, uint64_t va, uint64_t ppn, const char* what) {
  for (int core = 0; core < 2; core++) {
    int id = issue(h, core, make_request(context, va | 0x40, kLoad));
    const Completion& c = h.completion(id);
    if (!c.done || c.seen.fault || c.seen.pa != ((ppn << 12) | 0x40)) {
      h.fail("%s: core %d got pa %s, expected %s", what, core, hex(c.seen.pa).c_str(),
             hex((ppn << 12) | 0x40).c_str());
    }
  }
}

// misses to fresh pages on every core, so that walks are in flight when a
// fence arrives; returns once the walkers have started them
void start_walks(Harness& h, World& world, Context& context, int count) {
  uint64_t reads = h.axi.total_reads;
  for (int k = 0; k < count; k++) {
    uint64_t va = world.fresh_va(context, 0);
    world.map(context, va, 0, world.fresh_ppn(0), kGood | kRwx);
    h.submit(k % Point::ncores, make_request(context, va, kLoad), h.now);
  }
  h.run_until([&] { return h.axi.total_reads >= reads + std::min(count, Point::nwalkers); }, 400,
              "walks in flight");
}

}  // namespace

GCR_TEST(fence_smoke, "fence port bring-up: address, ASID-wide and global SFENCE.VMA, one fence per core in one cycle, and a fence right after reset") {
  h.entropy.supply = Supply::Always;

  // a fence presented during reset is taken in the first cycle after it
  h.hold_reset(true);
  h.step();
  h.fence_ports[0].current = FenceRequest();
  h.fence_ports[0].presenting = true;
  h.run(3);
  h.hold_reset(false);
  bool ready_first = false;
  h.on_cycle = [&] { ready_first = get_bits(h.top->s_fence_ready, 0, 1); };
  h.step();
  h.on_cycle = nullptr;
  if (!ready_first) h.fail("s_fence_ready low in the first cycle after reset");
  h.run_until([&] { return !h.fence_log.empty() && h.fence_log[0].done != ~0ull; }, 200,
              "fence after reset");
  if (!h.fence_log.empty()) {
    h.note("fence after reset: done %llu cycles after acceptance",
           (unsigned long long)fence_latency(h, 0));
  }
  h.wait_for_key(Point::ndomains - 1, 20000);

  World world(h);
  Context context = world.single(0, kModeSv39);
  Context other = world.single(0, kModeSv39);

  // SFENCE.VMA with address and ASID: probes
  uint64_t va = world.fresh_va(context, 0);
  world.map(context, va, 0, world.fresh_ppn(0), kGood | kRwx);
  touch(h, context, va);
  uint64_t ppn = remap(h, world, context, va);
  Context busy = world.single(1 % Point::ndomains, kModeSv39);
  start_walks(h, world, busy, Point::nwalkers);
  FenceRequest address;
  address.type = 0;
  address.address = va;
  address.address_valid = true;
  address.asid = context.asid;
  address.asid_valid = true;
  int index = fence(h, 1, address);
  h.note("address fence: done %llu cycles after acceptance",
         (unsigned long long)fence_latency(h, index));
  if (fence_latency(h, index) > 32) h.fail("address fence took more than 32 cycles");
  h.drain();
  expect_new(h, context, va, ppn, "after the address fence");

  // SFENCE.VMA with ASID only: a scan of every set
  uint64_t va2 = world.fresh_va(context, 0);
  world.map(context, va2, 0, world.fresh_ppn(0), kGood | kRwx);
  uint64_t va3 = world.fresh_va(other, 0);
  world.map(other, va3, 0, world.fresh_ppn(0), kGood | kRwx);
  touch(h, context, va2);
  touch(h, other, va3);
  uint64_t ppn2 = remap(h, world, context, va2);
  h.drain();
  start_walks(h, world, busy, Point::nwalkers);
  FenceRequest wide;
  wide.type = 0;
  wide.asid = context.asid;
  wide.asid_valid = true;
  index = fence(h, 0, wide);
  h.note("ASID-wide fence: done %llu cycles after acceptance",
         (unsigned long long)fence_latency(h, index));
  if (kSetsPerBank <= 64 && fence_latency(h, index) > 80) {
    h.fail("ASID-wide fence took more than 80 cycles");
  }
  h.drain();
  expect_new(h, context, va2, ppn2, "after the ASID-wide fence");

  // SFENCE.VMA without filters: a one-cycle clear
  uint64_t ppn3 = remap(h, world, other, va3);
  index = fence(h, 1, FenceRequest());
  h.note("global fence: done %llu cycles after acceptance",
         (unsigned long long)fence_latency(h, index));
  expect_new(h, other, va3, ppn3, "after the global fence");

  // one fence on every core in one cycle, applied in core order
  uint64_t ppn4 = remap(h, world, context, va);
  size_t before = h.fence_log.size();
  for (int core = 0; core < Point::ncores; core++) {
    FenceRequest request;
    request.type = core % 3;
    request.address = va;
    request.address_valid = (core % 2) == 0;
    request.asid = context.asid;
    request.asid_valid = (core % 4) == 0;
    request.vmid = 1;
    request.vmid_valid = true;
    request.domain = 0;
    h.fence_ports[core].current = request;
    h.fence_ports[core].presenting = true;
  }
  h.run_until(
      [&] {
        if (h.fence_log.size() < before + Point::ncores) return false;
        for (size_t k = before; k < h.fence_log.size(); k++) {
          if (h.fence_log[k].done == ~0ull) return false;
        }
        return true;
      },
      4000, "fences of every core");
  for (size_t k = before; k < h.fence_log.size(); k++) {
    if (h.fence_log[k].accept != h.fence_log[before].accept) {
      h.fail("core %d: fence not accepted with the others", h.fence_log[k].core);
    }
    h.note("core %d fence: done %llu cycles after acceptance", h.fence_log[k].core,
           (unsigned long long)fence_latency(h, (int)k));
  }
  expect_new(h, context, va, ppn4, "after the fences of every core");
  h.drain();
}
