// Acquisition engine model

#include "cg_acq_model.h"

#include <algorithm>
#include <cassert>

namespace cg::acq {

namespace {

const int32_t kHalfTable[kDecimDelay + 1] = {
    10,    13,    16,    18,    18,    17,    15,    11,    6,     0,    -6,   -13,  -19,  -25,
    -29,   -32,   -32,   -29,   -24,   -16,   -5,    7,     21,    34,   47,   57,   63,   65,
    62,    53,    38,    19,    -5,    -31,   -57,   -82,   -103,  -117, -123, -120, -106, -82,
    -49,   -7,    39,    86,    131,   171,   199,   215,   214,   196,  159,  106,  40,   -36,
    -117,  -196,  -266,  -321,  -355,  -363,  -343,  -293,  -214,  -110, 13,   147,  281,  406,
    510,   584,   617,   603,   539,   423,   261,   59,    -171,  -414, -652, -867, -1039, -1148,
    -1178, -1115, -948,  -674,  -293,  187,   752,   1385,  2061,  2754, 3435, 4075, 4644, 5117,
    5471,  5691,  5766};

}  // namespace

const std::array<int32_t, kDecimTaps> &decim_coefficients() {
  static const std::array<int32_t, kDecimTaps> table = [] {
    std::array<int32_t, kDecimTaps> values{};
    for (int t = 0; t <= kDecimDelay; ++t) {
      values[t] = kHalfTable[t];
      values[kDecimTaps - 1 - t] = kHalfTable[t];
    }
    return values;
  }();
  return table;
}

int requantize(int64_t sum, uint32_t scale) {
  const int64_t scaled = (sum * static_cast<int64_t>(scale) + (int64_t{1} << (kDecimShift - 1))) >>
                         kDecimShift;
  return static_cast<int>(std::clamp<int64_t>(scaled, -kQuantLimit, kQuantLimit));
}

void decimator_sum(const InputStream &input, int64_t n, int64_t &i, int64_t &q) {
  const auto &h = decim_coefficients();
  i = 0;
  q = 0;
  for (int t = 0; t < kDecimTaps; ++t) {
    if (n - t < 0) break;
    int32_t xi = 0;
    int32_t xq = 0;
    input.sample(n - t, xi, xq);
    i += static_cast<int64_t>(h[t]) * xi;
    q += static_cast<int64_t>(h[t]) * xq;
  }
}

Snapshot capture(const InputStream &input, uint64_t start, int length, uint32_t scale) {
  assert(length > 0 && length <= kSnapshotMax && length % 4 == 0);
  Snapshot snapshot;
  snapshot.date = start - kDecimDelay;
  snapshot.samples.resize(length);
  for (int j = 0; j < length; ++j) {
    int64_t i = 0;
    int64_t q = 0;
    decimator_sum(input, static_cast<int64_t>(start) + int64_t{kDecimFactor} * j, i, q);
    snapshot.samples[j] = {static_cast<int8_t>(requantize(i, scale)),
                           static_cast<int8_t>(requantize(q, scale))};
  }
  return snapshot;
}

uint32_t snapshot_row(const Snapshot &snapshot, int macro, int address) {
  const int row = macro * kSnapshotRows + address;
  uint32_t word = 0;
  for (int lane = 0; lane < 4; ++lane) {
    const int j = 4 * row + lane;
    if (j >= static_cast<int>(snapshot.samples.size())) break;
    const auto &s = snapshot.samples[j];
    const uint32_t byte =
        (static_cast<uint32_t>(s.i) & 0xFu) | ((static_cast<uint32_t>(s.q) & 0xFu) << 4);
    word |= byte << (8 * lane);
  }
  return word;
}

std::vector<int8_t> code_samples(const std::vector<uint32_t> &pilot_words, int period_ms,
                                 uint64_t blank) {
  const int length = kSamplesPerMs * period_ms;
  std::vector<int8_t> samples(length);
  for (int t = 0; t < length; ++t) {
    const int chip = t >> 2;
    const bool bit = (pilot_words.at(chip >> 5) >> (chip & 31)) & 1u;
    const int sub = (t & 2) ? -1 : 1;
    const bool blanked = (blank >> (chip % kMaskLength)) & 1u;
    samples[t] = static_cast<int8_t>(blanked ? 0 : bit ? -sub : sub);
  }
  return samples;
}

}  // namespace cg::acq
