// Acquisition testbench runner

#include <algorithm>
#include <array>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <exception>
#include <functional>
#include <random>
#include <string>
#include <tuple>
#include <vector>

#include "cg_acq_fft.h"
#include "bench.h"
#include "cg_acq_model.h"
#include "cg_acq_search.h"
#include "synth.h"

namespace acq_tb {
int check_candidate_merges(Bench &bench, std::mt19937_64 &rng);
}  // namespace acq_tb

using acq_tb::Bench;
using acq_tb::FftJob;
using acq_tb::Frame;
using acq_tb::Sample;

namespace {

constexpr int kPoints = 8192;
constexpr uint64_t kMaxLatency = 8255;

struct Test {
  const char *name;
  uint64_t seed;
  std::function<int(Bench &, std::mt19937_64 &)> body;
};

Frame random_frame(std::mt19937_64 &rng, int bits) {
  Frame frame(kPoints);
  std::uniform_int_distribution<int64_t> value(-(int64_t{1} << (bits - 1)), (int64_t{1} << (bits - 1)) - 1);
  for (auto &x : frame) x = {value(rng), value(rng)};
  return frame;
}

Frame impulse_frame(int at, Sample value) {
  Frame frame(kPoints, Sample{0, 0});
  frame[at] = value;
  return frame;
}

// Compare every output frame with the model, bit for bit
int check_jobs(Bench &bench, const std::vector<FftJob> &jobs, int gap_every, int idle_between = 0) {
  const auto outputs = bench.run(jobs, gap_every, idle_between);
  int errors = 0;
  for (size_t f = 0; f < jobs.size(); ++f) {
    std::vector<cg::acq::Cplx> input(kPoints);
    for (int n = 0; n < kPoints; ++n) input[n] = {jobs[f].input[n].real(), jobs[f].input[n].imag()};
    const auto expected = cg::acq::fft(input, jobs[f].inverse);
    int mismatches = 0;
    for (int p = 0; p < kPoints; ++p) {
      const Sample want{expected[p].i, expected[p].q};
      if (outputs[f][p] == want) continue;
      if (++mismatches <= 3) {
        std::printf("  frame %zu position %d: expected (%lld, %lld), seen (%lld, %lld)\n", f, p,
                    static_cast<long long>(want.real()), static_cast<long long>(want.imag()),
                    static_cast<long long>(outputs[f][p].real()), static_cast<long long>(outputs[f][p].imag()));
      }
    }
    std::printf("  frame %zu %s: %d of %d bins differ from the model\n", f, jobs[f].inverse ? "inverse" : "forward",
                mismatches, kPoints);
    errors += mismatches;
  }
  if (bench.bin_errors() > 0) std::printf("  %d outputs carried the wrong bin number\n", bench.bin_errors());
  errors += bench.bin_errors();
  std::printf("  first output %llu cycles after the first input\n", static_cast<unsigned long long>(bench.latency()));
  if (gap_every == 0 && idle_between == 0 && bench.latency() > kMaxLatency) {
    std::printf("  latency above %llu cycles\n", static_cast<unsigned long long>(kMaxLatency));
    ++errors;
  }
  return errors;
}

// Cleaned stream for the model, with the samples the bench has driven
struct StoredStream : cg::acq::InputStream {
  std::vector<Sample> samples;
  void sample(int64_t n, int32_t &i, int32_t &q) const override {
    const bool inside = n >= 0 && n < static_cast<int64_t>(samples.size());
    i = inside ? static_cast<int32_t>(samples[n].real()) : 0;
    q = inside ? static_cast<int32_t>(samples[n].imag()) : 0;
  }
};

std::vector<Sample> noise(std::mt19937_64 &rng, size_t count, double sigma) {
  std::normal_distribution<double> gauss(0.0, sigma);
  std::vector<Sample> samples(count);
  for (auto &x : samples) {
    auto rail = [&]() { return std::max<int64_t>(-2048, std::min<int64_t>(2047, std::llround(gauss(rng)))); };
    x = {rail(), rail()};
  }
  return samples;
}

// Capture from the stream and compare every snapshot row with the model
int check_captures(Bench &bench, std::mt19937_64 &rng) {
  struct Plan {
    uint64_t start;
    uint32_t length;
    uint32_t scale;
    double sigma;
  };
  // The first capture starts before 200 samples have arrived, so it sees
  // the zero history; the later ones keep the history across captures.
  const std::vector<Plan> plans = {{37, 64, 128, 480.0}, {2603, 200, 200, 960.0}, {5000, 132, 255, 3200.0}};
  StoredStream input;
  int errors = 0;
  for (const auto &plan : plans) {
    bench.arm({plan.start, plan.length, plan.scale});
    const uint64_t last = plan.start + 10ull * (plan.length - 1);
    const auto more = noise(rng, last + 20 - bench.next_index(), plan.sigma);
    input.samples.insert(input.samples.end(), more.begin(), more.end());
    bench.stream(more);
    for (int wait = 0; wait < 200 && bench.capture_busy(); ++wait) bench.stream({});
    if (bench.capture_busy()) {
      std::printf("  capture from %llu still busy\n", static_cast<unsigned long long>(plan.start));
      ++errors;
      continue;
    }
    const auto snapshot = cg::acq::capture(input, plan.start, plan.length, plan.scale);
    int mismatches = 0;
    for (uint32_t row = 0; row < plan.length / 4; ++row) {
      const uint32_t want = cg::acq::snapshot_row(snapshot, row >> 11, row & 2047);
      const uint32_t seen = bench.read_row(row);
      if (want == seen) continue;
      if (++mismatches <= 3) std::printf("  row %u: expected %08x, seen %08x\n", row, want, seen);
    }
    int clipped = 0;
    for (const auto &z : snapshot.samples) clipped += (z.i == 7 || z.i == -7) + (z.q == 7 || z.q == -7);
    std::printf("  capture from %llu, %u samples, scale %u: %d of %u rows differ, %d rails at the limit\n",
                static_cast<unsigned long long>(plan.start), plan.length, plan.scale, mismatches, plan.length / 4,
                clipped);
    errors += mismatches;
  }
  return errors;
}

// Generate every code block of a Galileo and an L1C channel and compare
// them with the model's code samples, with no chips blanked, with the TMBOC
// positions and with a random mask
int check_code(Bench &bench, std::mt19937_64 &rng) {
  int errors = 0;
  const uint64_t random_mask = rng() & ((uint64_t{1} << cg::acq::kMaskLength) - 1);
  const std::vector<std::tuple<int, int, uint64_t>> runs = {
      {7, 4, 0}, {39, 10, 0}, {21, 10, tb::kTmbocMask}, {3, 4, random_mask | (uint64_t{1} << 32)}};
  for (const auto &[channel, period, blank] : runs) {
    std::vector<uint32_t> pilot(320);
    for (auto &word : pilot) word = static_cast<uint32_t>(rng());
    const auto code = cg::acq::code_samples(pilot, period, blank);
    std::printf("  channel %d, K %d, blanked chips 0x%09llx\n", channel, period,
                static_cast<unsigned long long>(blank));
    for (int block = 0; block < period; ++block) {
      int read_errors = 0;
      const auto seen = bench.code_block(channel, block, pilot, blank, read_errors);
      int mismatches = seen.size() == 8192 ? 0 : 1;
      for (size_t t = 0; t < seen.size(); ++t) {
        const int64_t want = t < 4092 ? 16384 * code[4092 * block + t] : 0;
        if (seen[t] != want && ++mismatches <= 3)
          std::printf("  channel %d block %d sample %zu: expected %lld, seen %lld\n", channel, block, t,
                      static_cast<long long>(want), static_cast<long long>(seen[t]));
      }
      std::printf("  channel %d, K %d, block %d: %d samples differ, %d read errors\n", channel, period, block,
                  mismatches, read_errors);
      errors += mismatches + read_errors;
    }
  }
  return errors;
}

// Offer cell streams with clustered peaks, some across the code period
// boundary, and compare the list with the model after every cell
int check_candidates(Bench &bench, std::mt19937_64 &rng) {
  int errors = 0;
  for (int period : {4, 10}) {
    const int samples = 4092 * period;
    bench.clear_candidates(samples);
    cg::acq::CandidateList model(samples);
    std::exponential_distribution<double> noise(1.0);
    int cells = 0;
    int mismatched = 0;
    for (int round = 0; round < 3000; ++round) {
      uint32_t value;
      int phase;
      int bin;
      if (rng() % 4 == 0) {
        // A peak with its side lobes near one of a few centres
        static const int centres[] = {0, 3, 2046, 4091};
        const int centre = rng() % 2 ? centres[rng() % 4] : samples - 1 - static_cast<int>(rng() % 3);
        phase = ((centre + static_cast<int>(rng() % 13) - 6) % samples + samples) % samples;
        bin = static_cast<int>(rng() % 7) - 3 + (rng() % 2 ? 40 : -38);
        value = 1000000 + static_cast<uint32_t>(rng() % 4000000);
      } else {
        phase = static_cast<int>(rng() % samples);
        bin = static_cast<int>(rng() % 81) - 40;
        value = static_cast<uint32_t>(noise(rng) * 100000.0);
      }
      // Ties are frequent on purpose
      if (rng() % 8 == 0) value &= ~0xffffu;
      bench.offer(value, phase, bin, 1 + static_cast<int>(rng() % 3));
      model.offer({static_cast<double>(value), phase, bin});
      ++cells;
      const auto &want = model.entries();
      bool same = true;
      for (int e = 0; e < 8; ++e) {
        const auto seen = bench.candidate(e);
        const bool expect = e < static_cast<int>(want.size());
        if (seen.valid != expect) same = false;
        else if (expect && (seen.value != static_cast<uint32_t>(want[e].value) || seen.phase != want[e].phase ||
                            seen.bin != want[e].bin))
          same = false;
      }
      if (!same && ++mismatched <= 3) std::printf("  period %d: list differs after cell %d\n", period, cells);
    }
    std::printf("  period %d ms: %d cells, list differs after %d of them\n", period, cells, mismatched);
    errors += mismatched;
  }
  return errors;
}

// Capture two windows, then mix each at a Doppler offset, transform it and
// scale it, and compare the stored spectrum and exponent with the model
int check_spectra(Bench &bench, std::mt19937_64 &rng) {
  const uint32_t length = 4092 + 8192;
  const uint32_t scale = 16;
  StoredStream input;
  // Noise with an in-band CW, whose bins saturate
  input.samples = noise(rng, 10 * length + 300, 250.0);
  for (size_t n = 0; n < input.samples.size(); ++n) {
    const double angle = 2.0 * M_PI * 1.0e6 * static_cast<double>(n) / 40.92e6;
    const auto clip = [](double v) { return std::max<int64_t>(-2048, std::min<int64_t>(2047, std::llround(v))); };
    input.samples[n] = {clip(input.samples[n].real() + 400.0 * std::cos(angle)),
                        clip(input.samples[n].imag() + 400.0 * std::sin(angle))};
  }
  bench.arm({100, length, scale});
  std::printf("  capturing %u samples\n", length);
  bench.stream(input.samples);
  const auto snapshot = cg::acq::capture(input, 100, length, scale);
  int errors = 0;

  // Pass over each window for its exponent alone first
  for (int window : {0, 1}) {
    int exponent = -1;
    int cycles = 0;
    bench.mix_window(window, 0, exponent, true, &cycles);
    const int want = cg::acq::window_exponent(cg::acq::window_energy(snapshot, window));
    std::printf("  window %d energy pass: exponent %d (model %d) in %d cycles\n", window, exponent, want, cycles);
    errors += exponent != want;
  }

  const int32_t doppler = static_cast<int32_t>(-3250.0 * 4294967296.0 / 4092000.0);
  for (const auto &[window, offset] : std::vector<std::pair<int, int>>{{0, 0}, {1, 3}, {0, 2}}) {
    const uint32_t frequency = cg::acq::fraction_word(doppler, offset);
    int exponent = -1;
    const auto seen = bench.mix_window(window, frequency, exponent);
    const int want_exponent = cg::acq::window_exponent(cg::acq::window_energy(snapshot, window));
    const auto want = cg::acq::store_spectrum(
        cg::acq::fft(cg::acq::mixed_window(snapshot, window, frequency), false), want_exponent);
    int mismatches = seen.size() == 8192 ? 0 : 1;
    int saturated = 0;
    for (size_t p = 0; p < seen.size(); ++p) {
      saturated += std::abs(want[p].i) == 127 || std::abs(want[p].q) == 127;
      if (seen[p] == Sample{want[p].i, want[p].q}) continue;
      if (++mismatches <= 3)
        std::printf("  window %d position %zu: expected (%lld, %lld), seen (%lld, %lld)\n", window, p,
                    static_cast<long long>(want[p].i), static_cast<long long>(want[p].q),
                    static_cast<long long>(seen[p].real()), static_cast<long long>(seen[p].imag()));
    }
    if (exponent != want_exponent) ++mismatches;
    std::printf("  window %d, offset %d: exponent %d (model %d), %d of 8192 bins differ, %d saturated\n", window,
                offset, exponent, want_exponent, mismatches, saturated);
    errors += mismatches;
  }
  return errors;
}

// Product sums of random spectra, written out from the formula of the
// specification, in passes with and without a partial sum
int check_product_sum(Bench &bench, std::mt19937_64 &rng) {
  std::vector<Bench::CorrInput> inputs;
  std::vector<std::array<int64_t, 2>> want;
  for (int n = 0; n < 4000; ++n) {
    Bench::CorrInput in{};
    in.lanes = 1 + static_cast<int>(rng() % 4);
    // Full-scale rails now and then to reach the saturation of the sum
    const bool loud = rng() % 5 == 0;
    int64_t total[2] = {0, 0};
    for (int l = 0; l < 4; ++l) {
      for (int r = 0; r < 2; ++r) {
        in.signal[l][r] = loud ? ((rng() & 1) ? 127 : -127) : static_cast<int64_t>(rng() % 255) - 127;
        in.code[l][r] = loud ? ((rng() & 1) ? 127 : -127) : static_cast<int64_t>(rng() % 255) - 127;
      }
      const int m = static_cast<int>(rng() % 8192);
      cg::acq::twiddle(loud ? 0 : m, in.cosine[l], in.sine[l]);
      in.shift[l] = loud ? 0 : static_cast<int>(rng() % 12);
      if (l >= in.lanes) continue;
      const int64_t ai = in.signal[l][0], aq = in.signal[l][1], bi = in.code[l][0], bq = in.code[l][1];
      const int64_t pi = ai * bi + aq * bq;
      const int64_t pq = aq * bi - ai * bq;
      const int h = in.shift[l];
      const int64_t bias = int64_t{1} << (13 + h);
      total[0] += (pi * in.cosine[l] + pq * in.sine[l] + bias) >> (14 + h);
      total[1] += (pq * in.cosine[l] - pi * in.sine[l] + bias) >> (14 + h);
    }
    in.partial_on = rng() % 2;
    for (int r = 0; r < 2; ++r) {
      in.partial[r] = in.partial_on ? static_cast<int64_t>(rng() % 400001) - 200000 : 0;
      total[r] += in.partial[r];
    }
    inputs.push_back(in);
    want.push_back({total[0], total[1]});
  }
  const auto seen = bench.correlate(inputs);
  int mismatches = seen.size() == inputs.size() ? 0 : 1;
  int saturated = 0;
  auto sat16 = [](int64_t v) { return std::max<int64_t>(-32768, std::min<int64_t>(32767, v)); };
  for (size_t n = 0; n < std::min(seen.size(), want.size()); ++n) {
    saturated += sat16(want[n][0]) != want[n][0] || sat16(want[n][1]) != want[n][1];
    const bool same = seen[n].partial[0] == want[n][0] && seen[n].partial[1] == want[n][1] &&
                      seen[n].sum[0] == sat16(want[n][0]) && seen[n].sum[1] == sat16(want[n][1]);
    if (!same && ++mismatches <= 3)
      std::printf("  input %zu: expected (%lld, %lld), seen (%lld, %lld)\n", n, static_cast<long long>(want[n][0]),
                  static_cast<long long>(want[n][1]), static_cast<long long>(seen[n].partial[0]),
                  static_cast<long long>(seen[n].partial[1]));
  }
  std::printf("  %zu product sums, %d differ, %d saturate\n", inputs.size(), mismatches, saturated);
  return mismatches;
}

// Rows of one, two and three blocks, from the formulas of the
// specification: v = min(2^32 - 1, |Y|^2 >> 12), R = min(2^32 - 1, R + v)
int check_power(Bench &bench, std::mt19937_64 &rng) {
  int errors = 0;
  uint64_t noise = 0;
  bench.clear_power();
  struct Row {
    int blocks, k, period, bin;
    int64_t amplitude;
  };
  for (const auto &row : std::vector<Row>{{1, 0, 4, -40, 1 << 16}, {2, 3, 4, 17, 1 << 20}, {3, 9, 10, 40, 1 << 18},
                                          {2, 1, 10, 0, 1 << 22}}) {
    const int samples = 4092 * row.period;
    std::vector<uint64_t> total(4092, 0);
    std::vector<Bench::PowerCell> seen;
    for (int n = 0; n < row.blocks; ++n) {
      std::vector<Sample> block(8192);
      for (auto &y : block) {
        // Full-scale rails now and then, so that v and R saturate
        const bool loud = rng() % 50 == 0;
        const int64_t range = loud ? (int64_t{1} << 23) : row.amplitude;
        y = {static_cast<int64_t>(rng() % (2 * range)) - range, static_cast<int64_t>(rng() % (2 * range)) - range};
      }
      for (int p = 0; p < 8192; ++p) {
        unsigned lag = 0;
        for (int b = 0; b < 13; ++b) lag |= ((p >> b) & 1u) << (12 - b);
        if (lag >= 4092) continue;
        const uint64_t square = static_cast<uint64_t>(block[p].real() * block[p].real() + block[p].imag() * block[p].imag());
        const uint64_t v = std::min<uint64_t>(0xffffffffu, square >> 12);
        total[lag] = std::min<uint64_t>(0xffffffffu, total[lag] + v);
      }
      seen = bench.power_block(block, n == 0, n == row.blocks - 1, 4092 * row.k, samples, row.bin);
    }
    // Cells come in output order, lags 4,092 and above skipped
    std::vector<Bench::PowerCell> want;
    for (int p = 0; p < 8192; ++p) {
      unsigned lag = 0;
      for (int b = 0; b < 13; ++b) lag |= ((p >> b) & 1u) << (12 - b);
      if (lag >= 4092) continue;
      const int phase = ((4092 * row.k - static_cast<int>(lag)) % samples + samples) % samples;
      want.push_back({static_cast<uint32_t>(total[lag]), phase, row.bin});
      noise += total[lag];
    }
    int mismatches = seen.size() == want.size() ? 0 : 1;
    for (size_t c = 0; c < std::min(seen.size(), want.size()); ++c) {
      if (seen[c].value == want[c].value && seen[c].phase == want[c].phase && seen[c].bin == want[c].bin) continue;
      if (++mismatches <= 3)
        std::printf("  cell %zu: expected (%u, %d, %d), seen (%u, %d, %d)\n", c, want[c].value, want[c].phase,
                    want[c].bin, seen[c].value, seen[c].phase, seen[c].bin);
    }
    std::printf("  row of %d blocks, k %d, K %d: %zu cells, %d differ\n", row.blocks, row.k, row.period, seen.size(),
                mismatches);
    errors += mismatches;
  }
  const uint64_t seen_noise = bench.noise();
  std::printf("  noise sum %llu (expected %llu)\n", static_cast<unsigned long long>(seen_noise),
              static_cast<unsigned long long>(noise));
  return errors + (seen_noise != noise);
}

// Detection test on both sides of the threshold, from the formula
// 16 V 81 4,092 K >= ACQ_CFAR noise, and never for a zero peak
int check_detection(Bench &bench, std::mt19937_64 &rng) {
  int mismatches = 0;
  int detected = 0;
  int latency = 0;
  const int trials = 3000;
  for (int n = 0; n < trials; ++n) {
    const uint32_t cells = 81u * 4092u * static_cast<uint32_t>(1 + rng() % 10);
    const uint32_t value = n % 50 == 0 ? 0u : static_cast<uint32_t>(rng());
    const uint16_t cfar = n % 7 == 0 ? 0xffff : static_cast<uint16_t>(rng());
    const unsigned __int128 peak = static_cast<unsigned __int128>(16) * value * cells;
    // Put the noise sum at the threshold, or a little either side of it
    unsigned __int128 noise = cfar == 0 ? rng() : peak / cfar;
    noise += static_cast<int>(rng() % 5) - 2;
    const uint64_t noise_sum = static_cast<uint64_t>(noise) & ((uint64_t{1} << 52) - 1);
    const bool want = value > 0 && peak >= static_cast<unsigned __int128>(cfar) * noise_sum;
    const bool seen = bench.detect(value, cells, cfar, noise_sum, latency);
    detected += want;
    if (seen != want && ++mismatches <= 3)
      std::printf("  value %u cells %u cfar %u noise %llu: expected %d, seen %d\n", value, cells, cfar,
                  static_cast<unsigned long long>(noise_sum), want, seen);
  }
  std::printf("  %d tests, %d detected, %d differ, result %d cycles after the start\n", trials, detected, mismatches,
              latency);
  return mismatches;
}

const std::vector<Test> &tests() {
  static const std::vector<Test> list = {
      {"fft_impulse", 1,
       [](Bench &bench, std::mt19937_64 &) {
         std::vector<FftJob> jobs;
         for (int at : {0, 1, 4097, 8191}) {
           jobs.push_back({impulse_frame(at, {32767, -32768}), false});
           jobs.push_back({impulse_frame(at, {-32768, 12345}), true});
         }
         return check_jobs(bench, jobs, 0);
       }},
      {"fft_random", 2,
       [](Bench &bench, std::mt19937_64 &rng) {
         std::vector<FftJob> jobs;
         for (int bits : {16, 16, 4, 8, 12, 16}) jobs.push_back({random_frame(rng, bits), (jobs.size() % 2) == 1});
         return check_jobs(bench, jobs, 0);
       }},
      {"fft_full_scale", 3,
       [](Bench &bench, std::mt19937_64 &rng) {
         // Drive rails near full scale so that the twiddle outputs saturate
         std::vector<FftJob> jobs;
         for (int f = 0; f < 4; ++f) {
           Frame frame(kPoints);
           for (int n = 0; n < kPoints; ++n) {
             const int64_t high = (rng() & 1) ? 32767 : -32768;
             frame[n] = (f < 2) ? Sample{32767, -32768} : Sample{high, (n & 1) ? high : -1 - high};
           }
           jobs.push_back({frame, (f % 2) == 1});
         }
         return check_jobs(bench, jobs, 0);
       }},
      {"fft_stall", 4,
       [](Bench &bench, std::mt19937_64 &rng) {
         std::vector<FftJob> jobs;
         for (int f = 0; f < 3; ++f) jobs.push_back({random_frame(rng, 16), f == 1});
         return check_jobs(bench, jobs, 5);
       }},
      {"fft_flush", 5,
       [](Bench &bench, std::mt19937_64 &rng) {
         // Single frames with the engine flushing itself between them, then
         // frames that arrive while a flush is under way
         int errors = 0;
         for (int f = 0; f < 3; ++f) errors += check_jobs(bench, {{random_frame(rng, 16), f == 2}}, 0);
         for (int idle : {1, 100, 8190}) {
           std::printf("  idle for %d cycles between frames\n", idle);
           errors += check_jobs(bench, {{random_frame(rng, 16), false}, {random_frame(rng, 16), true}}, 0, idle);
         }
         return errors;
       }},
      {"code_blocks", 7, [](Bench &bench, std::mt19937_64 &rng) { return check_code(bench, rng); }},
      {"candidates", 8, [](Bench &bench, std::mt19937_64 &rng) { return check_candidates(bench, rng); }},
      {"signal_spectrum", 9, [](Bench &bench, std::mt19937_64 &rng) { return check_spectra(bench, rng); }},
      {"product_sum", 10, [](Bench &bench, std::mt19937_64 &rng) { return check_product_sum(bench, rng); }},
      {"noncoherent_row", 11, [](Bench &bench, std::mt19937_64 &rng) { return check_power(bench, rng); }},
      {"detection", 12, [](Bench &bench, std::mt19937_64 &rng) { return check_detection(bench, rng); }},
      {"capture", 6, [](Bench &bench, std::mt19937_64 &rng) { return check_captures(bench, rng); }},
      {"candidate_merges", 13, acq_tb::check_candidate_merges},
  };
  return list;
}

}  // namespace

int main(int argc, char **argv) {
  std::vector<std::string> selected;
  for (int i = 1; i < argc; ++i) {
    if (std::strcmp(argv[i], "--list") == 0) {
      for (const auto &test : tests()) std::printf("%s\n", test.name);
      return 0;
    }
    if (argv[i][0] != '+') selected.push_back(argv[i]);
  }
  for (const auto &name : selected) {
    bool known = false;
    for (const auto &test : tests()) known |= name == test.name;
    if (!known) {
      std::printf("unknown test %s\n0 passed, 1 failed\n", name.c_str());
      return 1;
    }
  }

  int passed = 0;
  int failed = 0;
  for (const auto &test : tests()) {
    bool wanted = selected.empty();
    for (const auto &name : selected) wanted |= name == test.name;
    if (!wanted) continue;
    std::printf("[%s] start, seed %" PRIu64 "\n", test.name, test.seed);
    std::fflush(stdout);
    int errors = 1;
    uint64_t cycles = 0;
    try {
      Bench bench(test.seed, argc, argv);
      std::mt19937_64 rng(test.seed);
      errors = test.body(bench, rng);
      cycles = bench.cycles();
    } catch (const std::exception &error) {
      std::printf("[%s] stopped: %s\n", test.name, error.what());
    }
    std::printf("[%s] %s in %" PRIu64 " cycles\n", test.name, errors == 0 ? "PASS" : "FAIL", cycles);
    std::fflush(stdout);
    (errors == 0 ? passed : failed)++;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 && passed > 0 ? 0 : 1;
}
