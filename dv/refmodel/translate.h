#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "memory.h"

namespace gcr {

enum Access { kFetch = 0, kLoad = 1, kStore = 2, kHlvx = 3 };
enum Privilege { kPrivU = 0, kPrivS = 1, kPrivM = 3 };
enum Mode { kModeBare = 0, kModeSv39 = 8, kModeSv48 = 9, kModeSv57 = 10 };

// levels of a first-stage or G-stage tree, first-stage VA bits and G-stage GPA
// bits of a mode (hgatp uses the satp codes for the x4 modes)
inline int mode_levels(int mode) { return mode == kModeSv39 ? 3 : mode == kModeSv57 ? 5 : 4; }
inline int mode_va_bits(int mode) { return 12 + 9 * mode_levels(mode); }
inline int mode_gpa_bits(int mode) { return mode_va_bits(mode) + 2; }
inline bool mode_known(int mode) {
  return mode == kModeBare || mode == kModeSv39 || mode == kModeSv48 || mode == kModeSv57;
}

enum Kind { kKindS = 0, kKindVS = 1, kKindG = 2, kKindNone = 3 };
enum Status { kOk = 0, kPageFault = 1, kGuestPageFault = 2, kAccessFault = 3 };

// pte bits
constexpr uint64_t kPteV = 1ull << 0;
constexpr uint64_t kPteR = 1ull << 1;
constexpr uint64_t kPteW = 1ull << 2;
constexpr uint64_t kPteX = 1ull << 3;
constexpr uint64_t kPteU = 1ull << 4;
constexpr uint64_t kPteG = 1ull << 5;
constexpr uint64_t kPteA = 1ull << 6;
constexpr uint64_t kPteD = 1ull << 7;
constexpr uint64_t kPteN = 1ull << 63;
constexpr int kPtePpnShift = 10;
constexpr uint64_t kPpnMask = (1ull << 44) - 1;

// svnapot: a level-0 leaf with N set and ppn[3:0] of this value maps 64 KiB
constexpr uint64_t kNapotPpnMask = 0xf;
constexpr uint64_t kNapotPpn = 0x8;
constexpr uint64_t kNapotBytes = 1ull << 16;

inline uint64_t pte_ppn(uint64_t pte) { return (pte >> kPtePpnShift) & kPpnMask; }
inline uint64_t make_pte(uint64_t ppn, uint64_t flags) {
  return ((ppn & kPpnMask) << kPtePpnShift) | flags;
}

// leaf of a 64 KiB range: `ppn` is the 64 KiB aligned base, ppn[3:0] is set to 1000
inline uint64_t make_napot_pte(uint64_t ppn, uint64_t flags) {
  return make_pte((ppn & ~kNapotPpnMask) | kNapotPpn, flags | kPteN);
}

// a PTE that is a valid NAPOT leaf if met at level 0 (reserved bits, PBMT and W
// without R still fault; A, D, U and permissions are checked when it is used)
bool napot_leaf(uint64_t pte);

// page sizes in increasing order, as the RTL encodes them
enum PageSize { kSize4K = 0, kSize64K = 1, kSize2M = 2, kSize1G = 3, kSize512G = 4, kSize256T = 5 };
inline int size_of_level(int level, bool napot) {
  return level == 0 ? (napot ? kSize64K : kSize4K) : level + 1;
}
inline uint64_t size_bytes(int size) {
  static const uint64_t bytes[] = {1ull << 12, 1ull << 16, 1ull << 21,
                                   1ull << 30, 1ull << 39, 1ull << 48};
  return size >= 0 && size <= kSize256T ? bytes[size] : ~0ull;
}

struct Request {
  uint64_t va = 0;
  int access = kLoad;
  int priv = kPrivS;
  bool virt = false;
  bool sum = false;
  bool mxr = false;
  bool gmxr = false;
  uint32_t asid = 0;
  uint32_t vmid = 0;
  uint32_t domain = 0;
  int s1mode = kModeBare;
  uint64_t s1ppn = 0;
  int gmode = kModeBare;
  uint64_t gppn = 0;
  // hardware A/D update: adue for the first stage (menvcfg.ADUE when V=0,
  // henvcfg.ADUE when V=1), gadue for the G stage (menvcfg.ADUE)
  bool adue = false;
  bool gadue = false;

  std::string describe() const;
};

enum UpdateStage { kStageFirst = 0, kStageG = 1 };

// one A/D write of a translation. implicit: a G-stage leaf written for the
// implicit read or write of a VS-stage PTE
struct PteWrite {
  uint64_t address = 0;
  uint64_t old_value = 0;
  uint64_t new_value = 0;
  int stage = kStageFirst;
  bool implicit = false;

  bool operator==(const PteWrite& other) const {
    return address == other.address && old_value == other.old_value &&
           new_value == other.new_value && stage == other.stage && implicit == other.implicit;
  }
  std::string describe() const;
};

struct Outcome {
  bool fault = false;
  uint32_t cause = 0;
  uint64_t pa = 0;
  uint64_t gpa = 0;
  bool implicit = false;
  // guest-page fault from the implicit write of a VS-stage update (implicit is set too)
  bool implicit_write = false;

  // A/D writes in the order of the translation algorithm
  std::vector<PteWrite> writes;

  // side information for tests, not compared
  int status = kOk;
  int kind = kKindNone;
  bool bare = false;
  bool request_error = false;
  int size = 0;    // effective leaf level
  int s1size = 0;  // first-stage leaf level
  // a level of 0 stands for 64 KiB when its flag is set. An effective 4 KiB translation
  // whose first-stage leaf was NAPOT has s1size 0 with s1napot clear.
  bool napot = false;
  bool s1napot = false;
  std::vector<uint64_t> reads;
  // the enumeration stopped at max_paths, so outcomes may be missing
  bool truncated = false;

  int size_code() const { return size_of_level(size, napot); }
  int s1size_code() const { return size_of_level(s1size, s1napot); }

  std::string describe() const;
};

// equality of every response field; unused fields are zero (pa on a fault,
// cause without one, gpa, implicit and implicit_write except on a guest-page fault)
bool same_response(const Outcome& a, const Outcome& b);

uint32_t cause_for(int access, int status);

inline int kind_of(const Request& request) {
  if (request.priv == kPrivM) return kKindNone;
  if (!request.virt) return request.s1mode == kModeBare ? kKindNone : kKindS;
  if (request.s1mode != kModeBare) return kKindVS;
  return request.gmode == kModeBare ? kKindNone : kKindG;
}

struct ModelConfig {
  uint32_t ndomains = 16;
  size_t max_paths = 4096;
};

// every outcome that the privileged specification allows for the request,
// given every value that each read may return (old or new table contents);
// outcomes are distinct in their response or writes, and the first uses the
// first admissible value of every read. A level-0 leaf may also come from any
// other PTE of its 64 KiB group that is a valid NAPOT leaf (Svnapot), with
// ppn[3:0] from the page being translated, but only where it needs no A/D
// update: an update always follows a walk of the page's own PTE. A PTE that
// the translation has written reads back as written for the rest of it.
std::vector<Outcome> translate_all(const Request& request, const MemoryView& memory,
                                   const ModelConfig& config);

// single outcome from the current memory contents
Outcome translate(const Request& request, const MemoryView& memory, const ModelConfig& config);

// the A/D writes that the translation makes from the memory as it is now (the
// first admissible value of every read; a SparseMemory gives its current
// contents), so the first element is the next write. Once that write has
// landed, the rest follow from calling again on the updated memory.
std::vector<PteWrite> next_writes(const Request& request, const MemoryView& memory,
                                  const ModelConfig& config);

// the next write of next_writes goes to `address` and stores `value`
bool write_allowed(const Request& request, const MemoryView& memory, const ModelConfig& config,
                   uint64_t address, uint64_t value);

}  // namespace gcr
