#pragma once

#include <map>
#include <string>
#include <vector>

#include "harness.h"
#include "test_support.h"

namespace gcr {

// fence for the context of a request: kind S gives SFENCE.VMA, kind VS
// HFENCE.VVMA and kind G HFENCE.GVMA
struct FenceFilter {
  bool address = false;
  bool asid = false;
  bool vmid = false;
  bool domain_only = false;
};
FenceRequest fence_for(const Context& context, uint64_t va, const FenceFilter& filter);
FenceRequest fence_of_type(int type, const Context& context, uint64_t va, const FenceFilter& filter);
std::string describe(const FenceRequest& fence);

// submit a fence and wait for its done; returns its id
int fence_and_wait(Harness& h, int core, const FenceRequest& fence, uint64_t limit = 20000);
bool wait_fence(Harness& h, int id, uint64_t limit = 20000);
// submit and wait; false if done never came
bool fenced(Harness& h, int core, const FenceRequest& fence, uint64_t limit = 20000);
// done raised minus acceptance, or ~0 if not done
uint64_t fence_latency(const Harness& h, int id);

// rewrite a first-stage PTE (G-stage for kind G) under the old-or-new rule
int scoped_write(Harness& h, World& world, Context& context, uint64_t va, int level,
                 uint64_t value, bool leaf, bool global = false);
// rewrite the sixteen PTEs of a 64 KiB range alike, each under its own scope
void scoped_write_range(Harness& h, World& world, Context& context, uint64_t va, uint64_t value);
// rewrite a G-stage PTE of a guest
int scoped_write_g(Harness& h, World& world, Context& context, uint64_t gpa, int level,
                   uint64_t value, bool leaf = true);

// the translation from current memory contents
Outcome current_outcome(const Harness& h, const Request& request);
bool is_current(const Harness& h, int id);

// a response that leaves the core port after A+1 for a request of the fence's
// context, other than an L1 hit taken in A+1, must not use what the fence retired
void expect_new_after_a1(Harness& h, int id, uint64_t fence_accept, const char* what);

// memory that answers every read after exactly `latency` cycles
void fixed_memory(Harness& h, int latency, bool value_at_return);

// cycle in which the next read of `address` accepted at or after `after` returns;
// steps until its address is taken. ~0 on timeout
uint64_t wait_read_issued(Harness& h, uint64_t address, uint64_t after, uint64_t limit = 20000);
uint64_t reads_after(const Harness& h, uint64_t address, uint64_t after);

// requested offsets that a sweep reached, for the coverage check at its end
struct OffsetTally {
  std::map<int, int> reached;
  void add(int offset) { reached[offset]++; }
  void require(Harness& h, int first, int last, const char* what) const;
};

// restart with empty TLBs and fresh keys, keeping memory
void restart(Harness& h);

// watch fence ports for a fence refused while its core has none outstanding and no
// earlier fence waits for its broadcast (one per cycle, in acceptance order), so
// that only a progress hold can explain it
struct ReadyWatch {
  uint64_t first_refusal = ~0ull;
  uint64_t refusals = 0;
  uint64_t last_broadcast = 0;
  size_t seen = 0;
  void sample(Harness& h);
};

// s_fence_ready of every core with each operation code on every fence port in
// turn, bit k for code k; called between sampling and the clock edge, and the
// port inputs are put back as they were
std::vector<unsigned> fence_ready_by_op(Harness& h);

}  // namespace gcr
