// Acquisition engine model

#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "cg_acq_fft.h"

namespace cg::acq {

constexpr int kDecimTaps = 201;
constexpr int kDecimDelay = 100;
constexpr int kDecimFactor = 10;
constexpr int kDecimShift = 28;
constexpr int kTapScale = 16;
constexpr int kQuantLimit = 7;
constexpr int kSamplesPerMs = 4092;
constexpr int kChipsPerMs = 1023;
constexpr int kSnapshotMax = 32 * kSamplesPerMs;
constexpr int kSnapshotRows = 2048;
constexpr int kSnapshotMacros = 16;

// Filter coefficients h[0..200]
const std::array<int32_t, kDecimTaps> &decim_coefficients();

struct Sample4 {
  int8_t i = 0;
  int8_t q = 0;
  bool operator==(const Sample4 &) const = default;
};

struct Snapshot {
  uint64_t date = 0;  // receiver time of sample 0, S - 100
  std::vector<Sample4> samples;
  bool gap = false;  // a sample gap lies inside the filter windows
};

// Acquisition tap, 12-bit rails at 16 times the ADC scale; samples below index 0 are 0
struct InputStream {
  virtual ~InputStream() = default;
  virtual void sample(int64_t n, int32_t &i, int32_t &q) const = 0;
};

int requantize(int64_t sum, uint32_t scale);

// Exact filter output at input index n, before requantization
void decimator_sum(const InputStream &input, int64_t n, int64_t &i, int64_t &q);

Snapshot capture(const InputStream &input, uint64_t start, int length, uint32_t scale);

// Snapshot RAM word of macro m, address a (low 32 bits used)
uint32_t snapshot_row(const Snapshot &snapshot, int macro, int address);

// BOC(1,1) code samples of K ms from the pilot words of one channel; the
// samples of chips whose position in 33 has its bit set in blank are 0
constexpr int kMaskLength = 33;
std::vector<int8_t> code_samples(const std::vector<uint32_t> &pilot_words, int period_ms,
                                 uint64_t blank = 0);

}  // namespace cg::acq
