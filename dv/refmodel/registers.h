#pragma once

#include <cstdint>
#include <deque>
#include <string>
#include <vector>

namespace gcr {

// register offsets and fields of the APB register file
constexpr uint32_t kRegId = 0x000;
constexpr uint32_t kRegParam0 = 0x004;
constexpr uint32_t kRegParam1 = 0x008;
constexpr uint32_t kRegParam2 = 0x00c;
constexpr uint32_t kRegIrqEn = 0x010;
constexpr uint32_t kRegFqStatus = 0x014;
constexpr uint32_t kRegFqPop = 0x018;
constexpr uint32_t kRegFqInfo = 0x01c;
constexpr uint32_t kRegFqVaLo = 0x020;
constexpr uint32_t kRegFqVaHi = 0x024;
constexpr uint32_t kRegFqGpaLo = 0x028;
constexpr uint32_t kRegFqGpaHi = 0x02c;
constexpr uint32_t kRegKeyStatus = 0x040;
constexpr uint32_t kRegRekey = 0x044;
constexpr uint32_t kIdValue = 0x47435442;

constexpr uint32_t reg_way_mask(uint32_t domain) { return 0x100 + 16 * domain; }
constexpr uint32_t reg_l1_quota(uint32_t domain) { return 0x104 + 16 * domain; }
constexpr uint32_t reg_ct_ctrl(uint32_t domain) { return 0x108 + 16 * domain; }
constexpr uint32_t reg_count(uint32_t domain, uint32_t kind) { return 0x400 + 64 * domain + 4 * kind; }

// counter kinds
enum CounterKind {
  kCountLookup = 0,
  kCountL2Hit = 1,
  kCountWalk = 2,
  kCountPteRead = 3,
  kCountRetry = 4,
  kCountFillDropped = 5,
  kCountWalkFault = 6,
  kCountOverrun = 7,
  kCountFence = 8,
  kCounterKinds = 9
};

const char* counter_name(int kind);

constexpr int kFaultQueueDepth = 16;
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
    return (core & 0xf) | (domain & 0xf) << 4 | (cause & 0x1f) << 8 | (implicit ? 1u : 0u) << 13;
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

  // PSLVERR of an access (strobes only matter for writes)
  bool error(bool write, uint32_t offset, uint32_t strobe) const;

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
