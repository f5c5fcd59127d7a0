// Acquisition model self-test

#include <algorithm>
#include <array>
#include <cmath>
#include <complex>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "cg_acq_fft.h"
#include "cg_acq_model.h"
#include "cg_acq_search.h"
#include "cg_fe_model.h"
#include "synth.h"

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
  CHECK_EQ(acq::requantize(16 * 655360, 128), 5);
  CHECK_EQ(acq::requantize(-16 * 655360, 128), -5);
  CHECK_EQ(acq::requantize(9437184, 128), 5);
  CHECK_EQ(acq::requantize(9437183, 128), 4);
  CHECK_EQ(acq::requantize(-9437184, 128), -4);
  CHECK_EQ(acq::requantize(int64_t{1} << 28, 255), 7);
  CHECK_EQ(acq::requantize(-(int64_t{1} << 28), 255), -7);
  CHECK_EQ(acq::requantize(-16 * 65536, 128), 0);
  CHECK_EQ(acq::requantize(-16 * 196608, 128), -1);
  CHECK_EQ(acq::requantize(12345, 0), 0);
}

struct Impulse : acq::InputStream {
  int64_t at = 0;
  void sample(int64_t n, int32_t &i, int32_t &q) const override {
    i = n == at ? 16 * 127 : 0;
    q = n == at ? 16 * -128 : 0;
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
    CHECK_EQ(snapshot.samples[j].i, acq::requantize(tap * 16 * 127, 255));
    CHECK_EQ(snapshot.samples[j].q, acq::requantize(tap * 16 * -128, 255));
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


// Placement, span and the acceptance rule
void test_placement() {
  acq::SearchSettings galileo;
  CHECK_EQ(acq::span(galileo), 4);
  CHECK_EQ(acq::windows_used(galileo), 7);
  CHECK_EQ(acq::samples_needed(galileo), 32744);
  CHECK(acq::search_fits(galileo, 32744));
  CHECK(!acq::search_fits(galileo, 32740));

  acq::SearchSettings l1c;
  l1c.period_ms = 10;
  l1c.blocks = 2;
  CHECK_EQ(acq::span(l1c), 8);
  CHECK_EQ(acq::block_place(l1c, 3, 0).window, 3);
  CHECK_EQ(acq::block_place(l1c, 3, 1).window, 7);
  CHECK_EQ(acq::block_place(l1c, 3, 1).code_block, 4);
  CHECK_EQ(acq::code_blocks_used(l1c), 8);
  l1c.blocks = 3;
  CHECK_EQ(acq::block_place(l1c, 3, 2).window, 13);
  CHECK_EQ(acq::block_place(l1c, 3, 2).code_block, 0);
  CHECK_EQ(acq::span(l1c), 14);

  l1c.coherent = 1;
  l1c.blocks = 20;
  CHECK_EQ(acq::span(l1c), 20);
  CHECK(acq::search_fits(l1c, acq::kSnapshotMax));
  l1c.blocks = 21;
  CHECK_EQ(acq::span(l1c), 21);
  CHECK(!acq::search_fits(l1c, acq::kSnapshotMax));

  l1c.coherent = 10;
  l1c.blocks = 1;
  CHECK(acq::search_fits(l1c, acq::kSnapshotMax));
  l1c.coherent = 11;
  CHECK(!acq::search_fits(l1c, acq::kSnapshotMax));
}

void test_rotor_and_exponent() {
  int32_t cosine = 0;
  int32_t sine = 0;
  acq::rotor(0, cosine, sine);
  CHECK_EQ(cosine, 2047);
  CHECK_EQ(sine, 0);
  acq::rotor(256, cosine, sine);
  CHECK_EQ(cosine, 0);
  CHECK_EQ(sine, 2047);
  acq::rotor(128, cosine, sine);
  CHECK_EQ(cosine, 1447);
  CHECK_EQ(sine, 1447);
  acq::rotor(1023, cosine, sine);
  CHECK_EQ(cosine, 2047);
  CHECK_EQ(sine, -13);
  CHECK_EQ(acq::window_exponent(0), 1);
  CHECK_EQ(acq::window_exponent(131071), 9);
  CHECK_EQ(acq::window_exponent(131072), 10);
  CHECK_EQ(acq::window_exponent(262144), 10);
  CHECK_EQ(acq::window_exponent(524288), 11);
  CHECK_EQ(acq::fraction_word(-5, 3), 393601u);
}

// ADC words, or the front end's acquisition tap when it is filled
struct Recorded : acq::InputStream {
  std::vector<int8_t> i;
  std::vector<int8_t> q;
  std::vector<int16_t> tap_i;
  std::vector<int16_t> tap_q;
  void sample(int64_t n, int32_t &si, int32_t &sq) const override {
    if (!tap_i.empty()) {
      si = n < static_cast<int64_t>(tap_i.size()) ? tap_i[n] : 0;
      sq = n < static_cast<int64_t>(tap_q.size()) ? tap_q[n] : 0;
      return;
    }
    si = n < static_cast<int64_t>(i.size()) ? acq::kTapScale * i[n] : 0;
    sq = n < static_cast<int64_t>(q.size()) ? acq::kTapScale * q[n] : 0;
  }
};


// Check cells worked out from the list rules
void test_candidate_list() {
  acq::CandidateList list(16368);
  list.offer({100, 1, 0});
  list.offer({90, 4, 2});      // neighbour of a better entry, dropped
  list.offer({120, 16366, 1}); // neighbour across the wrap, replaces 100
  CHECK_EQ(list.entries().size(), 1);
  CHECK_EQ(list.entries()[0].phase, 16366);
  list.offer({120, 20, 0});    // equal value, not a neighbour, goes after
  list.offer({50, 30, 3});
  list.offer({50, 40, 0});
  CHECK_EQ(list.entries().size(), 4);
  CHECK_EQ(list.entries()[1].phase, 20);
  CHECK_EQ(list.entries()[2].phase, 30);
  CHECK_EQ(list.entries()[3].phase, 40);
  list.offer({60, 27, 2});     // replaces the 50 at phase 30, bins 3 and 2
  CHECK_EQ(list.entries().size(), 4);
  CHECK_EQ(list.entries()[2].phase, 27);
  CHECK_EQ(list.entries()[3].phase, 40);
  for (int n = 0; n < 4; ++n) list.offer({static_cast<double>(70 + n), 1000 + 100 * n, 0});
  CHECK_EQ(list.entries().size(), 8);
  CHECK_EQ(list.entries().back().phase, 40);
  list.offer({50, 5000, 0});   // full and not above the last, dropped
  CHECK_EQ(list.entries().back().phase, 40);
  list.offer({51, 5000, 0});   // full, the last falls out
  CHECK_EQ(list.entries().back().phase, 5000);
  CHECK_EQ(list.entries().size(), 8);
}

// A silent snapshot: every exponent 1, a zero noise sum and peaks in output order
void test_zero_snapshot() {
  acq::Snapshot snapshot;
  snapshot.samples.resize(32744);
  std::vector<uint32_t> words(128, 0x5A5A5A5Au);
  const auto code = acq::code_samples(words, 4);
  const auto result = acq::search(snapshot, code, acq::SearchSettings{});
  CHECK_EQ(result.exponent, 1);
  CHECK_EQ(result.noise_sum, 0);
  const int phases[3] = {0, 14320, 15344};
  for (int p = 0; p < acq::kPeaks; ++p) {
    CHECK(result.peaks[p].valid);
    CHECK(!result.peaks[p].detected);
    CHECK_EQ(result.peaks[p].value, 0);
    CHECK_EQ(result.peaks[p].phase, phases[p]);
    CHECK_EQ(result.peaks[p].bin, -40);
  }
}


// Start checks at their edges
void test_start_checks() {
  acq::StartRequest request;
  request.held = true;
  request.held_length = 32744;
  CHECK(acq::start_accepted(request));
  request.held_length = 32740;
  CHECK(!acq::start_accepted(request));
  request.held_length = 32744;
  request.busy = true;
  CHECK(!acq::start_accepted(request));
  request.busy = false;
  request.held = false;
  CHECK(!acq::start_accepted(request));

  request.capture = true;
  request.capture_length = 32744;
  request.capture_start = 1000;
  request.last_strobe = 936;
  CHECK(acq::start_accepted(request));
  request.last_strobe = 937;
  CHECK(!acq::start_accepted(request));
  request.last_strobe = -1;
  request.capture_start = 62;
  CHECK(!acq::start_accepted(request));
  request.capture_start = 63;
  CHECK(acq::start_accepted(request));
  request.capture_start = (uint64_t{1} << 31) - 2;
  CHECK(acq::start_accepted(request));
  request.capture_start = (uint64_t{1} << 31) - 1;
  CHECK(!acq::start_accepted(request));
  request.capture_start = 64;
  request.capture_length = 0;
  CHECK(!acq::start_accepted(request));

  request.capture_length = acq::kSnapshotMax;
  request.settings.period_ms = 10;
  request.settings.coherent = 1;
  request.settings.blocks = 20;
  CHECK(acq::start_accepted(request));
  request.settings.blocks = 21;
  CHECK(!acq::start_accepted(request));
  request.settings.blocks = 1;
  request.settings.channel = 40;
  CHECK(!acq::start_accepted(request));
}

// Register words and record bytes of a made-up result
void test_result_layout() {
  acq::SearchResult result;
  result.noise_sum = 0x123456789AULL;
  result.exponent = 10;
  result.peaks[0] = {1000, 40919, -40, true, true};
  result.peaks[1] = {500, 7, 3, true, false};
  acq::SearchSettings settings;
  settings.channel = 37;
  settings.period_ms = 10;
  settings.doppler_word = -2;
  settings.cfar = 0x160;
  const auto words = acq::result_words(result);
  CHECK_EQ(words.status, 0x13Cu);
  CHECK_EQ(words.code[0], 40919u | (10229u << 16));
  CHECK_EQ(words.bin[0], 0x3D8u);
  CHECK_EQ(words.bin[1], 0x103u);
  CHECK_EQ(words.bin[2], 0u);
  CHECK_EQ(words.noise_hi, 0x12u);
  const auto bytes = acq::acquisition_record(result, settings, 0x0102030405060708ULL, 9);
  CHECK_EQ(bytes[0], 4);
  CHECK_EQ(bytes[1], 1);
  CHECK_EQ(bytes[2], 9);
  CHECK_EQ(bytes[4], 37);
  CHECK_EQ(bytes[5], 10);
  CHECK_EQ(bytes[8], 0x08);
  CHECK_EQ(bytes[15], 0x01);
  CHECK_EQ(bytes[16], 0x9A);
  CHECK_EQ(bytes[24], 0xFE);
  CHECK_EQ(bytes[27], 0xFF);
  CHECK_EQ(bytes[28], 0x60);
  CHECK_EQ(bytes[29], 0x01);
  CHECK_EQ(bytes[30], 10);
  CHECK_EQ(bytes[31], 0x13);
  CHECK_EQ(bytes[32], 0xE8);
  CHECK_EQ(bytes[36], 0xD7);
  CHECK_EQ(bytes[37], 0x9F);
  CHECK_EQ(bytes[38], 0xD8);
  CHECK_EQ(bytes[48], 0);

  // Set the gap bit of a snapshot that spans a gap
  CHECK_EQ(acq::result_words(result, true).status, 0x93Cu);
  CHECK_EQ(acq::acquisition_record(result, settings, 0x0102030405060708ULL, 9, true)[31], 0x93);
}

struct Scenario {
  tb::SignalKind kind = tb::SignalKind::kGalileoE1;
  int seed = 1;
  double cn0 = 42.0;
  bool cn0_of_pilot = false;
  acq::SearchSettings settings;
  bool set_doppler = false;
  double doppler = 0.0;
  bool set_phase = false;
  double phase_samples = 0.0;  // truth code phase at snapshot sample 0
  bool alternate_overlay = false;
  double cw_offset = 0.0;
  double cw_amplitude = 0.0;
  uint32_t scale = 128;
  bool twin = false;
  bool notch = false;  // notch 1 of the front end on, started ahead of the capture
  uint32_t notch_ctrl = 0;
  uint32_t notch_init = 0;
};

struct Trial {
  acq::SearchResult result;
  double truth_phase = 0.0;
  double truth_bin = 0.0;
  bool found = false;
  double phase_error = 0.0;
  double bin_error = 0.0;
  double loss_search = 0.0;
  double loss_total = 0.0;
  bool twin_found = false;
};

double phase_error(double reported, double truth, int length) {
  double x = std::fmod(reported - truth, static_cast<double>(length));
  if (x > length / 2.0) x -= length;
  if (x < -length / 2.0) x += length;
  return x;
}

// Front-end registers of notch 1
constexpr uint32_t kFeStage = 0x20C;
constexpr uint32_t kFeCommit = 0x210;
constexpr uint32_t kNotch1Ctrl = 0x280;
constexpr uint32_t kNotch1Init = 0x284;
constexpr uint32_t kNotchModeOn = 1;
constexpr uint64_t kNotchLead = 409200;  // 10 ms for the notch to settle
constexpr uint32_t kNotchRadius = 250;
constexpr uint32_t kNotchStep = 12;

// Replace the ADC words by the acquisition tap of the front-end model with notch 1 on
void pass_notch(const Scenario &scenario, Recorded &input) {
  cg::FrontEndModel front_end;
  front_end.write(kNotch1Ctrl, scenario.notch_ctrl);
  front_end.write(kNotch1Init, scenario.notch_init);
  front_end.write(kFeStage, kNotchModeOn << 8);
  front_end.write(kFeCommit, 0);
  input.tap_i.resize(input.i.size());
  input.tap_q.resize(input.q.size());
  for (size_t n = 0; n < input.i.size(); ++n) {
    front_end.step(input.i[n], input.q[n]);
    input.tap_i[n] = static_cast<int16_t>(front_end.taps().n2_i);
    input.tap_q[n] = static_cast<int16_t>(front_end.taps().n2_q);
  }
  const cg::NotchState &state = front_end.notch(0);
  std::printf("    notch 1 at %.0f Hz\n", cg::notch_frequency(state.zsr(), state.zsi()));
}

// Tap samples of one scenario and the satellite that made them
struct Input {
  Recorded samples;
  tb::Satellite truth;
  uint64_t start = 0;
  int length = 0;
};

// Synthesize the tap of one scenario. A signal-only input drops the noise and
// the data component and raises the pilot by 40 dB, so that the 8-bit ADC
// words keep its shape.
Input synthesize(const Scenario &scenario, bool signal_only = false) {
  const auto &settings = scenario.settings;
  const int period = settings.period_ms;
  const bool l1c = scenario.kind == tb::SignalKind::kGpsL1c;
  tb::Synth synth(1000 + scenario.seed + (l1c ? 500 : 0));
  const int sat = synth.add_satellite(scenario.kind, period, l1c ? 1800 : 25);
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  auto &truth = synth.sat(sat);
  truth.cn0_dbhz = scenario.cn0;
  truth.cn0_of_pilot = scenario.cn0_of_pilot;
  truth.doppler_hz = -4900.0 + 9800.0 * uniform(synth.rng());
  truth.code_phase_chips = uniform(synth.rng()) * truth.code_length();
  truth.carrier_phase_cycles = uniform(synth.rng());
  if (scenario.set_doppler) truth.doppler_hz = scenario.doppler;
  if (scenario.alternate_overlay)
    for (size_t b = 0; b < truth.overlay.size(); ++b) truth.overlay[b] = b & 1;
  if (scenario.cw_amplitude > 0.0)
    synth.add_interferer({scenario.cw_offset, scenario.cw_amplitude, 0.3});

  const uint64_t start = 3000 + scenario.seed * 17 + (scenario.notch ? kNotchLead : 0);
  if (scenario.set_phase) {
    const double length_chips = truth.code_length();
    const double at_start =
        scenario.phase_samples / 4.0 - truth.code_rate() * (start - 100) / tb::kSampleRate;
    truth.code_phase_chips = std::fmod(at_start + 1000.0 * length_chips, length_chips);
  }
  if (signal_only) {
    synth.set_noise_sigma(100.0 * synth.noise_sigma());
    synth.set_noise_enabled(false);
    truth.data_enabled = false;
  }
  const int length = static_cast<int>((acq::samples_needed(settings) + 3) / 4 * 4);
  Input made;
  Recorded &input = made.samples;
  const size_t total = start + 10 * static_cast<size_t>(length) + 1;
  input.i.resize(total);
  input.q.resize(total);
  for (size_t n = 0; n < total; ++n) synth.next(input.i[n], input.q[n]);
  if (scenario.notch) pass_notch(scenario, input);
  made.truth = truth;
  made.start = start;
  made.length = length;
  return made;
}

// Synthesize, capture and search one scenario, then the twin on both snapshots
Trial run_trial(const Scenario &scenario) {
  const auto &settings = scenario.settings;
  const int period = settings.period_ms;
  const Input made = synthesize(scenario);
  const Recorded &input = made.samples;
  const tb::Satellite &truth = made.truth;
  const uint64_t start = made.start;
  const int length = made.length;

  const auto snapshot = acq::capture(input, start, length, scenario.scale);
  const auto code = acq::code_samples(tb::Synth::pack(truth.pilot_code), period, settings.blank);
  Trial trial;
  trial.result = acq::search(snapshot, code, settings);
  const auto &result = trial.result;

  const int code_samples = acq::kSamplesPerMs * period;
  trial.truth_phase = 4.0 * std::fmod(truth.chips_at(start - 100), truth.code_length());
  trial.truth_bin = (truth.doppler_hz - settings.doppler_word * 4092000.0 / 4294967296.0) / 125.0;
  // Judge the centre of the reported quarter chip, which is the unbiased estimate
  trial.phase_error = phase_error(result.peaks[0].phase + 0.5, trial.truth_phase, code_samples);
  trial.bin_error = result.peaks[0].bin - trial.truth_bin;
  trial.found = std::fabs(trial.phase_error) <= 1.0 && std::fabs(trial.bin_error) <= 1.0;

  std::printf(
      "  seed %d: Doppler %7.1f Hz, truth phase %8.2f, peak phase %5d (%+5.2f) bin %3d (%+5.2f), "
      "peak/mean %6.1f, detected %d, e_max %d, %s\n",
      scenario.seed, truth.doppler_hz, trial.truth_phase, result.peaks[0].phase, trial.phase_error,
      result.peaks[0].bin, trial.bin_error, result.peaks[0].value / result.mean_cell,
      result.peaks[0].detected, result.exponent, trial.found ? "found" : "MISSED");
  for (int p = 1; p < acq::kPeaks; ++p)
    std::printf("    peak %d: phase %5d bin %3d peak/mean %6.1f\n", p, result.peaks[p].phase,
                result.peaks[p].bin, result.peaks[p].value / result.mean_cell);
  if (!scenario.twin) return trial;

  // Run the twin on the 4-bit snapshot and on the unquantized filter output
  std::vector<std::complex<double>> quantized(length);
  std::vector<std::complex<double>> exact(length);
  for (int j = 0; j < length; ++j) {
    quantized[j] = {static_cast<double>(snapshot.samples[j].i),
                    static_cast<double>(snapshot.samples[j].q)};
    int64_t yi = 0;
    int64_t yq = 0;
    acq::decimator_sum(input, static_cast<int64_t>(start) + 10 * j, yi, yq);
    exact[j] = {static_cast<double>(yi), static_cast<double>(yq)};
  }
  const auto twin = acq::twin_search(quantized, code, settings);
  const auto twin_exact = acq::twin_search(exact, code, settings);
  trial.twin_found =
      std::fabs(phase_error(twin.peaks[0].phase + 0.5, trial.truth_phase, code_samples)) <= 1.0 &&
      std::fabs(twin.peaks[0].bin - trial.truth_bin) <= 1.0;
  const double fixed_ratio = result.peaks[0].value / result.mean_cell - 1.0;
  const double twin_ratio = twin.peaks[0].value / twin.mean_cell - 1.0;
  const double exact_ratio = twin_exact.peaks[0].value / twin_exact.mean_cell - 1.0;
  trial.loss_search = 10.0 * std::log10(twin_ratio / fixed_ratio);
  trial.loss_total = 10.0 * std::log10(exact_ratio / fixed_ratio);
  std::printf("    twin: peak/mean %6.1f on the 4-bit snapshot, %6.1f unquantized, %s\n",
              twin.peaks[0].value / twin.mean_cell,
              twin_exact.peaks[0].value / twin_exact.mean_cell,
              trial.twin_found ? "found" : "missed");
  return trial;
}

// Seeded trials, with the twin when the scenario asks for it, summed up
struct Tally {
  int trials = 0;
  int found = 0;
  int detected = 0;
  double lowest_ratio = 0.0;  // peak over mean cell of the weakest trial found
};

Tally run_seeds(Scenario scenario, const char *label, int first = 1, int last = 10) {
  Tally tally;
  int twin_found = 0;
  int both = 0;
  double loss_search = 0.0;
  double loss_total = 0.0;
  for (int seed = first; seed <= last; ++seed) {
    scenario.seed = seed;
    const Trial trial = run_trial(scenario);
    ++tally.trials;
    tally.found += trial.found;
    tally.detected += trial.found && trial.result.peaks[0].detected;
    if (trial.found) {
      const double ratio = trial.result.peaks[0].value / trial.result.mean_cell;
      if (tally.found == 1 || ratio < tally.lowest_ratio) tally.lowest_ratio = ratio;
    }
    twin_found += trial.twin_found;
    if (!trial.found || !trial.twin_found) continue;
    ++both;
    loss_search += trial.loss_search;
    loss_total += trial.loss_total;
  }
  std::printf("  %s, seeds %d to %d: found %d of %d, found and detected %d, weakest found peak/mean %.1f",
              label, first, last, tally.found, tally.trials, tally.detected, tally.lowest_ratio);
  if (scenario.twin && both > 0)
    std::printf(" (twin %d); over the %d trials both find, loss against the twin %.2f dB on the "
                "4-bit snapshot and %.2f dB on the unquantized filter output",
                twin_found, both, loss_search / both, loss_total / both);
  else if (scenario.twin)
    std::printf(" (twin %d)", twin_found);
  std::printf("\n");
  return tally;
}

// The target names the pilot alone at 42 dB-Hz, with the data at its split
// The L1C search leaves out the BOC(6,1) chips of the TMBOC pilot.
Scenario pilot_target(tb::SignalKind kind) {
  Scenario scenario;
  scenario.kind = kind;
  scenario.cn0_of_pilot = true;
  scenario.settings.period_ms = kind == tb::SignalKind::kGpsL1c ? 10 : 4;
  scenario.settings.blank = kind == tb::SignalKind::kGpsL1c ? tb::kTmbocMask : 0;
  return scenario;
}

void test_trials_galileo() {
  Scenario scenario = pilot_target(tb::SignalKind::kGalileoE1);
  scenario.twin = true;
  const Tally tally = run_seeds(scenario, "Galileo pilot at 42 dB-Hz, M 4, N 1");
  CHECK(tally.found >= 9);
  CHECK(tally.detected == tally.found);
}

void test_trials_l1c() {
  Scenario scenario = pilot_target(tb::SignalKind::kGpsL1c);
  scenario.twin = true;
  const Tally tally = run_seeds(scenario, "L1C pilot at 42 dB-Hz, M 4, N 1");
  CHECK(tally.found >= 9);
  CHECK(tally.detected == tally.found);
}

// Seeds 11 to 60 of the same target, without the twin
void test_rates_galileo() {
  const Tally tally = run_seeds(pilot_target(tb::SignalKind::kGalileoE1),
                                "Galileo pilot at 42 dB-Hz, M 4, N 1", 11, 60);
  CHECK(tally.found >= 45);
}

void test_rates_l1c() {
  const Tally tally =
      run_seeds(pilot_target(tb::SignalKind::kGpsL1c), "L1C pilot at 42 dB-Hz, M 4, N 1", 11, 60);
  CHECK(tally.found >= 45);
}

// Margins of the L1C target trials
// Every cost is a ratio of the cell SNR with and without one cause. The
// straddles, the filter and the BOC(6,1) chips come from a signal-only input
// and the noise correlation of the filter. The 4-bit snapshot and the
// search arithmetic come from the twin beside the noisy trial.
constexpr int kMarginCauses = 6;
const char *const kMarginNames[kMarginCauses] = {
    "code phase straddle", "Doppler bin straddle", "decimator passband",
    "BOC(6,1) chips in the replica", "4-bit snapshot", "spectra and search arithmetic"};

struct Margins {
  std::array<double, kMarginCauses> cost_db{};
  double ideal_ratio = 0.0;  // peak over mean with none of the first four
  double grid_ratio = 0.0;   // peak over mean expected on the search grid
};

// Filter output of a signal-only input at fractional snapshot positions
class Filtered {
 public:
  Filtered(const Recorded &input, const std::vector<int32_t> &taps, uint64_t start, int delay)
      : input_(input), taps_(taps), start_(start), delay_(delay) {}

  std::complex<double> at(int64_t j, int shift) const {
    const int64_t n = static_cast<int64_t>(start_) + 10 * j + shift + delay_ - acq::kDecimDelay;
    double i = 0.0;
    double q = 0.0;
    for (size_t t = 0; t < taps_.size(); ++t) {
      const int64_t k = n - static_cast<int64_t>(t);
      if (k < 0 || k >= static_cast<int64_t>(input_.i.size())) continue;
      i += taps_[t] * static_cast<double>(input_.i[k]);
      q += taps_[t] * static_cast<double>(input_.q[k]);
    }
    return {i, q};
  }

  // Noise of a correlation with the replica, for white noise of unit power per rail
  double noise(const std::vector<double> &replica) const {
    std::vector<double> r;
    for (size_t m = 0; 10 * m < taps_.size(); ++m) {
      double sum = 0.0;
      for (size_t t = 0; t + 10 * m < taps_.size(); ++t)
        sum += static_cast<double>(taps_[t]) * taps_[t + 10 * m];
      r.push_back(sum);
    }
    double total = 0.0;
    const int length = static_cast<int>(replica.size());
    for (int i = 0; i < length; ++i) {
      if (replica[i] == 0.0) continue;
      for (int m = -static_cast<int>(r.size()) + 1; m < static_cast<int>(r.size()); ++m)
        if (i + m >= 0 && i + m < length) total += replica[i] * replica[i + m] * r[std::abs(m)];
    }
    return 2.0 * total;
  }

 private:
  const Recorded &input_;
  const std::vector<int32_t> &taps_;
  uint64_t start_;
  int delay_;
};

// Brick-wall low-pass at 2.046 MHz, 1,001 Blackman-windowed taps
const std::vector<int32_t> &brick_wall() {
  static const std::vector<int32_t> taps = [] {
    std::vector<int32_t> values(1001);
    const double a = 4.092 / 40.92;
    for (int t = 0; t < 1001; ++t) {
      const double u = a * (t - 500);
      const double sinc = t == 500 ? 1.0 : std::sin(kPi * u) / (kPi * u);
      const double x = 2.0 * kPi * t / 1000.0;
      const double window = 0.42 - 0.5 * std::cos(x) + 0.08 * std::cos(2.0 * x);
      values[t] = static_cast<int32_t>(std::lround(65536.0 * a * sinc * window));
    }
    return values;
  }();
  return taps;
}

// Largest power of the coherent sum of one block near the truth, over whole
// lags next to the truth and the given shifts and frequencies
double block_power(const Filtered &filtered, const std::vector<double> &replica, double start_sample,
                   const std::vector<int> &shifts, const std::vector<double> &frequencies) {
  const int64_t first = static_cast<int64_t>(std::floor(start_sample)) - 1;
  double best = 0.0;
  for (int shift : shifts) {
    std::vector<std::complex<double>> y(replica.size() + 3);
    for (size_t n = 0; n < y.size(); ++n) y[n] = filtered.at(first + static_cast<int64_t>(n), shift);
    for (double hz : frequencies) {
      for (int lag = 0; lag < 4; ++lag) {
        std::complex<double> sum = 0.0;
        for (size_t i = 0; i < replica.size(); ++i) {
          if (replica[i] == 0.0) continue;
          const double time = static_cast<double>(first + lag + static_cast<int64_t>(i)) + shift / 10.0;
          sum += y[lag + i] * replica[i] * std::polar(1.0, -2.0 * kPi * hz * time / 4.092e6);
        }
        best = std::max(best, std::norm(sum));
      }
    }
  }
  return best;
}

Margins margins_of(const Scenario &scenario, const Trial &trial) {
  Margins margins;
  const Input made = synthesize(scenario, true);
  const auto &settings = scenario.settings;
  const int code_samples = acq::kSamplesPerMs * settings.period_ms;
  const int block = acq::kSamplesPerMs * settings.coherent;
  const auto code = acq::code_samples(tb::Synth::pack(made.truth.pilot_code), settings.period_ms);
  std::vector<double> replica(code.begin(), code.begin() + block);
  std::vector<double> blanked = replica;
  for (int t = 0; t < block; ++t)
    if ((made.truth.mask >> ((t >> 2) % 33)) & 1) blanked[t] = 0.0;

  // Place code sample 0 and list the searched frequencies beside the truth
  const double start_sample = std::fmod(code_samples - trial.truth_phase + code_samples, code_samples);
  const double doppler = made.truth.doppler_hz;
  std::vector<double> searched;
  for (int b = static_cast<int>(std::floor(trial.truth_bin)) - 1; b <= std::ceil(trial.truth_bin) + 1; ++b) {
    const int offset = ((b % 4) + 4) % 4;
    searched.push_back(125.0 * offset + 4092000.0 / 8192.0 * ((b - offset) / 4));
  }
  std::vector<int> every_shift;
  for (int shift = -5; shift < 5; ++shift) every_shift.push_back(shift);

  // Signal power on the grid and with each cause removed
  const std::vector<int32_t> decim(acq::decim_coefficients().begin(), acq::decim_coefficients().end());
  const Filtered filtered(made.samples, decim, made.start, acq::kDecimDelay);
  const Filtered ideal(made.samples, brick_wall(), made.start, 500);
  const double noise = filtered.noise(replica);
  const double grid = block_power(filtered, replica, start_sample, {0}, searched) / noise;
  const double exact_doppler = block_power(filtered, replica, start_sample, {0}, {doppler}) / noise;
  const double aligned = block_power(filtered, replica, start_sample, every_shift, {doppler}) / noise;
  const double wide = block_power(ideal, replica, start_sample, every_shift, {doppler}) / ideal.noise(replica);
  const double blanked_power =
      block_power(filtered, blanked, start_sample, every_shift, {doppler}) / filtered.noise(blanked);

  margins.cost_db[0] = 10.0 * std::log10(aligned / exact_doppler);
  margins.cost_db[1] = 10.0 * std::log10(exact_doppler / grid);
  margins.cost_db[2] = 10.0 * std::log10(wide / aligned);
  margins.cost_db[3] = 10.0 * std::log10(blanked_power / aligned);
  margins.cost_db[4] = trial.loss_total - trial.loss_search;
  margins.cost_db[5] = trial.loss_search;

  // Scale the signal-only powers to the noise of the trial, 20 ADC LSB per rail
  const double unit = 1.0 / (100.0 * 100.0 * 20.0 * 20.0);
  margins.grid_ratio = 1.0 + grid * unit;
  margins.ideal_ratio = 1.0 + blanked_power * unit * std::pow(10.0, margins.cost_db[2] / 10.0);
  return margins;
}

void test_margins_l1c(int first, int last) {
  std::array<double, kMarginCauses> total{};
  std::array<double, kMarginCauses> worst{};
  int seeds = 0;
  int found = 0;
  int detected = 0;
  for (int seed = first; seed <= last; ++seed) {
    Scenario scenario = pilot_target(tb::SignalKind::kGpsL1c);
    scenario.seed = seed;
    scenario.twin = true;
    const Trial trial = run_trial(scenario);
    const Margins margins = margins_of(scenario, trial);
    ++seeds;
    found += trial.found;
    detected += trial.found && trial.result.peaks[0].detected;
    std::printf("    margins: expected peak/mean %.1f on the grid, %.1f without the first four causes;",
                margins.grid_ratio, margins.ideal_ratio);
    for (int c = 0; c < kMarginCauses; ++c) {
      std::printf(" %.2f", margins.cost_db[c]);
      total[c] += margins.cost_db[c];
      worst[c] = std::max(worst[c], margins.cost_db[c]);
    }
    std::printf(" dB%s\n", trial.found && !trial.result.peaks[0].detected ? ", found and not detected" : "");
  }
  std::printf("  L1C pilot at 42 dB-Hz, seeds %d to %d: found %d, found and detected %d\n", first, last,
              found, detected);
  for (int c = 0; c < kMarginCauses; ++c)
    std::printf("  %-30s mean %5.2f dB, largest %5.2f dB\n", kMarginNames[c], total[c] / seeds, worst[c]);
}

// Noise-only searches against the exponential law of a cell over the mean
// The tail is judged only where at least 50 crossings are expected, because
// a handful of crossings says little about the law.
void test_noise_only() {
  struct Set {
    tb::SignalKind kind;
    int period;
    int searches;
  };
  const Set sets[] = {{tb::SignalKind::kGalileoE1, 4, 8}, {tb::SignalKind::kGpsL1c, 10, 4}};
  const double thresholds[] = {4.0, 8.0, 10.0, 12.0, 14.0, 16.0};
  constexpr int kThresholds = 6;
  for (const auto &set : sets) {
    std::array<uint64_t, kThresholds> crossed{};
    uint64_t cells_total = 0;
    int detections = 0;
    double largest = 0.0;
    for (int seed = 1; seed <= set.searches; ++seed) {
      // Capture noise alone and search it
      tb::Synth synth(7000 + seed + 100 * set.period);
      const int sat = synth.add_satellite(set.kind, set.period, 25);
      synth.sat(sat).enabled = false;
      acq::SearchSettings settings;
      settings.period_ms = set.period;
      const uint64_t start = 3000;
      const int length = static_cast<int>((acq::samples_needed(settings) + 3) / 4 * 4);
      Recorded input;
      const size_t total = start + 10 * static_cast<size_t>(length) + 1;
      input.i.resize(total);
      input.q.resize(total);
      for (size_t n = 0; n < total; ++n) synth.next(input.i[n], input.q[n]);
      const auto snapshot = acq::capture(input, start, length, 128);
      const auto code = acq::code_samples(tb::Synth::pack(synth.sat(sat).pilot_code), set.period);
      std::vector<uint32_t> cells;
      const auto result = acq::search(snapshot, code, settings, &cells);
      CHECK_EQ(cells.size(), acq::kBins * acq::kSamplesPerMs * set.period);

      // Count the crossings of every threshold
      for (uint32_t cell : cells)
        for (int t = 0; t < kThresholds; ++t) crossed[t] += cell >= thresholds[t] * result.mean_cell;
      cells_total += cells.size();
      detections += result.peaks[0].detected;
      largest = std::max(largest, result.peaks[0].value / result.mean_cell);
      std::printf("  K %d seed %d: mean cell %.1f, largest cell %.2f times the mean, detected %d\n",
                  set.period, seed, result.mean_cell, result.peaks[0].value / result.mean_cell,
                  result.peaks[0].detected);
    }

    // Compare with the law, then state the false-alarm probability per search
    for (int t = 0; t < kThresholds; ++t) {
      const double expected = static_cast<double>(cells_total) * std::exp(-thresholds[t]);
      const double ratio = static_cast<double>(crossed[t]) / expected;
      std::printf("  K %d, t %4.1f: %llu of %llu cells, %.1f expected (ratio %.2f)\n", set.period,
                  thresholds[t], static_cast<unsigned long long>(crossed[t]),
                  static_cast<unsigned long long>(cells_total), expected, ratio);
      if (expected >= 50.0) CHECK(ratio > 0.75 && ratio < 1.33);
    }
    const double cells_per_search = static_cast<double>(cells_total) / set.searches;
    const double threshold = acq::kCfarReset / 16.0;
    const double false_alarm = -std::expm1(cells_per_search * std::log1p(-std::exp(-threshold)));
    std::printf("  K %d: largest cell %.2f times the mean, %d false detections in %d searches, "
                "%.4f expected per search at the reset factor %.4f\n",
                set.period, largest, detections, set.searches, false_alarm, threshold);
    CHECK(detections == 0);
  }
}

// Largest cell of noise-only L1C searches set as the target, against the threshold
// Neighbouring cells are correlated, so the searches are fitted with an
// effective cell count from the mean of their largest cell (Gumbel law).
void test_false_alarm_l1c(int first, int last) {
  const double thresholds[] = {15.0, 16.0, 17.0, 18.0, 18.1875, 19.0, acq::kCfarReset / 16.0};
  constexpr int kThresholds = 7;
  const double cells = static_cast<double>(acq::kBins) * acq::kSamplesPerMs * 10;
  std::array<int, kThresholds> crossed{};
  double sum = 0.0;
  int searches = 0;
  int detections = 0;
  for (int seed = first; seed <= last; ++seed) {
    // Capture noise alone and search it with the blanked replica
    tb::Synth synth(9000 + seed);
    const int sat = synth.add_satellite(tb::SignalKind::kGpsL1c, 10, 1800);
    synth.sat(sat).enabled = false;
    acq::SearchSettings settings;
    settings.period_ms = 10;
    settings.blank = tb::kTmbocMask;
    const uint64_t start = 3000;
    const int length = static_cast<int>((acq::samples_needed(settings) + 3) / 4 * 4);
    Recorded input;
    const size_t total = start + 10 * static_cast<size_t>(length) + 1;
    input.i.resize(total);
    input.q.resize(total);
    for (size_t n = 0; n < total; ++n) synth.next(input.i[n], input.q[n]);
    const auto snapshot = acq::capture(input, start, length, 128);
    const auto code =
        acq::code_samples(tb::Synth::pack(synth.sat(sat).pilot_code), 10, settings.blank);
    const auto result = acq::search(snapshot, code, settings);

    // Count the thresholds that the largest cell reaches
    const double largest = result.peaks[0].value / result.mean_cell;
    for (int t = 0; t < kThresholds; ++t) crossed[t] += largest >= thresholds[t];
    sum += largest;
    ++searches;
    detections += result.peaks[0].detected;
    std::printf("  seed %d: largest cell %.2f times the mean, detected %d\n", seed, largest,
                result.peaks[0].detected);
  }

  // Fit the effective cell count and compare the counts with it
  const double euler = 0.5772156649;
  const double effective = std::exp(sum / searches - euler);
  std::printf("  %d searches, mean largest cell %.2f, effective cells %.0f (%.2f of %.0f)\n", searches,
              sum / searches, effective, effective / cells, cells);
  for (int t = 0; t < kThresholds; ++t) {
    const double law = -std::expm1(cells * std::log1p(-std::exp(-thresholds[t])));
    const double fitted = -std::expm1(effective * std::log1p(-std::exp(-thresholds[t])));
    std::printf("  t %6.3f: %d of %d searches (%.3f), %.4f per search from every cell, %.4f fitted\n",
                thresholds[t], crossed[t], searches, static_cast<double>(crossed[t]) / searches, law,
                fitted);
  }
  std::printf("  %d false detections at the reset ACQ_CFAR in %d searches\n", detections, searches);

  // Allow the largest count that a rate of 1 % exceeds with a chance of 0.5 % or more
  int allowed = 0;
  double below = 0.0;
  for (double term = std::pow(0.99, searches); allowed < searches; ++allowed) {
    below += term;
    if (1.0 - below < 0.005) break;
    term *= (searches - allowed) / (allowed + 1.0) * (0.01 / 0.99);
  }
  std::printf("  at most %d false detections allowed\n", allowed);
  CHECK(searches > 0);
  CHECK(detections <= allowed);
}

// Strong pilots beside a k boundary and between bins; peaks 1 and 2 must be apart from peak 0
void test_review_a1() {
  for (double cn0 : {45.0, 48.0}) {
    for (int seed = 1; seed <= 4; ++seed) {
      Scenario scenario;
      scenario.seed = seed;
      scenario.cn0 = cn0;
      scenario.set_doppler = true;
      scenario.doppler = 125.0 * (seed * 7 - 20) + 62.5;
      scenario.set_phase = true;
      scenario.phase_samples = 4092.0 * seed + (seed % 2 ? 1.5 : -2.5);
      const Trial trial = run_trial(scenario);
      CHECK(trial.found);
      const auto &peaks = trial.result.peaks;
      acq::CandidateList list(4 * 4092);
      for (int p = 1; p < acq::kPeaks; ++p) {
        const acq::Cell main{0.0, peaks[0].phase, peaks[0].bin};
        const acq::Cell other{0.0, peaks[p].phase, peaks[p].bin};
        CHECK(!list.neighbours(main, other));
        CHECK(!peaks[p].detected);
      }
    }
  }
}

// In-band CW 10 dB above the noise after the decimator, at the reset scale and at a lower one
// The CW may cost at most one of the eight trials that the same seeds find without it.
void test_review_a2() {
  for (uint32_t scale : {128u, 64u}) {
    Scenario scenario;
    scenario.kind = tb::SignalKind::kGpsL1c;
    scenario.settings.period_ms = 10;
    scenario.cw_offset = 1.0e6;
    scenario.cw_amplitude = 26.0;
    scenario.scale = scale;
    scenario.twin = scale == 64;
    std::printf("  scale %u\n", scale);
    const int found = run_seeds(scenario, "L1C signal at 42 dB-Hz, CW at +1 MHz").found;
    if (scale == 64) CHECK(found >= 7);
  }
}

// The same CW at the reset scale with notch 1 of the front end placed on it
// ahead of the acquisition tap
// The pole radius of 250 keeps the notch about 300 kHz wide, because it sits
// on the BOC(1,1) lobe (0.8 dB of the pilot's SNR against 1.9 dB at the reset
// radius). The step shift of 12 holds the zero within a few kHz of a CW that
// is only as strong as the wideband noise.
void test_review_a2_notch() {
  Scenario scenario;
  scenario.kind = tb::SignalKind::kGpsL1c;
  scenario.settings.period_ms = 10;
  scenario.cw_offset = 1.0e6;
  scenario.cw_amplitude = 26.0;
  scenario.notch = true;
  scenario.notch_ctrl = (kNotchRadius << 8) | (kNotchStep << 16) | (8u << 24);

  // Start the zero on the CW, as software that has found it would
  const double turn = 2.0 * kPi * scenario.cw_offset / 40.92e6;
  const uint32_t real = static_cast<uint16_t>(std::lround(16384.0 * std::cos(turn)));
  const uint32_t imaginary = static_cast<uint16_t>(std::lround(16384.0 * std::sin(turn)));
  scenario.notch_init = real | (imaginary << 16);
  const Tally tally = run_seeds(scenario, "L1C signal at 42 dB-Hz, CW at +1 MHz, notch 1 on, scale 128");
  CHECK(tally.found >= 7);
}

// An overlay that flips at every code epoch, with the epoch placed in every millisecond
void test_epoch_in_span() {
  for (int ms = 0; ms < 4; ++ms) {
    for (double offset : {5.0, 2046.0, 4090.0}) {
      Scenario scenario;
      scenario.seed = 20 + ms;
      scenario.cn0 = 45.0;
      scenario.alternate_overlay = true;
      scenario.set_phase = true;
      scenario.phase_samples = 4092.0 * ms + offset + 0.25;
      CHECK(run_trial(scenario).found);
    }
  }
}

// Longer coherent and non-coherent sums of the L1C pilot
void test_l1c_long() {
  Scenario scenario;
  scenario.kind = tb::SignalKind::kGpsL1c;
  scenario.settings.period_ms = 10;
  scenario.settings.coherent = 10;
  CHECK(run_seeds(scenario, "L1C signal at 42 dB-Hz, M 10, N 1").found >= 9);
  scenario.settings.coherent = 4;
  scenario.settings.blocks = 2;
  CHECK(run_seeds(scenario, "L1C signal at 42 dB-Hz, M 4, N 2").found >= 9);
}


struct Case {
  const char *name;
  std::function<void()> run;
};

}  // namespace

int main(int argc, char **argv) {
  std::setvbuf(stdout, nullptr, _IOLBF, 0);

  // Take an optional slice of seeds for the margins study and the noise-only searches
  const bool noise_only = argc > 1 && std::string(argv[1]) == "false_alarm_l1c";
  int slice_first = noise_only ? 1 : 11;
  int slice_last = noise_only ? 200 : 60;
  if (argc > 3) {
    slice_first = std::atoi(argv[2]);
    slice_last = std::atoi(argv[3]);
  }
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
      {"placement", test_placement},
      {"rotor_and_exponent", test_rotor_and_exponent},
      {"candidate_list", test_candidate_list},
      {"zero_snapshot", test_zero_snapshot},
      {"start_checks", test_start_checks},
      {"result_layout", test_result_layout},
      {"trials_galileo_42", test_trials_galileo},
      {"trials_l1c_42", test_trials_l1c},
      {"trials_review_a1", test_review_a1},
      {"trials_review_a2", test_review_a2},
      {"trials_review_a2_notch", test_review_a2_notch},
      {"trials_epoch_in_span", test_epoch_in_span},
      {"trials_l1c_long", test_l1c_long},
      {"trials_noise_only", test_noise_only},
      {"rates_galileo_42", test_rates_galileo},
      {"rates_l1c_42", test_rates_l1c},
      {"margins_l1c_42", [&] { test_margins_l1c(slice_first, slice_last); }},
      {"false_alarm_l1c", [&] { test_false_alarm_l1c(slice_first, slice_last); }},
  };
  int passed = 0;
  int failed = 0;
  for (const auto &c : cases) {
    const std::string name = c.name;
    const bool trial = name.rfind("trials_", 0) == 0 || name.rfind("rates_", 0) == 0 ||
                       name.rfind("margins_", 0) == 0 || name.rfind("false_alarm_", 0) == 0;
    if (argc > 1 && std::string(argv[1]) == "units" ? trial : argc > 1 && argv[1] != name) continue;
    std::printf("%s\n", c.name);
    case_failures = 0;
    c.run();
    std::printf("  %s\n", case_failures == 0 ? "pass" : "FAIL");
    (case_failures == 0 ? passed : failed)++;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
