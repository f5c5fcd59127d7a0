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

// Registers of the common block (offsets from 0x00000) and of a channel's block
enum LoopRegister : uint32_t {
  kRegLockCfg = 0x400,
  kRegPliThresh = 0x404,
  kRegPullCfg = 0x408,
  kRegOverlayCfg = 0x40C,
  kRegTrackCfg = 0x410,
  kRegReacqCfg = 0x414,
  kRegStateChangeLo = 0x420,
  kRegStateChangeHi = 0x424,
  kRegChannelLostLo = 0x428,
  kRegChannelLostHi = 0x42C,
  kRegReacqPat = 0x440,
  kRegCtrlCfg = 0x00,
  kRegCtrlState = 0x10,
  kRegLockStatus = 0x14,
  kRegCtrlCounts = 0x18,
  kRegBumpStatus = 0x1C,
  kRegOverlayStatus = 0x20,
  kRegOverlayCollect = 0x24,
  kRegOverlaySigns = 0x28,
  kRegOverlayBits = 0x2C,
  kRegReacqStatus = 0x30,
  kRegStateEntries = 0x34,
  kRegGoodCarr = 0x38,
  kRegGoodCode = 0x3C,
};

inline uint32_t ctrl_address(int channel, uint32_t offset) {
  return kCtrlBase + 0x1000 * (channel / kNumSlots) + 0x100 * (channel % kNumSlots) + offset;
}

// Lock estimator settings (cg_lock_cfg_t); the offsets come from each channel's CTRL_CFG
struct LockConfig {
  uint8_t cn0_ms = 20;
  uint8_t pli_shift = 4;
  int16_t pli_thresh = 0x4000;
  uint8_t cn0_thresh = 30;
  std::array<uint8_t, kNumChannels> cn0_offset{};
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
  int64_t sum_i = 0;
  int64_t sum_q = 0;
  unsigned __int128 block_wbp = 0;
  int block_count = 0;
  __int128 acc_n = 0;
  __int128 acc_d = 0;
  int elapsed_ms = 0;
  int window_ms = 0;
  int32_t pli = 0;
  uint8_t cn0 = 0;
};

namespace lock {

int32_t pli_instant(int64_t y_i, int64_t y_q, bool signed_phase);
int32_t pli_filter(int32_t pli, int32_t instant, int dump_ms, int shift);
uint8_t ratio_db(unsigned __int128 n, unsigned __int128 d, int window_ms, int offset);
int log_table(int j);
int offset_table(int m);

}  // namespace lock

class LockModel {
 public:
  void reset();
  LockResult process(const TlpResult &tlp, const LoopInfo &info, const LockConfig &cfg);
  const LockState &state(int channel) const { return state_[channel]; }

 private:
  std::array<LockState, kNumChannels> state_{};
};

// Controller settings common to every channel
struct ReacqEntry {
  int8_t step = 0;
  int32_t offset = 0;  // 24 bits, signed
};

struct CtrlConfig {
  uint8_t pull_qual = 50;
  uint16_t pull_timeout = 2000;
  uint8_t ovl_confirm = 8;
  uint8_t ovl_errors = 2;
  uint8_t loss_ms = 40;
  uint8_t bump_thresh = 8;
  uint8_t reacq_len = 4;
  uint8_t reacq_dwell = 50;
  std::array<ReacqEntry, kReacqSteps> pattern{};
};

// Per-channel settings
struct ChannelConfig {
  uint8_t track_ms = 4;
  bool overlay_search = false;
  uint8_t cn0_offset = 0;
};

// Controller state of one channel
struct CtrlState {
  uint16_t pull_count = 0;
  uint8_t qual = 0;
  uint8_t loss = 0;
  uint8_t early = 0;
  uint8_t late = 0;
  uint8_t ovl_count = 0;
  uint8_t ovl_agree = 0;
  uint32_t ovl_signs = 0;
  uint32_t ovl_bits = 0;
  uint8_t next_entry = 0;
  uint8_t dwell = 0;
  int32_t good_carr = 0;
  uint32_t good_code = 0;
  uint8_t last_state = 0;
  uint32_t overlay_status = 0;
  uint8_t lock_entries = 0;
  uint8_t reacq_entries = 0;
  uint8_t ovl_fails = 0;
  uint8_t recoveries = 0;
  uint8_t early_jumps = 0;
  uint8_t late_jumps = 0;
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

  const LockConfig &lock_config() const { return lock_cfg_; }
  const CtrlConfig &config() const { return cfg_; }
  const ChannelConfig &channel_config(int channel) const { return channel_cfg_[channel]; }
  const CtrlState &state(int channel) const { return state_[channel]; }

 private:
  void enter_reacquisition(CtrlState &st, UpdateRecord &u, uint8_t &next, CtrlDecision &d);
  void start_entry(CtrlState &st, UpdateRecord &u, uint8_t &next, CtrlDecision &d);

  LockConfig lock_cfg_;
  CtrlConfig cfg_;
  std::array<ChannelConfig, kNumChannels> channel_cfg_{};
  std::array<CtrlState, kNumChannels> state_{};
  std::array<uint32_t, kNumChannels> lock_status_{};
  uint64_t state_change_ = 0;
  uint64_t channel_lost_ = 0;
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

  // A testbench that posts each update to the model when the design
  // delivers it turns the model's own posting off
  void set_post_updates(bool post) { post_updates_ = post; }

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
  bool post_updates_ = true;
  bool keep_trace_ = true;
  TlpModel tlp_;
  LockModel lock_;
  CtrlModel ctrl_;
  std::deque<LoopTrace> trace_;
};

}  // namespace cg
