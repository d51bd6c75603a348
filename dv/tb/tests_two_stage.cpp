#include <cstdio>

#include "harness.h"
#include "test_support.h"

using namespace gcr;

namespace {

constexpr uint64_t kGuestData = kGood | kRwx | kPteU;

int access_for(int n) { return n % 4; }

}  // namespace

GCR_TEST(vs_sizes, "two-stage VS translations at every pair of leaf sizes, 64 KiB ranges at either stage, kind G, and G stage Bare") {
  start(h);
  World world(h);
  const int modes[][2] = {{kModeSv39, kModeSv39}, {kModeSv48, kModeSv48},
                          {kModeSv39, kModeSv48}, {kModeSv48, kModeSv39}};
  std::vector<int> ids;
  int core = 0;
  for (const auto& pair : modes) {
    Context context = world.guest(1 % Point::ndomains, pair[0], pair[1]);
    for (int vs_level = 0; vs_level < 3; vs_level++) {
      for (int g_level = 0; g_level < 3; g_level++) {
        uint64_t va = world.fresh_va(context, vs_level);
        int level = vs_level > g_level ? vs_level : g_level;
        uint64_t gppn = world.fresh_gppn(context, level);
        world.map(context, va, vs_level, gppn, kGood | kRwx);
        // G leaves for the first two G pages under the VS page
        int g_pages = g_level >= vs_level ? 1 : 2;
        for (int k = 0; k < g_pages; k++) {
          world.map_g(context, (gppn << 12) + ((uint64_t)k << (12 + 9 * g_level)), g_level,
                      world.fresh_ppn(g_level), kGuestData);
        }
        uint64_t reach = g_level >= vs_level ? (1ull << (12 + 9 * vs_level))
                                             : (2ull << (12 + 9 * g_level));
        for (int n = 0; n < 6; n++) {
          uint64_t offset = h.random() % reach;
          ids.push_back(h.submit(core++ % Point::ncores,
                                 make_request(context, va + offset, access_for(n), n & 1 ? kPrivU : kPrivS,
                                              true)));
        }
      }
    }
    // 64 KiB ranges at either stage: 64K over 4K, 4K over 64K, 64K over 64K,
    // 64K over 2M and 2M over 64K
    for (int combo = 0; combo < 5; combo++) {
      uint64_t va;
      uint64_t reach = kNapotBytes;
      if (combo < 3) {
        va = world.map_two_stage_napot(context, kGood | kRwx, kGuestData, combo != 1, combo != 0);
        if (combo == 1) reach = kPageBytes;
      } else if (combo == 3) {
        va = world.fresh_napot_va(context);
        uint64_t gppn = world.fresh_gppn(context, 1);
        world.map_napot(context, va, gppn + 16 * (h.random() % 32), kGood | kRwx);
        world.map_g(context, gppn << 12, 1, world.fresh_ppn(1), kGuestData);
      } else {
        va = world.fresh_va(context, 1);
        uint64_t gppn = world.fresh_gppn(context, 1);
        world.map(context, va, 1, gppn, kGood | kRwx);
        for (uint64_t k = 0; k < 2; k++) {
          world.map_g_napot(context, (gppn << 12) + k * kNapotBytes, world.fresh_napot_ppn(),
                            kGuestData);
        }
        reach = 2 * kNapotBytes;
      }
      for (int n = 0; n < 6; n++) {
        ids.push_back(h.submit(core++ % Point::ncores,
                               make_request(context, va + h.random() % reach, access_for(n),
                                            n & 1 ? kPrivU : kPrivS, true)));
      }
    }
    // kind G: the request carries the GPA
    Context g_only = world.guest(2 % Point::ndomains, kModeBare, pair[1]);
    int g_levels = pair[1] == kModeSv39 ? 3 : 4;
    for (int level = 0; level < g_levels; level++) {
      uint64_t gpa = world.fresh_va(g_only, level);
      world.map(g_only, gpa, level, world.fresh_ppn(level), kGuestData);
      for (int n = 0; n < 4; n++) {
        uint64_t offset = h.random() % (1ull << (12 + 9 * level));
        ids.push_back(h.submit(core++ % Point::ncores,
                               make_request(g_only, gpa + offset, access_for(n), n & 1 ? kPrivU : kPrivS)));
      }
    }
    uint64_t napot_gpa = world.fresh_napot_va(g_only);
    world.map_napot(g_only, napot_gpa, world.fresh_napot_ppn(), kGuestData);
    for (int n = 0; n < 4; n++) {
      ids.push_back(h.submit(core++ % Point::ncores,
                             make_request(g_only, napot_gpa + h.random() % kNapotBytes,
                                          access_for(n), n & 1 ? kPrivU : kPrivS)));
    }
  }
  // G stage Bare: the guest physical address is the physical address
  Context bare = world.guest(3 % Point::ndomains, kModeSv39, kModeBare);
  for (int n = 0; n < 8; n++) {
    uint64_t va = world.fresh_va(bare, 0);
    world.map(bare, va, 0, world.fresh_ppn(0), kGood | kRwx);
    ids.push_back(h.submit(core++ % Point::ncores, make_request(bare, va + 8 * n, access_for(n))));
  }
  h.drain();
  for (int id : ids) expect_done(h, id, "two-stage request");
}

GCR_TEST(vs_faults, "two-stage faults: G-stage permissions with GPA, implicit faults, order of PF and GPF, reserved N encodings, GPA range, bus errors") {
  start(h);
  World world(h);
  Context context = world.guest(1 % Point::ndomains, kModeSv39, kModeSv39);
  std::vector<int> ids;
  auto all_accesses = [&](uint64_t va, bool gmxr = false) {
    for (int access = 0; access < 4; access++) {
      for (int priv : {kPrivS, kPrivU}) {
        ids.push_back(h.submit(h.random() % Point::ncores,
                               make_request(context, va + 16 * access, access, priv, true, false, gmxr)));
      }
    }
  };
  // final G-stage leaf permissions
  const uint64_t g_variants[] = {kGuestData,
                                 kGood | kPteR | kPteU,
                                 kGood | kPteX | kPteU,
                                 kGood | kPteR | kPteW | kPteU,
                                 kGood | kRwx,  // U clear
                                 (kGood | kRwx | kPteU) & ~kPteA,
                                 (kGood | kRwx | kPteU) & ~kPteD};
  for (uint64_t g_flags : g_variants) {
    for (int gmxr = 0; gmxr < 2; gmxr++) {
      uint64_t va = world.map_two_stage(context, kGood | kRwx | kPteU, g_flags);
      all_accesses(va, gmxr);
    }
  }
  // first-stage failure wins over a G-stage failure
  for (uint64_t vs_flags : {kGood | kPteR, kGood | kPteX, kPteV | kPteA | kRwx}) {
    uint64_t va = world.map_two_stage(context, vs_flags | kPteU, kGood | kPteU);  // G leaf denies all
    all_accesses(va);
  }
  // implicit: the G-stage mapping of a VS table page denies the read
  const uint64_t table_variants[] = {kGood | kPteR | kPteW,  // U clear
                                     kGood | kPteX | kPteU,  // execute-only
                                     (kGood | kPteR | kPteU) & ~kPteA,
                                     kGood | kPteW | kPteU};  // W without R
  for (uint64_t table_flags : table_variants) {
    for (int level = 0; level < 3; level++) {
      for (int gmxr = 0; gmxr < 2; gmxr++) {
        uint64_t va = world.map_two_stage(context, kGood | kRwx | kPteU, kGuestData);
        uint64_t pte_gpa = world.guest_builder(context).pte_gpa(context.s1, va, level, false);
        if (level == 2) {
          // the root is shared; use a fresh space so other cases keep working
          Context fresh = world.guest_space(context, kModeSv39);
          uint64_t fresh_va = world.map_two_stage(fresh, kGood | kRwx | kPteU, kGuestData);
          pte_gpa = world.guest_builder(fresh).pte_gpa(fresh.s1, fresh_va, level, false);
          uint64_t host = world.guest_builder(fresh).host_of_gppn(pte_gpa >> 12);
          h.tables.write_pte(fresh.g, pte_gpa, 0, make_pte(host, table_flags));
          for (int access = 0; access < 4; access++) {
            ids.push_back(h.submit(h.random() % Point::ncores,
                                   make_request(fresh, fresh_va, access, kPrivS, false, false, gmxr)));
          }
          continue;
        }
        uint64_t host = world.guest_builder(context).host_of_gppn(pte_gpa >> 12);
        h.tables.write_pte(context.g, pte_gpa, 0, make_pte(host, table_flags));
        all_accesses(va, gmxr);
      }
    }
  }
  // reserved N encodings (ppn[3:0] other than 1000) on a VS leaf, on the final
  // G leaf, and on the G leaf of a VS table page (implicit)
  for (uint64_t nibble : {0x0ull, 0x1ull, 0x6ull, 0xcull}) {
    uint64_t va = world.map_two_stage(context, kGood | kRwx | kPteU, kGuestData);
    uint64_t slot = world.pte_address(context, va, 0);
    uint64_t gppn = pte_ppn(h.memory.read(slot));
    h.memory.write(slot, make_pte((gppn & ~kNapotPpnMask) | nibble, kGood | kRwx | kPteU | kPteN));
    all_accesses(va);
    va = world.map_two_stage(context, kGood | kRwx | kPteU, kGuestData);
    gppn = pte_ppn(h.memory.read(world.pte_address(context, va, 0)));
    uint64_t g_slot = h.tables.pte_address(context.g, gppn << 12, 0, false);
    uint64_t ppn = pte_ppn(h.memory.read(g_slot));
    h.memory.write(g_slot, make_pte((ppn & ~kNapotPpnMask) | nibble, kGuestData | kPteN));
    all_accesses(va);
    Context fresh = world.guest(1 % Point::ndomains, kModeSv39, kModeSv39);
    uint64_t fresh_va = world.map_two_stage(fresh, kGood | kRwx | kPteU, kGuestData);
    uint64_t pte_gpa = world.guest_builder(fresh).pte_gpa(fresh.s1, fresh_va, 0, false);
    uint64_t host = world.guest_builder(fresh).host_of_gppn(pte_gpa >> 12);
    h.tables.write_pte(fresh.g, pte_gpa, 0,
                       make_pte((host & ~kNapotPpnMask) | nibble, kGuestData | kPteN));
    for (int access = 0; access < 4; access++) {
      ids.push_back(h.submit(h.random() % Point::ncores, make_request(fresh, fresh_va, access)));
    }
  }
  // a VS leaf pointing beyond the Sv39x4 range
  {
    uint64_t va = world.fresh_va(context, 0);
    world.map(context, va, 0, (1ull << 30) | 5, kGood | kRwx | kPteU);
    all_accesses(va);
  }
  // bus errors on G-stage reads, each guest with its own G tree: in the
  // implicit translation of the VS leaf table, and in the final translation
  for (int level = 0; level < 3; level++) {
    for (int final_stage = 0; final_stage < 2; final_stage++) {
      Context guest = world.guest(1 % Point::ndomains, kModeSv39, kModeSv39);
      uint64_t va = world.map_two_stage(guest, kGood | kRwx | kPteU, kGuestData);
      uint64_t gpa;
      if (final_stage) {
        gpa = pte_ppn(h.memory.read(world.pte_address(guest, va, 0))) << 12;
      } else {
        gpa = world.guest_builder(guest).pte_gpa(guest.s1, va, 0, false);
      }
      uint64_t g_pte = h.tables.pte_address(guest.g, gpa, level, false);
      if (!g_pte) {
        h.fail("no G-stage PTE at level %d", level);
        continue;
      }
      h.memory.set_error(g_pte, final_stage ? kRespDecerr : kRespSlverr);
      for (int access = 0; access < 4; access++) {
        ids.push_back(h.submit(h.random() % Point::ncores, make_request(guest, va, access)));
        // a first-stage failure is reported before the final translation
        ids.push_back(h.submit(h.random() % Point::ncores, make_request(guest, va, access, kPrivU)));
      }
    }
  }
  h.drain();
  // kind G beyond the Sv39x4 range, and a non-canonical guest VA: no walk
  Context g_only = world.guest(2 % Point::ndomains, kModeBare, kModeSv39);
  for (int access = 0; access < 4; access++) {
    int id = issue(h, 0, make_request(g_only, (1ull << 41) | (h.random() & ((1ull << 41) - 1)), access));
    expect_latency(h, id, 1, 1, "kind G GPA out of range");
    id = issue(h, 0, make_request(g_only, (1ull << 49) | 0x123, access));
    expect_latency(h, id, 1, 1, "kind G GPA out of range");
    id = issue(h, 0, make_request(context, 1ull << 45, access));
    expect_latency(h, id, 1, 1, "non-canonical guest VA");
  }
  h.drain();
  for (int id : ids) expect_done(h, id, "two-stage fault case");
}

GCR_TEST(vs_random, "random two-stage traffic with backpressure and random memory latency, hardware A/D updates") {
  // up to 24 reads a walk and 32 misses queued on six walkers
  h.watchdog = 200000;
  h.entropy.supply = Supply::Random;
  h.reset();
  h.clear_ad_share(25, 35);
  World world(h);
  std::vector<Context> contexts;
  std::vector<std::vector<uint64_t>> pages;
  // bytes a request may reach from each page: 4 KiB, or 64 KiB for a VS range
  std::vector<std::vector<uint64_t>> spans;
  for (int g = 0; g < 4; g++) {
    Context guest = world.guest((uint32_t)(g * Point::ndomains / 4), g & 1 ? kModeSv48 : kModeSv39,
                                g & 2 ? kModeSv48 : kModeSv39);
    for (int s = 0; s < 2; s++) {
      Context context = s == 0 ? guest : world.guest_space(guest, (g + s) & 1 ? kModeSv48 : kModeSv39);
      std::vector<uint64_t> list;
      std::vector<uint64_t> reach;
      for (int n = 0; n < 24; n++) {
        uint64_t vs_flags = kGood | (h.random() % 3 ? kRwx : kPteR) | (h.random() & 1 ? kPteU : 0);
        uint64_t g_flags = (h.random() % 4 ? kGuestData : kGood | kPteR | kPteU);
        if (h.random() % 10 == 0) vs_flags &= ~kPteD;
        // one in six at each stage is a 64 KiB range
        bool vs_napot = h.random() % 6 == 0;
        bool g_napot = h.random() % 6 == 0;
        if (vs_napot || g_napot) {
          list.push_back(world.map_two_stage_napot(context, vs_flags, g_flags, vs_napot, g_napot));
        } else {
          list.push_back(world.map_two_stage(context, vs_flags, g_flags, 0, 0));
        }
        reach.push_back(vs_napot ? kNapotBytes : kPageBytes);
      }
      contexts.push_back(context);
      pages.push_back(list);
      spans.push_back(reach);
    }
  }
  std::vector<uint64_t> issued(Point::ncores, 0);
  for (CorePort& port : h.cores) {
    port.readiness = Readiness::Random;
    port.pick_by_ready = true;
    port.source = [&](int core, unsigned ready, Request& request) {
      if (!ready || issued[core] >= 150) return false;
      size_t which = h.random() % contexts.size();
      RequestBits bits;
      bits.access = h.random() % 4;
      bits.priv = h.random() & 1 ? kPrivS : kPrivU;
      bits.sum = h.random() & 1;
      bits.mxr = h.random() & 1;
      bits.gmxr = h.random() & 1;
      size_t page = h.random() % pages[which].size();
      request = make_request(contexts[which],
                             pages[which][page] + h.random() % spans[which][page], bits);
      h.random_enables(request);
      issued[core]++;
      return true;
    };
  }
  h.run_until([&] {
    for (uint64_t n : issued) {
      if (n < 150) return false;
    }
    return true;
  }, 5000000, "two-stage traffic issued");
  for (CorePort& port : h.cores) port.source = nullptr;
  h.drain(500000);
}
