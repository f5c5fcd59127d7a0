// Loop settings of the closed-loop tests

#include "loop_plan.h"

#include <cmath>

namespace tb {

namespace {

constexpr double kSamplesPerMs = 40920.0;
constexpr double kChipSlope = 6.0 * 65536;  // e_c per chip of a BOC(1,1) dot product near zero

// Second-order PLL and DLL with carrier aiding, from the noise bandwidths
// and the dump period. The rate integrator stays unused, because it carries
// a rate learnt on 1 ms dumps into the longer dumps of the lock state.
cg::CoefSet gains(double pll_hz, double dll_hz, double fll_gain, double dump_ms) {
  const double t = dump_ms * 1e-3;
  const double samples = kSamplesPerMs * dump_ms;
  const double w = pll_hz / 0.53 * t;
  cg::CoefSet c{};
  c[cg::kCoefP] = gain_word(1.414 * w);
  c[cg::kCoefF] = gain_word(w * w / samples);
  c[cg::kCoefR] = gain_word(0);
  c[cg::kCoefFf] = gain_word(fll_gain / samples);
  c[cg::kCoefFr] = gain_word(0);
  const double k1 = 4.0 * dll_hz * t;
  const double chips_per_word = samples / 4294967296.0;
  c[cg::kCoefCp] = gain_word(k1 / (kChipSlope * chips_per_word));
  c[cg::kCoefCi] = gain_word(k1 * k1 / 2 / (kChipSlope * chips_per_word));
  return c;
}

uint32_t coef_data(cg::CoefWord w) {
  return static_cast<uint16_t>(w.mantissa) | (static_cast<uint32_t>(w.shift) << 16);
}

}  // namespace

cg::CoefWord gain_word(double gain) {
  cg::CoefWord w;
  if (gain == 0) return w;
  int shift = 0;
  while (shift < 63 && std::fabs(std::ldexp(gain, shift + 1)) < 32767.0) ++shift;
  w.shift = static_cast<uint8_t>(shift);
  w.mantissa = static_cast<int16_t>(std::lround(std::ldexp(gain, shift)));
  return w;
}

LoopPlan loop_plan(int code_ms, int track_ms, bool overlay_search, double track_pll_hz, double track_dll_hz,
                   const PullInGains &pull_in) {
  LoopPlan plan;
  const int design_ms = pull_in.design_ms > 0 ? pull_in.design_ms : code_ms;
  plan.pull_in = gains(pull_in.pll_hz, pull_in.dll_hz, pull_in.fll_per_ms * design_ms, design_ms);
  if (!pull_in.dll_integrator) plan.pull_in[cg::kCoefCi] = gain_word(0);
  plan.track = gains(track_pll_hz, track_dll_hz, 0.0, track_ms);
  plan.tlp_mode = cg::tlp_mode(cg::kCodeDot, false, cg::kCarrierPll, false, true, true);
  plan.channel.track_ms = static_cast<uint8_t>(track_ms);
  plan.channel.overlay_search = overlay_search;
  return plan;
}

uint8_t cn0_offset(bool galileo, PromptReplica replica) {
  // Galileo E1 pilot: half the power, CBOC with 1/11 of it in BOC(6,1); L1C
  // pilot: three quarters of the power, TMBOC with 4 of 33 chips in BOC(6,1)
  const double share_db = galileo ? 10.0 * std::log10(2.0) : 10.0 * std::log10(4.0 / 3.0);
  const double boc11 = galileo ? std::sqrt(10.0 / 11.0) : 29.0 / 33.0;
  const double boc61 = galileo ? std::sqrt(1.0 / 11.0) : 4.0 / 33.0;

  // Weigh the two replicas as the incoming components; their noise is uncorrelated
  const double kept = replica == PromptReplica::kCombined ? boc11 * boc11 + boc61 * boc61 : boc11 * boc11;
  return static_cast<uint8_t>(std::lround(32.0 * (share_db - 10.0 * std::log10(kept))));
}

void combined_weights(bool galileo, int16_t &rho, int16_t &beta) {
  rho = static_cast<int16_t>(std::lround(16384.0 * (galileo ? std::sqrt(10.0 / 11.0) : 29.0 / 33.0)));
  beta = static_cast<int16_t>(std::lround(16384.0 * (galileo ? std::sqrt(1.0 / 11.0) : 4.0 / 33.0)));
}

CommonPlan common_plan() {
  CommonPlan plan;
  cg::LockConfig &l = plan.lock;
  l.cn0_ms = 20;
  l.pli_shift = 4;
  l.pli_thresh = 16384;
  l.cn0_thresh = 30;

  cg::CtrlConfig &c = plan.ctrl;
  c.pull_qual = 20;
  c.pull_timeout = 400;
  c.ovl_confirm = 3;
  c.ovl_errors = 1;
  c.loss_ms = 40;
  c.bump_thresh = 6;
  c.reacq_len = 4;
  c.reacq_dwell = 20;
  c.pattern[0] = {0, 0};
  c.pattern[1] = {16, 0};
  c.pattern[2] = {-32, 0};
  c.pattern[3] = {16, 0};
  return plan;
}

std::vector<RegWrite> loop_writes(int channel, const LoopPlan &plan, int bank) {
  std::vector<RegWrite> w;
  for (int k = 0; k < cg::kCoefWords - 1; ++k) {
    w.emplace_back(cg::TlpModel::address(channel, bank, 0, k), coef_data(plan.pull_in[k]));
    w.emplace_back(cg::TlpModel::address(channel, bank, 1, k), coef_data(plan.track[k]));
  }
  w.emplace_back(cg::ctrl_address(channel, cg::kRegCtrlCfg), plan.channel.track_ms |
                                                                 (plan.channel.overlay_search ? 1u << 8 : 0) |
                                                                 (uint32_t{plan.channel.cn0_offset} << 16));
  return w;
}

std::vector<RegWrite> common_writes(const CommonPlan &plan) {
  const cg::LockConfig &l = plan.lock;
  const cg::CtrlConfig &c = plan.ctrl;
  std::vector<RegWrite> w = {
      {cg::kRegLockCfg, l.cn0_ms | (uint32_t{l.pli_shift} << 8) | (uint32_t{l.cn0_thresh} << 16)},
      {cg::kRegPliThresh, static_cast<uint16_t>(l.pli_thresh)},
      {cg::kRegPullCfg, c.pull_qual | (uint32_t{c.pull_timeout} << 16)},
      {cg::kRegOverlayCfg, c.ovl_confirm | (uint32_t{c.ovl_errors} << 8)},
      {cg::kRegTrackCfg, c.loss_ms | (uint32_t{c.bump_thresh} << 8)},
      {cg::kRegReacqCfg, c.reacq_len | (uint32_t{c.reacq_dwell} << 8)},
  };
  for (int p = 0; p < cg::kReacqSteps; ++p) {
    const cg::ReacqEntry &e = c.pattern[p];
    w.emplace_back(cg::kRegReacqPat + 4 * static_cast<uint32_t>(p),
                   static_cast<uint8_t>(e.step) | (static_cast<uint32_t>(e.offset) << 8));
  }
  return w;
}

}  // namespace tb
