#include "keyed_index.h"

namespace gcr {

namespace {

const uint8_t kSbox[16] = {0xC, 0x5, 0x6, 0xB, 0x9, 0x0, 0xA, 0xD,
                           0x3, 0xE, 0xF, 0x8, 0x4, 0x7, 0x1, 0x2};

uint64_t substitute(uint64_t value) {
  uint64_t out = 0;
  for (int nibble = 0; nibble < 16; nibble++) {
    out |= (uint64_t)kSbox[(value >> (4 * nibble)) & 0xf] << (4 * nibble);
  }
  return out;
}

// six butterfly stages, pair p of stage g swapped when its key bit is set
uint64_t permute(uint64_t value, uint64_t p, int round) {
  for (int stage = 0; stage < 6; stage++) {
    int distance = 1 << stage;
    int pair = 0;
    for (int low = 0; low < 64; low++) {
      if (low & distance) continue;
      int key_bit = (11 * (6 * round + stage) + pair) % 64;
      pair++;
      if (!((p >> key_bit) & 1)) continue;
      uint64_t a = (value >> low) & 1;
      uint64_t b = (value >> (low + distance)) & 1;
      if (a != b) value ^= (1ull << low) | (1ull << (low + distance));
    }
  }
  return value;
}

}  // namespace

uint64_t keyed_state(const DomainKey& key, uint64_t vpn, uint32_t vmid) {
  uint64_t page = vpn & ((1ull << kKeyedPageBits) - 1);
  uint64_t x = ((uint64_t)(vmid & 0x3fff) << kKeyedPageBits) | page;
  for (int round = 0; round < 2; round++) {
    x ^= round == 0 ? key.w0 : key.w1;
    x = substitute(x);
    x = permute(x, key.p, round);
  }
  return x;
}

uint32_t keyed_fold(const DomainKey& key, uint64_t vpn, uint32_t vmid) {
  uint64_t x = keyed_state(key, vpn, vmid);
  uint32_t fold = 0;
  for (int j = 0; j < 64; j++) {
    if ((x >> j) & 1) fold ^= 1u << (j % 11);
  }
  return fold;
}

}  // namespace gcr
