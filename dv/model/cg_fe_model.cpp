// Sample front-end model

#include "cg_fe_model.h"

#include <algorithm>
#include <cmath>
#include <cstdlib>

namespace cg {

namespace {

enum FeReg : uint32_t {
  kRegFeCtrl = 0x200,
  kRegFeGain = 0x208,
  kRegFeStage = 0x20C,
  kRegFeCommit = 0x210,
  kRegFeApply = 0x214,
  kRegFeApplied = 0x218,
  kRegFeSample = 0x21C,
  kRegDcCtrl = 0x220,
  kRegDcI = 0x224,
  kRegDcQ = 0x228,
  kRegBlankCtrl = 0x230,
  kRegBlankAuto = 0x234,
  kRegBlankCount = 0x238,
  kRegBlankThresh = 0x23C,
  kRegBlankWindow = 0x240,
  kRegAgcCtrl = 0x250,
  kRegAgcTarget = 0x254,
  kRegAgcHigh = 0x258,
  kRegAgcLow = 0x25C,
  kRegAgcWindows = 0x260,
  kRegReqClips = 0x264,
  kRegNotchSep = 0x270,
  kRegNotchBase = 0x280,
  kRegNotchEnd = 0x2C0,
};

enum NotchReg : uint32_t {
  kNotchCtrl = 0x00,
  kNotchInit = 0x04,
  kNotchDet = 0x08,
  kNotchZ = 0x0C,
  kNotchPower = 0x10,
  kNotchStatus = 0x14,
};

// Bits each staged register keeps
constexpr uint32_t kStageMask = 0x00000F7F;
constexpr uint32_t kDcCtrlMask = 0x0000000F;
constexpr uint32_t kBlankCtrlMask = 0x00FF0FFF;
constexpr uint32_t kBlankAutoMask = 0xFFFF00FF;
constexpr uint32_t kAgcCtrlMask = 0x00FFFF1F;
constexpr uint32_t kAgcTargetMask = 0x0000FFFF;
constexpr uint32_t kNotchSepMask = 0x0000FFFF;
constexpr uint32_t kNotchCtrlMask = 0x0F1FFF03;

constexpr int64_t kUnitScale = 16;

constexpr double kTwoPi = 6.283185307179586476925286766559;
constexpr double kSampleRateHz = 40.92e6;

int64_t sat(int64_t v, int bits) {
  const int64_t high = (int64_t(1) << (bits - 1)) - 1;
  return std::clamp(v, -high - 1, high);
}

int64_t rnd(int64_t v, int shift) { return (v + (int64_t(1) << (shift - 1))) >> shift; }

int32_t sign16(uint32_t v) { return static_cast<int16_t>(v & 0xFFFF); }

uint32_t saturating_increment(uint32_t v) { return v == 0xFFFFFFFFu ? v : v + 1; }

int notch_mode(const FeSettings &s, int n) { return (s.stage >> (8 + 2 * n)) & 3; }

}  // namespace

double notch_frequency(int32_t zsr, int32_t zsi) {
  return std::atan2(static_cast<double>(zsi), static_cast<double>(zsr)) / kTwoPi * kSampleRateHz;
}

void FrontEndModel::reset() { *this = FrontEndModel(); }

bool FrontEndModel::owns(uint32_t addr) {
  if (addr >= kRegNotchBase && addr < kRegNotchEnd) return (addr & 0x1F) <= kNotchStatus && (addr & 3) == 0;
  switch (addr) {
    case kRegFeCtrl:
    case kRegFeGain:
    case kRegFeStage:
    case kRegFeCommit:
    case kRegFeApply:
    case kRegFeApplied:
    case kRegFeSample:
    case kRegDcCtrl:
    case kRegDcI:
    case kRegDcQ:
    case kRegBlankCtrl:
    case kRegBlankAuto:
    case kRegBlankCount:
    case kRegBlankThresh:
    case kRegBlankWindow:
    case kRegAgcCtrl:
    case kRegAgcTarget:
    case kRegAgcHigh:
    case kRegAgcLow:
    case kRegAgcWindows:
    case kRegReqClips:
    case kRegNotchSep:
      return true;
    default:
      return false;
  }
}

bool FrontEndModel::write(uint32_t addr, uint32_t data) {
  // Staged registers refuse writes while a commit is pending
  auto staged = [&](uint32_t &field, uint32_t mask) {
    if (pending_) return false;
    field = data & mask;
    return true;
  };

  if (addr >= kRegNotchBase && addr < kRegNotchEnd) {
    const int n = static_cast<int>((addr - kRegNotchBase) / 0x20);
    switch (addr & 0x1F) {
      case kNotchCtrl:
        return staged(staged_.notch_ctrl[n], kNotchCtrlMask);
      case kNotchInit:
        return staged(staged_.notch_init[n], 0xFFFFFFFF);
      case kNotchDet:
        return staged(staged_.notch_det[n], 0xFFFFFFFF);
      case kNotchZ:
      case kNotchPower:
      case kNotchStatus:
        return true;
      default:
        return false;
    }
  }

  switch (addr) {
    case kRegFeCtrl:
      scale_ = static_cast<uint8_t>(data);
      return true;
    case kRegFeGain:
      gain_ = data & 63;
      return true;
    case kRegFeStage:
      return staged(staged_.stage, kStageMask);
    case kRegFeCommit:
      if (data & 2) {
        pending_ = false;
        return true;
      }
      if (pending_) return false;
      pending_ = true;
      pending_timed_ = (data & 1) || immediate_known_;
      pending_at_ = (data & 1) ? apply_ : immediate_at_;
      immediate_known_ = false;
      return true;
    case kRegFeApply:
      if (pending_) return false;
      apply_ = data;
      return true;
    case kRegDcCtrl:
      return staged(staged_.dc_ctrl, kDcCtrlMask);
    case kRegBlankCtrl:
      return staged(staged_.blank_ctrl, kBlankCtrlMask);
    case kRegBlankAuto:
      return staged(staged_.blank_auto, kBlankAutoMask);
    case kRegBlankCount:
      blank_count_ = 0;
      return true;
    case kRegAgcCtrl:
      return staged(staged_.agc_ctrl, kAgcCtrlMask);
    case kRegAgcTarget:
      return staged(staged_.agc_target, kAgcTargetMask);
    case kRegReqClips:
      clips_ = 0;
      return true;
    case kRegNotchSep:
      return staged(staged_.notch_sep, kNotchSepMask);
    case kRegFeApplied:
    case kRegFeSample:
    case kRegDcI:
    case kRegDcQ:
    case kRegBlankThresh:
    case kRegBlankWindow:
    case kRegAgcHigh:
    case kRegAgcLow:
    case kRegAgcWindows:
      return true;
    default:
      return false;
  }
}

bool FrontEndModel::read(uint32_t addr, uint32_t &data) const {
  data = 0;
  if (addr >= kRegNotchBase && addr < kRegNotchEnd) {
    const int n = static_cast<int>((addr - kRegNotchBase) / 0x20);
    const NotchState &notch = notches_.notch(n);
    const int mode = notch_mode(active_, n);
    switch (addr & 0x1F) {
      case kNotchCtrl:
        data = staged_.notch_ctrl[n];
        return true;
      case kNotchInit:
        data = staged_.notch_init[n];
        return true;
      case kNotchDet:
        data = staged_.notch_det[n];
        return true;
      case kNotchZ:
        data = (static_cast<uint32_t>(notch.zsr()) & 0xFFFF) | (static_cast<uint32_t>(notch.zsi()) << 16);
        return true;
      case kNotchPower:
        data = notch.pow;
        return true;
      case kNotchStatus:
        data = static_cast<uint32_t>(notch.locked) |
               (static_cast<uint32_t>(mode == 1 || (mode == 2 && notch.locked)) << 1);
        return true;
      default:
        return false;
    }
  }

  switch (addr) {
    case kRegFeCtrl:
      data = scale_;
      return true;
    case kRegFeGain:
      data = gain_;
      return true;
    case kRegFeStage:
      data = staged_.stage;
      return true;
    case kRegFeCommit:
      return true;
    case kRegFeApply:
      data = apply_;
      return true;
    case kRegFeApplied:
      data = applied_;
      return true;
    case kRegFeSample:
      data = static_cast<uint32_t>(index_);
      return true;
    case kRegDcCtrl:
      data = staged_.dc_ctrl;
      return true;
    case kRegDcI:
      data = static_cast<uint32_t>(dc_[0]);
      return true;
    case kRegDcQ:
      data = static_cast<uint32_t>(dc_[1]);
      return true;
    case kRegBlankCtrl:
      data = staged_.blank_ctrl;
      return true;
    case kRegBlankAuto:
      data = staged_.blank_auto;
      return true;
    case kRegBlankCount:
      data = blank_count_;
      return true;
    case kRegBlankThresh:
      data = threshold_in_force();
      return true;
    case kRegBlankWindow:
      data = blank_window_;
      return true;
    case kRegAgcCtrl:
      data = staged_.agc_ctrl;
      return true;
    case kRegAgcTarget:
      data = staged_.agc_target;
      return true;
    case kRegAgcHigh:
      data = agc_high_;
      return true;
    case kRegAgcLow:
      data = agc_low_;
      return true;
    case kRegAgcWindows:
      data = agc_windows_;
      return true;
    case kRegReqClips:
      data = clips_;
      return true;
    case kRegNotchSep:
      data = staged_.notch_sep;
      return true;
    default:
      return false;
  }
}

uint32_t FrontEndModel::status_bits() const {
  return (static_cast<uint32_t>(notches_.notch(0).locked) << 1) |
         (static_cast<uint32_t>(notches_.notch(1).locked) << 2) |
         (static_cast<uint32_t>(pending_) << 3);
}

int FrontEndModel::window_exponent() const {
  const int w = static_cast<int>(active_.agc_ctrl & 0x1F);
  return std::clamp(w, 8, 24);
}

uint32_t FrontEndModel::threshold_in_force() const {
  if ((active_.stage & kStageBlankAuto) && auto_valid_) return auto_threshold_;
  return active_.blank_ctrl & 0xFFF;
}

// Commit and notch starts

void FrontEndModel::take_commit() {
  const FeSettings old = active_;
  active_ = staged_;
  applied_ = static_cast<uint32_t>(index_);
  pending_ = false;

  // A commit starts a fresh AGC window
  window_samples_ = 0;
  window_high_ = 0;
  window_low_ = 0;
  window_blanked_ = 0;
  window_magnitude_ = 0;
  window_passed_ = 0;
  window_nonzero_ = 0;
  auto_valid_ = false;

  for (int n = 0; n < 2; ++n) {
    if (notch_mode(old, n) == 0 && notch_mode(active_, n) != 0) notches_.start(n, active_.notch_init[n], irq_);
  }
}

// Notches

void NotchPair::start(int n, uint32_t init, uint32_t &irq) {
  NotchState &notch = notch_[n];
  if (notch.locked) irq |= kIrqNotchLock;
  notch = NotchState();
  notch.zr = sign16(init) * 1024;
  notch.zi = sign16(init >> 16) * 1024;
}

void NotchPair::stage(const FeSettings &settings, int n, int32_t &xr, int32_t &xi, int32_t &er_out, int32_t &ei_out,
                      uint32_t &irq) {
  NotchState &s = notch_[n];
  const int mode = notch_mode(settings, n);
  applied_[n] = false;
  if (mode == 0) return;

  const uint32_t ctrl = settings.notch_ctrl[n];
  const int64_t a = (ctrl >> 8) & 0xFF;
  const int mu = static_cast<int>((ctrl >> 16) & 0x1F);
  const int ps = static_cast<int>((ctrl >> 24) & 0xF);
  const bool applied = mode == 1 || (mode == 2 && s.locked);

  const int64_t zsr = s.zsr();
  const int64_t zsi = s.zsi();
  const int64_t pr = sat(rnd(zsr * s.f1r - zsi * s.f1i, 14), 17);
  const int64_t pi = sat(rnd(zsr * s.f1i + zsi * s.f1r, 14), 17);
  const int64_t fr = sat(xr + ((a * pr + 128) >> 8), 16);
  const int64_t fi = sat(xi + ((a * pi + 128) >> 8), 16);
  const int64_t er = sat(fr - pr, 16);
  const int64_t ei = sat(fi - pi, 16);

  // Notch 1 steps on the cascade error while notch 2 has cleaned it
  int64_t gr = 0;
  int64_t gi = 0;
  if (s.v2) {
    gr = int64_t(s.c2r) * s.f3r + int64_t(s.c2i) * s.f3i;
    gi = int64_t(s.c2i) * s.f3r - int64_t(s.c2r) * s.f3i;
  } else {
    gr = int64_t(s.e1r) * s.f2r + int64_t(s.e1i) * s.f2i;
    gi = int64_t(s.e1i) * s.f2r - int64_t(s.e1r) * s.f2i;
  }
  s.zr = static_cast<int32_t>(sat(s.zr + (gr >> mu), 26));
  s.zi = static_cast<int32_t>(sat(s.zi + (gi >> mu), 26));
  const int64_t q = int64_t(s.f1r) * s.f1r + int64_t(s.f1i) * s.f1i;
  s.pow = static_cast<uint32_t>(int64_t(s.pow) + ((q - int64_t(s.pow)) >> ps));
  s.f3r = s.f2r;
  s.f3i = s.f2i;
  s.c2r = s.c1r;
  s.c2i = s.c1i;
  s.v2 = s.v1;
  s.f2r = s.f1r;
  s.f2i = s.f1i;
  s.f1r = static_cast<int32_t>(fr);
  s.f1i = static_cast<int32_t>(fi);
  s.e1r = static_cast<int32_t>(er);
  s.e1i = static_cast<int32_t>(ei);

  // Lock with a factor of two of hysteresis
  const uint32_t threshold = settings.notch_det[n];
  const bool was = s.locked;
  if (s.pow > threshold) {
    s.locked = true;
  } else if (s.pow < (threshold >> 1)) {
    s.locked = false;
  }
  if (s.locked != was) irq |= kIrqNotchLock;

  applied_[n] = applied;
  er_out = static_cast<int32_t>(er);
  ei_out = static_cast<int32_t>(ei);
  if (applied) {
    xr = static_cast<int32_t>(sat(er, 12));
    xi = static_cast<int32_t>(sat(ei, 12));
  }
}

void NotchPair::step(const FeSettings &settings, int32_t &i, int32_t &q, uint32_t &irq) {
  int32_t er = 0;
  int32_t ei = 0;
  stage(settings, 0, i, q, er, ei, irq);
  first_i_ = i;
  first_q_ = q;
  stage(settings, 1, i, q, er, ei, irq);

  // Hand the error of notch 2 back to notch 1; both hold while notch 1 is off
  const bool first_on = notch_mode(settings, 0) != 0;
  const bool second_on = notch_mode(settings, 1) != 0;
  NotchState &one = notch_[0];
  if (first_on) {
    one.v1 = applied_[0] && second_on;
    if (second_on) {
      one.c1r = er;
      one.c1i = ei;
    }
  }

  // Keep notch 2 off the interferer of notch 1
  const NotchState &two = notch_[1];
  const int64_t sep = settings.notch_sep & 0xFFFF;
  if (first_on && second_on && one.locked && two.locked && std::llabs(int64_t(one.zsr()) - two.zsr()) < sep &&
      std::llabs(int64_t(one.zsi()) - two.zsi()) < sep) {
    start(1, settings.notch_init[1], irq);
  }
}

// Stages

int32_t FrontEndModel::dc_stage(int rail, int32_t x) {
  const int k = std::max(1, static_cast<int>(active_.dc_ctrl & 0xF));
  int32_t &d = dc_[rail];
  const int64_t y = sat(int64_t(x) - rnd(d, 8), 12);
  d = static_cast<int32_t>(sat(int64_t(d) + rnd((int64_t(x) << 8) - d, k), 20));
  return static_cast<int32_t>(y);
}

int8_t FrontEndModel::requantize_rail(int32_t x, bool &clipped) const {
  const bool bypass = active_.stage & kStageReqBypass;
  const int64_t u = int64_t(x) * (bypass ? kUnitScale : scale_);
  int64_t v = 0;
  if (bypass || (active_.stage & kStageRoundSym)) {
    const int64_t magnitude = (std::llabs(u) + 2048) >> 12;
    v = u < 0 ? -magnitude : magnitude;
  } else {
    v = (u + 2048) >> 12;
  }
  if (v < -7 || v > 7) clipped = true;
  return static_cast<int8_t>(std::clamp<int64_t>(v, -7, 7));
}

void FrontEndModel::end_window() {
  const int w = window_exponent();
  agc_high_ = window_high_;
  agc_low_ = window_low_;
  blank_window_ = window_blanked_;
  ++agc_windows_;

  // Step the gain word once
  if ((active_.stage & kStageAgc) && !(active_.stage & kStageAgcFreeze)) {
    const uint32_t target_high = (active_.agc_target & 0xFF) << (w - 8);
    const uint32_t target_low = ((active_.agc_target >> 8) & 0xFF) << (w - 8);
    if (window_high_ > target_high) {
      if (gain_ > 0) --gain_;
    } else if (window_low_ > target_low) {
      if (gain_ < 63) ++gain_;
    }
  }

  // Automatic blanker threshold from the passed samples above 0, or twice
  // the one in force when the window blanked more than half or passed none
  // above 0
  const uint64_t factor = active_.blank_auto & 0xFF;
  const uint64_t samples = uint64_t(1) << w;
  uint64_t next = 0;
  if (2 * window_passed_ >= samples && window_nonzero_ > 0) {
    next = ((window_magnitude_ / window_nonzero_) * factor) >> 2;
  } else {
    next = 2 * uint64_t(threshold_in_force()) + 1;
  }
  auto_threshold_ = static_cast<uint32_t>(std::min<uint64_t>(4095, next));
  if (active_.stage & kStageBlankAuto) auto_valid_ = true;
  if (window_blanked_ > (active_.blank_auto >> 16)) irq_ |= kIrqBlankRate;

  window_samples_ = 0;
  window_high_ = 0;
  window_low_ = 0;
  window_blanked_ = 0;
  window_magnitude_ = 0;
  window_passed_ = 0;
  window_nonzero_ = 0;
}

void FrontEndModel::step(int8_t adc_i, int8_t adc_q) {
  if (pending_ && (!pending_timed_ || static_cast<uint32_t>(index_) == pending_at_)) take_commit();
  const uint32_t stage = active_.stage;
  Taps &t = taps_;
  int32_t i = 16 * adc_i;
  int32_t q = 16 * adc_q;
  t.in_i = i;
  t.in_q = q;

  // Remove DC
  if (stage & kStageDc) {
    i = dc_stage(0, i);
    q = dc_stage(1, q);
  }
  t.dc_i = i;
  t.dc_q = q;

  // Blank pulses
  t.blanked = false;
  if (stage & kStageBlank) {
    const uint32_t m = static_cast<uint32_t>(std::max(std::abs(i), std::abs(q)));
    if (m > threshold_in_force()) {
      t.blanked = true;
      hold_ = (active_.blank_ctrl >> 16) & 0xFF;
    } else if (hold_ > 0) {
      t.blanked = true;
      --hold_;
    }
  } else {
    hold_ = 0;
  }
  if (t.blanked) {
    i = 0;
    q = 0;
    blank_count_ = saturating_increment(blank_count_);
    ++window_blanked_;
  } else {
    const uint64_t m = static_cast<uint64_t>(std::max(std::abs(i), std::abs(q)));
    window_magnitude_ += m;
    ++window_passed_;
    window_nonzero_ += m > 0;
  }
  t.blank_i = i;
  t.blank_q = q;

  // Notch 1, then notch 2 on its output
  notches_.step(active_, i, q, irq_);
  t.n1_i = notches_.first_i();
  t.n1_q = notches_.first_q();
  t.n2_i = i;
  t.n2_q = q;
  t.applied = {notches_.applied(0), notches_.applied(1)};

  // Gather the AGC statistics on the scaled requantizer input
  const bool bypass = stage & kStageReqBypass;
  const int64_t scale = bypass ? kUnitScale : scale_;
  const int64_t level = std::max(std::llabs(int64_t(i) * scale), std::llabs(int64_t(q) * scale)) >> 8;
  const int64_t low = (active_.agc_ctrl >> 8) & 0xFF;
  const int64_t high = (active_.agc_ctrl >> 16) & 0xFF;
  if (level > high) ++window_high_;
  if (level < low) ++window_low_;

  // Requantize
  t.clipped = false;
  out_i_ = requantize_rail(i, t.clipped);
  out_q_ = requantize_rail(q, t.clipped);
  if (t.clipped && !bypass) clips_ = saturating_increment(clips_);

  if (++window_samples_ == (uint64_t(1) << window_exponent())) end_window();
  ++index_;
}

// Double-precision twin

void FrontEndTwin::configure(const FeSettings &s) {
  dc_on_ = s.stage & kStageDc;
  const int k = std::max(1, static_cast<int>(s.dc_ctrl & 0xF));
  dc_gain_ = std::ldexp(1.0, -k);
  for (int n = 0; n < 2; ++n) {
    Notch &notch = notch_[n];
    const uint32_t ctrl = s.notch_ctrl[n];
    const bool was_on = notch.on;
    notch.on = ((s.stage >> (8 + 2 * n)) & 3) != 0;
    notch.a = static_cast<double>((ctrl >> 8) & 0xFF) / 256.0;
    notch.step = std::ldexp(1.0, -static_cast<int>((ctrl >> 16) & 0x1F) - 24);
    if (notch.on && !was_on) {
      notch.z = {std::ldexp(sign16(s.notch_init[n]), -14), std::ldexp(sign16(s.notch_init[n] >> 16), -14)};
      notch.f1 = notch.f2 = notch.e1 = notch.f3 = notch.c1 = notch.c2 = {};
      notch.v1 = notch.v2 = false;
    }
  }
}

std::complex<double> FrontEndTwin::notch_step(Notch &notch, std::complex<double> x, bool cascade) {
  const std::complex<double> p = notch.z * notch.f1;
  const std::complex<double> f = x + notch.a * p;
  const std::complex<double> e = f - p;
  if (cascade && notch.v2) {
    notch.z += notch.step * notch.c2 * std::conj(notch.f3);
  } else {
    notch.z += notch.step * notch.e1 * std::conj(notch.f2);
  }
  notch.f3 = notch.f2;
  notch.c2 = notch.c1;
  notch.v2 = notch.v1;
  notch.f2 = notch.f1;
  notch.f1 = f;
  notch.e1 = e;
  return e;
}

std::complex<double> FrontEndTwin::step(std::complex<double> x) {
  if (dc_on_) {
    const std::complex<double> y = x - dc_;
    dc_ += dc_gain_ * (x - dc_);
    x = y;
  }
  // The twin applies a notch from its start, so notch 1 takes the cascade
  // error whenever notch 2 runs
  Notch &one = notch_[0];
  Notch &two = notch_[1];
  if (one.on) x = notch_step(one, x, true);
  if (two.on) {
    x = notch_step(two, x, false);
    if (one.on) one.c1 = x;
  }
  if (one.on) one.v1 = two.on;
  return x;
}

}  // namespace cg
