#include <algorithm>
#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "apb.h"
#include "fence_support.h"
#include "harness.h"
#include "test_support.h"

using namespace gcr;

namespace {

constexpr uint64_t kLeaf = kGood | kRwx;
constexpr uint64_t kClearLeaf = kPteV | kRwx;
constexpr uint64_t kGuestData = kGood | kRwx | kPteU;

const int kModes[3] = {kModeSv39, kModeSv48, kModeSv57};

FenceRequest inval_of(FenceRequest fence) {
  fence.op = kOpInval;
  return fence;
}

// the block ignores everything of an ORDER but its code, so the rest is noise
FenceRequest order_of(Harness& h) {
  FenceRequest order;
  order.op = kOpOrder;
  order.type = (int)(h.random() % 4);
  order.address = h.random();
  order.address_valid = h.random() & 1;
  order.asid = (uint32_t)h.random() & 0xffff;
  order.asid_valid = h.random() & 1;
  order.vmid = (uint32_t)h.random() & 0x3fff;
  order.vmid_valid = h.random() & 1;
  order.domain = (uint32_t)h.random() & 0xf;
  order.domain_only = h.random() & 1;
  return order;
}

// INVALs of one core and the ORDER behind them
struct Batch {
  int core = 0;
  std::vector<int> invals;
  int order = -1;
};

int add_inval(Harness& h, Batch& batch, const FenceRequest& fence, uint64_t when) {
  int id = h.submit_fence(batch.core, inval_of(fence), when);
  batch.invals.push_back(id);
  return id;
}

void close_batch(Harness& h, Batch& batch, uint64_t when) {
  batch.order = h.submit_fence(batch.core, order_of(h), when);
}

int log_index(const Harness& h, int id) {
  const FenceRecord* record = h.fence_of(id);
  return record ? (int)(record - h.fence_log.data()) : -1;
}

// the ORDER's done, and every INVAL of the batch completed by it
bool finish_batch(Harness& h, const Batch& batch, const std::string& what,
                  uint64_t limit = 20000) {
  if (batch.order < 0 || !wait_fence(h, batch.order, limit)) {
    h.fail("%s: no done for the ORDER of core %d", what.c_str(), batch.core);
    return false;
  }
  int order = log_index(h, batch.order);
  for (int id : batch.invals) {
    const FenceRecord* record = h.fence_of(id);
    if (!record || record->completed_by != order || record->raised == ~0ull) {
      h.fail("%s: an INVAL of core %d was not completed by the ORDER behind it", what.c_str(),
             batch.core);
      return false;
    }
  }
  return true;
}

uint64_t accept_of(const Harness& h, int id) {
  const FenceRecord* record = h.fence_of(id);
  return record ? record->accept : ~0ull;
}

uint64_t raised_of(const Harness& h, int id) {
  const FenceRecord* record = h.fence_of(id);
  return record ? record->raised : ~0ull;
}

// an address INVAL that covers nothing the round rewrites: a fresh page of the same
// context, or any page of another domain with domain_only
FenceRequest beside(World& world, Context& context, bool other_domain) {
  FenceFilter filter;
  filter.address = true;
  FenceRequest fence = fence_for(context, world.fresh_va(context, 0), filter);
  if (other_domain && Point::ndomains > 1) {
    fence.domain = (context.domain + 1) % Point::ndomains;
    fence.domain_only = true;
  }
  return fence;
}

FenceFilter filter_pick(int pick) {
  FenceFilter filter;
  filter.address = pick % 4 < 2;
  filter.asid = pick % 4 == 1 || pick % 4 == 2;
  return filter;
}

const char* filter_name(int pick) {
  static const char* names[4] = {"address", "address and ASID", "ASID", "no filter"};
  return names[pick % 4];
}

bool check_current(Harness& h, int core, const Request& request, const std::string& what) {
  int id = issue(h, core, request);
  if (is_current(h, id)) return true;
  const Completion& c = h.completion(id);
  h.fail("%s: core %d load after the ORDER's done answered %s, the tables give %s", what.c_str(),
         core, c.done ? c.seen.describe().c_str() : "nothing",
         current_outcome(h, c.request).describe().c_str());
  return false;
}

// INVALs accepted from `first` to `last` cycles after the data beat of a walk's last PTE
// read, for 4 KiB, 2 MiB and 64 KiB pages, some with A and D clear under adue
void last_read_rounds(Harness& h, World& world, int first, int last, OffsetTally& tally) {
  fixed_memory(h, 20, true);
  Context context = world.single(0, kModeSv39);
  int round = 0;
  for (int d = first; d <= last; d++) {
    for (int kind = 0; kind < 3; kind++, round++) {
      bool updates = round & 1;
      uint64_t leaf_flags = updates ? kClearLeaf : kLeaf;
      int level = kind == 1 ? 1 : 0;
      uint64_t va;
      if (kind == 2) {
        va = world.fresh_napot_va(context);
        world.map_napot(context, va, world.fresh_napot_ppn(), leaf_flags);
      } else {
        va = world.fresh_va(context, level);
        world.map(context, va, level, world.fresh_ppn(level), leaf_flags);
      }
      uint64_t leaf = world.pte_address(context, va, level);
      Request walking = make_request(context, va + 0x10, updates && (round & 2) ? kStore : kLoad);
      walking.adue = updates;
      int walk = h.submit(0, walking, h.now);
      uint64_t data = wait_read_issued(h, leaf, h.now);
      if (data == ~0ull) return;

      // a pair sends an INVAL that covers nothing one cycle ahead of the covering one
      Batch batch;
      batch.core = round % 4 == 3 ? 0 : Point::ncores - 1;
      bool pair = round % 3 == 2;
      uint64_t when = data + d;
      if (pair) {
        h.run_until([&] { return h.now + 1 >= when; }, 1000, "INVAL cycle");
        add_inval(h, batch, beside(world, context, round & 4), h.now);
      }
      h.run_until([&] { return h.now >= when; }, 1000, "INVAL cycle");
      uint64_t fenced_va = va;
      if (kind == 2) {
        scoped_write_range(h, world, context, va,
                           make_napot_pte(world.fresh_napot_ppn(), leaf_flags));
        fenced_va = va + ((1 + h.random() % 15) << 12);
      } else {
        scoped_write(h, world, context, va, level,
                     make_pte(world.fresh_ppn(level), leaf_flags), true);
      }
      int pick = round / 3 + kind;
      int cover = add_inval(h, batch, fence_for(context, fenced_va, filter_pick(pick)), when);
      close_batch(h, batch, when);
      char what[160];
      std::snprintf(what, sizeof(what), "last read R%+d, %s page%s, %s INVAL of core %d%s", d,
                    kind == 0 ? "4 KiB" : kind == 1 ? "2 MiB" : "64 KiB",
                    updates ? " with A and D clear" : "", filter_name(pick), batch.core,
                    pair ? " behind another" : "");
      if (!finish_batch(h, batch, what)) return;
      h.drain();

      uint64_t accept = accept_of(h, cover);
      int offset = (int)((int64_t)accept - (int64_t)data);
      tally.add(offset);
      const Completion& c = h.completion(walk);
      if (h.verbose) {
        h.note("%s: INVAL in R%+d, walk response in R%+lld, ORDER done in R%+lld", what, offset,
               (long long)c.respond - (long long)data,
               (long long)raised_of(h, batch.order) - (long long)data);
      }
      // broadcast by R+2, before the earliest handoff in R+3: the walk starts again
      if (offset <= 1 && !is_current(h, walk)) {
        h.fail("%s: the walk returned what it read before the INVAL (%s)", what,
               c.seen.describe().c_str());
      }
      expect_new_after_a1(h, walk, accept, what);
      Request other = make_request(context, va + 0x18, kLoad);
      Request same = make_request(context, va + 0x20, kLoad);
      other.adue = updates;
      same.adue = updates;
      check_current(h, 1, other, what);
      check_current(h, 0, same, what);
      if (kind == 2) {
        Request neighbour = make_request(context, va + 0xf028, kLoad);
        neighbour.adue = updates;
        check_current(h, 1, neighbour, what);
      }
    }
  }
}

// a page with A and D clear whose walk writes its leaf
struct WriteTarget {
  Context context;
  uint64_t va = 0;
  uint64_t gpa = 0;
  bool guest = false;
};

WriteTarget write_target(Harness& h, World& world, uint32_t domain, bool guest) {
  WriteTarget target;
  target.guest = guest;
  target.context = guest ? world.guest(domain, kModeSv39, kModeSv39) : world.single(domain, kModeSv39);
  if (guest) {
    target.va = world.map_two_stage(target.context, kClearLeaf, kGuestLeaf);
    target.gpa = pte_ppn(h.memory.read(world.pte_address(target.context, target.va, 0))) << 12;
  } else {
    target.va = world.fresh_va(target.context, 0);
    world.map(target.context, target.va, 0, world.fresh_ppn(0), kClearLeaf);
  }
  return target;
}

// INVALs accepted from `first` to `last` cycles around the AW, W and B handshakes of a
// walk's A/D write, whose channels the slave opens at planned cycles: the leaf rewritten
// (which drops the monitor when it comes before AW and W are both taken), the level-1
// pointer moved to a new table, or the guest page moved in the G stage
void write_rounds(Harness& h, World& world, int first, int last, int variants,
                  OffsetTally tallies[3]) {
  static const char* events[3] = {"AW", "W", "B"};
  const int latency = 12;
  fixed_memory(h, latency, true);
  auto locked_read = [&](size_t from, int which) -> uint64_t {
    for (size_t n = from; n < h.axi.log.size(); n++) {
      if (h.axi.log[n].lock && which-- == 0) return h.axi.log[n].accept;
    }
    return ~0ull;
  };
  int round = 0;
  for (int event = 0; event < 3; event++) {
    for (int k = first; k <= last; k++) {
      for (int variant = 0; variant < variants; variant++, round++) {
        bool guest = variant & 1;
        bool pointer = !guest && (variant & 2);
        bool w_first = variant & 2;
        int access = ((variant >> 1) ^ k) & 1 ? kStore : kLoad;
        WriteTarget target = write_target(h, world, (uint32_t)(round % Point::ndomains), guest);
        Context& context = target.context;
        uint64_t va = target.va;

        auto change = [&]() -> FenceRequest {
          FenceFilter filter;
          if (guest) {
            scoped_write_g(h, world, context, target.gpa, 0, make_pte(world.fresh_ppn(0), kGuestLeaf));
            filter.vmid = true;
            filter.address = k & 1;
            return fence_of_type(kHfenceGvma, context, target.gpa, filter);
          }
          if (pointer) {
            uint64_t table = h.tables.alloc_table_pages(1, 1);
            h.memory.write((table << 12) + ((va >> 12) & 0x1ff) * 8, make_pte(world.fresh_ppn(0), kLeaf));
            scoped_write(h, world, context, va, 1, make_pte(table, kPteV), false);
            filter.asid = k & 1;
            return fence_for(context, 0, filter);
          }
          scoped_write(h, world, context, va, 0, make_pte(world.fresh_ppn(0), kLeaf), true);
          filter.address = true;
          filter.asid = k & 1;
          return fence_for(context, va, filter);
        };

        size_t log_before = h.axi.log.size();
        size_t writes_before = h.axi.writes.size();
        uint64_t failures_before = h.write_failures();
        uint64_t first_valid = ~0ull, t_aw = 0, t_w = 0, t_b = 0, planned = ~0ull;
        Batch batch;
        batch.core = round % 3 == 0 ? 0 : Point::ncores - 1;
        int cover = -1;
        h.axi.awready_probability = 0.0;
        h.axi.wready_probability = 0.0;
        h.axi.bvalid_stall = 1.0;
        h.on_cycle = [&] {
          if (first_valid == ~0ull) {
            if (!h.top->m_axi_awvalid && !h.top->m_axi_wvalid) return;
            first_valid = h.now;
            t_aw = h.now + (w_first ? 8 : 4);
            t_w = h.now + (w_first ? 4 : 8);
            t_b = std::max(t_aw, t_w) + latency + 4;
            uint64_t at[3] = {t_aw, t_w, t_b};
            planned = at[event] + k;
          }
          if (h.now + 1 == t_aw) h.axi.awready_probability = 1.0;
          if (h.now + 1 == t_w) h.axi.wready_probability = 1.0;
          if (h.now + 1 == t_b) h.axi.bvalid_stall = 0.0;
          if (h.now + 1 == planned) {
            cover = add_inval(h, batch, change(), planned);
            if (round % 5 == 4) add_inval(h, batch, beside(world, context, round & 8), planned);
            close_batch(h, batch, planned);
          }
        };
        Request request = make_request(context, va + 0x28, access);
        request.adue = true;
        request.gadue = true;
        int id = h.submit(0, request, h.now);
        h.run_until([&] { return batch.order >= 0; }, 20000, "the A/D write's channels");
        char what[160];
        std::snprintf(what, sizeof(what), "INVAL at %s%+d, %s %s, %s change, %s first, core %d",
                      events[event], k, guest ? "two-stage" : "single-stage",
                      access == kStore ? "store" : "load",
                      guest ? "G leaf" : pointer ? "pointer" : "leaf", w_first ? "W" : "AW",
                      batch.core);
        bool finished = batch.order >= 0 && finish_batch(h, batch, what);
        h.run_until([&] { return h.completion(id).done; }, 20000, "response");
        h.drain();
        h.on_cycle = nullptr;
        h.axi.awready_probability = 1.0;
        h.axi.wready_probability = 1.0;
        h.axi.bvalid_stall = 0.0;
        if (!finished || writes_before == h.axi.writes.size()) {
          h.fail("%s: stimulus: no A/D write or no done", what);
          continue;
        }

        const AxiWrite& write = h.axi.writes[writes_before];
        uint64_t accept = accept_of(h, cover);
        uint64_t raised = raised_of(h, batch.order);
        uint64_t seen[3] = {write.aw_accept, write.w_accept, write.returned};
        uint64_t wanted[3] = {t_aw, t_w, t_b};
        if (accept != planned) {
          h.fail("%s: stimulus: INVAL planned for %llu, accepted in %llu", what,
                 (unsigned long long)planned, (unsigned long long)accept);
        } else if (seen[event] == wanted[event]) {
          tallies[event].add(k);
        } else if (h.verbose) {
          h.note("%s: %s came in %llu, not in the planned %llu; the round is not counted", what,
                 events[event], (unsigned long long)seen[event], (unsigned long long)wanted[event]);
        }

        // every write of the attempt that the INVAL found precedes the ORDER's done
        uint64_t restart = locked_read(log_before, 1);
        for (size_t n = writes_before; n < h.axi.writes.size(); n++) {
          const AxiWrite& one = h.axi.writes[n];
          if (one.accept >= restart) continue;
          if (one.returned == ~0ull || raised == ~0ull || raised <= one.returned) {
            h.fail("%s: ORDER done raised in %llu, the B response of a write to %s came in %llu",
                   what, (unsigned long long)raised, hex(one.address).c_str(),
                   (unsigned long long)one.returned);
          }
        }
        if (h.write_failures() != failures_before) {
          h.fail("%s: %llu A/D writes that the model does not allow", what,
                 (unsigned long long)(h.write_failures() - failures_before));
        }
        if (h.verbose) {
          h.note("%s: INVAL %llu, AW %llu, W %llu, B %llu (%s), ORDER done %llu", what,
                 (unsigned long long)accept, (unsigned long long)write.aw_accept,
                 (unsigned long long)write.w_accept, (unsigned long long)write.returned,
                 write.resp == kRespOkay ? "OKAY" : "EXOKAY", (unsigned long long)raised);
        }
        Request load = make_request(context, va + 0x30, kLoad);
        load.adue = true;
        load.gadue = true;
        check_current(h, 1, load, what);
        check_current(h, 0, load, what);
      }
    }
  }
}

}  // namespace

GCR_TEST(svinval_walk_edge, "INVALs accepted in every cycle around a walk's last PTE read and around the AW, W and B handshakes of its A/D write, then an ORDER: old or new until the ORDER's done, new after it, and nothing read before the INVAL filled") {
  start(h);
  World world(h);
  int last = (int)plusarg_number("last", 12);
  int around = (int)plusarg_number("around", 3);
  int variants = std::max(1, std::min(4, (int)plusarg_number("variants", 4)));
  OffsetTally read_tally;
  last_read_rounds(h, world, -2, last, read_tally);
  read_tally.require(h, -2, last, "INVAL offset from the last PTE read's data beat");

  OffsetTally write_tallies[3];
  write_rounds(h, world, -2, around, variants, write_tallies);
  write_tallies[0].require(h, -2, around, "INVAL offset from the AW handshake");
  write_tallies[1].require(h, -2, around, "INVAL offset from the W handshake");
  write_tallies[2].require(h, -2, around, "INVAL offset from the B response");
  h.note("svinval_walk_edge: %llu exclusive reads, %llu A/D writes, %llu landed, %llu lost",
         (unsigned long long)h.axi.exclusive_reads, (unsigned long long)h.axi.writes_accepted,
         (unsigned long long)h.writes_landed(), (unsigned long long)h.axi.writes_lost);
  if (h.writes_landed() == 0 || h.axi.writes_lost == 0) {
    h.fail("stimulus: the A/D writes did not both land and lose their monitor");
  }
}

namespace {

// the fills of the sweep: set-array pages and superpages of every kind
struct FillKind {
  const char* name;
  int mode;
  int level;
  bool napot;
  int kind;  // kKindS, kKindVS or kKindG
};

const FillKind kFillKinds[] = {
    {"4 KiB", kModeSv39, 0, false, kKindS},       {"64 KiB", kModeSv39, 0, true, kKindS},
    {"2 MiB", kModeSv39, 1, false, kKindS},       {"1 GiB", kModeSv39, 2, false, kKindS},
    {"512 GiB", kModeSv48, 3, false, kKindS},     {"VS 4 KiB", kModeSv39, 0, false, kKindVS},
    {"G 2 MiB", kModeSv39, 1, false, kKindG},     {"256 TiB", kModeSv57, 4, false, kKindS},
};
constexpr int kFillKindCount = sizeof(kFillKinds) / sizeof(kFillKinds[0]);

struct FillPage {
  Context context;
  uint64_t va = 0;        // VA, or GPA for kind G
  uint64_t leaf = 0;      // host address of the walk's last PTE
  uint64_t span = 0;      // bytes of the translation
  uint64_t gpa = 0;       // guest page of a VS page
};

FillPage fill_page(Harness& h, World& world, const FillKind& kind, uint32_t domain) {
  FillPage page;
  Context& context = page.context;
  if (kind.kind == kKindS) {
    context = world.single(domain, kind.mode);
  } else {
    context = world.guest(domain, kind.kind == kKindVS ? kind.mode : kModeBare, kind.mode);
  }
  if (kind.napot) {
    page.va = world.fresh_napot_va(context);
    world.map_napot(context, page.va, world.fresh_napot_ppn(), kLeaf);
    page.span = kNapotBytes;
  } else if (kind.kind == kKindVS) {
    page.va = world.map_two_stage(context, kLeaf, kGuestData, kind.level, kind.level);
    page.gpa = pte_ppn(h.memory.read(world.pte_address(context, page.va, kind.level))) << 12;
    page.span = 1ull << (12 + 9 * kind.level);
  } else {
    page.va = world.fresh_va(context, kind.level);
    world.map(context, page.va, kind.level, world.fresh_ppn(kind.level),
              kind.kind == kKindG ? kGuestData : kLeaf);
    page.span = 1ull << (12 + 9 * kind.level);
  }
  // the last read of a two-stage walk is the G leaf of the data page
  page.leaf = kind.kind == kKindVS ? h.tables.pte_address(context.g, page.gpa, kind.level, false)
                                   : world.pte_address(context, page.va, kind.level);
  return page;
}

// the change after the walk's last read and an INVAL that covers it, with the filter that
// `pick` chooses. A VS page moves to another guest page under HINVAL.VVMA, or its guest
// page moves in the G stage under HINVAL.GVMA.
FenceRequest change_and_cover(Harness& h, World& world, const FillKind& kind, FillPage& page,
                              int pick) {
  Context& context = page.context;
  FenceFilter filter;
  uint64_t inside = page.va + ((h.random() % (page.span >> 12)) << 12);
  switch (kind.kind) {
    case kKindVS:
      filter.vmid = true;
      if (pick & 1) {
        scoped_write_g(h, world, context, page.gpa, kind.level,
                       make_pte(world.fresh_ppn(kind.level), kGuestData));
        filter.address = pick & 2;
        return fence_of_type(kHfenceGvma, context, page.gpa, filter);
      } else {
        uint64_t gppn = world.fresh_gppn(context, kind.level);
        world.map_g(context, gppn << 12, kind.level, world.fresh_ppn(kind.level), kGuestData);
        scoped_write(h, world, context, page.va, kind.level, make_pte(gppn, kLeaf), true);
        filter.address = pick & 2;
        filter.asid = pick & 4;
        return fence_of_type(kHfenceVvma, context, inside, filter);
      }
    case kKindG:
      scoped_write(h, world, context, page.va, kind.level,
                   make_pte(world.fresh_ppn(kind.level), kGuestData), true);
      filter.vmid = pick % 3 != 2;
      filter.address = pick % 3 == 0;
      return fence_of_type(kHfenceGvma, context, inside, filter);
    default:
      if (kind.napot) {
        scoped_write_range(h, world, context, page.va, make_napot_pte(world.fresh_napot_ppn(), kLeaf));
      } else {
        scoped_write(h, world, context, page.va, kind.level,
                     make_pte(world.fresh_ppn(kind.level), kLeaf), true);
      }
      return fence_for(context, inside, filter_pick(pick));
  }
}

// cycles from the data beat of the last PTE read to the response, for a walk of each
// kind without an INVAL
int fill_span(Harness& h, World& world, const FillKind& kind) {
  FillPage page = fill_page(h, world, kind, 0);
  int walk = h.submit(0, make_request(page.context, page.va + 0x40, kLoad), h.now);
  uint64_t data = wait_read_issued(h, page.leaf, h.now);
  h.run_until([&] { return h.completion(walk).done; }, 20000, "walk response");
  h.drain();
  if (data == ~0ull || !h.completion(walk).done) return -1;
  return (int)(h.completion(walk).respond - data);
}

}  // namespace

GCR_TEST(svinval_fill_sweep, "set-array and superpage fills in every stage of the bank pipeline when a covering INVAL is broadcast, swept cycle by cycle from the walk's last data beat past the write, then an ORDER: after the ORDER's done no lookup of any core hits the old translation") {
  start(h);
  World world(h);
  fixed_memory(h, 20, true);
  // +kinds is a mask over kFillKinds
  uint64_t mask = plusarg_number("kinds", (1u << kFillKindCount) - 1);
  int kinds = kFillKindCount;

  // handoff to the bank comes three cycles or more after the last data beat, and the
  // response follows the fill; the sweep runs two cycles past the response
  std::vector<int> spans(kinds, -1);
  for (int n = 0; n < kinds; n++) {
    if (!(mask >> n & 1)) continue;
    spans[n] = fill_span(h, world, kFillKinds[n]);
    h.note("%s walk: response %d cycles after the last data beat", kFillKinds[n].name, spans[n]);
    if (spans[n] < 3) {
      h.fail("stimulus: %s walk answered %d cycles after its last data beat", kFillKinds[n].name,
             spans[n]);
      return;
    }
  }

  uint64_t round = 0;
  std::vector<OffsetTally> tallies(kinds);
  std::vector<int> handed_over(kinds, 0), restarted(kinds, 0);
  for (int n = 0; n < kinds; n++) {
    const FillKind& kind = kFillKinds[n];
    if (!(mask >> n & 1)) continue;
    for (int k = 1; k <= spans[n] + 2; k++, round++) {
      FillPage page = fill_page(h, world, kind, (uint32_t)(round % Point::ndomains));
      int walk = h.submit(0, make_request(page.context, page.va + 0x40, kLoad), h.now);
      uint64_t data = wait_read_issued(h, page.leaf, h.now);
      if (data == ~0ull) return;
      uint64_t when = data + k;

      // the covering INVAL in the first or second slot, then the ORDER
      Batch batch;
      batch.core = round % 4 == 1 ? 0 : 1;
      int shape = (int)(round % 3);
      if (shape == 1) {
        h.run_until([&] { return h.now + 1 >= when; }, 1000, "INVAL cycle");
        add_inval(h, batch, beside(world, page.context, round & 2), h.now);
      }
      h.run_until([&] { return h.now >= when; }, 1000, "INVAL cycle");
      int pick = (int)(round / 3 + (uint64_t)k);
      FenceRequest fence = change_and_cover(h, world, kind, page, pick);
      int cover = add_inval(h, batch, fence, when);
      if (shape == 2) add_inval(h, batch, beside(world, page.context, round & 2), when);
      close_batch(h, batch, when);
      char what[200];
      std::snprintf(what, sizeof(what), "%s fill, INVAL at D%+d (%s), slot %d of core %d",
                    kind.name, k, describe(inval_of(fence)).c_str(), shape == 1 ? 2 : 1,
                    batch.core);
      if (!finish_batch(h, batch, what)) return;
      uint64_t accept = accept_of(h, cover);
      uint64_t raised = raised_of(h, batch.order);
      int offset = (int)((int64_t)accept - (int64_t)data);
      tallies[n].add(offset);

      // loads after done: the other core goes to the L2, the walking core to its L1 first
      uint64_t far = page.va + page.span - 0x1000 + 0x48;
      uint64_t middle = page.va + page.span / 2 + 0x50;
      std::vector<std::pair<int, uint64_t>> loads = {{1, page.va + 0x58}, {1, far}, {0, middle}};
      std::vector<int> ids;
      for (const auto& load : loads) {
        ids.push_back(h.submit(load.first, make_request(page.context, load.second, kLoad), h.now));
      }
      h.run_until([&] { return h.completion(walk).done; }, 20000, "walk response");
      h.drain();
      for (int id : ids) {
        const Completion& c = h.completion(id);
        if (!is_current(h, id)) {
          h.fail("%s: core %d load of %s accepted %llu, after the ORDER's done in %llu, answered "
                 "%s; the tables give %s", what, c.core, hex(c.request.va).c_str(),
                 (unsigned long long)c.accept, (unsigned long long)raised,
                 c.done ? c.seen.describe().c_str() : "nothing",
                 current_outcome(h, c.request).describe().c_str());
        }
      }
      expect_new_after_a1(h, walk, accept, what);
      const Completion& c = h.completion(walk);
      // an old answer shows that the walker had handed the fill over before the broadcast
      bool handed = c.done && !is_current(h, walk);
      (handed ? handed_over : restarted)[n]++;
      if (h.verbose) {
        h.note("%s: INVAL accepted D%+d, walk response D%+lld (%s), ORDER done D%+lld", what,
               offset, (long long)c.respond - (long long)data, is_current(h, walk) ? "new" : "old",
               (long long)raised - (long long)data);
      }
      // a second round of loads once everything is quiet, from both cores
      check_current(h, 1, make_request(page.context, page.va + 0x60, kLoad), what);
      check_current(h, 0, make_request(page.context, far + 8, kLoad), what);
    }
  }
  for (int n = 0; n < kinds; n++) {
    if (!(mask >> n & 1)) continue;
    std::string name = std::string(kFillKinds[n].name) + " fill, INVAL offset from the last data beat";
    tallies[n].require(h, 1, spans[n] + 2, name.c_str());
    h.note("%s fill: the walk started again in %d rounds and answered what it had handed over in %d",
           kFillKinds[n].name, restarted[n], handed_over[n]);
    if (!restarted[n] || !handed_over[n]) {
      h.fail("stimulus: the %s sweep did not reach both sides of the walker's handoff",
             kFillKinds[n].name);
    }
  }
}

namespace {

enum class Target { Satp, Vsatp, Hgatp };

// leaf flags of the old context, the new one and the old tables once overwritten
constexpr uint64_t kOldFlags = kGood | kRwx;
constexpr uint64_t kNewFlags = kGood | kPteR | kPteW;
constexpr uint64_t kOverFlags = kGood | kPteR | kPteX;
constexpr int kDetachLatency = 30;
constexpr int kLeafOffsets = 13;

struct SwitchPage {
  uint64_t va = 0;
  uint64_t gppn = 0;
  std::vector<uint64_t> own_ptes;
  bool last_only = false;
  uint64_t last_read = 0;
};

struct Switch {
  Target target = Target::Satp;
  Context before;
  Context after;
  std::vector<SwitchPage> pages;
  std::string name;
};

const char* mode_name(int mode, bool g_stage) {
  switch (mode) {
    case kModeBare: return "Bare";
    case kModeSv39: return g_stage ? "Sv39x4" : "Sv39";
    case kModeSv48: return g_stage ? "Sv48x4" : "Sv48";
    case kModeSv57: return g_stage ? "Sv57x4" : "Sv57";
    default: return "?";
  }
}

int pages_per_round() { return std::max(1, std::min(Point::nwalkers + 3, 2 * Point::ncores - 1)); }

// satp, vsatp or hgatp switches with the ASID and VMID kept, as in the release 1.3 detach
// tests, each met by a batch of INVALs and an ORDER
class SwitchRounds {
 public:
  explicit SwitchRounds(Harness& harness) : h(harness), world(harness) {}

  Harness& h;
  World world;
  OffsetTally slots;
  OffsetTally leaf_offsets;
  int walking = 0;
  int queued = 0;
  int old_checked = 0;
  int new_checked = 0;
  int second_slot = 0;

  uint64_t fresh_page(Context& narrow, Context& other) {
    uint64_t region = world.fresh_va(narrow, 2);
    uint64_t va = region + ((h.random() % 512) << 21) + ((h.random() % 512) << 12);
    world.reserve(other, va, 0);
    return va;
  }

  Switch build(int round) {
    static const int satp_pairs[5][2] = {{kModeSv39, kModeSv57}, {kModeSv48, kModeSv39},
                                         {kModeSv48, kModeSv48}, {kModeSv57, kModeSv57},
                                         {kModeSv57, kModeSv48}};
    static const int hgatp_pairs[5][2] = {{kModeSv48, kModeSv57}, {kModeSv57, kModeSv39},
                                          {kModeSv39, kModeSv39}, {kModeSv57, kModeSv57},
                                          {kModeSv39, kModeSv48}};
    uint32_t domain = (uint32_t)(round % Point::ndomains);
    const int* pair = satp_pairs[(round / 3) % 5];
    Switch change;
    change.target = round % 3 == 0 ? Target::Satp : round % 3 == 1 ? Target::Vsatp : Target::Hgatp;
    int count = pages_per_round();
    if (change.target == Target::Satp) {
      change.before = world.single(domain, pair[0]);
      change.after = world.single(domain, pair[1]);
      change.after.asid = change.before.asid;
      bool old_narrow = mode_levels(pair[0]) <= mode_levels(pair[1]);
      Context& narrow = old_narrow ? change.before : change.after;
      Context& other = old_narrow ? change.after : change.before;
      for (int n = 0; n < count; n++) {
        SwitchPage page;
        page.va = fresh_page(narrow, other);
        world.map(change.before, page.va, 0, world.fresh_ppn(0), kOldFlags);
        world.map(change.after, page.va, 0, world.fresh_ppn(0), kNewFlags);
        for (int level = 0; level <= 2; level++) {
          page.own_ptes.push_back(world.pte_address(change.before, page.va, level));
        }
        page.last_read = page.own_ptes[0];
        change.pages.push_back(page);
      }
      change.name = std::string("satp ") + mode_name(pair[0], false) + " to " + mode_name(pair[1], false);
    } else if (change.target == Target::Vsatp) {
      int g_mode = kModes[(round / 15) % 3];
      change.before = world.guest(domain, pair[0], g_mode);
      change.after = world.guest_space(change.before, pair[1]);
      change.after.asid = change.before.asid;
      bool old_narrow = mode_levels(pair[0]) <= mode_levels(pair[1]);
      Context& narrow = old_narrow ? change.before : change.after;
      Context& other = old_narrow ? change.after : change.before;
      for (int n = 0; n < count; n++) {
        SwitchPage page;
        page.va = fresh_page(narrow, other);
        page.gppn = world.fresh_gppn(change.before, 0);
        world.map_g(change.before, page.gppn << 12, 0, world.fresh_ppn(0), kGuestData);
        world.map(change.before, page.va, 0, page.gppn, kOldFlags);
        uint64_t gppn = world.fresh_gppn(change.after, 0);
        world.map_g(change.after, gppn << 12, 0, world.fresh_ppn(0), kGuestData);
        world.map(change.after, page.va, 0, gppn, kNewFlags);
        for (int level = 0; level <= 2; level++) {
          page.own_ptes.push_back(world.pte_address(change.before, page.va, level));
        }
        page.own_ptes.push_back(h.tables.pte_address(change.before.g, page.gppn << 12, 0, false));
        page.last_read = page.own_ptes.back();
        change.pages.push_back(page);
      }
      change.name = std::string("vsatp ") + mode_name(pair[0], false) + " to " +
                    mode_name(pair[1], false) + " over " + mode_name(g_mode, true);
    } else {
      const int* g_pair = hgatp_pairs[(round / 3) % 5];
      int vs_mode = (round / 3) % 2 ? kModes[(round / 6) % 3] : kModeBare;
      change.before = world.guest(domain, vs_mode, g_pair[0]);
      change.after = change.before;
      change.after.g = h.tables.new_space(g_pair[1], true);
      change.after.gmode = g_pair[1];
      bool kind_g = vs_mode == kModeBare;
      uint64_t g_flags = kGood | kPteR | kPteW | kPteU;
      for (int n = 0; n < count; n++) {
        SwitchPage page;
        if (kind_g) {
          bool old_narrow = mode_levels(g_pair[0]) <= mode_levels(g_pair[1]);
          Context& narrow = old_narrow ? change.before : change.after;
          Context& other = old_narrow ? change.after : change.before;
          page.va = fresh_page(narrow, other);
          world.map(change.before, page.va, 0, world.fresh_ppn(0), kGuestData);
          h.tables.map(change.after.g, page.va, 0, world.fresh_ppn(0), g_flags);
          for (int level = 0; level <= 2; level++) {
            page.own_ptes.push_back(h.tables.pte_address(change.before.g, page.va, level, false));
          }
        } else {
          page.va = world.fresh_va(change.before, 2);
          page.va += ((h.random() % 512) << 21) + ((h.random() % 512) << 12);
          page.gppn = world.fresh_gppn(change.before, 0);
          world.map(change.before, page.va, 0, page.gppn, kOldFlags);
          world.map_g(change.before, page.gppn << 12, 0, world.fresh_ppn(0), kGuestData);
          h.tables.map(change.after.g, page.gppn << 12, 0, world.fresh_ppn(0), g_flags);
          page.own_ptes.push_back(h.tables.pte_address(change.before.g, page.gppn << 12, 0, false));
          page.last_only = true;
        }
        page.last_read = page.own_ptes[0];
        change.pages.push_back(page);
      }
      if (!kind_g) {
        GuestBuilder& guest = world.guest_builder(change.before);
        uint64_t table_flags = kPteV | kPteR | kPteW | kPteU | kPteA | kPteD;
        for (uint64_t gppn = 0x800; guest.host_of_gppn(gppn); gppn++) {
          h.tables.map_exact(change.after.g, gppn << 12, 0, guest.host_of_gppn(gppn), table_flags);
        }
      }
      change.name = std::string("hgatp ") + mode_name(g_pair[0], true) + " to " +
                    mode_name(g_pair[1], true) + (kind_g ? ", kind G" : " under ") +
                    (kind_g ? "" : mode_name(vs_mode, false));
    }
    return change;
  }

  FenceRequest switch_inval(const Switch& change, int pick) {
    FenceFilter filter;
    switch (change.target) {
      case Target::Satp:
        filter.asid = pick % 3 != 1;
        filter.domain_only = pick % 3 == 2;
        return fence_for(change.before, 0, filter);
      case Target::Vsatp:
        filter.asid = pick % 3 != 1;
        filter.vmid = true;
        filter.domain_only = pick % 3 == 2;
        return fence_of_type(kHfenceVvma, change.before, 0, filter);
      case Target::Hgatp:
      default:
        filter.vmid = pick % 3 != 1;
        filter.domain_only = pick % 3 == 2;
        return fence_of_type(kHfenceGvma, change.before, 0, filter);
    }
  }

  void overwrite(Switch& change) {
    for (SwitchPage& page : change.pages) {
      switch (change.target) {
        case Target::Satp:
          scoped_write(h, world, change.before, page.va, 0, make_pte(world.fresh_ppn(0), kOverFlags), true);
          break;
        case Target::Vsatp: {
          uint64_t gppn = world.fresh_gppn(change.before, 0);
          world.map_g(change.before, gppn << 12, 0, world.fresh_ppn(0), kGuestData);
          scoped_write(h, world, change.before, page.va, 0, make_pte(gppn, kOverFlags), true);
          break;
        }
        case Target::Hgatp: {
          uint64_t gpa = change.before.s1mode == kModeBare ? page.va : page.gppn << 12;
          scoped_write_g(h, world, change.before, gpa, 0, make_pte(world.fresh_ppn(0), kOverFlags | kPteU));
          break;
        }
      }
    }
  }

  static int access_of(int n) {
    static const int accesses[4] = {kLoad, kFetch, kStore, kLoad};
    return accesses[n & 3];
  }

  // reads of one old-context walk times the waves of misses behind the walkers
  static int sweep_span(const Switch& change) {
    const Context& c = change.before;
    int first = c.s1mode == kModeBare ? 0 : mode_levels(c.s1mode);
    int g = c.virt && c.gmode != kModeBare ? mode_levels(c.gmode) : 0;
    int reads = !c.virt ? first : (first ? first * (g + 1) + g : g);
    int waves = (pages_per_round() + Point::nwalkers - 1) / Point::nwalkers;
    return reads * (kDetachLatency + 4) * waves + 16;
  }

  // old-context misses from every core, then the batch: the switch INVAL alone, behind
  // an INVAL of another domain, or ahead of an address INVAL of the old context
  void round(Switch& change, int number, int slot, int offset, int leaf_offset) {
    h.axi.log.clear();
    h.axi.return_log.clear();
    uint64_t start = h.now + 2;
    std::vector<int> old_ids;
    int pages = (int)change.pages.size();
    for (int place = 0; place < 2 * Point::ncores; place++) {
      bool fetch = place >= Point::ncores;
      int core = place % Point::ncores;
      int p = place < pages ? place : (core + 1) % pages;
      int access = fetch ? kFetch : (place & 1 ? kStore : kLoad);
      Request request = make_request(change.before, change.pages[p].va + 8 * (place & 31), access);
      old_ids.push_back(h.submit(core, request, start + (fetch ? 1 : 0)));
    }
    uint64_t when = start + offset;
    if (leaf_offset >= 0) {
      uint64_t data = wait_read_issued(h, change.pages[0].last_read, start);
      if (data == ~0ull) return;
      when = data + leaf_offset;
      offset = (int)(when - start);
    }
    Batch batch;
    batch.core = number % 4 == 3 ? 0 : Point::ncores - 1;
    int shape = Point::ndomains > 1 ? number % 3 : 2 * (number % 2);
    if (shape == 1) {
      FenceRequest other = switch_inval(change, number);
      other.domain = (change.before.domain + 1) % Point::ndomains;
      other.domain_only = true;
      add_inval(h, batch, other, when);
    }
    int cover = add_inval(h, batch, switch_inval(change, number / 3), when);
    if (shape == 2) {
      FenceFilter filter;
      filter.address = true;
      filter.asid = true;
      filter.vmid = true;
      FenceRequest page = change.target == Target::Hgatp
                              ? fence_of_type(kHfenceGvma, change.before, change.pages[1 % pages].va, filter)
                              : switch_inval(change, number);
      page.address = change.pages[1 % pages].va;
      page.address_valid = true;
      add_inval(h, batch, page, when);
    }
    close_batch(h, batch, when);
    std::string what = change.name + " offset " + std::to_string(offset) + ", " +
                       describe(inval_of(switch_inval(change, number / 3))) + " in slot " +
                       std::to_string(shape == 1 ? 2 : 1) + " of core " + std::to_string(batch.core);
    if (!finish_batch(h, batch, what, 40000)) return;
    uint64_t accept = accept_of(h, cover);

    for (int id : old_ids) {
      const Completion& c = h.completion(id);
      if (!c.accepted || c.accept >= accept) {
        h.note("%s: an old-context request was accepted at %llu, not before the INVAL at %llu; "
               "the round is not counted", what.c_str(), c.accepted ? (unsigned long long)c.accept : 0ull,
               (unsigned long long)accept);
        h.drain();
        return;
      }
    }
    if (leaf_offset >= 0) {
      leaf_offsets.add(leaf_offset);
    } else {
      slots.add(slot);
    }
    second_slot += shape == 1;

    // the old tables change once the ORDER is done, and new-context requests follow at once
    // and again when all is quiet
    overwrite(change);
    std::vector<int> new_ids;
    auto issue_new = [&](int salt) {
      for (size_t p = 0; p < change.pages.size(); p++) {
        for (int k = 0; k < 2; k++) {
          int core = (int)((p + 2 * k + salt) % Point::ncores);
          Request request = make_request(change.after, change.pages[p].va + 0x200 + 8 * k,
                                         access_of((int)p + k + salt));
          new_ids.push_back(h.submit(core, request, h.now));
        }
      }
    };
    issue_new(0);
    h.drain();
    issue_new(1);
    h.drain();

    for (int id : old_ids) {
      expect_done(h, id, "old-context request accepted before the INVAL");
      old_checked += h.completion(id).done;
    }
    for (int id : new_ids) {
      const Completion& c = h.completion(id);
      if (!c.done) {
        h.fail("%s: no response to a new-context request", what.c_str());
        continue;
      }
      new_checked++;
      if (!is_current(h, id)) {
        h.fail("%s (INVAL accepted %llu, ORDER done %llu): new-context request accepted %llu "
               "answered %s, the new tables give %s", what.c_str(), (unsigned long long)accept,
               (unsigned long long)raised_of(h, batch.order), (unsigned long long)c.accept,
               c.seen.describe().c_str(), current_outcome(h, c.request).describe().c_str());
      }
    }

    // what the INVAL met, from the reads of each page's own PTEs
    for (size_t p = 0; p < change.pages.size(); p++) {
      if (change.pages[p].last_only) continue;
      const std::vector<uint64_t>& own = change.pages[p].own_ptes;
      uint64_t first_read = ~0ull;
      bool read_before = false;
      for (const AxiRead& read : h.axi.return_log) {
        if (std::find(own.begin(), own.end(), read.address) == own.end()) continue;
        first_read = std::min(first_read, read.accept);
        read_before = read_before || read.accept <= accept;
      }
      uint64_t answered = 0;
      for (size_t k = 0; k < old_ids.size(); k++) {
        const Completion& c = h.completion(old_ids[k]);
        uint64_t va = c.request.va & ~0xfffull;
        if (va != (change.pages[p].va & ~0xfffull)) continue;
        answered = std::max(answered, c.respond);
      }
      if (read_before && answered >= accept + 2) walking++;
      if (answered && (first_read == ~0ull || first_read > accept + 1)) queued++;
    }
  }
};

}  // namespace

GCR_TEST(svinval_detach, "satp, vsatp and hgatp change mode or root with the ASID and VMID kept, then INVALs and an ORDER while old-context walks read slow memory and misses queue: old requests get old-context translations, and nothing of them is filled or joined after the ORDER's done") {
  start(h);
  SwitchRounds rounds(h);
  fixed_memory(h, kDetachLatency, false);
  int count = (int)plusarg_number("rounds", 30);
  int slot_count = std::max(1, (count / 2 + 5) / 6);
  for (int n = 0; n < count; n++) {
    Switch change = rounds.build(n);
    int span = SwitchRounds::sweep_span(change);
    int slot = (n / 2) % slot_count;
    int offset = 4 + (int)(((int64_t)span * slot) / slot_count + (int64_t)(h.random() % 8));
    int leaf_offset = n % 2 ? (n / 2) % kLeafOffsets : -1;
    if (h.verbose) {
      h.note("round %d: %s, INVAL %d cycles after the misses or %d after a leaf", n,
             change.name.c_str(), offset, leaf_offset);
    }
    rounds.round(change, n, slot, offset, leaf_offset);
    if (h.failure_count() > 20) break;
  }
  h.note("svinval_detach: %d rounds, %d old-context and %d new-context responses checked; the "
         "INVAL met %d walking old-context walks and %d queued old-context misses, %d rounds "
         "with the switch INVAL in the second slot", count, rounds.old_checked, rounds.new_checked,
         rounds.walking, rounds.queued, rounds.second_slot);
  rounds.slots.require(h, 0, std::min(slot_count, (count + 1) / 2) - 1, "INVAL slot over the walks");
  rounds.leaf_offsets.require(h, 0, std::min(kLeafOffsets, count / 2) - 1,
                              "INVAL offset from a leaf's data beat");
  if (rounds.old_checked == 0 || rounds.new_checked == 0) h.fail("no response checked");
  if (rounds.walking == 0) h.fail("stimulus: no INVAL met a walking walk of the old context");
  if (rounds.queued == 0) h.fail("stimulus: no INVAL met a queued miss of the old context");
  if (count >= 6 && rounds.second_slot == 0) h.fail("stimulus: no switch INVAL in a second slot");
}

namespace {

// Sv57 and Sv57x4 spaces of two domains, with NAPOT ranges and large leaves, whose
// leaves are rewritten and then invalidated by batches, fences and code 3
class RandomWorld {
 public:
  struct Page {
    uint64_t va = 0;
    int level = 0;
    bool napot = false;
    uint64_t gppn = 0;  // guest page of a VS page
  };
  struct Space {
    Context context;
    std::vector<Page> pages;
  };
  struct Rewrite {
    WriteScope scope;
    uint64_t time;
  };

  Harness& h;
  World world;
  std::vector<Space> spaces;
  std::vector<Rewrite> rewrites;
  uint64_t napot_requests = 0;
  uint64_t sv57_requests = 0;
  uint64_t sv57x4_requests = 0;

  RandomWorld(Harness& harness, int pages) : h(harness), world(harness) {
    std::vector<uint32_t> domains = {0};
    if (Point::ndomains > 1) domains.push_back((uint32_t)Point::ndomains - 1);
    for (uint32_t domain : domains) {
      Space single;
      single.context = world.single(domain, kModeSv57);
      spaces.push_back(single);
      Space guest;
      guest.context = world.guest(domain, kModeSv57, kModeSv57);
      spaces.push_back(guest);
      Space narrow;
      narrow.context = world.guest(domain, kModeSv39, kModeSv57);
      spaces.push_back(narrow);
      Space g_only;
      g_only.context = world.guest(domain, kModeBare, kModeSv57);
      spaces.push_back(g_only);
    }
    for (Space& space : spaces) {
      for (int n = 0; n < pages; n++) add_page(space, n);
    }
  }

  static uint64_t random_flags(Harness& h) {
    static const uint64_t kinds[] = {kPteR, kPteR | kPteW, kPteX, kRwx, kRwx};
    uint64_t flags = kGood | kinds[h.random() % 5];
    if (h.random() % 4 == 0) flags |= kPteU;
    return flags;
  }

  static bool two_stage(const Context& context) {
    return context.virt && context.s1mode != kModeBare;
  }

  void add_page(Space& space, int n) {
    Context& context = space.context;
    Page page;
    int top = two_stage(context) ? std::min(mode_levels(context.s1mode), mode_levels(context.gmode)) - 1
                                 : mode_levels(context.s1mode == kModeBare ? context.gmode : context.s1mode) - 1;
    page.level = h.random() % 6 == 0 ? 1 : 0;
    if (n == 1) page.level = top;
    if (n == 2 && top >= 3) page.level = 3;
    page.napot = page.level == 0 && (n == 3 || h.random() % 5 == 0);
    if (two_stage(context)) {
      if (page.napot) {
        page.va = world.map_two_stage_napot(context, random_flags(h), kGuestData, true, h.random() & 1);
        page.gppn = pte_ppn(h.memory.read(world.pte_address(context, page.va, 0))) & ~kNapotPpnMask;
      } else {
        page.va = world.fresh_va(context, page.level);
        page.gppn = world.fresh_gppn(context, page.level);
        world.map(context, page.va, page.level, page.gppn, random_flags(h));
        world.map_g(context, page.gppn << 12, page.level, world.fresh_ppn(page.level), kGuestData);
      }
    } else {
      uint64_t flags = context.virt ? kGuestData : random_flags(h);
      if (page.napot) {
        page.va = world.fresh_napot_va(context);
        world.map_napot(context, page.va, world.fresh_napot_ppn(), flags);
      } else {
        page.va = world.fresh_va(context, page.level);
        world.map(context, page.va, page.level, world.fresh_ppn(page.level), flags);
      }
    }
    space.pages.push_back(page);
  }

  Request random_request() {
    Space& space = spaces[h.random() % spaces.size()];
    const Page& page = space.pages[h.random() % space.pages.size()];
    RequestBits bits;
    bits.access = (int)(h.random() % 3);
    bits.priv = h.random() & 1 ? kPrivS : kPrivU;
    bits.sum = h.random() & 1;
    bits.mxr = h.random() & 1;
    uint64_t span = page.napot ? kNapotBytes : 1ull << (12 + 9 * page.level);
    napot_requests += page.napot;
    sv57_requests += space.context.s1mode == kModeSv57;
    sv57x4_requests += space.context.virt && space.context.gmode == kModeSv57;
    Request request = make_request(space.context, page.va + (h.random() % span & ~7ull), bits);
    h.random_enables(request);
    return request;
  }

  uint64_t thinned(uint64_t flags, bool g_stage) {
    const AdClearing& clearing = h.tables.ad_clearing();
    return h.tables.thin_ad(flags, g_stage ? clearing.g_leaf : clearing.first);
  }

  // new PPN for levels up to 2; larger leaves keep theirs and take new permissions
  uint64_t new_ppn(uint64_t pte_address, int level) {
    return level >= 3 ? pte_ppn(h.memory.read(pte_address)) : world.fresh_ppn(level);
  }

  // rewrite one leaf of the first stage, or the G leaf of a VS page, under the
  // old-or-new rule
  WriteScope rewrite() {
    Space& space = spaces[h.random() % spaces.size()];
    Page& page = space.pages[h.random() % space.pages.size()];
    Context& context = space.context;
    bool g_write = two_stage(context) && h.random() % 3 == 0;
    bool range = page.napot;
    if (g_write) {
      if (range) {
        // the G stage of a VS range is sixteen 4 KiB leaves or one G range; both take
        // sixteen alike leaves here
        uint64_t value = make_napot_pte(world.fresh_napot_ppn(), thinned(kGuestData, true));
        for (uint64_t k = 0; k < 16; k++) {
          scoped_write_g(h, world, context, (page.gppn + k) << 12, 0, value);
        }
      } else {
        uint64_t gpa = page.gppn << 12;
        uint64_t address = h.tables.pte_address(context.g, gpa, page.level, false);
        scoped_write_g(h, world, context, gpa, page.level,
                       make_pte(new_ppn(address, page.level), thinned(kGuestData, true)));
      }
    } else if (two_stage(context)) {
      uint64_t flags = thinned(random_flags(h), false);
      if (range) {
        scoped_write_range(h, world, context, page.va, make_napot_pte(page.gppn, flags));
      } else {
        scoped_write(h, world, context, page.va, page.level, make_pte(page.gppn, flags), true);
      }
    } else {
      uint64_t flags = thinned(context.virt ? kGuestData : random_flags(h), context.virt);
      if (range) {
        scoped_write_range(h, world, context, page.va, make_napot_pte(world.fresh_napot_ppn(), flags));
      } else {
        uint64_t address = world.pte_address(context, page.va, page.level);
        scoped_write(h, world, context, page.va, page.level, make_pte(new_ppn(address, page.level), flags),
                     true);
      }
    }
    WriteScope written;
    written.kind = g_write ? kKindG : (context.virt ? (context.s1mode == kModeBare ? kKindG : kKindVS) : kKindS);
    written.domain = context.domain;
    written.asid = context.asid;
    written.vmid = context.vmid;
    uint64_t span = range ? kNapotBytes : 1ull << (12 + 9 * page.level);
    uint64_t base = g_write ? page.gppn << 12 : page.va;
    written.first = base & ~(span - 1);
    written.last = written.first + span - 1;
    rewrites.push_back(Rewrite{written, h.now});
    return written;
  }

  // an operation that retires the write, with a random choice among the filters that
  // still match
  FenceRequest covering(const WriteScope& scope) {
    FenceRequest fence;
    fence.domain = h.random() & 1 ? scope.domain : (uint32_t)(h.random() % Point::ndomains);
    fence.domain_only = fence.domain == scope.domain && (h.random() & 1);
    fence.asid = scope.asid;
    fence.vmid = scope.vmid;
    fence.address_valid = h.random() & 1;
    uint64_t span = scope.last - scope.first + 1;
    fence.address = scope.first + (h.random() % span & ~0xfffull);
    if (scope.kind == kKindS) {
      fence.type = kSfenceVma;
      fence.asid_valid = h.random() & 1;
    } else if (scope.kind == kKindVS && h.random() % 3) {
      fence.type = kHfenceVvma;
      fence.vmid_valid = h.random() & 1;
      fence.asid_valid = h.random() & 1;
    } else {
      fence.type = h.random() % 4 == 0 ? 3 : kHfenceGvma;
      fence.vmid_valid = h.random() & 1;
      fence.asid_valid = h.random() & 1;
      fence.asid = (uint32_t)h.random() & 0xffff;
      if (scope.kind == kKindVS) fence.address = (h.random() & ((1ull << 40) - 1)) & ~0xfffull;
    }
    return fence;
  }

  FenceRequest random_fence() {
    Space& space = spaces[h.random() % spaces.size()];
    const Page& page = space.pages[h.random() % space.pages.size()];
    FenceRequest fence;
    fence.type = (int)(h.random() % 4);
    fence.address_valid = h.random() & 1;
    fence.address = h.random() & 1 ? page.va : (page.gppn << 12);
    fence.asid_valid = h.random() & 1;
    fence.asid = space.context.asid;
    fence.vmid_valid = h.random() & 1;
    fence.vmid = space.context.vmid;
    fence.domain = space.context.domain;
    fence.domain_only = h.random() & 1;
    return fence;
  }

  // rewrites that an operation of `op` retired by its done (an INVAL by its ORDER's)
  uint64_t retired_by(int op) const {
    uint64_t count = 0;
    for (const Rewrite& rewrite : rewrites) {
      for (const FenceRecord& record : h.fence_log) {
        if (record.request.op != op || record.accept < rewrite.time || record.raised == ~0ull) continue;
        Fence fence;
        fence.type = record.request.type;
        fence.address = record.request.address;
        fence.address_valid = record.request.address_valid;
        fence.asid = record.request.asid;
        fence.asid_valid = record.request.asid_valid;
        fence.vmid = record.request.vmid;
        fence.vmid_valid = record.request.vmid_valid;
        fence.domain = record.request.domain;
        fence.domain_only = record.request.domain_only;
        PteScope scope;
        scope.kind = rewrite.scope.kind;
        scope.domain = rewrite.scope.domain;
        scope.asid = rewrite.scope.asid;
        scope.global = rewrite.scope.global;
        scope.vmid = rewrite.scope.vmid;
        scope.first = rewrite.scope.first;
        scope.last = rewrite.scope.last;
        scope.leaf = rewrite.scope.leaf;
        if (fence_retires(fence, scope)) {
          count++;
          break;
        }
      }
    }
    return count;
  }
};

}  // namespace

GCR_TEST(svinval_random, "random batches of one or two INVALs and an ORDER, FENCEs and code 3 from every core under random traffic over Sv57 and Sv57x4 spaces with NAPOT ranges, large leaves and hardware A/D updates, with leaves rewritten before the operations that cover them") {
  start(h);
  h.clear_ad_share(30, 40);
  RandomWorld rw(h, (int)plusarg_number("pages", 10));
  uint64_t count = plusarg_number("count", 32);
  h.axi.value_at_return = true;
  h.axi.latency_min = 20;
  h.axi.latency_max = 80;
  // a walk can restart for every operation of every core, so the watchdog is loose
  h.watchdog = 2000000;
  std::vector<uint64_t> issued(Point::ncores, 0);
  for (CorePort& port : h.cores) {
    port.readiness = port.core % 2 ? Readiness::Random : Readiness::Always;
    port.pick_by_ready = true;
    port.source = [&, count](int core, unsigned ready, Request& request) {
      if (issued[core] >= count || !ready || h.random() % 3 == 0) return false;
      request = rw.random_request();
      issued[core]++;
      return true;
    };
  }
  for (FencePort& port : h.fence_ports) {
    port.done_readiness = Readiness::Random;
    port.done_probability = 0.6;
  }

  uint64_t batches = 0, pairs = 0, fences = 0, reserved = 0;
  // one operation of a core: a batch of one or two INVALs (the first covering the
  // rewrite when one is given) and an ORDER, a FENCE, or code 3
  auto send = [&](int core, const FenceRequest* cover, uint64_t when) {
    FenceRequest first = cover ? *cover : rw.random_fence();
    int pick = (int)(h.random() % 10);
    if (pick < 6) {
      Batch batch;
      batch.core = core;
      add_inval(h, batch, first, when);
      if (h.random() % 2) {
        add_inval(h, batch, h.random() & 1 ? rw.random_fence() : rw.covering(rw.rewrite()), when);
        pairs++;
      }
      close_batch(h, batch, when);
      batches++;
    } else {
      first.op = pick < 9 ? kOpFence : kOpReserved;
      h.submit_fence(core, first, when);
      fences += pick < 9;
      reserved += pick == 9;
    }
  };

  uint64_t next_write = h.now + 100;
  uint64_t next_burst = h.now + 1000;
  h.run_until([&] {
    if (h.now >= next_write) {
      WriteScope scope = rw.rewrite();
      if (h.random() % 5 < 4) {
        FenceRequest cover = rw.covering(scope);
        send((int)(h.random() % Point::ncores), &cover, h.now + h.random() % 8);
      }
      next_write = h.now + 200 + h.random() % 300;
    }
    if (h.now >= next_burst) {
      // every core in one cycle
      for (int c = 0; c < Point::ncores; c++) {
        if (h.fence_ports[c].queue.size() > 2) continue;
        FenceRequest cover = rw.covering(rw.rewrite());
        send(c, h.random() & 1 ? &cover : nullptr, h.now + 2);
      }
      next_burst = h.now + 1500 + h.random() % 1500;
    }
    for (int c = 0; c < Point::ncores; c++) {
      if (h.fence_ports[c].queue.size() < 2 && h.random() % 1000 == 0) send(c, nullptr, h.now);
    }
    for (int c = 0; c < Point::ncores; c++) {
      if (issued[c] < count) return false;
    }
    return true;
  }, 50000000, "random traffic issued");
  for (CorePort& port : h.cores) {
    port.source = nullptr;
    port.pick_by_ready = false;
  }
  h.drain(2000000);
  h.run_until([&] { return h.fences_idle(); }, 200000, "operations to finish");
  for (CorePort& port : h.cores) port.readiness = Readiness::Always;

  uint64_t done = 0, invals = 0, incomplete = 0;
  for (const Completion& c : h.completions()) done += c.done;
  for (const FenceRecord& record : h.fence_log) {
    if (record.request.op != kOpInval) continue;
    invals++;
    incomplete += record.completed_by < 0 || record.done == ~0ull;
  }
  for (int c = 0; c < Point::ncores; c++) {
    const FencePort& port = h.fence_ports[c];
    if (port.accepted_count != port.done_count) {
      h.fail("core %d: %llu FENCEs and ORDERs accepted, %llu done", c,
             (unsigned long long)port.accepted_count, (unsigned long long)port.done_count);
    }
  }
  uint64_t by_inval = rw.retired_by(kOpInval);
  uint64_t by_fence = rw.retired_by(kOpFence) + rw.retired_by(kOpReserved);
  h.note("svinval_random: %llu responses, %llu rewrites (%llu retired through INVALs, %llu through "
         "FENCEs and code 3), %llu batches (%llu of two INVALs), %llu INVALs, %llu FENCEs, %llu "
         "code 3; %llu requests to 64 KiB ranges, %llu in Sv57, %llu under Sv57x4; %llu A/D writes "
         "landed, %llu lost", (unsigned long long)done, (unsigned long long)rw.rewrites.size(),
         (unsigned long long)by_inval, (unsigned long long)by_fence, (unsigned long long)batches,
         (unsigned long long)pairs, (unsigned long long)invals, (unsigned long long)fences,
         (unsigned long long)reserved, (unsigned long long)rw.napot_requests,
         (unsigned long long)rw.sv57_requests, (unsigned long long)rw.sv57x4_requests,
         (unsigned long long)h.writes_landed(), (unsigned long long)h.axi.writes_lost);
  if (incomplete) h.fail("%llu INVALs never completed by an ORDER or FENCE", (unsigned long long)incomplete);
  if (done == 0) h.fail("no response checked");
  if (by_inval == 0) h.fail("stimulus: no rewrite retired through an INVAL, so the rule never narrowed by one");
  if (pairs == 0 || fences == 0 || reserved == 0) h.fail("stimulus: a kind of operation was never sent");
  if (rw.napot_requests == 0 || rw.sv57_requests == 0 || rw.sv57x4_requests == 0) {
    h.fail("stimulus: no request to a 64 KiB range, to Sv57 or under Sv57x4");
  }
  if (h.writes_landed() == 0) h.fail("stimulus: no A/D write landed");
}
