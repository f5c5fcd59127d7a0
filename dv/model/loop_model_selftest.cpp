// Closed-loop run of the model and its twin

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "cg_loop_model.h"
#include "cg_model.h"
#include "cg_twin_model.h"
#include "loop_plan.h"
#include "synth.h"

namespace {

constexpr uint32_t kChannelBase = 0x10000;
constexpr uint32_t kCodeBase = 0x80000;
constexpr uint64_t kSamplesPerMs = 40920;

int failures = 0;
int passes = 0;

void check(bool condition, const char *what) {
  if (condition) {
    ++passes;
    return;
  }
  ++failures;
  std::printf("FAIL: %s\n", what);
}

uint32_t channel_base(int channel) { return kChannelBase + 0x1000 * (channel / 10) + 0x100 * (channel % 10); }
uint32_t code_base(int channel) { return kCodeBase + 0x10000 * (channel / 10) + 0x1000 * (channel % 10); }

struct Run {
  cg::Model model;
  cg::LoopModel loops;
  tb::Synth synth;
  std::vector<cg::ChannelTwin> twins;
  uint64_t n = 0;

  Run(uint64_t seed, int cn0_dumps) : synth(seed), twins(cg::kNumChannels) {
    model.attach_loops(&loops);
    tb::CommonPlan common = tb::common_plan();
    common.lock.cn0_dumps = static_cast<uint8_t>(cn0_dumps);
    for (const tb::RegWrite &w : tb::common_writes(common)) model.write(w.first, w.second);
  }

  void write(uint32_t addr, uint32_t data) {
    if (!model.write(addr, data)) std::printf("write 0x%05x refused\n", addr);
  }

  void step() {
    int8_t i = 0, q = 0;
    synth.next(i, q);
    model.strobe(i, q);
    for (cg::ChannelTwin &twin : twins) twin.strobe(n, model.last_i(), model.last_q());
    ++n;
  }

  void start(int channel, int sat, const cg::Settings &settings, const tb::LoopPlan &plan, uint64_t apply,
             double code_error_chips, double doppler_error_hz) {
    const tb::Satellite &s = synth.sat(sat);
    for (const auto &[offset, bits] : {std::pair{0x000u, &s.pilot_code}, {0x800u, &s.data_code}, {0xE00u, &s.overlay}}) {
      const std::vector<uint32_t> words = tb::Synth::pack(*bits);
      for (size_t w = 0; w < words.size(); ++w) write(code_base(channel) + offset + 4 * static_cast<uint32_t>(w), words[w]);
    }
    const uint32_t b = channel_base(channel);
    write(b + 0x00, (settings.pilot_sel & 3u) | (settings.b6_invert ? 8u : 0) | (uint32_t{settings.code_ms} << 4) |
                        (uint32_t{settings.overlay_len} << 8));
    write(b + 0x04, static_cast<uint32_t>(settings.mask));
    write(b + 0x08, static_cast<uint32_t>(settings.mask >> 32) & 1);
    write(b + 0x0C, static_cast<uint8_t>(settings.off_ve) | static_cast<uint32_t>(static_cast<uint8_t>(settings.off_e)) << 8 |
                        static_cast<uint32_t>(static_cast<uint8_t>(settings.off_l)) << 16 |
                        static_cast<uint32_t>(static_cast<uint8_t>(settings.off_vl)) << 24);
    write(b + 0x10, static_cast<uint8_t>(settings.off_e6) | static_cast<uint32_t>(static_cast<uint8_t>(settings.off_l6)) << 8);
    write(b + 0x14, static_cast<uint16_t>(settings.rho) | static_cast<uint32_t>(static_cast<uint16_t>(settings.beta)) << 16);
    write(b + 0x18, settings.tlp_mode);
    write(b + 0x1C, 1);
    for (const tb::RegWrite &w : tb::loop_writes(channel, plan)) write(w.first, w.second);

    // Hand off with a chosen error
    tb::HandoffPosition p = synth.position_at(sat, apply);
    const double chips = p.ms_in_code * 1023.0 + p.chip_in_ms + std::ldexp(p.code_frac, -32) + code_error_chips;
    const double whole = std::floor(chips);
    p.code_frac = static_cast<uint32_t>(std::ldexp(chips - whole, 32));
    p.ms_in_code = static_cast<uint8_t>(static_cast<int>(whole) / 1023);
    p.chip_in_ms = static_cast<uint16_t>(static_cast<int>(whole) % 1023);
    p.carr_freq += static_cast<int32_t>(std::llround(std::ldexp(doppler_error_hz / tb::kSampleRate, 32)));
    write(b + 0x20, static_cast<uint32_t>(apply));
    write(b + 0x24, static_cast<uint32_t>(p.carr_freq));
    write(b + 0x28, p.code_freq);
    write(b + 0x2C, p.carr_phase);
    write(b + 0x30, p.code_frac);
    write(b + 0x34, p.chip_in_ms | (uint32_t{p.ms_in_code} << 10));
    write(b + 0x3C, p.overlay_index);
    write(b + 0x40, p.period);
    write(b + 0x44, 1u);
    write(b + 0x48, 1);
  }

  // Code and carrier error of a slot against the signal, in chips and cycles
  void errors(int channel, int sat, double &code, double &carrier) {
    const cg::SlotState &s = model.slot(channel);
    const tb::HandoffPosition p = synth.position_at(sat, n);
    const double length = 1023.0 * s.active_set.code_ms;
    code = (s.chip + std::ldexp(s.code_frac, -32)) - (p.ms_in_code * 1023.0 + p.chip_in_ms + std::ldexp(p.code_frac, -32));
    code -= length * std::round(code / length);
    carrier = std::ldexp(static_cast<double>(s.carr_phase) - static_cast<double>(p.carr_phase), -32);
    carrier -= std::round(carrier);
  }
};

const char *state_name(int state) {
  static const char *const kNames[] = {"idle", "waiting", "pull-in", "overlay sync", "lock", "reacquisition", "lost"};
  return state >= 0 && state <= 6 ? kNames[state] : "?";
}

// One channel from an accurate handoff to lock, then the twin beside it
void run_to_lock(tb::SignalKind kind, double cn0, double code_error, double doppler_error, uint64_t seed) {
  const bool galileo = kind == tb::SignalKind::kGalileoE1;
  std::printf("%s pilot at %.0f dB-Hz, handoff %.3f chip and %.0f Hz off\n", galileo ? "Galileo" : "L1C", cn0,
              code_error, doppler_error);
  Run run(seed, galileo ? 4 : 5);
  const int sat = run.synth.add_satellite(kind, galileo ? 4 : 10, galileo ? 25 : 64);
  tb::Satellite &s = run.synth.sat(sat);
  s.cn0_dbhz = cn0;
  s.doppler_hz = 2345.0;
  // Start the code period on the handoff, so that C/N0 windows of 1 ms dumps
  // hold whole code periods
  s.code_phase_chips = 0.3 - s.code_rate() * 200 / tb::kSampleRate;
  s.carrier_phase_cycles = 0.3;
  s.first_period = 777;

  cg::Settings settings;
  settings.b6_invert = galileo;
  settings.code_ms = static_cast<uint8_t>(s.code_ms);
  settings.overlay_len = static_cast<uint16_t>(s.overlay.size());
  settings.mask = tb::kTmbocMask;
  settings.off_ve = -24;
  settings.off_e = -16;
  settings.off_l = 16;
  settings.off_vl = 24;
  settings.off_e6 = -6;
  settings.off_l6 = 6;
  const tb::LoopPlan plan = tb::loop_plan(s.code_ms, 20, false);
  settings.tlp_mode = plan.tlp_mode;
  const int channel = 7;
  run.start(channel, sat, settings, plan, 200, code_error, doppler_error);

  // Run and follow the state
  int state = -1;
  uint64_t lock_sample = 0;
  bool left_lock = false;
  double sum_code = 0, sum_carr = 0, sum_code_twin = 0, sum_carr_twin = 0, mean_carr = 0;
  int count = 0;
  const uint64_t end = 200 * kSamplesPerMs;
  while (run.n < end) {
    run.step();
    auto &trace = run.loops.trace();
    while (!trace.empty()) {
      const cg::LoopTrace &t = trace.front();
      if (std::getenv("LOOP_TRACE") && t.lock.cn0_valid) {
        std::printf("    %6.1f ms cn0 %d pli %d lock %d\n", t.dump.sample / 40920.0, t.lock.cn0, t.lock.pli, t.lock.lock);
      }
      if (t.decision.update && t.update.state != state) {
        state = t.update.state;
        std::printf("  %6.1f ms  dump -> %s, lock %d, cn0 %d, pli %d%s\n", t.dump.sample / 40920.0, state_name(state),
                    t.update.lock, t.update.cn0, t.lock.pli, t.decision.half_cycle ? ", half cycle" : "");
      }
      trace.pop_front();
    }

    // Start the twin once the slot runs in lock
    const cg::SlotState &slot = run.model.slot(channel);
    if (lock_sample == 0 && slot.state == cg::kStateLock && !slot.update_pending) {
      lock_sample = run.n;
      const cg::CoefSet coefs{};
      cg::CoefSet track;
      for (int k = 0; k < cg::kCoefWords; ++k) track[k] = run.loops.tlp().coef(channel, 0, 1, k);
      run.twins[channel].set_code(s.pilot_code, s.overlay);
      run.twins[channel].start(slot, run.loops.tlp().state(channel), track);
      (void)coefs;
    }
    if (std::getenv("LOOP_TRACE") && run.n % 40920 == 0) {
      double code = 0, carr = 0;
      run.errors(channel, sat, code, carr);
      const cg::TwinPhase hw = cg::slot_phase(slot);
      const cg::TwinPhase tw = run.twins[channel].active() ? run.twins[channel].phase() : hw;
      std::printf("    %5.0f ms state %d code %+.4f carr %+.4f twin %+.5f %+.5f\n", run.n / 40920.0, slot.state, code,
                  carr, hw.code_chips - tw.code_chips, hw.carr_cycles - tw.carr_cycles);
    }
    if (lock_sample != 0 && run.n - lock_sample <= 50 * kSamplesPerMs && slot.state != cg::kStateLock) left_lock = true;
    if (lock_sample != 0 && (run.n - lock_sample) % 4092 == 0 && run.n - lock_sample <= 50 * kSamplesPerMs) {
      double code = 0, carr = 0;
      run.errors(channel, sat, code, carr);
      const cg::TwinPhase hw = cg::slot_phase(slot);
      const cg::TwinPhase tw = run.twins[channel].phase();
      sum_code += code * code;
      sum_carr += carr * carr;
      mean_carr += carr;
      sum_code_twin += (hw.code_chips - tw.code_chips) * (hw.code_chips - tw.code_chips);
      sum_carr_twin += (hw.carr_cycles - tw.carr_cycles) * (hw.carr_cycles - tw.carr_cycles);
      ++count;
    }
    if (lock_sample != 0 && run.n - lock_sample > 50 * kSamplesPerMs) break;
  }
  check(lock_sample != 0, "channel reaches lock");
  if (count == 0) return;
  // The carrier error is taken about its mean, because the pilot's phase in
  // the composite signal need not be the synthesizer's carrier phase
  mean_carr /= count;
  const double code_rms = std::sqrt(sum_code / count);
  const double carr_rms = std::sqrt(std::max(0.0, sum_carr / count - mean_carr * mean_carr));
  const double code_twin = std::sqrt(sum_code_twin / count), carr_twin = std::sqrt(sum_carr_twin / count);
  std::printf("  lock at %.1f ms; over 50 ms: signal error %.4f chip, %.4f cycle RMS about %.3f; twin difference %.4f chip, %.4f cycle RMS\n",
              lock_sample / 40920.0, code_rms, carr_rms, mean_carr, code_twin, carr_twin);
  check(!left_lock, "channel stays in lock beside the twin");
  check(code_twin <= 0.002, "code phase within 0.002 chip RMS of the twin");
  check(carr_twin <= 0.005, "carrier phase within 0.005 cycle RMS of the twin");
}

}  // namespace

int main(int argc, char **argv) {
  const uint64_t seed = argc > 1 ? std::strtoull(argv[1], nullptr, 0) : 1;
  const char *only = std::getenv("LOOP_ONLY");
  const int pick = only ? std::atoi(only) : -1;
  if (pick < 0 || pick == 0) run_to_lock(tb::SignalKind::kGalileoE1, 45, 0.02, 5, seed);
  if (pick < 0 || pick == 1) run_to_lock(tb::SignalKind::kGpsL1c, 45, -0.02, -5, seed);
  if (pick < 0 || pick == 2) run_to_lock(tb::SignalKind::kGalileoE1, 35, 0.02, 5, seed);
  std::printf("%d passed, %d failed\n", passes, failures);
  return failures == 0 ? 0 : 1;
}
