#include "translate.h"

#include <cstdio>
#include <sstream>

namespace gcr {

namespace {

// memory as the translation sees it: a PTE that it wrote reads back as written
class WrittenView : public MemoryView {
 public:
  WrittenView(const MemoryView& memory, const std::vector<PteWrite>* writes)
      : memory_(memory), writes_(writes) {}

  void admissible(uint64_t address, std::vector<ReadValue>& values) const override {
    if (!written(address, values)) memory_.admissible(address, values);
  }

  void admissible_napot(uint64_t address, std::vector<ReadValue>& values) const override {
    if (!written(address, values)) {
      memory_.admissible_napot(address, values);
    } else if (!(values.front().data >> 63)) {
      values.clear();
    }
  }

 private:
  bool written(uint64_t address, std::vector<ReadValue>& values) const {
    for (auto write = writes_->rbegin(); write != writes_->rend(); ++write) {
      if (write->address != (address & ~7ull)) continue;
      values.clear();
      ReadValue value;
      value.data = write->new_value;
      values.push_back(value);
      return true;
    }
    return false;
  }

  const MemoryView& memory_;
  const std::vector<PteWrite>* writes_;
};

// picks one option at each choice point, enumerating all combinations over runs
class Chooser {
 public:
  explicit Chooser(const MemoryView& memory) : memory_(memory) {}

  const MemoryView& memory() const { return memory_; }

  void start() {
    position_ = 0;
    counts_.clear();
  }

  size_t choose(size_t count) {
    if (position_ >= choices_.size()) choices_.push_back(0);
    size_t index = choices_[position_];
    if (index >= count) index = count - 1;
    counts_.push_back(count);
    position_++;
    return index;
  }

  ReadValue read(uint64_t address) {
    memory_.admissible(address, options_);
    return options_[choose(options_.size())];
  }

  ReadValue pick(const std::vector<ReadValue>& options) { return options[choose(options.size())]; }

  // advance to the next combination; false when all were visited
  bool next() {
    choices_.resize(position_);
    while (!choices_.empty()) {
      size_t last = choices_.size() - 1;
      if (choices_[last] + 1 < counts_[last]) {
        choices_[last]++;
        return true;
      }
      choices_.pop_back();
    }
    return false;
  }

 private:
  const MemoryView& memory_;
  std::vector<ReadValue> options_;
  std::vector<size_t> choices_;
  std::vector<size_t> counts_;
  size_t position_ = 0;
};

bool bit(uint64_t value, uint64_t mask) { return (value & mask) != 0; }

// encodings that fault at any level of any stage
bool pte_malformed(uint64_t pte) {
  if (!bit(pte, kPteV)) return true;
  if (!bit(pte, kPteR) && bit(pte, kPteW)) return true;
  if ((pte >> 54) & 0x7f) return true;  // reserved
  if ((pte >> 61) & 0x3) return true;   // pbmt
  return false;
}

bool pte_leaf(uint64_t pte) { return bit(pte, kPteR) || bit(pte, kPteX); }

uint64_t low_mask(int bits) { return bits >= 64 ? ~0ull : ((1ull << bits) - 1); }

// leaf at `level` maps `address`: ppn with its low 9*level bits (4 bits for a
// NAPOT leaf) from the address
uint64_t leaf_address(uint64_t pte, int level, bool napot, uint64_t address) {
  uint64_t page_mask = napot ? kNapotPpnMask : low_mask(9 * level);
  uint64_t ppn = (pte_ppn(pte) & ~page_mask) | ((address >> 12) & page_mask);
  return (ppn << 12) | (address & 0xfff);
}

// the value a level-0 PTE read stands for: the slot's own admissible values,
// then every admissible value of another PTE of its 64 KiB group that is a
// valid NAPOT leaf. borrowed: the value came from another PTE only.
ReadValue level0_value(Chooser& chooser, uint64_t slot, bool& borrowed) {
  std::vector<ReadValue> options;
  std::vector<ReadValue> other;
  chooser.memory().admissible(slot, options);
  size_t own_count = options.size();
  uint64_t own = slot & ~7ull;
  uint64_t group = slot & ~0x7full;
  for (uint64_t address = group; address < group + 0x80; address += 8) {
    if (address == own) continue;
    chooser.memory().admissible_napot(address, other);
    for (const ReadValue& value : other) {
      if (value.bus_error() || !napot_leaf(value.data)) continue;
      bool seen = false;
      for (ReadValue& known : options) {
        if (known == value) {
          known.small_only = known.small_only && value.small_only;
          seen = true;
        }
      }
      if (!seen) options.push_back(value);
    }
  }
  size_t index = chooser.choose(options.size());
  borrowed = index >= own_count;
  return options[index];
}

struct StageResult {
  int status = kOk;
  uint64_t address = 0;
  int level = 0;
  bool napot = false;
  uint64_t pte = 0;
  uint64_t pte_address = 0;
  // the leaf's value after its A/D update, 0 when it needs none
  uint64_t update = 0;
  bool borrowed = false;
  std::vector<uint64_t> reads;
  bool same(const StageResult& other, bool svadu) const {
    bool alike = status == other.status && address == other.address && level == other.level &&
                 napot == other.napot;
    if (!svadu) return alike;
    return alike && pte == other.pte && pte_address == other.pte_address &&
           update == other.update && borrowed == other.borrowed;
  }
  uint64_t value() const { return update ? update : pte; }
};

// G-stage translation of a guest physical address, as a U-mode access.
// implicit: a read of a VS-stage PTE.
StageResult g_walk(const Request& request, Chooser& chooser, uint64_t gpa, bool implicit) {
  StageResult result;
  int levels = mode_levels(request.gmode);
  int width = mode_gpa_bits(request.gmode);
  if (gpa >> width) {
    result.status = kGuestPageFault;
    return result;
  }
  uint64_t table = (request.gppn & ~3ull) << 12;
  for (int level = levels - 1; level >= 0; level--) {
    uint64_t index_mask = level == levels - 1 ? 0x7ff : 0x1ff;
    uint64_t index = (gpa >> (12 + 9 * level)) & index_mask;
    uint64_t slot = table + index * 8;
    bool borrowed = false;
    ReadValue value = level == 0 ? level0_value(chooser, slot, borrowed) : chooser.read(slot);
    result.reads.push_back(slot);
    if (value.bus_error()) {
      result.status = kAccessFault;
      return result;
    }
    uint64_t pte = value.data;
    if (pte_malformed(pte)) {
      result.status = kGuestPageFault;
      return result;
    }
    if (!pte_leaf(pte)) {
      if (bit(pte, kPteA) || bit(pte, kPteD) || bit(pte, kPteU) || bit(pte, kPteN)) {
        result.status = kGuestPageFault;
        return result;
      }
      table = pte_ppn(pte) << 12;
      continue;
    }
    bool napot = bit(pte, kPteN);
    bool ok = true;
    if (napot && (level > 0 || (pte_ppn(pte) & kNapotPpnMask) != kNapotPpn)) ok = false;
    if (level > 0 && (pte_ppn(pte) & low_mask(9 * level))) ok = false;
    if (!bit(pte, kPteU)) ok = false;
    bool readable = bit(pte, kPteR) || (bit(pte, kPteX) && request.gmxr);
    bool store = !implicit && request.access == kStore;
    if (implicit) {
      if (!readable) ok = false;
    } else {
      switch (request.access) {
        case kFetch: ok = ok && bit(pte, kPteX); break;
        case kLoad: ok = ok && readable; break;
        case kHlvx: ok = ok && bit(pte, kPteX); break;
        default: ok = ok && bit(pte, kPteW); break;
      }
    }
    bool clear = !bit(pte, kPteA) || (store && !bit(pte, kPteD));
    if (!ok || (clear && !request.gadue)) {
      result.status = kGuestPageFault;
      return result;
    }
    result.address = leaf_address(pte, level, napot, gpa);
    result.level = level;
    result.napot = napot;
    result.pte = pte;
    result.pte_address = slot;
    result.borrowed = borrowed;
    if (clear) result.update = pte | kPteA | (store ? kPteD : 0);
    return result;
  }
  result.status = kGuestPageFault;
  return result;
}

class Walker {
 public:
  Walker(const Request& request, Chooser& chooser, Outcome& out, const ModelConfig& config)
      : request_(request), chooser_(chooser), out_(out), config_(config) {}

  // the path used a value that only a translation cached below 64 KiB may use,
  // or updated a leaf whose value came from another PTE of its NAPOT group
  bool discarded() const {
    return borrowed_update_ || (small_only_ && !out_.fault && out_.s1size == 0 && out_.s1napot);
  }

  // every distinct G-stage result for the address, enumerated apart so that the
  // combinations of the walks of one request do not multiply
  StageResult g_stage(uint64_t gpa, bool implicit) {
    if (request_.gmode == kModeBare) {
      StageResult result;
      result.address = gpa;
      result.level = 4;
      return result;
    }
    std::vector<StageResult> results;
    Chooser nested(chooser_.memory());
    size_t paths = 0;
    bool svadu = request_.adue || request_.gadue;
    while (true) {
      nested.start();
      StageResult result = g_walk(request_, nested, gpa, implicit);
      bool seen = result.borrowed && result.update;
      for (const StageResult& known : results) seen = seen || known.same(result, svadu);
      if (!seen) results.push_back(result);
      bool more = nested.next();
      if (!more) break;
      if (++paths >= config_.max_paths) {
        out_.truncated = true;
        break;
      }
    }
    const StageResult& chosen = results[chooser_.choose(results.size())];
    out_.reads.insert(out_.reads.end(), chosen.reads.begin(), chosen.reads.end());
    if (chosen.status == kOk && chosen.update) {
      add_write(chosen.pte_address, chosen.pte, chosen.update, kStageG, implicit);
    }
    return chosen;
  }

  void add_write(uint64_t address, uint64_t old_value, uint64_t new_value, int stage,
                 bool implicit) {
    PteWrite write;
    write.address = address;
    write.old_value = old_value;
    write.new_value = new_value;
    write.stage = stage;
    write.implicit = implicit;
    out_.writes.push_back(write);
  }

  bool s1_permitted(uint64_t pte) const {
    const Request& r = request_;
    bool user_page = bit(pte, kPteU);
    if (r.priv == kPrivU && !user_page) return false;
    if (r.priv != kPrivU && user_page) {
      if (r.access == kFetch || !r.sum) return false;
    }
    switch (r.access) {
      case kFetch: return bit(pte, kPteX);
      case kLoad: return bit(pte, kPteR) || (bit(pte, kPteX) && r.mxr);
      case kHlvx: return bit(pte, kPteX);
      default: return bit(pte, kPteW);
    }
  }

  void fault(int status, uint64_t gpa = 0, bool implicit = false, bool implicit_write = false) {
    out_.fault = true;
    out_.pa = 0;
    out_.status = status;
    out_.cause = cause_for(request_.access, status);
    if (status == kGuestPageFault) {
      out_.gpa = gpa;
      out_.implicit = implicit;
      out_.implicit_write = implicit_write;
    }
  }

  // G-stage leaf of the page that holds the VS leaf, for the leaf's A/D write:
  // it must grant W and have D, which is set first where gadue allows
  bool implicit_write_granted(const StageResult& g, uint64_t pte_gpa) {
    uint64_t value = g.value();
    bool clear = !bit(value, kPteD);
    if (!bit(value, kPteW) || (clear && !request_.gadue)) {
      fault(kGuestPageFault, pte_gpa, true, true);
      return false;
    }
    if (clear) {
      if (g.borrowed) {
        borrowed_update_ = true;
        fault(kGuestPageFault, pte_gpa, true, true);
        return false;
      }
      add_write(g.pte_address, value, value | kPteA | kPteD, kStageG, true);
    }
    return true;
  }

  // first stage (kind S, or kind VS with every table address a GPA)
  void first_stage(bool two_stage) {
    const Request& r = request_;
    int levels = mode_levels(r.s1mode);
    int va_bits = mode_va_bits(r.s1mode);
    int64_t extended = (int64_t)(r.va << (64 - va_bits)) >> (64 - va_bits);
    if ((uint64_t)extended != r.va) {
      fault(kPageFault);
      return;
    }
    uint64_t table = r.s1ppn << 12;
    bool g_translated = two_stage && r.gmode != kModeBare;
    StageResult table_g;
    uint64_t pte_gpa = 0;
    for (int level = levels - 1; level >= 0; level--) {
      uint64_t index = (r.va >> (12 + 9 * level)) & 0x1ff;
      uint64_t pte_address = table + index * 8;
      if (two_stage) {
        StageResult g = g_stage(pte_address, true);
        if (g.status != kOk) {
          fault(g.status, pte_address, g.status == kGuestPageFault);
          return;
        }
        pte_gpa = pte_address;
        pte_address = g.address;
        table_g = g;
      }
      out_.reads.push_back(pte_address);
      bool borrowed = false;
      ReadValue value = level == 0 ? level0_value(chooser_, pte_address, borrowed)
                                   : chooser_.read(pte_address);
      if (value.small_only) small_only_ = true;
      if (value.bus_error()) {
        fault(kAccessFault);
        return;
      }
      uint64_t pte = value.data;
      if (pte_malformed(pte)) {
        fault(kPageFault);
        return;
      }
      if (!pte_leaf(pte)) {
        if (bit(pte, kPteA) || bit(pte, kPteD) || bit(pte, kPteU) || bit(pte, kPteN)) {
          fault(kPageFault);
          return;
        }
        table = pte_ppn(pte) << 12;
        continue;
      }
      bool napot = bit(pte, kPteN);
      if (napot && (level > 0 || (pte_ppn(pte) & kNapotPpnMask) != kNapotPpn)) {
        fault(kPageFault);
        return;
      }
      if (level > 0 && (pte_ppn(pte) & low_mask(9 * level))) {
        fault(kPageFault);
        return;
      }
      if (!s1_permitted(pte)) {
        fault(kPageFault);
        return;
      }

      // a/d update
      bool store = r.access == kStore;
      bool clear = !bit(pte, kPteA) || (store && !bit(pte, kPteD));
      if (clear && !r.adue) {
        fault(kPageFault);
        return;
      }
      if (clear) {
        if (borrowed) {
          borrowed_update_ = true;
          fault(kPageFault);
          return;
        }
        if (g_translated && !implicit_write_granted(table_g, pte_gpa)) return;
        add_write(pte_address, pte, pte | kPteA | (store ? kPteD : 0), kStageFirst, false);
      }

      uint64_t gpa = leaf_address(pte, level, napot, r.va);
      out_.s1size = level;
      out_.s1napot = napot;
      out_.size = level;
      out_.napot = napot;
      if (!two_stage) {
        out_.pa = gpa & kPaMask;
        return;
      }
      StageResult g = g_stage(gpa, false);
      if (g.status != kOk) {
        fault(g.status, gpa, false);
        return;
      }
      out_.pa = g.address & kPaMask;
      // smaller of the two leaves; a NAPOT first-stage leaf over a 4 KiB page
      // stands for its own page only
      int s1code = size_of_level(level, napot);
      int gcode = size_of_level(g.level, g.napot);
      if (gcode < s1code) {
        out_.size = g.level;
        out_.napot = g.napot;
        if (gcode == kSize4K) out_.s1napot = false;
      }
      return;
    }
    fault(kPageFault);
  }

  void run() {
    const Request& r = request_;
    out_.kind = kind_of(r);
    auto reserved = [](int mode) { return !mode_known(mode); };
    if (r.priv == kPrivM || out_.kind == kKindNone) {
      out_.bare = true;
      out_.pa = r.va & kPaMask;
      return;
    }
    bool bad_mode = reserved(r.s1mode) || (r.virt && reserved(r.gmode));
    if (bad_mode) {
      out_.request_error = true;
      fault(kAccessFault);
      return;
    }
    if (out_.kind == kKindS) {
      first_stage(false);
    } else if (out_.kind == kKindVS) {
      first_stage(true);
    } else {
      StageResult g = g_stage(r.va, false);
      if (g.status != kOk) {
        fault(g.status, r.va, false);
        return;
      }
      out_.pa = g.address & kPaMask;
      out_.size = g.level;
      out_.napot = g.napot;
    }
  }

 private:
  const Request& request_;
  Chooser& chooser_;
  Outcome& out_;
  const ModelConfig& config_;
  bool small_only_ = false;
  bool borrowed_update_ = false;
};

}  // namespace

bool napot_leaf(uint64_t pte) {
  return bit(pte, kPteN) && !pte_malformed(pte) && pte_leaf(pte) &&
         (pte_ppn(pte) & kNapotPpnMask) == kNapotPpn;
}

uint32_t cause_for(int access, int status) {
  static const uint32_t access_fault[4] = {1, 5, 7, 5};
  static const uint32_t page_fault[4] = {12, 13, 15, 13};
  static const uint32_t guest_page_fault[4] = {20, 21, 23, 21};
  switch (status) {
    case kAccessFault: return access_fault[access & 3];
    case kPageFault: return page_fault[access & 3];
    case kGuestPageFault: return guest_page_fault[access & 3];
    default: return 0;
  }
}

bool same_response(const Outcome& a, const Outcome& b) {
  return a.fault == b.fault && a.cause == b.cause && a.pa == b.pa && a.gpa == b.gpa &&
         a.implicit == b.implicit && a.implicit_write == b.implicit_write;
}

std::vector<Outcome> translate_all(const Request& request, const MemoryView& memory,
                                   const ModelConfig& config) {
  std::vector<Outcome> outcomes;
  // a domain tag out of range (in every mode) and the reserved privilege 2 are request errors
  const int kPrivReserved = 2;
  if (request.domain >= config.ndomains || request.priv == kPrivReserved) {
    Outcome out;
    out.kind = kind_of(request);
    out.request_error = true;
    out.fault = true;
    out.status = kAccessFault;
    out.cause = cause_for(request.access, kAccessFault);
    outcomes.push_back(out);
    return outcomes;
  }
  Outcome out;
  WrittenView view(memory, &out.writes);
  Chooser chooser(view);
  size_t paths = 0;
  bool truncated = false;
  while (true) {
    chooser.start();
    out = Outcome();
    Walker walker(request, chooser, out, config);
    walker.run();
    truncated = truncated || out.truncated;
    if (!walker.discarded()) {
      bool seen = false;
      for (const Outcome& known : outcomes) {
        seen = seen || (same_response(known, out) && known.writes == out.writes);
      }
      if (!seen) outcomes.push_back(out);
    }
    bool more = chooser.next();
    if (!more) break;
    if (++paths >= config.max_paths) {
      truncated = true;
      break;
    }
  }
  if (outcomes.empty()) {
    // every path needed a retired value; the current contents stand alone
    std::fprintf(stderr, "translate_all: no admissible path for %s\n", request.describe().c_str());
    Outcome none;
    none.fault = true;
    none.truncated = true;
    outcomes.push_back(none);
  }
  outcomes.front().truncated = truncated;
  return outcomes;
}

Outcome translate(const Request& request, const MemoryView& memory, const ModelConfig& config) {
  std::vector<Outcome> all = translate_all(request, memory, config);
  return all.front();
}

std::vector<PteWrite> next_writes(const Request& request, const MemoryView& memory,
                                  const ModelConfig& config) {
  return translate(request, memory, config).writes;
}

bool write_allowed(const Request& request, const MemoryView& memory, const ModelConfig& config,
                   uint64_t address, uint64_t value) {
  std::vector<PteWrite> writes = next_writes(request, memory, config);
  return !writes.empty() && writes.front().address == (address & ~7ull) &&
         writes.front().new_value == value;
}

std::string Request::describe() const {
  static const char* access_names[4] = {"fetch", "load", "store", "hlvx"};
  static const char* priv_names[4] = {"U", "S", "?", "M"};
  char text[320];
  std::snprintf(text, sizeof(text),
                "va=%016llx %s priv=%s V=%d sum=%d mxr=%d gmxr=%d asid=%x vmid=%x dom=%u "
                "satp=%d:%llx hgatp=%d:%llx",
                (unsigned long long)va, access_names[access & 3], priv_names[priv & 3], virt, sum,
                mxr, gmxr, asid, vmid, domain, s1mode, (unsigned long long)s1ppn, gmode,
                (unsigned long long)gppn);
  std::string result = text;
  if (adue || gadue) {
    result += adue ? " adue=1" : " adue=0";
    result += gadue ? " gadue=1" : " gadue=0";
  }
  return result;
}

std::string PteWrite::describe() const {
  char text[120];
  std::snprintf(text, sizeof(text), "%s%s %014llx %016llx->%016llx", stage ? "G" : "S1",
                implicit ? " implicit" : "", (unsigned long long)address,
                (unsigned long long)old_value, (unsigned long long)new_value);
  return text;
}

std::string Outcome::describe() const {
  char text[160];
  if (!fault) {
    std::snprintf(text, sizeof(text), "pa=%014llx", (unsigned long long)pa);
  } else {
    std::snprintf(text, sizeof(text), "fault cause=%u gpa=%016llx implicit=%d%s", cause,
                  (unsigned long long)gpa, implicit, implicit_write ? " implicit_write=1" : "");
  }
  std::string result = text;
  for (const PteWrite& write : writes) result += " [" + write.describe() + "]";
  return result;
}

}  // namespace gcr
