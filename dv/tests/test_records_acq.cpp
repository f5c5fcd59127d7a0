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
constexpr uint32_t kBlockEnd = 0x00570;
constexpr uint32_t kStatusRunning = 0x7F5;  // busy, done, peaks valid and detected

// Register rules of the acquisition engine for searches of a preloaded
// snapshot. The test tells it when the design has finished a search and when
// the record has left, so the status bits that depend on search time are
// loose until then.
class AcqBlock : public BlockModel {
 public:
  explicit AcqBlock(Harness &h) : h_(h) {}

  bool owns(uint32_t addr) const override { return addr >= reg::kAcqCtrl && addr < kBlockEnd; }

  bool write(uint32_t addr, uint32_t data) override {
    switch (addr) {
      case reg::kAcqCtrl:
        ctrl_ = data & 3;
        return true;
      case reg::kAcqStart:
        if ((data & 1) == 0) return true;
        return start();
      case reg::kAcqSearch:
        settings_.channel = static_cast<int>(data & 0x3F);
        settings_.period_ms = static_cast<int>((data >> 8) & 0xF);
        settings_.coherent = static_cast<int>((data >> 12) & 0xF);
        settings_.blocks = static_cast<int>((data >> 16) & 0x1F);
        return true;
      case reg::kAcqDoppler:
        settings_.doppler_word = static_cast<int32_t>(data);
        return true;
      case reg::kAcqCfar:
        settings_.cfar = static_cast<uint16_t>(data);
        return true;
      default:
        return owns_write(addr);
    }
  }

  bool read(uint32_t addr, uint32_t &data) override {
    data = 0;
    const int p = static_cast<int>((addr - reg::kAcqPeakValue[0]) >> 4);
    switch (addr) {
      case reg::kAcqCtrl:
        data = ctrl_;
        return true;
      case reg::kAcqSearch:
        data = reg::acq_search(settings_.channel, settings_.period_ms, settings_.coherent, settings_.blocks);
        return true;
      case reg::kAcqStatus:
        data = (have_result_ ? words_.status & ~0xFu : 0) | (busy_ ? reg::kAcqStatusBusy : 0) |
               (done_ ? reg::kAcqStatusDone : 0) | (held_ ? reg::kAcqStatusHeld : 0);
        return true;
      case reg::kAcqSnapLo:
        data = static_cast<uint32_t>(date_);
        return true;
      case reg::kAcqSnapHi:
        data = static_cast<uint32_t>(date_ >> 32);
        return true;
      case reg::kAcqSnapLength:
        data = length_;
        return true;
      case reg::kAcqExponent:
        data = words_.exponent;
        return true;
      case reg::kAcqNoiseLo:
        data = words_.noise_lo;
        return true;
      case reg::kAcqNoiseHi:
        data = words_.noise_hi;
        return true;
      default:
        break;
    }
    if (addr >= reg::kAcqPeakValue[0] && p < acq::kPeaks) {
      if (addr == reg::kAcqPeakValue[p]) data = words_.value[p];
      if (addr == reg::kAcqPeakCode[p]) data = words_.code[p];
      if (addr == reg::kAcqPeakBin[p]) data = words_.bin[p];
      return (addr & 0xC) != 0xC;
    }
    return false;
  }

  uint32_t unpredictable(uint32_t addr) const override {
    return addr == reg::kAcqStatus && running_ ? kStatusRunning : 0;
  }

  // The snapshot the test preloaded
  void preloaded(const acq::Snapshot &snapshot) {
    snapshot_ = snapshot;
    date_ = snapshot.date;
    length_ = static_cast<uint32_t>(snapshot.samples.size());
    held_ = true;
  }

  void set_pilot(const std::vector<uint32_t> &words) { pilot_ = words; }

  // The design raised done; the record, if any, is offered to ring 0
  void finished() {
    h_.sync_model();
    const auto code = acq::code_samples(pilot_, running_settings_.period_ms);
    result_ = acq::search(snapshot_, code, running_settings_);
    words_ = acq::result_words(result_);
    have_result_ = true;
    done_ = true;
    busy_ = record_;
    const auto bytes = acq::acquisition_record(result_, running_settings_, date_, 0);
    h_.model().raise_irq(reg::kIrqAcqDone);
    if (record_) {
      h_.model().rec().acq_record(std::vector<uint8_t>(bytes.begin(), bytes.end()), date_,
                                  static_cast<uint8_t>(running_settings_.channel));
    }
  }

  // The record writer has taken the record
  void settled() {
    busy_ = false;
    running_ = false;
  }

  bool running() const { return running_; }
  const acq::ResultWords &words() const { return words_; }

 private:
  bool start() {
    acq::StartRequest request;
    request.settings = settings_;
    request.capture = (ctrl_ & reg::kAcqCtrlCapture) != 0;
    request.busy = busy_ || running_;
    request.held = held_;
    request.held_length = length_;
    h_.check(!request.capture, "the acquisition block model does not capture");
    if (request.capture || !acq::start_accepted(request)) return false;
    running_ = true;
    busy_ = true;
    done_ = false;
    record_ = (ctrl_ & reg::kAcqCtrlRecord) != 0;
    running_settings_ = settings_;
    return true;
  }

  // Writes to the other settings are accepted and not modelled further
  bool owns_write(uint32_t addr) const {
    return addr == reg::kAcqScale || addr == reg::kAcqLength || addr == reg::kAcqCaptureLo ||
           addr == reg::kAcqCaptureHi;
  }

  Harness &h_;
  uint32_t ctrl_ = 0;
  acq::SearchSettings settings_;
  acq::SearchSettings running_settings_;
  acq::Snapshot snapshot_;
  std::vector<uint32_t> pilot_;
  acq::SearchResult result_;
  acq::ResultWords words_;
  uint64_t date_ = 0;
  uint32_t length_ = 0;
  bool held_ = false;
  bool busy_ = false;
  bool done_ = false;
  bool running_ = false;
  bool record_ = false;
  bool have_result_ = false;
};

// Random 4-bit samples, written row by row through the preload hook
acq::Snapshot preload_snapshot(Harness &h, AcqBlock &block, int samples, uint64_t date) {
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
  block.preloaded(snapshot);
  h.info("snapshot of %d samples preloaded, dated %llu", samples, static_cast<unsigned long long>(date));
  return snapshot;
}

// Start a search and wait for ACQ_STATUS.done, polling like software
// The memory holds awready low until the model has the result, so that the
// record cannot complete before the model offers it.
void search(Harness &h, AcqBlock &block, uint32_t ctrl) {
  const double awready = h.memory().timing().awready;
  h.memory().timing().awready = 0.0;
  h.check(h.write(reg::kAcqCtrl, ctrl), "ACQ_CTRL write refused");
  h.check(h.write(reg::kAcqStart, 1), "ACQ_START refused");
  const uint64_t start = h.cycle();
  uint32_t status = 0;
  while ((status & reg::kAcqStatusDone) == 0 && h.cycle() < start + 2'000'000) {
    h.run_cycles(20'000);
    status = h.read(reg::kAcqStatus);
  }
  h.check((status & reg::kAcqStatusDone) != 0, "no ACQ_STATUS.done within 2,000,000 cycles");
  h.info("search done within %llu cycles of the start", static_cast<unsigned long long>(h.cycle() - start));
  block.finished();
  h.memory().timing().awready = awready;
}

void expect_reg(Harness &h, uint32_t addr, uint32_t expected, const char *name) {
  const uint32_t value = h.read(addr);
  h.check(value == expected, "%s reads 0x%x, expected 0x%x", name, value, expected);
}

void compare_result(Harness &h, const AcqBlock &block) {
  const acq::ResultWords &words = block.words();
  expect_reg(h, reg::kAcqStatus, words.status, "ACQ_STATUS");
  expect_reg(h, reg::kAcqExponent, words.exponent, "ACQ_EXPONENT");
  expect_reg(h, reg::kAcqNoiseLo, words.noise_lo, "ACQ_NOISE_LO");
  for (int p = 0; p < acq::kPeaks; ++p) {
    expect_reg(h, reg::kAcqPeakValue[p], words.value[p], "ACQ_PEAKp_VALUE");
    expect_reg(h, reg::kAcqPeakBin[p], words.bin[p], "ACQ_PEAKp_BIN");
  }
}

}  // namespace

// Two searches of a preloaded snapshot: the first record is written to
// ring 0, the second is dropped by the disabled ring and counted
void test_records_acq(Harness &h) {
  RecordChecker check(h);
  AcqBlock block(h);
  h.set_block_model(&block);

  // Load a random pilot code into the channel's code memory
  std::mt19937 rng(61);
  std::vector<uint32_t> pilot(128);
  for (auto &word : pilot) word = static_cast<uint32_t>(rng());
  for (size_t w = 0; w < pilot.size(); ++w) h.write(reg::code_mem(kChannel) + 4 * static_cast<uint32_t>(w), pilot[w]);
  block.set_pilot(pilot);

  // The shortest search, K = M = N = 1, needs 8,192 samples
  preload_snapshot(h, block, 8192, 0x1'2345'6789ull);
  h.check(check.setup_ring(0, kRing0Base, 64, 0), "ring 0 setup refused");
  h.check(h.write(reg::kAcqSearch, reg::acq_search(kChannel, 1, 1, 1)), "ACQ_SEARCH refused");
  h.check(h.write(reg::kAcqDoppler, 0x0123'4567), "ACQ_DOPPLER refused");
  h.check(h.write(reg::kAcqCfar, 200), "ACQ_CFAR refused");

  h.info("search with ACQ_CTRL.record, ring 0 enabled");
  search(h, block, reg::kAcqCtrlRecord);
  check.drain(200'000);
  h.run_cycles(100);
  h.wait_host_idle();
  block.settled();
  h.check(check.written(0) == 1, "%llu acquisition records written, expected 1",
          static_cast<unsigned long long>(check.written(0)));
  compare_result(h, block);
  expect_reg(h, reg::ring(0, reg::kRingDrops), 0, "RING0_DROPS");

  h.info("search with ACQ_CTRL.record, ring 0 disabled");
  h.check(h.write(reg::ring(0, reg::kRingCtrl), 0), "RING0_CTRL write refused");
  search(h, block, reg::kAcqCtrlRecord);
  h.run_cycles(100);
  h.wait_host_idle();
  block.settled();
  check.drain(50'000);
  expect_reg(h, reg::ring(0, reg::kRingDrops), 1, "RING0_DROPS");
  const uint32_t irq = h.read(reg::kIrqStatus);
  h.check((irq & reg::kIrqRecordDrop) && (irq & reg::kIrqAcqDone), "IRQ_STATUS 0x%x without RECORD_DROP and ACQ_DONE",
          irq);
  compare_result(h, block);
  h.check(check.written(0) == 1, "%llu acquisition records written, expected 1",
          static_cast<unsigned long long>(check.written(0)));

  // Compare the last reads before the block model goes
  h.wait_host_idle();
  h.sync_model();
  h.set_block_model(nullptr);
}

}  // namespace tb
