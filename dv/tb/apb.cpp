#include "apb.h"

namespace gcr {

ApbResult ApbDriver::transfer(bool write, uint32_t address, uint32_t data, uint32_t strobe) {
  ApbResult result;
  h.apb.psel = true;
  h.apb.penable = false;
  h.apb.pwrite = write;
  h.apb.paddr = address & 0xfff;
  h.apb.pwdata = write ? data : (uint32_t)h.random();
  h.apb.pstrb = strobe;
  h.apb.done = false;
  result.setup = h.now;
  h.step();
  h.apb.penable = true;
  for (int n = 0; n < wait_limit && !h.apb.done; n++) {
    result.cycle = h.now;
    h.step();
    result.access_cycles++;
  }
  result.completed = h.apb.done;
  result.data = h.apb.prdata;
  result.error = h.apb.pslverr;
  if (!result.completed) {
    h.fail("APB %s %03x: no pready in %d access cycles", write ? "write" : "read", address,
           wait_limit);
  }
  release();
  return result;
}

ApbResult ApbDriver::read(uint32_t address) { return transfer(false, address, 0, 0); }

ApbResult ApbDriver::write(uint32_t address, uint32_t data, uint32_t strobe) {
  return transfer(true, address, data, strobe);
}

void ApbDriver::release() {
  h.apb.psel = false;
  h.apb.penable = false;
}

RegisterParams build_point_params() {
  RegisterParams params;
  params.ncores = Point::ncores;
  params.l1_entries = Point::l1_entries;
  params.l2_entries = Point::l2_entries;
  params.l2_ways = Point::l2_ways;
  params.nwalkers = Point::nwalkers;
  params.ndomains = Point::ndomains;
  params.sp_entries = Point::sp_entries;
  params.pwc_entries = Point::pwc_entries;
  return params;
}

Registers::Registers(Harness& harness)
    : h(harness), apb(harness), model(build_point_params()) {}

ApbResult Registers::access(bool write, uint32_t offset, uint32_t data, uint32_t strobe,
                            const char* what) {
  ApbResult result = apb.transfer(write, offset, data, strobe);
  if (!result.completed) return result;
  bool error = model.error(write, offset, strobe, data);
  if (result.error != error) {
    h.fail("%s: APB %s %03x data %08x strobe %x: PSLVERR %d, expected %d", what,
           write ? "write" : "read", offset, data, strobe, (int)result.error, (int)error);
  }
  if (!write && result.error && result.data != 0) {
    h.fail("%s: APB read %03x returned %08x with PSLVERR, expected zero", what, offset, result.data);
  }
  if (result.access_cycles != 1) {
    h.fail("%s: APB %s %03x took %d access cycles, expected 1 (no wait state)", what,
           write ? "write" : "read", offset, result.access_cycles);
  }
  if (write && !error) model.write(offset, data);
  return result;
}

uint32_t Registers::expect(uint32_t offset, const char* what) {
  ApbResult result = access(false, offset, 0, 0, what);
  uint32_t expected = model.read(offset);
  if (result.completed && !result.error && result.data != expected) {
    const RegisterInfo* info = model.find(offset);
    h.fail("%s: %s (%03x) read %08x, expected %08x", what, info ? info->name.c_str() : "?",
           offset, result.data, expected);
  }
  return result.data;
}

void Registers::write(uint32_t offset, uint32_t data, const char* what) {
  access(true, offset, data, 0xf, what);
}

void Registers::expect_counters(const char* what) {
  settle();
  for (int d = 0; d < Point::ndomains; d++) {
    for (int k = 0; k < kCounterKinds; k++) {
      ApbResult result = access(false, reg_count(d, k), 0, 0, what);
      uint32_t expected = model.counter(d, k);
      if (result.completed && !result.error && result.data != expected) {
        h.fail("%s: domain %d %s counter %u, expected %u", what, d, counter_name(k), result.data,
               expected);
      }
    }
  }
}

void Registers::sync_keys_from_entropy() {
  model.key_valid = 0;
  for (int d = 0; d < Point::ndomains; d++) {
    if (h.key_valid(d)) model.key_valid |= 1u << d;
  }
}

}  // namespace gcr

namespace gcr {

uint64_t PagePicker::fresh_root(Context& context) { return fresh_root_in(context, -1, 1 << 30); }

uint64_t PagePicker::fresh_root_in(Context& context, int bank, int per_set) {
  int levels = context.s1mode == kModeBare ? 3 : mode_levels(context.s1mode);
  int top_shift = 12 + 9 * (levels - 1);
  auto& used = used_roots_[{context.s1.root, context.vmid}];
  for (int tries = 0; tries < 20000; tries++) {
    uint64_t top = h.random() % 256;
    if (used.count(top)) continue;
    uint64_t low = (h.random() & ((1ull << top_shift) - 1)) & ~0xfffull;
    uint64_t va = top << top_shift | low;
    Request probe = make_request(context, va, kLoad);
    BankSet where = h.index_of(probe);
    if (bank >= 0 && (int)where.bank != bank) continue;
    int& count = per_set_[where.bank << 16 | where.set];
    if (count >= per_set) continue;
    count++;
    used.insert(top);
    world_.reserve(context, va, 0);
    return va;
  }
  h.fail("no free root-level index left in a context of domain %u", context.domain);
  return 0;
}

uint64_t PagePicker::mapped(Context& context, int bank, int per_set) {
  uint64_t va = fresh_root_in(context, bank, per_set);
  if (context.virt && context.s1mode != kModeBare && context.gmode != kModeBare) {
    uint64_t gppn = world_.fresh_gppn(context, 0);
    world_.map(context, va, 0, gppn, kGuestLeaf);
    world_.map_g(context, gppn << 12, 0, world_.fresh_ppn(0), kGuestLeaf);
  } else {
    world_.map(context, va, 0, world_.fresh_ppn(0), kGood | kRwx);
  }
  return va;
}

const Outcome& model_outcome(Harness& h, const Completion& completion) {
  static const Outcome none;
  if (completion.expected.empty()) {
    h.fail("request %d on core %d has no response to model", completion.id, completion.core);
    return none;
  }
  return completion.expected.front();
}

FaultRecord fault_record(const Completion& completion) {
  FaultRecord record;
  const Outcome& model = completion.expected.front();
  record.core = (uint32_t)completion.core;
  record.domain = completion.request.domain;
  record.cause = model.cause;
  record.implicit = model.implicit;
  record.va = completion.request.va;
  record.gpa = model.gpa;
  return record;
}

}  // namespace gcr
