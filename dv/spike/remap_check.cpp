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

#include "fence.h"
#include "page_tables.h"
#include "translate.h"

using namespace gcr;

namespace {

// physical map, shared with the simulator's memory option and the linker script
constexpr uint64_t kTablePool = 0x81000;
constexpr uint64_t kTablePages = 8192;
constexpr uint64_t kLowFirst = 0x84000;
constexpr uint64_t kLowEnd = 0x100000;
constexpr uint64_t kHighFirst = 0xf0000000000ull;
constexpr uint64_t kHighPages = 1ull << 28;
// the program, its batch list and the tables sit in the first of these
constexpr uint64_t kIdentityFirst = 0x80000000ull;
constexpr uint64_t kIdentityEnd = 0x100000000ull;

constexpr uint64_t kSeed = 0x5eed51a7a10001ull;
constexpr int kBatchesPerMode = 40;
constexpr int kMostEntries = 6;

// sinval.vma operands: both registers, address only, ASID only, neither
enum Variant { kAddressAsid = 0, kAddressOnly = 1, kAsidOnly = 2, kNeither = 3 };

uint64_t page_bytes(int level) { return 1ull << (12 + 9 * level); }

uint64_t satp_of(int mode, uint32_t asid, uint64_t root) {
  return ((uint64_t)mode << 60) | ((uint64_t)asid << 44) | root;
}

struct Entry {
  uint64_t va = 0;  // the address loaded
  int level = 0;
  bool global = false;
  uint64_t pte_address = 0;
  uint64_t new_pte = 0;
  int variant = kNeither;
  uint64_t old_word = 0;
  uint64_t new_word = 0;
  std::string text;
};

struct Batch {
  int mode = kModeSv39;
  uint32_t asid = 0;
  uint64_t root = 0;
  std::vector<Entry> entries;
};

class Generator {
 public:
  Generator() : random_(kSeed), builder_(memory_, kTablePool, kTablePages) {}

  void build(int mode) {
    for (int n = 0; n < kBatchesPerMode; n++) {
      Batch batch;
      batch.mode = mode;
      batch.asid = 1 + (uint32_t)pick(0xffff);
      Space space = builder_.new_space(mode, false);
      batch.root = space.root;
      // the program, the tables and the batch list, reached from S mode
      for (uint64_t pa = kIdentityFirst; pa < kIdentityEnd; pa += page_bytes(2)) {
        builder_.map(space, pa, 2, pa >> 12, kLeafFlags | kPteR | kPteW | kPteX | kPteG);
      }
      int count = 1 + (int)pick(kMostEntries);
      for (int k = 0; k < count; k++) {
        Entry entry;
        // the backed high region holds two 512 GiB frames and no whole 256 TiB one
        int largest = std::min(mode_levels(mode) - 1, 3);
        entry.level = pick(4) == 0 ? 1 + (int)pick(largest) : 0;
        entry.global = pick(4) == 0;
        uint64_t base = free_va(space, entry.level);
        uint64_t flags = kLeafFlags | kPteR | kPteW | (entry.global ? kPteG : 0);
        uint64_t ppn = random_ppn(entry.level);
        uint64_t moved = ppn;
        while (moved == ppn) moved = random_ppn(entry.level);
        builder_.map(space, base, entry.level, ppn, flags);
        entry.pte_address = builder_.pte_address(space, base, entry.level, false);
        entry.new_pte = make_pte(moved, flags);
        entry.va = base + pick(page_bytes(std::min(entry.level, 2)) / 8) * 8;
        batch.entries.push_back(entry);
      }
      batches_.push_back(batch);
    }
  }

  // the initial image, then each batch: translations before, the rewrite, the
  // invalidation operands and the translations after
  void write(const char* assembly_path, const char* expected_path) {
    std::vector<std::pair<uint64_t, uint64_t>> image;
    for (uint64_t page = kTablePool; page < kTablePool + kTablePages; page++) {
      if (!memory_.is_table_page(page)) continue;
      for (uint64_t word = 0; word < 512; word++) {
        uint64_t address = (page << 12) + word * 8;
        uint64_t value = memory_.read(address);
        if (value) image.emplace_back(address, value);
      }
    }

    for (Batch& batch : batches_) {
      for (Entry& entry : batch.entries) entry.old_word = word_at(batch, entry);
      for (Entry& entry : batch.entries) memory_.write(entry.pte_address, entry.new_pte);
      for (Entry& entry : batch.entries) {
        entry.new_word = word_at(batch, entry);
        entry.variant = covering_variant(batch, entry);
      }
    }

    FILE* assembly = std::fopen(assembly_path, "w");
    FILE* expected = std::fopen(expected_path, "w");
    if (!assembly || !expected) {
      std::perror("remap_check");
      std::exit(2);
    }
    std::fprintf(assembly, "  .section .rodata.cases, \"a\"\n  .balign 8\n");
    std::fprintf(assembly, "  .globl image_begin\nimage_begin:\n");
    for (const auto& word : image) {
      std::fprintf(assembly, "  .dword 0x%" PRIx64 ", 0x%" PRIx64 "\n", word.first, word.second);
    }
    for (const auto& entry : data_) {
      std::fprintf(assembly, "  .dword 0x%" PRIx64 ", 0x%" PRIx64 "\n", entry.first, entry.second);
    }
    std::fprintf(assembly, "  .globl image_end\nimage_end:\n");
    std::fprintf(assembly, "  .globl batch_list\nbatch_list:\n");
    for (size_t b = 0; b < batches_.size(); b++) {
      const Batch& batch = batches_[b];
      std::fprintf(assembly, "  .dword 0x%" PRIx64 ", %zu\n",
                   satp_of(batch.mode, batch.asid, batch.root), batch.entries.size());
      for (size_t k = 0; k < batch.entries.size(); k++) {
        const Entry& entry = batch.entries[k];
        std::fprintf(assembly,
                     "  .dword 0x%" PRIx64 ", 0x%" PRIx64 ", 0x%" PRIx64 ", 0x%" PRIx64
                     ", 0x%x, %d\n",
                     entry.va, entry.pte_address, entry.new_pte, entry.va, batch.asid,
                     entry.variant);
        std::fprintf(expected, "%zu %zu %" PRIx64 " %" PRIx64 " | %s\n", b, k, entry.old_word,
                     entry.new_word, entry.text.c_str());
      }
    }
    std::fprintf(assembly, "  .globl batch_list_end\nbatch_list_end:\n");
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

  // a page whose slot is still empty, with no leaf above it
  uint64_t free_va(const Space& space, int level) {
    for (;;) {
      uint64_t va = random_va(space.mode, level);
      uint64_t slot = builder_.pte_address(space, va, level);
      if (slot && !memory_.read(slot)) return va;
    }
  }

  uint64_t random_ppn(int level) {
    uint64_t align = 1ull << (9 * level);
    bool high = level >= 2 || pick(2);
    uint64_t first = high ? kHighFirst : kLowFirst;
    uint64_t count = high ? kHighPages : kLowEnd - kLowFirst;
    return first + pick(count / align) * align;
  }

  Request request(const Batch& batch, const Entry& entry) const {
    Request r;
    r.va = entry.va;
    r.access = kLoad;
    r.priv = kPrivS;
    r.asid = batch.asid;
    r.s1mode = batch.mode;
    r.s1ppn = batch.root;
    return r;
  }

  // the model's translation, and the word the load finds there
  uint64_t word_at(const Batch& batch, Entry& entry) {
    Request r = request(batch, entry);
    Outcome outcome = translate(r, memory_, config_);
    if (outcome.fault) {
      std::fprintf(stderr, "remap_check: %s faults: %s\n", r.describe().c_str(),
                   outcome.describe().c_str());
      std::exit(2);
    }
    uint64_t pa = outcome.pa & ~7ull;
    data_.emplace(pa, pa);
    entry.text += r.describe() + " -> " + outcome.describe() + "; ";
    return data_[pa];
  }

  // operands of a sinval.vma that the model says retires the page: a global
  // page keeps its translation under an ASID
  int covering_variant(const Batch& batch, const Entry& entry) {
    PteScope scope;
    scope.kind = kKindS;
    scope.asid = batch.asid;
    scope.global = entry.global;
    scope.first = entry.va & ~(page_bytes(entry.level) - 1);
    scope.last = scope.first + page_bytes(entry.level) - 1;
    for (int tries = 0; tries < 64; tries++) {
      int variant = (int)pick(4);
      Fence fence;
      fence.type = kSfenceVma;
      fence.address = entry.va;
      fence.address_valid = variant == kAddressAsid || variant == kAddressOnly;
      fence.asid = batch.asid;
      fence.asid_valid = variant == kAddressAsid || variant == kAsidOnly;
      if (fence_retires(fence, scope)) return variant;
    }
    std::fprintf(stderr, "remap_check: no sinval.vma retires %" PRIx64 "\n", entry.va);
    std::exit(2);
  }

  std::mt19937_64 random_;
  SparseMemory memory_;
  TableBuilder builder_;
  ModelConfig config_;
  std::vector<Batch> batches_;
  std::map<uint64_t, uint64_t> data_;
};

struct Expected {
  size_t batch = 0;
  size_t entry = 0;
  uint64_t old_word = 0;
  uint64_t new_word = 0;
  std::string text;
};

int compare(const char* expected_path, const char* symbols_path, const char* log_path) {
  std::map<std::string, uint64_t> symbols;
  std::ifstream symbol_file(symbols_path);
  std::string line;
  while (std::getline(symbol_file, line)) {
    std::istringstream fields(line);
    std::string address, type, name;
    if (fields >> address >> type >> name) symbols[name] = std::stoull(address, nullptr, 16);
  }
  for (const char* name : {"remap_batch", "remap_before", "remap_after", "finish"}) {
    if (!symbols.count(name)) {
      std::printf("remap_check: symbol %s missing\n", name);
      return 1;
    }
  }

  std::vector<std::vector<Expected>> expected;
  std::ifstream expected_file(expected_path);
  while (std::getline(expected_file, line)) {
    Expected e;
    std::istringstream fields(line);
    fields >> e.batch >> e.entry >> std::hex >> e.old_word >> e.new_word;
    if (!fields || e.batch > expected.size() || (e.batch == expected.size()) != (e.entry == 0)) {
      std::printf("remap_check: bad expectation line: %s\n", line.c_str());
      return 1;
    }
    if (e.batch == expected.size()) expected.emplace_back();
    e.text = line.substr(line.find('|') + 2);
    expected[e.batch].push_back(e);
  }
  if (expected.empty()) {
    std::printf("remap_check: no batches\n");
    return 1;
  }

  // loaded values per batch, in program order, and traps other than the batch's ecall
  std::vector<std::vector<uint64_t>> before(expected.size()), after(expected.size());
  std::vector<std::string> traps(expected.size());
  int batch = -1;
  bool finished = false;
  std::ifstream log(log_path);
  while (std::getline(log, line)) {
    size_t colon = line.find(": ");
    if (line.compare(0, 4, "core") || colon == std::string::npos) continue;
    std::istringstream fields(line.substr(colon + 2));
    std::string first;
    if (!(fields >> first)) continue;
    if (first == "exception") {
      std::string name;
      fields >> name;
      if (name != "trap_supervisor_ecall,") {
        if (batch >= 0 && batch < (int)traps.size()) traps[batch] += line + "; ";
        else std::printf("remap_check: trap outside a batch: %s\n", line.c_str());
      }
      continue;
    }
    if (first.size() != 1 || !std::isdigit((unsigned char)first[0])) continue;
    std::string pc_text, encoding;
    fields >> pc_text >> encoding;
    uint64_t pc = std::stoull(pc_text, nullptr, 16);
    if (pc == symbols["finish"]) finished = true;
    if (pc == symbols["remap_batch"]) {
      batch++;
      continue;
    }
    if (pc != symbols["remap_before"] && pc != symbols["remap_after"]) continue;
    std::string name, value;
    uint64_t data = 0;
    bool written = false;
    while (fields >> name >> value) {
      if (name == "x11") {
        data = std::stoull(value, nullptr, 16);
        written = true;
      }
    }
    if (batch < 0 || batch >= (int)expected.size() || !written) {
      std::printf("remap_check: unexpected load in the log: %s\n", line.c_str());
      return 1;
    }
    (pc == symbols["remap_before"] ? before : after)[batch].push_back(data);
  }

  size_t passed = 0, failed = 0;
  for (size_t b = 0; b < expected.size(); b++) {
    if (!traps[b].empty()) {
      std::printf("MISMATCH batch %zu: %s\n", b, traps[b].c_str());
    }
    for (size_t k = 0; k < expected[b].size(); k++) {
      const Expected& e = expected[b][k];
      bool have_before = k < before[b].size();
      bool have_after = k < after[b].size();
      if (traps[b].empty() && have_before && have_after && before[b][k] == e.old_word &&
          after[b][k] == e.new_word) {
        passed++;
        continue;
      }
      failed++;
      char seen_before[24] = "none", seen_after[24] = "none";
      if (have_before) std::snprintf(seen_before, sizeof(seen_before), "%016" PRIx64, before[b][k]);
      if (have_after) std::snprintf(seen_after, sizeof(seen_after), "%016" PRIx64, after[b][k]);
      std::printf("MISMATCH batch %zu entry %zu: before %s (model %016" PRIx64
                  "), after the invalidation %s (model %016" PRIx64 ")\n  model %s\n",
                  b, k, seen_before, e.old_word, seen_after, e.new_word, e.text.c_str());
    }
  }
  if (!finished) {
    std::printf("remap_check: the program did not reach its end\n");
    failed++;
  }
  std::printf("spike remap: %zu passed, %zu failed\n", passed, failed);
  return failed ? 1 : 0;
}

}  // namespace

int main(int argc, char** argv) {
  if (argc == 4 && !std::strcmp(argv[1], "generate")) {
    Generator generator;
    generator.build(kModeSv39);
    generator.build(kModeSv48);
    generator.build(kModeSv57);
    generator.write(argv[2], argv[3]);
    return 0;
  }
  if (argc == 5 && !std::strcmp(argv[1], "compare")) return compare(argv[2], argv[3], argv[4]);
  std::fprintf(stderr,
               "usage: remap_check generate CASES.S EXPECTED\n"
               "       remap_check compare EXPECTED SYMBOLS LOG\n");
  return 2;
}
