#include <algorithm>
#include <cstdio>

#include "apb.h"
#include "harness.h"
#include "test_support.h"

using namespace gcr;

namespace {

// every register against the model, write-only ones included (they read zero);
// counters only where the test models them
void expect_all(Registers& r, const char* what, bool counters = true) {
  for (const RegisterInfo& info : r.model.map()) {
    if (counters || info.counter < 0) r.expect(info.offset, what);
  }
}

uint32_t random_value(Harness& h) {
  switch (h.random() % 4) {
    case 0: return 0;
    case 1: return ~0u;
    default: return (uint32_t)h.random();
  }
}

std::vector<const RegisterInfo*> rw_registers(Registers& r) {
  std::vector<const RegisterInfo*> list;
  for (const RegisterInfo& info : r.model.map()) {
    if (info.access == RegAccess::ReadWrite) list.push_back(&info);
  }
  return list;
}

// pop every record, comparing the head with the model in order
void drain_queue(Registers& r, const char* what) {
  while (r.model.fault_count() > 0) {
    r.expect(kRegFqStatus, what);
    for (uint32_t offset : {kRegFqInfo, kRegFqVaLo, kRegFqVaHi, kRegFqGpaLo, kRegFqGpaHi}) {
      r.expect(offset, what);
    }
    r.write(kRegFqPop, 1, what);
  }
  r.expect(kRegFqStatus, what);
}

// pop every record and compare as a multiset (records of one cycle may enter
// in any order)
void drain_queue_unordered(Registers& r, const char* what) {
  std::vector<FaultRecord> expected(r.model.faults().begin(), r.model.faults().end());
  std::vector<FaultRecord> seen;
  r.expect(kRegFqStatus, what);
  for (size_t n = 0; n < expected.size(); n++) {
    FaultRecord record;
    uint32_t info = r.apb.read(kRegFqInfo).data;
    record.core = info & 0xf;
    record.domain = (info >> 4) & 0xf;
    record.cause = (info >> 8) & 0x1f;
    record.implicit = (info >> 13) & 1;
    record.va = r.apb.read(kRegFqVaLo).data;
    record.va |= (uint64_t)r.apb.read(kRegFqVaHi).data << 32;
    record.gpa = r.apb.read(kRegFqGpaLo).data;
    record.gpa |= (uint64_t)r.apb.read(kRegFqGpaHi).data << 32;
    seen.push_back(record);
    r.write(kRegFqPop, 1, what);
  }
  for (const FaultRecord& record : seen) {
    auto it = std::find(expected.begin(), expected.end(), record);
    if (it == expected.end()) {
      r.h.fail("%s: unexpected record %s", what, record.describe().c_str());
    } else {
      expected.erase(it);
    }
  }
  for (const FaultRecord& record : expected) {
    r.h.fail("%s: record missing: %s", what, record.describe().c_str());
  }
  r.expect(kRegFqStatus, what);
}

// record the model's fault for every completed walk fault among `ids`, after
// the queue and counters have settled: a record reaches the queue a few cycles
// after its response, and a drop shows two cycles after that
void record_faults(Registers& r, const std::vector<int>& ids) {
  r.h.run(8);
  std::vector<int> order(ids);
  std::stable_sort(order.begin(), order.end(), [&](int a, int b) {
    return r.h.completion(a).respond < r.h.completion(b).respond;
  });
  for (int id : order) {
    const Completion& c = r.h.completion(id);
    if (c.done && c.expected.front().fault) {
      r.model.record_fault(fault_record(c));
      r.model.count(c.request.domain, kCountWalkFault);
    }
  }
}

// hand over words up to `count` in total, then hold the supply; on a timeout the
// presented word stays up, as the handshake requires
bool take_words(Harness& h, size_t count, const char* what) {
  h.entropy.supply = Supply::Always;
  bool ok = h.run_until([&] { return h.entropy.words.size() >= count; }, 200, what);
  if (ok) h.entropy.supply = Supply::Held;
  return ok;
}

void expect_wfault(Registers& r, const char* what) {
  r.settle();
  for (int d = 0; d < Point::ndomains; d++) r.expect(reg_count(d, kCountWalkFault), what);
}

void expect_irq(Harness& h, bool level, const char* what) {
  h.run(2);
  if ((bool)h.top->irq != level) h.fail("%s: irq %d, expected %d", what, (int)h.top->irq, (int)level);
}

}  // namespace

GCR_TEST(csr_id_param, "ID, VERSION, FEATURES and PARAM0 to PARAM2 against the build's parameters; writes to them refused") {
  start(h);
  Registers r(h);
  for (uint32_t offset : {kRegId, kRegVersion, kRegFeatures, kRegParam0, kRegParam1, kRegParam2}) {
    r.expect(offset, "identity");
  }
  // read twice more, back to back
  r.expect(kRegParam0, "identity repeated");
  r.expect(kRegId, "identity repeated");

  // release registers refuse writes of any value and strobes
  for (uint32_t offset : {kRegVersion, kRegFeatures}) {
    for (uint32_t strobe : {0xfu, 0x1u}) {
      uint32_t data = ~r.model.read(offset);
      if (!r.model.error(true, offset, strobe, data)) {
        h.fail("test error: write to %03x accepted by the model", offset);
      }
      r.access(true, offset, data, strobe, "write to a release register");
      r.expect(offset, "release register after a write");
    }
  }
}

GCR_TEST(csr_rw_reset, "reset values of every register, read and write of every RW register, partial strobes, reset again") {
  start(h);
  Registers r(h);
  r.sync_keys_from_entropy();
  expect_all(r, "after reset");

  std::vector<const RegisterInfo*> list = rw_registers(r);
  for (int round = 0; round < 4; round++) {
    for (const RegisterInfo* info : list) r.write(info->offset, random_value(h), "RW write");
    std::shuffle(list.begin(), list.end(), h.random);
    for (const RegisterInfo* info : list) r.expect(info->offset, "RW read back");
  }
  // partial strobes change nothing
  for (const RegisterInfo* info : list) {
    uint32_t strobe = (uint32_t)(h.random() % 15);
    r.access(true, info->offset, ~r.model.read(info->offset), strobe, "partial strobe");
    r.expect(info->offset, "after a partial-strobe write");
  }
  // read-only registers keep their value under writes
  for (uint32_t offset :
       {kRegId, kRegVersion, kRegFeatures, kRegParam0, kRegParam1, kRegParam2, kRegFqStatus, kRegKeyStatus}) {
    r.access(true, offset, (uint32_t)h.random(), 0xf, "write to RO");
    r.expect(offset, "RO after write");
  }

  h.reset();
  r.model.reset();
  r.sync_keys_from_entropy();
  for (const RegisterInfo* info : list) r.expect(info->offset, "second reset");
  h.wait_for_key(Point::ndomains - 1, 20000);
  r.sync_keys_from_entropy();
  expect_all(r, "second reset, keys drawn");
}

GCR_TEST(csr_errors, "PSLVERR sweep of the whole APB space: unmapped, RO writes, domains at or above NDOMAINS; errors change nothing") {
  start(h);
  Registers r(h);
  r.sync_keys_from_entropy();
  int errors_expected = 0;
  for (uint32_t offset = 0; offset < 0x1000; offset += 4) {
    const RegisterInfo* info = r.model.find(offset);
    r.access(false, offset, 0, 0, "read sweep");
    // REKEY has its own tests; FQ_POP on the empty queue does nothing
    if (offset == kRegRekey) continue;
    uint32_t data = (uint32_t)h.random();
    if (info && info->access == RegAccess::ReadWrite) data = random_value(h);
    r.access(true, offset, data, 0xf, "write sweep");
    errors_expected += r.model.error(true, offset, 0xf, data);
  }
  // unaligned addresses next to mapped registers
  for (uint32_t base : {kRegId, kRegIrqEn, kRegFqPop, kRegRekey, reg_way_mask(0), reg_l1_quota(0),
                        reg_ct_ctrl(Point::ndomains - 1), reg_count(0, 0)}) {
    for (uint32_t low = 1; low < 4; low++) {
      r.access(false, base + low, 0, 0, "unaligned read");
      r.access(true, base + low, (uint32_t)h.random(), 0xf, "unaligned write");
    }
  }
  h.note("%d writes expected to return PSLVERR", errors_expected);
  expect_all(r, "after the sweep");
  // per-domain registers of the first domain past the build's range
  if (Point::ndomains < 16) {
    uint32_t d = Point::ndomains;
    for (uint32_t offset : {reg_way_mask(d), reg_l1_quota(d), reg_ct_ctrl(d), reg_count(d, 0),
                            reg_count(d, kCounterKinds - 1), reg_count(15, kCountLookup)}) {
      r.access(true, offset, 0, 0xf, "domain out of range");
      r.access(false, offset, 0, 0, "domain out of range");
    }
  }
  // partial strobes on WO registers, and a rekey of a domain past the range: no effect
  r.access(true, kRegRekey, 0, 0x7, "REKEY partial strobe");
  r.access(true, kRegFqPop, 1, 0x1, "FQ_POP partial strobe");
  for (uint32_t d = Point::ndomains; d < 16; d += 5) r.access(true, kRegRekey, d, 0xf, "REKEY past NDOMAINS");
  h.run(20);
  r.expect(kRegKeyStatus, "no rekey after an error");
  // strobes are ignored on a read
  for (uint32_t offset : {kRegId, kRegParam1, reg_way_mask(0)}) {
    ApbResult result = r.apb.transfer(false, offset, 0, (uint32_t)(h.random() & 0xf));
    if (result.error || result.data != r.model.read(offset)) {
      h.fail("read of %03x with strobes: PSLVERR %d data %08x, expected %08x", offset,
             (int)result.error, result.data, r.model.read(offset));
    }
  }
  expect_all(r, "end");
}

GCR_TEST(csr_first_cycle, "an APB read and a write whose setup phase is the first cycle after reset") {
  h.entropy.supply = Supply::Always;
  Registers r(h);
  h.reset();
  r.model.reset();
  r.expect(kRegId, "read in the first cycle after reset");
  h.reset(2);
  r.model.reset();
  uint32_t mask = 1u << (Point::l2_ways - 1);
  r.write(reg_way_mask(Point::ndomains - 1), mask, "write in the first cycle after reset");
  r.expect(reg_way_mask(Point::ndomains - 1), "read back");
  h.reset(3);
  r.model.reset();
  r.write(kRegIrqEn, 1, "IRQ_EN write in the first cycle after reset");
  r.expect(kRegIrqEn, "read back");
  expect_irq(h, false, "irq with an empty queue");

  // an access phase with no setup phase before it, and one whose setup phase
  // was in reset, each get one wait state
  for (int round = 0; round < 2; round++) {
    h.apb.psel = true;
    h.apb.penable = round == 0;
    h.apb.pwrite = false;
    h.apb.paddr = kRegParam0;
    h.apb.pstrb = 0;
    h.apb.done = false;
    if (round == 1) {
      h.hold_reset(true);
      h.step();
      h.hold_reset(false);
      r.model.reset();
      h.apb.penable = true;
    }
    int cycles = 0;
    while (!h.apb.done && cycles < 8) {
      h.step();
      cycles++;
    }
    r.apb.release();
    if (!h.apb.done) {
      h.fail("%s: no pready", round ? "setup in reset" : "no setup phase");
    } else {
      if (cycles != 2) {
        h.fail("%s: %d access cycles, expected 2 (one wait state)", round ? "setup in reset" : "no setup phase",
               cycles);
      }
      if (h.apb.pslverr || h.apb.prdata != r.model.param0()) {
        h.fail("%s: PSLVERR %d data %08x, expected %08x", round ? "setup in reset" : "no setup phase",
               (int)h.apb.pslverr, h.apb.prdata, r.model.param0());
      }
    }
    r.expect(kRegId, "normal transfer afterwards");
  }
}

GCR_TEST(csr_reset_midaccess, "reset in the access phase of reads and writes: pready low, no access accepted in reset") {
  start(h);
  Registers r(h);
  r.write(kRegIrqEn, 1, "setup");
  r.write(reg_l1_quota(0), 3, "setup");
  for (int round = 0; round < 4; round++) {
    bool write = round != 1;
    uint32_t offset = round == 0 ? kRegIrqEn
                      : round == 1 ? kRegId
                      : round == 2 ? reg_way_mask(Point::ndomains - 1)
                                   : kRegRekey;
    uint32_t data = offset == kRegRekey ? 0 : 1;
    h.apb.psel = true;
    h.apb.penable = false;
    h.apb.pwrite = write;
    h.apb.paddr = offset;
    h.apb.pwdata = data;
    h.apb.pstrb = write ? 0xf : 0;
    h.apb.done = false;
    h.step();
    h.apb.penable = true;
    h.entropy.supply = Supply::Held;
    // reset arrives with the access phase and the master keeps the access up
    // through reset, then drops it with the block
    bool ready_in_reset = false;
    h.on_cycle = [&] { ready_in_reset = ready_in_reset || h.top->s_apb_pready; };
    h.hold_reset(true);
    int cycles = 1 + (int)(h.random() % 4);
    for (int n = 0; n < cycles; n++) h.step();
    h.on_cycle = nullptr;
    h.apb.psel = false;
    h.apb.penable = false;
    h.hold_reset(false);
    r.model.reset();
    if (ready_in_reset) h.fail("round %d: s_apb_pready high in reset", round);
    if (h.apb.done) h.fail("round %d: an access completed in reset", round);
    h.step();
    r.sync_keys_from_entropy();
    for (const RegisterInfo* info : rw_registers(r)) r.expect(info->offset, "after reset in an access");
    r.expect(kRegKeyStatus, "after reset in an access");
    if (round == 3) {
      // the held REKEY write must not have started a rekey: exactly one key per domain
      h.entropy.supply = Supply::Always;
      h.wait_for_key(Point::ndomains - 1, 20000);
      h.run(100);
      if (h.entropy.words.size() != 3u * Point::ndomains) {
        h.fail("%zu entropy words drawn after reset, expected %d", h.entropy.words.size(),
               3 * Point::ndomains);
      }
      r.sync_keys_from_entropy();
      r.expect(kRegKeyStatus, "keys after reset in a REKEY write");
    } else {
      h.entropy.supply = Supply::Always;
      h.wait_for_key(Point::ndomains - 1, 20000);
    }
    r.write(kRegIrqEn, 1, "setup");
    r.write(reg_l1_quota(0), 3, "setup");
  }
}

GCR_TEST(csr_key_status, "KEY_STATUS word by word; rekeys written during the first draw wait for it, lowest domain first, a repeated REKEY adds nothing") {
  h.entropy.supply = Supply::Held;
  h.reset();
  Registers r(h);
  r.expect(kRegKeyStatus, "no key drawn");
  uint32_t high = Point::ndomains - 1, low = Point::ndomains / 2 - 1;
  r.write(kRegRekey, high, "REKEY before any key");
  r.write(kRegRekey, low, "REKEY before any key");
  r.write(kRegRekey, low, "REKEY repeated");
  r.expect(kRegKeyStatus, "rekeys pending before any key");
  for (size_t words = 1; words <= 3u * Point::ndomains; words++) {
    if (!take_words(h, words, "one entropy word")) return;
    h.run(3);
    r.sync_keys_from_entropy();
    r.expect(kRegKeyStatus, "key bits while drawing");
  }
  // rekeys, lowest pending domain first; PENDING clears when the new key
  // switches in, which may wait for the domain flush
  for (uint32_t domain : {low, high}) {
    size_t before = h.entropy.words.size();
    for (size_t words = before + 1; words <= before + 3; words++) {
      if (!take_words(h, words, "rekey word")) return;
      h.run(3);
      if (words < before + 3) r.expect(kRegKeyStatus, "rekey words");
    }
    uint32_t waiting = r.model.read(kRegKeyStatus);
    r.model.rekey_pending &= ~(1u << domain);
    uint32_t switched = r.model.read(kRegKeyStatus);
    uint32_t seen = waiting;
    for (int n = 0; n < 32 && seen != switched; n++) {
      seen = r.apb.read(kRegKeyStatus).data;
      if (seen != waiting && seen != switched) break;
    }
    if (seen != switched) {
      h.fail("rekey of domain %u: KEY_STATUS %08x, expected %08x (or %08x before the switch)", domain,
             seen, switched, waiting);
    }
  }
  // nothing more is asked for: the repeated write was served by the same rekey
  h.entropy.supply = Supply::Always;
  h.run(50);
  if (h.entropy.words.size() != 3u * Point::ndomains + 6) {
    h.fail("%zu entropy words drawn, expected %d", h.entropy.words.size(), 3 * Point::ndomains + 6);
  }
  r.expect(kRegKeyStatus, "all rekeys done");

  // one more rekey with the TRNG stalling
  h.entropy.supply = Supply::Random;
  h.entropy.probability = 0.1;
  uint32_t domain = 0;
  size_t before = h.entropy.words.size();
  r.write(kRegRekey, domain, "REKEY");
  r.write(kRegRekey, domain, "REKEY repeated while pending");
  h.run_until([&] { return h.entropy.words.size() >= before + 3; }, 2000, "rekey words");
  h.run(100);
  if (h.entropy.words.size() != before + 3) {
    h.fail("rekey drew %zu words, expected 3", h.entropy.words.size() - before);
  }
  r.model.rekey_pending = 0;
  r.expect(kRegKeyStatus, "rekey under a stalling TRNG");
}

GCR_TEST(fq_records, "walk faults from several cores and domains against the model, in order and in one cycle; pop; irq") {
  start(h);
  Registers r(h);
  World world(h);
  PagePicker picker(h, world);
  std::vector<Context> contexts;
  for (int d = 0; d < Point::ndomains && d < 4; d++) {
    contexts.push_back(world.single(d, d & 1 ? kModeSv48 : kModeSv39));
  }
  r.write(kRegIrqEn, 1, "enable");
  expect_irq(h, false, "empty queue");

  // one after another: every structural walk fault, every access type
  std::vector<int> ids;
  for (int n = 0; n < 14; n++) {
    Context& context = contexts[n % contexts.size()];
    int core = (n * 5 + 1) % Point::ncores;
    uint64_t va = picker.fresh_root(context);
    int levels = context.s1mode == kModeSv48 ? 4 : 3;
    if (n % 2) va |= ~((1ull << (levels == 4 ? 47 : 38)) - 1);
    switch (n % 7) {
      case 0: break;  // root entry invalid
      case 1: world.write_pte(context, va, 0, make_pte(world.fresh_ppn(0), kRwx | kPteA)); break;
      case 2:
        world.map(context, va, 0, world.fresh_ppn(0), kGood | kRwx);
        h.memory.set_error(world.pte_address(context, va, 0), n & 1 ? kRespSlverr : kRespDecerr);
        break;
      case 3: world.map(context, va, 1, world.fresh_ppn(1) | 1, kGood | kRwx); break;
      case 4: world.write_pte(context, va, levels - 1, make_pte(world.fresh_ppn(0), kPteV | kPteA)); break;
      case 5:
        world.map(context, va, 0, world.fresh_ppn(0), kGood | kRwx);
        h.memory.set_error(world.pte_address(context, va, levels - 1), kRespSlverr);
        break;
      case 6: world.map(context, va, 0, world.fresh_ppn(0), kGood | kPteR); break;  // permission
    }
    int access = n % 7 == 6 ? (n & 1 ? kStore : kFetch) : (int)(n % 4);
    int id = issue(h, core, make_request(context, va, access));
    if (!model_outcome(h, h.completion(id)).fault) h.fail("case %d is not a fault in the model", n);
    ids.push_back(id);
  }
  // not from a walk: request error, non-canonical address, and a walk that succeeds
  Request error = make_request(contexts[0], picker.fresh_root(contexts[0]), kLoad);
  error.priv = 2;
  issue(h, 0, error);
  issue(h, 0, make_request(contexts[0], 0x0000400000000000ull, kStore));
  issue(h, 0, make_request(contexts[0], picker.mapped(contexts[0]), kLoad));
  record_faults(r, ids);
  expect_irq(h, true, "records queued, enabled");
  r.write(kRegIrqEn, 0, "disable");
  expect_irq(h, false, "records queued, disabled");
  // FQ_POP with 0 does not pop
  r.write(kRegFqPop, 0, "pop with zero");
  drain_queue(r, "sequential records");
  r.write(kRegFqPop, 1, "pop on an empty queue");
  r.sync_keys_from_entropy();
  expect_all(r, "empty queue", false);
  r.write(kRegIrqEn, 1, "enable");
  expect_irq(h, false, "drained");

  // several cores in one cycle; in the last round every core misses on one page
  // and one walk makes a record for each L1 TLB
  uint64_t shared_va = picker.fresh_root(contexts[0]);
  for (int round = 0; round < 4; round++) {
    std::vector<std::pair<int, Request>> together;
    for (int c = 0; c < Point::ncores; c++) {
      Context& context = contexts[round == 3 ? 0 : (c + round) % contexts.size()];
      uint64_t va = round == 3 ? shared_va : picker.fresh_root(context);
      if (c % 3 == 2 && round != 3) {
        world.map(context, va, 0, world.fresh_ppn(0), kGood | kRwx);
        h.memory.set_error(world.pte_address(context, va, 0), kRespSlverr);
      }
      together.push_back({c, make_request(context, va, (c + round) % 3)});
    }
    std::vector<int> batch;
    if (!issue_together(h, together, batch)) h.note("round %d: not all accepted in one cycle", round);
    record_faults(r, batch);
    if (r.model.fault_count() > kFaultQueueDepth) h.fail("test error: queue model overflow");
    expect_irq(h, true, "records from one cycle");
    drain_queue_unordered(r, "records from one cycle");
    expect_irq(h, false, "drained");
  }
  expect_wfault(r, "records made");
}

GCR_TEST(fq_guest, "guest-page faults in the fault queue: final GPA, implicit GPA of a VS PTE, kind G") {
  start(h);
  Registers r(h);
  World world(h);
  Context guest = world.guest(1 % Point::ndomains, kModeSv39, kModeSv39);
  Context g_only = world.guest(0, kModeBare, kModeSv48);
  std::vector<int> ids;
  int core = 0;
  for (int n = 0; n < 4; n++) {
    // final G-stage translation missing
    uint64_t va = world.fresh_va(guest, 0);
    world.map(guest, va, 0, world.fresh_gppn(guest, 0), kGuestLeaf);
    ids.push_back(issue(h, core++ % Point::ncores, make_request(guest, va + 8 * n, n % 3, kPrivU)));
    // implicit: a VS table page whose G-stage leaf is invalid
    Context space = world.guest_space(guest, kModeSv39);
    uint64_t inner = world.fresh_va(space, 0);
    world.map(space, inner, 0, world.fresh_gppn(space, 0), kGuestLeaf);
    int level = (int)(n % 3);
    uint64_t pte_gpa = world.guest_builder(space).pte_gpa(space.s1, inner, level, false);
    h.tables.write_pte(space.g, pte_gpa, 0, 0);
    ids.push_back(issue(h, core++ % Point::ncores, make_request(space, inner, n % 3, kPrivU)));
    // kind G: the GPA itself unmapped
    uint64_t gpa = world.fresh_va(g_only, 0);
    ids.push_back(issue(h, core++ % Point::ncores, make_request(g_only, gpa + 0x10 * n, n % 3)));
  }
  int implicit = 0;
  for (int id : ids) {
    const Outcome& model = model_outcome(h, h.completion(id));
    if (!model.fault || model.status != kGuestPageFault) h.fail("case %d is not a guest-page fault in the model", id);
    implicit += model.implicit;
  }
  if (implicit != 4) h.fail("%d implicit cases in the model, expected 4", implicit);
  record_faults(r, ids);
  drain_queue(r, "guest-page fault records");
  expect_wfault(r, "guest-page fault records");
}

GCR_TEST(fq_overflow, "more than 16 walk faults: the first 16 kept in order, the rest counted; irq with enable") {
  start(h);
  Registers r(h);
  World world(h);
  PagePicker picker(h, world);
  Context context = world.single(Point::ndomains - 1, kModeSv39);
  std::vector<int> ids;
  const int total = kFaultQueueDepth + 5;
  for (int n = 0; n < total; n++) {
    ids.push_back(issue(h, n % Point::ncores, make_request(context, picker.fresh_root(context), n % 3)));
    if (n == 0) {
      expect_irq(h, false, "one record, interrupt disabled");
      r.write(kRegIrqEn, 1, "enable");
      expect_irq(h, true, "one record, enabled");
    }
  }
  record_faults(r, ids);
  if (r.model.faults_dropped() != (uint32_t)(total - kFaultQueueDepth)) h.fail("test error: drop model");
  r.expect(kRegFqStatus, "full queue");
  drain_queue(r, "first 16 records");
  expect_irq(h, false, "drained");
  // the drop count stays; a new record enters
  int id = issue(h, 0, make_request(context, picker.fresh_root(context), kStore));
  record_faults(r, {id});
  r.expect(kRegFqStatus, "one record after overflow");
  expect_irq(h, true, "new record");
  drain_queue(r, "record after overflow");
  expect_wfault(r, "records made, dropped ones included");
}
