// Acquisition record tests

#include <cstdint>
#include <random>
#include <vector>

#include "cg_acq_model.h"
#include "cg_acq_search.h"
#include "cg_model_rec.h"
#include "rec_check.h"
#include "regmap.h"
#include "tests.h"

namespace tb {

namespace {

namespace acq = cg::acq;

constexpr uint64_t kRing0Base = 0x03'5000'0000ull;
constexpr int kChannel = 23;
constexpr uint64_t kPollCycles = 4000;
constexpr uint64_t kSearchLimit = 2'000'000;

// Random 4-bit samples, written row by row through the preload hook and
// held by the model's acquisition block
acq::Snapshot preload_snapshot(Harness &h, int samples, uint64_t date) {
  std::mt19937 rng(977);
  acq::Snapshot snapshot;
  snapshot.date = date;
  snapshot.samples.resize(static_cast<size_t>(samples));
  for (auto &s : snapshot.samples) {
    s.i = static_cast<int8_t>(static_cast<int>(rng() % 15) - 7);
    s.q = static_cast<int8_t>(static_cast<int>(rng() % 15) - 7);
  }
  for (int row = 0; row < samples / 4; ++row) {
    h.acq_preload_row(static_cast<uint32_t>(row), acq::snapshot_row(snapshot, row >> 11, row & 2047));
  }
  h.acq_hold_snapshot(date, static_cast<uint32_t>(samples));
  h.post_model_event([&h, snapshot](cg::Model &) { h.acq().preload(snapshot); });
  h.info("snapshot of %d samples preloaded, dated %llu", samples, static_cast<unsigned long long>(date));
  return snapshot;
}

// Start a search and read ACQ_STATUS and IRQ_STATUS every few thousand
// cycles, each read compared with the model, until the irq pin shows
// ACQ_DONE. The memory holds awready low until the model has the result, so
// that the record cannot complete before the model offers it.
void search(Harness &h, uint32_t ctrl) {
  const double awready = h.memory().timing().awready;
  h.memory().timing().awready = 0.0;
  h.write(reg::kIrqStatus, reg::kIrqAcqDone);
  h.write(reg::kIrqEnable, reg::kIrqAcqDone);
  h.check(h.write(reg::kAcqCtrl, ctrl), "ACQ_CTRL write refused");
  h.check(h.write(reg::kAcqStart, 1), "ACQ_START refused");
  const uint64_t start = h.cycle();
  int reads = 0;
  while (!h.irq() && h.cycle() < start + kSearchLimit) {
    h.read(reg::kAcqStatus);
    h.read(reg::kIrqStatus);
    reads += 2;
    for (uint64_t k = 0; k < kPollCycles && !h.irq(); ++k) h.step();
  }
  h.check(h.irq(), "no ACQ_DONE within %llu cycles", static_cast<unsigned long long>(kSearchLimit));

  // Give the model the end of the search, then read the result status
  h.post_model_event([&h](cg::Model &) { h.check(h.acq().finish(), "the model has no search result"); });
  h.info("search done within %llu cycles of the start, %d status reads compared",
         static_cast<unsigned long long>(h.cycle() - start), reads);
  h.read(reg::kAcqStatus);
  h.read(reg::kIrqStatus);
  h.memory().timing().awready = awready;
}

void read_result(Harness &h) {
  h.read(reg::kAcqStatus);
  h.read(reg::kAcqExponent);
  h.read(reg::kAcqNoiseLo);
  h.read(reg::kAcqNoiseHi);
  for (uint32_t addr : {reg::kAcqSnapLo, reg::kAcqSnapHi, reg::kAcqSnapLength}) h.read(addr);
  for (int p = 0; p < acq::kPeaks; ++p) {
    h.read(reg::kAcqPeakValue[p]);
    h.read(reg::kAcqPeakCode[p]);
    h.read(reg::kAcqPeakBin[p]);
  }
}

}  // namespace

// Two searches of a preloaded snapshot. The first record waits in ring 0
// with a measurement record and an event record behind it, and the second
// is dropped by the disabled ring and counted.
void test_records_acq(Harness &h) {
  RecordChecker check(h);
  check.exact_seq = false;

  // Load a random pilot code into the channel's code memory
  std::mt19937 rng(61);
  std::vector<uint32_t> pilot(128);
  for (auto &word : pilot) word = static_cast<uint32_t>(rng());
  for (size_t w = 0; w < pilot.size(); ++w) h.write(reg::code_mem(kChannel) + 4 * static_cast<uint32_t>(w), pilot[w]);

  // The shortest search, K = M = N = 1, needs 8,192 samples
  preload_snapshot(h, 8192, 0x1'2345'6789ull);
  read_result(h);
  h.check(check.setup_ring(0, kRing0Base, 64, 0), "ring 0 setup refused");
  h.check(h.write(reg::kAcqSearch, reg::acq_search(kChannel, 1, 1, 1)), "ACQ_SEARCH refused");
  h.check(h.write(reg::kAcqDoppler, 0x0123'4567), "ACQ_DOPPLER refused");
  h.check(h.write(reg::kAcqCfar, 200), "ACQ_CFAR refused");

  // Hold memory after the result, so that an epoch and a mark wait behind
  // the acquisition record
  h.info("search with ACQ_CTRL.record, then an epoch and a mark behind its record");
  search(h, reg::kAcqCtrlRecord);
  const double awready = h.memory().timing().awready;
  h.memory().timing().awready = 0.0;
  h.write(reg::kEventCtrl, 1);
  h.write(reg::kRecCtrl, reg::kRecCtrlMeas | reg::kRecCtrlEvent);
  const uint64_t epoch = h.sample() + 40;
  h.write(reg::kEpochCtrl, 0);
  h.write(reg::kEpochPeriod, 1'000'000);
  h.write(reg::kEpochNextHi, static_cast<uint32_t>(epoch >> 32));
  h.write(reg::kEpochNextLo, static_cast<uint32_t>(epoch));
  h.write(reg::kEpochCtrl, 1);
  h.set_event_in(1);
  h.run_cycles(4);
  h.set_event_in(0);
  h.run_until_sample(epoch + 60);
  h.read(reg::kAcqStatus);
  h.memory().timing().awready = awready;
  check.drain(200'000);
  h.run_cycles(100);
  h.wait_host_idle();
  h.acq().settled();
  h.write(reg::kEpochCtrl, 0);
  h.write(reg::kRecCtrl, 0);
  h.check(check.written(0) == 3, "%llu records written, expected the acquisition, measurement and event records",
          static_cast<unsigned long long>(check.written(0)));
  read_result(h);

  h.read(reg::ring(0, reg::kRingDrops));

  h.info("search with ACQ_CTRL.record, ring 0 disabled");
  h.check(h.write(reg::ring(0, reg::kRingCtrl), 0), "RING0_CTRL write refused");
  search(h, reg::kAcqCtrlRecord);
  h.run_cycles(100);
  h.wait_host_idle();
  h.acq().settled();
  check.drain(50'000);
  h.read(reg::ring(0, reg::kRingDrops));
  const uint32_t irq = h.read(reg::kIrqStatus);
  h.check((irq & reg::kIrqRecordDrop) && (irq & reg::kIrqAcqDone), "IRQ_STATUS 0x%x without RECORD_DROP and ACQ_DONE",
          irq);
  read_result(h);
  h.check(check.written(0) == 3, "%llu records written, expected 3", static_cast<unsigned long long>(check.written(0)));
  h.wait_host_idle();
  h.sync_model();
}

}  // namespace tb
