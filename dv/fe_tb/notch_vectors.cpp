// Notch bench vectors from the front-end model

#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <random>
#include <string>
#include <vector>

#include "cg_fe_model.h"

namespace {

constexpr double kSampleRate = 40.92e6;
constexpr double kTwoPi = 6.283185307179586476925286766559;
constexpr double kNoiseSigma = 10.0;
constexpr uint32_t kLobeInitUpper = 0x338725F5;  // (9717, 13191), +6.1 MHz
constexpr uint32_t kLobeInitLower = 0xCC7925F5;  // (9717, -13191), -6.1 MHz

struct Tone {
  double freq_hz;
  double amplitude;
  double phase;
};

struct Case {
  const char *name;
  std::array<uint32_t, 2> modes;
  std::array<uint32_t, 2> inits;
  std::vector<Tone> tones;
};

// The bench fixes a = 230, mu = 8, ps = 8, T = 0x01000000 and SEP = 1638,
// which are the reset values, so only the modes and start values vary
const std::vector<Case> kCases = {
    // Two CWs near the BOC(6,1) lobes, 40 dB above the noise, both notches
    // in auto mode; notch 1 steps on the cascade error once it is applied
    {"lobes", {2, 2}, {kLobeInitUpper, kLobeInitLower}, {{6.05e6, 1000.0, 0.3}, {-6.2e6, 700.0, 1.1}}},
    // One CW that both notches start on, notch 1 only watching, so notch 2
    // restarts by the separation rule each time both lock
    {"same", {3, 2}, {kLobeInitUpper, 0x332C2648}, {{6.1e6, 1000.0, 0.7}}},
    // Notch 1 on and notch 2 watching: notch 1 still takes the error of
    // notch 2, which is formed but not applied
    {"watch", {1, 3}, {kLobeInitUpper, kLobeInitLower}, {{6.05e6, 1000.0, 0.3}, {-6.2e6, 700.0, 1.1}}},
    // Notch 1 on and notch 2 off: notch 1 steps on its own error
    {"alone", {1, 0}, {kLobeInitUpper, kLobeInitLower}, {{6.05e6, 1000.0, 0.3}, {-6.2e6, 700.0, 1.1}}},
};

int32_t saturate12(double value) {
  const long rounded = std::lround(value);
  return static_cast<int32_t>(rounded > 2047 ? 2047 : (rounded < -2048 ? -2048 : rounded));
}

uint32_t word16(int32_t value) { return static_cast<uint32_t>(value) & 0xFFFF; }

int usage() {
  std::fprintf(stderr, "usage: notch_vectors --case NAME --out FILE [--samples N] [--seed S]\n");
  return 2;
}

}  // namespace

int main(int argc, char **argv) {
  std::string name;
  std::string path;
  long samples = 6000;
  unsigned long seed = 1;
  for (int n = 1; n + 1 < argc; n += 2) {
    if (std::strcmp(argv[n], "--case") == 0) {
      name = argv[n + 1];
    } else if (std::strcmp(argv[n], "--out") == 0) {
      path = argv[n + 1];
    } else if (std::strcmp(argv[n], "--samples") == 0) {
      samples = std::stol(argv[n + 1]);
    } else if (std::strcmp(argv[n], "--seed") == 0) {
      seed = std::stoul(argv[n + 1]);
    } else {
      return usage();
    }
  }
  const Case *chosen = nullptr;
  for (const Case &c : kCases) {
    if (name == c.name) chosen = &c;
  }
  if (chosen == nullptr || path.empty()) return usage();

  // Settings of the chain: notches only, started on the first sample
  cg::FeSettings settings;
  settings.stage = (chosen->modes[0] << 8) | (chosen->modes[1] << 10);
  settings.notch_init = chosen->inits;
  cg::NotchPair pair;
  uint32_t irq = 0;
  for (int n = 0; n < 2; ++n) {
    if (chosen->modes[n] != 0) pair.start(n, chosen->inits[n], irq);
  }

  FILE *out = std::fopen(path.c_str(), "w");
  if (out == nullptr) {
    std::fprintf(stderr, "notch_vectors: cannot write %s\n", path.c_str());
    return 1;
  }
  std::fprintf(out, "%08x %08x %08x %08x %08x %08x\n", chosen->modes[0], chosen->modes[1],
               chosen->inits[0] & 0xFFFF, chosen->inits[0] >> 16, chosen->inits[1] & 0xFFFF, chosen->inits[1] >> 16);

  // Write the input word and what each notch leaves after it
  std::mt19937_64 rng(seed);
  std::normal_distribution<double> noise(0.0, kNoiseSigma);
  int lock_changes = 0;
  std::array<bool, 2> locked{};
  for (long n = 0; n < samples; ++n) {
    double re = noise(rng);
    double im = noise(rng);
    for (const Tone &tone : chosen->tones) {
      const double angle = kTwoPi * tone.freq_hz / kSampleRate * static_cast<double>(n) + tone.phase;
      re += tone.amplitude * std::cos(angle);
      im += tone.amplitude * std::sin(angle);
    }
    const int32_t xi = saturate12(re);
    const int32_t xq = saturate12(im);
    int32_t i = xi;
    int32_t q = xq;
    pair.step(settings, i, q, irq);
    const cg::NotchState &first = pair.notch(0);
    const cg::NotchState &second = pair.notch(1);
    std::fprintf(out, "%08x %08x %08x %08x %08x %08x %08x %08x %08x %08x %08x %08x %08x %08x\n", word16(xi),
                 word16(xq), word16(pair.first_i()), word16(pair.first_q()), word16(i), word16(q),
                 word16(first.zsr()), word16(first.zsi()), word16(second.zsr()), word16(second.zsi()), first.pow,
                 second.pow, first.locked ? 1u : 0u, second.locked ? 1u : 0u);
    for (int k = 0; k < 2; ++k) {
      const bool now = pair.notch(k).locked;
      lock_changes += now != locked[k];
      locked[k] = now;
    }
  }
  std::fclose(out);
  std::printf("notch_vectors: case %s, %ld samples, notch 1 at %.4f MHz, notch 2 at %.4f MHz, %d lock changes\n",
              chosen->name, samples,
              cg::notch_frequency(pair.notch(0).zsr(), pair.notch(0).zsi()) / 1e6,
              cg::notch_frequency(pair.notch(1).zsr(), pair.notch(1).zsi()) / 1e6, lock_changes);
  return 0;
}
