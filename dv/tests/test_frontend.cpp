// Sample front-end tests

#include <algorithm>
#include <array>
#include <cmath>
#include <complex>
#include <cstdint>
#include <utility>
#include <vector>

#include "cg_fe_model.h"
#include "host_ops.h"
#include "regmap.h"
#include "test_util.h"
#include "tests.h"

namespace tb {

namespace {

using Complex = std::complex<double>;
using RegWrite = std::pair<uint32_t, uint32_t>;

constexpr double kTwoPi = 6.283185307179586476925286766559;
constexpr uint64_t kCommitLead = 400;  // samples from the first staged write to the commit sample
constexpr int kChannel = 7;

// FE_STAGE fields
constexpr uint32_t kStageDc = 1u << 0;
constexpr uint32_t kStageBlank = 1u << 1;
constexpr uint32_t kStageBlankAuto = 1u << 2;
constexpr uint32_t kStageAgc = 1u << 3;
constexpr uint32_t kStageAgcFreeze = 1u << 4;
constexpr uint32_t kStageRoundSym = 1u << 5;
constexpr uint32_t kStageReqBypass = 1u << 6;
constexpr uint32_t notch_mode(int n, uint32_t mode) { return mode << (8 + 2 * n); }
constexpr uint32_t kModeOn = 1;
constexpr uint32_t kModeAuto = 2;

// Notch settings of the specification's figures
constexpr uint32_t kPoleRadius = 230;
constexpr uint32_t kStepShift = 8;
constexpr uint32_t kPowerShift = 8;
constexpr uint32_t notch_ctrl(uint32_t mode) { return mode | (kPoleRadius << 8) | (kStepShift << 16) | (kPowerShift << 24); }

// Interferers 40 dB above the noise, as the notch figures are stated: a CW
// of 1,000 input LSB and the noise 40 dB below it in the 40.92 MHz band
constexpr double kCwAmplitude = 1000.0 / 16.0;
constexpr double kQuietSigma = 0.4419;  // kCwAmplitude / sqrt(2e4)
constexpr double kUpperCwHz = 6.02e6;
constexpr double kLowerCwHz = -6.17e6;
constexpr double kMaxFreqErrorHz = 5e3;
constexpr double kMinSuppressionDb = 40.0;
constexpr double kMaxNoiseRiseDb = 1.0;
constexpr uint8_t kFineScale = 255;
constexpr double kSettlingHz = 20e3;

uint32_t staged_stage(Harness &h) { return h.read(reg::kFeStage); }

// Write staged settings and commit them on a given sample
void commit_at(Harness &h, const std::vector<RegWrite> &writes, uint64_t sample) {
  for (const auto &[addr, data] : writes) h.check(h.write(addr, data), "staged write 0x%08x to 0x%05x refused", data, addr);
  h.check(h.write(reg::kFeApply, static_cast<uint32_t>(sample)), "FE_APPLY write refused");
  h.check(h.write(reg::kFeCommit, 1), "FE_COMMIT refused");
  h.check(h.sample() < sample, "commit for sample %llu written after sample %llu", static_cast<unsigned long long>(sample),
          static_cast<unsigned long long>(h.sample()));
  h.run_until_sample(sample + 2);
  const uint32_t applied = h.read(reg::kFeApplied);
  h.check(applied == static_cast<uint32_t>(sample), "FE_APPLIED %u, commit on sample %llu", applied,
          static_cast<unsigned long long>(sample));
  h.info("front end 0x%03x committed on sample %llu", staged_stage(h), static_cast<unsigned long long>(sample));
}

uint64_t commit_soon(Harness &h, const std::vector<RegWrite> &writes) {
  const uint64_t sample = h.sample() + kCommitLead + 40 * writes.size();
  commit_at(h, writes, sample);
  return sample;
}

// One Galileo channel in open loop, so that dumps check the chain bit for bit
Tracking start_tracking(Harness &h, double cn0 = 50.0) {
  // Clear both coefficient banks, because the coefficient RAM is not reset
  // and the TLP runs on every dump even in open loop
  const uint32_t coefficients = 0x30000 + 0x1000 * (kChannel / 10) + 0x100 * (kChannel % 10);
  for (uint32_t offset = 0; offset <= 0x7C; offset += 4) {
    h.check(h.write(coefficients + offset, 0), "coefficient write refused");
  }
  const int sat = add_galileo(h, cn0);
  Tracking tracking = start_channel(h, kChannel, sat, 1, true);
  h.info("channel %d on a Galileo pilot at %.1f dB-Hz from sample %u", kChannel, cn0, tracking.handoff.apply);
  return tracking;
}

// Mean requantized rails seen at the probe between two samples
struct RailMean {
  double i = 0.0;
  double q = 0.0;
  uint64_t count = 0;
};

RailMean mean_rails(Harness &h, uint64_t samples) {
  RailMean mean;
  h.set_strobe_tap([&](const Harness::StrobeSeen &s) {
    mean.i += s.i;
    mean.q += s.q;
    ++mean.count;
  });
  h.run_samples(samples);
  h.set_strobe_tap(nullptr);
  if (mean.count > 0) {
    mean.i /= static_cast<double>(mean.count);
    mean.q /= static_cast<double>(mean.count);
  }
  return mean;
}

int32_t sign20(uint32_t v) { return static_cast<int32_t>(v << 12) >> 12; }

double notch_hz(uint32_t z) {
  return cg::notch_frequency(static_cast<int16_t>(z & 0xFFFF), static_cast<int16_t>(z >> 16));
}

// CW power in and out of the chain, from the model's stage taps and from
// the twin on the same ADC samples
class NotchMeter {
 public:
  NotchMeter(Harness &h, std::vector<double> freqs) : h_(h), freqs_(std::move(freqs)) {
    in_.resize(freqs_.size());
    exact_.resize(freqs_.size());
    twin_.resize(freqs_.size());
    gram_.resize(freqs_.size() * freqs_.size());
  }
  ~NotchMeter() { h_.set_model_strobe_tap(nullptr); }
  NotchMeter(const NotchMeter &) = delete;
  NotchMeter &operator=(const NotchMeter &) = delete;

  // The twin takes the settings on the commit sample, as the chain does
  void start(const cg::FeSettings &settings, uint64_t commit) {
    settings_ = settings;
    commit_ = commit;
    h_.set_model_strobe_tap([this](uint64_t index, int8_t, int8_t) { on_sample(index); });
  }

  void measure(uint64_t first, uint64_t last) {
    first_ = first;
    last_ = last;
    count_ = 0;
    std::fill(in_.begin(), in_.end(), Complex());
    std::fill(exact_.begin(), exact_.end(), Complex());
    std::fill(twin_.begin(), twin_.end(), Complex());
    std::fill(gram_.begin(), gram_.end(), Complex());
    power_in_ = power_exact_ = power_twin_ = 0.0;
    worst_hz_ = {0.0, 0.0};
  }

  double suppression_db(size_t n, bool twin) const {
    const Fit in = fit(in_, power_in_);
    const Fit out = fit(twin ? twin_ : exact_, twin ? power_twin_ : power_exact_);
    return 10.0 * std::log10(std::norm(in.amplitude[n]) / std::max(std::norm(out.amplitude[n]), 1e-30));
  }
  // Power left after a joint fit of the CWs, out over in
  double noise_rise_db(bool twin) const {
    const Fit in = fit(in_, power_in_);
    const Fit out = fit(twin ? twin_ : exact_, twin ? power_twin_ : power_exact_);
    return 10.0 * std::log10(out.residual / in.residual);
  }
  double twin_hz(int notch) const {
    return std::arg(twin_model_.notch(notch).z) / kTwoPi * kSampleRate;
  }
  // Largest distance of the model's notch from its CW over the window
  double worst_hz(int notch) const { return worst_hz_[notch]; }
  uint64_t count() const { return count_; }

 private:
  void on_sample(uint64_t index) {
    const cg::FrontEndModel::Taps &t = h_.model().front_end().taps();
    if (index == commit_) twin_model_.configure(settings_);
    const Complex x(t.in_i, t.in_q);
    const Complex y = twin_model_.step(x);
    if (index < first_ || index > last_) return;
    const double seconds = static_cast<double>(h_.synth_index_of(index)) / kSampleRate;
    power_in_ += std::norm(x);
    power_exact_ += std::norm(Complex(t.n2_i, t.n2_q));
    power_twin_ += std::norm(y);
    std::vector<Complex> tones(freqs_.size());
    for (size_t n = 0; n < freqs_.size(); ++n) {
      tones[n] = std::polar(1.0, -kTwoPi * std::fmod(freqs_[n] * seconds, 1.0));
      in_[n] += x * tones[n];
      exact_[n] += Complex(t.n2_i, t.n2_q) * tones[n];
      twin_[n] += y * tones[n];
    }
    for (size_t r = 0; r < freqs_.size(); ++r) {
      for (size_t c = 0; c < freqs_.size(); ++c) gram_[r * freqs_.size() + c] += tones[r] * std::conj(tones[c]);
    }
    for (int n = 0; n < 2 && n < static_cast<int>(freqs_.size()); ++n) {
      const cg::NotchState &state = h_.model().front_end().notch(n);
      worst_hz_[n] = std::max(worst_hz_[n], std::abs(cg::notch_frequency(state.zsr(), state.zsi()) - freqs_[n]));
    }
    ++count_;
  }

  // Least-squares fit of all CWs at once. Each CW projected on its own
  // leaks the others into the residual, and the residual lies 40 dB below
  // them, so a single projection misstates the noise by a few dB.
  struct Fit {
    std::vector<Complex> amplitude;
    double residual = 0.0;
  };
  Fit fit(const std::vector<Complex> &projection, double power) const {
    const size_t size = freqs_.size();
    std::vector<Complex> matrix(gram_);
    std::vector<Complex> solution(projection);
    for (size_t pivot = 0; pivot < size; ++pivot) {
      const Complex scale = matrix[pivot * size + pivot];
      for (size_t c = 0; c < size; ++c) matrix[pivot * size + c] /= scale;
      solution[pivot] /= scale;
      for (size_t r = 0; r < size; ++r) {
        if (r == pivot) continue;
        const Complex factor = matrix[r * size + pivot];
        for (size_t c = 0; c < size; ++c) matrix[r * size + c] -= factor * matrix[pivot * size + c];
        solution[r] -= factor * solution[pivot];
      }
    }
    Fit result;
    result.amplitude = solution;
    result.residual = power;
    for (size_t n = 0; n < size; ++n) result.residual -= std::real(std::conj(solution[n]) * projection[n]);
    return result;
  }

  Harness &h_;
  std::vector<double> freqs_;
  cg::FrontEndTwin twin_model_;
  cg::FeSettings settings_;
  uint64_t commit_ = UINT64_MAX;
  uint64_t first_ = UINT64_MAX;
  uint64_t last_ = UINT64_MAX;
  uint64_t count_ = 0;
  std::vector<Complex> in_, exact_, twin_, gram_;
  std::array<double, 2> worst_hz_{};
  double power_in_ = 0.0, power_exact_ = 0.0, power_twin_ = 0.0;
};

// Two CW interferers 40 dB above a quiet noise floor near the BOC(6,1) lobes
void add_lobe_jammers(Harness &h) {
  h.synth().set_noise_sigma(kQuietSigma);
  for (double freq : {kUpperCwHz, kLowerCwHz}) {
    Interferer cw;
    cw.freq_hz = freq;
    cw.amplitude = kCwAmplitude;
    cw.phase_cycles = freq > 0 ? 0.1 : 0.6;
    h.synth().add_interferer(cw);
  }
  h.info("CW interferers at %+.2f and %+.2f MHz, %.1f ADC LSB each, noise %.3f LSB per rail", kUpperCwHz / 1e6,
         kLowerCwHz / 1e6, kCwAmplitude, kQuietSigma);
}

// Requantized value of a chain output word, written from the formula
int requantized(int32_t x, uint32_t scale, bool symmetric, bool &clipped) {
  const int64_t u = static_cast<int64_t>(x) * scale;
  int64_t v = (u + 2048) >> 12;
  if (symmetric) v = u < 0 ? -((-u + 2048) >> 12) : ((u + 2048) >> 12);
  if (v < -7 || v > 7) clipped = true;
  return static_cast<int>(std::clamp<int64_t>(v, -7, 7));
}

// Requantized value with the requantizer bypassed: unit scale, symmetric
int bypass_requantized(int32_t x) {
  const int32_t magnitude = (std::abs(x) + 128) >> 8;
  return std::clamp(x < 0 ? -magnitude : magnitude, -7, 7);
}

}  // namespace

void test_fe_dc_removal(Harness &h) {
  const double offset_i = 9.3;
  const double offset_q = -5.6;
  h.synth().set_dc_offset(offset_i, offset_q);
  start_tracking(h);
  h.info("DC offsets %.1f and %.1f ADC LSB", offset_i, offset_q);

  // The offsets show in the requantized stream
  const RailMean before = mean_rails(h, 8000);
  h.info("mean rails before DC removal %.3f, %.3f", before.i, before.q);
  h.check(std::abs(before.i - offset_i / 16.0) < 0.15 && std::abs(before.q - offset_q / 16.0) < 0.15,
          "mean rails %.3f, %.3f before DC removal, offsets %.3f, %.3f steps", before.i, before.q, offset_i / 16.0,
          offset_q / 16.0);

  // Turn DC removal on with a short time constant, then settle it longer
  commit_soon(h, {{reg::kDcCtrl, 6}, {reg::kFeStage, kStageDc}});
  h.run_samples(2000);
  // Let the estimate settle for four time constants of 2,048 samples, because
  // the short one leaves it up to a few ADC LSB off
  commit_soon(h, {{reg::kDcCtrl, 11}});
  h.run_samples(8192);
  const RailMean after = mean_rails(h, 8000);
  const int32_t dc_i = sign20(h.read(reg::kDcI));
  const int32_t dc_q = sign20(h.read(reg::kDcQ));
  h.info("mean rails after %.3f, %.3f; DC_I %d, DC_Q %d (%.2f, %.2f ADC LSB)", after.i, after.q, dc_i, dc_q,
         dc_i / 4096.0, dc_q / 4096.0);
  h.check(std::abs(after.i) < 0.05 && std::abs(after.q) < 0.05, "mean rails %.3f, %.3f after DC removal", after.i,
          after.q);
  h.check(std::abs(dc_i / 4096.0 - offset_i) < 1.0 && std::abs(dc_q / 4096.0 - offset_q) < 1.0,
          "DC estimates %.2f, %.2f ADC LSB, offsets %.1f, %.1f", dc_i / 4096.0, dc_q / 4096.0, offset_i, offset_q);

  // Symmetric rounding keeps the cleaned stream centred
  commit_soon(h, {{reg::kFeStage, kStageDc | kStageRoundSym}});
  const RailMean symmetric = mean_rails(h, 8000);
  h.info("mean rails with symmetric rounding %.3f, %.3f", symmetric.i, symmetric.q);
  h.check(std::abs(symmetric.i) < 0.05 && std::abs(symmetric.q) < 0.05, "mean rails %.3f, %.3f", symmetric.i,
          symmetric.q);
  run_dumps(h, kChannel, 2);
}

void test_fe_agc(Harness &h) {
  // Window of 256 samples, targets at their reset values
  constexpr uint32_t kWindow = 8;
  constexpr uint32_t kAgcCtrl = kWindow | (16u << 8) | (112u << 16);
  constexpr int kStableWindows = 12;
  h.synth().rf_gain().enabled = true;
  start_tracking(h, 50.0);

  // Run windows until the gain word has held for a while; returns it
  auto settle = [&](const char *what) {
    uint32_t last = h.read(reg::kFeGain);
    int stable = 0;
    int windows = 0;
    while (stable < kStableWindows) {
      h.run_samples(1u << kWindow);
      const uint32_t gain = h.read(reg::kFeGain);
      stable = gain == last ? stable + 1 : 0;
      last = gain;
      if (++windows > 200) {
        h.error("%s: the gain word did not settle in 200 windows, at %u", what, gain);
        break;
      }
    }

    // Hold: the word then moves by at most one step for a while
    uint32_t low = last;
    uint32_t high = last;
    for (int n = 0; n < kStableWindows; ++n) {
      h.run_samples(1u << kWindow);
      const uint32_t gain = h.read(reg::kFeGain);
      low = std::min(low, gain);
      high = std::max(high, gain);
    }
    const uint32_t high_count = h.read(reg::kAgcHigh);
    const uint32_t low_count = h.read(reg::kAgcLow);
    h.run_cycles(200);
    h.info("%s: gain word %u after %d windows, held within %u to %u, agc_gain %u, high %u and low %u of 256", what,
           last, windows, low, high, h.agc_gain(), high_count, low_count);
    h.check(high - low <= 1, "%s: gain word wandered from %u to %u", what, low, high);
    h.check(h.agc_gain() == h.read(reg::kFeGain), "%s: agc_gain %u, FE_GAIN %u", what, h.agc_gain(),
            h.read(reg::kFeGain));
    return last;
  };

  // Converge from the lowest gain
  h.write(reg::kFeGain, 0);
  const uint64_t agc_start = commit_soon(h, {{reg::kAgcCtrl, kAgcCtrl}, {reg::kFeStage, kStageAgc}});
  const uint32_t from_low = settle("from gain 0");

  // And from the highest, written mid-window, because a write that meets a
  // window end may come before or after its step
  while ((h.sample() - agc_start) % (1u << kWindow) != 100) h.run_samples(1);
  h.write(reg::kFeGain, 63);
  const uint32_t from_high = settle("from gain 63");
  h.check(from_low + 8 >= from_high && from_high + 8 >= from_low, "end points %u and %u differ by more than 8 steps",
          from_low, from_high);

  // A 10 dB step of input power takes about ten steps off
  h.synth().set_input_gain_db(10.0);
  const uint32_t stepped = settle("after +10 dB");
  h.check(stepped + 4 <= from_high && stepped + 16 >= from_high, "gain word %u after a 10 dB step from %u", stepped,
          from_high);

  // Frozen, the word holds through a step back
  // The loop can still take one step between the last settled read and the
  // freeze sample, so the frozen word is read once the freeze is in force.
  const uint64_t freeze = commit_soon(h, {{reg::kFeStage, kStageAgc | kStageAgcFreeze}});
  while (h.sample() < freeze + 2) h.run_samples(1);
  const uint32_t frozen = h.read(reg::kFeGain);
  h.check(frozen + 1 >= stepped && frozen <= stepped + 1, "gain word %u at the freeze, %u before it", frozen,
          stepped);
  h.synth().set_input_gain_db(0.0);
  h.run_samples(20u << kWindow);
  h.check(h.read(reg::kFeGain) == frozen, "frozen gain word moved from %u to %u", frozen, h.read(reg::kFeGain));
  h.read(reg::kAgcWindows);
  run_dumps(h, kChannel, 1);
}

void test_fe_blanker(Harness &h) {
  constexpr uint32_t kThreshold = 1600;  // five noise sigmas of 20 ADC LSB, in input words
  constexpr uint32_t kHold = 20;
  PulsedInterferer pulses;
  pulses.freq_hz = 1.3e6;
  pulses.peak_amplitude = 300.0;
  pulses.pair_rate_hz = 20000.0;
  pulses.first_peak_s = 30e-6;
  h.synth().add_pulsed(pulses);
  start_tracking(h);

  // Count from the ADC samples as the blanker rule does with DC removal off
  const uint64_t start = h.sample() + kCommitLead + 200;
  const uint64_t run_length = 3 * kSamplesPerMs / 2;
  // A pulse can cross the threshold more than once on its edges, so blanked
  // samples less than 200 apart count as one pulse (the pair spacing is 491)
  constexpr uint64_t kPulseGap = 200;
  uint64_t expected = 0;
  uint64_t runs = 0;
  uint32_t hold = 0;
  uint64_t last_blanked = 0;
  h.set_model_strobe_tap([&](uint64_t index, int8_t, int8_t) {
    if (index < start) return;
    const cg::FrontEndModel::Taps &t = h.model().front_end().taps();
    const uint32_t m = static_cast<uint32_t>(std::max(std::abs(t.in_i), std::abs(t.in_q)));
    bool blanked = false;
    if (m > kThreshold) {
      blanked = true;
      hold = kHold;
    } else if (hold > 0) {
      blanked = true;
      --hold;
    }
    expected += blanked;
    if (blanked) {
      runs += runs == 0 || index > last_blanked + kPulseGap;
      last_blanked = index;
    }
  });
  h.write(reg::kBlankCount, 0);
  commit_at(h, {{reg::kBlankCtrl, kThreshold | (kHold << 16)}, {reg::kFeStage, kStageBlank}}, start);

  // The design may have taken a sample or two more than the model when it
  // answers the read
  h.run_until_sample(start + run_length);
  h.sync_model();
  const uint64_t expected_before = expected;
  const uint32_t count = h.read(reg::kBlankCount);
  h.sync_model();
  const uint64_t expected_after = expected;
  h.set_model_strobe_tap(nullptr);
  const double seconds = static_cast<double>(run_length) / kSampleRate;
  const double pulses_expected = 2.0 * pulses.pair_rate_hz * seconds;
  h.info("BLANK_COUNT %u, %llu blanked samples in %llu pulses by the rule, about %.0f pulses sent", count,
         static_cast<unsigned long long>(expected), static_cast<unsigned long long>(runs), pulses_expected);
  h.check(runs + 2 >= static_cast<uint64_t>(pulses_expected) && runs <= static_cast<uint64_t>(pulses_expected) + 2,
          "%llu blanked pulses for about %.0f sent", static_cast<unsigned long long>(runs), pulses_expected);
  h.check(count >= expected_before && count <= expected_after + 2 * kHold,
          "BLANK_COUNT %u, the rule gives %llu to %llu after the commit", count,
          static_cast<unsigned long long>(expected_before), static_cast<unsigned long long>(expected_after));

  // Automatic threshold from the window statistics, and the rate interrupt
  h.write(reg::kIrqStatus, cg::kIrqBlankRate);
  commit_soon(h, {{reg::kAgcCtrl, 12u | (16u << 8) | (112u << 16)},
                  {reg::kBlankAuto, 18u | (50u << 16)},
                  {reg::kFeStage, kStageBlank | kStageBlankAuto}});
  h.run_samples(3u << 12);
  const uint32_t threshold = h.read(reg::kBlankThresh);
  const uint32_t window = h.read(reg::kBlankWindow);
  const uint32_t status = h.read(reg::kIrqStatus);
  h.info("automatic threshold %u, %u blanked in the last window, IRQ_STATUS 0x%05x", threshold, window, status);
  h.check(threshold > 800 && threshold < 3000, "automatic threshold %u far from five noise sigmas", threshold);
  h.check((status & cg::kIrqBlankRate) != 0, "BLANK_RATE not raised with %u blanked per window", window);

  // Off again: nothing more is counted
  commit_soon(h, {{reg::kFeStage, 0}});
  const uint32_t frozen = h.read(reg::kBlankCount);
  h.run_samples(5000);
  h.check(h.read(reg::kBlankCount) == frozen, "BLANK_COUNT moved with the blanker off");
  run_dumps(h, kChannel, 1);
}

void test_fe_notch_two_cw(Harness &h) {
  add_lobe_jammers(h);
  const Tracking tracking = start_tracking(h, 50.0);
  h.write(reg::kFeCtrl, kFineScale);

  // Both notches in auto mode from their reset start values at +-6.1 MHz
  cg::FeSettings settings;
  settings.stage = kStageDc | kStageRoundSym | notch_mode(0, kModeAuto) | notch_mode(1, kModeAuto);
  settings.notch_ctrl = {notch_ctrl(kModeAuto), notch_ctrl(kModeAuto)};
  NotchMeter meter(h, {kUpperCwHz, kLowerCwHz});
  const uint64_t start = h.sample() + kCommitLead + 200;
  meter.start(settings, start);
  h.write(reg::kIrqStatus, cg::kIrqNotchLock);
  commit_at(h,
            {{reg::notch_base(0) + reg::kNotchCtrl, notch_ctrl(0)},
             {reg::notch_base(1) + reg::kNotchCtrl, notch_ctrl(0)},
             {reg::kFeStage, settings.stage}},
            start);
  meter.measure(start + 20000, start + 40000);
  h.run_until_sample(start + 40000);
  h.sync_model();

  // Tracked frequencies, suppression and lock
  const double upper = notch_hz(h.read(reg::notch_base(0) + reg::kNotchZ));
  const double lower = notch_hz(h.read(reg::notch_base(1) + reg::kNotchZ));
  const uint32_t status = h.read(reg::kFeStatus);
  for (int n = 0; n < 2; ++n) {
    const double tracked = n == 0 ? upper : lower;
    const double cw = n == 0 ? kUpperCwHz : kLowerCwHz;
    h.info("notch %d at %+.4f MHz for a CW at %+.4f MHz (twin %+.4f), at most %.0f Hz off over the window, power "
           "0x%08x, suppression %.1f dB (twin %.1f) over %llu samples",
           n + 1, tracked / 1e6, cw / 1e6, meter.twin_hz(n) / 1e6, meter.worst_hz(n),
           h.read(reg::notch_base(n) + reg::kNotchPower), meter.suppression_db(n, false), meter.suppression_db(n, true),
           static_cast<unsigned long long>(meter.count()));
    h.check(std::abs(tracked - cw) <= kMaxFreqErrorHz, "notch %d %.0f Hz from its CW", n + 1, tracked - cw);
    h.check(meter.worst_hz(n) <= kMaxFreqErrorHz, "notch %d up to %.0f Hz from its CW over the window", n + 1,
            meter.worst_hz(n));
    h.check(meter.suppression_db(n, false) >= kMinSuppressionDb, "notch %d suppression %.1f dB", n + 1,
            meter.suppression_db(n, false));
    h.read(reg::notch_base(n) + reg::kNotchStatus);
  }
  h.info("noise at the output over the input %+.2f dB (twin %+.2f dB)", meter.noise_rise_db(false),
         meter.noise_rise_db(true));
  h.check(meter.noise_rise_db(false) <= kMaxNoiseRiseDb, "noise rise %.2f dB", meter.noise_rise_db(false));
  h.check((status & 6) == 6, "FE_STATUS 0x%x, both notches should be locked", status);
  h.check((h.read(reg::kIrqStatus) & cg::kIrqNotchLock) != 0, "NOTCH_LOCK not raised");

  // The channel sees its satellite through the cleaned stream
  const size_t first = h.dump_log(kChannel).size();
  run_dumps(h, kChannel, 2);
  const CorrelationSummary summary = summarize(h.dump_log(kChannel), first);
  h.info("channel %d prompt power %.3g, edge power %.3g over %d dumps with both notches", kChannel, summary.prompt,
         summary.edge, summary.count);
  h.check(summary.prompt > 6.0 * summary.edge, "channel %d lost its satellite behind the notches", kChannel);
  (void)tracking;
}

void test_fe_jammer_saturation(Harness &h) {
  add_lobe_jammers(h);
  start_tracking(h, 50.0);
  h.write(reg::kFeCtrl, kFineScale);

  // Count clipped samples from the ADC rails with the requantizer formula
  uint64_t expected_clips = 0;
  bool counting = false;
  h.set_model_strobe_tap([&](uint64_t, int8_t, int8_t) {
    if (!counting) return;
    const cg::FrontEndModel::Taps &t = h.model().front_end().taps();
    bool clipped = false;
    requantized(t.n2_i, kFineScale, true, clipped);
    requantized(t.n2_q, kFineScale, true, clipped);
    expected_clips += clipped;
  });

  // Notches off: the requantizer clips the jammers on most samples
  commit_soon(h, {{reg::kFeStage, kStageRoundSym}});
  h.sync_model();
  h.write(reg::kReqClips, 0);
  h.sync_model();
  counting = true;
  const size_t first = h.dump_log(kChannel).size();
  run_dumps(h, kChannel, 2);
  h.sync_model();
  counting = false;
  const uint32_t clips = h.read(reg::kReqClips);
  const CorrelationSummary jammed = summarize(h.dump_log(kChannel), first);
  bool saturated = false;
  for (size_t n = first; n < h.dump_log(kChannel).size(); ++n) saturated |= h.dump_log(kChannel)[n].saturated;
  h.info("notches off: REQ_CLIPS %u, %llu clipped by the formula, prompt power %.3g, edge %.3g, saturated %d", clips,
         static_cast<unsigned long long>(expected_clips), jammed.prompt, jammed.edge, saturated);
  h.check(clips > 0 && clips + 40 >= expected_clips && clips <= expected_clips + 40,
          "REQ_CLIPS %u, formula %llu", clips, static_cast<unsigned long long>(expected_clips));
  h.check(!saturated, "a 1 ms dump of 4-bit samples cannot reach the 26-bit limit, but the flag is set");

  // Notches on, enabled mid-run on a known sample: the clipping stops
  const uint64_t start = commit_soon(
      h, {{reg::notch_base(0) + reg::kNotchCtrl, notch_ctrl(0)},
          {reg::notch_base(1) + reg::kNotchCtrl, notch_ctrl(0)},
          {reg::kFeStage, kStageRoundSym | notch_mode(0, kModeOn) | notch_mode(1, kModeOn)}});
  h.run_until_sample(start + 20000);
  h.write(reg::kReqClips, 0);
  h.run_samples(10000);
  const uint32_t late = h.read(reg::kReqClips);
  h.info("notches on from sample %llu: %u clipped in the next 10,000 samples", static_cast<unsigned long long>(start),
         late);
  h.check(late < 100, "%u samples still clipped with both notches on", late);
  h.set_model_strobe_tap(nullptr);
  run_dumps(h, kChannel, 1);
}

void test_fe_stage_bypass(Harness &h) {
  h.synth().set_dc_offset(4.0, -3.0);
  PulsedInterferer pulses;
  pulses.freq_hz = -2.1e6;
  pulses.peak_amplitude = 250.0;
  pulses.pair_rate_hz = 8000.0;
  h.synth().add_pulsed(pulses);
  Interferer cw;
  cw.freq_hz = 6.05e6;
  cw.amplitude = 40.0;
  h.synth().add_interferer(cw);
  start_tracking(h);

  // Each stage on, then off, each on a known sample
  const uint32_t blank = 1600 | (12u << 16);
  const uint32_t notch = kPoleRadius << 8 | (12u << 16) | (kPowerShift << 24);
  const std::vector<std::pair<const char *, std::vector<RegWrite>>> steps = {
      {"DC removal", {{reg::kDcCtrl, 8}, {reg::kFeStage, kStageDc}}},
      {"blanker", {{reg::kBlankCtrl, blank}, {reg::kFeStage, kStageDc | kStageBlank}}},
      {"notch 1", {{reg::notch_base(0) + reg::kNotchCtrl, notch}, {reg::kFeStage, kStageDc | kStageBlank | notch_mode(0, kModeOn)}}},
      {"notch 2 watching",
       {{reg::notch_base(1) + reg::kNotchCtrl, notch}, {reg::kFeStage, kStageDc | kStageBlank | notch_mode(0, kModeOn) | notch_mode(1, 3)}}},
      {"symmetric rounding and AGC frozen",
       {{reg::kFeStage, kStageDc | kStageBlank | notch_mode(0, kModeOn) | notch_mode(1, 3) | kStageRoundSym | kStageAgc | kStageAgcFreeze}}},
      {"DC removal off", {{reg::kFeStage, kStageBlank | notch_mode(0, kModeOn) | notch_mode(1, 3) | kStageRoundSym}}},
      {"blanker off", {{reg::kFeStage, notch_mode(0, kModeOn) | notch_mode(1, 3) | kStageRoundSym}}},
      {"notch 1 off", {{reg::kFeStage, notch_mode(1, 3) | kStageRoundSym}}},
      {"notch 1 on again", {{reg::kFeStage, notch_mode(0, kModeOn) | notch_mode(1, 3)}}},
      {"notch 2 applied", {{reg::kFeStage, notch_mode(0, kModeOn) | notch_mode(1, kModeOn)}}},
      {"notch 2 off under notch 1", {{reg::kFeStage, notch_mode(0, kModeOn)}}},
  };
  for (const auto &[what, writes] : steps) {
    h.info("stage step: %s", what);
    commit_soon(h, writes);
    h.run_samples(3000);
    for (uint32_t addr : {reg::kDcI, reg::kDcQ, reg::kBlankCount, reg::kFeStatus, reg::notch_base(0) + reg::kNotchZ,
                          reg::notch_base(1) + reg::kNotchZ, reg::notch_base(0) + reg::kNotchStatus}) {
      h.read(addr);
    }
  }

  // Requantizer bypassed on a known sample with a coarse scale in FE_CTRL,
  // then enabled again on another one
  constexpr uint8_t kCoarseScale = 64;
  uint64_t bypass_from = UINT64_MAX;
  uint64_t bypass_to = UINT64_MAX;
  uint64_t bypassed = 0;
  uint64_t scaled = 0;
  uint64_t wrong = 0;
  h.set_model_strobe_tap([&](uint64_t index, int8_t i, int8_t q) {
    if (index < bypass_from) return;
    const cg::FrontEndModel::Taps &t = h.model().front_end().taps();
    bool clipped = false;
    int expected_i = 0;
    int expected_q = 0;
    if (index < bypass_to) {
      expected_i = bypass_requantized(t.n2_i);
      expected_q = bypass_requantized(t.n2_q);
      ++bypassed;
    } else {
      expected_i = requantized(t.n2_i, kCoarseScale, false, clipped);
      expected_q = requantized(t.n2_q, kCoarseScale, false, clipped);
      ++scaled;
    }
    wrong += expected_i != i || expected_q != q;
  });
  h.write(reg::kFeCtrl, kCoarseScale);
  h.info("stage step: requantizer bypassed with FE_CTRL at %u", kCoarseScale);
  bypass_from = h.sample() + kCommitLead + 40;
  commit_at(h, {{reg::kFeStage, kStageReqBypass}}, bypass_from);
  const uint32_t clips_bypassed = h.read(reg::kReqClips);
  h.run_samples(3000);
  const uint32_t clips_held = h.read(reg::kReqClips);
  h.info("stage step: requantizer enabled");
  bypass_to = h.sample() + kCommitLead + 40;
  commit_at(h, {{reg::kFeStage, 0}}, bypass_to);
  h.run_samples(3000);
  const uint32_t clips_after = h.read(reg::kReqClips);
  h.set_model_strobe_tap(nullptr);
  h.write(reg::kFeCtrl, 16);
  h.info("requantizer bypassed on samples %llu to %llu: REQ_CLIPS %u and %u, then %u with scale %u; %llu bypassed and "
         "%llu scaled samples, %llu off the requantizer formulas",
         static_cast<unsigned long long>(bypass_from), static_cast<unsigned long long>(bypass_to - 1), clips_bypassed,
         clips_held, clips_after, kCoarseScale, static_cast<unsigned long long>(bypassed),
         static_cast<unsigned long long>(scaled), static_cast<unsigned long long>(wrong));
  h.check(wrong == 0, "%llu strobes off the requantizer formulas", static_cast<unsigned long long>(wrong));
  h.check(clips_held == clips_bypassed, "REQ_CLIPS moved from %u to %u with the requantizer bypassed", clips_bypassed,
          clips_held);
  h.check(clips_after > clips_held, "REQ_CLIPS %u did not count at scale %u after the bypass", clips_after,
          kCoarseScale);

  // All off with an immediate commit, whose sample FE_APPLIED names
  h.check(h.write(reg::kFeStage, 0), "FE_STAGE write refused");
  const uint64_t written = h.sample();
  h.check(h.write(reg::kFeCommit, 0), "immediate FE_COMMIT refused");
  h.run_samples(10);
  const uint32_t applied = h.read(reg::kFeApplied);
  h.info("immediate commit written after sample %llu took effect on sample %u",
         static_cast<unsigned long long>(written), applied);
  h.check(applied > written && applied <= written + 8, "immediate commit on sample %u after sample %llu", applied,
          static_cast<unsigned long long>(written));
  h.run_samples(3000);

  // Staged writes are refused while a commit is pending, and a cancel ends it
  const uint64_t far = h.sample() + 100000;
  h.check(h.write(reg::kFeApply, static_cast<uint32_t>(far)), "FE_APPLY refused");
  h.check(h.write(reg::kFeCommit, 1), "FE_COMMIT refused");
  h.check(!h.write(reg::kFeStage, kStageDc), "FE_STAGE write accepted with a commit pending");
  h.check(!h.write(reg::kFeApply, 0), "FE_APPLY write accepted with a commit pending");
  h.check(!h.write(reg::kFeCommit, 1), "second FE_COMMIT accepted with a commit pending");
  h.check((h.read(reg::kFeStatus) & 8) != 0, "FE_STATUS shows no pending commit");
  h.check(h.write(reg::kFeCommit, 2), "cancel refused");
  h.check((h.read(reg::kFeStatus) & 8) == 0, "commit still pending after the cancel");
  h.check(h.write(reg::kFeStage, kStageDc), "FE_STAGE write refused after the cancel");
  run_dumps(h, kChannel, 2);
}

void test_fe_reset_adc_notch(Harness &h) {
  add_lobe_jammers(h);
  start_tracking(h, 50.0);
  h.write(reg::kFeCtrl, kFineScale);
  h.write(reg::kIrqStatus, 0xFFFFFFFF);
  commit_soon(h, {{reg::notch_base(0) + reg::kNotchCtrl, notch_ctrl(0)},
                  {reg::notch_base(1) + reg::kNotchCtrl, notch_ctrl(0)},
                  {reg::kFeStage, kStageRoundSym | notch_mode(0, kModeAuto) | notch_mode(1, kModeAuto)}});
  h.run_samples(25000);
  const uint32_t locked = h.read(reg::kFeStatus);
  const double upper = notch_hz(h.read(reg::notch_base(0) + reg::kNotchZ));
  h.info("before the ADC reset: FE_STATUS 0x%x, notch 1 at %+.4f MHz", locked, upper / 1e6);

  // ADC reset alone in mid-run; the chain keeps its state
  for (int round = 0; round < 2; ++round) {
    const uint64_t before = h.sample();
    h.set_adc_reset(true);
    const uint64_t edges = h.adc_cycles();
    h.run_until([&] { return h.adc_cycles() >= edges + 5 + 30 * round; }, 5000, "ADC cycles");
    const uint32_t held = h.read(reg::kFeSample);
    const uint64_t last = h.sample();
    h.set_adc_reset(false);
    h.run_samples(3000);
    h.info("ADC reset %d after sample %llu: FE_SAMPLE %u in reset, FE_STATUS 0x%x after", round + 1,
           static_cast<unsigned long long>(before), held, h.read(reg::kFeStatus));
    h.check(held == static_cast<uint32_t>(last + 1), "FE_SAMPLE %u in the ADC reset after sample %llu", held,
            static_cast<unsigned long long>(last));
    h.check((h.read(reg::kFeStatus) & 6) == 6, "a notch lost lock across the ADC reset");
    const uint32_t status = h.read(reg::kIrqStatus);
    h.check((status & reg::kIrqFifoOverflow) == 0, "FIFO_OVERFLOW raised by an ADC reset (IRQ_STATUS 0x%05x)", status);
    h.write(reg::kIrqStatus, reg::kIrqSampleGap);
  }
  // Both notches carry on from where they were, while a restart would put
  // notch 1 back at its start value 80 kHz away
  const double after = notch_hz(h.read(reg::notch_base(0) + reg::kNotchZ));
  const double lower = notch_hz(h.read(reg::notch_base(1) + reg::kNotchZ));
  h.info("notch 1 at %+.4f MHz and notch 2 at %+.4f MHz after the resets", after / 1e6, lower / 1e6);
  h.check(std::abs(after - upper) <= kSettlingHz, "notch 1 moved from %.0f Hz to %.0f Hz across the resets", upper,
          after);
  h.check(std::abs(after - kUpperCwHz) <= kMaxFreqErrorHz, "notch 1 %.0f Hz from its CW after the resets",
          after - kUpperCwHz);
  h.check(std::abs(lower - kLowerCwHz) <= kMaxFreqErrorHz, "notch 2 %.0f Hz from its CW after the resets",
          lower - kLowerCwHz);
  run_dumps(h, kChannel, 2);
}

}  // namespace tb
