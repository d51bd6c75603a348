#include "harness.h"

#include <cstdarg>
#include <cstdio>
#include <cstdlib>

#include "port_bits.h"

namespace gcr {

namespace {

constexpr unsigned kTagW = 8;
constexpr unsigned kVaW = 64;
constexpr unsigned kAccW = 2;
constexpr unsigned kPrivW = 2;
constexpr unsigned kAsidW = 16;
constexpr unsigned kVmidW = 14;
constexpr unsigned kDomW = 4;
constexpr unsigned kModeW = 4;
constexpr unsigned kPpnW = 44;
constexpr unsigned kPaW = 56;
constexpr unsigned kCauseW = 5;
constexpr unsigned kGpaW = 50;

class AdmissibleView : public MemoryView {
 public:
  AdmissibleView(const Harness& harness, uint64_t accept, uint64_t respond,
                 const Request& request)
      : harness_(harness), accept_(accept), respond_(respond), request_(request) {}
  void admissible(uint64_t address, std::vector<ReadValue>& values) const override {
    harness_.admissible_values(address, accept_, respond_, values, &request_);
  }
  void admissible_napot(uint64_t address, std::vector<ReadValue>& values) const override {
    values.clear();
    if (harness_.memory.ever_napot(address)) admissible(address, values);
  }

 private:
  const Harness& harness_;
  uint64_t accept_;
  uint64_t respond_;
  const Request& request_;
};

double uniform(std::mt19937_64& random) {
  return (double)(random() >> 11) * (1.0 / 9007199254740992.0);
}

}  // namespace

std::vector<TestEntry>& test_registry() {
  static std::vector<TestEntry> registry;
  return registry;
}

std::vector<std::string>& command_arguments() {
  static std::vector<std::string> arguments;
  return arguments;
}

uint64_t plusarg_number(const char* name, uint64_t fallback) {
  std::string prefix = std::string("+") + name + "=";
  for (const std::string& argument : command_arguments()) {
    if (argument.rfind(prefix, 0) == 0) {
      return std::strtoull(argument.c_str() + prefix.size(), nullptr, 0);
    }
  }
  return fallback;
}

Harness::Harness(VerilatedContext* context_in, uint64_t seed)
    : context(context_in), random(seed), tables(memory, 0x100000, 0x400000) {
  top = new Vgcr_top(context);
  model.ndomains = Point::ndomains;
  cores.resize(Point::ncores);
  for (int c = 0; c < Point::ncores; c++) cores[c].core = c;
  fence_ports.resize(Point::ncores);
  axi.busy.assign(8, false);
  xlat_fire_.assign(Point::ncores, false);
  rsp_fire_.assign(Point::ncores, false);
  top->clk = 0;
  top->rst = 1;
  top->eval();
}

Harness::~Harness() {
  top->final();
  delete top;
}

void Harness::fail(const char* format, ...) {
  failure_count_++;
  if (printed_ >= print_limit) return;
  printed_++;
  char text[2048];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof(text), format, args);
  va_end(args);
  std::printf("[%llu] ERROR: %s\n", (unsigned long long)now, text);
}

void Harness::note(const char* format, ...) {
  char text[2048];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof(text), format, args);
  va_end(args);
  std::printf("[%llu] %s\n", (unsigned long long)now, text);
}

int Harness::submit(int core, const Request& request, uint64_t not_before) {
  Completion completion;
  completion.id = (int)completions_.size();
  completion.core = core;
  completion.request = request;
  completions_.push_back(completion);
  Planned planned;
  planned.id = completion.id;
  planned.request = request;
  planned.not_before = not_before;
  cores[core].queue.push_back(planned);
  return completion.id;
}

int Harness::submit_fence(int core, const FenceRequest& request, uint64_t not_before) {
  PlannedFence planned;
  planned.id = (int)fence_index_.size();
  planned.request = request;
  planned.not_before = not_before;
  fence_index_.push_back(-1);
  fence_ports[core].queue.push_back(planned);
  return planned.id;
}

bool Harness::fences_idle() const {
  for (const FencePort& port : fence_ports) {
    if (port.presenting || !port.queue.empty() || port.outstanding >= 0) return false;
  }
  return true;
}

bool Harness::idle() const {
  for (const CorePort& port : cores) {
    if (port.presenting || !port.queue.empty() || !port.outstanding.empty()) return false;
  }
  return true;
}

uint64_t Harness::outstanding() const {
  uint64_t count = 0;
  for (const CorePort& port : cores) count += port.outstanding.size();
  return count;
}

DomainKey Harness::key(uint32_t domain) const {
  DomainKey result;
  if (!key_valid(domain)) return result;
  result.w0 = entropy.words[3 * domain];
  result.w1 = entropy.words[3 * domain + 1];
  result.p = entropy.words[3 * domain + 2];
  return result;
}

BankSet Harness::index_of(const Request& request) const {
  uint64_t vpn = (request.va >> 12) & ((1ull << 38) - 1);
  uint32_t vmid = request.virt ? request.vmid : 0;
  return keyed_bank_set(key(request.domain), vpn, vmid, Point::set_bits());
}

bool Harness::wait_for_key(uint32_t domain, uint64_t limit) {
  bool ok = run_until([&] { return key_valid(domain); }, limit, "key drawn");
  // key_valid rises when the third word lands; allow the table write
  run(2);
  return ok;
}

void Harness::reset(int cycles) {
  reset_held_ = true;
  for (int n = 0; n < cycles; n++) step();
  reset_held_ = false;
}

void Harness::run(uint64_t cycles) {
  for (uint64_t n = 0; n < cycles; n++) step();
}

bool Harness::run_until(const std::function<bool()>& done, uint64_t limit,
                        const std::string& what) {
  for (uint64_t n = 0; n < limit; n++) {
    if (done()) return true;
    step();
    if (failure_count_ - assertion_cycles_ > 200) return false;
  }
  if (done()) return true;
  fail("timeout after %llu cycles waiting for %s", (unsigned long long)limit, what.c_str());
  return false;
}

bool Harness::drain(uint64_t limit) { return run_until([&] { return idle(); }, limit, "drain"); }

void Harness::step() {
  bool entering = reset_held_ && !in_reset;
  in_reset = reset_held_;
  if (in_reset) {
    reset_cycles_seen++;
  } else {
    reset_cycles_seen = 0;
  }
  if (entering) {
    // everything in flight is abandoned; the memory slave resets with the block
    for (CorePort& port : cores) {
      port.outstanding.clear();
      port.rsp_pending = false;
    }
    axi.pending.clear();
    axi.presenting = false;
    axi.ar_waiting = false;
    axi.ar_wait = 0;
    axi.busy.assign(8, false);
    entropy.words.clear();
    entropy.word_cycle.clear();
    for (FencePort& port : fence_ports) {
      port.outstanding = -1;
      port.presenting = false;
      port.done_waiting = false;
    }
  }

  drive();
  top->clk = 0;
  top->eval();

  // ready per access type for cores that choose by it; ready does not depend on valid
  bool probe = false;
  for (CorePort& port : cores) {
    probe = probe || (port.pick_by_ready && !port.presenting && port.queue.empty() && !in_reset);
  }
  if (probe) {
    std::vector<unsigned> ready(Point::ncores, 0);
    for (int type = 0; type < 2; type++) {
      for (CorePort& port : cores) {
        if (port.presenting) continue;
        put_bits(top->s_xlat_valid, port.core, 1, 0);
        put_bits(top->s_xlat_access, port.core * kAccW, kAccW, type == 0 ? kFetch : kLoad);
      }
      top->eval();
      for (CorePort& port : cores) {
        if (get_bits(top->s_xlat_ready, port.core, 1)) ready[port.core] |= 1u << type;
      }
    }
    for (CorePort& port : cores) {
      if (port.presenting || !port.pick_by_ready || !port.queue.empty()) continue;
      Request request;
      if (port.source && port.source(port.core, ready[port.core], request)) {
        submit(port.core, request, 0);
      }
    }
    for (CorePort& port : cores) drive_core(port);
    top->eval();
  }

  sample();
  if (on_cycle) on_cycle();

  top->clk = 1;
  top->eval();
  context->timeInc(1);
  now++;

  if (context->gotError() || context->errorCount() > 0) {
    // the simulator prints each failure itself
    failure_count_++;
    assertion_cycles_++;
    assertion_failures_ += context->errorCount();
    context->gotError(false);
    context->gotFinish(false);
    context->errorCount(0);
  }
  check_watchdog();
}

void Harness::drive() {
  top->rst = in_reset ? 1 : 0;
  for (CorePort& port : cores) drive_core(port);
  drive_axi();
  drive_entropy();

  top->s_apb_psel = apb.psel;
  top->s_apb_penable = apb.penable;
  top->s_apb_pwrite = apb.pwrite;
  top->s_apb_paddr = apb.paddr;
  top->s_apb_pwdata = apb.pwdata;
  top->s_apb_pstrb = apb.pstrb;
  top->s_apb_pprot = 0;

  for (int c = 0; c < Point::ncores; c++) {
    FencePort& port = fence_ports[c];
    if (!port.presenting && port.outstanding < 0 && !port.queue.empty() && !in_reset &&
        port.queue.front().not_before <= now) {
      port.current = port.queue.front().request;
      port.current_id = port.queue.front().id;
      port.queue.pop_front();
      port.presenting = true;
    }
    switch (port.done_readiness) {
      case Readiness::Always: port.done_ready = true; break;
      case Readiness::Hold: port.done_ready = false; break;
      case Readiness::Random: port.done_ready = uniform(random) < port.done_probability; break;
    }
    const FenceRequest& f = port.current;
    put_bits(top->s_fence_valid, c, 1, port.presenting ? 1 : 0);
    put_bits(top->s_fence_type, c * 2, 2, f.type);
    put_bits(top->s_fence_addr, c * kVaW, kVaW, f.address);
    put_bits(top->s_fence_addr_valid, c, 1, f.address_valid);
    put_bits(top->s_fence_asid, c * kAsidW, kAsidW, f.asid);
    put_bits(top->s_fence_asid_valid, c, 1, f.asid_valid);
    put_bits(top->s_fence_vmid, c * kVmidW, kVmidW, f.vmid);
    put_bits(top->s_fence_vmid_valid, c, 1, f.vmid_valid);
    put_bits(top->s_fence_domain, c * kDomW, kDomW, f.domain);
    put_bits(top->s_fence_domain_only, c, 1, f.domain_only);
    put_bits(top->s_fence_done_ready, c, 1, in_reset ? 0 : port.done_ready);
  }
}

void Harness::drive_core(CorePort& port) {
  int c = port.core;
  if (!port.presenting && !port.queue.empty() && port.queue.front().not_before <= now &&
      (!in_reset || port.valid_in_reset)) {
    // next tag not outstanding
    for (int tries = 0; tries < 256; tries++) {
      uint32_t tag = port.next_tag;
      port.next_tag = (port.next_tag + 1) & 0xff;
      if (!port.outstanding.count(tag)) {
        port.current = port.queue.front();
        port.queue.pop_front();
        port.current_tag = tag;
        port.presenting = true;
        port.present_since = now;
        break;
      }
    }
  }
  bool valid = port.presenting && (!in_reset || port.valid_in_reset);
  Request r = port.current.request;
  if (!port.presenting) {
    // idle payload is noise
    r.va = random();
    r.access = random() & 3;
    r.priv = random() & 1;
    r.asid = random();
    r.domain = random();
  }
  put_bits(top->s_xlat_valid, c, 1, valid ? 1 : 0);
  put_bits(top->s_xlat_tag, c * kTagW, kTagW, port.current_tag);
  put_bits(top->s_xlat_va, c * kVaW, kVaW, r.va);
  put_bits(top->s_xlat_access, c * kAccW, kAccW, r.access);
  put_bits(top->s_xlat_priv, c * kPrivW, kPrivW, r.priv);
  put_bits(top->s_xlat_virt, c, 1, r.virt);
  put_bits(top->s_xlat_sum, c, 1, r.sum);
  put_bits(top->s_xlat_mxr, c, 1, r.mxr);
  put_bits(top->s_xlat_gmxr, c, 1, r.gmxr);
  put_bits(top->s_xlat_asid, c * kAsidW, kAsidW, r.asid);
  put_bits(top->s_xlat_vmid, c * kVmidW, kVmidW, r.vmid);
  put_bits(top->s_xlat_domain, c * kDomW, kDomW, r.domain);
  put_bits(top->s_xlat_satp_mode, c * kModeW, kModeW, r.s1mode);
  put_bits(top->s_xlat_satp_ppn, c * kPpnW, kPpnW, r.s1ppn);
  put_bits(top->s_xlat_hgatp_mode, c * kModeW, kModeW, r.gmode);
  put_bits(top->s_xlat_hgatp_ppn, c * kPpnW, kPpnW, r.gppn);

  switch (port.readiness) {
    case Readiness::Always: port.rsp_ready = true; break;
    case Readiness::Hold: port.rsp_ready = false; break;
    case Readiness::Random: port.rsp_ready = uniform(random) < port.ready_probability; break;
  }
  if (in_reset) port.rsp_ready = false;
  put_bits(top->s_xlat_rsp_ready, c, 1, port.rsp_ready ? 1 : 0);
}

void Harness::drive_axi() {
  if (in_reset) {
    top->m_axi_arready = 0;
    top->m_axi_rvalid = 0;
    top->m_axi_rid = 0;
    top->m_axi_rdata = 0;
    top->m_axi_rresp = 0;
    top->m_axi_rlast = 0;
    return;
  }
  axi.arready = uniform(random) < axi.arready_probability || axi.ar_wait >= axi.arready_max_wait;
  if (!axi.presenting && uniform(random) >= axi.rvalid_stall) {
    int pick = -1;
    for (size_t n = 0; n < axi.pending.size(); n++) {
      if (axi.pending[n].due > now) continue;
      if (pick < 0 || axi.pending[n].due < axi.pending[pick].due ||
          (axi.pending[n].due == axi.pending[pick].due && (random() & 1))) {
        pick = (int)n;
      }
    }
    if (pick >= 0) {
      axi.current = axi.pending[pick];
      axi.pending.erase(axi.pending.begin() + pick);
      axi.presenting = true;
      if (axi.value_at_return) axi.current.value = memory.current(axi.current.address);
    }
  }
  top->m_axi_arready = axi.arready;
  top->m_axi_rvalid = axi.presenting;
  top->m_axi_rid = axi.presenting ? axi.current.id : (random() & 7);
  top->m_axi_rdata = axi.presenting ? axi.current.value.data : random();
  top->m_axi_rresp = axi.presenting ? axi.current.value.resp : (random() & 3);
  top->m_axi_rlast = axi.presenting ? 1 : (random() & 1);
}

void Harness::drive_entropy() {
  auto fresh = [&]() -> uint64_t {
    if (entropy.script.empty()) return random();
    uint64_t word = entropy.script.front();
    entropy.script.pop_front();
    return word;
  };
  switch (entropy.supply) {
    case Supply::Held: entropy.valid = false; break;
    case Supply::Always:
      if (!entropy.valid) entropy.data = fresh();
      entropy.valid = true;
      break;
    case Supply::Random:
      if (!entropy.valid && uniform(random) < entropy.probability) {
        entropy.valid = true;
        entropy.data = fresh();
      }
      break;
  }
  top->s_entropy_valid = entropy.valid;
  top->s_entropy_data = entropy.valid ? entropy.data : random();
}

void Harness::sample() {
  if (in_reset) check_reset_outputs();

  for (CorePort& port : cores) sample_core(port);
  sample_axi();

  if (!in_reset && apb.psel && apb.penable && top->s_apb_pready) {
    apb.done = true;
    apb.prdata = top->s_apb_prdata;
    apb.pslverr = top->s_apb_pslverr;
  }

  // entropy
  if (entropy.valid && top->s_entropy_ready) {
    entropy.words.push_back(entropy.data);
    entropy.word_cycle.push_back(now);
    entropy.valid = false;
  }

  // fences
  for (int c = 0; c < Point::ncores; c++) {
    FencePort& port = fence_ports[c];
    bool ready = get_bits(top->s_fence_ready, c, 1);
    bool done = get_bits(top->s_fence_done_valid, c, 1);
    if (in_reset) continue;
    if (port.done_waiting && !done) fail("core %d: fence done dropped before it was taken", c);
    port.done_waiting = false;
    if (done) {
      if (port.outstanding < 0) {
        fail("core %d: fence done with no fence outstanding", c);
      } else {
        FenceRecord& record = fence_log[port.outstanding];
        if (record.raised == ~0ull) record.raised = now;
        if (port.done_ready) {
          record.done = now;
          port.outstanding = -1;
          port.done_count++;
        } else {
          port.done_waiting = true;
        }
      }
    }
    if (port.presenting && ready) {
      // a core holds at most one fence, so a port with one outstanding never presents
      FenceRecord record;
      record.request = port.current;
      record.core = c;
      record.id = port.current_id;
      record.accept = now;
      fence_log.push_back(record);
      port.outstanding = (int)fence_log.size() - 1;
      if (port.current_id >= 0 && port.current_id < (int)fence_index_.size()) {
        fence_index_[port.current_id] = port.outstanding;
      }
      port.current_id = -1;
      port.presenting = false;
      port.accepted_count++;
    }
  }
}

void Harness::sample_core(CorePort& port) {
  int c = port.core;
  bool ready = get_bits(top->s_xlat_ready, c, 1);
  bool valid = get_bits(top->s_xlat_valid, c, 1);
  if (valid && ready && !in_reset) {
    Completion& completion = completions_[port.current.id];
    completion.tag = port.current_tag;
    completion.accept = now;
    completion.accepted = true;
    port.outstanding[port.current_tag] = port.current.id;
    port.presenting = false;
    port.accepted_count++;
  }

  bool rsp_valid = get_bits(top->s_xlat_rsp_valid, c, 1);
  if (in_reset) return;
  uint64_t fields[6] = {get_bits(top->s_xlat_rsp_tag, c * kTagW, kTagW),
                        get_bits(top->s_xlat_rsp_pa, c * kPaW, kPaW),
                        get_bits(top->s_xlat_rsp_fault, c, 1),
                        get_bits(top->s_xlat_rsp_cause, c * kCauseW, kCauseW),
                        get_bits(top->s_xlat_rsp_gpa, c * kGpaW, kGpaW),
                        get_bits(top->s_xlat_rsp_implicit, c, 1)};
  if (c == trace_core) {
    note("trace core %d: req valid %d ready %d | rsp valid %d ready %d tag %02llx pa %014llx "
         "fault %llu cause %llu",
         c, (int)valid, (int)ready, (int)rsp_valid, (int)port.rsp_ready,
         (unsigned long long)fields[0], (unsigned long long)fields[1],
         (unsigned long long)fields[2], (unsigned long long)fields[3]);
  }
  if (port.rsp_pending && check_rsp_stable) {
    bool same = rsp_valid;
    for (int n = 0; n < 6 && same; n++) same = fields[n] == port.rsp_last[n];
    if (!same) {
      fail("core %d: response changed or dropped while not accepted (tag %02llx)", c,
           (unsigned long long)port.rsp_last[0]);
    }
  }
  port.rsp_pending = false;
  if (!rsp_valid) return;
  if (!port.rsp_ready) {
    port.rsp_pending = true;
    for (int n = 0; n < 6; n++) port.rsp_last[n] = fields[n];
    return;
  }
  Outcome seen;
  seen.pa = fields[1];
  seen.fault = fields[2];
  seen.cause = (uint32_t)fields[3];
  seen.gpa = fields[4];
  seen.implicit = fields[5];
  respond(port, (uint32_t)fields[0], seen);
}

void Harness::respond(CorePort& port, uint32_t tag, const Outcome& seen) {
  auto it = port.outstanding.find(tag);
  if (it == port.outstanding.end()) {
    fail("core %d: response with tag %02x that is not outstanding", port.core, tag);
    return;
  }
  Completion& completion = completions_[it->second];
  port.outstanding.erase(it);
  port.completed_count++;
  completion.respond = now;
  completion.done = true;
  completion.seen = seen;
  AdmissibleView view(*this, completion.accept, now, completion.request);
  completion.expected = translate_all(completion.request, view, model);
  completion.matched = false;
  for (const Outcome& expected : completion.expected) {
    completion.matched = completion.matched || same_response(expected, seen);
  }
  if (!completion.matched) {
    std::string expected_text;
    for (const Outcome& expected : completion.expected) {
      if (!expected_text.empty()) expected_text += " | ";
      expected_text += expected.describe();
    }
    fail("core %d tag %02x accepted %llu: %s\n    expected %s%s\n    seen     %s", port.core,
         tag, (unsigned long long)completion.accept, completion.request.describe().c_str(),
         expected_text.c_str(),
         completion.expected.front().truncated ? " (enumeration stopped at max_paths)" : "",
         seen.describe().c_str());
  } else if (verbose) {
    note("core %d tag %02x latency %llu %s -> %s", port.core, tag,
         (unsigned long long)completion.latency(), completion.request.describe().c_str(),
         seen.describe().c_str());
  }
  if (on_response) on_response(completion);
}

void Harness::sample_axi() {
  if (in_reset) return;
  if (!top->m_axi_rready) fail("m_axi_rready low outside reset");
  bool arvalid = top->m_axi_arvalid;
  uint64_t payload[4] = {top->m_axi_arid, top->m_axi_araddr,
                         ((uint64_t)top->m_axi_arlen << 16) | ((uint64_t)top->m_axi_arsize << 8) |
                             ((uint64_t)top->m_axi_arburst << 4),
                         top->m_axi_arprot};
  if (axi.ar_waiting) {
    bool same = arvalid;
    for (int n = 0; n < 4 && same; n++) same = payload[n] == axi.ar_last[n];
    if (!same) fail("AR changed or dropped before arready");
  }
  axi.ar_waiting = false;
  axi.ar_wait = arvalid && !axi.arready ? axi.ar_wait + 1 : 0;
  if (arvalid && axi.arready) {
    uint32_t id = top->m_axi_arid;
    uint64_t address = top->m_axi_araddr;
    if (top->m_axi_arlen != 0) fail("ARLEN %u, expected 0", top->m_axi_arlen);
    if (top->m_axi_arsize != 3) fail("ARSIZE %u, expected 3", top->m_axi_arsize);
    if (top->m_axi_arburst != 1) fail("ARBURST %u, expected 1 (INCR)", top->m_axi_arburst);
    if (top->m_axi_arprot != 1) fail("ARPROT %u, expected 1", top->m_axi_arprot);
    if (id >= (uint32_t)Point::nwalkers) fail("ARID %u not below NWALKERS", id);
    if (address & 7) fail("ARADDR %llx not 8-byte aligned", (unsigned long long)address);
    if (axi.busy[id & 7]) fail("second read outstanding on ARID %u", id);
    AxiRead read;
    read.id = id;
    read.address = address;
    read.accept = now;
    read.due = now + axi.latency_min +
               (axi.latency_max > axi.latency_min
                    ? random() % (uint64_t)(axi.latency_max - axi.latency_min + 1)
                    : 0);
    read.value = memory.current(address);
    axi.pending.push_back(read);
    axi.busy[id & 7] = true;
    axi.reads_at[address]++;
    axi.total_reads++;
    if (axi.keep_log) axi.log.push_back(read);
    uint64_t in_flight = axi.pending.size() + (axi.presenting ? 1 : 0);
    if (in_flight > axi.max_in_flight) axi.max_in_flight = in_flight;
  } else if (arvalid) {
    axi.ar_waiting = true;
    for (int n = 0; n < 4; n++) axi.ar_last[n] = payload[n];
  }
  if (axi.presenting && top->m_axi_rready) {
    if (axi.keep_log) {
      axi.current.returned = now;
      axi.return_log.push_back(axi.current);
    }
    axi.busy[axi.current.id & 7] = false;
    axi.presenting = false;
  }
}

void Harness::check_reset_outputs() {
  // every ready and valid output is low while rst is high
  for (int c = 0; c < Point::ncores; c++) {
    if (get_bits(top->s_xlat_ready, c, 1)) fail("core %d: s_xlat_ready high in reset", c);
    if (get_bits(top->s_fence_ready, c, 1)) fail("core %d: s_fence_ready high in reset", c);
    if (get_bits(top->s_xlat_rsp_valid, c, 1)) fail("core %d: response valid in reset", c);
    if (get_bits(top->s_fence_done_valid, c, 1)) fail("core %d: fence done in reset", c);
  }
  if (top->s_entropy_ready) fail("s_entropy_ready high in reset");
  if (top->m_axi_arvalid) fail("m_axi_arvalid high in reset");
  if (top->m_axi_rready) fail("m_axi_rready high in reset");
  if (top->s_apb_pready) fail("s_apb_pready high in reset");
}

void Harness::check_watchdog() {
  for (CorePort& port : cores) {
    if (port.presenting && !in_reset && now - port.present_since > watchdog) {
      fail("watchdog: core %d request presented for %llu cycles and never accepted: %s", port.core,
           (unsigned long long)watchdog, port.current.request.describe().c_str());
      port.present_since = now;
    }
    for (auto it = port.outstanding.begin(); it != port.outstanding.end();) {
      const Completion& completion = completions_[it->second];
      if (now - completion.accept > watchdog) {
        fail("watchdog: core %d tag %02x accepted %llu has no response after %llu cycles: %s",
             port.core, it->first, (unsigned long long)completion.accept,
             (unsigned long long)watchdog, completion.request.describe().c_str());
        it = port.outstanding.erase(it);
      } else {
        ++it;
      }
    }
  }
}

int Harness::fence_covers(const FenceRecord& fence, const WriteScope& scope, bool napot,
                          uint64_t address) const {
  const FenceRequest& f = fence.request;
  Fence model_fence;
  model_fence.type = f.type;
  model_fence.address = f.address;
  model_fence.address_valid = f.address_valid;
  model_fence.asid = f.asid;
  model_fence.asid_valid = f.asid_valid;
  model_fence.vmid = f.vmid;
  model_fence.vmid_valid = f.vmid_valid;
  model_fence.domain = f.domain;
  model_fence.domain_only = f.domain_only;
  PteScope model_scope;
  model_scope.kind = scope.kind;
  model_scope.domain = scope.domain;
  model_scope.asid = scope.asid;
  model_scope.global = scope.global;
  model_scope.vmid = scope.vmid;
  model_scope.first = scope.first;
  model_scope.last = scope.last;
  model_scope.leaf = scope.leaf;
  model_scope.napot = napot;
  return fence_effect(model_fence, model_scope, address);
}

// a write is covered once a matching fence accepted at or after it has raised done
// before the response. A NAPOT leaf value that a write replaced at level 0 fed
// translations of its whole 64 KiB range.
int Harness::covered(int scope, uint64_t written, uint64_t respond, const ReadValue& superseded,
                     const Request* request) const {
  const WriteScope& write = scopes_[scope];
  bool napot = write.leaf && write.last - write.first + 1 == kPageBytes &&
               !superseded.bus_error() && napot_leaf(superseded.data);
  uint64_t address = request && write.kind != kKindG ? request->va : write.first;
  int effect = kFenceKeeps;
  for (const FenceRecord& fence : fence_log) {
    if (fence.accept < written || fence.raised == ~0ull || fence.raised >= respond) continue;
    int one = fence_covers(fence, write, napot, address);
    if (one == kFenceRetires) return kFenceRetires;
    if (one == kFenceRetiresRange) effect = kFenceRetiresRange;
  }
  return effect;
}

void Harness::admissible_values(uint64_t address, uint64_t accept, uint64_t respond,
                                std::vector<ReadValue>& values, const Request* request) const {
  values.clear();
  const std::vector<WordVersion>* versions = memory.history(address);
  if (!versions) {
    values.push_back(memory.current(address));
    return;
  }
  // newest first, so the first outcome is the one from current contents
  for (size_t k = versions->size(); k-- > 0;) {
    const WordVersion& version = (*versions)[k];
    if (version.time > respond && k != 0) continue;
    bool ok;
    bool small_only = false;
    if (k + 1 == versions->size()) {
      ok = true;
    } else {
      const WordVersion& next = (*versions)[k + 1];
      if (next.time > respond) {
        ok = true;
      } else if (next.scope < 0) {
        ok = next.time > accept;
      } else {
        int effect = covered(next.scope, next.time, respond, version.value, request);
        ok = effect != kFenceRetires;
        small_only = effect == kFenceRetiresRange;
      }
    }
    if (!ok) continue;
    bool seen = false;
    for (ReadValue& value : values) {
      if (value == version.value) {
        value.small_only = value.small_only && small_only;
        seen = true;
      }
    }
    if (!seen) {
      ReadValue value = version.value;
      value.small_only = small_only;
      values.push_back(value);
    }
  }
  if (values.empty()) values.push_back(memory.current(address));
}

}  // namespace gcr
