// Acquisition registers at the top level

#include "cg_acq_regs.h"

#include <algorithm>

#include "cg_model_rec.h"

namespace cg::acq {

namespace {

enum Reg : uint32_t {
  kCtrl = 0x500,
  kStart = 0x504,
  kSearch = 0x508,
  kDoppler = 0x50C,
  kCfar = 0x510,
  kScale = 0x514,
  kLength = 0x518,
  kCaptureLo = 0x51C,
  kCaptureHi = 0x520,
  kStatus = 0x524,
  kSnapLo = 0x528,
  kSnapHi = 0x52C,
  kSnapLength = 0x530,
  kExponent = 0x534,
  kNoiseLo = 0x538,
  kNoiseHi = 0x53C,
  kPeakBase = 0x540,
  kBlankLo = 0x570,
  kBlankHi = 0x574,
};

constexpr uint32_t kSearchReset = (4u << 8) | (4u << 12) | (1u << 16);
constexpr uint32_t kSearchMask = 0x3Fu | (0xFu << 8) | (0xFu << 12) | (0x1Fu << 16);
constexpr uint32_t kLengthMask = 0x3FFFCu;
constexpr uint32_t kStatusBusy = 1u << 0;
constexpr uint32_t kStatusCapturing = 1u << 1;
constexpr uint32_t kStatusDone = 1u << 2;
constexpr uint32_t kStatusHeld = 1u << 3;
constexpr uint32_t kStatusPeaks = 0x770;
constexpr uint32_t kStatusGap = 1u << 11;
constexpr uint32_t kCodeBase = 0x80000;
constexpr int kCodeWords = 320;

// Samples kept before a capture start for the filter's history
constexpr uint64_t kHistory = 256;

// Strobes after the last snapshot sample in which capturing and held may
// still show the capture
constexpr int kCaptureSettleStrobes = 3;

// Tap samples held by the register model, 0 outside them
class TapStream : public InputStream {
 public:
  TapStream(uint64_t base, const std::deque<AcqRegs::Tap> &taps) : base_(base), taps_(taps) {}
  void sample(int64_t n, int32_t &i, int32_t &q) const override {
    i = q = 0;
    if (n < static_cast<int64_t>(base_)) return;
    const uint64_t k = static_cast<uint64_t>(n) - base_;
    if (k >= taps_.size()) return;
    i = taps_[k].i;
    q = taps_[k].q;
  }

 private:
  uint64_t base_;
  const std::deque<AcqRegs::Tap> &taps_;
};

}  // namespace

bool AcqRegs::decodes(uint32_t addr) const { return addr >= kRegBase && addr < kRegEnd; }

void AcqRegs::reset() {
  ctrl_ = 0;
  search_ = kSearchReset;
  doppler_ = 0;
  cfar_ = kCfarReset;
  scale_ = 128;
  blank_ = 0;
  length_ = kSnapshotMax;
  capture_start_ = 0;
  running_ = false;
  record_pending_ = false;
  capture_ = false;
  op_record_ = false;
  op_settings_ = SearchSettings{};
  result_.reset();
  code_.clear();
  held_ = false;
  done_ = false;
  capture_settle_ = 0;
  snap_date_ = 0;
  snap_length_ = 0;
  snapshot_ = Snapshot{};
  words_ = ResultWords{};
  words_.status = 0;
  gap_pending_ = false;
  after_gap_ = -1;
  last_strobe_ = -1;
  tap_base_ = 0;
  taps_.clear();
}

uint32_t AcqRegs::status() const {
  uint32_t value = words_.status & (kStatusPeaks | kStatusGap);
  if (running_ || record_pending_) value |= kStatusBusy;
  if (capturing()) value |= kStatusCapturing;
  if (done_) value |= kStatusDone;
  if (held_) value |= kStatusHeld;
  return value;
}

bool AcqRegs::write(uint32_t addr, uint32_t data) {
  switch (addr) {
    case kCtrl:
      ctrl_ = data & 3u;
      return true;
    case kStart:
      return (data & 1u) == 0 || start();
    case kSearch:
      search_ = data & kSearchMask;
      return true;
    case kDoppler:
      doppler_ = data;
      return true;
    case kCfar:
      cfar_ = data & 0xFFFFu;
      return true;
    case kScale:
      scale_ = data & 0xFFu;
      return true;
    case kLength:
      length_ = std::min<uint32_t>(data & kLengthMask, kSnapshotMax);
      return true;
    case kBlankLo:
      blank_ = (blank_ & ~0xFFFFFFFFull) | data;
      return true;
    case kBlankHi:
      blank_ = (blank_ & 0xFFFFFFFFull) | (static_cast<uint64_t>(data & 1u) << 32);
      return true;
    case kCaptureLo:
      capture_start_ = (capture_start_ & 0xFFFFFFFF00000000ull) | data;
      return true;
    case kCaptureHi:
      capture_start_ = (capture_start_ & 0xFFFFFFFFull) | (static_cast<uint64_t>(data) << 32);
      return true;
    default:
      break;
  }

  // Read-only registers ignore writes
  uint32_t ignored = 0;
  return read(addr, ignored);
}

bool AcqRegs::read(uint32_t addr, uint32_t &data) {
  data = 0;
  switch (addr) {
    case kCtrl:
      data = ctrl_;
      return true;
    case kStart:
      return true;
    case kSearch:
      data = search_;
      return true;
    case kDoppler:
      data = doppler_;
      return true;
    case kCfar:
      data = cfar_;
      return true;
    case kScale:
      data = scale_;
      return true;
    case kLength:
      data = length_;
      return true;
    case kBlankLo:
      data = static_cast<uint32_t>(blank_);
      return true;
    case kBlankHi:
      data = static_cast<uint32_t>(blank_ >> 32);
      return true;
    case kCaptureLo:
      data = static_cast<uint32_t>(capture_start_);
      return true;
    case kCaptureHi:
      data = static_cast<uint32_t>(capture_start_ >> 32);
      return true;
    case kStatus:
      data = status();
      return true;
    case kSnapLo:
      data = static_cast<uint32_t>(snap_date_);
      return true;
    case kSnapHi:
      data = static_cast<uint32_t>(snap_date_ >> 32);
      return true;
    case kSnapLength:
      data = snap_length_;
      return true;
    case kExponent:
      data = words_.exponent;
      return true;
    case kNoiseLo:
      data = words_.noise_lo;
      return true;
    case kNoiseHi:
      data = words_.noise_hi;
      return true;
    default:
      break;
  }
  if (addr < kPeakBase || addr >= kPeakBase + 0x10 * kPeaks) return false;
  const int peak = static_cast<int>((addr - kPeakBase) >> 4);
  switch (addr & 0xF) {
    case 0x0:
      data = words_.value[peak];
      return true;
    case 0x4:
      data = words_.code[peak];
      return true;
    case 0x8:
      data = words_.bin[peak];
      return true;
    default:
      return false;
  }
}

bool AcqRegs::start() {
  StartRequest request;
  SearchSettings &s = request.settings;
  s.channel = static_cast<int>(search_ & 0x3F);
  s.period_ms = static_cast<int>((search_ >> 8) & 0xF);
  s.coherent = static_cast<int>((search_ >> 12) & 0xF);
  s.blocks = static_cast<int>((search_ >> 16) & 0x1F);
  s.doppler_word = static_cast<int32_t>(doppler_);
  s.cfar = static_cast<uint16_t>(cfar_);
  s.blank = blank_;
  request.capture = (ctrl_ & 1u) != 0;
  request.capture_length = length_;
  request.capture_start = capture_start_;
  request.last_strobe = last_strobe_;
  request.busy = running_ || record_pending_;
  request.held = held_;
  request.held_length = snap_length_;
  if (!start_accepted(request)) return false;

  running_ = true;
  done_ = false;
  capture_ = request.capture;
  op_record_ = (ctrl_ & 2u) != 0;
  op_settings_ = s;
  op_scale_ = scale_;
  op_length_ = length_;
  result_.reset();

  // Read the pilot code of the named channel
  std::vector<uint32_t> words(kCodeWords);
  const uint32_t base = kCodeBase + 0x10000u * static_cast<uint32_t>(s.channel / 10) +
                        0x1000u * static_cast<uint32_t>(s.channel % 10);
  for (int w = 0; w < kCodeWords; ++w) model_.read(base + 4u * static_cast<uint32_t>(w), words[w]);
  code_ = code_samples(words, s.period_ms, s.blank);

  if (!capture_) {
    result_ = search(snapshot_, code_, op_settings_);
    return true;
  }
  held_ = false;
  snap_date_ = capture_start_ - kDecimDelay;
  snap_length_ = length_;
  return true;
}

void AcqRegs::sample_gap() {
  if (last_strobe_ >= 0) gap_pending_ = true;
}

void AcqRegs::strobe(uint64_t n, int32_t tap_i, int32_t tap_q) {
  last_strobe_ = static_cast<int64_t>(n);
  if (gap_pending_) after_gap_ = static_cast<int64_t>(n);
  gap_pending_ = false;
  if (capture_settle_ > 0) --capture_settle_;
  if (taps_.empty()) tap_base_ = n;
  taps_.push_back({tap_i, tap_q});

  // Keep the filter's history, or everything from it on while a capture waits
  uint64_t keep_from = n + 1 > kHistory ? n + 1 - kHistory : 0;
  if (capturing()) keep_from = std::min(keep_from, capture_start_ > kHistory ? capture_start_ - kHistory : 0);
  while (!taps_.empty() && tap_base_ < keep_from) {
    taps_.pop_front();
    ++tap_base_;
  }

  if (capturing() && n == capture_start_ + kDecimFactor * (static_cast<uint64_t>(op_length_) - 1)) complete_capture();
}

void AcqRegs::complete_capture() {
  const TapStream input(tap_base_, taps_);
  snapshot_ = capture(input, capture_start_, static_cast<int>(op_length_), op_scale_);

  // Flag a gap between any two inputs of the windows, S - 200 to the last sample
  snapshot_.gap = after_gap_ > static_cast<int64_t>(capture_start_) - (kDecimTaps - 1);
  held_ = true;
  capture_settle_ = kCaptureSettleStrobes;
  result_ = search(snapshot_, code_, op_settings_);
}

void AcqRegs::preload(const Snapshot &snapshot) {
  snapshot_ = snapshot;
  held_ = true;
  snap_date_ = snapshot.date;
  snap_length_ = static_cast<uint32_t>(snapshot.samples.size());
}

bool AcqRegs::finish() {
  if (!running_ || !result_) return false;
  words_ = result_words(*result_, snapshot_.gap);
  running_ = false;
  done_ = true;
  model_.raise_irq(kIrqAcqDone);
  if (op_record_) {
    const auto bytes = acquisition_record(*result_, op_settings_, snap_date_, 0, snapshot_.gap);
    model_.rec().acq_record(std::vector<uint8_t>(bytes.begin(), bytes.end()), snap_date_,
                            static_cast<uint8_t>(op_settings_.channel));
    record_pending_ = true;
  }
  return true;
}

uint32_t AcqRegs::unpredictable(uint32_t addr, bool &response) const {
  response = false;
  if (addr != kStatus) return 0;
  uint32_t open = 0;
  if (capture_settle_ > 0) open |= kStatusCapturing | kStatusHeld;
  if (record_pending_) open |= kStatusBusy;
  return open;
}

}  // namespace cg::acq
