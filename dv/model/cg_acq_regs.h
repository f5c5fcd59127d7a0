// Acquisition registers at the top level

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <optional>
#include <vector>

#include "cg_acq_search.h"
#include "cg_model.h"

namespace cg::acq {

constexpr uint32_t kRegBase = 0x00500;
constexpr uint32_t kRegEnd = 0x00578;
constexpr uint32_t kIrqAcqDone = 1u << 18;

// Register block of the acquisition engine as the top-level model answers
// it. A capture is taken from the front end's acquisition tap of the model's
// own strobes, and the search runs on the model once the capture is
// complete. The end of a search and the time the record writer takes the
// record depend on the design's timing, so the testbench reports them with
// finish() and settled(). Until finish() the status reads as before the
// result, and only busy is left open while the record waits. The capturing
// and held bits are also left open for a few strobes after the last
// snapshot sample, which the engine writes after its strobe.
class AcqRegs : public BlockHook {
 public:
  explicit AcqRegs(Model &model) : model_(model) { reset(); }

  bool decodes(uint32_t addr) const override;
  bool write(uint32_t addr, uint32_t data) override;
  bool read(uint32_t addr, uint32_t &data) override;
  void reset() override;
  void strobe(uint64_t n, int32_t tap_i, int32_t tap_q) override;
  uint32_t unpredictable(uint32_t addr, bool &response) const override;
  void sample_gap() override;

  // Operation accepted and not yet finished
  bool running() const { return running_; }
  bool capturing() const { return running_ && capture_ && !held_; }

  // The model's search of the capture is ready
  bool result_ready() const { return result_.has_value(); }

  // Write the result registers, raise ACQ_DONE and offer the acquisition
  // record to ring 0 when one was asked for; false when the model has no
  // result for the running search
  bool finish();

  // The record writer has taken or dropped the record, so busy is clear
  void settled() { record_pending_ = false; }

  // A snapshot that the testbench placed in the RAM, held as if captured
  void preload(const Snapshot &snapshot);

  // Settings, snapshot and result of the last accepted operation
  const SearchSettings &settings() const { return op_settings_; }
  const Snapshot &snapshot() const { return snapshot_; }
  const std::optional<SearchResult> &result() const { return result_; }
  uint64_t snapshot_date() const { return snap_date_; }
  bool record_requested() const { return op_record_; }

  struct Tap {
    int32_t i = 0;
    int32_t q = 0;
  };

 private:
  bool start();
  void complete_capture();
  uint32_t status() const;

  Model &model_;

  // Settings registers
  uint32_t ctrl_ = 0;
  uint32_t search_ = 0;
  uint32_t doppler_ = 0;
  uint32_t cfar_ = 0;
  uint32_t scale_ = 0;
  uint64_t blank_ = 0;
  uint32_t length_ = 0;
  uint64_t capture_start_ = 0;

  // Operation
  bool running_ = false;
  bool record_pending_ = false;
  bool capture_ = false;
  bool op_record_ = false;
  SearchSettings op_settings_;
  uint32_t op_scale_ = 0;
  uint32_t op_length_ = 0;
  std::vector<int8_t> code_;
  std::optional<SearchResult> result_;

  // Snapshot and results
  bool held_ = false;
  bool done_ = false;
  int capture_settle_ = 0;  // strobes left in which the capture end is open
  uint64_t snap_date_ = 0;
  uint32_t snap_length_ = 0;
  Snapshot snapshot_;
  ResultWords words_;

  // First sample after the latest gap, -1 when none since the core reset
  bool gap_pending_ = false;
  int64_t after_gap_ = -1;

  // Tap samples from the filter's history on
  int64_t last_strobe_ = -1;
  uint64_t tap_base_ = 0;
  std::deque<Tap> taps_;
};

}  // namespace cg::acq
