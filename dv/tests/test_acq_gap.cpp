// Acquisition captures across an ADC reset

#include <cstdint>
#include <random>
#include <vector>

#include "cg_acq_regs.h"
#include "cg_acq_search.h"
#include "rec_check.h"
#include "regmap.h"
#include "tests.h"

namespace tb {

namespace {

namespace acq = cg::acq;

constexpr uint64_t kRing0Base = 0x03'6000'0000ull;
constexpr uint64_t kUnitBytes = 64;
constexpr int kChannel = 14;
constexpr uint64_t kCaptureLead = 2000;
constexpr uint64_t kSearchLimit = 2'000'000;
constexpr uint64_t kResetAdcCycles = 20;

struct Round {
  const char *name;
  bool capture;
  bool adc_reset;
  bool gap;
};

// Run one operation to its result and record, every read compared with the model
void run_round(Harness &h, RecordChecker &records, const Round &round, uint32_t length, int index) {
  h.info("%s", round.name);
  h.write(reg::kIrqStatus, reg::kIrqAcqDone | reg::kIrqSampleGap);
  const uint32_t ctrl = (round.capture ? reg::kAcqCtrlCapture : 0u) | reg::kAcqCtrlRecord;
  const uint64_t start = h.sample() + kCaptureLead;
  h.check(h.write(reg::kAcqCaptureLo, static_cast<uint32_t>(start)), "ACQ_CAPTURE_LO refused");
  h.check(h.write(reg::kAcqCaptureHi, static_cast<uint32_t>(start >> 32)), "ACQ_CAPTURE_HI refused");
  h.check(h.write(reg::kAcqCtrl, ctrl), "ACQ_CTRL refused");

  // Hold awready low until the model has offered the record
  const double awready = h.memory().timing().awready;
  h.memory().timing().awready = 0.0;
  h.check(h.write(reg::kAcqStart, 1), "ACQ_START refused");
  const uint64_t accepted = h.cycle();

  // Reset the ADC domain halfway through the capture
  if (round.capture) {
    const uint64_t last = start + 10 * (static_cast<uint64_t>(length) - 1);
    if (round.adc_reset) {
      h.run_until_sample(start + 5 * (static_cast<uint64_t>(length) - 1));
      h.info("ADC reset at sample %llu, capture from %llu to %llu", static_cast<unsigned long long>(h.sample()),
             static_cast<unsigned long long>(start), static_cast<unsigned long long>(last));
      h.set_adc_reset(true);
      const uint64_t edges = h.adc_cycles();
      h.run_until([&] { return h.adc_cycles() >= edges + kResetAdcCycles; }, 2000, "ADC cycles in reset");
      h.set_adc_reset(false);
      h.read(reg::kAcqStatus);
    }
    h.run_until([&] { return h.sample() >= last; }, 10 * (last - h.sample()) + 100'000, "capture end");
    h.info("capture complete at sample %llu", static_cast<unsigned long long>(h.sample()));
  }

  // Wait for ACQ_DONE, then give the model the end of the search
  h.run_until([&] { return h.irq(); }, kSearchLimit, "ACQ_DONE");
  h.info("ACQ_DONE %llu core cycles after the start", static_cast<unsigned long long>(h.cycle() - accepted));
  h.post_model_event([&h](cg::Model &) { h.check(h.acq().finish(), "the model has no search result"); });
  h.sync_model();
  h.memory().timing().awready = awready;
  records.drain(200'000);
  h.run_cycles(100);
  h.wait_host_idle();
  h.acq().settled();

  // Compare the status, result and flags, and check the gap bit on its own
  const uint32_t status = h.read(reg::kAcqStatus);
  for (uint32_t addr : {reg::kAcqSnapLo, reg::kAcqSnapHi, reg::kAcqSnapLength, reg::kAcqExponent, reg::kAcqNoiseLo,
                        reg::kAcqNoiseHi}) {
    h.read(addr);
  }
  for (int p = 0; p < acq::kPeaks; ++p) {
    h.read(reg::kAcqPeakValue[p]);
    h.read(reg::kAcqPeakCode[p]);
    h.read(reg::kAcqPeakBin[p]);
  }
  const uint32_t irq = h.read(reg::kIrqStatus);
  const bool status_gap = (status & reg::kAcqStatusGap) != 0;
  const uint8_t flags = h.memory().byte(kRing0Base + kUnitBytes * static_cast<uint64_t>(index) + 31);
  const bool record_gap = (flags & 0x80) != 0;
  h.info("ACQ_STATUS 0x%03x, record flags 0x%02x, SAMPLE_GAP %u", status, flags, irq & reg::kIrqSampleGap);
  h.check(records.written(0) == static_cast<uint64_t>(index) + 1, "%llu acquisition records in ring 0, expected %d",
          static_cast<unsigned long long>(records.written(0)), index + 1);
  h.check(status_gap == round.gap, "ACQ_STATUS gap bit %d, expected %d", status_gap, round.gap);
  h.check(record_gap == round.gap, "record gap bit %d, expected %d", record_gap, round.gap);
  h.check(((irq & reg::kIrqSampleGap) != 0) == round.adc_reset, "SAMPLE_GAP %s", round.adc_reset ? "clear" : "set");
}

}  // namespace

// A capture with no reset, one with an ADC reset halfway through it, then a
// search of the held snapshot of the second; only the last two flag a gap
void test_acq_capture_gap(Harness &h) {
  RecordChecker records(h);

  // Load a random pilot code, then set up the shortest search, K = M = N = 1
  std::mt19937 rng(83);
  for (uint32_t w = 0; w < 128; ++w) h.write(reg::code_mem(kChannel) + 4 * w, static_cast<uint32_t>(rng()));
  acq::SearchSettings search;
  search.channel = kChannel;
  search.period_ms = 1;
  search.coherent = 1;
  search.blocks = 1;
  const uint32_t length = static_cast<uint32_t>(acq::samples_needed(search) + 3) & ~3u;
  h.check(records.setup_ring(0, kRing0Base, 64, 0), "ring 0 setup refused");
  h.check(h.write(reg::kAcqSearch, reg::acq_search(kChannel, 1, 1, 1)), "ACQ_SEARCH refused");
  h.check(h.write(reg::kAcqLength, length), "ACQ_LENGTH refused");
  h.check(h.write(reg::kIrqEnable, reg::kIrqAcqDone), "IRQ_ENABLE refused");
  h.info("captures of %u samples, search of channel %d with K, M and N of 1", length, kChannel);

  const Round rounds[] = {
      {"capture without a reset", true, false, false},
      {"capture with an ADC reset", true, true, true},
      {"search of the held snapshot", false, false, true},
  };
  int index = 0;
  for (const Round &round : rounds) run_round(h, records, round, length, index++);
  h.write(reg::kIrqEnable, 0);
  h.wait_host_idle();
  h.sync_model();
}

}  // namespace tb
