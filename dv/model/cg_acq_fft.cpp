// Acquisition FFT model

#include "cg_acq_fft.h"

#include <cassert>
#include <cmath>

namespace cg::acq {

namespace {

int64_t saturate(int64_t value, int width) {
  const int64_t high = (int64_t{1} << (width - 1)) - 1;
  const int64_t low = -(int64_t{1} << (width - 1));
  return value > high ? high : (value < low ? low : value);
}

void butterfly(Cplx &a, Cplx &b, int stage) {
  const Cplx sum{a.i + b.i, a.q + b.q};
  const Cplx difference{a.i - b.i, a.q - b.q};
  if (stage <= 8) {
    a = sum;
    b = difference;
    return;
  }
  a = {(sum.i + 1) >> 1, (sum.q + 1) >> 1};
  b = {(difference.i + 1) >> 1, (difference.q + 1) >> 1};
}

void rotate(Cplx &x, int m, bool inverse, int width) {
  if (m == 0) return;
  int32_t cosine = 0;
  int32_t sine = 0;
  twiddle(m, cosine, sine);
  if (inverse) sine = -sine;
  const int64_t real = x.i * cosine + x.q * sine;
  const int64_t imag = x.q * cosine - x.i * sine;
  x.i = saturate((real + 8192) >> 14, width);
  x.q = saturate((imag + 8192) >> 14, width);
}

}  // namespace

const std::vector<int32_t> &twiddle_table() {
  static const std::vector<int32_t> table = [] {
    std::vector<int32_t> values(kTwiddleQuarter + 1);
    const double pi = std::acos(-1.0);
    for (int r = 0; r <= kTwiddleQuarter; ++r)
      values[r] =
          static_cast<int32_t>(std::lround(kTwiddleOne * std::sin(2.0 * pi * r / kFftSize)));
    return values;
  }();
  return table;
}

void twiddle(int m, int32_t &cosine, int32_t &sine) {
  const auto &table = twiddle_table();
  const int g = m / kTwiddleQuarter;
  const int r = m % kTwiddleQuarter;
  assert(g <= 3);
  if (g == 0) {
    cosine = table[kTwiddleQuarter - r];
    sine = table[r];
  } else if (g == 1) {
    cosine = -table[r];
    sine = table[kTwiddleQuarter - r];
  } else if (g == 2) {
    cosine = -table[kTwiddleQuarter - r];
    sine = -table[r];
  } else {
    cosine = table[r];
    sine = -table[kTwiddleQuarter - r];
  }
}

unsigned bit_reverse(unsigned position, int bits) {
  unsigned reversed = 0;
  for (int b = 0; b < bits; ++b) reversed |= ((position >> b) & 1u) << (bits - 1 - b);
  return reversed;
}

int fft_stage_width(int stage) { return stage <= 8 ? kFftInputWidth + stage : kFftOutputWidth; }

std::vector<Cplx> fft(const std::vector<Cplx> &input, bool inverse) {
  assert(static_cast<int>(input.size()) == kFftSize);
  std::vector<Cplx> x(kFftSize);
  for (int n = 0; n < kFftSize; ++n)
    x[n] = {saturate(input[n].i, kFftInputWidth), saturate(input[n].q, kFftInputWidth)};

  // Run the six radix-2^2 pairs
  for (int pair = 0; pair < 6; ++pair) {
    const int length = kFftSize >> (2 * pair);
    const int half = length / 2;
    const int quarter = length / 4;
    const int first = 2 * pair + 1;
    const int second = 2 * pair + 2;
    const int step = 1 << (2 * pair);
    for (int base = 0; base < kFftSize; base += length) {
      Cplx *block = &x[base];
      for (int i = 0; i < half; ++i) butterfly(block[i], block[i + half], first);

      for (int i = 0; i < quarter; ++i) butterfly(block[i], block[i + quarter], second);
      for (int i = 0; i < quarter; ++i) {
        const Cplx raw = block[half + quarter + i];
        Cplx turned = inverse ? Cplx{-raw.q, raw.i} : Cplx{raw.q, -raw.i};
        butterfly(block[half + i], turned, second);
        block[half + quarter + i] = turned;
      }

      static const int exponent[4] = {0, 2, 1, 3};
      for (int u = 0; u < 4; ++u)
        for (int i = 0; i < quarter; ++i)
          rotate(block[u * quarter + i], exponent[u] * i * step, inverse, fft_stage_width(second));
    }
  }

  // Run the last radix-2 stage
  for (int i = 0; i < kFftSize / 2; ++i) butterfly(x[2 * i], x[2 * i + 1], 13);
  return x;
}

}  // namespace cg::acq
