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
  cg::CtrlConfig ctrl;
  uint8_t tlp_mode = 0;
};

// Gains for 1 ms pull-in dumps and the track dump period, in the terms of
// the coefficient words
LoopPlan loop_plan(int track_dump_ms, bool overlay_known, int sync_periods);

// Lock estimator settings shared by every channel of the tests
cg::LockConfig lock_plan();

// Register writes that program a plan into a channel (coefficient bank 0)
std::vector<RegWrite> loop_writes(int channel, const LoopPlan &plan);
std::vector<RegWrite> lock_writes(const cg::LockConfig &config);

// Coefficient word of a real gain, with the largest mantissa that fits
cg::CoefWord gain_word(double gain);

}  // namespace tb
