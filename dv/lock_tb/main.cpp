// Lock estimator testbench

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_lock.h"
#include "cg_loop_model.h"
#include "verilated.h"

#include "../cover/coverage_file.h"

namespace {

constexpr int kStallLimit = 20000;

int passed = 0;
int failed = 0;

void check(bool ok, const char *what) {
  if (ok) {
    ++passed;
  } else {
    ++failed;
    std::printf("    FAIL: %s\n", what);
  }
}

// One dump as the TLP hands it on
struct Dump {
  cg::TlpResult tlp;
  cg::LoopInfo info;
};

struct Expected {
  cg::LockResult result;
  uint32_t tag = 0;
};

class Bench {
 public:
  Bench(uint64_t seed, int argc, char **argv) : rng_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    context_->randReset(2);
    context_->randSeed(static_cast<int>(seed));
    top_ = std::make_unique<Vtb_lock>(context_.get());
    reset();
  }

  ~Bench() {
    top_->final();
    cg_cover::write(*context_);
  }

  // Hold the core reset for a few cycles and clear the model with it
  void reset() {
    top_->rst_n = 0;
    top_->in_valid = 0;
    offer_taken_ = false;
    top_->out_ready = 0;
    for (int c = 0; c < 4; ++c) tick();
    top_->rst_n = 1;
    model_.reset();
    expected_.clear();
    pending_.clear();
  }

  void set_config(const cg::LockConfig &cfg) { cfg_ = cfg; }
  void set_rates(int offer_percent, int ready_percent) {
    offer_percent_ = offer_percent;
    ready_percent_ = ready_percent;
  }
  void push(const Dump &dump) { pending_.push_back(dump); }

  // Run until every pending dump has come back, false on a stall
  bool drain() {
    int idle = 0;
    while (!pending_.empty() || !expected_.empty()) {
      const uint64_t before = results_ + taken_;
      tick();
      idle = results_ + taken_ == before ? idle + 1 : 0;
      if (idle > kStallLimit) {
        std::printf("    no progress for %d cycles, %zu dumps waiting, %zu results owed\n", kStallLimit,
                    pending_.size(), expected_.size());
        return false;
      }
    }
    return true;
  }

  // Run a number of cycles with the current traffic
  void run(int cycles) {
    for (int c = 0; c < cycles; ++c) tick();
  }

  // Drop the reset for one cycle in the middle of traffic
  void pulse_reset() {
    top_->rst_n = 0;
    tick();
    top_->rst_n = 1;
    model_.reset();
    dropped_ += expected_.size();
    expected_.clear();
  }

  uint64_t results() const { return results_; }
  uint64_t mismatches() const { return mismatches_; }
  uint64_t dropped() const { return dropped_; }
  uint64_t cn0_values() const { return cn0_values_; }
  uint64_t cycles() const { return cycles_; }
  int cn0_low() const { return cn0_low_; }
  int cn0_high() const { return cn0_high_; }
  uint64_t cn0_full() const { return cn0_full_; }
  uint64_t no_value() const { return no_value_; }
  uint64_t unexpected() const { return unexpected_; }
  bool ready() const { return top_->in_ready; }
  void clear_counts() {
    results_ = mismatches_ = dropped_ = cn0_values_ = cn0_full_ = no_value_ = unexpected_ = 0;
    cn0_low_ = 255;
    cn0_high_ = 0;
  }

 private:
  void tick() {
    drive();
    top_->clk = 0;
    top_->eval();
    context_->timeInc(1);

    // Sample both handshakes before the edge
    const bool take = top_->in_valid && top_->in_ready;
    const bool give = top_->out_valid && top_->out_ready;
    if (give) compare();
    if (take) accept();

    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    ++cycles_;
  }

  // Offer the next dump and the output ready, each at its own rate
  void drive() {
    top_->cfg_cn0_ms = cfg_.cn0_ms;
    top_->cfg_pli_shift = cfg_.pli_shift;
    top_->cfg_pli_thresh = static_cast<uint16_t>(cfg_.pli_thresh);
    top_->cfg_cn0_thresh = cfg_.cn0_thresh;
    for (int word = 0; word < cg::kNumChannels / 4; ++word) {
      uint32_t packed = 0;
      for (int k = 0; k < 4; ++k) packed |= uint32_t{cfg_.cn0_offset[4 * word + k]} << (8 * k);
      top_->cfg_cn0_offset[word] = packed;
    }
    top_->out_ready = static_cast<int>(rng_() % 100) < ready_percent_;
    if (!top_->rst_n) return;
    if (top_->in_valid && !offer_taken_) return;
    top_->in_valid = 0;
    offer_taken_ = false;
    if (pending_.empty() || static_cast<int>(rng_() % 100) >= offer_percent_) return;
    const Dump &dump = pending_.front();
    top_->in_valid = 1;
    top_->in_channel = dump.tlp.channel;
    top_->in_restart = dump.tlp.restart;
    top_->in_dump_ms = dump.tlp.dump_ms;
    top_->in_overlay_wipe = dump.tlp.overlay_wipe;
    top_->in_ms_in_code = dump.info.ms_in_code;
    top_->in_exponent = dump.tlp.exponent;
    top_->in_prompt_i = static_cast<uint16_t>(dump.tlp.prompt_i);
    top_->in_prompt_q = static_cast<uint16_t>(dump.tlp.prompt_q);
    top_->in_tag = tag_;
  }

  // Run the model on a taken dump with the settings of this cycle
  void accept() {
    const Dump &dump = pending_.front();
    Expected e;
    e.result = model_.process(dump.tlp, dump.info, cfg_);
    e.tag = tag_++;
    expected_.push_back(e);
    pending_.pop_front();
    offer_taken_ = true;
    ++taken_;
  }

  void compare() {
    if (expected_.empty()) {
      ++unexpected_;
      ++mismatches_;
      std::printf("    result on channel %u with none owed\n", top_->out_channel);
      return;
    }
    const Expected e = expected_.front();
    expected_.pop_front();
    ++results_;
    const cg::LockResult &r = e.result;
    const bool same = top_->out_channel == r.tlp.channel && top_->out_tag == e.tag &&
                      static_cast<int16_t>(top_->out_prompt_i) == r.tlp.prompt_i &&
                      static_cast<int16_t>(top_->out_prompt_q) == r.tlp.prompt_q &&
                      top_->out_ms_in_code == r.info.ms_in_code && top_->out_lock == r.lock &&
                      static_cast<bool>(top_->out_cn0_valid) == r.cn0_valid && top_->out_cn0 == r.cn0 &&
                      static_cast<int16_t>(top_->out_pli) == r.pli;
    if (r.cn0_valid) {
      ++cn0_values_;
      cn0_low_ = std::min<int>(cn0_low_, r.cn0);
      cn0_high_ = std::max<int>(cn0_high_, r.cn0);
      if (r.cn0 == 255) ++cn0_full_;
    }
    if (!same) {
      ++mismatches_;
      if (mismatches_ <= 8)
        std::printf(
            "    result %llu channel %u tag %u: lock %u cn0 %u/%u pli %d, model channel %u tag %u: lock %u cn0 "
            "%u/%u pli %d\n",
            static_cast<unsigned long long>(results_), top_->out_channel, top_->out_tag, top_->out_lock,
            top_->out_cn0_valid, top_->out_cn0, static_cast<int16_t>(top_->out_pli), r.tlp.channel, e.tag, r.lock,
            r.cn0_valid, r.cn0, r.pli);
    }
  }

  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_lock> top_;
  cg::LockModel model_;
  cg::LockConfig cfg_;
  std::deque<Dump> pending_;
  std::deque<Expected> expected_;
  int offer_percent_ = 100;
  int ready_percent_ = 100;
  uint32_t tag_ = 0;
  bool offer_taken_ = false;
  uint64_t cycles_ = 0;
  uint64_t taken_ = 0;
  uint64_t results_ = 0;
  uint64_t mismatches_ = 0;
  uint64_t dropped_ = 0;
  uint64_t cn0_values_ = 0;
  uint64_t cn0_full_ = 0;
  uint64_t no_value_ = 0;
  uint64_t unexpected_ = 0;
  int cn0_low_ = 255;
  int cn0_high_ = 0;
};

// Signal of one channel: a rotating pilot in Gaussian noise
struct Channel {
  double amplitude = 0;
  double sigma = 0;
  double phase = 0;
  double rate = 0;
  int dump_ms = 1;
  int code_ms = 4;
  int ms = 0;
  bool wipe = false;
  int exponent = 0;
};

int16_t clamp16(double value) { return static_cast<int16_t>(std::clamp(std::lround(value), -32768L, 32767L)); }

Channel new_channel(std::mt19937_64 &rng) {
  static const int kDumps[] = {1, 2, 4, 5, 10, 20};
  static const int kCodes[] = {1, 4, 10};
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  Channel c;
  c.sigma = 50.0 + 3000.0 * unit(rng);
  c.amplitude = c.sigma * std::pow(10.0, (unit(rng) * 40.0 - 10.0) / 20.0);
  c.phase = unit(rng) * 6.283;
  c.rate = (unit(rng) < 0.5) ? 0.0 : (unit(rng) - 0.5) * 0.4;
  c.dump_ms = kDumps[rng() % 6];
  c.code_ms = kCodes[rng() % 3];
  c.wipe = rng() % 4 == 0;
  c.exponent = static_cast<int>(rng() % 11);
  return c;
}

// Next dump of a channel, advancing its code position
Dump next_dump(Channel &c, int channel, std::mt19937_64 &rng) {
  std::normal_distribution<double> noise(0.0, 1.0);
  Dump d;
  d.tlp.channel = static_cast<uint8_t>(channel);
  d.tlp.dump_ms = static_cast<uint8_t>(c.dump_ms);
  d.tlp.overlay_wipe = c.wipe;
  d.tlp.exponent = static_cast<uint8_t>(c.exponent);
  d.tlp.prompt_i = clamp16(c.amplitude * std::cos(c.phase) + c.sigma * noise(rng));
  d.tlp.prompt_q = clamp16(c.amplitude * std::sin(c.phase) + c.sigma * noise(rng));
  d.info.ms_in_code = static_cast<uint8_t>(c.ms);
  c.phase += c.rate;
  c.ms = (c.ms + c.dump_ms) % c.code_ms;
  return d;
}

cg::LockConfig random_config(std::mt19937_64 &rng) {
  cg::LockConfig cfg;
  cfg.cn0_ms = static_cast<uint8_t>(1 + rng() % 80);
  cfg.pli_shift = static_cast<uint8_t>(rng() % 9);
  cfg.pli_thresh = static_cast<int16_t>(rng() % 65536);
  cfg.cn0_thresh = static_cast<uint8_t>(20 + rng() % 40);
  for (uint8_t &offset : cfg.cn0_offset) offset = static_cast<uint8_t>(rng() % 4 == 0 ? 0 : rng() % 256);
  return cfg;
}

void report(Bench &bench, const char *what) {
  std::printf("    %s: %llu results, %llu C/N0 values from %d to %d (%llu at 255), %llu mismatches, %llu cycles\n",
              what, static_cast<unsigned long long>(bench.results()),
              static_cast<unsigned long long>(bench.cn0_values()), bench.cn0_low(), bench.cn0_high(),
              static_cast<unsigned long long>(bench.cn0_full()), static_cast<unsigned long long>(bench.mismatches()),
              static_cast<unsigned long long>(bench.cycles()));
}

// Forty channels of pilots from -10 to 30 dB per dump, with restarts,
// period changes, settings changes and backpressure
void test_random(Bench &bench, uint64_t seed) {
  std::printf("  random: 40 channels, 8 rounds of settings\n");
  std::mt19937_64 rng(seed * 7919 + 1);
  std::vector<Channel> channels(cg::kNumChannels);
  for (auto &c : channels) c = new_channel(rng);
  bench.reset();
  bench.clear_counts();
  for (int round = 0; round < 8; ++round) {
    const cg::LockConfig cfg = random_config(rng);
    bench.set_config(cfg);
    bench.set_rates(round % 2 ? 100 : 50, round % 3 ? 100 : 60);
    for (int dump = 0; dump < 2400; ++dump) {
      const int channel = static_cast<int>(rng() % cg::kNumChannels);
      Channel &c = channels[channel];
      if (rng() % 200 == 0) {
        c = new_channel(rng);
        Dump d = next_dump(c, channel, rng);
        d.tlp.restart = true;
        bench.push(d);
        continue;
      }
      if (rng() % 400 == 0) c.dump_ms = 1 + static_cast<int>(rng() % 20);
      if (rng() % 300 == 0) c.exponent = static_cast<int>(rng() % 11);
      bench.push(next_dump(c, channel, rng));
    }
    const bool drained = bench.drain();
    std::printf("    round %d: %u ms per window, PLI shift %u, thresholds %d and %u, drained %s\n", round, cfg.cn0_ms,
                cfg.pli_shift, cfg.pli_thresh, cfg.cn0_thresh, drained ? "yes" : "no");
    check(drained, "every dump answered");
    if (!drained) break;
  }
  report(bench, "random");
  check(bench.results() == 8 * 2400, "one result per dump");
  check(bench.mismatches() == 0, "results match the model");
  check(bench.cn0_values() > 500, "C/N0 values produced");
  check(bench.cn0_high() - bench.cn0_low() > 30, "C/N0 values spread");
}

// Windows that end at the edges of the ratio: constant, zero, alternating
// and full-scale prompts, a restart and a period change inside a window
void test_edges(Bench &bench, uint64_t seed) {
  std::printf("  edges: constant, zero, alternating and full-scale prompts\n");
  std::mt19937_64 rng(seed * 104729 + 3);
  bench.reset();
  bench.clear_counts();
  cg::LockConfig cfg;
  cfg.cn0_ms = 8;
  cfg.pli_shift = 2;
  cfg.cn0_offset[4] = 110;
  cfg.cn0_offset[39] = 255;
  cfg.pli_thresh = 0x4000;
  cfg.cn0_thresh = 30;
  bench.set_config(cfg);
  bench.set_rates(100, 100);
  struct Case {
    const char *name;
    int channel;
    int dump_ms;
    int code_ms;
    bool wipe;
    int exponent;
  };
  const Case cases[] = {
      {"constant prompt, 4-dump blocks", 0, 1, 4, false, 0},
      {"constant prompt, overlay wiped", 1, 1, 4, true, 3},
      {"zero prompt", 2, 1, 4, false, 0},
      {"alternating prompt", 3, 1, 4, false, 2},
      {"full-scale prompt, exponent 10", 4, 1, 4, true, 10},
      {"one-dump blocks", 5, 4, 4, false, 5},
      {"small noisy prompt", 6, 1, 10, false, 0},
      {"full-scale noisy prompt, exponent 10", 39, 2, 10, true, 10},
      {"inverted prompt, overlay wiped", 8, 4, 4, true, 2},
      {"inverted prompt, overlay not wiped", 9, 20, 4, false, 2},
  };
  std::normal_distribution<double> noise(0.0, 1.0);
  for (const Case &k : cases) {
    int ms = 0;
    for (int dump = 0; dump < 32; ++dump) {
      Dump d;
      d.tlp.channel = static_cast<uint8_t>(k.channel);
      d.tlp.dump_ms = static_cast<uint8_t>(k.dump_ms);
      d.tlp.overlay_wipe = k.wipe;
      d.tlp.exponent = static_cast<uint8_t>(k.exponent);
      d.tlp.restart = dump == 0;
      d.info.ms_in_code = static_cast<uint8_t>(ms);
      ms = (ms + k.dump_ms) % k.code_ms;
      const std::string name = k.name;
      if (name.rfind("constant", 0) == 0 || name == "one-dump blocks") {
        d.tlp.prompt_i = 12000;
        d.tlp.prompt_q = -3000;
      } else if (name.rfind("inverted", 0) == 0) {
        d.tlp.prompt_i = -12000;
        d.tlp.prompt_q = 3000;
      } else if (name == "alternating prompt") {
        d.tlp.prompt_i = dump % 2 ? 9000 : -9000;
        d.tlp.prompt_q = dump % 2 ? -100 : 100;
      } else if (name == "full-scale prompt, exponent 10") {
        d.tlp.prompt_i = -32768;
        d.tlp.prompt_q = -32768;
      } else if (name == "small noisy prompt") {
        d.tlp.prompt_i = clamp16(3 + 2 * noise(rng));
        d.tlp.prompt_q = clamp16(2 * noise(rng));
      } else if (name == "full-scale noisy prompt, exponent 10") {
        d.tlp.prompt_i = clamp16(28000 + 3000 * noise(rng));
        d.tlp.prompt_q = clamp16(3000 * noise(rng));
      }
      bench.push(d);
    }
    const uint64_t before = bench.mismatches();
    const bool drained = bench.drain();
    std::printf("    %s: %s\n", k.name, drained && bench.mismatches() == before ? "matches" : "differs");
    check(drained, "every dump answered");
    check(bench.mismatches() == before, k.name);
  }

  // Restart and period change inside an open window
  for (int dump = 0; dump < 40; ++dump) {
    Dump d;
    d.tlp.channel = 7;
    d.tlp.dump_ms = dump < 20 ? 1 : 2;
    d.tlp.restart = dump == 0 || dump == 13;
    d.tlp.exponent = 1;
    d.tlp.prompt_i = clamp16(6000 + 800 * noise(rng));
    d.tlp.prompt_q = clamp16(800 * noise(rng));
    d.info.ms_in_code = static_cast<uint8_t>(dump % 4);
    bench.push(d);
  }
  const bool drained = bench.drain();
  std::printf("    restart and period change inside a window: %s\n", drained ? "drained" : "stalled");
  check(drained, "every dump answered");
  report(bench, "edges");
  check(bench.mismatches() == 0, "results match the model");
  check(bench.cn0_full() > 0, "a full ratio reached");
}

// A core reset in the middle of traffic, then traffic again from the cleared state
void test_reset(Bench &bench, uint64_t seed) {
  std::printf("  reset: core reset with results in flight\n");
  std::mt19937_64 rng(seed * 15485863 + 5);
  std::vector<Channel> channels(cg::kNumChannels);
  for (auto &c : channels) c = new_channel(rng);
  bench.reset();
  bench.clear_counts();
  bench.set_config(random_config(rng));
  bench.set_rates(100, 70);
  for (int round = 0; round < 3; ++round) {
    for (int dump = 0; dump < 600; ++dump) {
      const int channel = static_cast<int>(rng() % cg::kNumChannels);
      bench.push(next_dump(channels[channel], channel, rng));
    }
    bench.run(1500 + static_cast<int>(rng() % 500));
    bench.pulse_reset();
    for (auto &c : channels) c = new_channel(rng);
    std::printf("    round %d: reset after %llu results, %llu in flight dropped\n", round,
                static_cast<unsigned long long>(bench.results()), static_cast<unsigned long long>(bench.dropped()));
    check(!bench.ready(), "no dump taken in the first cycle after the reset");
    const bool drained = bench.drain();
    check(drained, "every dump after the reset answered");
  }
  report(bench, "reset");
  check(bench.unexpected() == 0, "no result from before a reset");
  check(bench.mismatches() == 0, "results match the model");
}

}  // namespace

int main(int argc, char **argv) {
  std::vector<std::string> names;
  uint64_t seed = 1;
  for (int a = 1; a < argc; ++a) {
    if (argv[a][0] == '+') continue;
    if (std::isdigit(static_cast<unsigned char>(argv[a][0]))) {
      seed = std::strtoull(argv[a], nullptr, 10);
    } else if (std::string(argv[a]) == "--list") {
      std::printf("random\nedges\nreset\n");
      return 0;
    } else {
      names.emplace_back(argv[a]);
    }
  }
  if (names.empty()) names = {"random", "edges", "reset"};

  Bench bench(seed, argc, argv);
  for (const auto &name : names) {
    std::printf("test %s, seed %llu\n", name.c_str(), static_cast<unsigned long long>(seed));
    if (name == "random") {
      test_random(bench, seed);
    } else if (name == "edges") {
      test_edges(bench, seed);
    } else if (name == "reset") {
      test_reset(bench, seed);
    } else {
      std::printf("  unknown test\n");
      ++failed;
    }
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
