// Tracking-loop processor testbench harness

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "cg_model.h"
#include "cg_tlp_model.h"

class VerilatedContext;
class Vtb_tlp;

namespace tlp_tb {

// Raised by the watchdog and by a stalled unit
struct Timeout : std::runtime_error {
  using std::runtime_error::runtime_error;
};

// Throughput and latency seen since the last clear_stats()
struct Stats {
  uint64_t accepted = 0;
  uint64_t results = 0;
  uint64_t max_interval = 0;
  uint64_t intervals = 0;
  uint64_t max_latency = 0;
  uint64_t latency_sum = 0;
  uint64_t max_in_flight = 0;
};

class Bench {
 public:
  Bench(const std::string &name, uint64_t seed, uint64_t max_cycles, int argc, char **argv);
  ~Bench();
  Bench(const Bench &) = delete;
  Bench &operator=(const Bench &) = delete;

  // Reset of the unit; in-flight dumps and a pending access are dropped
  void reset(int cycles = 8);
  void reset_at(uint64_t delay, int cycles = 8);
  bool in_reset() const { return in_reset_; }

  // Clock
  void tick();
  void run(uint64_t cycles);
  void wait_until(const std::function<bool()> &done, const char *what);
  void drain(uint64_t quiet = 600);

  // Register bus, checked against the model; false means error
  bool write(uint32_t addr, uint32_t data);
  bool read(uint32_t addr, uint32_t &data);
  void write_coef(int channel, int bank, int set, int k, cg::CoefWord word);

  // Start an access without waiting; wait_access() returns false on error
  void start_access(bool write, uint32_t addr, uint32_t wdata);
  bool access_busy() const { return op_.active && !op_.done; }
  bool wait_access(uint32_t &rdata);

  // Queue one dump; the model processes it now because results come back
  // in the order the dumps are queued
  cg::TlpResult send(const cg::DumpRecord &dump);

  // Traffic knobs
  double gap_probability = 0;  // chance of idle cycles before a dump
  int max_gap = 4;
  double ready_probability = 1;  // chance that result_ready is high
  bool spacing = true;           // hold a dump while its channel is in flight
  bool check_reset_ports = false;  // every port idle while rst_n is low

  // A (channel, bank) pair that a queued or unfinished dump still reads
  bool bank_in_use(int channel, int bank) const;

  // Banks held by the channels, as the engines report them; set between accesses
  std::array<std::array<bool, cg::kCoefBanks>, cg::kNumChannels> hold{};

  // Busy state of a bank as the unit sees it in this cycle: held, or a dump
  // emitted in an earlier cycle whose result has not left
  bool bank_busy(int channel, int bank) const;

  // COEF_STATUS offset and the channel of a coefficient address, -1 outside
  static constexpr uint32_t kCoefStatus = 0x80;
  static int coef_channel(uint32_t addr);
  size_t pending() const { return queue_.size() + expected_.size(); }

  const Stats &stats() const { return stats_; }
  void clear_stats();

  cg::TlpModel &model() { return model_; }
  std::mt19937_64 &rng() { return rng_; }
  uint64_t random() { return rng_(); }
  uint64_t cycle() const { return cycle_; }
  int errors() const { return errors_; }
  uint64_t results_checked() const { return results_checked_; }
  void error(const char *format, ...);
  void progress(const char *format, ...);
  const std::string &name() const { return name_; }

 private:
  struct Pending {
    cg::DumpRecord dump;
    cg::TlpResult result;
  };
  struct Expected {
    cg::TlpResult result;
    cg::DumpRecord dump;
    uint64_t accepted = 0;
    bool seen = false;
  };
  struct RegOp {
    bool active = false;
    bool write = false;
    uint32_t addr = 0;
    uint32_t wdata = 0;
    bool done = false;
    bool error = false;
    uint32_t rdata = 0;
    bool aborted = false;
    bool driven = false;
    bool busy = false;
    uint32_t status = 0;
  };

  void drive_dump();
  void drive_result_ready();
  void drive_reg();
  void sample_outputs();
  void check_reset_outputs();
  bool channel_busy(int channel) const;
  cg::TlpResult read_result() const;
  cg::LoopInfo read_info() const;
  void compare(const cg::TlpResult &got, const Expected &want);

  std::string name_;
  uint64_t max_cycles_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_tlp> top_;
  cg::TlpModel model_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  uint64_t last_progress_ = 0;
  uint64_t limit_ = 0;
  int errors_ = 0;
  int max_reports_ = 0;
  uint64_t results_checked_ = 0;

  // Dump driver
  std::deque<Pending> queue_;
  bool presenting_ = false;
  uint64_t presented_at_ = 0;
  int gap_left_ = 0;
  bool continuous_ = false;
  uint64_t last_accept_ = 0;

  // Result sink
  std::deque<Expected> expected_;
  bool result_held_ = false;
  cg::TlpResult last_result_;

  // Register driver
  RegOp op_;
  int reg_gap_ = 0;

  // Reset
  bool in_reset_ = false;
  int reset_cycles_ = 0;
  int reset_elapsed_ = 0;
  bool reset_armed_ = false;
  uint64_t reset_delay_ = 0;
  int reset_length_ = 0;
  void enter_reset(int cycles);

  Stats stats_;
};

// One test of the suite
struct TestCase {
  const char *name;
  uint64_t seed;
  uint64_t max_cycles;
  int order;
  void (*body)(Bench &);
};

std::vector<TestCase> &test_registry();

struct Register {
  explicit Register(const TestCase &test) { test_registry().push_back(test); }
};

}  // namespace tlp_tb
