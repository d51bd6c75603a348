#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vgcr_top.h"
#include "fence.h"
#include "keyed_index.h"
#include "memory.h"
#include "page_tables.h"
#include "params.h"
#include "translate.h"
#include "verilated.h"

namespace gcr {

using Point = BuildPoint;

// one translate request from issue to response
struct Completion {
  int id = 0;
  int core = 0;
  uint32_t tag = 0;
  Request request;
  uint64_t accept = 0;
  uint64_t respond = 0;
  bool accepted = false;
  bool done = false;
  bool matched = false;
  Outcome seen;
  std::vector<Outcome> expected;
  uint64_t latency() const { return respond - accept; }
};

enum class Readiness { Always, Random, Hold };

struct Planned {
  int id = 0;
  Request request;
  uint64_t not_before = 0;
};

// traffic generator and response sink of one core
struct CorePort {
  int core = 0;
  std::deque<Planned> queue;
  bool presenting = false;
  Planned current;
  uint32_t current_tag = 0;
  std::map<uint32_t, int> outstanding;  // tag -> completion id
  uint32_t next_tag = 0;
  Readiness readiness = Readiness::Always;
  double ready_probability = 0.7;
  bool rsp_ready = true;
  // open-loop source, asked for a request whenever the queue is empty; it is
  // given the access types whose TLB is ready (bit per access type) when
  // `pick_by_ready` is set, and may decline
  std::function<bool(int core, unsigned ready_types, Request& request)> source;
  bool pick_by_ready = false;
  bool valid_in_reset = false;
  // response stability check state
  bool rsp_pending = false;
  uint64_t rsp_last[7] = {0, 0, 0, 0, 0, 0, 0};
  uint64_t present_since = 0;
  uint64_t accepted_count = 0;
  uint64_t completed_count = 0;
};

struct AxiRead {
  uint32_t id = 0;
  uint64_t address = 0;
  uint64_t accept = 0;
  uint64_t due = 0;
  uint64_t returned = 0;
  ReadValue value;
  bool lock = false;
  unsigned cache = 0;
  unsigned prot = 0;
  int resp = kRespOkay;  // RRESP given: EXOKAY (1) for a good exclusive read
};

// an exclusive read and the monitor it set on its ID
struct ExclusiveRead {
  uint32_t id = 0;
  uint64_t address = 0;
  uint64_t value = 0;  // data returned
  int resp = kRespOkay;
  unsigned cache = 0;
  unsigned prot = 0;
  uint64_t accept = 0;
  uint64_t returned = ~0ull;
  bool monitor = false;
  size_t versions = 0;  // history length of the word when the value was taken
};

// one write from its first handshake to its B response
struct AxiWrite {
  uint32_t id = 0;
  uint64_t address = 0;
  uint64_t data = 0;
  unsigned strobe = 0;
  unsigned cache = 0;
  unsigned prot = 0;
  bool lock = false;
  uint64_t aw_accept = ~0ull;
  uint64_t w_accept = ~0ull;
  uint64_t accept = ~0ull;  // the later of the two
  uint64_t due = 0;
  uint64_t returned = ~0ull;
  int resp = kRespOkay;  // BRESP given
  bool applied = false;
  bool checked = false;  // passed the write check
  uint64_t before = 0;   // memory value at acceptance
  int request = -1;      // completion id, when exactly one outstanding request allows it
  int candidate = -1;    // completion id of the first request that allows it
  int stage = kStageFirst;
};

struct AxiSlave {
  int latency_min = 40;
  int latency_max = 200;
  double arready_probability = 0.8;
  double rvalid_stall = 0.2;
  double awready_probability = 0.8;
  double wready_probability = 0.8;
  double bvalid_stall = 0.2;
  // exclusive support and injected errors, by 8-byte word address
  std::vector<std::pair<uint64_t, uint64_t>> no_exclusive;  // ranges, first and last byte
  std::map<uint64_t, int> exclusive_read_error;  // RRESP of exclusive reads only
  std::map<uint64_t, int> write_error;           // BRESP
  std::vector<ExclusiveRead> exclusive;          // last exclusive read of each ID
  std::vector<AxiWrite> writes;                  // every write, in order of acceptance
  std::deque<int> aw_taken;                      // writes whose W is still to come
  std::deque<int> w_taken;                       // writes whose AW is still to come
  int b_current = -1;
  bool awready = false;
  bool wready = false;
  bool aw_waiting = false;
  bool w_waiting = false;
  uint64_t aw_last[4] = {0, 0, 0, 0};
  uint64_t w_last[3] = {0, 0, 0};
  uint64_t exclusive_reads = 0;
  uint64_t writes_accepted = 0;
  uint64_t writes_landed = 0;  // written, answered EXOKAY
  uint64_t writes_lost = 0;    // monitor lost or no exclusive support, answered OKAY
  uint64_t write_errors = 0;   // answered SLVERR or DECERR
  uint64_t write_failures = 0; // writes that the model does not allow
  bool exclusive_supported(uint64_t address) const {
    for (const auto& range : no_exclusive) {
      if (address >= range.first && address <= range.second) return false;
    }
    return true;
  }
  // arready (awready, wready) is forced high once a valid address (data) has waited
  // this many cycles
  int arready_max_wait = 1 << 30;
  int ar_wait = 0;
  int aw_wait = 0;
  int w_wait = 0;
  bool arready = false;
  std::vector<bool> busy;
  std::vector<AxiRead> pending;
  bool presenting = false;
  AxiRead current;
  bool ar_waiting = false;
  uint64_t ar_last[4] = {0, 0, 0, 0};
  std::map<uint64_t, uint64_t> reads_at;  // address -> reads accepted
  std::vector<AxiRead> log;
  std::vector<AxiRead> return_log;
  bool keep_log = false;
  // read memory when the data is returned rather than when the address is taken
  bool value_at_return = false;
  uint64_t total_reads = 0;
  uint64_t max_in_flight = 0;
  uint64_t reads_of(uint64_t address) const {
    auto it = reads_at.find(address);
    return it == reads_at.end() ? 0 : it->second;
  }
};

enum class Supply { Held, Always, Random };

struct EntropySource {
  Supply supply = Supply::Random;
  double probability = 0.5;
  bool valid = false;
  uint64_t data = 0;
  std::vector<uint64_t> words;  // accepted since the last reset
  std::deque<uint64_t> script;  // next words to present, ahead of random ones
  std::vector<uint64_t> word_cycle;
};

struct ApbPort {
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint32_t paddr = 0;
  uint32_t pwdata = 0;
  uint32_t pstrb = 0xf;
  // completion seen in the access phase
  bool done = false;
  uint32_t prdata = 0;
  bool pslverr = false;
};

// fence port operation: an INVAL gets no done of its own and is complete for
// the model at the done of its core's next FENCE or ORDER; code 3 acts as FENCE
enum FenceOp { kOpFence = 0, kOpInval = 1, kOpOrder = 2, kOpReserved = 3 };

struct FenceRequest {
  int op = kOpFence;
  int type = 0;
  uint64_t address = 0;
  bool address_valid = false;
  uint32_t asid = 0;
  bool asid_valid = false;
  uint32_t vmid = 0;
  bool vmid_valid = false;
  uint32_t domain = 0;
  bool domain_only = false;
};

struct FenceRecord {
  FenceRequest request;
  int core = 0;
  int id = -1;
  uint64_t accept = 0;
  // first cycle of done valid, and the cycle done was taken; for an INVAL,
  // those of the FENCE or ORDER of its core that completes it
  uint64_t raised = ~0ull;
  uint64_t done = ~0ull;
  int completed_by = -1;  // INVAL: fence log index of that FENCE or ORDER
};

struct PlannedFence {
  int id = 0;
  FenceRequest request;
  uint64_t not_before = 0;
};

struct FencePort {
  bool presenting = false;
  FenceRequest current;
  int current_id = -1;
  bool done_ready = true;
  int outstanding = -1;  // fence log index of the FENCE or ORDER waiting for done
  // INVALs accepted since the last FENCE or ORDER, which its done completes
  std::vector<int> invals;
  // driver: next fences, presented one at a time after the previous done
  std::deque<PlannedFence> queue;
  Readiness done_readiness = Readiness::Always;
  double done_probability = 0.5;
  bool done_waiting = false;  // done valid seen and not yet taken
  uint64_t accepted_count = 0;  // FENCE and ORDER (and code 3), each with a done
  uint64_t done_count = 0;
  uint64_t inval_count = 0;
};

// which translations a table write can change, for the old-or-new rule
struct WriteScope {
  int kind = kKindS;  // kKindG: a G-stage table write
  uint32_t domain = 0;
  uint32_t asid = 0;
  bool global = false;
  uint32_t vmid = 0;
  uint64_t first = 0;  // address range of the translations (VA, or GPA for kind G)
  uint64_t last = ~0ull;
  bool leaf = true;
};

class Harness {
 public:
  Harness(VerilatedContext* context, uint64_t seed);
  ~Harness();

  // clock and reset
  void step();
  void run(uint64_t cycles);
  bool run_until(const std::function<bool()>& done, uint64_t limit, const std::string& what);
  bool drain(uint64_t limit = 200000);
  void reset(int cycles = 4);
  void hold_reset(bool on) { reset_held_ = on; }

  // traffic
  int submit(int core, const Request& request, uint64_t not_before = 0);
  const Completion& completion(int id) const { return completions_[id]; }
  std::vector<Completion>& completions() { return completions_; }
  bool idle() const;
  uint64_t outstanding() const;

  // keys as drawn from the entropy port since reset
  bool key_valid(uint32_t domain) const {
    return entropy.words.size() >= 3 * (size_t)(domain + 1);
  }
  DomainKey key(uint32_t domain) const;
  BankSet index_of(const Request& request) const;
  bool wait_for_key(uint32_t domain, uint64_t limit = 5000);

  // fences: id for fence_of, which gives the log entry once accepted
  int submit_fence(int core, const FenceRequest& request, uint64_t not_before = 0);
  const FenceRecord* fence_of(int id) const {
    int index = id >= 0 && id < (int)fence_index_.size() ? fence_index_[id] : -1;
    return index < 0 ? nullptr : &fence_log[index];
  }
  bool fences_idle() const;

  // table changes under the old-or-new rule
  int new_scope(const WriteScope& scope) {
    scopes_.push_back(scope);
    return (int)scopes_.size() - 1;
  }

  // reporting
  void fail(const char* format, ...) __attribute__((format(printf, 2, 3)));
  void note(const char* format, ...) __attribute__((format(printf, 2, 3)));
  bool failed() const { return failure_count_ != 0; }
  int failure_count() const { return failure_count_; }
  uint64_t assertion_failures() const { return assertion_failures_; }

  // admissible values of a word for a request accepted at `accept` and
  // answered at `respond`; the request decides which fences retire a NAPOT value
  void admissible_values(uint64_t address, uint64_t accept, uint64_t respond,
                         std::vector<ReadValue>& values, const Request* request = nullptr) const;

  Vgcr_top* top = nullptr;
  VerilatedContext* context = nullptr;
  std::mt19937_64 random;
  uint64_t now = 0;
  uint64_t watchdog = 20000;
  bool verbose = false;
  int print_limit = 40;
  int trace_core = -1;
  bool check_rsp_stable = true;
  bool in_reset = false;
  uint64_t reset_cycles_seen = 0;

  SparseMemory memory;
  TableBuilder tables;
  ModelConfig model;

  std::vector<CorePort> cores;
  AxiSlave axi;
  EntropySource entropy;
  ApbPort apb;
  std::vector<FencePort> fence_ports;
  std::vector<FenceRecord> fence_log;

  // hardware A/D update. The hooks run before the slave acts, so a test may
  // rewrite the PTE or drop the monitor there: on_exclusive_read at the R handshake
  // of an exclusive read, on_exclusive_write once AW and W of a write are both taken.
  // A write to `memory` by a test clears every monitor on that word.
  std::function<void(const ExclusiveRead&)> on_exclusive_read;
  std::function<void(const AxiWrite&)> on_exclusive_write;
  bool monitor_held(uint32_t id) const;
  void drop_monitor(uint32_t id);
  void drop_monitors(uint64_t address);
  // no exclusive support in [first, last]: exclusive reads there answer OKAY
  void no_exclusive_support(uint64_t first, uint64_t last) {
    axi.no_exclusive.push_back({first, last});
  }
  // the first of a translation's A/D writes that would get an access fault from
  // the slave as now configured (exclusive read OKAY or error, or a write error), or -1
  int faulting_write(const Outcome& outcome) const;
  // the model's next A/D write for a request, from memory as it is now
  std::vector<PteWrite> next_writes(const Request& request) const;
  uint64_t writes_landed() const { return axi.writes_landed; }
  uint64_t write_failures() const { return axi.write_failures; }
  // check every accepted write against the model (off only for tests of the slave itself)
  bool check_writes = true;

  // share of leaves built with A or D clear at each stage, in percent
  void clear_ad_share(unsigned a_clear, unsigned d_clear);
  // adue and gadue drawn at random per request by random_enables
  double adue_probability = 0.5;
  double gadue_probability = 0.5;
  void random_enables(Request& request);

  // per-cycle hook run after sampling, before the clock edge
  std::function<void()> on_cycle;
  // per-response hook
  std::function<void(const Completion&)> on_response;

 private:
  void drive();
  void sample();
  void commit();
  void drive_core(CorePort& port);
  void sample_core(CorePort& port);
  void drive_axi();
  void sample_axi();
  void sample_axi_write();
  void take_value(AxiRead& read);
  void accept_write(int index);
  void check_write(AxiWrite& write);
  bool allowed_for(const Completion& completion, uint64_t address, uint64_t value,
                   int& stage) const;
  int scope_of_write(const Completion& completion, const AxiWrite& write);
  void adjust_for_slave(Completion& completion) const;
  void drive_entropy();
  void check_reset_outputs();
  void check_watchdog();
  void respond(CorePort& port, uint32_t tag, const Outcome& seen);
  int covered(int scope, uint64_t written, uint64_t respond, const ReadValue& superseded,
              const Request* request) const;
  int fence_covers(const FenceRecord& fence, const WriteScope& scope, bool napot,
                   uint64_t address) const;

  std::vector<Completion> completions_;
  std::vector<WriteScope> scopes_;
  std::vector<int> fence_index_;
  bool reset_held_ = false;
  int failure_count_ = 0;
  uint64_t assertion_failures_ = 0;
  int assertion_cycles_ = 0;
  int printed_ = 0;
  // handshakes seen before the edge, applied after it
  std::vector<bool> xlat_fire_;
  std::vector<bool> rsp_fire_;
  bool ar_fire_ = false;
  bool r_fire_ = false;
  std::map<int, std::vector<int>> writes_of_;  // completion id -> attributed writes
  std::vector<int> b_pending_;
  bool entropy_fire_ = false;
};

// a test: returns after running; the harness records failures
using TestFunction = std::function<void(Harness&)>;

struct TestEntry {
  const char* name;
  TestFunction function;
  const char* about;
};

std::vector<TestEntry>& test_registry();

// command-line arguments, for tests that take +name=value options
std::vector<std::string>& command_arguments();
uint64_t plusarg_number(const char* name, uint64_t fallback);

struct TestRegistrar {
  TestRegistrar(const char* name, TestFunction function, const char* about) {
    test_registry().push_back(TestEntry{name, function, about});
  }
};

#define GCR_TEST(name, about)                                                  \
  static void test_##name(gcr::Harness& h);                                    \
  static gcr::TestRegistrar registrar_##name(#name, test_##name, about);       \
  static void test_##name(gcr::Harness& h)

}  // namespace gcr
