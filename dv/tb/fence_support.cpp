#include "fence_support.h"

#include <algorithm>
#include <cstdio>

#include "port_bits.h"

namespace gcr {

FenceRequest fence_of_type(int type, const Context& context, uint64_t va,
                           const FenceFilter& filter) {
  FenceRequest fence;
  fence.type = type;
  fence.address = va;
  fence.address_valid = filter.address;
  fence.asid = context.asid;
  fence.asid_valid = filter.asid;
  fence.vmid = context.vmid;
  fence.vmid_valid = filter.vmid;
  fence.domain = context.domain;
  fence.domain_only = filter.domain_only;
  return fence;
}

FenceRequest fence_for(const Context& context, uint64_t va, const FenceFilter& filter) {
  int type = kSfenceVma;
  if (context.virt) type = context.s1mode == kModeBare ? kHfenceGvma : kHfenceVvma;
  return fence_of_type(type, context, va, filter);
}

std::string describe(const FenceRequest& fence) {
  static const char* names[4] = {"sfence.vma", "hfence.vvma", "hfence.gvma", "type3"};
  static const char* ops[4] = {"", "inval ", "order ", "op3 "};
  char text[200];
  std::snprintf(text, sizeof(text), "%s%s addr=%s%llx asid=%s%x vmid=%s%x dom=%u%s",
                ops[fence.op & 3], names[fence.type & 3], fence.address_valid ? "" : "-",
                (unsigned long long)fence.address, fence.asid_valid ? "" : "-", fence.asid,
                fence.vmid_valid ? "" : "-", fence.vmid, fence.domain,
                fence.domain_only ? " only" : "");
  return text;
}

bool wait_fence(Harness& h, int id, uint64_t limit) {
  return h.run_until(
      [&] {
        const FenceRecord* record = h.fence_of(id);
        return record && record->done != ~0ull;
      },
      limit, "fence done");
}

int fence_and_wait(Harness& h, int core, const FenceRequest& fence, uint64_t limit) {
  int id = h.submit_fence(core, fence, h.now);
  wait_fence(h, id, limit);
  return id;
}

bool fenced(Harness& h, int core, const FenceRequest& fence, uint64_t limit) {
  const FenceRecord* record = h.fence_of(fence_and_wait(h, core, fence, limit));
  return record && record->done != ~0ull;
}

uint64_t fence_latency(const Harness& h, int id) {
  const FenceRecord* record = h.fence_of(id);
  if (!record || record->raised == ~0ull) return ~0ull;
  return record->raised - record->accept;
}

static int scope_kind(const Context& context) {
  if (!context.virt) return kKindS;
  return context.s1mode == kModeBare ? kKindG : kKindVS;
}

int scoped_write(Harness& h, World& world, Context& context, uint64_t va, int level,
                 uint64_t value, bool leaf, bool global) {
  WriteScope scope;
  scope.kind = scope_kind(context);
  scope.domain = context.domain;
  scope.asid = context.asid;
  scope.global = global;
  scope.vmid = context.vmid;
  uint64_t span = 1ull << (12 + 9 * level);
  scope.first = va & ~(span - 1);
  scope.last = scope.first + span - 1;
  scope.leaf = leaf;
  int id = h.new_scope(scope);
  uint64_t address = world.pte_address(context, va, level);
  if (!address) {
    h.fail("scoped_write: no PTE at level %d for %s", level, hex(va).c_str());
    return id;
  }
  h.memory.write(address, value, h.now, id);
  return id;
}

void scoped_write_range(Harness& h, World& world, Context& context, uint64_t va,
                        uint64_t value) {
  uint64_t first = va & ~(kNapotBytes - 1);
  for (uint64_t page = 0; page < 16; page++) {
    scoped_write(h, world, context, first + (page << 12), 0, value, true);
  }
}

int scoped_write_g(Harness& h, World& world, Context& context, uint64_t gpa, int level,
                   uint64_t value, bool leaf) {
  WriteScope scope;
  scope.kind = kKindG;
  scope.domain = context.domain;
  scope.vmid = context.vmid;
  uint64_t span = 1ull << (12 + 9 * level);
  scope.first = gpa & ~(span - 1);
  scope.last = scope.first + span - 1;
  scope.leaf = leaf;
  int id = h.new_scope(scope);
  uint64_t address = h.tables.pte_address(context.g, gpa, level, true);
  if (!address) {
    h.fail("scoped_write_g: no G PTE at level %d for %s", level, hex(gpa).c_str());
    return id;
  }
  (void)world;
  h.memory.write(address, value, h.now, id);
  return id;
}

Outcome current_outcome(const Harness& h, const Request& request) {
  return translate(request, h.memory, h.model);
}

bool is_current(const Harness& h, int id) {
  const Completion& c = h.completion(id);
  return c.done && same_response(current_outcome(h, c.request), c.seen);
}

void expect_new_after_a1(Harness& h, int id, uint64_t fence_accept, const char* what) {
  const Completion& c = h.completion(id);
  if (!c.done) {
    h.fail("%s: no response", what);
    return;
  }
  uint64_t a = fence_accept;
  bool after = (c.accept <= a && c.respond >= a + 2) || (c.accept == a + 1 && c.latency() > 1) ||
               c.accept >= a + 2;
  if (after && !is_current(h, id)) {
    h.fail("%s: response in %llu to a request accepted in %llu uses the old translation %s "
           "(fence accepted in %llu)",
           what, (unsigned long long)c.respond, (unsigned long long)c.accept,
           c.seen.describe().c_str(), (unsigned long long)a);
  }
}

void fixed_memory(Harness& h, int latency, bool value_at_return) {
  h.axi.latency_min = latency;
  h.axi.latency_max = latency;
  h.axi.arready_probability = 1.0;
  h.axi.rvalid_stall = 0.0;
  h.axi.keep_log = true;
  h.axi.value_at_return = value_at_return;
}

uint64_t wait_read_issued(Harness& h, uint64_t address, uint64_t after, uint64_t limit) {
  uint64_t due = ~0ull;
  size_t seen = 0;
  h.run_until(
      [&] {
        for (; seen < h.axi.log.size(); seen++) {
          const AxiRead& read = h.axi.log[seen];
          if (read.address == address && read.accept >= after) {
            due = read.due;
            return true;
          }
        }
        return false;
      },
      limit, "PTE read " + hex(address));
  return due;
}

uint64_t reads_after(const Harness& h, uint64_t address, uint64_t after) {
  uint64_t count = 0;
  for (const AxiRead& read : h.axi.log) count += read.address == address && read.accept > after;
  return count;
}

void OffsetTally::require(Harness& h, int first, int last, const char* what) const {
  for (int offset = first; offset <= last; offset++) {
    if (!reached.count(offset)) h.fail("%s: offset %d never reached", what, offset);
  }
  std::string text;
  for (const auto& entry : reached) {
    text += " " + std::to_string(entry.first) + ":" + std::to_string(entry.second);
  }
  h.note("%s: offsets reached (offset:runs)%s", what, text.c_str());
}

void restart(Harness& h) {
  h.axi.log.clear();
  h.axi.return_log.clear();
  start(h, Supply::Always);
}

void ReadyWatch::sample(Harness& h) {
  bool backlog = last_broadcast >= h.now;
  for (; seen < h.fence_log.size(); seen++) {
    if (h.fence_log[seen].request.op == kOpOrder) continue;
    uint64_t accept = h.fence_log[seen].accept;
    last_broadcast = std::max(accept + 1, last_broadcast + 1);
    backlog = backlog || accept < h.now;
  }
  if (backlog) return;
  for (int c = 0; c < Point::ncores; c++) {
    const FencePort& port = h.fence_ports[c];
    if (port.presenting && port.outstanding < 0 && port.invals.empty() &&
        !get_bits(h.top->s_fence_ready, c, 1)) {
      if (first_refusal == ~0ull) first_refusal = h.now;
      refusals++;
    }
  }
}

std::vector<unsigned> fence_ready_by_op(Harness& h) {
  std::vector<unsigned> ready(Point::ncores, 0);
  auto saved = h.top->s_fence_op;
  for (unsigned op = 0; op < 4; op++) {
    for (int c = 0; c < Point::ncores; c++) put_bits(h.top->s_fence_op, c * 2, 2, op);
    h.top->eval();
    for (int c = 0; c < Point::ncores; c++) {
      if (get_bits(h.top->s_fence_ready, c, 1)) ready[c] |= 1u << op;
    }
  }
  h.top->s_fence_op = saved;
  h.top->eval();
  return ready;
}

}  // namespace gcr
