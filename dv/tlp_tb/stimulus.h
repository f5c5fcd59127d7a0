// Tracking-loop processor stimulus

#pragma once

#include <array>
#include <cstdint>
#include <random>

#include "bench.h"

namespace tlp_tb {

// Magnitude classes of the accumulator rails
enum class Magnitude {
  kZero,
  kSmall,
  kMedium,
  kFull,
  kSaturated,
  kExtreme,
  kMixed,
};

constexpr int kMagnitudes = 7;
constexpr int kTapP = 2;
constexpr int kTapP6 = 6;
constexpr int32_t kAccMax = (1 << 25) - 1;
constexpr int32_t kAccMin = -(1 << 25);

// Coefficient ranges: the loop tests keep the proportional code term
// inside its 32-bit state word, the random test uses every shift
enum class CoefRange {
  kLoop,
  kFull,
};

using Taps = std::array<cg::Acc, cg::kNumTaps>;

Taps random_taps(std::mt19937_64 &rng, Magnitude magnitude);
Magnitude random_magnitude(std::mt19937_64 &rng);

// A dump with every field the unit only copies or ignores filled at random
cg::DumpRecord random_dump(std::mt19937_64 &rng, int channel, uint8_t mode, bool bank, bool restart);

// A tlp_mode with one of the three defined carrier discriminators
uint8_t random_mode(std::mt19937_64 &rng);

// Weights, with the extremes and unity drawn often
int16_t random_weight(std::mt19937_64 &rng);

cg::CoefWord random_coef(std::mt19937_64 &rng, int k, CoefRange range);
void write_channel_coefs(Bench &bench, int channel, CoefRange range);
void write_bank(Bench &bench, int channel, int bank, CoefRange range);

// Taps of a noiseless or noisy correlation peak
struct Signal {
  double amplitude = 1e6;
  double phase = 0;      // cycles
  double frequency = 0;  // cycles per dump
  double code = 0;       // chips, incoming minus prompt
  double code_rate = 0;  // chips per dump
  double noise = 0;      // standard deviation per rail, in accumulator units
};

Taps signal_taps(std::mt19937_64 &rng, Signal &signal);

bool check_budget(Bench &bench, const char *phase, uint64_t max_interval, uint64_t max_latency);

}  // namespace tlp_tb
