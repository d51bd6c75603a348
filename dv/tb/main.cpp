#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <string>

#include "harness.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

using namespace gcr;

namespace {

std::string plusarg(int argc, char** argv, const char* name) {
  std::string prefix = std::string("+") + name + "=";
  for (int n = 1; n < argc; n++) {
    if (std::strncmp(argv[n], prefix.c_str(), prefix.size()) == 0) {
      return argv[n] + prefix.size();
    }
  }
  return "";
}

bool has_flag(int argc, char** argv, const char* name) {
  std::string flag = std::string("+") + name;
  for (int n = 1; n < argc; n++) {
    if (flag == argv[n]) return true;
  }
  return false;
}

}  // namespace

int main(int argc, char** argv) {
  for (int n = 0; n < argc; n++) command_arguments().push_back(argv[n]);
  std::string name = plusarg(argc, argv, "test");
  if (name.empty() && argc > 1 && argv[1][0] != '+') name = argv[1];
  if (has_flag(argc, argv, "list") || name.empty()) {
    for (const TestEntry& entry : test_registry()) {
      std::printf("%-24s %s\n", entry.name, entry.about);
    }
    return name.empty() && !has_flag(argc, argv, "list") ? 2 : 0;
  }
  const TestEntry* test = nullptr;
  for (const TestEntry& entry : test_registry()) {
    if (name == entry.name) test = &entry;
  }
  if (!test) {
    std::printf("FAIL %s: no such test\n", name.c_str());
    return 1;
  }
  uint64_t seed = plusarg_number("seed", 1);

  auto context = std::make_unique<VerilatedContext>();
  context->fatalOnError(false);
  context->errorLimit(1000000);
  context->randSeed((int)(seed & 0x7fffffff));
  // a run from a random start state asks for it by name as well as by plusarg
  if (name == "random_init") context->randReset(2);
  context->commandArgs(argc, argv);

  std::unique_ptr<Harness> harness(new Harness(context.get(), seed * 0x9E3779B97F4A7C15ull + 7));
  harness->verbose = has_flag(argc, argv, "verbose");
  harness->watchdog = plusarg_number("watchdog", harness->watchdog);
  harness->print_limit = (int)plusarg_number("max_errors", 40);
  harness->trace_core = (int)plusarg_number("trace_core", ~0ull);
  std::printf("test %s seed %llu point NCORES=%d L1=%d L2=%d WAYS=%d WALKERS=%d DOMAINS=%d "
              "SP=%d PWC=%d\n",
              test->name, (unsigned long long)seed, Point::ncores, Point::l1_entries,
              Point::l2_entries, Point::l2_ways, Point::nwalkers, Point::ndomains,
              Point::sp_entries, Point::pwc_entries);
  test->function(*harness);
  const AxiSlave& axi = harness->axi;
  if (axi.writes_accepted) {
    std::printf("A/D writes: %llu accepted, %llu landed, %llu lost, %llu answered with an error, "
                "%llu not allowed\n",
                (unsigned long long)axi.writes_accepted, (unsigned long long)axi.writes_landed,
                (unsigned long long)axi.writes_lost, (unsigned long long)axi.write_errors,
                (unsigned long long)axi.write_failures);
  }
  bool failed = harness->failed();
  uint64_t cycles = harness->now;
  std::printf("%s %s seed %llu (%llu cycles, %d errors, %llu assertion failures)\n",
              failed ? "FAIL" : "PASS", test->name, (unsigned long long)seed,
              (unsigned long long)cycles, harness->failure_count(),
              (unsigned long long)harness->assertion_failures());

#if VM_COVERAGE
  std::string coverage = plusarg(argc, argv, "cov");
  if (coverage.empty()) coverage = std::string("coverage_") + test->name + ".dat";
  context->coveragep()->write(coverage.c_str());
#endif
  harness.reset();
  return failed ? 1 : 0;
}
