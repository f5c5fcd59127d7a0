// Engine unit testbench harness

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <utility>
#include <vector>

#include "cg_model.h"

class VerilatedContext;
class Vtb_engine;

namespace engine_tb {

constexpr int kEngine = 1;
constexpr int kSlots = cg::kNumSlots;
constexpr int kFirstChannel = kEngine * kSlots;
constexpr uint32_t kUpdateDelay = cg::kUpdateDelay;

// Channel register offsets
enum ChannelReg : uint32_t {
  kSetReplica = 0x00,
  kSetMaskLo = 0x04,
  kSetMaskHi = 0x08,
  kSetTaps = 0x0C,
  kSetTaps6 = 0x10,
  kSetWeights = 0x14,
  kSetTlp = 0x18,
  kSetCommit = 0x1C,
  kCmdApply = 0x20,
  kCmdCarrFreq = 0x24,
  kCmdCodeFreq = 0x28,
  kCmdCarrPhase = 0x2C,
  kCmdCodeFrac = 0x30,
  kCmdCodePos = 0x34,
  kCmdCodeStep = 0x38,
  kCmdOverlay = 0x3C,
  kCmdPeriod = 0x40,
  kCmdDump = 0x44,
  kCmdIssue = 0x48,
  kChStatus = 0x50,
  kChFlags = 0x54,
  kChCarrFreq = 0x58,
  kChCodeFreq = 0x5C,
  kMeasPeriod = 0x60,
  kMeasChip = 0x64,
  kMeasCodeFrac = 0x68,
  kMeasCycles = 0x6C,
  kMeasCarrFrac = 0x70,
  kMeasState = 0x74,
  kActReplica = 0x80,
};

// Code memory offsets
constexpr uint32_t kPilotBase = 0x000;
constexpr uint32_t kDataBase = 0x800;
constexpr uint32_t kOverlayBase = 0xE00;

// Timebase registers, written to the model only
constexpr uint32_t kEpochPeriod = 0x108;
constexpr uint32_t kEpochNextLo = 0x10C;
constexpr uint32_t kEpochNextHi = 0x110;
constexpr uint32_t kEpochCtrl = 0x114;
constexpr uint32_t kMeasStatus = 0x118;
constexpr uint32_t kMeasRelease = 0x11C;

using cg::kFlagDumpOverrun;
using cg::kFlagLateUpdate;
using cg::kFlagUpdateDiscard;
using cg::kFlagUpdateOverrun;
using cg::kCmdHandoff;
using cg::kCmdNco;
using cg::kCmdStop;

inline uint32_t channel_base(int slot) { return 0x10000 + 0x1000 * kEngine + 0x100 * slot; }
inline uint32_t code_base(int slot) { return 0x80000 + 0x10000 * kEngine + 0x1000 * slot; }

// Parameters of one handoff command
struct Handoff {
  uint32_t apply = 0;
  int32_t carr_freq = 0;
  uint32_t code_freq = 0;
  uint32_t carr_phase = 0;
  uint32_t code_frac = 0;
  uint32_t chip_in_ms = 0;
  uint32_t ms_in_code = 0;
  uint32_t overlay = 0;
  uint32_t period = 0;
  uint32_t dump_ms = 1;
  bool overlay_wipe = false;
};

// Result of one register access on both sides
struct Access {
  bool error = false;
  uint32_t rdata = 0;
  bool model_error = false;
  uint32_t model_rdata = 0;
};

// One read on the acquisition port of the code memory
struct AcqRead {
  int slot = 0;
  int word = 0;
  uint32_t data = 0;
  uint64_t accepted = 0;
};

struct UpdateItem {
  cg::UpdateRecord record;
  uint64_t not_before = 0;
};

class Bench {
 public:
  Bench(const std::string &name, uint64_t seed, uint64_t max_cycles, int argc, char **argv);
  ~Bench();

  // Random source of the test
  std::mt19937_64 rng;
  uint32_t random(uint32_t lo, uint32_t hi);
  bool chance(double p);

  // Reset both sides
  void reset();
  void core_reset(int cycles);

  // Time
  uint64_t cycle() const { return cycle_; }
  uint64_t next_sample() const { return model_.next_sample(); }
  void step();
  void run_samples(uint64_t count);
  void run_until_sample(uint64_t sample);
  void run_cycles(uint64_t count);
  bool run_until(const std::function<bool()> &done, uint64_t limit_cycles, const char *what);

  // Register accesses, compared with the model unless told otherwise
  Access write(uint32_t addr, uint32_t data);
  Access read(uint32_t addr);
  Access expect_write(uint32_t addr, uint32_t data, bool error);
  void model_write(uint32_t addr, uint32_t data);
  uint32_t model_read(uint32_t addr);

  // Channel helpers
  void load_code(int slot, int code_ms, int overlay_len);
  void write_settings(int slot, const cg::Settings &settings, bool commit);
  void handoff(int slot, const Handoff &h);
  bool issue_nco(int slot, uint32_t apply, int32_t carr_freq, uint32_t code_freq, int32_t carr_step,
                 int8_t code_step, int dump_ms = -1, bool wipe = false);
  uint32_t channel_status(int slot);
  uint32_t channel_flags(int slot);

  // Loop updates
  void send_update(const cg::UpdateRecord &record, uint64_t not_before_cycle = 0);
  void wait_updates();
  size_t updates_queued() const { return updates_.size(); }

  // Acquisition read port; the source picks the next slot and word
  void set_acq_source(std::function<bool(int &, int &)> source) { acq_source_ = std::move(source); }
  void set_acq_valid_chance(double p) { acq_valid_chance_ = p; }
  void acq_read(int slot, int word) { acq_queue_.push_back({slot, word}); }
  bool acq_wait_idle(uint64_t limit_cycles);
  uint64_t acq_accepted() const { return acq_accepted_; }
  uint64_t acq_responses() const { return acq_responses_; }
  uint64_t acq_stalls() const { return acq_stalls_; }
  uint64_t acq_lost() const { return acq_lost_; }
  size_t acq_outstanding() const { return acq_outstanding_.size(); }

  // Code memory words as written through the host path
  bool code_word(int slot, int word, uint32_t &data) const;

  // Dump sink
  void set_dump_ready_chance(double p) { ready_chance_ = p; }
  void hold_dumps(bool hold) { hold_dumps_ = hold; }
  void on_dump(std::function<void(const cg::DumpRecord &)> callback) { dump_callback_ = std::move(callback); }
  uint64_t dumps_checked() const { return dumps_checked_; }
  uint64_t dumps_dropped() const { return dumps_dropped_; }
  uint64_t dumps_pending() const;
  void drain();

  // Strobe generator
  void set_stimulus(std::function<std::pair<int8_t, int8_t>(uint64_t)> source) { stimulus_ = std::move(source); }
  void set_strobe_gap(int lo, int hi) { gap_lo_ = lo; gap_hi_ = hi; }
  void pause_strobes(bool pause) { paused_ = pause; }

  // Dumps as the model emitted them, for test flow
  uint64_t model_dump_count(int slot) const { return model_dump_count_[slot]; }
  const cg::DumpRecord &last_model_dump(int slot) const { return last_model_dump_[slot]; }
  cg::DumpRecord wait_model_dump(int slot, uint64_t limit_samples);

  // Event pulses seen from the engine
  uint64_t late_events() const { return late_events_; }
  uint64_t overrun_events() const { return overrun_events_; }
  uint64_t dump_overrun_events() const { return dump_overrun_events_; }

  // Check the sticky event bits against the model and the harness
  void check_events();

  // Verdict
  void fail(const std::string &message);
  void note(const std::string &message);
  int errors() const { return errors_; }
  bool stopped() const { return stopped_; }
  void finish();
  cg::Model &model() { return model_; }

 private:
  struct BusOp {
    bool write = false;
    uint32_t addr = 0;
    uint32_t data = 0;
    bool quiet = false;
    bool compare = true;
    bool done = false;
    Access result;
  };

  void tick(bool edge_strobe);
  bool strobe_held() const;
  void drive_strobe();
  void drive_bus();
  void drive_update();
  void drive_acq();
  void accept_acq();
  void take_acq_response();
  void sample_dump();
  void complete_bus();
  void complete_update();
  void take_dump();
  void model_strobe_dumps();
  void compare_dump(const cg::DumpRecord &seen, const cg::DumpRecord &expected);
  static bool needs_quiet(uint32_t addr, bool write);
  void refresh_meas();
  Access run_access(bool write, uint32_t addr, uint32_t data, bool quiet, bool compare);

  std::string name_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_engine> top_;
  cg::Model model_;
  uint64_t cycle_ = 0;
  uint64_t max_cycles_;
  int errors_ = 0;
  bool stopped_ = false;

  // Strobe generator state
  uint64_t next_strobe_cycle_ = 0;
  uint64_t last_strobe_cycle_ = 0;
  int gap_lo_ = 10;
  int gap_hi_ = 14;
  uint64_t guard_until_ = 0;
  bool paused_ = false;
  std::function<std::pair<int8_t, int8_t>(uint64_t)> stimulus_;

  // Register bus driver state
  BusOp *bus_op_ = nullptr;
  bool bus_active_ = false;
  uint64_t bus_not_before_ = 0;

  // Update driver state
  std::deque<UpdateItem> updates_;
  bool update_active_ = false;
  bool update_quiet_ = false;

  // Acquisition driver state
  std::function<bool(int &, int &)> acq_source_;
  std::deque<std::pair<int, int>> acq_queue_;
  double acq_valid_chance_ = 0.5;
  bool acq_active_ = false;
  int acq_slot_ = 0;
  int acq_word_ = 0;
  uint64_t acq_since_ = 0;
  std::deque<AcqRead> acq_outstanding_;
  uint64_t acq_accepted_ = 0;
  uint64_t acq_responses_ = 0;
  uint64_t acq_stalls_ = 0;
  uint64_t acq_lost_ = 0;

  // Dump sink state
  double ready_chance_ = 0.75;
  bool hold_dumps_ = false;
  bool dump_ready_ = false;
  std::array<std::deque<cg::DumpRecord>, kSlots> expected_;
  std::array<bool, kSlots> held_{};
  std::array<uint64_t, kSlots> drop_strobe_cycle_{};
  uint64_t dumps_checked_ = 0;
  uint64_t dumps_dropped_ = 0;
  std::array<uint64_t, kSlots> model_dump_count_{};
  std::array<cg::DumpRecord, kSlots> last_model_dump_{};
  std::function<void(const cg::DumpRecord &)> dump_callback_;

  // Code memory words written since power-up; the rest hold no known value
  std::array<std::array<bool, 1024>, kSlots> code_written_{};
  std::array<std::array<uint32_t, 1024>, kSlots> code_data_{};

  // Event counters
  uint64_t late_events_ = 0;
  uint64_t overrun_events_ = 0;
  uint64_t dump_overrun_events_ = 0;

  // Progress
  uint64_t next_progress_sample_ = 0;
  int messages_ = 0;
};

// Format helpers
std::string hex(uint64_t value);

}  // namespace engine_tb
