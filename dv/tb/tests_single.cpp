#include "harness.h"
#include "test_support.h"

using namespace gcr;

namespace {

// loads, stores and fetches at every page size of a mode, from every core
void page_sizes(Harness& h, int mode) {
  start(h);
  World world(h);
  int levels = mode == kModeSv39 ? 3 : 4;
  std::vector<Context> contexts;
  for (int d = 0; d < 2; d++) contexts.push_back(world.single(d, mode));
  std::vector<int> ids;
  for (Context& context : contexts) {
    for (int level = 0; level < levels; level++) {
      for (int n = 0; n < 3; n++) {
        uint64_t va = world.fresh_va(context, level, n == 2);
        uint64_t flags = kGood | kRwx | (n == 1 ? kPteU : 0);
        world.map(context, va, level, world.fresh_ppn(level), flags);
        uint64_t span = 1ull << (12 + 9 * level);
        for (int k = 0; k < 6; k++) {
          uint64_t offset = h.random() % span;
          RequestBits bits;
          bits.access = k % 3;
          bits.priv = n == 1 ? kPrivU : kPrivS;
          int core = h.random() % Point::ncores;
          ids.push_back(h.submit(core, make_request(context, va + offset, bits)));
        }
        // last byte of the page
        ids.push_back(h.submit(h.random() % Point::ncores,
                               make_request(context, va + span - 1, kLoad,
                                            n == 1 ? kPrivU : kPrivS)));
      }
    }
    // 64 KiB NAPOT ranges, lower and upper half
    for (int n = 0; n < 3; n++) {
      uint64_t va = world.fresh_napot_va(context, n == 2);
      uint64_t flags = kGood | kRwx | (n == 1 ? kPteU : 0);
      world.map_napot(context, va, world.fresh_napot_ppn(), flags);
      for (int k = 0; k < 6; k++) {
        RequestBits bits;
        bits.access = k % 3;
        bits.priv = n == 1 ? kPrivU : kPrivS;
        ids.push_back(h.submit(h.random() % Point::ncores,
                               make_request(context, va + h.random() % kNapotBytes, bits)));
      }
      ids.push_back(h.submit(h.random() % Point::ncores,
                             make_request(context, va + kNapotBytes - 1, kLoad,
                                          n == 1 ? kPrivU : kPrivS)));
    }
  }
  h.drain();
  for (int id : ids) expect_done(h, id, "page size request");
}

uint64_t leaf_flag_sets[] = {kPteR, kPteR | kPteW, kPteX, kPteR | kPteX, kRwx};

}  // namespace

GCR_TEST(sv39_sizes, "Sv39 4K, 64K, 2M and 1G pages, lower and upper half, every access type") {
  page_sizes(h, kModeSv39);
}

GCR_TEST(sv48_sizes, "Sv48 4K, 64K, 2M, 1G and 512G pages, lower and upper half, every access type") {
  page_sizes(h, kModeSv48);
}

GCR_TEST(permissions, "leaf permission matrix: R/W/X/U/D against access, privilege, SUM, MXR") {
  start(h);
  World world(h);
  for (int mode : {kModeSv39, kModeSv48}) {
    Context context = world.single(1 % Point::ndomains, mode);
    for (uint64_t kind : leaf_flag_sets) {
      for (int user = 0; user < 2; user++) {
        for (int dirty = 0; dirty < 2; dirty++) {
          uint64_t flags = kPteV | kPteA | kind | (user ? kPteU : 0) | (dirty ? kPteD : 0);
          int level = h.random() % 2;
          uint64_t va = world.fresh_va(context, level);
          world.map(context, va, level, world.fresh_ppn(level), flags);
          for (int access = 0; access < 3; access++) {
            for (int priv : {(int)kPrivU, (int)kPrivS, 2}) {
              for (int sum = 0; sum < 2; sum++) {
                for (int mxr = 0; mxr < 2; mxr++) {
                  int core = h.random() % Point::ncores;
                  h.submit(core, make_request(context, va + (h.random() & 0xfff), access, priv,
                                              sum, mxr));
                }
              }
            }
          }
        }
      }
    }
  }
  h.drain();
}

GCR_TEST(malformed_ptes, "every malformed PTE at every level, N reserved encodings included, is a page fault for each access; a valid NAPOT range translates") {
  start(h);
  World world(h);
  for (int mode : {kModeSv39, kModeSv48}) {
    Context context = world.single(0, mode);
    int levels = mode == kModeSv39 ? 3 : 4;
    const uint64_t leaf = kGood | kRwx;
    std::vector<std::pair<uint64_t, const char*>> leaves = {
        {leaf | (1ull << 54), "reserved bit 54"}, {leaf | (1ull << 60), "reserved bit 60"},
        {leaf | (1ull << 61), "PBMT 1"},          {leaf | (2ull << 61), "PBMT 2"},
        {leaf | kPteN, "N"},                      {kGood | kPteW, "W without R"},
        {(leaf | kPteX) & ~kPteV, "V clear"},     {leaf & ~kPteA, "A clear"},
        {kPteV | kPteA | kPteW | kPteX, "W X without R"}};
    std::vector<std::pair<uint64_t, const char*>> pointers = {
        {kPteV | kPteA, "pointer with A"},      {kPteV | kPteD, "pointer with D"},
        {kPteV | kPteU, "pointer with U"},      {kPteV | (1ull << 55), "pointer reserved"},
        {kPteV | (1ull << 62), "pointer PBMT"}, {kPteV | kPteN, "pointer N"}};
    std::vector<int> ids;
    std::vector<std::pair<uint64_t, const char*>> rewritten;
    // N on a level-0 leaf is reserved unless ppn[3:0] is 1000
    const std::vector<std::pair<uint64_t, const char*>> napot_nibbles = {
        {0x0, "N ppn[3:0]=0000"}, {0x1, "N ppn[3:0]=0001"}, {0x2, "N ppn[3:0]=0010"},
        {0x4, "N ppn[3:0]=0100"}, {0x9, "N ppn[3:0]=1001"}, {0xc, "N ppn[3:0]=1100"},
        {0xe, "N ppn[3:0]=1110"}};
    for (int level = 0; level < levels; level++) {
      std::vector<std::pair<uint64_t, const char*>> cases = leaves;
      std::vector<uint64_t> nibbles(cases.size(), ~0ull);
      if (level == 0) {
        for (const auto& nibble : napot_nibbles) {
          cases.push_back({leaf | kPteN, nibble.second});
          nibbles.push_back(nibble.first);
        }
      }
      for (size_t n = 0; n < cases.size(); n++) {
        const auto& variant = cases[n];
        // top-level cases need their own root slot; keep each in its own region
        uint64_t va = world.fresh_va(context, levels - 1);
        uint64_t ppn = world.fresh_ppn(level);
        if (level == 0 && (variant.first & kPteN)) {
          // the plain N case at level 0 takes ppn[3:0]=0110
          ppn = (ppn & ~kNapotPpnMask) | (nibbles[n] == ~0ull ? 0x6 : nibbles[n]);
        }
        rewritten.push_back({world.write_pte(context, va, level, make_pte(ppn, variant.first)),
                             variant.second});
        // a level-0 case keeps its accesses in its own page, so that they read its PTE
        uint64_t offset_mask = level > 0 ? 0xffff : 0xfff;
        for (int access = 0; access < 3; access++) {
          ids.push_back(h.submit(h.random() % Point::ncores,
                                 make_request(context, va + (h.random() & offset_mask), access)));
        }
      }
      if (level > 0) {
        for (const auto& variant : pointers) {
          uint64_t va = world.fresh_va(context, levels - 1);
          uint64_t table = h.tables.alloc_table_pages(1, 1);
          rewritten.push_back({world.write_pte(context, va, level, make_pte(table, variant.first)),
                               variant.second});
          // a good leaf below, so only the pointer is wrong
          uint64_t below = (table << 12) + TableBuilder::index(context.s1, va, level - 1) * 8;
          h.memory.write(below, make_pte(world.fresh_ppn(level - 1), leaf));
          for (int access = 0; access < 3; access++) {
            ids.push_back(h.submit(h.random() % Point::ncores, make_request(context, va, access)));
          }
        }
        // misaligned superpage
        uint64_t va = world.fresh_va(context, levels - 1);
        uint64_t ppn = world.fresh_ppn(level) | (1ull << (h.random() % (9 * level)));
        rewritten.push_back({world.write_pte(context, va, level, make_pte(ppn, leaf)),
                             "misaligned superpage"});
        for (int access = 0; access < 3; access++) {
          ids.push_back(h.submit(h.random() % Point::ncores, make_request(context, va, access)));
        }
      } else {
        // a pointer at the last level
        uint64_t va = world.fresh_va(context, levels - 1);
        rewritten.push_back(
            {world.write_pte(context, va, 0, make_pte(h.tables.alloc_table_pages(1, 1), kPteV)),
             "pointer at level 0"});
        for (int access = 0; access < 3; access++) {
          ids.push_back(h.submit(h.random() % Point::ncores, make_request(context, va, access)));
        }
      }
    }
    // N on a level-0 leaf with ppn[3:0]=1000 is a 64 KiB page: each access of
    // the range translates, from every page of it
    std::vector<int> napot_ids;
    {
      uint64_t va = world.fresh_napot_va(context);
      world.map_napot(context, va, world.fresh_napot_ppn(), leaf);
      for (int access = 0; access < 3; access++) {
        for (int k = 0; k < 2; k++) {
          napot_ids.push_back(h.submit(h.random() % Point::ncores,
                                       make_request(context, va + (h.random() & 0xfff8), access)));
        }
      }
    }
    h.drain();
    for (int id : ids) {
      const Completion& c = h.completion(id);
      if (c.done && !c.seen.fault) h.fail("malformed PTE translated: %s", c.request.describe().c_str());
    }
    for (int id : napot_ids) {
      const Completion& c = h.completion(id);
      expect_done(h, id, "64 KiB page");
      if (c.done && c.seen.fault) h.fail("valid NAPOT PTE faulted: %s", c.request.describe().c_str());
    }
    // a case whose walks never read its PTE tests another cause
    for (const auto& [address, what] : rewritten) {
      if (h.axi.reads_of(address) == 0) {
        h.fail("the PTE of case %s at %llx was never read", what, (unsigned long long)address);
      }
    }
  }
}

GCR_TEST(bus_errors, "SLVERR and DECERR at every level of a walk are access faults") {
  start(h);
  World world(h);
  for (int mode : {kModeSv39, kModeSv48}) {
    Context context = world.single(0, mode);
    int levels = mode == kModeSv39 ? 3 : 4;
    std::vector<int> ids;
    for (int level = 0; level < levels; level++) {
      for (int resp : {kRespSlverr, kRespDecerr}) {
        uint64_t va = world.fresh_va(context, levels - 1);
        world.map(context, va, 0, world.fresh_ppn(0), kGood | kRwx);
        h.memory.set_error(world.pte_address(context, va, level), resp);
        for (int access = 0; access < 3; access++) {
          ids.push_back(h.submit(h.random() % Point::ncores, make_request(context, va, access)));
        }
      }
    }
    // good walks in the same run
    for (int n = 0; n < 12; n++) {
      uint64_t va = world.fresh_va(context, 0);
      world.map(context, va, 0, world.fresh_ppn(0), kGood | kRwx);
      ids.push_back(h.submit(h.random() % Point::ncores, make_request(context, va, n % 3)));
    }
    h.drain();
    for (int id : ids) expect_done(h, id, "bus error request");
  }
}

GCR_TEST(canonical, "non-canonical Sv39 and Sv48 VAs fault in one cycle without a walk") {
  start(h);
  World world(h);
  for (int mode : {kModeSv39, kModeSv48}) {
    Context context = world.single(0, mode);
    int bits = mode == kModeSv39 ? 39 : 48;
    uint64_t va = world.fresh_va(context, 0);
    world.map(context, va, 0, world.fresh_ppn(0), kGood | kRwx);
    uint64_t reads = h.axi.total_reads;
    std::vector<uint64_t> bad = {va | (1ull << bits), va | (1ull << 63), va | (1ull << (bits - 1)),
                                 (va | ~((1ull << bits) - 1)) & ~(1ull << (bits - 1)),
                                 va ^ (1ull << (bits + h.random() % (64 - bits)))};
    for (uint64_t address : bad) {
      for (int access = 0; access < 3; access++) {
        int id = issue(h, h.random() % Point::ncores, make_request(context, address, access));
        expect_latency(h, id, 1, 1, "canonical fault");
      }
    }
    if (h.axi.total_reads != reads) h.fail("a non-canonical VA started a walk");
  }
}

GCR_TEST(bare_requests, "M mode, satp Bare and V=1 with both stages Bare return PA = VA in one cycle") {
  start(h);
  World world(h);
  Context context = world.single(0, kModeSv39);
  uint64_t reads = h.axi.total_reads;
  for (int n = 0; n < 64; n++) {
    Request request = make_request(context, h.random(), h.random() % 4);
    switch (n % 4) {
      case 0:
        request.priv = kPrivM;
        request.s1mode = h.random() % 16;
        request.gmode = h.random() % 16;
        request.virt = h.random() & 1;
        request.domain = h.random() % 16;  // never a request error in M mode
        break;
      case 1:
        request.s1mode = kModeBare;
        request.priv = h.random() % 3;
        request.gmode = h.random() % 16;  // not used when V=0
        break;
      default:
        request.virt = true;
        request.s1mode = kModeBare;
        request.gmode = kModeBare;
        request.priv = h.random() % 3;
        break;
    }
    int id = issue(h, h.random() % Point::ncores, request);
    expect_latency(h, id, 1, 1, "bare request");
  }
  if (h.axi.total_reads != reads) h.fail("a bare request read memory");
}

GCR_TEST(request_errors, "domain tags at or above NDOMAINS and reserved modes are access faults in one cycle") {
  start(h);
  World world(h);
  Context context = world.single(0, kModeSv39);
  uint64_t va = world.fresh_va(context, 0);
  world.map(context, va, 0, world.fresh_ppn(0), kGood | kRwx);
  uint64_t reads = h.axi.total_reads;
  if (Point::ndomains == 16) {
    h.note("no domain tag is out of range at NDOMAINS=16; only mode errors run");
  }
  for (uint32_t domain = Point::ndomains; domain < 16; domain++) {
    for (int access = 0; access < 4; access++) {
      Request request = make_request(context, va, access);
      request.domain = domain;
      int id = issue(h, h.random() % Point::ncores, request);
      expect_latency(h, id, 1, 1, "domain out of range");
      request.s1mode = kModeBare;  // Bare does not excuse the domain
      id = issue(h, h.random() % Point::ncores, request);
      expect_latency(h, id, 1, 1, "domain out of range, Bare");
    }
  }
  for (int mode = 1; mode < 16; mode++) {
    if (mode == kModeSv39 || mode == kModeSv48 || mode == kModeSv57) continue;
    for (int access = 0; access < 3; access++) {
      Request request = make_request(context, va, access);
      request.s1mode = mode;
      int id = issue(h, h.random() % Point::ncores, request);
      expect_latency(h, id, 1, 1, "reserved satp mode");
      // V=1: reserved vsatp, reserved hgatp under Sv39 vsatp, and under Bare vsatp
      request.virt = true;
      request.vmid = 5;
      request.gmode = kModeSv39;
      id = issue(h, h.random() % Point::ncores, request);
      expect_latency(h, id, 1, 1, "reserved vsatp mode");
      request.s1mode = kModeSv39;
      request.gmode = mode;
      id = issue(h, h.random() % Point::ncores, request);
      expect_latency(h, id, 1, 1, "reserved hgatp mode under Sv39");
      request.s1mode = kModeBare;
      id = issue(h, h.random() % Point::ncores, request);
      expect_latency(h, id, 1, 1, "reserved hgatp mode, vsatp Bare");
    }
  }
  if (h.axi.total_reads != reads) h.fail("a request error read memory");
}
