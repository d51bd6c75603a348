#include <algorithm>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "apb.h"
#include "fence_support.h"
#include "harness.h"
#include "port_bits.h"
#include "test_support.h"

using namespace gcr;

namespace {

constexpr int kReadLatency = 40;
constexpr int kHitLatency = 1;
constexpr int kL2HitLatency = 7;
constexpr unsigned kTagWidth = 8;

bool fetch_side(int access) { return access == kFetch; }

const char* side_name(int access) { return fetch_side(access) ? "fetch" : "data"; }

uint32_t read_counter(Registers& r, uint32_t domain, int kind) {
  ApbResult result = r.apb.read(reg_count(domain, kind));
  if (!result.completed || result.error) r.h.fail("counter %d of domain %u not readable", kind, domain);
  return result.data;
}

// response port of every core, cycle by cycle
class PortWatch {
 public:
  struct Offer {
    int id = -1;
    bool valid = false;
    bool taken = false;
  };

  explicit PortWatch(Harness& harness) : h(harness) {}

  void start(std::function<void()> step = nullptr) {
    first_ = h.now;
    offers_.assign(Point::ncores, {});
    taken_now_.assign(Point::ncores, -1);
    step_ = step;
    h.on_response = [this](const Completion& c) { taken_now_[c.core] = c.id; };
    h.on_cycle = [this] {
      sample();
      if (step_) step_();
    };
  }

  void stop() {
    h.on_cycle = nullptr;
    h.on_response = nullptr;
  }

  const Offer& at(int core, uint64_t cycle) const {
    static const Offer none;
    if (cycle < first_ || cycle - first_ >= offers_[core].size()) return none;
    return offers_[core][cycle - first_];
  }

  // first cycle in which a response was valid at its core port, or ~0
  uint64_t first_offer(int id) const {
    auto it = first_offer_.find(id);
    return it == first_offer_.end() ? ~0ull : it->second;
  }

 private:
  void sample() {
    for (int c = 0; c < Point::ncores; c++) {
      Offer offer;
      offer.valid = get_bits(h.top->s_xlat_rsp_valid, c, 1);
      if (offer.valid && !h.in_reset) {
        offer.taken = h.cores[c].rsp_ready;
        if (offer.taken) {
          offer.id = taken_now_[c];
        } else {
          uint32_t tag = (uint32_t)get_bits(h.top->s_xlat_rsp_tag, c * kTagWidth, kTagWidth);
          auto it = h.cores[c].outstanding.find(tag);
          if (it != h.cores[c].outstanding.end()) offer.id = it->second;
        }
        if (offer.id >= 0 && !first_offer_.count(offer.id)) first_offer_[offer.id] = h.now;
      }
      offers_[c].push_back(offer);
      taken_now_[c] = -1;
    }
  }

  Harness& h;
  uint64_t first_ = 0;
  std::vector<std::vector<Offer>> offers_;
  std::vector<int> taken_now_;
  std::map<int, uint64_t> first_offer_;
  std::function<void()> step_;
};

enum Source { kHit, kL2Hit, kWalk };

const char* source_name(Source source) {
  switch (source) {
    case kHit: return "hit";
    case kL2Hit: return "L2 hit";
    case kWalk: return "walk";
  }
  return "?";
}

// a request of the unpaced domain beside the release; `due` is the cycle,
// counted from the release cycle, in which its response is first valid when
// nothing competes for the port
struct Item {
  int access = kLoad;
  Source source = kHit;
  int due = 0;
};

// paced request alone on one core, with unpaced requests placed so that their
// responses are due in the cycles around its release
class MergeSweep {
 public:
  MergeSweep(Harness& harness, const char* test_name, int paced_access)
      : h(harness), r(harness), world(harness), watch(harness), name_(test_name),
        paced_access_(paced_access) {}

  void setup() {
    start(h);
    fixed_memory(h, kReadLatency, false);
    plain_ = world.single(0, kModeSv39);
    paced_ = world.single(paced_domain_, kModeSv39);
    r.set_ct(paced_domain_, true, deadline_);
    h.cores[core_].readiness = Readiness::Always;
    for (int side = 0; side < 2; side++) {
      last_page_[side] = fresh_page();
      expect_done(h, issue(h, core_, make_request(plain_, last_page_[side], side ? kFetch : kLoad)), "page loaded");
    }
    calibrate_walk();
  }

  // acceptance cycle of an item, counted from the release cycle
  int accept_offset(const Item& item) const {
    switch (item.source) {
      case kHit: return item.due - kHitLatency;
      case kL2Hit: return item.due - kL2HitLatency;
      case kWalk: return item.due - walk_latency_;
    }
    return item.due;
  }

  // false if two items would need the request channel in one cycle, or one
  // would need it in the cycle before the release
  bool placeable(const std::vector<Item>& items) const {
    std::vector<int> offsets;
    for (const Item& item : items) offsets.push_back(accept_offset(item));
    std::sort(offsets.begin(), offsets.end());
    for (size_t n = 0; n < offsets.size(); n++) {
      if (offsets[n] >= -1) return false;
      if (n && offsets[n] == offsets[n - 1]) return false;
    }
    return true;
  }

  // `last_access` gives the L1 of the last response before the case
  void run(const std::vector<Item>& items, int last_access) {
    if (!placeable(items)) return;
    char last[32];
    std::snprintf(last, sizeof(last), "after a %s response: ", side_name(last_access));
    std::string what = last;
    for (const Item& item : items) {
      char text[48];
      std::snprintf(text, sizeof(text), "%s%s %s due %+d", what == last ? "" : ", ",
                    side_name(item.access), source_name(item.source), item.due);
      what += text;
    }

    // pages: one resident page per L1 for hits, one L2-only page per L2 hit,
    // and for a walk a page whose upper tables a neighbour's walk has cached
    std::vector<uint64_t> vas(items.size());
    std::vector<uint64_t> leaves(items.size(), 0);
    std::vector<int> warm;
    uint64_t resident[2] = {0, 0};
    for (size_t n = 0; n < items.size(); n++) {
      const Item& item = items[n];
      int side = fetch_side(item.access);
      if (item.source == kHit) {
        if (!resident[side]) {
          resident[side] = fresh_page();
          warm.push_back(h.submit(core_, make_request(plain_, resident[side], item.access), h.now));
        }
        vas[n] = resident[side] + 0x18 * (n + 1);
      } else if (item.source == kL2Hit) {
        uint64_t page = fresh_page();
        int other = fetch_side(item.access) ? kLoad : kFetch;
        warm.push_back(h.submit(core_, make_request(plain_, page, other), h.now));
        vas[n] = page + 0x28;
      } else {
        uint64_t span = world.fresh_va(plain_, 1);
        world.map(plain_, span, 0, world.fresh_ppn(0), kGood | kRwx);
        world.map(plain_, span + 0x1000, 0, world.fresh_ppn(0), kGood | kRwx);
        warm.push_back(h.submit(core_, make_request(plain_, span, item.access), h.now));
        vas[n] = span + 0x1000 + 0x30;
        leaves[n] = world.pte_address(plain_, vas[n], 0);
      }
    }
    h.run_until(
        [&] {
          for (int id : warm) {
            if (!h.completion(id).done) return false;
          }
          return true;
        },
        20000, "pages loaded");
    int side = fetch_side(last_access);
    expect_done(h, issue(h, core_, make_request(plain_, last_page_[side] + 0x40, last_access)), "last response");
    r.settle();
    uint32_t overrun_before = read_counter(r, paced_domain_, kCountOverrun);

    uint64_t va = world.fresh_va(paced_, 0);
    world.map(paced_, va, 0, world.fresh_ppn(0), kGood | kRwx);
    size_t log_start = h.axi.return_log.size();
    watch.start();
    int paced = h.submit(core_, make_request(paced_, va, paced_access_), h.now);
    h.run_until([&] { return h.completion(paced).accepted; }, 100, "paced request accepted");
    uint64_t release = h.completion(paced).accept + deadline_;
    std::vector<size_t> order(items.size());
    for (size_t n = 0; n < order.size(); n++) order[n] = n;
    std::sort(order.begin(), order.end(),
              [&](size_t a, size_t b) { return accept_offset(items[a]) < accept_offset(items[b]); });
    std::vector<int> ids(items.size());
    for (size_t n : order) {
      ids[n] = h.submit(core_, make_request(plain_, vas[n], items[n].access),
                        release + accept_offset(items[n]));
    }
    h.run_until(
        [&] {
          if (!h.completion(paced).done) return false;
          for (int id : ids) {
            if (!h.completion(id).done) return false;
          }
          return true;
        },
        deadline_ + 20000, "paced response and the requests beside it");
    h.run(4);
    watch.stop();
    cases_++;

    bool done = h.completion(paced).done;
    for (int id : ids) done = done && h.completion(id).done;
    if (!done) {
      h.fail("%s: a response is missing", what.c_str());
      return;
    }
    auto at = [&](uint64_t cycle) { return (long long)cycle - (long long)release; };
    const Completion& cp = h.completion(paced);

    // cycle each response could first be valid, from the timing table, or for a
    // walk from the data beat of its leaf PTE
    std::vector<int64_t> ready(items.size());
    std::string text;
    for (size_t n = 0; n < items.size(); n++) {
      const Completion& c = h.completion(ids[n]);
      if (items[n].source == kHit) {
        ready[n] = at(c.accept) + kHitLatency;
        if (c.latency() >= kL2HitLatency) {
          h.fail("%s: stimulus: %s hit answered after %llu cycles, not from its L1", what.c_str(),
                 side_name(items[n].access), (unsigned long long)c.latency());
        }
      } else if (items[n].source == kL2Hit) {
        ready[n] = at(c.accept) + kL2HitLatency;
        if (c.latency() < kL2HitLatency || c.latency() >= kReadLatency) {
          h.fail("%s: stimulus: %s L2 hit answered after %llu cycles", what.c_str(),
                 side_name(items[n].access), (unsigned long long)c.latency());
        }
      } else {
        uint64_t beat = ~0ull;
        for (size_t k = log_start; k < h.axi.return_log.size(); k++) {
          const AxiRead& read = h.axi.return_log[k];
          if (read.address == leaves[n] && read.accept >= c.accept) beat = read.returned;
        }
        if (beat == ~0ull) {
          h.fail("%s: stimulus: %s request did not walk", what.c_str(), side_name(items[n].access));
          ready[n] = INT64_MAX;
        } else {
          ready[n] = at(beat) + walk_return_;
        }
      }
      char line[96];
      std::snprintf(line, sizeof(line), "; %s %s accepted %+lld ready %+lld answered %+lld",
                    side_name(items[n].access), source_name(items[n].source), at(c.accept),
                    (long long)ready[n], at(c.respond));
      text += line;
      if (c.accept + 1 == release) h.fail("%s: request accepted in the cycle before the release", what.c_str());
    }

    // both L1s valid in the cycle before the release: the port takes a response
    // of the other L1 while one of the paced L1 is ready and still waits
    const PortWatch::Offer& before = watch.at(core_, release - 1);
    int taken = -1;
    for (size_t n = 0; n < items.size(); n++) {
      if (before.taken && before.id == ids[n]) taken = (int)n;
    }
    int waiting = -1;
    for (size_t n = 0; n < items.size(); n++) {
      bool own_side = fetch_side(items[n].access) == fetch_side(paced_access_);
      bool miss = waiting >= 0 && items[waiting].source != kHit;
      if (own_side && !miss && ready[n] <= -1 && h.completion(ids[n]).respond >= release) waiting = (int)n;
    }
    bool passed_over = taken >= 0 && fetch_side(items[taken].access) != fetch_side(paced_access_) && waiting >= 0;
    if (passed_over) {
      passed_++;
      passed_by_source_[items[waiting].source]++;
    }

    int64_t offset = (int64_t)cp.latency() - (int64_t)deadline_;
    low_ = std::min(low_, offset);
    high_ = std::max(high_, offset);
    uint64_t offered = watch.first_offer(paced);
    h.note("%s: paced %s answered %+lld (first offered %+lld)%s%s", what.c_str(),
           side_name(paced_access_), at(cp.respond), offered == ~0ull ? 0ll : at(offered), text.c_str(),
           passed_over ? "; both L1s valid in R-1, port took the other L1" : "");
    if (offset != 0) {
      late_++;
      if (passed_over) late_passed_++;
      h.fail("%s: paced response %llu cycles after acceptance, deadline %u", what.c_str(),
             (unsigned long long)cp.latency(), deadline_);
    }

    // every response was taken in the cycle it was offered, so none is an overrun
    r.settle();
    uint32_t overrun = read_counter(r, paced_domain_, kCountOverrun) - overrun_before;
    counted_ += overrun;
    if (overrun != 0) {
      h.fail("%s: OVERRUN of domain %u went up by %u with every response taken, expected 0", what.c_str(),
             paced_domain_, overrun);
    }
  }

  void report(int minimum_passed, bool misses_only) {
    std::printf("MEASURE %s %d of %d paced responses off their release cycle, offsets %lld to %lld (target 0), "
                "%d cases with both L1s valid in R-1 (%d from a hit, %d from an L2 hit, %d from a walk), "
                "%d of them late, OVERRUN %u\n",
                name_, late_, cases_, cases_ ? (long long)low_ : 0ll, cases_ ? (long long)high_ : 0ll, passed_,
                passed_by_source_[kHit], passed_by_source_[kL2Hit], passed_by_source_[kWalk], late_passed_,
                counted_);
    if (cases_ == 0) h.fail("no paced response measured");
    int passed = misses_only ? passed_by_source_[kL2Hit] + passed_by_source_[kWalk] : passed_;
    if (passed < minimum_passed) {
      h.fail("stimulus: %d sweep cases had both L1s valid in the cycle before the release with the other L1 "
             "taken%s, expected at least %d",
             passed, misses_only ? " and a miss response waiting" : "", minimum_passed);
    }
  }

  Harness& h;
  Registers r;
  World world;
  PortWatch watch;

 private:
  uint64_t fresh_page() {
    uint64_t va = world.fresh_va(plain_, 0);
    world.map(plain_, va, 0, world.fresh_ppn(0), kGood | kRwx);
    return va;
  }

  // a load walk with its upper tables cached, alone: acceptance to response and
  // leaf data beat to response, for placing walks beside a release
  void calibrate_walk() {
    uint64_t span = world.fresh_va(plain_, 1);
    world.map(plain_, span, 0, world.fresh_ppn(0), kGood | kRwx);
    world.map(plain_, span + 0x1000, 0, world.fresh_ppn(0), kGood | kRwx);
    expect_done(h, issue(h, core_, make_request(plain_, span, kLoad)), "neighbour walk");
    size_t log_start = h.axi.return_log.size();
    int id = issue(h, core_, make_request(plain_, span + 0x1000, kLoad));
    expect_done(h, id, "calibration walk");
    const Completion& c = h.completion(id);
    uint64_t leaf = world.pte_address(plain_, span + 0x1000, 0);
    uint64_t beat = ~0ull;
    int reads = 0;
    for (size_t k = log_start; k < h.axi.return_log.size(); k++) {
      reads++;
      if (h.axi.return_log[k].address == leaf) beat = h.axi.return_log[k].returned;
    }
    if (!c.done || beat == ~0ull) {
      h.fail("stimulus: calibration walk did not read its leaf");
      walk_latency_ = 60;
      walk_return_ = 10;
      return;
    }
    walk_latency_ = (int)c.latency();
    walk_return_ = (int)(c.respond - beat);
    h.note("walk with upper tables cached: %d reads, response %d cycles after acceptance, %d after the leaf data",
           reads, walk_latency_, walk_return_);
  }

  const char* name_;
  int paced_access_;
  int core_ = 0;
  uint32_t paced_domain_ = 1 % Point::ndomains;
  uint32_t deadline_ = 300;
  Context plain_;
  Context paced_;
  uint64_t last_page_[2] = {0, 0};
  int walk_latency_ = 0;
  int walk_return_ = 0;
  int cases_ = 0;
  int late_ = 0;
  int late_passed_ = 0;
  int passed_ = 0;
  int passed_by_source_[3] = {0, 0, 0};
  uint32_t counted_ = 0;
  int64_t low_ = INT64_MAX;
  int64_t high_ = INT64_MIN;
};

// one or two hits of an L1, due from `first` to -1
std::vector<std::vector<Item>> hit_runs(int access, int first) {
  std::vector<std::vector<Item>> runs;
  for (int a = first; a <= -1; a++) {
    runs.push_back({Item{access, kHit, a}});
    for (int b = a + 1; b <= -1; b++) runs.push_back({Item{access, kHit, a}, Item{access, kHit, b}});
  }
  return runs;
}

std::vector<Item> joined(std::vector<Item> left, const std::vector<Item>& right) {
  left.insert(left.end(), right.begin(), right.end());
  return left;
}

}  // namespace

GCR_TEST(ct_release_merge_held, "constant time: a data L1 miss response (L2 hit or walk) passed over in the cycle before a data release for a fetch response that the core takes leaves the release in its cycle") {
  MergeSweep sweep(h, "ct_release_merge_held", kLoad);
  sweep.setup();
  for (int last : {kLoad, kFetch}) {
    // fetch hits against a data L2 hit or walk due from -2 to the release
    for (Source source : {kL2Hit, kWalk}) {
      for (int due = -2; due <= 0; due++) {
        for (const std::vector<Item>& fetches : hit_runs(kFetch, -2)) {
          sweep.run(joined(fetches, {Item{kLoad, source, due}}), last);
        }
      }
    }
    // a fetch L2 hit against the same
    for (Source source : {kL2Hit, kWalk}) {
      for (int due = -2; due <= 0; due++) {
        for (int fetch_due = -2; fetch_due <= -1; fetch_due++) {
          sweep.run({Item{kFetch, kL2Hit, fetch_due}, Item{kLoad, source, due}}, last);
        }
      }
    }
  }
  sweep.report(1, true);
}

GCR_TEST(ct_release_merge_fetch, "constant time: a fetch L1 hit or L2 hit passed over in the cycle before a fetch release for a data response that the core takes leaves the release in its cycle") {
  MergeSweep sweep(h, "ct_release_merge_fetch", kFetch);
  sweep.setup();
  for (int last : {kLoad, kFetch}) {
    // a fetch hit or L2 hit against one or two data hits
    for (Source source : {kHit, kL2Hit}) {
      for (int due = -2; due <= -1; due++) {
        for (const std::vector<Item>& loads : hit_runs(kLoad, -3)) {
          sweep.run(joined({Item{kFetch, source, due}}, loads), last);
        }
      }
    }
    // one or two fetch hits against a data L2 hit
    for (const std::vector<Item>& fetches : hit_runs(kFetch, -2)) {
      for (int due = -2; due <= 0; due++) sweep.run(joined(fetches, {Item{kLoad, kL2Hit, due}}), last);
    }
  }
  sweep.report(1, false);
}

namespace {

struct PacedDomain {
  uint32_t domain = 0;
  uint32_t deadline = 0;
  Context context;
};

// paced requests of one or two domains on the first cores, with unpaced hits,
// L2 hits and walks sent so that their responses are due around the releases
class RandomMerge {
 public:
  explicit RandomMerge(Harness& harness) : h(harness), r(harness), world(harness), watch(harness) {}

  void setup() {
    start(h);
    fixed_memory(h, kReadLatency, false);
    cores_ = std::min(Point::ncores, 4);
    plain_ = world.single(0, kModeSv39);
    const uint32_t deadlines[] = {700, 637};
    for (uint32_t d = 1; d < (uint32_t)Point::ndomains && d <= 2; d++) {
      PacedDomain paced;
      paced.domain = d;
      paced.deadline = deadlines[d - 1];
      paced.context = world.single(d, kModeSv39);
      r.set_ct(d, true, paced.deadline);
      paced_.push_back(paced);
    }
    // separate ways, so that paced fills do not evict the pages kept for L2 hits
    uint32_t low = (1u << (Point::l2_ways / 2)) - 1;
    uint32_t all = (1u << Point::l2_ways) - 1;
    r.set_way_mask(0, low);
    for (const PacedDomain& paced : paced_) r.set_way_mask(paced.domain, all & ~low);

    for (int n = 0; n < 24; n++) l2_pages_.push_back(fresh_page(plain_));
    std::vector<int> ids;
    for (size_t n = 0; n < l2_pages_.size(); n++) {
      ids.push_back(h.submit((int)n % Point::ncores, make_request(plain_, l2_pages_[n], kLoad), h.now));
    }
    hot_.assign(cores_ * 2, {});
    for (int c = 0; c < cores_; c++) {
      for (int side = 0; side < 2; side++) {
        for (int n = 0; n < 2; n++) {
          uint64_t va = fresh_page(plain_);
          hot_[c * 2 + side].push_back(va);
          ids.push_back(h.submit(c, make_request(plain_, va, side ? kFetch : kLoad), h.now));
        }
      }
    }
    h.run_until(
        [&] {
          for (int id : ids) {
            if (!h.completion(id).done) return false;
          }
          return true;
        },
        50000, "pages loaded");
  }

  void phase(Readiness readiness, int count, const char* name) {
    for (int c = 0; c < cores_; c++) {
      h.cores[c].readiness = readiness;
      h.cores[c].ready_probability = 0.6;
    }
    r.settle();
    std::vector<uint32_t> before;
    for (const PacedDomain& paced : paced_) before.push_back(read_counter(r, paced.domain, kCountOverrun));
    for (int n = 0; n < count + 8 * cores_; n++) cold_.push_back(fresh_page(plain_));

    remaining_ = count;
    background_ = 0;
    ids_.clear();
    in_flight_.assign(cores_, {});
    plans_.assign(cores_, {});
    sent_.assign(cores_, {});
    resident_.assign(cores_ * 2, 0);
    walking_.assign(cores_, -1);
    size_t first_completion = h.completions().size();
    for (int c = 0; c < cores_; c++) {
      h.cores[c].pick_by_ready = true;
      h.cores[c].source = [this](int core, unsigned ready, Request& request) { return source(core, ready, request); };
    }
    watch.start([this] { step(); });
    h.run_until([&] { return remaining_ == 0; }, 200000, "paced requests sent");
    h.run_until(
        [&] {
          for (const std::vector<int>& flight : in_flight_) {
            for (int id : flight) {
              if (!h.completion(id).done) return false;
            }
          }
          return h.idle();
        },
        50000, "paced responses");
    h.run(4);
    watch.stop();
    for (int c = 0; c < cores_; c++) {
      h.cores[c].readiness = Readiness::Always;
      h.cores[c].pick_by_ready = false;
      h.cores[c].source = nullptr;
    }
    h.drain();

    // which cycles before a release saw the request channel used
    std::map<std::pair<int, uint64_t>, int> accepted_at;
    for (size_t n = first_completion; n < h.completions().size(); n++) {
      const Completion& c = h.completions()[n];
      if (c.accepted) accepted_at[{c.core, c.accept}] = c.id;
    }

    std::vector<int> late(paced_.size(), 0);
    int on_time = 0, excused = 0, other_taken = 0, own_taken = 0, refused = 0;
    for (size_t n = 0; n < ids_.size(); n++) {
      const Completion& c = h.completion(ids_[n]);
      int index = paced_index_.at(ids_[n]);
      const PacedDomain& paced = paced_[index];
      if (!c.done) {
        h.fail("%s: paced request %d of domain %u not answered", name, c.id, paced.domain);
        continue;
      }
      uint64_t release = c.accept + paced.deadline;
      uint64_t offered = watch.first_offer(c.id);
      const PortWatch::Offer& before_release = watch.at(c.core, release - 1);
      bool held = before_release.valid && !before_release.taken;
      refused += held;
      if (before_release.taken && before_release.id >= 0) {
        bool same = fetch_side(h.completion(before_release.id).request.access) == fetch_side(c.request.access);
        (same ? own_taken : other_taken)++;
      }
      if (accepted_at.count({c.core, release - 1})) {
        h.fail("%s: core %d accepted a request in %llu, the cycle before the release of paced request %d", name,
               c.core, (unsigned long long)(release - 1), c.id);
      }
      if (offered < release) {
        h.fail("%s: paced %s of domain %u (core %d) first offered %llu cycles after acceptance, before its deadline %u",
               name, side_name(c.request.access), paced.domain, c.core, (unsigned long long)(offered - c.accept),
               paced.deadline);
      } else if (offered == release) {
        on_time++;
      } else {
        late[index]++;
        excused += held;
        if (!held) {
          h.fail("%s: paced %s of domain %u (core %d, accepted %llu) first offered %llu cycles after acceptance, "
                 "deadline %u, and the core %s in the cycle before its release",
                 name, side_name(c.request.access), paced.domain, c.core, (unsigned long long)c.accept,
                 offered == ~0ull ? 0ull : (unsigned long long)(offered - c.accept), paced.deadline,
                 before_release.valid ? "took the response offered" : "was offered no response");
        }
      }
      if (readiness == Readiness::Always && c.latency() != paced.deadline) {
        h.fail("%s: paced %s of domain %u (core %d) answered %llu cycles after acceptance, deadline %u", name,
               side_name(c.request.access), paced.domain, c.core, (unsigned long long)c.latency(), paced.deadline);
      }
    }

    r.settle();
    int late_total = 0;
    std::string counts;
    for (size_t d = 0; d < paced_.size(); d++) {
      uint32_t overrun = read_counter(r, paced_[d].domain, kCountOverrun) - before[d];
      late_total += late[d];
      char text[64];
      std::snprintf(text, sizeof(text), "%sdomain %u OVERRUN +%u", d ? ", " : "", paced_[d].domain, overrun);
      counts += text;
      if (overrun != (uint32_t)late[d]) {
        h.fail("%s: OVERRUN of domain %u went up by %u, %d of its paced responses were first offered late", name,
               paced_[d].domain, overrun, late[d]);
      }
    }
    std::printf("MEASURE ct_release_merge_random %s %d paced responses, %d on time, %d late (%d after a refused "
                "response in R-1), %d releases with the other L1's response taken in R-1, %d with the same L1's, "
                "%d with a response refused in R-1, %d unpaced requests; %s (target: late only after a refusal, "
                "each counted)\n",
                name, (int)ids_.size(), on_time, late_total, excused, other_taken, own_taken, refused,
                background_, counts.c_str());
    if ((int)ids_.size() != count) h.fail("%s: %d paced requests sent, expected %d", name, (int)ids_.size(), count);
    if (other_taken == 0) h.fail("%s: stimulus: no release had a response of the other L1 taken in R-1", name);
  }

  Harness& h;
  Registers r;
  World world;
  PortWatch watch;

 private:
  uint64_t fresh_page(Context& context) {
    uint64_t va = world.fresh_va(context, 0);
    world.map(context, va, 0, world.fresh_ppn(0), kGood | kRwx);
    return va;
  }

  int chance(int percent) { return (int)(h.random() % 100) < percent; }

  struct Plan {
    uint64_t present = 0;
    Source source = kHit;
    int access = kLoad;
  };

  int latency_of(Source source) const {
    return source == kHit ? kHitLatency : source == kL2Hit ? kL2HitLatency : walk_estimate_;
  }

  // after sampling: plans for releases, and what the last responses tell
  void step() {
    for (int c = 0; c < cores_; c++) {
      std::vector<int>& flight = in_flight_[c];
      for (int id : flight) {
        const Completion& paced = h.completion(id);
        if (!paced.accepted || planned_.count(id)) continue;
        planned_.insert(id);
        // responses due from R-3 to R+1, most in R-1 and on the other L1
        uint64_t release = paced.accept + paced_[paced_index_.at(id)].deadline;
        int plans = 1 + (int)(h.random() % 3);
        for (int n = 0; n < plans; n++) {
          Plan plan;
          plan.source = (Source)(h.random() % 3);
          plan.access = chance(70) == fetch_side(paced.request.access) ? kLoad : kFetch;
          int land = chance(40) ? -1 : (int)(h.random() % 5) - 3;
          plan.present = release + land - latency_of(plan.source);
          plans_[c].push_back(plan);
        }
      }
      flight.erase(std::remove_if(flight.begin(), flight.end(), [&](int id) { return h.completion(id).done; }),
                   flight.end());
      if (walking_[c] >= 0 && h.completion(walking_[c]).done) {
        walk_estimate_ = (int)h.completion(walking_[c]).latency();
        walking_[c] = -1;
      }
      // the last page answered on each L1 is the likeliest to be resident
      std::vector<int>& sent = sent_[c];
      for (int id : sent) {
        const Completion& done = h.completion(id);
        if (done.done) resident_[c * 2 + fetch_side(done.request.access)] = done.request.va & ~0xfffull;
      }
      sent.erase(std::remove_if(sent.begin(), sent.end(), [&](int id) { return h.completion(id).done; }), sent.end());
      std::vector<Plan>& plans = plans_[c];
      plans.erase(std::remove_if(plans.begin(), plans.end(), [&](const Plan& plan) { return plan.present + 2 < h.now; }),
                  plans.end());
    }
  }

  // request source of a core, asked while it presents nothing; `ready` has bit 0
  // for the fetch L1 and bit 1 for the data L1
  bool source(int c, unsigned ready, Request& request) {
    if (c >= cores_ || !ready) return false;
    auto open = [&](int access) { return (ready >> (fetch_side(access) ? 0 : 1)) & 1; };
    std::vector<Plan>& plans = plans_[c];
    bool soon = false;
    for (size_t n = 0; n < plans.size(); n++) {
      if (plans[n].present <= h.now && open(plans[n].access)) {
        Plan plan = plans[n];
        plans.erase(plans.begin() + n);
        return background(c, plan.source, plan.access, request);
      }
      soon = soon || plans[n].present <= h.now + 3;
    }
    if (soon || remaining_ == 0) return false;
    if (chance(2)) {
      int access = chance(50) ? kFetch : kLoad;
      return open(access) && background(c, (Source)(h.random() % 3), access, request);
    }
    std::vector<int>& flight = in_flight_[c];
    if (flight.size() >= 2 || !chance(4)) return false;
    // the L1 with fewer paced requests waiting
    int fetches = 0;
    for (int id : flight) fetches += fetch_side(h.completion(id).request.access);
    int access = 2 * fetches < (int)flight.size() || (2 * fetches == (int)flight.size() && chance(50)) ? kFetch : kLoad;
    if (!open(access)) return false;
    int index = (int)(h.random() % paced_.size());
    PacedDomain& paced = paced_[index];
    request = make_request(paced.context, fresh_page(paced.context) + 8 * (h.random() % 512), access);
    // the harness submits the request as soon as this returns
    int id = (int)h.completions().size();
    flight.push_back(id);
    ids_.push_back(id);
    paced_index_[id] = index;
    remaining_--;
    return true;
  }

  bool background(int c, Source source, int access, Request& request) {
    uint64_t va = 0;
    if (source == kHit) {
      va = resident_[c * 2 + fetch_side(access)];
      if (!va) {
        const std::vector<uint64_t>& pages = hot_[c * 2 + fetch_side(access)];
        va = pages[h.random() % pages.size()];
      }
    } else if (source == kL2Hit) {
      va = l2_pages_[h.random() % l2_pages_.size()];
    } else {
      if (walking_[c] >= 0 || next_cold_ >= cold_.size()) return false;
      va = cold_[next_cold_++];
    }
    request = make_request(plain_, va + 8 * (h.random() % 512), access);
    int id = (int)h.completions().size();
    if (source == kWalk) walking_[c] = id;
    sent_[c].push_back(id);
    background_++;
    return true;
  }

  int cores_ = 1;
  Context plain_;
  std::vector<PacedDomain> paced_;
  std::vector<std::vector<uint64_t>> hot_;
  std::vector<uint64_t> l2_pages_;
  std::vector<uint64_t> cold_;
  size_t next_cold_ = 0;
  int remaining_ = 0;
  int walk_estimate_ = 3 * kReadLatency + 20;
  int background_ = 0;
  std::vector<int> ids_;
  std::map<int, int> paced_index_;
  std::vector<std::vector<int>> in_flight_;
  std::vector<std::vector<Plan>> plans_;
  std::set<int> planned_;
  std::vector<std::vector<int>> sent_;
  std::vector<uint64_t> resident_;
  std::vector<int> walking_;
};

}  // namespace

GCR_TEST(ct_release_merge_random, "constant time: paced fetches and loads of one or two domains beside unpaced hits, L2 hits and walks due around their releases; on time with the core always ready, late only after a refused response and then counted with random readiness") {
  RandomMerge test(h);
  test.setup();
  int count = (int)plusarg_number("paced", 200);
  test.phase(Readiness::Always, count, "ready");
  test.phase(Readiness::Random, count, "random ready");
}
