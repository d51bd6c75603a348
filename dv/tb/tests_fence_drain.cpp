#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "fence_support.h"
#include "harness.h"
#include "port_bits.h"
#include "test_support.h"

using namespace gcr;

namespace {

// the figures of a FENCE alone at the default size
constexpr uint64_t kAddressFigure = 32;
constexpr uint64_t kWideFigure = 80;

// a non-matching operation whose done never comes counts as failed after this
constexpr uint64_t kDoneLimit = 999;

// a matching held response is released this many cycles after the first acceptance
constexpr uint64_t kHoldCycles = 100;

enum Source { kL1Hit, kL2Hit, kWalk, kNoTable };

const char* source_name(int source) {
  switch (source) {
    case kL1Hit: return "L1 hit";
    case kL2Hit: return "L2 hit";
    case kWalk: return "walk result";
    default: return "response without a table";
  }
}

struct Held {
  int core = 1;
  Request request;
  int source = kL1Hit;
  bool global = false;
  // taken kHoldCycles after the operations are accepted; otherwise only after the checks
  bool release = false;
  uint64_t leaf = 0;  // leaf PTE address, for the L2 hit and walk checks
  int id = -1;
  uint64_t leaf_reads = 0;
  uint64_t first_valid = ~0ull;
};

struct DrainCase {
  std::string name;
  int fencer = 0;
  // a FENCE alone, or INVALs followed by an ORDER
  std::vector<FenceRequest> ops;
  std::vector<Held> held;
  // whether an operation is meant to match one of the held responses
  bool matches = false;
  // a FENCE of a lower core that matches nothing held, offered with the operations
  int beside_core = -1;
  FenceRequest beside;
};

FenceRequest sfence(uint32_t domain, bool domain_only) {
  FenceRequest fence;
  fence.op = kOpFence;
  fence.type = kSfenceVma;
  fence.domain = domain;
  fence.domain_only = domain_only;
  return fence;
}

FenceRequest with_address(FenceRequest fence, uint64_t va) {
  fence.address = va;
  fence.address_valid = true;
  return fence;
}

FenceRequest with_asid(FenceRequest fence, uint32_t asid) {
  fence.asid = asid;
  fence.asid_valid = true;
  return fence;
}

FenceRequest as_op(FenceRequest fence, int op) {
  fence.op = op;
  return fence;
}

FenceRequest order() {
  FenceRequest fence;
  fence.op = kOpOrder;
  return fence;
}

int effective_type(const FenceRequest& fence) {
  return fence.type == kSfenceVma || fence.type == kHfenceVvma ? fence.type : kHfenceGvma;
}

// the set-array table: SFENCE.VMA without filters, HFENCE.GVMA without a VMID with or
// without an address, and HFENCE.GVMA without filters only clear
bool only_clears(const FenceRequest& fence) {
  switch (effective_type(fence)) {
    case kSfenceVma: return !fence.address_valid && !fence.asid_valid;
    case kHfenceVvma: return false;
    default: return !fence.vmid_valid;
  }
}

bool has_figure(const FenceRequest& fence) {
  return fence.address_valid || fence.asid_valid || fence.vmid_valid;
}

uint64_t figure(const FenceRequest& fence) {
  return fence.address_valid ? kAddressFigure : kWideFigure;
}

// whether an operation matches a held response: as an L1 entry of its translation
// would, a fault as a non-global 4 KiB page of its request, and nothing for a response
// that carries no page-table translation
bool held_matches(const FenceRequest& operation, const Held& held, const Outcome& outcome) {
  if (operation.op == kOpOrder) return false;
  const Request& request = held.request;
  int kind = kind_of(request);
  if (kind == kKindNone || outcome.bare || outcome.request_error) return false;
  PteScope scope;
  scope.kind = kind;
  scope.domain = request.domain;
  scope.asid = request.asid;
  scope.vmid = request.vmid;
  scope.global = held.global && !outcome.fault;
  uint64_t bytes = 1ull << 12;
  if (!outcome.fault) {
    int size = kind == kKindVS ? outcome.s1size_code() : outcome.size_code();
    scope.napot = kind == kKindVS ? outcome.s1napot : outcome.napot;
    bytes = scope.napot ? 1ull << 12 : size_bytes(size);
  }
  scope.first = request.va & ~(bytes - 1);
  scope.last = scope.first + bytes - 1;
  Fence fence;
  fence.type = operation.type;
  fence.address = operation.address;
  fence.address_valid = operation.address_valid;
  fence.asid = operation.asid;
  fence.asid_valid = operation.asid_valid;
  fence.vmid = operation.vmid;
  fence.vmid_valid = operation.vmid_valid;
  fence.domain = operation.domain;
  fence.domain_only = operation.domain_only;
  return fence_effect(fence, scope, request.va) != kFenceKeeps;
}

uint64_t mapped(World& world, Context& context, uint64_t flags = 0) {
  uint64_t va = world.fresh_va(context, 0);
  world.map(context, va, 0, world.fresh_ppn(0), kGood | kRwx | flags);
  return va;
}

Held held_at(int core, World& world, Context& context, uint64_t va, int source,
              int access = kLoad, int level = 0) {
  Held held;
  held.core = core;
  held.request = make_request(context, va, access);
  held.source = source;
  held.leaf = source == kNoTable ? 0 : world.pte_address(context, va, level);
  return held;
}

std::string cycle_text(uint64_t cycle, uint64_t base) {
  if (cycle == ~0ull) return "never";
  char text[48];
  std::snprintf(text, sizeof(text), "%llu (A+%lld)", (unsigned long long)cycle,
                (long long)cycle - (long long)base);
  return text;
}

void release_all(Harness& h, DrainCase& drain) {
  for (CorePort& port : h.cores) port.readiness = Readiness::Always;
  h.run_until(
      [&] {
        for (const Held& held : drain.held) {
          if (!h.completion(held.id).done) return false;
        }
        return true;
      },
      5000, drain.name + ": held responses");
  h.run_until([&] { return h.fences_idle(); }, 5000, drain.name + ": fences to finish");
  h.drain(20000);
}

// latency of each operation sent alone as a FENCE with nothing held
std::vector<uint64_t> alone_latencies(Harness& h, const std::string& name, int core,
                                      const std::vector<FenceRequest>& ops) {
  std::vector<uint64_t> alone;
  for (const FenceRequest& op : ops) {
    if (op.op == kOpOrder) {
      alone.push_back(0);
      continue;
    }
    // the specification gives A+4 for an operation that only clears
    if (only_clears(op)) {
      alone.push_back(4);
      continue;
    }
    int id = h.submit_fence(core, as_op(op, kOpFence), h.now);
    wait_fence(h, id, 2000);
    uint64_t latency = fence_latency(h, id);
    alone.push_back(latency);
    if (latency == ~0ull) {
      h.fail("%s: %s alone never raised done", name.c_str(), describe(op).c_str());
    } else if (Point::is_default() && has_figure(op) && latency > figure(op)) {
      h.fail("%s: %s alone raised done in A+%llu, over the figure of %llu", name.c_str(),
             describe(op).c_str(), (unsigned long long)latency,
             (unsigned long long)figure(op));
    }
    h.run(4);
  }
  return alone;
}

// operations of lower cores accepted in the same cycle are broadcast ahead of it
uint64_t broadcast_wait(const Harness& h, const FenceRecord& record) {
  uint64_t ahead = 0;
  for (const FenceRecord& other : h.fence_log) {
    if (other.accept == record.accept && other.core < record.core && other.request.op != kOpOrder) {
      ahead++;
    }
  }
  return ahead;
}

void warm(Harness& h, DrainCase& drain) {
  for (Held& held : drain.held) {
    if (held.source == kL1Hit) {
      issue(h, held.core, held.request);
    } else if (held.source == kL2Hit) {
      // the other L1 of the core walks the page, so only the L2 holds it
      Request other = held.request;
      other.access = held.request.access == kFetch ? kLoad : kFetch;
      issue(h, held.core, other);
    }
  }
  h.drain();
  for (Held& held : drain.held) held.leaf_reads = held.leaf ? h.axi.reads_of(held.leaf) : 0;
  h.run(4);
}

// every held response accepted, the first of each core valid, every walk back and
// the L2 responses behind the first in their L1
uint64_t hold(Harness& h, DrainCase& drain) {
  for (const Held& held : drain.held) h.cores[held.core].readiness = Readiness::Hold;
  uint64_t t = h.now + 2;
  for (Held& held : drain.held) held.id = h.submit(held.core, held.request, t);
  std::vector<uint64_t> first_valid(Point::ncores, ~0ull);
  h.on_cycle = [&] {
    for (int c = 0; c < Point::ncores; c++) {
      if (first_valid[c] == ~0ull && get_bits(h.top->s_xlat_rsp_valid, c, 1)) first_valid[c] = h.now;
    }
  };
  bool table_walks = false;
  for (const Held& held : drain.held) table_walks = table_walks || held.source != kL1Hit;
  h.run_until(
      [&] {
        for (const Held& held : drain.held) {
          if (!h.completion(held.id).accepted || !h.cores[held.core].rsp_pending) return false;
        }
        return h.axi.pending.empty() && !h.axi.presenting;
      },
      5000, drain.name + ": responses held");
  h.on_cycle = nullptr;
  std::vector<bool> first(Point::ncores, true);
  for (Held& held : drain.held) {
    if (!first[held.core]) continue;
    first[held.core] = false;
    held.first_valid = first_valid[held.core];
    const Completion& c = h.completion(held.id);
    if (held.source == kL1Hit && c.accepted && held.first_valid != c.accept + 1) {
      h.fail("%s: stimulus: the L1 hit accepted in %llu was first valid in %s, expected the "
             "cycle after",
             drain.name.c_str(), (unsigned long long)c.accept,
             cycle_text(held.first_valid, c.accept).c_str());
    }
  }
  if (table_walks) h.run(20);
  return std::max(h.now, t + 5);
}

void check_sources(Harness& h, const DrainCase& drain) {
  for (const Held& held : drain.held) {
    const Completion& c = h.completion(held.id);
    if (!c.done) {
      h.fail("%s: the held %s of core %d never left", drain.name.c_str(),
             source_name(held.source), held.core);
      continue;
    }
    if (!c.matched) {
      h.fail("%s: the held %s of core %d does not match the reference model",
             drain.name.c_str(), source_name(held.source), held.core);
    }
    if (!held.leaf) continue;
    uint64_t reads = h.axi.reads_of(held.leaf) - held.leaf_reads;
    bool walked = held.source == kWalk;
    if (held.source != kL1Hit && (reads != 0) != walked) {
      h.fail("%s: stimulus: the held %s of core %d read its leaf %llu times", drain.name.c_str(),
             source_name(held.source), held.core, (unsigned long long)reads);
    }
  }
}

void run_case(Harness& h, DrainCase& drain) {
  std::vector<uint64_t> alone = alone_latencies(h, drain.name, drain.fencer, drain.ops);
  bool beside = drain.beside_core >= 0;
  uint64_t beside_alone =
      beside ? alone_latencies(h, drain.name, drain.beside_core, {drain.beside}).front() : 0;
  warm(h, drain);
  uint64_t fence_at = hold(h, drain);

  // what each operation waits for, by the matching rule
  std::vector<Outcome> outcomes;
  for (const Held& held : drain.held) outcomes.push_back(current_outcome(h, held.request));
  bool releases = false;
  for (size_t op = 0; op < drain.ops.size(); op++) {
    for (size_t n = 0; n < drain.held.size(); n++) {
      if (!held_matches(drain.ops[op], drain.held[n], outcomes[n])) continue;
      if (!drain.held[n].release) {
        h.fail("%s: case error: %s matches a response that is held to the end",
               drain.name.c_str(), describe(drain.ops[op]).c_str());
      }
      releases = true;
    }
  }
  if (releases != drain.matches) {
    h.fail("%s: case error: the model finds %s held response that the operations match",
           drain.name.c_str(), releases ? "a" : "no");
  }
  for (size_t n = 0; beside && n < drain.held.size(); n++) {
    if (held_matches(drain.beside, drain.held[n], outcomes[n])) {
      h.fail("%s: case error: %s of core %d matches a held response", drain.name.c_str(),
             describe(drain.beside).c_str(), drain.beside_core);
    }
  }

  std::vector<int> ids;
  for (const FenceRequest& op : drain.ops) ids.push_back(h.submit_fence(drain.fencer, op, fence_at));
  int beside_id = beside ? h.submit_fence(drain.beside_core, drain.beside, fence_at) : -1;
  int last = ids.back();
  auto accepted = [&] { return h.fence_of(last) && (!beside || h.fence_of(beside_id)); };
  h.run_until(accepted, kDoneLimit, drain.name + ": operations accepted");
  if (!accepted()) {
    release_all(h, drain);
    return;
  }
  // no fence is accepted from here to the end of the case, so the log stays in place
  const FenceRecord* record = h.fence_of(last);
  uint64_t a = h.fence_of(ids.front())->accept;
  if (a != fence_at) {
    h.note("%s: first operation accepted in %llu, offered in %llu", drain.name.c_str(),
           (unsigned long long)a, (unsigned long long)fence_at);
  }

  if (releases) {
    uint64_t release_at = a + kHoldCycles;
    h.run_until([&] { return h.now >= release_at || record->raised != ~0ull; }, 2 * kHoldCycles,
                drain.name + ": release cycle");
    if (record->raised != ~0ull) {
      h.fail("%s: done raised in %s while a matching response was held", drain.name.c_str(),
             cycle_text(record->raised, a).c_str());
    }
    for (const Held& held : drain.held) {
      if (held.release) h.cores[held.core].readiness = Readiness::Always;
    }
  }
  bool raised = h.run_until([&] { return record->raised != ~0ull; }, kDoneLimit,
                            drain.name + ": done of " + describe(drain.ops.back()));

  // completion of each operation by the rule: its other terms as for the operation alone
  // (A+4 for one that only clears), and with a matching response taken in T the first
  // cycle without one is T+1, so it completes in T+2 at the earliest
  uint64_t complete = 0;
  for (size_t op = 0; op < drain.ops.size(); op++) {
    if (drain.ops[op].op == kOpOrder) continue;
    const FenceRecord* one = h.fence_of(ids[op]);
    if (!one || alone[op] == ~0ull) continue;
    uint64_t cycle = one->accept + broadcast_wait(h, *one) + alone[op];
    for (size_t n = 0; n < drain.held.size(); n++) {
      if (!held_matches(drain.ops[op], drain.held[n], outcomes[n])) continue;
      const Completion& c = h.completion(drain.held[n].id);
      cycle = std::max<uint64_t>(cycle, c.done ? c.respond + 2 : ~0ull);
    }
    complete = std::max(complete, cycle);
  }

  // an ORDER raises done from the completion of the INVALs before it, and at the latest
  // in the cycle after it, but not before A+1 nor later than A+2 of its own
  uint64_t low = complete, high = complete;
  if (drain.ops.back().op == kOpOrder) {
    low = std::max(record->accept + 1, complete);
    high = std::max(record->accept + 2, complete + 1);
  }
  std::string expected = cycle_text(low, a);
  if (high != low) expected = "from " + expected + " to " + cycle_text(high, a);
  if (raised) {
    if (record->raised < low || record->raised > high) {
      h.fail("%s: %s accepted in %s raised done in %s, expected %s", drain.name.c_str(),
             describe(drain.ops.back()).c_str(), cycle_text(record->accept, a).c_str(),
             cycle_text(record->raised, a).c_str(), expected.c_str());
    } else {
      h.note("%s: done in %s as expected", drain.name.c_str(), cycle_text(record->raised, a).c_str());
    }
    for (const Held& held : drain.held) {
      const Completion& c = h.completion(held.id);
      if (!held.release && c.done) {
        h.fail("%s: stimulus: the response of core %d left in %llu before the checks",
               drain.name.c_str(), held.core, (unsigned long long)c.respond);
      }
    }
  } else {
    h.fail("%s: no done within %llu cycles, expected %s", drain.name.c_str(),
           (unsigned long long)kDoneLimit, expected.c_str());
  }

  // the FENCE beside raises done as alone, and the matching responses must still be
  // held in that cycle for the case to test anything
  if (beside && beside_alone != ~0ull) {
    const FenceRecord* other = h.fence_of(beside_id);
    uint64_t due = other->accept + broadcast_wait(h, *other) + beside_alone;
    if (other->raised != due) {
      h.fail("%s: %s of core %d accepted in %s raised done in %s, expected %s",
             drain.name.c_str(), describe(drain.beside).c_str(), drain.beside_core,
             cycle_text(other->accept, a).c_str(), cycle_text(other->raised, a).c_str(),
             cycle_text(due, a).c_str());
    } else {
      h.note("%s: done of core %d in %s as expected", drain.name.c_str(), drain.beside_core,
             cycle_text(other->raised, a).c_str());
    }
    for (size_t n = 0; n < drain.held.size(); n++) {
      const Completion& c = h.completion(drain.held[n].id);
      bool matched = false;
      for (const FenceRequest& op : drain.ops) matched |= held_matches(op, drain.held[n], outcomes[n]);
      if (matched && c.done && c.respond <= due) {
        h.fail("%s: stimulus: the held response of core %d left in %s, before the done of "
               "core %d was due",
               drain.name.c_str(), drain.held[n].core, cycle_text(c.respond, a).c_str(),
               drain.beside_core);
      }
    }
  }

  release_all(h, drain);
  check_sources(h, drain);
}

// core 1 and a second core other than the fencer where there is one
int other_core() { return Point::ncores > 2 ? 2 : 0; }

// a core other than 0 and 1 where there is one, else core 1
int third_core() { return Point::ncores > 2 ? 2 : 1; }

uint32_t other_domain() { return 1 % Point::ndomains; }

Context asid_context(World& world, uint32_t domain, uint32_t asid) {
  Context context = world.single(domain, kModeSv39);
  context.asid = asid;
  return context;
}

}  // namespace

GCR_TEST(fence_drain_other, "a FENCE of domain 0 on core 0 raises done in A+4 while core 1 holds an L1 hit of domain 1") {
  start(h);
  World world(h);
  Context context = asid_context(world, 1, 5);
  uint64_t page = mapped(world, context);
  DrainCase drain;
  drain.name = "other";
  drain.fencer = 0;
  drain.ops.push_back(sfence(0, true));
  drain.held.push_back(held_at(1, world, context, page, kL1Hit));
  run_case(h, drain);
}

GCR_TEST(fence_drain_return, "responses of domain 1 held in the return buffer of core 1, and a fetch hit, do not delay a FENCE of domain 0") {
  start(h);
  World world(h);
  Context context = asid_context(world, other_domain(), 5);
  struct Variant {
    const char* name;
    std::vector<int> sources;
    int access;
  };
  std::vector<Variant> variants = {{"L2 hit", {kL2Hit}, kLoad},
                                   {"walk result", {kWalk}, kLoad},
                                   {"three in the return buffer", {kL2Hit, kWalk, kWalk}, kLoad},
                                   {"fetch L1 hit", {kL1Hit}, kFetch},
                                   {"fetch walk result", {kWalk}, kFetch}};
  for (const Variant& variant : variants) {
    DrainCase drain;
    drain.name = std::string("return ") + variant.name;
    drain.fencer = 0;
    drain.ops.push_back(sfence(0, true));
    for (int source : variant.sources) {
      drain.held.push_back(held_at(1, world, context, mapped(world, context), source, variant.access));
    }
    run_case(h, drain);
  }
}

GCR_TEST(fence_drain_own, "a response of another context held on the fencing core does not delay its FENCE") {
  start(h);
  World world(h);
  Context domain_one = asid_context(world, other_domain(), 5);
  Context asid_six = asid_context(world, 0, 6);
  {
    DrainCase drain;
    drain.name = "own other domain";
    drain.ops.push_back(sfence(0, true));
    drain.held.push_back(held_at(0, world, domain_one, mapped(world, domain_one), kL1Hit));
    run_case(h, drain);
  }
  {
    DrainCase drain;
    drain.name = "own walk of another domain";
    drain.ops.push_back(sfence(0, true));
    drain.held.push_back(held_at(0, world, domain_one, mapped(world, domain_one), kWalk));
    run_case(h, drain);
  }
  {
    DrainCase drain;
    drain.name = "own other ASID";
    drain.ops.push_back(with_asid(sfence(0, false), 5));
    drain.held.push_back(held_at(0, world, asid_six, mapped(world, asid_six), kL1Hit));
    run_case(h, drain);
  }
}

GCR_TEST(fence_drain_page, "an address FENCE of another page of the same ASID is not delayed by a held response") {
  start(h);
  World world(h);
  Context context = asid_context(world, other_domain(), 5);
  uint64_t fenced = mapped(world, context);
  for (int variant = 0; variant < 4; variant++) {
    DrainCase drain;
    drain.name = "page variant " + std::to_string(variant);
    drain.fencer = 0;
    FenceRequest fence = with_address(sfence(context.domain, variant & 1), fenced);
    if (variant & 2) fence = with_asid(fence, context.asid);
    drain.ops.push_back(fence);
    uint64_t va = variant == 3 ? world.fresh_va(context, 0) : mapped(world, context);
    int source = variant == 3 ? kWalk : (variant == 2 ? kWalk : kL1Hit);
    drain.held.push_back(held_at(1, world, context, va + 0x10, source));
    run_case(h, drain);
  }
  // a 2 MiB translation held, fenced at a page just past it
  {
    uint64_t va = world.fresh_va(context, 1);
    world.map(context, va, 1, world.fresh_ppn(1), kGood | kRwx);
    DrainCase drain;
    drain.name = "page past a 2 MiB translation";
    drain.ops.push_back(with_asid(with_address(sfence(context.domain, false), va + (2ull << 20)),
                                  context.asid));
    drain.held.push_back(held_at(1, world, context, va + 0x1234, kL1Hit, kLoad, 1));
    run_case(h, drain);
  }
}

GCR_TEST(fence_drain_global, "a held global translation does not delay an ASID-filtered FENCE of its own ASID") {
  start(h);
  World world(h);
  Context context = asid_context(world, other_domain(), 5);
  for (int variant = 0; variant < 4; variant++) {
    DrainCase drain;
    drain.name = "global variant " + std::to_string(variant);
    uint64_t va = mapped(world, context, kPteG);
    FenceRequest fence = with_asid(sfence(context.domain, variant & 1), context.asid);
    if (variant < 2) fence = with_address(fence, va);
    drain.ops.push_back(fence);
    Held held = held_at(1, world, context, va, variant == 3 ? kWalk : kL1Hit);
    held.global = true;
    drain.held.push_back(held);
    run_case(h, drain);
  }
}

GCR_TEST(fence_drain_bare, "held responses without a page-table translation do not delay a FENCE of every entry") {
  start(h);
  World world(h);
  Context context = asid_context(world, other_domain(), 5);
  Context bare;
  bare.domain = context.domain;
  bare.asid = 5;
  for (int variant = 0; variant < 3; variant++) {
    DrainCase drain;
    drain.name = "no table variant " + std::to_string(variant);
    drain.ops.push_back(sfence(0, false));
    Held held;
    if (variant == 0) {
      held = held_at(1, world, bare, 0x12345000, kNoTable);
    } else {
      held = held_at(1, world, context, mapped(world, context), kNoTable);
      held.request.priv = variant == 1 ? kPrivM : 2;
    }
    drain.held.push_back(held);
    run_case(h, drain);
  }
}

GCR_TEST(fence_drain_inval, "INVALs that match no held response complete, and the ORDER after them raises done, as with nothing held") {
  start(h);
  World world(h);
  Context context = asid_context(world, other_domain(), 5);
  {
    DrainCase drain;
    drain.name = "inval other domain";
    drain.ops = {as_op(sfence(0, true), kOpInval), order()};
    drain.held.push_back(held_at(1, world, context, mapped(world, context), kL1Hit));
    run_case(h, drain);
  }
  {
    DrainCase drain;
    drain.name = "two invals other domain";
    drain.ops = {as_op(sfence(0, true), kOpInval), as_op(sfence(0, true), kOpInval), order()};
    drain.held.push_back(held_at(1, world, context, mapped(world, context), kL2Hit));
    run_case(h, drain);
  }
  {
    DrainCase drain;
    drain.name = "inval another page";
    uint64_t fenced = mapped(world, context);
    drain.ops = {as_op(with_asid(with_address(sfence(context.domain, false), fenced), 5), kOpInval),
                 order()};
    drain.held.push_back(held_at(1, world, context, mapped(world, context), kWalk));
    run_case(h, drain);
  }
  {
    DrainCase drain;
    drain.name = "inval global";
    uint64_t va = mapped(world, context, kPteG);
    drain.ops = {as_op(with_asid(sfence(context.domain, true), 5), kOpInval), order()};
    Held held = held_at(1, world, context, va, kL1Hit);
    held.global = true;
    drain.held.push_back(held);
    run_case(h, drain);
  }
  {
    DrainCase drain;
    drain.name = "inval own other domain";
    drain.ops = {as_op(sfence(0, true), kOpInval), order()};
    drain.held.push_back(held_at(0, world, context, mapped(world, context), kL1Hit));
    run_case(h, drain);
  }
}

GCR_TEST(fence_drain_match, "a held response that the operation matches delays its done until the cycle after the one that follows its take") {
  start(h);
  World world(h);
  Context context = asid_context(world, other_domain(), 5);
  auto matched = [&](const char* name, const std::vector<FenceRequest>& ops, Held held) {
    DrainCase drain;
    drain.name = name;
    drain.fencer = 0;
    drain.ops = ops;
    held.release = true;
    drain.held.push_back(held);
    drain.matches = true;
    run_case(h, drain);
  };
  uint64_t va = mapped(world, context);
  matched("match domain", {sfence(context.domain, true)}, held_at(1, world, context, va, kL1Hit));
  va = mapped(world, context);
  matched("match address", {with_asid(with_address(sfence(context.domain, false), va), 5)},
          held_at(1, world, context, va + 0x80, kL1Hit));
  va = mapped(world, context);
  matched("match ASID walk", {with_asid(sfence(context.domain, false), 5)},
          held_at(1, world, context, va, kWalk));
  va = mapped(world, context);
  matched("match L2 hit", {with_address(sfence(0, false), va)},
          held_at(1, world, context, va, kL2Hit));
  va = world.fresh_va(context, 0);
  matched("match fault", {with_asid(with_address(sfence(context.domain, false), va), 5)},
          held_at(1, world, context, va + 0x40, kWalk));
  va = mapped(world, context, kPteG);
  Held global = held_at(1, world, context, va, kL1Hit);
  global.global = true;
  matched("match global", {with_address(sfence(context.domain, true), va)}, global);
  va = mapped(world, context);
  matched("match own", {sfence(context.domain, true)}, held_at(0, world, context, va, kL1Hit));
  va = mapped(world, context);
  matched("match inval", {as_op(sfence(context.domain, true), kOpInval), order()},
          held_at(1, world, context, va, kL1Hit));
  va = mapped(world, context);
  matched("match inval address",
          {as_op(with_asid(with_address(sfence(context.domain, false), va), 5), kOpInval), order()},
          held_at(1, world, context, va, kWalk));
}

GCR_TEST(fence_drain_match_other, "a held response of core 1 that core 0's operation matches delays done, and an unrelated held response of another core does not") {
  start(h);
  World world(h);
  Context context = asid_context(world, other_domain(), 5);
  Context unrelated = asid_context(world, 0, 6);
  for (int variant = 0; variant < 4; variant++) {
    DrainCase drain;
    drain.name = "match beside unrelated variant " + std::to_string(variant);
    drain.fencer = 0;
    uint64_t va = mapped(world, context);
    switch (variant) {
      case 0: drain.ops = {sfence(context.domain, true)}; break;
      case 1: drain.ops = {with_asid(with_address(sfence(context.domain, false), va), 5)}; break;
      case 2: drain.ops = {with_asid(sfence(0, false), 5)}; break;
      default: drain.ops = {as_op(sfence(context.domain, true), kOpInval), order()}; break;
    }
    Held held = held_at(1, world, context, va, variant == 2 ? kWalk : kL1Hit);
    held.release = true;
    drain.held.push_back(held);
    drain.matches = true;
    drain.held.push_back(held_at(other_core(), world, unrelated, mapped(world, unrelated),
                                 variant == 1 ? kWalk : kL1Hit));
    run_case(h, drain);
  }
}

GCR_TEST(fence_drain_beside, "a FENCE of core 0 that matches nothing held raises done as alone while an operation of core 1 or 2 waits for a held response of core 1 that it matches") {
  start(h);
  World world(h);
  Context context = asid_context(world, other_domain(), 5);
  Context unrelated = asid_context(world, 0, 6);
  for (int variant = 0; variant < 4; variant++) {
    DrainCase drain;
    drain.name = "beside variant " + std::to_string(variant);
    drain.fencer = variant & 1 ? third_core() : 1;
    uint64_t va = mapped(world, context);
    Held held = held_at(1, world, context, va, variant == 3 ? kWalk : kL1Hit);
    held.release = true;
    drain.held.push_back(held);
    drain.matches = true;
    drain.beside_core = 0;
    switch (variant) {
      case 0:
        drain.ops = {sfence(context.domain, true)};
        drain.beside = sfence(0, true);
        break;
      case 1:
        drain.ops = {with_asid(with_address(sfence(context.domain, false), va), 5)};
        drain.beside = sfence(0, true);
        break;
      case 2:
        drain.ops = {as_op(sfence(context.domain, true), kOpInval), order()};
        drain.beside = with_address(sfence(0, true), mapped(world, unrelated));
        break;
      default:
        drain.ops = {sfence(context.domain, true)};
        drain.beside = with_asid(sfence(0, true), unrelated.asid);
        break;
    }
    run_case(h, drain);
  }
}
