// Short closed-loop tests

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <vector>

#include "host_ops.h"
#include "loop_plan.h"
#include "regmap.h"
#include "test_util.h"
#include "tests.h"

namespace tb {

namespace {

constexpr uint32_t kHalfCycle = 0x80000000u;
constexpr uint64_t kUpdateBoundCycles = 5120;
constexpr uint64_t kDumpsAfterEvent = 2;

// Lock settings that reach lock a few dumps after the C/N0 estimate is first
// valid. Two overlay bits with no error allowed still tell an inverted match
// from an upright one, and the channel tracks on dumps of one code period.
// The PLI follows 4 ms, so that it settles within the first C/N0 window.
CommonPlan short_plan(int cn0_ms) {
  CommonPlan plan = common_plan();
  plan.lock.cn0_ms = static_cast<uint8_t>(cn0_ms);
  plan.lock.pli_shift = 2;
  plan.ctrl.pull_qual = 1;
  plan.ctrl.ovl_confirm = 2;
  plan.ctrl.ovl_errors = 0;
  return plan;
}

void require_loops(Harness &h) {
  if (!h.loops().enabled()) throw TestAbort("the loop chain is not probed in this build");
}

void write_all(Harness &h, const std::vector<RegWrite> &writes) {
  for (const RegWrite &w : writes) h.check(h.write(w.first, w.second), "write 0x%05x refused", w.first);
}

struct ShortChannel {
  int channel = 0;
  int sat = 0;
  HandoffCommand handoff;
};

// Load a channel with its code, settings and loop coefficients
ShortChannel prepare(Harness &h, int channel, int sat, int track_ms, bool overlay_search) {
  const Satellite &s = h.synth().sat(sat);
  LoopPlan plan = loop_plan(s.code_ms, track_ms, overlay_search);
  plan.channel.cn0_offset = cn0_offset(s.kind == SignalKind::kGalileoE1, PromptReplica::kBoc11);
  cg::Settings settings = settings_for(s);
  settings.off_ve = -32;
  settings.off_vl = 32;
  settings.tlp_mode = plan.tlp_mode;
  load_code(h, channel, s);
  h.check(write_settings(h, channel, settings), "channel %d: settings refused", channel);
  write_all(h, loop_writes(channel, plan));
  ShortChannel c;
  c.channel = channel;
  c.sat = sat;
  return c;
}

// Hand off on 1 ms dumps without overlay wipe, with the given errors
void hand_off(Harness &h, ShortChannel &c, uint64_t apply, double code_error = 0, uint32_t carr_phase_error = 0,
              int overlay_error = 0) {
  const Satellite &s = h.synth().sat(c.sat);
  HandoffPosition p = h.synth().position_at(c.sat, h.synth_index_of(apply));
  const double length = s.code_length();
  double chips = p.ms_in_code * 1023.0 + p.chip_in_ms + std::ldexp(p.code_frac, -32) + code_error;
  chips -= length * std::floor(chips / length);
  const double whole = std::floor(chips);
  p.code_frac = static_cast<uint32_t>(std::ldexp(chips - whole, 32));
  p.ms_in_code = static_cast<uint8_t>(static_cast<int>(whole) / 1023);
  p.chip_in_ms = static_cast<uint16_t>(static_cast<int>(whole) % 1023);
  p.carr_phase += carr_phase_error;
  const int len = static_cast<int>(s.overlay.size());
  p.overlay_index = static_cast<uint16_t>(((p.overlay_index + overlay_error) % len + len) % len);
  c.handoff.position = p;
  c.handoff.apply = static_cast<uint32_t>(apply);
  c.handoff.dump_ms = 1;
  c.handoff.overlay_wipe = false;
  h.check(issue_handoff(h, c.channel, c.handoff), "channel %d: handoff refused", c.channel);
}

// Handoff sample with the prompt in millisecond first_ms of the code, so that
// the first pull-in dump that may qualify ends a code period
uint64_t start_in_ms(Harness &h, int sat, int first_ms) {
  const uint64_t apply = h.sample() + 1000;
  place_at_chip(h, sat, apply, 1023.0 * first_ms + 0.3);
  return apply;
}

const char *state_name(int state) {
  static const char *const kNames[] = {"idle", "waiting", "pull-in", "overlay sync", "lock", "reacquisition", "lost"};
  return state >= 0 && state <= 6 ? kNames[state] : "other";
}

void run_to_state(Harness &h, int channel, uint8_t state, uint64_t max_ms) {
  uint8_t last = 0xFF;
  h.run_until(
      [&] {
        const uint8_t now = h.model().slot(channel).state;
        if (now != last) {
          h.info("channel %d: %s at sample %llu, core cycle %llu", channel, state_name(now),
                 static_cast<unsigned long long>(h.model().next_sample()),
                 static_cast<unsigned long long>(h.cycle()));
          last = now;
        }
        return now == state;
      },
      max_ms * kSamplesPerMs * 10 + 200'000, state_name(state));
}

void run_track_dumps(Harness &h, int channel, uint64_t count) {
  const uint64_t target = h.dumps_matched(channel) + count;
  h.run_until([&] { return h.dumps_matched(channel) >= target; }, (count + 1) * 21 * kSamplesPerMs * 10,
              "dumps of the track period");
}

template <typename Match>
const cg::LoopTrace *find_trace(Harness &h, int channel, Match match) {
  const auto &log = h.loop_log(channel);
  for (auto it = log.rbegin(); it != log.rend(); ++it) {
    if (it->decision.update && match(*it)) return &*it;
  }
  return nullptr;
}

const cg::LoopTrace *lock_entry(Harness &h, int channel) {
  return find_trace(h, channel, [](const cg::LoopTrace &x) { return x.update.state == cg::kStateLock; });
}

void report(Harness &h) {
  h.info("%llu TLP results and %llu updates compared, worst dump-to-update time %llu core cycles",
         static_cast<unsigned long long>(h.results_matched_total()),
         static_cast<unsigned long long>(h.updates_matched_total()),
         static_cast<unsigned long long>(h.worst_update_cycles()));
}

// Lock on one pilot and hold it for two dumps
void lock_short(Harness &h, bool galileo) {
  require_loops(h);
  const int sat = galileo ? add_galileo(h, 45.0) : add_l1c(h, 45.0);
  const Satellite &s = h.synth().sat(sat);
  h.info("%s pilot at %.0f dB-Hz and %.1f Hz", galileo ? "Galileo CBOC" : "L1C TMBOC", s.cn0_dbhz, s.doppler_hz);
  const int cn0_ms = galileo ? 4 : 5;
  write_all(h, common_writes(short_plan(cn0_ms)));
  const int channel = galileo ? 3 : 27;
  ShortChannel c = prepare(h, channel, sat, s.code_ms, false);
  hand_off(h, c, start_in_ms(h, sat, s.code_ms - cn0_ms));
  run_to_state(h, channel, cg::kStateLock, 80);
  run_track_dumps(h, channel, kDumpsAfterEvent);
  h.check(h.model().slot(channel).state == cg::kStateLock, "channel %d left lock", channel);

  // Let the last result reach the controller before reading its registers
  h.run_cycles(kUpdateBoundCycles);
  read_channel_state(h, channel);
  h.read(cg::ctrl_address(channel, cg::kRegLockStatus));
  h.read(cg::ctrl_address(channel, cg::kRegStateEntries));
  report(h);
}

}  // namespace

void test_loops_galileo_lock_short(Harness &h) { lock_short(h, true); }

void test_loops_l1c_lock_short(Harness &h) { lock_short(h, false); }

// Handoff at about +3.2 kHz, first update from the handoff's words, then lock
void test_loops_large_doppler_short(Harness &h) {
  require_loops(h);
  const int sat = add_galileo(h, 45.0);
  h.synth().sat(sat).doppler_hz = 3212.5;
  write_all(h, common_writes(short_plan(4)));
  const int channel = 14;
  ShortChannel c = prepare(h, channel, sat, 4, false);
  hand_off(h, c, start_in_ms(h, sat, 0));
  h.info("handoff at %.1f Hz, carrier word %d", h.synth().sat(sat).doppler_hz, c.handoff.position.carr_freq);

  // Check the first update against the handoff word
  run_track_dumps(h, channel, 2);
  h.sync_model();
  const auto &log = h.loop_log(channel);
  h.check(!log.empty() && log.front().dump.restart, "the first dump after the handoff is not a restart");
  if (!log.empty()) {
    const int32_t first = log.front().update.carr_freq;
    const double hz = std::ldexp(static_cast<double>(first - c.handoff.position.carr_freq), -32) * kSampleRate;
    h.info("first update %d, %.2f Hz from the handoff", first, hz);
    h.check(std::fabs(hz) < 20.0, "the first update moves the carrier %.1f Hz from the handoff", hz);
  }
  run_to_state(h, channel, cg::kStateLock, 80);
  run_track_dumps(h, channel, kDumpsAfterEvent);
  report(h);
}

// Handoff half a cycle off: the overlay confirmation finds the inversion and
// the update that enters lock steps the carrier by 2^31
void test_loops_half_cycle_short(Harness &h) {
  require_loops(h);
  const int sat = add_galileo(h, 45.0);
  write_all(h, common_writes(short_plan(4)));
  const int channel = 21;
  ShortChannel c = prepare(h, channel, sat, 4, false);
  const uint64_t apply = start_in_ms(h, sat, 0);
  hand_off(h, c, apply, 0.0, kHalfCycle);

  // Latch measurements every millisecond to compare the accumulated phase
  h.write(reg::kEpochPeriod, static_cast<uint32_t>(kSamplesPerMs));
  h.write(reg::kEpochNextLo, static_cast<uint32_t>(apply + 500));
  h.write(reg::kEpochNextHi, static_cast<uint32_t>((apply + 500) >> 32));
  h.write(reg::kEpochCtrl, 1);
  uint8_t last = 0xFF;
  h.run_until(
      [&] {
        const cg::SlotState &slot = h.model().slot(channel);
        const int bank = h.model().meas_full(0) ? 0 : 1;
        if (h.model().meas_full(bank) && h.sample() > h.model().meas_sample(bank) + 8) {
          const uint32_t base = reg::channel(channel);
          for (uint32_t offset : {reg::kMeasCycles, reg::kMeasCarrFrac, reg::kMeasState}) h.read(base + offset);
          h.write(reg::kMeasRelease, 1);
          h.sync_model();
        }
        if (slot.state != last) {
          h.info("channel %d: %s at core cycle %llu", channel, state_name(slot.state),
                 static_cast<unsigned long long>(h.cycle()));
          last = slot.state;
        }
        return slot.state == cg::kStateLock;
      },
      80 * kSamplesPerMs * 10, "lock");
  h.write(reg::kEpochCtrl, 0);

  h.sync_model();
  const cg::LoopTrace *t = lock_entry(h, channel);
  h.check(t != nullptr, "no update entered lock");
  if (t) {
    h.info("lock entered with carr_step %d, TLP step %d, half cycle %d", t->update.carr_step, t->tlp.carr_step,
           t->decision.half_cycle);
    h.check(t->decision.half_cycle, "the overlay confirmation did not find the half cycle");
    h.check(static_cast<uint32_t>(t->update.carr_step) == static_cast<uint32_t>(t->tlp.carr_step) + kHalfCycle,
            "carrier step %d is not the TLP's %d plus 2^31", t->update.carr_step, t->tlp.carr_step);
  }
  run_track_dumps(h, channel, kDumpsAfterEvent);
  report(h);
}

// Overlay search over every rotation of a 5-bit overlay after a handoff
// three bits off
void test_loops_overlay_search_short(Harness &h) {
  require_loops(h);
  const int overlay_len = 5;
  const int error = 3;
  const int sat = add_galileo(h, 45.0, overlay_len);
  CommonPlan plan = short_plan(4);
  plan.ctrl.ovl_errors = 1;
  write_all(h, common_writes(plan));
  const int channel = 36;
  ShortChannel c = prepare(h, channel, sat, 4, true);
  hand_off(h, c, start_in_ms(h, sat, 0), 0.0, 0, error);
  run_to_state(h, channel, cg::kStateLock, 100);
  h.sync_model();
  const cg::LoopTrace *t = lock_entry(h, channel);
  h.check(t != nullptr, "no update entered lock");
  if (t) {
    h.info("search decided rotation %u, half cycle %d", t->update.overlay_step, t->decision.half_cycle);
    h.check(t->update.overlay_step == overlay_len - error, "overlay step %u, expected %d", t->update.overlay_step,
            overlay_len - error);
  }
  h.read(cg::ctrl_address(channel, cg::kRegOverlayStatus));
  run_track_dumps(h, channel, kDumpsAfterEvent);
  h.check(h.model().slot(channel).state == cg::kStateLock, "channel %d left lock after the overlay step", channel);
  report(h);
}

// Handoff on the side peak half a chip off; bump-jump steps to the main peak
void test_loops_bump_jump_short(Harness &h) {
  require_loops(h);
  const int sat = add_galileo(h, 48.0);
  CommonPlan plan = short_plan(4);
  plan.ctrl.bump_thresh = 3;
  write_all(h, common_writes(plan));
  const int channel = 9;
  ShortChannel c = prepare(h, channel, sat, 4, false);
  hand_off(h, c, start_in_ms(h, sat, 0), 0.5);
  run_to_state(h, channel, cg::kStateLock, 80);
  auto stepped = [](const cg::LoopTrace &x) { return x.update.code_step != 0; };
  h.run_until([&] { return h.model().slot(channel).state != cg::kStateLock || find_trace(h, channel, stepped); },
              60 * kSamplesPerMs * 10, "a bump-jump step");
  h.sync_model();
  const cg::LoopTrace *t = find_trace(h, channel, stepped);
  h.check(t != nullptr, "no bump-jump step");
  if (t) {
    h.info("bump-jump step %d/64 chip at dump sample %llu", t->update.code_step,
           static_cast<unsigned long long>(t->dump.sample));
  }
  h.read(cg::ctrl_address(channel, cg::kRegBumpStatus));
  run_track_dumps(h, channel, kDumpsAfterEvent);
  report(h);
}

// Loss of lock: one satellite stays off until its channel is lost, the other
// comes back during reacquisition and is recovered
void test_loops_loss_reacq_short(Harness &h) {
  require_loops(h);
  const int lost_sat = add_galileo(h, 48.0);
  const int back_sat = add_galileo(h, 48.0);
  CommonPlan plan = short_plan(4);
  plan.ctrl.loss_ms = 8;
  plan.ctrl.reacq_len = 3;
  plan.ctrl.reacq_dwell = 4;
  write_all(h, common_writes(plan));
  h.write(reg::kIrqEnable, (1u << 7) | (1u << 8));
  ShortChannel lost = prepare(h, 5, lost_sat, 4, false);
  ShortChannel back = prepare(h, 6, back_sat, 4, false);
  const uint64_t apply = h.sample() + 1000;
  place_at_chip(h, lost_sat, apply, 0.3);
  place_at_chip(h, back_sat, apply, 0.3);
  hand_off(h, lost, apply);
  hand_off(h, back, apply);
  run_to_state(h, 5, cg::kStateLock, 80);
  run_to_state(h, 6, cg::kStateLock, 80);

  // Switch both satellites off, then bring one back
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
  report(h);
}

}  // namespace tb
