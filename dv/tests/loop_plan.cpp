// Loop settings of the closed-loop tests

#include "loop_plan.h"

#include <cmath>

namespace tb {

namespace {

constexpr double kSamplesPerMs = 40920.0;
constexpr double kChipSlope = 6.0 * 65536;  // e_c per chip of a BOC(1,1) dot product near zero

// Third-order PLL and second-order DLL with carrier aiding, from the noise
// bandwidths and the dump period
cg::CoefSet gains(double pll_hz, double dll_hz, double fll_gain, double dump_ms) {
  const double t = dump_ms * 1e-3;
  const double samples = kSamplesPerMs * dump_ms;
  const double w = pll_hz / 0.7845 * t;
  cg::CoefSet c{};
  c[cg::kCoefP] = gain_word(2.4 * w);
  c[cg::kCoefF] = gain_word(1.1 * w * w / samples);
  c[cg::kCoefR] = gain_word(w * w * w * 65536 / samples);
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

LoopPlan loop_plan(int track_dump_ms, bool overlay_known, int sync_periods) {
  LoopPlan plan;
  plan.pull_in = gains(15.0, 2.0, 0.02, 1.0);
  plan.track = gains(8.0, 0.5, 0.0, track_dump_ms);
  plan.tlp_mode = cg::tlp_mode(cg::kCodeDot, false, cg::kCarrierPll, false, true, true);

  cg::CtrlConfig &c = plan.ctrl;
  c.pull_lock_dumps = 6;
  c.pull_max_dumps = 400;
  c.overlay_known = overlay_known;
  c.sync_periods = static_cast<uint8_t>(sync_periods);
  c.track_dump_ms = static_cast<uint8_t>(track_dump_ms);
  c.bump_thresh = 6;
  c.loss_dumps = 3;
  c.reacq_dwell = 20;
  c.reacq_count = 4;
  c.reacq[1] = {16, 0};
  c.reacq[2] = {-32, 0};
  c.reacq[3] = {16, 0};
  return plan;
}

cg::LockConfig lock_plan() {
  cg::LockConfig l;
  l.cn0_dumps = 10;
  l.pli_shift = 2;
  l.pli_thresh = 16384;
  l.cn0_thresh = 30;
  return l;
}

std::vector<RegWrite> loop_writes(int channel, const LoopPlan &plan) {
  std::vector<RegWrite> w;
  for (int k = 0; k < cg::kCoefWords - 1; ++k) {
    w.emplace_back(cg::TlpModel::address(channel, 0, 0, k), coef_data(plan.pull_in[k]));
    w.emplace_back(cg::TlpModel::address(channel, 0, 1, k), coef_data(plan.track[k]));
  }
  const cg::CtrlConfig &c = plan.ctrl;
  w.emplace_back(cg::ctrl_address(channel, cg::kRegCtrlPull), c.pull_lock_dumps | (uint32_t{c.pull_max_dumps} << 16));
  w.emplace_back(cg::ctrl_address(channel, cg::kRegCtrlSync),
                 c.sync_periods | (c.overlay_known ? 1u << 8 : 0) | (uint32_t{c.track_dump_ms} << 16));
  w.emplace_back(cg::ctrl_address(channel, cg::kRegCtrlTrack), c.bump_thresh | (uint32_t{c.loss_dumps} << 8));
  w.emplace_back(cg::ctrl_address(channel, cg::kRegCtrlReacq), c.reacq_dwell | (uint32_t{c.reacq_count} << 8));
  for (int j = 0; j < cg::kReacqSteps; ++j) {
    const uint32_t offset = cg::kRegCtrlReacqStep + 8 * static_cast<uint32_t>(j);
    w.emplace_back(cg::ctrl_address(channel, offset), static_cast<uint8_t>(c.reacq[j].code_step));
    w.emplace_back(cg::ctrl_address(channel, offset + 4), static_cast<uint32_t>(c.reacq[j].doppler));
  }
  return w;
}

std::vector<RegWrite> lock_writes(const cg::LockConfig &l) {
  return {{cg::kLockBase + cg::kRegLockCfg, l.cn0_dumps | (uint32_t{l.pli_shift} << 8) | (uint32_t{l.cn0_thresh} << 16)},
          {cg::kLockBase + cg::kRegLockPli, static_cast<uint16_t>(l.pli_thresh)}};
}

}  // namespace tb
