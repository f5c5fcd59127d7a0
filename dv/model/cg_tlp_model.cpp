// Tracking-loop processor model

#include "cg_tlp_model.h"

#include <algorithm>
#include <cmath>

namespace cg {

namespace {

constexpr int64_t kRateMax = (int64_t{1} << 47) - 1;
constexpr int64_t kRateMin = -(int64_t{1} << 47);
constexpr int64_t kWordMax = INT32_MAX;
constexpr int64_t kWordMin = INT32_MIN;
constexpr int64_t kCodeErrorMax = (1 << 17) - 1;
constexpr int64_t kCodeErrorMin = -(1 << 17);
constexpr int kNormBits = 15;
constexpr int kCoefBankStride = 0x40;
constexpr int kCoefSetStride = 0x20;
constexpr uint32_t kCoefLastOffset = 0x7C;
constexpr int kReservedWord = 7;
constexpr uint32_t kMantissaMask = 0xFFFF;
constexpr uint32_t kShiftMask = 0x3F;

struct Pair {
  int64_t i = 0;
  int64_t q = 0;
};

int64_t magnitude(int64_t v) { return v >= 0 ? v : -v - 1; }

int bit_length(uint64_t v) {
  int n = 0;
  while (v != 0) {
    ++n;
    v >>= 1;
  }
  return n;
}

int shift_for(uint64_t m) { return std::max(0, bit_length(m) - kNormBits); }

int64_t dot(Pair a, Pair b) { return a.i * b.i + a.q * b.q; }

Pair sub(Pair a, Pair b) { return {a.i - b.i, a.q - b.q}; }

// Angle table, built once
struct AngleTable {
  std::array<uint32_t, kCordicSteps> a{};
  AngleTable() {
    const long double pi = 3.14159265358979323846264338327950288L;
    for (int k = 0; k < kCordicSteps; ++k) {
      const long double v = std::atan(std::ldexp(1.0L, -k)) / (2 * pi) * 4294967296.0L;
      a[k] = static_cast<uint32_t>(std::llround(v));
    }
  }
};

const AngleTable &angles() {
  static const AngleTable table;
  return table;
}

// Fold an angle in radians into the right half-plane
double two_quadrant(double a, double b) {
  if (a == 0 && b == 0) return 0;
  const double pi = std::acos(-1.0);
  double theta = std::atan2(b, a);
  if (theta > pi / 2) theta -= pi;
  if (theta < -pi / 2) theta += pi;
  return theta;
}

double to_word(double radians) { return radians / (2 * std::acos(-1.0)) * 4294967296.0; }

double gain(CoefWord c) { return std::ldexp(static_cast<double>(c.mantissa), -c.shift); }

}  // namespace

namespace tlp {

uint32_t cordic_angle(int k) { return angles().a[k]; }

int normalize_shift(const std::array<Acc, kNumTaps> &acc) {
  uint64_t m = 0;
  for (const Acc &a : acc) m |= magnitude(a.i) | magnitude(a.q);
  return shift_for(m);
}

int normalize_shift(int64_t a, int64_t b) { return shift_for(magnitude(a) | magnitude(b)); }

int16_t combine(int16_t x, int16_t x6, int16_t rho, int16_t beta) {
  const int64_t sum = int64_t{rho} * x + int64_t{beta} * x6 + 8192;
  return static_cast<int16_t>(clamp(sum >> 14, INT16_MIN, INT16_MAX));
}

int32_t divide(int64_t numerator, int64_t denominator) {
  if (denominator == 0) return 0;
  const int64_t q = numerator * 65536 / denominator;
  return static_cast<int32_t>(clamp(q, kCodeErrorMin, kCodeErrorMax));
}

int32_t cordic(int32_t a, int32_t b, bool four_quadrant) {
  int64_t x = a;
  int64_t y = b;
  uint32_t z = 0;
  if (a < 0) {
    x = -x;
    y = -y;
    z = four_quadrant ? 0x80000000u : 0;
  }
  x *= 64;
  y *= 64;
  for (int k = 0; k < kCordicSteps; ++k) {
    const int64_t xs = x >> k;
    const int64_t ys = y >> k;
    if (y >= 0) {
      x += ys;
      y -= xs;
      z += angles().a[k];
    } else {
      x -= ys;
      y += xs;
      z -= angles().a[k];
    }
  }
  return static_cast<int32_t>(z);
}

int64_t term(int64_t e, CoefWord c) {
  int64_t p = e * c.mantissa;
  if (c.shift > 0) p += int64_t{1} << (c.shift - 1);
  return p >> c.shift;
}

int64_t clamp(int64_t v, int64_t lo, int64_t hi) { return std::min(std::max(v, lo), hi); }

}  // namespace tlp

uint8_t effective_mode(uint8_t tlp_mode, uint8_t state) {
  if (state != kStatePullIn && state != kStateOverlaySync && state != kStateReacquire) return tlp_mode;
  constexpr uint8_t kCarrierField = 3u << 3;
  return static_cast<uint8_t>((tlp_mode & ~(kCarrierField | kModeTrackSet)) | kModeAssist);
}

LoopInfo loop_info(const DumpRecord &dump) {
  const int s = tlp::normalize_shift(dump.acc);
  LoopInfo info;
  info.state = dump.state;
  info.ms_in_code = dump.ms_in_code;
  info.overlay_index = dump.overlay_index;
  info.overlay_bit = dump.overlay_bit;
  info.code_ms = dump.settings.code_ms;
  info.overlay_len = dump.settings.overlay_len;
  info.off_ve = dump.settings.off_ve;
  info.off_vl = dump.settings.off_vl;
  info.saturated = dump.saturated;
  info.ve_i = static_cast<int16_t>(dump.acc[0].i >> s);
  info.ve_q = static_cast<int16_t>(dump.acc[0].q >> s);
  info.p_i = static_cast<int16_t>(dump.acc[2].i >> s);
  info.p_q = static_cast<int16_t>(dump.acc[2].q >> s);
  info.vl_i = static_cast<int16_t>(dump.acc[4].i >> s);
  info.vl_q = static_cast<int16_t>(dump.acc[4].q >> s);
  return info;
}

TlpModel::TlpModel() = default;

void TlpModel::reset() {}

bool TlpModel::decode(uint32_t addr, int &channel, int &bank, int &set, int &k) {
  if (addr < kCoefBase || addr >= kCoefBase + 0x1000 * kNumEngines) return false;
  const uint32_t engine = (addr - kCoefBase) >> 12;
  const uint32_t slot = (addr >> 8) & 0xF;
  const uint32_t offset = addr & 0xFF;
  if (slot >= kNumSlots || offset > kCoefLastOffset || (offset & 3) != 0) return false;
  channel = static_cast<int>(engine * kNumSlots + slot);
  bank = static_cast<int>(offset / kCoefBankStride);
  set = static_cast<int>((offset % kCoefBankStride) / kCoefSetStride);
  k = static_cast<int>((offset % kCoefSetStride) / 4);
  return true;
}

uint32_t TlpModel::address(int channel, int bank, int set, int k) {
  const uint32_t engine = channel / kNumSlots;
  const uint32_t slot = channel % kNumSlots;
  return kCoefBase + 0x1000 * engine + 0x100 * slot + kCoefBankStride * bank + kCoefSetStride * set + 4 * k;
}

bool TlpModel::write(uint32_t addr, uint32_t data) {
  int channel, bank, set, k;
  if (!decode(addr, channel, bank, set, k)) return false;
  if (k == kReservedWord) return true;
  CoefWord &c = coefs_[channel][bank][set][k];
  c.mantissa = static_cast<int16_t>(data & kMantissaMask);
  c.shift = static_cast<uint8_t>((data >> 16) & kShiftMask);
  return true;
}

bool TlpModel::read(uint32_t addr, uint32_t &data) const {
  data = 0;
  int channel, bank, set, k;
  if (!decode(addr, channel, bank, set, k)) return false;
  if (k == kReservedWord) return true;
  const CoefWord &c = coefs_[channel][bank][set][k];
  data = (static_cast<uint32_t>(static_cast<uint16_t>(c.mantissa))) | (uint32_t{c.shift} << 16);
  return true;
}

TlpResult TlpModel::process(const DumpRecord &dump) {
  const int channel = dump.channel % kNumChannels;
  const uint8_t mode = effective_mode(dump.settings.tlp_mode, dump.state);
  TlpLoopState &st = state_[channel];

  // Clear the loop state on a restart
  if (dump.restart) st = TlpLoopState{};

  // Normalize to one exponent
  const int s = tlp::normalize_shift(dump.acc);
  std::array<Pair, kNumTaps> x;
  for (int t = 0; t < kNumTaps; ++t) x[t] = {dump.acc[t].i >> s, dump.acc[t].q >> s};

  // Dual-correlator combination
  Pair y_e = x[1];
  Pair y_p = x[2];
  Pair y_l = x[3];
  if (mode & kModeCombine) {
    const int16_t rho = dump.settings.rho;
    const int16_t beta = dump.settings.beta;
    auto mix = [&](Pair a, Pair b) {
      return Pair{tlp::combine(a.i, b.i, rho, beta), tlp::combine(a.q, b.q, rho, beta)};
    };
    y_e = mix(x[1], x[5]);
    y_p = mix(x[2], x[6]);
    y_l = mix(x[3], x[7]);
  }

  // Code discriminator
  int64_t n = 0;
  int64_t d = 0;
  switch (mode & 3) {
    case kCodeDot:
      n = dot(sub(y_l, y_e), y_p);
      d = dot(y_p, y_p);
      break;
    case kCodeEmlPower:
      n = dot(y_l, y_l) - dot(y_e, y_e);
      d = dot(y_l, y_l) + dot(y_e, y_e);
      break;
    case kCodeDoubleDelta: {
      const Pair outer = sub(x[4], x[0]);
      const Pair half{outer.i >> 1, outer.q >> 1};
      n = dot(sub(sub(y_l, y_e), half), y_p);
      d = dot(y_p, y_p);
      break;
    }
    default:
      n = dot(sub(x[7], x[5]), x[2]);
      d = dot(x[2], x[2]);
      break;
  }
  const int32_t e_c = tlp::divide(n, d);

  // Carrier discriminators
  const bool fll_only = (mode >> 4) & 1;
  const bool four_quadrant = (mode >> 3) & 1;
  const int32_t e_p =
      fll_only ? 0 : tlp::cordic(static_cast<int32_t>(y_p.i), static_cast<int32_t>(y_p.q), four_quadrant);
  int32_t e_f = 0;
  if ((fll_only || (mode & kModeAssist)) && st.prev_valid) {
    const int64_t fd = int64_t{st.prev_i} * y_p.i + int64_t{st.prev_q} * y_p.q;
    const int64_t fc = int64_t{st.prev_i} * y_p.q - int64_t{st.prev_q} * y_p.i;
    const int sf = tlp::normalize_shift(fd, fc);
    e_f = tlp::cordic(static_cast<int32_t>(fd >> sf), static_cast<int32_t>(fc >> sf), false);
  }

  // Loop filters
  const CoefSet &c = coefs_[channel][dump.settings.coef_bank ? 1 : 0][(mode & kModeTrackSet) ? 1 : 0];
  const int64_t fd_word = dump.carr_freq;
  const int64_t cd_word = dump.code_freq;
  const int64_t rate = tlp::clamp(st.rate + tlp::term(e_p, c[kCoefR]) + tlp::term(e_f, c[kCoefFr]), kRateMin, kRateMax);
  const int64_t carr = tlp::clamp(fd_word + (rate >> 16) + tlp::term(e_p, c[kCoefF]) + tlp::term(e_f, c[kCoefFf]),
                                  kWordMin, kWordMax);
  const int64_t step = tlp::clamp(tlp::term(e_p, c[kCoefP]), kWordMin, kWordMax);
  const int64_t aid = ((carr - fd_word) * int64_t{kAidFactor}) >> 32;
  const int64_t code_int = (cd_word - st.code_term) + aid + tlp::term(e_c, c[kCoefCi]);
  const int64_t code_prop = tlp::term(e_c, c[kCoefCp]);
  const int64_t code = tlp::clamp(code_int + code_prop, 0, UINT32_MAX);

  // Write back the loop state
  // K' can need 34 bits at small shifts. It enters the code word whole and
  // saturates into the 32-bit state word, as R does into its 48 bits.
  st.rate = rate;
  st.code_term = static_cast<int32_t>(tlp::clamp(code_prop, kWordMin, kWordMax));
  st.prev_i = static_cast<int16_t>(y_p.i);
  st.prev_q = static_cast<int16_t>(y_p.q);
  st.prev_valid = true;

  TlpResult r;
  r.channel = dump.channel;
  r.sample = dump.sample;
  r.cmd_seq = dump.cmd_seq;
  r.restart = dump.restart;
  r.closed_loop = (mode & kModeClosedLoop) != 0;
  r.exponent = static_cast<uint8_t>(s);
  r.prompt_i = static_cast<int16_t>(y_p.i);
  r.prompt_q = static_cast<int16_t>(y_p.q);
  r.phase_error = e_p;
  r.freq_error = e_f;
  r.code_error = e_c;
  r.carr_freq = static_cast<int32_t>(carr);
  r.code_freq = static_cast<uint32_t>(code);
  r.carr_step = static_cast<int32_t>(step);
  r.dump_ms = dump.dump_ms;
  r.overlay_wipe = dump.overlay_wipe;

  return r;
}

TwinResult TlpTwin::process(const DumpRecord &dump) {
  const int channel = dump.channel % kNumChannels;
  const uint8_t mode = effective_mode(dump.settings.tlp_mode, dump.state);
  TwinLoopState &st = state_[channel];

  // Clear the loop state on a restart
  if (dump.restart) st = TwinLoopState{};

  // Taps as real numbers
  std::array<double, kNumTaps> xi, xq;
  for (int t = 0; t < kNumTaps; ++t) {
    xi[t] = dump.acc[t].i;
    xq[t] = dump.acc[t].q;
  }

  // Dual-correlator combination
  double e_i = xi[1], e_q = xq[1], p_i = xi[2], p_q = xq[2], l_i = xi[3], l_q = xq[3];
  if (mode & kModeCombine) {
    const double rho = dump.settings.rho / 16384.0;
    const double beta = dump.settings.beta / 16384.0;
    e_i = rho * xi[1] + beta * xi[5];
    e_q = rho * xq[1] + beta * xq[5];
    p_i = rho * xi[2] + beta * xi[6];
    p_q = rho * xq[2] + beta * xq[6];
    l_i = rho * xi[3] + beta * xi[7];
    l_q = rho * xq[3] + beta * xq[7];
  }

  // Code discriminator
  double n = 0;
  double d = 0;
  switch (mode & 3) {
    case kCodeDot:
      n = (l_i - e_i) * p_i + (l_q - e_q) * p_q;
      d = p_i * p_i + p_q * p_q;
      break;
    case kCodeEmlPower:
      n = l_i * l_i + l_q * l_q - e_i * e_i - e_q * e_q;
      d = l_i * l_i + l_q * l_q + e_i * e_i + e_q * e_q;
      break;
    case kCodeDoubleDelta:
      n = (l_i - e_i - (xi[4] - xi[0]) / 2) * p_i + (l_q - e_q - (xq[4] - xq[0]) / 2) * p_q;
      d = p_i * p_i + p_q * p_q;
      break;
    default:
      n = (xi[7] - xi[5]) * xi[2] + (xq[7] - xq[5]) * xq[2];
      d = xi[2] * xi[2] + xq[2] * xq[2];
      break;
  }
  const double e_c = d == 0 ? 0 : n * 65536 / d;

  // Carrier discriminators
  const bool fll_only = (mode >> 4) & 1;
  const bool four_quadrant = (mode >> 3) & 1;
  double e_p = 0;
  if (!fll_only) {
    const bool zero = p_i == 0 && p_q == 0;
    e_p = to_word(four_quadrant ? (zero ? 0 : std::atan2(p_q, p_i)) : two_quadrant(p_i, p_q));
  }
  double e_f = 0;
  if ((fll_only || (mode & kModeAssist)) && st.prev_valid) {
    const double fd = st.prev_i * p_i + st.prev_q * p_q;
    const double fc = st.prev_i * p_q - st.prev_q * p_i;
    e_f = to_word(two_quadrant(fd, fc));
  }

  // Loop filters
  const int bank = dump.settings.coef_bank ? 1 : 0;
  const int set = (mode & kModeTrackSet) ? 1 : 0;
  auto g = [&](int k) { return gain(coefs_.coef(channel, bank, set, k)); };
  const double fd_word = dump.carr_freq;
  const double cd_word = dump.code_freq;
  const double rate = st.rate + e_p * g(kCoefR) + e_f * g(kCoefFr);
  const double carr = fd_word + rate / 65536 + e_p * g(kCoefF) + e_f * g(kCoefFf);
  const double step = e_p * g(kCoefP);
  const double aid = (carr - fd_word) * kAidFactor / 4294967296.0;
  const double code_int = cd_word - st.code_term + aid + e_c * g(kCoefCi);
  const double code_prop = e_c * g(kCoefCp);

  // Write back the loop state
  st.rate = rate;
  st.code_term = code_prop;
  st.prev_i = p_i;
  st.prev_q = p_q;
  st.prev_valid = true;

  TwinResult r;
  r.prompt_i = p_i;
  r.prompt_q = p_q;
  r.phase_error = e_p;
  r.freq_error = e_f;
  r.code_error = e_c;
  r.carr_freq = carr;
  r.code_freq = code_int + code_prop;
  r.carr_step = step;
  return r;
}

}  // namespace cg
