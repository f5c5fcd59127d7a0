// Tracking-loop processor model self-test

#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <functional>
#include <vector>

#include "cg_tlp_model.h"

namespace {

using cg::Acc;
using cg::CoefWord;
using cg::DumpRecord;
using cg::TlpModel;
using cg::TlpResult;
namespace tlp = cg::tlp;

int case_failures = 0;

#define CHECK_EQ(a, b)                                                                             \
  do {                                                                                             \
    const long long got_ = static_cast<long long>(a);                                              \
    const long long want_ = static_cast<long long>(b);                                             \
    if (got_ != want_) {                                                                           \
      std::printf("  line %d: %s = %lld, expected %lld\n", __LINE__, #a, got_, want_);           \
      ++case_failures;                                                                             \
    }                                                                                              \
  } while (0)

#define CHECK(cond)                                                   \
  do {                                                                \
    if (!(cond)) {                                                    \
      std::printf("  line %d: %s does not hold\n", __LINE__, #cond); \
      ++case_failures;                                                \
    }                                                                 \
  } while (0)

const double kPi = std::acos(-1.0);
const double kTurn = 4294967296.0;

// Angles worked from the specification with 50-digit arithmetic
const uint32_t kAngles[cg::kCordicSteps] = {
    536870912, 316933406, 167458907, 85004756, 42667331, 21354465, 10679838, 5340245,
    2670163,   1335087,   667544,    333772,   166886,   83443,    41722,    20861,
    10430,     5215,      2608,      1304,     652,      326,      163,      81};

void test_angle_table() {
  for (int k = 0; k < cg::kCordicSteps; ++k) CHECK_EQ(tlp::cordic_angle(k), kAngles[k]);

  // Take A[0] as exactly one eighth of a cycle
  CHECK_EQ(tlp::cordic_angle(0), 1u << 29);
}

void test_cordic_iteration() {
  // Trace (3, 4) four-quadrant from x = 192, y = 256:
  //   k = 0  y >= 0  x = 448  y = 64    z = A0
  //   k = 1  y >= 0  x = 480  y = -160  z = A0 + A1
  //   k = 2  y < 0   x = 520  y = -40   z = A0 + A1 - A2
  //   k = 3  y < 0   x = 525  y = 25    z = A0 + A1 - A2 - A3 = 601340655
  // and on to k = 23.
  CHECK_EQ(tlp::cordic(3, 4, true), 636003361);

  // Unit vector along x: the iteration wanders by the coarse input
  CHECK_EQ(tlp::cordic(1, 0, true), 10147049);
  CHECK_EQ(tlp::cordic(1, 0, false), 10147049);

  // Negative real axis: four-quadrant starts at half a cycle
  CHECK_EQ(tlp::cordic(-1, 0, true), -2137336599);
  CHECK_EQ(tlp::cordic(-1, 0, false), 10147049);

  // Zero vector: y stays 0, so every step adds its angle
  uint32_t sum = 0;
  for (uint32_t a : kAngles) sum += a;
  CHECK_EQ(sum, 1191650117u);
  CHECK_EQ(tlp::cordic(0, 0, false), 1191650117);
  CHECK_EQ(tlp::cordic(0, 0, true), 1191650117);

  // Imaginary axis
  CHECK_EQ(tlp::cordic(0, 1, false), 1063594775);
  CHECK_EQ(tlp::cordic(0, -1, true), -1063594775);
}

void test_cordic_accuracy() {
  struct Vec {
    int a, b;
  };
  const Vec vectors[] = {{32767, 0},     {0, 32767},   {-20000, 12345}, {1000, -1000}, {-32768, -32768},
                         {23170, 23170}, {-32768, 1},  {12000, -30000}, {-16384, 0},   {5, -7},
                         {-1, -32768},   {32767, 32767}, {-300, 200},   {77, 1}};
  for (const Vec &v : vectors) {
    for (bool four : {false, true}) {
      double theta = std::atan2(static_cast<double>(v.b), static_cast<double>(v.a));
      if (!four) {
        if (theta > kPi / 2) theta -= kPi;
        if (theta < -kPi / 2) theta += kPi;
      }
      const double want = theta / (2 * kPi) * kTurn;
      const int32_t got = tlp::cordic(v.a, v.b, four);
      double diff = std::fmod(got - want, kTurn);
      if (diff > kTurn / 2) diff -= kTurn;
      if (diff < -kTurn / 2) diff += kTurn;

      // Allow the last table angle plus 24 half-LSB truncations on a vector of length 64|v|
      const double length = 64 * std::hypot(v.a, v.b);
      const double tolerance = 128 + kTurn / (2 * kPi) * 12 / length;
      if (std::fabs(diff) > tolerance) {
        std::printf("  cordic(%d, %d, %d) = %d, atan2 %.1f, off by %.1f > %.1f\n", v.a, v.b, four, got, want,
                    diff, tolerance);
        ++case_failures;
      }
    }
  }

  // Check a full sweep of large vectors against the same bound
  for (int n = 0; n < 4096; ++n) {
    const double phi = 2 * kPi * (n + 0.37) / 4096;
    const int a = static_cast<int>(std::lround(30000 * std::cos(phi)));
    const int b = static_cast<int>(std::lround(30000 * std::sin(phi)));
    const double want = std::atan2(b, a) / (2 * kPi) * kTurn;
    double diff = std::fmod(tlp::cordic(a, b, true) - want, kTurn);
    if (diff > kTurn / 2) diff -= kTurn;
    if (diff < -kTurn / 2) diff += kTurn;
    if (std::fabs(diff) > 128 + kTurn / (2 * kPi) * 12 / (64 * 30000.0)) {
      std::printf("  sweep %d: off by %.1f\n", n, diff);
      ++case_failures;
      break;
    }
  }
}

void test_divider() {
  // Truncate toward zero
  CHECK_EQ(tlp::divide(1, 3), 21845);
  CHECK_EQ(tlp::divide(-1, 3), -21845);
  CHECK_EQ(tlp::divide(-5, 7), -46811);
  CHECK_EQ(tlp::divide(5, 7), 46811);
  CHECK_EQ(tlp::divide(1, 1), 65536);
  CHECK_EQ(tlp::divide(0, 12345), 0);
  CHECK_EQ(tlp::divide(94725000, 1015625000), 6112);

  // Clamp to 18 bits
  CHECK_EQ(tlp::divide(2, 1), 131071);
  CHECK_EQ(tlp::divide(-2, 1), -131072);
  CHECK_EQ(tlp::divide(-3, 1), -131072);
  CHECK_EQ(tlp::divide(int64_t{1} << 34, 1), 131071);
  CHECK_EQ(tlp::divide(131071, 65536), 131071);
  CHECK_EQ(tlp::divide(-131073, 65536), -131072);

  // Zero denominator
  CHECK_EQ(tlp::divide(0, 0), 0);
  CHECK_EQ(tlp::divide(-99999, 0), 0);
}

std::array<Acc, cg::kNumTaps> taps_with(int32_t i, int32_t q, int tap = 2) {
  std::array<Acc, cg::kNumTaps> acc{};
  acc[tap] = {i, q};
  return acc;
}

void test_normalization() {
  // Fit 16 bits with no shift
  CHECK_EQ(tlp::normalize_shift(taps_with(0, 0)), 0);
  CHECK_EQ(tlp::normalize_shift(taps_with(-1, 0)), 0);
  CHECK_EQ(tlp::normalize_shift(taps_with(32767, 0)), 0);
  CHECK_EQ(tlp::normalize_shift(taps_with(0, -32768)), 0);

  // Cross into 17 bits
  CHECK_EQ(tlp::normalize_shift(taps_with(32768, 0)), 1);
  CHECK_EQ(tlp::normalize_shift(taps_with(0, -32769, 7)), 1);

  // Reach the 26-bit extremes
  CHECK_EQ(tlp::normalize_shift(taps_with(33554431, 0, 0)), 10);
  CHECK_EQ(tlp::normalize_shift(taps_with(0, -33554432, 8)), 10);
  CHECK_EQ(tlp::normalize_shift(taps_with(-16777216, 0)), 9);
  CHECK_EQ(tlp::normalize_shift(taps_with(16777216, 0)), 10);
  CHECK_EQ(-33554432 >> 10, -32768);
  CHECK_EQ(33554431 >> 10, 32767);

  // Take the OR of every rail
  auto acc = taps_with(0x5000, 0);
  acc[4] = {0, 0x3000};
  CHECK_EQ(tlp::normalize_shift(acc), 0);
  acc[6] = {-0x10001, 0};
  CHECK_EQ(tlp::normalize_shift(acc), 2);

  // Normalize the FLL pair the same way
  CHECK_EQ(tlp::normalize_shift(int64_t{1} << 32, 0), 18);
  CHECK_EQ(tlp::normalize_shift(-(int64_t{1} << 32), 5), 17);
  CHECK_EQ(tlp::normalize_shift(-32768, 32767), 0);
}

void test_term() {
  auto c = [](int m, int h) { return CoefWord{static_cast<int16_t>(m), static_cast<uint8_t>(h)}; };

  // Round half up
  CHECK_EQ(tlp::term(5, c(1, 1)), 3);
  CHECK_EQ(tlp::term(-5, c(1, 1)), -2);
  CHECK_EQ(tlp::term(3, c(1, 2)), 1);
  CHECK_EQ(tlp::term(-3, c(1, 2)), -1);
  CHECK_EQ(tlp::term(-2, c(1, 2)), 0);
  CHECK_EQ(tlp::term(-6, c(1, 2)), -1);
  CHECK_EQ(tlp::term(6, c(1, 2)), 2);
  CHECK_EQ(tlp::term(100, c(-3, 3)), -37);

  // No rounding at shift 0
  CHECK_EQ(tlp::term(-7, c(-32768, 0)), 229376);
  CHECK_EQ(tlp::term(INT32_MAX, c(-32768, 0)), -(int64_t{INT32_MAX} << 15));

  // Widest shift
  CHECK_EQ(tlp::term(-1, c(1, 63)), 0);
  CHECK_EQ(tlp::term(INT32_MIN, c(-32768, 63)), 0);
  CHECK_EQ(tlp::term(INT32_MIN, c(32767, 40)), -64);
}

void test_combination() {
  // Unity weight passes the tap through
  CHECK_EQ(tlp::combine(-5, 1000, 16384, 0), -5);
  CHECK_EQ(tlp::combine(32767, -32768, 16384, 0), 32767);

  // Round half up
  CHECK_EQ(tlp::combine(3, 0, 8192, 0), 2);
  CHECK_EQ(tlp::combine(-3, 0, 8192, 0), -1);
  CHECK_EQ(tlp::combine(100, 40, 4096, -8192), 5);

  // Clamp at both ends
  CHECK_EQ(tlp::combine(-32768, -32768, -32768, -32768), 32767);
  CHECK_EQ(tlp::combine(-32768, 32767, -32768, -32768), 2);
  CHECK_EQ(tlp::combine(32767, 32767, -32768, -32768), -32768);
  CHECK_EQ(tlp::combine(20000, 20000, 32767, 32767), 32767);
}

void set_coefs(TlpModel &model, int channel, int bank, int set, const std::vector<CoefWord> &words) {
  for (int k = 0; k < static_cast<int>(words.size()); ++k) model.coef(channel, bank, set, k) = words[k];
}

DumpRecord make_dump(int channel, bool restart, uint8_t mode, int16_t rho, int16_t beta, int32_t carr, uint32_t code,
                     const std::array<Acc, cg::kNumTaps> &acc) {
  DumpRecord d;
  d.channel = static_cast<uint8_t>(channel);
  d.sample = 0x123456789ull + channel;
  d.restart = restart;
  d.settings.tlp_mode = mode;
  d.settings.rho = rho;
  d.settings.beta = beta;
  d.settings.coef_bank = false;
  d.carr_freq = carr;
  d.code_freq = code;
  d.dump_ms = 4;
  d.overlay_wipe = true;
  d.cmd_seq = 9;
  d.acc = acc;
  return d;
}

void check_result(const TlpResult &r, int exponent, int pi, int pq, int32_t ep, int32_t ef, int32_t ec, int32_t carr,
                  uint32_t code, int32_t step) {
  CHECK_EQ(r.exponent, exponent);
  CHECK_EQ(r.prompt_i, pi);
  CHECK_EQ(r.prompt_q, pq);
  CHECK_EQ(r.phase_error, ep);
  CHECK_EQ(r.freq_error, ef);
  CHECK_EQ(r.code_error, ec);
  CHECK_EQ(r.carr_freq, carr);
  CHECK_EQ(r.code_freq, code);
  CHECK_EQ(r.carr_step, step);
}

// Dumps and loop outputs worked through the equations of the specification
void test_loop_filters() {
  TlpModel model;
  const int ch = 5;
  set_coefs(model, ch, 0, 1, {{16384, 15}, {-1234, 10}, {3000, 4}, {777, 12}, {-50, 3}, {20000, 9}, {-3000, 2}});
  const std::array<Acc, cg::kNumTaps> acc1 = {{{100000, -3000}, {300000, 10000}, {2000000, 400000}, {500000, -20000},
                                               {50000, 2000}, {7, -7}, {0, 0}, {-1, 1}, {-100, 7}}};
  const std::array<Acc, cg::kNumTaps> acc2 = {{{90000, -3000}, {280000, 60000}, {1900000, 700000}, {520000, 150000},
                                               {40000, 9000}, {0, 0}, {0, 0}, {0, 0}, {33, -33}}};
  const std::array<Acc, cg::kNumTaps> acc3 = {{{0, 0}, {-1000, 2000}, {-30000, -33554432}, {4000, -2000}, {0, 0},
                                               {-5000, 1000}, {-12000, -20000}, {3000, 3000}, {0, 0}}};
  const uint8_t pll = cg::tlp_mode(cg::kCodeDot, false, cg::kCarrierPll, true, true, true);
  const uint8_t costas = cg::tlp_mode(cg::kCodeDoubleDelta, true, cg::kCarrierCostas, false, true, false);
  const uint8_t fll = cg::tlp_mode(cg::kCodeEmlPower, false, cg::kCarrierFll, false, true, true);

  // Restart with PLL and FLL assist: no previous prompt yet
  TlpResult r = model.process(make_dump(ch, true, pll, 0, 0, 123456789, 2800000000u, acc1));
  check_result(r, 6, 31250, 6250, 134933665, 0, 6112, -38762771, 2795549412u, 67466833);
  CHECK_EQ(model.state(ch).rate, 25300062188LL);
  CHECK_EQ(model.state(ch).code_term, -4584000);
  CHECK(r.closed_loop);
  CHECK_EQ(r.channel, ch);
  CHECK_EQ(r.sample, 0x123456789ull + ch);
  CHECK_EQ(r.cmd_seq, 9);
  CHECK(r.restart);
  CHECK_EQ(r.dump_ms, 4);
  CHECK(r.overlay_wipe);

  // Carry R, K and the prompt into the next dump
  r = model.process(make_dump(ch, false, pll, 0, 0, 123456789, 2800000000u, acc2));
  check_result(r, 6, 29687, 10937, 241285789, 106332893, 8295, -146074147, 2798511752u, 120642895);
  CHECK_EQ(model.state(ch).rate, 69876567045LL);
  CHECK_EQ(model.state(ch).code_term, -6221250);

  // Combine with Costas and double delta, open loop
  r = model.process(make_dump(ch, false, costas, 12000, -9000, -5000000, 1000, acc3));
  check_result(r, 10, -15, -23989, 1073315205, 0, 10, -1294291664, 5377934u, 536657603);
  CHECK(!r.closed_loop);
  CHECK_EQ(model.state(ch).rate, 271123167983LL);
  CHECK_EQ(model.state(ch).code_term, -7500);

  // FLL only, and the code word clamps at 0
  r = model.process(make_dump(ch, false, fll, 0, 0, -5000000, 1000, acc1));
  check_result(r, 6, 31250, 6250, 0, -938372039, 30855, -178780109, 0u, 0);
  CHECK_EQ(model.state(ch).rate, 276987993227LL);
  CHECK_EQ(model.state(ch).code_term, -23141250);
}

void test_restart() {
  TlpModel model;
  const int ch = 5;
  set_coefs(model, ch, 0, 1, {{16384, 15}, {-1234, 10}, {3000, 4}, {777, 12}, {-50, 3}, {20000, 9}, {-3000, 2}});
  const std::array<Acc, cg::kNumTaps> acc1 = {{{100000, -3000}, {300000, 10000}, {2000000, 400000}, {500000, -20000},
                                               {50000, 2000}, {7, -7}, {0, 0}, {-1, 1}, {-100, 7}}};
  const std::array<Acc, cg::kNumTaps> acc2 = {{{90000, -3000}, {280000, 60000}, {1900000, 700000}, {520000, 150000},
                                               {40000, 9000}, {0, 0}, {0, 0}, {0, 0}, {33, -33}}};
  const uint8_t pll = cg::tlp_mode(cg::kCodeDot, false, cg::kCarrierPll, true, true, true);

  // Build up loop state, then restart: R, K and the previous prompt are gone
  model.process(make_dump(ch, true, pll, 0, 0, 123456789, 2800000000u, acc1));
  model.process(make_dump(ch, false, pll, 0, 0, 123456789, 2800000000u, acc2));
  CHECK(model.state(ch).rate != 0);
  TlpResult r = model.process(make_dump(ch, true, pll, 0, 0, 123456789, 2800000000u, acc2));
  check_result(r, 6, 29687, 10937, 241285789, 0, 8295, -166621113, 2793914409u, 120642895);
  CHECK_EQ(model.state(ch).rate, 45241085438LL);
  CHECK_EQ(model.state(ch).code_term, -6221250);
  CHECK(model.state(ch).prev_valid);

  // Leave other channels alone
  CHECK(!model.state(ch + 1).prev_valid);
  CHECK_EQ(model.state(ch + 1).rate, 0);
}

// A proportional code term past 32 bits: used whole, stored saturated
void test_code_term_saturation() {
  TlpModel model;
  const int ch = 30;
  set_coefs(model, ch, 1, 0, {{0, 0}, {0, 0}, {0, 0}, {0, 0}, {0, 0}, {0, 0}, {32767, 0}});
  std::array<Acc, cg::kNumTaps> acc{};
  acc[2] = {100, 0};
  acc[3] = {30000, 0};
  const uint8_t mode = cg::tlp_mode(cg::kCodeDot, false, cg::kCarrierCostas, false, false, true);
  cg::DumpRecord d = make_dump(ch, true, mode, 0, 0, 777, 1000, acc);
  d.settings.coef_bank = true;

  // e_c clamps at 2^17 - 1, so K' = 131071 * 32767 = 4294803457
  TlpResult r = model.process(d);
  CHECK_EQ(r.code_error, 131071);
  CHECK_EQ(r.code_freq, 1000u + 4294803457u);
  CHECK_EQ(r.carr_freq, 777);
  CHECK_EQ(model.state(ch).code_term, INT32_MAX);

  // Zero taps give e_c = 0, so the code word is Cd - K
  d.restart = false;
  d.acc = {};
  d.code_freq = 3000000000u;
  r = model.process(d);
  CHECK_EQ(r.code_error, 0);
  CHECK_EQ(r.phase_error, 1191650117);
  CHECK_EQ(r.code_freq, 3000000000u - 2147483647u);
  CHECK_EQ(model.state(ch).code_term, 0);
}

void test_registers() {
  TlpModel model;
  uint32_t data = 0;

  // Place words by the address formula
  CHECK_EQ(TlpModel::address(0, 0, 0, 0), 0x30000u);
  CHECK_EQ(TlpModel::address(39, 1, 1, 7), 0x3397Cu);
  CHECK_EQ(TlpModel::address(17, 1, 0, 3), 0x3174Cu);

  // Keep mantissa and shift only
  CHECK(model.write(0x3174C, 0xFFFFFFFF));
  CHECK(model.read(0x3174C, data));
  CHECK_EQ(data, 0x003FFFFFu);
  CHECK_EQ(model.coef(17, 1, 0, 3).mantissa, -1);
  CHECK_EQ(model.coef(17, 1, 0, 3).shift, 63);

  // Read the reserved word as 0
  CHECK(model.write(0x3171C, 0x12345));
  CHECK(model.read(0x3171C, data));
  CHECK_EQ(data, 0u);

  // Refuse slots 10 to 15 and offsets past 0x7C
  CHECK(!model.write(0x30A00, 1));
  CHECK(!model.write(0x33F7C, 1));
  CHECK(!model.read(0x32B00, data));
  CHECK(!model.write(0x30080, 1));
  CHECK(!model.read(0x301FC, data));
  CHECK(!model.write(0x30002, 1));
  CHECK_EQ(model.coef(10, 0, 0, 0).mantissa, 0);
  CHECK_EQ(model.coef(0, 0, 0, 0).mantissa, 0);
}

// Fixed point against the twin on a noiseless sequence. The prompt stays
// above 2^13 after normalization, so truncating each rail moves its angle
// by at most sqrt(2) / 2^13 rad (about 1.2e5 in 2^-32 cycle) and the
// CORDIC adds under 2e4. The FLL angle sees two such prompts and one more
// normalization, and the code error sees 1 LSB on each rail of three taps
// against a prompt of 2^13 (under 57 in 2^-16). Loop outputs are checked
// against these bounds carried through the gains of each term. The input
// words stay fixed so that the words never reach a clamp, which the twin
// does not have.
void test_twin_agreement() {
  TlpModel model;
  cg::TlpTwin twin(model);
  const int ch = 23;
  const std::vector<CoefWord> coefs = {{16384, 15}, {8000, 16}, {6000, 8}, {4000, 16},
                                       {2000, 8},   {12000, 10}, {8000, 8}};
  set_coefs(model, ch, 0, 1, coefs);
  const double tol_phase = 1 << 18;
  const double tol_freq = 1 << 19;
  const double tol_code = 64;
  auto g = [&](int k) { return std::fabs(std::ldexp(static_cast<double>(coefs[k].mantissa), -coefs[k].shift)); };

  auto tri = [](double d) { return std::max(0.0, 1 - std::fabs(d)); };
  const double amplitude = 3.0e6;
  const int32_t carr = 4000000;
  const uint32_t code = 2800000000u;
  double bound_rate = 0;
  double bound_term = 0;
  int worst_phase = 0;
  double worst_code = 0;
  for (int n = 0; n < 400; ++n) {
    const double theta = 2 * kPi * (0.03 * std::sin(2 * kPi * n / 50.0) + 0.01 * std::cos(2 * kPi * n / 7.0));
    const double tau = 0.05 * std::sin(2 * kPi * n / 70.0);
    const double offsets[cg::kNumTaps] = {-0.5, -0.25, 0, 0.25, 0.5, -0.25, 0, 0.25, 0};
    const double weights[cg::kNumTaps] = {1, 1, 1, 1, 1, 0.4, 0.4, 0.4, 0.8};
    std::array<Acc, cg::kNumTaps> acc{};
    for (int t = 0; t < cg::kNumTaps; ++t) {
      const double level = amplitude * weights[t] * tri(offsets[t] - tau);
      acc[t] = {static_cast<int32_t>(std::lround(level * std::cos(theta))),
                static_cast<int32_t>(std::lround(level * std::sin(theta)))};
    }
    const uint8_t mode = cg::tlp_mode(n % 3 == 0 ? cg::kCodeDoubleDelta : cg::kCodeDot, false, cg::kCarrierPll, true,
                                      true, true);
    const DumpRecord dump = make_dump(ch, n == 0, mode, 0, 0, carr, code, acc);
    const TlpResult fixed = model.process(dump);
    const cg::TwinResult real = twin.process(dump);
    CHECK(std::hypot(fixed.prompt_i, fixed.prompt_q) >= 8192);

    // Compare the errors
    const double scale = std::ldexp(1.0, -fixed.exponent);
    CHECK(std::fabs(fixed.prompt_i - real.prompt_i * scale) < 1.0001);
    CHECK(std::fabs(fixed.prompt_q - real.prompt_q * scale) < 1.0001);
    const double phase_diff = fixed.phase_error - real.phase_error;
    const double freq_diff = fixed.freq_error - real.freq_error;
    const double code_diff = fixed.code_error - real.code_error;
    worst_phase = std::max(worst_phase, static_cast<int>(std::fabs(phase_diff)));
    worst_code = std::max(worst_code, std::fabs(code_diff));
    if (std::fabs(phase_diff) > tol_phase || std::fabs(freq_diff) > tol_freq || std::fabs(code_diff) > tol_code) {
      std::printf("  dump %d: errors differ by %.0f, %.0f, %.1f\n", n, phase_diff, freq_diff, code_diff);
      ++case_failures;
      break;
    }

    // Carry the bounds through the filters
    bound_rate += g(cg::kCoefR) * tol_phase + g(cg::kCoefFr) * tol_freq + 1;
    const double bound_carr = bound_rate / 65536 + 1 + g(cg::kCoefF) * tol_phase + g(cg::kCoefFf) * tol_freq + 1;
    const double bound_step = g(cg::kCoefP) * tol_phase + 1;
    const double bound_new_term = g(cg::kCoefCp) * tol_code + 1;
    const double bound_code = bound_term + bound_carr * cg::kAidFactor / kTurn + 1 + g(cg::kCoefCi) * tol_code + 1 +
                              bound_new_term;
    bound_term = bound_new_term;
    if (std::fabs(fixed.carr_freq - real.carr_freq) > bound_carr ||
        std::fabs(fixed.carr_step - real.carr_step) > bound_step ||
        std::fabs(static_cast<double>(fixed.code_freq) - real.code_freq) > bound_code) {
      std::printf("  dump %d: words differ by %.1f (%.1f), %.1f (%.1f), %.1f (%.1f)\n", n,
                  fixed.carr_freq - real.carr_freq, bound_carr, fixed.carr_step - real.carr_step, bound_step,
                  fixed.code_freq - real.code_freq, bound_code);
      ++case_failures;
      break;
    }
  }
  std::printf("  worst phase difference %d, worst code difference %.1f\n", worst_phase, worst_code);
}

}  // namespace

int main() {
  const std::vector<std::pair<const char *, std::function<void()>>> cases = {
      {"angle_table", test_angle_table},
      {"cordic_iteration", test_cordic_iteration},
      {"cordic_accuracy", test_cordic_accuracy},
      {"divider", test_divider},
      {"normalization", test_normalization},
      {"term", test_term},
      {"combination", test_combination},
      {"loop_filters", test_loop_filters},
      {"restart", test_restart},
      {"code_term_saturation", test_code_term_saturation},
      {"registers", test_registers},
      {"twin_agreement", test_twin_agreement},
  };
  int passed = 0;
  int failed = 0;
  for (const auto &[name, body] : cases) {
    std::printf("[%s] start\n", name);
    case_failures = 0;
    body();
    std::printf("[%s] %s\n", name, case_failures == 0 ? "PASS" : "FAIL");
    (case_failures == 0 ? passed : failed)++;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
