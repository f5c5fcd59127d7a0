// Prompt replicas of the closed-loop trials

#pragma once

#include <cstdint>
#include <vector>

#include "harness.h"
#include "loop_plan.h"
#include "synth.h"

namespace tb {

const char *replica_name(PromptReplica replica);

// Lock estimator and controller settings at their reset values, which the
// specification gives for tracking down to 35 dB-Hz
CommonPlan reset_plan();

// Loop plan of one replica: the dot product on BOC(1,1) taps, TM61, or the
// dot product on the dual combination, each with the pilot PLL in lock and
// the CN0_OFFSET of the whole-signal scale
LoopPlan replica_plan(const Satellite &sat, PromptReplica replica, int track_ms,
                      const PullInGains &pull_in = {});

// Channel settings of one replica. The combination takes its BOC(6,1) early
// and late taps at the offsets of the BOC(1,1) pair, so that each combined
// tap is the composite replica at one offset.
cg::Settings replica_settings(const Satellite &sat, PromptReplica replica, uint8_t tlp_mode);

// Load code, settings and loop plan into a channel
void prepare_replica(Harness &h, int channel, const Satellite &sat, PromptReplica replica, const LoopPlan &plan);

void write_checked(Harness &h, const std::vector<RegWrite> &writes);

}  // namespace tb
