// Loop settings of the closed-loop tests

#pragma once

#include <cstdint>
#include <utility>
#include <vector>

#include "cg_loop_model.h"
#include "cg_tlp_model.h"

namespace tb {

using RegWrite = std::pair<uint32_t, uint32_t>;

struct LoopPlan {
  cg::CoefSet pull_in{};
  cg::CoefSet track{};
  uint8_t tlp_mode = 0;
  cg::ChannelConfig channel;
};

// Pull-in set: bandwidths, FLL assist gain per millisecond of dump, and the
// dump period the gains are designed for (0 for one code period)
struct PullInGains {
  double pll_hz = 10.0;
  double dll_hz = 1.0;
  double fll_per_ms = 0.002;
  int design_ms = 0;
  bool dll_integrator = true;
};

// Pull-in set for a handoff from the FFT search, which can be a bin and a
// sample off. The gains are designed for the 1 ms pull-in dumps, the FLL
// assist is strong, and the DLL has no integrator, so that pulling in the
// code phase winds no code rate into it (carrier aiding keeps the rate).
constexpr PullInGains kAcqPullIn{40.0, 10.0, 0.05, 1, false};

// Gains for the pull-in set, which also runs overlay sync on dumps of one
// code period, and for the track dump period, as coefficient words
constexpr double kTrackPllHz = 5.0;
constexpr double kTrackDllHz = 0.5;
LoopPlan loop_plan(int code_ms, int track_ms, bool overlay_search, double track_pll_hz = kTrackPllHz,
                   double track_dll_hz = kTrackDllHz, const PullInGains &pull_in = {});

// Replica on the pilot prompt, as the lock estimators see it
enum class PromptReplica { kBoc11, kTm61, kCombined };

// CN0_OFFSET that refers the pilot prompt's C/N0 to the whole signal: the
// pilot's share of the power and the replica's correlation loss, in 1/32 dB
uint8_t cn0_offset(bool galileo, PromptReplica replica);

// Dual-correlator weights in proportion to the incoming pilot components
void combined_weights(bool galileo, int16_t &rho, int16_t &beta);

// Lock estimator and controller settings shared by every channel
struct CommonPlan {
  cg::LockConfig lock;
  cg::CtrlConfig ctrl;
};
CommonPlan common_plan();

// Register writes that program a plan into a channel's coefficient bank
// and the common block
std::vector<RegWrite> loop_writes(int channel, const LoopPlan &plan, int bank = 0);
std::vector<RegWrite> common_writes(const CommonPlan &plan);

// Coefficient word of a real gain, with the largest mantissa that fits
cg::CoefWord gain_word(double gain);

}  // namespace tb
