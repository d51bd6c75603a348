#pragma once

// build point, given to the C++ compiler with the same values as the -G options

#ifndef GCR_NCORES
#define GCR_NCORES 8
#endif
#ifndef GCR_L1_ENTRIES
#define GCR_L1_ENTRIES 32
#endif
#ifndef GCR_L2_ENTRIES
#define GCR_L2_ENTRIES 2048
#endif
#ifndef GCR_L2_WAYS
#define GCR_L2_WAYS 8
#endif
#ifndef GCR_NWALKERS
#define GCR_NWALKERS 6
#endif
#ifndef GCR_NDOMAINS
#define GCR_NDOMAINS 16
#endif
#ifndef GCR_SP_ENTRIES
#define GCR_SP_ENTRIES 128
#endif
#ifndef GCR_PWC_ENTRIES
#define GCR_PWC_ENTRIES 64
#endif

namespace gcr {

struct BuildPoint {
  static constexpr int ncores = GCR_NCORES;
  static constexpr int l1_entries = GCR_L1_ENTRIES;
  static constexpr int l2_entries = GCR_L2_ENTRIES;
  static constexpr int l2_ways = GCR_L2_WAYS;
  static constexpr int nwalkers = GCR_NWALKERS;
  static constexpr int ndomains = GCR_NDOMAINS;
  static constexpr int sp_entries = GCR_SP_ENTRIES;
  static constexpr int pwc_entries = GCR_PWC_ENTRIES;
  static constexpr int sets_per_bank = l2_entries / l2_ways / 4;
  static constexpr int set_bits() {
    int bits = 0;
    while ((1 << bits) < sets_per_bank) bits++;
    return bits;
  }
  static constexpr bool is_default() {
    return ncores == 8 && l1_entries == 32 && l2_entries == 2048 && l2_ways == 8 &&
           nwalkers == 6 && ndomains == 16 && sp_entries == 128 && pwc_entries == 64;
  }
};

}  // namespace gcr
