// Loop chain model

#include "cg_loop_model.h"

#include <algorithm>
#include <cmath>

namespace cg {

namespace {

constexpr int kPliFraction = 15;
constexpr int32_t kQ15Max = 32767;
constexpr int32_t kQ15Min = -32768;
constexpr uint8_t kLockPhase = 1;
constexpr uint8_t kLockCode = 2;
constexpr int32_t kHalfCycle = INT32_MIN;

constexpr uint32_t kLockBlockEnd = kLockBase + 0x100;
constexpr uint32_t kRegPull = kRegCtrlPull;
constexpr uint32_t kRegSync = kRegCtrlSync;
constexpr uint32_t kRegTrack = kRegCtrlTrack;
constexpr uint32_t kRegReacq = kRegCtrlReacq;
constexpr uint32_t kRegReacqStep = kRegCtrlReacqStep;
constexpr uint32_t kRegReacqEnd = kRegReacqStep + 8 * kReacqSteps;
constexpr uint32_t kCtrlBlockEnd = kCtrlBase + 0x1000 * kNumEngines;

bool channel_of(uint32_t addr, int &channel, uint32_t &offset) {
  const uint32_t engine = (addr - kCtrlBase) >> 12;
  const uint32_t slot = (addr >> 8) & 0xF;
  if (slot >= kNumSlots) return false;
  channel = static_cast<int>(engine * kNumSlots + slot);
  offset = addr & 0xFF;
  return true;
}

int64_t power(int64_t i, int64_t q) { return i * i + q * q; }

}  // namespace

// Lock estimators

namespace lock {

int16_t pli_instant(int64_t i, int64_t q) {
  const int64_t den = power(i, q);
  if (den == 0) return 0;
  const int64_t num = i * i - q * q;
  const __int128 scaled = static_cast<__int128>(num) << kPliFraction;
  const int64_t quotient = static_cast<int64_t>(scaled / den);
  return static_cast<int16_t>(std::clamp<int64_t>(quotient, kQ15Min, kQ15Max));
}

uint8_t cn0_from_ratio(int64_t numerator, int64_t denominator, int dump_ms) {
  if (numerator <= 0 || denominator <= 0 || dump_ms <= 0) return 0;
  const double ratio = static_cast<double>(numerator) / static_cast<double>(denominator);
  const double value = 10.0 * std::log10(ratio) + 10.0 * std::log10(1000.0 / dump_ms);
  return static_cast<uint8_t>(std::clamp(std::lround(value), 0L, 255L));
}

}  // namespace lock

void LockModel::reset() { state_.fill(LockState{}); }

LockResult LockModel::process(const TlpResult &tlp, const LoopInfo &info, const LockConfig &cfg) {
  LockState &st = state_[tlp.channel % kNumChannels];
  if (tlp.restart) st = LockState{};

  // Restart the C/N0 sums when the dump period changes
  if (tlp.dump_ms != st.dump_ms) {
    st.wide = st.sum_i = st.sum_q = 0;
    st.count = 0;
    st.dump_ms = tlp.dump_ms;
  }

  // Scale the prompt back to the accumulator
  const int64_t i = static_cast<int64_t>(tlp.prompt_i) * (int64_t{1} << tlp.exponent);
  const int64_t q = static_cast<int64_t>(tlp.prompt_q) * (int64_t{1} << tlp.exponent);

  // Filter the phase lock indicator
  const int32_t instant = lock::pli_instant(i, q);
  st.pli += (instant - st.pli) >> cfg.pli_shift;

  // Sum the powers and compute C/N0 on the K-th dump. The overlay sign is
  // taken off a dump integrated without overlay wipe, or the narrowband sums
  // would cancel across code periods.
  LockResult r;
  const int64_t sign = (!tlp.overlay_wipe && info.overlay_bit) ? -1 : 1;
  st.wide += power(i, q);
  st.sum_i += sign * i;
  st.sum_q += sign * q;
  if (++st.count >= std::max<int>(cfg.cn0_dumps, 1)) {
    const __int128 narrow = static_cast<__int128>(st.sum_i) * st.sum_i + static_cast<__int128>(st.sum_q) * st.sum_q;
    const __int128 k = st.count;
    const __int128 num = narrow - st.wide;
    const __int128 den = k * st.wide - narrow;
    // Scale both terms into 64 bits; only their ratio matters
    __int128 n = num, d = den;
    while (n > INT64_MAX || n < -INT64_MAX || d > INT64_MAX || d < -INT64_MAX) {
      n >>= 1;
      d >>= 1;
    }
    st.cn0 = lock::cn0_from_ratio(static_cast<int64_t>(n), static_cast<int64_t>(d), tlp.dump_ms);
    st.wide = st.sum_i = st.sum_q = 0;
    st.count = 0;
    r.cn0_valid = true;
  }

  r.tlp = tlp;
  r.info = info;
  r.pli = static_cast<int16_t>(st.pli);
  r.cn0 = st.cn0;
  r.lock = static_cast<uint8_t>((st.pli > cfg.pli_thresh ? kLockPhase : 0) |
                                (st.cn0 >= cfg.cn0_thresh ? kLockCode : 0));
  return r;
}

// Channel controller registers

void CtrlModel::reset() {
  lock_cfg_ = LockConfig{};
  cfg_.fill(CtrlConfig{});
  state_.fill(CtrlState{});
}

bool CtrlModel::decodes(uint32_t addr) {
  return (addr >= kLockBase && addr < kLockBlockEnd) || (addr >= kCtrlBase && addr < kCtrlBlockEnd);
}

bool CtrlModel::write(uint32_t addr, uint32_t data) {
  if (addr & 3) return false;

  // Common lock estimator settings
  if (addr >= kLockBase && addr < kLockBlockEnd) {
    switch (addr - kLockBase) {
      case kRegLockCfg:
        lock_cfg_.cn0_dumps = static_cast<uint8_t>(data);
        lock_cfg_.pli_shift = static_cast<uint8_t>((data >> 8) & 15);
        lock_cfg_.cn0_thresh = static_cast<uint8_t>(data >> 16);
        return true;
      case kRegLockPli:
        lock_cfg_.pli_thresh = static_cast<int16_t>(data);
        return true;
      default:
        return false;
    }
  }

  // Per-channel controller settings
  int channel = 0;
  uint32_t offset = 0;
  if (!channel_of(addr, channel, offset)) return false;
  CtrlConfig &c = cfg_[channel];
  if (offset >= kRegReacqStep && offset < kRegReacqEnd) {
    ReacqStep &step = c.reacq[(offset - kRegReacqStep) / 8];
    if (((offset - kRegReacqStep) & 4) == 0) {
      step.code_step = static_cast<int8_t>(data);
    } else {
      step.doppler = static_cast<int32_t>(data);
    }
    return true;
  }
  switch (offset) {
    case kRegPull:
      c.pull_lock_dumps = static_cast<uint8_t>(data);
      c.pull_max_dumps = static_cast<uint16_t>(data >> 16);
      return true;
    case kRegSync:
      c.sync_periods = static_cast<uint8_t>(data);
      c.overlay_known = (data >> 8) & 1;
      c.track_dump_ms = static_cast<uint8_t>((data >> 16) & 31);
      return true;
    case kRegTrack:
      c.bump_thresh = static_cast<uint8_t>(data);
      c.loss_dumps = static_cast<uint8_t>(data >> 8);
      return true;
    case kRegReacq:
      c.reacq_dwell = static_cast<uint8_t>(data);
      c.reacq_count = static_cast<uint8_t>((data >> 8) & 15);
      return true;
    default:
      return false;
  }
}

bool CtrlModel::read(uint32_t addr, uint32_t &data) const {
  data = 0;
  if (addr & 3) return false;
  if (addr >= kLockBase && addr < kLockBlockEnd) {
    switch (addr - kLockBase) {
      case kRegLockCfg:
        data = lock_cfg_.cn0_dumps | (uint32_t{lock_cfg_.pli_shift} << 8) | (uint32_t{lock_cfg_.cn0_thresh} << 16);
        return true;
      case kRegLockPli:
        data = static_cast<uint16_t>(lock_cfg_.pli_thresh);
        return true;
      default:
        return false;
    }
  }
  int channel = 0;
  uint32_t offset = 0;
  if (!channel_of(addr, channel, offset)) return false;
  const CtrlConfig &c = cfg_[channel];
  if (offset >= kRegReacqStep && offset < kRegReacqEnd) {
    const ReacqStep &step = c.reacq[(offset - kRegReacqStep) / 8];
    data = ((offset - kRegReacqStep) & 4) == 0 ? static_cast<uint8_t>(step.code_step)
                                                : static_cast<uint32_t>(step.doppler);
    return true;
  }
  switch (offset) {
    case kRegPull:
      data = c.pull_lock_dumps | (uint32_t{c.pull_max_dumps} << 16);
      return true;
    case kRegSync:
      data = c.sync_periods | (uint32_t{c.overlay_known} << 8) | (uint32_t{c.track_dump_ms} << 16);
      return true;
    case kRegTrack:
      data = c.bump_thresh | (uint32_t{c.loss_dumps} << 8);
      return true;
    case kRegReacq:
      data = c.reacq_dwell | (uint32_t{c.reacq_count} << 8);
      return true;
    default:
      return false;
  }
}

// Channel controller

CtrlDecision CtrlModel::process(const LockResult &lock, UpdateRecord &u) {
  const TlpResult &t = lock.tlp;
  const LoopInfo &info = lock.info;
  const int channel = t.channel % kNumChannels;
  const CtrlConfig &c = cfg_[channel];
  CtrlState &st = state_[channel];
  CtrlDecision decision;

  if (t.restart) st = CtrlState{};
  const uint8_t state = info.state;
  if (state != kStateOverlaySync) st.last_on_epoch = info.ms_in_code == 0;
  if (state == kStateIdle || state == kStateWaiting || state == kStateLost || !t.closed_loop) return decision;

  // Start from the loop filters and the running integration
  u = UpdateRecord{};
  u.channel = t.channel;
  u.apply = static_cast<uint32_t>(t.sample + kUpdateDelay);
  u.cmd_seq = t.cmd_seq;
  u.carr_freq = t.carr_freq;
  u.code_freq = t.code_freq;
  u.carr_step = t.carr_step;
  u.dump_ms = t.dump_ms;
  u.overlay_wipe = t.overlay_wipe;
  u.state = state;
  u.lock = lock.lock;
  u.cn0 = lock.cn0;

  const bool locked = lock.lock == (kLockPhase | kLockCode);
  const bool negative = t.prompt_i < 0;
  uint8_t next = state;

  switch (state) {
    case kStatePullIn: {
      u.dump_ms = 1;
      st.lock_run = locked ? static_cast<uint8_t>(std::min(st.lock_run + 1, 255)) : 0;
      st.dumps = static_cast<uint16_t>(std::min(st.dumps + 1, 65535));
      if (st.lock_run >= std::max<uint8_t>(c.pull_lock_dumps, 1)) {
        u.dump_ms = info.code_ms;
        u.overlay_wipe = false;
        next = kStateOverlaySync;
      } else if (c.pull_max_dumps != 0 && st.dumps >= c.pull_max_dumps) {
        next = kStateReacquire;
      }
      break;
    }

    case kStateOverlaySync: {
      u.dump_ms = info.code_ms;
      u.overlay_wipe = false;

      // Use only dumps of one whole code period, which start and end on an epoch
      const bool whole = st.last_on_epoch && t.dump_ms == info.code_ms && info.ms_in_code == 0;
      st.last_on_epoch = info.ms_in_code == 0;
      if (!whole) break;
      const uint32_t bit = info.overlay_bit ? 1u : 0u;
      const uint32_t sign = negative ? 1u : 0u;
      st.signs = (st.signs << 1) | sign;
      st.bits = (st.bits << 1) | bit;
      st.agree = static_cast<uint8_t>(st.agree + (sign == bit ? 1 : 0));
      ++st.periods;

      bool found = false;
      bool inverted = false;
      uint16_t step = 0;
      if (c.overlay_known) {
        const int n = std::max<int>(c.sync_periods, 1);
        if (st.periods < n) break;
        if (st.agree == n) {
          found = true;
        } else if (st.agree * 8 <= n) {
          found = true;
          inverted = true;
        }
      } else {
        const int n = info.overlay_len;
        if (n > 32 || st.periods < n) break;
        const uint32_t full = n == 32 ? 0xFFFFFFFFu : ((1u << n) - 1);
        auto rotate = [&](uint32_t v, int r) {
          return r == 0 ? v : (((v << r) | (v >> (n - r))) & full);
        };
        for (int r = 0; r < n && !found; ++r) {
          const uint32_t candidate = rotate(st.bits & full, r);
          if ((st.signs & full) == candidate) {
            found = true;
            step = static_cast<uint16_t>(r);
          } else if (((st.signs ^ full) & full) == candidate) {
            found = inverted = true;
            step = static_cast<uint16_t>(r);
          }
        }
      }

      if (found) {
        st.good_carr = t.carr_freq;
        st.good_code = t.code_freq;
        u.overlay_step = step;
        if (inverted) u.carr_step = static_cast<int32_t>(static_cast<uint32_t>(u.carr_step) + 0x80000000u);
        decision.half_cycle = inverted;
        u.overlay_wipe = true;
        u.dump_ms = c.track_dump_ms != 0 ? c.track_dump_ms : info.code_ms;
        next = kStateLock;
      } else {
        next = kStatePullIn;
      }
      st.periods = st.agree = 0;
      st.signs = st.bits = 0;
      break;
    }

    case kStateLock: {
      u.dump_ms = c.track_dump_ms != 0 ? c.track_dump_ms : info.code_ms;
      u.overlay_wipe = true;

      // Bump-jump on the very early and very late taps
      const int64_t prompt = power(info.p_i, info.p_q);
      auto count = [&](uint8_t &counter, int64_t edge) {
        if (edge > prompt) {
          counter = static_cast<uint8_t>(std::min(counter + 1, 255));
        } else if (counter > 0) {
          --counter;
        }
      };
      count(st.bump_early, power(info.ve_i, info.ve_q));
      count(st.bump_late, power(info.vl_i, info.vl_q));
      const uint8_t thresh = std::max<uint8_t>(c.bump_thresh, 1);
      if (st.bump_early >= thresh) {
        u.code_step = info.off_ve;
        st.bump_early = st.bump_late = 0;
      } else if (st.bump_late >= thresh) {
        u.code_step = info.off_vl;
        st.bump_early = st.bump_late = 0;
      }

      // Keep the last good rates, leave on a run of lost lock
      if (lock.lock & kLockPhase) {
        st.good_carr = t.carr_freq;
        st.good_code = t.code_freq;
      }
      if (locked) {
        st.loss_run = 0;
      } else {
        st.loss_run = static_cast<uint8_t>(std::min(st.loss_run + 1, 255));
      }
      if (st.loss_run >= std::max<uint8_t>(c.loss_dumps, 1)) {
        next = kStateReacquire;
        u.dump_ms = 1;
        u.overlay_wipe = false;
        u.carr_freq = st.good_carr;
        u.code_freq = st.good_code;
        u.carr_step = 0;
        st.reacq_index = 0;
        st.reacq_dumps = 0;
        decision.frozen = true;
      }
      break;
    }

    case kStateReacquire: {
      u.dump_ms = 1;
      u.overlay_wipe = false;
      if (locked) {
        next = kStatePullIn;
        st.dumps = 0;
        st.lock_run = 0;
        break;
      }

      // Coast on the frozen words through the step pattern
      decision.frozen = true;
      u.carr_step = 0;
      if (++st.reacq_dumps >= std::max<uint8_t>(c.reacq_dwell, 1)) {
        st.reacq_dumps = 0;
        ++st.reacq_index;
        if (st.reacq_index >= c.reacq_count) {
          next = kStateLost;
          decision.lost = true;
        } else {
          u.code_step = c.reacq[st.reacq_index].code_step;
        }
      }
      const int index = std::min<int>(st.reacq_index, kReacqSteps - 1);
      u.carr_freq = static_cast<int32_t>(static_cast<uint32_t>(st.good_carr) +
                                         static_cast<uint32_t>(c.reacq[index].doppler));
      u.code_freq = st.good_code;
      break;
    }

    default:
      break;
  }

  if (next != state) {
    decision.state_change = true;
    if (next == kStatePullIn) {
      st.dumps = 0;
      st.lock_run = 0;
    }
  }
  u.state = next;
  decision.update = true;
  return decision;
}

// Chain

bool LoopModel::decodes(uint32_t addr) const {
  return (addr >= kCoefBase && addr < kCoefBase + 0x1000 * kNumEngines) || CtrlModel::decodes(addr);
}

bool LoopModel::write(uint32_t addr, uint32_t data) {
  if (!enabled_) return false;
  if (CtrlModel::decodes(addr)) return ctrl_.write(addr, data);
  return tlp_.write(addr, data);
}

bool LoopModel::read(uint32_t addr, uint32_t &data) {
  data = 0;
  if (!enabled_) return false;
  if (CtrlModel::decodes(addr)) return ctrl_.read(addr, data);
  return tlp_.read(addr, data);
}

void LoopModel::reset() {
  tlp_.reset();
  lock_.reset();
  ctrl_.reset();
  trace_.clear();
}

bool LoopModel::process(const DumpRecord &dump, UpdateRecord &update, uint32_t &irq) {
  if (!enabled_) return false;
  LoopTrace t;
  t.dump = dump;
  t.tlp = tlp_.process(dump);
  t.lock = lock_.process(t.tlp, loop_info(dump), ctrl_.lock_config());
  t.decision = ctrl_.process(t.lock, t.update);
  if (t.decision.state_change) irq |= kIrqStateChange;
  if (t.decision.lost) irq |= kIrqChannelLost;
  update = t.update;
  const bool produced = t.decision.update;
  if (keep_trace_) trace_.push_back(t);
  return produced;
}

}  // namespace cg
