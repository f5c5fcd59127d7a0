// Front end and timebase bench

#include <algorithm>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <optional>
#include <random>
#include <string>
#include <vector>

#include "Vtb_time.h"
#include "verilated.h"

namespace {

int g_argc = 0;
char **g_argv = nullptr;

constexpr uint64_t kTicksPerCore = 8;
constexpr uint64_t kTicksPerAdc = 80;
constexpr uint64_t kPortLatency = 51;  // L
constexpr uint64_t kPpsLead = 6;       // D
constexpr uint64_t kInterval = 10;
constexpr uint64_t kPpsExtra = kPpsLead * kInterval - kPortLatency;
constexpr uint64_t kPopToStrobe = 28;
constexpr uint32_t kCycleMax = 15;

// Timebase registers
constexpr uint32_t kSampleLo = 0x100;
constexpr uint32_t kPpsCtrl = 0x12C;
constexpr uint32_t kPpsNextLo = 0x130;
constexpr uint32_t kPpsNextHi = 0x134;
constexpr uint32_t kPpsPeriod = 0x138;
constexpr uint32_t kPpsWidth = 0x13C;
constexpr uint32_t kEventCtrl = 0x140;
constexpr uint32_t kEventSampleLo[2] = {0x144, 0x150};
constexpr uint32_t kEventSampleHi[2] = {0x148, 0x154};
constexpr uint32_t kEventInfo[2] = {0x14C, 0x158};
constexpr uint32_t kPpsStatus = 0x15C;
constexpr uint32_t kPpsInvalidLo = 0x160;
constexpr uint32_t kPpsInvalidHi = 0x164;
constexpr uint32_t kStatusInvalid = 1;
constexpr uint32_t kStatusSkipped = 2;

struct Published {
  int input = 0;
  uint64_t cycle = 0;
  uint64_t sample = 0;
  uint32_t p = 0;
  bool valid = false;
};

struct Stamp {
  uint64_t sample = 0;
  uint32_t p = kCycleMax;
  bool valid = false;
};

class Bench {
 public:
  Bench(uint32_t seed, int phase) : rng_(seed), phase_(phase) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(g_argc, g_argv);
    top_ = std::make_unique<Vtb_time>(context_.get());
    top_->clk_adc = 0;
    top_->clk_core = 0;
    top_->rst_adc_n = 1;
    top_->rst_core_n = 1;
    top_->adc_i = 0;
    top_->adc_q = 0;
    top_->event_in = 0;
    top_->reg_valid = 0;
    top_->reg_write = 0;
    top_->reg_addr = 0;
    top_->reg_wdata = 0;
    top_->eval();

    // Assert the resets with a falling edge, then clock both domains twice
    // with the assertions off, as a reset held since power-up would
    top_->rst_adc_n = 0;
    top_->rst_core_n = 0;
    top_->eval();
    context_->assertOn(false);
    for (int edge = 0; edge < 4; ++edge) {
      top_->clk_core = edge % 2 == 0;
      top_->clk_adc = edge % 2 == 0;
      top_->eval();
    }
    context_->assertOn(true);
  }

  std::mt19937 &rng() { return rng_; }
  uint64_t cycle() const { return cycle_; }
  int failures() const { return failures_; }

  void check(bool ok, const char *format, ...) {
    if (ok) return;
    ++failures_;
    if (failures_ > 20) return;
    va_list args;
    va_start(args, format);
    std::printf("  FAIL cycle %llu: ", static_cast<unsigned long long>(cycle_));
    std::vprintf(format, args);
    std::printf("\n");
    va_end(args);
  }

  // One core cycle; the outputs then show their values in the new cycle
  void step() {
    const uint64_t end = tick_ + kTicksPerCore;
    while (tick_ < end) {
      const uint64_t t = ++tick_;
      const bool core_rise = t % kTicksPerCore == 0;
      const bool core_fall = t % kTicksPerCore == kTicksPerCore / 2;
      const bool adc_rise = t % kTicksPerAdc == static_cast<uint64_t>(phase_);
      const bool adc_fall = t % kTicksPerAdc == (static_cast<uint64_t>(phase_) + kTicksPerAdc / 2) % kTicksPerAdc;
      if (!core_rise && !core_fall && !adc_rise && !adc_fall) continue;
      if (core_rise) top_->clk_core = 1;
      if (core_fall) top_->clk_core = 0;
      if (adc_rise) top_->clk_adc = 1;
      if (adc_fall) top_->clk_adc = 0;
      if (adc_rise) adc_time_[adc_id_] = static_cast<double>(t) / kTicksPerCore;
      top_->eval();
      if (adc_rise) {
        ++adc_id_;
        top_->adc_i = adc_id_ & 0xFF;
        top_->adc_q = (adc_id_ >> 8) & 0xFF;
        top_->eval();
      }
      if (core_rise) {
        ++cycle_;
        context_->time(cycle_);
        observe();
      }
    }
  }

  void run(uint64_t cycles) {
    for (uint64_t n = 0; n < cycles; ++n) step();
  }

  void run_until_strobe() {
    const uint64_t limit = cycle_ + 2000;
    do {
      step();
      if (cycle_ > limit) {
        check(false, "no strobe");
        return;
      }
    } while (!top_->strobe_valid);
  }

  uint32_t access(bool write, uint32_t addr, uint32_t data, bool *error = nullptr) {
    top_->reg_valid = 1;
    top_->reg_write = write;
    top_->reg_addr = addr;
    top_->reg_wdata = data;
    top_->eval();
    for (int n = 0; n < 100; ++n) {
      step();
      if (!top_->reg_ready) continue;
      const uint32_t rdata = top_->reg_rdata;
      if (error) *error = top_->reg_error;
      step();
      top_->reg_valid = 0;
      top_->eval();
      return rdata;
    }
    check(false, "register 0x%03x not answered", addr);
    top_->reg_valid = 0;
    return 0;
  }

  // Resets of either domain; a core reset restarts the strobe numbering
  void adc_reset(bool asserted) {
    top_->rst_adc_n = !asserted;
    top_->eval();
  }

  void core_reset(bool asserted) {
    top_->rst_core_n = !asserted;
    top_->eval();
    if (asserted) {
      strobe_cycle_.clear();
      strobe_time_.clear();
      pops_.clear();
      driven_[0].clear();
      driven_[1].clear();
    }
  }

  void power_on() {
    run(20);
    core_reset(false);
    run(rng_() % 30);
    adc_reset(false);
    run(300);
  }

  // A rise of one input in the current cycle, held three cycles
  void mark(int input) {
    top_->event_in |= 1u << input;
    top_->eval();
    driven_[input].push_back(cycle_);
    run(3);
    top_->event_in &= ~(1u << input);
    top_->eval();
    run(3);
  }

  // Stamp of a mark in cycle c by the rule of the specification
  Stamp expected_stamp(uint64_t c) const {
    Stamp stamp;
    const uint64_t look = c + kPortLatency;
    for (const auto &[index, at] : strobe_cycle_) {
      if (at > look) break;
      stamp.sample = index;
      stamp.p = static_cast<uint32_t>(std::min<uint64_t>(kCycleMax, look - at));
    }
    stamp.valid = stamp.p < kInterval;
    return stamp;
  }

  // Compare the published marks with the rule and with the ADC port
  void check_marks(int &valid, int &invalid) {
    for (const Published &mark : published_) {
      std::deque<uint64_t> &driven = driven_[mark.input];
      check(!driven.empty(), "mark on input %d that was not driven", mark.input);
      if (driven.empty()) continue;
      const uint64_t c = driven.front();
      driven.pop_front();
      check(mark.cycle == c + kPortLatency + 1, "mark of cycle %llu published in cycle %llu",
            static_cast<unsigned long long>(c), static_cast<unsigned long long>(mark.cycle));
      const Stamp want = expected_stamp(c);
      check(mark.sample == want.sample && mark.p == want.p && mark.valid == want.valid,
            "mark of cycle %llu stamped (%llu, %u, %d), expected (%llu, %u, %d)", static_cast<unsigned long long>(c),
            static_cast<unsigned long long>(mark.sample), mark.p, mark.valid,
            static_cast<unsigned long long>(want.sample), want.p, want.valid);
      if (mark.valid) {
        ++valid;
        const double t = strobe_time_.at(mark.sample);
        const double at = static_cast<double>(c) - mark.p;
        check(t >= at && t < at + 1, "valid mark of cycle %llu names a sample taken at %.3f", 
              static_cast<unsigned long long>(c), t);
      } else {
        ++invalid;
        for (const auto &[index, t] : strobe_time_) {
          check(!(t > static_cast<double>(c) - 9 && t <= static_cast<double>(c) - 1),
                "mark of cycle %llu invalid although sample %llu, taken at %.3f, reached its strobe",
                static_cast<unsigned long long>(c), static_cast<unsigned long long>(index), t);
        }
      }
    }
    published_.clear();
  }

  // Every strobe against the ADC edge of its sample
  void check_latency(double &low, double &high) {
    for (const auto &[index, at] : strobe_cycle_) {
      const double delay = static_cast<double>(at) - strobe_time_.at(index);
      low = std::min(low, delay);
      high = std::max(high, delay);
      check(delay > kPortLatency - 1.0 && delay <= kPortLatency, "sample %llu reached its strobe %.3f cycles after the port",
            static_cast<unsigned long long>(index), delay);
    }
  }

  const std::map<uint64_t, uint64_t> &strobe_cycle() const { return strobe_cycle_; }
  const std::map<uint64_t, double> &strobe_time() const { return strobe_time_; }
  std::vector<uint64_t> &pps_rises() { return pps_rises_; }
  uint64_t last_strobe() const { return strobe_cycle_.empty() ? 0 : strobe_cycle_.rbegin()->first; }

 private:
  // Follow each popped sample to its strobe, and log pps_out and the marks
  void observe() {
    if (top_->pop) pops_.emplace_back(cycle_, top_->pop_id);
    if (top_->strobe_valid) {
      const bool paired = !pops_.empty() && pops_.front().first + kPopToStrobe == cycle_;
      check(paired, "strobe %llu without its pop", static_cast<unsigned long long>(top_->strobe_index));
      if (paired) {
        strobe_cycle_[top_->strobe_index] = cycle_;
        strobe_time_[top_->strobe_index] = adc_time_.at(pops_.front().second);
        pops_.pop_front();
      }
    }
    if (top_->pps_out && !pps_level_) pps_rises_.push_back(cycle_);
    pps_level_ = top_->pps_out;
    for (int input = 0; input < 2; ++input) {
      if (!((top_->mark_valid >> input) & 1)) continue;
      Published mark;
      mark.input = input;
      mark.cycle = cycle_;
      mark.sample = (static_cast<uint64_t>(top_->mark_sample[2 * input + 1]) << 32) | top_->mark_sample[2 * input];
      mark.p = (top_->mark_cycle >> (4 * input)) & 15;
      mark.valid = (top_->mark_ok >> input) & 1;
      published_.push_back(mark);
    }
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_time> top_;
  std::mt19937 rng_;
  int phase_ = 0;
  uint64_t tick_ = 0;
  uint64_t cycle_ = 0;
  uint16_t adc_id_ = 0;
  int failures_ = 0;
  std::map<uint16_t, double> adc_time_;
  std::deque<std::pair<uint64_t, uint16_t>> pops_;
  std::map<uint64_t, uint64_t> strobe_cycle_;
  std::map<uint64_t, double> strobe_time_;
  std::vector<uint64_t> pps_rises_;
  bool pps_level_ = false;
  std::deque<uint64_t> driven_[2];
  std::vector<Published> published_;
};

// Strobes against the ADC port at every eighth of a core cycle, across resets
int test_latency(uint32_t seed) {
  int failures = 0;
  double low = 1e9;
  double high = -1e9;
  for (int phase = 0; phase < static_cast<int>(kTicksPerAdc); phase += 3) {
    Bench bench(seed + phase, phase);
    bench.power_on();
    for (int round = 0; round < 6; ++round) {
      bench.run(200 + bench.rng()() % 200);
      if (round == 3) {
        bench.check_latency(low, high);
        bench.core_reset(true);
        bench.run(5 + bench.rng()() % 40);
        bench.core_reset(false);
      } else {
        bench.adc_reset(true);
        bench.run(1 + bench.rng()() % 60);
        bench.adc_reset(false);
      }
    }
    bench.run(400);
    bench.check_latency(low, high);
    failures += bench.failures();
  }
  std::printf("latency: strobes %.3f to %.3f core cycles after the ADC edge of their sample, L = %llu\n", low, high,
              static_cast<unsigned long long>(kPortLatency));
  return failures;
}

// Marks at random cycles around ADC resets of 1 to 40 ADC cycles and core resets
int test_marks(uint32_t seed) {
  Bench bench(seed, static_cast<int>(seed * 37 % kTicksPerAdc));
  bench.power_on();
  bench.access(true, kEventCtrl, 3);
  int valid = 0;
  int invalid = 0;
  for (int round = 0; round < 600; ++round) {
    bench.run(bench.rng()() % 40);
    const uint32_t draw = bench.rng()() % 16;
    if (draw == 0) {
      bench.adc_reset(true);
      const uint64_t end = bench.cycle() + (1 + bench.rng()() % 40) * 10;
      while (bench.cycle() < end) {
        bench.mark(bench.rng()() % 2);
        bench.run(bench.rng()() % 40);
      }
      bench.adc_reset(false);
    } else if (draw == 1 && round % 100 == 1) {
      bench.run(kPortLatency + 10);
      bench.check_marks(valid, invalid);
      bench.core_reset(true);
      bench.run(10 + bench.rng()() % 20);
      bench.core_reset(false);
      bench.run(6);
      bench.access(true, kEventCtrl, 3);
    } else {
      bench.mark(bench.rng()() % 2);
    }
    if (round % 100 == 99) {
      bench.run(kPortLatency + 10);
      bench.check_marks(valid, invalid);
      std::printf("marks: round %d, %d valid and %d invalid so far\n", round + 1, valid, invalid);
    }
  }

  // Read one stamp back through the registers
  bench.run_until_strobe();
  const uint64_t c = bench.cycle();
  bench.mark(1);
  bench.run(kPortLatency + 5);
  const uint32_t low = bench.access(false, kEventSampleLo[1], 0);
  const uint32_t high = bench.access(false, kEventSampleHi[1], 0);
  const uint32_t info = bench.access(false, kEventInfo[1], 0);
  const Stamp want = bench.expected_stamp(c);
  bench.check(((static_cast<uint64_t>(high) << 32) | low) == want.sample && (info & 15) == want.p &&
                  ((info >> 4) & 1) == want.valid,
              "EVENT1 registers read (%u:%u, 0x%x), expected sample %llu, p %u, valid %d", high, low, info,
              static_cast<unsigned long long>(want.sample), want.p, want.valid);
  bench.check_marks(valid, invalid);
  std::printf("marks: %d valid and %d invalid in all\n", valid, invalid);
  bench.check(valid > 300 && invalid > 100, "too few marks of one kind");
  return bench.failures();
}

// Pulses every 13 samples across ADC resets, with their status
int test_pps(uint32_t seed) {
  Bench bench(seed, static_cast<int>(seed * 53 % kTicksPerAdc));
  bench.power_on();
  const uint32_t phase = bench.rng()() % 16;
  const uint64_t first = bench.access(false, kSampleLo, 0) + 64;
  bench.access(true, kPpsNextLo, static_cast<uint32_t>(first));
  bench.access(true, kPpsNextHi, 0);
  bench.access(true, kPpsPeriod, 13);
  bench.access(true, kPpsWidth, 3);
  bench.access(true, kPpsCtrl, 1 | (phase << 4));
  std::printf("pps: first pulse at sample %llu, phase %u\n", static_cast<unsigned long long>(first), phase);

  int continuous = 0;
  int broken = 0;
  for (int round = 0; round < 40; ++round) {
    bench.run(100 + bench.rng()() % 300);
    bench.adc_reset(true);
    bench.run(1 + bench.rng()() % 400);
    bench.adc_reset(false);
    bench.run(300);

    // Read the status just after a strobe, so no flag can change under the reads
    bench.run_until_strobe();
    const uint64_t seen = bench.last_strobe();
    const uint32_t status = bench.access(false, kPpsStatus, 0);
    const uint32_t low = bench.access(false, kPpsInvalidLo, 0);
    const uint32_t high = bench.access(false, kPpsInvalidHi, 0);
    uint64_t last_invalid = 0;
    bool any_invalid = false;
    const auto &at = bench.strobe_cycle();
    for (uint64_t sample = first; sample <= seen; sample += 13) {
      if (!at.count(sample) || !at.count(sample - kPpsLead)) continue;
      if (at.at(sample) - at.at(sample - kPpsLead) != kPpsLead * kInterval) {
        any_invalid = true;
        last_invalid = sample;
      }
    }
    bench.check((status & kStatusInvalid) == (any_invalid ? kStatusInvalid : 0u), "PPS_STATUS 0x%x", status);
    bench.check(((static_cast<uint64_t>(high) << 32) | low) == last_invalid, "PPS_INVALID %u:%u, expected %llu", high,
                low, static_cast<unsigned long long>(last_invalid));
  }
  bench.access(true, kPpsCtrl, 0);
  bench.run(100);

  // Each rise against the strobe that started it and against the ADC port
  const auto &at = bench.strobe_cycle();
  const auto &port = bench.strobe_time();
  size_t rise = 0;
  for (uint64_t sample = first; at.count(sample) && rise < bench.pps_rises().size(); sample += 13, ++rise) {
    const uint64_t start = at.at(sample - kPpsLead);
    bench.check(bench.pps_rises()[rise] == start + 1 + kPpsExtra + phase, "pulse of sample %llu rose in cycle %llu",
                static_cast<unsigned long long>(sample), static_cast<unsigned long long>(bench.pps_rises()[rise]));
    if (at.at(sample) - start != kPpsLead * kInterval) {
      ++broken;
      continue;
    }
    ++continuous;
    const double reference = static_cast<double>(bench.pps_rises()[rise]) - 1 - phase;
    bench.check(reference == static_cast<double>(at.at(sample) - kPortLatency), "pulse of sample %llu off R(n)",
                static_cast<unsigned long long>(sample));
    bench.check(port.at(sample) >= reference && port.at(sample) < reference + 1,
                "pulse of sample %llu rose for a port time of %.3f, the sample was taken at %.3f",
                static_cast<unsigned long long>(sample), reference, port.at(sample));
  }
  std::printf("pps: %d pulses with their strobes in step, %d across a gap, %zu rises\n", continuous, broken,
              bench.pps_rises().size());
  bench.check(continuous > 20 && broken > 5, "too few pulses of one kind");

  // Clear the flags
  bench.access(true, kPpsStatus, kStatusInvalid);
  bench.check(bench.access(false, kPpsStatus, 0) == 0, "PPS_STATUS not cleared");
  return bench.failures();
}

// The lead rule: skips at and near the lead, and overlapping starts
int test_lead(uint32_t seed) {
  Bench bench(seed, static_cast<int>(seed * 11 % kTicksPerAdc));

  // Enable with the reset PPS_NEXT before the first strobe
  bench.run(20);
  bench.core_reset(false);
  bench.run(10);
  bench.access(true, kPpsCtrl, 1);
  bench.adc_reset(false);
  bench.run(400);
  bench.check(bench.access(false, kPpsStatus, 0) == kStatusSkipped, "reset PPS_NEXT not skipped");
  bench.check(bench.access(false, kPpsCtrl, 0) == 0, "single skipped pulse left the enable set");
  bench.check(bench.access(false, kPpsNextLo, 0) == 0, "PPS_NEXT moved with a period of 0");
  bench.check(bench.pps_rises().empty(), "pulse for a skipped sample");
  bench.access(true, kPpsStatus, kStatusSkipped);
  bench.check(bench.access(false, kPpsStatus, 0) == 0, "skipped flag not cleared");
  std::printf("lead: reset PPS_NEXT skipped\n");

  // PPS_NEXT at D - 1, D and D + 1 samples beyond the next strobe
  for (uint64_t ahead = kPpsLead - 1; ahead <= kPpsLead + 1; ++ahead) {
    const uint32_t phase = bench.rng()() % 16;
    bench.pps_rises().clear();
    bench.run_until_strobe();
    const uint64_t next = bench.last_strobe() + 1;
    bench.access(true, kPpsNextLo, static_cast<uint32_t>(next + ahead));
    bench.access(true, kPpsCtrl, 1 | (phase << 4));
    bench.run(200);
    const uint32_t status = bench.access(false, kPpsStatus, 0);
    if (ahead < kPpsLead) {
      bench.check(status == kStatusSkipped && bench.pps_rises().empty(), "PPS_NEXT %llu ahead: status 0x%x, %zu rises",
                  static_cast<unsigned long long>(ahead), status, bench.pps_rises().size());
    } else {
      const uint64_t start = bench.strobe_cycle().at(next + ahead - kPpsLead);
      bench.check(status == 0 && bench.pps_rises().size() == 1 &&
                      bench.pps_rises()[0] == start + 1 + kPpsExtra + phase,
                  "PPS_NEXT %llu ahead: status 0x%x, %zu rises", static_cast<unsigned long long>(ahead), status,
                  bench.pps_rises().size());
    }
    bench.access(true, kPpsStatus, kStatusSkipped);
    std::printf("lead: PPS_NEXT %llu samples ahead, status 0x%x, %zu rises\n", static_cast<unsigned long long>(ahead),
                status, bench.pps_rises().size());
  }

  // A period of 1 with the longest delay overlaps the starts
  bench.pps_rises().clear();
  bench.access(true, kPpsWidth, 1);
  bench.access(true, kPpsPeriod, 1);
  bench.run_until_strobe();
  const uint64_t first = bench.last_strobe() + 1 + kPpsLead;
  bench.access(true, kPpsNextLo, static_cast<uint32_t>(first));
  bench.access(true, kPpsCtrl, 1 | (15 << 4));
  bench.run(300);
  bench.access(true, kPpsCtrl, 0);
  bench.run(100);
  size_t rise = 0;
  for (uint64_t sample = first; rise < bench.pps_rises().size(); ++sample, ++rise) {
    const uint64_t start = bench.strobe_cycle().at(sample - kPpsLead);
    bench.check(bench.pps_rises()[rise] == start + 1 + kPpsExtra + 15, "pulse of sample %llu rose in cycle %llu",
                static_cast<unsigned long long>(sample), static_cast<unsigned long long>(bench.pps_rises()[rise]));
  }
  std::printf("lead: %zu overlapping pulses with a period of one sample\n", bench.pps_rises().size());
  bench.check(bench.pps_rises().size() > 25, "too few pulses with a period of one sample");
  return bench.failures();
}

}  // namespace

int main(int argc, char **argv) {
  g_argc = argc;
  g_argv = argv;
  std::vector<const char *> args;
  for (int n = 1; n < argc; ++n) {
    if (argv[n][0] != '+') args.push_back(argv[n]);
  }
  const std::map<std::string, std::function<int(uint32_t)>> tests = {
      {"latency", test_latency}, {"marks", test_marks}, {"pps", test_pps}, {"lead", test_lead}};
  if (!args.empty() && std::strcmp(args[0], "--list") == 0) {
    for (const auto &[name, test] : tests) std::printf("%s\n", name.c_str());
    return 0;
  }
  if (args.empty() || !tests.count(args[0])) {
    std::fprintf(stderr, "usage: Vtb_time --list | test [seed]\n");
    return 2;
  }
  const uint32_t seed = args.size() > 1 ? static_cast<uint32_t>(std::atoi(args[1])) : 1;
  std::printf("time_tb: %s, seed %u\n", args[0], seed);
  const int failures = tests.at(args[0])(seed);
  std::printf("time_tb: %s %s with %d failures\n", args[0], failures ? "failed" : "passed", failures);
  std::printf("%d passed, %d failed\n", failures ? 0 : 1, failures ? 1 : 0);
  return failures ? 1 : 0;
}
