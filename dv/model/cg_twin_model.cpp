// Double-precision twin of the tracking loops

#include "cg_twin_model.h"

#include <algorithm>
#include <cmath>

namespace cg {

namespace {

constexpr double kWord = 4294967296.0;
constexpr int kChipsPerMs = 1023;
constexpr int kMaskLen = 33;
constexpr double kWipeAmplitude = 3.0;

// Wipeoff table of the slots
constexpr int kWipeCos[16] = {3, 2, 2, 1, -1, -2, -2, -3, -3, -2, -2, -1, 1, 2, 2, 3};
constexpr int kWipeSin[16] = {1, 2, 2, 3, 3, 2, 2, 1, -1, -2, -2, -3, -3, -2, -2, -1};

const double kPi = std::acos(-1.0);

double cycles_of(double radians) { return radians / (2 * kPi) * kWord; }

double two_quadrant(std::complex<double> v) {
  if (v == 0.0) return 0;
  double theta = std::arg(v);
  if (theta > kPi / 2) theta -= kPi;
  if (theta < -kPi / 2) theta += kPi;
  return theta;
}

double gain(CoefWord c) { return std::ldexp(static_cast<double>(c.mantissa), -c.shift); }

double dot(std::complex<double> a, std::complex<double> b) { return a.real() * b.real() + a.imag() * b.imag(); }

// Product of an error and a coefficient word, rounded as the TLP rounds it
double rounded_term(double e, CoefWord c) { return std::floor(e * gain(c) + 0.5); }

}  // namespace

TwinPhase slot_phase(const SlotState &slot) {
  const int64_t length = int64_t{kChipsPerMs} * slot.active_set.code_ms;
  TwinPhase p;
  p.code_chips = static_cast<double>(int64_t{slot.period_count} * length + slot.chip) + slot.code_frac / kWord;
  p.carr_cycles = static_cast<double>(static_cast<int32_t>(slot.carr_cycles)) + slot.carr_phase / kWord;
  return p;
}

void ChannelTwin::set_code(const std::vector<uint8_t> &pilot, const std::vector<uint8_t> &overlay) {
  pilot_ = pilot;
  overlay_ = overlay;
}

void ChannelTwin::start(const SlotState &slot, const TlpLoopState &loop, const CoefSet &coefs) {
  set_ = slot.active_set;
  coefs_ = coefs;
  const int64_t length = int64_t{kChipsPerMs} * set_.code_ms;

  // Take the phases and counters of the slot
  period_origin_ = slot.period_count;
  overlay_origin_ = slot.overlay_index;
  code_ = slot.chip + slot.code_frac / kWord;
  code_origin_ = static_cast<double>(period_origin_ * length);
  carr_origin_ = static_cast<double>(static_cast<int32_t>(slot.carr_cycles));
  carr_ = slot.carr_phase / kWord;
  carr_freq_ = slot.carr_freq;
  code_freq_ = slot.code_freq;
  ms_count_ = slot.ms_count;
  last_ms_ = static_cast<int64_t>(std::floor(code_ / kChipsPerMs));
  dump_due_ = slot.dump_due;
  dump_ms_ = slot.dump_ms;
  wipe_ = slot.overlay_wipe;
  next_dump_ms_ = slot.next_dump_ms;
  next_wipe_ = slot.next_wipe;
  next_valid_ = slot.next_valid;
  for (int t = 0; t < kNumTaps; ++t) acc_[t] = {slot.acc[t].i / kWipeAmplitude, slot.acc[t].q / kWipeAmplitude};

  // Carry over the update in flight
  pending_ = Pending{};
  if (slot.update_pending) {
    pending_.valid = true;
    pending_.apply = slot.update.apply;
    pending_.carr_freq = slot.update.carr_freq;
    pending_.code_freq = slot.update.code_freq;
    pending_.carr_step = slot.update.carr_step;
  }

  rate_ = static_cast<double>(loop.rate);
  code_term_ = loop.code_term;
  previous_ = {static_cast<double>(loop.prev_i), static_cast<double>(loop.prev_q)};
  previous_valid_ = loop.prev_valid;
  dumps_ = 0;
  active_ = true;
}

TwinPhase ChannelTwin::phase() const {
  return {code_origin_ + code_, carr_origin_ + carr_};
}

void ChannelTwin::strobe(uint64_t n, int8_t i, int8_t q) {
  if (!active_) return;

  // Dump, then apply the update of this sample
  if (dump_due_) dump(n);
  if (pending_.valid && static_cast<uint32_t>(pending_.apply) == static_cast<uint32_t>(n)) {
    carr_freq_ = pending_.carr_freq;
    code_freq_ = pending_.code_freq;
    carr_ += pending_.carr_step / kWord;
    next_dump_ms_ = dump_ms_;
    next_wipe_ = wipe_;
    next_valid_ = true;
    pending_.valid = false;
  }

  correlate(i, q);
  advance();
}

int ChannelTwin::replica(double position, int offset, bool boc61, int blank) const {
  const int64_t length = int64_t{kChipsPerMs} * set_.code_ms;
  const double tap = position + offset / 64.0;
  const double whole = std::floor(tap);
  const double frac = tap - whole;
  const int64_t chip_abs = static_cast<int64_t>(whole);
  const int64_t period = chip_abs >= 0 ? chip_abs / length : -((-chip_abs + length - 1) / length);
  const int64_t chip = chip_abs - period * length;

  const int mask = static_cast<int>((set_.mask >> (chip % kMaskLen)) & 1);
  if (blank == 1 && mask) return 0;
  if (blank == 2 && !mask) return 0;

  int bit = pilot_.empty() ? 0 : pilot_[static_cast<size_t>(chip) % pilot_.size()];
  if (boc61) {
    bit ^= (static_cast<int>(std::floor(12 * frac)) & 1) ^ (set_.b6_invert ? 1 : 0);
  } else {
    bit ^= frac >= 0.5 ? 1 : 0;
  }
  if (wipe_ && !overlay_.empty()) {
    const int64_t len = set_.overlay_len;
    const int64_t index = ((overlay_origin_ + period) % len + len) % len;
    bit ^= overlay_[static_cast<size_t>(index) % overlay_.size()];
  }
  return bit ? -1 : 1;
}

void ChannelTwin::correlate(int8_t i, int8_t q) {
  const double frac = carr_ - std::floor(carr_);
  std::complex<double> wiped;
  if (effects_.table_wipe && effects_.table_bits != 4) {
    // Wider phase address, amplitudes still rounded to 3 bits
    const int size = 1 << effects_.table_bits;
    const int k = std::min(size - 1, static_cast<int>(frac * size));
    const double theta = 2 * kPi * (k + 0.5) / size;
    const double c = std::round(kWipeAmplitude * std::cos(theta));
    const double s = std::round(kWipeAmplitude * std::sin(theta));
    wiped = std::complex<double>(i, q) * std::complex<double>(c, -s) / kWipeAmplitude;
  } else if (effects_.table_wipe) {
    const int k = std::min(15, static_cast<int>(frac * 16));
    wiped = std::complex<double>(i, q) * std::complex<double>(kWipeCos[k], -kWipeSin[k]) / kWipeAmplitude;
  } else {
    const double theta = 2 * kPi * frac;
    wiped = std::complex<double>(i, q) * std::complex<double>(std::cos(theta), -std::sin(theta));
  }

  const bool pilot61 = set_.pilot_sel & 1;
  const int pilot_blank = set_.pilot_sel == 2 ? 1 : (set_.pilot_sel == 3 ? 2 : 0);
  const int b6_blank = set_.b6_blank ? 2 : 0;
  const int offsets[8] = {set_.off_ve, set_.off_e, 0, set_.off_l, set_.off_vl, set_.off_e6, 0, set_.off_l6};
  for (int t = 0; t < 8; ++t) {
    const bool boc61 = t >= 5 ? true : pilot61;
    const int blank = t >= 5 ? b6_blank : pilot_blank;
    const int r = replica(code_, offsets[t], boc61, blank);
    if (r != 0) acc_[t] += static_cast<double>(r) * wiped;
  }
}

void ChannelTwin::advance() {
  carr_ += carr_freq_ / kWord;
  code_ += code_freq_ / kWord;

  // Count the millisecond boundaries the prompt crossed
  const int64_t ms = static_cast<int64_t>(std::floor(code_ / kChipsPerMs));
  if (ms == last_ms_) return;
  last_ms_ = ms;
  ms_count_ = std::min(ms_count_ + 1, 31);
  const bool epoch = ms % set_.code_ms == 0;
  dump_due_ = ms_count_ >= dump_ms_ || (epoch && dump_ms_ <= set_.code_ms);
}

void ChannelTwin::dump(uint64_t n) {
  dump_due_ = false;
  ms_count_ = 0;
  ++dumps_;
  if (next_valid_) {
    dump_ms_ = next_dump_ms_;
    wipe_ = next_wipe_;
    next_valid_ = false;
  }
  const uint8_t mode = effective_mode(set_.tlp_mode, kStateLock);

  // Combination
  std::complex<double> e = acc_[1], p = acc_[2], l = acc_[3];
  if (mode & kModeCombine) {
    const double rho = set_.rho / 16384.0;
    const double beta = set_.beta / 16384.0;
    e = rho * acc_[1] + beta * acc_[5];
    p = rho * acc_[2] + beta * acc_[6];
    l = rho * acc_[3] + beta * acc_[7];
  }

  // Code discriminator with an exact quotient
  double num = 0, den = 0;
  switch (mode & 3) {
    case kCodeDot:
      num = dot(l - e, p);
      den = dot(p, p);
      break;
    case kCodeEmlPower:
      num = dot(l, l) - dot(e, e);
      den = dot(l, l) + dot(e, e);
      break;
    case kCodeDoubleDelta:
      num = dot(l - e - (acc_[4] - acc_[0]) / 2.0, p);
      den = dot(p, p);
      break;
    default:
      num = dot(acc_[7] - acc_[5], acc_[2]);
      den = dot(acc_[2], acc_[2]);
      break;
  }
  double e_c = den == 0 ? 0 : num * 65536 / den;

  // Carrier discriminators with an exact arctangent
  const int carrier = (mode >> 3) & 3;
  const bool fll_only = carrier >= 2;
  double e_p = 0;
  if (!fll_only) e_p = cycles_of(carrier == 1 ? (p == 0.0 ? 0 : std::arg(p)) : two_quadrant(p));
  double e_f = 0;
  if ((fll_only || (mode & kModeAssist)) && previous_valid_) {
    const std::complex<double> turn(dot(previous_, p), previous_.real() * p.imag() - previous_.imag() * p.real());
    e_f = cycles_of(two_quadrant(turn));
  }
  if (effects_.tlp_discriminators) tlp_discriminators(mode, e_c, e_p, e_f);

  // Loop filters
  const double fd = carr_freq_;
  const double cd = code_freq_;
  double carr = 0, step = 0, code_int = 0;
  if (effects_.rounded_words) {
    rate_ += rounded_term(e_p, coefs_[kCoefR]) + rounded_term(e_f, coefs_[kCoefFr]);
    carr = fd + std::floor(rate_ / 65536) + rounded_term(e_p, coefs_[kCoefF]) + rounded_term(e_f, coefs_[kCoefFf]);
    step = rounded_term(e_p, coefs_[kCoefP]);
    const double aid = std::floor((carr - fd) * kAidFactor / kWord);
    code_int = cd - code_term_ + aid + rounded_term(e_c, coefs_[kCoefCi]);
    code_term_ = rounded_term(e_c, coefs_[kCoefCp]);
  } else {
    rate_ += e_p * gain(coefs_[kCoefR]) + e_f * gain(coefs_[kCoefFr]);
    carr = fd + rate_ / 65536 + e_p * gain(coefs_[kCoefF]) + e_f * gain(coefs_[kCoefFf]);
    step = e_p * gain(coefs_[kCoefP]);
    const double aid = (carr - fd) * kAidFactor / kWord;
    code_int = cd - code_term_ + aid + e_c * gain(coefs_[kCoefCi]);
    code_term_ = e_c * gain(coefs_[kCoefCp]);
  }
  previous_ = p;
  previous_valid_ = true;

  pending_.valid = true;
  pending_.apply = n + kUpdateDelay;
  pending_.carr_freq = carr;
  pending_.code_freq = code_int + code_term_;
  pending_.carr_step = step;
  acc_.fill({});
}

// Errors from the TLP's own arithmetic on the twin's sums
// The sums are scaled back to the slot's units and rounded, so only the
// normalization to 16 bits, the CORDIC and the divider differ from the exact
// errors. The dual combination is not applied on this path.
void ChannelTwin::tlp_discriminators(uint8_t mode, double &e_c, double &e_p, double &e_f) {
  std::array<Acc, kNumTaps> acc{};
  for (int t = 0; t < kNumTaps; ++t) {
    acc[t].i = static_cast<int32_t>(std::lround(acc_[t].real() * kWipeAmplitude));
    acc[t].q = static_cast<int32_t>(std::lround(acc_[t].imag() * kWipeAmplitude));
  }
  const int s = tlp::normalize_shift(acc);
  auto x = [&](int t) { return std::complex<int64_t>(acc[t].i >> s, acc[t].q >> s); };
  auto dot_int = [](std::complex<int64_t> a, std::complex<int64_t> b) { return a.real() * b.real() + a.imag() * b.imag(); };
  const std::complex<int64_t> e = x(1), y = x(2), l = x(3);

  // Code error
  if ((mode & 3) == kCodeDot) e_c = tlp::divide(dot_int(l - e, y), dot_int(y, y));

  // Phase and frequency errors
  const int carrier = (mode >> 3) & 3;
  if (carrier < 2) e_p = tlp::cordic(static_cast<int32_t>(y.real()), static_cast<int32_t>(y.imag()), carrier == 1);
  if (e_f != 0) {
    const std::complex<int64_t> prev(std::lround(previous_.real() * kWipeAmplitude) >> s,
                                     std::lround(previous_.imag() * kWipeAmplitude) >> s);
    const int64_t fd = dot_int(prev, y);
    const int64_t fc = prev.real() * y.imag() - prev.imag() * y.real();
    const int sf = tlp::normalize_shift(fd, fc);
    e_f = tlp::cordic(static_cast<int32_t>(fd >> sf), static_cast<int32_t>(fc >> sf), false);
  }
}

}  // namespace cg
