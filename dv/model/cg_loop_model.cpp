// Loop chain model

#include "cg_loop_model.h"

#include <algorithm>
#include <cmath>

namespace cg {

namespace {

constexpr int32_t kQ15Max = 32767;
constexpr uint8_t kLockPhase = 1;
constexpr uint8_t kLockCode = 2;
constexpr uint8_t kLockBoth = kLockPhase | kLockCode;
constexpr uint32_t kHalfCycle = 0x80000000u;
constexpr int kLog2Db = 3083;  // round(1024 * 10 log10(2))
constexpr int kOffsetStep = 32;  // CN0_OFFSET is in 1/32 dB
constexpr uint32_t kCommonEnd = 0x460;
constexpr uint32_t kCtrlBlockEnd = kCtrlBase + 0x1000 * kNumEngines;
constexpr uint32_t kLastChannelOffset = kRegGoodCode;

enum Outcome : uint32_t { kOutcomeSuccess = 1, kOutcomeFailure = 2 };

bool channel_of(uint32_t addr, int &channel, uint32_t &offset) {
  const uint32_t engine = (addr - kCtrlBase) >> 12;
  const uint32_t slot = (addr >> 8) & 0xF;
  if (slot >= kNumSlots) return false;
  channel = static_cast<int>(engine * kNumSlots + slot);
  offset = addr & 0xFF;
  return true;
}

int bit_length(unsigned __int128 v) {
  int n = 0;
  while (v != 0) {
    ++n;
    v >>= 1;
  }
  return n;
}

uint8_t saturate8(int v) { return static_cast<uint8_t>(std::min(v, 255)); }

struct Tables {
  std::array<int, 256> log{};
  std::array<int, 32> offset{};
  Tables() {
    for (int j = 0; j < 256; ++j) log[j] = static_cast<int>(std::lround(10240.0 * std::log10(1.0 + (2.0 * j + 1) / 512.0)));
    for (int m = 1; m <= 20; ++m) offset[m] = static_cast<int>(std::lround(10240.0 * std::log10(1000.0 / m)));
  }
};

const Tables &tables() {
  static const Tables t;
  return t;
}

// Dump period and overlay wipe that the controller stages for a state
void integration_of(uint8_t state, const LoopInfo &info, const ChannelConfig &c, UpdateRecord &u) {
  switch (state) {
    case kStateOverlaySync:
      u.dump_ms = info.code_ms;
      u.overlay_wipe = false;
      break;
    case kStateLock:
      u.dump_ms = c.track_ms;
      u.overlay_wipe = true;
      break;
    default:
      u.dump_ms = 1;
      u.overlay_wipe = false;
      break;
  }
}

}  // namespace

// Lock estimators

namespace lock {

int log_table(int j) { return tables().log[j & 255]; }
int offset_table(int m) { return tables().offset[m & 31]; }

int32_t pli_instant(int64_t y_i, int64_t y_q, bool signed_phase) {
  const int64_t p_i = y_i * y_i;
  const int64_t p_q = y_q * y_q;
  const int64_t a = signed_phase && y_i < 0 ? -(p_i + p_q) : p_i - p_q;
  const int64_t b = p_i + p_q;
  if (b == 0) return 0;
  if (a < 0) return static_cast<int32_t>(-((-a * 32768) / b));
  return static_cast<int32_t>(std::min<int64_t>((a * 32768) / b, kQ15Max));
}

int32_t pli_filter(int32_t pli, int32_t instant, int dump_ms, int shift) {
  const int64_t weight = std::min<int64_t>(dump_ms, int64_t{1} << shift);
  return pli + static_cast<int32_t>((int64_t{instant - pli} * weight) >> shift);
}

uint8_t ratio_db(unsigned __int128 n, unsigned __int128 d, int window_ms, int offset) {
  const int bn = bit_length(n);
  const int bd = bit_length(d);
  const uint64_t mn = static_cast<uint64_t>(bn <= 32 ? n << (32 - bn) : n >> (bn - 32));
  const uint64_t md = static_cast<uint64_t>(bd <= 32 ? d << (32 - bd) : d >> (bd - 32));
  const uint64_t q = (mn << 16) / md;
  int e = 0;
  int f = 0;
  if (q >= (1u << 16)) {
    e = bn - bd;
    f = static_cast<int>(q - (1u << 16));
  } else {
    e = bn - bd - 1;
    f = static_cast<int>(2 * q - (1u << 16));
  }
  const int64_t x = int64_t{kLog2Db} * e + log_table(f >> 8) + offset_table(window_ms) + offset * kOffsetStep;
  return static_cast<uint8_t>(std::clamp<int64_t>((x + 512) >> 10, 0, 255));
}

}  // namespace lock

void LockModel::reset() { state_.fill(LockState{}); }

LockResult LockModel::process(const TlpResult &tlp, const LoopInfo &info, const LockConfig &cfg) {
  LockState &st = state_[tlp.channel % kNumChannels];
  auto clear_window = [&st] {
    st.sum_i = st.sum_q = 0;
    st.block_wbp = 0;
    st.block_count = 0;
    st.acc_n = st.acc_d = 0;
    st.elapsed_ms = 0;
  };

  // Clear on a restart, open a new window on a new dump period
  if (tlp.restart) {
    clear_window();
    st.pli = 0;
    st.cn0 = 0;
  } else if (st.elapsed_ms != 0 && tlp.dump_ms != st.window_ms) {
    clear_window();
  }

  // Sum the denormalized prompt and its power into the open block
  const int64_t y_i = tlp.prompt_i;
  const int64_t y_q = tlp.prompt_q;
  const int e = tlp.exponent;
  st.sum_i += y_i * (int64_t{1} << e);
  st.sum_q += y_q * (int64_t{1} << e);
  st.block_wbp += static_cast<unsigned __int128>(y_i * y_i + y_q * y_q) << (2 * e);
  const bool second_dump = st.elapsed_ms != 0;
  st.block_count = std::min(st.block_count + 1, 255);
  st.elapsed_ms += tlp.dump_ms;
  st.window_ms = tlp.dump_ms;

  // Filter the phase lock indicator over time, four-quadrant while the overlay is wiped
  const int32_t instant = lock::pli_instant(y_i, y_q, tlp.overlay_wipe);
  st.pli = lock::pli_filter(st.pli, instant, tlp.dump_ms, cfg.pli_shift);

  // Close the block on a code epoch while the overlay wipe is off
  const bool window_end = second_dump && st.elapsed_ms >= cfg.cn0_ms;
  const bool block_end = window_end || (!tlp.overlay_wipe && info.ms_in_code == 0);
  if (block_end) {
    const __int128 nbp = static_cast<__int128>(st.sum_i) * st.sum_i + static_cast<__int128>(st.sum_q) * st.sum_q;
    const __int128 wbp = static_cast<__int128>(st.block_wbp);
    st.acc_n += nbp - wbp;
    st.acc_d += st.block_count * wbp - nbp;
    st.sum_i = st.sum_q = 0;
    st.block_wbp = 0;
    st.block_count = 0;
  }

  // C/N0 at the end of a window
  LockResult r;
  r.cn0_valid = window_end && (st.acc_n != 0 || st.acc_d != 0);
  if (r.cn0_valid) {
    if (st.acc_n <= 0) {
      st.cn0 = 0;
    } else if (st.acc_d == 0) {
      st.cn0 = 255;
    } else {
      st.cn0 = lock::ratio_db(static_cast<unsigned __int128>(st.acc_n), static_cast<unsigned __int128>(st.acc_d),
                              st.window_ms, cfg.cn0_offset[tlp.channel % kNumChannels]);
    }
  }
  if (window_end) {
    st.acc_n = st.acc_d = 0;
    st.elapsed_ms = 0;
  }

  r.tlp = tlp;
  r.info = info;
  r.pli = static_cast<int16_t>(st.pli);
  r.cn0 = st.cn0;
  r.lock = static_cast<uint8_t>((st.pli > cfg.pli_thresh ? kLockPhase : 0) | (st.cn0 >= cfg.cn0_thresh ? kLockCode : 0));
  return r;
}

// Channel controller registers

void CtrlModel::reset() {
  lock_cfg_ = LockConfig{};
  cfg_ = CtrlConfig{};
  channel_cfg_.fill(ChannelConfig{});
  state_.fill(CtrlState{});
  lock_status_.fill(0);
  state_change_ = 0;
  channel_lost_ = 0;
}

bool CtrlModel::decodes(uint32_t addr) {
  return (addr >= kRegLockCfg && addr < kCommonEnd) || (addr >= kCtrlBase && addr < kCtrlBlockEnd);
}

bool CtrlModel::write(uint32_t addr, uint32_t data) {
  if (addr & 3) return false;

  // Common settings
  if (addr < kCommonEnd) {
    if (addr >= kRegReacqPat && addr < kRegReacqPat + 4 * kReacqSteps) {
      ReacqEntry &entry = cfg_.pattern[(addr - kRegReacqPat) / 4];
      entry.step = static_cast<int8_t>(data);
      entry.offset = static_cast<int32_t>(data) >> 8;
      return true;
    }
    switch (addr) {
      case kRegLockCfg:
        if ((data & 0xFF) == 0 || (data & 0xFF) > cfg_.reacq_dwell) return false;
        lock_cfg_.cn0_ms = static_cast<uint8_t>(data);
        lock_cfg_.pli_shift = static_cast<uint8_t>((data >> 8) & 15);
        lock_cfg_.cn0_thresh = static_cast<uint8_t>(data >> 16);
        return true;
      case kRegPliThresh:
        lock_cfg_.pli_thresh = static_cast<int16_t>(data);
        return true;
      case kRegPullCfg:
        cfg_.pull_qual = static_cast<uint8_t>(data);
        cfg_.pull_timeout = static_cast<uint16_t>(data >> 16);
        return true;
      case kRegOverlayCfg:
        cfg_.ovl_confirm = static_cast<uint8_t>(data);
        cfg_.ovl_errors = static_cast<uint8_t>((data >> 8) & 31);
        return true;
      case kRegTrackCfg:
        cfg_.loss_ms = static_cast<uint8_t>(data);
        cfg_.bump_thresh = static_cast<uint8_t>(data >> 8);
        return true;
      case kRegReacqCfg:
        if ((data & 15) > kReacqSteps || ((data >> 8) & 0xFF) < lock_cfg_.cn0_ms) return false;
        cfg_.reacq_len = static_cast<uint8_t>(data & 15);
        cfg_.reacq_dwell = static_cast<uint8_t>(data >> 8);
        return true;
      case kRegStateChangeLo:
        state_change_ &= ~uint64_t{data};
        return true;
      case kRegStateChangeHi:
        state_change_ &= ~(uint64_t{data & 0xFF} << 32);
        return true;
      case kRegChannelLostLo:
        channel_lost_ &= ~uint64_t{data};
        return true;
      case kRegChannelLostHi:
        channel_lost_ &= ~(uint64_t{data & 0xFF} << 32);
        return true;
      default:
        return false;
    }
  }

  // Channel settings; the status registers ignore writes
  int channel = 0;
  uint32_t offset = 0;
  if (!channel_of(addr, channel, offset)) return false;
  if (offset == kRegCtrlCfg) {
    const uint32_t track = data & 31;
    if (track < 1 || track > 20) return false;
    channel_cfg_[channel].track_ms = static_cast<uint8_t>(track);
    channel_cfg_[channel].overlay_search = (data >> 8) & 1;
    channel_cfg_[channel].cn0_offset = static_cast<uint8_t>(data >> 16);
    lock_cfg_.cn0_offset[channel] = static_cast<uint8_t>(data >> 16);
    return true;
  }
  return offset >= kRegCtrlState && offset <= kLastChannelOffset;
}

bool CtrlModel::read(uint32_t addr, uint32_t &data) const {
  data = 0;
  if (addr & 3) return false;
  if (addr < kCommonEnd) {
    if (addr >= kRegReacqPat && addr < kRegReacqPat + 4 * kReacqSteps) {
      const ReacqEntry &entry = cfg_.pattern[(addr - kRegReacqPat) / 4];
      data = static_cast<uint8_t>(entry.step) | (static_cast<uint32_t>(entry.offset) << 8);
      return true;
    }
    switch (addr) {
      case kRegLockCfg:
        data = lock_cfg_.cn0_ms | (uint32_t{lock_cfg_.pli_shift} << 8) | (uint32_t{lock_cfg_.cn0_thresh} << 16);
        return true;
      case kRegPliThresh:
        data = static_cast<uint16_t>(lock_cfg_.pli_thresh);
        return true;
      case kRegPullCfg:
        data = cfg_.pull_qual | (uint32_t{cfg_.pull_timeout} << 16);
        return true;
      case kRegOverlayCfg:
        data = cfg_.ovl_confirm | (uint32_t{cfg_.ovl_errors} << 8);
        return true;
      case kRegTrackCfg:
        data = cfg_.loss_ms | (uint32_t{cfg_.bump_thresh} << 8);
        return true;
      case kRegReacqCfg:
        data = cfg_.reacq_len | (uint32_t{cfg_.reacq_dwell} << 8);
        return true;
      case kRegStateChangeLo:
        data = static_cast<uint32_t>(state_change_);
        return true;
      case kRegStateChangeHi:
        data = static_cast<uint32_t>(state_change_ >> 32) & 0xFF;
        return true;
      case kRegChannelLostLo:
        data = static_cast<uint32_t>(channel_lost_);
        return true;
      case kRegChannelLostHi:
        data = static_cast<uint32_t>(channel_lost_ >> 32) & 0xFF;
        return true;
      default:
        return false;
    }
  }

  int channel = 0;
  uint32_t offset = 0;
  if (!channel_of(addr, channel, offset)) return false;
  const CtrlState &st = state_[channel];
  const ChannelConfig &c = channel_cfg_[channel];
  switch (offset) {
    case kRegCtrlCfg:
      data = c.track_ms | (c.overlay_search ? 1u << 8 : 0) | (uint32_t{c.cn0_offset} << 16);
      return true;
    case kRegCtrlState:
      data = st.last_state;
      return true;
    case kRegLockStatus:
      data = lock_status_[channel];
      return true;
    case kRegCtrlCounts:
      data = st.pull_count | (uint32_t{st.qual} << 16) | (uint32_t{st.loss} << 24);
      return true;
    case kRegBumpStatus:
      data = st.early | (uint32_t{st.late} << 8) | (uint32_t{st.early_jumps} << 16) | (uint32_t{st.late_jumps} << 24);
      return true;
    case kRegOverlayStatus:
      data = st.overlay_status;
      return true;
    case kRegOverlayCollect:
      data = st.ovl_count | (uint32_t{st.ovl_agree} << 8);
      return true;
    case kRegOverlaySigns:
      data = st.ovl_signs;
      return true;
    case kRegOverlayBits:
      data = st.ovl_bits;
      return true;
    case kRegReacqStatus:
      data = st.next_entry | (uint32_t{st.dwell} << 8);
      return true;
    case kRegStateEntries:
      data = st.lock_entries | (uint32_t{st.reacq_entries} << 8) | (uint32_t{st.ovl_fails} << 16) |
             (uint32_t{st.recoveries} << 24);
      return true;
    case kRegGoodCarr:
      data = static_cast<uint32_t>(st.good_carr);
      return true;
    case kRegGoodCode:
      data = st.good_code;
      return true;
    default:
      return false;
  }
}

// Channel controller

void CtrlModel::start_entry(CtrlState &st, UpdateRecord &u, uint8_t &next, CtrlDecision &d) {
  u.code_freq = st.good_code;
  u.carr_step = 0;
  d.frozen = true;
  if (st.next_entry >= cfg_.reacq_len) {
    next = kStateLost;
    u.carr_freq = st.good_carr;
    return;
  }
  const ReacqEntry &entry = cfg_.pattern[st.next_entry];
  next = kStateReacquire;
  st.dwell = 0;
  u.code_step = entry.step;
  u.carr_freq = static_cast<int32_t>(static_cast<uint32_t>(st.good_carr) + static_cast<uint32_t>(entry.offset));
  ++st.next_entry;
}

void CtrlModel::enter_reacquisition(CtrlState &st, UpdateRecord &u, uint8_t &next, CtrlDecision &d) {
  st.reacq_entries = saturate8(st.reacq_entries + 1);
  start_entry(st, u, next, d);
}

CtrlDecision CtrlModel::process(const LockResult &lock, UpdateRecord &u) {
  const TlpResult &r = lock.tlp;
  const LoopInfo &i = lock.info;
  const int channel = r.channel % kNumChannels;
  const ChannelConfig &c = channel_cfg_[channel];
  CtrlState &st = state_[channel];
  CtrlDecision decision;

  // Every result shows in LOCK_STATUS; only closed-loop results in 2..5 go on
  lock_status_[channel] = lock.lock | (uint32_t{lock.cn0} << 8) | (static_cast<uint32_t>(static_cast<uint16_t>(lock.pli)) << 16);
  const uint8_t state = i.state;
  if (state < kStatePullIn || state > kStateReacquire || !r.closed_loop) return decision;

  if (r.restart) st = CtrlState{};
  if (r.restart || (state <= kStateLock && lock.lock == kLockBoth)) {
    st.good_carr = r.carr_freq;
    st.good_code = r.code_freq;
  }

  // Base update
  u = UpdateRecord{};
  u.channel = r.channel;
  u.apply = static_cast<uint32_t>(r.sample) + kUpdateDelay;
  u.cmd_seq = r.cmd_seq;
  u.lock = lock.lock;
  u.cn0 = lock.cn0;
  u.carr_freq = r.carr_freq;
  u.code_freq = r.code_freq;
  u.carr_step = r.carr_step;

  uint8_t next = state;
  switch (state) {
    case kStatePullIn:
      st.pull_count = static_cast<uint16_t>(std::min(st.pull_count + 1, 65535));
      st.qual = lock.lock == kLockBoth ? saturate8(st.qual + 1) : 0;
      if (st.qual >= cfg_.pull_qual && i.ms_in_code == i.code_ms - 1) {
        next = kStateOverlaySync;
      } else if (st.pull_count >= cfg_.pull_timeout) {
        enter_reacquisition(st, u, next, decision);
      }
      break;

    case kStateOverlaySync: {
      st.pull_count = static_cast<uint16_t>(std::min(st.pull_count + 1, 65535));
      if (r.dump_ms != i.code_ms || r.overlay_wipe) break;
      const uint32_t sign = r.prompt_i < 0 ? 1 : 0;
      const uint32_t bit = i.overlay_bit ? 1 : 0;
      const bool search = c.overlay_search && i.overlay_len <= 32;
      int n = 0;
      if (search) {
        if (st.ovl_count < 32) {
          st.ovl_signs |= sign << st.ovl_count;
          st.ovl_bits |= bit << st.ovl_count;
        }
        st.ovl_count = saturate8(st.ovl_count + 1);
        if (st.ovl_count < i.overlay_len) break;
        n = i.overlay_len;
      } else {
        st.ovl_count = saturate8(st.ovl_count + 1);
        st.ovl_agree = saturate8(st.ovl_agree + (sign == bit ? 1 : 0));
        if (st.ovl_count < cfg_.ovl_confirm) break;
        n = st.ovl_count;
      }

      // Rank every rotation, in phase before inverted, then the lower rotation
      int best_errors = INT32_MAX;
      int best_rotation = 0;
      bool best_inverted = false;
      const int rotations = search ? n : 1;
      for (int d = 0; d < rotations; ++d) {
        int agree = 0;
        if (search) {
          for (int k = 0; k < n; ++k) agree += ((st.ovl_signs >> k) & 1) == ((st.ovl_bits >> ((k + d) % n)) & 1);
        } else {
          agree = st.ovl_agree;
        }
        const int in_phase = n - agree;
        const int inverted = agree;
        if (in_phase < best_errors) {
          best_errors = in_phase;
          best_rotation = d;
          best_inverted = false;
        }
        if (inverted < best_errors) {
          best_errors = inverted;
          best_rotation = d;
          best_inverted = true;
        }
      }

      const bool success = best_errors <= cfg_.ovl_errors;
      st.overlay_status = static_cast<uint32_t>(best_rotation & 31) | (best_inverted ? 1u << 5 : 0) |
                          ((success ? kOutcomeSuccess : kOutcomeFailure) << 6) |
                          (static_cast<uint32_t>(std::min(best_errors, 255)) << 8) |
                          (static_cast<uint32_t>(std::min(n, 255)) << 16);
      if (success) {
        next = kStateLock;
        u.overlay_step = static_cast<uint16_t>(best_rotation);
        if (best_inverted) {
          u.carr_step = static_cast<int32_t>(static_cast<uint32_t>(u.carr_step) + kHalfCycle);
          decision.half_cycle = true;
        }
        st.lock_entries = saturate8(st.lock_entries + 1);
      } else {
        next = kStatePullIn;
        st.ovl_fails = saturate8(st.ovl_fails + 1);
      }
      break;
    }

    case kStateLock: {
      if (lock.lock != kLockBoth) {
        st.loss = saturate8(st.loss + r.dump_ms);
      } else {
        st.loss = 0;
      }
      if (lock.lock != kLockBoth && st.loss >= cfg_.loss_ms) {
        enter_reacquisition(st, u, next, decision);
        break;
      }

      // Bump-jump on the very early and very late taps
      const int64_t pe = int64_t{i.ve_i} * i.ve_i + int64_t{i.ve_q} * i.ve_q;
      const int64_t pp = int64_t{i.p_i} * i.p_i + int64_t{i.p_q} * i.p_q;
      const int64_t pl = int64_t{i.vl_i} * i.vl_i + int64_t{i.vl_q} * i.vl_q;
      if (pe > pp && pe > pl) {
        st.early = saturate8(st.early + 1);
        st.late = static_cast<uint8_t>(std::max(st.late - 1, 0));
      } else if (pl > pp && pl > pe) {
        st.late = saturate8(st.late + 1);
        st.early = static_cast<uint8_t>(std::max(st.early - 1, 0));
      } else {
        st.early = static_cast<uint8_t>(std::max(st.early - 1, 0));
        st.late = static_cast<uint8_t>(std::max(st.late - 1, 0));
      }
      if (cfg_.bump_thresh != 0 && st.early >= cfg_.bump_thresh) {
        u.code_step = i.off_ve;
        st.early = st.late = 0;
        st.early_jumps = saturate8(st.early_jumps + 1);
      } else if (cfg_.bump_thresh != 0 && st.late >= cfg_.bump_thresh) {
        u.code_step = i.off_vl;
        st.early = st.late = 0;
        st.late_jumps = saturate8(st.late_jumps + 1);
      }
      break;
    }

    case kStateReacquire:
      if (lock.cn0_valid && (lock.lock & kLockCode)) {
        next = kStatePullIn;
        st.recoveries = saturate8(st.recoveries + 1);
        break;
      }
      st.dwell = saturate8(st.dwell + 1);
      if (st.dwell >= cfg_.reacq_dwell || st.next_entry == 0) {
        start_entry(st, u, next, decision);
      } else {
        const ReacqEntry &entry = cfg_.pattern[(st.next_entry - 1) & 7];
        u.code_step = 0;
        u.carr_freq = static_cast<int32_t>(static_cast<uint32_t>(st.good_carr) + static_cast<uint32_t>(entry.offset));
        u.code_freq = st.good_code;
        u.carr_step = 0;
        decision.frozen = true;
      }
      break;

    default:
      break;
  }

  // A state change clears the counters of the state left
  if (next != state) {
    st.qual = st.loss = st.early = st.late = 0;
    st.ovl_count = st.ovl_agree = 0;
    st.ovl_signs = st.ovl_bits = 0;
    const bool pull_pair = (state == kStatePullIn && next == kStateOverlaySync) ||
                           (state == kStateOverlaySync && next == kStatePullIn);
    if (!pull_pair) st.pull_count = 0;
    if (next == kStateLock) st.next_entry = 0;
    decision.state_change = true;
    state_change_ |= uint64_t{1} << channel;
  }
  if (next == kStateLost) {
    decision.lost = true;
    channel_lost_ |= uint64_t{1} << channel;
  }

  u.state = next;
  integration_of(next, i, c, u);
  st.last_state = next;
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
  const bool produced = t.decision.update && post_updates_;
  if (keep_trace_) trace_.push_back(t);
  return produced;
}

}  // namespace cg
