// Closed-loop tracking tests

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

constexpr uint32_t kHalfCycle = 0x80000000u;
constexpr uint64_t kUpdateBoundCycles = 5120;
constexpr double kCodeTarget = 0.002;
constexpr double kCarrierTarget = 0.005;

// Track only two dumps of the track period after the event a test checks,
// because the first already runs on the track set and the second shows the
// loop holding lock on it.
constexpr uint64_t kDumpsAfterEvent = 2;

// Refuse to run without the loop chain, because every check here needs it
void require_loops(Harness &h) {
  if (!h.loops().enabled()) throw TestAbort("the loop chain is not probed in this build");
}

void write_all(Harness &h, const std::vector<RegWrite> &writes) {
  for (const RegWrite &w : writes) h.check(h.write(w.first, w.second), "write 0x%05x refused", w.first);
}

// Program the common lock estimator and controller settings
void program_common(Harness &h, const CommonPlan *plan = nullptr) {
  write_all(h, common_writes(plan ? *plan : common_plan()));
}

struct LoopChannel {
  int channel = 0;
  int sat = 0;
  HandoffCommand handoff;
  LoopPlan plan;
};

// Load a channel and write its settings and loop settings
LoopChannel prepare_loop(Harness &h, int channel, int sat, int track_ms, bool overlay_search) {
  const Satellite &s = h.synth().sat(sat);
  LoopChannel c;
  c.channel = channel;
  c.sat = sat;
  c.plan = loop_plan(s.code_ms, track_ms, overlay_search);
  c.plan.channel.cn0_offset = cn0_offset(s.kind == SignalKind::kGalileoE1, PromptReplica::kBoc11);

  cg::Settings settings = settings_for(s);
  settings.off_ve = -32;
  settings.off_vl = 32;
  settings.tlp_mode = c.plan.tlp_mode;
  load_code(h, channel, s);
  h.check(write_settings(h, channel, settings), "channel %d: settings refused", channel);
  write_all(h, loop_writes(channel, c.plan));
  return c;
}

// Hand a prepared channel off onto its satellite with the given errors;
// pull-in starts on 1 ms dumps without overlay wipe
void handoff_loop(Harness &h, LoopChannel &c, uint64_t apply, double code_error = 0, int32_t carr_phase_error = 0,
                  int overlay_error = 0) {
  const int channel = c.channel;
  const int sat = c.sat;
  const Satellite &s = h.synth().sat(sat);
  HandoffPosition p = h.synth().position_at(sat, h.synth_index_of(apply));
  const double length = s.code_length();
  double chips = p.ms_in_code * 1023.0 + p.chip_in_ms + std::ldexp(p.code_frac, -32) + code_error;
  chips -= length * std::floor(chips / length);
  const double whole = std::floor(chips);
  p.code_frac = static_cast<uint32_t>(std::ldexp(chips - whole, 32));
  p.ms_in_code = static_cast<uint8_t>(static_cast<int>(whole) / 1023);
  p.chip_in_ms = static_cast<uint16_t>(static_cast<int>(whole) % 1023);
  p.carr_phase += static_cast<uint32_t>(carr_phase_error);
  const int len = static_cast<int>(s.overlay.size());
  p.overlay_index = static_cast<uint16_t>(((p.overlay_index + overlay_error) % len + len) % len);

  c.handoff.position = p;
  c.handoff.apply = static_cast<uint32_t>(apply);
  c.handoff.dump_ms = 1;
  c.handoff.overlay_wipe = false;
  h.check(issue_handoff(h, channel, c.handoff), "channel %d: handoff refused", channel);
}

// Handoff sample a little ahead, with the satellite's code period starting
// on it, so that C/N0 windows of 1 ms dumps hold whole code periods
uint64_t aligned_start(Harness &h, int sat, uint64_t lead) {
  const uint64_t apply = h.sample() + lead;
  place_at_chip(h, sat, apply, 0.3);
  return apply;
}

const char *state_name(int state) {
  static const char *const kNames[] = {"idle", "waiting", "pull-in", "overlay sync", "lock", "reacquisition", "lost"};
  return state >= 0 && state <= 6 ? kNames[state] : "other";
}

// Run until the model's slot of a channel holds a state, reporting changes
void run_to_state(Harness &h, int channel, uint8_t state, uint64_t max_ms) {
  uint8_t last = 0xFF;
  h.run_until(
      [&] {
        const uint8_t now = h.model().slot(channel).state;
        if (now != last) {
          h.info("channel %d: %s at sample %llu, %.0f core cycles/s", channel, state_name(now),
                 static_cast<unsigned long long>(h.model().next_sample()),
                 static_cast<double>(h.cycle()) / std::max(h.wall_seconds(), 1e-3));
          last = now;
        }
        return now == state;
      },
      max_ms * kSamplesPerMs * 10 + 200'000, state_name(state));
}

// Run a number of dumps of the track period, which can be 20 ms long
void run_track_dumps(Harness &h, int channel, uint64_t count) {
  const uint64_t target = h.dumps_matched(channel) + count;
  h.run_until([&] { return h.dumps_matched(channel) >= target; }, (count + 1) * 21 * kSamplesPerMs * 10,
              "dumps of the track period");
}

// Last model trace entry of a channel whose update matches a condition
template <typename Match>
const cg::LoopTrace *find_trace(Harness &h, int channel, Match match) {
  const auto &log = h.loop_log(channel);
  for (auto it = log.rbegin(); it != log.rend(); ++it) {
    if (it->decision.update && match(*it)) return &*it;
  }
  return nullptr;
}

void report_loops(Harness &h) {
  h.info("%llu TLP results and %llu updates compared, worst dump-to-update time %llu core cycles",
         static_cast<unsigned long long>(h.results_matched_total()),
         static_cast<unsigned long long>(h.updates_matched_total()),
         static_cast<unsigned long long>(h.worst_update_cycles()));
  h.info("%llu core cycles at %.0f core cycles/s", static_cast<unsigned long long>(h.cycle()),
         static_cast<double>(h.cycle()) / std::max(h.wall_seconds(), 1e-3));
}

// Pull-in to lock on one satellite, every dump and update compared
void lock_one(Harness &h, bool galileo) {
  require_loops(h);
  const int sat = galileo ? add_galileo(h, 45.0) : add_l1c(h, 45.0);
  const Satellite &s = h.synth().sat(sat);
  h.info("%s pilot at %.0f dB-Hz and %.1f Hz", galileo ? "Galileo CBOC" : "L1C TMBOC", s.cn0_dbhz, s.doppler_hz);
  program_common(h);
  const int channel = galileo ? 3 : 27;
  LoopChannel c = prepare_loop(h, channel, sat, 2 * s.code_ms, false);
  handoff_loop(h, c, aligned_start(h, sat, 1000));
  run_to_state(h, channel, cg::kStateLock, 150);
  run_track_dumps(h, channel, kDumpsAfterEvent);
  h.check(h.model().slot(channel).state == cg::kStateLock, "channel %d left lock", channel);

  // Let the last dump's result reach the controller, because the model
  // updates LOCK_STATUS on the dump and the design up to 512 samples later
  h.run_cycles(kUpdateBoundCycles);
  read_channel_state(h, channel);
  h.read(cg::ctrl_address(channel, cg::kRegLockStatus));
  h.read(cg::ctrl_address(channel, cg::kRegStateEntries));
  report_loops(h);
}

// Code and carrier difference between a slot and its twin, per channel
struct TwinCompare {
  std::vector<cg::ChannelTwin> twins = std::vector<cg::ChannelTwin>(cg::kNumChannels);
  std::vector<uint64_t> start = std::vector<uint64_t>(cg::kNumChannels, 0);
  std::vector<double> code_sq = std::vector<double>(cg::kNumChannels, 0);
  std::vector<double> carr_sq = std::vector<double>(cg::kNumChannels, 0);
  std::vector<int> count = std::vector<int>(cg::kNumChannels, 0);
  std::vector<bool> left_lock = std::vector<bool>(cg::kNumChannels, false);
  bool at_level = false;
};

// Pull in at one level and compare with the twins at another. With two
// levels the signal changes once every channel is in lock, and the twins
// start after that.
void run_accuracy(Harness &h, double pull_cn0, double cn0) {
  require_loops(h);

  // Eight Galileo satellites, five channels on each
  std::vector<int> sats;
  for (int n = 0; n < 8; ++n) sats.push_back(add_galileo(h, pull_cn0));
  program_common(h);
  h.axi_timing().max_valid_delay = 1;
  h.axi_timing().ready_prob = 0.9;
  std::vector<LoopChannel> channels;
  for (int channel = 0; channel < cg::kNumChannels; ++channel) {
    channels.push_back(prepare_loop(h, channel, sats[channel % 8], 4, false));
    if (channel % 8 == 7) h.info("loaded channels up to %d", channel);
  }
  const uint64_t apply = h.sample() + 40 * 150 + 2000;
  for (int sat : sats) place_at_chip(h, sat, apply, 0.3);
  for (LoopChannel &c : channels) handoff_loop(h, c, apply);
  h.check(h.sample() + 64 < apply, "handoffs issued too late");

  // Start each twin from its slot once the channel is in lock
  auto compare = std::make_shared<TwinCompare>();
  compare->at_level = pull_cn0 == cn0;
  const uint64_t window = 50 * kSamplesPerMs;
  h.set_model_strobe_tap([&h, compare, &sats, window](uint64_t n, int8_t i, int8_t q) {
    for (int channel = 0; channel < cg::kNumChannels; ++channel) {
      cg::ChannelTwin &twin = compare->twins[channel];
      const cg::SlotState &slot = h.model().slot(channel);
      if (!twin.active()) {
        if (!compare->at_level || compare->start[channel] != 0) continue;
        if (slot.state != cg::kStateLock || slot.update_pending) continue;
        const Satellite &s = h.synth().sat(sats[channel % 8]);
        cg::CoefSet track;
        for (int k = 0; k < cg::kCoefWords; ++k) track[k] = h.loops().tlp().coef(channel, 0, 1, k);
        twin.set_code(s.pilot_code, s.overlay);
        twin.start(slot, h.loops().tlp().state(channel), track);
        compare->start[channel] = n + 1;
        continue;
      }
      if (slot.state != cg::kStateLock) compare->left_lock[channel] = true;
      if (n + 1 - compare->start[channel] > window) {
        twin.stop();
        continue;
      }
      twin.strobe(n, i, q);
      if ((n + 1 - compare->start[channel]) % 4092 != 0) continue;
      const cg::TwinPhase hw = cg::slot_phase(slot);
      const cg::TwinPhase tw = twin.phase();
      compare->code_sq[channel] += (hw.code_chips - tw.code_chips) * (hw.code_chips - tw.code_chips);
      compare->carr_sq[channel] += (hw.carr_cycles - tw.carr_cycles) * (hw.carr_cycles - tw.carr_cycles);
      ++compare->count[channel];
    }
  });

  // Run until every channel has had its 50 ms beside the twin
  // Stop as soon as a channel that is not yet beside its twin can no longer
  // get its 51 ms in before the limit. The verdict is the one the limit
  // would give, and the run is 52 ms of signal shorter.
  const uint64_t samples_needed = window + kSamplesPerMs;
  const uint64_t max_cycles = 260 * kSamplesPerMs * 10;
  const uint64_t last_start_cycle = h.cycle() + max_cycles - (samples_needed + kSamplesPerMs) * 10;
  uint64_t next_report = 0;
  h.run_until(
      [&] {
        if (h.cycle() > last_start_cycle) {
          std::string late;
          for (int channel = 0; channel < cg::kNumChannels; ++channel) {
            if (compare->start[channel] == 0) late += " " + std::to_string(channel);
          }
          if (!late.empty()) {
            throw TestAbort("timed out waiting for 50 ms of lock on every channel: channels" + late +
                            " not in lock at core cycle " + std::to_string(h.cycle()) +
                            ", too late for 50 ms of lock within 260 ms");
          }
        }
        // Change the level once every channel is in lock
        if (!compare->at_level) {
          int locked = 0;
          for (int channel = 0; channel < cg::kNumChannels; ++channel) {
            if (h.model().slot(channel).state == cg::kStateLock) ++locked;
          }
          if (locked == cg::kNumChannels) {
            for (int sat : sats) h.synth().sat(sat).cn0_dbhz = cn0;
            compare->at_level = true;
            h.info("every channel in lock at sample %llu, signal now %.0f dB-Hz",
                   static_cast<unsigned long long>(h.model().next_sample()), cn0);
          }
        }
        int done = 0;
        int locked = 0;
        for (int channel = 0; channel < cg::kNumChannels; ++channel) {
          if (compare->start[channel] != 0) ++locked;
          if (compare->start[channel] != 0 && h.model().next_sample() > compare->start[channel] + samples_needed) ++done;
        }
        if (h.cycle() >= next_report) {
          h.info("%d channels in lock, %d done, %.0f core cycles/s", locked, done,
                 static_cast<double>(h.cycle()) / std::max(h.wall_seconds(), 1e-3));
          next_report = h.cycle() + 4'000'000;
        }
        return done == cg::kNumChannels;
      },
      max_cycles, "50 ms of lock on every channel");
  h.set_model_strobe_tap(nullptr);

  // Report every channel and the worst
  double worst_code = 0, worst_carr = 0;
  for (int channel = 0; channel < cg::kNumChannels; ++channel) {
    const int n = compare->count[channel];
    const double code = n ? std::sqrt(compare->code_sq[channel] / n) : 1e9;
    const double carr = n ? std::sqrt(compare->carr_sq[channel] / n) : 1e9;
    h.info("channel %2d: %.5f chip, %.5f cycle RMS against the twin over %d points%s", channel, code, carr, n,
           compare->left_lock[channel] ? ", left lock" : "");
    h.check(!compare->left_lock[channel], "channel %d left lock during the comparison", channel);
    worst_code = std::max(worst_code, code);
    worst_carr = std::max(worst_carr, carr);
  }
  h.info("worst of 40 channels at %.0f dB-Hz: %.5f chip (target %.3f), %.5f cycle (target %.3f)", cn0, worst_code,
         kCodeTarget, worst_carr, kCarrierTarget);
  h.check(worst_code <= kCodeTarget, "code phase %.5f chip RMS from the twin, target %.3f", worst_code, kCodeTarget);
  h.check(worst_carr <= kCarrierTarget, "carrier phase %.5f cycle RMS from the twin, target %.3f", worst_carr,
          kCarrierTarget);
  report_loops(h);
}

}  // namespace

void test_loops_galileo_lock(Harness &h) { lock_one(h, true); }

void test_loops_l1c_lock(Harness &h) { lock_one(h, false); }

// Handoff at about +3.2 kHz: the first update starts from the handoff's words
void test_loops_large_doppler(Harness &h) {
  require_loops(h);
  const int sat = add_galileo(h, 45.0);
  h.synth().sat(sat).doppler_hz = 3212.5;
  program_common(h);
  const int channel = 14;
  LoopChannel c = prepare_loop(h, channel, sat, 8, false);
  handoff_loop(h, c, aligned_start(h, sat, 1000));
  h.info("handoff at %.1f Hz, carrier word %d", h.synth().sat(sat).doppler_hz, c.handoff.position.carr_freq);

  run_track_dumps(h, channel, 3);
  h.sync_model();
  const auto &log = h.loop_log(channel);
  h.check(!log.empty() && log.front().dump.restart, "the first dump after the handoff is not a restart");
  if (!log.empty()) {
    const int32_t first = log.front().update.carr_freq;
    const double hz = std::ldexp(static_cast<double>(first - c.handoff.position.carr_freq), -32) * kSampleRate;
    h.info("first update %d, %.2f Hz from the handoff", first, hz);
    h.check(std::fabs(hz) < 20.0, "the first update moves the carrier %.1f Hz from the handoff", hz);
  }
  run_to_state(h, channel, cg::kStateLock, 150);
  run_track_dumps(h, channel, kDumpsAfterEvent);
  report_loops(h);
}

// Pull-in settles half a cycle off; the overlay confirmation finds the
// inversion and the update steps the carrier by 2^31
void test_loops_half_cycle(Harness &h) {
  require_loops(h);
  const int sat = add_galileo(h, 45.0);
  program_common(h);
  const int channel = 21;
  LoopChannel c = prepare_loop(h, channel, sat, 8, false);
  const uint64_t apply = aligned_start(h, sat, 1000);
  handoff_loop(h, c, apply, 0.0, static_cast<int32_t>(kHalfCycle));

  // Latch measurements once a millisecond to compare the accumulated phase
  h.write(reg::kEpochPeriod, static_cast<uint32_t>(kSamplesPerMs));
  h.write(reg::kEpochNextLo, static_cast<uint32_t>(apply + 500));
  h.write(reg::kEpochNextHi, static_cast<uint32_t>((apply + 500) >> 32));
  h.write(reg::kEpochCtrl, 1);

  uint8_t last = 0xFF;
  h.run_until(
      [&] {
        // Read a bank once it is readable, 32 cycles after its epoch
        const cg::SlotState &slot = h.model().slot(channel);
        const int bank = h.model().meas_full(0) ? 0 : 1;
        if (h.model().meas_full(bank) && h.sample() > h.model().meas_sample(bank) + 8) {
          const uint32_t base = reg::channel(channel);
          for (uint32_t offset : {reg::kMeasCycles, reg::kMeasCarrFrac, reg::kMeasState}) h.read(base + offset);
          h.write(reg::kMeasRelease, 1);
          h.sync_model();
        }
        if (slot.state != last) {
          h.info("channel %d: %s", channel, state_name(slot.state));
          last = slot.state;
        }
        return slot.state == cg::kStateLock;
      },
      150 * kSamplesPerMs * 10, "lock");
  h.write(reg::kEpochCtrl, 0);

  h.sync_model();
  const cg::LoopTrace *t = find_trace(h, channel, [](const cg::LoopTrace &x) { return x.update.state == cg::kStateLock; });
  h.check(t != nullptr, "no update entered lock");
  if (t) {
    h.info("lock entered with carr_step %d, TLP step %d, half cycle %d", t->update.carr_step, t->tlp.carr_step,
           t->decision.half_cycle);
    h.check(t->decision.half_cycle, "the overlay confirmation did not find the half cycle");
    h.check(static_cast<uint32_t>(t->update.carr_step) == static_cast<uint32_t>(t->tlp.carr_step) + kHalfCycle,
            "carrier step %d is not the TLP's %d plus 2^31", t->update.carr_step, t->tlp.carr_step);
  }
  run_track_dumps(h, channel, kDumpsAfterEvent);
  report_loops(h);
}

// Overlay search on a short overlay from a handoff with a wrong index
void test_loops_overlay_search(Harness &h) {
  require_loops(h);
  const int overlay_len = 11;
  const int sat = add_galileo(h, 45.0, overlay_len);
  program_common(h);
  const int channel = 36;
  LoopChannel c = prepare_loop(h, channel, sat, 4, true);
  handoff_loop(h, c, aligned_start(h, sat, 1000), 0.0, 0, 7);
  run_to_state(h, channel, cg::kStateLock, 250);
  h.sync_model();
  const cg::LoopTrace *t = find_trace(h, channel, [](const cg::LoopTrace &x) { return x.update.state == cg::kStateLock; });
  h.check(t != nullptr, "no update entered lock");
  if (t) {
    h.info("search decided rotation %u, half cycle %d", t->update.overlay_step, t->decision.half_cycle);
    h.check(t->update.overlay_step == overlay_len - 7, "overlay step %u, expected %d", t->update.overlay_step,
            overlay_len - 7);
  }
  h.read(cg::ctrl_address(channel, cg::kRegOverlayStatus));
  run_track_dumps(h, channel, kDumpsAfterEvent);
  h.check(h.model().slot(channel).state == cg::kStateLock, "channel %d left lock after the overlay step", channel);
  report_loops(h);
}

// Handoff on the side peak half a chip off; bump-jump moves to the main peak
void test_loops_bump_jump(Harness &h) {
  require_loops(h);
  const int sat = add_galileo(h, 48.0);
  CommonPlan common = common_plan();
  common.ctrl.bump_thresh = 3;
  program_common(h, &common);
  const int channel = 9;
  LoopChannel c = prepare_loop(h, channel, sat, 4, false);
  handoff_loop(h, c, aligned_start(h, sat, 1000), 0.5);
  run_to_state(h, channel, cg::kStateLock, 150);
  h.run_until([&] { return h.model().slot(channel).state != cg::kStateLock ||
                           find_trace(h, channel, [](const cg::LoopTrace &x) { return x.update.code_step != 0; }); },
              60 * kSamplesPerMs * 10, "a bump-jump step");
  h.sync_model();
  const cg::LoopTrace *t = find_trace(h, channel, [](const cg::LoopTrace &x) { return x.update.code_step != 0; });
  h.check(t != nullptr, "no bump-jump step");
  if (t) h.info("bump-jump step %d/64 chip at dump sample %llu", t->update.code_step, static_cast<unsigned long long>(t->dump.sample));
  h.read(cg::ctrl_address(channel, cg::kRegBumpStatus));
  run_track_dumps(h, channel, kDumpsAfterEvent);
  report_loops(h);
}

// Loss of lock: one satellite stays off until the channel is lost, the
// other comes back during reacquisition and is recovered
void test_loops_loss_reacq(Harness &h) {
  require_loops(h);
  const int lost_sat = add_galileo(h, 48.0);
  const int back_sat = add_galileo(h, 48.0);
  CommonPlan common = common_plan();
  common.ctrl.loss_ms = 8;
  common.ctrl.reacq_len = 3;
  common.ctrl.reacq_dwell = common.lock.cn0_ms;
  program_common(h, &common);
  h.write(reg::kIrqEnable, (1u << 7) | (1u << 8));
  LoopChannel lost = prepare_loop(h, 5, lost_sat, 4, false);
  LoopChannel back = prepare_loop(h, 6, back_sat, 4, false);
  const uint64_t apply = h.sample() + 1000;
  place_at_chip(h, lost_sat, apply, 0.3);
  place_at_chip(h, back_sat, apply, 0.3);
  handoff_loop(h, lost, apply);
  handoff_loop(h, back, apply);
  run_to_state(h, 5, cg::kStateLock, 150);
  run_to_state(h, 6, cg::kStateLock, 150);

  // Switch both satellites off
  h.info("both satellites off");
  h.synth().sat(lost_sat).enabled = false;
  h.synth().sat(back_sat).enabled = false;
  run_to_state(h, 6, cg::kStateReacquire, 100);
  h.info("satellite of channel 6 back");
  h.synth().sat(back_sat).enabled = true;
  run_to_state(h, 5, cg::kStateLost, 150);
  h.read(reg::kIrqStatus);
  h.read(cg::kRegChannelLostLo);
  h.read(cg::kRegStateChangeLo);
  h.check(h.irq(), "irq low after a channel was lost");
  auto recovered = [](const cg::LoopTrace &x) {
    return x.dump.state == cg::kStateReacquire && x.update.state == cg::kStatePullIn;
  };
  h.run_until([&] { return find_trace(h, 6, recovered) || h.model().slot(6).state == cg::kStateLost; },
              100 * kSamplesPerMs * 10, "recovery of channel 6");
  h.sync_model();
  h.check(find_trace(h, 6, recovered) != nullptr, "channel 6 was not recovered");
  for (int channel : {5, 6}) h.read(cg::ctrl_address(channel, cg::kRegStateEntries));

  // Wait for dumps of the overlay sync or track period, because channel 6
  // recovers long before channel 5 is lost and is past pull-in by then
  run_track_dumps(h, 6, 3);
  report_loops(h);
}

// An update that ends the last reacquisition entry is handed on, so it
// raises CHANNEL_LOST, even though an NCO command between its dump and its
// apply sample makes the slot drop it and stay in reacquisition
void test_loops_stale_lost(Harness &h) {
  require_loops(h);
  const int sat = add_galileo(h, 48.0);
  h.synth().sat(sat).enabled = false;

  // One pull-in dump, one entry of one dump, then lost
  CommonPlan common = common_plan();
  common.ctrl.pull_timeout = 1;
  common.ctrl.reacq_len = 1;
  common.ctrl.reacq_dwell = 1;
  common.lock.cn0_ms = 1;
  program_common(h, &common);
  constexpr int kChannel = 7;
  LoopChannel c = prepare_loop(h, kChannel, sat, 4, false);
  handoff_loop(h, c, h.sample() + 1000);
  run_to_state(h, kChannel, cg::kStateReacquire, 10);
  h.write(reg::kIrqStatus, 0x7FFFF);

  // Apply an NCO command 200 samples after the next dump, before its update
  h.sync_model();
  const uint64_t dump = next_dump_sample(h, kChannel);
  NcoCommand command;
  command.apply = static_cast<uint32_t>(dump + 200);
  command.carr_freq = h.model().slot(kChannel).carr_freq;
  command.code_freq = h.model().slot(kChannel).code_freq;
  h.check(issue_nco(h, kChannel, command), "NCO command refused");
  h.info("dump on sample %llu, NCO command on %llu, update due on %llu", static_cast<unsigned long long>(dump),
         static_cast<unsigned long long>(dump + 200), static_cast<unsigned long long>(dump + 512));
  h.run_until_sample(dump + 800);
  h.sync_model();

  // Every read is compared with the model; the spec's outcome is checked too
  const uint32_t lost = h.read(cg::kRegChannelLostLo);
  const uint32_t changed = h.read(cg::kRegStateChangeLo);
  const uint32_t status = h.read(reg::channel(kChannel) + reg::kChStatus);
  const uint32_t flags = h.read(reg::channel(kChannel) + reg::kChFlags);
  h.read(cg::ctrl_address(kChannel, cg::kRegReacqStatus));
  h.read(reg::kIrqStatus);
  h.info("CHANNEL_LOST_LO 0x%08x, STATE_CHANGE_LO 0x%08x, CH_STATUS 0x%08x, CH_FLAGS 0x%08x", lost, changed, status,
         flags);
  h.check((lost >> kChannel) & 1, "CHANNEL_LOST not raised by the dropped update");
  h.check((changed >> kChannel) & 1, "STATE_CHANGE not raised by the dropped update");
  h.check(h.model().slot(kChannel).state == cg::kStateReacquire, "model slot in state %d, expected 5",
          h.model().slot(kChannel).state);
  h.check((flags & (1u << 3)) != 0, "UPDATE_DISCARD not set");

  // Check that the restart of the next dump begins the pattern again at entry 0
  run_dumps(h, kChannel, 1);
  h.run_until_sample(last_dump_sample(h, kChannel) + 800);
  h.sync_model();
  const uint32_t reacq = h.read(cg::ctrl_address(kChannel, cg::kRegReacqStatus));
  const uint32_t next_status = h.read(reg::channel(kChannel) + reg::kChStatus);
  const cg::LoopTrace *t = find_trace(h, kChannel, [](const cg::LoopTrace &x) { return x.dump.restart; });
  h.info("after the restart: REACQ_STATUS 0x%08x, CH_STATUS 0x%08x", reacq, next_status);
  h.check(t != nullptr && t->update.state == cg::kStateReacquire && t->update.code_step == common.ctrl.pattern[0].step,
          "the restarted dump did not start reacquisition entry 0");
  h.check((reacq & 0xFF) == 1 && ((reacq >> 8) & 0xFF) == 0, "REACQ_STATUS 0x%08x, expected entry 1 next, dwell 0",
          reacq);
  report_loops(h);
}

// All 40 channels dump on the same sample; no update is late
void test_loops_all40_latency(Harness &h) {
  require_loops(h);
  std::vector<int> sats;
  for (int n = 0; n < 4; ++n) {
    sats.push_back(add_galileo(h, 45.0));
    h.synth().sat(sats.back()).doppler_hz = 1500.0;
  }
  program_common(h);
  h.axi_timing().max_valid_delay = 1;
  h.axi_timing().ready_prob = 0.9;
  std::vector<LoopChannel> channels;
  for (int channel = 0; channel < cg::kNumChannels; ++channel) {
    channels.push_back(prepare_loop(h, channel, sats[channel % 4], 4, false));
  }
  const uint64_t apply = h.sample() + 40 * 150 + 2000;
  for (int sat : sats) place_at_chip(h, sat, apply, 0.3);
  for (LoopChannel &c : channels) handoff_loop(h, c, apply);
  h.check(h.sample() + 64 < apply, "handoffs issued too late");
  h.run_until_sample(apply);
  h.clear_update_timing();

  // Eight rounds of 40 simultaneous dumps
  h.run_until(
      [&] {
        for (int channel = 0; channel < cg::kNumChannels; ++channel) {
          if (h.dumps_matched(channel) < 8) return false;
        }
        return true;
      },
      12 * kSamplesPerMs * 10, "eight dumps on every channel");
  h.sync_model();
  for (int channel = 0; channel < cg::kNumChannels; ++channel) {
    h.check(h.dumps_matched(channel) >= 8, "channel %d gave %llu dumps", channel,
            static_cast<unsigned long long>(h.dumps_matched(channel)));
    h.read(reg::channel(channel) + reg::kChFlags);
  }
  const uint32_t irq = h.read(reg::kIrqStatus);
  h.check((irq & reg::kIrqLateUpdate) == 0, "LATE_UPDATE set");
  const uint64_t worst = h.worst_update_cycles();
  h.info("worst dump-to-update time %llu core cycles (%.2f us), bound %llu cycles (512 samples), target 20 us",
         static_cast<unsigned long long>(worst), worst / 409.2, static_cast<unsigned long long>(kUpdateBoundCycles));
  h.check(worst > 0 && worst <= kUpdateBoundCycles, "worst dump-to-update time %llu cycles",
          static_cast<unsigned long long>(worst));
  report_loops(h);
}

// Replica and mode change committed next to a dump: the TLP result of the
// first dump with the new set is one candidate, never a mix
void test_loops_mode_change(Harness &h) {
  require_loops(h);
  const int sat = add_l1c(h, 48.0);
  program_common(h);
  const int channel = 18;
  LoopChannel c = prepare_loop(h, channel, sat, 10, false);
  handoff_loop(h, c, aligned_start(h, sat, 1000));

  // Second bank with other gains, and the new set in the shadow registers
  LoopPlan other = loop_plan(10, 10, false);
  for (int k = 0; k < cg::kCoefWords - 1; ++k) {
    other.pull_in[k].mantissa = static_cast<int16_t>(other.pull_in[k].mantissa / 2);
    h.write(cg::TlpModel::address(channel, 1, 0, k),
            static_cast<uint16_t>(other.pull_in[k].mantissa) | (uint32_t{other.pull_in[k].shift} << 16));
  }

  // Write the track set of the second bank too, because the coefficient RAM
  // is not reset and the channel may reach lock on it
  for (int k = 0; k < cg::kCoefWords - 1; ++k) {
    h.write(cg::TlpModel::address(channel, 1, 1, k),
            static_cast<uint16_t>(other.track[k].mantissa) | (uint32_t{other.track[k].shift} << 16));
  }
  cg::Settings next = settings_for(h.synth().sat(sat));
  next.off_ve = -32;
  next.off_vl = 32;
  next.pilot_sel = 2;
  next.rho = 0x3800;
  next.beta = 0x0C00;
  next.tlp_mode = cg::tlp_mode(cg::kCodeEmlPower, true, cg::kCarrierPll, false, true, true);
  next.coef_bank = true;
  run_track_dumps(h, channel, 3);
  h.check(write_settings(h, channel, next, false), "shadow set refused");

  // Commit a few samples before a dump, so the commit meets the dump
  const uint64_t dump = next_dump_sample(h, channel, h.sample() + 200);
  h.run_until_sample(dump - 6);
  h.write(reg::channel(channel) + reg::kSetCommit, 1);
  run_track_dumps(h, channel, 3);
  h.sync_model();

  // Recompute the first dump with the new set under both sets
  const auto &log = h.loop_log(channel);
  size_t first = log.size();
  for (size_t n = 0; n < log.size(); ++n) {
    if (log[n].dump.settings.coef_bank) {
      first = n;
      break;
    }
  }
  h.check(first < log.size() && first > 0, "no dump with the new set");
  if (first >= log.size() || first == 0) return;
  h.info("new set from the dump of sample %llu", static_cast<unsigned long long>(log[first].dump.sample));

  cg::TlpModel tlp;
  for (int b = 0; b < 2; ++b) {
    for (int t = 0; t < 2; ++t) {
      for (int k = 0; k < cg::kCoefWords; ++k) tlp.coef(channel, b, t, k) = h.loops().tlp().coef(channel, b, t, k);
    }
  }
  for (size_t n = 0; n < first; ++n) tlp.process(log[n].dump);
  cg::TlpModel old_tlp = tlp;
  cg::DumpRecord as_old = log[first].dump;
  as_old.settings = log[first - 1].dump.settings;
  const cg::TlpResult new_result = tlp.process(log[first].dump);
  const cg::TlpResult old_result = old_tlp.process(as_old);
  h.check(new_result == log[first].tlp, "recomputed result with the new set differs from the model's");
  h.check(!(old_result == new_result), "both candidates give the same result, the test proves nothing");
  h.info("candidates: new set carr_freq %d code_error %d, old set carr_freq %d code_error %d", new_result.carr_freq,
         new_result.code_error, old_result.carr_freq, old_result.code_error);
  read_channel_state(h, channel);
  report_loops(h);
}

void test_loops_accuracy_45(Harness &h) { run_accuracy(h, 45.0, 45.0); }

void test_loops_accuracy_35(Harness &h) { run_accuracy(h, 35.0, 35.0); }

// Pull-in at 35 dB-Hz is a separate matter, so this run pulls in at 45
// dB-Hz and measures the tracking at 35 dB-Hz
void test_loops_accuracy_35_tracked(Harness &h) { run_accuracy(h, 45.0, 35.0); }

}  // namespace tb
