#pragma once

#include <cstdint>
#include <string>

#include "harness.h"
#include "registers.h"

namespace gcr {

struct ApbResult {
  bool completed = false;
  uint32_t data = 0;
  bool error = false;
  int access_cycles = 0;
  uint64_t setup = 0;  // cycle of the setup phase
  uint64_t cycle = 0;  // cycle of the completing access phase
};

// APB4 master: setup phase, then access phase until pready; the harness keeps
// running traffic in every cycle of the transfer
class ApbDriver {
 public:
  explicit ApbDriver(Harness& harness) : h(harness) {}

  ApbResult read(uint32_t address);
  ApbResult write(uint32_t address, uint32_t data, uint32_t strobe = 0xf);
  ApbResult transfer(bool write, uint32_t address, uint32_t data, uint32_t strobe);

  // idle bus, without stepping
  void release();

  Harness& h;
  int wait_limit = 16;
};

// register file seen through the driver and checked against the model
class Registers {
 public:
  explicit Registers(Harness& harness);

  // read and compare with the model
  uint32_t expect(uint32_t offset, const char* what);
  // write that the model accepts: checks PSLVERR and applies it to the model
  void write(uint32_t offset, uint32_t data, const char* what);
  // any access, PSLVERR checked against the model and accepted writes applied
  ApbResult access(bool write, uint32_t offset, uint32_t data, uint32_t strobe, const char* what);

  void set_way_mask(uint32_t domain, uint32_t mask) { write(reg_way_mask(domain), mask, "WAY_MASK"); }
  void set_l1_quota(uint32_t domain, uint32_t quota) { write(reg_l1_quota(domain), quota, "L1_QUOTA"); }
  void set_ct(uint32_t domain, bool enable, uint32_t deadline) {
    write(reg_ct_ctrl(domain), (enable ? 1u : 0u) | deadline << 16, "CT_CTRL");
  }

  // every counter of every domain against the model, after letting the last
  // events reach the counters
  void expect_counters(const char* what);
  // wait until events of the past cycles are visible to a counter read
  void settle() { h.run(kCounterSettle); }
  static constexpr int kCounterSettle = 4;
  // the model's key bits from the entropy words the harness handed over
  void sync_keys_from_entropy();

  Harness& h;
  ApbDriver apb;
  RegisterModel model;
};

RegisterParams build_point_params();

}  // namespace gcr

#include <map>
#include <set>

#include "test_support.h"

namespace gcr {

// page helpers for tests that count walk reads and L2 entries
class PagePicker {
 public:
  PagePicker(Harness& harness, World& world) : h(harness), world_(world) {}

  // a 4 KiB page in the lower half whose root-level index no earlier page of
  // the context uses, so no walk cache entry can shorten its walk
  uint64_t fresh_root(Context& context);
  // the same, limited to pages whose L2 set holds fewer than `per_set` pages
  // picked so far (bank -1: any bank)
  uint64_t fresh_root_in(Context& context, int bank, int per_set);
  // map a fresh page (two-stage: VS leaf and G leaf) with full permissions
  uint64_t mapped(Context& context, int bank = -1, int per_set = 1 << 30);

 private:
  Harness& h;
  World& world_;
  std::map<std::pair<uint64_t, uint32_t>, std::set<uint64_t>> used_roots_;
  std::map<uint32_t, int> per_set_;  // bank << 16 | set
};

constexpr uint64_t kGuestLeaf = kGood | kRwx | kPteU;

// the model's outcome of a completed request; a request that never got its
// response has none, which is recorded as a failure
const Outcome& model_outcome(Harness& h, const Completion& completion);

// expected fault record of a completed request, from the model's outcome
FaultRecord fault_record(const Completion& completion);

}  // namespace gcr
