#include <array>
#include <cstdio>
#include <random>
#include <vector>

#include "fence.h"
#include "keyed_index.h"
#include "memory.h"
#include "page_tables.h"
#include "translate.h"

using namespace gcr;

namespace {

int failures = 0;
int checks = 0;

void expect(bool condition, const char* what) {
  checks++;
  if (!condition) {
    failures++;
    std::printf("FAIL: %s\n", what);
  }
}

// index function written over bit arrays with an explicit position map
uint32_t plain_fold(const DomainKey& key, uint64_t vpn, uint32_t vmid) {
  static const int sbox[16] = {12, 5, 6, 11, 9, 0, 10, 13, 3, 14, 15, 8, 4, 7, 1, 2};
  std::array<int, 64> state{};
  for (int j = 0; j < 38; j++) state[j] = (vpn >> j) & 1;
  for (int j = 0; j < 14; j++) state[38 + j] = (vmid >> j) & 1;
  for (int round = 0; round < 2; round++) {
    uint64_t whitening = round ? key.w1 : key.w0;
    for (int j = 0; j < 64; j++) state[j] ^= (whitening >> j) & 1;
    for (int nibble = 0; nibble < 16; nibble++) {
      int value = 0;
      for (int b = 0; b < 4; b++) value |= state[4 * nibble + b] << b;
      value = sbox[value];
      for (int b = 0; b < 4; b++) state[4 * nibble + b] = (value >> b) & 1;
    }
    for (int stage = 0; stage < 6; stage++) {
      std::vector<int> lows;
      for (int j = 0; j < 64; j++) {
        if (!((j >> stage) & 1)) lows.push_back(j);
      }
      for (int pair = 0; pair < 32; pair++) {
        int key_bit = (11 * (6 * round + stage) + pair) % 64;
        if ((key.p >> key_bit) & 1) std::swap(state[lows[pair]], state[lows[pair] + (1 << stage)]);
      }
    }
  }
  std::array<int, 11> fold{};
  for (int j = 0; j < 64; j++) fold[j % 11] ^= state[j];
  uint32_t result = 0;
  for (int i = 0; i < 11; i++) result |= fold[i] << i;
  return result;
}

void test_keyed_index() {
  // values worked by hand from the definition
  DomainKey zero;
  expect(keyed_state(zero, 0, 0) == 0x4444444444444444ull, "index: zero key state");
  expect(keyed_fold(zero, 0, 0) == 0x333, "index: zero key fold");
  BankSet bank_set = keyed_bank_set(zero, 0, 0, 6);
  expect(bank_set.bank == 3 && bank_set.set == 12, "index: zero key bank and set");

  DomainKey reverse;
  reverse.p = ~0ull;
  expect(keyed_state(reverse, 0, 0) == 0xDDDDDDDDDDDDDDDDull, "index: full swap state");
  expect(keyed_fold(reverse, 0, 0) == 0x399, "index: full swap fold");

  DomainKey nibble;
  nibble.w0 = 0xf;
  expect(keyed_fold(nibble, 0, 0) == 0x331, "index: whitening nibble fold");
  bank_set = keyed_bank_set(nibble, 0, 0, 6);
  expect(bank_set.bank == 1 && bank_set.set == 12, "index: whitening nibble bank and set");

  DomainKey one_swap;
  one_swap.p = 1ull << 11;
  expect(keyed_state(one_swap, 0, 0) == 0x4440'4444'444C'444Eull, "index: key bit 11 state");
  expect(keyed_fold(one_swap, 0, 0) == 0x279, "index: key bit 11 fold");

  expect(keyed_fold(zero, 0, 1) == 0x363, "index: vmid bit 0 fold");

  std::mt19937_64 random(12345);
  for (int trial = 0; trial < 20000; trial++) {
    DomainKey key{random(), random(), random()};
    uint64_t vpn = random() & ((1ull << 38) - 1);
    uint32_t vmid = random() & 0x3fff;
    if (keyed_fold(key, vpn, vmid) != plain_fold(key, vpn, vmid)) {
      expect(false, "index: two implementations differ");
      break;
    }
  }
  checks++;
}

// access allowed by the leaf flags, written as a table over (priv, access)
bool simple_allowed(uint64_t flags, int access, int priv, bool sum, bool mxr) {
  bool r = flags & kPteR, w = flags & kPteW, x = flags & kPteX, u = flags & kPteU;
  bool a = flags & kPteA, d = flags & kPteD;
  if (!a) return false;
  bool privilege_ok;
  if (priv == kPrivU) {
    privilege_ok = u;
  } else {
    privilege_ok = !u || (sum && access != kFetch);
  }
  bool type_ok = (access == kFetch && x) || (access == kLoad && (r || (mxr && x))) ||
                 (access == kHlvx && x) || (access == kStore && w && d);
  return privilege_ok && type_ok;
}

bool flags_encodable(uint64_t flags) {
  bool r = flags & kPteR, w = flags & kPteW;
  return !(w && !r);
}

const Mapping* covering(const std::vector<Mapping>& mappings, uint64_t address) {
  for (const Mapping& m : mappings) {
    uint64_t bytes = 1ull << (12 + 9 * m.level);
    if (address >= m.va && address - m.va < bytes) return &m;
  }
  return nullptr;
}

uint64_t random_leaf_flags(std::mt19937_64& random) {
  static const uint64_t kinds[] = {kPteR,
                                   kPteR | kPteW,
                                   kPteX,
                                   kPteR | kPteX,
                                   kPteR | kPteW | kPteX,
                                   kPteW};
  uint64_t flags = kPteV | kinds[random() % 6];
  if (random() % 3 == 0) flags |= kPteU;
  if (random() % 8 != 0) flags |= kPteA;
  if (random() % 4 != 0) flags |= kPteD;
  return flags;
}

void test_single_stage(int mode, uint64_t seed) {
  std::mt19937_64 random(seed);
  SparseMemory memory;
  TableBuilder builder(memory, 0x100000, 0x100000);
  Space space = builder.new_space(mode, false);
  int levels = space.levels();
  int va_bits = mode == kModeSv39 ? 39 : 48;

  // non-overlapping regions of each size
  std::vector<Mapping> wanted;
  for (int n = 0; n < 300; n++) {
    int level = random() % 8 == 0 ? (int)(random() % levels) : 0;
    if (level == 3 && mode == kModeSv39) level = 2;
    uint64_t bytes = 1ull << (12 + 9 * level);
    uint64_t va = (random() & ((1ull << (va_bits - 1)) - 1)) & ~(bytes - 1);
    if (random() & 1) va |= ~((1ull << (va_bits - 1)) - 1);  // upper half
    bool overlap = false;
    for (const Mapping& m : builder.mappings(space)) {
      uint64_t other = 1ull << (12 + 9 * m.level);
      if (va < m.va + other && m.va < va + bytes) overlap = true;
    }
    // a new superpage may not sit over existing tables either
    if (overlap) continue;
    if (level > 0) {
      uint64_t slot = builder.pte_address(space, va, level, false);
      uint64_t existing = slot ? memory.read(slot) : 0;
      if (existing & kPteV) continue;
    }
    uint64_t ppn = ((random() & ((1ull << 32) - 1)) + 0x400000) & ~((1ull << (9 * level)) - 1);
    if (random() % 16 == 0 && level > 0) ppn |= 1;  // misaligned superpage
    uint64_t flags = random_leaf_flags(random);
    if (level > 0 && builder.pte_address(space, va, level, true) == 0) continue;
    builder.map(space, va, level, ppn, flags);
  }

  ModelConfig config;
  int compared = 0;
  for (int trial = 0; trial < 20000; trial++) {
    Request request;
    request.s1mode = mode;
    request.s1ppn = space.root;
    request.access = random() % 4;
    request.priv = random() & 1 ? kPrivS : kPrivU;
    request.sum = random() & 1;
    request.mxr = random() & 1;
    const auto& maps = builder.mappings(space);
    if (random() % 4 && !maps.empty()) {
      const Mapping& m = maps[random() % maps.size()];
      uint64_t bytes = 1ull << (12 + 9 * m.level);
      request.va = m.va + (random() % bytes);
    } else {
      request.va = random();
      if (random() & 1) {
        request.va &= (1ull << (va_bits - 1)) - 1;
      }
    }
    Outcome model = translate(request, memory, config);

    // independent computation from the list of mappings
    Outcome simple;
    int64_t extended = (int64_t)(request.va << (64 - va_bits)) >> (64 - va_bits);
    const Mapping* m = covering(maps, request.va);
    bool ok = (uint64_t)extended == request.va && m != nullptr;
    if (ok) {
      uint64_t page_mask = (1ull << (9 * m->level)) - 1;
      ok = flags_encodable(m->flags) && !(m->ppn & page_mask) &&
           simple_allowed(m->flags, request.access, request.priv, request.sum, request.mxr);
    }
    if (ok) {
      simple.pa = ((m->ppn << 12) + (request.va - m->va)) & kPaMask;
    } else {
      simple.fault = true;
      simple.cause = cause_for(request.access, kPageFault);
    }
    if (!same_response(model, simple)) {
      std::printf("  mismatch %s model %s simple %s\n", request.describe().c_str(),
                  model.describe().c_str(), simple.describe().c_str());
      expect(false, "single stage walk against the mapping list");
      return;
    }
    compared++;
    // read count equals the depth of the leaf for mapped addresses
    if (m && (uint64_t)extended == request.va && flags_encodable(m->flags)) {
      if ((int)model.reads.size() != levels - m->level) {
        expect(false, "single stage read count");
        return;
      }
    }
  }
  expect(compared == 20000, "single stage comparisons");
}

void test_two_stage(int vs_mode, int g_mode, uint64_t seed) {
  std::mt19937_64 random(seed);
  SparseMemory memory;
  TableBuilder host(memory, 0x100000, 0x100000);
  Space g_space = host.new_space(g_mode, true);
  int g_bits = g_mode == kModeSv39 ? 41 : 50;
  GuestBuilder guest(host, g_space, (1ull << (g_bits - 12)) - 0x1000);
  Space vs_space = guest.new_vs_space(vs_mode);
  int va_bits = vs_mode == kModeSv39 ? 39 : 48;

  // guest data pages: each VS leaf maps to a guest page mapped by the G stage
  struct Pair {
    uint64_t va;
    int vs_level;
    uint64_t gppn;
    uint64_t vs_flags;
    uint64_t ppn;
    uint64_t g_flags;
  };
  std::vector<Pair> pairs;
  for (int n = 0; n < 200; n++) {
    Pair pair;
    pair.va = (random() & ((1ull << (va_bits - 1)) - 1)) & ~0xfffull;
    pair.vs_level = 0;
    pair.gppn = (random() % ((1ull << (g_bits - 12)) - 0x2000)) + 0x10;
    pair.vs_flags = random_leaf_flags(random);
    pair.ppn = (random() & ((1ull << 32) - 1)) + 0x400000;
    pair.g_flags = random_leaf_flags(random) | (random() % 6 ? kPteU : 0);
    bool clash = false;
    for (const Pair& other : pairs) {
      if ((other.va >> 12) == (pair.va >> 12) || other.gppn == pair.gppn) clash = true;
    }
    if (clash) continue;
    if (guest.host_of_gppn(pair.gppn)) continue;
    guest.map(vs_space, pair.va, 0, pair.gppn, pair.vs_flags);
    host.map(g_space, pair.gppn << 12, 0, pair.ppn, pair.g_flags);
    pairs.push_back(pair);
  }

  ModelConfig config;
  for (int trial = 0; trial < 10000; trial++) {
    const Pair& pair = pairs[random() % pairs.size()];
    Request request;
    request.virt = true;
    request.s1mode = vs_mode;
    request.s1ppn = vs_space.root;
    request.gmode = g_mode;
    request.gppn = g_space.root;
    request.access = random() % 4;
    request.priv = random() & 1 ? kPrivS : kPrivU;
    request.sum = random() & 1;
    request.mxr = random() & 1;
    request.gmxr = random() & 1;
    request.va = pair.va | (random() & 0xfff);
    Outcome model = translate(request, memory, config);

    Outcome simple;
    bool s1_ok = flags_encodable(pair.vs_flags) &&
                 simple_allowed(pair.vs_flags, request.access, request.priv, request.sum,
                                request.mxr);
    uint64_t gpa = (pair.gppn << 12) | (request.va & 0xfff);
    bool g_ok = flags_encodable(pair.g_flags) && (pair.g_flags & kPteU) &&
                simple_allowed(pair.g_flags & ~kPteU, request.access, kPrivS, false,
                               request.gmxr);
    if (!s1_ok) {
      simple.fault = true;
      simple.cause = cause_for(request.access, kPageFault);
    } else if (!g_ok) {
      simple.fault = true;
      simple.cause = cause_for(request.access, kGuestPageFault);
      simple.gpa = gpa;
    } else {
      simple.pa = (pair.ppn << 12) | (request.va & 0xfff);
    }
    if (!same_response(model, simple)) {
      std::printf("  mismatch %s model %s simple %s\n", request.describe().c_str(),
                  model.describe().c_str(), simple.describe().c_str());
      expect(false, "two stage walk against the mapping list");
      return;
    }
  }
  checks++;
}

// a VS table page whose G-stage mapping lacks U faults implicitly
void test_implicit_fault() {
  SparseMemory memory;
  TableBuilder host(memory, 0x100000, 0x10000);
  Space g_space = host.new_space(kModeSv39, true);
  GuestBuilder guest(host, g_space, 0x1000);
  Space vs_space = guest.new_vs_space(kModeSv39);
  uint64_t va = 0x12345000;
  guest.map(vs_space, va, 0, 0x777, kLeafFlags | kPteR | kPteW);
  host.map(g_space, 0x777000, 0, 0x888, kLeafFlags | kPteR | kPteW | kPteU);
  Request request;
  request.virt = true;
  request.s1mode = kModeSv39;
  request.s1ppn = vs_space.root;
  request.gmode = kModeSv39;
  request.gppn = g_space.root;
  request.va = va | 0x10;
  request.access = kStore;
  ModelConfig config;
  Outcome ok = translate(request, memory, config);
  expect(!ok.fault && ok.pa == 0x888010, "two stage store");
  // 3 VS levels, each through a 3-level G walk, plus the final G walk
  expect(ok.reads.size() == 15, "two stage read count Sv39 over Sv39x4");

  // level-1 VS table page: clear U in its G-stage leaf
  uint64_t pte_gpa = guest.pte_gpa(vs_space, va, 1, false);
  uint64_t host_ppn = guest.host_of_gppn(pte_gpa >> 12);
  host.write_pte(g_space, pte_gpa, 0,
                 make_pte(host_ppn, kLeafFlags | kPteR | kPteW));
  Outcome bad = translate(request, memory, config);
  expect(bad.fault && bad.cause == 23 && bad.implicit && bad.gpa == pte_gpa,
         "implicit guest-page fault reports the PTE address");
}

void test_old_or_new() {
  SparseMemory memory;
  TableBuilder builder(memory, 0x100000, 0x1000);
  Space space = builder.new_space(kModeSv39, false);
  uint64_t slot = builder.map(space, 0x5000, 0, 0x900, kLeafFlags | kPteR);
  memory.write(slot, make_pte(0x901, kLeafFlags | kPteR), 10, 0);

  class BothView : public MemoryView {
   public:
    explicit BothView(const SparseMemory& m) : m_(m) {}
    void admissible(uint64_t address, std::vector<ReadValue>& values) const override {
      values.clear();
      const auto* versions = m_.history(address);
      if (!versions) {
        values.push_back(m_.current(address));
        return;
      }
      for (const auto& v : *versions) values.push_back(v.value);
    }

   private:
    const SparseMemory& m_;
  } view(memory);

  Request request;
  request.s1mode = kModeSv39;
  request.s1ppn = space.root;
  request.va = 0x5008;
  ModelConfig config;
  std::vector<Outcome> all = translate_all(request, view, config);
  bool old_seen = false, new_seen = false, invalid_seen = false;
  for (const Outcome& o : all) {
    old_seen = old_seen || (!o.fault && o.pa == 0x900008);
    new_seen = new_seen || (!o.fault && o.pa == 0x901008);
    invalid_seen = invalid_seen || o.fault;
  }
  // the leaf slot held zero before the map, so a page fault is also admissible
  expect(old_seen && new_seen && invalid_seen && all.size() == 3, "old or new enumeration");
}

void test_request_errors() {
  SparseMemory memory;
  ModelConfig config;
  config.ndomains = 5;
  Request request;
  request.domain = 5;
  request.access = kStore;
  Outcome o = translate(request, memory, config);
  expect(o.fault && o.cause == 7 && o.pa == 0, "domain out of range is a store access fault");
  request.priv = kPrivM;
  request.va = 0x1234;
  o = translate(request, memory, config);
  expect(o.fault && o.cause == 7 && o.pa == 0, "domain out of range is a request error in M mode too");
  request.domain = 0;
  o = translate(request, memory, config);
  expect(!o.fault && o.pa == 0x1234, "M mode with a legal domain translates bare");
  request.priv = 2;
  o = translate(request, memory, config);
  expect(o.fault && o.cause == 7, "reserved privilege 2 is a request error");
  request.priv = kPrivS;
  request.domain = 0;
  request.s1mode = 3;
  request.access = kFetch;
  o = translate(request, memory, config);
  expect(o.fault && o.cause == 1, "reserved satp mode is an access fault");
  request.priv = kPrivM;
  request.va = 0xffff123456789abcull;
  o = translate(request, memory, config);
  expect(!o.fault && o.pa == 0xff123456789abcull, "M mode bare truncates to 56 bits");
  request.priv = kPrivS;
  request.virt = true;
  request.s1mode = kModeBare;
  request.gmode = kModeBare;
  o = translate(request, memory, config);
  expect(!o.fault && o.pa == (request.va & kPaMask), "V=1 with both stages bare");
  request.gmode = 5;
  o = translate(request, memory, config);
  expect(o.fault && o.cause == 1, "reserved hgatp mode for kind G");
  request.virt = false;
  request.s1mode = kModeBare;
  o = translate(request, memory, config);
  expect(!o.fault, "hgatp not used when V=0");
  request.virt = true;
  request.gmode = kModeSv39;
  request.gppn = 0x100;
  request.va = 1ull << 41;
  request.access = kLoad;
  o = translate(request, memory, config);
  expect(o.fault && o.cause == 21 && o.gpa == (1ull << 41) && !o.implicit,
         "kind G address beyond Sv39x4");
  request.s1mode = kModeSv39;
  request.va = 1ull << 38;
  o = translate(request, memory, config);
  expect(o.fault && o.cause == 13 && o.reads.empty(), "non-canonical Sv39 VA");
}


// each malformed encoding faults at every level, in both stages
void test_malformed() {
  ModelConfig config;
  for (int g_mode : {kModeBare, kModeSv39}) {
    const uint64_t leaf = kLeafFlags | kPteR | kPteW | kPteX | (g_mode != kModeBare ? kPteU : 0);
    const uint64_t bad_leaves[] = {leaf | (1ull << 54), leaf | (1ull << 60), leaf | (1ull << 61),
                                 leaf | (1ull << 62), leaf | kPteN,
                                 (leaf & ~(kPteR | kPteX)) | kPteW, leaf & ~kPteV,
                                 leaf & ~kPteA};
    const uint64_t bad_pointers[] = {kPteV | kPteA, kPteV | kPteD, kPteV | kPteU,
                                     kPteV | (1ull << 57), kPteV | (1ull << 62), kPteV | kPteN};
    for (int level = 0; level < 3; level++) {
      for (int variant = -1; variant < 14; variant++) {
        SparseMemory memory;
        TableBuilder host(memory, 0x100000, 0x1000);
        Space space = host.new_space(kModeSv39, g_mode != kModeBare);
        uint64_t va = 0x40201000;
        Request request;
        request.va = va;
        if (g_mode == kModeBare) {
          request.s1mode = kModeSv39;
          request.s1ppn = space.root;
        } else {
          request.virt = true;
          request.gmode = kModeSv39;
          request.gppn = space.root;
        }
        uint64_t value;
        int at = level;
        if (variant < 0) {
          value = make_pte(0x500ull << (9 * level), leaf);
        } else if (variant < 8) {
          value = make_pte(0x500ull << (9 * level), bad_leaves[variant]);
        } else {
          if (level == 0) {
            // a pointer at the last level has nowhere to go
            value = make_pte(0x600, kPteV);
          } else {
            value = make_pte(host.alloc_table_pages(1, 1), bad_pointers[variant - 8]);
            host.map(space, va, 0, 0x700, leaf | kPteU);
            at = level;
          }
        }
        host.write_pte(space, va, at, value);
        Outcome o = translate(request, memory, config);
        int expected = g_mode == kModeBare ? 13 : 21;
        char what[96];
        std::snprintf(what, sizeof(what), "malformed pte stage %d level %d variant %d", g_mode,
                      level, variant);
        if (variant < 0) {
          expect(!o.fault && o.pa == ((0x500ull << (9 * level)) << 12 | (va & ((1ull << (12 + 9 * level)) - 1))), what);
        } else {
          expect(o.fault && o.cause == (uint32_t)expected, what);
        }
      }
    }
  }
}


void test_fence_matching() {
  PteScope s;
  s.kind = kKindS;
  s.domain = 2;
  s.asid = 7;
  s.first = 0x40200000;
  s.last = 0x403fffff;
  Fence f;
  f.domain = 1;
  expect(fence_retires(f, s), "sfence without filters retires kind S");
  f.domain_only = true;
  expect(!fence_retires(f, s), "domain-only sfence keeps another domain");
  f.domain = 2;
  expect(fence_retires(f, s), "domain-only sfence retires its own domain");
  f.address_valid = true;
  f.address = 0x40312345;
  expect(fence_retires(f, s), "sfence address inside a superpage");
  f.address = 0x40400000;
  expect(!fence_retires(f, s), "sfence address past the page");
  // only bits 49:12 of the address count
  f.address = 0x40312345ull | (1ull << 55);
  expect(fence_retires(f, s), "sfence address bits above 49 ignored");
  PteScope upper = s;
  upper.first = 0xffffffffc0000000ull;
  upper.last = 0xffffffffc0000fffull;
  f.address = 0x0003ffffc0000000ull;
  expect(fence_retires(f, upper), "sfence upper-half page by bits 49:12");
  s.leaf = false;
  f.address = 0x40312345;
  expect(!fence_retires(f, s), "address fence keeps a pointer write");
  f.address_valid = false;
  expect(fence_retires(f, s), "fence without address retires a pointer write");
  s.leaf = true;
  f.asid_valid = true;
  f.asid = 7;
  expect(fence_retires(f, s), "sfence asid retires its asid");
  f.asid = 8;
  expect(!fence_retires(f, s), "sfence asid keeps another asid");
  f.asid = 7;
  s.global = true;
  expect(!fence_retires(f, s), "sfence asid keeps a global page");
  f.asid_valid = false;
  expect(fence_retires(f, s), "sfence without asid retires a global page");
  f.type = kHfenceVvma;
  expect(!fence_retires(f, s), "hfence.vvma keeps kind S");
  f.type = kHfenceGvma;
  expect(!fence_retires(f, s), "hfence.gvma keeps kind S");

  PteScope vs;
  vs.kind = kKindVS;
  vs.domain = 3;
  vs.asid = 9;
  vs.vmid = 0x21;
  vs.first = 0x200000;
  vs.last = 0x3fffff;
  Fence v;
  v.type = kHfenceVvma;
  v.vmid = 0x21;
  expect(fence_retires(v, vs), "hfence.vvma retires its vmid");
  v.vmid = 0x22;
  v.vmid_valid = false;
  expect(!fence_retires(v, vs), "hfence.vvma always filters by vmid");
  v.vmid = 0x21;
  v.address_valid = true;
  v.address = 0x3ff000;
  expect(fence_retires(v, vs), "hfence.vvma address inside the first-stage leaf");
  v.address = 0x400000;
  expect(!fence_retires(v, vs), "hfence.vvma address outside the first-stage leaf");
  v.address_valid = false;
  vs.global = true;
  expect(fence_retires(v, vs), "hfence.vvma without asid retires a global page");
  v.asid_valid = true;
  v.asid = 9;
  expect(!fence_retires(v, vs), "hfence.vvma asid keeps a global page");
  vs.global = false;
  expect(fence_retires(v, vs), "hfence.vvma asid retires its asid");
  Fence s_fence;
  expect(!fence_retires(s_fence, vs), "sfence keeps kind VS");

  PteScope g;
  g.kind = kKindG;
  g.domain = 3;
  g.vmid = 0x21;
  g.first = 0x80000000;
  g.last = 0x80000fff;
  Fence gv;
  gv.type = kHfenceGvma;
  expect(fence_retires(gv, g), "hfence.gvma without filters retires kind G");
  gv.vmid_valid = true;
  gv.vmid = 0x22;
  expect(!fence_retires(gv, g), "hfence.gvma keeps another vmid");
  gv.vmid = 0x21;
  gv.asid_valid = true;
  gv.asid = 0x55;
  expect(fence_retires(gv, g), "hfence.gvma ignores the asid");
  gv.address_valid = true;
  gv.address = 0x80000800;
  expect(fence_retires(gv, g), "hfence.gvma address inside the G page");
  gv.address = 0x80001000;
  expect(!fence_retires(gv, g), "hfence.gvma address outside the G page");
  expect(fence_retires(gv, vs), "hfence.gvma address retires every VS leaf of the vmid");
  vs.leaf = false;
  expect(!fence_retires(gv, vs), "hfence.gvma address keeps a VS pointer write");
  gv.address_valid = false;
  expect(fence_retires(gv, vs), "hfence.gvma without address retires a VS pointer write");
  gv.type = 3;
  expect(fence_retires(gv, vs), "reserved fence type acts as hfence.gvma");
  Fence vv;
  vv.type = kHfenceVvma;
  vv.vmid = 0x21;
  expect(!fence_retires(vv, g), "hfence.vvma keeps kind G");
}

}  // namespace

int main() {
  test_keyed_index();
  test_single_stage(kModeSv39, 1);
  test_single_stage(kModeSv48, 2);
  test_two_stage(kModeSv39, kModeSv39, 3);
  test_two_stage(kModeSv48, kModeSv48, 4);
  test_two_stage(kModeSv39, kModeSv48, 5);
  test_implicit_fault();
  test_malformed();
  test_old_or_new();
  test_request_errors();
  test_fence_matching();
  std::printf("%d passed, %d failed\n", checks - failures, failures);
  return failures ? 1 : 0;
}
