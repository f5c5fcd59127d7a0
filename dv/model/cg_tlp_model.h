// Tracking-loop processor model

#pragma once

#include <array>
#include <cstdint>

#include "cg_model.h"

namespace cg {

constexpr int kCoefBanks = 2;
constexpr int kCoefSets = 2;
constexpr int kCoefWords = 8;
constexpr uint32_t kCoefBase = 0x30000;
constexpr uint32_t kAidFactor = 2788952;
constexpr int kCordicSteps = 24;

// Coefficient word index k
enum CoefIndex : int {
  kCoefP = 0,
  kCoefF = 1,
  kCoefR = 2,
  kCoefFf = 3,
  kCoefFr = 4,
  kCoefCi = 5,
  kCoefCp = 6,
};

// tlp_mode fields
enum CodeDiscriminator : uint8_t {
  kCodeDot = 0,
  kCodeEmlPower = 1,
  kCodeDoubleDelta = 2,
  kCodeTm61 = 3,
};

enum CarrierDiscriminator : uint8_t {
  kCarrierCostas = 0,
  kCarrierPll = 1,
  kCarrierFll = 2,
};

constexpr uint8_t kModeCombine = 1u << 2;
constexpr uint8_t kModeAssist = 1u << 5;
constexpr uint8_t kModeTrackSet = 1u << 6;
constexpr uint8_t kModeClosedLoop = 1u << 7;

constexpr uint8_t tlp_mode(uint8_t code, bool combine, uint8_t carrier, bool assist, bool track,
                           bool closed_loop) {
  return static_cast<uint8_t>((code & 3) | (combine ? kModeCombine : 0) | ((carrier & 3) << 3) |
                              (assist ? kModeAssist : 0) | (track ? kModeTrackSet : 0) |
                              (closed_loop ? kModeClosedLoop : 0));
}

struct CoefWord {
  int16_t mantissa = 0;
  uint8_t shift = 0;  // 6 bits
  bool operator==(const CoefWord &) const = default;
};

using CoefSet = std::array<CoefWord, kCoefWords>;

// Channel states as the dump and the update carry them
enum ChannelState : uint8_t {
  kStateIdle = 0,
  kStateWaiting = 1,
  kStatePullIn = 2,
  kStateOverlaySync = 3,
  kStateLock = 4,
  kStateReacquire = 5,
  kStateLost = 6,
};

// The mode the TLP runs a dump with. Pull-in, overlay sync and
// reacquisition force Costas with FLL assist on the pull-in set.
uint8_t effective_mode(uint8_t tlp_mode, uint8_t state);

// Dump fields carried through the TLP, as cg_loop_info_t; loop_info()
// fills them from a dump
struct LoopInfo {
  uint8_t state = 0;
  uint8_t ms_in_code = 0;
  uint16_t overlay_index = 0;
  bool overlay_bit = false;
  uint8_t code_ms = 0;
  uint16_t overlay_len = 0;
  int8_t off_ve = 0;
  int8_t off_vl = 0;
  bool saturated = false;
  int16_t ve_i = 0, ve_q = 0;
  int16_t p_i = 0, p_q = 0;
  int16_t vl_i = 0, vl_q = 0;
  bool operator==(const LoopInfo &) const = default;
};

LoopInfo loop_info(const DumpRecord &dump);

// One result record, field for field as cg_tlp_result_t
struct TlpResult {
  uint8_t channel = 0;
  uint64_t sample = 0;
  uint8_t cmd_seq = 0;
  bool restart = false;
  bool closed_loop = false;
  uint8_t exponent = 0;
  int16_t prompt_i = 0;
  int16_t prompt_q = 0;
  int32_t phase_error = 0;
  int32_t freq_error = 0;
  int32_t code_error = 0;  // 18 bits
  int32_t carr_freq = 0;
  uint32_t code_freq = 0;
  int32_t carr_step = 0;
  uint8_t dump_ms = 0;
  bool overlay_wipe = false;
  bool operator==(const TlpResult &) const = default;
};

// Loop state of one channel
struct TlpLoopState {
  int64_t rate = 0;       // R, 48 bits
  int32_t code_term = 0;  // K
  int16_t prev_i = 0;
  int16_t prev_q = 0;
  bool prev_valid = false;
};

// Arithmetic blocks of the datapath, exposed for the self-test
namespace tlp {

uint32_t cordic_angle(int k);
int normalize_shift(const std::array<Acc, kNumTaps> &acc);
int normalize_shift(int64_t a, int64_t b);
int16_t combine(int16_t x, int16_t x6, int16_t rho, int16_t beta);
int32_t divide(int64_t numerator, int64_t denominator);
int32_t cordic(int32_t a, int32_t b, bool four_quadrant);
int64_t term(int64_t e, CoefWord c);
int64_t clamp(int64_t v, int64_t lo, int64_t hi);

}  // namespace tlp

// Bit-exact model of cg_tlp: coefficient registers and per-channel loop
// state, one result per dump in the order the dumps are taken
class TlpModel {
 public:
  TlpModel();

  // Reset of the unit. Coefficients are not reset, and the loop state is
  // left as it stands because it is only defined after a restart dump.
  void reset();

  // Register bus access to the coefficient block; false means error
  bool write(uint32_t addr, uint32_t data);
  bool read(uint32_t addr, uint32_t &data) const;

  TlpResult process(const DumpRecord &dump);

  CoefWord &coef(int channel, int bank, int set, int k) { return coefs_[channel][bank][set][k]; }
  const CoefWord &coef(int channel, int bank, int set, int k) const {
    return coefs_[channel][bank][set][k];
  }
  const TlpLoopState &state(int channel) const { return state_[channel]; }

  static bool decode(uint32_t addr, int &channel, int &bank, int &set, int &k);
  static uint32_t address(int channel, int bank, int set, int k);

 private:
  std::array<std::array<std::array<CoefSet, kCoefSets>, kCoefBanks>, kNumChannels> coefs_{};
  std::array<TlpLoopState, kNumChannels> state_{};
};

// Result of the double-precision twin, in the units of TlpResult
struct TwinResult {
  double prompt_i = 0;
  double prompt_q = 0;
  double phase_error = 0;
  double freq_error = 0;
  double code_error = 0;
  double carr_freq = 0;
  double code_freq = 0;
  double carr_step = 0;
};

struct TwinLoopState {
  double rate = 0;
  double code_term = 0;
  double prev_i = 0;
  double prev_q = 0;
  bool prev_valid = false;
};

// The same loops on doubles with no shift, rounding or clamping, an exact
// arctangent and an exact quotient. It takes its coefficients from a
// TlpModel so both run on the same words.
class TlpTwin {
 public:
  explicit TlpTwin(const TlpModel &coefs) : coefs_(coefs) {}

  TwinResult process(const DumpRecord &dump);
  const TwinLoopState &state(int channel) const { return state_[channel]; }

 private:
  const TlpModel &coefs_;
  std::array<TwinLoopState, kNumChannels> state_{};
};

}  // namespace cg
