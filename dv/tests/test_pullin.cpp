// Pull-in trials from the acquisition's accuracy

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "cg_twin_model.h"
#include "host_ops.h"
#include "loop_plan.h"
#include "replica_setup.h"
#include "test_util.h"
#include "tests.h"

namespace tb {

namespace {

constexpr double kCodeTarget = 0.002;
constexpr double kCarrierTarget = 0.005;
constexpr double kCodeBound = 0.25;
constexpr double kCarrierBound = 125.0;
constexpr int kSatellitesPerPilot = 4;
constexpr int kTrialsPerPilot = 20;
constexpr int kCornerTrials = 12;
constexpr uint64_t kWindowSamples = 50 * kSamplesPerMs;
constexpr uint64_t kPointSamples = 4092;

// A channel that has pulled in must have removed at least half of the
// acquisition's code error, which tells the main peak from a false lock on
// the BOC(6,1) lobes about 0.23 chip out
constexpr double kTruthChips = 0.125;
constexpr double kTruthHz = 5.0;

// The controller gives up after PULL_TIMEOUT dumps of pull-in and overlay
// sync; the run allows that and the confirmation and comparison after it
constexpr uint64_t kRunLimitMs = 2000 + 8 * 10 + 60;

const char *state_name(int state) {
  static const char *const kNames[] = {"idle", "waiting", "pull-in", "overlay sync", "lock", "reacquisition", "lost"};
  return state >= 0 && state <= 6 ? kNames[state] : "other";
}

double circular(double a, double b, double period) {
  double d = std::fmod(a - b, period);
  if (d > period / 2) d -= period;
  if (d < -period / 2) d += period;
  return d;
}

struct Trial {
  int channel = 0;
  int sat = 0;
  bool galileo = true;
  PromptReplica replica = PromptReplica::kBoc11;
  double code_error = 0;
  double carrier_error = 0;
  LoopPlan plan;

  uint8_t last_state = 0;
  bool failed = false;
  uint64_t lock_sample = 0;
  bool left_lock = false;
  cg::ChannelTwin twin;
  double code_sq = 0;
  double carr_sq = 0;
  int points = 0;
  bool closed = false;
  double truth_chips = 0;
  double truth_hz = 0;

  bool finished(uint64_t next_sample) const {
    return failed || (lock_sample != 0 && next_sample > lock_sample + kWindowSamples + kSamplesPerMs);
  }
};

// Corners first, with each replica on all four, then seeded points inside
std::vector<Trial> plan_trials(Harness &h, const std::vector<int> &galileo_sats, const std::vector<int> &l1c_sats) {
  static const PromptReplica kReplicas[] = {PromptReplica::kBoc11, PromptReplica::kTm61, PromptReplica::kCombined};
  static const double kCorners[4][2] = {{1, 1}, {1, -1}, {-1, 1}, {-1, -1}};
  std::uniform_real_distribution<double> unit(-1.0, 1.0);
  std::vector<Trial> trials;
  for (int channel = 0; channel < cg::kNumChannels; ++channel) {
    Trial t;
    t.channel = channel;
    t.galileo = channel < kTrialsPerPilot;
    const int j = channel % kTrialsPerPilot;
    t.sat = (t.galileo ? galileo_sats : l1c_sats)[j % kSatellitesPerPilot];
    if (j < kCornerTrials) {
      t.replica = kReplicas[j / 4];
      t.code_error = kCodeBound * kCorners[j % 4][0];
      t.carrier_error = kCarrierBound * kCorners[j % 4][1];
    } else {
      t.replica = kReplicas[(j - kCornerTrials) % 3];
      t.code_error = kCodeBound * unit(h.rng());
      t.carrier_error = kCarrierBound * unit(h.rng());
    }
    trials.push_back(t);
  }
  return trials;
}

// Handoff as the host makes it from a search result: the code phase and
// carrier frequency off by the trial's errors, the code rate aided from
// that carrier, carrier phase 0, and the period and overlay index that the
// host takes from receiver time
void hand_off(Harness &h, const Trial &t, uint64_t apply) {
  const Satellite &s = h.synth().sat(t.sat);
  const HandoffPosition truth = h.synth().position_at(t.sat, h.synth_index_of(apply));
  const double length = s.code_length();
  double chips = truth.ms_in_code * 1023.0 + truth.chip_in_ms + std::ldexp(truth.code_frac, -32) + t.code_error;
  chips -= length * std::floor(chips / length);
  const double whole = std::floor(chips);
  const double carrier_hz = s.doppler_hz + t.carrier_error;

  HandoffCommand command;
  command.apply = static_cast<uint32_t>(apply);
  command.dump_ms = 1;
  command.overlay_wipe = false;
  HandoffPosition &p = command.position;
  p = truth;
  p.code_frac = static_cast<uint32_t>(std::ldexp(chips - whole, 32));
  p.ms_in_code = static_cast<uint8_t>(static_cast<int>(whole) / kChipsPerMs);
  p.chip_in_ms = static_cast<uint16_t>(static_cast<int>(whole) % kChipsPerMs);
  p.carr_phase = 0;
  p.carr_freq = static_cast<int32_t>(std::llround(std::ldexp(carrier_hz / kSampleRate, 32)));
  p.code_freq = static_cast<uint32_t>(std::llround(std::ldexp(kChipRate * (1.0 + carrier_hz / kCarrierL1) / kSampleRate, 32)));
  h.check(issue_handoff(h, t.channel, command), "channel %d: handoff refused", t.channel);
}

// Follow one channel on a model strobe: its state, its pull-in time and,
// once it is in lock with no update pending, its twin
void follow(Harness &h, Trial &t, uint64_t apply, uint64_t n, int8_t i, int8_t q) {
  const cg::SlotState &slot = h.model().slot(t.channel);
  if (slot.state != t.last_state) {
    h.info("channel %d: %s %.1f ms after the handoff", t.channel, state_name(slot.state),
           static_cast<double>(n + 1 - apply) / kSamplesPerMs);
    t.last_state = slot.state;
    if (t.lock_sample == 0 && (slot.state == cg::kStateReacquire || slot.state == cg::kStateLost)) t.failed = true;
  }
  if (t.failed || t.closed) return;

  // Start the twin
  if (t.lock_sample == 0) {
    if (slot.state != cg::kStateLock || slot.update_pending) return;
    t.twin.set_code(h.synth().sat(t.sat).pilot_code, h.synth().sat(t.sat).overlay);
    t.twin.start(slot, h.loops().tlp().state(t.channel), t.plan.track);
    t.lock_sample = n + 1;
    return;
  }

  // Compare and, after 50 ms, judge against the truth
  if (slot.state != cg::kStateLock) t.left_lock = true;
  t.twin.strobe(n, i, q);
  const uint64_t elapsed = n + 1 - t.lock_sample;
  if (elapsed % kPointSamples == 0) {
    const cg::TwinPhase hw = cg::slot_phase(slot);
    const cg::TwinPhase tw = t.twin.phase();
    t.code_sq += (hw.code_chips - tw.code_chips) * (hw.code_chips - tw.code_chips);
    t.carr_sq += (hw.carr_cycles - tw.carr_cycles) * (hw.carr_cycles - tw.carr_cycles);
    ++t.points;
  }
  if (elapsed < kWindowSamples) return;
  t.twin.stop();
  t.closed = true;
  const Satellite &s = h.synth().sat(t.sat);
  const HandoffPosition now = h.synth().position_at(t.sat, h.synth_index_of(n + 1));
  t.truth_chips = circular(slot.chip + std::ldexp(slot.code_frac, -32),
                           now.ms_in_code * 1023.0 + now.chip_in_ms + std::ldexp(now.code_frac, -32), s.code_length());
  t.truth_hz = std::ldexp(static_cast<double>(slot.carr_freq) - now.carr_freq, -32) * kSampleRate;
}

// Check the trials of one replica, which the runner reports as one part
void judge_part(Harness &h, const std::vector<Trial> &trials, PromptReplica replica, const char *part, uint64_t apply) {
  const int errors_before = h.errors();
  double slowest[2] = {0, 0};
  for (const Trial &t : trials) {
    if (t.replica != replica) continue;
    const double pull_ms = t.lock_sample ? static_cast<double>(t.lock_sample - apply) / kSamplesPerMs : -1.0;
    const double code = t.points ? std::sqrt(t.code_sq / t.points) : 0.0;
    const double carr = t.points ? std::sqrt(t.carr_sq / t.points) : 0.0;
    h.info("channel %2d, %s %s, %+.3f chip %+6.1f Hz: %s, pull-in %.1f ms, %.5f chip %.5f cycle RMS from the twin "
           "over %d points, %+.4f chip %+.2f Hz from the truth",
           t.channel, t.galileo ? "E1" : "L1C", replica_name(t.replica), t.code_error, t.carrier_error,
           t.failed ? "failed" : (t.lock_sample ? (t.left_lock ? "left lock" : "in lock") : state_name(t.last_state)),
           pull_ms, code, carr, t.points, t.truth_chips, t.truth_hz);
    h.check(t.lock_sample != 0, "channel %d did not pull in from %+.3f chip and %+.1f Hz (%s)", t.channel,
            t.code_error, t.carrier_error, state_name(t.last_state));
    if (t.lock_sample == 0) continue;
    slowest[t.galileo ? 0 : 1] = std::max(slowest[t.galileo ? 0 : 1], pull_ms);
    h.check(!t.left_lock, "channel %d left lock within 50 ms", t.channel);
    h.check(t.points == static_cast<int>(kWindowSamples / kPointSamples), "channel %d has %d comparison points",
            t.channel, t.points);
    h.check(code <= kCodeTarget, "channel %d: code phase %.5f chip RMS from the twin, target %.3f", t.channel, code,
            kCodeTarget);
    h.check(carr <= kCarrierTarget, "channel %d: carrier phase %.5f cycle RMS from the twin, target %.3f", t.channel,
            carr, kCarrierTarget);
    h.check(std::fabs(t.truth_chips) <= kTruthChips && std::fabs(t.truth_hz) <= kTruthHz,
            "channel %d: %+.4f chip and %+.2f Hz from the truth after 50 ms of lock", t.channel, t.truth_chips,
            t.truth_hz);
  }
  h.info("%s: slowest pull-in %.1f ms on E1 and %.1f ms on L1C", replica_name(replica), slowest[0], slowest[1]);
  const int errors = h.errors() - errors_before;
  h.info("part %s: %s with %d errors", part, errors == 0 ? "PASS" : "FAIL", errors);
}

void run_trials(Harness &h, double cn0) {
  if (!h.loops().enabled()) throw TestAbort("the loop chain is not probed in this build");

  // Satellites and trials
  std::vector<int> galileo_sats;
  std::vector<int> l1c_sats;
  for (int n = 0; n < kSatellitesPerPilot; ++n) galileo_sats.push_back(add_galileo(h, cn0, 25));
  for (int n = 0; n < kSatellitesPerPilot; ++n) l1c_sats.push_back(add_l1c(h, cn0, 1800));
  auto trials = std::make_shared<std::vector<Trial>>(plan_trials(h, galileo_sats, l1c_sats));
  h.info("pull-in trials at %.0f dB-Hz: 20 on Galileo E1 and 20 on L1C, corners of %.2f chip and %.0f Hz", cn0,
         kCodeBound, kCarrierBound);
  for (const Trial &t : *trials) {
    h.info("channel %2d: %s %s, %+.3f chip and %+6.1f Hz from satellite %d at %.1f Hz", t.channel,
           t.galileo ? "E1" : "L1C", replica_name(t.replica), t.code_error, t.carrier_error, t.sat,
           h.synth().sat(t.sat).doppler_hz);
  }

  // Program the reset settings and every channel
  write_checked(h, common_writes(reset_plan()));
  h.axi_timing().max_valid_delay = 1;
  h.axi_timing().ready_prob = 0.9;
  for (Trial &t : *trials) {
    const Satellite &s = h.synth().sat(t.sat);
    t.plan = replica_plan(s, t.replica, t.galileo ? 4 : 10, kAcqPullIn);
    prepare_replica(h, t.channel, s, t.replica, t.plan);
    if (t.channel % 8 == 7) h.info("loaded channels up to %d", t.channel);
  }

  // Hand every channel off on one sample, 0.3 chip into a code period
  const uint64_t apply = h.sample() + 40 * 150 + 2000;
  for (int sat : galileo_sats) place_at_chip(h, sat, apply, 0.3);
  for (int sat : l1c_sats) place_at_chip(h, sat, apply, 0.3);
  for (const Trial &t : *trials) hand_off(h, t, apply);
  h.check(h.sample() + 64 < apply, "handoffs issued too late");

  // Follow every channel to lock and 50 ms beyond
  h.set_model_strobe_tap([&h, trials, apply](uint64_t n, int8_t i, int8_t q) {
    for (Trial &t : *trials) follow(h, t, apply, n, i, q);
  });
  const uint64_t limit_sample = apply + kRunLimitMs * kSamplesPerMs;
  uint64_t next_report = 0;
  h.run_until(
      [&] {
        const uint64_t now = h.model().next_sample();
        int counts[7] = {};
        int done = 0;
        for (const Trial &t : *trials) {
          ++counts[std::min<int>(t.last_state, 6)];
          done += t.finished(now);
        }
        if (h.cycle() >= next_report) {
          h.info("%.0f ms: %d in pull-in, %d in overlay sync, %d in lock, %d in reacquisition or lost, %d done, "
                 "%.0f core cycles/s",
                 static_cast<double>(now - std::min(now, apply)) / kSamplesPerMs, counts[2], counts[3], counts[4],
                 counts[5] + counts[6], done, static_cast<double>(h.cycle()) / std::max(h.wall_seconds(), 1e-3));
          next_report = h.cycle() + 4'000'000;
        }
        return done == cg::kNumChannels || now > limit_sample;
      },
      (kRunLimitMs + 10) * kSamplesPerMs * 10, "the end of the trials");
  h.set_model_strobe_tap(nullptr);

  // Judge each replica
  judge_part(h, *trials, PromptReplica::kBoc11, "boc11", apply);
  judge_part(h, *trials, PromptReplica::kTm61, "tm61", apply);
  judge_part(h, *trials, PromptReplica::kCombined, "combination", apply);
  h.info("%llu dumps, %llu TLP results and %llu updates compared, worst dump-to-update time %llu core cycles",
         static_cast<unsigned long long>(h.dumps_matched_total()),
         static_cast<unsigned long long>(h.results_matched_total()),
         static_cast<unsigned long long>(h.updates_matched_total()),
         static_cast<unsigned long long>(h.worst_update_cycles()));
  h.info("%llu core cycles at %.0f core cycles/s", static_cast<unsigned long long>(h.cycle()),
         static_cast<double>(h.cycle()) / std::max(h.wall_seconds(), 1e-3));
}

}  // namespace

void test_pullin_trials_45(Harness &h) { run_trials(h, 45.0); }

void test_pullin_trials_35(Harness &h) { run_trials(h, 35.0); }

}  // namespace tb
