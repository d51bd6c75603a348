#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "memory.h"

namespace gcr {

enum Access { kFetch = 0, kLoad = 1, kStore = 2, kHlvx = 3 };
enum Privilege { kPrivU = 0, kPrivS = 1, kPrivM = 3 };
enum Mode { kModeBare = 0, kModeSv39 = 8, kModeSv48 = 9 };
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

inline uint64_t pte_ppn(uint64_t pte) { return (pte >> kPtePpnShift) & kPpnMask; }
inline uint64_t make_pte(uint64_t ppn, uint64_t flags) {
  return ((ppn & kPpnMask) << kPtePpnShift) | flags;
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

  std::string describe() const;
};

struct Outcome {
  bool fault = false;
  uint32_t cause = 0;
  uint64_t pa = 0;
  uint64_t gpa = 0;
  bool implicit = false;

  // side information for tests, not compared
  int status = kOk;
  int kind = kKindNone;
  bool bare = false;
  bool request_error = false;
  int size = 0;    // effective leaf level
  int s1size = 0;  // first-stage leaf level
  std::vector<uint64_t> reads;

  std::string describe() const;
};

// equality of every response field; unused fields are zero (pa on a fault,
// cause without one, gpa and implicit except on a guest-page fault)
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
// outcomes are distinct, and the first uses the first admissible value of
// every read
std::vector<Outcome> translate_all(const Request& request, const MemoryView& memory,
                                   const ModelConfig& config);

// single outcome from the current memory contents
Outcome translate(const Request& request, const MemoryView& memory, const ModelConfig& config);

}  // namespace gcr
