// Composite replicas and their correlation losses

#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "cg_model.h"

namespace cg {

enum class PilotKind { kCboc, kTmboc };

// Local waveform rho x + beta y of the two-correlator method, with x the
// BOC(1,1) and y the BOC(6,1) subcarrier. A blanked x is zero on the TMBOC
// BOC(6,1) chips and a blanked y is zero on the other chips.
struct LocalWaveform {
  double rho = 1.0;
  double beta = 0.0;
  bool blank_x = false;
  bool blank_y = false;
};

// Local waveform of a pilot tap for a pilot_sel value, and of a BOC(6,1) tap
LocalWaveform pilot_tap_waveform(uint8_t pilot_sel);
LocalWaveform boc61_tap_waveform(bool blank);

// Matched local waveform of each pilot
LocalWaveform matched_waveform(PilotKind pilot);

// Post-correlation SNR degradation of a local waveform against a pilot,
// relative to the matched waveform, as a power ratio and in dB
double snr_degradation(PilotKind pilot, const LocalWaveform &local);
double snr_degradation_db(PilotKind pilot, const LocalWaveform &local);

// Pilot code of one satellite as the host loads it
struct PilotCode {
  std::vector<uint8_t> chips;    // 1 means chip -1
  std::vector<uint8_t> overlay;  // one bit per code period
  uint64_t mask = 0;             // 33-bit TMBOC mask
  uint8_t code_ms = 4;
};

// Handoff of one open-loop channel
struct OpenLoopStart {
  uint64_t apply = 0;
  uint32_t carr_phase = 0;
  int32_t carr_freq = 0;
  uint32_t code_freq = 0;
  uint32_t code_frac = 0;
  uint16_t chip_in_ms = 0;
  uint8_t ms_in_code = 0;
  uint16_t overlay_index = 0;
  bool overlay_wipe = true;
  bool b6_invert = false;
};

// Double-precision correlation of one channel's wiped-off samples with a
// composite local waveform at several tap offsets, one sum per millisecond.
// The channel runs open loop from its handoff with 1 ms dumps.
class CompositeCorrelator {
 public:
  struct Sum {
    uint64_t sample = 0;  // dump sample that ends the millisecond
    std::vector<double> i;
    std::vector<double> q;
    std::vector<double> energy;  // sum of r^2 (cos^2 + sin^2), the noise gain of a rail
  };

  CompositeCorrelator(const PilotCode &code, const OpenLoopStart &start, const LocalWaveform &local,
                      const std::vector<int8_t> &offsets);

  // Requantized sample n; samples must come in order without gaps
  void sample(uint64_t n, int8_t i, int8_t q);

  const std::vector<Sum> &sums() const { return sums_; }

 private:
  double replica(int8_t offset) const;
  bool advance();  // true on a millisecond boundary

  PilotCode code_;
  OpenLoopStart start_;
  LocalWaveform local_;
  std::vector<int8_t> offsets_;

  // Open-loop NCO state, named as in the slot state table
  uint32_t carr_phase_ = 0;
  uint32_t code_frac_ = 0;
  uint32_t chip_ = 0;
  uint32_t chip_in_ms_ = 0;
  uint32_t ms_in_code_ = 0;
  uint32_t mod33_ = 0;
  uint32_t overlay_index_ = 0;
  bool running_ = false;

  Sum current_;
  std::vector<Sum> sums_;
};

}  // namespace cg
