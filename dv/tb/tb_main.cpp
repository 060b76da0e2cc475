#include <cstring>
#include <sstream>

#include "tb.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

#ifndef TDY_FULL_BUILD
#define TDY_FULL_BUILD 1
#endif

namespace tdy {

std::vector<TestEntry> &tests() {
  static std::vector<TestEntry> list;
  return list;
}

void run_named(Sim &sim, const char *name) {
  for (const TestEntry &t : tests())
    if (std::string(t.name) == name) return t.body(sim);
  fail(strf("no test named %s", name));
}

}  // namespace tdy

using namespace tdy;

static std::string plusarg(VerilatedContext &ctx, const char *name, const std::string &fallback) {
  std::string prefix = std::string(name) + "=";
  const char *match = ctx.commandArgsPlusMatch(prefix.c_str());
  if (!match || !*match) return fallback;
  return std::string(match + 1 + prefix.size());
}

// The model's coverage counters go when the Sim is destroyed, so they are
// written before run_one returns, one file per test when several run.
static void write_coverage(VerilatedContext &ctx, const TestEntry &test, bool several) {
#if VM_COVERAGE
  std::string file = ctx.coverageFilename();
  if (several) {
    size_t dot = file.rfind(".dat");
    file = (dot == std::string::npos ? file : file.substr(0, dot)) + "." + test.name + ".dat";
  }
  ctx.coveragep()->write(file);
  ctx.coveragep()->clear();
#else
  (void)ctx;
  (void)test;
  (void)several;
#endif
}

static bool run_one(VerilatedContext &ctx, const TestEntry &test, const Options &options, bool several) {
  printf("RUN %s (seed %llu, %s build)\n", test.name, (unsigned long long)options.seed, TDY_FULL_BUILD ? "full" : "reduced");
  ctx.gotFinish(false);
  ctx.gotError(false);
  Sim sim(&ctx, options, TDY_FULL_BUILD);
  std::string reason;
  try {
    test.body(sim);
    sim.ref->check_end();
    sim.dma->check_end();
    if (ctx.gotError()) reason = "RTL assertion failed";
  } catch (const TestFail &e) {
    reason = e.what();
  }
  if (sim.assert_failures) {
    std::string asserts = strf("%llu RTL assertion failures", (unsigned long long)sim.assert_failures);
    reason = reason.empty() ? asserts : reason + ", " + asserts;
  }
  if (reason.empty() && sim.errors) reason = strf("%llu check(s) failed", (unsigned long long)sim.errors);
  write_coverage(ctx, test, several);
  if (reason.empty()) {
    printf("PASS %s at cycle %llu (%llu R beats, %llu B, %llu TLPs checked)\n", test.name, (unsigned long long)sim.cycle,
           (unsigned long long)sim.ref->checked_r, (unsigned long long)sim.ref->checked_b,
           (unsigned long long)sim.ref->checked_tlps);
    return true;
  }
  printf("FAIL %s at cycle %llu: %s\n", test.name, (unsigned long long)sim.cycle, reason.c_str());
  return false;
}

int main(int argc, char **argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  ctx->fatalOnError(false);

  Options options;
  options.seed = std::stoull(plusarg(*ctx, "seed", "1"));
  options.trace_file = plusarg(*ctx, "trace", "");
  options.max_cycles = std::stoull(plusarg(*ctx, "maxcycles", "3000000"));
  options.assert_continue = plusarg(*ctx, "assert_continue", "0") != "0";
  options.verbose = plusarg(*ctx, "verbose", "0") != "0";
  options.updatefc_cycles = uint32_t(std::stoul(plusarg(*ctx, "updatefc", "0")));
  std::string names = plusarg(*ctx, "test", "");
  if (names.empty() || names == "list") {
    for (const TestEntry &t : tests()) printf("%s\n", t.name);
    return names.empty() ? 1 : 0;
  }

  std::vector<const TestEntry *> selected;
  std::stringstream stream(names);
  std::string name;
  while (std::getline(stream, name, ',')) {
    bool found = false;
    for (const TestEntry &t : tests())
      if (name == "all" || name == t.name) {
        selected.push_back(&t);
        found = true;
      }
    if (!found) {
      printf("unknown test %s\n", name.c_str());
      printf("0 passed, 1 failed\n");
      return 1;
    }
  }

  if (!options.trace_file.empty()) fclose(fopen(options.trace_file.c_str(), "w"));
  int passed = 0, failed = 0;
  for (const TestEntry *t : selected) {
    if (run_one(*ctx, *t, options, selected.size() > 1))
      passed++;
    else
      failed++;
  }
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
