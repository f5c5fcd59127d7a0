// Search over windows of different levels

#include <algorithm>
#include <cstdio>
#include <random>
#include <vector>

#include "cg_acq_search.h"
#include "search_bench.h"

namespace acq_tb {

namespace {

namespace acq = cg::acq;

int failures = 0;

void expect(bool holds, const char *what) {
  if (holds) return;
  std::printf("  %s does not hold\n", what);
  ++failures;
}

void expect_word(uint32_t seen, uint32_t want, const char *what) {
  if (seen == want) return;
  std::printf("  %s = 0x%x, expected 0x%x\n", what, seen, want);
  ++failures;
}

// Noise whose size changes from window to window, with a silent window
acq::Snapshot stepped_snapshot(std::mt19937_64 &rng, int length) {
  static const int kLevels[] = {1, 7, 0, 3, 2, 7, 1};
  acq::Snapshot snapshot;
  snapshot.date = 0x1234'5678'9ull;
  snapshot.samples.resize(static_cast<size_t>(length));
  for (int n = 0; n < length; ++n) {
    const int level = kLevels[(n / acq::kSamplesPerMs) % 7];
    std::uniform_int_distribution<int> value(-level, level);
    snapshot.samples[static_cast<size_t>(n)] = {static_cast<int8_t>(value(rng)), static_cast<int8_t>(value(rng))};
  }
  return snapshot;
}

}  // namespace

// Preload a snapshot whose windows take different exponents, search it, and
// compare every result register and the record with the model
int search_window_exponents(int argc, char **argv) {
  failures = 0;
  std::mt19937_64 rng(0x5EA2C4);
  auto target = make_target(7, argc, argv);

  acq::SearchSettings settings;
  settings.channel = 9;
  settings.coherent = 1;
  settings.blocks = 1;
  settings.doppler_word = 123456;
  const int length = static_cast<int>((acq::samples_needed(settings) + 3) / 4 * 4);
  const acq::Snapshot snapshot = stepped_snapshot(rng, length);

  // Show the window exponents that the model finds, one of which must differ
  // from the largest of the windows before it
  int largest = -1;
  int differing = 0;
  std::printf("  window exponents:");
  for (int w = 0; w < acq::windows_used(settings); ++w) {
    const int exponent = acq::window_exponent(acq::window_energy(snapshot, w));
    differing += w > 0 && exponent != largest;
    largest = std::max(largest, exponent);
    std::printf(" %d", exponent);
  }
  std::printf(", %d differ from the largest before them\n", differing);
  expect(differing > 0, "a window exponent that differs from the earlier ones");

  // Random pilot words for the channel
  std::vector<uint32_t> pilot(128);
  for (auto &word : pilot) word = static_cast<uint32_t>(rng());
  target->set_pilot(settings.channel, pilot);
  const acq::SearchResult expected = acq::search(snapshot, acq::code_samples(pilot, settings.period_ms), settings);

  // Search the held snapshot
  target->preload(snapshot);
  const uint32_t search = static_cast<uint32_t>(settings.channel) | (static_cast<uint32_t>(settings.period_ms) << 8) |
                          (static_cast<uint32_t>(settings.coherent) << 12) |
                          (static_cast<uint32_t>(settings.blocks) << 16);
  expect(target->write(kAcqSearch, search), "ACQ_SEARCH write accepted");
  expect(target->write(kAcqDoppler, static_cast<uint32_t>(settings.doppler_word)), "ACQ_DOPPLER write accepted");
  expect(target->write(kAcqCfar, settings.cfar), "ACQ_CFAR write accepted");
  expect(target->write(kAcqCtrl, kCtrlRecord), "ACQ_CTRL write accepted");
  expect(target->write(kAcqStart, 1), "ACQ_START accepted");
  std::printf("  searching %d samples, K %d, M %d, N %d\n", length, settings.period_ms, settings.coherent,
              settings.blocks);
  const int64_t cycles = target->wait_done(6'000'000);
  expect(cycles >= 0, "ACQ_DONE within 6,000,000 cycles");
  if (cycles < 0) return failures;
  std::printf("  done after %lld cycles\n", static_cast<long long>(cycles));
  target->idle(64);

  // Compare the result registers
  const acq::ResultWords want = acq::result_words(expected);
  expect_word(target->read(kAcqStatus) & 0x7FDu, want.status, "ACQ_STATUS");
  expect_word(target->read(kAcqExponent), want.exponent, "ACQ_EXPONENT");
  expect_word(target->read(kAcqNoiseLo), want.noise_lo, "ACQ_NOISE_LO");
  expect_word(target->read(kAcqNoiseHi), want.noise_hi, "ACQ_NOISE_HI");
  for (int p = 0; p < acq::kPeaks; ++p) {
    expect_word(target->read(kAcqPeakValue + 0x10 * p), want.value[p], "ACQ_PEAK_VALUE");
    expect_word(target->read(kAcqPeakCode + 0x10 * p), want.code[p], "ACQ_PEAK_CODE");
    expect_word(target->read(kAcqPeakBin + 0x10 * p), want.bin[p], "ACQ_PEAK_BIN");
  }
  std::printf("  exponent %u, peak 0 value %u, model %u\n", target->read(kAcqExponent),
              target->read(kAcqPeakValue), want.value[0]);

  // Compare the record after its header
  const auto record = acq::acquisition_record(expected, settings, snapshot.date, 0);
  const auto records = target->take_records();
  expect(records.size() == 1, "one acquisition record");
  if (!records.empty()) {
    for (int b = 4; b < 64; ++b) {
      if (records[0][b] == record[b]) continue;
      std::printf("  record byte %d = 0x%02x, expected 0x%02x\n", b, records[0][b], record[b]);
      ++failures;
    }
  }
  expect(target->done_pulses() == 1, "one ACQ_DONE pulse");
  expect(target->port_errors() == 0, "no code port errors");
  return failures;
}

}  // namespace acq_tb
