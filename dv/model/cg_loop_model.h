// Loop chain model

#pragma once

#include <array>
#include <cstdint>
#include <deque>

#include "cg_model.h"
#include "cg_tlp_model.h"

namespace cg {

constexpr uint32_t kLockBase = 0x00400;
constexpr uint32_t kCtrlBase = 0x40000;
constexpr int kReacqSteps = 8;

// Register offsets of the common block and of a channel's block
enum LoopRegister : uint32_t {
  kRegLockCfg = 0x00,
  kRegLockPli = 0x04,
  kRegCtrlPull = 0x00,
  kRegCtrlSync = 0x04,
  kRegCtrlTrack = 0x08,
  kRegCtrlReacq = 0x0C,
  kRegCtrlReacqStep = 0x10,
};

inline uint32_t ctrl_address(int channel, uint32_t offset) {
  return kCtrlBase + 0x1000 * (channel / kNumSlots) + 0x100 * (channel % kNumSlots) + offset;
}

// Lock estimator settings, common to every channel (cg_lock_cfg_t)
struct LockConfig {
  uint8_t cn0_dumps = 0;
  uint8_t pli_shift = 0;
  int16_t pli_thresh = 0;
  uint8_t cn0_thresh = 0;
};

// Result of the lock estimators for one dump (cg_lock_result_t)
struct LockResult {
  TlpResult tlp;
  LoopInfo info;
  uint8_t lock = 0;
  bool cn0_valid = false;
  uint8_t cn0 = 0;
  int16_t pli = 0;
  bool operator==(const LockResult &) const = default;
};

struct LockState {
  int64_t wide = 0;
  int64_t sum_i = 0;
  int64_t sum_q = 0;
  int count = 0;
  int32_t pli = 0;
  uint8_t cn0 = 0;
  uint8_t dump_ms = 0;
};

namespace lock {

int16_t pli_instant(int64_t i, int64_t q);
uint8_t cn0_from_ratio(int64_t numerator, int64_t denominator, int dump_ms);

}  // namespace lock

class LockModel {
 public:
  void reset();
  LockResult process(const TlpResult &tlp, const LoopInfo &info, const LockConfig &cfg);
  const LockState &state(int channel) const { return state_[channel]; }

 private:
  std::array<LockState, kNumChannels> state_{};
};

// Per-channel controller settings written by the host
struct ReacqStep {
  int8_t code_step = 0;
  int32_t doppler = 0;  // carrier word offset
};

struct CtrlConfig {
  uint8_t pull_lock_dumps = 0;
  uint16_t pull_max_dumps = 0;
  bool overlay_known = false;
  uint8_t sync_periods = 0;
  uint8_t track_dump_ms = 0;
  uint8_t bump_thresh = 0;
  uint8_t loss_dumps = 0;
  uint8_t reacq_dwell = 0;
  uint8_t reacq_count = 0;
  std::array<ReacqStep, kReacqSteps> reacq{};
};

// Controller counters of one channel
struct CtrlState {
  uint16_t dumps = 0;
  uint8_t lock_run = 0;
  uint8_t loss_run = 0;
  uint8_t periods = 0;
  uint8_t agree = 0;
  uint32_t signs = 0;
  uint32_t bits = 0;
  uint8_t bump_early = 0;
  uint8_t bump_late = 0;
  uint8_t reacq_index = 0;
  uint8_t reacq_dumps = 0;
  bool last_on_epoch = false;
  int32_t good_carr = 0;
  uint32_t good_code = 0;
};

// Decision of the controller beside the update, for the twin and the tests
struct CtrlDecision {
  bool update = false;
  bool half_cycle = false;
  bool frozen = false;
  bool state_change = false;
  bool lost = false;
};

class CtrlModel {
 public:
  void reset();
  bool write(uint32_t addr, uint32_t data);
  bool read(uint32_t addr, uint32_t &data) const;
  static bool decodes(uint32_t addr);

  CtrlDecision process(const LockResult &lock, UpdateRecord &update);

  LockConfig &lock_config() { return lock_cfg_; }
  CtrlConfig &config(int channel) { return cfg_[channel]; }
  const CtrlState &state(int channel) const { return state_[channel]; }

 private:
  LockConfig lock_cfg_;
  std::array<CtrlConfig, kNumChannels> cfg_{};
  std::array<CtrlState, kNumChannels> state_{};
};

// One dump through the chain, kept for the harness and the twin
struct LoopTrace {
  DumpRecord dump;
  TlpResult tlp;
  LockResult lock;
  CtrlDecision decision;
  UpdateRecord update;
};

// TLP, lock estimators and controller in the order of cg_top
class LoopModel : public LoopHook {
 public:
  LoopModel() = default;

  // With the loops disabled the model answers the loop blocks as reserved
  // and never posts an update
  void set_enabled(bool enabled) { enabled_ = enabled; }
  bool enabled() const { return enabled_; }

  bool decodes(uint32_t addr) const override;
  bool write(uint32_t addr, uint32_t data) override;
  bool read(uint32_t addr, uint32_t &data) override;
  void reset() override;
  bool process(const DumpRecord &dump, UpdateRecord &update, uint32_t &irq) override;

  TlpModel &tlp() { return tlp_; }
  LockModel &lock() { return lock_; }
  CtrlModel &ctrl() { return ctrl_; }

  // Every dump through the chain, oldest first; the caller pops them
  std::deque<LoopTrace> &trace() { return trace_; }
  void keep_trace(bool keep) { keep_trace_ = keep; }

 private:
  bool enabled_ = true;
  bool keep_trace_ = true;
  TlpModel tlp_;
  LockModel lock_;
  CtrlModel ctrl_;
  std::deque<LoopTrace> trace_;
};

}  // namespace cg
