// Record path model

#include "cg_model_rec.h"

#include <algorithm>
#include <cstddef>

#include "cg_model.h"

namespace cg {

namespace {

// Timebase additions
enum : uint32_t {
  kRegPpsCtrl = 0x12C,
  kRegPpsNextLo = 0x130,
  kRegPpsNextHi = 0x134,
  kRegPpsPeriod = 0x138,
  kRegPpsWidth = 0x13C,
  kRegEventCtrl = 0x140,
  kRegEvent0 = 0x144,
  kRegEvent1 = 0x150,
  kRegPpsStatus = 0x15C,
  kRegPpsInvalidLo = 0x160,
  kRegPpsInvalidHi = 0x164,
  kRegTimebaseEnd = 0x164,
};

// Ring block
enum : uint32_t {
  kRingBlock = 0x300,
  kRingStride = 0x40,
  kRingBaseLo = 0x00,
  kRingBaseHi = 0x04,
  kRingSize = 0x08,
  kRingWrite = 0x0C,
  kRingRead = 0x10,
  kRingThreshold = 0x14,
  kRingCtrl = 0x18,
  kRingStatus = 0x1C,
  kRingDrops = 0x20,
  kRecCtrl = 0x380,
  kDumpRecLo = 0x384,
  kDumpRecHi = 0x388,
  kSourceDrops = 0x38C,
  kRecStatus = 0x390,
  kRingBlockEnd = 0x400,
};

constexpr uint32_t kPointerMask = 0xFFFFF;
constexpr uint8_t kNumChannelsByte = 40;

void put16(std::vector<uint8_t> &bytes, size_t at, uint32_t value) {
  bytes[at] = static_cast<uint8_t>(value);
  bytes[at + 1] = static_cast<uint8_t>(value >> 8);
}

void put32(std::vector<uint8_t> &bytes, size_t at, uint32_t value) {
  for (size_t n = 0; n < 4; ++n) bytes[at + n] = static_cast<uint8_t>(value >> (8 * n));
}

void put64(std::vector<uint8_t> &bytes, size_t at, uint64_t value) {
  for (size_t n = 0; n < 8; ++n) bytes[at + n] = static_cast<uint8_t>(value >> (8 * n));
}

std::vector<uint8_t> header(uint8_t kind, uint32_t units) {
  std::vector<uint8_t> bytes(units * kUnitBytes, 0);
  bytes[0] = kind;
  bytes[1] = static_cast<uint8_t>(units);
  return bytes;
}

}  // namespace

// Formats

std::vector<uint8_t> format_meas(uint64_t epoch, const MeasRecord *latches, int channels) {
  std::vector<uint8_t> bytes = header(kKindMeas, kMeasUnits);
  bytes[4] = kNumChannelsByte;
  put64(bytes, 8, epoch);
  for (int c = 0; c < channels; ++c) {
    const MeasRecord &m = latches[c];
    const size_t at = 16 + 24 * static_cast<size_t>(c);
    put32(bytes, at, m.code_frac);
    put32(bytes, at + 4, m.period_count);
    put32(bytes, at + 8, m.carr_frac);
    put32(bytes, at + 12, m.carr_cycles);
    put16(bytes, at + 16, m.chip & 0x3FFFu);
    bytes[at + 18] = m.cn0;
    bytes[at + 19] = static_cast<uint8_t>((m.state & 15) | ((m.lock & 3) << 4) | (m.active ? 0x80 : 0));
  }
  return bytes;
}

std::vector<uint8_t> format_dump(const DumpRecord &d, uint8_t state, bool overlay_bit) {
  std::vector<uint8_t> bytes = header(kKindDump, kDumpUnits);
  bytes[4] = d.channel;
  bytes[5] = static_cast<uint8_t>((d.dump_ms & 31) | (d.overlay_wipe << 5) | (d.saturated << 6) | (d.restart << 7));
  bytes[6] = static_cast<uint8_t>((d.cmd_seq & 15) | ((d.ms_in_code & 15) << 4));
  bytes[7] = static_cast<uint8_t>((state & 15) | (overlay_bit << 4));
  put64(bytes, 8, d.sample);
  put32(bytes, 16, d.period_count);
  put16(bytes, 20, d.overlay_index & 0x7FFu);
  put32(bytes, 24, static_cast<uint32_t>(d.carr_freq));
  put32(bytes, 28, d.code_freq);
  const Settings &s = d.settings;
  bytes[32] = static_cast<uint8_t>((s.pilot_sel & 3) | (s.b6_blank << 2) | (s.b6_invert << 3) | ((s.code_ms & 15) << 4));
  bytes[33] = s.tlp_mode;
  bytes[34] = s.coef_bank;
  put16(bytes, 36, static_cast<uint16_t>(s.rho));
  put16(bytes, 38, static_cast<uint16_t>(s.beta));
  for (int t = 0; t < kNumTaps; ++t) {
    put32(bytes, 40 + 8 * static_cast<size_t>(t), static_cast<uint32_t>(d.acc[t].i));
    put32(bytes, 44 + 8 * static_cast<size_t>(t), static_cast<uint32_t>(d.acc[t].q));
  }
  return bytes;
}

std::vector<uint8_t> format_event(int input, const EventStamp &stamp) {
  std::vector<uint8_t> bytes = header(kKindEvent, kEventUnits);
  bytes[4] = static_cast<uint8_t>(input);
  bytes[5] = static_cast<uint8_t>((stamp.cycle & 15) | (stamp.valid ? 16 : 0));
  put16(bytes, 6, stamp.count);
  put64(bytes, 8, stamp.sample);
  return bytes;
}

// State

void RecModel::reset() {
  rings_.fill(RingState{});
  for (auto &queue : offered_) queue.clear();
  rec_ctrl_ = 0;
  dump_rec_ = 0;
  source_drops_ = 0;
  emitted_.clear();
  writes_held_ = false;
  buffer_blocked_ = false;
  buffer_fill_ = 0;
  buffer_waiting_.clear();
  marks_waiting_.clear();
  mark_waiting_.fill(false);
  pps_enable_ = false;
  pps_phase_ = 0;
  pps_next_ = 0;
  pps_period_ = 0;
  pps_width_ = 0;
  pulses_.clear();
  pps_status_ = 0;
  pps_invalid_ = 0;
  pps_invalid_captured_ = 0;
  pps_pending_.clear();
  strobe_times_.clear();
  next_strobe_timed_ = false;
  event_ctrl_ = 0;
  stamps_.fill(EventStamp{});
  captured_.fill(EventStamp{});
  counts_.fill(0);
  held_.clear();
}

uint32_t RecModel::fill(int n) const {
  const RingState &r = rings_[n & 1];
  if (r.size == 0) return 0;
  return (r.write + r.size - r.read) % r.size;
}

void RecModel::acq_record(std::vector<uint8_t> bytes, uint64_t snapshot_date, uint8_t channel) {
  RingRecord record;
  record.kind = kKindAcq;
  record.sample = snapshot_date;
  record.source = channel;
  record.bytes = std::move(bytes);
  offer(0, std::move(record), kAcqUnits);
}

// Rings

void RecModel::offer(int n, RingRecord record, uint32_t units) {
  RingState &r = rings_[n];
  record.ring = n;
  record.seq = r.seq++;
  record.bytes[2] = static_cast<uint8_t>(record.seq);
  record.bytes[3] = static_cast<uint8_t>(record.seq >> 8);

  const uint32_t used = r.size ? (r.next + r.size - r.read) % r.size : 0;
  if (!r.enable || r.size == 0 || units > r.size - 1 - used) {
    record.dropped = true;
    if (r.drops != 0xFFFFFFFF) ++r.drops;
    *irq_ |= kIrqRecordDrop;
  } else {
    record.unit = r.next;
    r.next = (r.next + units) % r.size;
    r.write_next.push_back(r.next);
    ++r.in_flight;
  }
  offered_[n].push_back(std::move(record));
}

void RecModel::record_done(int n, bool okay) {
  RingState &r = rings_[n & 1];
  if (r.in_flight > 0) --r.in_flight;
  uint32_t after = r.write;
  if (!r.write_next.empty()) {
    after = r.write_next.front();
    r.write_next.pop_front();
  }
  if (okay && !r.stopped) r.write = after;
}

void RecModel::ring_error(int n) {
  RingState &r = rings_[n & 1];
  r.enable = false;
  r.error = true;
  r.stopped = true;
  *irq_ |= kIrqRingError;
}

bool RecModel::write_ring(int n, uint32_t offset, uint32_t data) {
  RingState &r = rings_[n];
  const bool busy = r.in_flight > 0;
  switch (offset) {
    case kRingBaseLo:
    case kRingBaseHi:
    case kRingSize:
      if (r.enable || busy) return false;
      if (offset == kRingSize) {
        if (data < 2 || data > kMaxRingSize) return false;
        r.size = data;
      } else if (offset == kRingBaseLo) {
        r.base = (r.base & 0xFF00000000ull) | (data & 0xFFFFFFC0u);
      } else {
        r.base = (r.base & 0xFFFFFFFFull) | (static_cast<uint64_t>(data & 0xFF) << 32);
      }
      r.write = r.read = r.next = 0;
      r.write_next.clear();
      return true;
    case kRingRead:
      if (data >= r.size) return false;
      r.read = data;
      return true;
    case kRingThreshold:
      r.threshold = data & kPointerMask;
      return true;
    case kRingCtrl:
      if (!(data & 1)) {
        r.enable = false;
        return true;
      }
      if (r.enable) return true;
      if (busy || r.size == 0) return false;
      r.enable = true;
      r.error = false;
      r.stopped = false;
      r.next = r.write;
      r.write_next.clear();
      return true;
    case kRingDrops:
      r.drops = 0;
      return true;
    case kRingWrite:
    case kRingStatus:
      return true;
    default:
      return false;
  }
}

bool RecModel::read_ring(int n, uint32_t offset, uint32_t &data) {
  const RingState &r = rings_[n];
  switch (offset) {
    case kRingBaseLo:
      data = static_cast<uint32_t>(r.base) & 0xFFFFFFC0u;
      return true;
    case kRingBaseHi:
      data = static_cast<uint32_t>(r.base >> 32) & 0xFF;
      return true;
    case kRingSize:
      data = r.size;
      return true;
    case kRingWrite:
      data = r.write;
      return true;
    case kRingRead:
      data = r.read;
      return true;
    case kRingThreshold:
      data = r.threshold;
      return true;
    case kRingCtrl:
      data = r.enable;
      return true;
    case kRingStatus:
      data = static_cast<uint32_t>(r.error) | (r.in_flight > 0 ? 2u : 0u);
      return true;
    case kRingDrops:
      data = r.drops;
      return true;
    default:
      return false;
  }
}

// Registers

bool RecModel::owns(uint32_t addr) {
  return (addr >= kRegPpsCtrl && addr <= kRegTimebaseEnd) || (addr >= kRingBlock && addr < kRingBlockEnd);
}

bool RecModel::write(uint32_t addr, uint32_t data) {
  if (addr >= kRingBlock && addr < kRecCtrl) {
    return write_ring(static_cast<int>((addr - kRingBlock) / kRingStride), (addr - kRingBlock) % kRingStride, data);
  }
  switch (addr) {
    case kRegPpsCtrl:
      pps_enable_ = data & 1;
      pps_phase_ = (data >> 4) & 15;
      return true;
    case kRegPpsNextLo:
      pps_next_ = (pps_next_ & 0xFFFFFFFF00000000ull) | data;
      return true;
    case kRegPpsNextHi:
      pps_next_ = (pps_next_ & 0xFFFFFFFFull) | (static_cast<uint64_t>(data) << 32);
      return true;
    case kRegPpsPeriod:
      pps_period_ = data;
      return true;
    case kRegPpsWidth:
      pps_width_ = data;
      return true;
    case kRegEventCtrl:
      event_ctrl_ = data & 3;
      return true;
    case kRegPpsStatus:
      pps_status_ &= ~(data & 3);
      return true;
    case kRegPpsInvalidLo:
    case kRegPpsInvalidHi:
      return true;
    case kRegEvent0:
    case kRegEvent0 + 4:
    case kRegEvent0 + 8:
    case kRegEvent1:
    case kRegEvent1 + 4:
    case kRegEvent1 + 8:
      return true;
    case kRecCtrl:
      rec_ctrl_ = data & 3;
      return true;
    case kDumpRecLo:
      dump_rec_ = (dump_rec_ & 0xFF00000000ull) | data;
      return true;
    case kDumpRecHi:
      dump_rec_ = (dump_rec_ & 0xFFFFFFFFull) | (static_cast<uint64_t>(data & 0xFF) << 32);
      return true;
    case kSourceDrops:
      source_drops_ = 0;
      return true;
    case kRecStatus:
      return true;
    default:
      return false;
  }
}

bool RecModel::read(uint32_t addr, uint32_t &data) {
  data = 0;
  if (addr >= kRingBlock && addr < kRecCtrl) {
    const bool okay = read_ring(static_cast<int>((addr - kRingBlock) / kRingStride), (addr - kRingBlock) % kRingStride, data);
    if (!okay) data = 0;
    return okay;
  }
  switch (addr) {
    case kRegPpsCtrl:
      data = static_cast<uint32_t>(pps_enable_) | (pps_phase_ << 4);
      return true;
    case kRegPpsNextLo:
      data = static_cast<uint32_t>(pps_next_);
      return true;
    case kRegPpsNextHi:
      data = static_cast<uint32_t>(pps_next_ >> 32);
      return true;
    case kRegPpsPeriod:
      data = pps_period_;
      return true;
    case kRegPpsWidth:
      data = pps_width_;
      return true;
    case kRegEventCtrl:
      data = event_ctrl_;
      return true;
    case kRegPpsStatus:
      data = pps_status_;
      return true;
    case kRegPpsInvalidLo:
      pps_invalid_captured_ = pps_invalid_;
      data = static_cast<uint32_t>(pps_invalid_);
      return true;
    case kRegPpsInvalidHi:
      data = static_cast<uint32_t>(pps_invalid_captured_ >> 32);
      return true;
    case kRegEvent0:
    case kRegEvent1: {
      const int input = addr == kRegEvent0 ? 0 : 1;
      captured_[input] = stamps_[input];
      data = static_cast<uint32_t>(stamps_[input].sample);
      return true;
    }
    case kRegEvent0 + 4:
    case kRegEvent1 + 4:
      data = static_cast<uint32_t>(captured_[addr == kRegEvent0 + 4 ? 0 : 1].sample >> 32);
      return true;
    case kRegEvent0 + 8:
    case kRegEvent1 + 8: {
      const EventStamp &s = captured_[addr == kRegEvent0 + 8 ? 0 : 1];
      data = (s.cycle & 15) | (s.valid ? 16u : 0u) | (static_cast<uint32_t>(s.count) << 16);
      return true;
    }
    case kRecCtrl:
      data = rec_ctrl_;
      return true;
    case kDumpRecLo:
      data = static_cast<uint32_t>(dump_rec_);
      return true;
    case kDumpRecHi:
      data = static_cast<uint32_t>(dump_rec_ >> 32) & 0xFF;
      return true;
    case kSourceDrops:
      data = source_drops_;
      return true;
    case kRecStatus:
      return true;
    default:
      return false;
  }
}

uint32_t RecModel::unpredictable(uint32_t addr, bool &response) const {
  response = false;
  if (addr >= kRingBlock && addr < kRecCtrl) {
    const int n = static_cast<int>((addr - kRingBlock) / kRingStride);
    const uint32_t offset = (addr - kRingBlock) % kRingStride;

    // Writes that depend on busy are left to the tests while records fly
    if (rings_[n].in_flight > 0 &&
        (offset == kRingBaseLo || offset == kRingBaseHi || offset == kRingSize || offset == kRingCtrl)) {
      response = true;
    }
    switch (offset) {
      case kRingWrite:
      case kRingDrops:
        return 0xFFFFFFFF;
      case kRingStatus:
        return 2;
      default:
        return 0;
    }
  }
  switch (addr) {
    case kSourceDrops:
      return 0xFFFFFFFF;
    case kRecStatus:
      return 1;
    default:
      return 0;
  }
}

// Timebase

bool RecModel::strobe(uint64_t n) {
  const uint64_t cycle = next_strobe_timed_         ? next_strobe_cycle_
                         : strobe_times_.empty()    ? 0
                                                    : strobe_times_.back().cycle + kPacerInterval;
  next_strobe_timed_ = false;
  strobe_times_.push_back(StrobeTime{n, cycle});
  if (strobe_times_.size() > 32) strobe_times_.pop_front();

  // Check the pulse of this sample against the run it was started in
  while (!pps_pending_.empty() && pps_pending_.front() <= n) {
    const uint64_t sample = pps_pending_.front();
    pps_pending_.pop_front();
    if (sample == n && !strobe_gap(n - kPpsLead, n)) continue;
    pps_status_ |= 1;
    pps_invalid_ = sample;
  }

  if (!pps_enable_) return false;
  const int64_t ahead = static_cast<int64_t>(pps_next_ - n - kPpsLead);
  if (ahead > 0) return false;
  bool started = false;
  if (ahead == 0) {
    pulses_.push_back(PpsPulse{pps_next_, pps_phase_, pps_width_ == 0 ? 1 : pps_width_, cycle});
    pps_pending_.push_back(pps_next_);
    started = true;
  } else {
    pps_status_ |= 2;
  }
  pps_next_ += pps_period_;
  if (pps_period_ == 0) pps_enable_ = false;
  return started;
}

// True unless every strobe from first to last was one pacer interval after
// the one before
bool RecModel::strobe_gap(uint64_t first, uint64_t last) const {
  if (first > last) return true;
  uint64_t expected = 0;
  bool found = false;
  for (const StrobeTime &t : strobe_times_) {
    if (t.index < first || t.index > last) continue;
    if (found && t.cycle != expected) return true;
    if (!found && t.index != first) return true;
    found = true;
    expected = t.cycle + kPacerInterval;
  }
  return !found;
}

void RecModel::mark(int input, uint64_t cycle) {
  input &= 1;
  if (!((event_ctrl_ >> input) & 1)) return;
  held_.emplace_back(input, cycle);
}

void RecModel::publish_marks(uint64_t now) {
  while (!held_.empty() && held_.front().second + kPortLatency + 1 <= now) {
    const auto [input, c] = held_.front();
    held_.pop_front();

    // Stamp against the last strobe in or before c + L
    const uint64_t at = c + kPortLatency;
    EventStamp &s = stamps_[input];
    s.sample = 0;
    s.cycle = 15;
    for (auto t = strobe_times_.rbegin(); t != strobe_times_.rend(); ++t) {
      if (t->cycle > at) continue;
      s.sample = t->index;
      s.cycle = static_cast<uint32_t>(std::min<uint64_t>(15, at - t->cycle));
      break;
    }
    s.valid = !strobe_times_.empty() && s.cycle < kPacerInterval;
    s.count = ++counts_[input];
    marks_.push_back(MarkSeen{input, c, s});
    *irq_ |= kIrqEventMark;
    if (!event_enabled()) continue;

    RingRecord record;
    record.kind = kKindEvent;
    record.sample = s.sample;
    record.source = static_cast<uint8_t>(input);
    record.bytes = format_event(input, s);
    offer_event(input, std::move(record));
  }
}

void RecModel::offer_event(int input, RingRecord record) {
  if (!writes_held_) {
    offer(0, std::move(record), kEventUnits);
    return;
  }

  // Block the writer with the first record of the hold
  if (!buffer_blocked_) {
    offer(0, std::move(record), kEventUnits);
    if (!offered_[0].back().dropped) buffer_blocked_ = true;
    return;
  }

  // Lose a mark behind the waiting one of its input
  if (mark_waiting_[input]) {
    if ((source_drops_ >> 16) != 0xFFFF) source_drops_ += 1u << 16;
    *irq_ |= kIrqRecordDrop;
    return;
  }
  mark_waiting_[input] = true;
  marks_waiting_.push_back(std::move(record));
}

// Sources

void RecModel::meas_record(uint64_t epoch, const MeasRecord *latches, int channels) {
  RingRecord record;
  record.kind = kKindMeas;
  record.sample = epoch;
  record.bytes = format_meas(epoch, latches, channels);
  offer(0, std::move(record), kMeasUnits);
}

void RecModel::dump_record(const DumpRecord &dump, uint8_t state, bool overlay_bit) {
  RingRecord record;
  record.kind = kKindDump;
  record.sample = dump.sample;
  record.source = dump.channel;
  record.bytes = format_dump(dump, state, overlay_bit);
  emitted_.push_back(std::move(record));
  if (emitted_.size() > 4096) emitted_.pop_front();
}

void RecModel::dump_passed(int channel, uint64_t sample) {
  for (auto it = emitted_.begin(); it != emitted_.end(); ++it) {
    if (it->source != channel || it->sample != sample) continue;
    RingRecord record = std::move(*it);
    emitted_.erase(it);
    if (!dump_enabled(channel)) return;
    if (!writes_held_) {
      offer(1, std::move(record), kDumpUnits);
      return;
    }

    // Lose the record at a full buffer
    if (buffer_fill_ >= kDumpBufferRecords) {
      if ((source_drops_ & kDumpDropMask) != kDumpDropMask) ++source_drops_;
      *irq_ |= kIrqRecordDrop;
      return;
    }

    // Wait behind a reserved record, or offer at once
    if (buffer_blocked_) {
      buffer_waiting_.push_back(std::move(record));
      ++buffer_fill_;
      return;
    }
    offer(1, std::move(record), kDumpUnits);
    if (!offered_[1].back().dropped) {
      buffer_blocked_ = true;
      buffer_fill_ = 1;
    }
    return;
  }
}

void RecModel::hold_writes(bool held) {
  writes_held_ = held;
  if (held) return;
  while (!marks_waiting_.empty()) {
    offer(0, std::move(marks_waiting_.front()), kEventUnits);
    marks_waiting_.pop_front();
  }
  mark_waiting_.fill(false);
  while (!buffer_waiting_.empty()) {
    offer(1, std::move(buffer_waiting_.front()), kDumpUnits);
    buffer_waiting_.pop_front();
  }
  buffer_blocked_ = false;
  buffer_fill_ = 0;
}

}  // namespace cg
