// Tracking accuracy at two signal levels

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <memory>
#include <string>
#include <vector>

#include "cg_twin_model.h"
#include "host_ops.h"
#include "loop_plan.h"
#include "regmap.h"
#include "test_util.h"
#include "tests.h"

namespace tb {

namespace {

constexpr double kCodeTarget = 0.002;
constexpr double kCarrierTarget = 0.005;
constexpr double kStrongCn0 = 45.0;
constexpr double kWeakCn0 = 35.0;
constexpr int kSatellites = 8;
constexpr int kTrackMs = 4;
constexpr uint64_t kWindowSamples = 50 * kSamplesPerMs;
constexpr uint64_t kPointSamples = 4092;

// Every channel must be beside its twin this soon after the handoff, or
// after the drop to the weaker level
constexpr uint64_t kLockLimitMs = 150;
constexpr uint64_t kDropStartMs = 5;

// Comparison of every slot with a twin started from it, at one level
struct LevelCompare {
  explicit LevelCompare(double level) : cn0(level) {}

  double cn0;
  std::vector<cg::ChannelTwin> twins = std::vector<cg::ChannelTwin>(cg::kNumChannels);
  std::vector<uint64_t> start = std::vector<uint64_t>(cg::kNumChannels, 0);
  std::vector<double> code_sq = std::vector<double>(cg::kNumChannels, 0);
  std::vector<double> carr_sq = std::vector<double>(cg::kNumChannels, 0);
  std::vector<int> count = std::vector<int>(cg::kNumChannels, 0);
  std::vector<bool> left_lock = std::vector<bool>(cg::kNumChannels, false);

  int started() const {
    return static_cast<int>(std::count_if(start.begin(), start.end(), [](uint64_t s) { return s != 0; }));
  }

  int done(uint64_t next_sample) const {
    int n = 0;
    for (uint64_t s : start) {
      if (s != 0 && next_sample > s + kWindowSamples + kSamplesPerMs) ++n;
    }
    return n;
  }
};

void write_all(Harness &h, const std::vector<RegWrite> &writes) {
  for (const RegWrite &w : writes) h.check(h.write(w.first, w.second), "write 0x%05x refused", w.first);
}

// Lock on the first C/N0 estimate, because the handoff is accurate
// The lock indicators keep the settings of the specification, which hold lock at 35 dB-Hz.
CommonPlan quick_lock_plan() {
  CommonPlan plan = common_plan();
  plan.ctrl.pull_qual = 1;
  plan.ctrl.ovl_confirm = 2;
  plan.ctrl.ovl_errors = 0;
  return plan;
}

// Load a channel with code, settings and loop coefficients
void prepare_channel(Harness &h, int channel, int sat) {
  const Satellite &s = h.synth().sat(sat);
  const LoopPlan plan = loop_plan(s.code_ms, kTrackMs, false);
  cg::Settings settings = settings_for(s);
  settings.off_ve = -32;
  settings.off_vl = 32;
  settings.tlp_mode = plan.tlp_mode;
  load_code(h, channel, s);
  h.check(write_settings(h, channel, settings), "channel %d: settings refused", channel);
  write_all(h, loop_writes(channel, plan));
}

// Hand a channel off exactly onto its satellite, on 1 ms dumps without
// overlay wipe
void hand_off(Harness &h, int channel, int sat, uint64_t apply) {
  HandoffCommand command;
  command.position = h.synth().position_at(sat, h.synth_index_of(apply));
  command.apply = static_cast<uint32_t>(apply);
  command.dump_ms = 1;
  command.overlay_wipe = false;
  h.check(issue_handoff(h, channel, command), "channel %d: handoff refused", channel);
}

// Feed one model strobe to the twins of a level, starting each from its slot
// once the channel is in lock with no update pending
void compare_strobe(Harness &h, LevelCompare &level, const std::vector<int> &sats, uint64_t n, int8_t i,
                    int8_t q) {
  for (int channel = 0; channel < cg::kNumChannels; ++channel) {
    cg::ChannelTwin &twin = level.twins[channel];
    const cg::SlotState &slot = h.model().slot(channel);
    if (!twin.active()) {
      if (level.start[channel] != 0) continue;
      if (slot.state != cg::kStateLock || slot.update_pending) continue;
      const Satellite &s = h.synth().sat(sats[channel % kSatellites]);
      cg::CoefSet track;
      for (int k = 0; k < cg::kCoefWords; ++k) track[k] = h.loops().tlp().coef(channel, 0, 1, k);
      twin.set_code(s.pilot_code, s.overlay);
      twin.start(slot, h.loops().tlp().state(channel), track);
      level.start[channel] = n + 1;
      continue;
    }
    if (slot.state != cg::kStateLock) level.left_lock[channel] = true;
    if (n + 1 - level.start[channel] > kWindowSamples) {
      twin.stop();
      continue;
    }
    twin.strobe(n, i, q);
    if ((n + 1 - level.start[channel]) % kPointSamples != 0) continue;
    const cg::TwinPhase hw = cg::slot_phase(slot);
    const cg::TwinPhase tw = twin.phase();
    level.code_sq[channel] += (hw.code_chips - tw.code_chips) * (hw.code_chips - tw.code_chips);
    level.carr_sq[channel] += (hw.carr_cycles - tw.carr_cycles) * (hw.carr_cycles - tw.carr_cycles);
    ++level.count[channel];
  }
}

// Run until every channel has had its 50 ms beside its twin, or until the
// deadline for the last twin to start has passed
void run_level(Harness &h, LevelCompare &level, uint64_t start_limit_ms) {
  const uint64_t last_start_cycle = h.cycle() + start_limit_ms * kSamplesPerMs * 10;
  const uint64_t max_cycles = (start_limit_ms + 52) * kSamplesPerMs * 10;
  uint64_t next_report = 0;
  bool late = false;
  h.run_until(
      [&] {
        const int started = level.started();
        const int done = level.done(h.model().next_sample());
        if (h.cycle() >= next_report) {
          h.info("%.0f dB-Hz: %d channels beside their twins, %d done, %.0f core cycles/s", level.cn0, started,
                 done, static_cast<double>(h.cycle()) / std::max(h.wall_seconds(), 1e-3));
          next_report = h.cycle() + 4'000'000;
        }
        if (h.cycle() > last_start_cycle && started < cg::kNumChannels) {
          late = true;
          return true;
        }
        return done == cg::kNumChannels;
      },
      max_cycles, "50 ms beside the twins on every channel");
  if (late) {
    std::string channels;
    for (int channel = 0; channel < cg::kNumChannels; ++channel) {
      if (level.start[channel] == 0) channels += " " + std::to_string(channel);
    }
    h.error("%.0f dB-Hz: channels%s not in lock within %llu ms", level.cn0, channels.c_str(),
            static_cast<unsigned long long>(start_limit_ms));
  }
}

// Report every channel of a level and check the worst against the targets
void judge_level(Harness &h, const LevelCompare &level) {
  double worst_code = 0;
  double worst_carr = 0;
  int lost = 0;
  for (int channel = 0; channel < cg::kNumChannels; ++channel) {
    const int n = level.count[channel];
    const double code = n ? std::sqrt(level.code_sq[channel] / n) : 1e9;
    const double carr = n ? std::sqrt(level.carr_sq[channel] / n) : 1e9;
    h.info("%.0f dB-Hz, channel %2d: %.5f chip, %.5f cycle RMS against the twin over %d points%s", level.cn0,
           channel, code, carr, n, level.left_lock[channel] ? ", left lock" : "");
    h.check(!level.left_lock[channel], "%.0f dB-Hz: channel %d left lock during the comparison", level.cn0,
            channel);
    h.check(n == static_cast<int>(kWindowSamples / kPointSamples),
            "%.0f dB-Hz: channel %d has %d comparison points", level.cn0, channel, n);
    if (level.left_lock[channel]) ++lost;
    worst_code = std::max(worst_code, code);
    worst_carr = std::max(worst_carr, carr);
  }
  h.info("worst of 40 channels at %.0f dB-Hz: %.5f chip (target %.3f), %.5f cycle (target %.3f), %d left lock",
         level.cn0, worst_code, kCodeTarget, worst_carr, kCarrierTarget, lost);
  h.check(worst_code <= kCodeTarget, "%.0f dB-Hz: code phase %.5f chip RMS from the twin, target %.3f", level.cn0,
          worst_code, kCodeTarget);
  h.check(worst_carr <= kCarrierTarget, "%.0f dB-Hz: carrier phase %.5f cycle RMS from the twin, target %.3f",
          level.cn0, worst_carr, kCarrierTarget);
}

// Print the verdict of one part of the run, which the test runner reads to
// tell a listed failure of one part from a new failure of another
void report_part(Harness &h, const char *part, int errors_before) {
  const int errors = h.errors() - errors_before;
  h.info("part %s: %s with %d errors", part, errors == 0 ? "PASS" : "FAIL", errors);
}

}  // namespace

// Forty channels lock at 45 dB-Hz from an exact handoff and track 50 ms
// beside their twins, then the signal drops to 35 dB-Hz for another 50 ms
void test_loops_accuracy_levels(Harness &h) {
  if (!h.loops().enabled()) throw TestAbort("the loop chain is not probed in this build");

  // Load five channels on each of eight Galileo satellites
  std::vector<int> sats;
  for (int n = 0; n < kSatellites; ++n) sats.push_back(add_galileo(h, kStrongCn0));
  write_all(h, common_writes(quick_lock_plan()));
  h.axi_timing().max_valid_delay = 1;
  h.axi_timing().ready_prob = 0.9;
  for (int channel = 0; channel < cg::kNumChannels; ++channel) {
    prepare_channel(h, channel, sats[channel % kSatellites]);
    if (channel % 8 == 7) h.info("loaded channels up to %d", channel);
  }

  // Hand every channel off on one sample
  const uint64_t apply = h.sample() + 40 * 150 + 2000;
  for (int sat : sats) place_at_chip(h, sat, apply, 0.3);
  for (int channel = 0; channel < cg::kNumChannels; ++channel) {
    hand_off(h, channel, sats[channel % kSatellites], apply);
  }
  h.check(h.sample() + 64 < apply, "handoffs issued too late");

  // Compare at the strong level from lock on
  // Share the level with the tap, because an aborted run leaves the tap set
  auto strong = std::make_shared<LevelCompare>(kStrongCn0);
  auto current = std::make_shared<std::shared_ptr<LevelCompare>>(strong);
  h.set_model_strobe_tap([&h, current, sats](uint64_t n, int8_t i, int8_t q) {
    if (*current) compare_strobe(h, **current, sats, n, i, q);
  });
  int errors_before = h.errors();
  run_level(h, *strong, kLockLimitMs);
  judge_level(h, *strong);
  report_part(h, "45_dBHz", errors_before);

  // Drop the signal and compare again from the next lock sample
  errors_before = h.errors();
  for (int sat : sats) h.synth().sat(sat).cn0_dbhz = kWeakCn0;
  h.info("signal now %.0f dB-Hz from sample %llu", kWeakCn0,
         static_cast<unsigned long long>(h.model().next_sample()));
  auto weak = std::make_shared<LevelCompare>(kWeakCn0);
  *current = weak;
  run_level(h, *weak, kDropStartMs);
  h.set_model_strobe_tap(nullptr);
  judge_level(h, *weak);
  report_part(h, "35_dBHz", errors_before);

  h.info("%llu TLP results and %llu updates compared, worst dump-to-update time %llu core cycles",
         static_cast<unsigned long long>(h.results_matched_total()),
         static_cast<unsigned long long>(h.updates_matched_total()),
         static_cast<unsigned long long>(h.worst_update_cycles()));
  h.info("%llu core cycles at %.0f core cycles/s", static_cast<unsigned long long>(h.cycle()),
         static_cast<double>(h.cycle()) / std::max(h.wall_seconds(), 1e-3));
}

}  // namespace tb
