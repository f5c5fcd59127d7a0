// Record ring checker

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <vector>

#include "axi_mem.h"
#include "cg_model_rec.h"
#include "harness.h"

namespace tb {

// Rebuilds every record from the bursts the memory answered and compares
// it byte for byte with the records the model offered to the same ring
class RecordChecker {
 public:
  explicit RecordChecker(Harness &h);
  ~RecordChecker();

  // Program a ring and enable it; false if a write was refused
  bool setup_ring(int ring, uint64_t base, uint32_t size, uint32_t threshold = 0);

  // Mirror of a ring the test programmed itself, and a core reset
  void mirror_ring(int ring, uint64_t base, uint32_t size);
  void core_reset();

  // The test enabled a stopped ring again; writing resumes at WRITE
  void restarted(int ring);

  // Tolerances for runs where memory timing decides drops
  bool exact_seq = true;         // sequence numbers equal the model's
  bool allow_source_skips = false;  // dumps or marks lost before the ring

  // Match the records rebuilt so far with the model; true when nothing waits
  bool poll();

  // Run until every record the model offered and reserved is written
  void drain(uint64_t max_cycles);

  // Move READ of a ring up to the last record written, as software does
  void consume(int ring);

  // WRITE read back at a quiet moment must equal the records written
  void check_pointer(int ring);

  // Post a WRITE read during traffic; judged once later records are known
  void watch_pointer(int ring);
  void judge_watches();
  uint64_t watches_judged() const { return watches_judged_; }

  uint32_t expected_write(int ring) const { return rings_[ring].write; }
  uint64_t written(int ring) const { return rings_[ring].written; }
  uint64_t failed(int ring) const { return rings_[ring].failed; }
  uint64_t seq_gaps(int ring) const { return rings_[ring].gaps; }
  uint64_t skipped(int ring) const { return rings_[ring].skipped; }
  uint64_t dropped_by_model(int ring) const { return rings_[ring].model_drops; }

  // Print what each ring received, by record kind
  void summary();

 private:
  struct Rebuilt {
    int ring = 0;
    uint32_t unit = 0;
    uint32_t units = 0;
    std::vector<uint8_t> bytes;
    bool okay = true;
    uint64_t done_cycle = 0;
  };

  struct Ring {
    uint64_t base = 0;
    uint32_t size = 0;
    uint32_t next = 0;   // unit where the next record must start on the wire
    uint32_t write = 0;  // WRITE after the records written
    uint32_t consumed_to = 0;
    bool stopped = false;
    bool open = false;
    Rebuilt building;
    std::deque<Rebuilt> waiting;
    std::deque<std::pair<uint64_t, uint32_t>> history;  // WRITE after each record, by cycle
    std::deque<std::pair<uint64_t, uint32_t>> moves;    // the same, kept for the watches
    uint32_t moves_base = 0;
    bool have_seq = false;
    uint16_t last_seq = 0;
    uint64_t written = 0, failed = 0, gaps = 0, skipped = 0, model_drops = 0;
  };

  void on_burst(const AxiBurst &burst);
  int ring_of(uint64_t addr) const;
  bool match(Rebuilt &record);
  void compare(const Rebuilt &record, const cg::RingRecord &expected);

  Harness &h_;
  std::array<Ring, cg::kNumRings> rings_;
  struct StreamDump {
    uint8_t channel;
    uint64_t sample;
    uint8_t loop_byte;  // state and overlay bit as the record packs them
  };
  std::deque<StreamDump> probe_;
  std::array<std::array<uint64_t, 5>, cg::kNumRings> kinds_{};
  std::deque<std::pair<int, AccessPtr>> watches_;
  uint64_t watches_judged_ = 0;
  uint64_t last_burst_cycle_ = 0;
};

}  // namespace tb
