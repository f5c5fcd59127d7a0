// Acquisition model self-test

#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdio>
#include <functional>
#include <random>
#include <vector>

#include "cg_acq_fft.h"
#include "cg_acq_model.h"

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


// Coefficients against their generating rule and the stated response
void test_decim_coefficients() {
  const auto &h = acq::decim_coefficients();
  const double a = 3.6 / 40.92;
  long sum = 0;
  long magnitude = 0;
  for (int t = 0; t < acq::kDecimTaps; ++t) {
    const double u = a * (t - 100);
    const double sinc = t == 100 ? 1.0 : std::sin(kPi * u) / (kPi * u);
    const double window = 0.54 - 0.46 * std::cos(2.0 * kPi * t / 200.0);
    CHECK_EQ(h[t], std::lround(65536.0 * a * sinc * window));
    CHECK_EQ(h[t], h[200 - t]);
    sum += h[t];
    magnitude += std::labs(h[t]);
  }
  CHECK_EQ(sum, 65638);
  CHECK_EQ(magnitude, 114538);

  auto gain_db = [&](double hz) {
    std::complex<double> response = 0.0;
    for (int t = 0; t < acq::kDecimTaps; ++t)
      response += static_cast<double>(h[t]) * std::polar(1.0, -2.0 * kPi * hz / 40.92e6 * t);
    return 20.0 * std::log10(std::abs(response) / 65536.0);
  };
  for (double hz = 0.0; hz <= 1.4e6; hz += 0.05e6) CHECK(std::fabs(gain_db(hz)) < 0.02);
  CHECK(std::fabs(gain_db(1.8e6) + 6.0) < 0.1);
  CHECK(gain_db(2.046e6) < -27.0);
  double near = -300.0;
  for (double hz = 2.2e6; hz <= 20.46e6; hz += 0.01e6) near = std::max(near, gain_db(hz));
  CHECK(near < -52.0);
  double worst = -300.0;
  for (double hz = 2.5e6; hz <= 20.46e6; hz += 0.01e6) worst = std::max(worst, gain_db(hz));
  std::printf("  stop band from 2.5 MHz: %.1f dB\n", worst);
  CHECK(worst < -58.0);
}

void test_requantize() {
  CHECK_EQ(acq::requantize(655360, 128), 5);
  CHECK_EQ(acq::requantize(-655360, 128), -5);
  CHECK_EQ(acq::requantize(65536 * 14 - 1, 128), 7);
  CHECK_EQ(acq::requantize(int64_t{1} << 24, 255), 7);
  CHECK_EQ(acq::requantize(-(int64_t{1} << 24), 255), -7);
  CHECK_EQ(acq::requantize(-65536, 128), 0);
  CHECK_EQ(acq::requantize(-196608, 128), -1);
  CHECK_EQ(acq::requantize(12345, 0), 0);
}

struct Impulse : acq::InputStream {
  int64_t at = 0;
  void sample(int64_t n, int32_t &i, int32_t &q) const override {
    i = n == at ? 127 : 0;
    q = n == at ? -128 : 0;
  }
};

// An input impulse shows at the snapshot sample that carries its date
void test_capture_dating() {
  Impulse impulse;
  const uint64_t start = 1000003;
  impulse.at = static_cast<int64_t>(start) - 100 + 10 * 37;
  const auto snapshot = acq::capture(impulse, start, 64, 255);
  CHECK_EQ(snapshot.date, start - 100);
  const auto &h = acq::decim_coefficients();
  for (int j = 0; j < 64; ++j) {
    const int t = 100 + 10 * (j - 37);
    const int64_t tap = t >= 0 && t <= 200 ? h[t] : 0;
    CHECK_EQ(snapshot.samples[j].i, acq::requantize(tap * 127, 255));
    CHECK_EQ(snapshot.samples[j].q, acq::requantize(tap * -128, 255));
  }
  CHECK_EQ(snapshot.samples[37].i, 7);
  CHECK_EQ(snapshot.samples[38].i, 1);
  CHECK_EQ(snapshot.samples[39].i, -1);

  // Sample 0 of a capture started at 50 sees only history that is zero
  impulse.at = 0;
  const auto early = acq::capture(impulse, 50, 4, 255);
  CHECK_EQ(early.samples[0].i, 0);
  CHECK_EQ(early.date, static_cast<uint64_t>(50) - 100);
}

void test_snapshot_layout() {
  acq::Snapshot snapshot;
  snapshot.samples.resize(acq::kSnapshotMax);
  snapshot.samples[0] = {1, -1};
  snapshot.samples[3] = {-7, 7};
  snapshot.samples[8192 + 6] = {2, 3};
  snapshot.samples[acq::kSnapshotMax - 1] = {-8, 0};
  CHECK_EQ(acq::snapshot_row(snapshot, 0, 0), 0x790000F1u);
  CHECK_EQ(acq::snapshot_row(snapshot, 1, 1), 0x00320000u);
  CHECK_EQ(acq::snapshot_row(snapshot, 15, 2015), 0x08000000u);
  CHECK_EQ(acq::snapshot_row(snapshot, 15, 2016), 0u);
}

void test_code_samples() {
  std::vector<uint32_t> words(320, 0);
  words[0] = 0x00000002u;
  words[127] = 0x08000000u;
  const auto galileo = acq::code_samples(words, 4);
  CHECK_EQ(galileo.size(), 16368);
  const int8_t first[12] = {1, 1, -1, -1, -1, -1, 1, 1, 1, 1, -1, -1};
  for (int t = 0; t < 12; ++t) CHECK_EQ(galileo[t], first[t]);
  CHECK_EQ(galileo[4 * 4091], -1);
  CHECK_EQ(galileo[4 * 4091 + 2], 1);
  CHECK_EQ(acq::code_samples(words, 10).size(), 40920);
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
      {"decim_coefficients", test_decim_coefficients},
      {"decim_requantize", test_requantize},
      {"capture_dating", test_capture_dating},
      {"snapshot_layout", test_snapshot_layout},
      {"code_samples", test_code_samples},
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
