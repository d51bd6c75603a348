#include <array>
#include <cstdio>
#include <memory>
#include <random>
#include <set>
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
  for (int j = 0; j < 47; j++) state[j] = (vpn >> j) & 1;
  for (int j = 0; j < 14; j++) state[47 + j] = (vmid >> j) & 1;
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

  // vmid bit 0 is state bit 47, nibble 11 goes 8 -> 3 -> B instead of 0 -> C -> 4,
  // so fold bits 0 to 3 flip
  expect(keyed_fold(zero, 0, 1) == 0x33c, "index: vmid bit 0 fold");
  // page bit 38 (address bit 50) is state bit 38: nibble 9 goes 4 -> 9 -> E, bits 37
  // and 39 flip, fold bits 4 and 6
  expect(keyed_fold(zero, 1ull << 38, 0) == 0x363, "index: page bit 38 fold");
  // page bit 46 (address bit 58): nibble 11 goes 4 -> 9 -> E, fold bits 1 and 3
  expect(keyed_fold(zero, 1ull << 46, 0) == 0x339, "index: page bit 46 fold");
  expect(keyed_fold(zero, 1ull << 47, 0) == 0x333, "index: page bits above 46 ignored");

  std::mt19937_64 random(12345);
  for (int trial = 0; trial < 20000; trial++) {
    DomainKey key{random(), random(), random()};
    uint64_t vpn = random() & ((1ull << 47) - 1);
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

PteWrite pte_write(uint64_t address, uint64_t old_value, uint64_t new_value, int stage,
                   bool implicit = false) {
  PteWrite write;
  write.address = address;
  write.old_value = old_value;
  write.new_value = new_value;
  write.stage = stage;
  write.implicit = implicit;
  return write;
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
  int va_bits = mode_va_bits(mode);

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
    if (level == 4) ppn |= (random() & 0xff) << 36;
    if (random() % 16 == 0 && level > 0) ppn |= 1;  // misaligned superpage
    uint64_t flags = random_leaf_flags(random);
    if (level > 0 && builder.pte_address(space, va, level, true) == 0) continue;
    if (level == 0 && random() % 6 == 0) {
      // a whole 64 KiB range, unless a page of it is taken
      uint64_t first = va & ~(kNapotBytes - 1);
      bool taken = false;
      for (const Mapping& m : builder.mappings(space)) {
        uint64_t other = 1ull << (12 + 9 * m.level);
        if (first < m.va + other && m.va < first + kNapotBytes) taken = true;
      }
      if (taken) continue;
      for (uint64_t page = 0; page < 16; page++) {
        builder.map(space, first + (page << 12), 0, (ppn & ~kNapotPpnMask) | kNapotPpn,
                    flags | kPteN);
      }
      continue;
    }
    // N with a reserved ppn[3:0], or on a superpage
    if (random() % 30 == 0) {
      flags |= kPteN;
      if (level == 0 && (ppn & kNapotPpnMask) == kNapotPpn) ppn ^= 1;
    }
    builder.map(space, va, level, ppn, flags);
  }

  ModelConfig config;
  int compared = 0;
  int napot_pages = 0;
  int updates = 0;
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
    bool napot = ok && (m->flags & kPteN);
    if (ok) {
      uint64_t page_mask = (1ull << (9 * m->level)) - 1;
      ok = flags_encodable(m->flags) && !(m->ppn & page_mask) &&
           simple_allowed(m->flags, request.access, request.priv, request.sum, request.mxr);
      if (napot && (m->level != 0 || (m->ppn & 0xf) != 8)) ok = false;
    }
    if (ok && napot) {
      // 64 KiB: the low 16 bits of the VA over the range's base
      simple.pa = (((m->ppn & ~0xfull) << 12) | (request.va & 0xffff)) & kPaMask;
    } else if (ok) {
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
    if (napot && !model.fault) napot_pages++;

    // with adue: a leaf that passes but for A, or D on a store, is written
    Request enabled = request;
    enabled.adue = true;
    Outcome updated = translate(enabled, memory, config);
    Outcome simple_updated = simple;
    bool store = request.access == kStore;
    if (m && simple.fault && (uint64_t)extended == request.va) {
      uint64_t full = m->flags | kPteA | kPteD;
      uint64_t page_mask = (1ull << (9 * m->level)) - 1;
      bool passes = flags_encodable(m->flags) && !(m->ppn & page_mask) &&
                    simple_allowed(full, request.access, request.priv, request.sum, request.mxr);
      if (napot && (m->level != 0 || (m->ppn & 0xf) != 8)) passes = false;
      if (passes) {
        simple_updated.fault = false;
        simple_updated.cause = 0;
        if (napot) {
          simple_updated.pa = (((m->ppn & ~0xfull) << 12) | (request.va & 0xffff)) & kPaMask;
        } else {
          simple_updated.pa = ((m->ppn << 12) + (request.va - m->va)) & kPaMask;
        }
        uint64_t slot = builder.pte_address(space, request.va, m->level, false);
        uint64_t old_value = memory.read(slot);
        uint64_t new_value = old_value | kPteA | (store ? kPteD : 0);
        if (new_value != old_value) {
          simple_updated.writes.push_back(pte_write(slot, old_value, new_value, kStageFirst));
        }
      }
    }
    if (!same_response(updated, simple_updated) || updated.writes != simple_updated.writes ||
        !model.writes.empty()) {
      std::printf("  mismatch %s model %s simple %s\n", enabled.describe().c_str(),
                  updated.describe().c_str(), simple_updated.describe().c_str());
      expect(false, "single stage walk with adue against the mapping list");
      return;
    }
    if (!updated.writes.empty()) updates++;
    // read count equals the depth of the leaf for mapped addresses
    if (m && (uint64_t)extended == request.va && flags_encodable(m->flags)) {
      if ((int)model.reads.size() != levels - m->level) {
        expect(false, "single stage read count");
        return;
      }
    }
  }
  expect(compared == 20000, "single stage comparisons");
  expect(napot_pages >= 100, "single stage: requests to 64 KiB pages");
  expect(updates >= 500, "single stage: requests that set A or D");
}

void test_two_stage(int vs_mode, int g_mode, uint64_t seed) {
  std::mt19937_64 random(seed);
  SparseMemory memory;
  TableBuilder host(memory, 0x100000, 0x100000);
  Space g_space = host.new_space(g_mode, true);
  // guest pages a VS PTE can name: 44-bit ppns, below the Sv57x4 range
  int g_bits = mode_gpa_bits(g_mode);
  int gppn_bits = g_bits - 12 < 44 ? g_bits - 12 : 44;
  GuestBuilder guest(host, g_space, (1ull << gppn_bits) - 0x1000);
  Space vs_space = guest.new_vs_space(vs_mode);
  int va_bits = mode_va_bits(vs_mode);

  // guest data pages: each VS leaf maps to a guest page mapped by the G stage;
  // one pair in six is a 64 KiB range at the VS stage, the G stage or both
  struct Pair {
    uint64_t va;
    int vs_level;
    uint64_t gppn;
    uint64_t vs_flags;
    uint64_t ppn;
    uint64_t g_flags;
    bool vs_napot = false;
    bool g_napot = false;
    std::vector<uint64_t> ppns;  // G 4 KiB leaves under a VS range
    bool wide() const { return vs_napot || g_napot; }
  };
  std::vector<Pair> pairs;
  for (int n = 0; n < 200; n++) {
    Pair pair;
    pair.va = (random() & ((1ull << (va_bits - 1)) - 1)) & ~0xfffull;
    pair.vs_level = 0;
    pair.gppn = (random() % ((1ull << gppn_bits) - 0x2000)) + 0x10;
    pair.vs_flags = random_leaf_flags(random);
    pair.ppn = (random() & ((1ull << 32) - 1)) + 0x400000;
    pair.g_flags = random_leaf_flags(random) | (random() % 6 ? kPteU : 0);
    if (random() % 6 == 0) {
      pair.vs_napot = random() & 1;
      pair.g_napot = !pair.vs_napot || (random() & 1);
      if (pair.vs_napot) pair.va &= ~(kNapotBytes - 1);
      pair.ppn &= ~kNapotPpnMask;
      if (pair.vs_napot) pair.gppn &= ~kNapotPpnMask;
    }
    bool clash = false;
    for (const Pair& other : pairs) {
      bool wide_va = other.vs_napot || pair.vs_napot;
      bool wide_gpa = other.wide() || pair.wide();
      if ((other.va >> (wide_va ? 16 : 12)) == (pair.va >> (wide_va ? 16 : 12))) clash = true;
      if ((other.gppn >> (wide_gpa ? 4 : 0)) == (pair.gppn >> (wide_gpa ? 4 : 0))) clash = true;
    }
    if (clash) continue;
    uint64_t first = pair.wide() ? pair.gppn & ~kNapotPpnMask : pair.gppn;
    uint64_t last = pair.wide() ? first + 15 : first;
    for (uint64_t gppn = first; gppn <= last; gppn++) clash = clash || guest.host_of_gppn(gppn);
    if (clash) continue;
    if (pair.vs_napot) {
      for (uint64_t page = 0; page < 16; page++) {
        guest.map(vs_space, pair.va + (page << 12), 0, pair.gppn | kNapotPpn,
                  pair.vs_flags | kPteN);
      }
    } else {
      guest.map(vs_space, pair.va, 0, pair.gppn, pair.vs_flags);
    }
    if (pair.g_napot) {
      for (uint64_t page = 0; page < 16; page++) {
        host.map(g_space, (first + page) << 12, 0, pair.ppn | kNapotPpn, pair.g_flags | kPteN);
      }
    } else if (pair.vs_napot) {
      for (uint64_t page = 0; page < 16; page++) {
        pair.ppns.push_back(pair.ppn + 16 * page + (random() & 0xf));
        host.map(g_space, (first + page) << 12, 0, pair.ppns.back(), pair.g_flags);
      }
    } else {
      host.map(g_space, pair.gppn << 12, 0, pair.ppn, pair.g_flags);
    }
    pairs.push_back(pair);
  }

  ModelConfig config;
  int wide_translations = 0;
  int some_written = 0;
  int both_written = 0;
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
    request.va = pair.va | (random() & (pair.vs_napot ? 0xffff : 0xfff));
    Outcome model = translate(request, memory, config);

    Outcome simple;
    bool s1_ok = flags_encodable(pair.vs_flags) &&
                 simple_allowed(pair.vs_flags, request.access, request.priv, request.sum,
                                request.mxr);
    uint64_t page = (request.va >> 12) & 0xf;
    uint64_t gpage = pair.vs_napot ? pair.gppn | page : pair.gppn;
    uint64_t gpa = (gpage << 12) | (request.va & 0xfff);
    bool g_ok = flags_encodable(pair.g_flags) && (pair.g_flags & kPteU) &&
                simple_allowed(pair.g_flags & ~kPteU, request.access, kPrivS, false,
                               request.gmxr);
    uint64_t ppn = pair.ppn;
    if (pair.g_napot) {
      ppn = pair.ppn | (gpage & 0xf);
    } else if (pair.vs_napot) {
      ppn = pair.ppns[gpage & 0xf];
    }
    if (!s1_ok) {
      simple.fault = true;
      simple.cause = cause_for(request.access, kPageFault);
    } else if (!g_ok) {
      simple.fault = true;
      simple.cause = cause_for(request.access, kGuestPageFault);
      simple.gpa = gpa;
    } else {
      simple.pa = (ppn << 12) | (request.va & 0xfff);
      if (pair.wide()) wide_translations++;
    }
    if (!same_response(model, simple)) {
      std::printf("  mismatch %s model %s simple %s\n", request.describe().c_str(),
                  model.describe().c_str(), simple.describe().c_str());
      expect(false, "two stage walk against the mapping list");
      return;
    }
    // a 64 KiB effective size needs a 64 KiB leaf at both stages
    if (!model.fault && model.napot != (pair.vs_napot && pair.g_napot)) {
      expect(false, "two stage effective size of 64 KiB pairs");
      return;
    }

    // every enable pair; the G leaves of the table pages have A, D and W, so
    // only the two leaves of the pair can be written
    bool store = request.access == kStore;
    uint64_t vs_slot = guest.pte_host_address(vs_space, request.va, 0, false);
    uint64_t g_slot = host.pte_address(g_space, gpage << 12, 0, false);
    uint64_t vs_old = memory.read(vs_slot);
    uint64_t g_old = memory.read(g_slot);
    uint64_t vs_new = vs_old | kPteA | (store ? kPteD : 0);
    uint64_t g_new = g_old | kPteA | (store ? kPteD : 0);
    bool s1_passes = flags_encodable(pair.vs_flags) &&
                     simple_allowed(pair.vs_flags | kPteA | kPteD, request.access, request.priv,
                                    request.sum, request.mxr);
    bool g_passes = flags_encodable(pair.g_flags) && (pair.g_flags & kPteU) &&
                    simple_allowed((pair.g_flags | kPteA | kPteD) & ~kPteU, request.access,
                                   kPrivS, false, request.gmxr);
    for (int enables = 0; enables < 4; enables++) {
      Request enabled = request;
      enabled.adue = enables & 1;
      enabled.gadue = enables & 2;
      Outcome expected;
      if (!s1_passes || (vs_new != vs_old && !enabled.adue)) {
        expected.fault = true;
        expected.cause = cause_for(request.access, kPageFault);
      } else {
        if (vs_new != vs_old) {
          expected.writes.push_back(pte_write(vs_slot, vs_old, vs_new, kStageFirst));
        }
        if (!g_passes || (g_new != g_old && !enabled.gadue)) {
          expected.fault = true;
          expected.cause = cause_for(request.access, kGuestPageFault);
          expected.gpa = gpa;
        } else {
          if (g_new != g_old) expected.writes.push_back(pte_write(g_slot, g_old, g_new, kStageG));
          expected.pa = (ppn << 12) | (request.va & 0xfff);
        }
      }
      Outcome updated = translate(enabled, memory, config);
      if (!same_response(updated, expected) || updated.writes != expected.writes) {
        std::printf("  mismatch %s model %s simple %s\n", enabled.describe().c_str(),
                    updated.describe().c_str(), expected.describe().c_str());
        expect(false, "two stage walk with enables against the mapping list");
        return;
      }
      if (enables == 3 && !updated.writes.empty()) some_written++;
      if (enables == 3 && !updated.fault && updated.writes.size() == 2) both_written++;
    }
  }
  if (wide_translations < 100 || some_written < 500 || both_written < 10) {
    std::printf("  two stage mode %d over %d: %d wide, %d written, %d both\n", vs_mode, g_mode,
                wide_translations, some_written, both_written);
  }
  expect(wide_translations >= 100, "two stage: translations through 64 KiB ranges");
  expect(some_written >= 500, "two stage: translations that write a leaf");
  expect(both_written >= 10, "two stage: translations that write both leaves");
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
  // only bits 58:12 of the address count
  f.address = 0x40312345ull | (1ull << 59) | (1ull << 63);
  expect(fence_retires(f, s), "sfence address bits above 58 ignored");
  f.address = 0x40312345ull | (1ull << 55);
  expect(!fence_retires(f, s), "sfence address bit 55 counts");
  f.address = 0x40312345ull | (1ull << 50);
  expect(!fence_retires(f, s), "sfence address bit 50 counts");
  PteScope upper = s;
  upper.first = 0xffffffffc0000000ull;
  upper.last = 0xffffffffc0000fffull;
  f.address = 0x07ffffffc0000000ull;
  expect(fence_retires(f, upper), "sfence upper-half page by bits 58:12");
  f.address = 0x0003ffffc0000000ull;
  expect(!fence_retires(f, upper), "sfence upper-half page needs bits 58:50");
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


// a load (or `access`) request of kind S
Request s_request(int mode, uint64_t root, uint64_t va, int access = kLoad) {
  Request request;
  request.s1mode = mode;
  request.s1ppn = root;
  request.va = va;
  request.access = access;
  return request;
}

bool translates_to(const Outcome& o, uint64_t pa, int size, bool napot, int s1size,
                   bool s1napot) {
  return !o.fault && o.pa == pa && o.size == size && o.napot == napot && o.s1size == s1size &&
         o.s1napot == s1napot;
}

bool faults_with(const Outcome& o, uint32_t cause, uint64_t gpa = 0, bool implicit = false) {
  return o.fault && o.cause == cause && o.pa == 0 && o.gpa == gpa && o.implicit == implicit;
}

// the sixteen PTEs of a 64 KiB range, alike
void write_range(TableBuilder& builder, const Space& space, uint64_t va, uint64_t ppn,
                 uint64_t flags) {
  for (uint64_t page = 0; page < 16; page++) {
    builder.write_pte(space, va + (page << 12), 0, make_napot_pte(ppn, flags));
  }
}

// single stage: 64 KiB pages in Sv39 and Sv48, lower and upper half
void test_napot_single() {
  const uint64_t rw = kLeafFlags | kPteR | kPteW;
  ModelConfig config;
  for (int mode : {kModeSv39, kModeSv48}) {
    SparseMemory memory;
    TableBuilder builder(memory, 0x100000, 0x1000);
    Space space = builder.new_space(mode, false);
    char what[120];

    // va 0x12340000, ppn 0x88880: page 5 of the range goes to ppn 0x88885
    write_range(builder, space, 0x12340000, 0x88880, rw);
    Outcome o = translate(s_request(mode, space.root, 0x12345678), memory, config);
    std::snprintf(what, sizeof(what), "napot mode %d: page 5 of a 64K range", mode);
    expect(translates_to(o, 0x88885678, 0, true, 0, true), what);
    o = translate(s_request(mode, space.root, 0x12340000), memory, config);
    std::snprintf(what, sizeof(what), "napot mode %d: first byte of the range", mode);
    expect(translates_to(o, 0x88880000, 0, true, 0, true), what);
    o = translate(s_request(mode, space.root, 0x1234ffff, kStore), memory, config);
    std::snprintf(what, sizeof(what), "napot mode %d: store to the last byte", mode);
    expect(translates_to(o, 0x8888ffff, 0, true, 0, true), what);
    std::snprintf(what, sizeof(what), "napot mode %d: a 64K leaf is found in %d reads", mode,
                  space.levels());
    expect(o.reads.size() == (size_t)space.levels(), what);
    // permissions of the NAPOT leaf still apply
    o = translate(s_request(mode, space.root, 0x1234a000, kFetch), memory, config);
    std::snprintf(what, sizeof(what), "napot mode %d: fetch from a page without X", mode);
    expect(faults_with(o, 12), what);

    // upper half: va 0x...fff80010000 range, ppn 0x3450
    uint64_t upper = mode == kModeSv39 ? 0xffffffc000010000ull : 0xffff800000010000ull;
    write_range(builder, space, upper, 0x3450, rw | kPteX);
    o = translate(s_request(mode, space.root, upper | 0xcabc, kFetch), memory, config);
    std::snprintf(what, sizeof(what), "napot mode %d: upper half page 12", mode);
    expect(translates_to(o, 0x345cabc, 0, true, 0, true), what);

    // Sv48 only: a range under a 512G slot of its own
    if (mode == kModeSv48) {
      write_range(builder, space, 0x7f1234560000ull, 0x123450, rw);
      o = translate(s_request(mode, space.root, 0x7f123456cabcull), memory, config);
      expect(translates_to(o, 0x12345cabcull, 0, true, 0, true), "napot Sv48 high range");
    }
  }
}

// N set anywhere but a level-0 leaf with ppn[3:0] = 1000 is a page fault
void test_napot_reserved_single() {
  const uint64_t leaf = kLeafFlags | kPteR | kPteW | kPteX;
  ModelConfig config;
  for (int mode : {kModeSv39, kModeSv48}) {
    int levels = mode == kModeSv39 ? 3 : 4;
    char what[120];
    // every ppn[3:0] at level 0: only 1000 is a 64 KiB page
    for (uint64_t nibble = 0; nibble < 16; nibble++) {
      SparseMemory memory;
      TableBuilder builder(memory, 0x100000, 0x1000);
      Space space = builder.new_space(mode, false);
      builder.write_pte(space, 0x12345000, 0, make_pte(0x88880 | nibble, leaf | kPteN));
      for (int access : {kFetch, kLoad, kStore}) {
        Outcome o = translate(s_request(mode, space.root, 0x12345010, access), memory, config);
        std::snprintf(what, sizeof(what), "napot mode %d ppn[3:0]=%llx access %d", mode,
                      (unsigned long long)nibble, access);
        if (nibble == 8) {
          expect(translates_to(o, 0x88885010, 0, true, 0, true), what);
        } else {
          expect(faults_with(o, access == kFetch ? 12 : access == kLoad ? 13 : 15), what);
        }
      }
    }
    // leaves above level 0, aligned, with N, and with ppn[3:0] = 1000 as well
    for (int level = 1; level < levels; level++) {
      for (uint64_t low : {0ull, 8ull}) {
        SparseMemory memory;
        TableBuilder builder(memory, 0x100000, 0x1000);
        Space space = builder.new_space(mode, false);
        uint64_t ppn = (0x5ull << (9 * level)) | low;
        builder.write_pte(space, 0x8000000000ull >> (9 * (4 - levels)), level,
                          make_pte(ppn, leaf | kPteN));
        Outcome o = translate(
            s_request(mode, space.root, (0x8000000000ull >> (9 * (4 - levels))) + 0x5000),
            memory, config);
        std::snprintf(what, sizeof(what), "napot mode %d: N on a level %d leaf ppn low %llx",
                      mode, level, (unsigned long long)low);
        expect(faults_with(o, 13), what);
      }
      // N on a pointer, with a good NAPOT leaf below
      SparseMemory memory;
      TableBuilder builder(memory, 0x100000, 0x1000);
      Space space = builder.new_space(mode, false);
      write_range(builder, space, 0x12340000, 0x88880, leaf);
      uint64_t slot = builder.pte_address(space, 0x12340000, level, false);
      memory.write(slot, memory.read(slot) | kPteN);
      Outcome o = translate(s_request(mode, space.root, 0x12341000), memory, config);
      std::snprintf(what, sizeof(what), "napot mode %d: N on a level %d pointer", mode, level);
      expect(faults_with(o, 13), what);
    }
    // N on the other reserved leaf forms: W without R, reserved bits, PBMT still fault
    for (uint64_t bad : std::vector<uint64_t>{kLeafFlags | kPteW, leaf | (1ull << 54), leaf | (1ull << 61)}) {
      SparseMemory memory;
      TableBuilder builder(memory, 0x100000, 0x1000);
      Space space = builder.new_space(mode, false);
      builder.write_pte(space, 0x12345000, 0, make_napot_pte(0x88880, bad));
      Outcome o = translate(s_request(mode, space.root, 0x12345000), memory, config);
      std::snprintf(what, sizeof(what), "napot mode %d: malformed NAPOT leaf %llx", mode,
                    (unsigned long long)bad);
      expect(faults_with(o, 13), what);
    }
    // a pointer at level 0 with N
    SparseMemory memory;
    TableBuilder builder(memory, 0x100000, 0x1000);
    Space space = builder.new_space(mode, false);
    builder.write_pte(space, 0x12345000, 0, make_pte(0x88888, kPteV | kPteN));
    Outcome o = translate(s_request(mode, space.root, 0x12345000), memory, config);
    std::snprintf(what, sizeof(what), "napot mode %d: N pointer at level 0", mode);
    expect(faults_with(o, 13), what);
  }
}

// a guest with Sv39 VS tables over Sv39x4 G tables; VS table pages at guest
// ppn 0x800 on, each mapped by a 4 KiB G leaf
struct Guest {
  SparseMemory memory;
  TableBuilder host{memory, 0x100000, 0x10000};
  Space g;
  std::unique_ptr<GuestBuilder> builder;
  Space vs;
  explicit Guest(int g_mode = kModeSv39, int vs_mode = kModeSv39) {
    g = host.new_space(g_mode, true);
    builder.reset(new GuestBuilder(host, g, 0x800));
    vs = builder->new_vs_space(vs_mode);
  }
  Request request(uint64_t va, int access = kLoad) const {
    Request r;
    r.virt = true;
    r.s1mode = vs.mode;
    r.s1ppn = vs.root;
    r.gmode = g.mode;
    r.gppn = g.root;
    r.va = va;
    r.access = access;
    return r;
  }
  Request g_request(uint64_t gpa, int access = kLoad) const {
    Request r = request(gpa, access);
    r.s1mode = kModeBare;
    r.s1ppn = 0;
    return r;
  }
  void vs_range(uint64_t va, uint64_t gppn, uint64_t flags) {
    for (uint64_t page = 0; page < 16; page++) {
      builder->write_pte(vs, va + (page << 12), 0, make_napot_pte(gppn, flags));
    }
  }
  void g_range(uint64_t gpa, uint64_t ppn, uint64_t flags) {
    for (uint64_t page = 0; page < 16; page++) {
      host.write_pte(g, gpa + (page << 12), 0, make_napot_pte(ppn, flags));
    }
  }
};

const uint64_t kVsLeaf = kLeafFlags | kPteR | kPteW | kPteX;
const uint64_t kGLeaf = kLeafFlags | kPteR | kPteW | kPteX | kPteU;

// every pair of leaf sizes with a 64 KiB page on one side, and kind G
void test_napot_two_stage() {
  ModelConfig config;
  Guest guest;

  // 64K over 2M: guest ppn 0x80020 + page, G 2M leaf 0x80000 -> 0x300000
  guest.vs_range(0x40010000, 0x80020, kVsLeaf);
  guest.host.map(guest.g, 0x80000000, 1, 0x300000, kGLeaf);
  Outcome o = translate(guest.request(0x40017abc), guest.memory, config);
  expect(translates_to(o, 0x300027abc, 0, true, 0, true), "napot 64K over 2M");

  // 2M over 64K: VS 2M leaf to guest 0x90000, G range 0x90030 -> 0x400040
  guest.builder->map(guest.vs, 0x40200000, 1, 0x90000, kVsLeaf);
  guest.g_range(0x90030000, 0x400040, kGLeaf);
  o = translate(guest.request(0x40235def), guest.memory, config);
  expect(translates_to(o, 0x400045def, 0, true, 1, false), "napot 2M over 64K");

  // 64K over 64K: VS range to guest 0xa0010, G range 0xa0010 -> 0x500020
  guest.vs_range(0x40050000, 0xa0010, kVsLeaf);
  guest.g_range(0xa0010000, 0x500020, kGLeaf);
  o = translate(guest.request(0x4005c123, kStore), guest.memory, config);
  expect(translates_to(o, 0x50002c123, 0, true, 0, true), "napot 64K over 64K");

  // 64K over 4K: guest pages 0xb0000 + j map to host 0x600000 + 3j; the
  // first-stage size is recorded as 4K
  guest.vs_range(0x40060000, 0xb0000, kVsLeaf);
  for (uint64_t page = 0; page < 16; page++) {
    guest.host.map(guest.g, (0xb0000 + page) << 12, 0, 0x600000 + 3 * page, kGLeaf);
  }
  o = translate(guest.request(0x40069456), guest.memory, config);
  expect(translates_to(o, 0x60001b456, 0, false, 0, false), "napot 64K over 4K");

  // 4K over 64K: VS 4K leaf to guest 0xc0003, G range 0xc0000 -> 0x700010
  guest.builder->map(guest.vs, 0x40070000, 0, 0xc0003, kVsLeaf);
  guest.g_range(0xc0000000, 0x700010, kGLeaf);
  o = translate(guest.request(0x40070fff, kFetch), guest.memory, config);
  expect(translates_to(o, 0x700013fff, 0, false, 0, false), "napot 4K over 64K");

  // 1G over 64K keeps the first-stage 1G size
  guest.builder->map(guest.vs, 0x80000000, 2, 0xc0000, kVsLeaf);
  o = translate(guest.request(0x8000a010), guest.memory, config);
  expect(translates_to(o, 0x70001a010, 0, true, 2, false), "napot 1G over 64K");

  // kind G: GPA range 0xd0040 -> 0x800030
  guest.g_range(0xd0040000, 0x800030, kGLeaf);
  o = translate(guest.g_request(0xd004f010), guest.memory, config);
  expect(translates_to(o, 0x80003f010, 0, true, 0, false), "napot kind G");
  // a G-stage NAPOT leaf needs U like any other
  guest.g_range(0xd0050000, 0x800040, kGLeaf & ~kPteU);
  o = translate(guest.g_request(0xd0051000), guest.memory, config);
  expect(faults_with(o, 21, 0xd0051000), "napot kind G leaf without U");

  // VS over G Bare: 64K
  Request bare = guest.request(0x40010000);
  SparseMemory memory;
  TableBuilder host(memory, 0x100000, 0x1000);
  Space vs = host.new_space(kModeSv48, false);
  write_range(host, vs, 0x40010000, 0x1230, kVsLeaf);
  bare.s1mode = kModeSv48;
  bare.s1ppn = vs.root;
  bare.gmode = kModeBare;
  bare.gppn = 0;
  bare.va = 0x4001e00f;
  o = translate(bare, memory, config);
  expect(translates_to(o, 0x123e00f, 0, true, 0, true), "napot VS over G Bare");

  // Sv48 over Sv48x4, 64K over 64K
  Guest wide(kModeSv48, kModeSv48);
  wide.vs_range(0x7000000f0000ull, 0x3000010, kVsLeaf);
  wide.g_range(0x3000010000ull, 0x900000, kGLeaf);
  o = translate(wide.request(0x7000000f3333ull), wide.memory, config);
  expect(translates_to(o, 0x900003333, 0, true, 0, true), "napot Sv48 64K over Sv48x4 64K");
}

// reserved N encodings at the VS stage, at the final G stage and at the G
// stage of implicit reads, at every level
void test_napot_reserved_two_stage() {
  ModelConfig config;
  char what[120];

  // VS stage, Sv39 and Sv48: page fault, no GPA
  for (int vs_levels = 3; vs_levels <= 4; vs_levels++) {
  for (int level = 0; level < vs_levels; level++) {
    for (int pointer = 0; pointer < 2; pointer++) {
      if (level == 0 && pointer) continue;
      Guest guest(kModeSv39, vs_levels == 3 ? kModeSv39 : kModeSv48);
      uint64_t va = 0x40000000;
      guest.builder->map(guest.vs, va, 0, 0xb0000, kVsLeaf);
      guest.host.map(guest.g, 0xb0000000, 0, 0x600000, kGLeaf);
      uint64_t slot = guest.builder->pte_host_address(guest.vs, va, level, false);
      uint64_t value;
      if (pointer) {
        value = guest.memory.read(slot) | kPteN;
      } else if (level == 0) {
        value = make_pte(0xb0004, kVsLeaf | kPteN);  // ppn[3:0] = 0100
      } else {
        // aligned at its level
        value = make_pte(level == 3 ? 0x8000000 : 0x80000, kVsLeaf | kPteN);
      }
      guest.memory.write(slot, value);
      Outcome o = translate(guest.request(va | 0x80), guest.memory, config);
      std::snprintf(what, sizeof(what), "napot VS Sv%d reserved level %d %s",
                    vs_levels == 3 ? 39 : 48, level, pointer ? "pointer" : "leaf");
      expect(faults_with(o, 13), what);
    }
  }
  }

  // final G stage and kind G, Sv39x4 and Sv48x4: guest-page fault with the
  // GPA, not implicit. The Sv48x4 root slot of GPA 0xb0005000 (index 0) also
  // maps the VS tables, so there a VS request faults on its root PTE read.
  for (int g_levels = 3; g_levels <= 4; g_levels++) {
  for (int kind_g = 0; kind_g < 2; kind_g++) {
    for (int level = 0; level < g_levels; level++) {
      for (int pointer = 0; pointer < 2; pointer++) {
        if (level == 0 && pointer) continue;
        Guest guest(g_levels == 3 ? kModeSv39 : kModeSv48, kModeSv39);
        uint64_t va = 0x40000000;
        guest.builder->map(guest.vs, va, 0, 0xb0005, kVsLeaf);
        guest.host.map(guest.g, 0xb0005000, 0, 0x600000, kGLeaf);
        uint64_t slot = guest.host.pte_address(guest.g, 0xb0005000, level, false);
        uint64_t value;
        if (pointer) {
          value = guest.memory.read(slot) | kPteN;
        } else if (level == 0) {
          value = make_pte(0x600001, kGLeaf | kPteN);  // ppn[3:0] = 0001
        } else {
          // aligned at its level
          value = make_pte(level == 3 ? 0x8000000 : 0x600000, kGLeaf | kPteN);
        }
        guest.memory.write(slot, value);
        Request request = kind_g ? guest.g_request(0xb0005123, kStore)
                                 : guest.request(va | 0x123, kStore);
        Outcome o = translate(request, guest.memory, config);
        std::snprintf(what, sizeof(what), "napot %s Sv%dx4 reserved G level %d %s",
                      kind_g ? "kind G" : "final", g_levels == 3 ? 39 : 48, level,
                      pointer ? "pointer" : "leaf");
        bool root_shared = level == 3 && !kind_g;
        expect(faults_with(o, 23, root_shared ? 0x800008 : 0xb0005123, root_shared), what);
      }
    }
  }
  }

  // implicit: the G stage of the GPA of a VS PTE. The VS tables are at guest
  // ppn 0x800 (root), 0x801, 0x802; the root PTE of va 0x40000000 is at GPA
  // 0x800008 and its level-0 PTE at 0x802000. The three table pages share the
  // G path above level 0 (level 2 slot 0, level 1 slot 4), so a fault there
  // comes on the root PTE read.
  for (int level = 0; level < 3; level++) {
    for (int pointer = 0; pointer < 2; pointer++) {
      if (level == 0 && pointer) continue;
      Guest guest;
      uint64_t va = 0x40000000;
      guest.builder->map(guest.vs, va, 0, 0xb0000, kVsLeaf);
      guest.host.map(guest.g, 0xb0000000, 0, 0x600000, kGLeaf);
      uint64_t pte_gpa = guest.builder->pte_gpa(guest.vs, va, 0, false);
      expect(pte_gpa == 0x802000, "napot implicit: VS level-0 PTE at GPA 0x802000");
      uint64_t host_ppn = guest.builder->host_of_gppn(0x802);
      uint64_t slot = guest.host.pte_address(guest.g, pte_gpa, level, false);
      uint64_t value;
      if (pointer) {
        value = guest.memory.read(slot) | kPteN;
      } else if (level == 0) {
        value = make_pte(host_ppn, kGLeaf | kPteN);
        if ((host_ppn & 0xf) == 8) value ^= 1ull << kPtePpnShift;
      } else {
        value = make_pte(0, kGLeaf | kPteN);
      }
      guest.memory.write(slot, value);
      for (int access : {kFetch, kLoad, kStore}) {
        Outcome o = translate(guest.request(va | 0x40, access), guest.memory, config);
        std::snprintf(what, sizeof(what), "napot implicit reserved G level %d %s access %d",
                      level, pointer ? "pointer" : "leaf", access);
        uint32_t cause = access == kFetch ? 20 : access == kLoad ? 21 : 23;
        expect(faults_with(o, cause, level == 0 ? 0x802000 : 0x800008, true), what);
      }
    }
  }
  // the root PTE's GPA (0x800000 + 8 * va[38:30]) for a va with index 1 at the root
  {
    Guest guest;
    uint64_t va = 0x40000000;
    guest.builder->map(guest.vs, va, 0, 0xb0000, kVsLeaf);
    guest.host.map(guest.g, 0xb0000000, 0, 0x600000, kGLeaf);
    uint64_t root_gpa = guest.builder->pte_gpa(guest.vs, va, 2, false);
    expect(root_gpa == 0x800008, "napot implicit: root PTE at GPA 0x800008");
    uint64_t slot = guest.host.pte_address(guest.g, root_gpa, 0, false);
    guest.memory.write(slot, make_pte(0x12345, kGLeaf | kPteN));  // ppn[3:0] = 0101
    Outcome o = translate(guest.request(va), guest.memory, config);
    expect(faults_with(o, 21, 0x800008, true), "napot implicit reserved on the root PTE read");
  }

  // a valid G NAPOT leaf over the VS table pages: guest 0x20000 to 0x2000f
  // maps to host 0x40000 to 0x4000f, and the VS tables sit at guest 0x20000
  // (root), 0x20001 (level 1), 0x20002 (level 0)
  {
    SparseMemory memory;
    TableBuilder host(memory, 0x100000, 0x1000);
    Space g = host.new_space(kModeSv39, true);
    for (uint64_t page = 0; page < 16; page++) {
      host.write_pte(g, (0x20000 + page) << 12, 0, make_napot_pte(0x40000, kGLeaf));
      memory.claim_table_page(0x40000 + page);
    }
    // va 0x40201abc: indices 1, 1, 1
    memory.write(0x40000008, make_pte(0x20001, kPteV));
    memory.write(0x40001008, make_pte(0x20002, kPteV));
    memory.write(0x40002008, make_pte(0xe0000, kVsLeaf));
    host.map(g, 0xe0000000, 0, 0x777, kGLeaf);
    Request request;
    request.virt = true;
    request.s1mode = kModeSv39;
    request.s1ppn = 0x20000;
    request.gmode = kModeSv39;
    request.gppn = g.root;
    request.va = 0x40201abc;
    Outcome o = translate(request, memory, config);
    expect(translates_to(o, 0x777abc, 0, false, 0, false),
           "napot G leaf maps the VS table pages");
    // the same G range with ppn[3:0] = 1100 faults on the first implicit read
    for (uint64_t page = 0; page < 16; page++) {
      host.write_pte(g, (0x20000 + page) << 12, 0, make_pte(0x4000c, kGLeaf | kPteN));
    }
    o = translate(request, memory, config);
    expect(faults_with(o, 21, 0x20000008, true), "napot reserved G range over the VS tables");
  }
}

// a memory view that gives every recorded value of a word, newest first, and
// marks chosen old values as usable below 64 KiB only
class HistoryView : public MemoryView {
 public:
  explicit HistoryView(const SparseMemory& memory) : memory_(memory) {}
  void admissible(uint64_t address, std::vector<ReadValue>& values) const override {
    values.clear();
    const auto* versions = memory_.history(address);
    if (!versions) {
      values.push_back(memory_.current(address));
      return;
    }
    for (size_t k = versions->size(); k-- > 0;) {
      ReadValue value = (*versions)[k].value;
      value.small_only = small_only.count(address & ~7ull) && k + 1 < versions->size();
      bool seen = false;
      for (const ReadValue& known : values) seen = seen || known == value;
      if (!seen) values.push_back(value);
    }
  }
  std::set<uint64_t> small_only;

 private:
  const SparseMemory& memory_;
};

bool has_pa(const std::vector<Outcome>& all, uint64_t pa) {
  for (const Outcome& o : all) {
    if (!o.fault && o.pa == pa) return true;
  }
  return false;
}

bool has_fault(const std::vector<Outcome>& all, uint32_t cause) {
  for (const Outcome& o : all) {
    if (o.fault && o.cause == cause) return true;
  }
  return false;
}

// ranges whose sixteen PTEs differ: the own PTE, or another PTE of the range
// that is a valid NAPOT leaf with ppn[3:0] from the page
void test_napot_mixed() {
  ModelConfig config;
  const uint64_t rw = kLeafFlags | kPteR | kPteW;
  SparseMemory memory;
  TableBuilder builder(memory, 0x100000, 0x1000);
  Space space = builder.new_space(kModeSv39, false);
  uint64_t base = 0x12340000;
  builder.write_pte(space, base + 0x0000, 0, make_napot_pte(0x88880, rw));
  builder.write_pte(space, base + 0x1000, 0, make_pte(0x99999, rw));
  builder.write_pte(space, base + 0x2000, 0, make_napot_pte(0x77770, kLeafFlags | kPteR));
  builder.write_pte(space, base + 0x4000, 0, make_pte(0x66661, rw | kPteN));  // reserved
  builder.write_pte(space, base + 0x5000, 0, make_napot_pte(0x88880, rw));
  builder.write_pte(space, base + 0x7000, 0, make_pte(0x55558, rw | kPteN) | (1ull << 55));
  // pages 3, 6 and 8 to 15 hold zero

  std::vector<Outcome> all = translate_all(s_request(kModeSv39, space.root, base + 0x1008),
                                           memory, config);
  expect(all.size() == 3 && has_pa(all, 0x99999008) && has_pa(all, 0x88881008) &&
             has_pa(all, 0x77771008),
         "napot mixed: a 4K page may use the two NAPOT leaves of its range");
  expect(all.front().pa == 0x99999008 && all.front().size == 0 && !all.front().napot,
         "napot mixed: the first outcome is the page's own PTE");
  all = translate_all(s_request(kModeSv39, space.root, base + 0x3010), memory, config);
  expect(all.size() == 3 && has_fault(all, 13) && has_pa(all, 0x88883010) &&
             has_pa(all, 0x77773010),
         "napot mixed: an invalid page of the range");
  all = translate_all(s_request(kModeSv39, space.root, base + 0x4010), memory, config);
  expect(all.size() == 3 && has_fault(all, 13) && has_pa(all, 0x88884010) &&
             has_pa(all, 0x77774010),
         "napot mixed: a reserved encoding in the range");
  all = translate_all(s_request(kModeSv39, space.root, base + 0x6010, kStore), memory, config);
  expect(all.size() == 2 && has_fault(all, 15) && has_pa(all, 0x88886010),
         "napot mixed: a store may use only the writable NAPOT leaf");
  all = translate_all(s_request(kModeSv39, space.root, base + 0x0010), memory, config);
  expect(all.size() == 2 && has_pa(all, 0x88880010) && has_pa(all, 0x77770010),
         "napot mixed: a NAPOT page and the other NAPOT leaf, not the 4K leaf");
  all = translate_all(s_request(kModeSv39, space.root, base + 0xf000), memory, config);
  expect(all.size() == 3 && all.front().fault, "napot mixed: the last page of the range");
  // the next range is apart
  all = translate_all(s_request(kModeSv39, space.root, base + 0x10000), memory, config);
  expect(all.size() == 1 && all.front().fault, "napot mixed: the next range is not shared");

  // G stage: kind G range 0xd0000 with page 2 a 4K leaf and page 9 a NAPOT leaf
  {
    Guest guest;
    guest.host.write_pte(guest.g, 0xd0002000, 0, make_pte(0x1111, kGLeaf));
    guest.host.write_pte(guest.g, 0xd0009000, 0, make_napot_pte(0x2220, kGLeaf));
    all = translate_all(guest.g_request(0xd0002040), guest.memory, config);
    expect(all.size() == 2 && has_pa(all, 0x1111040) && has_pa(all, 0x2222040),
           "napot mixed G: own 4K leaf or the NAPOT leaf");
    all = translate_all(guest.g_request(0xd000c040), guest.memory, config);
    expect(all.size() == 2 && has_fault(all, 21) && has_pa(all, 0x222c040) &&
               all.front().gpa == 0xd000c040,
           "napot mixed G: an invalid page of the range");

    // VS 4K leaves to guest 0xd0002 and 0xd000c: the G alternatives apply
    guest.builder->map(guest.vs, 0x40000000, 0, 0xd0002, kVsLeaf);
    all = translate_all(guest.request(0x40000abc), guest.memory, config);
    expect(all.size() == 2 && has_pa(all, 0x1111abc) && has_pa(all, 0x2222abc),
           "napot mixed G under a VS page");
    // VS range at 0x40010000 to guest 0xd0000 with one slot a 4K leaf to guest 0xd0003
    guest.vs_range(0x40010000, 0xd0000, kVsLeaf);
    guest.builder->write_pte(guest.vs, 0x40014000, 0, make_pte(0xd0003, kVsLeaf));
    all = translate_all(guest.request(0x40014abc), guest.memory, config);
    // own: guest 0xd0003 (invalid G) gives a guest-page fault at 0xd0003abc;
    // the others: guest 0xd0004, whose G slot is invalid or the NAPOT leaf 0x2224
    bool gpf_own = false, gpf_other = false;
    for (const Outcome& o : all) {
      gpf_own = gpf_own || (o.fault && o.cause == 21 && o.gpa == 0xd0003abc);
      gpf_other = gpf_other || (o.fault && o.cause == 21 && o.gpa == 0xd0004abc);
    }
    expect(all.size() == 4 && gpf_own && gpf_other && has_pa(all, 0x2223abc) &&
               has_pa(all, 0x2224abc),
           "napot mixed at both stages");
  }

  // old and new values of one slot of a range, with others alike
  {
    SparseMemory memory2;
    TableBuilder builder2(memory2, 0x100000, 0x1000);
    Space space2 = builder2.new_space(kModeSv39, false);
    write_range(builder2, space2, base, 0x88880, rw);
    memory2.flatten();
    uint64_t slot = builder2.pte_address(space2, base + 0x3000, 0, false);
    memory2.write(slot, make_napot_pte(0x44440, rw), 10, 0);
    HistoryView view(memory2);
    all = translate_all(s_request(kModeSv39, space2.root, base + 0x7010), view, config);
    // page 7 may use its own PTE (new only: never rewritten), or slot 3 old or new
    expect(all.size() == 2 && has_pa(all, 0x88887010) && has_pa(all, 0x44447010),
           "napot mixed: old and new values of another slot");
    all = translate_all(s_request(kModeSv39, space2.root, base + 0x3010), view, config);
    expect(all.size() == 2 && all.front().pa == 0x44443010 && has_pa(all, 0x88883010),
           "napot mixed: old and new values of the own slot");
  }
}

// many different slots in ranges at every walk of a two-stage request stay
// below the path limit, because G-stage walks are enumerated apart
void test_napot_paths() {
  ModelConfig config;
  Guest guest;
  guest.vs_range(0x40010000, 0xd0000, kVsLeaf);
  for (uint64_t page = 0; page < 16; page++) {
    uint64_t gpa = (0xd0000 + page) << 12;
    guest.host.write_pte(guest.g, gpa, 0, make_napot_pte(0x1000 + 0x10 * page, kGLeaf));
  }
  for (uint64_t page = 0; page < 16; page++) {
    guest.builder->write_pte(guest.vs, 0x40010000 + (page << 12), 0,
                             make_napot_pte(0xd0000, kVsLeaf | (page & 1 ? 0 : kPteU)));
  }
  std::vector<Outcome> all = translate_all(guest.request(0x40015000), guest.memory, config);
  // VS: U or not (two first-stage outcomes in S mode: page fault or not);
  // G: sixteen NAPOT leaves for guest page 0xd0005, host 0x1005 + 0x10 k
  bool truncated = all.front().truncated;
  int translations = 0;
  for (const Outcome& o : all) translations += !o.fault;
  expect(!truncated && translations == 16 && all.size() == 17,
         "napot paths: sixteen G leaves under a mixed VS range");
}

// small_only values: usable only by a translation cached below 64 KiB. One
// NAPOT PTE alone in its range, over a 4K G page and over a 2M G page
void test_napot_small_only() {
  ModelConfig config;
  Guest guest;
  guest.builder->write_pte(guest.vs, 0x40063000, 0, make_napot_pte(0xb0000, kVsLeaf));
  guest.host.map(guest.g, 0xb0003000, 0, 0x600003, kGLeaf);
  guest.builder->write_pte(guest.vs, 0x40073000, 0, make_napot_pte(0xc0010, kVsLeaf));
  guest.host.map(guest.g, 0xc0000000, 1, 0x300000, kGLeaf);
  guest.memory.flatten();
  uint64_t small = guest.builder->pte_host_address(guest.vs, 0x40063000, 0, false);
  uint64_t large = guest.builder->pte_host_address(guest.vs, 0x40073000, 0, false);
  guest.memory.write(small, make_napot_pte(0xb0000, kVsLeaf & ~kPteW), 10, 0);
  guest.memory.write(large, make_napot_pte(0xc0010, kVsLeaf & ~kPteW), 10, 0);
  HistoryView view(guest.memory);
  view.small_only.insert(small);
  view.small_only.insert(large);
  std::vector<Outcome> all = translate_all(guest.request(0x40063000, kStore), view, config);
  expect(all.size() == 2 && has_pa(all, 0x600003000) && has_fault(all, 15) &&
             all.front().fault,
         "napot small_only: an old NAPOT value over a 4K G page is kept");
  all = translate_all(guest.request(0x40073000, kStore), view, config);
  // the old value (writable) is dropped at 64 KiB; the new one denies the store
  expect(all.size() == 1 && has_fault(all, 15), "napot small_only: dropped at 64 KiB");
  view.small_only.clear();
  all = translate_all(guest.request(0x40073000, kStore), view, config);
  expect(all.size() == 2 && has_pa(all, 0x300013000), "napot small_only: kept when unmarked");
}

void test_napot_fences() {
  PteScope s;
  s.kind = kKindS;
  s.first = 0x12343000;
  s.last = 0x12343fff;
  Fence f;
  f.address_valid = true;
  f.address = 0x1234f000;
  expect(fence_effect(f, s, 0x12345000) == kFenceKeeps, "napot fence: a 4K PTE keeps");
  s.napot = true;
  expect(fence_effect(f, s, 0x12345000) == kFenceRetires,
         "napot fence: sfence of another page of the range retires kind S");
  f.address = 0x12350000;
  expect(fence_effect(f, s, 0x12345000) == kFenceKeeps,
         "napot fence: sfence past the range keeps");
  f.address = 0x12340000;
  expect(fence_retires(f, s), "napot fence: first page of the range");

  PteScope vs = s;
  vs.kind = kKindVS;
  vs.vmid = 0x21;
  Fence v;
  v.type = kHfenceVvma;
  v.vmid = 0x21;
  v.address_valid = true;
  v.address = 0x12349000;
  expect(fence_effect(v, vs, 0x12345000) == kFenceRetiresRange,
         "napot fence: hfence.vvma of another page retires 64K translations only");
  expect(fence_effect(v, vs, 0x12349abc) == kFenceRetires,
         "napot fence: hfence.vvma of the page itself retires");
  v.address = 0x12360000;
  expect(fence_effect(v, vs, 0x12345000) == kFenceKeeps,
         "napot fence: hfence.vvma outside the range keeps");
  v.address_valid = false;
  expect(fence_effect(v, vs, 0x12345000) == kFenceRetires,
         "napot fence: hfence.vvma without address retires");
  Fence gv;
  gv.type = kHfenceGvma;
  gv.address_valid = true;
  gv.address = 0x99999000;
  expect(fence_effect(gv, vs, 0x12345000) == kFenceRetires,
         "napot fence: hfence.gvma with address retires every VS leaf");

  PteScope g;
  g.kind = kKindG;
  g.vmid = 0x21;
  g.first = 0xd0003000;
  g.last = 0xd0003fff;
  g.napot = true;
  gv.address = 0xd000e000;
  expect(fence_effect(gv, g, g.first) == kFenceRetires,
         "napot fence: hfence.gvma of another page of a G range retires");
  g.napot = false;
  expect(fence_effect(gv, g, g.first) == kFenceKeeps,
         "napot fence: hfence.gvma of another page keeps a 4K G leaf");
}

// hardware A/D update, on tables laid out by hand at fixed addresses

struct Expected {
  bool fault = false;
  uint32_t cause = 0;
  uint64_t pa = 0;
  uint64_t gpa = 0;
  bool implicit = false;
  bool implicit_write = false;
  std::vector<PteWrite> writes;
};

Expected done(uint64_t pa, std::vector<PteWrite> writes = {}) {
  Expected e;
  e.pa = pa;
  e.writes = writes;
  return e;
}

Expected page_fault(uint32_t cause, std::vector<PteWrite> writes = {}) {
  Expected e;
  e.fault = true;
  e.cause = cause;
  e.writes = writes;
  return e;
}

Expected guest_fault(uint32_t cause, uint64_t gpa, bool implicit, bool implicit_write,
                     std::vector<PteWrite> writes = {}) {
  Expected e = page_fault(cause, writes);
  e.gpa = gpa;
  e.implicit = implicit;
  e.implicit_write = implicit_write;
  return e;
}

void expect_outcome(const Outcome& o, const Expected& e, const std::string& what) {
  bool match = o.fault == e.fault && o.cause == e.cause && o.pa == e.pa && o.gpa == e.gpa &&
               o.implicit == e.implicit && o.implicit_write == e.implicit_write &&
               o.writes == e.writes;
  expect(match, what.c_str());
  if (!match) std::printf("      model: %s\n", o.describe().c_str());
}

std::string label(const char* what, int mode, bool adue, bool gadue) {
  char text[160];
  std::snprintf(text, sizeof(text), "svadu %s, mode %d, adue %d gadue %d", what, mode, adue,
                gadue);
  return text;
}

// Sv39: root 0x100, tables 0x101 and 0x102; Sv48 adds 0x103. Every pointer
// sits at index 1, so va 0x40201abc (Sv48: 0x8040201abc) walks them all.
struct SingleTables {
  SparseMemory memory;
  int mode;
  bool sv48;
  uint64_t va;
  uint64_t leaf;
  uint64_t leaf_2m;

  explicit SingleTables(int mode_) : mode(mode_), sv48(mode_ == kModeSv48) {
    for (uint64_t page = 0x100; page < 0x104; page++) memory.claim_table_page(page);
    memory.write(0x100008, 0x40401);
    memory.write(0x101008, 0x40801);
    if (sv48) memory.write(0x102008, 0x40c01);
    va = sv48 ? 0x8040201abcull : 0x40201abcull;
    leaf = sv48 ? 0x103008 : 0x102008;
    leaf_2m = sv48 ? 0x102008 : 0x101008;
  }

  Request request(int access, bool adue, bool gadue, uint64_t address = 0) const {
    Request r;
    r.s1mode = mode;
    r.s1ppn = 0x100;
    r.va = address ? address : va;
    r.access = access;
    r.adue = adue;
    r.gadue = gadue;
    return r;
  }
};

void test_svadu_single() {
  ModelConfig config;
  for (int mode : {kModeSv39, kModeSv48}) {
    for (int enables = 0; enables < 4; enables++) {
      bool adue = enables & 1, gadue = enables & 2;
      SingleTables t(mode);
      const uint64_t leaf = t.leaf;
      auto run = [&](uint64_t pte, int access, const Expected& e, const char* what,
                     int priv = kPrivS, bool sum = false, bool mxr = false) {
        t.memory.write(leaf, pte);
        Request r = t.request(access, adue, gadue);
        r.priv = priv;
        r.sum = sum;
        r.mxr = mxr;
        expect_outcome(translate(r, t.memory, config), e, label(what, mode, adue, gadue));
      };

      // leaf ppn 0x5000, so the PA is 0x5000abc
      run(0x14000cf, kStore, done(0x5000abc), "store, A and D set");
      run(0x140000b, kFetch,
          adue ? done(0x5000abc, {pte_write(leaf, 0x140000b, 0x140004b, kStageFirst)})
               : page_fault(12),
          "fetch, A clear");
      run(0x1400003, kLoad,
          adue ? done(0x5000abc, {pte_write(leaf, 0x1400003, 0x1400043, kStageFirst)})
               : page_fault(13),
          "load, A clear");
      run(0x1400047, kStore,
          adue ? done(0x5000abc, {pte_write(leaf, 0x1400047, 0x14000c7, kStageFirst)})
               : page_fault(15),
          "store, D clear");
      run(0x1400007, kStore,
          adue ? done(0x5000abc, {pte_write(leaf, 0x1400007, 0x14000c7, kStageFirst)})
               : page_fault(15),
          "store, A and D clear");
      run(0x1400087, kStore,
          adue ? done(0x5000abc, {pte_write(leaf, 0x1400087, 0x14000c7, kStageFirst)})
               : page_fault(15),
          "store, A clear and D set");
      run(0x1400007, kLoad,
          adue ? done(0x5000abc, {pte_write(leaf, 0x1400007, 0x1400047, kStageFirst)})
               : page_fault(13),
          "load sets A only");
      run(0x1400003, kStore, page_fault(15), "store without W, A clear, is not written");
      run(0x140000f, kLoad, page_fault(13), "U-mode load of a supervisor page, A clear",
          kPrivU);
      run(0x1400013, kLoad, page_fault(13), "S-mode load of a U page without SUM, A clear");
      run(0x1400013, kLoad,
          adue ? done(0x5000abc, {pte_write(leaf, 0x1400013, 0x1400053, kStageFirst)})
               : page_fault(13),
          "S-mode load of a U page with SUM, A clear", kPrivS, true);
      run(0x1400009, kLoad, page_fault(13), "load of X-only page without MXR, A clear");
      run(0x1400009, kLoad,
          adue ? done(0x5000abc, {pte_write(leaf, 0x1400009, 0x1400049, kStageFirst)})
               : page_fault(13),
          "load of X-only page with MXR, A clear", kPrivS, false, true);
      run(0x1400019, kFetch, page_fault(12), "S-mode fetch from a U page, A clear");

      // next write, then the rest from the updated memory
      t.memory.write(leaf, 0x1400007);
      Request store = t.request(kStore, adue, gadue);
      std::vector<PteWrite> next = next_writes(store, t.memory, config);
      std::vector<PteWrite> want;
      if (adue) want.push_back(pte_write(leaf, 0x1400007, 0x14000c7, kStageFirst));
      expect(next == want, label("next_writes of a store", mode, adue, gadue).c_str());
      expect(write_allowed(store, t.memory, config, leaf, 0x14000c7) == adue,
             label("write_allowed of A and D", mode, adue, gadue).c_str());
      expect(!write_allowed(store, t.memory, config, leaf, 0x1400047),
             label("write_allowed refuses A alone for a store", mode, adue, gadue).c_str());
      expect(!write_allowed(store, t.memory, config, leaf + 8, 0x14000c7),
             label("write_allowed refuses another address", mode, adue, gadue).c_str());
      t.memory.write(leaf, 0x14000c7);
      expect(next_writes(store, t.memory, config).empty(),
             label("no write once D is set", mode, adue, gadue).c_str());

      // 2M leaf ppn 0x6000; misaligned ppn 0x6001
      t.memory.write(t.leaf_2m, 0x1800003);
      Request load = t.request(kLoad, adue, gadue);
      expect_outcome(translate(load, t.memory, config),
                     adue ? done(0x6001abc,
                                 {pte_write(t.leaf_2m, 0x1800003, 0x1800043, kStageFirst)})
                          : page_fault(13),
                     label("2M load, A clear", mode, adue, gadue));
      t.memory.write(t.leaf_2m, 0x1800403);
      expect_outcome(translate(load, t.memory, config), page_fault(13),
                     label("misaligned 2M, A clear, is not written", mode, adue, gadue));
    }
  }
}

// NAPOT range of ppn 0x7008 in the level-0 table; page 5 is walked
void test_svadu_napot_single() {
  ModelConfig config;
  const uint64_t clear_a = 0x8000000001c02007ull;
  const uint64_t clear_d = 0x8000000001c02047ull;
  const uint64_t full = 0x8000000001c020c7ull;
  for (int mode : {kModeSv39, kModeSv48}) {
    for (bool adue : {false, true}) {
      SingleTables t(mode);
      uint64_t table = t.leaf & ~0xfffull;
      uint64_t walked = table + 0x28;
      uint64_t va = t.sv48 ? 0x8040205123ull : 0x40205123ull;

      for (uint64_t page = 0; page < 16; page++) t.memory.write(table + 8 * page, clear_a);
      expect_outcome(translate(t.request(kLoad, adue, false, va), t.memory, config),
                     adue ? done(0x7005123, {pte_write(walked, clear_a, clear_d, kStageFirst)})
                          : page_fault(13),
                     label("napot load, A clear in all sixteen", mode, adue, false));

      for (uint64_t page = 0; page < 16; page++) t.memory.write(table + 8 * page, clear_d);
      expect_outcome(translate(t.request(kStore, adue, false, va), t.memory, config),
                     adue ? done(0x7005123, {pte_write(walked, clear_d, full, kStageFirst)})
                          : page_fault(15),
                     label("napot store, D clear in all sixteen", mode, adue, false));

      // the own PTE has A clear and the others have it set: a cached 64K
      // translation may serve without a write, a walk writes the own PTE
      for (uint64_t page = 0; page < 16; page++) t.memory.write(table + 8 * page, clear_d);
      t.memory.write(walked, clear_a);
      std::vector<Outcome> all = translate_all(t.request(kLoad, adue, false, va), t.memory,
                                               config);
      if (adue) {
        expect(all.size() == 2,
               label("napot own A clear: two outcomes", mode, adue, false).c_str());
        expect_outcome(all[0], done(0x7005123, {pte_write(walked, clear_a, clear_d, kStageFirst)}),
                       label("napot own A clear: walk of the own PTE", mode, adue, false));
        if (all.size() == 2) {
          expect_outcome(all[1], done(0x7005123),
                         label("napot own A clear: another PTE's A", mode, adue, false));
        }
      } else {
        expect(all.size() == 2 && all[0].fault && !all[1].fault && all[1].writes.empty(),
               label("napot own A clear: fault or another PTE", mode, adue, false).c_str());
      }

      // the own PTE has A set and the others clear: no write to another PTE
      for (uint64_t page = 0; page < 16; page++) t.memory.write(table + 8 * page, clear_a);
      t.memory.write(walked, clear_d);
      all = translate_all(t.request(kLoad, adue, false, va), t.memory, config);
      expect(all.size() == (adue ? 1u : 2u),
             label("napot others A clear: outcome count", mode, adue, false).c_str());
      expect_outcome(all[0], done(0x7005123),
                     label("napot others A clear: own PTE, no write", mode, adue, false));
    }
  }
}

// old or new leaf value: A clear before the change, set after it
void test_svadu_old_or_new() {
  SingleTables t(kModeSv39);
  t.memory.write(t.leaf, 0x1400003);
  class TwoValues : public MemoryView {
   public:
    TwoValues(const SparseMemory& memory, uint64_t slot) : memory_(memory), slot_(slot) {}
    void admissible(uint64_t address, std::vector<ReadValue>& values) const override {
      memory_.admissible(address, values);
      if ((address & ~7ull) != slot_) return;
      ReadValue newer = values.front();
      newer.data = 0x1400043;
      values.push_back(newer);
    }

   private:
    const SparseMemory& memory_;
    uint64_t slot_;
  } view(t.memory, t.leaf);
  ModelConfig config;
  std::vector<Outcome> all = translate_all(t.request(kLoad, true, false), view, config);
  expect(all.size() == 2, "svadu old or new: two outcomes");
  if (all.size() == 2) {
    expect_outcome(all[0], done(0x5000abc, {pte_write(t.leaf, 0x1400003, 0x1400043, kStageFirst)}),
                   "svadu old or new: old value written");
    expect_outcome(all[1], done(0x5000abc), "svadu old or new: new value needs no write");
  }
  all = translate_all(t.request(kLoad, false, false), view, config);
  expect(all.size() == 2 && all[0].fault && all[0].cause == 13 && !all[1].fault &&
             all[0].writes.empty() && all[1].writes.empty(),
         "svadu old or new: without adue, a fault or the new value");
}

// G stage at host ppn 0x200 (16 KiB), tables 0x204 (Sv48x4 above it: 0x207),
// 0x205 for the VS table pages and 0x206 for the final GPA 0x5000abc. The VS
// tables sit at guest pages 0x10 up, held in host pages 0x310 up; every VS
// pointer sits at index 1, the VS leaf maps guest ppn 0x5000 and the final
// G leaf host ppn 0x9000.
struct TwoStageTables {
  SparseMemory memory;
  int vs_mode;
  int g_mode;
  int vs_levels;
  uint64_t va;

  TwoStageTables(int vs_mode_, int g_mode_) : vs_mode(vs_mode_), g_mode(g_mode_) {
    vs_levels = vs_mode == kModeSv39 ? 3 : 4;
    va = vs_mode == kModeSv39 ? 0x40201abcull : 0x8040201abcull;
    for (uint64_t page = 0x200; page < 0x208; page++) memory.claim_table_page(page);
    for (uint64_t page = 0x310; page < 0x314; page++) memory.claim_table_page(page);
    if (g_mode == kModeSv39) {
      memory.write(0x200000, 0x81001);
    } else {
      memory.write(0x200000, 0x81c01);
      memory.write(0x207000, 0x81001);
    }
    memory.write(0x204000, 0x81401);
    memory.write(0x204140, 0x81801);
    static const uint64_t table_leaves[] = {0xc40d7, 0xc44d7, 0xc48d7, 0xc4cd7};
    static const uint64_t vs_pointers[] = {0x4401, 0x4801, 0x4c01};
    for (int level = 0; level < vs_levels; level++) {
      memory.write(0x205080 + 8 * level, table_leaves[level]);
    }
    for (int level = 0; level < vs_levels - 1; level++) {
      memory.write(((0x310 + level) << 12) + 8, vs_pointers[level]);
    }
  }

  bool sv48() const { return vs_mode == kModeSv48; }
  uint64_t vs_leaf() const { return sv48() ? 0x313008 : 0x312008; }
  uint64_t vs_leaf_gpa() const { return sv48() ? 0x13008 : 0x12008; }
  uint64_t leaf_page_g() const { return sv48() ? 0x205098 : 0x205090; }
  uint64_t leaf_page_g_value() const { return sv48() ? 0xc4cd7 : 0xc48d7; }

  Request request(int access, bool adue, bool gadue) const {
    Request r;
    r.virt = true;
    r.s1mode = vs_mode;
    r.s1ppn = 0x10;
    r.gmode = g_mode;
    r.gppn = 0x200;
    r.va = va;
    r.access = access;
    r.adue = adue;
    r.gadue = gadue;
    return r;
  }
};

void test_svadu_two_stage() {
  ModelConfig config;
  const std::pair<int, int> modes[] = {
      {kModeSv39, kModeSv39}, {kModeSv48, kModeSv48}, {kModeSv39, kModeSv48}};
  for (const auto& mode : modes) {
    for (int enables = 0; enables < 4; enables++) {
      bool adue = enables & 1, gadue = enables & 2;
      int tag = mode.first * 10 + mode.second;
      auto check = [&](TwoStageTables& t, int access, const Expected& e, const char* what,
                       int priv = kPrivS, bool gmxr = false) {
        Request r = t.request(access, adue, gadue);
        r.priv = priv;
        r.gmxr = gmxr;
        expect_outcome(translate(r, t.memory, config), e, label(what, tag, adue, gadue));
      };

      {
        TwoStageTables t(mode.first, mode.second);
        t.memory.write(t.vs_leaf(), 0x14000cf);
        t.memory.write(0x206000, 0x24000df);
        check(t, kStore, done(0x9000abc), "two-stage store, every bit set");
      }

      // VS leaf A clear
      {
        TwoStageTables t(mode.first, mode.second);
        t.memory.write(t.vs_leaf(), 0x1400003);
        t.memory.write(0x206000, 0x24000df);
        check(t, kLoad,
              adue ? done(0x9000abc, {pte_write(t.vs_leaf(), 0x1400003, 0x1400043, kStageFirst)})
                   : page_fault(13),
              "VS leaf A clear, load");
        t.memory.write(t.vs_leaf(), 0x1400009);
        check(t, kFetch,
              adue ? done(0x9000abc, {pte_write(t.vs_leaf(), 0x1400009, 0x1400049, kStageFirst)})
                   : page_fault(12),
              "VS leaf A clear, fetch");
      }

      // VS leaf D clear on a store, the G leaf of its page D clear
      {
        TwoStageTables t(mode.first, mode.second);
        uint64_t g_old = t.leaf_page_g_value() & ~kPteD;
        t.memory.write(t.leaf_page_g(), g_old);
        t.memory.write(t.vs_leaf(), 0x1400047);
        t.memory.write(0x206000, 0x24000df);
        Expected e;
        if (!adue) {
          e = page_fault(15);
        } else if (gadue) {
          e = done(0x9000abc,
                   {pte_write(t.leaf_page_g(), g_old, t.leaf_page_g_value(), kStageG, true),
                    pte_write(t.vs_leaf(), 0x1400047, 0x14000c7, kStageFirst)});
        } else {
          e = guest_fault(23, t.vs_leaf_gpa(), true, true);
        }
        check(t, kStore, e, "VS leaf D clear, G leaf of its page D clear");
      }

      // the G leaf of the VS leaf's page denies W
      {
        TwoStageTables t(mode.first, mode.second);
        uint64_t g_read_only = t.leaf_page_g_value() & ~kPteW;
        t.memory.write(t.leaf_page_g(), g_read_only);
        t.memory.write(t.vs_leaf(), 0x1400003);
        t.memory.write(0x206000, 0x24000df);
        check(t, kLoad, adue ? guest_fault(21, t.vs_leaf_gpa(), true, true) : page_fault(13),
              "G leaf of the VS leaf's page without W, VS A clear");
        t.memory.write(t.vs_leaf(), 0x1400043);
        check(t, kLoad, done(0x9000abc), "G leaf of the VS leaf's page without W, VS A set");
      }

      // implicit read: G leaf of the VS root page A clear
      {
        TwoStageTables t(mode.first, mode.second);
        t.memory.write(0x205080, 0xc4097);
        t.memory.write(t.vs_leaf(), 0x14000c3);
        t.memory.write(0x206000, 0x24000df);
        check(t, kLoad,
              gadue ? done(0x9000abc, {pte_write(0x205080, 0xc4097, 0xc40d7, kStageG, true)})
                    : guest_fault(21, 0x10008, true, false),
              "G leaf of the VS root page A clear");
        t.memory.write(0x205080, 0xc4087);
        check(t, kLoad, guest_fault(21, 0x10008, true, false),
              "G leaf of the VS root page A clear and U clear is not written");
        t.memory.write(0x205080, 0xc4099);
        check(t, kLoad, guest_fault(21, 0x10008, true, false),
              "G leaf of the VS root page X only, A clear, no gmxr");
        check(t, kLoad,
              gadue ? done(0x9000abc, {pte_write(0x205080, 0xc4099, 0xc40d9, kStageG, true)})
                    : guest_fault(21, 0x10008, true, false),
              "G leaf of the VS root page X only, A clear, gmxr", kPrivS, true);
      }

      // final G leaf
      {
        TwoStageTables t(mode.first, mode.second);
        t.memory.write(t.vs_leaf(), 0x14000c3);
        t.memory.write(0x206000, 0x2400013);
        check(t, kLoad,
              gadue ? done(0x9000abc, {pte_write(0x206000, 0x2400013, 0x2400053, kStageG)})
                    : guest_fault(21, 0x5000abc, false, false),
              "final G leaf A clear, load");
        t.memory.write(t.vs_leaf(), 0x14000c7);
        t.memory.write(0x206000, 0x2400057);
        check(t, kStore,
              gadue ? done(0x9000abc, {pte_write(0x206000, 0x2400057, 0x24000d7, kStageG)})
                    : guest_fault(23, 0x5000abc, false, false),
              "final G leaf D clear, store");
        t.memory.write(0x206000, 0x2400019);
        check(t, kLoad, guest_fault(21, 0x5000abc, false, false),
              "final G leaf X only, A clear, load is not written");
      }

      // VS D set although the final G stage then faults
      {
        TwoStageTables t(mode.first, mode.second);
        t.memory.write(t.vs_leaf(), 0x1400047);
        t.memory.write(0x206000, 0x2400013);
        check(t, kStore,
              adue ? guest_fault(23, 0x5000abc, false, false,
                                 {pte_write(t.vs_leaf(), 0x1400047, 0x14000c7, kStageFirst)})
                   : page_fault(15),
              "VS D set, final G leaf without W");
      }

      // HLVX of an execute-only U page, A clear at both stages
      {
        TwoStageTables t(mode.first, mode.second);
        t.memory.write(t.vs_leaf(), 0x1400019);
        t.memory.write(0x206000, 0x2400019);
        Expected e;
        if (!adue) {
          e = page_fault(13);
        } else if (gadue) {
          e = done(0x9000abc, {pte_write(t.vs_leaf(), 0x1400019, 0x1400059, kStageFirst),
                               pte_write(0x206000, 0x2400019, 0x2400059, kStageG)});
        } else {
          e = guest_fault(21, 0x5000abc, false, false,
                          {pte_write(t.vs_leaf(), 0x1400019, 0x1400059, kStageFirst)});
        }
        check(t, kHlvx, e, "HLVX, A clear at both stages", kPrivU);
        check(t, kLoad, page_fault(13), "U-mode load of an execute-only page, A clear", kPrivU);
      }

      // VS store without W: nothing written, although the G leaf of its page lacks D
      {
        TwoStageTables t(mode.first, mode.second);
        t.memory.write(t.leaf_page_g(), t.leaf_page_g_value() & ~kPteD);
        t.memory.write(t.vs_leaf(), 0x1400003);
        t.memory.write(0x206000, 0x24000df);
        check(t, kStore, page_fault(15), "VS store without W, A clear");
      }

      // the VS leaf maps its own table page, so one G leaf serves the implicit
      // accesses and the final GPA, and the later uses see the earlier writes
      {
        TwoStageTables t(mode.first, mode.second);
        uint64_t g_old = t.leaf_page_g_value() & ~(kPteA | kPteD);
        uint64_t vs_old = t.sv48() ? 0x4c07 : 0x4807;
        uint64_t pa = t.sv48() ? 0x313abc : 0x312abc;
        t.memory.write(t.leaf_page_g(), g_old);
        t.memory.write(t.vs_leaf(), vs_old);
        PteWrite g_a = pte_write(t.leaf_page_g(), g_old, g_old | kPteA, kStageG, true);
        PteWrite g_d = pte_write(t.leaf_page_g(), g_old | kPteA, g_old | kPteA | kPteD, kStageG,
                                 true);
        PteWrite vs_ad = pte_write(t.vs_leaf(), vs_old, vs_old | kPteA | kPteD, kStageFirst);
        Expected e;
        if (!gadue) {
          e = guest_fault(23, t.vs_leaf_gpa(), true, false);
        } else if (!adue) {
          e = page_fault(15, {g_a});
        } else {
          e = done(pa, {g_a, g_d, vs_ad});
        }
        check(t, kStore, e, "VS leaf over its own table page, store");
        t.memory.write(t.vs_leaf(), vs_old | kPteA | kPteD);
        check(t, kLoad, gadue ? done(pa, {g_a}) : guest_fault(21, t.vs_leaf_gpa(), true, false),
              "VS leaf over its own table page, load");
      }

      // every bit clear, store
      {
        TwoStageTables t(mode.first, mode.second);
        static const uint64_t table_leaves[] = {0xc4097, 0xc4497, 0xc4897, 0xc4c97};
        for (int level = 0; level < t.vs_levels - 1; level++) {
          t.memory.write(0x205080 + 8 * level, table_leaves[level]);
        }
        uint64_t leaf_page_old = t.leaf_page_g_value() & ~(kPteA | kPteD);
        t.memory.write(t.leaf_page_g(), leaf_page_old);
        t.memory.write(t.vs_leaf(), 0x1400007);
        t.memory.write(0x206000, 0x2400017);
        std::vector<PteWrite> reads_a = {pte_write(0x205080, 0xc4097, 0xc40d7, kStageG, true),
                                         pte_write(0x205088, 0xc4497, 0xc44d7, kStageG, true)};
        if (t.sv48()) reads_a.push_back(pte_write(0x205090, 0xc4897, 0xc48d7, kStageG, true));
        reads_a.push_back(
            pte_write(t.leaf_page_g(), leaf_page_old, leaf_page_old | kPteA, kStageG, true));
        std::vector<PteWrite> all = reads_a;
        all.push_back(pte_write(t.leaf_page_g(), leaf_page_old | kPteA,
                                leaf_page_old | kPteA | kPteD, kStageG, true));
        all.push_back(pte_write(t.vs_leaf(), 0x1400007, 0x14000c7, kStageFirst));
        all.push_back(pte_write(0x206000, 0x2400017, 0x24000d7, kStageG));
        Expected e;
        if (!gadue) {
          e = guest_fault(23, 0x10008, true, false);
        } else if (!adue) {
          e = page_fault(15, reads_a);
        } else {
          e = done(0x9000abc, all);
        }
        check(t, kStore, e, "every A and D clear, store");

        // one write at a time, each landing before the next is asked for
        if (adue && gadue) {
          Request r = t.request(kStore, adue, gadue);
          size_t step = 0;
          bool same = true;
          for (std::vector<PteWrite> next = next_writes(r, t.memory, config); !next.empty();
               next = next_writes(r, t.memory, config)) {
            same = same && step < all.size() && next.front() == all[step] &&
                   write_allowed(r, t.memory, config, all[step].address, all[step].new_value);
            t.memory.write(next.front().address, next.front().new_value);
            if (++step > all.size()) break;
          }
          expect(same && step == all.size(),
                 label("writes one at a time", tag, adue, gadue).c_str());
          expect_outcome(translate(r, t.memory, config), done(0x9000abc),
                         label("every bit set after the writes", tag, adue, gadue));
        }
      }
    }
  }
}

// kind G and VS over G Bare
void test_svadu_kind_g() {
  ModelConfig config;
  for (int g_mode : {kModeSv39, kModeSv48}) {
    for (int enables = 0; enables < 4; enables++) {
      bool adue = enables & 1, gadue = enables & 2;
      TwoStageTables t(kModeSv39, g_mode);
      auto g_request = [&](int access, uint64_t gpa) {
        Request r = t.request(access, adue, gadue);
        r.s1mode = kModeBare;
        r.s1ppn = 0;
        r.va = gpa;
        return r;
      };
      t.memory.write(0x206000, 0x2400013);
      expect_outcome(translate(g_request(kLoad, 0x5000abc), t.memory, config),
                     gadue ? done(0x9000abc, {pte_write(0x206000, 0x2400013, 0x2400053, kStageG)})
                           : guest_fault(21, 0x5000abc, false, false),
                     label("kind G load, A clear", g_mode, adue, gadue));
      expect_outcome(translate(g_request(kFetch, 0x5000abc), t.memory, config),
                     guest_fault(20, 0x5000abc, false, false),
                     label("kind G fetch without X, A clear", g_mode, adue, gadue));
      t.memory.write(0x206000, 0x2400057);
      expect_outcome(translate(g_request(kStore, 0x5000abc), t.memory, config),
                     gadue ? done(0x9000abc, {pte_write(0x206000, 0x2400057, 0x24000d7, kStageG)})
                           : guest_fault(23, 0x5000abc, false, false),
                     label("kind G store, D clear", g_mode, adue, gadue));

      // NAPOT G range of ppn 0x9008 at gpa 0x5000000; page 3 is walked
      const uint64_t clear_a = 0x8000000002402017ull;
      for (uint64_t page = 0; page < 16; page++) t.memory.write(0x206000 + 8 * page, clear_a);
      expect_outcome(
          translate(g_request(kLoad, 0x5003abc), t.memory, config),
          gadue ? done(0x9003abc, {pte_write(0x206018, clear_a, 0x8000000002402057ull, kStageG)})
                : guest_fault(21, 0x5003abc, false, false),
          label("kind G napot load, A clear", g_mode, adue, gadue));
      expect_outcome(
          translate(g_request(kStore, 0x5003abc), t.memory, config),
          gadue ? done(0x9003abc, {pte_write(0x206018, clear_a, 0x80000000024020d7ull, kStageG)})
                : guest_fault(23, 0x5003abc, false, false),
          label("kind G napot store, A and D clear", g_mode, adue, gadue));

      // own G PTE A clear, the others set; then the reverse
      t.memory.write(0x206018, clear_a);
      for (uint64_t page = 0; page < 16; page++) {
        if (page != 3) t.memory.write(0x206000 + 8 * page, 0x8000000002402057ull);
      }
      std::vector<Outcome> all = translate_all(g_request(kLoad, 0x5003abc), t.memory, config);
      bool first_ok = gadue ? !all[0].fault && all[0].writes.size() == 1
                            : all[0].fault && all[0].cause == 21 && all[0].writes.empty();
      expect(all.size() == 2 && first_ok && !all[1].fault && all[1].pa == 0x9003abc &&
                 all[1].writes.empty(),
             label("kind G napot own A clear: walk or another PTE", g_mode, adue, gadue).c_str());
      t.memory.write(0x206018, 0x8000000002402057ull);
      for (uint64_t page = 0; page < 16; page++) {
        if (page != 3) t.memory.write(0x206000 + 8 * page, clear_a);
      }
      all = translate_all(g_request(kLoad, 0x5003abc), t.memory, config);
      expect(all.size() == (gadue ? 1u : 2u),
             label("kind G napot others A clear: outcome count", g_mode, adue, gadue).c_str());
      expect_outcome(all[0], done(0x9003abc),
                     label("kind G napot others A clear: own PTE, no write", g_mode, adue, gadue));
      for (uint64_t page = 0; page < 16; page++) t.memory.write(0x206000 + 8 * page, clear_a);

      // two-stage NAPOT at the final G stage
      Request two = t.request(kLoad, adue, gadue);
      t.memory.write(t.vs_leaf(), 0x1400cc3);
      expect_outcome(
          translate(two, t.memory, config),
          gadue ? done(0x9003abc, {pte_write(0x206018, clear_a, 0x8000000002402057ull, kStageG)})
                : guest_fault(21, 0x5003abc, false, false),
          label("two-stage napot final G leaf, A clear", g_mode, adue, gadue));
    }
  }

  // VS over G Bare: the VS tables are in host memory
  for (int enables = 0; enables < 4; enables++) {
    bool adue = enables & 1, gadue = enables & 2;
    SingleTables t(kModeSv39);
    t.memory.write(t.leaf, 0x1400007);
    Request r = t.request(kStore, adue, gadue);
    r.virt = true;
    expect_outcome(translate(r, t.memory, config),
                   adue ? done(0x5000abc, {pte_write(t.leaf, 0x1400007, 0x14000c7, kStageFirst)})
                        : page_fault(15),
                   label("VS over G Bare, store, A and D clear", kModeSv39, adue, gadue));
  }
}

// builders leave A or D clear by their shares and never elsewhere
void test_ad_clearing() {
  SparseMemory memory;
  TableBuilder host(memory, 0x100000, 0x10000);
  Space space = host.new_space(kModeSv39, false);
  Space g_space = host.new_space(kModeSv39, true);
  for (uint64_t page = 0; page < 64; page++) {
    host.map(space, 0x1000000 + (page << 12), 0, 0x500 + page, kLeafFlags | kPteR | kPteW);
  }
  int changed = 0;
  for (uint64_t page = 0; page < 64; page++) {
    uint64_t pte = memory.read(host.pte_address(space, 0x1000000 + (page << 12), 0, false));
    changed += pte != make_pte(0x500 + page, kLeafFlags | kPteR | kPteW);
  }
  expect(changed == 0, "ad clearing: off by default");

  AdClearing clearing;
  clearing.first.a_clear = 50;
  clearing.first.d_clear = 50;
  clearing.g_tables.a_clear = 100;
  clearing.seed = 7;
  host.set_ad_clearing(clearing);
  int a_clear = 0, d_clear = 0, other = 0;
  for (uint64_t page = 0; page < 400; page++) {
    uint64_t va = 0x2000000 + (page << 12);
    uint64_t wanted = make_pte(0x600 + page, kLeafFlags | kPteR | kPteW);
    host.map(space, va, 0, 0x600 + page, kLeafFlags | kPteR | kPteW);
    uint64_t pte = memory.read(host.pte_address(space, va, 0, false));
    if (pte == (wanted & ~kPteA)) a_clear++;
    else if (pte == (wanted & ~kPteD)) d_clear++;
    else if (pte != wanted) other++;
  }
  expect(other == 0, "ad clearing: only A or D changes");
  expect(a_clear > 140 && a_clear < 260, "ad clearing: about half without A");
  expect(d_clear > 50 && d_clear < 150, "ad clearing: about a quarter without D");

  uint64_t pointer = make_pte(0x700, kPteV);
  host.map(space, 0x3000000, 1, 0x700, kPteV);
  expect(memory.read(host.pte_address(space, 0x3000000, 1, false)) == pointer,
         "ad clearing: a pointer is left alone");

  // G stage: final leaves keep their bits, leaves of VS table pages lose A
  host.map(g_space, 0x4000000, 0, 0x800, kLeafFlags | kPteR | kPteU);
  expect(memory.read(host.pte_address(g_space, 0x4000000, 0, false)) ==
             make_pte(0x800, kLeafFlags | kPteR | kPteU),
         "ad clearing: G leaf share of zero");
  GuestBuilder guest(host, g_space, 0x900);
  Space vs_space = guest.new_vs_space(kModeSv39);
  expect(memory.read(host.pte_address(g_space, vs_space.root << 12, 0, false)) ==
             (make_pte(guest.host_of_gppn(vs_space.root), kPteV | kPteR | kPteW | kPteU | kPteD)),
         "ad clearing: G leaf of a VS table page without A");
}

}  // namespace

// Sv57 by hand. Root 0x100 and tables 0x101 to 0x104 on the path of
// va 0x30281c120b123 (vpn 3, 5, 7, 9, 11); level-4 leaves at root slots 0x1f to 0x22
// and 0x11f (upper half), a 512G leaf at level-3 slot 6.
void test_sv57_single() {
  ModelConfig config;
  SparseMemory memory;
  for (uint64_t page = 0x100; page <= 0x104; page++) memory.claim_table_page(page);
  memory.write(0x100018, 0x40401);
  memory.write(0x101028, 0x40801);
  memory.write(0x102038, 0x40c01);
  memory.write(0x103048, 0x41001);
  memory.write(0x104058, 0x155554c7);  // ppn 0x55555, V R W A D
  const uint64_t rwx = kLeafFlags | kPteR | kPteW | kPteX;
  memory.write(0x1000f8, make_pte(0x12ull << 36, rwx));
  memory.write(0x100100, make_pte((0x12ull << 36) | (1ull << 35), rwx));
  memory.write(0x100108, make_pte((0x13ull << 36) | 1, rwx));
  memory.write(0x100110, make_pte((0x14ull << 36) | kNapotPpn, rwx | kPteN));
  memory.write(0x1008f8, make_pte(0x15ull << 36, rwx));
  memory.write(0x101030, make_pte(0x7ull << 27, kLeafFlags | kPteR));

  Outcome o = translate(s_request(kModeSv57, 0x100, 0x30281c120b123ull), memory, config);
  expect(translates_to(o, 0x55555123, 0, false, 0, false), "sv57: 4K leaf through five levels");
  std::vector<uint64_t> reads = {0x100018, 0x101028, 0x102038, 0x103048, 0x104058};
  expect(o.reads == reads, "sv57: 4K walk reads the five PTEs in order");
  o = translate(s_request(kModeSv57, 0x100, 0x30281c120bff8ull, kStore), memory, config);
  expect(translates_to(o, 0x55555ff8, 0, false, 0, false), "sv57: store to the 4K leaf");
  o = translate(s_request(kModeSv57, 0x100, 0x30281c120b123ull, kFetch), memory, config);
  expect(faults_with(o, 12), "sv57: fetch from a leaf without X");

  o = translate(s_request(kModeSv57, 0x100, 0x001f123456789abcull), memory, config);
  expect(translates_to(o, 0x12123456789abcull, 4, false, 4, false), "sv57: 256T leaf at level 4");
  expect(o.size_code() == kSize256T && o.reads.size() == 1, "sv57: 256T leaf in one read");
  expect(size_bytes(kSize256T) == (1ull << 48), "sv57: 256T size in bytes");
  o = translate(s_request(kModeSv57, 0x100, 0x0020000000000000ull), memory, config);
  expect(faults_with(o, 13) && o.reads.size() == 1,
         "sv57: level-4 leaf with ppn bit 35 misaligned");
  o = translate(s_request(kModeSv57, 0x100, 0x0021000000000000ull, kStore), memory, config);
  expect(faults_with(o, 15), "sv57: level-4 leaf with ppn bit 0 misaligned");
  o = translate(s_request(kModeSv57, 0x100, 0x0022000000000000ull), memory, config);
  expect(faults_with(o, 13), "sv57: N on a level-4 leaf is reserved");
  o = translate(s_request(kModeSv57, 0x100, 0x0303123456789aull), memory, config);
  expect(translates_to(o, 0x3923456789aull, 3, false, 3, false) && o.reads.size() == 2,
         "sv57: 512G leaf at level 3");
  o = translate(s_request(kModeSv57, 0x100, 0x0303123456789aull, kStore), memory, config);
  expect(faults_with(o, 15), "sv57: store to a read-only 512G leaf");

  // canonical: bits 63:57 equal bit 56
  o = translate(s_request(kModeSv57, 0x100, 0xff1f123456789abcull), memory, config);
  expect(translates_to(o, 0x15123456789abcull, 4, false, 4, false), "sv57: upper-half 256T leaf");
  o = translate(s_request(kModeSv57, 0x100, 0x0100000000000000ull), memory, config);
  expect(faults_with(o, 13) && o.reads.empty(), "sv57: bit 56 set alone is not canonical");
  o = translate(s_request(kModeSv57, 0x100, 0xfe00000000000000ull, kFetch), memory, config);
  expect(faults_with(o, 12) && o.reads.empty(), "sv57: bits 63:57 set over bit 56 clear");
  o = translate(s_request(kModeSv57, 0x100, 0x8000000000000000ull, kStore), memory, config);
  expect(faults_with(o, 15) && o.reads.empty(), "sv57: bit 63 alone is not canonical");
  o = translate(s_request(kModeSv48, 0x100, 0x001f123456789abcull), memory, config);
  expect(faults_with(o, 13) && o.reads.empty(), "sv48: the same VA is not canonical");
}

// Sv57x4 kind G by hand: root 0x200 (16 KiB), a 512G path through table 0x210
void test_sv57x4_kind_g() {
  ModelConfig config;
  SparseMemory memory;
  for (uint64_t page = 0x200; page <= 0x203; page++) memory.claim_table_page(page);
  memory.claim_table_page(0x210);
  const uint64_t leaf = kLeafFlags | kPteR | kPteW | kPteU;
  memory.write(0x203ff8, make_pte(0x5ull << 36, leaf));  // root index 0x7ff
  memory.write(0x202000, make_pte((0x6ull << 36) | (1ull << 20), leaf));  // index 0x400
  memory.write(0x202008, make_pte(0x6ull << 36, kLeafFlags | kPteR | kPteW));  // no U
  memory.write(0x200008, make_pte(0x210, kPteV));
  memory.write(0x210800, make_pte(0x9ull << 27, leaf | kPteX));

  Request r;
  r.virt = true;
  r.gmode = kModeSv57;
  r.gppn = 0x200;
  r.va = 0x07ff000012345678ull;
  Outcome o = translate(r, memory, config);
  expect(translates_to(o, 0x0005000012345678ull, 4, false, 0, false),
         "sv57x4: 256T leaf under root index 0x7ff");
  expect(o.reads == std::vector<uint64_t>{0x203ff8}, "sv57x4: root indexed by GPA bits 58:48");
  r.access = kStore;
  o = translate(r, memory, config);
  expect(!o.fault && o.pa == 0x0005000012345678ull, "sv57x4: store to the 256T leaf");
  r.access = kFetch;
  o = translate(r, memory, config);
  expect(faults_with(o, 20, 0x07ff000012345678ull), "sv57x4: fetch without X, whole GPA");

  r.access = kLoad;
  r.va = 0x0400000000000abcull;
  o = translate(r, memory, config);
  expect(faults_with(o, 21, 0x0400000000000abcull) && o.reads.size() == 1,
         "sv57x4: misaligned level-4 leaf");
  r.va = 0x0402000000000000ull;
  o = translate(r, memory, config);
  expect(faults_with(o, 21, 0x0402000000000000ull), "sv57x4: level-4 leaf without U");
  r.va = 0x0001800000000abcull;
  o = translate(r, memory, config);
  expect(translates_to(o, 0x48000000abcull, 3, false, 0, false) && o.reads.size() == 2,
         "sv57x4: 512G leaf at level 3");

  // 59-bit range; a wider GPA faults as the request carried it, without a read
  r.va = 1ull << 59;
  o = translate(r, memory, config);
  expect(faults_with(o, 21, 1ull << 59) && o.reads.empty(), "sv57x4: GPA bit 59 out of range");
  r.va = 0xffff000000001234ull;
  r.access = kStore;
  o = translate(r, memory, config);
  expect(faults_with(o, 23, 0xffff000000001234ull) && o.reads.empty(),
         "sv57x4: kind G GPA reported with all 64 bits");
  r.access = kLoad;
  r.va = 0x07ff000012345678ull;
  r.gmode = kModeSv48;
  o = translate(r, memory, config);
  expect(faults_with(o, 21, 0x07ff000012345678ull) && o.reads.empty(),
         "sv48x4: a 59-bit GPA is out of range and reported whole");
  r.gmode = kModeSv39;
  r.va = 1ull << 41;
  o = translate(r, memory, config);
  expect(faults_with(o, 21, 1ull << 41) && o.reads.empty(), "sv39x4: GPA bit 41 out of range");
}

// Sv57 over Sv57x4, Sv48x4 and Sv39x4 by hand. The VS tables sit at guest pages 0x20
// to 0x24 (host 0x2000 to 0x2004), the data at guest page 0x30 (host 0x3000). The
// Sv57x4 root 0x1000 leads through 0x1010, 0x1011 and 0x1012 to the level-0 table
// 0x1013; the Sv48x4 root 0x1100 joins at 0x1011 and the Sv39x4 root 0x1200 at 0x1012.
struct Sv57Guest {
  SparseMemory memory;
  static constexpr uint64_t kVa = 0x30281c120b123ull;      // vpn 3, 5, 7, 9, 11
  static constexpr uint64_t kWideVa = 0x30281c120c123ull;  // vpn[0] 12: leaf gpa 56 bits
  static constexpr uint64_t kFarVa = 0x4010000000456ull;   // vpn 4, 2: level-3 pte gpa 56 bits

  explicit Sv57Guest(uint64_t g_flags, uint64_t vs_flags) {
    for (uint64_t root : {0x1000ull, 0x1100ull, 0x1200ull}) {
      for (uint64_t page = 0; page < 4; page++) memory.claim_table_page(root + page);
    }
    for (uint64_t page = 0x1010; page <= 0x1013; page++) memory.claim_table_page(page);
    for (uint64_t page = 0x2000; page <= 0x2004; page++) memory.claim_table_page(page);
    memory.write(0x1000000, 0x404001);
    memory.write(0x1010000, 0x404401);
    memory.write(0x1011000, 0x404801);
    memory.write(0x1012000, 0x404c01);
    memory.write(0x1100000, 0x404401);
    memory.write(0x1200000, 0x404801);
    for (uint64_t page = 0; page < 5; page++) {
      memory.write(0x1013100 + 8 * page, make_pte(0x2000 + page, g_flags));
    }
    memory.write(0x1013180, make_pte(0x3000, g_flags));
    memory.write(0x2000018, 0x8401);
    memory.write(0x2001028, 0x8801);
    memory.write(0x2002038, 0x8c01);
    memory.write(0x2003048, 0x9001);
    memory.write(0x2004058, make_pte(0x30, vs_flags));
    memory.write(0x2004060, make_pte(0xfabcdef0123ull, kLeafFlags | kPteR | kPteW));
    memory.write(0x2000020, make_pte(0xfabcdef0123ull, kPteV));
  }

  Request request(int g_mode, uint64_t va, int access, bool adue = false,
                  bool gadue = false) const {
    Request r;
    r.virt = true;
    r.s1mode = kModeSv57;
    r.s1ppn = 0x20;
    r.gmode = g_mode;
    r.gppn = g_mode == kModeSv57 ? 0x1000 : g_mode == kModeSv48 ? 0x1100 : 0x1200;
    r.va = va;
    r.access = access;
    r.adue = adue;
    r.gadue = gadue;
    return r;
  }
};

void test_sv57_two_stage() {
  ModelConfig config;
  const uint64_t g_full = kLeafFlags | kPteR | kPteW | kPteU;
  const uint64_t vs_full = kLeafFlags | kPteR | kPteW;
  Sv57Guest t(g_full, vs_full);

  Outcome o = translate(t.request(kModeSv57, Sv57Guest::kVa, kLoad), t.memory, config);
  std::vector<uint64_t> reads;
  const uint64_t vs_slots[5] = {0x2000018, 0x2001028, 0x2002038, 0x2003048, 0x2004058};
  for (uint64_t level = 0; level < 5; level++) {
    for (uint64_t table : {0x1000000ull, 0x1010000ull, 0x1011000ull, 0x1012000ull}) {
      reads.push_back(table);
    }
    reads.push_back(0x1013100 + 8 * level);
    reads.push_back(vs_slots[level]);
  }
  for (uint64_t table : {0x1000000ull, 0x1010000ull, 0x1011000ull, 0x1012000ull, 0x1013180ull}) {
    reads.push_back(table);
  }
  expect(translates_to(o, 0x3000123, 0, false, 0, false), "sv57 over sv57x4: 4K pair");
  expect(reads.size() == 35 && o.reads == reads, "sv57 over sv57x4: the 35 reads in order");
  o = translate(t.request(kModeSv48, Sv57Guest::kVa, kStore), t.memory, config);
  expect(translates_to(o, 0x3000123, 0, false, 0, false) && o.reads.size() == 29,
         "sv57 over sv48x4: 4K pair in 29 reads");
  o = translate(t.request(kModeSv39, Sv57Guest::kVa, kLoad), t.memory, config);
  expect(translates_to(o, 0x3000123, 0, false, 0, false) && o.reads.size() == 23,
         "sv57 over sv39x4: 4K pair in 23 reads");

  // a 56-bit VS leaf GPA: a G-stage walk under Sv57x4, out of range under Sv48x4
  o = translate(t.request(kModeSv57, Sv57Guest::kWideVa, kLoad), t.memory, config);
  expect(faults_with(o, 21, 0xfabcdef0123123ull) && o.reads.size() == 31 &&
             o.reads.back() == 0x10007d0,
         "sv57 over sv57x4: leaf GPA of 56 bits reported whole");
  o = translate(t.request(kModeSv48, Sv57Guest::kWideVa, kStore), t.memory, config);
  expect(faults_with(o, 23, 0xfabcdef0123123ull) && o.reads.size() == 25,
         "sv57 over sv48x4: leaf GPA above 2^50 reported whole");
  // a 56-bit VS PTE address
  o = translate(t.request(kModeSv57, Sv57Guest::kFarVa, kLoad), t.memory, config);
  expect(faults_with(o, 21, 0xfabcdef0123010ull, true) && o.reads.size() == 7,
         "sv57 over sv57x4: implicit fault on a 56-bit PTE address");
  o = translate(t.request(kModeSv48, Sv57Guest::kFarVa, kFetch), t.memory, config);
  expect(faults_with(o, 20, 0xfabcdef0123010ull, true) && o.reads.size() == 5,
         "sv57 over sv48x4: PTE address above 2^50 reported whole");
  o = translate(t.request(kModeSv39, Sv57Guest::kFarVa, kLoad), t.memory, config);
  expect(faults_with(o, 21, 0xfabcdef0123010ull, true) && o.reads.size() == 4,
         "sv57 over sv39x4: PTE address above 2^41 reported whole");
}

// every leaf without A and D: one G-stage A per VS table page, D on the G leaf of the
// VS leaf's page, the VS leaf, then the final G leaf
void test_sv57_svadu_order() {
  ModelConfig config;
  const uint64_t g_bare = kPteV | kPteR | kPteW | kPteU;
  const uint64_t vs_bare = kPteV | kPteR | kPteW;
  Sv57Guest t(g_bare, vs_bare);
  std::vector<PteWrite> table_writes = {
      pte_write(0x1013100, 0x800017, 0x800057, kStageG, true),
      pte_write(0x1013108, 0x800417, 0x800457, kStageG, true),
      pte_write(0x1013110, 0x800817, 0x800857, kStageG, true),
      pte_write(0x1013118, 0x800c17, 0x800c57, kStageG, true),
      pte_write(0x1013120, 0x801017, 0x801057, kStageG, true)};

  std::vector<PteWrite> store = table_writes;
  store.push_back(pte_write(0x1013120, 0x801057, 0x8010d7, kStageG, true));
  store.push_back(pte_write(0x2004058, 0xc007, 0xc0c7, kStageFirst));
  store.push_back(pte_write(0x1013180, 0xc00017, 0xc000d7, kStageG));
  Outcome o = translate(t.request(kModeSv57, Sv57Guest::kVa, kStore, true, true), t.memory, config);
  expect_outcome(o, done(0x3000123, store), "sv57 svadu: eight writes of a store, in order");

  std::vector<PteWrite> load = table_writes;
  load.push_back(pte_write(0x1013120, 0x801057, 0x8010d7, kStageG, true));
  load.push_back(pte_write(0x2004058, 0xc007, 0xc047, kStageFirst));
  load.push_back(pte_write(0x1013180, 0xc00017, 0xc00057, kStageG));
  o = translate(t.request(kModeSv57, Sv57Guest::kVa, kLoad, true, true), t.memory, config);
  expect_outcome(o, done(0x3000123, load), "sv57 svadu: eight writes of a load, in order");

  o = translate(t.request(kModeSv57, Sv57Guest::kVa, kLoad, true, false), t.memory, config);
  expect_outcome(o, guest_fault(21, 0x20018, true, false),
                 "sv57 svadu: G stage without gadue faults on the root PTE's page");
  o = translate(t.request(kModeSv57, Sv57Guest::kVa, kStore, false, true), t.memory, config);
  expect_outcome(o, page_fault(15, table_writes),
                 "sv57 svadu: VS leaf without adue faults after the table-page writes");
}

// constant-time full read counts: every leaf 4 KiB, every table page its own
void test_read_counts() {
  ModelConfig config;
  const int modes[3] = {kModeSv39, kModeSv48, kModeSv57};
  const size_t single[3] = {3, 4, 5};
  const size_t pair[3][3] = {{15, 19, 23}, {19, 24, 29}, {23, 29, 35}};  // [first][g]
  const uint64_t va = 0x1a5a5a5000ull;
  const uint64_t leaf = kLeafFlags | kPteR | kPteW | kPteU;
  for (int m = 0; m < 3; m++) {
    char what[120];
    SparseMemory memory;
    TableBuilder builder(memory, 0x100000, 0x1000);
    Space space = builder.new_space(modes[m], false);
    builder.map(space, va, 0, 0x777, kLeafFlags | kPteR);
    Outcome o = translate(s_request(modes[m], space.root, va | 0x18), memory, config);
    std::snprintf(what, sizeof(what), "read count: single stage mode %d", modes[m]);
    expect(!o.fault && o.pa == 0x777018 && o.reads.size() == single[m], what);

    Space g_space = builder.new_space(modes[m], true);
    builder.map(g_space, va, 0, 0x778, leaf);
    Request r;
    r.virt = true;
    r.gmode = modes[m];
    r.gppn = g_space.root;
    r.va = va | 0x20;
    o = translate(r, memory, config);
    std::snprintf(what, sizeof(what), "read count: G only mode %d", modes[m]);
    expect(!o.fault && o.pa == 0x778020 && o.reads.size() == single[m], what);

    for (int g = 0; g < 3; g++) {
      SparseMemory two;
      TableBuilder host(two, 0x100000, 0x1000);
      Space gs = host.new_space(modes[g], true);
      GuestBuilder guest(host, gs, 0x800);
      Space vs = guest.new_vs_space(modes[m]);
      guest.map(vs, va, 0, 0x9000, kLeafFlags | kPteR);
      host.map(gs, 0x9000000, 0, 0x779, leaf);
      Request p;
      p.virt = true;
      p.s1mode = modes[m];
      p.s1ppn = vs.root;
      p.gmode = modes[g];
      p.gppn = gs.root;
      p.va = va | 0x28;
      o = translate(p, two, config);
      std::snprintf(what, sizeof(what), "read count: mode %d over mode %d", modes[m], modes[g]);
      expect(!o.fault && o.pa == 0x779028 && o.reads.size() == pair[m][g], what);
    }
  }
}

// effective size is the smaller leaf, 256 TiB included
void test_sv57_sizes() {
  ModelConfig config;
  const uint64_t vs_leaf = kLeafFlags | kPteR | kPteW;
  const uint64_t g_leaf = vs_leaf | kPteU;
  struct Case {
    int vs_level;
    int g_level;
    int size;
  };
  const Case cases[] = {{4, 4, 4}, {4, 1, 1}, {0, 4, 0}, {3, 4, 3}, {4, 3, 3}, {2, 4, 2}};
  for (const Case& c : cases) {
    SparseMemory memory;
    TableBuilder host(memory, 0x100000, 0x1000);
    Space gs = host.new_space(kModeSv57, true);
    GuestBuilder guest(host, gs, 0x800);
    Space vs = guest.new_vs_space(kModeSv57);
    // va 0x5123456789abc maps to gpa 0x3123456789abc; the G leaf is at gpa's page
    uint64_t va = 0x0005123456789abcull;
    uint64_t gpa = 0x0003123456789abcull;
    uint64_t vs_mask = (1ull << (12 + 9 * c.vs_level)) - 1;
    uint64_t g_mask = (1ull << (12 + 9 * c.g_level)) - 1;
    uint64_t gpa_page = (gpa & ~vs_mask) >> 12;
    guest.map(vs, va & ~vs_mask, c.vs_level, gpa_page, vs_leaf);
    uint64_t host_page = 0x7ull << 36;
    host.map(gs, gpa & ~g_mask, c.g_level, host_page, g_leaf);
    Request r;
    r.virt = true;
    r.s1mode = kModeSv57;
    r.s1ppn = vs.root;
    r.gmode = kModeSv57;
    r.gppn = gs.root;
    r.va = va;
    Outcome o = translate(r, memory, config);
    // 0x7 << 48 with the GPA's offset in the G leaf
    uint64_t pa = (0x7ull << 48) | (gpa & g_mask);
    char what[120];
    std::snprintf(what, sizeof(what), "sv57 sizes: VS level %d over G level %d", c.vs_level,
                  c.g_level);
    expect(translates_to(o, pa, c.size, false, c.vs_level, false), what);
  }

  // G stage Bare passes the 256T size through
  SparseMemory memory;
  TableBuilder builder(memory, 0x100000, 0x1000);
  Space space = builder.new_space(kModeSv57, false);
  builder.map(space, 0x00aa000000000000ull, 4, 0x3ull << 36, vs_leaf);
  Request r;
  r.virt = true;
  r.s1mode = kModeSv57;
  r.s1ppn = space.root;
  r.va = 0x00aa123456789abcull;
  Outcome o = translate(r, memory, config);
  expect(translates_to(o, 0x0003123456789abcull, 4, false, 4, false), "sv57 over Bare: 256T");

  // reserved modes around the new code
  r.s1mode = 11;
  o = translate(r, memory, config);
  expect(faults_with(o, 5) && o.request_error, "satp mode 11 is a request error");
  r.s1mode = kModeBare;
  r.gmode = 11;
  o = translate(r, memory, config);
  expect(faults_with(o, 5) && o.request_error, "hgatp mode 11 is a request error");
}

// fences over 256 TiB leaves and 47-bit page numbers
void test_sv57_fences() {
  PteScope s;
  s.kind = kKindS;
  s.first = 0x00aa000000000000ull;
  s.last = 0x00aaffffffffffffull;
  Fence f;
  f.address_valid = true;
  f.address = 0x00aa123456789000ull;
  expect(fence_retires(f, s), "sv57 fence: address inside a 256T leaf");
  f.address = 0x00ab000000000000ull;
  expect(!fence_retires(f, s), "sv57 fence: address past a 256T leaf");
  f.address = 0x00aa123456789000ull | (0x1full << 59);
  expect(fence_retires(f, s), "sv57 fence: bits 63:59 ignored");
  PteScope g;
  g.kind = kKindG;
  g.vmid = 4;
  g.first = 0x0700000000000000ull;
  g.last = 0x0700000000000fffull;
  Fence gv;
  gv.type = kHfenceGvma;
  gv.address_valid = true;
  gv.address = 0x0700000000000000ull;
  expect(fence_retires(gv, g), "sv57 fence: hfence.gvma of a 59-bit GPA");
  gv.address = 0x0300000000000000ull;
  expect(!fence_retires(gv, g), "sv57 fence: GPA bit 58 counts");
  expect(fence_page(0x07fffffffffff000ull) == (1ull << 47) - 1, "sv57 fence: 47-bit page number");
}

int main() {
  test_keyed_index();
  test_single_stage(kModeSv39, 1);
  test_single_stage(kModeSv48, 2);
  test_two_stage(kModeSv39, kModeSv39, 3);
  test_two_stage(kModeSv48, kModeSv48, 4);
  test_two_stage(kModeSv39, kModeSv48, 5);
  test_single_stage(kModeSv57, 6);
  test_two_stage(kModeSv57, kModeSv57, 7);
  test_two_stage(kModeSv39, kModeSv57, 12);
  test_two_stage(kModeSv57, kModeSv39, 9);
  test_two_stage(kModeSv48, kModeSv57, 10);
  test_two_stage(kModeSv57, kModeSv48, 14);
  test_implicit_fault();
  test_malformed();
  test_old_or_new();
  test_request_errors();
  test_fence_matching();
  test_napot_single();
  test_napot_reserved_single();
  test_napot_two_stage();
  test_napot_reserved_two_stage();
  test_napot_mixed();
  test_napot_paths();
  test_napot_small_only();
  test_napot_fences();
  test_svadu_single();
  test_svadu_napot_single();
  test_svadu_old_or_new();
  test_svadu_two_stage();
  test_svadu_kind_g();
  test_ad_clearing();
  test_sv57_single();
  test_sv57x4_kind_g();
  test_sv57_two_stage();
  test_sv57_svadu_order();
  test_read_counts();
  test_sv57_sizes();
  test_sv57_fences();
  std::printf("%d passed, %d failed\n", checks - failures, failures);
  return failures ? 1 : 0;
}
