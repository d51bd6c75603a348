#include "registers.h"

#include <cstdio>

namespace gcr {

const char* counter_name(int kind) {
  static const char* names[kCounterKinds] = {"lookups",      "L2 hits",     "walks",
                                             "PTE reads",    "retries",     "fills dropped",
                                             "walk faults",  "CT overruns", "fences",
                                             "A/D writes",   "A/D retries"};
  return kind >= 0 && kind < kCounterKinds ? names[kind] : "?";
}

std::string FaultRecord::describe() const {
  char text[160];
  std::snprintf(text, sizeof(text), "core %u domain %u cause %u implicit %d va %016llx gpa %016llx",
                core, domain, cause, implicit ? 1 : 0, (unsigned long long)va,
                (unsigned long long)gpa);
  return text;
}

RegisterModel::RegisterModel(const RegisterParams& params) : params_(params) {
  auto fixed = [&](const char* name, uint32_t offset, uint32_t value) {
    RegisterInfo info;
    info.name = name;
    info.offset = offset;
    info.reset = value;
    info.constant = true;
    add(info);
  };
  auto status = [&](const char* name, uint32_t offset) {
    RegisterInfo info;
    info.name = name;
    info.offset = offset;
    add(info);
  };
  auto command = [&](const char* name, uint32_t offset) {
    RegisterInfo info;
    info.name = name;
    info.offset = offset;
    info.access = RegAccess::WriteOnly;
    add(info);
  };
  fixed("ID", kRegId, kIdValue);
  fixed("PARAM0", kRegParam0, param0());
  fixed("PARAM1", kRegParam1, param1());
  fixed("PARAM2", kRegParam2, param2());
  fixed("VERSION", kRegVersion, kVersionValue);
  fixed("FEATURES", kRegFeatures, kFeaturesValue);
  RegisterInfo irq;
  irq.name = "IRQ_EN";
  irq.offset = kRegIrqEn;
  irq.access = RegAccess::ReadWrite;
  irq.writable = GCR_IRQ_EN_FQ_MASK;
  add(irq);
  status("FQ_STATUS", kRegFqStatus);
  command("FQ_POP", kRegFqPop);
  status("FQ_INFO", kRegFqInfo);
  status("FQ_VA_LO", kRegFqVaLo);
  status("FQ_VA_HI", kRegFqVaHi);
  status("FQ_GPA_LO", kRegFqGpaLo);
  status("FQ_GPA_HI", kRegFqGpaHi);
  status("KEY_STATUS", kRegKeyStatus);
  command("REKEY", kRegRekey);

  uint32_t all_ways = params_.l2_ways >= 32 ? ~0u : (1u << params_.l2_ways) - 1;
  for (int d = 0; d < params_.ndomains; d++) {
    char name[32];
    RegisterInfo mask;
    std::snprintf(name, sizeof(name), "WAY_MASK[%d]", d);
    mask.name = name;
    mask.offset = reg_way_mask(d);
    mask.access = RegAccess::ReadWrite;
    mask.domain = d;
    mask.reset = all_ways;
    mask.writable = all_ways;
    add(mask);
    RegisterInfo quota;
    std::snprintf(name, sizeof(name), "L1_QUOTA[%d]", d);
    quota.name = name;
    quota.offset = reg_l1_quota(d);
    quota.access = RegAccess::ReadWrite;
    quota.domain = d;
    quota.reset = (uint32_t)params_.l1_entries;
    quota.writable = GCR_L1_QUOTA_QUOTA_MASK;
    add(quota);
    RegisterInfo ct;
    std::snprintf(name, sizeof(name), "CT_CTRL[%d]", d);
    ct.name = name;
    ct.offset = reg_ct_ctrl(d);
    ct.access = RegAccess::ReadWrite;
    ct.domain = d;
    ct.writable = GCR_CT_CTRL_ENABLE_MASK | GCR_CT_CTRL_DEADLINE_MASK;
    add(ct);
    for (int k = 0; k < kCounterKinds; k++) {
      RegisterInfo counter;
      std::snprintf(name, sizeof(name), "COUNT[%d][%d]", d, k);
      counter.name = name;
      counter.offset = reg_count(d, k);
      counter.domain = d;
      counter.counter = k;
      add(counter);
    }
  }
  reset();
}

void RegisterModel::add(const RegisterInfo& info) { map_.push_back(info); }

const RegisterInfo* RegisterModel::find(uint32_t offset) const {
  for (const RegisterInfo& info : map_) {
    if (info.offset == offset) return &info;
  }
  return nullptr;
}

bool RegisterModel::error(bool write, uint32_t offset, uint32_t strobe, uint32_t data) const {
  const RegisterInfo* info = find(offset);
  if (!info) return true;
  if (!write) return false;
  if (info->access == RegAccess::ReadOnly) return true;
  if (offset == kRegRekey && (data & GCR_REKEY_DOMAIN_MASK) >> GCR_REKEY_DOMAIN_SHIFT >= (uint32_t)params_.ndomains) {
    return true;
  }
  return (strobe & 0xf) != 0xf;
}

uint32_t RegisterModel::param0() const {
  return field(params_.ncores, GCR_PARAM0_NCORES_SHIFT, GCR_PARAM0_NCORES_MASK) |
         field(params_.ndomains, GCR_PARAM0_NDOMAINS_SHIFT, GCR_PARAM0_NDOMAINS_MASK) |
         field(params_.nwalkers, GCR_PARAM0_NWALKERS_SHIFT, GCR_PARAM0_NWALKERS_MASK) |
         field(params_.l1_entries, GCR_PARAM0_L1_ENTRIES_SHIFT, GCR_PARAM0_L1_ENTRIES_MASK);
}

uint32_t RegisterModel::param1() const {
  return field(params_.l2_entries, GCR_PARAM1_L2_ENTRIES_SHIFT, GCR_PARAM1_L2_ENTRIES_MASK) |
         field(params_.l2_ways, GCR_PARAM1_L2_WAYS_SHIFT, GCR_PARAM1_L2_WAYS_MASK);
}

uint32_t RegisterModel::param2() const {
  return field(params_.sp_entries, GCR_PARAM2_SP_ENTRIES_SHIFT, GCR_PARAM2_SP_ENTRIES_MASK) |
         field(params_.pwc_entries, GCR_PARAM2_PWC_ENTRIES_SHIFT, GCR_PARAM2_PWC_ENTRIES_MASK);
}

uint32_t RegisterModel::l1_quota(int domain) const {
  uint32_t quota = l1_quota_[domain];
  return quota > (uint32_t)params_.l1_entries ? (uint32_t)params_.l1_entries : quota;
}

uint32_t RegisterModel::read(uint32_t offset) const {
  const RegisterInfo* info = find(offset);
  if (!info) return 0;
  if (info->constant) return info->reset;
  if (info->counter >= 0) return counters_[info->domain][info->counter];
  if (offset == kRegIrqEn) return irq_en_;
  uint32_t domains = (1u << params_.ndomains) - 1;
  if (offset == kRegKeyStatus) {
    return field(key_valid & domains, GCR_KEY_STATUS_VALID_SHIFT, GCR_KEY_STATUS_VALID_MASK) |
           field(rekey_pending & domains, GCR_KEY_STATUS_PENDING_SHIFT, GCR_KEY_STATUS_PENDING_MASK);
  }
  if (offset == kRegFqStatus) {
    return field((uint32_t)queue_.size(), GCR_FQ_STATUS_COUNT_SHIFT, GCR_FQ_STATUS_COUNT_MASK) |
           field(dropped_, GCR_FQ_STATUS_OVERFLOW_SHIFT, GCR_FQ_STATUS_OVERFLOW_MASK);
  }
  // write-only registers read as zero
  if (info->access == RegAccess::WriteOnly) return 0;
  if (info->domain >= 0) {
    if (offset == reg_way_mask(info->domain)) return way_mask_[info->domain];
    if (offset == reg_l1_quota(info->domain)) return l1_quota_[info->domain];
    if (offset == reg_ct_ctrl(info->domain)) return ct_ctrl_[info->domain];
  }
  // head record fields, zero on an empty queue
  if (queue_.empty()) return 0;
  const FaultRecord& head = queue_.front();
  switch (offset) {
    case kRegFqInfo: return head.info();
    case kRegFqVaLo: return (uint32_t)head.va;
    case kRegFqVaHi: return (uint32_t)(head.va >> 32);
    case kRegFqGpaLo: return (uint32_t)head.gpa;
    case kRegFqGpaHi: return (uint32_t)(head.gpa >> 32) & GCR_FQ_GPA_HI_GPA_MASK;
    default: return 0;
  }
}

void RegisterModel::write(uint32_t offset, uint32_t data) {
  const RegisterInfo* info = find(offset);
  if (!info || info->access == RegAccess::ReadOnly) return;
  if (offset == kRegIrqEn) {
    irq_en_ = data & info->writable;
  } else if (offset == kRegFqPop) {
    if (data & GCR_FQ_POP_POP_MASK) pop_fault();
  } else if (offset == kRegRekey) {
    uint32_t domain = (data & GCR_REKEY_DOMAIN_MASK) >> GCR_REKEY_DOMAIN_SHIFT;
    if (domain < (uint32_t)params_.ndomains) rekey_pending |= 1u << domain;
  } else if (info->domain >= 0) {
    int d = info->domain;
    if (offset == reg_way_mask(d)) way_mask_[d] = data & info->writable;
    if (offset == reg_l1_quota(d)) l1_quota_[d] = data & info->writable;
    if (offset == reg_ct_ctrl(d)) ct_ctrl_[d] = data & info->writable;
  }
}

void RegisterModel::reset() {
  irq_en_ = 0;
  uint32_t all_ways = params_.l2_ways >= 32 ? ~0u : (1u << params_.l2_ways) - 1;
  for (int d = 0; d < kMaxDomains; d++) {
    way_mask_[d] = all_ways;
    l1_quota_[d] = (uint32_t)params_.l1_entries;
    ct_ctrl_[d] = 0;
    for (int k = 0; k < kCounterKinds; k++) counters_[d][k] = 0;
  }
  queue_.clear();
  dropped_ = 0;
  key_valid = 0;
  rekey_pending = 0;
}

void RegisterModel::record_fault(const FaultRecord& record) {
  if ((int)queue_.size() >= kFaultQueueDepth) {
    if (dropped_ < 0xffff) dropped_++;
    return;
  }
  queue_.push_back(record);
}

void RegisterModel::pop_fault() {
  if (!queue_.empty()) queue_.pop_front();
}

void RegisterModel::count(int domain, int kind, uint64_t amount) {
  counters_[domain][kind] = (uint32_t)(counters_[domain][kind] + amount);
}

}  // namespace gcr
