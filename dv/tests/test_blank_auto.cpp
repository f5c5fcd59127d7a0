// Automatic blanker threshold tests

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdlib>
#include <random>
#include <utility>
#include <vector>

#include "cg_fe_model.h"
#include "host_ops.h"
#include "regmap.h"
#include "test_util.h"
#include "tests.h"

namespace tb {

namespace {

using RegWrite = std::pair<uint32_t, uint32_t>;
using Rails = std::pair<int8_t, int8_t>;

// FE_STAGE fields
constexpr uint32_t kStageDc = 1u << 0;
constexpr uint32_t kStageBlank = 1u << 1;
constexpr uint32_t kStageBlankAuto = 1u << 2;
constexpr uint32_t kAutoStage = kStageBlank | kStageBlankAuto;

constexpr uint32_t blank_ctrl(uint32_t threshold, uint32_t hold) { return threshold | (hold << 16); }
constexpr uint32_t blank_auto(uint32_t factor, uint32_t rate_limit) { return factor | (rate_limit << 16); }
constexpr uint32_t agc_ctrl(uint32_t exponent) { return exponent | (16u << 8) | (112u << 16); }

// Settings of the directed cases
constexpr uint32_t kExponent = 8;
constexpr uint64_t kWindow = uint64_t(1) << kExponent;
constexpr uint32_t kFactor = 16;
constexpr uint32_t kNoRateLimit = 0xFFFF;
constexpr uint64_t kLead = 400;  // samples from the staged writes to the commit or burst

// Noise of 20 ADC LSB rms per rail is 320 input LSB, and m = max(|i|, |q|)
// then has a mean of 361 and a standard deviation of 193. With factor 16 the
// threshold settles near 4 * 361, and the mean of one window of 256 samples
// moves it by 48 rms, so the band is about four of those wide either side.
constexpr uint32_t kNoiseThreshold = 1444;
constexpr uint32_t kNoiseBand = 200;

// A threshold 20 % away from an earlier one is more than four standard
// deviations (68) of the difference between two windows
constexpr double kReturnBand = 0.2;

// On noise a sample lies above the threshold about once in 40,000, so a
// window blanks nothing or one peak with its hold. Two peaks with holds of
// 20 (42 samples) is still well below half the window.
constexpr uint32_t kQuietWindow = 42;

// A window on noise forms factor / 4 times the mean of its nonzero
// magnitudes m = 16 * max(|i|, |q|). That mean moves the threshold by
// factor / 4 times the spread of m over the root of their count, so the band
// is four of those deviations plus one step of the integer quotient.
struct NoiseBand {
  uint32_t threshold = 0;
  uint32_t band = 0;

  bool contains(uint32_t t) const { return t + band >= threshold && t <= threshold + band; }
};

// Work out the band from the rounded Gaussian rails of the synth, for a
// window that holds a given number of noise samples
NoiseBand noise_band(double sigma, uint64_t noise_samples = kWindow) {
  double zero = 0.0;
  double sum = 0.0;
  double square = 0.0;
  double below = 0.0;
  for (int k = 0; k <= 127; ++k) {
    const double rail = std::erf((k + 0.5) / (sigma * std::sqrt(2.0)));
    const double at_most = rail * rail;
    const double p = at_most - below;
    const double m = 16.0 * k;
    if (k == 0) zero = p;
    sum += m * p;
    square += m * m * p;
    below = at_most;
  }
  const double nonzero = 1.0 - zero;
  const double mean = sum / nonzero;
  const double spread = std::sqrt(square / nonzero - mean * mean);
  const double samples = nonzero * static_cast<double>(noise_samples);
  const double scale = kFactor / 4.0;
  NoiseBand result;
  result.threshold = static_cast<uint32_t>(std::lround(scale * mean));
  result.band = static_cast<uint32_t>(std::lround(4.0 * scale * spread / std::sqrt(samples) + scale));
  return result;
}

// With a hold of 0 each blanked sample counts once. At the lower edge of each
// band of these tests a noise sample exceeds the threshold with a probability
// of at most 3.5e-4 (a rail 3.75 sigma out), under 0.1 per window, so more
// than 4 in one window happens about once in 10^7 windows.
constexpr uint32_t kQuietSamples = 4;

// Requantizer scale that gives weak noise the loading of 20 ADC LSB at the
// reset scale 16, so that check_stream sees its usual share of (0, 0) strobes
uint32_t scale_for(double sigma) { return static_cast<uint32_t>(std::lround(16.0 * 20.0 / sigma)); }

// Channels on all four engines, so that their dumps show what the strobes carry
constexpr int kChannels[] = {2, 15, 27, 38};

bool near_noise(uint32_t threshold) {
  return threshold + kNoiseBand >= kNoiseThreshold && threshold <= kNoiseThreshold + kNoiseBand;
}

// Open-loop channels on a satellite that is switched off at once, so the
// ADC carries noise alone and every dump correlates it through the chain
void start_noise_channels(Harness &h) {
  const int sat = add_galileo(h, 45.0);
  h.synth().sat(sat).enabled = false;
  for (int channel : kChannels) {
    // Clear both coefficient banks, because the coefficient RAM is not reset
    // and the TLP runs on every dump even in open loop
    const uint32_t coefficients = 0x30000 + 0x1000 * (channel / 10) + 0x100 * (channel % 10);
    for (uint32_t offset = 0; offset <= 0x7C; offset += 4) {
      h.check(h.write(coefficients + offset, 0), "coefficient write refused");
    }
    start_channel(h, channel, sat, 1, true);
  }
  h.info("%zu channels in open loop on noise of %.0f ADC LSB per rail, no signal", std::size(kChannels),
         h.synth().noise_sigma());
}

// Run until every channel has compared a dump of a sample at or after a given one
void run_dumps_after(Harness &h, uint64_t sample) {
  h.run_until(
      [&] {
        for (int channel : kChannels) {
          const auto &log = h.dump_log(channel);
          if (log.empty() || log.back().sample < sample) return false;
        }
        return true;
      },
      2'000'000, "dumps");
}

void stage(Harness &h, const std::vector<RegWrite> &writes) {
  for (const auto &[addr, data] : writes) {
    h.check(h.write(addr, data), "staged write 0x%08x to 0x%05x refused", data, addr);
  }
}

// Commit the staged settings with FE_COMMIT[0] on a chosen sample
void commit_at(Harness &h, const std::vector<RegWrite> &writes, uint64_t sample) {
  stage(h, writes);
  h.check(h.write(reg::kFeApply, static_cast<uint32_t>(sample)), "FE_APPLY write refused");
  h.check(h.write(reg::kFeCommit, 1), "FE_COMMIT refused");
  h.check(h.sample() + 4 < sample, "commit for sample %llu written after sample %llu",
          static_cast<unsigned long long>(sample), static_cast<unsigned long long>(h.sample()));
  h.run_until_sample(sample + 4);
  const uint32_t applied = h.read(reg::kFeApplied);
  h.check(applied == static_cast<uint32_t>(sample), "FE_APPLIED %u, commit on sample %llu", applied,
          static_cast<unsigned long long>(sample));
}

// Commit with FE_COMMIT = 0 and return the sample that FE_APPLIED names
uint64_t commit_now(Harness &h, const std::vector<RegWrite> &writes) {
  stage(h, writes);
  const uint64_t written = h.sample();
  h.check(h.write(reg::kFeCommit, 0), "immediate FE_COMMIT refused");
  h.run_samples(12);
  const uint32_t applied = h.read(reg::kFeApplied);
  h.check(applied > written && applied <= written + 8, "immediate commit on sample %u after sample %llu", applied,
          static_cast<unsigned long long>(written));
  return applied;
}

// Fix the ADC rails from a strobe sample on; the samples must not be drawn yet
void fix_samples(Harness &h, uint64_t first, const std::vector<Rails> &rails) {
  const uint64_t k = h.synth_index_of(first);
  if (h.synth().index() > k) throw TestAbort("fixed samples placed on samples already drawn");
  for (size_t n = 0; n < rails.size(); ++n) h.synth().set_sample(k + n, rails[n].first, rails[n].second);
}

// Requantized rail at the reset scale 16 with halves rounded up
int8_t reset_requantized(int8_t adc) {
  return static_cast<int8_t>(std::clamp((16 * adc * 16 + 2048) >> 12, -7, 7));
}

struct StreamCheck {
  uint64_t strobes = 0;
  uint64_t zero = 0;
};

// Run two 1 ms dumps of every channel on noise and check that the strobes
// and the dumps carry it
void check_stream(Harness &h, const char *what) {
  const uint64_t from = h.sample();
  StreamCheck seen;
  h.set_strobe_tap([&](const Harness::StrobeSeen &s) {
    ++seen.strobes;
    seen.zero += s.i == 0 && s.q == 0;
  });
  std::vector<size_t> first;
  for (int channel : kChannels) first.push_back(h.dump_log(channel).size());
  h.run_samples(2 * kSamplesPerMs + 2000);
  h.set_strobe_tap(nullptr);

  // About one strobe in ten is (0, 0) on this noise at the reset scale
  h.info("%s: %llu of %llu strobes (0, 0) from sample %llu", what, static_cast<unsigned long long>(seen.zero),
         static_cast<unsigned long long>(seen.strobes), static_cast<unsigned long long>(from));
  h.check(seen.strobes > 0 && 2 * seen.zero < seen.strobes, "%s: %llu of %llu strobes carry (0, 0)", what,
          static_cast<unsigned long long>(seen.zero), static_cast<unsigned long long>(seen.strobes));
  for (size_t n = 0; n < std::size(kChannels); ++n) {
    const int channel = kChannels[n];
    const CorrelationSummary summary = summarize(h.dump_log(channel), first[n]);
    h.info("%s: channel %d prompt power %.3g, edge power %.3g over %d dumps", what, channel, summary.prompt,
           summary.edge, summary.count);
    h.check(summary.count >= 1 && summary.prompt > 0.0 && summary.edge > 0.0,
            "%s: channel %d correlates zeros over %d dumps", what, channel, summary.count);
  }
}

}  // namespace

void test_fe_blank_auto_burst(Harness &h) {
  constexpr uint64_t kBurst = 600;
  constexpr int kWindowsAfter = 9;
  start_noise_channels(h);

  // Blanker with the automatic threshold, committed at once
  const uint64_t start = commit_now(h, {{reg::kBlankCtrl, blank_ctrl(2000, 20)},
                                        {reg::kBlankAuto, blank_auto(kFactor, kNoRateLimit)},
                                        {reg::kAgcCtrl, agc_ctrl(kExponent)},
                                        {reg::kFeStage, kAutoStage}});
  h.info("blanker with the automatic threshold from 2,000, hold 20, factor 16, W 8, from sample %llu",
         static_cast<unsigned long long>(start));

  // Eight windows of noise, read in the middle of the ninth
  h.run_until_sample(start + 8 * kWindow + kWindow / 2);
  const uint32_t before = h.read(reg::kBlankThresh);
  const uint32_t blanked_before = h.read(reg::kBlankWindow);
  h.info("after eight windows: BLANK_THRESH %u, BLANK_WINDOW %u", before, blanked_before);
  h.check(near_noise(before), "BLANK_THRESH %u on noise, expected %u +- %u", before, kNoiseThreshold, kNoiseBand);
  h.check(blanked_before == 0, "BLANK_WINDOW %u on noise before the burst", blanked_before);

  // One burst of full-scale samples, then noise alone
  const uint64_t burst = h.sample() + kLead;
  std::vector<Rails> rails(kBurst);
  for (size_t n = 0; n < rails.size(); ++n) rails[n] = n % 2 == 0 ? Rails{127, 120} : Rails{-128, -120};
  fix_samples(h, burst, rails);
  h.info("burst of %llu full-scale samples from sample %llu", static_cast<unsigned long long>(kBurst),
         static_cast<unsigned long long>(burst));

  // Follow the threshold over the windows that start after the burst, read
  // in the middle of each
  const uint64_t end = burst + kBurst;
  const uint64_t next_window = start + (end - start + kWindow - 1) / kWindow * kWindow;
  uint32_t after = 0;
  uint32_t blanked_after = 0;
  for (int n = 1; n <= kWindowsAfter; ++n) {
    h.run_until_sample(next_window + (n - 1) * kWindow + kWindow / 2);
    after = h.read(reg::kBlankThresh);
    blanked_after = h.read(reg::kBlankWindow);
    h.info("window %d after the burst: BLANK_THRESH %u, BLANK_WINDOW %u", n, after, blanked_after);
  }
  const double low = (1.0 - kReturnBand) * before;
  const double high = (1.0 + kReturnBand) * before;
  h.check(after >= low && after <= high, "BLANK_THRESH %u nine windows after the burst, %u before it", after,
          before);
  h.check(near_noise(after), "BLANK_THRESH %u nine windows after the burst, expected %u +- %u", after,
          kNoiseThreshold, kNoiseBand);
  h.check(blanked_after <= kQuietWindow, "BLANK_WINDOW %u of %llu nine windows after the burst", blanked_after,
          static_cast<unsigned long long>(kWindow));
  check_stream(h, "after the burst");
}

void test_fe_blank_auto_low_start(Harness &h) {
  // Each fully blanked window doubles the threshold, so from 150 it passes
  // 1,200 in four windows, and one more window on noise brings it to the
  // noise value
  constexpr int kClimbWindows = 6;
  constexpr int kWindows = 12;
  start_noise_channels(h);

  const uint64_t start = commit_now(h, {{reg::kBlankCtrl, blank_ctrl(150, 20)},
                                        {reg::kBlankAuto, blank_auto(kFactor, kNoRateLimit)},
                                        {reg::kAgcCtrl, agc_ctrl(kExponent)},
                                        {reg::kFeStage, kAutoStage}});
  h.info("blanker with the automatic threshold from 150, hold 20, factor 16, W 8, from sample %llu",
         static_cast<unsigned long long>(start));

  // Read the threshold in the middle of each window
  int reached = 0;
  int left = 0;
  for (int n = 1; n <= kWindows; ++n) {
    h.run_until_sample(start + n * kWindow + kWindow / 2);
    const uint32_t threshold = h.read(reg::kBlankThresh);
    const uint32_t blanked = h.read(reg::kBlankWindow);
    h.info("window %d: BLANK_THRESH %u, BLANK_WINDOW %u", n, threshold, blanked);
    if (near_noise(threshold)) {
      if (reached == 0) reached = n;
    } else if (reached > 0 && left == 0) {
      left = n;
    }
    if (n >= kClimbWindows + 2) {
      h.check(blanked <= kQuietWindow, "BLANK_WINDOW %u of %llu in window %d", blanked,
              static_cast<unsigned long long>(kWindow), n);
    }
  }
  h.check(reached > 0 && reached <= kClimbWindows, "the threshold reached %u +- %u in window %d, expected by window %d",
          kNoiseThreshold, kNoiseBand, reached, kClimbWindows);
  h.check(left == 0, "the threshold left the noise band again in window %d", left);
  check_stream(h, "after the start at 150");
}

void test_fe_blank_commit_restart(Harness &h) {
  constexpr int kSpan = 8;
  constexpr uint32_t kHold = 5;
  start_noise_channels(h);

  // Automatic threshold from 3,000 settled on noise
  const uint64_t start = commit_now(h, {{reg::kBlankCtrl, blank_ctrl(3000, 0)},
                                        {reg::kBlankAuto, blank_auto(kFactor, kNoRateLimit)},
                                        {reg::kAgcCtrl, agc_ctrl(kExponent)},
                                        {reg::kFeStage, kAutoStage}});
  h.run_until_sample(start + 8 * kWindow + kWindow / 2);
  const uint32_t automatic = h.read(reg::kBlankThresh);
  h.info("automatic threshold %u after eight windows from sample %llu", automatic,
         static_cast<unsigned long long>(start));
  h.check(near_noise(automatic), "BLANK_THRESH %u on noise, expected %u +- %u", automatic, kNoiseThreshold,
          kNoiseBand);

  // Samples j - 8 to j + 8 at a magnitude of 2,000 input LSB
  const uint64_t j = h.sample() + kLead;
  std::vector<Rails> rails(2 * kSpan + 1);
  for (size_t n = 0; n < rails.size(); ++n) rails[n] = Rails{125, n % 2 == 0 ? int8_t{60} : int8_t{-60}};
  fix_samples(h, j - kSpan, rails);
  std::vector<Rails> seen(rails.size(), Rails{99, 99});
  h.set_strobe_tap([&](const Harness::StrobeSeen &s) {
    if (s.index + kSpan >= j && s.index <= j + kSpan) seen[s.index + kSpan - j] = {s.i, s.q};
  });

  // Commit the hold of 5 on sample j and count around it
  stage(h, {{reg::kBlankCtrl, blank_ctrl(3000, kHold)}});
  h.check(h.write(reg::kFeApply, static_cast<uint32_t>(j)), "FE_APPLY write refused");
  h.check(h.write(reg::kFeCommit, 1), "FE_COMMIT refused");
  h.run_until_sample(j - kSpan - 4);
  const uint32_t count_before = h.read(reg::kBlankCount);
  h.run_until_sample(j + kSpan + 4);
  const uint32_t count_after = h.read(reg::kBlankCount);
  const uint32_t applied = h.read(reg::kFeApplied);
  const uint32_t threshold = h.read(reg::kBlankThresh);
  h.set_strobe_tap(nullptr);
  h.info("commit on sample %u, BLANK_COUNT %u before and %u after, BLANK_THRESH %u", applied, count_before,
         count_after, threshold);
  h.check(applied == static_cast<uint32_t>(j), "FE_APPLIED %u, commit on sample %llu", applied,
          static_cast<unsigned long long>(j));

  // Samples before j are above the old automatic threshold, and j and later
  // are compared with 3,000 and pass, with no hold started
  int wrong = 0;
  for (size_t n = 0; n < rails.size(); ++n) {
    const bool blanked = n < kSpan;
    const Rails expected = blanked ? Rails{0, 0}
                                   : Rails{reset_requantized(rails[n].first), reset_requantized(rails[n].second)};
    const long offset = static_cast<long>(n) - kSpan;
    if (seen[n] != expected) {
      ++wrong;
      h.error("sample j%+ld: strobe (%d, %d), expected (%d, %d) %s", offset, seen[n].first, seen[n].second,
              expected.first, expected.second, blanked ? "blanked" : "passed");
    }
  }
  h.info("%d of %zu strobes from j - 8 to j + 8 off the rule", wrong, rails.size());
  h.check(count_after - count_before == kSpan, "BLANK_COUNT rose by %u across sample j, expected %d",
          count_after - count_before, kSpan);
  h.check(threshold == 3000, "BLANK_THRESH %u after the commit, expected BLANK_CTRL's 3000", threshold);

  // Every channel dumps across sample j, each dump compared with the model
  run_dumps_after(h, j);
  h.info("every channel compared a dump across sample j");
}

void test_fe_blank_auto_random(Harness &h) {
  constexpr int kCommits = 24;
  constexpr int kSplitCommits = 3;
  std::mt19937_64 &rng = h.rng();
  auto uniform = [&](uint64_t low, uint64_t high) { return std::uniform_int_distribution<uint64_t>(low, high)(rng); };
  auto chance = [&](double p) { return std::bernoulli_distribution(p)(rng); };

  // DME-like pulse pairs on the noise, so the blanker has work
  PulsedInterferer pulses;
  pulses.freq_hz = 1.3e6;
  pulses.peak_amplitude = 150.0;
  pulses.pair_rate_hz = 12000.0;
  pulses.first_peak_s = 20e-6;
  h.synth().add_pulsed(pulses);
  start_noise_channels(h);
  h.info("pulse pairs at 12 kHz, %.0f ADC LSB at the peak", pulses.peak_amplitude);

  // Count the timed commits whose sample the old threshold in force and the
  // new BLANK_CTRL.threshold would treat differently, from the model
  uint64_t watched = UINT64_MAX;
  uint32_t watched_threshold = 0;
  uint32_t old_threshold = 0;
  int split = 0;
  h.set_model_strobe_tap([&](uint64_t index, int8_t, int8_t) {
    const cg::FrontEndModel &front_end = h.model().front_end();
    if (index + 1 == watched) old_threshold = front_end.threshold();
    if (index != watched) return;
    const cg::FrontEndModel::Taps &taps = front_end.taps();
    const uint32_t m = static_cast<uint32_t>(std::max(std::abs(taps.dc_i), std::abs(taps.dc_q)));
    split += (m > old_threshold) != (m > watched_threshold);
  });

  for (int n = 0; n < kCommits; ++n) {
    // Random settings that keep the automatic threshold on
    const uint32_t threshold = static_cast<uint32_t>(uniform(64, 4095));
    const uint32_t hold = static_cast<uint32_t>(uniform(0, 40));
    const uint32_t factor = static_cast<uint32_t>(uniform(4, 40));
    const uint32_t rate_limit = static_cast<uint32_t>(uniform(0, 300));
    const uint32_t exponent = static_cast<uint32_t>(uniform(8, 10));
    const uint32_t stage_bits = kAutoStage | (chance(0.3) ? kStageDc : 0);
    const std::vector<RegWrite> writes = {{reg::kBlankCtrl, blank_ctrl(threshold, hold)},
                                          {reg::kBlankAuto, blank_auto(factor, rate_limit)},
                                          {reg::kAgcCtrl, agc_ctrl(exponent)},
                                          {reg::kFeStage, stage_bits}};

    // Commit on a chosen sample, often with a short pulse across it, or at once
    uint64_t committed = 0;
    if (n > 0 && chance(0.25)) {
      committed = commit_now(h, writes);
    } else {
      committed = h.sample() + uniform(100, 600);
      if (chance(0.75)) {
        const uint64_t length = uniform(1, 24);
        const uint64_t first = committed - uniform(0, length - 1);
        std::vector<Rails> rails(length);
        const int8_t level = static_cast<int8_t>(uniform(60, 127));
        for (Rails &r : rails) {
          r = {static_cast<int8_t>(chance(0.5) ? level : -level), static_cast<int8_t>(uniform(0, 80))};
        }
        fix_samples(h, first, rails);
        h.info("pulse of %llu samples at %d ADC LSB from sample %llu", static_cast<unsigned long long>(length), level,
               static_cast<unsigned long long>(first));
      }
      watched = committed;
      watched_threshold = threshold;
      commit_at(h, writes, committed);
    }
    h.info("commit %d on sample %llu: threshold %u, hold %u, factor %u, rate limit %u, W %u, FE_STAGE 0x%x", n + 1,
           static_cast<unsigned long long>(committed), threshold, hold, factor, rate_limit, exponent, stage_bits);

    // Now and then a long full-scale burst that blanks whole windows
    if (chance(0.3)) {
      const uint64_t first = h.sample() + uniform(50, 400);
      std::vector<Rails> rails(uniform(300, 1500));
      for (size_t k = 0; k < rails.size(); ++k) rails[k] = k % 2 == 0 ? Rails{127, 100} : Rails{-128, -100};
      fix_samples(h, first, rails);
      h.info("burst of %zu full-scale samples from sample %llu", rails.size(), static_cast<unsigned long long>(first));
    }

    // Run a few windows and read the blanker's state at random points
    const uint64_t stretch = uniform(500, 4000);
    for (int read = 0; read < 3; ++read) {
      h.run_samples(stretch / 3);
      for (uint32_t addr : {reg::kBlankThresh, reg::kBlankWindow, reg::kBlankCount, reg::kAgcWindows}) h.read(addr);
    }
    h.info("BLANK_THRESH %u, BLANK_WINDOW %u, BLANK_COUNT %u", h.read(reg::kBlankThresh), h.read(reg::kBlankWindow),
           h.read(reg::kBlankCount));
  }
  h.set_model_strobe_tap(nullptr);
  run_dumps_after(h, h.sample());
  h.info("%d committed samples lie between the old threshold and the new one, %llu dumps compared", split,
         static_cast<unsigned long long>(h.dumps_matched_total()));
  h.check(split >= kSplitCommits, "only %d committed samples test the restart, at least %d wanted", split,
          kSplitCommits);
}

void test_fe_blank_auto_dropout(Harness &h) {
  constexpr uint64_t kDropout = 600;
  constexpr uint64_t kDropoutOffset = 100;  // into its first window
  constexpr double kQuietSigma = 2.0;
  constexpr int kWindowsAfter = 21;

  // No nonzero magnitude lies below 16, so the window that holds the end of
  // the zeros leaves at least factor / 4 * 16 = 64, or a raise. From 64 up
  // the threshold blanks under 5 % of this noise (a rail of 5 ADC LSB or
  // more), so the mean rule of the next window brings it into the band by
  // window 2. Two more windows are allowed.
  constexpr int kClimbWindows = 4;
  const NoiseBand quiet = noise_band(kQuietSigma);
  start_noise_channels(h);

  // Blanker with the automatic threshold, committed at once
  const uint64_t start = commit_now(h, {{reg::kBlankCtrl, blank_ctrl(2000, 0)},
                                        {reg::kBlankAuto, blank_auto(kFactor, kNoRateLimit)},
                                        {reg::kAgcCtrl, agc_ctrl(kExponent)},
                                        {reg::kFeStage, kAutoStage}});
  h.info("blanker with the automatic threshold from 2,000, hold 0, factor 16, W 8, from sample %llu",
         static_cast<unsigned long long>(start));

  // Settle on the strong noise
  h.run_until_sample(start + 8 * kWindow + kWindow / 2);
  const uint32_t before = h.read(reg::kBlankThresh);
  const uint32_t blanked_before = h.read(reg::kBlankWindow);
  h.info("after eight windows: BLANK_THRESH %u, BLANK_WINDOW %u", before, blanked_before);
  h.check(near_noise(before), "BLANK_THRESH %u on noise, expected %u +- %u", before, kNoiseThreshold, kNoiseBand);
  h.check(blanked_before <= kQuietSamples, "BLANK_WINDOW %u on noise before the dropout", blanked_before);

  // Zeros from 100 samples into a window, so the window after it holds only zeros
  const uint64_t first_window = start + (h.sample() + kLead - start + kWindow - 1) / kWindow * kWindow;
  const uint64_t dropout = first_window + kDropoutOffset;
  fix_samples(h, dropout, std::vector<Rails>(kDropout, Rails{0, 0}));
  h.info("dropout of %llu samples of (0, 0) from sample %llu", static_cast<unsigned long long>(kDropout),
         static_cast<unsigned long long>(dropout));

  // Read the threshold from the part-zero window, then switch to weak noise
  // while the synth is still drawing zeros
  h.run_until_sample(first_window + kWindow + kWindow / 2);
  const uint32_t part_zero = h.read(reg::kBlankThresh);
  const NoiseBand strong = noise_band(h.synth().noise_sigma(), kDropoutOffset);
  const uint64_t dropout_end = dropout + kDropout;
  h.check(h.synth().index() < h.synth_index_of(dropout_end), "synth already past the zeros at sample %llu",
          static_cast<unsigned long long>(h.sample()));
  h.synth().set_noise_sigma(kQuietSigma);

  // Zeros stay out of the mean, and a window that passes nothing else must
  // raise the threshold
  h.run_until_sample(first_window + 2 * kWindow + kWindow / 2);
  const uint32_t all_zero = h.read(reg::kBlankThresh);
  const uint32_t raised = std::min<uint32_t>(4095, 2 * part_zero + 1);
  h.info("BLANK_THRESH %u after the part-zero window, %u after the window of zeros", part_zero, all_zero);
  h.check(strong.contains(part_zero), "BLANK_THRESH %u after %llu noise samples and the rest zeros, expected %u +- %u",
          part_zero, static_cast<unsigned long long>(kDropoutOffset), strong.threshold, strong.band);
  h.check(all_zero == raised, "BLANK_THRESH %u after a window of zeros, expected 2 * %u + 1 = %u", all_zero,
          part_zero, raised);

  // Follow the threshold in the middle of each window after the zeros
  h.info("noise of %.0f ADC LSB per rail after the zeros, band %u +- %u", kQuietSigma, quiet.threshold, quiet.band);
  const uint64_t next_window = start + (dropout_end - start + kWindow - 1) / kWindow * kWindow;
  int reached = 0;
  int left = 0;
  uint32_t worst = 0;
  for (int n = 1; n <= kWindowsAfter; ++n) {
    h.run_until_sample(next_window + (n - 1) * kWindow + kWindow / 2);
    const uint32_t threshold = h.read(reg::kBlankThresh);
    const uint32_t blanked = h.read(reg::kBlankWindow);
    h.info("window %d after the zeros: BLANK_THRESH %u, BLANK_WINDOW %u", n, threshold, blanked);

    // BLANK_WINDOW counts the window before, under the last threshold read
    const int settled = reached > 0 ? reached : kClimbWindows;
    if (n > settled) {
      worst = std::max(worst, blanked);
      h.check(blanked <= kQuietSamples, "BLANK_WINDOW %u of %llu in window %d after the zeros", blanked,
              static_cast<unsigned long long>(kWindow), n);
    }
    if (quiet.contains(threshold)) {
      if (reached == 0) reached = n;
    } else if (reached > 0 && left == 0) {
      left = n;
    }
  }
  h.info("BLANK_THRESH in the band from window %d after the zeros, then at most %u blanked per window", reached,
         worst);
  if (reached == 0) {
    h.error("BLANK_THRESH never entered %u +- %u in %d windows after the zeros", quiet.threshold, quiet.band,
            kWindowsAfter);
  } else {
    h.check(reached <= kClimbWindows,
            "BLANK_THRESH entered %u +- %u in window %d after the zeros, expected by window %d", quiet.threshold,
            quiet.band, reached, kClimbWindows);
  }
  h.check(left == 0, "BLANK_THRESH left the band again in window %d after the zeros", left);

  // Scale the weak noise up for the stream check
  h.check(h.write(reg::kFeCtrl, scale_for(kQuietSigma)), "FE_CTRL write refused");
  check_stream(h, "after the dropout");
}

void test_fe_blank_auto_zero_start(Harness &h) {
  constexpr double kSigma = 4.0;
  constexpr int kWindows = 24;

  // Below 32 the threshold passes only magnitudes of 0 and 16, under 9 % of
  // this noise, so windows 1 to 6 must give exactly 1, 3, 7, 15, 31 and 63.
  // From 63 about 62 % are blanked, so 127 follows, and the mean rule then
  // takes two more windows into the band, by window 9. Two more windows are
  // allowed.
  constexpr int kDoublings = 6;
  constexpr int kClimbWindows = 11;
  const NoiseBand band = noise_band(kSigma);
  h.synth().set_noise_sigma(kSigma);
  start_noise_channels(h);

  const uint64_t start = commit_now(h, {{reg::kBlankCtrl, blank_ctrl(0, 0)},
                                        {reg::kBlankAuto, blank_auto(kFactor, kNoRateLimit)},
                                        {reg::kAgcCtrl, agc_ctrl(kExponent)},
                                        {reg::kFeStage, kAutoStage}});
  h.info("blanker with the automatic threshold from 0, hold 0, factor 16, W 8, from sample %llu, band %u +- %u",
         static_cast<unsigned long long>(start), band.threshold, band.band);

  // Read the threshold in the middle of each window
  int reached = 0;
  int left = 0;
  uint32_t worst = 0;
  for (int n = 1; n <= kWindows; ++n) {
    h.run_until_sample(start + n * kWindow + kWindow / 2);
    const uint32_t threshold = h.read(reg::kBlankThresh);
    const uint32_t blanked = h.read(reg::kBlankWindow);
    h.info("window %d: BLANK_THRESH %u, BLANK_WINDOW %u", n, threshold, blanked);
    if (n <= kDoublings) {
      const uint32_t doubled = (1u << n) - 1;
      h.check(threshold == doubled, "BLANK_THRESH %u after %d windows from 0, expected %u", threshold, n, doubled);
    }
    const int settled = reached > 0 ? reached : kClimbWindows;
    if (n > settled) {
      worst = std::max(worst, blanked);
      h.check(blanked <= kQuietSamples, "BLANK_WINDOW %u of %llu in window %d", blanked,
              static_cast<unsigned long long>(kWindow), n);
    }
    if (band.contains(threshold)) {
      if (reached == 0) reached = n;
    } else if (reached > 0 && left == 0) {
      left = n;
    }
  }
  h.info("BLANK_THRESH in the band from window %d, then at most %u blanked per window", reached, worst);
  if (reached == 0) {
    h.error("BLANK_THRESH never entered %u +- %u in %d windows", band.threshold, band.band, kWindows);
  } else {
    h.check(reached <= kClimbWindows, "BLANK_THRESH entered %u +- %u in window %d, expected by window %d",
            band.threshold, band.band, reached, kClimbWindows);
  }
  h.check(left == 0, "BLANK_THRESH left the band again in window %d", left);

  // Scale the weak noise up for the stream check
  h.check(h.write(reg::kFeCtrl, scale_for(kSigma)), "FE_CTRL write refused");
  check_stream(h, "after the start at 0");
}

}  // namespace tb
