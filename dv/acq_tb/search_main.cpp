// Acquisition search tests

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <string>
#include <vector>

#include "cg_acq_search.h"
#include "cg_fe_model.h"
#include "search_bench.h"
#include "synth.h"

namespace acq_tb {
int search_window_exponents(int argc, char **argv);
}  // namespace acq_tb

namespace {

namespace acq = cg::acq;
using acq_tb::Target;

constexpr uint64_t kTimeTarget = 8184000;  // 20 ms of core time
constexpr uint64_t kCaptureLead = 200;

int case_failures = 0;
int argc_saved = 0;
char **argv_saved = nullptr;
uint64_t bench_seed = 1;

#define CHECK_EQ(a, b)                                                                        \
  do {                                                                                        \
    const long long got_ = static_cast<long long>(a);                                         \
    const long long want_ = static_cast<long long>(b);                                        \
    if (got_ != want_) {                                                                      \
      std::printf("  line %d: %s = 0x%llx, expected 0x%llx\n", __LINE__, #a, got_, want_); \
      ++case_failures;                                                                        \
    }                                                                                         \
  } while (0)

#define CHECK(cond)                                                   \
  do {                                                                \
    if (!(cond)) {                                                    \
      std::printf("  line %d: %s does not hold\n", __LINE__, #cond); \
      ++case_failures;                                                \
    }                                                                 \
  } while (0)

std::unique_ptr<Target> new_target() { return acq_tb::make_target(bench_seed, argc_saved, argv_saved); }

// ADC words, or the front end's acquisition tap when it is filled
struct Recorded : acq::InputStream {
  std::vector<int8_t> i;
  std::vector<int8_t> q;
  std::vector<int16_t> tap_i;
  std::vector<int16_t> tap_q;
  void sample(int64_t n, int32_t &si, int32_t &sq) const override {
    const bool inside = n >= 0 && n < static_cast<int64_t>(i.size());
    if (!tap_i.empty()) {
      si = inside ? tap_i[n] : 0;
      sq = inside ? tap_q[n] : 0;
      return;
    }
    si = inside ? acq::kTapScale * i[n] : 0;
    sq = inside ? acq::kTapScale * q[n] : 0;
  }
};

struct Scenario {
  tb::SignalKind kind = tb::SignalKind::kGalileoE1;
  int seed = 1;
  double cn0 = 42.0;
  bool cn0_of_pilot = false;
  acq::SearchSettings settings;
  bool set_doppler = false;
  double doppler = 0.0;
  bool set_phase = false;
  double phase_samples = 0.0;
  bool alternate_overlay = false;
  bool through_tap = false;
  double cw_offset = 0.0;
  double cw_amplitude = 0.0;
  uint32_t scale = 128;
  bool notch = false;  // notch 1 of the front-end model on the CW, settled ahead of the capture
};

// Notch 1 of the front end as the model's trial with the CW sets it
constexpr uint32_t kFeStage = 0x20C;
constexpr uint32_t kFeCommit = 0x210;
constexpr uint32_t kNotch1Ctrl = 0x280;
constexpr uint32_t kNotch1Init = 0x284;
constexpr uint64_t kNotchLead = 409200;
constexpr uint32_t kNotchCtrl = (250u << 8) | (12u << 16) | (8u << 24);

// Replace the ADC words by the acquisition tap of the front-end model
void pass_notch(Recorded &input, double cw_offset) {
  cg::FrontEndModel front_end;
  const double turn = 2.0 * std::acos(-1.0) * cw_offset / tb::kSampleRate;
  const uint32_t real = static_cast<uint16_t>(std::lround(16384.0 * std::cos(turn)));
  const uint32_t imaginary = static_cast<uint16_t>(std::lround(16384.0 * std::sin(turn)));
  front_end.write(kNotch1Ctrl, kNotchCtrl);
  front_end.write(kNotch1Init, real | (imaginary << 16));
  front_end.write(kFeStage, 1u << 8);
  front_end.write(kFeCommit, 0);
  input.tap_i.resize(input.i.size());
  input.tap_q.resize(input.q.size());
  for (size_t n = 0; n < input.i.size(); ++n) {
    front_end.step(input.i[n], input.q[n]);
    input.tap_i[n] = static_cast<int16_t>(front_end.taps().n2_i);
    input.tap_q[n] = static_cast<int16_t>(front_end.taps().n2_q);
  }
}

// Synthesized stream and its truth, drawn exactly as the model's own trials draw them
struct Signal {
  Recorded input;
  std::vector<uint32_t> pilot;
  uint64_t start = 0;
  int length = 0;
  double truth_phase = 0.0;
  double truth_bin = 0.0;
};

Signal synthesize(const Scenario &scenario) {
  const auto &settings = scenario.settings;
  const int period = settings.period_ms;
  const bool l1c = scenario.kind == tb::SignalKind::kGpsL1c;
  tb::Synth synth(1000 + scenario.seed + (l1c ? 500 : 0));
  const int sat = synth.add_satellite(scenario.kind, period, l1c ? 1800 : 25);
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  auto &truth = synth.sat(sat);
  truth.cn0_dbhz = scenario.cn0;
  truth.cn0_of_pilot = scenario.cn0_of_pilot;
  truth.doppler_hz = -4900.0 + 9800.0 * uniform(synth.rng());
  truth.code_phase_chips = uniform(synth.rng()) * truth.code_length();
  truth.carrier_phase_cycles = uniform(synth.rng());
  if (scenario.set_doppler) truth.doppler_hz = scenario.doppler;
  if (scenario.alternate_overlay)
    for (size_t b = 0; b < truth.overlay.size(); ++b) truth.overlay[b] = b & 1;
  if (scenario.cw_amplitude > 0.0) synth.add_interferer({scenario.cw_offset, scenario.cw_amplitude, 0.3});

  Signal signal;
  signal.start = 3000 + scenario.seed * 17 + (scenario.notch ? kNotchLead : 0);
  if (scenario.set_phase) {
    const double length_chips = truth.code_length();
    const double at_start =
        scenario.phase_samples / 4.0 - truth.code_rate() * (signal.start - 100) / tb::kSampleRate;
    truth.code_phase_chips = std::fmod(at_start + 1000.0 * length_chips, length_chips);
  }
  signal.length = static_cast<int>((acq::samples_needed(settings) + 3) / 4 * 4);
  const size_t total = signal.start + 10 * static_cast<size_t>(signal.length) + 1;
  signal.input.i.resize(total);
  signal.input.q.resize(total);
  for (size_t n = 0; n < total; ++n) synth.next(signal.input.i[n], signal.input.q[n]);
  if (scenario.notch) pass_notch(signal.input, scenario.cw_offset);
  signal.pilot = tb::Synth::pack(truth.pilot_code);
  signal.truth_phase = 4.0 * std::fmod(truth.chips_at(signal.start - 100), truth.code_length());
  signal.truth_bin = (truth.doppler_hz - settings.doppler_word * 4092000.0 / 4294967296.0) / 125.0;
  return signal;
}

double phase_error(double reported, double truth, int length) {
  double x = std::fmod(reported - truth, static_cast<double>(length));
  if (x > length / 2.0) x -= length;
  if (x < -length / 2.0) x += length;
  return x;
}

uint32_t search_word(const acq::SearchSettings &s) {
  return static_cast<uint32_t>(s.channel) | (static_cast<uint32_t>(s.period_ms) << 8) |
         (static_cast<uint32_t>(s.coherent) << 12) | (static_cast<uint32_t>(s.blocks) << 16);
}

void program(Target &target, const acq::SearchSettings &s, uint32_t ctrl) {
  CHECK(target.write(acq_tb::kAcqSearch, search_word(s)));
  CHECK(target.write(acq_tb::kAcqDoppler, static_cast<uint32_t>(s.doppler_word)));
  CHECK(target.write(acq_tb::kAcqCfar, s.cfar));
  CHECK(target.write(acq_tb::kAcqBlankLo, static_cast<uint32_t>(s.blank)));
  CHECK(target.write(acq_tb::kAcqBlankHi, static_cast<uint32_t>(s.blank >> 32)));
  CHECK(target.write(acq_tb::kAcqCtrl, ctrl));
}

// Every result register against the model's words
void check_results(Target &target, const acq::SearchResult &expected) {
  const auto want = acq::result_words(expected);
  const uint32_t status = target.read(acq_tb::kAcqStatus);
  CHECK_EQ(status & 0x7FDu, want.status);
  CHECK_EQ(target.read(acq_tb::kAcqExponent), want.exponent);
  CHECK_EQ(target.read(acq_tb::kAcqNoiseLo), want.noise_lo);
  CHECK_EQ(target.read(acq_tb::kAcqNoiseHi), want.noise_hi);
  for (int p = 0; p < acq::kPeaks; ++p) {
    CHECK_EQ(target.read(acq_tb::kAcqPeakValue + 0x10 * p), want.value[p]);
    CHECK_EQ(target.read(acq_tb::kAcqPeakCode + 0x10 * p), want.code[p]);
    CHECK_EQ(target.read(acq_tb::kAcqPeakBin + 0x10 * p), want.bin[p]);
  }
}

// Record bytes 4 to 63 against the model; the writer owns the header bytes
void check_record(Target &target, const acq::SearchResult &expected, const acq::SearchSettings &settings,
                  uint64_t date) {
  const auto want = acq::acquisition_record(expected, settings, date, 0);
  const auto records = target.take_records();
  CHECK_EQ(records.size(), 1);
  if (records.empty()) return;
  for (int b = 4; b < 64; ++b)
    if (records[0][b] != want[b]) {
      std::printf("  record byte %d = 0x%02x, expected 0x%02x\n", b, records[0][b], want[b]);
      ++case_failures;
    }
}

// Wait for a search, allowing for L1C with long sums
int64_t wait_search(Target &target, const acq::SearchSettings &s) {
  const uint64_t limit = 4000000ull + 2000000ull * s.period_ms * s.blocks * (s.coherent > 4 ? 3 : 1);
  const int64_t cycles = target.wait_done(limit);
  if (cycles < 0) {
    std::printf("  no ACQ_DONE within %llu cycles\n", static_cast<unsigned long long>(limit));
    ++case_failures;
  }
  return cycles;
}

// Capture the synthesized stream through the tap; true once the snapshot is held
bool capture(Target &target, const Signal &signal, uint32_t scale) {
  target.set_input(&signal.input);
  CHECK(target.next_index() + 64 <= signal.start);
  CHECK(target.write(acq_tb::kAcqScale, scale));
  CHECK(target.write(acq_tb::kAcqLength, static_cast<uint32_t>(signal.length)));
  CHECK(target.write(acq_tb::kAcqCaptureLo, static_cast<uint32_t>(signal.start)));
  CHECK(target.write(acq_tb::kAcqCaptureHi, static_cast<uint32_t>(signal.start >> 32)));
  return true;
}

// Poll ACQ_STATUS until the capture has ended, at 100 cycles per snapshot sample
bool wait_capture(Target &target, const Signal &signal) {
  const uint64_t limit = 100ull * signal.length + 10ull * signal.start + 100000;
  for (uint64_t waited = 0; waited < limit; waited += 20000) {
    if (!(target.read(acq_tb::kAcqStatus) & acq_tb::kStatusCapturing)) return true;
    target.idle(20000);
  }
  std::printf("  capture still running after %llu cycles\n", static_cast<unsigned long long>(limit));
  ++case_failures;
  return false;
}

struct Outcome {
  acq::SearchResult expected;
  std::array<acq::Peak, acq::kPeaks> seen{};
  bool found = false;
  int64_t search_cycles = -1;
};

// Preload or capture, search, compare with the model bit for bit and with the truth
Outcome run_trial(Target &target, const Scenario &scenario) {
  Outcome outcome;
  auto settings = scenario.settings;
  settings.channel = (scenario.seed * 7) % 40;
  const Signal signal = synthesize(scenario);
  target.set_pilot(settings.channel, signal.pilot);

  // Model result on the model's own capture of the same stream
  const auto snapshot = acq::capture(signal.input, signal.start, signal.length, scenario.scale);
  const auto code = acq::code_samples(signal.pilot, settings.period_ms, settings.blank);
  outcome.expected = acq::search(snapshot, code, settings);
  const auto &result = outcome.expected;

  uint64_t started = 0;
  if (scenario.through_tap) {
    capture(target, signal, scenario.scale);
    program(target, settings, acq_tb::kCtrlCapture | acq_tb::kCtrlRecord);
    CHECK(target.write(acq_tb::kAcqStart, 1));
    CHECK((target.read(acq_tb::kAcqStatus) & (acq_tb::kStatusBusy | acq_tb::kStatusCapturing)) ==
          (acq_tb::kStatusBusy | acq_tb::kStatusCapturing));
    if (!wait_capture(target, signal)) {
      target.set_input(nullptr);
      return outcome;
    }
    started = target.cycles();
  } else {
    target.preload(snapshot);
    CHECK_EQ(target.read(acq_tb::kAcqStatus) & 0xFu, acq_tb::kStatusHeld);
    program(target, settings, acq_tb::kCtrlRecord);
    started = target.cycles();
    CHECK(target.write(acq_tb::kAcqStart, 1));
  }
  const int64_t waited = wait_search(target, settings);

  // Stream zeros from here on, because the signal goes out of scope
  target.set_input(nullptr);
  if (waited < 0) return outcome;
  outcome.search_cycles = static_cast<int64_t>(target.cycles() - started);
  target.idle(64);
  CHECK_EQ(target.read(acq_tb::kAcqStatus) & 0xFu, acq_tb::kStatusDone | acq_tb::kStatusHeld);
  CHECK_EQ(target.read(acq_tb::kAcqSnapLo), static_cast<uint32_t>(snapshot.date));
  CHECK_EQ(target.read(acq_tb::kAcqSnapHi), static_cast<uint32_t>(snapshot.date >> 32));
  CHECK_EQ(target.read(acq_tb::kAcqSnapLength), signal.length);
  check_results(target, result);
  check_record(target, result, settings, snapshot.date);
  CHECK_EQ(target.done_pulses(), 1);
  CHECK_EQ(target.port_errors(), 0);

  // Judge the engine's own peaks against the truth
  for (int p = 0; p < acq::kPeaks; ++p) {
    const uint32_t word = target.read(acq_tb::kAcqPeakBin + 0x10 * p);
    auto &peak = outcome.seen[p];
    peak.value = target.read(acq_tb::kAcqPeakValue + 0x10 * p);
    peak.phase = static_cast<uint16_t>(target.read(acq_tb::kAcqPeakCode + 0x10 * p) & 0xFFFFu);
    peak.bin = static_cast<int8_t>(word & 0xFFu);
    peak.valid = (word >> 8) & 1;
    peak.detected = (word >> 9) & 1;
  }
  const int code_samples = acq::kSamplesPerMs * settings.period_ms;
  const int phase = outcome.seen[0].phase;
  const int bin = outcome.seen[0].bin;
  const uint32_t bin_word = outcome.seen[0].detected ? 1u << 9 : 0u;
  // Judge the centre of the reported quarter chip, which is the unbiased estimate
  const double phase_err = phase_error(phase + 0.5, signal.truth_phase, code_samples);
  const double bin_err = bin - signal.truth_bin;
  outcome.found = std::fabs(phase_err) <= 1.0 && std::fabs(bin_err) <= 1.0;
  std::printf("  seed %d: truth phase %8.2f bin %+6.2f, peak phase %5d (%+5.2f) bin %3d (%+5.2f), "
              "detected %d, model peak phase %5d bin %3d, search %lld cycles after the %s, %s\n",
              scenario.seed, signal.truth_phase, signal.truth_bin, phase, phase_err, bin, bin_err,
              (bin_word >> 9) & 1, result.peaks[0].phase, result.peaks[0].bin,
              static_cast<long long>(outcome.search_cycles), scenario.through_tap ? "capture" : "start",
              outcome.found ? "found" : "MISSED");
  return outcome;
}

struct Tally {
  int found = 0;
  int detected = 0;
};

// Run a slice of the seeds under ACQ_SEARCH_FIRST and ACQ_SEARCH_SEEDS, and fail the test
Tally run_seeds(Scenario scenario, const char *label, int first = 1, int last = 10) {
  if (const char *from = std::getenv("ACQ_SEARCH_FIRST")) {
    first = std::max(first, std::atoi(from));
    std::printf("  seeds from %d only\n", first);
    ++case_failures;
  }
  if (const char *limit = std::getenv("ACQ_SEARCH_SEEDS")) {
    last = std::min(last, first - 1 + std::atoi(limit));
    std::printf("  seeds %d to %d only\n", first, last);
    ++case_failures;
  }
  Tally tally;
  for (int seed = first; seed <= last; ++seed) {
    scenario.seed = seed;
    auto target = new_target();
    const Outcome outcome = run_trial(*target, scenario);
    tally.found += outcome.found;
    tally.detected += outcome.found && outcome.seen[0].detected;
  }
  std::printf("  %s: found %d of %d, found and detected %d\n", label, tally.found, last - first + 1,
              tally.detected);
  return tally;
}

// The target names the pilot alone at 42 dB-Hz, with the data at its split
void test_trials_galileo() {
  Scenario scenario;
  scenario.cn0_of_pilot = true;
  const Tally tally = run_seeds(scenario, "Galileo pilot at 42 dB-Hz, M 4, N 1");
  CHECK(tally.found >= 9);
  CHECK(tally.detected == tally.found);
}

// The L1C search leaves out the BOC(6,1) chips of the TMBOC pilot
void test_trials_l1c() {
  Scenario scenario;
  scenario.kind = tb::SignalKind::kGpsL1c;
  scenario.settings.period_ms = 10;
  scenario.settings.blank = tb::kTmbocMask;
  scenario.cn0_of_pilot = true;
  const Tally tally = run_seeds(scenario, "L1C pilot at 42 dB-Hz, M 4, N 1");
  CHECK(tally.found >= 9);
  CHECK(tally.detected == tally.found);
}

// Strong pilot on a bin centre, at zero Doppler and then at +2 kHz
void test_strong() {
  for (double doppler : {0.0, 2000.0}) {
    Scenario scenario;
    scenario.seed = 5;
    scenario.cn0 = 55.0;
    scenario.set_doppler = true;
    scenario.doppler = doppler;
    scenario.set_phase = true;
    scenario.phase_samples = 1000.5;
    scenario.through_tap = true;
    auto target = new_target();
    CHECK(run_trial(*target, scenario).found);
  }
}

// Strong pilots beside a k boundary and between bins, with peaks 1 and 2 apart from peak 0
void test_review_a1() {
  for (double cn0 : {45.0, 48.0}) {
    for (int seed = 1; seed <= 4; ++seed) {
      Scenario scenario;
      scenario.seed = seed;
      scenario.cn0 = cn0;
      scenario.set_doppler = true;
      scenario.doppler = 125.0 * (seed * 7 - 20) + 62.5;
      scenario.set_phase = true;
      scenario.phase_samples = 4092.0 * seed + (seed % 2 ? 1.5 : -2.5);
      auto target = new_target();
      const auto outcome = run_trial(*target, scenario);
      CHECK(outcome.found);
      const auto &peaks = outcome.seen;
      acq::CandidateList list(4 * acq::kSamplesPerMs);
      for (int p = 1; p < acq::kPeaks; ++p) {
        CHECK(!list.neighbours({0.0, peaks[0].phase, peaks[0].bin}, {0.0, peaks[p].phase, peaks[p].bin}));
        CHECK(!peaks[p].detected);
      }
    }
  }
}

// In-band CW 10 dB above the noise, at the reset scale and at a lower one
void test_review_a2() {
  for (uint32_t scale : {128u, 64u}) {
    Scenario scenario;
    scenario.kind = tb::SignalKind::kGpsL1c;
    scenario.settings.period_ms = 10;
    scenario.cw_offset = 1.0e6;
    scenario.cw_amplitude = 26.0;
    scenario.scale = scale;
    std::printf("  scale %u\n", scale);
    const int found = run_seeds(scenario, "L1C signal at 42 dB-Hz, CW at +1 MHz").found;
    if (scale == 64) CHECK(found >= 7);
  }
}

// The same CW at the reset scale with notch 1 of the front end on it ahead of the tap
void test_review_a2_notch() {
  Scenario scenario;
  scenario.kind = tb::SignalKind::kGpsL1c;
  scenario.settings.period_ms = 10;
  scenario.cw_offset = 1.0e6;
  scenario.cw_amplitude = 26.0;
  scenario.notch = true;
  const int found = run_seeds(scenario, "L1C signal at 42 dB-Hz, CW at +1 MHz, notch 1 on, scale 128").found;
  CHECK(found >= 7);
}

// Span 20 is accepted and runs, span 21 is refused and changes nothing
void test_review_a4() {
  auto target = new_target();
  Scenario scenario;
  scenario.kind = tb::SignalKind::kGpsL1c;
  scenario.settings.period_ms = 10;
  scenario.settings.coherent = 1;
  scenario.settings.blocks = 21;
  auto settings = scenario.settings;
  settings.channel = 3;
  CHECK_EQ(acq::span(settings), 21);

  // Capture enough for span 21, so only the bank rule refuses it
  const Signal signal = synthesize(scenario);
  target->set_pilot(settings.channel, signal.pilot);
  capture(*target, signal, 128);

  // Refuse span 21 while nothing runs
  program(*target, settings, acq_tb::kCtrlCapture);
  const uint32_t before = target->read(acq_tb::kAcqStatus);
  CHECK(!target->write(acq_tb::kAcqStart, 1));
  CHECK_EQ(target->read(acq_tb::kAcqStatus), before);
  CHECK_EQ(target->read(acq_tb::kAcqSnapLength), 0);

  // Accept span 20 and see it capture and start searching
  settings.blocks = 20;
  program(*target, settings, acq_tb::kCtrlCapture);
  CHECK(target->write(acq_tb::kAcqStart, 1));
  wait_capture(*target, signal);
  const uint32_t status = target->read(acq_tb::kAcqStatus);
  std::printf("  span 20 accepted, status 0x%03x after the capture\n", status);
  CHECK_EQ(status & 0xFu, acq_tb::kStatusBusy | acq_tb::kStatusHeld);

  // A second start while it runs is refused
  CHECK(!target->write(acq_tb::kAcqStart, 1));

  // Stop the search with a core reset, after which no snapshot is held
  target->core_reset();
  CHECK(!target->write_after_reset(acq_tb::kAcqStart, 1));
  CHECK_EQ(target->read(acq_tb::kAcqStatus), 0);
  CHECK_EQ(target->done_pulses(), 0);
  CHECK(target->take_records().empty());
}

// Overlay flipping at every epoch, with the epoch in every millisecond of the span
void test_epoch_in_span() {
  for (int ms = 0; ms < 4; ++ms) {
    for (double offset : {5.0, 2046.0, 4090.0}) {
      Scenario scenario;
      scenario.seed = 20 + ms;
      scenario.cn0 = 45.0;
      scenario.alternate_overlay = true;
      scenario.set_phase = true;
      scenario.phase_samples = 4092.0 * ms + offset + 0.25;
      auto target = new_target();
      CHECK(run_trial(*target, scenario).found);
    }
  }

  // Shorter blocks, each of which must stay inside its code period
  for (int coherent : {2, 1}) {
    for (int ms = 0; ms < 4; ++ms) {
      Scenario scenario;
      scenario.seed = 30 + ms;
      scenario.cn0 = 45.0;
      scenario.settings.coherent = coherent;
      scenario.settings.blocks = 4 / coherent;
      scenario.alternate_overlay = true;
      scenario.set_phase = true;
      scenario.phase_samples = 4092.0 * ms + 2046.25;
      std::printf("  M %d, N %d, epoch in millisecond %d\n", coherent, 4 / coherent, ms);
      auto target = new_target();
      CHECK(run_trial(*target, scenario).found);
    }
  }
}

// Place peak 0 just below and just above the end of the code period, and
// check that its own cells across the wrap do not come back as peaks 1 and 2
void test_peak_wrap() {
  for (double phase : {16366.25, 1.25}) {
    Scenario scenario;
    scenario.seed = 23;
    scenario.cn0 = 45.0;
    scenario.alternate_overlay = true;
    scenario.set_phase = true;
    scenario.phase_samples = phase;
    auto target = new_target();
    const auto outcome = run_trial(*target, scenario);
    CHECK(outcome.found);
    acq::CandidateList list(4 * acq::kSamplesPerMs);
    const auto &peaks = outcome.seen;
    for (int p = 1; p < acq::kPeaks; ++p)
      CHECK(!list.neighbours({0.0, peaks[0].phase, peaks[0].bin}, {0.0, peaks[p].phase, peaks[p].bin}));
  }
}

void test_l1c_m10() {
  Scenario scenario;
  scenario.kind = tb::SignalKind::kGpsL1c;
  scenario.settings.period_ms = 10;
  scenario.settings.coherent = 10;
  CHECK(run_seeds(scenario, "L1C signal at 42 dB-Hz, M 10, N 1").found >= 9);
}

void test_l1c_n2() {
  Scenario scenario;
  scenario.kind = tb::SignalKind::kGpsL1c;
  scenario.settings.period_ms = 10;
  scenario.settings.blocks = 2;
  CHECK(run_seeds(scenario, "L1C signal at 42 dB-Hz, M 4, N 2").found >= 9);
}

// A capture or a held snapshot one row short is refused, and exactly long enough is accepted
void test_snapshot_length() {
  auto target = new_target();
  Scenario scenario;
  acq::SearchSettings settings = scenario.settings;
  settings.channel = 11;
  const Signal signal = synthesize(scenario);
  const int needed = static_cast<int>(acq::samples_needed(settings));
  target->set_pilot(settings.channel, signal.pilot);

  // Refuse a capture that is too short
  Signal shorter = signal;
  shorter.length = signal.length - 4;
  capture(*target, shorter, 128);
  program(*target, settings, acq_tb::kCtrlCapture);
  CHECK(!target->write(acq_tb::kAcqStart, 1));
  CHECK_EQ(target->read(acq_tb::kAcqStatus), 0);

  // Hold a short snapshot with a search that fits it, then ask for one that does not
  const auto full = acq::capture(signal.input, signal.start, signal.length, 128);
  acq::Snapshot short_snapshot = full;
  short_snapshot.samples.resize(shorter.length);
  auto small = settings;
  small.coherent = 1;
  CHECK(acq::samples_needed(small) <= static_cast<uint64_t>(shorter.length));
  target->preload(short_snapshot);
  program(*target, small, 0);
  CHECK(target->write(acq_tb::kAcqStart, 1));
  CHECK(wait_search(*target, small) >= 0);
  target->idle(64);
  check_results(*target, acq::search(short_snapshot, acq::code_samples(signal.pilot, 4), small));
  CHECK_EQ(target->read(acq_tb::kAcqSnapLength), shorter.length);
  const uint32_t status = target->read(acq_tb::kAcqStatus);
  const uint32_t value = target->read(acq_tb::kAcqPeakValue);
  program(*target, settings, 0);
  CHECK(!target->write(acq_tb::kAcqStart, 1));
  CHECK_EQ(target->read(acq_tb::kAcqStatus), status);
  CHECK_EQ(target->read(acq_tb::kAcqPeakValue), value);
  CHECK_EQ(target->done_pulses(), 1);
  std::printf("  %d samples needed, %d held: refused\n", needed, shorter.length);

  // Accept a snapshot of exactly the length needed, then stop it with a core reset
  acq::Snapshot exact = full;
  exact.samples.resize(signal.length);
  target->preload(exact);
  CHECK_EQ(target->read(acq_tb::kAcqSnapLength), signal.length);
  CHECK(target->write(acq_tb::kAcqStart, 1));
  CHECK_EQ(target->read(acq_tb::kAcqStatus) & 0xFu, acq_tb::kStatusBusy | acq_tb::kStatusHeld);
  target->core_reset();
  std::printf("  %d samples held: accepted\n", signal.length);
}

// Record held off after a search, then settings written during the next search
void test_record_hold() {
  auto target = new_target();
  Scenario scenario;
  scenario.seed = 3;
  auto settings = scenario.settings;
  settings.channel = 21;
  const Signal signal = synthesize(scenario);
  target->set_pilot(settings.channel, signal.pilot);
  const auto snapshot = acq::capture(signal.input, signal.start, signal.length, 128);
  const auto code = acq::code_samples(signal.pilot, 4);

  // Hold the record off, so busy stays set after ACQ_DONE
  capture(*target, signal, 128);
  program(*target, settings, acq_tb::kCtrlCapture | acq_tb::kCtrlRecord);
  target->hold_records(true);
  CHECK(target->write(acq_tb::kAcqStart, 1));
  wait_capture(*target, signal);
  CHECK(wait_search(*target, settings) >= 0);
  target->idle(2000);
  const auto first = acq::search(snapshot, code, settings);
  CHECK_EQ(target->read(acq_tb::kAcqStatus) & 0xFu, acq_tb::kStatusBusy | acq_tb::kStatusDone | acq_tb::kStatusHeld);
  CHECK_EQ(target->read(acq_tb::kAcqPeakValue), acq::result_words(first).value[0]);
  CHECK(!target->write(acq_tb::kAcqStart, 1));
  CHECK(target->take_records().empty());

  // Start in the cycle after the record is taken, on the held snapshot
  auto second = settings;
  second.coherent = 2;
  second.blocks = 2;
  second.doppler_word = static_cast<int32_t>(std::llround(1000.0 * 4294967296.0 / 4092000.0));
  second.cfar = 200;
  CHECK(target->write(acq_tb::kAcqSearch, search_word(second)));
  CHECK(target->write(acq_tb::kAcqDoppler, static_cast<uint32_t>(second.doppler_word)));
  CHECK(target->write(acq_tb::kAcqCfar, second.cfar));
  CHECK(target->write(acq_tb::kAcqCtrl, 0));
  CHECK(target->write_after_record(acq_tb::kAcqStart, 1));
  check_record(*target, first, settings, snapshot.date);

  // Write other settings while it runs; the old result stays readable
  target->idle(100000);
  CHECK_EQ(target->read(acq_tb::kAcqStatus) & 0xFu, acq_tb::kStatusBusy | acq_tb::kStatusHeld);
  CHECK_EQ(target->read(acq_tb::kAcqPeakValue), acq::result_words(first).value[0]);
  CHECK_EQ(target->read(acq_tb::kAcqNoiseLo), acq::result_words(first).noise_lo);
  acq::SearchSettings third;
  third.channel = 12;
  third.period_ms = 10;
  third.coherent = 3;
  third.blocks = 5;
  third.doppler_word = -5000;
  third.cfar = 1;
  program(*target, third, acq_tb::kCtrlCapture | acq_tb::kCtrlRecord);
  CHECK(wait_search(*target, second) >= 0);
  target->idle(64);
  check_results(*target, acq::search(snapshot, code, second));
  CHECK(target->take_records().empty());
  CHECK_EQ(target->done_pulses(), 2);
  CHECK_EQ(target->port_errors(), 0);
}

// Capture lead at its edges and a second start while busy
void test_start_checks() {
  auto target = new_target();
  Scenario scenario;
  auto settings = scenario.settings;
  settings.channel = 39;
  Signal signal = synthesize(scenario);
  target->set_pilot(settings.channel, signal.pilot);
  target->set_input(&signal.input);
  target->idle(1000);

  // Refuse a lead of 63 samples over the last strobe
  CHECK(target->write(acq_tb::kAcqLength, static_cast<uint32_t>(signal.length)));
  CHECK(target->write(acq_tb::kAcqCaptureHi, 0));
  program(*target, settings, acq_tb::kCtrlCapture);
  target->align_to_strobe();
  CHECK(target->write(acq_tb::kAcqCaptureLo, static_cast<uint32_t>(target->next_index() - 1 + 63)));
  CHECK(!target->write(acq_tb::kAcqStart, 1));
  CHECK_EQ(target->read(acq_tb::kAcqStatus), 0);

  // Refuse a search of a snapshot that is not held, and an ACQ_LENGTH of 0
  program(*target, settings, 0);
  CHECK(!target->write(acq_tb::kAcqStart, 1));
  CHECK(target->write(acq_tb::kAcqLength, 0));
  CHECK_EQ(target->read(acq_tb::kAcqLength), 0);
  CHECK(target->write(acq_tb::kAcqCaptureLo, static_cast<uint32_t>(target->next_index() + 1000)));
  program(*target, settings, acq_tb::kCtrlCapture);
  CHECK(!target->write(acq_tb::kAcqStart, 1));

  // Store at most 130,944 samples
  CHECK(target->write(acq_tb::kAcqLength, 0x3FFFC));
  CHECK_EQ(target->read(acq_tb::kAcqLength), acq::kSnapshotMax);

  // Refuse the settings outside their ranges
  const acq::SearchSettings bad[] = {
      {40, 4, 4, 1, 0, acq::kCfarReset}, {0, 0, 1, 1, 0, acq::kCfarReset}, {0, 11, 4, 1, 0, acq::kCfarReset},
      {0, 4, 0, 1, 0, acq::kCfarReset},  {0, 4, 5, 1, 0, acq::kCfarReset}, {0, 4, 4, 0, 0, acq::kCfarReset},
  };
  CHECK(target->write(acq_tb::kAcqCaptureLo, static_cast<uint32_t>(target->next_index() + 1000)));
  for (const auto &b : bad) {
    program(*target, b, acq_tb::kCtrlCapture);
    CHECK(!target->write(acq_tb::kAcqStart, 1));
  }
  CHECK_EQ(target->read(acq_tb::kAcqStatus), 0);

  // Accept a lead of exactly 64, then refuse a second start while it runs
  Recorded shifted;
  const uint64_t base = target->next_index() + 300;
  shifted.i.assign(base, 0);
  shifted.q.assign(base, 0);
  shifted.i.insert(shifted.i.end(), signal.input.i.begin(), signal.input.i.end());
  shifted.q.insert(shifted.q.end(), signal.input.q.begin(), signal.input.q.end());
  target->set_input(&shifted);
  target->idle(10ull * (base - 64 - target->next_index()));
  CHECK(target->write(acq_tb::kAcqLength, static_cast<uint32_t>(signal.length)));
  program(*target, settings, acq_tb::kCtrlCapture);
  target->align_to_strobe();
  const uint64_t start = target->next_index() - 1 + 64;
  CHECK(target->write(acq_tb::kAcqCaptureLo, static_cast<uint32_t>(start)));
  CHECK(target->write(acq_tb::kAcqStart, 1));
  CHECK(!target->write(acq_tb::kAcqStart, 1));
  CHECK_EQ(target->read(acq_tb::kAcqSnapLo), static_cast<uint32_t>(start - 100));
  Signal moved = signal;
  moved.input = shifted;
  moved.start = start;
  wait_capture(*target, moved);
  CHECK(!target->write(acq_tb::kAcqStart, 1));
  CHECK(wait_search(*target, settings) >= 0);
  const auto snapshot = acq::capture(shifted, start, signal.length, 128);
  check_results(*target, acq::search(snapshot, acq::code_samples(signal.pilot, 4), settings));
  CHECK_EQ(target->done_pulses(), 1);
}

// A silent tap gives the hand-worked peaks of an all-zero snapshot
void test_silent() {
  auto target = new_target();
  Scenario scenario;
  auto settings = scenario.settings;
  settings.channel = 0;
  Signal signal = synthesize(scenario);
  std::fill(signal.input.i.begin(), signal.input.i.end(), 0);
  std::fill(signal.input.q.begin(), signal.input.q.end(), 0);
  target->set_pilot(settings.channel, signal.pilot);
  capture(*target, signal, 128);
  program(*target, settings, acq_tb::kCtrlCapture);
  CHECK(target->write(acq_tb::kAcqStart, 1));
  wait_capture(*target, signal);
  CHECK(wait_search(*target, settings) >= 0);
  CHECK_EQ(target->read(acq_tb::kAcqExponent), 1);
  CHECK_EQ(target->read(acq_tb::kAcqNoiseLo), 0);
  CHECK_EQ(target->read(acq_tb::kAcqNoiseHi), 0);
  const uint32_t phases[] = {0, 14320, 15344};
  for (int p = 0; p < acq::kPeaks; ++p) {
    CHECK_EQ(target->read(acq_tb::kAcqPeakValue + 0x10 * p), 0);
    CHECK_EQ(target->read(acq_tb::kAcqPeakCode + 0x10 * p), phases[p] | ((phases[p] >> 2) << 16));
    CHECK_EQ(target->read(acq_tb::kAcqPeakBin + 0x10 * p), 0xD8u | (1u << 8));
  }
  CHECK_EQ(target->read(acq_tb::kAcqStatus), acq_tb::kStatusDone | acq_tb::kStatusHeld | (7u << 4));
}

// A core reset mid-search, then a start in the first cycle after it
void test_reset_mid_search() {
  auto target = new_target();
  Scenario scenario;
  auto settings = scenario.settings;
  settings.channel = 25;
  const Signal signal = synthesize(scenario);
  target->set_pilot(settings.channel, signal.pilot);
  capture(*target, signal, 128);
  program(*target, settings, acq_tb::kCtrlCapture | acq_tb::kCtrlRecord);
  CHECK(target->write(acq_tb::kAcqStart, 1));
  wait_capture(*target, signal);
  target->idle(500000);
  CHECK_EQ(target->read(acq_tb::kAcqStatus) & 0xFu, acq_tb::kStatusBusy | acq_tb::kStatusHeld);

  // Reset and start on the cleared registers, which hold no snapshot
  target->core_reset();
  CHECK(!target->write_after_reset(acq_tb::kAcqStart, 1));
  CHECK_EQ(target->read(acq_tb::kAcqStatus), 0);
  CHECK_EQ(target->read(acq_tb::kAcqSearch), (4u << 8) | (4u << 12) | (1u << 16));
  CHECK_EQ(target->read(acq_tb::kAcqCfar), acq::kCfarReset);
  CHECK_EQ(target->read(acq_tb::kAcqScale), 128);
  CHECK_EQ(target->read(acq_tb::kAcqLength), acq::kSnapshotMax);
  CHECK_EQ(target->read(acq_tb::kAcqSnapLength), 0);
  CHECK_EQ(target->read(acq_tb::kAcqPeakValue), 0);
  target->idle(3000000);
  CHECK_EQ(target->done_pulses(), 0);
  CHECK(target->take_records().empty());

  // Reset again and capture from the first cycle after it, then search to the end
  Scenario later = scenario;
  later.seed = 2;
  Signal next = synthesize(later);
  const uint64_t base = target->next_index() + 1000;
  Recorded shifted;
  shifted.i.assign(base, 0);
  shifted.q.assign(base, 0);
  shifted.i.insert(shifted.i.end(), next.input.i.begin(), next.input.i.end());
  shifted.q.insert(shifted.q.end(), next.input.q.begin(), next.input.q.end());
  next.input = shifted;
  next.start += base;
  target->set_pilot(settings.channel, next.pilot);
  capture(*target, next, 128);
  program(*target, settings, acq_tb::kCtrlCapture);
  target->core_reset();
  CHECK(!target->write_after_reset(acq_tb::kAcqStart, 1));
  capture(*target, next, 128);
  program(*target, settings, acq_tb::kCtrlCapture);
  CHECK(target->write(acq_tb::kAcqStart, 1));
  wait_capture(*target, next);
  CHECK(wait_search(*target, settings) >= 0);
  const auto snapshot = acq::capture(next.input, next.start, next.length, 128);
  check_results(*target, acq::search(snapshot, acq::code_samples(next.pilot, 4), settings));
  CHECK_EQ(target->done_pulses(), 1);
}

// A core reset halfway through a capture leaves nothing held
void test_reset_mid_capture() {
  auto target = new_target();
  Scenario scenario;
  auto settings = scenario.settings;
  settings.channel = 17;
  const Signal signal = synthesize(scenario);
  target->set_pilot(settings.channel, signal.pilot);
  capture(*target, signal, 128);
  program(*target, settings, acq_tb::kCtrlCapture | acq_tb::kCtrlRecord);
  CHECK(target->write(acq_tb::kAcqStart, 1));
  target->idle(10ull * signal.start + 50ull * signal.length);
  CHECK_EQ(target->read(acq_tb::kAcqStatus) & 0xFu, acq_tb::kStatusBusy | acq_tb::kStatusCapturing);
  target->core_reset();
  CHECK(!target->write_after_reset(acq_tb::kAcqStart, 1));
  CHECK_EQ(target->read(acq_tb::kAcqStatus), 0);
  CHECK_EQ(target->read(acq_tb::kAcqSnapLo), 0);
  CHECK_EQ(target->read(acq_tb::kAcqSnapLength), 0);
  target->idle(100ull * signal.length);
  CHECK_EQ(target->read(acq_tb::kAcqStatus), 0);
  CHECK_EQ(target->done_pulses(), 0);
  CHECK(target->take_records().empty());
}

// Core cycles from the ACQ_START write to ACQ_DONE on a preloaded snapshot
void test_search_time() {
  if (!new_target()->measures_time()) {
    std::printf("  the model stand-in takes no time, so nothing is measured\n");
    ++case_failures;
    return;
  }
  for (int period : {4, 10}) {
    auto target = new_target();
    Scenario scenario;
    scenario.kind = period == 4 ? tb::SignalKind::kGalileoE1 : tb::SignalKind::kGpsL1c;
    scenario.settings.period_ms = period;
    const Outcome outcome = run_trial(*target, scenario);
    const int64_t cycles = outcome.search_cycles;
    std::printf("  K %d, M 4, N 1: %lld core cycles from the ACQ_START write to ACQ_DONE (%.2f ms, target %llu)\n",
                period, static_cast<long long>(cycles), cycles / 409200.0,
                static_cast<unsigned long long>(kTimeTarget));
    CHECK(cycles >= 0 && static_cast<uint64_t>(cycles) <= kTimeTarget);
  }
}

struct Case {
  const char *name;
  std::function<void()> run;
};

}  // namespace

int main(int argc, char **argv) {
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  argc_saved = argc;
  argv_saved = argv;
  const Case cases[] = {
      {"search_strong", test_strong},
      {"search_trials_galileo_42", test_trials_galileo},
      {"search_trials_l1c_42", test_trials_l1c},
      {"search_review_a1", test_review_a1},
      {"search_review_a2", test_review_a2},
      {"search_review_a2_notch", test_review_a2_notch},
      {"search_review_a4", test_review_a4},
      {"search_epoch_in_span", test_epoch_in_span},
      {"search_peak_wrap", test_peak_wrap},
      {"search_l1c_m10", test_l1c_m10},
      {"search_l1c_n2", test_l1c_n2},
      {"search_snapshot_length", test_snapshot_length},
      {"search_record_hold", test_record_hold},
      {"search_start_checks", test_start_checks},
      {"search_silent", test_silent},
      {"search_reset_mid_capture", test_reset_mid_capture},
      {"search_reset_mid_search", test_reset_mid_search},
      {"search_time", test_search_time},
      {"search_window_exponents", [] { case_failures += acq_tb::search_window_exponents(argc_saved, argv_saved); }},
  };
  std::vector<std::string> selected;
  for (int i = 1; i < argc; ++i) {
    if (argv[i][0] == '+') continue;
    if (std::strcmp(argv[i], "--list") == 0) {
      for (const auto &c : cases) std::printf("%s\n", c.name);
      return 0;
    }
    selected.emplace_back(argv[i]);
  }
  for (const auto &name : selected) {
    bool known = false;
    for (const auto &c : cases) known |= name == c.name;
    if (!known) {
      std::printf("unknown test %s\n0 passed, 1 failed\n", name.c_str());
      return 1;
    }
  }
  int passed = 0;
  int failed = 0;
  for (const auto &c : cases) {
    bool run = selected.empty();
    for (const auto &name : selected) run |= name == c.name;
    if (!run) continue;
    std::printf("%s (%s)\n", c.name, new_target()->name());
    case_failures = 0;
    c.run();
    std::printf("  %s\n", case_failures == 0 ? "pass" : "FAIL");
    (case_failures == 0 ? passed : failed)++;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 && passed > 0 ? 0 : 1;
}
