// Front-end model against its twin and the notch figures

#include <algorithm>
#include <array>
#include <cmath>
#include <complex>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <random>
#include <vector>

#include "cg_fe_model.h"
#include "cg_model.h"
#include "synth.h"

namespace {

using Complex = std::complex<double>;

constexpr double kSampleRate = 40.92e6;
constexpr double kTwoPi = 6.283185307179586476925286766559;

// Notch figures of the specification, for one CW of 1,000 input LSB 40 dB
// above the noise, a = 230 and mu = 8, over samples 20,000 to 40,000
constexpr double kCwAmplitudeAdc = 1000.0 / 16.0;
constexpr double kMaxFreqErrorHz = 5e3;
constexpr double kMinSuppressionDb = 40.0;
constexpr double kMaxNoiseRiseDb = 1.0;
constexpr double kRangeHz = 18e6;
constexpr double kSweepHzPerS = 1e9;
constexpr uint64_t kFirst = 20000;
constexpr uint64_t kLast = 40000;

constexpr uint32_t kFeStage = 0x20C;
constexpr uint32_t kFeCommit = 0x210;
constexpr uint32_t kDcCtrl = 0x220;
constexpr uint32_t kDcI = 0x224;
constexpr uint32_t kDcQ = 0x228;
constexpr uint32_t kNotchCtrl = 0x280;
constexpr uint32_t kNotchInit = 0x284;
constexpr uint32_t kNotchDet = 0x288;
constexpr uint32_t kModeOn = 1;
constexpr uint32_t kModeAuto = 2;

int failures = 0;
int passes = 0;

void check(bool condition, const char *format, double a = 0.0, double b = 0.0) {
  if (condition) {
    ++passes;
    return;
  }
  ++failures;
  std::printf("FAIL: ");
  std::printf(format, a, b);
  std::printf("\n");
}

double db(double ratio) { return 10.0 * std::log10(ratio); }

// Figures of one run of notch 1 against a CW, from the bit-exact model and
// from the twin on the same ADC samples
struct Figures {
  double freq_error_hz = 0.0;
  double suppression_db = 0.0;
  double noise_rise_db = 0.0;
};

struct NotchRun {
  Figures exact;
  Figures twin;
};

// CW phase at sample n, with an optional linear sweep
double cw_phase(double freq_hz, double sweep_hz_per_s, uint64_t n) {
  const double t = static_cast<double>(n) / kSampleRate;
  return freq_hz * t + 0.5 * sweep_hz_per_s * t * t;
}

NotchRun run_notch(double freq_hz, double sweep_hz_per_s, uint32_t init, uint64_t seed) {
  tb::Synth synth(seed);
  tb::Interferer cw;
  cw.freq_hz = freq_hz;
  cw.amplitude = kCwAmplitudeAdc;
  synth.add_interferer(cw);
  synth.set_noise_sigma(kCwAmplitudeAdc / std::sqrt(2.0 * 1e4));

  cg::FrontEndModel model;
  model.write(kNotchInit, init);
  model.write(kNotchDet, 0x7FFFFFFF);
  model.write(kFeStage, kModeOn << 8);
  model.write(kFeCommit, 0);
  cg::FrontEndTwin twin;
  cg::FeSettings settings;
  settings.stage = kModeOn << 8;
  settings.notch_init[0] = init;
  twin.configure(settings);

  // Project input and outputs on the CW over the window
  Complex in_tone, exact_tone, twin_tone;
  std::vector<Complex> in, exact, twinned, tone;
  double exact_freq = 0.0, twin_freq = 0.0;
  for (uint64_t n = 0; n <= kLast; ++n) {
    int8_t i = 0, q = 0;
    synth.next(i, q);
    if (sweep_hz_per_s != 0.0) {
      // Regenerate the swept CW for the next sample
      const double t1 = static_cast<double>(n + 1) / kSampleRate;
      synth.interferers()[0].freq_hz = freq_hz + 0.5 * sweep_hz_per_s * t1;
    }
    model.step(i, q);
    const Complex x(16.0 * i, 16.0 * q);
    const Complex y = twin.step(x);
    if (n < kFirst) continue;
    const cg::FrontEndModel::Taps &taps = model.taps();
    const Complex w = std::polar(1.0, -kTwoPi * cw_phase(freq_hz, sweep_hz_per_s, n));
    in.push_back(x);
    exact.push_back(Complex(taps.n1_i, taps.n1_q));
    twinned.push_back(y);
    tone.push_back(w);
    const double now = freq_hz + sweep_hz_per_s * static_cast<double>(n) / kSampleRate;
    const cg::NotchState &state = model.notch(0);
    exact_freq = std::max(exact_freq, std::abs(cg::notch_frequency(state.zsr(), state.zsi()) - now));
    const Complex z = twin.notch(0).z;
    twin_freq = std::max(twin_freq, std::abs(std::arg(z) / kTwoPi * kSampleRate - now));
  }

  auto figures = [&](const std::vector<Complex> &out, double worst_freq) {
    const double count = static_cast<double>(out.size());
    Complex tone_in, tone_out;
    for (size_t n = 0; n < out.size(); ++n) {
      tone_in += in[n] * tone[n];
      tone_out += out[n] * tone[n];
    }
    tone_in /= count;
    tone_out /= count;
    double noise_in = 0.0, noise_out = 0.0;
    for (size_t n = 0; n < out.size(); ++n) {
      noise_in += std::norm(in[n] - tone_in * std::conj(tone[n]));
      noise_out += std::norm(out[n] - tone_out * std::conj(tone[n]));
    }
    Figures f;
    f.freq_error_hz = worst_freq;
    f.suppression_db = db(std::norm(tone_in) / std::max(std::norm(tone_out), 1e-30));
    f.noise_rise_db = db(noise_out / noise_in);
    return f;
  };
  return NotchRun{figures(exact, exact_freq), figures(twinned, twin_freq)};
}

void report(const char *what, const NotchRun &run) {
  for (const auto &[name, f] : {std::pair{"model", run.exact}, std::pair{"twin", run.twin}}) {
    std::printf("fe_selftest: %-28s %-5s freq error %8.0f Hz, suppression %6.1f dB, noise %+5.2f dB\n", what, name,
                f.freq_error_hz, f.suppression_db, f.noise_rise_db);
  }
}

// Reset state: every stage off, each strobe the old requantizer's value
void test_reset_passthrough() {
  cg::FrontEndModel model;
  std::mt19937 rng(5);
  int wrong = 0;
  for (int n = 0; n < 20000; ++n) {
    const int8_t i = static_cast<int8_t>(rng());
    const int8_t q = static_cast<int8_t>(rng());
    model.step(i, q);
    auto old = [](int x) { return static_cast<int8_t>(std::clamp((x * 16 + 128) >> 8, -7, 7)); };
    wrong += model.out_i() != old(i) || model.out_q() != old(q);
  }
  std::printf("fe_selftest: reset state, %d of 20000 samples differ from the plain requantizer\n", wrong);
  check(wrong == 0, "reset chain changes %g samples", wrong);
}

void test_notch_figures() {
  // CW 100 kHz off the start value of notch 1 at +6.1 MHz
  const uint32_t init = 0x338725F5;
  const NotchRun lobe = run_notch(6.0e6, 0.0, init, 11);
  report("CW at +6.0 MHz", lobe);
  for (const Figures &f : {lobe.exact, lobe.twin}) {
    check(f.freq_error_hz <= kMaxFreqErrorHz, "frequency error %.0f Hz above %.0f Hz", f.freq_error_hz,
          kMaxFreqErrorHz);
    check(f.suppression_db >= kMinSuppressionDb, "suppression %.1f dB below %.0f dB", f.suppression_db,
          kMinSuppressionDb);
    check(f.noise_rise_db <= kMaxNoiseRiseDb, "noise rise %.2f dB above %.1f dB", f.noise_rise_db, kMaxNoiseRiseDb);
  }

  // Tracking range from a start value of 0
  for (double freq : {-kRangeHz, -12e6, -6.1e6, -1e6, 1e6, 6.1e6, 12e6, kRangeHz}) {
    char what[64];
    std::snprintf(what, sizeof what, "start 0, CW at %+.1f MHz", freq / 1e6);
    const NotchRun run = run_notch(freq, 0.0, 0, 13);
    report(what, run);
    check(run.exact.suppression_db >= kMinSuppressionDb, "range: suppression %.1f dB at %.1f MHz",
          run.exact.suppression_db, freq / 1e6);
  }

  // Sweep of 1 MHz/ms across the upper lobe
  const NotchRun sweep = run_notch(5.6e6, kSweepHzPerS, init, 17);
  report("sweep 1 MHz/ms from +5.6 MHz", sweep);
  check(sweep.exact.suppression_db >= kMinSuppressionDb, "sweep: suppression %.1f dB", sweep.exact.suppression_db);
}

// Residual power and tone amplitudes of a joint least-squares fit of two
// tones, from the projections p = sum x conj(b), the power sum x^2 and the
// cross term g = sum conj(b1) b2. Projecting each tone on its own leaks
// the other one into the residual, which is 40 dB below the tones here.
struct TwoToneFit {
  std::array<Complex, 2> amplitude;
  double residual = 0.0;
};

TwoToneFit fit_two_tones(const std::array<Complex, 2> &p, double power, Complex g, double count) {
  const double det = count * count - std::norm(g);
  TwoToneFit fit;
  fit.amplitude[0] = (count * p[0] - g * p[1]) / det;
  fit.amplitude[1] = (count * p[1] - std::conj(g) * p[0]) / det;
  fit.residual = power - std::real(std::conj(fit.amplitude[0]) * p[0] + std::conj(fit.amplitude[1]) * p[1]);
  return fit;
}

// Both notches in auto mode on two CWs near the BOC(6,1) lobes, each 40 dB
// above the noise, as tb/fe_notch_two_cw runs them
struct TwoCwRun {
  std::array<Figures, 2> exact;
  std::array<Figures, 2> twin;
  double exact_noise_db = 0.0;
  double twin_noise_db = 0.0;
};

TwoCwRun run_two_cw(uint64_t seed) {
  const std::array<double, 2> freqs{6.02e6, -6.17e6};
  tb::Synth synth(seed);
  for (double freq : freqs) {
    tb::Interferer cw;
    cw.freq_hz = freq;
    cw.amplitude = kCwAmplitudeAdc;
    cw.phase_cycles = freq > 0 ? 0.1 : 0.6;
    synth.add_interferer(cw);
  }
  synth.set_noise_sigma(kCwAmplitudeAdc / std::sqrt(2.0 * 1e4));

  cg::FeSettings settings;
  settings.stage = (kModeAuto << 8) | (kModeAuto << 10);
  cg::FrontEndModel model;
  model.write(kFeStage, settings.stage);
  model.write(kFeCommit, 0);
  cg::FrontEndTwin twin;
  twin.configure(settings);

  // Project input and outputs on both CWs over the window
  std::array<Complex, 2> in_tone{}, exact_tone{}, twin_tone{};
  double in_power = 0.0, exact_power = 0.0, twin_power = 0.0;
  std::array<double, 2> exact_freq{}, twin_freq{};
  Complex cross;
  uint64_t count = 0;
  for (uint64_t n = 0; n <= kLast; ++n) {
    int8_t i = 0, q = 0;
    synth.next(i, q);
    model.step(i, q);
    const Complex x(16.0 * i, 16.0 * q);
    const Complex y = twin.step(x);
    if (n < kFirst) continue;
    const cg::FrontEndModel::Taps &taps = model.taps();
    const Complex out(taps.n2_i, taps.n2_q);
    in_power += std::norm(x);
    exact_power += std::norm(out);
    twin_power += std::norm(y);
    cross += std::polar(1.0, kTwoPi * (cw_phase(freqs[1], 0.0, n) - cw_phase(freqs[0], 0.0, n)));
    for (int c = 0; c < 2; ++c) {
      const Complex w = std::polar(1.0, -kTwoPi * cw_phase(freqs[c], 0.0, n));
      in_tone[c] += x * w;
      exact_tone[c] += out * w;
      twin_tone[c] += y * w;
      const cg::NotchState &state = model.notch(c);
      exact_freq[c] = std::max(exact_freq[c], std::abs(cg::notch_frequency(state.zsr(), state.zsi()) - freqs[c]));
      twin_freq[c] = std::max(twin_freq[c], std::abs(std::arg(twin.notch(c).z) / kTwoPi * kSampleRate - freqs[c]));
    }
    ++count;
  }

  TwoCwRun run;
  const double samples = static_cast<double>(count);
  const TwoToneFit in = fit_two_tones(in_tone, in_power, cross, samples);
  const TwoToneFit exact = fit_two_tones(exact_tone, exact_power, cross, samples);
  const TwoToneFit twinned = fit_two_tones(twin_tone, twin_power, cross, samples);
  for (int c = 0; c < 2; ++c) {
    run.exact[c].freq_error_hz = exact_freq[c];
    run.twin[c].freq_error_hz = twin_freq[c];
    run.exact[c].suppression_db = db(std::norm(in.amplitude[c]) / std::max(std::norm(exact.amplitude[c]), 1e-30));
    run.twin[c].suppression_db = db(std::norm(in.amplitude[c]) / std::max(std::norm(twinned.amplitude[c]), 1e-30));
  }
  run.exact_noise_db = db(exact.residual / in.residual);
  run.twin_noise_db = db(twinned.residual / in.residual);
  for (int c = 0; c < 2; ++c) {
    run.exact[c].noise_rise_db = run.exact_noise_db;
    run.twin[c].noise_rise_db = run.twin_noise_db;
  }
  return run;
}

void test_two_cw() {
  for (uint64_t seed : {1, 2, 3}) {
    const TwoCwRun run = run_two_cw(seed);
    for (int c = 0; c < 2; ++c) {
      char what[64];
      std::snprintf(what, sizeof what, "two CWs, seed %llu, notch %d", static_cast<unsigned long long>(seed), c + 1);
      report(what, NotchRun{run.exact[c], run.twin[c]});
      for (const Figures &f : {run.exact[c], run.twin[c]}) {
        check(f.freq_error_hz <= kMaxFreqErrorHz, "two CWs: frequency error %.0f Hz above %.0f Hz", f.freq_error_hz,
              kMaxFreqErrorHz);
        check(f.suppression_db >= kMinSuppressionDb, "two CWs: suppression %.1f dB below %.0f dB", f.suppression_db,
              kMinSuppressionDb);
      }
    }
    check(run.exact_noise_db <= kMaxNoiseRiseDb, "two CWs: noise rise %.2f dB above %.1f dB", run.exact_noise_db,
          kMaxNoiseRiseDb);
    check(run.twin_noise_db <= kMaxNoiseRiseDb, "two CWs: twin noise rise %.2f dB above %.1f dB", run.twin_noise_db,
          kMaxNoiseRiseDb);
  }
}

// DC offsets under noise: the rounded update settles on the mean, and the
// twin, which does not round, agrees
void test_dc_bias() {
  constexpr double kOffsetI = 9.3;
  constexpr double kOffsetQ = -5.6;
  constexpr uint32_t kShift = 11;
  constexpr uint64_t kSettle = 100000;
  constexpr uint64_t kAverage = 200000;
  // Rounded updates still settle 0.02 to 0.05 ADC LSB below the twin on
  // these offsets, because every input is a multiple of 4,096 units of d,
  // so the rounding error of a step depends on d alone. A floor update
  // would settle 0.25 ADC LSB below.
  constexpr double kMaxBias = 0.1;
  tb::Synth synth(23);
  synth.set_noise_sigma(8.0);
  synth.set_dc_offset(kOffsetI, kOffsetQ);

  cg::FeSettings settings;
  settings.stage = 1;
  settings.dc_ctrl = kShift;
  cg::FrontEndModel model;
  model.write(kDcCtrl, kShift);
  model.write(kFeStage, settings.stage);
  model.write(kFeCommit, 0);
  cg::FrontEndTwin twin;
  twin.configure(settings);

  // Average the estimates after they have settled, in ADC LSB
  double exact_i = 0.0, exact_q = 0.0, twin_i = 0.0, twin_q = 0.0;
  for (uint64_t n = 0; n < kSettle + kAverage; ++n) {
    int8_t i = 0, q = 0;
    synth.next(i, q);
    model.step(i, q);
    const Complex x(16.0 * i, 16.0 * q);
    const Complex y = twin.step(x);
    if (n < kSettle) continue;
    uint32_t dc_i = 0, dc_q = 0;
    model.read(kDcI, dc_i);
    model.read(kDcQ, dc_q);
    exact_i += static_cast<double>(static_cast<int32_t>(dc_i << 12) >> 12) / 4096.0;
    exact_q += static_cast<double>(static_cast<int32_t>(dc_q << 12) >> 12) / 4096.0;
    const Complex estimate = (x - y) / 16.0;
    twin_i += estimate.real();
    twin_q += estimate.imag();
  }
  const double count = static_cast<double>(kAverage);
  exact_i /= count;
  exact_q /= count;
  twin_i /= count;
  twin_q /= count;
  std::printf("fe_selftest: DC offsets %.2f, %.2f ADC LSB at shift %u: model %.3f, %.3f, twin %.3f, %.3f\n", kOffsetI,
              kOffsetQ, kShift, exact_i, exact_q, twin_i, twin_q);
  check(std::abs(exact_i - twin_i) < kMaxBias && std::abs(exact_q - twin_q) < kMaxBias,
        "DC estimate %.3f away from the twin on I, %.3f on Q", exact_i - twin_i, exact_q - twin_q);
}

// Registers of the blanker cases
constexpr uint32_t kFeApply = 0x214;
constexpr uint32_t kBlankCtrl = 0x230;
constexpr uint32_t kBlankAuto = 0x234;
constexpr uint32_t kBlankCount = 0x238;
constexpr uint32_t kBlankThresh = 0x23C;
constexpr uint32_t kBlankWindow = 0x240;
constexpr uint32_t kAgcCtrl = 0x250;
constexpr uint32_t kAutoStage = 0x6;
constexpr uint32_t kWindowExponent = 8;
constexpr uint32_t kWindow = 1u << kWindowExponent;

// Threshold on noise of 20 ADC LSB per rail with factor 16: four times the
// mean of max(|i|, |q|), 4 * 361, and four window deviations either side
constexpr uint32_t kNoiseThreshold = 1444;
constexpr uint32_t kNoiseBand = 200;
constexpr uint32_t kQuietWindow = 42;

bool near_noise(uint32_t t) { return t + kNoiseBand >= kNoiseThreshold && t <= kNoiseThreshold + kNoiseBand; }

uint32_t read(const cg::FrontEndModel &model, uint32_t addr) {
  uint32_t data = 0;
  model.read(addr, data);
  return data;
}

// The blanker with the automatic threshold written out from the rule on its
// own, for a chain with every other stage off
class BlankerRule {
 public:
  void commit(uint32_t threshold, uint32_t hold, uint32_t factor, uint32_t exponent) {
    threshold_ = threshold;
    hold_setting_ = hold;
    factor_ = factor;
    window_ = 1u << exponent;
    t_ = threshold;
    sum_ = 0;
    passed_ = 0;
    above_zero_ = 0;
    position_ = 0;
  }

  // One ADC sample; true when it is blanked
  bool step(int8_t adc_i, int8_t adc_q) {
    const uint32_t m = static_cast<uint32_t>(std::max(std::abs(16 * adc_i), std::abs(16 * adc_q)));
    bool blanked = false;
    if (m > t_) {
      blanked = true;
      hold_ = hold_setting_;
    } else if (hold_ > 0) {
      blanked = true;
      --hold_;
    }
    if (!blanked) {
      sum_ += m;
      ++passed_;
      if (m != 0) ++above_zero_;
    }
    if (++position_ == window_) {
      const bool measured = 2 * passed_ >= window_ && above_zero_ != 0;
      const uint64_t next = measured ? (sum_ / above_zero_) * factor_ / 4 : 2 * uint64_t(t_) + 1;
      t_ = static_cast<uint32_t>(std::min<uint64_t>(4095, next));
      sum_ = 0;
      passed_ = 0;
      above_zero_ = 0;
      position_ = 0;
    }
    return blanked;
  }

  uint32_t threshold() const { return t_; }

 private:
  uint32_t threshold_ = 0, hold_setting_ = 0, factor_ = 0, window_ = 256;
  uint32_t t_ = 0, hold_ = 0, position_ = 0, passed_ = 0, above_zero_ = 0;
  uint64_t sum_ = 0;
};

// Model and rule side by side on one ADC stream; counts samples on which
// the blanked flag or the threshold differ
struct BlankerPair {
  cg::FrontEndModel model;
  BlankerRule rule;
  int differ = 0;

  void start(uint32_t threshold, uint32_t hold) {
    model.write(kBlankCtrl, threshold | (hold << 16));
    model.write(kBlankAuto, 16u | (0xFFFFu << 16));
    model.write(kAgcCtrl, kWindowExponent | (16u << 8) | (112u << 16));
    model.write(kFeStage, kAutoStage);
    model.write(kFeCommit, 0);
    rule.commit(threshold, hold, 16, kWindowExponent);
  }

  void step(int8_t i, int8_t q) {
    model.step(i, q);
    const bool blanked = rule.step(i, q);
    differ += model.taps().blanked != blanked || read(model, kBlankThresh) != rule.threshold();
  }

  // Threshold and blanked count in the middle of the window after n windows
  void run_windows(tb::Synth &synth, int windows) { run_samples(synth, windows * kWindow); }

  void run_samples(tb::Synth &synth, uint64_t samples) {
    for (uint64_t n = 0; n < samples; ++n) {
      int8_t i = 0, q = 0;
      synth.next(i, q);
      step(i, q);
    }
  }
};

// Settled threshold with factor 16 on noise of sigma ADC LSB per rail: four
// times the mean of m = 16 max(|i|, |q|) of the rounded samples above 0,
// where P(max <= k) = erf((k + 1/2) / (sigma sqrt 2))^2
double settled_threshold(double sigma) {
  double mean = 0.0;
  double zero = 0.0;
  for (int k = 0; k < 128; ++k) {
    const double below = std::erf((k + 0.5) / (sigma * std::sqrt(2.0)));
    if (k == 0) zero = below * below;
    mean += 1.0 - below * below;
  }
  return 4.0 * 16.0 * mean / (1.0 - zero);
}

// Weak noise after a low threshold: the threshold must reach 20 % of its
// settled value and stay there, with few samples blanked. The mean of one
// window moves it by under 4 % rms at these levels, so 20 % is over five of
// those.
struct Settling {
  int reached = 0;
  int left = 0;
  uint32_t worst_window = 0;
};

constexpr double kSettleBand = 0.2;
constexpr uint32_t kWeakQuietWindow = 16;

// Full windows of fixed samples: a fully blanked window doubles the
// threshold and adds 1, and the threshold climbs even from 0
void test_blank_full_window() {
  BlankerPair pair;
  pair.start(1000, 0);
  auto window = [&](int8_t i, int8_t q) {
    for (uint32_t n = 0; n < kWindow; ++n) pair.step(i, q);
  };

  // m = 2,000 above 1,000: all blanked, then all passed at 2,001
  window(125, 0);
  const uint32_t blanked = read(pair.model, kBlankThresh);
  const uint32_t blanked_window = read(pair.model, kBlankWindow);
  window(125, 0);
  const uint32_t passed = read(pair.model, kBlankThresh);
  const uint32_t passed_window = read(pair.model, kBlankWindow);

  // Then magnitudes of 320 and 160: mean 240, times 16 / 4
  for (uint32_t n = 0; n < kWindow; ++n) pair.step(n % 2 == 0 ? 20 : -10, n % 2 == 0 ? -5 : 3);
  const uint32_t mixed = read(pair.model, kBlankThresh);
  std::printf("fe_selftest: blanker from 1000 on m = 2000: %u after the blanked window (%u blanked), %u after the "
              "passed one (%u blanked), %u on m = 320 and 160\n",
              blanked, blanked_window, passed, passed_window, mixed);
  check(blanked == 2 * 1000 + 1 && blanked_window == kWindow, "fully blanked window: threshold %g, blanked %g",
        blanked, blanked_window);
  check(passed == 4095 && passed_window == 0, "passed window: threshold %g, blanked %g", passed, passed_window);
  check(mixed == 240 * 16 / 4, "mean 240: threshold %g", mixed);

  // From 0 on m = 1,008 the threshold is 2^k - 1 after k blanked windows
  // until it passes 1,008, and the next window then passes every sample
  pair.start(0, 20);
  int wrong = 0;
  uint32_t expected = 0;
  int windows = 0;
  while (windows < 12) {
    window(63, -1);
    ++windows;
    expected = expected >= 1008 ? std::min(4095u, 1008u * 16 / 4) : 2 * expected + 1;
    wrong += read(pair.model, kBlankThresh) != expected;
  }
  std::printf("fe_selftest: blanker from 0 on m = 1008: %u after %d windows, %d windows off 2^k - 1\n",
              read(pair.model, kBlankThresh), windows, wrong);
  check(wrong == 0, "climb from 0: %g windows off the doubling", wrong);
  check(pair.differ == 0, "full windows: %g samples differ from the rule", pair.differ);
}

// Noise from a start threshold of 150 with a hold of 20
void test_blank_low_start() {
  constexpr int kClimbWindows = 6;
  for (uint64_t seed : {1, 2, 3}) {
    tb::Synth synth(seed);
    BlankerPair pair;
    pair.start(150, 20);
    int reached = 0;
    int left = 0;
    uint32_t worst_window = 0;
    char trace[256] = "";
    for (int n = 1; n <= 16; ++n) {
      pair.run_windows(synth, 1);
      const uint32_t t = read(pair.model, kBlankThresh);
      if (n <= 8) std::snprintf(trace + std::strlen(trace), sizeof trace - std::strlen(trace), " %u", t);
      if (near_noise(t)) {
        if (reached == 0) reached = n;
      } else if (reached > 0 && left == 0) {
        left = n;
      }
      if (n > kClimbWindows + 1) worst_window = std::max(worst_window, read(pair.model, kBlankWindow));
    }
    std::printf("fe_selftest: blanker from 150, hold 20, seed %llu: thresholds%s; noise band from window %d, at most "
                "%u blanked per window after window %d, %d samples off the rule\n",
                static_cast<unsigned long long>(seed), trace, reached, worst_window, kClimbWindows + 1, pair.differ);
    check(reached > 0 && reached <= kClimbWindows && left == 0, "start at 150: noise band from window %g, left in %g",
          reached, left);
    check(worst_window <= kQuietWindow, "start at 150: %g blanked in a window", worst_window);
    check(pair.differ == 0, "start at 150: %g samples differ from the rule", pair.differ);
  }
}

// Noise, then 600 full-scale samples, then noise alone
void test_blank_burst() {
  for (uint64_t seed : {1, 2, 3}) {
    tb::Synth synth(seed);
    BlankerPair pair;
    pair.start(2000, 20);
    pair.run_windows(synth, 8);
    const uint32_t before = read(pair.model, kBlankThresh);
    const uint32_t window_before = read(pair.model, kBlankWindow);

    // The burst starts 100 samples into the ninth window
    const uint64_t first = synth.index() + 100;
    for (uint64_t n = 0; n < 600; ++n) synth.set_sample(first + n, n % 2 == 0 ? 127 : -128, n % 2 == 0 ? 120 : -120);
    // Follow it over the four windows that hold the burst. The first of
    // them blanks the 156 burst samples it holds, more than half, so it
    // doubles the threshold.
    char trace[256] = "";
    uint32_t first_threshold = 0;
    uint32_t first_blanked = 0;
    for (int n = 0; n < 4; ++n) {
      pair.run_windows(synth, 1);
      const uint32_t blanked = read(pair.model, kBlankWindow);
      if (n == 0) {
        first_threshold = read(pair.model, kBlankThresh);
        first_blanked = blanked;
      }
      std::snprintf(trace + std::strlen(trace), sizeof trace - std::strlen(trace), " %u (%u)",
                    read(pair.model, kBlankThresh), blanked);
    }
    pair.run_windows(synth, 9);
    const uint32_t after = read(pair.model, kBlankThresh);
    const uint32_t window_after = read(pair.model, kBlankWindow);
    std::printf("fe_selftest: blanker burst, seed %llu: threshold %u before (%u blanked), then%s, %u nine windows "
                "later (%u blanked), %d samples off the rule\n",
                static_cast<unsigned long long>(seed), before, window_before, trace, after, window_after, pair.differ);
    check(near_noise(before) && window_before == 0, "burst: threshold %g before it, %g blanked", before,
          window_before);
    check(2 * first_blanked > kWindow && first_threshold == 2 * before + 1,
          "burst: %g blanked in its first window, then threshold %g", first_blanked, first_threshold);
    check(near_noise(after) && window_after <= kQuietWindow, "burst: threshold %g after it, %g blanked", after,
          window_after);
    check(pair.differ == 0, "burst: %g samples differ from the rule", pair.differ);
  }
}

// Follow the threshold over some windows of weak noise
Settling follow_weak_noise(BlankerPair &pair, tb::Synth &synth, int windows, int settle_by, char *trace,
                           size_t trace_size) {
  const double expected = settled_threshold(synth.noise_sigma());
  Settling result;
  for (int n = 1; n <= windows; ++n) {
    pair.run_windows(synth, 1);
    const uint32_t t = read(pair.model, kBlankThresh);
    const uint32_t blanked = read(pair.model, kBlankWindow);
    if (n <= 10) std::snprintf(trace + std::strlen(trace), trace_size - std::strlen(trace), " %u (%u)", t, blanked);
    const bool near = std::abs(t - expected) <= kSettleBand * expected;
    if (near) {
      if (result.reached == 0) result.reached = n;
    } else if (result.reached > 0 && result.left == 0) {
      result.left = n;
    }
    if (n > settle_by) result.worst_window = std::max(result.worst_window, blanked);
  }
  return result;
}

// Noise, then 600 samples of (0, 0) as from an ADC dropout, then weak noise,
// with a hold of 0. The window of zeros passes no sample above 0, which
// raises the threshold, so it comes down to the weak noise from above with
// the mean rule.
void test_blank_dropout() {
  constexpr int kWindowsAfter = 21;
  constexpr int kSettleBy = 4;
  const double sigmas[] = {2.0, 3.0, 4.0};
  for (uint64_t seed = 1; seed <= 6; ++seed) {
    tb::Synth synth(seed);
    BlankerPair pair;
    pair.start(2000, 0);
    pair.run_windows(synth, 8);
    const uint32_t before = read(pair.model, kBlankThresh);
    const uint32_t window_before = read(pair.model, kBlankWindow);

    // The zeros start 100 samples into the ninth window and fill the tenth
    const uint64_t first = synth.index() + 100;
    for (uint64_t n = 0; n < 600; ++n) synth.set_sample(first + n, 0, 0);
    pair.run_samples(synth, 400);
    synth.set_noise_sigma(sigmas[seed % 3]);
    pair.run_samples(synth, 2 * kWindow - 400);
    const uint32_t during = read(pair.model, kBlankThresh);

    // Follow the windows from the first one after the zeros on
    pair.run_windows(synth, 1);
    char trace[512] = "";
    const Settling settling = follow_weak_noise(pair, synth, kWindowsAfter, kSettleBy, trace, sizeof trace);
    std::printf("fe_selftest: blanker dropout, seed %llu: threshold %u before (%u blanked), %u after the window of "
                "zeros; on %.0f ADC LSB (settled value %.0f) then%s; in the band from window %d, at most %u "
                "blanked per window after window %d, %d samples off the rule\n",
                static_cast<unsigned long long>(seed), before, window_before, during, synth.noise_sigma(),
                settled_threshold(synth.noise_sigma()), trace, settling.reached, settling.worst_window, kSettleBy,
                pair.differ);
    check(near_noise(before) && window_before == 0, "dropout: threshold %g before it, %g blanked", before,
          window_before);
    check(settling.reached > 0 && settling.reached <= kSettleBy && settling.left == 0,
          "dropout: settled band from window %g, left in %g", settling.reached, settling.left);
    check(settling.worst_window <= kWeakQuietWindow, "dropout: %g blanked in a window", settling.worst_window);
    check(pair.differ == 0, "dropout: %g samples differ from the rule", pair.differ);
  }
}

// A start threshold of 0 with a hold of 0 on weak noise. The threshold
// doubles from 0 while the windows blank more than half of their samples,
// and reaches the settled value by window 10 on noise of 2 to 7 ADC LSB.
void test_blank_zero_start() {
  constexpr int kWindows = 24;
  constexpr int kSettleBy = 10;
  for (uint64_t seed = 1; seed <= 6; ++seed) {
    tb::Synth synth(seed);
    synth.set_noise_sigma(static_cast<double>(seed + 1));
    BlankerPair pair;
    pair.start(0, 0);
    char trace[512] = "";
    const Settling settling = follow_weak_noise(pair, synth, kWindows, kSettleBy, trace, sizeof trace);
    std::printf("fe_selftest: blanker from 0, hold 0, seed %llu, %.0f ADC LSB (settled value %.0f): thresholds%s; "
                "in the band from window %d, at most %u blanked per window after window %d, %d samples off the "
                "rule\n",
                static_cast<unsigned long long>(seed), synth.noise_sigma(), settled_threshold(synth.noise_sigma()),
                trace, settling.reached, settling.worst_window, kSettleBy, pair.differ);
    check(settling.reached > 0 && settling.reached <= kSettleBy && settling.left == 0,
          "start at 0: settled band from window %g, left in %g", settling.reached, settling.left);
    check(settling.worst_window <= kWeakQuietWindow, "start at 0: %g blanked in a window", settling.worst_window);
    check(pair.differ == 0, "start at 0: %g samples differ from the rule", pair.differ);
  }
}

// Noise levels from 0.1 to 32 ADC LSB, holds of 0, 20 and 255, and start
// thresholds of 0 and 4,095: over windows 21 to 40 the blanker must pass
// most samples
void test_blank_levels() {
  const double sigmas[] = {0.1, 0.3, 0.5, 1.0, 2.0, 4.0, 8.0, 16.0, 32.0};
  uint64_t seed = 10;
  double worst = 0.0;
  int differ = 0;
  for (double sigma : sigmas) {
    for (uint32_t hold : {0u, 20u, 255u}) {
      for (uint32_t threshold : {0u, 4095u}) {
        tb::Synth synth(++seed);
        synth.set_noise_sigma(sigma);
        BlankerPair pair;
        pair.start(threshold, hold);
        pair.run_windows(synth, 20);
        const uint32_t count_before = read(pair.model, kBlankCount);
        pair.run_windows(synth, 20);
        const double share = (read(pair.model, kBlankCount) - count_before) / (20.0 * kWindow);
        if (share > worst) {
          std::printf("fe_selftest: blanker on %.1f ADC LSB, hold %u, from %u: %.4f of windows 21 to 40 blanked, "
                      "threshold %u\n",
                      sigma, hold, threshold, share, read(pair.model, kBlankThresh));
        }
        worst = std::max(worst, share);
        differ += pair.differ;
      }
    }
  }
  std::printf("fe_selftest: blanker on noise of 0.1 to 32 ADC LSB: at most %.4f of the samples of windows 21 to 40 "
              "blanked, %d samples off the rule\n",
              worst, differ);
  check(worst < 0.25, "noise levels: %g of the samples blanked", worst);
  check(differ == 0, "noise levels: %g samples differ from the rule", differ);
}

// A commit that keeps blank_auto set: the committed sample is compared with
// BLANK_CTRL.threshold and starts no hold
void test_blank_commit_restart() {
  tb::Synth synth(1);
  BlankerPair pair;
  pair.start(3000, 0);
  pair.run_windows(synth, 8);
  for (int n = 0; n < 100; ++n) {
    int8_t i = 0, q = 0;
    synth.next(i, q);
    pair.step(i, q);
  }
  const uint32_t automatic = read(pair.model, kBlankThresh);

  // Stage a hold of 5 and commit it on sample j
  const uint64_t j = pair.model.next_index() + 20;
  pair.model.write(kBlankCtrl, 3000 | (5u << 16));
  pair.model.write(kFeApply, static_cast<uint32_t>(j));
  pair.model.write(kFeCommit, 1);
  while (pair.model.next_index() < j - 8) {
    int8_t i = 0, q = 0;
    synth.next(i, q);
    pair.step(i, q);
  }
  const uint32_t count_before = read(pair.model, kBlankCount);
  int wrong = 0;
  uint32_t threshold_at_j = 0;
  for (int n = -8; n <= 8; ++n) {
    if (n == 0) pair.rule.commit(3000, 5, 16, kWindowExponent);
    const int8_t q = n % 2 == 0 ? 60 : -60;
    pair.step(125, q);
    if (n == 0) threshold_at_j = read(pair.model, kBlankThresh);
    wrong += pair.model.taps().blanked != (n < 0);
  }
  const uint32_t count = read(pair.model, kBlankCount) - count_before;
  std::printf("fe_selftest: commit on sample %llu with the automatic threshold at %u: threshold %u on it, %u blanked "
              "from j - 8 to j + 8, %d samples off the expected flags\n",
              static_cast<unsigned long long>(j), automatic, threshold_at_j, count, wrong);
  check(automatic < 2000 && threshold_at_j == 3000, "commit: automatic threshold %g, %g on the committed sample",
        automatic, threshold_at_j);
  check(count == 8 && wrong == 0, "commit: %g blanked, %g samples off the expected flags", count, wrong);
  check(pair.differ == 0, "commit: %g samples differ from the rule", pair.differ);
}

}  // namespace

int main() {
  std::printf("fe_selftest: start\n");
  test_reset_passthrough();
  test_notch_figures();
  test_two_cw();
  test_dc_bias();
  test_blank_full_window();
  test_blank_low_start();
  test_blank_burst();
  test_blank_dropout();
  test_blank_zero_start();
  test_blank_levels();
  test_blank_commit_restart();
  std::printf("%d passed, %d failed\n", passes, failures);
  return failures == 0 ? 0 : 1;
}
