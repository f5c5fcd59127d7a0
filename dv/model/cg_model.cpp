// Chlef-GNSS transaction-level model

#include "cg_model.h"

#include <algorithm>

#include "cg_fe_model.h"
#include "cg_model_rec.h"

namespace cg {

namespace {

constexpr int32_t kAccMax = (1 << (kAccWidth - 1)) - 1;
constexpr int32_t kAccMin = -(1 << (kAccWidth - 1));
constexpr int kChipsPerMs = 1023;
constexpr int kMaskLen = 33;
constexpr int kCodeWords = 320;
constexpr int kOverlayWords = 64;
constexpr uint32_t kHostLead = 64;
constexpr uint32_t kHandoffRefill = 32;
constexpr int kMaxTapOffset = 96;
constexpr int kMaxCodeMs = 10;
constexpr int kMaxOverlayLen = 2048;
constexpr uint8_t kStatePullIn = 2;

constexpr uint32_t kId = 0x43474E31;
constexpr uint32_t kVersion = 0x00010000;
constexpr uint32_t kConfig = kNumChannels | (kNumEngines << 8) |
                             (kNumSlots << 12) | (kUpdateDelay << 16);
constexpr uint32_t kIrqMask = 0x7FFFF;  // 19 IRQ_STATUS bits
constexpr uint32_t kIrqLoopMask = kIrqStateChange | kIrqChannelLost;

constexpr int8_t kCos[16] = {3, 2, 2, 1, -1, -2, -2, -3,
                             -3, -2, -2, -1, 1, 2, 2, 3};
constexpr int8_t kSin[16] = {1, 2, 2, 3, 3, 2, 2, 1,
                             -1, -2, -2, -3, -3, -2, -2, -1};

// Address blocks
constexpr uint32_t kChannelBase = 0x10000;
constexpr uint32_t kChannelEnd = kChannelBase + 0x1000 * kNumEngines;
constexpr uint32_t kCodeBase = 0x80000;
constexpr uint32_t kCodeEnd = kCodeBase + 0x10000 * kNumEngines;
constexpr uint32_t kCoefBlock = 0x30000;
constexpr uint32_t kCoefBlockEnd = kCoefBlock + 0x1000 * kNumEngines;
constexpr uint32_t kCoefBankBytes = 0x40;
constexpr uint32_t kCoefLastWord = 0x7C;
constexpr uint32_t kCoefStatus = 0x80;

// Global and timebase registers
enum : uint32_t {
  kRegId = 0x000,
  kRegVersion = 0x004,
  kRegConfig = 0x008,
  kRegIrqStatus = 0x010,
  kRegIrqEnable = 0x014,
  kRegSampleLo = 0x100,
  kRegSampleHi = 0x104,
  kRegEpochPeriod = 0x108,
  kRegEpochNextLo = 0x10C,
  kRegEpochNextHi = 0x110,
  kRegEpochCtrl = 0x114,
  kRegMeasStatus = 0x118,
  kRegMeasRelease = 0x11C,
  kRegMeasSampleLo = 0x120,
  kRegMeasSampleHi = 0x124,
  kRegEpochDrops = 0x128,
  kRegFeStatus = 0x204,
};

// Channel registers
enum : uint32_t {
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
  kActBase = 0x80,
  kActEnd = 0x98,
};

constexpr int kNumCmdRegs = (kCmdDump - kCmdApply) / 4 + 1;
constexpr uint32_t kCmdRegMask[kNumCmdRegs] = {
    0xFFFFFFFF, 0xFFFFFFFF, 0xFFFFFFFF, 0xFFFFFFFF, 0xFFFFFFFF,
    0x00003FFF, 0x000000FF, 0x000007FF, 0xFFFFFFFF, 0x0000031F,
};

// Code memory of one slot, padded so that a slot in an undefined state
// never indexes outside the arrays
struct CodeMemory {
  std::array<uint32_t, 512> pilot{};
  std::array<uint32_t, 512> data{};
  std::array<uint32_t, kOverlayWords> overlay{};
};

inline int bit_of(const uint32_t *words, unsigned index) {
  return (words[index >> 5] >> (index & 31)) & 1;
}

inline void add_saturating(int32_t &acc, int32_t value, bool &saturated) {
  int32_t sum = acc + value;
  if (sum > kAccMax || sum < kAccMin) [[unlikely]] {
    sum = std::clamp(sum, kAccMin, kAccMax);
    saturated = true;
  }
  acc = sum;
}

uint32_t encode_replica(const Settings &set) {
  return (set.pilot_sel & 3u) | (uint32_t(set.b6_blank) << 2) |
         (uint32_t(set.b6_invert) << 3) | ((set.code_ms & 15u) << 4) |
         ((set.overlay_len & 0xFFFu) << 8);
}

uint32_t encode_setting(const Settings &set, uint32_t offset) {
  switch (offset) {
    case kSetReplica:
      return encode_replica(set);
    case kSetMaskLo:
      return uint32_t(set.mask);
    case kSetMaskHi:
      return uint32_t(set.mask >> 32) & 1;
    case kSetTaps:
      return uint8_t(set.off_ve) | (uint32_t(uint8_t(set.off_e)) << 8) |
             (uint32_t(uint8_t(set.off_l)) << 16) |
             (uint32_t(uint8_t(set.off_vl)) << 24);
    case kSetTaps6:
      return uint8_t(set.off_e6) | (uint32_t(uint8_t(set.off_l6)) << 8);
    case kSetWeights:
      return uint16_t(set.rho) | (uint32_t(uint16_t(set.beta)) << 16);
    case kSetTlp:
      return set.tlp_mode | (uint32_t(set.coef_bank) << 8);
    default:
      return 0;
  }
}

bool offset_in_range(int8_t offset) {
  return offset >= -kMaxTapOffset && offset <= kMaxTapOffset;
}

}  // namespace

int8_t requantize(int8_t x, uint8_t scale) {
  int32_t p = int32_t(x) * int32_t(scale) + 128;
  int32_t y = p >> 8;
  return int8_t(std::clamp(y, -7, 7));
}

// Slot as step 1 left it, kept while a code step may follow
struct StepOrigin {
  DumpRecord dump;
  uint32_t code_frac = 0;
  uint16_t chip_in_ms = 0;
  uint8_t ms_in_code = 0;
};

class ModelImpl {
 public:
  ModelImpl() { reset(); }

  void reset();
  void strobe(int8_t adc_i, int8_t adc_q);
  bool write(uint32_t addr, uint32_t data);
  bool read(uint32_t addr, uint32_t &data);
  void update(const UpdateRecord &record);

  std::array<SlotState, kNumChannels> slots;
  std::array<CodeMemory, kNumChannels> code;
  std::array<std::array<uint32_t, kNumCmdRegs>, kNumChannels> cmd_regs{};
  std::array<std::array<MeasRecord, kNumChannels>, 2> meas{};
  std::array<bool, 2> meas_full{};
  std::array<uint64_t, 2> meas_sample{};
  int meas_write = 0;
  int meas_read = 0;
  std::deque<DumpRecord> dumps;

  uint64_t sample = 0;
  bool in_rotation = false;
  bool any_strobe = false;
  bool strobe_recent = false;
  int8_t last_i = 0;
  int8_t last_q = 0;
  bool last_epoch = false;
  bool last_epoch_dropped = false;
  int last_epoch_bank = 0;

  uint32_t irq_status = 0;
  uint32_t irq_enable = 0;
  uint32_t sample_hi = 0;
  uint32_t epoch_period = 0;
  uint64_t epoch_next = 0;
  bool epoch_enable = false;
  uint32_t epoch_drops = 0;
  FrontEndModel fe;
  LoopHook *loops = nullptr;
  BlockHook *block = nullptr;

  uint32_t irq_mask() const { return kIrqMask; }

  // Coefficient banks held by dumps that have not left the TLP
  bool coef_tracking = false;
  std::array<std::deque<uint8_t>, kNumChannels> coef_in_flight;
  uint32_t coef_busy(int channel) const;
  bool coef_access(uint32_t addr, bool write, uint32_t &data, bool &handled);

  // Record path
  RecModel rec{&irq_status};
  bool epoch_observed = false;
  bool epoch_taken = false;
  void hand_banks_to_writer();

 private:
  void process_slot(int channel, uint32_t n32, bool epoch, int bank);
  void emit_dump(int channel, SlotState &s);
  DumpRecord dump_fields(int channel, const SlotState &s) const;
  void close_integration(SlotState &s, DumpRecord &d, bool ring_overlay_bit);
  void step_boundary(SlotState &s, const StepOrigin &origin, int move, bool command);
  bool apply_update(SlotState &s);
  bool execute_command(SlotState &s);
  void correlate(int channel, SlotState &s);
  void advance(SlotState &s);

  bool write_channel(int channel, uint32_t offset, uint32_t data);
  bool read_channel(int channel, uint32_t offset, uint32_t &data);
  bool write_setting(SlotState &s, uint32_t offset, uint32_t data);
  bool issue_command(int channel, uint32_t data);

  std::array<int32_t, 16> wipe_i{};
  std::array<int32_t, 16> wipe_q{};
};

// Chip counters

namespace {

uint16_t code_length(const SlotState &s) {
  return uint16_t(kChipsPerMs * s.active_set.code_ms);
}

uint16_t overlay_next(const SlotState &s) {
  uint32_t index = s.overlay_index + 1u;
  if (index == s.active_set.overlay_len) index = 0;
  return uint16_t(index & 0x7FF);
}

uint16_t overlay_previous(const SlotState &s) {
  if (s.overlay_index == 0) return uint16_t((s.active_set.overlay_len - 1u) & 0x7FF);
  return uint16_t(s.overlay_index - 1u);
}

// One chip forward; returns 0, 1 on a millisecond boundary, 2 on a code epoch
int chip_forward(SlotState &s) {
  s.chip = (s.chip + 1) & 0x3FFF;
  s.mod33 = (s.mod33 + 1 == kMaskLen) ? 0 : ((s.mod33 + 1) & 63);
  s.chip_in_ms = (s.chip_in_ms + 1) & 1023;
  if (s.chip_in_ms != kChipsPerMs) return 0;

  s.chip_in_ms = 0;
  s.mod33 = 0;
  s.ms_in_code = (s.ms_in_code + 1) & 15;
  if (s.ms_in_code != s.active_set.code_ms) return 1;

  s.ms_in_code = 0;
  s.chip = 0;
  s.period_count += 1;
  s.overlay_index = overlay_next(s);
  return 2;
}

void chip_backward(SlotState &s) {
  if (s.chip_in_ms != 0) {
    s.chip_in_ms -= 1;
    s.chip = (s.chip - 1) & 0x3FFF;
    s.mod33 = (s.mod33 == 0) ? kMaskLen - 1 : s.mod33 - 1;
    return;
  }

  s.chip_in_ms = kChipsPerMs - 1;
  s.mod33 = (kChipsPerMs - 1) % kMaskLen;
  if (s.ms_in_code != 0) {
    s.ms_in_code -= 1;
    s.chip = (s.chip - 1) & 0x3FFF;
    return;
  }

  s.ms_in_code = (s.active_set.code_ms - 1) & 15;
  s.chip = (code_length(s) - 1) & 0x3FFF;
  s.period_count -= 1;
  s.overlay_index = overlay_previous(s);
}

void carrier_step(SlotState &s, int32_t step) {
  uint64_t phase = (uint64_t(s.carr_cycles) << 32) | s.carr_phase;
  phase += uint64_t(int64_t(step));
  s.carr_cycles = uint32_t(phase >> 32);
  s.carr_phase = uint32_t(phase);
}

void code_step(SlotState &s, int8_t step) {
  int t = int(s.code_frac >> 26) + step;
  s.code_frac = (s.code_frac & 0x03FFFFFF) | (uint32_t(t & 63) << 26);
  for (int carry = t >> 6; carry > 0; --carry) chip_forward(s);
  for (int carry = t >> 6; carry < 0; ++carry) chip_backward(s);
}

}  // namespace

void ModelImpl::reset() {
  for (SlotState &s : slots) s = SlotState{};
  for (auto &regs : cmd_regs) regs.fill(0);
  for (auto &bank : meas) bank.fill(MeasRecord{});
  meas_full.fill(false);
  meas_sample.fill(0);
  meas_write = 0;
  meas_read = 0;
  dumps.clear();
  for (auto &banks : coef_in_flight) banks.clear();

  sample = 0;
  any_strobe = false;
  strobe_recent = false;
  last_i = 0;
  last_q = 0;
  last_epoch = false;
  last_epoch_dropped = false;
  last_epoch_bank = 0;

  irq_status = 0;
  irq_enable = 0;
  sample_hi = 0;
  epoch_period = 0;
  epoch_next = 0;
  epoch_enable = false;
  epoch_drops = 0;
  fe.reset();
  rec.reset();
  epoch_observed = false;
  if (loops) loops->reset();
  if (block) block->reset();
}

// Sample processing

void ModelImpl::strobe(int8_t adc_i, int8_t adc_q) {
  const uint64_t n = sample;
  const uint32_t n32 = uint32_t(n);

  // Requantize and tabulate the wipeoff for every carrier index
  fe.step(adc_i, adc_q);
  irq_status |= fe.take_irq();
  last_i = fe.out_i();
  last_q = fe.out_q();
  if (block) block->strobe(n, fe.taps().n2_i, fe.taps().n2_q);
  for (int k = 0; k < 16; ++k) {
    wipe_i[k] = last_i * kCos[k] + last_q * kSin[k];
    wipe_q[k] = last_q * kCos[k] - last_i * kSin[k];
  }

  // Decide the epoch and its bank
  bool epoch = false;
  bool dropped = false;
  if (epoch_enable && n == epoch_next) {
    epoch_next += epoch_period;
    if (epoch_period == 0) epoch_enable = false;
    // With the writer on the banks, memory speed decides drops, so the
    // strobe's own epoch flag is taken for it
    const bool writer_late = rec.meas_enabled() && epoch_observed && !epoch_taken;
    if (meas_full[meas_write] || writer_late) {
      dropped = true;
      if (epoch_drops != 0xFFFFFFFF) ++epoch_drops;
      irq_status |= kIrqEpochDrop;
    } else {
      epoch = true;
    }
  }
  const int bank = meas_write;

  // Run every slot, engine 0 first
  for (int channel = 0; channel < kNumChannels; ++channel)
    process_slot(channel, n32, epoch, bank);

  // Close the epoch
  if (epoch) {
    meas_full[bank] = true;
    meas_sample[bank] = n;
    meas_write ^= 1;
    irq_status |= kIrqMeasReady;
    if (rec.meas_enabled()) hand_banks_to_writer();
  }
  rec.strobe(n);
  epoch_observed = false;

  last_epoch = epoch;
  last_epoch_dropped = dropped;
  last_epoch_bank = bank;
  any_strobe = true;
  strobe_recent = true;
  sample = n + 1;
}

void ModelImpl::process_slot(int channel, uint32_t n32, bool epoch, int bank) {
  SlotState &s = slots[channel];

  // Emit a due dump
  if (s.dump_due) emit_dump(channel, s);

  // Keep the slot as step 1 left it while a step may follow
  const bool update_due = s.update_pending && (s.update_late || s.update.apply == n32);
  const bool command_due = s.command_pending && s.command.apply == n32;
  StepOrigin origin;
  if (update_due || command_due) {
    origin.dump = dump_fields(channel, s);
    origin.code_frac = s.code_frac;
    origin.chip_in_ms = s.chip_in_ms;
    origin.ms_in_code = s.ms_in_code;
  }
  int move = 0;
  bool command = false;

  // Apply the loop update
  if (update_due) {
    if (s.update_late) {
      s.flags |= kFlagLateUpdate;
      irq_status |= kIrqLateUpdate;
    }
    s.update_pending = false;
    s.update_late = false;
    if (apply_update(s)) move += s.update.code_step;
  }

  // Execute the host command or arm a handoff
  bool handoff = false;
  if (command_due) {
    s.command_pending = false;
    command = true;
    handoff = s.command.kind == kCmdHandoff;
    if (execute_command(s)) move += s.command.code_step;
  } else if (s.command_pending && s.command.kind == kCmdHandoff &&
             s.command.apply - kHandoffRefill == n32) {
    s.arming = true;
    s.update_pending = false;
    s.update_late = false;
    s.dump_due = false;
    if (s.committed) {
      s.active_set = s.shadow_set;
      s.committed = false;
    }
  }

  // Check the steps for a millisecond boundary
  if ((update_due || command_due) && s.active && !s.arming && !handoff) {
    step_boundary(s, origin, move, command);
  }

  // Latch the measurement
  if (epoch) {
    MeasRecord &m = meas[bank][channel];
    m.active = s.active;
    m.state = s.state;
    m.lock = s.lock;
    m.cn0 = s.cn0;
    m.period_count = s.period_count;
    m.chip = s.chip;
    m.code_frac = s.code_frac;
    m.carr_cycles = s.carr_cycles;
    m.carr_frac = s.carr_phase;
  }

  // Correlate and advance
  if (s.active && !s.arming) {
    correlate(channel, s);
    advance(s);
  }
}

DumpRecord ModelImpl::dump_fields(int channel, const SlotState &s) const {
  DumpRecord d;
  d.channel = uint8_t(channel);
  d.sample = sample;
  d.period_count = s.period_count;
  d.ms_in_code = s.ms_in_code;
  d.overlay_index = s.overlay_index;
  d.carr_freq = s.carr_freq;
  d.code_freq = s.code_freq;
  d.settings = s.active_set;
  d.dump_ms = s.dump_ms;
  d.overlay_wipe = s.overlay_wipe;
  d.saturated = s.saturated;
  d.restart = s.restart;
  d.cmd_seq = s.cmd_seq;
  d.state = s.state;
  d.overlay_bit = bit_of(code[channel].overlay.data(), s.prompt_overlay & 0x7FF);
  d.acc = s.acc;
  return d;
}

void ModelImpl::emit_dump(int channel, SlotState &s) {
  DumpRecord d = dump_fields(channel, s);

  // Copy to the dump ring with the overlay bit of sample n - 1
  const uint16_t ovl = s.ms_in_code == 0 ? overlay_previous(s) : s.overlay_index;
  close_integration(s, d, bit_of(code[channel].overlay.data(), ovl & 0x7FF));
  s.restart = false;
  if (s.committed) {
    s.active_set = s.shadow_set;
    s.committed = false;
  }
  if (s.next_valid) {
    s.dump_ms = s.next_dump_ms;
    s.overlay_wipe = s.next_wipe;
    s.next_valid = false;
  }
  s.dump_due = false;
}

// Emit a finished integration and clear the accumulators
void ModelImpl::close_integration(SlotState &s, DumpRecord &d, bool ring_overlay_bit) {
  dumps.push_back(d);
  rec.dump_record(d, d.state, ring_overlay_bit);
  if (coef_tracking) coef_in_flight[d.channel].push_back(d.settings.coef_bank ? 1 : 0);

  s.acc = {};
  s.saturated = false;
  s.ms_count = 0;

  // Run the loop units and post the update to the slot
  if (loops) {
    UpdateRecord u;
    uint32_t irq = 0;
    const bool produced = loops->process(d, u, irq);
    irq_status |= irq & kIrqLoopMask;
    if (produced) update(u);
  }
}

// The code steps of steps 2 and 3 make one move of c chips from the phase
// the slot had before them
void ModelImpl::step_boundary(SlotState &s, const StepOrigin &origin, int move, bool command) {
  const int f = int(origin.code_frac >> 26);
  const int c = (f + move) >> 6;
  const int u = origin.chip_in_ms;
  if (u + c < 0) {
    s.rewound = true;
    return;
  }
  if (u + c < kChipsPerMs) return;
  if (s.rewound) {
    s.rewound = false;
    return;
  }

  // Count the boundary and decide the step dump
  if (s.ms_count < 31) ++s.ms_count;
  const bool epoch = origin.ms_in_code + 1 == s.active_set.code_ms;
  if (s.ms_count < s.dump_ms && !(epoch && s.dump_ms <= s.active_set.code_ms)) return;

  DumpRecord d = origin.dump;
  d.period_count = s.period_count;
  d.ms_in_code = s.ms_in_code;
  d.overlay_index = s.overlay_index;
  close_integration(s, d, d.overlay_bit);
  s.restart = command;
  if (s.committed) {
    s.active_set = s.shadow_set;
    s.committed = false;
  }
  if (s.next_valid) {
    s.dump_ms = s.next_dump_ms;
    s.overlay_wipe = s.next_wipe;
    s.next_valid = false;
  }
}

bool ModelImpl::apply_update(SlotState &s) {
  const UpdateRecord &u = s.update;
  if ((u.cmd_seq & 15) != s.cmd_seq) {
    s.flags |= kFlagUpdateDiscard;
    return false;
  }

  s.carr_freq = u.carr_freq;
  s.code_freq = u.code_freq;
  carrier_step(s, u.carr_step);
  code_step(s, u.code_step);
  const uint32_t overlay_len = std::max<uint32_t>(s.active_set.overlay_len, 1);
  s.overlay_index = uint16_t(((s.overlay_index + uint32_t(u.overlay_step)) % overlay_len) & 0x7FF);
  s.next_dump_ms = u.dump_ms & 31;
  s.next_wipe = u.overlay_wipe;
  s.next_valid = true;
  s.state = u.state & 15;
  s.lock = u.lock & 3;
  s.cn0 = u.cn0;
  return true;
}

// Returns true for an NCO command, whose code step joins the move of step 4
bool ModelImpl::execute_command(SlotState &s) {
  const Command &c = s.command;
  switch (c.kind) {
    case kCmdHandoff:
      s.active = true;
      s.arming = false;
      s.carr_phase = c.carr_phase;
      s.carr_cycles = 0;
      s.carr_freq = c.carr_freq;
      s.code_freq = c.code_freq;
      s.code_frac = c.code_frac;
      s.chip_in_ms = c.chip_in_ms;
      s.ms_in_code = c.ms_in_code;
      s.chip = uint16_t((kChipsPerMs * c.ms_in_code + c.chip_in_ms) & 0x3FFF);
      s.mod33 = uint8_t(c.chip_in_ms % kMaskLen);
      s.period_count = c.period_count;
      s.overlay_index = c.overlay_index;
      s.dump_ms = c.dump_ms;
      s.overlay_wipe = c.overlay_wipe;
      s.next_valid = false;
      s.ms_count = 0;
      s.dump_due = false;
      s.rewound = false;
      s.acc = {};
      s.saturated = false;
      s.state = kStatePullIn;
      s.lock = 0;
      s.cn0 = 0;
      break;

    case kCmdNco:
      s.carr_freq = c.carr_freq;
      s.code_freq = c.code_freq;
      carrier_step(s, int32_t(c.carr_phase));
      code_step(s, c.code_step);
      if (c.stage) {
        s.next_dump_ms = c.dump_ms;
        s.next_wipe = c.overlay_wipe;
        s.next_valid = true;
      }
      break;

    case kCmdStop:
      s.active = false;
      s.arming = false;
      s.state = 0;
      s.lock = 0;
      s.cn0 = 0;
      s.dump_due = false;
      s.update_pending = false;
      s.update_late = false;
      break;

    default:
      break;
  }

  s.cmd_seq = (s.cmd_seq + 1) & 15;
  s.restart = true;
  return c.kind == kCmdNco;
}

void ModelImpl::correlate(int channel, SlotState &s) {
  const Settings &set = s.active_set;
  const CodeMemory &mem = code[channel];
  const int length = code_length(s);

  // Pick the wiped-off sample
  const int k = s.carr_phase >> 28;
  const int32_t wi = wipe_i[k];
  const int32_t wq = wipe_q[k];

  // Fetch overlay bits for epoch -1, 0 and +1
  s.prompt_overlay = s.overlay_index;
  int overlay[3] = {0, 0, 0};
  if (s.overlay_wipe) {
    overlay[0] = bit_of(mem.overlay.data(), overlay_previous(s));
    overlay[1] = bit_of(mem.overlay.data(), s.overlay_index & 0x7FF);
    overlay[2] = bit_of(mem.overlay.data(), overlay_next(s));
  }

  const int top = int(s.code_frac >> 26);
  const uint32_t middle = (s.code_frac >> 16) & 0x3FF;
  const int invert = set.b6_invert ? 1 : 0;

  // Replica value of one pilot-code tap: 0, +1 or -1
  auto pilot_tap = [&](int offset, bool boc61, int blank) -> int {
    int t = top + offset;
    int dc = t >> 6;
    uint32_t frac16 = (uint32_t(t & 63) << 10) | middle;

    int tap_chip = s.chip + dc;
    int epoch = 0;
    if (tap_chip >= length) {
      tap_chip -= length;
      epoch = 1;
    } else if (tap_chip < 0) {
      tap_chip += length;
      epoch = -1;
    }
    int tap_mod = s.mod33 + dc;
    if (tap_mod >= kMaskLen)
      tap_mod -= kMaskLen;
    else if (tap_mod < 0)
      tap_mod += kMaskLen;

    int mask = int(set.mask >> (tap_mod & 63)) & 1;
    if (blank == 1 && mask) return 0;
    if (blank == 2 && !mask) return 0;

    int sub = boc61 ? ((((12 * frac16) >> 16) & 1) ^ invert) : int(frac16 >> 15);
    int bit = bit_of(mem.pilot.data(), unsigned(tap_chip) & 0x3FFF) ^ sub ^
              overlay[epoch + 1];
    return bit ? -1 : 1;
  };

  // Blanking: 0 none, 1 on mask chips, 2 off mask chips
  const bool pilot61 = set.pilot_sel & 1;
  const int pilot_blank = set.pilot_sel == 2 ? 1 : (set.pilot_sel == 3 ? 2 : 0);
  const int b6_blank = set.b6_blank ? 2 : 0;

  int r[kNumTaps];
  r[0] = pilot_tap(set.off_ve, pilot61, pilot_blank);
  r[1] = pilot_tap(set.off_e, pilot61, pilot_blank);
  r[2] = pilot_tap(0, pilot61, pilot_blank);
  r[3] = pilot_tap(set.off_l, pilot61, pilot_blank);
  r[4] = pilot_tap(set.off_vl, pilot61, pilot_blank);
  r[5] = pilot_tap(set.off_e6, true, b6_blank);
  r[6] = pilot_tap(0, true, b6_blank);
  r[7] = pilot_tap(set.off_l6, true, b6_blank);
  r[8] = (bit_of(mem.data.data(), s.chip & 0x3FFF) ^ int(s.code_frac >> 31)) ? -1 : 1;

  // Accumulate with saturation
  for (int tap = 0; tap < kNumTaps; ++tap) {
    add_saturating(s.acc[tap].i, r[tap] * wi, s.saturated);
    add_saturating(s.acc[tap].q, r[tap] * wq, s.saturated);
  }
}

void ModelImpl::advance(SlotState &s) {
  carrier_step(s, s.carr_freq);

  uint64_t code = uint64_t(s.code_frac) + s.code_freq;
  s.code_frac = uint32_t(code);
  if ((code >> 32) == 0) return;

  int boundary = chip_forward(s);
  if (boundary == 0) return;
  if (s.rewound) {
    s.rewound = false;
    return;
  }
  if (s.ms_count < 31) ++s.ms_count;
  s.dump_due = s.ms_count >= s.dump_ms ||
               (boundary == 2 && s.dump_ms <= s.active_set.code_ms);
}

// Loop updates

void ModelImpl::update(const UpdateRecord &record) {
  if (record.channel >= kNumChannels) return;
  SlotState &s = slots[record.channel];

  // Replace a pending update
  if (s.update_pending) {
    s.flags |= kFlagUpdateOverrun;
    irq_status |= kIrqUpdateOverrun;
  }

  // Mark an update whose apply sample is already processed
  s.update = record;
  s.update_pending = true;
  s.update_late = int32_t(record.apply - uint32_t(sample)) < 0;
}

// Register access

bool ModelImpl::write_setting(SlotState &s, uint32_t offset, uint32_t data) {
  Settings &set = s.shadow_set;
  switch (offset) {
    case kSetReplica: {
      uint32_t code_ms = (data >> 4) & 15;
      uint32_t overlay_len = (data >> 8) & 0xFFF;
      if (code_ms < 1 || code_ms > kMaxCodeMs) return false;
      if (overlay_len < 1 || overlay_len > kMaxOverlayLen) return false;
      set.pilot_sel = data & 3;
      set.b6_blank = (data >> 2) & 1;
      set.b6_invert = (data >> 3) & 1;
      set.code_ms = uint8_t(code_ms);
      set.overlay_len = uint16_t(overlay_len);
      return true;
    }
    case kSetMaskLo:
      set.mask = (set.mask & (1ull << 32)) | data;
      return true;
    case kSetMaskHi:
      set.mask = (set.mask & 0xFFFFFFFFull) | (uint64_t(data & 1) << 32);
      return true;
    case kSetTaps: {
      int8_t ve = int8_t(data), e = int8_t(data >> 8);
      int8_t l = int8_t(data >> 16), vl = int8_t(data >> 24);
      if (!offset_in_range(ve) || !offset_in_range(e) || !offset_in_range(l) ||
          !offset_in_range(vl))
        return false;
      set.off_ve = ve;
      set.off_e = e;
      set.off_l = l;
      set.off_vl = vl;
      return true;
    }
    case kSetTaps6: {
      int8_t e6 = int8_t(data), l6 = int8_t(data >> 8);
      if (!offset_in_range(e6) || !offset_in_range(l6)) return false;
      set.off_e6 = e6;
      set.off_l6 = l6;
      return true;
    }
    case kSetWeights:
      set.rho = int16_t(data);
      set.beta = int16_t(data >> 16);
      return true;
    case kSetTlp:
      set.tlp_mode = uint8_t(data);
      set.coef_bank = (data >> 8) & 1;
      return true;
    default:
      return false;
  }
}

bool ModelImpl::issue_command(int channel, uint32_t data) {
  SlotState &s = slots[channel];
  const auto &regs = cmd_regs[channel];
  auto reg = [&](uint32_t offset) { return regs[(offset - kCmdApply) / 4]; };

  // Refuse a second command, kind 0 and a short lead
  uint8_t kind = data & 3;
  if (s.command_pending || kind == kCmdNone) return false;
  uint32_t apply = reg(kCmdApply);
  uint32_t last = uint32_t(in_rotation ? sample : sample - 1);
  uint32_t lead = apply - last;
  if (lead < kHostLead || lead > 0x7FFFFFFFu) return false;

  // Copy the parameters
  Command &c = s.command;
  c.kind = kind;
  c.apply = apply;
  c.carr_freq = int32_t(reg(kCmdCarrFreq));
  c.code_freq = reg(kCmdCodeFreq);
  c.carr_phase = reg(kCmdCarrPhase);
  c.code_frac = reg(kCmdCodeFrac);
  c.chip_in_ms = reg(kCmdCodePos) & 1023;
  c.ms_in_code = (reg(kCmdCodePos) >> 10) & 15;
  c.code_step = int8_t(reg(kCmdCodeStep));
  c.overlay_index = reg(kCmdOverlay) & 0x7FF;
  c.period_count = reg(kCmdPeriod);
  c.dump_ms = reg(kCmdDump) & 31;
  c.overlay_wipe = (reg(kCmdDump) >> 8) & 1;
  c.stage = (reg(kCmdDump) >> 9) & 1;
  s.command_pending = true;
  return true;
}

bool ModelImpl::write_channel(int channel, uint32_t offset, uint32_t data) {
  SlotState &s = slots[channel];

  if (offset <= kSetTlp) {
    if (s.committed) return false;
    return write_setting(s, offset, data);
  }
  if (offset == kSetCommit) {
    if (s.committed) return false;
    if (data & 1) s.committed = true;
    return true;
  }
  if (offset >= kCmdApply && offset <= kCmdDump) {
    int index = (offset - kCmdApply) / 4;
    cmd_regs[channel][index] = data & kCmdRegMask[index];
    return true;
  }
  if (offset >= kMeasPeriod && offset <= kMeasState) return meas_full[meas_read];

  switch (offset) {
    case kCmdIssue:
      return issue_command(channel, data);
    case kChFlags:
      s.flags &= ~data;
      return true;
    case kChStatus:
    case kChCarrFreq:
    case kChCodeFreq:
      return true;
    default:
      return offset >= kActBase && offset <= kActEnd;
  }
}

bool ModelImpl::read_channel(int channel, uint32_t offset, uint32_t &data) {
  const SlotState &s = slots[channel];

  if (offset <= kSetTlp) {
    data = encode_setting(s.shadow_set, offset);
    return true;
  }
  if (offset >= kActBase && offset <= kActEnd) {
    data = encode_setting(s.active_set, offset - kActBase);
    return true;
  }
  if (offset >= kCmdApply && offset <= kCmdDump) {
    data = cmd_regs[channel][(offset - kCmdApply) / 4];
    return true;
  }
  if (offset >= kMeasPeriod && offset <= kMeasState) {
    if (!meas_full[meas_read]) return false;
    const MeasRecord &m = meas[meas_read][channel];
    switch (offset) {
      case kMeasPeriod:
        data = m.period_count;
        break;
      case kMeasChip:
        data = m.chip & 0x3FFF;
        break;
      case kMeasCodeFrac:
        data = m.code_frac;
        break;
      case kMeasCycles:
        data = m.carr_cycles;
        break;
      case kMeasCarrFrac:
        data = m.carr_frac;
        break;
      default:
        data = uint32_t(m.active) | (uint32_t(m.state & 15) << 4) |
               (uint32_t(m.lock & 3) << 8) | (uint32_t(m.cn0) << 16);
        break;
    }
    return true;
  }

  switch (offset) {
    case kSetCommit:
      data = s.committed;
      return true;
    case kCmdIssue:
      data = s.command_pending;
      return true;
    case kChStatus:
      data = uint32_t(s.active) | (uint32_t(s.arming) << 1) |
             (uint32_t(s.command_pending) << 2) | (uint32_t(s.update_pending) << 3) |
             (uint32_t(s.state & 15) << 4) | (uint32_t(s.lock & 3) << 8) |
             (uint32_t(s.cn0) << 16) | (uint32_t(s.cmd_seq & 15) << 24);
      return true;
    case kChFlags:
      data = s.flags;
      return true;
    case kChCarrFreq:
      data = uint32_t(s.carr_freq);
      return true;
    case kChCodeFreq:
      data = s.code_freq;
      return true;
    default:
      return false;
  }
}

bool ModelImpl::write(uint32_t addr, uint32_t data) {
  if (addr & 3) return false;

  // Channel block
  if (addr >= kChannelBase && addr < kChannelEnd) {
    int engine = (addr - kChannelBase) >> 12;
    int slot = (addr >> 8) & 15;
    if (slot >= kNumSlots) return false;
    return write_channel(engine * kNumSlots + slot, addr & 0xFF, data);
  }

  // Code memory aperture
  if (addr >= kCodeBase && addr < kCodeEnd) {
    int engine = (addr - kCodeBase) >> 16;
    int slot = (addr >> 12) & 15;
    if (slot >= kNumSlots) return false;
    CodeMemory &mem = code[engine * kNumSlots + slot];
    uint32_t offset = addr & 0xFFF;
    if (offset < 4 * kCodeWords) {
      mem.pilot[offset / 4] = data;
    } else if (offset >= 0x800 && offset < 0x800 + 4 * kCodeWords) {
      mem.data[(offset - 0x800) / 4] = data;
    } else if (offset >= 0xE00 && offset < 0xE00 + 4 * kOverlayWords) {
      mem.overlay[(offset - 0xE00) / 4] = data;
    } else {
      return false;
    }
    return true;
  }

  // Loop units and hooked blocks
  if (loops && loops->decodes(addr)) {
    bool handled = false;
    uint32_t unused = data;
    const bool okay = coef_access(addr, true, unused, handled);
    if (handled) return okay;
    return loops->write(addr, data);
  }
  if (block && block->decodes(addr)) return block->write(addr, data);

  // Global, timebase and front end
  switch (addr) {
    case kRegId:
    case kRegVersion:
    case kRegConfig:
    case kRegSampleLo:
    case kRegSampleHi:
    case kRegMeasStatus:
    case kRegMeasSampleLo:
    case kRegMeasSampleHi:
    case kRegEpochDrops:
    case kRegFeStatus:
      return true;
    case kRegIrqStatus:
      irq_status &= ~data;
      return true;
    case kRegIrqEnable:
      irq_enable = data & irq_mask();
      return true;
    case kRegEpochPeriod:
      epoch_period = data;
      return true;
    case kRegEpochNextLo:
      epoch_next = (epoch_next & 0xFFFFFFFF00000000ull) | data;
      return true;
    case kRegEpochNextHi:
      epoch_next = (epoch_next & 0xFFFFFFFFull) | (uint64_t(data) << 32);
      return true;
    case kRegEpochCtrl:
      epoch_enable = data & 1;
      return true;
    case kRegMeasRelease:
      if (!meas_full[meas_read] || rec.meas_enabled()) return false;
      meas_full[meas_read] = false;
      meas_read ^= 1;
      return true;
    default:
      break;
  }
  if (FrontEndModel::owns(addr)) return fe.write(addr, data);
  if (!RecModel::owns(addr)) return false;
  const bool okay = rec.write(addr, data);
  if (rec.meas_enabled()) hand_banks_to_writer();
  return okay;
}

// Coefficient banks

uint32_t ModelImpl::coef_busy(int channel) const {
  const SlotState &s = slots[channel];
  uint32_t busy = 0;
  if (s.active || s.arming) busy |= 1u << (s.active_set.coef_bank ? 1 : 0);
  for (uint8_t bank : coef_in_flight[channel]) busy |= 1u << bank;
  return busy;
}

// COEF_STATUS and the refusal of a write to a busy bank; other accesses are
// left to the loop units
bool ModelImpl::coef_access(uint32_t addr, bool write, uint32_t &data, bool &handled) {
  handled = false;
  if (addr < kCoefBlock || addr >= kCoefBlockEnd || (addr & 3) != 0) return false;
  const int slot = (addr >> 8) & 15;
  const uint32_t offset = addr & 0xFF;
  if (slot >= kNumSlots) return false;
  const int channel = int((addr - kCoefBlock) >> 12) * kNumSlots + slot;
  if (offset == kCoefStatus) {
    // Answer as the rest of the block does when the loop units are absent
    handled = true;
    uint32_t word = 0;
    if (!loops->read(addr & ~0xFFu, word)) {
      data = 0;
      return false;
    }
    data = write ? 0 : coef_busy(channel);
    return true;
  }
  if (!write || offset > kCoefLastWord) return false;
  if (coef_busy(channel) & (1u << (offset / kCoefBankBytes))) {
    handled = true;
    return false;
  }
  return false;
}

// The writer reads and frees every readable bank, oldest first
void ModelImpl::hand_banks_to_writer() {
  while (meas_full[meas_read]) {
    rec.meas_record(meas_sample[meas_read], meas[meas_read].data(), kNumChannels);
    meas_full[meas_read] = false;
    meas_read ^= 1;
  }
}

bool ModelImpl::read(uint32_t addr, uint32_t &data) {
  data = 0;
  if (addr & 3) return false;

  // Channel block
  if (addr >= kChannelBase && addr < kChannelEnd) {
    int engine = (addr - kChannelBase) >> 12;
    int slot = (addr >> 8) & 15;
    if (slot >= kNumSlots) return false;
    bool ok = read_channel(engine * kNumSlots + slot, addr & 0xFF, data);
    if (!ok) data = 0;
    return ok;
  }

  // Code memory aperture
  if (addr >= kCodeBase && addr < kCodeEnd) {
    int engine = (addr - kCodeBase) >> 16;
    int slot = (addr >> 12) & 15;
    if (slot >= kNumSlots) return false;
    const CodeMemory &mem = code[engine * kNumSlots + slot];
    uint32_t offset = addr & 0xFFF;
    if (offset < 4 * kCodeWords) {
      data = mem.pilot[offset / 4];
    } else if (offset >= 0x800 && offset < 0x800 + 4 * kCodeWords) {
      data = mem.data[(offset - 0x800) / 4];
    } else if (offset >= 0xE00 && offset < 0xE00 + 4 * kOverlayWords) {
      data = mem.overlay[(offset - 0xE00) / 4];
    } else {
      return false;
    }
    return true;
  }

  // Loop units and hooked blocks
  if (loops && loops->decodes(addr)) {
    bool handled = false;
    const bool okay = coef_access(addr, false, data, handled);
    if (handled) return okay;
    bool ok = loops->read(addr, data);
    if (!ok) data = 0;
    return ok;
  }
  if (block && block->decodes(addr)) {
    bool ok = block->read(addr, data);
    if (!ok) data = 0;
    return ok;
  }

  // Global, timebase and front end
  switch (addr) {
    case kRegId:
      data = kId;
      return true;
    case kRegVersion:
      data = kVersion;
      return true;
    case kRegConfig:
      data = kConfig;
      return true;
    case kRegIrqStatus:
      data = irq_status;
      return true;
    case kRegIrqEnable:
      data = irq_enable;
      return true;
    case kRegSampleLo:
      data = uint32_t(sample);
      sample_hi = uint32_t(sample >> 32);
      return true;
    case kRegSampleHi:
      data = sample_hi;
      return true;
    case kRegEpochPeriod:
      data = epoch_period;
      return true;
    case kRegEpochNextLo:
      data = uint32_t(epoch_next);
      return true;
    case kRegEpochNextHi:
      data = uint32_t(epoch_next >> 32);
      return true;
    case kRegEpochCtrl:
      data = epoch_enable;
      return true;
    case kRegMeasStatus:
      data = uint32_t(meas_full[0]) | (uint32_t(meas_full[1]) << 1) |
             (uint32_t(meas_read) << 2);
      return true;
    case kRegMeasRelease:
      return true;
    case kRegMeasSampleLo:
      if (meas_full[meas_read]) data = uint32_t(meas_sample[meas_read]);
      return true;
    case kRegMeasSampleHi:
      if (meas_full[meas_read]) data = uint32_t(meas_sample[meas_read] >> 32);
      return true;
    case kRegEpochDrops:
      data = epoch_drops;
      return true;
    case kRegFeStatus:
      data = uint32_t(strobe_recent) | fe.status_bits();
      return true;
    default:
      if (FrontEndModel::owns(addr)) return fe.read(addr, data);
      return RecModel::owns(addr) && rec.read(addr, data);
  }
}

// Public interface

Model::Model() : impl_(new ModelImpl) {}
Model::~Model() { delete impl_; }

void Model::reset_core() { impl_->reset(); }
void Model::strobe(int8_t adc_i, int8_t adc_q) { impl_->strobe(adc_i, adc_q); }
bool Model::write(uint32_t addr, uint32_t data) { return impl_->write(addr, data); }
bool Model::read(uint32_t addr, uint32_t &data) { return impl_->read(addr, data); }

bool Model::write_in_rotation(uint32_t addr, uint32_t data) {
  impl_->in_rotation = true;
  const bool okay = impl_->write(addr, data);
  impl_->in_rotation = false;
  return okay;
}
void Model::update(const UpdateRecord &record) { impl_->update(record); }

uint64_t Model::next_sample() const { return impl_->sample; }
int8_t Model::last_i() const { return impl_->last_i; }
int8_t Model::last_q() const { return impl_->last_q; }
bool Model::last_epoch() const { return impl_->last_epoch; }
std::deque<DumpRecord> &Model::dumps() { return impl_->dumps; }
uint32_t Model::irq_status() const { return impl_->irq_status; }
bool Model::irq() const { return (impl_->irq_status & impl_->irq_enable) != 0; }

RecModel &Model::rec() { return impl_->rec; }
FrontEndModel &Model::front_end() { return impl_->fe; }

void Model::observe_epoch(bool taken) {
  impl_->epoch_observed = true;
  impl_->epoch_taken = taken;
}

uint32_t Model::unpredictable(uint32_t addr, bool &response) const {
  response = false;
  if (RecModel::owns(addr)) return impl_->rec.unpredictable(addr, response);
  bool block_response = false;
  const uint32_t block = impl_->block ? impl_->block->unpredictable(addr, block_response) : 0;
  if (block_response) response = true;
  if (impl_->block && impl_->block->decodes(addr)) return block;
  if (addr == kRegIrqStatus) {
    return block | kIrqRing0Written | kIrqRing1Written | kIrqRing0Threshold | kIrqRing1Threshold | kIrqRecordDrop;
  }

  // Banks the writer owns are freed at memory speed
  if (!impl_->rec.meas_enabled()) return 0;
  if (addr == kRegMeasStatus || addr == kRegMeasSampleLo || addr == kRegMeasSampleHi) return 0xFFFFFFFF;
  const uint32_t offset = addr & 0xFF;
  if (addr >= kChannelBase && addr < kChannelEnd && offset >= kMeasPeriod && offset <= kMeasState) {
    response = true;
    return 0xFFFFFFFF;
  }
  return 0;
}

void Model::raise_irq(uint32_t bits) { impl_->irq_status |= bits & impl_->irq_mask(); }

void Model::sample_gap() {
  impl_->strobe_recent = false;
  if (impl_->any_strobe) impl_->irq_status |= kIrqSampleGap;
  if (impl_->block) impl_->block->sample_gap();
}

void Model::dump_overrun(int channel) {
  if (channel < 0 || channel >= kNumChannels) return;
  impl_->slots[channel].flags |= kFlagDumpOverrun;
  impl_->irq_status |= kIrqDumpOverrun;
}

bool Model::last_epoch_dropped() const { return impl_->last_epoch_dropped; }
int Model::last_epoch_bank() const { return impl_->last_epoch_bank; }
bool Model::meas_full(int bank) const { return impl_->meas_full[bank & 1]; }
uint64_t Model::meas_sample(int bank) const { return impl_->meas_sample[bank & 1]; }

const MeasRecord &Model::meas(int bank, int channel) const {
  return impl_->meas[bank & 1][channel];
}

const SlotState &Model::slot(int channel) const { return impl_->slots[channel]; }

void Model::attach_loops(LoopHook *hook) { impl_->loops = hook; }

void Model::track_coef_results(bool on) {
  impl_->coef_tracking = on;
  for (auto &banks : impl_->coef_in_flight) banks.clear();
}

void Model::coef_result_left(int channel) {
  if (channel < 0 || channel >= kNumChannels) return;
  auto &banks = impl_->coef_in_flight[channel];
  if (!banks.empty()) banks.pop_front();
}

uint32_t Model::coef_busy(int channel) const {
  if (channel < 0 || channel >= kNumChannels) return 0;
  return impl_->coef_busy(channel);
}
void Model::attach_block(BlockHook *hook) { impl_->block = hook; }

}  // namespace cg
