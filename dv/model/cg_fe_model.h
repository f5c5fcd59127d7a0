// Sample front-end model

#pragma once

#include <array>
#include <complex>
#include <cstdint>

namespace cg {

// IRQ_STATUS bits of the front end
constexpr uint32_t kIrqNotchLock = 1u << 16;
constexpr uint32_t kIrqBlankRate = 1u << 17;

// Staged settings, as their registers read
struct FeSettings {
  uint32_t stage = 0;
  uint32_t dc_ctrl = 10;
  uint32_t blank_ctrl = 0x00000FFF;
  uint32_t blank_auto = 0xFFFF0010;
  uint32_t agc_ctrl = 0x00701010;
  uint32_t agc_target = 0x00004008;
  uint32_t notch_sep = 1638;
  std::array<uint32_t, 2> notch_ctrl{0x0808E600, 0x0808E600};
  std::array<uint32_t, 2> notch_init{0x338725F5, 0xCC7925F5};
  std::array<uint32_t, 2> notch_det{0x01000000, 0x01000000};
  bool operator==(const FeSettings &) const = default;
};

// FE_STAGE fields
enum FeStageBit : uint32_t {
  kStageDc = 1u << 0,
  kStageBlank = 1u << 1,
  kStageBlankAuto = 1u << 2,
  kStageAgc = 1u << 3,
  kStageAgcFreeze = 1u << 4,
  kStageRoundSym = 1u << 5,
  kStageReqBypass = 1u << 6,
};

// One complex notch, in the words of the specification
struct NotchState {
  int32_t zr = 0, zi = 0;  // 26 bits, 2^-24
  int32_t f1r = 0, f1i = 0, f2r = 0, f2i = 0, e1r = 0, e1i = 0;
  uint32_t pow = 0;
  bool locked = false;

  // Cascade error of notch 1: resonator three samples back and the errors
  // of notch 2 one and two samples back, with their valid flags
  int32_t f3r = 0, f3i = 0, c1r = 0, c1i = 0, c2r = 0, c2i = 0;
  bool v1 = false, v2 = false;
  bool operator==(const NotchState &) const = default;

  int32_t zsr() const { return zr >> 10; }
  int32_t zsi() const { return zi >> 10; }
};

// Notch 1, notch 2 and the separation rule on 12-bit words, shared by the
// chain model and the notch bench's vector writer
class NotchPair {
 public:
  // Load z from NOTCHn_INIT and clear the rest, on a mode change from 0
  void start(int n, uint32_t init, uint32_t &irq);

  // One sample through both notches with the settings in force; the words
  // are replaced by the output of notch 2
  void step(const FeSettings &settings, int32_t &i, int32_t &q, uint32_t &irq);

  const NotchState &notch(int n) const { return notch_[n]; }
  bool applied(int n) const { return applied_[n]; }
  int32_t first_i() const { return first_i_; }
  int32_t first_q() const { return first_q_; }

 private:
  void stage(const FeSettings &settings, int n, int32_t &xr, int32_t &xi, int32_t &er_out, int32_t &ei_out,
             uint32_t &irq);

  std::array<NotchState, 2> notch_{};
  std::array<bool, 2> applied_{};
  int32_t first_i_ = 0;
  int32_t first_q_ = 0;
};

// Bit-exact core-side front end, from the FIFO register to the requantized
// strobe rails. It is a plain value, so the harness can copy it to try a
// run of ADC samples without touching the model.
class FrontEndModel {
 public:
  FrontEndModel() = default;

  // Core reset: every register and filter state to its reset value
  void reset();

  // One ADC sample through the chain; it takes the next sample index
  void step(int8_t adc_i, int8_t adc_q);
  int8_t out_i() const { return out_i_; }
  int8_t out_q() const { return out_q_; }
  uint64_t next_index() const { return index_; }

  // Registers of the front-end block, FE_STATUS excepted; false means SLVERR
  static bool owns(uint32_t addr);
  bool write(uint32_t addr, uint32_t data);
  bool read(uint32_t addr, uint32_t &data) const;

  // The sample of an immediate FE_COMMIT depends on cycle timing, so the
  // harness names it before the write reaches the model
  void commit_on(uint32_t index) {
    immediate_at_ = index;
    immediate_known_ = true;
  }

  // IRQ_STATUS bits raised since the last call
  uint32_t take_irq() {
    const uint32_t bits = irq_;
    irq_ = 0;
    return bits;
  }

  // FE_STATUS bits 1 to 3
  uint32_t status_bits() const;

  // Values of the stages for the last sample, 12-bit words per rail
  struct Taps {
    int32_t in_i = 0, in_q = 0;        // 16 * adc
    int32_t dc_i = 0, dc_q = 0;        // after DC removal
    int32_t blank_i = 0, blank_q = 0;  // after the blanker
    int32_t n1_i = 0, n1_q = 0;        // after notch 1
    int32_t n2_i = 0, n2_q = 0;        // after notch 2, the acquisition tap
    bool blanked = false;
    bool clipped = false;
    std::array<bool, 2> applied{};
  };
  const Taps &taps() const { return taps_; }

  const NotchState &notch(int n) const { return notches_.notch(n); }
  const FeSettings &active() const { return active_; }
  uint8_t scale() const { return scale_; }
  uint8_t gain() const { return gain_; }
  uint32_t blank_count() const { return blank_count_; }
  uint32_t clips() const { return clips_; }
  uint32_t threshold() const { return threshold_in_force(); }
  bool commit_pending() const { return pending_; }

 private:
  void take_commit();
  int32_t dc_stage(int rail, int32_t x);
  int8_t requantize_rail(int32_t x, bool &clipped) const;
  void end_window();
  int window_exponent() const;
  uint32_t threshold_in_force() const;

  uint64_t index_ = 0;

  // Registers
  FeSettings staged_;
  FeSettings active_;
  uint8_t scale_ = 16;
  uint8_t gain_ = 32;
  uint32_t apply_ = 0;
  uint32_t applied_ = 0;
  bool pending_ = false;
  bool pending_timed_ = false;
  uint32_t pending_at_ = 0;
  uint32_t immediate_at_ = 0;
  bool immediate_known_ = false;

  // Stage state
  std::array<int32_t, 2> dc_{};
  uint32_t hold_ = 0;
  uint32_t blank_count_ = 0;
  uint32_t auto_threshold_ = 0;
  bool auto_valid_ = false;
  NotchPair notches_;
  uint32_t clips_ = 0;

  // AGC window
  uint64_t window_samples_ = 0;
  uint32_t window_high_ = 0;
  uint32_t window_low_ = 0;
  uint32_t window_blanked_ = 0;
  uint64_t window_magnitude_ = 0;  // of the samples the blanker passed
  uint64_t window_passed_ = 0;
  uint64_t window_nonzero_ = 0;
  uint32_t agc_high_ = 0;
  uint32_t agc_low_ = 0;
  uint32_t blank_window_ = 0;
  uint32_t agc_windows_ = 0;

  int8_t out_i_ = 0;
  int8_t out_q_ = 0;
  uint32_t irq_ = 0;
  Taps taps_;
};

// Double-precision twin of DC removal and the two notches, with the same
// structure and no rounding or saturation, for the performance figures
class FrontEndTwin {
 public:
  struct Notch {
    bool on = false;
    double a = 230.0 / 256.0;
    double step = std::ldexp(1.0, -8 - 24);  // 2^-mu in units of z
    std::complex<double> z{0.0, 0.0};
    std::complex<double> f1{}, f2{}, e1{};
    std::complex<double> f3{}, c1{}, c2{};
    bool v1 = false, v2 = false;
  };

  // Settings as the registers hold them
  void configure(const FeSettings &settings);
  std::complex<double> step(std::complex<double> x);
  const Notch &notch(int n) const { return notch_[n]; }

 private:
  std::complex<double> notch_step(Notch &notch, std::complex<double> x, bool cascade);

  bool dc_on_ = false;
  double dc_gain_ = 1.0 / 1024.0;
  std::complex<double> dc_{};
  std::array<Notch, 2> notch_{};
};

// Frequency in Hz of a notch zero in units of 2^-14
double notch_frequency(int32_t zsr, int32_t zsi);

}  // namespace cg
