// Signal synthesizer

#include "synth.h"

#include <algorithm>
#include <cmath>

namespace tb {

namespace {

constexpr double kTwoPi = 6.283185307179586476925286766559;

// Galileo E1 weights. "1-Bit Processing of Composite BOC (CBOC) Signals and
// Extension to Time-Multiplexed BOC (TMBOC) Signals" (ION NTM 2007), section
// "The Current Main Candidate for Galileo E1", equation (2). BOC(6,1) carries
// p = 1/11 of each component's power, and pilot and data share the power
// equally. The weights follow from p, because the text names them the other
// way round.
const double kCbocBoc11 = std::sqrt(10.0 / 11.0);
const double kCbocBoc61 = std::sqrt(1.0 / 11.0);
const double kGalileoChannel = std::sqrt(0.5);

// L1C split. Same paper, section "The Main Candidate for GPS L1C Signal",
// equation (4): 75 % of the power on the TMBOC pilot, 25 % on the BOC(1,1)
// data. Both components are placed on the in-phase carrier.
const double kL1cPilot = std::sqrt(0.75);
const double kL1cData = std::sqrt(0.25);

double chip_sign(uint8_t bit) { return bit ? -1.0 : 1.0; }

double frac_part(double x) { return x - std::floor(x); }

int64_t floor_div(int64_t a, int64_t b) {
  int64_t q = a / b;
  if ((a % b != 0) && ((a < 0) != (b < 0))) --q;
  return q;
}

}  // namespace

double PulsedInterferer::envelope(double t) const {
  if (pair_rate_hz <= 0.0 || peak_amplitude == 0.0) return 0.0;
  const double period = 1.0 / pair_rate_hz;

  // Nearest pair, and its neighbour before, since a pulse tail can overlap
  const double local = t - first_peak_s;
  const double pair = std::floor(local / period);
  const double shape = 4.0 * std::log(2.0) / (width_s * width_s);
  double sum = 0.0;
  for (double n = pair - 1.0; n <= pair + 1.0; n += 1.0) {
    const double start = first_peak_s + n * period;
    if (start < first_peak_s) continue;
    for (double peak : {start, start + spacing_s}) {
      const double d = t - peak;
      sum += std::exp(-shape * d * d);
    }
  }
  return peak_amplitude * sum;
}

double Synth::rf_gain_db() const {
  if (!rf_gain_.enabled) return 0.0;
  return rf_gain_.db_per_step * (static_cast<double>(gain_word_) - rf_gain_.unity_word);
}

double Satellite::pilot_share() const {
  return kind == SignalKind::kGalileoE1 ? kGalileoChannel * kGalileoChannel : kL1cPilot * kL1cPilot;
}

double Satellite::signal_cn0() const {
  return cn0_of_pilot ? cn0_dbhz - 10.0 * std::log10(pilot_share()) : cn0_dbhz;
}

double Satellite::chips_at(uint64_t k) const {
  return code_phase_chips + code_rate() * static_cast<double>(k) / kSampleRate;
}

Synth::Synth(uint64_t seed) : rng_(seed), noise_rng_(seed ^ 0x9e3779b97f4a7c15ull) {}

int Synth::add_satellite(SignalKind kind, int code_ms, int overlay_len) {
  Satellite sat;
  sat.kind = kind;
  sat.code_ms = code_ms;
  const int length = sat.code_length();
  std::bernoulli_distribution coin(0.5);

  // Draw seeded codes
  sat.pilot_code.resize(length);
  sat.data_code.resize(length);
  for (int c = 0; c < length; ++c) {
    sat.pilot_code[c] = coin(rng_);
    sat.data_code[c] = coin(rng_);
  }
  sat.overlay.resize(overlay_len);
  for (auto &bit : sat.overlay) bit = coin(rng_);
  sat.symbols.resize(64);
  for (auto &bit : sat.symbols) bit = coin(rng_);
  sat.mask = kind == SignalKind::kGpsL1c ? kTmbocMask : 0;

  sats_.push_back(sat);
  return static_cast<int>(sats_.size()) - 1;
}

double Synth::composite(const Satellite &sat, double chips) const {
  const int64_t whole = static_cast<int64_t>(std::floor(chips));
  const double frac = chips - static_cast<double>(whole);
  const int64_t length = sat.code_length();
  const int64_t period_offset = floor_div(whole, length);
  const int64_t chip = whole - period_offset * length;
  const int64_t period = static_cast<int64_t>(sat.first_period) + period_offset;

  // Sine-phased subcarriers, +1 on the first half period
  const double boc11 = frac < 0.5 ? 1.0 : -1.0;
  const double boc61 = (static_cast<int>(frac * 12.0) & 1) ? -1.0 : 1.0;

  const int64_t overlay_len = static_cast<int64_t>(sat.overlay.size());
  const int64_t symbol_len = static_cast<int64_t>(sat.symbols.size());
  const double pilot = chip_sign(sat.pilot_code[chip]) *
                       chip_sign(sat.overlay[((period % overlay_len) + overlay_len) % overlay_len]);
  const double data = !sat.data_enabled ? 0.0
                                        : chip_sign(sat.data_code[chip]) *
                                              chip_sign(sat.symbols[((period % symbol_len) + symbol_len) % symbol_len]);

  // Galileo E1: CBOC('+') on E1-B, CBOC('-') on E1-C
  if (sat.kind == SignalKind::kGalileoE1) {
    const double data_sub = kCbocBoc11 * boc11 + kCbocBoc61 * boc61;
    const double pilot_sub = kCbocBoc11 * boc11 - kCbocBoc61 * boc61;
    return kGalileoChannel * (data * data_sub + pilot * pilot_sub);
  }

  // GPS L1C: TMBOC pilot, BOC(6,1) on the mask chips
  const bool six = (sat.mask >> (chip % 33)) & 1;
  const double pilot_sub = six ? boc61 : boc11;
  return kL1cPilot * pilot * pilot_sub + kL1cData * data * boc11;
}

void Synth::next(int8_t &adc_i, int8_t &adc_q) {
  const uint64_t k = index_++;
  const double t = static_cast<double>(k) / kSampleRate;
  double re = 0.0;
  double im = 0.0;

  // Sum the satellites and their echoes
  for (const Satellite &sat : sats_) {
    if (!sat.enabled) continue;
    const double amplitude =
        noise_sigma_ * std::sqrt(2.0 * std::pow(10.0, sat.signal_cn0() / 10.0) / kSampleRate);
    const double chips = sat.chips_at(k);
    const double phase = sat.carrier_phase_cycles + sat.doppler_hz * t;
    const double direct = amplitude * composite(sat, chips);
    const double angle = kTwoPi * frac_part(phase);
    re += direct * std::cos(angle);
    im += direct * std::sin(angle);
    if (sat.echo_amplitude != 0.0) {
      const double echo =
          amplitude * sat.echo_amplitude * composite(sat, chips - sat.echo_delay_chips);
      const double echo_angle = kTwoPi * frac_part(phase + sat.echo_phase_cycles);
      re += echo * std::cos(echo_angle);
      im += echo * std::sin(echo_angle);
    }
  }

  // Add CW interferers
  for (const Interferer &cw : cws_) {
    const double angle = kTwoPi * frac_part(cw.phase_cycles + cw.freq_hz * t);
    re += cw.amplitude * std::cos(angle);
    im += cw.amplitude * std::sin(angle);
  }

  // Add pulse pairs
  for (const PulsedInterferer &pulses : pulsed_) {
    const double envelope = pulses.envelope(t);
    if (envelope == 0.0) continue;
    const double angle = kTwoPi * frac_part(pulses.phase_cycles + pulses.freq_hz * t);
    re += envelope * std::cos(angle);
    im += envelope * std::sin(angle);
  }

  // Add thermal noise
  if (noise_on_) {
    re += noise_sigma_ * gauss_(noise_rng_);
    im += noise_sigma_ * gauss_(noise_rng_);
  }

  // Apply the antenna step and the RF gain, skipped at 0 dB so that the
  // samples of a run without them stay bit for bit as they were
  const double gain_db = input_gain_db_ + rf_gain_db();
  if (gain_db != 0.0) {
    const double gain = std::pow(10.0, gain_db / 20.0);
    re *= gain;
    im *= gain;
  }
  re += dc_i_;
  im += dc_q_;

  // Quantize to 8 bits
  auto quantize = [this](double x) {
    const long value = std::lround(x);
    if (value < -128 || value > 127) ++adc_clips_;
    return static_cast<int8_t>(std::clamp(value, -128l, 127l));
  };
  adc_i = quantize(re);
  adc_q = quantize(im);

  // Take a fixed sample in place of the sum
  const auto fixed = fixed_.find(k);
  if (fixed != fixed_.end()) {
    adc_i = fixed->second.first;
    adc_q = fixed->second.second;
    fixed_.erase(fixed);
  }
}

HandoffPosition Synth::position_at(int sat_index, uint64_t k) const {
  const Satellite &sat = sats_[sat_index];
  const double chips = sat.chips_at(k);
  const int64_t whole = static_cast<int64_t>(std::floor(chips));
  const int64_t length = sat.code_length();
  const int64_t period_offset = floor_div(whole, length);
  const int64_t chip = whole - period_offset * length;
  const int64_t period = static_cast<int64_t>(sat.first_period) + period_offset;
  const int64_t overlay_len = static_cast<int64_t>(sat.overlay.size());

  HandoffPosition pos;
  pos.code_frac = static_cast<uint32_t>(std::ldexp(chips - static_cast<double>(whole), 32));
  pos.ms_in_code = static_cast<uint8_t>(chip / kChipsPerMs);
  pos.chip_in_ms = static_cast<uint16_t>(chip % kChipsPerMs);
  pos.period = static_cast<uint32_t>(period);
  pos.overlay_index = static_cast<uint16_t>(((period % overlay_len) + overlay_len) % overlay_len);

  const double phase = sat.carrier_phase_cycles +
                       sat.doppler_hz * static_cast<double>(k) / kSampleRate;
  pos.carr_phase = static_cast<uint32_t>(std::ldexp(frac_part(phase), 32));
  pos.carr_freq = static_cast<int32_t>(std::llround(std::ldexp(sat.doppler_hz / kSampleRate, 32)));
  pos.code_freq = static_cast<uint32_t>(std::llround(std::ldexp(sat.code_rate() / kSampleRate, 32)));
  return pos;
}

std::vector<uint32_t> Synth::pack(const std::vector<uint8_t> &bits) {
  std::vector<uint32_t> words((bits.size() + 31) / 32, 0);
  for (size_t c = 0; c < bits.size(); ++c) {
    if (bits[c]) words[c / 32] |= 1u << (c % 32);
  }
  return words;
}

}  // namespace tb
