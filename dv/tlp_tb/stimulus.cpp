// Tracking-loop processor stimulus

#include "stimulus.h"

#include <algorithm>
#include <cmath>

namespace tlp_tb {

namespace {

int32_t uniform_bits(std::mt19937_64 &rng, int bits) {
  if (bits <= 0) return 0;
  const int64_t span = int64_t{1} << bits;
  return static_cast<int32_t>(static_cast<int64_t>(rng() % static_cast<uint64_t>(2 * span)) - span);
}

int32_t clamp_acc(double v) { return static_cast<int32_t>(std::clamp(std::lround(v), long{kAccMin}, long{kAccMax})); }

double triangle(double d) { return std::max(0.0, 1 - std::fabs(d)); }

}  // namespace

Magnitude random_magnitude(std::mt19937_64 &rng) { return static_cast<Magnitude>(rng() % kMagnitudes); }

Taps random_taps(std::mt19937_64 &rng, Magnitude magnitude) {
  Taps taps{};
  const int small_bits = 1 + static_cast<int>(rng() % 14);
  const int medium_bits = 15 + static_cast<int>(rng() % 8);
  for (cg::Acc &tap : taps) {
    for (int32_t *rail : {&tap.i, &tap.q}) {
      switch (magnitude) {
        case Magnitude::kZero:
          *rail = 0;
          break;
        case Magnitude::kSmall:
          *rail = uniform_bits(rng, small_bits);
          break;
        case Magnitude::kMedium:
          *rail = uniform_bits(rng, medium_bits);
          break;
        case Magnitude::kFull:
          *rail = uniform_bits(rng, 25);
          break;
        case Magnitude::kSaturated: {
          const int pick = static_cast<int>(rng() % 4);
          *rail = pick == 0 ? kAccMax : pick == 1 ? kAccMin : pick == 2 ? -kAccMax : uniform_bits(rng, 25);
          break;
        }
        case Magnitude::kExtreme:
          *rail = kAccMin;
          break;
        case Magnitude::kMixed:
          *rail = uniform_bits(rng, static_cast<int>(rng() % 26));
          break;
      }
    }
  }

  // Zero the prompt now and then, so D is 0 and the CORDIC sees (0, 0)
  if (magnitude != Magnitude::kZero && rng() % 6 == 0) {
    taps[kTapP] = {0, 0};
    if (rng() & 1) taps[kTapP6] = {0, 0};
  }
  return taps;
}

uint8_t random_mode(std::mt19937_64 &rng) {
  const uint8_t code = static_cast<uint8_t>(rng() % 4);
  const uint8_t carrier = static_cast<uint8_t>(rng() % 3);
  return cg::tlp_mode(code, rng() & 1, carrier, rng() & 1, rng() & 1, rng() % 8 != 0);
}

int16_t random_weight(std::mt19937_64 &rng) {
  switch (rng() % 6) {
    case 0:
      return INT16_MIN;
    case 1:
      return INT16_MAX;
    case 2:
      return 16384;
    case 3:
      return static_cast<int16_t>(rng() % 16385);
    default:
      return static_cast<int16_t>(rng());
  }
}

cg::DumpRecord random_dump(std::mt19937_64 &rng, int channel, uint8_t mode, bool bank, bool restart) {
  cg::DumpRecord d;
  d.channel = static_cast<uint8_t>(channel);
  d.sample = rng();
  d.period_count = static_cast<uint32_t>(rng());
  d.ms_in_code = static_cast<uint8_t>(rng() % 16);
  d.overlay_index = static_cast<uint16_t>(rng() % 2048);
  d.carr_freq = static_cast<int32_t>(rng());
  d.code_freq = static_cast<uint32_t>(rng());
  cg::Settings &s = d.settings;
  s.pilot_sel = static_cast<uint8_t>(rng() % 4);
  s.b6_blank = rng() & 1;
  s.b6_invert = rng() & 1;
  s.code_ms = static_cast<uint8_t>(rng() % 16);
  s.overlay_len = static_cast<uint16_t>(rng() % 4096);
  s.mask = rng() & ((uint64_t{1} << 33) - 1);
  s.off_ve = static_cast<int8_t>(rng());
  s.off_e = static_cast<int8_t>(rng());
  s.off_l = static_cast<int8_t>(rng());
  s.off_vl = static_cast<int8_t>(rng());
  s.off_e6 = static_cast<int8_t>(rng());
  s.off_l6 = static_cast<int8_t>(rng());
  s.rho = random_weight(rng);
  s.beta = random_weight(rng);
  s.tlp_mode = mode;
  s.coef_bank = bank;
  d.dump_ms = static_cast<uint8_t>(rng() % 32);
  d.overlay_wipe = rng() & 1;
  d.saturated = rng() & 1;
  d.restart = restart;
  d.cmd_seq = static_cast<uint8_t>(rng() % 16);
  d.overlay_bit = (d.period_count >> 7) & 1;
  d.acc = random_taps(rng, random_magnitude(rng));
  return d;
}

cg::CoefWord random_coef(std::mt19937_64 &rng, int k, CoefRange range) {
  cg::CoefWord w;
  w.mantissa = static_cast<int16_t>(rng());
  if (rng() % 8 == 0) w.mantissa = (rng() & 1) ? INT16_MIN : INT16_MAX;
  if (range == CoefRange::kFull && rng() % 8 == 0) {
    w.shift = static_cast<uint8_t>(rng() % 2);
  } else if (range == CoefRange::kFull || rng() % 4 == 0) {
    w.shift = static_cast<uint8_t>(rng() % 64);
  } else {
    w.shift = static_cast<uint8_t>(6 + rng() % 19);
  }

  // Keep K' within 32 bits: |e_c * m| reaches 2^32, so shift by 2 or more
  if (range == CoefRange::kLoop && k == cg::kCoefCp && w.shift < 2) w.shift = 2;
  return w;
}

void write_bank(Bench &bench, int channel, int bank, CoefRange range) {
  for (int set = 0; set < cg::kCoefSets; ++set) {
    for (int k = 0; k < cg::kCoefWords - 1; ++k) {
      bench.write_coef(channel, bank, set, k, random_coef(bench.rng(), k, range));
    }
  }
}

void write_channel_coefs(Bench &bench, int channel, CoefRange range) {
  for (int bank = 0; bank < cg::kCoefBanks; ++bank) write_bank(bench, channel, bank, range);
}

Taps signal_taps(std::mt19937_64 &rng, Signal &signal) {
  static const double offsets[cg::kNumTaps] = {-0.5, -0.25, 0, 0.25, 0.5, -0.25, 0, 0.25, 0};
  static const double weights[cg::kNumTaps] = {1, 1, 1, 1, 1, 0.45, 0.45, 0.45, 0.9};
  std::normal_distribution<double> noise(0, signal.noise > 0 ? signal.noise : 1);
  const double theta = 2 * std::acos(-1.0) * signal.phase;
  Taps taps{};
  for (int t = 0; t < cg::kNumTaps; ++t) {
    const double level = signal.amplitude * weights[t] * triangle(offsets[t] - signal.code);
    const double ni = signal.noise > 0 ? noise(rng) : 0;
    const double nq = signal.noise > 0 ? noise(rng) : 0;
    taps[t] = {clamp_acc(level * std::cos(theta) + ni), clamp_acc(level * std::sin(theta) + nq)};
  }
  signal.phase += signal.frequency;
  signal.phase -= std::floor(signal.phase);
  signal.code += signal.code_rate;
  return taps;
}

bool check_budget(Bench &bench, const char *phase, uint64_t max_interval, uint64_t max_latency) {
  const Stats &s = bench.stats();
  const double mean_latency = s.results > 0 ? static_cast<double>(s.latency_sum) / s.results : 0;
  bench.progress("%s: %lu dumps, interval max %lu over %lu intervals, latency max %lu mean %.1f, %lu in flight",
                 phase, static_cast<unsigned long>(s.accepted), static_cast<unsigned long>(s.max_interval),
                 static_cast<unsigned long>(s.intervals), static_cast<unsigned long>(s.max_latency), mean_latency,
                 static_cast<unsigned long>(s.max_in_flight));
  bool ok = true;
  if (s.intervals == 0) {
    bench.error("%s: no interval measured", phase);
    ok = false;
  }
  if (s.max_interval > max_interval) {
    bench.error("%s: a dump waited %lu cycles after the previous one, budget %lu", phase,
                static_cast<unsigned long>(s.max_interval), static_cast<unsigned long>(max_interval));
    ok = false;
  }
  if (s.max_latency > max_latency) {
    bench.error("%s: latency %lu cycles, budget %lu", phase, static_cast<unsigned long>(s.max_latency),
                static_cast<unsigned long>(max_latency));
    ok = false;
  }
  return ok;
}

}  // namespace tlp_tb
