#include <algorithm>
#include <cctype>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <map>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "page_tables.h"
#include "translate.h"

using namespace gcr;

namespace {

// physical map, shared with the simulator's memory option and the linker script
constexpr uint64_t kTablePool = 0x81000;
constexpr uint64_t kTablePages = 8192;
constexpr uint64_t kLowFirst = 0x84000;
constexpr uint64_t kLowEnd = 0x100000;
constexpr uint64_t kLowMemory = 0x80000000;
constexpr uint64_t kHighFirst = 0xf0000000000ull;
constexpr uint64_t kHighPages = 1ull << 28;
constexpr uint64_t kUnbackedPage = 0x200000;

constexpr uint64_t kMstatusSum = 1ull << 18;
constexpr uint64_t kMstatusMxr = 1ull << 19;
constexpr int kMstatusMppShift = 11;
constexpr uint64_t kStoreTag = 0xa5ull << 56;
constexpr uint64_t kEcall = 0x73;
constexpr uint64_t kMenvcfgAdue = 1ull << 61;

constexpr uint64_t kSeed = 0x5eed39480001ull;
constexpr unsigned kSv57ProbePercent = 100;

uint64_t page_bytes(int level) { return 1ull << (12 + 9 * level); }

uint64_t satp_of(int mode, uint64_t root) { return ((uint64_t)mode << 60) | root; }

// lui a0, index; ecall
uint64_t fetch_stub(uint64_t index) {
  uint64_t lui = ((index & 0xfffff) << 12) | (10 << 7) | 0x37;
  return (kEcall << 32) | lui;
}

struct Probe {
  Request request;
  Outcome expected;
  uint64_t word = 0;  // expected contents of the word at the expected address
  // leaf PTE read back after the access (0: none), its value before and after
  uint64_t pte_address = 0;
  uint64_t pte_before = 0;
  uint64_t pte_after = 0;
};

class Generator {
 public:
  Generator() : random_(kSeed), builder_(memory_, kTablePool, kTablePages) {}

  // probe_percent: share of the mode's probes kept, drawn at random
  void build(int mode, unsigned probe_percent = 100) {
    probe_percent_ = probe_percent;
    Space space = builder_.new_space(mode, false);
    int levels = space.levels();
    static const int per_level[5] = {160, 80, 40, 4, 2};
    std::vector<Mapping> placed;

    for (int level = 0; level < levels; level++) {
      for (int count = 0; count < per_level[level]; count++) {
        uint64_t va = free_va(space, level);
        uint64_t ppn = random_ppn(level);
        uint64_t flags = random_flags(level, ppn);
        builder_.map(space, va, level, ppn, flags);
        placed.push_back(builder_.mappings(space).back());
      }
    }

    // 64 KiB ranges, sixteen PTEs alike, two of whose pages get aimed probes
    for (int count = 0; count < 24; count++) {
      uint64_t va = free_range(space);
      uint64_t ppn = random_ppn(0) & ~kNapotPpnMask;
      uint64_t flags = random_flags(0, ppn);
      for (uint64_t page = 0; page < 16; page++) {
        builder_.map(space, va + (page << 12), 0, ppn | kNapotPpn, flags | kPteN);
        if (page == 0 || page == 9) placed.push_back(builder_.mappings(space).back());
      }
      for (int probe = 0; probe < 4; probe++) {
        add_probe(space, va + pick(kNapotBytes / 8) * 8, nullptr);
      }
    }

    // N set where it is reserved: a level-0 leaf whose ppn[3:0] is not 1000, and
    // a superpage
    for (int count = 0; count < 12; count++) {
      int level = count < 8 ? 0 : 1 + pick(levels - 1);
      uint64_t va = free_va(space, level);
      uint64_t ppn = random_ppn(level);
      if (level == 0) ppn = (ppn & ~kNapotPpnMask) | (kNapotPpn ^ (1 + pick(15)));
      builder_.map(space, va, level, ppn, kLeafFlags | kPteR | kPteW | kPteX | kPteN);
      placed.push_back(builder_.mappings(space).back());
    }

    // leaves with A or D clear, probed with and without menvcfg.ADUE
    std::vector<Mapping> unset;
    static const uint64_t clear_bits[4] = {kPteA, kPteD, kPteA | kPteD, 0};
    for (int count = 0; count < 60; count++) {
      int level = count < 36 ? 0 : pick(levels);
      uint64_t va = free_va(space, level);
      uint64_t ppn = random_ppn(level);
      static const uint64_t kinds[5] = {kPteR, kPteR | kPteW, kPteX, kPteR | kPteX,
                                        kPteR | kPteW | kPteX};
      uint64_t flags = kLeafFlags | kinds[pick(5)] | (pick(2) ? kPteU : 0);
      flags &= ~clear_bits[pick(4)];
      builder_.map(space, va, level, ppn, flags);
      unset.push_back(builder_.mappings(space).back());
    }
    for (int count = 0; count < 8; count++) {
      uint64_t va = free_range(space);
      uint64_t ppn = random_ppn(0) & ~kNapotPpnMask;
      uint64_t flags = (kLeafFlags | kPteR | kPteW | (pick(2) ? kPteU : 0)) & ~clear_bits[pick(3)];
      for (uint64_t page = 0; page < 16; page++) {
        builder_.map(space, va + (page << 12), 0, ppn | kNapotPpn, flags | kPteN);
      }
      const std::vector<Mapping>& range = builder_.mappings(space);
      for (uint64_t page : {pick(16), pick(16)}) unset.push_back(range[range.size() - 16 + page]);
    }

    // Damaged pointers come last, because the builder would walk through them.
    for (int count = 0; count < 24; count++) {
      int level = 1 + pick(levels - 1);
      uint64_t va = 0, slot = 0;
      do {
        va = random_va(mode, 0);
        slot = builder_.pte_address(space, va, level);
      } while (!slot || memory_.read(slot) || !builder_.pte_address(space, va, 0));
      builder_.map(space, va, 0, random_ppn(0),
                   kLeafFlags | kPteR | kPteW | kPteX | (pick(2) ? kPteU : 0));
      placed.push_back(builder_.mappings(space).back());
      static const uint64_t damage[] = {kPteA, kPteD, kPteU, kPteV, kPteW,
                                        1ull << 58, 2ull << 61, kPteN};
      memory_.write(slot, memory_.read(slot) ^ damage[pick(8)]);
    }

    // Walks that read unbacked memory, where the model sees a bus error.
    for (uint64_t page : {kUnbackedPage, kPpnMask}) {
      for (uint64_t word = 0; word < 512; word++) {
        memory_.set_error((page << 12) + word * 8, kRespDecerr);
      }
    }
    for (int count = 0; count < 8; count++) {
      int level = 1 + pick(levels - 1);
      uint64_t va = 0, slot = 0;
      do {
        va = random_va(mode, 0);
        slot = builder_.pte_address(space, va, level);
      } while (!slot || memory_.read(slot));
      uint64_t unbacked = pick(2) ? kUnbackedPage : kPpnMask;
      memory_.write(slot, make_pte(unbacked, kPteV));
      for (int probe = 0; probe < 3; probe++) add_probe(space, va | pick(512) * 8, nullptr);
    }

    // half of the probes are aimed at an access that the leaf permits
    for (const Mapping& mapping : placed) {
      int probes = mapping.level >= 3 ? 16 : 5;
      for (int count = 0; count < probes; count++) {
        uint64_t offset = random_offset(mapping.level);
        add_probe(space, mapping.va + offset, pick(2) ? &mapping : nullptr);
      }
    }
    for (const Mapping& mapping : unset) {
      uint64_t slot = builder_.pte_address(space, mapping.va, mapping.level, false);
      for (int count = 0; count < 4; count++) {
        uint64_t offset = random_offset(mapping.level);
        add_probe(space, mapping.va + offset, &mapping, count != 3, slot);
      }
    }
    int va_bits = mode_va_bits(mode);
    for (int count = 0; count < 60; count++) {
      add_probe(space, random_va(mode, 0) | pick(512) * 8, nullptr);
    }
    for (int count = 0; count < 60; count++) {
      uint64_t va = placed[pick(placed.size())].va;
      uint64_t flip = pick(2) ? ~0ull << va_bits : 1ull << (va_bits + pick(64 - va_bits));
      add_probe(space, va ^ flip, nullptr);
    }
  }

  // page tables and data words, then the probes in a random order
  void write(const char* assembly_path, const char* expected_path) {
    std::shuffle(probes_.begin(), probes_.end(), random_);
    for (size_t index = 0; index < probes_.size(); index++) {
      Probe& probe = probes_[index];
      if (!probe.expected.fault && probe.request.access == kFetch) {
        data_[probe.expected.pa & ~7ull] = fetch_stub(index);
      }
    }
    for (Probe& probe : probes_) {
      uint64_t pa = probe.expected.pa & ~7ull;
      if (!probe.expected.fault) probe.word = data_.count(pa) ? data_[pa] : pa;
    }

    FILE* assembly = std::fopen(assembly_path, "w");
    FILE* expected = std::fopen(expected_path, "w");
    if (!assembly || !expected) {
      std::perror("spike_check");
      std::exit(2);
    }
    std::fprintf(assembly, "  .section .rodata.cases, \"a\"\n  .balign 8\n");
    std::fprintf(assembly, "  .globl image_begin\nimage_begin:\n");
    for (uint64_t page = kTablePool; page < kTablePool + kTablePages; page++) {
      if (!memory_.is_table_page(page)) continue;
      for (uint64_t word = 0; word < 512; word++) {
        uint64_t address = (page << 12) + word * 8;
        uint64_t value = memory_.read(address);
        if (!value) continue;
        std::fprintf(assembly, "  .dword 0x%" PRIx64 ", 0x%" PRIx64 "\n", address, value);
      }
    }
    for (const auto& entry : data_) {
      std::fprintf(assembly, "  .dword 0x%" PRIx64 ", 0x%" PRIx64 "\n", entry.first, entry.second);
    }
    std::fprintf(assembly, "  .globl image_end\nimage_end:\n");

    std::fprintf(assembly, "  .globl probe_list\nprobe_list:\n");
    for (size_t index = 0; index < probes_.size(); index++) {
      const Probe& probe = probes_[index];
      const Request& r = probe.request;
      uint64_t mstatus = ((uint64_t)r.priv << kMstatusMppShift) | (r.sum ? kMstatusSum : 0) |
                         (r.mxr ? kMstatusMxr : 0);
      uint64_t check = (r.access == kStore && !probe.expected.fault) ? probe.expected.pa : 0;
      uint64_t menvcfg = r.adue ? kMenvcfgAdue : 0;
      std::fprintf(assembly,
                   "  .dword %zu, 0x%" PRIx64 ", 0x%" PRIx64 ", 0x%" PRIx64 ", %d, 0x%" PRIx64
                   ", 0x%" PRIx64 ", 0x%" PRIx64 ", 0x%" PRIx64 "\n",
                   index, r.va, mstatus, satp_of(r.s1mode, r.s1ppn), r.access, check, menvcfg,
                   probe.pte_address, probe.pte_before);

      std::fprintf(expected,
                   "%zu %d %d %d %d %" PRIx64 " %" PRIx64 " %d %u %" PRIx64 " %" PRIx64 " %" PRIx64
                   " %" PRIx64 " %" PRIx64,
                   index, r.access, r.priv, r.sum, r.mxr, satp_of(r.s1mode, r.s1ppn), r.va,
                   probe.expected.fault, probe.expected.cause, probe.expected.pa, probe.word,
                   menvcfg, probe.pte_address, probe.pte_after);
      std::fprintf(expected, " | %s | %s |", r.describe().c_str(),
                   probe.expected.describe().c_str());
      for (uint64_t address : probe.expected.reads) {
        std::fprintf(expected, " %" PRIx64 ":%016" PRIx64, address, memory_.read(address));
      }
      std::fprintf(expected, "\n");
    }
    std::fprintf(assembly, "  .globl probe_list_end\nprobe_list_end:\n");
    std::fclose(assembly);
    std::fclose(expected);
  }

 private:
  uint64_t pick(uint64_t count) { return random_() % count; }

  uint64_t random_va(int mode, int level) {
    int bits = mode_va_bits(mode);
    uint64_t va = random_() & ((1ull << bits) - 1) & ~(page_bytes(level) - 1);
    return (uint64_t)((int64_t)(va << (64 - bits)) >> (64 - bits));
  }

  // a page whose slot is still empty, with no superpage above it
  uint64_t free_va(const Space& space, int level) {
    for (;;) {
      uint64_t va = random_va(space.mode, level);
      uint64_t slot = builder_.pte_address(space, va, level);
      if (slot && !memory_.read(slot)) return va;
    }
  }

  // a 64 KiB aligned range whose sixteen level-0 slots are empty
  uint64_t free_range(const Space& space) {
    for (;;) {
      uint64_t va = random_va(space.mode, 0) & ~(kNapotBytes - 1);
      bool free = true;
      for (uint64_t page = 0; page < 16 && free; page++) {
        uint64_t slot = builder_.pte_address(space, va + (page << 12), 0);
        free = slot && !memory_.read(slot);
      }
      if (free) return va;
    }
  }

  // an 8-byte aligned offset in a page; the high region backs only the first 1 TiB
  // of a 256 TiB page, so offsets there stay below it
  uint64_t random_offset(int level) {
    uint64_t bytes = page_bytes(level);
    if (bytes > (kHighPages << 12)) bytes = kHighPages << 12;
    return pick(bytes / 8) * 8;
  }

  static bool backed(uint64_t pa) {
    uint64_t page = pa >> 12;
    bool low = page >= (kLowMemory >> 12) && page < kLowEnd;
    return low || (page >= kHighFirst && page < kHighFirst + kHighPages);
  }

  uint64_t random_ppn(int level) {
    // a 256 TiB page starts at the high region, which is aligned to it
    if (level == 4) return kHighFirst;
    uint64_t align = 1ull << (9 * level);
    bool high = level >= 2 || pick(2);
    uint64_t first = high ? kHighFirst : kLowFirst;
    uint64_t count = high ? kHighPages : kLowEnd - kLowFirst;
    return first + pick(count / align) * align;
  }

  uint64_t random_flags(int level, uint64_t& ppn) {
    static const uint64_t kinds[16] = {kPteR,         kPteR,         kPteR,
                                       kPteR | kPteW, kPteR | kPteW, kPteR | kPteW,
                                       kPteX,         kPteX,         kPteR | kPteX,
                                       kPteR | kPteX, kPteR | kPteW | kPteX,
                                       kPteR | kPteW | kPteX,        kPteR | kPteW | kPteX,
                                       kPteW,         kPteW | kPteX, 0};
    uint64_t flags = kinds[pick(16)];
    if (!flags && level > 0) flags = kPteR;
    if (pick(24)) flags |= kPteV;
    if (pick(2)) flags |= kPteU;
    if (!pick(4)) flags |= kPteG;
    if (pick(8)) flags |= kPteA;
    if (pick(8)) flags |= kPteD;
    if (!(flags & (kPteR | kPteW | kPteX))) flags &= ~(kPteA | kPteD | kPteU);
    switch (pick(20)) {
      case 0: flags |= 1ull << (54 + pick(7)); break;
      case 1: flags |= (1 + pick(3)) << 61; break;
      case 2: flags |= kPteN; break;
      case 3:
        if (level > 0) ppn |= 1ull << pick(9 * level);
        break;
      default: break;
    }
    return flags;
  }

  // adue: probe with menvcfg.ADUE set; pte_slot: read that PTE back after the access
  void add_probe(const Space& space, uint64_t va, const Mapping* aim, bool adue = false,
                 uint64_t pte_slot = 0) {
    if (probe_percent_ < 100 && pick(100) >= probe_percent_) return;
    Probe probe;
    Request& r = probe.request;
    r.va = va;
    r.adue = adue;
    r.access = pick(4) == 0 ? kFetch : (pick(3) == 0 ? kStore : kLoad);
    r.priv = pick(2) ? kPrivS : kPrivU;
    r.sum = pick(2);
    r.mxr = pick(2);
    if (aim) {
      std::vector<int> allowed;
      if (aim->flags & kPteR) allowed.push_back(kLoad);
      if (aim->flags & kPteW) allowed.push_back(kStore);
      if (aim->flags & kPteX) allowed.push_back(kFetch);
      if (!allowed.empty()) r.access = allowed[pick(allowed.size())];
      r.priv = (aim->flags & kPteU) && (r.access == kFetch || pick(2)) ? kPrivU : kPrivS;
    }
    r.s1mode = space.mode;
    r.s1ppn = space.root;
    probe.expected = translate(r, memory_, config_);
    // a random address inside a 256 TiB page may land past the backed first 1 TiB
    if (!probe.expected.fault && !backed(probe.expected.pa)) return;
    if (pte_slot) {
      const std::vector<PteWrite>& writes = probe.expected.writes;
      probe.pte_address = pte_slot;
      probe.pte_before = memory_.read(pte_slot);
      probe.pte_after = probe.pte_before;
      if (writes.size() > 1 || (writes.size() == 1 && writes[0].address != pte_slot)) {
        std::fprintf(stderr, "spike_check: unexpected A/D writes for %s: %s\n",
                     r.describe().c_str(), probe.expected.describe().c_str());
        std::exit(2);
      }
      if (!writes.empty()) probe.pte_after = writes[0].new_value;
    }

    // Fill the word that any leaf over this address maps it to, so that a
    // simulator result that differs from the model still names its address.
    for (const Mapping& mapping : builder_.mappings(space)) {
      uint64_t mask = page_bytes(mapping.level) - 1;
      if ((va & ~mask) != mapping.va) continue;
      if (mapping.level == 0 && (mapping.flags & kPteN)) mask = kNapotBytes - 1;
      uint64_t pa = (((mapping.ppn << 12) & ~mask) | (va & mask)) & ~7ull;
      if (backed(pa)) data_.emplace(pa, pa);
    }
    if (!probe.expected.fault) {
      uint64_t pa = probe.expected.pa & ~7ull;
      data_.emplace(pa, pa);
    }
    probes_.push_back(probe);
  }

  std::mt19937_64 random_;
  unsigned probe_percent_ = 100;
  SparseMemory memory_;
  TableBuilder builder_;
  ModelConfig config_;
  std::vector<Probe> probes_;
  std::map<uint64_t, uint64_t> data_;
};

// simulator trap names
int cause_of(const std::string& name) {
  static const std::map<std::string, int> causes = {
      {"trap_instruction_address_misaligned", 0}, {"trap_instruction_access_fault", 1},
      {"trap_illegal_instruction", 2},            {"trap_breakpoint", 3},
      {"trap_load_address_misaligned", 4},        {"trap_load_access_fault", 5},
      {"trap_store_address_misaligned", 6},       {"trap_store_access_fault", 7},
      {"trap_user_ecall", 8},                     {"trap_supervisor_ecall", 9},
      {"trap_machine_ecall", 11},                 {"trap_instruction_page_fault", 12},
      {"trap_load_page_fault", 13},               {"trap_store_page_fault", 15}};
  auto it = causes.find(name);
  return it == causes.end() ? -1 : it->second;
}

struct Expected {
  uint64_t index = 0;
  int access = 0, priv = 0, sum = 0, mxr = 0;
  uint64_t satp = 0, va = 0;
  int fault = 0;
  unsigned cause = 0;
  uint64_t pa = 0, word = 0;
  uint64_t menvcfg = 0, pte_address = 0, pte_after = 0;
  std::string text;
};

// what the commit log shows between two probe markers
struct Seen {
  bool begun = false;
  bool satp_written = false;
  uint64_t satp = 0;
  bool trapped = false;
  bool tval_read = false;
  int cause = -1;
  uint64_t epc = 0, tval = 0;
  bool loaded = false;
  uint64_t load = 0;
  bool stored = false;
  bool checked = false;
  uint64_t check = 0;
  bool lower = false;  // instructions retired in S or U mode
  uint64_t lower_pc = 0;
  bool a0_written = false;
  uint64_t a0 = 0;
  bool menvcfg_written = false;
  uint64_t menvcfg = 0;
  bool pte_read = false;
  uint64_t pte = 0;
};

std::string describe(const Seen& seen) {
  char text[256];
  std::string out;
  if (seen.loaded) {
    std::snprintf(text, sizeof(text), "loaded %016" PRIx64 "; ", seen.load);
    out += text;
  }
  if (seen.stored) out += "store retired; ";
  if (seen.checked) {
    std::snprintf(text, sizeof(text), "word at model pa holds %016" PRIx64 "; ", seen.check);
    out += text;
  }
  if (seen.lower) {
    std::snprintf(text, sizeof(text), "ran at %016" PRIx64 " a0=%016" PRIx64 "; ", seen.lower_pc,
                  seen.a0);
    out += text;
  }
  if (seen.trapped) {
    std::snprintf(text, sizeof(text), "trap cause %d epc %016" PRIx64 " tval %016" PRIx64 "; ",
                  seen.cause, seen.epc, seen.tval);
    out += text;
  }
  if (seen.menvcfg_written && seen.menvcfg) {
    std::snprintf(text, sizeof(text), "menvcfg %016" PRIx64 "; ", seen.menvcfg);
    out += text;
  }
  if (seen.pte_read) {
    std::snprintf(text, sizeof(text), "PTE after %016" PRIx64, seen.pte);
    out += text;
  }
  return out.empty() ? "nothing" : out;
}

bool matches(const Expected& e, const Seen& s, uint64_t load_pc, uint64_t store_pc,
             std::string& why) {
  if (!s.begun) return why = "probe never ran", false;
  if (!s.satp_written || s.satp != e.satp) return why = "satp not taken", false;
  if (e.menvcfg && (!s.menvcfg_written || s.menvcfg != e.menvcfg)) {
    return why = "menvcfg.ADUE not taken", false;
  }
  if (e.pte_address && (!s.pte_read || s.pte != e.pte_after)) {
    return why = "PTE after differs", false;
  }
  if (e.fault) {
    if (!s.trapped || s.cause != (int)e.cause) return why = "cause differs", false;
    if (s.tval != e.va) return why = "tval differs", false;
    if (e.access == kFetch && (s.lower || s.epc != e.va)) return why = "fetch retired", false;
    if (e.access == kLoad && (s.loaded || s.epc != load_pc)) return why = "load retired", false;
    if (e.access == kStore && (s.stored || s.epc != store_pc)) return why = "store retired", false;
    return true;
  }
  switch (e.access) {
    case kLoad:
      if (s.trapped || !s.loaded) return why = "load trapped", false;
      if (s.load != e.word) return why = "loaded value differs", false;
      return true;
    case kStore:
      if (s.trapped || !s.stored || !s.checked) return why = "store trapped", false;
      if (s.check != (kStoreTag | e.index)) return why = "store went elsewhere", false;
      return true;
    default: {
      int ecall = e.priv == kPrivU ? 8 : 9;
      uint64_t a0 = (uint64_t)(int64_t)(int32_t)(e.word & 0xfffff000);
      if (!s.lower || s.lower_pc != e.va) return why = "fetch trapped", false;
      if (!s.trapped || s.cause != ecall) return why = "stub did not reach ecall", false;
      if (!s.a0_written || s.a0 != a0) return why = "fetched another page", false;
      return true;
    }
  }
}

int compare(const char* expected_path, const char* symbols_path, const char* log_path) {
  std::map<std::string, uint64_t> symbols;
  std::ifstream symbol_file(symbols_path);
  std::string line;
  while (std::getline(symbol_file, line)) {
    std::istringstream fields(line);
    std::string address, type, name;
    if (fields >> address >> type >> name) symbols[name] = std::stoull(address, nullptr, 16);
  }
  for (const char* name :
       {"probe_begin", "probe_load", "probe_store", "probe_check", "probe_pte", "finish"}) {
    if (!symbols.count(name)) {
      std::printf("spike_check: symbol %s missing\n", name);
      return 1;
    }
  }

  std::vector<Expected> expected;
  std::ifstream expected_file(expected_path);
  while (std::getline(expected_file, line)) {
    Expected e;
    std::istringstream fields(line);
    fields >> e.index >> e.access >> e.priv >> e.sum >> e.mxr >> std::hex >> e.satp >> e.va >>
        std::dec >> e.fault >> e.cause >> std::hex >> e.pa >> e.word >> e.menvcfg >>
        e.pte_address >> e.pte_after;
    if (!fields || e.index != expected.size()) {
      std::printf("spike_check: bad expectation line %zu\n", expected.size());
      return 1;
    }
    e.text = line.substr(line.find('|'));
    expected.push_back(e);
  }
  if (expected.empty()) {
    std::printf("spike_check: no probes\n");
    return 1;
  }

  std::vector<Seen> seen(expected.size());
  Seen* current = nullptr;
  bool finished = false;
  std::ifstream log(log_path);
  while (std::getline(log, line)) {
    size_t colon = line.find(": ");
    if (line.compare(0, 4, "core") || colon == std::string::npos) continue;
    std::istringstream fields(line.substr(colon + 2));
    std::string first;
    if (!(fields >> first)) continue;

    if (first == "exception") {
      std::string name, epc_word, epc;
      fields >> name >> epc_word >> epc;
      if (!name.empty() && name.back() == ',') name.pop_back();
      if (current && !current->trapped) {
        current->trapped = true;
        current->cause = cause_of(name);
        current->epc = std::stoull(epc, nullptr, 16);
      }
      continue;
    }
    if (first == "tval") {
      std::string value;
      fields >> value;
      if (current && current->trapped && !current->tval_read) {
        current->tval_read = true;
        current->tval = std::stoull(value, nullptr, 16);
      }
      continue;
    }
    if (first.size() != 1 || !std::isdigit((unsigned char)first[0])) continue;

    // commit: privilege, pc, encoding, then written registers and memory
    int privilege = first[0] - '0';
    std::string pc_text, encoding;
    fields >> pc_text >> encoding;
    uint64_t pc = std::stoull(pc_text, nullptr, 16);
    std::vector<std::pair<std::string, uint64_t>> writes;
    std::string name, value;
    while (fields >> name) {
      if (name == "mem") break;
      if (fields >> value) writes.emplace_back(name, std::stoull(value, nullptr, 16));
    }
    auto written = [&](const std::string& target, uint64_t& out) {
      for (const auto& write : writes) {
        if (write.first == target) {
          out = write.second;
          return true;
        }
      }
      return false;
    };

    if (pc == symbols["probe_begin"]) {
      uint64_t index = 0;
      if (!written("x18", index) || index >= seen.size()) {
        std::printf("spike_check: unreadable probe marker: %s\n", line.c_str());
        return 1;
      }
      current = &seen[index];
      current->begun = true;
      continue;
    }
    if (pc == symbols["finish"]) finished = true;
    if (!current) continue;
    uint64_t data = 0;
    if (written("c384_satp", data)) {
      current->satp_written = true;
      current->satp = data;
    }
    if (written("c778_menvcfg", data)) {
      current->menvcfg_written = true;
      current->menvcfg = data;
    }
    if (privilege != 3) {
      if (!current->lower) current->lower_pc = pc;
      current->lower = true;
      if (written("x10", data)) {
        current->a0_written = true;
        current->a0 = data;
      }
    } else if (pc == symbols["probe_load"]) {
      current->loaded = written("x10", current->load);
    } else if (pc == symbols["probe_store"]) {
      current->stored = true;
    } else if (pc == symbols["probe_check"]) {
      current->checked = written("x10", current->check);
    } else if (pc == symbols["probe_pte"]) {
      current->pte_read = written("x11", current->pte);
    }
  }

  size_t failed = 0;
  static const char* access_names[3] = {"fetch", "load", "store"};
  for (size_t index = 0; index < expected.size(); index++) {
    std::string why;
    if (matches(expected[index], seen[index], symbols["probe_load"], symbols["probe_store"], why)) {
      continue;
    }
    failed++;
    std::printf("MISMATCH probe %zu (%s): %s\n  model %s\n  spike %s\n", index,
                access_names[expected[index].access], why.c_str(), expected[index].text.c_str(),
                describe(seen[index]).c_str());
  }
  size_t passed = expected.size() - failed;
  if (!finished) {
    std::printf("spike_check: the program did not reach its end\n");
    failed++;
  }
  std::printf("spike: %zu passed, %zu failed\n", passed, failed);
  return failed ? 1 : 0;
}

}  // namespace

int main(int argc, char** argv) {
  if (argc == 4 && !std::strcmp(argv[1], "generate")) {
    Generator generator;
    generator.build(kModeSv39);
    generator.build(kModeSv48);
    // Sv57 takes a sample of its probes, so that the run stays inside the simulator's
    // instruction limit
    generator.build(kModeSv57, kSv57ProbePercent);
    generator.write(argv[2], argv[3]);
    return 0;
  }
  if (argc == 5 && !std::strcmp(argv[1], "compare")) return compare(argv[2], argv[3], argv[4]);
  std::fprintf(stderr,
               "usage: spike_check generate CASES.S EXPECTED\n"
               "       spike_check compare EXPECTED SYMBOLS LOG\n");
  return 2;
}
