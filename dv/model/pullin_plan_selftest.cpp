// Pull-in trial plan on the model alone

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>
#include <utility>
#include <vector>

#include "cg_loop_model.h"
#include "cg_model.h"
#include "loop_plan.h"
#include "synth.h"

namespace {

constexpr uint64_t kSamplesPerMs = 40920;
constexpr uint64_t kApply = 6000;
constexpr uint64_t kRunLimitMs = 2000 + 8 * 10 + 60;
constexpr uint64_t kLockSpan = 50 * kSamplesPerMs;
constexpr double kTruthChips = 0.125;
constexpr double kTruthHz = 5.0;

uint32_t channel_base(int channel) { return 0x10000 + 0x1000 * (channel / 10) + 0x100 * (channel % 10); }
uint32_t code_base(int channel) { return 0x80000 + 0x10000 * (channel / 10) + 0x1000 * (channel % 10); }

const char *state_name(int state) {
  static const char *const kNames[] = {"idle", "waiting", "pull-in", "overlay sync", "lock", "reacquisition", "lost"};
  return kNames[std::min(state, 6)];
}

const char *replica_name(tb::PromptReplica replica) {
  if (replica == tb::PromptReplica::kBoc11) return "BOC(1,1)";
  return replica == tb::PromptReplica::kTm61 ? "TM61" : "combination";
}

struct Trial {
  bool galileo = true;
  int sat = 0;
  tb::PromptReplica replica = tb::PromptReplica::kBoc11;
  double code_error = 0;
  double carrier_error = 0;
  int last_state = 0;
  bool failed = false;
  uint64_t lock_sample = 0;
  bool left_lock = false;
  bool closed = false;
  double truth_chips = 0;
  double truth_hz = 0;
};

class PlanRun {
 public:
  PlanRun(double cn0, uint64_t seed) : synth_(seed), rng_(seed * 31 + 7) {
    model_.attach_loops(&loops_);
    tb::CommonPlan common;
    for (const tb::RegWrite &w : tb::common_writes(common)) write(w.first, w.second);
    add_satellites(cn0);
    plan_trials();
    for (int channel = 0; channel < cg::kNumChannels; ++channel) start(channel);
  }

  // Run until every channel has failed or had 50 ms of lock
  uint64_t run() {
    const uint64_t limit = kApply + kRunLimitMs * kSamplesPerMs;
    uint64_t n = 0;
    for (; n < limit; ++n) {
      int8_t i = 0;
      int8_t q = 0;
      synth_.next(i, q);
      model_.strobe(i, q);
      if (n % 64 == 0 && follow(n) == cg::kNumChannels) break;
    }
    return n;
  }

  const std::vector<Trial> &trials() const { return trials_; }

 private:
  void write(uint32_t addr, uint32_t data) {
    if (!model_.write(addr, data)) std::printf("write 0x%05x refused\n", addr);
  }

  void add_satellites(double cn0) {
    std::uniform_real_distribution<double> unit(0.0, 1.0);
    for (int k = 0; k < 8; ++k) {
      const bool galileo = k < 4;
      const int sat = synth_.add_satellite(galileo ? tb::SignalKind::kGalileoE1 : tb::SignalKind::kGpsL1c,
                                           galileo ? 4 : 10, galileo ? 25 : 1800);
      tb::Satellite &s = synth_.sat(sat);
      s.cn0_dbhz = cn0;
      s.doppler_hz = -4000.0 + 8000.0 * unit(rng_);
      s.carrier_phase_cycles = unit(rng_);
      s.first_period = 1000 + static_cast<uint32_t>(rng_() % 100000);
      s.code_phase_chips = 0.3 - s.code_rate() * static_cast<double>(kApply) / tb::kSampleRate;
      sats_.push_back(sat);
    }
  }

  // Corners for each replica, then seeded points inside, as the top-level trials
  void plan_trials() {
    static const tb::PromptReplica kReplicas[] = {tb::PromptReplica::kBoc11, tb::PromptReplica::kTm61,
                                                  tb::PromptReplica::kCombined};
    static const double kCorners[4][2] = {{1, 1}, {1, -1}, {-1, 1}, {-1, -1}};
    std::uniform_real_distribution<double> unit(-1.0, 1.0);
    trials_.resize(cg::kNumChannels);
    for (int channel = 0; channel < cg::kNumChannels; ++channel) {
      Trial &t = trials_[channel];
      t.galileo = channel < 20;
      const int j = channel % 20;
      t.sat = sats_[(t.galileo ? 0 : 4) + j % 4];
      if (j < 12) {
        t.replica = kReplicas[j / 4];
        t.code_error = 0.25 * kCorners[j % 4][0];
        t.carrier_error = 125.0 * kCorners[j % 4][1];
      } else {
        t.replica = kReplicas[(j - 12) % 3];
        t.code_error = 0.25 * unit(rng_);
        t.carrier_error = 125.0 * unit(rng_);
      }
    }
  }

  // Load code, settings and loops, and hand off with the trial's errors
  void start(int channel) {
    const Trial &t = trials_[channel];
    const tb::Satellite &s = synth_.sat(t.sat);
    tb::LoopPlan plan = tb::loop_plan(s.code_ms, t.galileo ? 4 : 10, false, tb::kTrackPllHz, tb::kTrackDllHz,
                                      tb::kAcqPullIn);
    const uint8_t code = t.replica == tb::PromptReplica::kTm61 ? cg::kCodeTm61 : cg::kCodeDot;
    plan.tlp_mode = cg::tlp_mode(code, t.replica == tb::PromptReplica::kCombined, cg::kCarrierPll, false, true, true);
    plan.channel.cn0_offset = tb::cn0_offset(t.galileo, t.replica);
    for (const auto &[offset, bits] : {std::pair{0x000u, &s.pilot_code}, {0x800u, &s.data_code}, {0xE00u, &s.overlay}}) {
      const std::vector<uint32_t> words = tb::Synth::pack(*bits);
      for (size_t w = 0; w < words.size(); ++w) write(code_base(channel) + offset + 4 * static_cast<uint32_t>(w), words[w]);
    }

    // Settings of the replica
    cg::Settings st;
    st.b6_invert = t.galileo;
    st.code_ms = static_cast<uint8_t>(s.code_ms);
    st.overlay_len = static_cast<uint16_t>(s.overlay.size());
    st.mask = tb::kTmbocMask;
    st.off_ve = -32;
    st.off_e = -16;
    st.off_l = 16;
    st.off_vl = 32;
    st.off_e6 = -6;
    st.off_l6 = 6;
    st.rho = 0x4000;
    st.beta = 0x1000;
    if (t.replica == tb::PromptReplica::kCombined) {
      tb::combined_weights(t.galileo, st.rho, st.beta);
      st.off_e6 = st.off_e;
      st.off_l6 = st.off_l;
    }
    st.tlp_mode = plan.tlp_mode;
    const uint32_t b = channel_base(channel);
    write(b + 0x00, (st.pilot_sel & 3u) | (st.b6_invert ? 8u : 0) | (uint32_t{st.code_ms} << 4) |
                        (uint32_t{st.overlay_len} << 8));
    write(b + 0x04, static_cast<uint32_t>(st.mask));
    write(b + 0x08, static_cast<uint32_t>(st.mask >> 32) & 1);
    write(b + 0x0C, static_cast<uint8_t>(st.off_ve) | static_cast<uint32_t>(static_cast<uint8_t>(st.off_e)) << 8 |
                        static_cast<uint32_t>(static_cast<uint8_t>(st.off_l)) << 16 |
                        static_cast<uint32_t>(static_cast<uint8_t>(st.off_vl)) << 24);
    write(b + 0x10, static_cast<uint8_t>(st.off_e6) | static_cast<uint32_t>(static_cast<uint8_t>(st.off_l6)) << 8);
    write(b + 0x14, static_cast<uint16_t>(st.rho) | static_cast<uint32_t>(static_cast<uint16_t>(st.beta)) << 16);
    write(b + 0x18, st.tlp_mode);
    write(b + 0x1C, 1);
    for (const tb::RegWrite &w : tb::loop_writes(channel, plan)) write(w.first, w.second);

    // Handoff words of a search result with the trial's errors
    tb::HandoffPosition p = synth_.position_at(t.sat, kApply);
    const double chips = p.ms_in_code * 1023.0 + p.chip_in_ms + std::ldexp(p.code_frac, -32) + t.code_error;
    const double whole = std::floor(chips);
    const double hz = s.doppler_hz + t.carrier_error;
    p.code_frac = static_cast<uint32_t>(std::ldexp(chips - whole, 32));
    p.ms_in_code = static_cast<uint8_t>(static_cast<int>(whole) / 1023);
    p.chip_in_ms = static_cast<uint16_t>(static_cast<int>(whole) % 1023);
    p.carr_freq = static_cast<int32_t>(std::llround(std::ldexp(hz / tb::kSampleRate, 32)));
    p.code_freq = static_cast<uint32_t>(
        std::llround(std::ldexp(tb::kChipRate * (1.0 + hz / tb::kCarrierL1) / tb::kSampleRate, 32)));
    write(b + 0x20, static_cast<uint32_t>(kApply));
    write(b + 0x24, static_cast<uint32_t>(p.carr_freq));
    write(b + 0x28, p.code_freq);
    write(b + 0x2C, 0);
    write(b + 0x30, p.code_frac);
    write(b + 0x34, p.chip_in_ms | (uint32_t{p.ms_in_code} << 10));
    write(b + 0x3C, p.overlay_index);
    write(b + 0x40, p.period);
    write(b + 0x44, 1u);
    write(b + 0x48, 1);
  }

  // Follow every channel after sample n; returns the channels that are done
  int follow(uint64_t n) {
    int done = 0;
    for (int channel = 0; channel < cg::kNumChannels; ++channel) {
      Trial &t = trials_[channel];
      const cg::SlotState &slot = model_.slot(channel);
      if (slot.state != t.last_state) {
        std::printf("  %7.1f ms: channel %2d %s\n", (static_cast<double>(n) - kApply) / kSamplesPerMs, channel,
                    state_name(slot.state));
        t.last_state = slot.state;
        if (t.lock_sample == 0 && slot.state >= cg::kStateReacquire) t.failed = true;
      }
      if (t.lock_sample == 0 && slot.state == cg::kStateLock && !slot.update_pending) t.lock_sample = n;
      if (t.lock_sample != 0 && !t.closed && slot.state != cg::kStateLock) t.left_lock = true;
      if (t.lock_sample != 0 && !t.closed && n >= t.lock_sample + kLockSpan) close(t, slot, n);
      done += t.failed || t.closed;
    }
    return done;
  }

  // Code and carrier frequency against the truth
  void close(Trial &t, const cg::SlotState &slot, uint64_t n) {
    t.closed = true;
    const tb::HandoffPosition truth = synth_.position_at(t.sat, n + 1);
    const double length = 1023.0 * slot.active_set.code_ms;
    double d = (slot.chip + std::ldexp(slot.code_frac, -32)) -
               (truth.ms_in_code * 1023.0 + truth.chip_in_ms + std::ldexp(truth.code_frac, -32));
    d -= length * std::round(d / length);
    t.truth_chips = d;
    t.truth_hz = std::ldexp(static_cast<double>(slot.carr_freq) - truth.carr_freq, -32) * tb::kSampleRate;
  }

  cg::Model model_;
  cg::LoopModel loops_;
  tb::Synth synth_;
  std::mt19937_64 rng_;
  std::vector<int> sats_;
  std::vector<Trial> trials_;
};

}  // namespace

int main(int argc, char **argv) {
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  if (argc < 2) {
    std::printf("usage: pullin_plan_selftest LEVEL [SEED]\n0 passed, 1 failed\n");
    return 2;
  }
  const double cn0 = std::atof(argv[1]);
  const uint64_t seed = argc > 2 ? std::strtoull(argv[2], nullptr, 0) : 1;
  std::printf("pull-in trial plan at %.0f dB-Hz on the model, seed %llu\n", cn0, static_cast<unsigned long long>(seed));

  // Run the plan
  PlanRun run(cn0, seed);
  const uint64_t end = run.run();
  std::printf("run ended %.1f ms after the handoff\n", (static_cast<double>(end) - kApply) / kSamplesPerMs);

  // Report and judge every trial
  int passed = 0;
  int failed = 0;
  for (int channel = 0; channel < cg::kNumChannels; ++channel) {
    const Trial &t = run.trials()[channel];
    const bool locked = t.lock_sample != 0 && t.closed;
    const bool on_peak = std::fabs(t.truth_chips) <= kTruthChips && std::fabs(t.truth_hz) <= kTruthHz;
    const bool pass = locked && !t.left_lock && on_peak;
    std::printf("  channel %2d, %s %-11s %+.3f chip %+6.1f Hz: %s, pull-in %.1f ms, %+.4f chip %+.2f Hz from the "
                "truth 50 ms after lock%s\n",
                channel, t.galileo ? "E1 " : "L1C", replica_name(t.replica), t.code_error, t.carrier_error,
                t.failed ? "failed" : (t.lock_sample ? "locked" : state_name(t.last_state)),
                t.lock_sample ? (static_cast<double>(t.lock_sample) - kApply) / kSamplesPerMs : -1.0, t.truth_chips,
                t.truth_hz, pass ? "" : ", FAIL");
    (pass ? passed : failed)++;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
