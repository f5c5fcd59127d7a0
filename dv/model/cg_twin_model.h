// Double-precision twin of the tracking loops

#pragma once

#include <array>
#include <complex>
#include <cstdint>
#include <vector>

#include "cg_model.h"
#include "cg_tlp_model.h"

namespace cg {

// Phases of one channel in chips and cycles since its handoff
struct TwinPhase {
  double code_chips = 0;
  double carr_cycles = 0;
};

// Code phase and accumulated carrier phase of a slot on the same scale
TwinPhase slot_phase(const SlotState &slot);

// Hardware effects a twin can take on, one at a time, to split its
// difference from the slot by cause
struct TwinEffects {
  bool table_wipe = false;
  bool tlp_discriminators = false;
  bool rounded_words = false;
  int table_bits = 4;
};

// One channel run on real numbers: exact wipeoff, replica signs from the
// exact code phase, unrounded sums and the loop equations of the TLP with no
// shift, rounding or clamping. It starts from a slot and its TLP loop state
// and then runs on its own.
class ChannelTwin {
 public:
  ChannelTwin() = default;

  void set_code(const std::vector<uint8_t> &pilot, const std::vector<uint8_t> &overlay);
  void set_effects(const TwinEffects &effects) { effects_ = effects; }
  void start(const SlotState &slot, const TlpLoopState &loop, const CoefSet &coefs);
  void stop() { active_ = false; }
  bool active() const { return active_; }

  // One sample, as a slot processes it
  void strobe(uint64_t n, int8_t i, int8_t q);

  TwinPhase phase() const;
  uint64_t dumps() const { return dumps_; }

 private:
  struct Pending {
    bool valid = false;
    uint64_t apply = 0;
    double carr_freq = 0;
    double code_freq = 0;
    double carr_step = 0;
  };

  void dump(uint64_t n);
  void tlp_discriminators(uint8_t mode, double &e_c, double &e_p, double &e_f);
  void correlate(int8_t i, int8_t q);
  void advance();
  int replica(double position, int offset, bool boc61, int blank) const;

  bool active_ = false;
  TwinEffects effects_;
  Settings set_;
  CoefSet coefs_{};
  std::vector<uint8_t> pilot_;
  std::vector<uint8_t> overlay_;

  // Phases; code_ is chips since chip 0 of the handoff's period 0
  double carr_ = 0;
  double carr_freq_ = 0;
  double code_ = 0;
  double code_freq_ = 0;
  double code_origin_ = 0;
  double carr_origin_ = 0;
  int64_t period_origin_ = 0;
  int overlay_origin_ = 0;

  int ms_count_ = 0;
  int64_t last_ms_ = 0;
  bool dump_due_ = false;
  int dump_ms_ = 1;
  bool wipe_ = false;
  int next_dump_ms_ = 1;
  bool next_wipe_ = false;
  bool next_valid_ = false;
  std::array<std::complex<double>, kNumTaps> acc_{};
  Pending pending_;
  uint64_t dumps_ = 0;

  // Loop state
  double rate_ = 0;
  double code_term_ = 0;
  std::complex<double> previous_{};
  bool previous_valid_ = false;
};

}  // namespace cg
