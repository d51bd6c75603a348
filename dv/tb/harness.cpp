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
constexpr unsigned kGpaW = 64;
constexpr int kExokay = 1;
constexpr uint64_t kAdBits = kPteA | kPteD;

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
  axi.exclusive.assign(8, ExclusiveRead());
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
    if (!port.invals.empty()) return false;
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
  uint64_t vpn = (request.va >> 12) & ((1ull << kKeyedPageBits) - 1);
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
    axi.exclusive.assign(8, ExclusiveRead());
    axi.aw_taken.clear();
    axi.w_taken.clear();
    axi.b_current = -1;
    axi.aw_waiting = false;
    axi.w_waiting = false;
    axi.aw_wait = 0;
    axi.w_wait = 0;
    for (AxiWrite& write : axi.writes) {
      if (write.returned == ~0ull) write.returned = now;
    }
    b_pending_.clear();
    writes_of_.clear();
    entropy.words.clear();
    entropy.word_cycle.clear();
    for (FencePort& port : fence_ports) {
      port.outstanding = -1;
      port.invals.clear();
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
    put_bits(top->s_fence_op, c * 2, 2, f.op);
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
    r.adue = (r.va >> 62) & 1;
    r.gadue = (r.va >> 63) & 1;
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
  put_bits(top->s_xlat_adue, c, 1, r.adue);
  put_bits(top->s_xlat_gadue, c, 1, r.gadue);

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
    top->m_axi_awready = 0;
    top->m_axi_wready = 0;
    top->m_axi_bvalid = 0;
    top->m_axi_bid = 0;
    top->m_axi_bresp = 0;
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
      if (axi.value_at_return) take_value(axi.current);
    }
  }
  top->m_axi_arready = axi.arready;
  top->m_axi_rvalid = axi.presenting;
  top->m_axi_rid = axi.presenting ? axi.current.id : (random() & 7);
  top->m_axi_rdata = axi.presenting ? axi.current.value.data : random();
  top->m_axi_rresp = axi.presenting ? axi.current.resp : (random() & 3);
  top->m_axi_rlast = axi.presenting ? 1 : (random() & 1);

  // write channels
  axi.awready = uniform(random) < axi.awready_probability || axi.aw_wait >= axi.arready_max_wait;
  axi.wready = uniform(random) < axi.wready_probability || axi.w_wait >= axi.arready_max_wait;
  if (axi.b_current < 0 && uniform(random) >= axi.bvalid_stall) {
    int pick = -1;
    for (size_t n = 0; n < b_pending_.size(); n++) {
      const AxiWrite& write = axi.writes[b_pending_[n]];
      if (write.due > now) continue;
      if (pick < 0 || write.due < axi.writes[b_pending_[pick]].due) pick = (int)n;
    }
    if (pick >= 0) {
      axi.b_current = b_pending_[pick];
      b_pending_.erase(b_pending_.begin() + pick);
    }
  }
  const AxiWrite* b = axi.b_current >= 0 ? &axi.writes[axi.b_current] : nullptr;
  top->m_axi_awready = axi.awready;
  top->m_axi_wready = axi.wready;
  top->m_axi_bvalid = b != nullptr;
  top->m_axi_bid = b ? b->id : (random() & 7);
  top->m_axi_bresp = b ? b->resp : (random() & 3);
}

void Harness::take_value(AxiRead& read) {
  read.value = memory.current(read.address);
  read.resp = read.value.resp;
  if (!read.lock) return;
  if (read.value.bus_error()) {
    read.resp = read.value.resp;
  } else if (axi.exclusive_read_error.count(read.address)) {
    read.resp = axi.exclusive_read_error.at(read.address);
  } else {
    read.resp = axi.exclusive_supported(read.address) ? kExokay : kRespOkay;
  }
  ExclusiveRead& exclusive = axi.exclusive[read.id & 7];
  exclusive = ExclusiveRead();
  exclusive.id = read.id;
  exclusive.address = read.address;
  exclusive.value = read.value.data;
  exclusive.resp = read.resp;
  exclusive.cache = read.cache;
  exclusive.prot = read.prot;
  exclusive.accept = read.accept;
  exclusive.returned = ~0ull;
  exclusive.monitor = read.resp == kExokay;
  const std::vector<WordVersion>* versions = memory.history(read.address);
  exclusive.versions = versions ? versions->size() : 0;
}

bool Harness::monitor_held(uint32_t id) const {
  const ExclusiveRead& exclusive = axi.exclusive[id & 7];
  if (!exclusive.monitor) return false;
  const std::vector<WordVersion>* versions = memory.history(exclusive.address);
  return (versions ? versions->size() : 0) == exclusive.versions;
}

void Harness::drop_monitor(uint32_t id) { axi.exclusive[id & 7].monitor = false; }

void Harness::drop_monitors(uint64_t address) {
  for (ExclusiveRead& exclusive : axi.exclusive) {
    if (exclusive.address == (address & ~7ull)) exclusive.monitor = false;
  }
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

  sample_axi();
  sample_axi_write();
  for (CorePort& port : cores) sample_core(port);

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
        for (int inval : port.invals) {
          fence_log[inval].completed_by = port.outstanding;
          if (fence_log[inval].raised == ~0ull) fence_log[inval].raised = now;
        }
        if (port.done_ready) {
          record.done = now;
          for (int inval : port.invals) fence_log[inval].done = now;
          port.invals.clear();
          port.outstanding = -1;
          port.done_count++;
        } else {
          port.done_waiting = true;
        }
      }
    }
    if (port.presenting && ready) {
      // a port with a FENCE or ORDER waiting for done never presents
      FenceRecord record;
      record.request = port.current;
      record.core = c;
      record.id = port.current_id;
      record.accept = now;
      fence_log.push_back(record);
      int index = (int)fence_log.size() - 1;
      if (port.current.op == kOpInval) {
        port.invals.push_back(index);
        port.inval_count++;
      } else {
        port.outstanding = index;
        port.accepted_count++;
      }
      if (port.current_id >= 0 && port.current_id < (int)fence_index_.size()) {
        fence_index_[port.current_id] = index;
      }
      port.current_id = -1;
      port.presenting = false;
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
  uint64_t fields[7] = {get_bits(top->s_xlat_rsp_tag, c * kTagW, kTagW),
                        get_bits(top->s_xlat_rsp_pa, c * kPaW, kPaW),
                        get_bits(top->s_xlat_rsp_fault, c, 1),
                        get_bits(top->s_xlat_rsp_cause, c * kCauseW, kCauseW),
                        get_bits(top->s_xlat_rsp_gpa, c * kGpaW, kGpaW),
                        get_bits(top->s_xlat_rsp_implicit, c, 1),
                        get_bits(top->s_xlat_rsp_implicit_write, c, 1)};
  if (c == trace_core) {
    note("trace core %d: req valid %d ready %d | rsp valid %d ready %d tag %02llx pa %014llx "
         "fault %llu cause %llu",
         c, (int)valid, (int)ready, (int)rsp_valid, (int)port.rsp_ready,
         (unsigned long long)fields[0], (unsigned long long)fields[1],
         (unsigned long long)fields[2], (unsigned long long)fields[3]);
  }
  if (port.rsp_pending && check_rsp_stable) {
    bool same = rsp_valid;
    for (int n = 0; n < 7 && same; n++) same = fields[n] == port.rsp_last[n];
    if (!same) {
      fail("core %d: response changed or dropped while not accepted (tag %02llx)", c,
           (unsigned long long)port.rsp_last[0]);
    }
  }
  port.rsp_pending = false;
  if (!rsp_valid) return;
  if (!port.rsp_ready) {
    port.rsp_pending = true;
    for (int n = 0; n < 7; n++) port.rsp_last[n] = fields[n];
    return;
  }
  Outcome seen;
  seen.pa = fields[1];
  seen.fault = fields[2];
  seen.cause = (uint32_t)fields[3];
  seen.gpa = fields[4];
  seen.implicit = fields[5];
  seen.implicit_write = fields[6];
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
  adjust_for_slave(completion);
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
  auto attributed = writes_of_.find(completion.id);
  if (attributed != writes_of_.end()) {
    for (int index : attributed->second) {
      const AxiWrite& write = axi.writes[index];
      if (write.returned > now) {
        fail("core %d tag %02x: response before the B response of its A/D write to %llx "
             "(ID %u, accepted %llu)",
             port.core, tag, (unsigned long long)write.address, write.id,
             (unsigned long long)write.accept);
      }
    }
    writes_of_.erase(attributed);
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
                         ((uint64_t)top->m_axi_arlock << 8) | ((uint64_t)top->m_axi_arcache << 4) |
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
    if (top->m_axi_arcache != 3) fail("ARCACHE %u, expected 3", top->m_axi_arcache);
    if (id >= (uint32_t)Point::nwalkers) fail("ARID %u not below NWALKERS", id);
    if (address & 7) fail("ARADDR %llx not 8-byte aligned", (unsigned long long)address);
    if (axi.busy[id & 7]) fail("second transaction outstanding on ARID %u", id);
    AxiRead read;
    read.id = id;
    read.address = address;
    read.accept = now;
    read.due = now + axi.latency_min +
               (axi.latency_max > axi.latency_min
                    ? random() % (uint64_t)(axi.latency_max - axi.latency_min + 1)
                    : 0);
    read.lock = top->m_axi_arlock;
    read.cache = top->m_axi_arcache;
    read.prot = top->m_axi_arprot;
    if (read.lock) {
      axi.exclusive_reads++;
      // the ID's monitor goes with a new exclusive read, and its value is taken below
      axi.exclusive[id & 7] = ExclusiveRead();
      axi.exclusive[id & 7].id = id;
      axi.exclusive[id & 7].address = address;
    }
    take_value(read);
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
    if (axi.current.lock) {
      ExclusiveRead& exclusive = axi.exclusive[axi.current.id & 7];
      exclusive.returned = now;
      if (on_exclusive_read) on_exclusive_read(exclusive);
    }
  }
}

void Harness::sample_axi_write() {
  if (in_reset) return;
  if (!top->m_axi_bready) fail("m_axi_bready low outside reset");

  // write address
  bool awvalid = top->m_axi_awvalid;
  uint64_t aw[4] = {top->m_axi_awid, top->m_axi_awaddr,
                    ((uint64_t)top->m_axi_awlen << 16) | ((uint64_t)top->m_axi_awsize << 8) |
                        ((uint64_t)top->m_axi_awburst << 4),
                    ((uint64_t)top->m_axi_awlock << 8) | ((uint64_t)top->m_axi_awcache << 4) |
                        top->m_axi_awprot};
  if (axi.aw_waiting) {
    bool same = awvalid;
    for (int n = 0; n < 4 && same; n++) same = aw[n] == axi.aw_last[n];
    if (!same) fail("AW changed or dropped before awready");
  }
  axi.aw_waiting = awvalid && !axi.awready;
  axi.aw_wait = axi.aw_waiting ? axi.aw_wait + 1 : 0;
  if (axi.aw_waiting) {
    for (int n = 0; n < 4; n++) axi.aw_last[n] = aw[n];
  }
  if (awvalid && axi.awready) {
    uint32_t id = top->m_axi_awid;
    uint64_t address = top->m_axi_awaddr;
    if (top->m_axi_awlen != 0) fail("AWLEN %u, expected 0", top->m_axi_awlen);
    if (top->m_axi_awsize != 3) fail("AWSIZE %u, expected 3", top->m_axi_awsize);
    if (top->m_axi_awburst != 1) fail("AWBURST %u, expected 1 (INCR)", top->m_axi_awburst);
    if (top->m_axi_awprot != 1) fail("AWPROT %u, expected 1", top->m_axi_awprot);
    if (top->m_axi_awcache != 3) fail("AWCACHE %u, expected 3", top->m_axi_awcache);
    if (top->m_axi_awlock != 1) fail("AWLOCK %u, expected 1 (exclusive)", top->m_axi_awlock);
    if (id >= (uint32_t)Point::nwalkers) fail("AWID %u not below NWALKERS", id);
    if (address & 7) fail("AWADDR %llx not 8-byte aligned", (unsigned long long)address);
    if (axi.busy[id & 7]) fail("write address on AWID %u with a transaction outstanding", id);
    axi.busy[id & 7] = true;
    int index;
    if (!axi.w_taken.empty()) {
      index = axi.w_taken.front();
      axi.w_taken.pop_front();
    } else {
      index = (int)axi.writes.size();
      axi.writes.push_back(AxiWrite());
      axi.aw_taken.push_back(index);
    }
    AxiWrite& write = axi.writes[index];
    write.id = id;
    write.address = address;
    write.cache = top->m_axi_awcache;
    write.prot = top->m_axi_awprot;
    write.lock = top->m_axi_awlock;
    write.aw_accept = now;
    if (write.w_accept != ~0ull) accept_write(index);
  }

  // write data
  bool wvalid = top->m_axi_wvalid;
  uint64_t w[3] = {top->m_axi_wdata, top->m_axi_wstrb, top->m_axi_wlast};
  if (axi.w_waiting) {
    bool same = wvalid;
    for (int n = 0; n < 3 && same; n++) same = w[n] == axi.w_last[n];
    if (!same) fail("W changed or dropped before wready");
  }
  axi.w_waiting = wvalid && !axi.wready;
  axi.w_wait = axi.w_waiting ? axi.w_wait + 1 : 0;
  if (axi.w_waiting) {
    for (int n = 0; n < 3; n++) axi.w_last[n] = w[n];
  }
  if (wvalid && axi.wready) {
    if (top->m_axi_wstrb != 0xff) fail("WSTRB %02x, expected ff", top->m_axi_wstrb);
    if (top->m_axi_wlast != 1) fail("WLAST %u, expected 1", top->m_axi_wlast);
    int index;
    if (!axi.aw_taken.empty()) {
      index = axi.aw_taken.front();
      axi.aw_taken.pop_front();
    } else {
      index = (int)axi.writes.size();
      axi.writes.push_back(AxiWrite());
      axi.w_taken.push_back(index);
    }
    AxiWrite& write = axi.writes[index];
    write.data = top->m_axi_wdata;
    write.strobe = top->m_axi_wstrb;
    write.w_accept = now;
    if (write.aw_accept != ~0ull) accept_write(index);
  }

  // write response
  if (axi.b_current >= 0) {
    AxiWrite& write = axi.writes[axi.b_current];
    write.returned = now;
    axi.busy[write.id & 7] = false;
    if (write.resp == kExokay) axi.writes_landed++;
    axi.b_current = -1;
  }
}

void Harness::accept_write(int index) {
  AxiWrite& write = axi.writes[index];
  write.accept = now;
  write.due = now + axi.latency_min +
              (axi.latency_max > axi.latency_min
                   ? random() % (uint64_t)(axi.latency_max - axi.latency_min + 1)
                   : 0);
  axi.writes_accepted++;
  b_pending_.push_back(index);
  if (on_exclusive_write) on_exclusive_write(write);

  // the write pairs with this ID's last exclusive read
  ExclusiveRead& exclusive = axi.exclusive[write.id & 7];
  bool paired = exclusive.returned != ~0ull && exclusive.resp == kExokay &&
                exclusive.address == write.address;
  if (!paired) {
    fail("write on ID %u to %llx (data %016llx) without an EXOKAY exclusive read of that address "
         "on its ID (last exclusive read %llx, RRESP %d)",
         write.id, (unsigned long long)write.address, (unsigned long long)write.data,
         (unsigned long long)exclusive.address, exclusive.resp);
    axi.write_failures++;
  } else if (write.cache != exclusive.cache || write.prot != exclusive.prot) {
    fail("write on ID %u to %llx: AWCACHE %u AWPROT %u, its exclusive read had ARCACHE %u "
         "ARPROT %u",
         write.id, (unsigned long long)write.address, write.cache, write.prot, exclusive.cache,
         exclusive.prot);
    axi.write_failures++;
  }
  bool held = paired && monitor_held(write.id);
  write.before = memory.current(write.address).data;

  // only A, and D, may be added to the value of the exclusive read
  if (paired && ((write.data & ~kAdBits) != (exclusive.value & ~kAdBits) ||
                 (exclusive.value & ~write.data & kAdBits) || !(write.data & kPteA))) {
    fail("write on ID %u to %llx: data %016llx is not the value of its exclusive read %016llx "
         "with A (and D) set; memory %016llx",
         write.id, (unsigned long long)write.address, (unsigned long long)write.data,
         (unsigned long long)exclusive.value, (unsigned long long)write.before);
    axi.write_failures++;
  }
  if (held && check_writes) check_write(write);

  // slave response
  auto error = axi.write_error.find(write.address);
  if (error != axi.write_error.end()) {
    write.resp = error->second;
    axi.write_errors++;
  } else if (!axi.exclusive_supported(write.address) || !held) {
    write.resp = kRespOkay;
    axi.writes_lost++;
  } else {
    write.resp = kExokay;
    write.applied = true;
  }
  exclusive.monitor = false;
  if (write.applied) {
    int scope = write.candidate >= 0 ? scope_of_write(completions_[write.candidate], write) : -1;
    memory.write(write.address, write.data, now, scope);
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
  if (top->m_axi_awvalid) fail("m_axi_awvalid high in reset");
  if (top->m_axi_wvalid) fail("m_axi_wvalid high in reset");
  if (top->m_axi_bready) fail("m_axi_bready high in reset");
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

// a write is allowed for a request when it is the model's next write from memory as it
// is now, or a write of one of the request's admissible translations whose earlier writes
// have all landed. The second form covers a walk over a table value since replaced, and a
// write that changes nothing: the exclusive read found a value that already had the bits,
// from another walk or a table rewrite, and the update still writes it back.
bool Harness::allowed_for(const Completion& completion, uint64_t address, uint64_t value,
                          int& stage) const {
  const Request& request = completion.request;
  auto enabled = [&](int write_stage) {
    return write_stage == kStageG ? request.gadue : request.adue;
  };
  std::vector<PteWrite> next = gcr::next_writes(request, memory, model);
  if (!next.empty() && next[0].address == address && next[0].new_value == value &&
      enabled(next[0].stage)) {
    stage = next[0].stage;
    return true;
  }
  AdmissibleView view(*this, completion.accept, now, request);
  std::vector<Outcome> outcomes = translate_all(request, view, model);
  for (const Outcome& outcome : outcomes) {
    for (size_t k = 0; k < outcome.writes.size(); k++) {
      const PteWrite& write = outcome.writes[k];
      bool same = write.new_value == value || value == memory.read(address);
      if (write.address == address && same && enabled(write.stage)) {
        stage = write.stage;
        return true;
      }
      uint64_t bits = write.new_value & kAdBits;
      if ((memory.read(write.address) & bits) != bits) break;
    }
  }
  return false;
}

void Harness::check_write(AxiWrite& write) {
  std::vector<int> allowing;
  int stage = kStageFirst;
  for (const CorePort& port : cores) {
    for (const auto& entry : port.outstanding) {
      const Completion& completion = completions_[entry.second];
      if (!completion.request.adue && !completion.request.gadue) continue;
      int one = kStageFirst;
      if (allowed_for(completion, write.address, write.data, one)) {
        if (allowing.empty()) stage = one;
        allowing.push_back(completion.id);
      }
    }
  }
  if (allowing.empty()) {
    axi.write_failures++;
    int enabled = 0;
    for (const CorePort& port : cores) {
      for (const auto& entry : port.outstanding) {
        const Request& request = completions_[entry.second].request;
        enabled += request.adue || request.gadue;
      }
    }
    fail("A/D write that no outstanding request allows: ID %u address %llx data %016llx, "
         "memory %016llx (%d outstanding requests with an enable set)",
         write.id, (unsigned long long)write.address, (unsigned long long)write.data,
         (unsigned long long)write.before, enabled);
    int shown = 0;
    for (const CorePort& port : cores) {
      for (const auto& entry : port.outstanding) {
        const Completion& completion = completions_[entry.second];
        if ((!completion.request.adue && !completion.request.gadue) || shown >= 4) continue;
        shown++;
        std::vector<PteWrite> next = gcr::next_writes(completion.request, memory, model);
        note("    core %d tag %02x: %s next write %s", completion.core, completion.tag,
             completion.request.describe().c_str(),
             next.empty() ? "none" : next[0].describe().c_str());
      }
    }
    return;
  }
  write.checked = true;
  write.candidate = allowing[0];
  write.stage = stage;
  if (allowing.size() == 1) {
    write.request = allowing[0];
    writes_of_[allowing[0]].push_back((int)(&write - &axi.writes[0]));
  }
  if (verbose) {
    note("A/D write ID %u %llx: %016llx -> %016llx for %zu request(s)", write.id,
         (unsigned long long)write.address, (unsigned long long)write.before,
         (unsigned long long)write.data, allowing.size());
  }
}

// the translations that an A/D write changes, so that the value before it stays
// admissible until a fence retires it, as a table write by software would
int Harness::scope_of_write(const Completion& completion, const AxiWrite& write) {
  const Request& request = completion.request;
  WriteScope scope;
  scope.domain = request.domain;
  scope.asid = request.asid;
  scope.vmid = request.virt ? request.vmid : 0;
  scope.global = (write.data & kPteG) != 0;
  scope.leaf = true;
  if (write.stage == kStageFirst) {
    scope.kind = kind_of(request) == kKindVS ? kKindVS : kKindS;
    Outcome outcome = translate(request, memory, model);
    int level = outcome.s1size;
    uint64_t span = 1ull << (12 + 9 * level);
    scope.first = request.va & ~(span - 1);
    scope.last = scope.first + span - 1;
    return new_scope(scope);
  }
  scope.kind = kKindG;
  scope.global = false;
  scope.first = 0;
  scope.last = ~0ull;
  Space space;
  space.mode = request.gmode;
  space.g_stage = true;
  space.root = request.gppn & ~3ull;
  for (const Mapping& mapping : tables.mappings(space)) {
    if (tables.pte_address(space, mapping.va, mapping.level, false) == write.address) {
      uint64_t span = 1ull << (12 + 9 * mapping.level);
      scope.first = mapping.va & ~(span - 1);
      scope.last = scope.first + span - 1;
      break;
    }
  }
  return new_scope(scope);
}

int Harness::faulting_write(const Outcome& outcome) const {
  for (size_t k = 0; k < outcome.writes.size(); k++) {
    uint64_t address = outcome.writes[k].address;
    if (memory.current(address).bus_error() || axi.exclusive_read_error.count(address) ||
        !axi.exclusive_supported(address) || axi.write_error.count(address)) {
      return (int)k;
    }
  }
  return -1;
}

// an update that meets a slave without exclusive support, a bus error or an injected
// error ends in an access fault with the cause of the request's access type
void Harness::adjust_for_slave(Completion& completion) const {
  std::vector<Outcome> added;
  for (Outcome& outcome : completion.expected) {
    int k = faulting_write(outcome);
    if (k < 0) continue;
    Outcome fault;
    fault.fault = true;
    fault.status = kAccessFault;
    fault.cause = cause_for(completion.request.access, kAccessFault);
    fault.kind = outcome.kind;
    // a bus error written into the table while the request was in flight may have come
    // after its update, so the update's own outcome stays admissible
    const std::vector<WordVersion>* versions = memory.history(outcome.writes[k].address);
    if (versions && versions->back().time > completion.accept) {
      added.push_back(fault);
    } else {
      outcome = fault;
    }
  }
  completion.expected.insert(completion.expected.end(), added.begin(), added.end());
}

std::vector<PteWrite> Harness::next_writes(const Request& request) const {
  return gcr::next_writes(request, memory, model);
}

void Harness::clear_ad_share(unsigned a_clear, unsigned d_clear) {
  AdClearing clearing;
  clearing.first.a_clear = a_clear;
  clearing.first.d_clear = d_clear;
  clearing.g_leaf = clearing.first;
  clearing.g_tables = clearing.first;
  clearing.seed = random();
  tables.set_ad_clearing(clearing);
}

void Harness::random_enables(Request& request) {
  request.adue = uniform(random) < adue_probability;
  request.gadue = uniform(random) < gadue_probability;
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
    if (fence.request.op == kOpOrder) continue;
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
