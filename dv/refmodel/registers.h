#pragma once

#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "../../sw/gcr_regs.h"

namespace gcr {

// register offsets from the software header; the assertions below hold it to
// the register map of the interface specification
constexpr uint32_t kRegId = GCR_REG_ID;
constexpr uint32_t kRegParam0 = GCR_REG_PARAM0;
constexpr uint32_t kRegParam1 = GCR_REG_PARAM1;
constexpr uint32_t kRegParam2 = GCR_REG_PARAM2;
constexpr uint32_t kRegIrqEn = GCR_REG_IRQ_EN;
constexpr uint32_t kRegFqStatus = GCR_REG_FQ_STATUS;
constexpr uint32_t kRegFqPop = GCR_REG_FQ_POP;
constexpr uint32_t kRegFqInfo = GCR_REG_FQ_INFO;
constexpr uint32_t kRegFqVaLo = GCR_REG_FQ_VA_LO;
constexpr uint32_t kRegFqVaHi = GCR_REG_FQ_VA_HI;
constexpr uint32_t kRegFqGpaLo = GCR_REG_FQ_GPA_LO;
constexpr uint32_t kRegFqGpaHi = GCR_REG_FQ_GPA_HI;
constexpr uint32_t kRegVersion = GCR_REG_VERSION;
constexpr uint32_t kRegFeatures = GCR_REG_FEATURES;
constexpr uint32_t kRegKeyStatus = GCR_REG_KEY_STATUS;
constexpr uint32_t kRegRekey = GCR_REG_REKEY;
constexpr uint32_t kIdValue = GCR_ID_VALUE;

constexpr uint32_t reg_way_mask(uint32_t domain) { return GCR_REG_WAY_MASK(domain); }
constexpr uint32_t reg_l1_quota(uint32_t domain) { return GCR_REG_L1_QUOTA(domain); }
constexpr uint32_t reg_ct_ctrl(uint32_t domain) { return GCR_REG_CT_CTRL(domain); }
constexpr uint32_t reg_count(uint32_t domain, uint32_t kind) { return GCR_REG_COUNT(domain, kind); }

// counter kinds
enum CounterKind {
  kCountLookup = GCR_CNT_LOOKUP,
  kCountL2Hit = GCR_CNT_HIT,
  kCountWalk = GCR_CNT_WALK,
  kCountPteRead = GCR_CNT_PTE,
  kCountRetry = GCR_CNT_RETRY,
  kCountFillDropped = GCR_CNT_DROP,
  kCountWalkFault = GCR_CNT_WFAULT,
  kCountOverrun = GCR_CNT_OVERRUN,
  kCountFence = GCR_CNT_FENCE,
  kCountAdWrite = GCR_CNT_ADWRITE,
  kCountAdRetry = GCR_CNT_ADRETRY,
  kCounterKinds = GCR_NCOUNTERS
};

// map
static_assert(kRegId == 0x000 && kRegParam0 == 0x004 && kRegParam1 == 0x008 && kRegParam2 == 0x00c,
              "identity registers");
static_assert(kRegIrqEn == 0x010 && kRegFqStatus == 0x014 && kRegFqPop == 0x018 &&
                  kRegFqInfo == 0x01c && kRegFqVaLo == 0x020 && kRegFqVaHi == 0x024 &&
                  kRegFqGpaLo == 0x028 && kRegFqGpaHi == 0x02c,
              "fault queue registers");
static_assert(kRegKeyStatus == 0x040 && kRegRekey == 0x044, "key registers");
static_assert(kIdValue == 0x47435442, "ID value");
static_assert(kRegVersion == 0x030 && kRegFeatures == 0x034, "release registers");
static_assert(reg_way_mask(0) == 0x100 && reg_way_mask(15) == 0x1f0 && reg_l1_quota(3) == 0x134 &&
                  reg_ct_ctrl(7) == 0x178,
              "per-domain registers at 0x100 + 16d");
static_assert(reg_count(0, 0) == 0x400 && reg_count(1, 8) == 0x460 && reg_count(15, 3) == 0x7cc &&
                  reg_count(2, 10) == 0x4a8,
              "counters at 0x400 + 64d + 4k");
static_assert(kCountLookup == 0 && kCountL2Hit == 1 && kCountWalk == 2 && kCountPteRead == 3 &&
                  kCountRetry == 4 && kCountFillDropped == 5 && kCountWalkFault == 6 &&
                  kCountOverrun == 7 && kCountFence == 8 && kCountAdWrite == 9 &&
                  kCountAdRetry == 10 && kCounterKinds == 11,
              "counter codes");
static_assert(GCR_FQ_DEPTH == 16, "fault queue depth");

// fields
constexpr uint32_t field(uint32_t value, uint32_t shift, uint32_t mask) {
  return (value << shift) & mask;
}
static_assert(field(~0u, GCR_PARAM0_NCORES_SHIFT, GCR_PARAM0_NCORES_MASK) == 0x1fu &&
                  field(~0u, GCR_PARAM0_NDOMAINS_SHIFT, GCR_PARAM0_NDOMAINS_MASK) == 0x1fu << 8 &&
                  field(~0u, GCR_PARAM0_NWALKERS_SHIFT, GCR_PARAM0_NWALKERS_MASK) == 0xfu << 16 &&
                  field(~0u, GCR_PARAM0_L1_ENTRIES_SHIFT, GCR_PARAM0_L1_ENTRIES_MASK) == 0x7fu << 24,
              "PARAM0 fields");
static_assert(field(~0u, GCR_PARAM1_L2_ENTRIES_SHIFT, GCR_PARAM1_L2_ENTRIES_MASK) == 0x3fffu &&
                  field(~0u, GCR_PARAM1_L2_WAYS_SHIFT, GCR_PARAM1_L2_WAYS_MASK) == 0x1fu << 16,
              "PARAM1 fields");
static_assert(field(~0u, GCR_PARAM2_SP_ENTRIES_SHIFT, GCR_PARAM2_SP_ENTRIES_MASK) == 0xffu &&
                  field(~0u, GCR_PARAM2_PWC_ENTRIES_SHIFT, GCR_PARAM2_PWC_ENTRIES_MASK) == 0x7fu << 16,
              "PARAM2 fields");
static_assert(GCR_IRQ_EN_FQ_MASK == 1u && GCR_FQ_POP_POP_MASK == 1u, "single-bit controls");
static_assert(field(~0u, GCR_FQ_STATUS_COUNT_SHIFT, GCR_FQ_STATUS_COUNT_MASK) == 0x1fu &&
                  field(~0u, GCR_FQ_STATUS_OVERFLOW_SHIFT, GCR_FQ_STATUS_OVERFLOW_MASK) == 0xffffu << 16,
              "FQ_STATUS fields");
static_assert(field(~0u, GCR_FQ_INFO_CORE_SHIFT, GCR_FQ_INFO_CORE_MASK) == 0xfu &&
                  field(~0u, GCR_FQ_INFO_DOMAIN_SHIFT, GCR_FQ_INFO_DOMAIN_MASK) == 0xfu << 4 &&
                  field(~0u, GCR_FQ_INFO_CAUSE_SHIFT, GCR_FQ_INFO_CAUSE_MASK) == 0x1fu << 8 &&
                  field(~0u, GCR_FQ_INFO_IMPLICIT_SHIFT, GCR_FQ_INFO_IMPLICIT_MASK) == 1u << 13,
              "FQ_INFO fields");
static_assert(GCR_FQ_GPA_HI_GPA_MASK == ~0u && GCR_FQ_VA_HI_VA_MASK == ~0u,
              "record address fields: GPA and VA bits 63:32 in the HI registers");
static_assert(field(~0u, GCR_KEY_STATUS_VALID_SHIFT, GCR_KEY_STATUS_VALID_MASK) == 0xffffu &&
                  field(~0u, GCR_KEY_STATUS_PENDING_SHIFT, GCR_KEY_STATUS_PENDING_MASK) == 0xffffu << 16 &&
                  GCR_REKEY_DOMAIN_MASK == 0xfu,
              "key fields");
static_assert(GCR_L1_QUOTA_QUOTA_MASK == 0x7fu &&
                  field(~0u, GCR_CT_CTRL_ENABLE_SHIFT, GCR_CT_CTRL_ENABLE_MASK) == 1u &&
                  field(~0u, GCR_CT_CTRL_DEADLINE_SHIFT, GCR_CT_CTRL_DEADLINE_MASK) == 0xffffu << 16,
              "policy fields");

// release 1.4; FEATURES has Svnapot, Svadu, Sv57 and Svinval
constexpr uint32_t kVersionMajor = 1;
constexpr uint32_t kVersionMinor = 4;
constexpr uint32_t kVersionValue = field(kVersionMajor, GCR_VERSION_MAJOR_SHIFT, GCR_VERSION_MAJOR_MASK) |
                                   field(kVersionMinor, GCR_VERSION_MINOR_SHIFT, GCR_VERSION_MINOR_MASK);
constexpr uint32_t kFeaturesValue = field(1, GCR_FEATURES_SVNAPOT_SHIFT, GCR_FEATURES_SVNAPOT_MASK) |
                                    field(1, GCR_FEATURES_SVADU_SHIFT, GCR_FEATURES_SVADU_MASK) |
                                    field(1, GCR_FEATURES_SV57_SHIFT, GCR_FEATURES_SV57_MASK) |
                                    field(1, GCR_FEATURES_SVINVAL_SHIFT, GCR_FEATURES_SVINVAL_MASK);
static_assert(kVersionValue == 0x00000104 && kVersionValue == GCR_VERSION_VALUE, "VERSION of release 1.4");
static_assert(kFeaturesValue == 0x0000000f && GCR_FEATURES_SVNAPOT == 1u && GCR_FEATURES_SVADU == 2u &&
                  GCR_FEATURES_SV57 == 4u && GCR_FEATURES_SVINVAL == 8u,
              "FEATURES: Svnapot in bit 0, Svadu in bit 1, Sv57 in bit 2, Svinval in bit 3");

const char* counter_name(int kind);

constexpr int kFaultQueueDepth = GCR_FQ_DEPTH;
constexpr int kMaxDomains = 16;

struct RegisterParams {
  int ncores = 8;
  int l1_entries = 32;
  int l2_entries = 2048;
  int l2_ways = 8;
  int nwalkers = 6;
  int ndomains = 16;
  int sp_entries = 128;
  int pwc_entries = 64;
};

enum class RegAccess { ReadOnly, ReadWrite, WriteOnly };

// one mapped register
struct RegisterInfo {
  std::string name;
  uint32_t offset = 0;
  RegAccess access = RegAccess::ReadOnly;
  int domain = -1;
  int counter = -1;
  uint32_t reset = 0;     // read value after reset (RW and constant RO registers)
  uint32_t writable = 0;  // bits kept by a write (RW)
  bool constant = false;  // RO with a fixed value
};

// a walk fault as the fault queue records it
struct FaultRecord {
  uint32_t core = 0;
  uint32_t domain = 0;
  uint32_t cause = 0;
  bool implicit = false;
  uint64_t va = 0;
  uint64_t gpa = 0;

  uint32_t info() const {
    return field(core, GCR_FQ_INFO_CORE_SHIFT, GCR_FQ_INFO_CORE_MASK) |
           field(domain, GCR_FQ_INFO_DOMAIN_SHIFT, GCR_FQ_INFO_DOMAIN_MASK) |
           field(cause, GCR_FQ_INFO_CAUSE_SHIFT, GCR_FQ_INFO_CAUSE_MASK) |
           field(implicit ? 1u : 0u, GCR_FQ_INFO_IMPLICIT_SHIFT, GCR_FQ_INFO_IMPLICIT_MASK);
  }
  bool operator==(const FaultRecord& other) const {
    return core == other.core && domain == other.domain && cause == other.cause &&
           implicit == other.implicit && va == other.va && gpa == other.gpa;
  }
  std::string describe() const;
};

// transaction-level model of the register file: decode, reset values, RW
// state, fault queue and counters
class RegisterModel {
 public:
  explicit RegisterModel(const RegisterParams& params);

  const RegisterParams& params() const { return params_; }
  const std::vector<RegisterInfo>& map() const { return map_; }

  // decode; null for an unmapped offset, including a per-domain register or
  // counter of a domain at or above NDOMAINS
  const RegisterInfo* find(uint32_t offset) const;

  // PSLVERR of an access (strobes and data only matter for writes)
  bool error(bool write, uint32_t offset, uint32_t strobe, uint32_t data = 0) const;

  // read value of every readable register from the model state
  uint32_t read(uint32_t offset) const;

  // accepted write (no error); WO side effects are applied by the caller's
  // model of them: pop and rekey are exposed separately
  void write(uint32_t offset, uint32_t data);

  void reset();

  uint32_t param0() const;
  uint32_t param1() const;
  uint32_t param2() const;

  // policy as written
  uint32_t way_mask(int domain) const { return way_mask_[domain]; }
  uint32_t l1_quota(int domain) const;  // effective quota
  bool ct_enabled(int domain) const { return ct_ctrl_[domain] & 1; }
  uint32_t ct_deadline(int domain) const { return ct_ctrl_[domain] >> 16; }
  bool irq_enabled() const { return irq_en_ & 1; }

  // fault queue
  void record_fault(const FaultRecord& record);
  void pop_fault();
  size_t fault_count() const { return queue_.size(); }
  uint32_t faults_dropped() const { return dropped_; }
  const std::deque<FaultRecord>& faults() const { return queue_; }
  bool irq() const { return irq_enabled() && !queue_.empty(); }

  // counters, wrapping at 32 bits
  void count(int domain, int kind, uint64_t amount = 1);
  uint32_t counter(int domain, int kind) const { return counters_[domain][kind]; }

  // keys: valid and rekey pending bits
  uint32_t key_valid = 0;
  uint32_t rekey_pending = 0;

 private:
  void add(const RegisterInfo& info);

  RegisterParams params_;
  std::vector<RegisterInfo> map_;
  uint32_t irq_en_ = 0;
  uint32_t way_mask_[kMaxDomains] = {};
  uint32_t l1_quota_[kMaxDomains] = {};
  uint32_t ct_ctrl_[kMaxDomains] = {};
  std::deque<FaultRecord> queue_;
  uint32_t dropped_ = 0;
  uint32_t counters_[kMaxDomains][kCounterKinds] = {};
};

}  // namespace gcr
