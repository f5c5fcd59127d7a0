// Chlef-GNSS transaction-level model

#pragma once

#include <array>
#include <cstdint>
#include <deque>

namespace cg {

constexpr int kNumEngines = 4;
constexpr int kNumSlots = 10;
constexpr int kNumChannels = kNumEngines * kNumSlots;
constexpr int kNumTaps = 9;
constexpr int kAccWidth = 26;
constexpr uint32_t kUpdateDelay = 512;

struct Settings {
  uint8_t pilot_sel = 0;
  bool b6_blank = false;
  bool b6_invert = false;
  uint8_t code_ms = 4;
  uint16_t overlay_len = 25;
  uint64_t mask = 0;  // 33 bits
  int8_t off_ve = 0, off_e = 0, off_l = 0, off_vl = 0, off_e6 = 0, off_l6 = 0;
  int16_t rho = 0, beta = 0;
  uint8_t tlp_mode = 0;
  bool coef_bank = false;
  bool operator==(const Settings &) const = default;
};

struct Acc {
  int32_t i = 0;
  int32_t q = 0;
  bool operator==(const Acc &) const = default;
};

struct DumpRecord {
  uint8_t channel = 0;
  uint64_t sample = 0;
  uint32_t period_count = 0;
  uint8_t ms_in_code = 0;
  uint16_t overlay_index = 0;
  int32_t carr_freq = 0;
  uint32_t code_freq = 0;
  Settings settings;
  uint8_t dump_ms = 0;
  bool overlay_wipe = false;
  bool saturated = false;
  bool restart = false;
  uint8_t cmd_seq = 0;
  uint8_t state = 0;
  bool overlay_bit = false;
  std::array<Acc, kNumTaps> acc{};
  bool operator==(const DumpRecord &) const = default;
};

struct UpdateRecord {
  uint8_t channel = 0;
  uint32_t apply = 0;
  uint8_t cmd_seq = 0;
  int32_t carr_freq = 0;
  uint32_t code_freq = 0;
  int8_t code_step = 0;
  int32_t carr_step = 0;
  uint16_t overlay_step = 0;
  uint8_t dump_ms = 1;
  bool overlay_wipe = false;
  uint8_t state = 0;
  uint8_t lock = 0;
  uint8_t cn0 = 0;
  bool operator==(const UpdateRecord &) const = default;
};

struct MeasRecord {
  bool active = false;
  uint8_t state = 0;
  uint8_t lock = 0;
  uint8_t cn0 = 0;
  uint32_t period_count = 0;
  uint16_t chip = 0;
  uint32_t code_frac = 0;
  uint32_t carr_cycles = 0;
  uint32_t carr_frac = 0;
  bool operator==(const MeasRecord &) const = default;
};

// Sticky event bits, in IRQ_STATUS order
enum IrqBit : uint32_t {
  kIrqSampleGap = 1u << 0,
  kIrqFifoOverflow = 1u << 1,
  kIrqDumpOverrun = 1u << 2,
  kIrqLateUpdate = 1u << 3,
  kIrqUpdateOverrun = 1u << 4,
  kIrqMeasReady = 1u << 5,
  kIrqEpochDrop = 1u << 6,
  kIrqStateChange = 1u << 7,
  kIrqChannelLost = 1u << 8,
};

// Requantizer of one 8-bit rail with the FE_CTRL scale
int8_t requantize(int8_t x, uint8_t scale);

// CH_FLAGS bits
enum ChannelFlag : uint32_t {
  kFlagDumpOverrun = 1u << 0,
  kFlagLateUpdate = 1u << 1,
  kFlagUpdateOverrun = 1u << 2,
  kFlagUpdateDiscard = 1u << 3,
};

// Host command kinds
enum CommandKind : uint8_t {
  kCmdNone = 0,
  kCmdHandoff = 1,
  kCmdNco = 2,
  kCmdStop = 3,
};

// Parameters copied from the CMD_* registers when a command is issued
struct Command {
  uint8_t kind = kCmdNone;
  uint32_t apply = 0;
  int32_t carr_freq = 0;
  uint32_t code_freq = 0;
  uint32_t carr_phase = 0;
  uint32_t code_frac = 0;
  uint16_t chip_in_ms = 0;
  uint8_t ms_in_code = 0;
  int8_t code_step = 0;
  uint16_t overlay_index = 0;
  uint32_t period_count = 0;
  uint8_t dump_ms = 0;
  bool overlay_wipe = false;
  bool stage = false;
};

// Visible state of one channel slot, named as in the slot state table
struct SlotState {
  bool active = false;
  bool arming = false;
  uint32_t carr_phase = 0;
  uint32_t carr_cycles = 0;
  int32_t carr_freq = 0;
  uint32_t code_frac = 0;
  uint32_t code_freq = 0;
  uint16_t chip = 0;
  uint16_t chip_in_ms = 0;
  uint8_t ms_in_code = 0;
  uint8_t mod33 = 0;
  uint32_t period_count = 0;
  uint16_t overlay_index = 0;
  uint8_t ms_count = 0;
  bool dump_due = false;
  bool rewound = false;
  uint8_t dump_ms = 0;
  bool overlay_wipe = false;
  uint8_t next_dump_ms = 0;
  bool next_wipe = false;
  bool next_valid = false;
  std::array<Acc, kNumTaps> acc{};
  bool saturated = false;
  bool restart = false;
  uint8_t cmd_seq = 0;
  uint8_t state = 0;
  uint8_t lock = 0;
  uint8_t cn0 = 0;
  Settings active_set;
  Settings shadow_set;
  bool committed = false;

  // Pending registers
  bool update_pending = false;
  bool update_late = false;
  UpdateRecord update;
  bool command_pending = false;
  Command command;

  // CH_FLAGS
  uint32_t flags = 0;

  // Overlay index of the prompt on the last correlated sample
  uint16_t prompt_overlay = 0;
};

// Units behind the dump arbiter (TLP, lock estimators, controller). The
// model hands every dump to an attached hook and delivers the update it
// returns to the dump's slot at once; the slot applies it on its apply
// sample. The hook also answers the register blocks it decodes.
class LoopHook {
 public:
  virtual ~LoopHook() = default;
  virtual bool decodes(uint32_t addr) const = 0;
  virtual bool write(uint32_t addr, uint32_t data) = 0;
  virtual bool read(uint32_t addr, uint32_t &data) = 0;
  virtual void reset() = 0;

  // Returns true when the dump produces an update; irq collects IRQ_STATUS bits
  virtual bool process(const DumpRecord &dump, UpdateRecord &update, uint32_t &irq) = 0;
};

// Register block of a unit that the model holds outside itself, such as the
// acquisition engine. It sees every strobe with the front end's acquisition
// tap, and it names the bits of its registers that depend on the design's
// timing.
class BlockHook {
 public:
  virtual ~BlockHook() = default;
  virtual bool decodes(uint32_t addr) const = 0;
  virtual bool write(uint32_t addr, uint32_t data) = 0;
  virtual bool read(uint32_t addr, uint32_t &data) = 0;
  virtual void reset() = 0;
  virtual void strobe(uint64_t n, int32_t tap_i, int32_t tap_q) = 0;
  virtual uint32_t unpredictable(uint32_t addr, bool &response) const = 0;
  virtual void sample_gap() {}
};

class ModelImpl;
class RecModel;
class FrontEndModel;

// Bit-exact model of the block as seen at its ports, registers and
// internal records. Time advances only by strobe(); register accesses and
// updates are applied between two strobes.
class Model {
 public:
  Model();
  ~Model();
  Model(const Model &) = delete;
  Model &operator=(const Model &) = delete;

  // Core reset: every register and slot to its reset value, sample index 0
  void reset_core();

  // One strobe carrying the ADC sample (8-bit rails) that produced it;
  // the model requantizes with its own FE_CTRL scale
  void strobe(int8_t adc_i, int8_t adc_q);

  // Host access applied before the next strobe; false means SLVERR
  bool write(uint32_t addr, uint32_t data);
  bool read(uint32_t addr, uint32_t &data);

  // Channel write that meets the rotation of the next strobe: the engine has
  // taken that strobe but not yet stepped the slot, so the lead of a command
  // counts from the next strobe's index
  bool write_in_rotation(uint32_t addr, uint32_t data);

  // Loop update delivered to a slot before the next strobe
  void update(const UpdateRecord &record);

  // Index the next strobe will carry
  uint64_t next_sample() const;

  // Requantized rails of the last strobe
  int8_t last_i() const;
  int8_t last_q() const;

  // Epoch flag of the last strobe
  bool last_epoch() const;

  // Dumps emitted so far, oldest first; the caller pops them
  std::deque<DumpRecord> &dumps();

  // Sticky IRQ_STATUS as the model holds it
  uint32_t irq_status() const;

  // Level of the irq output
  bool irq() const;

  // Events that depend on cycle timing are reported by the testbench.
  // sample_gap() clears FE_STATUS, raises SAMPLE_GAP after the first
  // strobe and passes the gap to the hooked block. dump_overrun() sets the
  // flags only, so the testbench also removes the dropped dump from dumps().
  void raise_irq(uint32_t bits);
  void sample_gap();
  void dump_overrun(int channel);

  // True when the last strobe carried an epoch that was dropped whole
  bool last_epoch_dropped() const;

  // Bank filled by the last epoch
  int last_epoch_bank() const;

  // Measurement banks
  bool meas_full(int bank) const;
  uint64_t meas_sample(int bank) const;
  const MeasRecord &meas(int bank, int channel) const;

  // Slot state between strobes
  const SlotState &slot(int channel) const;

  // Record path: rings, record sources, PPS and event marks
  RecModel &rec();

  // Front-end chain between the FIFO and the strobe rails
  FrontEndModel &front_end();

  // Epoch flag of the next strobe as the design showed it, which decides
  // epoch drops while the record writer owns the banks
  void observe_epoch(bool taken);

  // Register bits, and possibly the response, that depend on memory timing
  uint32_t unpredictable(uint32_t addr, bool &response) const;
  // Close the loops through a hook, or open them with nullptr
  void attach_loops(LoopHook *hook);

  // A dump holds the coefficient bank it names until its result leaves the
  // TLP. Without tracking the result leaves with the dump; with it the
  // testbench reports every result on the TLP stream, in stream order.
  void track_coef_results(bool on);
  void coef_result_left(int channel);

  // COEF_STATUS of a channel: bit b set while bank b is busy
  uint32_t coef_busy(int channel) const;

  // Answer a register block through a hook
  void attach_block(BlockHook *hook);

 private:
  ModelImpl *impl_;
};

}  // namespace cg
