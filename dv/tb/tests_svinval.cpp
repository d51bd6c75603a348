#include <algorithm>
#include <cstdio>
#include <deque>
#include <string>
#include <vector>

#include "apb.h"
#include "fence_support.h"
#include "harness.h"
#include "port_bits.h"
#include "test_support.h"

using namespace gcr;

namespace {

constexpr uint64_t kL1Hit = 1;
constexpr uint64_t kL2Hit = 7;
constexpr uint64_t kSets = Point::sets_per_bank;
// an ORDER with no invalidation in flight
constexpr uint64_t kOrderAlone = 2;
// no operation is complete before A+4, when one that only clears is
constexpr uint64_t kEarliestDone = 4;
// a scan pass reads each set of a bank once after the broadcast cycle, so no
// scanning operation completes earlier than this after its acceptance
constexpr uint64_t kEarliestScan = kSets;

enum FilterBit { kByAddress = 1, kByAsid = 2, kByVmid = 4, kByDomain = 8 };

const char* op_name(int op) {
  static const char* names[4] = {"FENCE", "INVAL", "ORDER", "code 3"};
  return names[op & 3];
}

FenceRequest with_op(FenceRequest fence, int op) {
  fence.op = op;
  return fence;
}

// an ORDER whose type, address and filters are noise
FenceRequest noisy_order(Harness& h) {
  FenceRequest fence;
  fence.op = kOpOrder;
  fence.type = (int)(h.random() & 3);
  fence.address = h.random();
  fence.address_valid = h.random() & 1;
  fence.asid = (uint32_t)(h.random() & 0xffff);
  fence.asid_valid = h.random() & 1;
  fence.vmid = (uint32_t)(h.random() & 0x3fff);
  fence.vmid_valid = h.random() & 1;
  fence.domain = (uint32_t)(h.random() & 15);
  fence.domain_only = h.random() & 1;
  return fence;
}

// SFENCE.VMA for every ASID, which needs a scan of every set
FenceRequest asid_wide(const Context& context, int op) {
  FenceFilter filter;
  filter.asid = true;
  return with_op(fence_of_type(kSfenceVma, context, 0, filter), op);
}

// SFENCE.VMA without filters: a one-cycle clear of kind S
FenceRequest clear_all(int op, uint32_t domain = 0) {
  FenceRequest fence;
  fence.op = op;
  fence.domain = domain;
  return fence;
}

Fence model_fence(const FenceRequest& f) {
  Fence fence;
  fence.type = f.type;
  fence.address = f.address;
  fence.address_valid = f.address_valid;
  fence.asid = f.asid;
  fence.asid_valid = f.asid_valid;
  fence.vmid = f.vmid;
  fence.vmid_valid = f.vmid_valid;
  fence.domain = f.domain;
  fence.domain_only = f.domain_only;
  return fence;
}

int kind_of_context(const Context& context) {
  if (!context.virt) return kKindS;
  return context.s1mode == kModeBare ? kKindG : kKindVS;
}

const FenceRecord* accepted(Harness& h, int id, const char* what) {
  const FenceRecord* record = h.fence_of(id);
  if (!record) h.fail("%s: not accepted", what);
  return record;
}

// each cycle, the ready of every fence port with each operation code presented
// on every port; ready may not depend on the code
struct ReadyByOp {
  uint64_t cycles = 0;
  void sample(Harness& h) {
    std::vector<unsigned> ready = fence_ready_by_op(h);
    cycles++;
    for (int c = 0; c < Point::ncores; c++) {
      if (ready[c] != 0 && ready[c] != 0xf) {
        h.fail("core %d: s_fence_ready depends on s_fence_op (ready for codes %x)", c, ready[c]);
      }
    }
  }
};

// each cycle, a port whose FENCE, code 3 or ORDER has been accepted in an
// earlier cycle and whose done has not been taken before this one is not ready
struct ReadyWhileWaiting {
  std::vector<int> waiting = std::vector<int>(Point::ncores, -1);
  size_t seen = 0;
  uint64_t checked = 0;
  void sample(Harness& h) {
    for (; seen < h.fence_log.size(); seen++) {
      if (h.fence_log[seen].request.op != kOpInval) waiting[h.fence_log[seen].core] = (int)seen;
    }
    for (int c = 0; c < Point::ncores; c++) {
      if (waiting[c] < 0) continue;
      const FenceRecord& record = h.fence_log[waiting[c]];
      if (record.accept >= h.now || (record.done != ~0ull && record.done < h.now)) continue;
      checked++;
      if (get_bits(h.top->s_fence_ready, c, 1)) {
        h.fail("core %d: s_fence_ready high while its %s accepted in %llu waits for done", c,
               op_name(record.request.op), (unsigned long long)record.accept);
      }
    }
  }
};

// loads of one page from one core in every cycle, to catch an old L1 or L2
// entry used after the done that retires it
struct Hammer {
  struct Stream {
    int core;
    Request request;
  };
  std::vector<Stream> streams;
  bool on = false;
  void sample(Harness& h) {
    if (!on) return;
    for (const Stream& stream : streams) {
      CorePort& port = h.cores[stream.core];
      if (!port.presenting && port.queue.empty()) h.submit(stream.core, stream.request, h.now + 1);
    }
  }
  void stop(Harness& h) {
    on = false;
    for (const Stream& stream : streams) h.cores[stream.core].queue.clear();
    h.drain();
    streams.clear();
  }
};

// one cached page of a case, with the scope of its rewrite
struct Page {
  Context* context = nullptr;
  uint64_t va = 0;   // request address: VA, or GPA for kind G
  uint64_t gpa = 0;  // guest page of a VS page
  int level = 0;
  bool global = false;
  int home = 0;
  std::string what;
  PteScope scope;
};

class Bench {
 public:
  explicit Bench(Harness& harness) : h(harness), world(harness) {}

  Context& add(const Context& context) {
    contexts.push_back(context);
    return contexts.back();
  }

  void clear() {
    pages.clear();
    contexts.clear();
  }

  // a page of the context at `va`, or at a fresh address when va is 0
  Page& map(Context& context, uint64_t va, int level, bool global, const char* what) {
    Page page;
    page.context = &context;
    page.level = level;
    page.global = global;
    page.what = what;
    if (va) {
      world.reserve(context, va, level);
    } else {
      va = world.fresh_va(context, level);
    }
    page.va = va;
    int kind = kind_of_context(context);
    uint64_t flags = kGood | kRwx | (global ? kPteG : 0);
    if (kind == kKindS) {
      world.map(context, va, level, world.fresh_ppn(level), flags);
    } else if (kind == kKindVS) {
      uint64_t gppn = world.fresh_gppn(context, level);
      world.map(context, va, level, gppn, flags);
      world.map_g(context, gppn << 12, level, world.fresh_ppn(level), kGuestLeaf);
      page.gpa = gppn << 12;
    } else {
      world.map(context, va, level, world.fresh_ppn(level), kGuestLeaf);
      page.gpa = va;
    }
    PteScope& scope = page.scope;
    scope.kind = kind;
    scope.domain = context.domain;
    scope.asid = context.asid;
    scope.global = global;
    scope.vmid = context.vmid;
    uint64_t span = 1ull << (12 + 9 * level);
    scope.first = va & ~(span - 1);
    scope.last = scope.first + span - 1;
    scope.leaf = true;
    pages.push_back(page);
    return pages.back();
  }

  Request request(const Page& page, int access) {
    return make_request(*page.context, page.va + ((h.random() & 0xfff) & ~7ull), access);
  }

  // walk every page on its home core, then show that the home core's data
  // TLB hits it and that the L2 answers another core's fetch
  bool cache(const char* what) {
    int first = (int)(h.random() % Point::ncores);
    for (size_t n = 0; n < pages.size(); n++) {
      pages[n].home = (first + (int)n) % Point::ncores;
      h.submit(pages[n].home, request(pages[n], kLoad));
    }
    if (!h.drain(200000)) return false;
    bool ok = true;
    for (const Page& page : pages) {
      int id = issue(h, page.home, request(page, kLoad));
      ok = expect_latency(id, kL1Hit, page, what, "load before, home core") && ok;
    }
    for (const Page& page : pages) {
      int id = issue(h, (page.home + 1) % Point::ncores, request(page, kFetch));
      ok = expect_latency(id, kL2Hit, page, what, "fetch before, next core") && ok;
    }
    return ok;
  }

  // every page to a new frame, under the old-or-new rule
  void rewrite() {
    for (Page& page : pages) {
      Context& context = *page.context;
      uint64_t flags = kGood | kRwx | (page.global ? kPteG : 0);
      if (page.scope.kind == kKindS) {
        scoped_write(h, world, context, page.va, page.level,
                     make_pte(world.fresh_ppn(page.level), flags), true, page.global);
      } else if (page.scope.kind == kKindVS) {
        uint64_t gppn = world.fresh_gppn(context, page.level);
        world.map_g(context, gppn << 12, page.level, world.fresh_ppn(page.level), kGuestLeaf);
        scoped_write(h, world, context, page.va, page.level, make_pte(gppn, flags), true,
                     page.global);
      } else {
        scoped_write(h, world, context, page.va, page.level,
                     make_pte(world.fresh_ppn(page.level), kGuestLeaf), true);
      }
    }
  }

  // after the done that completes `ops`: a page that none of them retires still hits
  // the home core's data TLB and, from its instruction TLB, the L2, where nothing may
  // remove more than the matching rules; then every retired page is fetched and loaded
  // on its home core at once, and each answer is the new translation
  void check(const std::vector<FenceRequest>& ops, const std::string& what) {
    std::vector<const Page*> retired_pages;
    for (const Page& page : pages) {
      bool covered = false;
      bool vs_swept = false;
      bool g_swept = false;
      for (const FenceRequest& f : ops) {
        if (f.op == kOpOrder) continue;
        covered = covered ||
                  fence_effect(model_fence(f), page.scope, page.scope.first) != kFenceKeeps;
        // HFENCE.GVMA with an address may remove every VS entry, and without a VMID the
        // set array clears kind G in one cycle
        bool gvma = f.type == kHfenceGvma || f.type == 3;
        vs_swept = vs_swept || (gvma && f.address_valid && page.scope.kind == kKindVS);
        g_swept = g_swept || (gvma && f.address_valid && !f.vmid_valid && page.scope.kind == kKindG);
      }
      if (covered) {
        retired_pages.push_back(&page);
        continue;
      }
      if (vs_swept) continue;
      if (!g_swept) {
        int id = issue(h, page.home, request(page, kFetch));
        expect_latency(id, kL2Hit, page, what.c_str(), "fetch after, kept in the L2");
        kept++;
      }
      int id = issue(h, page.home, request(page, kLoad));
      expect_latency(id, kL1Hit, page, what.c_str(), "load after, kept in the L1");
      kept++;
    }

    std::vector<int> ids;
    for (const Page* page : retired_pages) {
      ids.push_back(h.submit(page->home, request(*page, kFetch), h.now));
      ids.push_back(h.submit(page->home, request(*page, kLoad), h.now));
    }
    h.drain(200000);
    for (size_t n = 0; n < ids.size(); n++) {
      const Completion& c = h.completion(ids[n]);
      const Page& page = *retired_pages[n / 2];
      retired++;
      if (!c.done) {
        h.fail("%s: %s: no response", what.c_str(), page.what.c_str());
      } else if (!is_current(h, ids[n])) {
        h.fail("%s: %s (%s) %s after done gave %s, the old translation", what.c_str(),
               page.what.c_str(), hex(page.va).c_str(), n % 2 == 0 ? "fetch" : "load",
               c.seen.describe().c_str());
      }
    }
  }

  Harness& h;
  World world;
  std::deque<Context> contexts;
  std::deque<Page> pages;
  int retired = 0;
  int kept = 0;

 private:
  bool expect_latency(int id, uint64_t cycles, const Page& page, const char* what,
                      const char* step) {
    const Completion& c = h.completion(id);
    if (c.done && c.latency() == cycles) return true;
    h.fail("%s: %s (%s, domain %u) %s on core %d took %llu cycles, expected %llu", what,
           page.what.c_str(), hex(page.va).c_str(), page.context->domain, step, c.core,
           c.done ? (unsigned long long)c.latency() : 0ull, (unsigned long long)cycles);
    return false;
  }
};

// every L1 and L2 entry and walk-cache entry goes
void flush(Harness& h) {
  FenceRequest guest = clear_all(kOpFence);
  guest.type = kHfenceGvma;
  fenced(h, 0, clear_all(kOpFence));
  fenced(h, 0, guest);
}

struct OpsCase {
  int op = kOpFence;
  int type = 0;
  int filters = 0;
  int target = kKindS;
};

std::string describe(const OpsCase& item) {
  char text[120];
  static const char* kinds[] = {"S", "VS", "G"};
  std::snprintf(text, sizeof(text), "%s type %d%s%s%s%s, kind %s target", op_name(item.op),
                item.type, item.filters & kByAddress ? " address" : "",
                item.filters & kByAsid ? " asid" : "", item.filters & kByVmid ? " vmid" : "",
                item.filters & kByDomain ? " domain-only" : "",
                kinds[item.target]);
  return text;
}

// the operation of a case on the target context, addressed at `page`
FenceRequest case_fence(Harness& h, const OpsCase& item, const Context& target, const Page& page) {
  FenceRequest f;
  f.op = item.op;
  f.type = item.type;
  bool gvma = item.type == kHfenceGvma || item.type == 3;
  f.address = gvma ? page.gpa : page.va;
  f.address_valid = item.filters & kByAddress;
  f.asid = target.asid;
  f.asid_valid = item.filters & kByAsid;
  f.vmid = target.virt ? target.vmid : (uint32_t)(h.random() & 0x3fff);
  f.vmid_valid = item.filters & kByVmid;
  f.domain = target.domain;
  f.domain_only = item.filters & kByDomain;
  return f;
}

void run_ops_case(Bench& bench, const OpsCase& item, int index) {
  Harness& h = bench.h;
  World& world = bench.world;
  std::string what = "case " + std::to_string(index) + " (" + describe(item) + ")";
  bench.clear();
  flush(h);

  uint32_t domain = (uint32_t)(h.random() % Point::ndomains);
  uint32_t other = (uint32_t)((domain + 1 + h.random() % std::max(1, Point::ndomains - 1)) %
                              Point::ndomains);
  bool large = index & 1;

  // the target context, a sibling that differs only in ASID (VMID for kind G), the
  // same tags in another domain, and contexts of the other kinds
  Context* target = nullptr;
  Page* first = nullptr;
  Page* second = nullptr;
  if (item.target == kKindS) {
    target = &bench.add(world.single(domain, kModeSv39));
    Context& sibling = bench.add(world.single(domain, kModeSv39));
    Context& elsewhere = bench.add(world.single(other, kModeSv39));
    elsewhere.asid = target->asid;
    Context& guest = bench.add(world.guest(domain, kModeSv39, kModeSv39));
    first = &bench.map(*target, 0, 0, false, "target page");
    second = &bench.map(*target, 0, large ? 1 : 0, false, "second target page");
    bench.map(*target, 0, 0, true, "global target page");
    bench.map(sibling, first->va, 0, false, "other ASID, same VA");
    bench.map(elsewhere, first->va, 0, false, "other domain, same ASID and VA");
    bench.map(guest, 0, 0, false, "VS page of the domain");
  } else if (item.target == kKindVS) {
    target = &bench.add(world.guest(domain, kModeSv39, kModeSv39));
    Context& sibling = bench.add(world.guest_space(*target, kModeSv39));
    Context& elsewhere = bench.add(world.guest(other, kModeSv39, kModeSv39));
    elsewhere.vmid = target->vmid;
    elsewhere.asid = target->asid;
    Context& guest = bench.add(world.guest(domain, kModeSv39, kModeSv39));
    Context& single = bench.add(world.single(domain, kModeSv39));
    first = &bench.map(*target, 0, 0, false, "target page");
    second = &bench.map(*target, 0, large ? 1 : 0, false, "second target page");
    bench.map(*target, 0, 0, true, "global target page");
    bench.map(sibling, first->va, 0, false, "other ASID, same VMID and VA");
    bench.map(elsewhere, first->va, 0, false, "other domain, same VMID, ASID and VA");
    bench.map(guest, 0, 0, false, "VS page of another VMID");
    bench.map(single, 0, 0, false, "S page of the domain");
  } else {
    target = &bench.add(world.guest(domain, kModeBare, kModeSv39));
    Context& sibling = bench.add(world.guest(domain, kModeBare, kModeSv39));
    Context& elsewhere = bench.add(world.guest(other, kModeBare, kModeSv39));
    elsewhere.vmid = target->vmid;
    Context& guest = bench.add(world.guest(domain, kModeSv39, kModeSv39));
    Context& single = bench.add(world.single(domain, kModeSv39));
    first = &bench.map(*target, 0, 0, false, "target page");
    second = &bench.map(*target, 0, large ? 1 : 0, false, "second target page");
    bench.map(sibling, first->va, 0, false, "other VMID, same GPA");
    bench.map(elsewhere, first->va, 0, false, "other domain, same VMID and GPA");
    bench.map(guest, 0, 0, false, "VS page of another VMID");
    bench.map(single, 0, 0, false, "S page of the domain");
  }
  if (!bench.cache(what.c_str())) return;
  bench.rewrite();

  int core = (int)(h.random() % Point::ncores);
  std::vector<FenceRequest> ops;
  if (item.op == kOpOrder) {
    ops.push_back(noisy_order(h));
  } else {
    ops.push_back(case_fence(h, item, *target, *first));
    if (item.op == kOpInval) {
      if (item.filters & 1) ops.push_back(case_fence(h, item, *target, *second));
      ops.push_back(noisy_order(h));
    }
  }
  std::vector<int> ids;
  for (const FenceRequest& f : ops) ids.push_back(h.submit_fence(core, f, h.now));
  if (!wait_fence(h, ids.back())) return;
  for (size_t n = 0; n < ids.size(); n++) {
    const FenceRecord* record = accepted(h, ids[n], what.c_str());
    if (!record) return;
    bool own_done = ops[n].op != kOpInval;
    if (own_done && record->raised <= record->accept) {
      h.fail("%s: %s done in %llu, accepted in %llu", what.c_str(), op_name(ops[n].op),
             (unsigned long long)record->raised, (unsigned long long)record->accept);
    }
  }
  if (h.verbose) {
    for (const FenceRequest& f : ops) h.note("%s: %s", what.c_str(), gcr::describe(f).c_str());
  }
  bench.check(ops, what);
}

}  // namespace

GCR_TEST(svinval_ops, "FENCE, INVAL then ORDER, and code 3 of every type and filter, and ORDERs with noise in every field: pages cached in L1 and L2 and rewritten are new after done, the rest still hit") {
  start(h);
  h.axi.latency_min = 1;
  h.axi.latency_max = 4;
  Bench bench(h);
  std::vector<OpsCase> cases;
  for (int op : {kOpFence, kOpInval, kOpReserved}) {
    for (int type = 0; type < 4; type++) {
      for (int filters = 0; filters < 16; filters++) {
        OpsCase item;
        item.op = op;
        item.type = type;
        item.filters = filters;
        if (type == kSfenceVma) item.target = kKindS;
        else if (type == kHfenceVvma) item.target = kKindVS;
        else item.target = filters & 1 ? kKindG : kKindVS;
        // the address filter picks the target kind of HFENCE.GVMA; alternate it by op
        if (type >= kHfenceGvma && op == kOpInval) item.target = filters & 1 ? kKindVS : kKindG;
        cases.push_back(item);
      }
    }
  }
  for (int n = 0; n < 12; n++) {
    OpsCase item;
    item.op = kOpOrder;
    item.type = n & 3;
    item.target = n % 3 == 0 ? kKindS : (n % 3 == 1 ? kKindVS : kKindG);
    cases.push_back(item);
  }
  size_t total = cases.size();
  size_t count = std::min<size_t>(total, plusarg_number("cases", total));
  size_t offset = count < total ? (size_t)(h.random() % (total / count)) : 0;
  for (size_t k = 0; k < count && !h.failed(); k++) {
    size_t index = offset + k * total / count;
    run_ops_case(bench, cases[index], (int)index);
  }
  h.note("svinval_ops: %zu of %zu cases, %d translations retired, %d hits kept", count, total,
         bench.retired, bench.kept);
  if (bench.retired == 0 || bench.kept == 0) h.fail("svinval_ops: nothing was checked");
}

namespace {

// two scanning INVALs back to back and a third operation on one core; returns
// the third's done minus the first INVAL's acceptance, or ~0
uint64_t slots_round(Harness& h, const Context& context, int core, const FenceRequest& third,
                     const char* what) {
  int a = h.submit_fence(core, asid_wide(context, kOpInval), h.now + 1);
  int b = h.submit_fence(core, asid_wide(context, kOpInval), h.now + 1);
  int c = h.submit_fence(core, third, h.now + 1);
  int last = c;
  if (!h.run_until([&] { return h.fence_of(c) != nullptr; }, 20000, "third operation accepted")) {
    return ~0ull;
  }
  if (third.op == kOpInval) last = h.submit_fence(core, noisy_order(h), h.now);
  if (!wait_fence(h, last)) return ~0ull;
  const FenceRecord* first = accepted(h, a, what);
  const FenceRecord* second = accepted(h, b, what);
  const FenceRecord* record = accepted(h, c, what);
  const FenceRecord* done = accepted(h, last, what);
  if (!first || !second || !record || !done) return ~0ull;
  if (second->accept != first->accept + 1) {
    h.fail("%s: core %d took the second INVAL %llu cycles after the first, expected the next cycle",
           what, core, (unsigned long long)(second->accept - first->accept));
  }
  if (record->accept < first->accept + kEarliestScan) {
    h.fail("%s: core %d took a %s %llu cycles after the first of two scanning INVALs, before a "
           "slot could free (%llu)",
           what, core, op_name(third.op), (unsigned long long)(record->accept - first->accept),
           (unsigned long long)kEarliestScan);
  }
  if (done->raised < second->accept + kEarliestScan) {
    h.fail("%s: core %d: done of the %s %llu cycles after the second scanning INVAL, before its "
           "scan could finish (%llu)",
           what, core, op_name(done->request.op), (unsigned long long)(done->raised - second->accept),
           (unsigned long long)kEarliestScan);
  }
  return done->raised - first->accept;
}

}  // namespace

GCR_TEST(svinval_slots, "two INVALs take both slots back to back and a third operation waits for a slot, ready is the same for every code, a FENCE behind two INVALs is done no earlier than an ORDER, ready low while done waits, one done per FENCE or ORDER and none per INVAL") {
  start(h);
  World world(h);
  Context context = world.single(0, kModeSv39);
  ReadyByOp by_op;
  ReadyWhileWaiting waiting;
  h.on_cycle = [&] {
    by_op.sample(h);
    waiting.sample(h);
  };

  // both slots full, then each kind of third operation
  int rounds = (int)plusarg_number("rounds", 2 * Point::ncores);
  for (int round = 0; round < rounds && !h.failed(); round++) {
    int core = (int)(h.random() % Point::ncores);
    static const int thirds[4] = {kOpInval, kOpFence, kOpOrder, kOpReserved};
    int op = thirds[round % 4];
    FenceRequest third = op == kOpOrder ? noisy_order(h) : clear_all(op);
    if (op != kOpOrder && (round & 4)) {
      FenceFilter filter;
      filter.address = true;
      third = with_op(fence_for(context, world.fresh_va(context, 0), filter), op);
    }
    slots_round(h, context, core, third, "slots");
    h.run(h.random() % 8);
  }

  // the same two INVALs ahead of an ORDER and of each FENCE: the FENCE's done is no
  // earlier than the ORDER's
  int core = (int)(h.random() % Point::ncores);
  h.run(20);
  uint64_t order = slots_round(h, context, core, noisy_order(h), "ORDER behind two INVALs");
  h.run(20);
  uint64_t clear = slots_round(h, context, core, clear_all(kOpFence), "FENCE behind two INVALs");
  h.run(20);
  FenceFilter filter;
  filter.address = true;
  FenceRequest probe = fence_for(context, world.fresh_va(context, 0), filter);
  uint64_t address = slots_round(h, context, core, probe, "address FENCE behind two INVALs");
  h.run(20);
  uint64_t reserved = slots_round(h, context, core, clear_all(kOpReserved), "code 3 behind two INVALs");
  h.note("behind two scanning INVALs, from the first: ORDER done %llu, clearing FENCE %llu, "
         "address FENCE %llu, code 3 %llu cycles",
         (unsigned long long)order, (unsigned long long)clear, (unsigned long long)address,
         (unsigned long long)reserved);
  // both are raised once the two INVALs are complete, an ORDER at the latest in the cycle
  // after and a FENCE in the cycle in which it is complete itself or the cycle after
  for (uint64_t fence : {clear, address, reserved}) {
    if (order != ~0ull && fence + 1 < order) {
      h.fail("a FENCE behind two INVALs was done %llu cycles after the first, the ORDER in the "
             "same place %llu", (unsigned long long)fence, (unsigned long long)order);
    }
  }

  // done held: ready stays low and done stays valid until taken, and the port is ready
  // in the cycle after
  for (int round = 0; round < 8 && !h.failed(); round++) {
    int c = (int)(h.random() % Point::ncores);
    FencePort& port = h.fence_ports[c];
    port.done_readiness = Readiness::Hold;
    std::vector<int> ids;
    for (int n = 0; n < round % 3; n++) {
      FenceFilter address_filter;
      address_filter.address = true;
      ids.push_back(h.submit_fence(
          c, with_op(fence_for(context, world.fresh_va(context, 0), address_filter), kOpInval),
          h.now));
    }
    FenceRequest last = round & 1 ? noisy_order(h) : clear_all(round & 2 ? kOpReserved : kOpFence);
    ids.push_back(h.submit_fence(c, last, h.now));
    h.run_until([&] {
      const FenceRecord* record = h.fence_of(ids.back());
      return record && record->raised != ~0ull;
    }, 20000, "done raised");
    uint64_t hold = 20 + h.random() % 40;
    h.run(hold);
    const FenceRecord* record = h.fence_of(ids.back());
    if (!record || record->done != ~0ull) {
      h.fail("core %d: done taken while done_ready was low", c);
    }
    if (!get_bits(h.top->s_fence_done_valid, c, 1)) {
      h.fail("core %d: done of the %s not valid after %llu cycles held", c, op_name(last.op),
             (unsigned long long)hold);
    }
    port.done_readiness = Readiness::Always;
    if (!wait_fence(h, ids.back())) break;
    record = h.fence_of(ids.back());
    uint64_t taken = record->done;
    bool ready_after = false;
    h.on_cycle = [&] {
      by_op.sample(h);
      waiting.sample(h);
      if (h.now == taken + 1) ready_after = get_bits(h.top->s_fence_ready, c, 1);
    };
    h.run_until([&] { return h.now > taken + 1; }, 10, "cycle after done");
    if (!ready_after) {
      h.fail("core %d: s_fence_ready low in the cycle after the done of its %s was taken", c,
             op_name(last.op));
    }
    h.on_cycle = [&] {
      by_op.sample(h);
      waiting.sample(h);
    };
  }

  // INVALs alone raise no done
  for (int c = 0; c < Point::ncores; c++) {
    h.submit_fence(c, asid_wide(context, kOpInval), h.now);
    FenceFilter address_filter;
    address_filter.address = true;
    h.submit_fence(c, with_op(fence_for(context, world.fresh_va(context, 0), address_filter),
                              kOpInval), h.now);
  }
  h.run(3 * kSets + 200);
  for (int c = 0; c < Point::ncores; c++) h.submit_fence(c, noisy_order(h), h.now);
  h.run_until([&] { return h.fences_idle(); }, 20000, "ORDERs");
  h.on_cycle = nullptr;

  uint64_t invals = 0;
  for (int c = 0; c < Point::ncores; c++) {
    const FencePort& port = h.fence_ports[c];
    invals += port.inval_count;
    if (port.accepted_count != port.done_count) {
      h.fail("core %d: %llu FENCEs and ORDERs accepted, %llu dones", c,
             (unsigned long long)port.accepted_count, (unsigned long long)port.done_count);
    }
  }
  for (const FenceRecord& record : h.fence_log) {
    if (record.raised == ~0ull) {
      h.fail("core %d: %s accepted in %llu never completed", record.core, op_name(record.request.op),
             (unsigned long long)record.accept);
    }
  }
  h.note("slots: %llu INVALs, ready compared for every code in %llu cycles, ready low while "
         "waiting in %llu port cycles",
         (unsigned long long)invals, (unsigned long long)by_op.cycles,
         (unsigned long long)waiting.checked);
}

namespace {

// a page cached in one core's data TLB and in the L2, loaded by that core in
// every cycle while an INVAL that retires it and the ORDER after it run
struct Watched {
  Context* context = nullptr;
  uint64_t va = 0;
  uint64_t gpa = 0;
  int core = 0;
};

Watched watched_page(Harness& h, World& world, Context& context, int core) {
  Watched page;
  page.context = &context;
  page.core = core;
  int kind = kind_of_context(context);
  page.va = world.fresh_va(context, 0);
  if (kind == kKindVS) {
    uint64_t gppn = world.fresh_gppn(context, 0);
    world.map(context, page.va, 0, gppn, kGood | kRwx);
    world.map_g(context, gppn << 12, 0, world.fresh_ppn(0), kGuestLeaf);
    page.gpa = gppn << 12;
  } else {
    world.map(context, page.va, 0, world.fresh_ppn(0), kind == kKindG ? kGuestLeaf : kGood | kRwx);
    page.gpa = page.va;
  }
  issue(h, core, make_request(context, page.va, kLoad));
  return page;
}

void rewrite(Harness& h, World& world, Watched& page) {
  Context& context = *page.context;
  int kind = kind_of_context(context);
  if (kind == kKindVS) {
    uint64_t gppn = world.fresh_gppn(context, 0);
    world.map_g(context, gppn << 12, 0, world.fresh_ppn(0), kGuestLeaf);
    scoped_write(h, world, context, page.va, 0, make_pte(gppn, kGood | kRwx), true);
  } else {
    scoped_write(h, world, context, page.va, 0,
                 make_pte(world.fresh_ppn(0), kind == kKindG ? kGuestLeaf : kGood | kRwx), true);
  }
}

void expect_new(Harness& h, const Watched& page, const char* what) {
  for (int core : {page.core, (page.core + 1) % Point::ncores}) {
    int id = issue(h, core, make_request(*page.context, page.va + 0x18, kLoad));
    if (!is_current(h, id)) {
      h.fail("%s: core %d got %s after the done, the old translation", what, core,
             h.completion(id).seen.describe().c_str());
    }
  }
}

// INVAL classes by the set-array action they take
enum InvalClass { kAddressProbe, kScan, kClear };

// an INVAL of the type that retires the watched page, in the given class
FenceRequest inval_for(int type, int cls, const Context& context, const Watched& page) {
  FenceFilter filter;
  if (type == kSfenceVma || type == kHfenceVvma) {
    filter.address = cls == kAddressProbe;
    filter.asid = cls == kScan;
  } else {
    filter.address = cls == kAddressProbe;
    filter.vmid = cls != kClear;
  }
  bool gvma = type == kHfenceGvma || type == 3;
  return with_op(fence_of_type(type, context, gvma ? page.gpa : page.va, filter), kOpInval);
}

uint64_t earliest(int cls) { return cls == kScan ? kEarliestScan : kEarliestDone; }

const char* class_name(int cls) {
  static const char* names[3] = {"address", "scanning", "clearing"};
  return names[cls];
}

}  // namespace

GCR_TEST(svinval_order, "an ORDER alone is done within two cycles; an ORDER or FENCE after an INVAL of each type and set-array action is done only once the INVAL is complete and retires what it matches; cores at once wait for their own INVALs only") {
  start(h);
  h.axi.latency_min = 4;
  h.axi.latency_max = 12;
  World world(h);
  Hammer hammer;
  h.on_cycle = [&] { hammer.sample(h); };

  // nothing in flight
  uint64_t worst_alone = 0;
  for (int n = 0; n < 4 * std::min(Point::ncores, 4); n++) {
    int core = n % Point::ncores;
    int id = fence_and_wait(h, core, noisy_order(h));
    const FenceRecord* record = accepted(h, id, "ORDER alone");
    if (!record || record->raised == ~0ull) return;
    uint64_t latency = record->raised - record->accept;
    worst_alone = std::max(worst_alone, latency);
    if (latency > kOrderAlone) {
      h.fail("core %d: ORDER with nothing in flight done %llu cycles after acceptance, expected "
             "at most %llu", core, (unsigned long long)latency, (unsigned long long)kOrderAlone);
    }
    h.run(h.random() % 4);
  }

  // one INVAL of each type and class, then an ORDER or a FENCE, with the page it
  // retires loaded in every cycle
  std::deque<Context> contexts;
  int pairs = 0;
  // a short run keeps eight pairs that still hold every type and class
  bool short_run = plusarg_number("short", 0) != 0;
  for (int type = 0; type < 4; type++) {
    for (int cls = kAddressProbe; cls <= kClear; cls++) {
      for (int behind = 0; behind < 2; behind++) {
        if (short_run && (type + cls) % 3 != 0) continue;
        uint32_t domain = (uint32_t)(h.random() % Point::ndomains);
        int core = (int)(h.random() % Point::ncores);
        if (type == kSfenceVma) contexts.push_back(world.single(domain, kModeSv39));
        else if (type == kHfenceVvma || behind) contexts.push_back(world.guest(domain, kModeSv39, kModeSv39));
        else contexts.push_back(world.guest(domain, kModeBare, kModeSv39));
        Context& context = contexts.back();
        Watched page = watched_page(h, world, context, core);
        rewrite(h, world, page);
        hammer.streams.push_back({core, make_request(context, page.va + 8, kLoad)});
        hammer.on = true;
        h.run(4);
        FenceRequest inval = inval_for(type, cls, context, page);
        // the FENCE clears kind S of another domain only, so that the INVAL alone retires the page
        uint32_t other = (domain + 1) % Point::ndomains;
        FenceRequest last = behind ? clear_all(kOpFence, other) : noisy_order(h);
        if (behind) last.domain_only = true;
        int a = h.submit_fence(core, inval, h.now);
        int b = h.submit_fence(core, last, h.now);
        if (!wait_fence(h, b)) return;
        h.run(3);
        hammer.stop(h);
        const FenceRecord* first = accepted(h, a, "INVAL");
        const FenceRecord* second = accepted(h, b, "ORDER");
        if (!first || !second) return;
        std::string what = std::string(op_name(last.op)) + " after a " + class_name(cls) +
                           " INVAL of type " + std::to_string(type);
        if (second->raised < first->accept + earliest(cls)) {
          h.fail("%s: done %llu cycles after the INVAL's acceptance, before it could be complete "
                 "(%llu)", what.c_str(), (unsigned long long)(second->raised - first->accept),
                 (unsigned long long)earliest(cls));
        }
        if (h.verbose) {
          h.note("%s: done %llu cycles after the INVAL", what.c_str(),
                 (unsigned long long)(second->raised - first->accept));
        }
        expect_new(h, page, what.c_str());
        pairs++;
      }
    }
  }

  // every core at once: even cores scan, odd cores clear or probe; each ORDER waits
  // for its own core's INVALs and not for another core's scan
  int rounds = (int)plusarg_number("rounds", 6);
  for (int round = 0; round < rounds && !h.failed(); round++) {
    contexts.clear();
    std::vector<Watched> pages;
    for (int c = 0; c < Point::ncores; c++) {
      contexts.push_back(world.single((uint32_t)(h.random() % Point::ndomains), kModeSv39));
      pages.push_back(watched_page(h, world, contexts.back(), c));
    }
    for (int c = 0; c < Point::ncores; c++) {
      rewrite(h, world, pages[c]);
      hammer.streams.push_back({c, make_request(contexts[c], pages[c].va + 8, kLoad)});
    }
    hammer.on = true;
    h.run(4);
    uint64_t when = h.now + 2;
    std::vector<int> classes, invals, orders;
    for (int c = 0; c < Point::ncores; c++) {
      int cls = c % 2 == 0 ? kScan : (round & 1 ? kClear : kAddressProbe);
      classes.push_back(cls);
      invals.push_back(h.submit_fence(c, inval_for(kSfenceVma, cls, contexts[c], pages[c]), when));
      if (round & 2) h.submit_fence(c, inval_for(kSfenceVma, kAddressProbe, contexts[c], pages[c]), when);
      orders.push_back(h.submit_fence(c, round & 4 ? clear_all(kOpFence) : noisy_order(h), when));
    }
    if (!h.run_until([&] { return h.fences_idle(); }, 20000, "every core's ORDER")) return;
    h.run(3);
    hammer.stop(h);
    uint64_t first_scan_done = ~0ull;
    uint64_t accept = ~0ull;
    for (int c = 0; c < Point::ncores; c++) {
      const FenceRecord* inval = h.fence_of(invals[c]);
      const FenceRecord* order = h.fence_of(orders[c]);
      if (!inval || !order) return;
      accept = std::min(accept, inval->accept);
      if (inval->accept != h.fence_of(invals[0])->accept) {
        h.fail("round %d: core %d's INVAL accepted in %llu, core 0's in %llu", round, c,
               (unsigned long long)inval->accept,
               (unsigned long long)h.fence_of(invals[0])->accept);
      }
      if (order->raised < inval->accept + earliest(classes[c])) {
        h.fail("round %d: core %d's %s done %llu cycles after its %s INVAL, before that could be "
               "complete", round, c, op_name(order->request.op),
               (unsigned long long)(order->raised - inval->accept), class_name(classes[c]));
      }
      if (classes[c] == kScan) first_scan_done = std::min(first_scan_done, order->raised);
      expect_new(h, pages[c], "several cores");
    }
    // a core that only clears finishes before any scan could; address probes share the one
    // fence lane with every core's probes, so they are not timed here
    bool clears = (round & 1) && !(round & 2);
    for (int c = 1; c < Point::ncores && clears; c += 2) {
      const FenceRecord* order = h.fence_of(orders[c]);
      if (order->raised >= accept + kEarliestScan) {
        h.fail("round %d: core %d's %s behind %s INVALs done %llu cycles after acceptance, as "
               "late as another core's scan (first scan done after %llu)",
               round, c, op_name(order->request.op), class_name(classes[c]),
               (unsigned long long)(order->raised - accept),
               (unsigned long long)(first_scan_done - accept));
      }
    }
  }
  h.on_cycle = nullptr;
  h.note("svinval_order: longest ORDER alone %llu cycles, %d INVAL pairs", (unsigned long long)worst_alone,
         pairs);
}

GCR_TEST(svinval_reset, "reset while INVALs, FENCEs and ORDERs are in flight raises no done for them; operations presented in the first cycle after reset are accepted in that cycle and complete") {
  start(h);
  World world(h);
  h.axi.value_at_return = true;
  Context context = world.single(0, kModeSv39);
  int rounds = (int)plusarg_number("rounds", 8);
  for (int round = 0; round < rounds && !h.failed(); round++) {
    uint64_t va = world.fresh_va(context, 0);
    world.map(context, va, 0, world.fresh_ppn(0), kGood | kRwx);
    for (int c = 0; c < Point::ncores; c++) issue(h, c, make_request(context, va + 8 * c, kLoad));
    scoped_write(h, world, context, va, 0, make_pte(world.fresh_ppn(0), kGood | kRwx), true);

    // every core fills both slots and sends a FENCE or an ORDER; some hold their done
    std::vector<int> ids;
    uint64_t when = h.now + 1;
    for (int c = 0; c < Point::ncores; c++) {
      h.fence_ports[c].done_readiness = (round + c) % 3 == 0 ? Readiness::Hold : Readiness::Always;
      ids.push_back(h.submit_fence(c, asid_wide(context, kOpInval), when));
      FenceFilter filter;
      filter.address = true;
      ids.push_back(h.submit_fence(c, with_op(fence_for(context, va, filter), kOpInval), when));
      ids.push_back(h.submit_fence(c, (round + c) & 1 ? noisy_order(h) : clear_all(kOpFence), when));
    }
    // reset from right after the first acceptance up to a scan's length later
    h.run_until([&] { return h.fence_of(ids[0]) != nullptr; }, 2000, "first INVAL accepted");
    h.run(round * kSets / std::max(1, rounds - 1));
    size_t logged = h.fence_log.size();
    for (FencePort& port : h.fence_ports) {
      port.queue.clear();
      port.done_readiness = Readiness::Always;
    }
    h.hold_reset(true);
    h.run(1 + round % 3);

    // round 0 leaves the ports idle after reset, so that any done is one for an abandoned
    // operation; the others present an operation on every port in the first cycle
    std::vector<int> ops;
    if (round > 0) {
      for (int c = 0; c < Point::ncores; c++) {
        FencePort& port = h.fence_ports[c];
        static const int codes[4] = {kOpInval, kOpFence, kOpOrder, kOpReserved};
        int op = codes[(round + c) % 4];
        port.current = op == kOpOrder ? noisy_order(h) : clear_all(op);
        port.current_id = -1;
        port.presenting = true;
        ops.push_back(op);
      }
    }
    h.hold_reset(false);
    uint64_t first_cycle = h.now;
    h.run(1);
    for (int c = 0; c < Point::ncores && round > 0; c++) {
      const FenceRecord* record = nullptr;
      for (size_t n = logged; n < h.fence_log.size(); n++) {
        if (h.fence_log[n].core == c) record = &h.fence_log[n];
      }
      if (!record || record->accept != first_cycle) {
        h.fail("round %d: core %d's %s presented in the first cycle after reset was not accepted "
               "in it", round, c, op_name(ops[c]));
      }
    }
    h.run(round == 0 ? 3 * kSets + 100 : 1);

    // the operations after reset complete. Reset leaves nothing to probe, so a clearing
    // FENCE or code 3 is done in A+4 from the cycle before its broadcast, and an ORDER
    // with nothing before it within two cycles
    for (int c = 0; c < Point::ncores && round > 0; c++) {
      if (ops[c] == kOpInval) h.submit_fence(c, noisy_order(h), h.now);
    }
    if (!h.run_until([&] { return h.fences_idle(); }, 20000, "operations after reset")) return;
    uint64_t broadcast = first_cycle;
    for (size_t n = logged; n < h.fence_log.size(); n++) {
      const FenceRecord& record = h.fence_log[n];
      if (record.accept != first_cycle) continue;
      uint64_t latency = record.raised - record.accept;
      if (record.request.op == kOpOrder) {
        if (latency > kOrderAlone) {
          h.fail("round %d: core %d's ORDER in the first cycle after reset done %llu cycles after "
                 "acceptance", round, record.core, (unsigned long long)latency);
        }
        continue;
      }
      broadcast++;
      uint64_t due = broadcast - 1 + kEarliestDone;
      if (record.request.op != kOpInval && record.raised != due) {
        h.fail("round %d: core %d's %s in the first cycle after reset done %llu cycles after "
               "acceptance, expected %llu", round, record.core, op_name(record.request.op),
               (unsigned long long)latency, (unsigned long long)(due - record.accept));
      }
    }

    // both slots are free again
    h.wait_for_key(Point::ndomains - 1, 20000);
    int core = round % Point::ncores;
    int a = h.submit_fence(core, asid_wide(context, kOpInval), h.now);
    int b = h.submit_fence(core, asid_wide(context, kOpInval), h.now);
    int order = h.submit_fence(core, noisy_order(h), h.now);
    if (!wait_fence(h, order)) return;
    if (h.fence_of(b)->accept != h.fence_of(a)->accept + 1) {
      h.fail("round %d: after reset core %d took two INVALs %llu cycles apart", round, core,
             (unsigned long long)(h.fence_of(b)->accept - h.fence_of(a)->accept));
    }
    for (int c = 0; c < Point::ncores; c++) {
      int id = issue(h, c, make_request(context, va + 16 * c, kLoad));
      if (!is_current(h, id)) h.fail("round %d: core %d got the old translation", round, c);
    }
  }
}

GCR_TEST(svinval_csr, "the FENCE counter of the issuing domain counts INVALs, FENCEs and code 3 and no ORDER; FEATURES has Svinval and VERSION reads release 1.4") {
  start(h);
  Registers r(h);
  r.sync_keys_from_entropy();

  ApbResult version = r.apb.read(kRegVersion);
  uint32_t major = (version.data & GCR_VERSION_MAJOR_MASK) >> GCR_VERSION_MAJOR_SHIFT;
  uint32_t minor = (version.data & GCR_VERSION_MINOR_MASK) >> GCR_VERSION_MINOR_SHIFT;
  if (version.error || major != 1 || minor != 4) {
    h.fail("VERSION reads %08x (release %u.%u), expected release 1.4", version.data, major, minor);
  }
  constexpr uint32_t kSvinvalBit = 3;
  static_assert(GCR_FEATURES_SVINVAL == 1u << kSvinvalBit, "Svinval in FEATURES bit 3");
  ApbResult features = r.apb.read(kRegFeatures);
  uint32_t expected = GCR_FEATURES_SVNAPOT | GCR_FEATURES_SVADU | GCR_FEATURES_SV57 |
                      (1u << kSvinvalBit);
  if (features.error || features.data != expected) {
    h.fail("FEATURES reads %08x, expected %08x (Svinval in bit %u)", features.data, expected,
           kSvinvalBit);
  }
  r.expect_counters("after reset");

  // batches on every core: INVALs, then an ORDER or a FENCE, with random domains
  int batches = (int)plusarg_number("batches", 12);
  uint64_t counted = 0;
  uint64_t orders = 0;
  for (int batch = 0; batch < batches; batch++) {
    std::vector<int> invals;
    for (int c = 0; c < Point::ncores; c++) {
      int count = (int)(h.random() % 3);
      for (int n = 0; n < count; n++) {
        FenceRequest inval = noisy_order(h);
        inval.op = kOpInval;
        if (h.random() % 4) inval.domain = (uint32_t)(h.random() % Point::ndomains);
        invals.push_back(h.submit_fence(c, inval, h.now));
      }
    }
    // INVALs count at acceptance, before any ORDER
    if (!h.run_until([&] {
          for (int id : invals) {
            if (!h.fence_of(id)) return false;
          }
          return true;
        }, 20000, "INVALs accepted")) {
      return;
    }
    for (int id : invals) {
      const FenceRecord* record = h.fence_of(id);
      if (record->request.domain < (uint32_t)Point::ndomains) {
        r.model.count((int)record->request.domain, kCountFence);
        counted++;
      }
    }
    r.settle();
    r.expect_counters("after INVALs");
    for (int c = 0; c < Point::ncores; c++) {
      FenceRequest last = noisy_order(h);
      int pick = (int)(h.random() % 3);
      last.op = pick == 0 ? kOpOrder : (pick == 1 ? kOpFence : kOpReserved);
      if (h.random() % 4) last.domain = (uint32_t)(h.random() % Point::ndomains);
      h.submit_fence(c, last, h.now);
      if (last.op != kOpOrder && last.domain < (uint32_t)Point::ndomains) {
        r.model.count((int)last.domain, kCountFence);
        counted++;
      }
      orders += last.op == kOpOrder;
    }
    if (!h.run_until([&] { return h.fences_idle(); }, 20000, "batch done")) return;
    r.settle();
    r.expect_counters("after the batch");
  }
  h.note("svinval_csr: %llu operations counted, %llu ORDERs not counted", (unsigned long long)counted,
         (unsigned long long)orders);
}
