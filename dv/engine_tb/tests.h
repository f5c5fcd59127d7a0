// Engine testbench test registry

#pragma once

#include <cstdint>
#include <vector>

#include "bench.h"

namespace engine_tb {

struct TestCase {
  int order;
  const char *name;
  uint64_t seed;
  uint64_t max_cycles;
  void (*body)(Bench &);
};

std::vector<TestCase> &test_registry();

struct TestRegistration {
  explicit TestRegistration(const TestCase &test) { test_registry().push_back(test); }
};

#define ENGINE_TEST(order, name, seed, max_cycles)                                   \
  static void test_##name(Bench &bench);                                             \
  static const TestRegistration registration_##name({order, #name, seed, max_cycles, \
                                                     test_##name});                  \
  static void test_##name(Bench &bench)

// Shared stimulus helpers
struct Channel {
  int slot = 0;
  cg::Settings settings;
  Handoff handoff;
};

cg::Settings random_settings(Bench &bench, int code_ms, int overlay_len);
Handoff random_handoff(Bench &bench, const cg::Settings &settings, uint32_t apply);
void start_channel(Bench &bench, const Channel &channel, bool load);
cg::UpdateRecord random_update(Bench &bench, const cg::DumpRecord &dump);
cg::UpdateRecord hold_update(const cg::DumpRecord &dump, uint32_t apply);
uint32_t fast_code_freq(Bench &bench);

}  // namespace engine_tb
