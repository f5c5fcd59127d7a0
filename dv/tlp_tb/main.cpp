// Tracking-loop processor testbench runner

#include <algorithm>
#include <chrono>
#include <cinttypes>
#include <cstdio>
#include <cstring>
#include <exception>
#include <string>
#include <vector>

#include "bench.h"

using tlp_tb::Bench;
using tlp_tb::TestCase;

int main(int argc, char **argv) {
  std::vector<TestCase> tests = tlp_tb::test_registry();
  std::sort(tests.begin(), tests.end(), [](const TestCase &a, const TestCase &b) { return a.order < b.order; });

  // Select tests by name; plusargs go to Verilator
  std::vector<std::string> selected;
  for (int i = 1; i < argc; ++i) {
    if (std::strcmp(argv[i], "--list") == 0) {
      for (const auto &test : tests) std::printf("%s\n", test.name);
      return 0;
    }
    if (argv[i][0] != '+') selected.push_back(argv[i]);
  }
  for (const auto &name : selected) {
    if (std::none_of(tests.begin(), tests.end(), [&](const TestCase &t) { return name == t.name; })) {
      std::printf("unknown test %s\n", name.c_str());
      std::printf("0 passed, 1 failed\n");
      return 1;
    }
  }

  int passed = 0;
  int failed = 0;
  uint64_t total_cycles = 0;
  double total_seconds = 0;
  for (const auto &test : tests) {
    if (!selected.empty() && std::find(selected.begin(), selected.end(), test.name) == selected.end()) continue;
    std::printf("[%s] start, seed %" PRIu64 "\n", test.name, test.seed);
    std::fflush(stdout);
    const auto start = std::chrono::steady_clock::now();
    bool ok = false;
    uint64_t cycles = 0;
    uint64_t results = 0;
    try {
      Bench bench(test.name, test.seed, test.max_cycles, argc, argv);
      try {
        bench.reset();
        test.body(bench);
        ok = bench.errors() == 0;
      } catch (const std::exception &error) {
        std::printf("[%s] stopped: %s\n", test.name, error.what());
      }
      cycles = bench.cycle();
      results = bench.results_checked();
      if (bench.errors() > 0) std::printf("[%s] %d errors\n", test.name, bench.errors());
    } catch (const std::exception &error) {
      std::printf("[%s] exception: %s\n", test.name, error.what());
    }
    const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
    total_cycles += cycles;
    total_seconds += seconds;
    std::printf("[%s] %s, %" PRIu64 " results checked in %" PRIu64 " cycles, %.1f s, %.0f cycles/s\n", test.name,
                ok ? "PASS" : "FAIL", results, cycles, seconds, seconds > 0 ? cycles / seconds : 0.0);
    std::fflush(stdout);
    (ok ? passed : failed)++;
  }
  if (total_seconds > 0) {
    std::printf("simulation speed %.0f cycles/s over %" PRIu64 " cycles\n", total_cycles / total_seconds,
                total_cycles);
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 && passed > 0 ? 0 : 1;
}
