// Acquisition engine testbench

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_acq_top.h"
#include "cg_acq_model.h"
#include "cg_acq_search.h"
#include "synth.h"
#include "verilated.h"

#include "../cover/coverage_file.h"

namespace acq = cg::acq;

namespace {

constexpr uint32_t kBlock = 0x500;
constexpr uint32_t kCtrl = kBlock + 0x00;
constexpr uint32_t kStart = kBlock + 0x04;
constexpr uint32_t kSearch = kBlock + 0x08;
constexpr uint32_t kDoppler = kBlock + 0x0C;
constexpr uint32_t kCfar = kBlock + 0x10;
constexpr uint32_t kLength = kBlock + 0x18;
constexpr uint32_t kCaptureLo = kBlock + 0x1C;
constexpr uint32_t kCaptureHi = kBlock + 0x20;
constexpr uint32_t kStatus = kBlock + 0x24;
constexpr uint32_t kSnapLo = kBlock + 0x28;
constexpr uint32_t kSnapHi = kBlock + 0x2C;
constexpr uint32_t kSnapLength = kBlock + 0x30;
constexpr uint32_t kExponent = kBlock + 0x34;
constexpr uint32_t kNoiseLo = kBlock + 0x38;
constexpr uint32_t kNoiseHi = kBlock + 0x3C;
constexpr uint32_t kPeak = kBlock + 0x40;
constexpr uint32_t kBlankLo = kBlock + 0x70;
constexpr uint32_t kBlankHi = kBlock + 0x74;
constexpr int kStrobeCycles = 10;
constexpr int kGapSlots = 4;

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

struct Recorded : acq::InputStream {
  std::vector<int8_t> i;
  std::vector<int8_t> q;
  void sample(int64_t n, int32_t &si, int32_t &sq) const override {
    const bool inside = n >= 0 && n < static_cast<int64_t>(i.size());
    si = inside ? acq::kTapScale * i[n] : 0;
    sq = inside ? acq::kTapScale * q[n] : 0;
  }
};

class Bench {
 public:
  Bench(uint64_t seed, int argc, char **argv) : rng_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    context_->randReset(2);
    context_->randSeed(static_cast<int>(seed));
    top_ = std::make_unique<Vtb_acq_top>(context_.get());
    reset();
  }

  ~Bench() {
    top_->final();
    cg_cover::write(*context_);
  }

  // Hold the core reset for a few cycles
  void reset() {
    top_->rst_n = 0;
    top_->reg_valid = 0;
    top_->tap_valid = 0;
    top_->record_ready = 0;
    top_->preload_valid = 0;
    top_->hold_valid = 0;
    for (int c = 0; c < 4; ++c) tick();
    top_->rst_n = 1;
    next_index_ = 0;
    skipped_ = 0;
    tick();
  }

  // Drop the reset between two cycles for exactly one cycle
  void pulse_reset() {
    top_->rst_n = 0;
    tick();
    top_->rst_n = 1;
    next_index_ = 0;
  }

  void set_input(const Recorded *input) { input_ = input; }

  // Leave out the strobe slots before each listed index, so that a gap of
  // more than 32 cycles falls between it and the sample before it
  void set_gaps(const std::vector<uint64_t> &before) { gaps_ = before; }
  void set_record_ready(bool ready) { record_ready_ = ready; }
  void set_pilot(const std::vector<uint32_t> &pilot) { pilot_ = pilot; }

  // One register access, true when it answered SLVERR
  bool access(bool write, uint32_t addr, uint32_t wdata, uint32_t &rdata) {
    top_->reg_valid = 1;
    top_->reg_write = write;
    top_->reg_addr = addr;
    top_->reg_wdata = wdata;
    for (int c = 0; c < 1000; ++c) {
      tick();
      if (top_->reg_ready) {
        latency_ = c + 1;
        const bool error = top_->reg_error;
        rdata = top_->reg_rdata;
        top_->reg_valid = 0;
        tick();
        return error;
      }
    }
    top_->reg_valid = 0;
    std::printf("    register access to 0x%05x timed out\n", addr);
    ++timeouts_;
    return true;
  }
  bool write(uint32_t addr, uint32_t data) {
    uint32_t unused = 0;
    return access(true, addr, data, unused);
  }
  uint32_t read(uint32_t addr) {
    uint32_t data = 0;
    access(false, addr, 0, data);
    return data;
  }

  // Write the snapshot rows through the preload hook and mark it held
  void preload(const acq::Snapshot &snapshot) {
    const int rows = static_cast<int>(snapshot.samples.size() + 3) / 4;
    for (int row = 0; row < rows; ++row) {
      top_->preload_valid = 1;
      top_->preload_row = static_cast<uint32_t>(row);
      top_->preload_word = acq::snapshot_row(snapshot, row >> 11, row & 2047);
      tick();
    }
    top_->preload_valid = 0;
    top_->hold_valid = 1;
    top_->hold_date = snapshot.date;
    top_->hold_length = static_cast<uint32_t>(snapshot.samples.size());
    tick();
    top_->hold_valid = 0;
  }

  // Run until the done interrupt or a time-out, returning the cycles taken
  int64_t wait_done(int64_t limit) {
    const uint64_t from = cycles_;
    capture_end_ = 0;
    while (cycles_ - from < static_cast<uint64_t>(limit)) {
      const bool capturing = top_->capturing;
      tick();
      if (capturing && !top_->capturing) capture_end_ = cycles_;
      if (top_->done_evt) return static_cast<int64_t>(cycles_ - from);
    }
    return -1;
  }

  // Cycle in which the last capture ended
  uint64_t capture_end() const { return capture_end_; }

  void run(int cycles) {
    for (int c = 0; c < cycles; ++c) tick();
  }

  uint64_t cycles() const { return cycles_; }
  uint64_t last_strobe() const { return next_index_ - 1; }
  bool snap_gap() const { return top_->snap_gap; }
  bool capturing() const { return top_->capturing; }
  int code_errors() const { return code_errors_; }
  int timeouts() const { return timeouts_; }
  int records() const { return records_; }
  int latency() const { return latency_; }

 private:
  void tick() {
    drive();
    top_->clk = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
    observe();
    ++cycles_;
  }

  // Present the tap and the code memory answers before the edge
  void drive() {
    top_->tap_valid = 0;
    const bool slot = top_->rst_n && cycles_ % kStrobeCycles == 0;
    if (slot && std::find(gaps_.begin(), gaps_.end(), next_index_) != gaps_.end() && skipped_ < kGapSlots) {
      ++skipped_;
    } else if (slot) {
      skipped_ = 0;
      int32_t i = 0;
      int32_t q = 0;
      if (input_) input_->sample(static_cast<int64_t>(next_index_), i, q);
      top_->tap_valid = 1;
      top_->tap_index = next_index_;
      top_->tap_i = static_cast<uint32_t>(i) & 0xFFF;
      top_->tap_q = static_cast<uint32_t>(q) & 0xFFF;
      ++next_index_;
    }
    top_->code_rd_ready = (rng_() % 4) != 0;
    top_->code_rsp_valid = answer_at_ == 0;
    top_->code_rsp_data = answer_;
    top_->record_ready = record_ready_;
    top_->eval();
    if (answer_at_ >= 0) --answer_at_;
    if (top_->code_rd_valid && top_->code_rd_ready) {
      if (answer_at_ >= 0 || top_->code_rd_word >= pilot_.size()) ++code_errors_;
      answer_ = top_->code_rd_word < pilot_.size() ? pilot_[top_->code_rd_word] : 0;
      answer_at_ = 2 + static_cast<int>(rng_() % 4);
    }
    if (top_->record_valid && record_ready_) ++records_;
  }

  void observe() {}

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_acq_top> top_;
  std::mt19937_64 rng_;
  const Recorded *input_ = nullptr;
  std::vector<uint64_t> gaps_;
  int skipped_ = 0;
  std::vector<uint32_t> pilot_;
  uint64_t cycles_ = 0;
  uint64_t capture_end_ = 0;
  uint64_t next_index_ = 0;
  int64_t answer_at_ = -1;
  uint32_t answer_ = 0;
  int code_errors_ = 0;
  int timeouts_ = 0;
  int records_ = 0;
  int latency_ = 0;
  bool record_ready_ = true;
};

struct Scenario {
  tb::SignalKind kind = tb::SignalKind::kGalileoE1;
  int seed = 1;
  double cn0 = 42.0;  // of the pilot alone, the data added at its split
  acq::SearchSettings settings;
};

struct Stimulus {
  Recorded input;
  std::vector<uint32_t> pilot;
  uint64_t start = 0;
  int length = 0;
  double truth_phase = 0.0;
  double truth_bin = 0.0;
};

// Synthesize the scenario the way the model's seeded trials do
Stimulus make_stimulus(const Scenario &scenario) {
  const auto &settings = scenario.settings;
  const bool l1c = scenario.kind == tb::SignalKind::kGpsL1c;
  tb::Synth synth(1000 + scenario.seed + (l1c ? 500 : 0));
  const int sat = synth.add_satellite(scenario.kind, settings.period_ms, l1c ? 1800 : 25);
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  auto &truth = synth.sat(sat);
  truth.cn0_dbhz = scenario.cn0;
  truth.cn0_of_pilot = true;
  truth.doppler_hz = -4900.0 + 9800.0 * uniform(synth.rng());
  truth.code_phase_chips = uniform(synth.rng()) * truth.code_length();
  truth.carrier_phase_cycles = uniform(synth.rng());

  Stimulus stimulus;
  stimulus.start = 3000 + scenario.seed * 17;
  stimulus.length = static_cast<int>((acq::samples_needed(settings) + 3) / 4 * 4);
  const size_t total = stimulus.start + 10 * static_cast<size_t>(stimulus.length) + 1;
  stimulus.input.i.resize(total);
  stimulus.input.q.resize(total);
  for (size_t n = 0; n < total; ++n) synth.next(stimulus.input.i[n], stimulus.input.q[n]);
  stimulus.pilot = tb::Synth::pack(truth.pilot_code);
  stimulus.truth_phase = 4.0 * std::fmod(truth.chips_at(stimulus.start - 100), truth.code_length());
  stimulus.truth_bin =
      (truth.doppler_hz - settings.doppler_word * 4092000.0 / 4294967296.0) / 125.0;
  return stimulus;
}

uint32_t search_word(const acq::SearchSettings &settings) {
  return static_cast<uint32_t>(settings.channel) | (static_cast<uint32_t>(settings.period_ms) << 8) |
         (static_cast<uint32_t>(settings.coherent) << 12) |
         (static_cast<uint32_t>(settings.blocks) << 16);
}

double wrap_error(double reported, double truth, int length) {
  double x = std::fmod(reported - truth, static_cast<double>(length));
  if (x > length / 2.0) x -= length;
  if (x < -length / 2.0) x += length;
  return x;
}

void compare_result(Bench &bench, const acq::ResultWords &words, int length);

// Capture and search one scenario, then compare every result word with the model
void run_trial(Bench &bench, const Scenario &scenario, const char *label) {
  const auto &settings = scenario.settings;
  const Stimulus stimulus = make_stimulus(scenario);
  std::printf("  %s seed %d: K %d, M %d, N %d, %d samples from %llu\n", label, scenario.seed,
              settings.period_ms, settings.coherent, settings.blocks, stimulus.length,
              static_cast<unsigned long long>(stimulus.start));

  const auto snapshot = acq::capture(stimulus.input, stimulus.start, stimulus.length, 128);
  const auto code = acq::code_samples(stimulus.pilot, settings.period_ms);
  const auto expected = acq::search(snapshot, code, settings);
  const auto words = acq::result_words(expected);
  bench.reset();
  bench.set_input(&stimulus.input);
  bench.set_pilot(stimulus.pilot);
  check(!bench.write(kSearch, search_word(settings)), "ACQ_SEARCH write");
  check(!bench.write(kDoppler, static_cast<uint32_t>(settings.doppler_word)), "ACQ_DOPPLER write");
  check(!bench.write(kCfar, settings.cfar), "ACQ_CFAR write");
  check(!bench.write(kLength, static_cast<uint32_t>(stimulus.length)), "ACQ_LENGTH write");
  check(!bench.write(kCaptureLo, static_cast<uint32_t>(stimulus.start)), "ACQ_CAPTURE_LO write");
  check(!bench.write(kCaptureHi, 0), "ACQ_CAPTURE_HI write");
  check(!bench.write(kCtrl, 1), "ACQ_CTRL write");
  check(!bench.write(kStart, 1), "ACQ_START accepted");

  const int64_t capture_limit = static_cast<int64_t>(stimulus.start) * 10 + stimulus.length * 100 + 4000;
  const int64_t passes = 81LL * settings.period_ms * settings.blocks * ((settings.coherent + 3) / 4);
  const int64_t frames = passes + 4LL * acq::windows_used(settings) + acq::code_blocks_used(settings);
  const int64_t taken = bench.wait_done(capture_limit + 3 * 8192 * frames / 2);
  check(taken >= 0, "ACQ_DONE raised");
  if (taken < 0) return;
  const uint64_t search_cycles = bench.cycles() - bench.capture_end();
  std::printf("    ACQ_DONE %lld cycles after the start response, %llu after the capture\n",
              static_cast<long long>(taken), static_cast<unsigned long long>(search_cycles));
  compare_result(bench, words, stimulus.length);

  // Search the held snapshot again and time it from the start response
  check(!bench.write(kCtrl, 0), "ACQ_CTRL write");
  check(!bench.write(kStart, 1), "ACQ_START of the held snapshot accepted");
  const int64_t again = bench.wait_done(3 * 8192 * frames / 2);
  check(again >= 0, "ACQ_DONE raised for the held snapshot");
  if (again < 0) return;
  std::printf("    held snapshot: ACQ_DONE %lld cycles (%.2f ms) after the start response\n",
              static_cast<long long>(again), again / 409.2e3);
  if (settings.coherent == 4 && settings.blocks == 1)
    check(again <= 8'184'000, "search within 20 ms of core time");
  compare_result(bench, words, stimulus.length);
  check(bench.code_errors() == 0, "code memory reads");

  const int code_samples = acq::kSamplesPerMs * settings.period_ms;
  const double phase_error =
      wrap_error(expected.peaks[0].phase + 0.5, stimulus.truth_phase, code_samples);
  const double bin_error = expected.peaks[0].bin - stimulus.truth_bin;
  const bool found = std::fabs(phase_error) <= 1.0 && std::fabs(bin_error) <= 1.0;
  std::printf("    truth phase %.2f bin %.2f, %s\n", stimulus.truth_phase, stimulus.truth_bin,
              found ? "found" : "missed");
}

// Read every result register and compare it with the model's words
void compare_result(Bench &bench, const acq::ResultWords &words, int length) {
  const uint32_t status = bench.read(kStatus);
  std::printf("    status 0x%03x (model 0x%03x)\n", status, words.status);
  check(status == words.status, "ACQ_STATUS");
  check(bench.read(kSnapLength) == static_cast<uint32_t>(length), "ACQ_SNAP_LENGTH");
  const uint32_t exponent = bench.read(kExponent);
  const uint32_t noise_lo = bench.read(kNoiseLo);
  const uint32_t noise_hi = bench.read(kNoiseHi);
  std::printf("    e_max %u (model %u), noise 0x%08x%08x (model 0x%08x%08x)\n", exponent, words.exponent,
              noise_hi, noise_lo, words.noise_hi, words.noise_lo);
  check(exponent == words.exponent, "ACQ_EXPONENT");
  check(noise_lo == words.noise_lo && noise_hi == words.noise_hi, "ACQ_NOISE");
  for (int p = 0; p < acq::kPeaks; ++p) {
    const uint32_t value = bench.read(kPeak + 0x10 * p);
    const uint32_t code_word = bench.read(kPeak + 0x10 * p + 4);
    const uint32_t bin = bench.read(kPeak + 0x10 * p + 8);
    std::printf("    peak %d: value %u code 0x%08x bin 0x%03x (model %u 0x%08x 0x%03x)\n", p, value,
                code_word, bin, words.value[p], words.code[p], words.bin[p]);
    check(value == words.value[p] && code_word == words.code[p] && bin == words.bin[p], "peak words");
  }
}

// Search a snapshot preloaded through the test hook, with no capture
void test_preload(Bench &bench, uint64_t seed) {
  Scenario scenario;
  scenario.seed = static_cast<int>(seed);
  const auto &settings = scenario.settings;
  const Stimulus stimulus = make_stimulus(scenario);
  const auto snapshot = acq::capture(stimulus.input, stimulus.start, stimulus.length, 128);
  const auto code = acq::code_samples(stimulus.pilot, settings.period_ms);
  const auto words = acq::result_words(acq::search(snapshot, code, settings));
  std::printf("  preload seed %d: %d samples dated %llu\n", scenario.seed, stimulus.length,
              static_cast<unsigned long long>(snapshot.date));

  bench.reset();
  bench.set_input(nullptr);
  bench.set_pilot(stimulus.pilot);
  bench.preload(snapshot);
  const uint32_t status = bench.read(kStatus);
  check(status == 0x8, "held and idle after the preload");
  check(bench.read(kSnapLo) == static_cast<uint32_t>(snapshot.date), "ACQ_SNAP_LO");
  check(bench.read(kSnapHi) == static_cast<uint32_t>(snapshot.date >> 32), "ACQ_SNAP_HI");
  check(!bench.write(kSearch, search_word(settings)), "ACQ_SEARCH write");
  check(!bench.write(kCtrl, 0), "ACQ_CTRL write");
  check(!bench.write(kStart, 1), "ACQ_START of the preloaded snapshot accepted");
  std::printf("    start answered %d cycles after the write\n", bench.latency());

  // Set ACQ_CTRL.record during the search, which must act on the next search only
  bench.run(100'000);
  const int records = bench.records();
  check(!bench.write(kCtrl, 2), "ACQ_CTRL write during the search");
  const int64_t taken = bench.wait_done(8'184'000);
  check(taken >= 0, "ACQ_DONE raised");
  if (taken < 0) return;
  std::printf("    ACQ_DONE %lld cycles after the ACQ_CTRL write\n", static_cast<long long>(taken));
  compare_result(bench, words, stimulus.length);
  bench.run(100);
  check(bench.records() == records, "no record for a search started without ACQ_CTRL.record");
}

// Start checks against the model's rules, with no capture running
void test_refusals(Bench &bench, uint64_t seed) {
  std::printf("  refusals\n");
  std::mt19937_64 rng(seed);
  bench.reset();
  bench.set_input(nullptr);
  int agree = 0;
  int disagree = 0;
  int accepted = 0;
  // Span 20 and 21, and a snapshot one row short, come first
  struct Fixed {
    int period, coherent, blocks;
    int64_t length_change;
  };
  const Fixed fixed[] = {{10, 1, 20, 0}, {10, 1, 21, 0}, {4, 4, 1, 0}, {4, 4, 1, -4}, {10, 4, 2, -4}};
  const int fixed_count = static_cast<int>(sizeof(fixed) / sizeof(fixed[0]));
  for (int trial = 0; trial < fixed_count + 200; ++trial) {
    acq::StartRequest request;
    request.settings.channel = static_cast<int>(rng() % 44);
    request.settings.period_ms = static_cast<int>(rng() % 12);
    request.settings.coherent = static_cast<int>(rng() % 12);
    request.settings.blocks = static_cast<int>(rng() % 24);
    request.capture = true;
    request.capture_length = 4 * static_cast<uint32_t>(rng() % 32737);
    if (trial < fixed_count) {
      const Fixed &f = fixed[trial];
      request.settings = {};
      request.settings.period_ms = f.period;
      request.settings.coherent = f.coherent;
      request.settings.blocks = f.blocks;
      request.capture_length = static_cast<uint32_t>(
          std::min<int64_t>(acq::kSnapshotMax, (acq::samples_needed(request.settings) + 3) / 4 * 4 + f.length_change));
      std::printf("    K %d M %d N %d, %u samples\n", f.period, f.coherent, f.blocks, request.capture_length);
    }
    bench.run(static_cast<int>(rng() % 40));
    request.last_strobe = static_cast<int64_t>(bench.last_strobe()) + 8;
    int64_t lead = (rng() % 2) ? static_cast<int64_t>(rng() % 128) : static_cast<int64_t>(rng() % 100000);
    if (trial < fixed_count) lead = 1000;
    request.capture_start = static_cast<uint64_t>(request.last_strobe + lead);
    bench.write(kSearch, search_word(request.settings));
    bench.write(kLength, request.capture_length);
    bench.write(kCaptureLo, static_cast<uint32_t>(request.capture_start));
    bench.write(kCtrl, 1);
    request.last_strobe = static_cast<int64_t>(bench.last_strobe());
    const bool model = acq::start_accepted(request);
    const bool refused = bench.write(kStart, 1);
    if (refused == !model) {
      ++agree;
    } else {
      ++disagree;
      std::printf("    trial %d: K %d M %d N %d length %u, model %s, RTL %s\n", trial,
                  request.settings.period_ms, request.settings.coherent, request.settings.blocks,
                  request.capture_length, model ? "accepts" : "refuses", refused ? "refuses" : "accepts");
    }
    if (trial < fixed_count) std::printf("      %s\n", refused ? "refused" : "accepted");
    // Abort an accepted capture with a core reset
    if (!refused) {
      ++accepted;
      bench.reset();
    }
  }
  std::printf("    %d agree (%d accepted), %d disagree\n", agree, accepted, disagree);
  check(disagree == 0, "start checks match the model");

  // A search of the held snapshot is refused after a reset
  bench.reset();
  bench.write(kCtrl, 0);
  check(bench.write(kStart, 1), "search without a snapshot refused");
  check((bench.read(kStatus) & 0xF) == 0, "status idle after a refused start");
}

// A core reset mid-search, then a start in the first cycle after it
void test_reset(Bench &bench, int argc, char **argv) {
  (void)argc;
  (void)argv;
  std::printf("  reset mid-search\n");
  Scenario scenario;
  scenario.seed = 1;
  const Stimulus stimulus = make_stimulus(scenario);
  bench.reset();
  bench.set_input(&stimulus.input);
  bench.set_pilot(stimulus.pilot);
  bench.write(kSearch, search_word(scenario.settings));
  bench.write(kLength, static_cast<uint32_t>(stimulus.length));
  bench.write(kCaptureLo, static_cast<uint32_t>(stimulus.start));
  bench.write(kCtrl, 1);
  check(!bench.write(kStart, 1), "first start accepted");
  check(bench.write(kStart, 1), "second start while capturing refused");
  bench.run(static_cast<int>(stimulus.start * 10 + stimulus.length * 100 + 200000));
  check((bench.read(kStatus) & 0x9) == 0x9, "busy and held while searching");
  check(bench.write(kStart, 1), "second start while searching refused");
  bench.pulse_reset();
  check(bench.write(kStart, 1), "start of the held snapshot after a reset refused");
  check(bench.read(kStatus) == 0, "status cleared by the reset");
  check(bench.read(kSnapLength) == 0, "snapshot length cleared by the reset");
  check(bench.wait_done(20000) < 0, "no ACQ_DONE after the reset");
}

// Gaps at both edges of the filter windows, which span S - 200 to the last
// snapshot sample; the snapshot's gap flag is read at the end of each capture
void test_gap_edges(Bench &bench, uint64_t seed) {
  std::mt19937_64 rng(seed);
  acq::SearchSettings settings;
  settings.period_ms = 1;
  settings.coherent = 1;
  const uint64_t start = 3000;
  const int length = static_cast<int>((acq::samples_needed(settings) + 3) / 4 * 4);
  const uint64_t last = start + 10 * static_cast<uint64_t>(length - 1);
  Recorded input;
  input.i.resize(last + 100);
  input.q.resize(last + 100);
  for (size_t n = 0; n < input.i.size(); ++n) {
    input.i[n] = static_cast<int8_t>(static_cast<int>(rng() % 255) - 127);
    input.q[n] = static_cast<int8_t>(static_cast<int>(rng() % 255) - 127);
  }
  std::vector<uint32_t> pilot(128);
  for (auto &word : pilot) word = static_cast<uint32_t>(rng());

  struct Case {
    const char *name;
    std::vector<uint64_t> gaps;
    bool flagged;
  };
  const Case cases[] = {
      {"gaps before samples S - 200 and last + 1", {start - 200, last + 1}, false},
      {"gap before sample S - 199", {start - 199}, true},
      {"gap before the last sample", {last}, true},
  };
  for (const Case &c : cases) {
    std::printf("  %s, capture of %d samples from %llu to %llu\n", c.name, length,
                static_cast<unsigned long long>(start), static_cast<unsigned long long>(last));
    bench.reset();
    bench.set_gaps(c.gaps);
    bench.set_input(&input);
    bench.set_pilot(pilot);
    bench.write(kSearch, search_word(settings));
    bench.write(kLength, static_cast<uint32_t>(length));
    bench.write(kCaptureLo, static_cast<uint32_t>(start));
    bench.write(kCtrl, 1);
    check(!bench.write(kStart, 1), "capture accepted");

    // Run past the last sample and the filter's latency
    while (bench.last_strobe() + 1 < last + 3) bench.run(1000);
    bench.run(200);
    check(!bench.capturing(), "capture ended");
    std::printf("    gap flag %d, expected %d\n", bench.snap_gap(), c.flagged);
    check(bench.snap_gap() == c.flagged, "snapshot gap flag");
  }
  bench.set_gaps({});
}


// Write and read back ACQ_BLANK_LO and ACQ_BLANK_HI, of which only bit 0 of
// the high word is kept
void test_blank_regs(Bench &bench, uint64_t seed) {
  std::mt19937_64 rng(seed);
  bench.reset();
  std::printf("  mask after reset 0x%x 0x%x\n", bench.read(kBlankHi), bench.read(kBlankLo));
  check(bench.read(kBlankLo) == 0 && bench.read(kBlankHi) == 0, "mask reset to 0");

  // Track the expected mask beside the writes
  uint64_t mask = 0;
  int mismatches = 0;
  const uint32_t fixed[] = {0xFFFFFFFFu, 0x00000001u, 0x00000000u, 0xFFFFFFFEu, 0x20000051u};
  for (int trial = 0; trial < 40; ++trial) {
    const uint32_t data = trial < 5 ? fixed[trial] : static_cast<uint32_t>(rng());
    const bool high = trial < 5 ? true : (rng() & 1) != 0;
    const bool refused = bench.write(high ? kBlankHi : kBlankLo, data);
    if (!refused) {
      mask = high ? (mask & 0xFFFFFFFFu) | (uint64_t{data & 1u} << 32) : (mask & ~uint64_t{0xFFFFFFFFu}) | data;
    }
    const uint32_t lo = bench.read(kBlankLo);
    const uint32_t hi = bench.read(kBlankHi);
    const bool same = !refused && lo == static_cast<uint32_t>(mask) && hi == static_cast<uint32_t>(mask >> 32);
    if (!same && ++mismatches <= 3) {
      std::printf("    write 0x%08x to %s: read 0x%x 0x%08x, expected 0x%x 0x%08x%s\n", data, high ? "HI" : "LO", hi,
                  lo, static_cast<uint32_t>(mask >> 32), static_cast<uint32_t>(mask), refused ? ", refused" : "");
    }
  }
  std::printf("  40 writes, %d read back wrong\n", mismatches);
  check(mismatches == 0, "mask reads back as written");

  // Clear a full mask with a core reset
  bench.write(kBlankLo, 0xFFFFFFFFu);
  bench.write(kBlankHi, 1);
  bench.pulse_reset();
  check(bench.read(kBlankLo) == 0 && bench.read(kBlankHi) == 0, "mask cleared by a core reset");
}

}  // namespace

int main(int argc, char **argv) {
  std::vector<std::string> names;
  uint64_t seed = 1;
  for (int a = 1; a < argc; ++a) {
    if (argv[a][0] == '+') continue;
    if (std::isdigit(static_cast<unsigned char>(argv[a][0]))) {
      seed = std::strtoull(argv[a], nullptr, 10);
    } else {
      names.emplace_back(argv[a]);
    }
  }
  if (names.empty()) names = {"refusals", "reset", "galileo"};

  Bench bench(seed, argc, argv);
  for (const auto &name : names) {
    std::printf("test %s, seed %llu\n", name.c_str(), static_cast<unsigned long long>(seed));
    if (name == "refusals") {
      test_refusals(bench, seed);
    } else if (name == "preload") {
      test_preload(bench, seed);
    } else if (name == "reset") {
      test_reset(bench, argc, argv);
    } else if (name == "gap_edges") {
      test_gap_edges(bench, seed);
    } else if (name == "blank_regs") {
      test_blank_regs(bench, seed);
    } else if (name == "galileo" || name == "l1c" || name == "galileo_m1" || name == "l1c_n2" ||
               name == "l1c_m10" || name == "galileo_n2") {
      Scenario scenario;
      scenario.seed = static_cast<int>(seed);
      if (name.rfind("l1c", 0) == 0) {
        scenario.kind = tb::SignalKind::kGpsL1c;
        scenario.settings.period_ms = 10;
      }
      if (name == "galileo_m1") scenario.settings.coherent = 1;
      if (name == "l1c_n2" || name == "galileo_n2") scenario.settings.blocks = 2;
      if (name == "l1c_m10") scenario.settings.coherent = 10;
      run_trial(bench, scenario, name.c_str());
    } else {
      std::printf("  unknown test\n");
      ++failed;
    }
  }
  check(bench.timeouts() == 0, "register accesses answered");
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
