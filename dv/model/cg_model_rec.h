// Record path model

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <vector>

namespace cg {

struct DumpRecord;
struct MeasRecord;

constexpr int kNumRings = 2;
constexpr uint32_t kUnitBytes = 64;
constexpr uint32_t kMaxRingSize = 1048575;

enum RecordKind : uint8_t {
  kKindMeas = 1,
  kKindDump = 2,
  kKindEvent = 3,
  kKindAcq = 4,
};

constexpr int kDumpBufferRecords = 40;
constexpr uint32_t kDumpDropMask = 0xFFFF;

constexpr uint32_t kMeasUnits = 16;
constexpr uint32_t kDumpUnits = 2;
constexpr uint32_t kEventUnits = 1;
constexpr uint32_t kAcqUnits = 1;

// Sticky bits of the record path and timebase, in IRQ_STATUS order
enum RecIrqBit : uint32_t {
  kIrqRing0Written = 1u << 9,
  kIrqRing1Written = 1u << 10,
  kIrqRing0Threshold = 1u << 11,
  kIrqRing1Threshold = 1u << 12,
  kIrqRingError = 1u << 13,
  kIrqRecordDrop = 1u << 14,
  kIrqEventMark = 1u << 15,
};

// A record offered to a ring, with its bytes as they must land in memory
struct RingRecord {
  int ring = 0;
  uint8_t kind = 0;
  uint16_t seq = 0;
  bool dropped = false;  // dropped by the ring: disabled, stopped or full
  uint32_t unit = 0;     // first unit, when reserved
  uint64_t sample = 0;   // epoch, dump or mark sample
  uint8_t source = 0;    // dump channel or event input
  std::vector<uint8_t> bytes;
};

// Sample time at the ADC port
constexpr uint64_t kPortLatency = 51;  // L, core cycles from the ADC port to the strobe
constexpr uint64_t kPpsLead = 6;       // D, strobes between the start and the pulse's sample
constexpr uint64_t kPpsExtra = 10 * kPpsLead - kPortLatency;  // E
constexpr uint64_t kPacerInterval = 10;

struct PpsPulse {
  uint64_t sample = 0;
  uint32_t phase = 0;
  uint32_t width = 0;  // core cycles, at least 1
  uint64_t start = 0;  // cycle of the strobe that started it
  uint64_t rise() const { return start + 1 + kPpsExtra + phase; }
};

struct EventStamp {
  uint64_t sample = 0;
  uint32_t cycle = 0;
  uint16_t count = 0;
  bool valid = false;
};

// A mark as published, with the cycle of its input edge
struct MarkSeen {
  int input = 0;
  uint64_t cycle = 0;
  EventStamp stamp;
};

struct RingState {
  uint64_t base = 0;
  uint32_t size = 0;
  uint32_t write = 0;
  uint32_t read = 0;
  uint32_t threshold = 0;
  bool enable = false;
  bool error = false;
  bool stopped = false;  // records reserved before the error never move WRITE
  uint32_t drops = 0;
  uint16_t seq = 0;
  uint32_t next = 0;      // unit after the last record reserved
  uint32_t in_flight = 0;  // records reserved and not yet answered
  std::deque<uint32_t> write_next;  // WRITE after each record in flight
};

// Record formats
std::vector<uint8_t> format_meas(uint64_t epoch, const MeasRecord *latches, int channels);
std::vector<uint8_t> format_dump(const DumpRecord &dump, uint8_t state, bool overlay_bit);
std::vector<uint8_t> format_event(int input, const EventStamp &stamp);

// Rings, record sources, PPS and event-mark registers. The model is not
// cycle timed, so record completions and error responses are reported to
// it by the testbench, in their order among the host accesses.
class RecModel {
 public:
  explicit RecModel(uint32_t *irq_status) : irq_(irq_status) { reset(); }

  void reset();

  // Registers of the ring block and of the PPS and event part of the timebase
  static bool owns(uint32_t addr);
  bool write(uint32_t addr, uint32_t data);
  bool read(uint32_t addr, uint32_t &data);

  // Bits of a register that depend on memory timing; response is set when
  // OKAY or SLVERR depends on it too
  uint32_t unpredictable(uint32_t addr, bool &response) const;

  // Timebase, once per strobe; true when a PPS pulse starts on it. The
  // cycle of the next strobe is given first when the caller knows it, and
  // is taken as one pacer interval after the last one otherwise.
  void time_strobe(uint64_t cycle) {
    next_strobe_cycle_ = cycle;
    next_strobe_timed_ = true;
  }
  bool strobe(uint64_t n);

  // A rising edge of an input in cycle c, given when the synchronizer shows
  // it; the mark is held and then stamped by publish_marks
  void mark(int input, uint64_t cycle);

  // Publish the held marks due in or before cycle now, after every strobe
  // up to now has been given
  void publish_marks(uint64_t now);
  bool marks_held() const { return !held_.empty(); }
  std::deque<MarkSeen> &marks() { return marks_; }

  // Sources
  bool meas_enabled() const { return (rec_ctrl_ & 1) != 0; }
  bool event_enabled() const { return (rec_ctrl_ & 2) != 0; }
  bool dump_enabled(int channel) const { return (dump_rec_ >> channel) & 1; }
  void meas_record(uint64_t epoch, const MeasRecord *latches, int channels);

  // A dump is copied when it passes the dump stream, which the testbench
  // reports, and DUMP_REC is read at that moment
  void dump_record(const DumpRecord &dump, uint8_t state, bool overlay_bit);
  void dump_passed(int channel, uint64_t sample);

  // Memory timing decides when a record leaves the dump buffer, so the
  // model fills the buffer only while the testbench holds every W beat off.
  // The hold must start while the buffer is empty and no record is being
  // written. The first record then blocks the writer, every later dump
  // waits in the buffer and each input keeps one waiting mark. On release
  // the waiting records are offered in order.
  void hold_writes(bool held);
  uint32_t dump_buffer_drops() const { return source_drops_ & kDumpDropMask; }
  int dump_buffer_fill() const { return buffer_fill_; }

  // The acquisition record of a finished search, offered to ring 0 by the
  // caller, which models the engine
  void acq_record(std::vector<uint8_t> bytes, uint64_t snapshot_date, uint8_t channel);

  // Outcomes on the memory port
  void record_done(int ring, bool okay);
  void ring_error(int ring);

  // Records offered so far, per ring, oldest first; the caller pops them
  std::deque<RingRecord> &offered(int ring) { return offered_[ring & 1]; }
  std::deque<PpsPulse> &pulses() { return pulses_; }

  const RingState &ring(int n) const { return rings_[n & 1]; }
  uint32_t fill(int n) const;
  const EventStamp &stamp(int input) const { return stamps_[input & 1]; }

 private:
  void offer(int ring, RingRecord record, uint32_t units);
  bool write_ring(int n, uint32_t offset, uint32_t data);
  bool read_ring(int n, uint32_t offset, uint32_t &data);

  uint32_t *irq_;
  std::array<RingState, kNumRings> rings_{};
  std::array<std::deque<RingRecord>, kNumRings> offered_;
  uint32_t rec_ctrl_ = 0;
  uint64_t dump_rec_ = 0;
  uint32_t source_drops_ = 0;
  std::deque<RingRecord> emitted_;  // dumps the slots emitted, not yet past the stream

  // Dump buffer while writes are held
  bool writes_held_ = false;
  bool buffer_blocked_ = false;  // a reserved record waits for its W beats
  int buffer_fill_ = 0;
  std::deque<RingRecord> buffer_waiting_;
  std::deque<RingRecord> marks_waiting_;
  std::array<bool, 2> mark_waiting_{};
  void offer_event(int input, RingRecord record);

  // PPS
  bool pps_enable_ = false;
  uint32_t pps_phase_ = 0;
  uint64_t pps_next_ = 0;
  uint32_t pps_period_ = 0;
  uint32_t pps_width_ = 0;
  std::deque<PpsPulse> pulses_;
  uint32_t pps_status_ = 0;
  uint64_t pps_invalid_ = 0;
  uint64_t pps_invalid_captured_ = 0;
  std::deque<uint64_t> pps_pending_;  // samples of started pulses not yet checked

  // Strobes since the core reset, newest last
  struct StrobeTime {
    uint64_t index = 0;
    uint64_t cycle = 0;
  };
  std::deque<StrobeTime> strobe_times_;
  uint64_t next_strobe_cycle_ = 0;
  bool next_strobe_timed_ = false;
  bool strobe_gap(uint64_t first, uint64_t last) const;

  // Event marks
  uint32_t event_ctrl_ = 0;
  std::array<EventStamp, 2> stamps_{};
  std::array<EventStamp, 2> captured_{};
  std::array<uint16_t, 2> counts_{};
  std::deque<std::pair<int, uint64_t>> held_;
  std::deque<MarkSeen> marks_;
};

}  // namespace cg
