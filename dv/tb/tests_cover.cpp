#include <utility>
#include <vector>

#include "harness.h"
#include "port_bits.h"
#include "test_support.h"

using namespace gcr;

namespace {

constexpr uint64_t kGuestPage = kGood | kRwx | kPteU;

struct Variant {
  uint64_t bits;
  const char* what;
};

// leaf bits that fault whatever the access
std::vector<Variant> bad_leaves(uint64_t leaf) {
  return {{leaf | (1ull << 54), "reserved bit 54"},
          {leaf | (1ull << 60), "reserved bit 60"},
          {leaf | (1ull << 61), "PBMT 1"},
          // ppn[3:0] of 0110 or more bits keeps N reserved at level 0 as well
          {leaf | kPteN | make_pte(0x6, 0), "N"},
          {kGood | kPteW | (leaf & kPteU), "W without R"},
          {leaf & ~kPteV, "V clear"},
          {leaf & ~kPteA, "A clear"}};
}

std::vector<Variant> bad_pointers() {
  return {{kPteV | kPteA, "pointer with A"},
          {kPteV | kPteD, "pointer with D"},
          {kPteV | kPteU, "pointer with U"},
          {kPteV | (1ull << 55), "pointer reserved"},
          {kPteV | (2ull << 61), "pointer PBMT"},
          {kPteV | kPteN, "pointer N"}};
}

}  // namespace

GCR_TEST(vs_fault_causes, "every walk fault cause in the first stage of two-stage walks and in the G stage at every level, and bus errors of kind G walks") {
  start(h);
  World world(h);
  std::vector<int> ids;
  std::vector<std::pair<uint64_t, const char*>> rewritten;
  auto every_access = [&](const Context& context, uint64_t va) {
    for (int access = 0; access < 3; access++) {
      ids.push_back(h.submit(h.random() % Point::ncores, make_request(context, va, access)));
    }
  };

  // first stage of a VS walk, each case in its own top-level region
  for (int vs_mode : {kModeSv39, kModeSv48}) {
    Context context = world.guest(1 % Point::ndomains, vs_mode, kModeSv39);
    int levels = vs_mode == kModeSv39 ? 3 : 4;
    for (int level = 0; level < levels; level++) {
      std::vector<Variant> cases = bad_leaves(kGood | kRwx);
      if (level > 0) {
        for (const Variant& pointer : bad_pointers()) cases.push_back(pointer);
        uint64_t gppn = world.fresh_gppn(context, level < 2 ? level : 2) |
                        (1ull << (h.random() % (9 * level)));
        cases.push_back({0, "misaligned superpage"});
        for (Variant& variant : cases) {
          if (variant.bits == 0) variant.bits = make_pte(gppn, kGood | kRwx);
        }
      } else {
        cases.push_back({kPteV, "pointer at level 0"});
      }
      for (const Variant& variant : cases) {
        uint64_t va = world.fresh_va(context, levels - 1);
        uint64_t value = variant.bits;
        if (pte_ppn(value) == 0) value |= make_pte(world.fresh_gppn(context, 0), 0);
        rewritten.push_back({world.write_pte(context, va, level, value), variant.what});
        // an offset within the page, so that a rewritten PTE at level 0 is the one read
        every_access(context, va + (h.random() & 0xff8));
      }
    }
  }
  h.drain();

  // G stage of the final translation, one guest for each case so that no other mapping
  // shares the rewritten PTE
  for (int level = 0; level < 3; level++) {
    std::vector<Variant> cases = bad_leaves(kGuestPage);
    cases.push_back({kGood | kRwx, "U clear"});
    if (level > 0) {
      for (const Variant& pointer : bad_pointers()) cases.push_back(pointer);
      cases.push_back({0, "misaligned superpage"});
    } else {
      cases.push_back({kPteV, "pointer at level 0"});
    }
    for (const Variant& variant : cases) {
      Context guest = world.guest(2 % Point::ndomains, kModeSv39, kModeSv39);
      uint64_t va = world.map_two_stage(guest, kGood | kRwx | kPteU, kGuestPage);
      uint64_t gpa = pte_ppn(h.memory.read(world.pte_address(guest, va, 0))) << 12;
      uint64_t address = h.tables.pte_address(guest.g, gpa, level, false);
      if (!address) {
        h.fail("no G-stage PTE at level %d for %s", level, variant.what);
        continue;
      }
      uint64_t value = variant.bits;
      if (value == 0) {
        value = make_pte(world.fresh_ppn(level) | (1ull << (h.random() % (9 * level))), kGuestPage);
      } else {
        value |= make_pte(world.fresh_ppn(0), 0);
      }
      h.memory.write(address, value);
      rewritten.push_back({address, variant.what});
      every_access(guest, va);
    }
  }
  h.drain();

  // bus errors on every level of a kind G walk
  for (int level = 0; level < 3; level++) {
    Context guest = world.guest(3 % Point::ndomains, kModeBare, kModeSv39);
    uint64_t gpa = world.fresh_va(guest, 0);
    world.map(guest, gpa, 0, world.fresh_ppn(0), kGuestPage);
    uint64_t address = h.tables.pte_address(guest.g, gpa, level, false);
    if (!address) {
      h.fail("no G-stage PTE at level %d of a kind G walk", level);
      continue;
    }
    h.memory.set_error(address, level & 1 ? kRespDecerr : kRespSlverr);
    every_access(guest, gpa + 0x40);
  }
  h.drain();

  int faults = 0;
  for (int id : ids) {
    expect_done(h, id, "fault cause case");
    faults += h.completion(id).done && h.completion(id).seen.fault;
  }
  if (faults != (int)ids.size()) {
    h.fail("%d of %zu fault cases answered without a fault", (int)ids.size() - faults, ids.size());
  }
  // a case whose walks never read its PTE tests another cause
  for (const auto& [address, what] : rewritten) {
    if (h.axi.reads_of(address) == 0) {
      h.fail("the PTE of case %s at %llx was never read", what, (unsigned long long)address);
    }
  }
}
