// Acquisition search bench on a register stand-in built from the model

#include <cstdio>
#include <map>
#include <optional>

#include "cg_acq_search.h"
#include "search_bench.h"

namespace acq_tb {

namespace acq = cg::acq;

namespace {

// Only the register behaviour of the specification, so the tests can be run
// before the engine exists. It takes no time to search and checks no timing.
class ModelTarget : public Target {
 public:
  ModelTarget() { reset_registers(); }

  bool write(uint32_t address, uint32_t data) override {
    step();
    switch (address) {
      case kAcqCtrl: ctrl_ = data & 3u; return true;
      case kAcqSearch: search_ = data & 0x1FFF3Fu; return true;
      case kAcqDoppler: doppler_ = data; return true;
      case kAcqCfar: cfar_ = data & 0xFFFFu; return true;
      case kAcqScale: scale_ = data & 0xFFu; return true;
      case kAcqBlankLo: blank_ = (blank_ & ~uint64_t{0xFFFFFFFF}) | data; return true;
      case kAcqBlankHi: blank_ = (blank_ & 0xFFFFFFFFu) | (uint64_t{data & 1u} << 32); return true;
      case kAcqLength: length_ = std::min<uint32_t>(data & 0x3FFFCu, acq::kSnapshotMax); return true;
      case kAcqCaptureLo: capture_ = (capture_ & ~uint64_t{0xFFFFFFFF}) | data; return true;
      case kAcqCaptureHi: capture_ = (capture_ & 0xFFFFFFFFu) | (uint64_t{data} << 32); return true;
      case kAcqStart: return (data & 1u) ? start() : true;
      default: return false;
    }
  }

  uint32_t read(uint32_t address, bool *error) override {
    step();
    if (error) *error = false;
    switch (address) {
      case kAcqCtrl: return ctrl_;
      case kAcqStart: return 0;
      case kAcqSearch: return search_;
      case kAcqDoppler: return doppler_;
      case kAcqCfar: return cfar_;
      case kAcqScale: return scale_;
      case kAcqBlankLo: return static_cast<uint32_t>(blank_);
      case kAcqBlankHi: return static_cast<uint32_t>(blank_ >> 32);
      case kAcqLength: return length_;
      case kAcqCaptureLo: return static_cast<uint32_t>(capture_);
      case kAcqCaptureHi: return static_cast<uint32_t>(capture_ >> 32);
      case kAcqStatus: return status();
      case kAcqSnapLo: return static_cast<uint32_t>(snapshot_.date);
      case kAcqSnapHi: return static_cast<uint32_t>(snapshot_.date >> 32);
      case kAcqSnapLength: return static_cast<uint32_t>(snapshot_.samples.size());
      case kAcqExponent: return words_.exponent;
      case kAcqNoiseLo: return words_.noise_lo;
      case kAcqNoiseHi: return words_.noise_hi;
      default: break;
    }
    if (address >= kAcqPeakValue && address < kAcqPeakValue + 0x30) {
      const int p = (address - kAcqPeakValue) / 0x10;
      switch ((address - kAcqPeakValue) % 0x10) {
        case 0: return words_.value[p];
        case 4: return words_.code[p];
        case 8: return words_.bin[p];
        default: return 0;
      }
    }
    if (error) *error = true;
    return 0;
  }

  void set_input(const acq::InputStream *input) override { input_ = input; }
  uint64_t next_index() const override { return next_index_; }

  void align_to_strobe() override {
    while (cycles_ % kCyclesPerSample != 0) step();
  }
  void set_pilot(int channel, const std::vector<uint32_t> &words) override { pilot_[channel] = words; }

  // Take as long as the row writes, and drop the hold while busy as the engine does
  void preload(const acq::Snapshot &snapshot) override {
    idle((snapshot.samples.size() + 3) / 4 + 1);
    if (busy_) return;
    snapshot_ = snapshot;
    held_ = true;
  }

  void idle(uint64_t count) override {
    for (uint64_t c = 0; c < count; ++c) step();
  }

  int64_t wait_done(uint64_t limit) override {
    for (uint64_t c = 0; c < limit; ++c) {
      step();
      if (search_due_ && !capturing_) {
        finish();
        return static_cast<int64_t>(c + 1);
      }
    }
    return -1;
  }

  void core_reset() override {
    reset_registers();
    for (int c = 0; c < 5; ++c) step();
  }

  bool write_after_reset(uint32_t address, uint32_t data) override { return write(address, data); }

  void hold_records(bool hold) override {
    hold_ = hold;
    release();
  }

  bool write_after_record(uint32_t address, uint32_t data) override {
    hold_ = false;
    release();
    return write(address, data);
  }

  uint64_t cycles() const override { return cycles_; }
  uint64_t done_pulses() const override { return done_pulses_; }

  std::vector<Record> take_records() override {
    std::vector<Record> out;
    out.swap(records_);
    return out;
  }

  int port_errors() const override { return 0; }
  bool measures_time() const override { return false; }
  const char *name() const override { return "model stand-in"; }

 private:
  void reset_registers() {
    ctrl_ = 0;
    search_ = (4u << 8) | (4u << 12) | (1u << 16);
    doppler_ = 0;
    cfar_ = acq::kCfarReset;
    scale_ = 128;
    blank_ = 0;
    length_ = acq::kSnapshotMax;
    capture_ = 0;
    busy_ = capturing_ = done_ = held_ = search_due_ = false;
    pending_.reset();
    snapshot_ = {};
    words_ = {};
    strobes_since_reset_ = false;
  }

  acq::SearchSettings settings() const {
    acq::SearchSettings s;
    s.channel = search_ & 0x3F;
    s.period_ms = (search_ >> 8) & 0xF;
    s.coherent = (search_ >> 12) & 0xF;
    s.blocks = (search_ >> 16) & 0x1F;
    s.doppler_word = static_cast<int32_t>(doppler_);
    s.cfar = static_cast<uint16_t>(cfar_);
    s.blank = blank_;
    return s;
  }

  bool start() {
    acq::StartRequest request;
    request.settings = settings();
    request.capture = ctrl_ & kCtrlCapture;
    request.capture_length = length_;
    request.capture_start = capture_;
    request.last_strobe = strobes_since_reset_ ? static_cast<int64_t>(next_index_) - 1 : -1;
    request.busy = busy_;
    request.held = held_;
    request.held_length = static_cast<uint32_t>(snapshot_.samples.size());
    const auto s = request.settings;
    if (s.channel > 39 || s.period_ms < 1 || s.period_ms > 10 || s.coherent < 1 ||
        s.coherent > s.period_ms || s.blocks == 0 || !acq::start_accepted(request))
      return false;
    running_ = request.settings;
    record_ = ctrl_ & kCtrlRecord;
    busy_ = true;
    done_ = false;
    search_due_ = true;
    if (request.capture) {
      capturing_ = true;
      held_ = false;
      snapshot_ = {};
      snapshot_.date = capture_ - acq::kDecimDelay;
      capture_start_ = capture_;
      capture_length_ = length_;
      capture_scale_ = scale_;
    }
    return true;
  }

  void finish() {
    const auto code = acq::code_samples(pilot_.at(running_.channel), running_.period_ms, running_.blank);
    const auto result = acq::search(snapshot_, code, running_);
    words_ = acq::result_words(result);
    search_due_ = false;
    done_ = true;
    ++done_pulses_;
    busy_ = record_;
    if (record_) pending_ = acq::acquisition_record(result, running_, snapshot_.date, 0);
    release();
  }

  void release() {
    if (hold_ || !pending_) return;
    records_.push_back(*pending_);
    pending_.reset();
    busy_ = false;
  }

  void step() {
    ++cycles_;
    if (cycles_ % kCyclesPerSample != 0) return;
    ++next_index_;
    strobes_since_reset_ = true;
    if (capturing_ && next_index_ > capture_start_ + uint64_t{10} * (capture_length_ - 1)) {
      snapshot_ = acq::capture(*input_, capture_start_, static_cast<int>(capture_length_), capture_scale_);
      capturing_ = false;
      held_ = true;
    }
  }

  uint32_t status() const {
    uint32_t s = (busy_ ? kStatusBusy : 0) | (capturing_ ? kStatusCapturing : 0) |
                 (done_ ? kStatusDone : 0) | (held_ ? kStatusHeld : 0);
    s |= words_.status & 0x770u;
    return s;
  }

  const acq::InputStream *input_ = nullptr;
  std::map<int, std::vector<uint32_t>> pilot_;
  std::vector<Record> records_;
  uint32_t ctrl_, search_, doppler_, cfar_, scale_, length_;
  uint64_t capture_;
  uint64_t blank_ = 0;
  bool busy_, capturing_, done_, held_, search_due_, strobes_since_reset_;
  bool record_ = false;
  bool hold_ = false;
  std::optional<Record> pending_;
  acq::SearchSettings running_;
  uint64_t capture_start_ = 0;
  uint32_t capture_length_ = 0;
  uint32_t capture_scale_ = 128;
  acq::Snapshot snapshot_;
  acq::ResultWords words_;
  uint64_t cycles_ = 0;
  uint64_t next_index_ = 0;
  uint64_t done_pulses_ = 0;
};

}  // namespace

std::unique_ptr<Target> make_target(uint64_t, int, char **) { return std::make_unique<ModelTarget>(); }

}  // namespace acq_tb
