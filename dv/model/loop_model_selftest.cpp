// Closed-loop run of the model and its twin

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <random>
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
constexpr double kLossBoundMs = 100.0;
constexpr uint8_t kSettleLossMs = 100;
constexpr double kScaleTolerance = 2.0;
constexpr int kScaleChannels = 6;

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

// Print the verdict of one part, which the test runner reads to tell a
// listed failure of one case from a new failure of another
void report_part(const char *part, int failures_before) {
  const int errors = failures - failures_before;
  std::printf("part %s: %s with %d errors\n", part, errors == 0 ? "PASS" : "FAIL", errors);
}

// Close the run with the error count that the parts must add up to
int finish(const std::string &test) {
  std::printf("[%s] %s: %d errors\n", test.c_str(), failures == 0 ? "PASS" : "FAIL", failures);
  std::printf("%d passed, %d failed\n", passes, failures);
  return failures == 0 ? 0 : 1;
}

uint32_t channel_base(int channel) { return kChannelBase + 0x1000 * (channel / 10) + 0x100 * (channel % 10); }
uint32_t code_base(int channel) { return kCodeBase + 0x10000 * (channel / 10) + 0x1000 * (channel % 10); }

struct Run {
  cg::Model model;
  cg::LoopModel loops;
  tb::Synth synth;
  std::vector<cg::ChannelTwin> twins;
  uint64_t n = 0;

  Run(uint64_t seed, int cn0_ms) : synth(seed), twins(cg::kNumChannels) {
    model.attach_loops(&loops);
    tb::CommonPlan common = tb::common_plan();
    common.lock.cn0_ms = static_cast<uint8_t>(cn0_ms);
    overrides(common);
    common.ctrl.reacq_dwell = std::max(common.ctrl.reacq_dwell, common.lock.cn0_ms);
    for (const tb::RegWrite &w : tb::common_writes(common)) model.write(w.first, w.second);
  }

  // Lock settings from LOOP_CN0_MS, LOOP_PLI_SHIFT, LOOP_PLI_THRESH, LOOP_CN0_THRESH and LOOP_LOSS_MS where set
  static void overrides(tb::CommonPlan &common) {
    if (const char *v = std::getenv("LOOP_CN0_MS")) common.lock.cn0_ms = static_cast<uint8_t>(std::atoi(v));
    if (const char *v = std::getenv("LOOP_PLI_SHIFT")) common.lock.pli_shift = static_cast<uint8_t>(std::atoi(v));
    if (const char *v = std::getenv("LOOP_PLI_THRESH")) common.lock.pli_thresh = static_cast<int16_t>(std::atoi(v));
    if (const char *v = std::getenv("LOOP_CN0_THRESH")) common.lock.cn0_thresh = static_cast<uint8_t>(std::atoi(v));
    if (const char *v = std::getenv("LOOP_LOSS_MS")) common.ctrl.loss_ms = static_cast<uint8_t>(std::atoi(v));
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

// Pull-in gains, the usual ones or with LOOP_ACQ_PLAN those for a handoff
// from the search, changed by LOOP_PULL_PLL, LOOP_PULL_DLL, LOOP_PULL_FLL,
// LOOP_PULL_MS and LOOP_PULL_DLL1 (first-order DLL) where they are set
tb::PullInGains pull_in_from_env() {
  tb::PullInGains gains = std::getenv("LOOP_ACQ_PLAN") ? tb::kAcqPullIn : tb::PullInGains{};
  if (const char *v = std::getenv("LOOP_PULL_PLL")) gains.pll_hz = std::atof(v);
  if (const char *v = std::getenv("LOOP_PULL_DLL")) gains.dll_hz = std::atof(v);
  if (const char *v = std::getenv("LOOP_PULL_FLL")) gains.fll_per_ms = std::atof(v);
  if (const char *v = std::getenv("LOOP_PULL_MS")) gains.design_ms = std::atoi(v);
  if (const char *v = std::getenv("LOOP_PULL_DLL1")) gains.dll_integrator = std::atoi(v) == 0;
  return gains;
}

// One channel from an accurate handoff to lock, then the twin beside it
void run_to_lock(tb::SignalKind kind, double cn0, double code_error, double doppler_error, uint64_t seed) {
  const bool galileo = kind == tb::SignalKind::kGalileoE1;
  std::printf("%s pilot at %.0f dB-Hz, handoff %.3f chip and %.0f Hz off\n", galileo ? "Galileo" : "L1C", cn0,
              code_error, doppler_error);
  Run run(seed, tb::common_plan().lock.cn0_ms);

  // Ride through the phase excursion that follows the handoff's 5 Hz error,
  // which keeps the phase lock flag clear for 40 to 100 ms without a slip
  tb::CommonPlan common = tb::common_plan();
  common.ctrl.loss_ms = kSettleLossMs;
  Run::overrides(common);
  for (const tb::RegWrite &w : tb::common_writes(common)) run.write(w.first, w.second);
  const int sat = run.synth.add_satellite(kind, galileo ? 4 : 10, galileo ? 25 : 64);
  tb::Satellite &s = run.synth.sat(sat);
  s.cn0_dbhz = cn0;
  s.doppler_hz = std::getenv("LOOP_DOPPLER") ? std::atof(std::getenv("LOOP_DOPPLER")) : 2345.0;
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
  const char *track_env = std::getenv("LOOP_TRACK_MS");
  tb::LoopPlan plan = tb::loop_plan(s.code_ms, track_env ? std::atoi(track_env) : 20, false, tb::kTrackPllHz,
                                    tb::kTrackDllHz, pull_in_from_env());
  plan.channel.cn0_offset = tb::cn0_offset(galileo, tb::PromptReplica::kBoc11);
  settings.tlp_mode = plan.tlp_mode;
  const int channel = 7;
  run.start(channel, sat, settings, plan, 200, code_error, doppler_error);

  // Narrow to a second plan in bank 1 some time after the handoff, the
  // usual plan unless LOOP_NARROW_PLL, _DLL, _FLL or _DESIGN are set
  const char *narrow_env = std::getenv("LOOP_NARROW_MS");
  const int narrow_ms = narrow_env ? std::atoi(narrow_env) : 0;
  const uint64_t narrow_at = narrow_ms > 0 ? 200 + narrow_ms * kSamplesPerMs : 0;
  if (narrow_at) {
    tb::PullInGains gains;
    if (const char *v = std::getenv("LOOP_NARROW_PLL")) gains.pll_hz = std::atof(v);
    if (const char *v = std::getenv("LOOP_NARROW_DLL")) gains.dll_hz = std::atof(v);
    if (const char *v = std::getenv("LOOP_NARROW_FLL")) gains.fll_per_ms = std::atof(v);
    if (const char *v = std::getenv("LOOP_NARROW_DESIGN")) gains.design_ms = std::atoi(v);
    tb::LoopPlan narrow = tb::loop_plan(s.code_ms, track_env ? std::atoi(track_env) : 20, false, tb::kTrackPllHz,
                                        tb::kTrackDllHz, gains);
    narrow.channel.cn0_offset = plan.channel.cn0_offset;
    for (const tb::RegWrite &w : tb::loop_writes(channel, narrow, 1)) run.write(w.first, w.second);
  }

  // Run and follow the state
  int state = -1;
  uint64_t lock_sample = 0;
  bool left_lock = false;
  double sum_code = 0, sum_carr = 0, sum_code_twin = 0, sum_carr_twin = 0, mean_carr = 0;
  int count = 0;
  const uint64_t end = 200 * kSamplesPerMs;
  while (run.n < end) {
    run.step();
    if (run.n == narrow_at) {
      run.write(channel_base(channel) + 0x18, plan.tlp_mode | 0x100u);
      run.write(channel_base(channel) + 0x1C, 1);
      std::printf("  %6.1f ms  coefficient bank 1 committed\n", run.n / 40920.0);
    }
    auto &trace = run.loops.trace();
    while (!trace.empty()) {
      const cg::LoopTrace &t = trace.front();
      if (std::getenv("LOOP_TRACE") && t.lock.cn0_valid) {
        std::printf("    %6.1f ms cn0 %d pli %d lock %d\n", t.dump.sample / 40920.0, t.lock.cn0, t.lock.pli, t.lock.lock);
      }
      if (std::getenv("LOOP_TRACE") && t.dump.state == cg::kStateLock) {
        std::printf("    %6.1f ms lock dump %d ms: prompt %d %d phase %d freq %d carr_freq %d step %d\n", t.dump.sample / 40920.0,
                    t.dump.dump_ms, t.tlp.prompt_i, t.tlp.prompt_q, t.tlp.phase_error, t.tlp.freq_error, t.tlp.carr_freq,
                    t.tlp.carr_step);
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
      const double hz = std::ldexp(static_cast<double>(slot.carr_freq) - run.synth.position_at(sat, run.n).carr_freq, -32) *
                        tb::kSampleRate;
      std::printf("    %5.0f ms state %d code %+.4f carr %+.4f (%+.2f Hz) twin %+.5f %+.5f\n", run.n / 40920.0, slot.state,
                  code, carr, hz, hw.code_chips - tw.code_chips, hw.carr_cycles - tw.carr_cycles);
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

// Difference of the model from twins that each take on one hardware effect,
// over 50 ms after lock, for one channel at one level and track bandwidth
void split_errors(double cn0, double track_cn0, int track_ms, double pll_hz, double handoff_hz, uint64_t seed) {
  Run run(seed, tb::common_plan().lock.cn0_ms);
  const int sat = run.synth.add_satellite(tb::SignalKind::kGalileoE1, 4, 25);
  tb::Satellite &s = run.synth.sat(sat);
  s.cn0_dbhz = cn0;
  s.doppler_hz = 2345.0;
  s.code_phase_chips = 0.3 - s.code_rate() * 200 / tb::kSampleRate;
  s.carrier_phase_cycles = 0.3;
  s.first_period = 777;

  cg::Settings settings;
  settings.b6_invert = true;
  settings.code_ms = static_cast<uint8_t>(s.code_ms);
  settings.overlay_len = static_cast<uint16_t>(s.overlay.size());
  settings.off_ve = -32;
  settings.off_e = -16;
  settings.off_l = 16;
  settings.off_vl = 32;
  settings.off_e6 = -6;
  settings.off_l6 = 6;
  tb::LoopPlan plan = tb::loop_plan(s.code_ms, track_ms, false, pll_hz);
  plan.channel.cn0_offset = tb::cn0_offset(true, tb::PromptReplica::kBoc11);
  settings.tlp_mode = plan.tlp_mode;
  const int channel = 7;
  run.start(channel, sat, settings, plan, 200, handoff_hz == 0 ? 0 : 0.02, handoff_hz);

  // Twins: exact, one effect each, all three; with SPLIT_WIPE the exact twin
  // and table wipeoffs of 4, 5 and 6 phase bits instead
  std::vector<cg::TwinEffects> effects(5);
  if (std::getenv("SPLIT_WIPE")) {
    for (int k = 1; k < 4; ++k) {
      effects[k].table_wipe = true;
      effects[k].table_bits = 3 + k;
    }
    effects.resize(4);
  } else {
    effects[1].table_wipe = true;
    effects[2].tlp_discriminators = true;
    effects[3].rounded_words = true;
    effects[4] = {true, true, true};
  }
  std::vector<cg::ChannelTwin> twins(effects.size());
  std::vector<double> code_sq(effects.size(), 0), carr_sq(effects.size(), 0), twin_sq(effects.size(), 0);
  double signal_sq = 0, signal_mean = 0;
  int count = 0;
  uint64_t lock_sample = 0;
  bool left_lock = false;
  const uint64_t window = 50 * kSamplesPerMs;

  // Run to lock, then 50 ms beside the twins
  while (run.n < 300 * kSamplesPerMs) {
    run.step();
    run.loops.trace().clear();
    for (cg::ChannelTwin &twin : twins) twin.strobe(run.n - 1, run.model.last_i(), run.model.last_q());
    const cg::SlotState &slot = run.model.slot(channel);
    if (lock_sample == 0) {
      if (slot.state != cg::kStateLock || slot.update_pending) continue;
      lock_sample = run.n;
      s.cn0_dbhz = track_cn0;
      cg::CoefSet track;
      for (int k = 0; k < cg::kCoefWords; ++k) track[k] = run.loops.tlp().coef(channel, 0, 1, k);
      for (size_t k = 0; k < twins.size(); ++k) {
        twins[k].set_effects(effects[k]);
        twins[k].set_code(s.pilot_code, s.overlay);
        twins[k].start(slot, run.loops.tlp().state(channel), track);
      }
      continue;
    }
    if (slot.state != cg::kStateLock && !left_lock) {
      std::printf("    left lock for %s at %.1f ms\n", state_name(slot.state), run.n / 40920.0);
      left_lock = true;
    }
    if ((run.n - lock_sample) % 4092 != 0) continue;
    const cg::TwinPhase hw = cg::slot_phase(slot);
    const cg::TwinPhase exact = twins[0].phase();
    for (size_t k = 0; k < twins.size(); ++k) {
      const cg::TwinPhase tw = twins[k].phase();
      code_sq[k] += (hw.code_chips - tw.code_chips) * (hw.code_chips - tw.code_chips);
      carr_sq[k] += (hw.carr_cycles - tw.carr_cycles) * (hw.carr_cycles - tw.carr_cycles);
      twin_sq[k] += (tw.carr_cycles - exact.carr_cycles) * (tw.carr_cycles - exact.carr_cycles);
    }
    double code = 0, carr = 0;
    run.errors(channel, sat, code, carr);
    signal_sq += carr * carr;
    signal_mean += carr;
    ++count;
    if (run.n - lock_sample >= window) break;
  }
  if (count == 0) {
    std::printf("  %2.0f/%2.0f dB-Hz %2d ms %4.1f Hz %2.0f Hz off seed %llu: no lock in 300 ms, last state %s\n", cn0,
                track_cn0, track_ms, pll_hz, handoff_hz, static_cast<unsigned long long>(seed),
                state_name(run.model.slot(channel).state));
    ++failures;
    return;
  }
  signal_mean /= count;
  std::printf("  %2.0f/%2.0f dB-Hz %2d ms %4.1f Hz %2.0f Hz off seed %llu: thermal %.4f cycle%s; cycle RMS from twin", cn0,
              track_cn0, track_ms, pll_hz, handoff_hz, static_cast<unsigned long long>(seed),
              std::sqrt(std::max(0.0, signal_sq / count - signal_mean * signal_mean)), left_lock ? " (left lock)" : "");
  for (size_t k = 0; k < twins.size(); ++k) std::printf(" %.5f", std::sqrt(carr_sq[k] / count));
  std::printf("; chip RMS");
  for (size_t k = 0; k < twins.size(); ++k) std::printf(" %.5f", std::sqrt(code_sq[k] / count));
  std::printf("; twin cycle RMS from the exact twin");
  for (size_t k = 1; k < twins.size(); ++k) std::printf(" %.5f", std::sqrt(twin_sq[k] / count));
  std::printf("\n");
  ++passes;
}


// Forty channels on eight Galileo satellites as in the top-level accuracy
// runs: pull in at one level, drop to another once all are in lock, and
// for every channel that leaves lock tell a slip of the loop from a lock
// flag that tripped on a loop that still tracks
void accuracy_study(double pull_cn0, double cn0, uint64_t seed, const tb::CommonPlan &common, int track_ms) {
  std::printf("40 channels, pull-in at %.0f dB-Hz, tracking at %.0f dB-Hz, seed %llu\n", pull_cn0, cn0,
              static_cast<unsigned long long>(seed));
  Run run(seed, common.lock.cn0_ms);
  for (const tb::RegWrite &w : tb::common_writes(common)) run.write(w.first, w.second);
  std::mt19937_64 rng(seed * 7919 + 13);
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  std::vector<int> sats;
  const uint64_t apply = 8000;
  for (int k = 0; k < 8; ++k) {
    const int sat = run.synth.add_satellite(tb::SignalKind::kGalileoE1, 4, 25);
    tb::Satellite &s = run.synth.sat(sat);
    s.cn0_dbhz = pull_cn0;
    s.doppler_hz = -4000.0 + 8000.0 * unit(rng);
    s.carrier_phase_cycles = unit(rng);
    s.first_period = 1000 + static_cast<uint32_t>(rng() % 100000);
    s.code_phase_chips = 0.3 - s.code_rate() * static_cast<double>(apply) / tb::kSampleRate;
    sats.push_back(sat);
  }
  tb::LoopPlan plan = tb::loop_plan(4, track_ms, false);
  plan.channel.cn0_offset = tb::cn0_offset(true, tb::PromptReplica::kBoc11);
  for (int channel = 0; channel < cg::kNumChannels; ++channel) {
    const tb::Satellite &s = run.synth.sat(sats[channel % 8]);
    cg::Settings settings;
    settings.b6_invert = true;
    settings.code_ms = 4;
    settings.overlay_len = static_cast<uint16_t>(s.overlay.size());
    settings.mask = tb::kTmbocMask;
    settings.off_ve = -32;
    settings.off_e = -16;
    settings.off_l = 16;
    settings.off_vl = 32;
    settings.off_e6 = -6;
    settings.off_l6 = 6;
    settings.rho = 0x4000;
    settings.beta = 0x1000;
    settings.tlp_mode = plan.tlp_mode;
    run.start(channel, sats[channel % 8], settings, plan, apply, 0, 0);
  }

  // Per channel: twin, lock flags in lock, phases against the signal
  struct Follow {
    cg::ChannelTwin twin;
    uint64_t start = 0;
    uint64_t left = 0;
    int dumps = 0, pli_low = 0, cn0_low = 0, cn0_values = 0;
    double cn0_sum = 0, pli_sum = 0;
    std::string last_flags;
    double carr_start = 0, carr_now = 0, carr_prev = 0, code_start = 0, code_now = 0;
    double twin_carr_left = 0, twin_code_left = 0, hw_carr_left = 0, hw_code_left = 0;
    double twin_carr_worst = 0, twin_code_worst = 0;
    bool done = false;
  };
  std::vector<Follow> follow(cg::kNumChannels);
  bool at_level = pull_cn0 == cn0;
  uint64_t level_sample = at_level ? apply : 0;
  const uint64_t window = 50 * kSamplesPerMs;
  const uint64_t limit = 400 * kSamplesPerMs;

  // Unwrapped carrier error of a slot against its signal, in cycles
  auto signal_error = [&](int channel, double &code, double &carrier) {
    run.errors(channel, sats[channel % 8], code, carrier);
  };

  while (run.n < limit) {
    run.step();
    auto &trace = run.loops.trace();
    while (!trace.empty()) {
      const cg::LoopTrace &t = trace.front();
      Follow &f = follow[t.dump.channel];
      if (f.start != 0 && f.left == 0 && t.dump.state == cg::kStateLock) {
        ++f.dumps;
        if (!(t.lock.lock & 1)) ++f.pli_low;
        if (!(t.lock.lock & 2)) ++f.cn0_low;
        f.pli_sum += t.lock.pli / 32768.0;
        if (t.lock.cn0_valid) {
          f.cn0_sum += t.lock.cn0;
          ++f.cn0_values;
        }
        char text[64];
        std::snprintf(text, sizeof text, " %c%c(pli %.2f cn0 %d)", t.lock.lock & 1 ? 'P' : 'p', t.lock.lock & 2 ? 'C' : 'c',
                      t.lock.pli / 32768.0, t.lock.cn0);
        f.last_flags += text;
        if (f.last_flags.size() > 200) f.last_flags.erase(0, f.last_flags.size() - 200);
      }
      trace.pop_front();
    }

    if (!at_level) {
      int locked = 0;
      for (int channel = 0; channel < cg::kNumChannels; ++channel) locked += run.model.slot(channel).state == cg::kStateLock;
      if (locked == cg::kNumChannels) {
        for (int sat : sats) run.synth.sat(sat).cn0_dbhz = cn0;
        at_level = true;
        level_sample = run.n;
        std::printf("  every channel in lock at %.1f ms, signal now %.0f dB-Hz\n", run.n / 40920.0, cn0);
      }
      continue;
    }

    int done = 0;
    for (int channel = 0; channel < cg::kNumChannels; ++channel) {
      Follow &f = follow[channel];
      const cg::SlotState &slot = run.model.slot(channel);
      if (f.start == 0) {
        if (slot.state != cg::kStateLock || slot.update_pending) continue;
        const tb::Satellite &s = run.synth.sat(sats[channel % 8]);
        cg::CoefSet track;
        for (int k = 0; k < cg::kCoefWords; ++k) track[k] = run.loops.tlp().coef(channel, 0, 1, k);
        f.twin.set_code(s.pilot_code, s.overlay);
        f.twin.start(slot, run.loops.tlp().state(channel), track);
        f.start = run.n;
        double code = 0, carr = 0;
        signal_error(channel, code, carr);
        f.carr_start = f.carr_now = f.carr_prev = carr;
        f.code_start = f.code_now = code;
        continue;
      }
      if (f.done) {
        ++done;
        continue;
      }
      f.twin.strobe(run.n - 1, run.model.last_i(), run.model.last_q());
      if ((run.n - f.start) % 4092 != 0) continue;

      // Unwrap the slot's carrier error, then the twin's through the difference
      double code = 0, carr = 0;
      signal_error(channel, code, carr);
      double d = carr - f.carr_prev;
      d -= std::round(d);
      f.carr_prev = carr;
      const cg::TwinPhase hw = cg::slot_phase(slot);
      const cg::TwinPhase tw = f.twin.phase();
      if (f.left == 0) {
        f.carr_now += d;
        f.code_now = code;
        f.hw_carr_left = hw.carr_cycles - tw.carr_cycles;
        f.hw_code_left = hw.code_chips - tw.code_chips;
      }
      const double twin_carr = (f.left == 0 ? f.carr_now : f.carr_now + 0) - (hw.carr_cycles - tw.carr_cycles);
      (void)twin_carr;
      if (f.left == 0) {
        f.twin_carr_worst = std::max(f.twin_carr_worst, std::fabs(f.carr_now - f.hw_carr_left - f.carr_start));
        f.twin_code_worst = std::max(f.twin_code_worst, std::fabs(f.code_now - f.hw_code_left - f.code_start));
      }
      if (slot.state != cg::kStateLock && f.left == 0) f.left = run.n;
      if (run.n - f.start >= window) f.done = true;
    }
    if (done == cg::kNumChannels) break;
  }

  // Classify every channel
  int lost = 0;
  for (int channel = 0; channel < cg::kNumChannels; ++channel) {
    Follow &f = follow[channel];
    if (f.start == 0) {
      std::printf("  ch %2d: never back in lock after the level change\n", channel);
      ++lost;
      continue;
    }
    const double slot_carr = f.carr_now - f.carr_start;
    const double slot_code = f.code_now - f.code_start;
    const double twin_carr = slot_carr - f.hw_carr_left;
    std::printf("  ch %2d: lock %5.1f ms after the change, %3d lock dumps, PLI low %3d, C/N0 low %3d, mean PLI %.2f, "
                "mean C/N0 %.1f dB-Hz (%d values)",
                channel, (f.start - level_sample) / 40920.0, f.dumps, f.pli_low, f.cn0_low,
                f.dumps ? f.pli_sum / f.dumps : 0.0, f.cn0_values ? f.cn0_sum / f.cn0_values : 0.0, f.cn0_values);
    if (f.left == 0) {
      std::printf(", held\n");
      continue;
    }
    ++lost;
    std::printf("\n         left %.1f ms after lock; slot moved %+.3f cycle, %+.4f chip; twin moved %+.3f cycle, "
                "slot-twin %+.3f cycle %+.4f chip; twin worst %.3f cycle %.4f chip\n         last flags:%s\n",
                (f.left - f.start) / 40920.0, slot_carr, slot_code, twin_carr, f.hw_carr_left, f.hw_code_left,
                f.twin_carr_worst, f.twin_code_worst, f.last_flags.c_str());
  }
  std::printf("  %d of 40 channels left lock\n", lost);
  check(lost == 0, "every channel holds lock beside its twin");
}

// Loss of lock on eight channels, one per satellite, tracking at 35 dB-Hz:
// the signal is removed or its carrier jumps by half a cycle, and every
// channel must leave lock within the bound
void loss_study(bool galileo, bool slip, double bound_ms, uint64_t seed) {
  std::printf("%s, 8 channels at 35 dB-Hz, %s, seed %llu\n", galileo ? "Galileo" : "L1C",
              slip ? "carrier jumps half a cycle" : "signal removed", static_cast<unsigned long long>(seed));
  Run run(seed, tb::common_plan().lock.cn0_ms);
  std::mt19937_64 rng(seed * 7919 + 17);
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  constexpr int kChannels = 8;
  const uint64_t apply = 4000;
  std::vector<int> sats;
  for (int k = 0; k < kChannels; ++k) {
    const int sat = run.synth.add_satellite(galileo ? tb::SignalKind::kGalileoE1 : tb::SignalKind::kGpsL1c,
                                            galileo ? 4 : 10, galileo ? 25 : 64);
    tb::Satellite &s = run.synth.sat(sat);
    s.cn0_dbhz = 45.0;
    s.doppler_hz = -4000.0 + 8000.0 * unit(rng);
    s.carrier_phase_cycles = unit(rng);
    s.first_period = 1000 + static_cast<uint32_t>(rng() % 100000);
    s.code_phase_chips = 0.3 - s.code_rate() * static_cast<double>(apply) / tb::kSampleRate;
    sats.push_back(sat);
  }
  const int code_ms = galileo ? 4 : 10;
  tb::LoopPlan plan = tb::loop_plan(code_ms, code_ms, false);
  plan.channel.cn0_offset = tb::cn0_offset(galileo, tb::PromptReplica::kBoc11);
  for (int channel = 0; channel < kChannels; ++channel) {
    const tb::Satellite &s = run.synth.sat(sats[channel]);
    cg::Settings settings;
    settings.b6_invert = galileo;
    settings.code_ms = static_cast<uint8_t>(code_ms);
    settings.overlay_len = static_cast<uint16_t>(s.overlay.size());
    settings.mask = tb::kTmbocMask;
    settings.off_ve = -32;
    settings.off_e = -16;
    settings.off_l = 16;
    settings.off_vl = 32;
    settings.off_e6 = -6;
    settings.off_l6 = 6;
    settings.tlp_mode = plan.tlp_mode;
    run.start(channel, sats[channel], settings, plan, apply, 0, 0);
  }

  // Pull in at 45 dB-Hz, track 60 ms at 35 dB-Hz, then the event
  uint64_t level_sample = 0;
  uint64_t event_sample = 0;
  std::vector<double> declared(kChannels, -1.0);
  const uint64_t limit = 600 * kSamplesPerMs;
  int held = 0;
  while (run.n < limit) {
    run.step();
    auto &trace = run.loops.trace();
    while (!trace.empty()) {
      const cg::LoopTrace &t = trace.front();
      const int channel = t.dump.channel;
      if (event_sample != 0 && channel < kChannels && declared[channel] < 0 && t.decision.update &&
          t.dump.state == cg::kStateLock && t.update.state != cg::kStateLock) {
        declared[channel] = (static_cast<double>(t.dump.sample) - static_cast<double>(event_sample)) / 40920.0;
        std::printf("  ch %d: loss declared by the dump %.1f ms after the event (cn0 %d, pli %.2f, lock %d)\n", channel,
                    declared[channel], t.lock.cn0, t.lock.pli / 32768.0, t.lock.lock);
      }
      trace.pop_front();
    }
    int locked = 0;
    for (int channel = 0; channel < kChannels; ++channel) locked += run.model.slot(channel).state == cg::kStateLock;
    if (level_sample == 0) {
      if (locked < kChannels) continue;
      level_sample = run.n;
      for (int sat : sats) run.synth.sat(sat).cn0_dbhz = 35.0;
      std::printf("  every channel in lock at %.1f ms, signal now 35 dB-Hz\n", run.n / 40920.0);
      continue;
    }
    if (event_sample == 0) {
      if (run.n - level_sample < 60 * kSamplesPerMs) continue;
      held = locked;
      event_sample = run.n;
      for (int sat : sats) {
        if (slip) {
          run.synth.sat(sat).carrier_phase_cycles += 0.5;
        } else {
          run.synth.sat(sat).enabled = false;
        }
      }
      std::printf("  %d of %d channels in lock 60 ms after the drop, event at %.1f ms\n", held, kChannels,
                  run.n / 40920.0);
      continue;
    }
    if (run.n - event_sample > static_cast<uint64_t>(2 * bound_ms * kSamplesPerMs)) break;
  }
  check(held == kChannels, "every channel holds lock at 35 dB-Hz before the event");
  double worst = 0;
  int missed = 0;
  for (int channel = 0; channel < kChannels; ++channel) {
    if (declared[channel] < 0) {
      ++missed;
      continue;
    }
    worst = std::max(worst, declared[channel]);
  }
  std::printf("  loss declared on %d of %d channels, latest %.1f ms after the event (bound %.0f ms)\n",
              kChannels - missed, kChannels, worst, bound_ms);
  check(missed == 0 && worst <= bound_ms, "every channel leaves lock within the bound");
}

// Reported C/N0 against the set C/N0 of the whole signal, on six channels
// for each signal and prompt replica, with the lock settings of the
// specification's table
struct ScaleCase {
  const char *name;
  const char *part;
  bool galileo;
  tb::PromptReplica replica;
  double sum = 0;
  int values = 0;
};

// Pull in at 45 dB-Hz, set the level once every channel is in lock, and
// average the values of the windows that lie wholly at it. The span is short,
// because the narrow track DLL lets the code drift by about 0.001 chip a
// dump after pull-in, which lowers the prompt.
int scale_run(uint64_t seed, double level, std::vector<ScaleCase> &cases, std::vector<bool> &locked_at_level) {
  const int per_case = kScaleChannels;
  const int channels = per_case * static_cast<int>(cases.size());
  Run run(seed, tb::common_plan().lock.cn0_ms);
  std::mt19937_64 rng(seed * 7919 + 19);
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  const uint64_t apply = 6000;
  std::vector<int> sats;
  for (int channel = 0; channel < channels; ++channel) {
    const ScaleCase &c = cases[channel / per_case];
    const int sat = run.synth.add_satellite(c.galileo ? tb::SignalKind::kGalileoE1 : tb::SignalKind::kGpsL1c,
                                            c.galileo ? 4 : 10, c.galileo ? 25 : 64);
    sats.push_back(sat);
    tb::Satellite &s = run.synth.sat(sat);
    s.cn0_dbhz = 45.0;
    s.doppler_hz = -4000.0 + 8000.0 * unit(rng);
    s.carrier_phase_cycles = unit(rng);
    s.first_period = 1000 + static_cast<uint32_t>(rng() % 100000);
    s.code_phase_chips = 0.3 - s.code_rate() * static_cast<double>(apply) / tb::kSampleRate;

    const int code_ms = s.code_ms;
    tb::LoopPlan plan = tb::loop_plan(code_ms, code_ms, false);
    const uint8_t code_mode = c.replica == tb::PromptReplica::kTm61 ? cg::kCodeTm61 : cg::kCodeDot;
    const bool combine = c.replica == tb::PromptReplica::kCombined;
    plan.tlp_mode = cg::tlp_mode(code_mode, combine, cg::kCarrierPll, false, true, true);
    plan.channel.cn0_offset = tb::cn0_offset(c.galileo, c.replica);
    cg::Settings settings;
    settings.b6_invert = c.galileo;
    settings.code_ms = static_cast<uint8_t>(code_ms);
    settings.overlay_len = static_cast<uint16_t>(s.overlay.size());
    settings.mask = tb::kTmbocMask;
    settings.off_ve = -32;
    settings.off_e = -16;
    settings.off_l = 16;
    settings.off_vl = 32;
    settings.off_e6 = -6;
    settings.off_l6 = 6;
    tb::combined_weights(c.galileo, settings.rho, settings.beta);
    settings.tlp_mode = plan.tlp_mode;
    run.start(channel, sat, settings, plan, apply, 0, 0);
  }

  // Take the values whose windows begin after the level change
  const uint64_t settle = (tb::common_plan().lock.cn0_ms + 10) * kSamplesPerMs;
  const uint64_t span = 90 * kSamplesPerMs;
  uint64_t level_sample = 0;
  while (run.n < 400 * kSamplesPerMs) {
    run.step();
    auto &trace = run.loops.trace();
    while (!trace.empty()) {
      const cg::LoopTrace &t = trace.front();
      const int channel = t.dump.channel;
      if (level_sample != 0 && channel < channels && t.lock.cn0_valid && t.dump.state == cg::kStateLock &&
          t.dump.sample > level_sample + settle) {
        ScaleCase &c = cases[channel / per_case];
        c.sum += t.lock.cn0;
        ++c.values;
      }
      trace.pop_front();
    }
    if (level_sample == 0) {
      int locked = 0;
      for (int channel = 0; channel < channels; ++channel) locked += run.model.slot(channel).state == cg::kStateLock;
      if (locked < channels) continue;
      level_sample = run.n;
      for (int sat : sats) run.synth.sat(sat).cn0_dbhz = level;
      std::printf("  every channel in lock at %.1f ms, signal now %.0f dB-Hz\n", run.n / 40920.0, level);
      continue;
    }
    if (run.n - level_sample >= settle + span) break;
  }
  // Blame a level that was never set on the cases with a channel out of lock
  locked_at_level.assign(cases.size(), true);
  if (level_sample == 0) {
    for (int channel = 0; channel < channels; ++channel) {
      if (run.model.slot(channel).state != cg::kStateLock) locked_at_level[channel / per_case] = false;
    }
  }
  int lost = 0;
  for (int channel = 0; channel < channels; ++channel) {
    if (run.model.slot(channel).state == cg::kStateLock) continue;
    std::printf("  channel %d (%s) left lock\n", channel, cases[channel / per_case].name);
    ++lost;
  }
  return lost;
}

void scale_study(double level, uint64_t seed) {
  std::printf("reported against set C/N0, %d channels for each case, seed %llu\n", kScaleChannels,
              static_cast<unsigned long long>(seed));
  const std::vector<ScaleCase> kinds = {
      {"Galileo E1, BOC(1,1) prompt", "galileo_boc11", true, tb::PromptReplica::kBoc11},
      {"Galileo E1, TM61", "galileo_tm61", true, tb::PromptReplica::kTm61},
      {"Galileo E1, CBOC combination", "galileo_combination", true, tb::PromptReplica::kCombined},
      {"GPS L1C, BOC(1,1) prompt", "l1c_boc11", false, tb::PromptReplica::kBoc11},
      {"GPS L1C, TM61", "l1c_tm61", false, tb::PromptReplica::kTm61},
      {"GPS L1C, TMBOC combination", "l1c_combination", false, tb::PromptReplica::kCombined},
  };
  for (const ScaleCase &c : kinds) {
    std::printf("  %-30s CN0_OFFSET %3u (%.2f dB)\n", c.name, tb::cn0_offset(c.galileo, c.replica),
                tb::cn0_offset(c.galileo, c.replica) / 32.0);
  }
  {
    std::vector<ScaleCase> cases = kinds;
    std::vector<bool> locked_at_level;
    const int lost = scale_run(seed, level, cases, locked_at_level);

    // Judge each signal and replica as a part of its own
    for (size_t k = 0; k < cases.size(); ++k) {
      const ScaleCase &c = cases[k];
      const int failures_before = failures;
      const double mean = c.values ? c.sum / c.values : 0.0;
      std::printf("  %-30s set %.0f dB-Hz, reported %.2f dB-Hz, mean of %d values (%+.2f dB)\n", c.name, level, mean,
                  c.values, mean - level);
      check(locked_at_level[k], "every channel of the case in lock when the level is set");
      check(c.values >= 3 * kScaleChannels, "enough C/N0 values in lock");
      check(std::fabs(mean - level) <= kScaleTolerance, "reported C/N0 within the tolerance of the set C/N0");
      report_part(c.part, failures_before);
    }
    std::printf("  %d channels left lock\n", lost);
  }
}
}  // namespace

int main(int argc, char **argv) {
  // Split the twin difference by cause over a few levels, periods and bandwidths
  if (argc > 1 && std::string(argv[1]) == "split") {
    const uint64_t seeds = argc > 2 ? std::strtoull(argv[2], nullptr, 0) : 1;
    const char *only = std::getenv("SPLIT_CASE");
    std::setvbuf(stdout, nullptr, _IOLBF, 0);
    std::printf("twins: exact, table wipeoff, TLP discriminators, rounded words, all three\n");
    struct Case {
      double cn0;
      double track_cn0;
      int track_ms;
      double pll_hz;
      double handoff_hz;
    };
    const Case cases[] = {{45, 45, 4, 5, 5},   {35, 35, 4, 5, 5},  {35, 35, 4, 2.5, 5}, {35, 35, 4, 10, 5},
                          {35, 35, 20, 5, 5},  {35, 35, 8, 5, 5},  {45, 45, 4, 5, 0},   {45, 35, 4, 5, 0},
                          {45, 35, 4, 2.5, 0}, {45, 35, 8, 5, 0}};
    for (size_t c = 0; c < sizeof cases / sizeof cases[0]; ++c) {
      if (only && std::atoi(only) != static_cast<int>(c)) continue;
      for (uint64_t seed = 1; seed <= seeds; ++seed) split_errors(cases[c].cn0, cases[c].track_cn0, cases[c].track_ms, cases[c].pll_hz, cases[c].handoff_hz, seed);
    }
    std::printf("%d passed, %d failed\n", passes, failures);
    return failures == 0 ? 0 : 1;
  }

  // Forty-channel lock study: pull-in level, tracking level, seed
  if (argc > 3 && std::string(argv[1]) == "study") {
    std::setvbuf(stdout, nullptr, _IOLBF, 0);
    tb::CommonPlan common = tb::common_plan();
    Run::overrides(common);
    accuracy_study(std::atof(argv[2]), std::atof(argv[3]), argc > 4 ? std::strtoull(argv[4], nullptr, 0) : 1, common, 4);
    std::printf("%d passed, %d failed\n", passes, failures);
    return failures == 0 ? 0 : 1;
  }

  // Reported against set C/N0 for both signals and every prompt replica: level, seed
  if (argc > 2 && std::string(argv[1]) == "scale") {
    std::setvbuf(stdout, nullptr, _IOLBF, 0);
    scale_study(std::atof(argv[2]), argc > 3 ? std::strtoull(argv[3], nullptr, 0) : 1);
    return finish(std::string("loop_scale_") + argv[2]);
  }

  // Loss of lock: signal (galileo or l1c), event (removed or slip), seed
  if (argc > 3 && std::string(argv[1]) == "loss") {
    std::setvbuf(stdout, nullptr, _IOLBF, 0);
    const bool galileo = std::string(argv[2]) != "l1c";
    const bool slip = std::string(argv[3]) == "slip";
    const double bound = std::getenv("LOOP_LOSS_BOUND") ? std::atof(std::getenv("LOOP_LOSS_BOUND")) : kLossBoundMs;
    loss_study(galileo, slip, bound, argc > 4 ? std::strtoull(argv[4], nullptr, 0) : 1);
    std::printf("%d passed, %d failed\n", passes, failures);
    return failures == 0 ? 0 : 1;
  }

  // Pull-in from the errors of an acquisition handoff: chips, Hz, seed, and l1c for the L1C pilot
  if (argc > 3 && std::string(argv[1]) == "handoff") {
    const double chips = std::atof(argv[2]);
    const double hz = std::atof(argv[3]);
    const uint64_t seed = argc > 4 ? std::strtoull(argv[4], nullptr, 0) : 1;
    const bool l1c = argc > 5 && std::string(argv[5]) == "l1c";
    std::setvbuf(stdout, nullptr, _IOLBF, 0);
    run_to_lock(l1c ? tb::SignalKind::kGpsL1c : tb::SignalKind::kGalileoE1, 45, chips, hz, seed);
    std::printf("%d passed, %d failed\n", passes, failures);
    return failures == 0 ? 0 : 1;
  }

  const uint64_t seed = argc > 1 ? std::strtoull(argv[1], nullptr, 0) : 1;
  const char *only = std::getenv("LOOP_ONLY");
  const int pick = only ? std::atoi(only) : -1;
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  struct LockCase {
    const char *part;
    tb::SignalKind kind;
    double cn0;
    double code_error;
    double doppler_error;
  };
  const LockCase lock_cases[] = {
      {"galileo_45", tb::SignalKind::kGalileoE1, 45, 0.02, 5},
      {"l1c_45", tb::SignalKind::kGpsL1c, 45, -0.02, -5},
      {"galileo_35", tb::SignalKind::kGalileoE1, 35, 0.02, 5},
  };

  // Run each case as a part of its own
  for (int k = 0; k < static_cast<int>(std::size(lock_cases)); ++k) {
    if (pick >= 0 && pick != k) continue;
    const LockCase &c = lock_cases[k];
    const int failures_before = failures;
    run_to_lock(c.kind, c.cn0, c.code_error, c.doppler_error, seed);
    report_part(c.part, failures_before);
  }
  return finish("loop_selftest");
}
