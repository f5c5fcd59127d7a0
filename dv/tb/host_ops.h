// Channel programming through the host port

#pragma once

#include <cstdint>
#include <vector>

#include "cg_model.h"
#include "harness.h"
#include "synth.h"

namespace tb {

// Settings that suit a satellite kind: BOC(1,1) pilot taps and TM61 taps
cg::Settings settings_for(const Satellite &sat);

uint32_t replica_word(const cg::Settings &settings);
uint32_t taps_word(const cg::Settings &settings);
uint32_t taps6_word(const cg::Settings &settings);
uint32_t weights_word(const cg::Settings &settings);
uint32_t tlp_word(const cg::Settings &settings);

// Write the shadow set and commit it; false if any write answered SLVERR
bool write_settings(Harness &h, int channel, const cg::Settings &settings, bool commit = true);

// Load pilot, data and overlay code of a satellite into a channel
void load_code(Harness &h, int channel, const Satellite &sat);

// Handoff parameters in the CMD_* registers
struct HandoffCommand {
  HandoffPosition position;
  uint32_t apply = 0;
  uint8_t dump_ms = 1;
  bool overlay_wipe = true;
};

// Program and issue a handoff; returns the CMD_ISSUE response
bool issue_handoff(Harness &h, int channel, const HandoffCommand &command);

// Handoff onto a satellite, starting the given number of samples ahead
HandoffCommand plan_handoff(Harness &h, int sat_index, uint64_t lead, uint8_t dump_ms, bool wipe);

// A channel handed off onto a satellite
struct Tracking {
  int channel = 0;
  int sat = 0;
  HandoffCommand handoff;
};

// Load code and settings, then hand the channel off onto the satellite
Tracking start_channel(Harness &h, int channel, int sat_index, uint8_t dump_ms, bool wipe,
                       const cg::Settings *settings = nullptr, uint64_t lead = 400);

// Run until a channel has given count more dumps compared
void run_dumps(Harness &h, int channel, uint64_t count);

// Mean tap powers of a dump log, from a given dump on
struct CorrelationSummary {
  double prompt = 0;    // |P|^2
  double edge = 0;      // mean of |VE|^2 and |VL|^2
  double prompt_i = 0;  // |P.i|
  double prompt_q = 0;  // |P.q|
  int count = 0;
};
CorrelationSummary summarize(const std::vector<cg::DumpRecord> &dumps, size_t first);

struct NcoCommand {
  uint32_t apply = 0;
  int32_t carr_freq = 0;
  uint32_t code_freq = 0;
  int32_t carr_step = 0;
  int8_t code_step = 0;
  bool stage = false;
  uint8_t dump_ms = 1;
  bool overlay_wipe = false;
};

bool issue_nco(Harness &h, int channel, const NcoCommand &command);
bool issue_stop(Harness &h, int channel, uint32_t apply);

}  // namespace tb
