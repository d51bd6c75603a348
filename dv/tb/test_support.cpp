#include "test_support.h"

#include <cstdio>

namespace gcr {

Request make_request(const Context& context, uint64_t va, const RequestBits& bits) {
  Request request;
  request.va = va;
  request.access = bits.access;
  request.priv = bits.priv;
  request.sum = bits.sum;
  request.mxr = bits.mxr;
  request.gmxr = bits.gmxr;
  request.adue = bits.adue;
  request.gadue = bits.gadue;
  request.virt = context.virt;
  request.asid = context.asid;
  request.vmid = context.vmid;
  request.domain = context.domain;
  request.s1mode = context.s1mode;
  request.s1ppn = context.s1mode == kModeBare ? 0 : context.s1.root;
  request.gmode = context.gmode;
  request.gppn = context.gmode == kModeBare ? 0 : context.g.root;
  return request;
}

Context World::single(uint32_t domain, int mode) {
  Context context;
  context.domain = domain;
  context.s1 = h.tables.new_space(mode, false);
  context.s1mode = mode;
  uint32_t& asid = next_asid_[{domain, 0}];
  asid++;
  context.asid = (asid * 0x1f3) & 0xffff;
  return context;
}

Context World::guest(uint32_t domain, int vs_mode, int g_mode) {
  Context context;
  context.domain = domain;
  context.virt = true;
  context.vmid = (next_vmid_++ * 0x2d) & 0x3fff;
  context.gmode = g_mode;
  if (g_mode == kModeBare) {
    // guest physical is host physical: the VS tables sit in host memory
    context.s1mode = vs_mode;
    context.s1 = h.tables.new_space(vs_mode, false);
    context.asid = 0x135;
    return context;
  }
  context.g = h.tables.new_space(g_mode, true);
  context.guest = (int)guests_.size();
  guests_.emplace_back(new GuestBuilder(h.tables, context.g, 0x800));
  guest_next_gppn_.push_back(0x40000);
  if (vs_mode != kModeBare) {
    context.s1mode = vs_mode;
    context.s1 = guests_.back()->new_vs_space(vs_mode);
    uint32_t& asid = next_asid_[{domain, (int)context.vmid + 1}];
    asid++;
    context.asid = (asid * 0x135) & 0xffff;
  }
  return context;
}

Context World::guest_space(const Context& sibling, int vs_mode) {
  Context context = sibling;
  context.s1mode = vs_mode;
  context.s1 = guests_[sibling.guest]->new_vs_space(vs_mode);
  uint32_t& asid = next_asid_[{sibling.domain, (int)sibling.vmid + 1}];
  asid++;
  context.asid = (asid * 0x135) & 0xffff;
  return context;
}

static uint64_t range_bytes(int level) { return 1ull << (12 + 9 * level); }

void World::reserve(Context& context, uint64_t va, int level) {
  bool g_tree = context.s1mode == kModeBare;
  uint64_t root = g_tree ? context.g.root : context.s1.root;
  uint64_t first = va & ~(range_bytes(level) - 1);
  used_[{root, g_tree}].push_back(Used{first, first + range_bytes(level) - 1});
}

uint64_t World::fresh_va(Context& context, int level, bool upper_half) {
  return fresh_span(context, range_bytes(level), upper_half);
}

uint64_t World::fresh_napot_va(Context& context, bool upper_half) {
  return fresh_span(context, kNapotBytes, upper_half);
}

uint64_t World::fresh_span(Context& context, uint64_t bytes, bool upper_half) {
  bool g_tree = context.s1mode == kModeBare;
  const Space& space = g_tree ? context.g : context.s1;
  uint64_t root = space.root;
  int bits;
  if (g_tree) {
    bits = mode_gpa_bits(space.mode);
  } else {
    bits = mode_va_bits(space.mode);
  }
  auto& used = used_[{root, g_tree}];
  for (int tries = 0; tries < 100000; tries++) {
    uint64_t span = g_tree ? (1ull << bits) : (1ull << (bits - 1));
    uint64_t va = (h.random() % span) & ~(bytes - 1);
    // keep clear of the guest table pages at the bottom of guest memory
    if (g_tree && va < (1ull << 32)) continue;
    uint64_t first = va;
    uint64_t last = va + bytes - 1;
    bool clash = false;
    for (const Used& u : used) clash = clash || (first <= u.last && u.first <= last);
    if (clash) continue;
    used.push_back(Used{first, last});
    if (!g_tree && upper_half) va |= ~((1ull << (bits - 1)) - 1);
    return va;
  }
  h.fail("no free VA of %llu bytes", (unsigned long long)bytes);
  return 0;
}

uint64_t World::fresh_ppn(int level) { return fresh_aligned_ppn(1ull << (9 * level)); }

uint64_t World::fresh_napot_ppn() { return fresh_aligned_ppn(kNapotBytes >> 12); }

uint64_t World::fresh_aligned_ppn(uint64_t align) {
  uint64_t ppn = ((next_ppn_ + (h.random() % 0x40000)) + align - 1) & ~(align - 1);
  next_ppn_ = ppn + align;
  return ppn;
}

uint64_t World::fresh_napot_gppn(const Context& context) {
  if (context.guest < 0) return fresh_napot_ppn();
  uint64_t align = kNapotBytes >> 12;
  uint64_t& next = guest_next_gppn_[context.guest];
  uint64_t gppn = ((next + (h.random() % 0x400)) + align - 1) & ~(align - 1);
  next = gppn + align;
  return gppn;
}

uint64_t World::fresh_gppn(const Context& context, int level) {
  if (context.guest < 0) return fresh_ppn(level);
  uint64_t align = 1ull << (9 * level);
  uint64_t& next = guest_next_gppn_[context.guest];
  uint64_t gppn = ((next + (h.random() % 0x400)) + align - 1) & ~(align - 1);
  next = gppn + align;
  return gppn;
}

uint64_t World::map(Context& context, uint64_t va, int level, uint64_t ppn, uint64_t flags) {
  if (context.s1mode == kModeBare) return map_g(context, va, level, ppn, flags);
  if (context.virt && context.guest >= 0) {
    return guests_[context.guest]->map(context.s1, va, level, ppn, flags);
  }
  return h.tables.map(context.s1, va, level, ppn, flags);
}

uint64_t World::map_g(Context& context, uint64_t gpa, int level, uint64_t ppn, uint64_t flags) {
  return h.tables.map(context.g, gpa, level, ppn, flags);
}

uint64_t World::pte_address(Context& context, uint64_t va, int level) {
  if (context.s1mode == kModeBare) return h.tables.pte_address(context.g, va, level, true);
  if (context.virt && context.guest >= 0) {
    return guests_[context.guest]->pte_host_address(context.s1, va, level, true);
  }
  return h.tables.pte_address(context.s1, va, level, true);
}

uint64_t World::write_pte(Context& context, uint64_t va, int level, uint64_t value) {
  uint64_t address = pte_address(context, va, level);
  if (!address) {
    h.fail("write_pte: no slot at level %d for %s", level, hex(va).c_str());
    return 0;
  }
  h.memory.write(address, value);
  return address;
}

uint64_t World::map_two_stage(Context& context, uint64_t vs_flags, uint64_t g_flags,
                              int vs_level, int g_level) {
  int level = vs_level > g_level ? vs_level : g_level;
  uint64_t va = fresh_va(context, vs_level);
  uint64_t gppn = fresh_gppn(context, level);
  map(context, va, vs_level, gppn, vs_flags);
  uint64_t ppn = fresh_ppn(g_level);
  // the G leaf covering the guest page(s)
  map_g(context, gppn << 12, g_level, ppn, g_flags);
  return va;
}

void World::map_napot(Context& context, uint64_t va, uint64_t ppn, uint64_t flags) {
  uint64_t first = va & ~(kNapotBytes - 1);
  for (uint64_t page = 0; page < 16; page++) {
    map(context, first + (page << 12), 0, (ppn & ~kNapotPpnMask) | kNapotPpn, flags | kPteN);
  }
}

void World::map_g_napot(Context& context, uint64_t gpa, uint64_t ppn, uint64_t flags) {
  uint64_t first = gpa & ~(kNapotBytes - 1);
  for (uint64_t page = 0; page < 16; page++) {
    map_g(context, first + (page << 12), 0, (ppn & ~kNapotPpnMask) | kNapotPpn, flags | kPteN);
  }
}

uint64_t World::map_two_stage_napot(Context& context, uint64_t vs_flags, uint64_t g_flags,
                                    bool vs_napot, bool g_napot) {
  uint64_t gppn = fresh_napot_gppn(context);
  uint64_t va;
  if (vs_napot) {
    va = fresh_napot_va(context);
    map_napot(context, va, gppn, vs_flags);
  } else {
    va = fresh_va(context, 0);
    map(context, va, 0, gppn | (h.random() & kNapotPpnMask), vs_flags);
  }
  if (g_napot) {
    map_g_napot(context, gppn << 12, fresh_napot_ppn(), g_flags);
  } else {
    for (uint64_t page = 0; page < 16; page++) {
      map_g(context, (gppn + page) << 12, 0, fresh_ppn(0), g_flags);
    }
  }
  return va;
}

uint64_t World::map_misaligned(Context& context, uint64_t va, int level, uint64_t flags) {
  uint64_t ppn = fresh_ppn(level) | (1ull << (9 * level - 1));
  return map(context, va, level, ppn, flags);
}

int random_mode(Harness& h, const ModeChoice& choice) {
  int modes[3];
  int count = 0;
  if (choice.sv39) modes[count++] = kModeSv39;
  if (choice.sv48) modes[count++] = kModeSv48;
  if (choice.sv57) modes[count++] = kModeSv57;
  if (!count) {
    h.fail("random_mode: no mode allowed");
    return kModeSv39;
  }
  return modes[h.random() % count];
}

int random_leaf_level(Harness& h, int mode, const ModeChoice& choice) {
  int levels = mode_levels(mode);
  if (h.random() % 100 >= choice.superpage_percent) return 0;
  return 1 + (int)(h.random() % (levels - 1));
}

Context random_single(World& world, uint32_t domain, const ModeChoice& choice) {
  return world.single(domain, random_mode(world.h, choice));
}

Context random_guest(World& world, uint32_t domain, const ModeChoice& choice, bool kind_g) {
  int vs_mode = kind_g ? kModeBare : random_mode(world.h, choice);
  return world.guest(domain, vs_mode, random_mode(world.h, choice));
}

uint64_t random_mapping(World& world, Context& context, const ModeChoice& choice, uint64_t flags,
                        uint64_t g_flags) {
  Harness& h = world.h;
  bool two_stage = context.virt && context.s1mode != kModeBare && context.gmode != kModeBare;
  uint64_t va;
  int level;
  if (!two_stage) {
    int mode = context.s1mode == kModeBare ? context.gmode : context.s1mode;
    level = random_leaf_level(h, mode, choice);
    va = world.fresh_va(context, level);
    uint64_t leaf_flags = context.s1mode == kModeBare ? g_flags : flags;
    world.map(context, va, level, world.fresh_ppn(level), leaf_flags);
  } else {
    level = random_leaf_level(h, context.s1mode, choice);
    int g_level = random_leaf_level(h, context.gmode, choice);
    // guest pages are handed out upwards at the leaf's alignment; a level-3 VS leaf
    // under Sv39x4 or a level-4 one under Sv48x4 would leave the G-stage range
    int highest = mode_levels(context.gmode) - 1;
    if (level > highest) level = highest;
    va = world.map_two_stage(context, flags, g_flags, level, g_level);
  }
  uint64_t bytes = 1ull << (12 + 9 * level);
  return va + ((h.random() % bytes) & ~7ull);
}

void start(Harness& h, Supply supply, int reset_cycles) {
  h.entropy.supply = supply;
  h.reset(reset_cycles);
  if (supply != Supply::Held) h.wait_for_key(Point::ndomains - 1, 20000);
}

void expect_done(Harness& h, int id, const char* what) {
  const Completion& c = h.completion(id);
  if (!c.done) h.fail("%s: no response (id %d, core %d)", what, id, c.core);
}

void expect_latency(Harness& h, int id, uint64_t low, uint64_t high, const char* what) {
  const Completion& c = h.completion(id);
  if (!c.done) {
    h.fail("%s: no response", what);
    return;
  }
  if (c.latency() < low || c.latency() > high) {
    h.fail("%s: latency %llu, expected %llu to %llu (core %d, %s)", what,
           (unsigned long long)c.latency(), (unsigned long long)low, (unsigned long long)high,
           c.core, c.request.describe().c_str());
  }
}

int issue(Harness& h, int core, const Request& request, uint64_t limit) {
  int id = h.submit(core, request, h.now);
  h.run_until([&] { return h.completion(id).done; }, limit, "response");
  return id;
}

bool issue_together(Harness& h, const std::vector<std::pair<int, Request>>& requests,
                    std::vector<int>& ids, uint64_t limit) {
  uint64_t when = h.now + 2;
  ids.clear();
  for (const auto& entry : requests) ids.push_back(h.submit(entry.first, entry.second, when));
  h.run_until(
      [&] {
        for (int id : ids) {
          if (!h.completion(id).done) return false;
        }
        return true;
      },
      limit, "responses");
  bool together = true;
  for (int id : ids) together = together && h.completion(id).accept == h.completion(ids[0]).accept;
  return together;
}

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof(text), "%llx", (unsigned long long)value);
  return text;
}

}  // namespace gcr
