#include "harness.h"
#include "port_bits.h"
#include "test_support.h"

using namespace gcr;

namespace {

struct ApbResult {
  bool completed = false;
  uint32_t prdata = 0;
  bool pslverr = false;
  int access_cycles = 0;
};

ApbResult apb_transfer(Harness& h, bool write, uint32_t address, uint32_t data) {
  ApbResult result;
  h.apb.psel = true;
  h.apb.penable = false;
  h.apb.pwrite = write;
  h.apb.paddr = address;
  h.apb.pwdata = data;
  h.apb.done = false;
  h.step();
  h.apb.penable = true;
  for (int n = 0; n < 16 && !h.apb.done; n++) {
    h.step();
    result.access_cycles++;
  }
  result.completed = h.apb.done;
  result.prdata = h.apb.prdata;
  result.pslverr = h.apb.pslverr;
  h.apb.psel = false;
  h.apb.penable = false;
  h.step();
  return result;
}

}  // namespace

GCR_TEST(smoke, "reset, then one M-mode and one Sv39 translation") {
  start(h);
  World world(h);
  Request bare;
  bare.priv = kPrivM;
  bare.va = 0x123456789abcull;
  int id = issue(h, 0, bare);
  expect_latency(h, id, 1, 1, "M-mode request");
  Context context = world.single(0, kModeSv39);
  uint64_t va = world.fresh_va(context, 0);
  world.map(context, va, 0, world.fresh_ppn(0), kGood | kRwx);
  id = issue(h, 0, make_request(context, va | 0x18, kLoad));
  expect_done(h, id, "Sv39 load");
  id = issue(h, 0, make_request(context, va | 0x20, kLoad));
  expect_latency(h, id, 1, 1, "Sv39 load L1 hit");
}

GCR_TEST(idle_ports, "entropy draw count, register reset values and errors, irq low") {
  h.entropy.supply = Supply::Always;
  h.reset();
  // ready from the first cycle after reset, three words per domain, then low
  bool ready_first = false;
  h.on_cycle = [&] { ready_first = h.top->s_entropy_ready; };
  h.step();
  h.on_cycle = nullptr;
  if (!ready_first) h.fail("s_entropy_ready low in the first cycle after reset");
  h.run_until([&] { return h.entropy.words.size() >= 3u * Point::ndomains; }, 2000,
              "all keys drawn");
  bool ready_late = false;
  h.on_cycle = [&] { ready_late = ready_late || h.top->s_entropy_ready; };
  h.run(200);
  h.on_cycle = nullptr;
  if (ready_late) h.fail("s_entropy_ready high after every key was drawn");
  if (h.entropy.words.size() != 3u * Point::ndomains) {
    h.fail("%zu entropy words taken, expected %d", h.entropy.words.size(), 3 * Point::ndomains);
  }

  h.on_cycle = [&] {
    if (h.top->irq) h.fail("irq high");
  };
  h.run(200);
  h.on_cycle = nullptr;

  // APB: reset values of the register table, each access answered without a wait state
  struct Access {
    bool write;
    uint32_t address;
    uint32_t data;
    bool error;
    uint32_t expected;
  };
  const uint32_t param0 = Point::ncores | (Point::ndomains << 8) | (Point::nwalkers << 16) |
                          (uint32_t(Point::l1_entries) << 24);
  const uint32_t param1 = Point::l2_entries | (Point::l2_ways << 16);
  const uint32_t param2 = Point::sp_entries | (Point::pwc_entries << 16);
  const uint32_t all_keys = (1u << Point::ndomains) - 1;
  const uint32_t last = Point::ndomains - 1;
  const Access accesses[] = {
      {false, 0x000, 0, false, 0x47435442},
      {false, 0x004, 0, false, param0},
      {false, 0x008, 0, false, param1},
      {false, 0x00c, 0, false, param2},
      {false, 0x010, 0, false, 0},
      {false, 0x014, 0, false, 0},
      {false, 0x01c, 0, false, 0},
      {false, 0x030, 0, false, 0x00000104},
      {false, 0x034, 0, false, 0x0000000f},
      {false, 0x040, 0, false, all_keys},
      {false, 0x100 + 16 * last, 0, false, (1u << Point::l2_ways) - 1},
      {false, 0x104 + 16 * last, 0, false, uint32_t(Point::l1_entries)},
      {false, 0x108 + 16 * last, 0, false, 0},
      {false, 0x400 + 64 * last + 4 * 10, 0, false, 0},
      {true, 0x000, 0xffffffff, true, 0},
      {true, 0x014, 0xffffffff, true, 0},
      {true, 0x034, 0xffffffff, true, 0},
      {false, 0x100 + 16 * Point::ndomains, 0, true, 0},
      {false, 0x400 + 64 * last + 4 * 11, 0, true, 0},
      {false, 0x200, 0, true, 0},
      {false, 0xffc, 0, true, 0},
      {true, 0xffc, 0xffffffff, true, 0},
  };
  for (const Access& access : accesses) {
    const char* kind = access.write ? "write" : "read";
    ApbResult result = apb_transfer(h, access.write, access.address, access.data);
    if (!result.completed) {
      h.fail("APB %s %03x did not complete", kind, access.address);
      continue;
    }
    if (result.access_cycles != 1) {
      h.fail("APB %s %03x took %d access cycles, expected 1", kind, access.address,
             result.access_cycles);
    }
    if (result.pslverr != access.error) {
      h.fail("APB %s %03x PSLVERR %d, expected %d", kind, access.address, result.pslverr,
             access.error);
    }
    if (!access.write && result.prdata != access.expected) {
      h.fail("APB read %03x data %08x, expected %08x", access.address, result.prdata,
             access.expected);
    }
  }
  if (h.top->irq) h.fail("irq high");
}

GCR_TEST(entropy_stall, "keys drawn under a stalling TRNG; ready high while keys are missing") {
  h.entropy.supply = Supply::Held;
  h.reset();
  bool ready_low = false;
  h.on_cycle = [&] { ready_low = ready_low || !h.top->s_entropy_ready; };
  h.run(50);
  h.on_cycle = nullptr;
  if (ready_low) h.fail("s_entropy_ready low while no key is drawn");
  h.entropy.supply = Supply::Random;
  h.entropy.probability = 0.15;
  h.run_until([&] { return h.entropy.words.size() >= 3u * Point::ndomains; }, 20000,
              "all keys drawn");
  h.run(100);
  if (h.entropy.words.size() != 3u * Point::ndomains) {
    h.fail("%zu entropy words taken, expected %d", h.entropy.words.size(), 3 * Point::ndomains);
  }
  // a translation in every domain still works
  World world(h);
  for (int d = 0; d < Point::ndomains; d++) {
    Context context = world.single(d, kModeSv39);
    uint64_t va = world.fresh_va(context, 0);
    world.map(context, va, 0, world.fresh_ppn(0), kGood | kRwx);
    issue(h, d % Point::ncores, make_request(context, va, kFetch));
    int id = issue(h, d % Point::ncores, make_request(context, va, kLoad));
    expect_latency(h, id, 7, 7, "L2 hit after the key is drawn");
  }
}
