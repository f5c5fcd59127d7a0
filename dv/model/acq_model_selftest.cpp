// Acquisition model self-test

#include <cmath>
#include <complex>
#include <cstdio>
#include <functional>
#include <random>
#include <vector>

#include "cg_acq_fft.h"

namespace {

namespace acq = cg::acq;
using acq::Cplx;
using Spectrum = std::vector<std::complex<double>>;

int case_failures = 0;

#define CHECK_EQ(a, b)                                                                   \
  do {                                                                                   \
    const long long got_ = static_cast<long long>(a);                                    \
    const long long want_ = static_cast<long long>(b);                                   \
    if (got_ != want_) {                                                                 \
      std::printf("  line %d: %s = %lld, expected %lld\n", __LINE__, #a, got_, want_); \
      ++case_failures;                                                                   \
    }                                                                                    \
  } while (0)

#define CHECK(cond)                                                   \
  do {                                                                \
    if (!(cond)) {                                                    \
      std::printf("  line %d: %s does not hold\n", __LINE__, #cond); \
      ++case_failures;                                                \
    }                                                                 \
  } while (0)

const double kPi = std::acos(-1.0);

// Direct DFT in double precision, scaled like the FFT
Spectrum reference_dft(const std::vector<Cplx> &input, bool inverse) {
  const int size = acq::kFftSize;
  std::vector<std::complex<double>> turns(size);
  for (int n = 0; n < size; ++n)
    turns[n] = std::polar(1.0, (inverse ? 2.0 : -2.0) * kPi * n / size);
  Spectrum out(size);
  for (int k = 0; k < size; ++k) {
    std::complex<double> sum = 0.0;
    for (int n = 0; n < size; ++n) {
      if (input[n].i == 0 && input[n].q == 0) continue;
      sum += std::complex<double>(input[n].i, input[n].q) *
             turns[(static_cast<long>(k) * n) % size];
    }
    out[k] = sum / 32.0;
  }
  return out;
}

double snr_db(const std::vector<Cplx> &fixed, const Spectrum &ideal) {
  double signal = 0.0;
  double error = 0.0;
  for (int p = 0; p < acq::kFftSize; ++p) {
    const auto want = ideal[acq::bit_reverse(p)];
    const std::complex<double> got(fixed[p].i, fixed[p].q);
    signal += std::norm(want);
    error += std::norm(got - want);
  }
  return error == 0.0 ? 300.0 : 10.0 * std::log10(signal / error);
}

void test_twiddle_table() {
  const auto &table = acq::twiddle_table();
  CHECK_EQ(table.size(), 2049);
  CHECK_EQ(table[0], 0);
  CHECK_EQ(table[1], 13);
  CHECK_EQ(table[1024], 11585);
  CHECK_EQ(table[2048], 16384);
  int32_t cosine = 0;
  int32_t sine = 0;
  acq::twiddle(2048, cosine, sine);
  CHECK_EQ(cosine, 0);
  CHECK_EQ(sine, 16384);
  acq::twiddle(4096 + 1, cosine, sine);
  CHECK_EQ(cosine, -16384);
  CHECK_EQ(sine, -13);
  CHECK_EQ(acq::bit_reverse(1), 4096);
  CHECK_EQ(acq::bit_reverse(6), 3072);
}

// An impulse at 0 sees only W(0), so every bin is the amplitude halved five times
void test_impulse_at_zero() {
  for (bool inverse : {false, true}) {
    std::vector<Cplx> input(acq::kFftSize);
    input[0] = {32767, -32768};
    const auto out = acq::fft(input, inverse);
    for (int p = 0; p < acq::kFftSize; ++p) {
      CHECK_EQ(out[p].i, 1024);
      CHECK_EQ(out[p].q, -1024);
    }
  }
}

// Compare one input with the DFT and print the SNR
void compare(const char *name, const std::vector<Cplx> &input, double floor_db) {
  for (bool inverse : {false, true}) {
    const auto out = acq::fft(input, inverse);
    const double snr = snr_db(out, reference_dft(input, inverse));
    std::printf("  %-24s %s SNR %.1f dB\n", name, inverse ? "inverse" : "forward", snr);
    CHECK(snr > floor_db);
  }
}

// Swapping the rails at both ends of the forward FFT gives the inverse bit for bit
void test_inverse_by_swap() {
  std::mt19937 random(7);
  std::uniform_int_distribution<int> rail(-32768, 32767);
  std::vector<Cplx> input(acq::kFftSize);
  std::vector<Cplx> swapped(acq::kFftSize);
  for (int n = 0; n < acq::kFftSize; ++n) {
    input[n] = {rail(random), rail(random)};
    swapped[n] = {input[n].q, input[n].i};
  }
  const auto inverse = acq::fft(input, true);
  const auto forward = acq::fft(swapped, false);
  int mismatches = 0;
  for (int p = 0; p < acq::kFftSize; ++p)
    mismatches += !(inverse[p].i == forward[p].q && inverse[p].q == forward[p].i);
  CHECK_EQ(mismatches, 0);
}

void test_impulses() {
  std::vector<Cplx> input(acq::kFftSize);
  input[1] = {20000, 0};
  compare("impulse at 1", input, 55.0);
  input[1] = {};
  input[5000] = {-12345, 23456};
  compare("impulse at 5000", input, 55.0);
}

void test_tones() {
  std::vector<Cplx> input(acq::kFftSize);
  for (int bin : {1, 1000, 4096, 8191}) {
    for (int n = 0; n < acq::kFftSize; ++n) {
      const double phase = 2.0 * kPi * bin * n / acq::kFftSize + 0.3;
      input[n] = {std::lround(30000.0 * std::cos(phase)), std::lround(30000.0 * std::sin(phase))};
    }
    char name[32];
    std::snprintf(name, sizeof name, "tone at bin %d", bin);
    compare(name, input, 60.0);
  }

  // Check the tone's own bin directly
  const auto out = acq::fft(input, false);
  const double peak = std::hypot(static_cast<double>(out[acq::bit_reverse(8191)].i),
                                 static_cast<double>(out[acq::bit_reverse(8191)].q));
  CHECK(std::fabs(peak - 30000.0 * 8192.0 / 32.0) < 64.0);
}

// A 4-bit input is limited by the output LSB, so the search scales its inputs up
void test_random() {
  std::mt19937 random(11);
  for (int width : {16, 12, 4}) {
    std::uniform_int_distribution<int> rail(-(1 << (width - 1)), (1 << (width - 1)) - 1);
    std::vector<Cplx> input(acq::kFftSize);
    for (auto &x : input) x = {rail(random), rail(random)};
    char name[32];
    std::snprintf(name, sizeof name, "random %d-bit", width);
    compare(name, input, width == 4 ? 20.0 : 60.0);
  }
}

// Full-scale rails that add up must saturate at the twiddle, not wrap
void test_saturation() {
  std::vector<Cplx> input(acq::kFftSize);
  for (int n = 0; n < acq::kFftSize; ++n) input[n] = {n % 2 ? 32767 : -32768, 32767};
  const auto out = acq::fft(input, false);
  for (const auto &x : out) {
    CHECK(x.i >= -(1 << 23) && x.i < (1 << 23));
    CHECK(x.q >= -(1 << 23) && x.q < (1 << 23));
  }
}

struct Case {
  const char *name;
  std::function<void()> run;
};

}  // namespace

int main() {
  const Case cases[] = {
      {"twiddle_table", test_twiddle_table},
      {"fft_impulse_at_zero", test_impulse_at_zero},
      {"fft_inverse_by_swap", test_inverse_by_swap},
      {"fft_impulses", test_impulses},
      {"fft_tones", test_tones},
      {"fft_random", test_random},
      {"fft_saturation", test_saturation},
  };
  int passed = 0;
  int failed = 0;
  for (const auto &c : cases) {
    std::printf("%s\n", c.name);
    case_failures = 0;
    c.run();
    std::printf("  %s\n", case_failures == 0 ? "pass" : "FAIL");
    (case_failures == 0 ? passed : failed)++;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
