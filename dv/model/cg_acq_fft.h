// Acquisition FFT model

#pragma once

#include <cstdint>
#include <vector>

namespace cg::acq {

constexpr int kFftBits = 13;
constexpr int kFftSize = 1 << kFftBits;
constexpr int kFftInputWidth = 16;
constexpr int kFftOutputWidth = 24;
constexpr int kTwiddleOne = 16384;
constexpr int kTwiddleQuarter = kFftSize / 4;

struct Cplx {
  int64_t i = 0;
  int64_t q = 0;
  bool operator==(const Cplx &) const = default;
};

// Quarter-wave sine table T(0..2048)
const std::vector<int32_t> &twiddle_table();

// C(m) and S(m) for m from 0 to 8,191
void twiddle(int m, int32_t &cosine, int32_t &sine);

unsigned bit_reverse(unsigned position, int bits = kFftBits);

// Rail width after butterfly stage s (1 to 13)
int fft_stage_width(int stage);

// Forward or inverse transform, output in bit-reversed order
std::vector<Cplx> fft(const std::vector<Cplx> &input, bool inverse);

}  // namespace cg::acq
