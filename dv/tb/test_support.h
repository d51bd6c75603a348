#pragma once

#include <memory>
#include <set>
#include <string>
#include <vector>

#include "harness.h"

namespace gcr {

// translation context of an address space: everything in a request but the
// VA, access type and privilege bits
struct Context {
  uint32_t domain = 0;
  uint32_t asid = 0;
  uint32_t vmid = 0;
  bool virt = false;
  Space s1;  // first stage (host tables for kind S, guest tables for kind VS)
  Space g;   // G stage
  int s1mode = kModeBare;
  int gmode = kModeBare;
  int guest = -1;  // index of the guest builder
};

struct RequestBits {
  int access = kLoad;
  int priv = kPrivS;
  bool sum = false;
  bool mxr = false;
  bool gmxr = false;
  bool adue = false;
  bool gadue = false;
};

Request make_request(const Context& context, uint64_t va, const RequestBits& bits);
inline Request make_request(const Context& context, uint64_t va, int access,
                            int priv = kPrivS, bool sum = false, bool mxr = false,
                            bool gmxr = false) {
  RequestBits bits;
  bits.access = access;
  bits.priv = priv;
  bits.sum = sum;
  bits.mxr = mxr;
  bits.gmxr = gmxr;
  return make_request(context, va, bits);
}

constexpr uint64_t kRwx = kPteR | kPteW | kPteX;
constexpr uint64_t kGood = kPteV | kPteA | kPteD;

// builds address spaces and hands out non-overlapping pages
class World {
 public:
  explicit World(Harness& harness) : h(harness) {}

  Context single(uint32_t domain, int mode);
  // kind VS (vs_mode != Bare) or kind G (vs_mode Bare) with a new VMID
  Context guest(uint32_t domain, int vs_mode, int g_mode);
  // another VS address space of the same guest (new ASID)
  Context guest_space(const Context& sibling, int vs_mode);

  // a free, aligned VA (or GPA for kind G) of the given leaf level
  uint64_t fresh_va(Context& context, int level, bool upper_half = false);
  uint64_t fresh_ppn(int level);
  uint64_t fresh_gppn(const Context& context, int level);

  // first-stage leaf (kind S or VS) or, for kind G, the G-stage leaf
  uint64_t map(Context& context, uint64_t va, int level, uint64_t ppn, uint64_t flags);
  // G-stage leaf of a guest
  uint64_t map_g(Context& context, uint64_t gpa, int level, uint64_t ppn, uint64_t flags);
  // raw PTE at a level of the first-stage tree (G tree for kind G)
  uint64_t write_pte(Context& context, uint64_t va, int level, uint64_t value);
  // host address of the first-stage PTE at `level` for `va`
  uint64_t pte_address(Context& context, uint64_t va, int level);
  // reserve an address range in a context without mapping it
  void reserve(Context& context, uint64_t va, int level);

  // a mapped 4 KiB page for two-stage: VS leaf to a fresh guest page mapped by
  // a G-stage 4 KiB leaf; returns the VA
  uint64_t map_two_stage(Context& context, uint64_t vs_flags, uint64_t g_flags,
                         int vs_level = 0, int g_level = 0);

  // 64 KiB NAPOT ranges: free 64 KiB aligned VA (GPA for kind G), PPN and
  // guest PPN, and the sixteen alike PTEs of a range (N set, ppn[3:0] = 1000)
  uint64_t fresh_napot_va(Context& context, bool upper_half = false);
  uint64_t fresh_napot_ppn();
  uint64_t fresh_napot_gppn(const Context& context);
  void map_napot(Context& context, uint64_t va, uint64_t ppn, uint64_t flags);
  void map_g_napot(Context& context, uint64_t gpa, uint64_t ppn, uint64_t flags);
  // a two-stage 64 KiB range: a VS range (or one VS 4 KiB page when !vs_napot)
  // over a fresh 64 KiB guest range, mapped by a G range (g_napot) or by
  // sixteen G 4 KiB leaves; returns the VA of the range (or page)
  uint64_t map_two_stage_napot(Context& context, uint64_t vs_flags, uint64_t g_flags,
                               bool vs_napot, bool g_napot);

  // a leaf whose ppn has the top bit of its must-be-zero range set (ppn bit 35 at
  // level 4), so the walk meets a misaligned superpage; level above 0
  uint64_t map_misaligned(Context& context, uint64_t va, int level, uint64_t flags);

  GuestBuilder& guest_builder(const Context& context) { return *guests_[context.guest]; }

  Harness& h;

 private:
  struct Used {
    uint64_t first;
    uint64_t last;
  };
  uint64_t fresh_span(Context& context, uint64_t bytes, bool upper_half);
  uint64_t fresh_aligned_ppn(uint64_t align);

  std::vector<std::unique_ptr<GuestBuilder>> guests_;
  std::vector<uint64_t> guest_next_gppn_;
  std::map<std::pair<uint64_t, bool>, std::vector<Used>> used_;  // per tree root
  std::map<std::pair<uint32_t, int>, uint32_t> next_asid_;
  uint32_t next_vmid_ = 1;
  uint64_t next_ppn_ = 0x1000000;
};

// modes and leaf sizes of the random helpers below. The default is the choice of
// release 1.2 (Sv39 and Sv48 at both stages); Sv57 comes in only when a test asks.
struct ModeChoice {
  bool sv39 = true;
  bool sv48 = true;
  bool sv57 = false;
  // share of leaves above 4 KiB, in percent, spread evenly over the mode's levels
  unsigned superpage_percent = 12;
  static ModeChoice all() {
    ModeChoice choice;
    choice.sv57 = true;
    return choice;
  }
  static ModeChoice only(int mode) {
    ModeChoice choice;
    choice.sv39 = mode == kModeSv39;
    choice.sv48 = mode == kModeSv48;
    choice.sv57 = mode == kModeSv57;
    return choice;
  }
};

int random_mode(Harness& h, const ModeChoice& choice);
// a leaf level of the mode, 0 for 4 KiB, up to levels - 1 (a 256 TiB leaf under Sv57)
int random_leaf_level(Harness& h, int mode, const ModeChoice& choice);
// a kind S context, or a guest (kind VS, or kind G when `kind_g`) with both modes drawn
Context random_single(World& world, uint32_t domain, const ModeChoice& choice);
Context random_guest(World& world, uint32_t domain, const ModeChoice& choice, bool kind_g = false);
// a page of random leaf sizes at each stage in the context; returns the VA of a
// random byte of it. A VS leaf is kept to a level whose guest pages fit the G-stage range.
uint64_t random_mapping(World& world, Context& context, const ModeChoice& choice,
                        uint64_t flags, uint64_t g_flags);

// reset, then let keys be drawn (all of them unless the supply is held)
void start(Harness& h, Supply supply = Supply::Always, int reset_cycles = 4);

// check helpers; each records a failure with `what`
void expect_done(Harness& h, int id, const char* what);
void expect_latency(Harness& h, int id, uint64_t low, uint64_t high, const char* what);

// submit one request and wait for its response
int issue(Harness& h, int core, const Request& request, uint64_t limit = 20000);

// submit requests to several cores for the same cycle; true if all were
// accepted in that cycle
bool issue_together(Harness& h, const std::vector<std::pair<int, Request>>& requests,
                    std::vector<int>& ids, uint64_t limit = 20000);

std::string hex(uint64_t value);

}  // namespace gcr
