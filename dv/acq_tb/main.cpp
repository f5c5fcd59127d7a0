// Acquisition testbench runner

#include <cinttypes>
#include <cmath>
#include <complex>
#include <cstdio>
#include <cstring>
#include <exception>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "fft_bench.h"

using acq_tb::FftBench;
using acq_tb::FftJob;
using acq_tb::Frame;
using acq_tb::Sample;

namespace {

constexpr int kPoints = 8192;
int g_argc;
char **g_argv;

// Double-precision transform for the SNR check
std::vector<std::complex<double>> reference_dft(const Frame &input, bool inverse) {
  std::vector<std::complex<double>> data(kPoints);
  for (int n = 0; n < kPoints; ++n) data[n] = {double(input[n].real()), double(input[n].imag())};
  for (int i = 1, j = 0; i < kPoints; ++i) {
    int bit = kPoints >> 1;
    for (; j & bit; bit >>= 1) j ^= bit;
    j ^= bit;
    if (i < j) std::swap(data[i], data[j]);
  }
  for (int len = 2; len <= kPoints; len <<= 1) {
    const double angle = (inverse ? 2 : -2) * M_PI / len;
    for (int i = 0; i < kPoints; i += len) {
      for (int k = 0; k < len / 2; ++k) {
        const std::complex<double> w = std::polar(1.0, angle * k);
        const auto u = data[i + k];
        const auto v = data[i + k + len / 2] * w;
        data[i + k] = u + v;
        data[i + k + len / 2] = u - v;
      }
    }
  }
  return data;
}

double snr_db(const Frame &seen, const std::vector<std::complex<double>> &ideal, double scale) {
  double signal = 0;
  double error = 0;
  for (int k = 0; k < kPoints; ++k) {
    const std::complex<double> want = ideal[k] * scale;
    const std::complex<double> got{double(seen[k].real()), double(seen[k].imag())};
    signal += std::norm(want);
    error += std::norm(got - want);
  }
  return 10 * std::log10(signal / std::max(error, 1e-30));
}

Frame random_frame(std::mt19937_64 &rng, int bits) {
  Frame frame(kPoints);
  std::uniform_int_distribution<int64_t> value(-(int64_t{1} << (bits - 1)), (int64_t{1} << (bits - 1)) - 1);
  for (auto &x : frame) x = {value(rng), value(rng)};
  return frame;
}

struct Test {
  const char *name;
  uint64_t seed;
  std::function<int(FftBench &, uint64_t)> body;
};

// Run jobs and compare every frame with the reference
int check_jobs(FftBench &bench, const std::vector<FftJob> &jobs, int gap_every, double min_snr) {
  const auto outputs = bench.run(jobs, gap_every);
  const double scale = std::ldexp(1.0, -11);
  int errors = 0;
  for (size_t f = 0; f < jobs.size(); ++f) {
    const double snr = snr_db(outputs[f], reference_dft(jobs[f].input, jobs[f].inverse), scale);
    const bool ok = snr >= min_snr;
    std::printf("  frame %zu %s: SNR %.1f dB against double precision%s\n", f, jobs[f].inverse ? "inverse" : "forward",
                snr, ok ? "" : " (too low)");
    if (!ok) ++errors;
  }
  return errors;
}

const std::vector<Test> &tests() {
  static const std::vector<Test> list = {
      {"fft_impulse", 1,
       [](FftBench &bench, uint64_t) {
         std::vector<FftJob> jobs;
         for (int at : {0, 1, 4097}) {
           FftJob job;
           job.input.assign(kPoints, Sample{0, 0});
           job.input[at] = {20000, -12000};
           jobs.push_back(job);
         }
         return check_jobs(bench, jobs, 0, 40.0);
       }},
      {"fft_random", 2,
       [](FftBench &bench, uint64_t seed) {
         std::mt19937_64 rng(seed);
         std::vector<FftJob> jobs;
         for (int f = 0; f < 4; ++f) jobs.push_back({random_frame(rng, 15), (f % 2) == 1});
         return check_jobs(bench, jobs, 0, 40.0);
       }},
      {"fft_stall", 3,
       [](FftBench &bench, uint64_t seed) {
         std::mt19937_64 rng(seed);
         std::vector<FftJob> jobs;
         for (int f = 0; f < 3; ++f) jobs.push_back({random_frame(rng, 15), f == 1});
         return check_jobs(bench, jobs, 7, 40.0);
       }},
  };
  return list;
}

}  // namespace

int main(int argc, char **argv) {
  g_argc = argc;
  g_argv = argv;
  std::vector<std::string> selected;
  for (int i = 1; i < argc; ++i) {
    if (std::strcmp(argv[i], "--list") == 0) {
      for (const auto &test : tests()) std::printf("%s\n", test.name);
      return 0;
    }
    if (argv[i][0] != '+') selected.push_back(argv[i]);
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
      FftBench bench(test.seed, g_argc, g_argv);
      errors = test.body(bench, test.seed);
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
