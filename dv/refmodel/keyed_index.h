#pragma once

#include <cstdint>

namespace gcr {

// 192-bit domain key: w0 first entropy word drawn, w1 second, p third
struct DomainKey {
  uint64_t w0 = 0;
  uint64_t w1 = 0;
  uint64_t p = 0;
};

// page number bits of the state, address bits 58:12; the VMID sits above them
constexpr int kKeyedPageBits = 47;

struct BankSet {
  uint32_t bank = 0;
  uint32_t set = 0;
};

// 11 fold bits of the keyed index for a VPN and the VMID input (0 for V=0)
uint32_t keyed_fold(const DomainKey& key, uint64_t vpn, uint32_t vmid);

// state after both rounds, before the fold
uint64_t keyed_state(const DomainKey& key, uint64_t vpn, uint32_t vmid);

inline BankSet keyed_bank_set(const DomainKey& key, uint64_t vpn, uint32_t vmid, int set_bits) {
  uint32_t fold = keyed_fold(key, vpn, vmid);
  BankSet result;
  result.bank = fold & 3;
  result.set = (fold >> 2) & ((1u << set_bits) - 1);
  return result;
}

}  // namespace gcr
