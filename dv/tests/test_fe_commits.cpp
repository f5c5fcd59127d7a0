// Random front-end commits

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <iterator>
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

// FE_STAGE fields
constexpr uint32_t kStageDc = 1u << 0;
constexpr uint32_t kStageBlank = 1u << 1;
constexpr uint32_t kStageBlankAuto = 1u << 2;
constexpr uint32_t kStageAgc = 1u << 3;
constexpr uint32_t kStageAgcFreeze = 1u << 4;
constexpr uint32_t kStageRoundSym = 1u << 5;
constexpr uint32_t kStageReqBypass = 1u << 6;
constexpr int notch_mode(uint32_t stage, int n) { return static_cast<int>((stage >> (8 + 2 * n)) & 3); }
constexpr uint32_t with_notch_mode(uint32_t stage, int n, int mode) {
  return (stage & ~(3u << (8 + 2 * n))) | (static_cast<uint32_t>(mode) << (8 + 2 * n));
}

constexpr double kTwoPi = 6.283185307179586476925286766559;
constexpr int kCommits = 36;
constexpr std::array<int, 3> kChannels = {7, 21, 34};

// A timed commit is written at least this many samples before its sample,
// because the chain runs up to three samples ahead of the strobe probe
constexpr uint64_t kApplyMargin = 16;

// A window boundary or a pulse further away than this is not waited for
constexpr uint64_t kTargetReach = 5000;

// Stimulus: a CW near the upper BOC(6,1) lobe, pulse pairs and a DC offset
constexpr double kCwHz = 6.05e6;
constexpr double kCwAmplitude = 40.0;
constexpr double kPulseHz = 1.3e6;
constexpr double kPulsePeak = 300.0;
constexpr double kPulseRateHz = 20000.0;

enum CommitKind { kAhead, kImmediate, kWindowFirst, kWindowLast, kAfterPulse, kKinds };
constexpr const char *kKindNames[kKinds] = {"ahead", "immediate", "first sample of a window",
                                            "last sample of a window", "after a pulse"};

class Draw {
 public:
  explicit Draw(uint64_t seed) : engine_(seed) {}
  uint32_t range(uint32_t low, uint32_t high) { return std::uniform_int_distribution<uint32_t>(low, high)(engine_); }
  double uniform(double low, double high) { return std::uniform_real_distribution<double>(low, high)(engine_); }
  bool chance(double p) { return uniform(0.0, 1.0) < p; }
  uint32_t word() { return static_cast<uint32_t>(engine_()); }
  std::mt19937_64 &engine() { return engine_; }

 private:
  std::mt19937_64 engine_;
};

// Start value of a notch near one of the BOC(6,1) lobes, or anywhere
uint32_t notch_init(Draw &draw) {
  if (draw.chance(0.15)) return draw.word();
  const double hz = (draw.chance(0.6) ? 1.0 : -1.0) * draw.uniform(5.6e6, 6.6e6);
  const double angle = kTwoPi * hz / kSampleRate;
  const int32_t re = static_cast<int32_t>(std::lround(16383.0 * std::cos(angle)));
  const int32_t im = static_cast<int32_t>(std::lround(16383.0 * std::sin(angle)));
  return (static_cast<uint32_t>(re) & 0xFFFF) | (static_cast<uint32_t>(im) << 16);
}

// Random subset of the staged registers, and always FE_STAGE
// blank_auto stays clear, because its rule is changing elsewhere.
std::vector<RegWrite> random_writes(Draw &draw, uint32_t stage, bool short_window) {
  std::vector<RegWrite> writes;
  if (draw.chance(0.5)) writes.push_back({reg::kDcCtrl, draw.range(0, 15)});
  if (draw.chance(0.5)) {
    const uint32_t threshold = draw.chance(0.1) ? draw.range(0, 4095) : draw.range(600, 2400);
    const uint32_t hold = draw.chance(0.2) ? draw.range(0, 255) : draw.range(0, 30);
    writes.push_back({reg::kBlankCtrl, threshold | (hold << 16)});
  }
  if (draw.chance(0.4)) {
    const uint32_t limit = draw.chance(0.3) ? 0xFFFF : draw.range(0, 300);
    writes.push_back({reg::kBlankAuto, draw.range(0, 255) | (limit << 16)});
  }
  if (short_window || draw.chance(0.5)) {
    static const uint32_t kWindows[] = {0, 8, 8, 9, 9, 9, 10, 10, 11, 11, 12, 31};
    uint32_t window = kWindows[draw.range(0, std::size(kWindows) - 1)];
    if (short_window) window = draw.range(8, 10);
    writes.push_back({reg::kAgcCtrl, window | (draw.range(0, 64) << 8) | (draw.range(40, 200) << 16)});
  }
  if (draw.chance(0.4)) writes.push_back({reg::kAgcTarget, draw.range(0, 64) | (draw.range(0, 255) << 8)});
  for (int n = 0; n < 2; ++n) {
    const uint32_t base = reg::notch_base(n);
    if (draw.chance(0.4)) {
      const uint32_t radius = draw.chance(0.2) ? draw.range(0, 255) : draw.range(200, 250);
      const uint32_t step = draw.chance(0.1) ? draw.range(0, 31) : draw.range(5, 12);
      writes.push_back({base + reg::kNotchCtrl,
                        draw.range(0, 3) | (radius << 8) | (step << 16) | (draw.range(0, 15) << 24)});
    }
    if (draw.chance(0.35)) writes.push_back({base + reg::kNotchInit, notch_init(draw)});
    if (draw.chance(0.35)) writes.push_back({base + reg::kNotchDet, (1u << draw.range(18, 28)) | draw.range(0, 0xFFFF)});
  }
  if (draw.chance(0.3)) writes.push_back({reg::kNotchSep, draw.chance(0.2) ? 0xFFFF : draw.range(0, 4000)});

  // Flip stage bits, and start and stop the notches often
  for (uint32_t bit : {kStageDc, kStageBlank, kStageAgc, kStageAgcFreeze, kStageRoundSym, kStageReqBypass}) {
    if (draw.chance(0.35)) stage ^= bit;
  }
  for (int n = 0; n < 2; ++n) {
    if (!draw.chance(0.5)) continue;
    const int mode = notch_mode(stage, n);
    int next = mode;
    if (mode == 0 || draw.chance(0.6)) {
      next = mode == 0 ? static_cast<int>(draw.range(1, 3)) : 0;
    } else {
      while (next == mode) next = static_cast<int>(draw.range(1, 3));
    }
    stage = with_notch_mode(stage, n, next);
  }
  writes.push_back({reg::kFeStage, stage & ~kStageBlankAuto});
  std::shuffle(writes.begin(), writes.end(), draw.engine());
  return writes;
}

uint8_t random_scale(Draw &draw) {
  static const uint8_t kScales[] = {16, 16, 24, 32, 48, 64, 96, 128, 200, 255};
  if (draw.chance(0.1)) return static_cast<uint8_t>(draw.range(0, 255));
  return kScales[draw.range(0, std::size(kScales) - 1)];
}

// Read every state register of the chain; the harness compares each with the model
void read_state(Harness &h) {
  for (uint32_t addr : {reg::kFeStatus, reg::kFeGain, reg::kFeApplied, reg::kFeSample, reg::kDcI, reg::kDcQ,
                        reg::kBlankCount, reg::kBlankThresh, reg::kBlankWindow, reg::kAgcHigh, reg::kAgcLow,
                        reg::kAgcWindows, reg::kReqClips}) {
    h.read(addr);
  }
  for (int n = 0; n < 2; ++n) {
    for (uint32_t offset : {reg::kNotchZ, reg::kNotchPower, reg::kNotchStatus}) h.read(reg::notch_base(n) + offset);
  }
}

// First sample at or after a given one on which the envelope of the pulses
// has just fallen below a level, at the ADC
uint64_t sample_after_pulse(Harness &h, const PulsedInterferer &pulses, uint64_t from, double level) {
  auto envelope = [&](uint64_t sample) {
    return pulses.envelope(static_cast<double>(h.synth_index_of(sample)) / kSampleRate);
  };
  for (uint64_t sample = from; sample < from + kTargetReach; ++sample) {
    if (envelope(sample - 1) >= level && envelope(sample) < level) return sample;
  }
  return UINT64_MAX;
}

// Clear both coefficient banks of a channel, because the coefficient RAM is
// not reset and the TLP runs on every dump
void clear_coefficients(Harness &h, int channel) {
  const uint32_t base = 0x30000 + 0x1000 * (channel / 10) + 0x100 * (channel % 10);
  for (uint32_t offset = 0; offset <= 0x7C; offset += 4) {
    h.check(h.write(base + offset, 0), "coefficient write refused");
  }
}

// Samples on which the model applied each notch, held it locked, blanked or
// clipped, and restarts of notch 2 by the separation rule
class StageCounts {
 public:
  explicit StageCounts(Harness &h) : h_(h) {
    h_.set_model_strobe_tap([this](uint64_t index, int8_t, int8_t) {
      const cg::FrontEndModel &chain = h_.model().front_end();
      for (int n = 0; n < 2; ++n) {
        applied[n] += chain.taps().applied[n];
        locked[n] += chain.notch(n).locked;
      }
      blanked += chain.taps().blanked;
      clipped += chain.taps().clipped;

      // A restart leaves notch 2 cleared after a sample that it ran locked,
      // on a sample that no commit started
      const cg::NotchState &second = chain.notch(1);
      const bool cleared = second.pow == 0 && second.f1r == 0 && second.f1i == 0 && !second.locked;
      uint32_t applied_at = 0;
      chain.read(reg::kFeApplied, applied_at);
      separations += second_locked_ && cleared && ((chain.active().stage >> 10) & 3) != 0 &&
                     applied_at != static_cast<uint32_t>(index);
      second_locked_ = second.locked;
    });
  }
  ~StageCounts() { h_.set_model_strobe_tap(nullptr); }
  StageCounts(const StageCounts &) = delete;
  StageCounts &operator=(const StageCounts &) = delete;

  std::array<uint64_t, 2> applied{};
  std::array<uint64_t, 2> locked{};
  uint64_t blanked = 0;
  uint64_t clipped = 0;
  uint64_t separations = 0;

 private:
  Harness &h_;
  bool second_locked_ = false;
};

}  // namespace

// Commits at random samples, on AGC window boundaries and just after
// pulses, each changing a random subset of the staged settings
void test_fe_commit_random(Harness &h) {
  Draw draw(h.rng()());

  // Noise, a CW near a BOC(6,1) lobe, pulse pairs, a DC offset and a closed
  // AGC loop of a quarter dB per step
  Interferer cw;
  cw.freq_hz = kCwHz;
  cw.amplitude = kCwAmplitude;
  h.synth().add_interferer(cw);
  PulsedInterferer pulses;
  pulses.freq_hz = kPulseHz;
  pulses.peak_amplitude = kPulsePeak;
  pulses.pair_rate_hz = kPulseRateHz;
  pulses.first_peak_s = 20e-6;
  h.synth().add_pulsed(pulses);
  h.synth().set_dc_offset(7.5, -4.0);
  h.synth().rf_gain().enabled = true;
  h.synth().rf_gain().db_per_step = 0.25;
  h.info("CW at %+.2f MHz, %.0f ADC LSB; pulse pairs at %.0f kHz, %.0f ADC LSB; DC offset (7.5, -4.0)", kCwHz / 1e6,
         kCwAmplitude, kPulseRateHz / 1e3, kPulsePeak);

  // Track one Galileo satellite on two channels and another on a third
  const int first = add_galileo(h, 48.0);
  const int second = add_galileo(h, 45.0);
  for (size_t n = 0; n < kChannels.size(); ++n) {
    clear_coefficients(h, kChannels[n]);
    start_channel(h, kChannels[n], n < 2 ? first : second, 1, true);
  }
  h.info("channels %d, %d and %d tracking", kChannels[0], kChannels[1], kChannels[2]);

  // Shuffle the commit kinds; the first one is ahead and sets short windows
  std::vector<CommitKind> kinds;
  for (const auto &[kind, count] : {std::pair{kAhead, 9}, {kImmediate, 9}, {kWindowFirst, 6}, {kWindowLast, 5},
                                    {kAfterPulse, 6}}) {
    kinds.insert(kinds.end(), count, kind);
  }
  std::shuffle(kinds.begin(), kinds.end(), draw.engine());
  kinds.insert(kinds.begin(), kAhead);

  StageCounts counts(h);
  int irq_reads = 0;
  std::array<int, kKinds> done{};
  std::array<int, 2> starts{};
  std::array<int, 2> stops{};
  uint32_t stage = 0;
  uint64_t window_start = 0;  // a window starts at sample 0 after reset
  for (int commit = 0; commit < static_cast<int>(kinds.size()); ++commit) {
    // Run a random stretch, read the state and sometimes change the scale
    const uint64_t gap = draw.range(200, 3500);
    h.run_samples(gap / 2);
    if (draw.chance(0.15)) h.write(reg::kFeCtrl, random_scale(draw));
    read_state(h);
    h.run_samples(gap - gap / 2);

    // Stage the writes
    const std::vector<RegWrite> writes = random_writes(draw, stage, commit == 0);
    for (const auto &[addr, data] : writes) {
      h.check(h.write(addr, data), "commit %d: staged write 0x%08x to 0x%03x refused", commit, data, addr);
    }
    uint32_t next_stage = stage;
    for (const auto &[addr, data] : writes) {
      if (addr == reg::kFeStage) next_stage = data;
    }
    if (draw.chance(0.3)) h.write(reg::kFeCtrl, random_scale(draw));

    // Find the commit sample
    CommitKind kind = kinds[commit];
    const uint64_t earliest = h.sample() + kApplyMargin;
    const uint64_t window = uint64_t(1) << std::clamp<int>(h.model().front_end().active().agc_ctrl & 0x1F, 8, 24);
    uint64_t target = 0;
    if (kind == kWindowFirst || kind == kWindowLast) {
      const uint64_t last = kind == kWindowLast ? 1 : 0;
      const uint64_t past = earliest + last - window_start;
      target = window_start + (past + window - 1) / window * window - last;
      if (target > earliest + kTargetReach) kind = kAhead;
    } else if (kind == kAfterPulse) {
      const double level = std::max(30.0, (h.model().front_end().active().blank_ctrl & 0xFFF) / 16.0);
      target = sample_after_pulse(h, pulses, earliest, level);
      if (target == UINT64_MAX) {
        kind = kAhead;
      } else {
        target += draw.range(0, 3);
      }
    }
    if (kind == kAhead) target = earliest + draw.range(0, 600);

    // Commit and check the sample it took
    uint64_t applied = 0;
    if (kind == kImmediate) {
      const uint64_t written = h.sample();
      h.check(h.write(reg::kFeCommit, 0), "commit %d: immediate FE_COMMIT refused", commit);
      h.run_samples(8);
      applied = h.read(reg::kFeApplied);
      h.check(applied > written && applied <= written + 8, "commit %d: immediate commit on sample %llu after %llu",
              commit, static_cast<unsigned long long>(applied), static_cast<unsigned long long>(written));
    } else {
      h.check(h.write(reg::kFeApply, static_cast<uint32_t>(target)), "commit %d: FE_APPLY refused", commit);
      h.check(h.write(reg::kFeCommit, 1), "commit %d: FE_COMMIT refused", commit);
      h.check(h.sample() + 4 < target, "commit %d: written at sample %llu for sample %llu", commit,
              static_cast<unsigned long long>(h.sample()), static_cast<unsigned long long>(target));
      h.run_until_sample(target + 2);
      applied = h.read(reg::kFeApplied);
      h.check(applied == static_cast<uint32_t>(target), "commit %d: FE_APPLIED %llu, FE_APPLY %llu", commit,
              static_cast<unsigned long long>(applied), static_cast<unsigned long long>(target));
      applied = target;
    }
    window_start = applied;
    ++done[kind];
    for (int n = 0; n < 2; ++n) {
      starts[n] += notch_mode(stage, n) == 0 && notch_mode(next_stage, n) != 0;
      stops[n] += notch_mode(stage, n) != 0 && notch_mode(next_stage, n) == 0;
    }
    h.info("commit %d %s on sample %llu: %zu writes, FE_STAGE 0x%03x, scale %u, gain word %u", commit,
           kKindNames[kind], static_cast<unsigned long long>(applied), writes.size(), next_stage,
           h.model().front_end().scale(), h.model().front_end().gain());
    stage = next_stage;
    read_state(h);

    // Read and clear the front-end interrupts only while no notch runs and
    // no window ends nearby. The harness compares IRQ_STATUS with the model
    // at the strobes alone, and a flag raised by a stage may show a few
    // samples earlier.
    const uint64_t new_window = uint64_t(1) << std::clamp<int>(h.model().front_end().active().agc_ctrl & 0x1F, 8, 24);
    const uint64_t into = (h.sample() - window_start) % new_window;
    if ((stage & 0xF00) == 0 && into > 8 && new_window - into > 40) {
      h.read(reg::kIrqStatus);
      h.write(reg::kIrqStatus, cg::kIrqNotchLock | cg::kIrqBlankRate);
      ++irq_reads;
    }
  }

  // Dumps of every channel after the last commit
  for (int channel : kChannels) run_dumps(h, channel, 1);
  read_state(h);
  h.info("%d ahead, %d immediate, %d on the first and %d on the last sample of a window, %d after a pulse",
         done[kAhead], done[kImmediate], done[kWindowFirst], done[kWindowLast], done[kAfterPulse]);
  h.info("notch 1 started %d and stopped %d times, notch 2 started %d and stopped %d times; %llu dumps compared",
         starts[0], stops[0], starts[1], stops[1], static_cast<unsigned long long>(h.dumps_matched_total()));
  h.info("notch 1 applied on %llu and locked on %llu samples, notch 2 applied on %llu and locked on %llu, %llu "
         "blanked, %llu clipped, %llu restarts of notch 2 by the separation rule; IRQ_STATUS read after %d commits",
         static_cast<unsigned long long>(counts.applied[0]), static_cast<unsigned long long>(counts.locked[0]),
         static_cast<unsigned long long>(counts.applied[1]), static_cast<unsigned long long>(counts.locked[1]),
         static_cast<unsigned long long>(counts.blanked), static_cast<unsigned long long>(counts.clipped),
         static_cast<unsigned long long>(counts.separations), irq_reads);

  // The run must have covered what it is for
  for (int kind = kWindowFirst; kind < kKinds; ++kind) {
    h.check(done[kind] >= 3, "only %d commits %s", done[kind], kKindNames[kind]);
  }
  for (int n = 0; n < 2; ++n) {
    h.check(starts[n] >= 2 && stops[n] >= 2, "notch %d started %d and stopped %d times", n + 1, starts[n], stops[n]);
    h.check(counts.applied[n] > 0 && counts.locked[n] > 0, "notch %d never applied or never locked", n + 1);
  }
  h.check(counts.blanked > 0 && counts.clipped > 0, "no sample blanked or clipped");
  h.check(h.dumps_matched_total() >= kChannels.size() * 2, "%llu dumps compared",
          static_cast<unsigned long long>(h.dumps_matched_total()));
}

}  // namespace tb
