// Shared steps of the top-level tests

#include "test_util.h"

#include <algorithm>
#include <string>

#include "regmap.h"

namespace tb {

namespace {

int add_satellite(Harness &h, SignalKind kind, int code_ms, int overlay_len, double cn0) {
  Synth &synth = h.synth();
  const int sat = synth.add_satellite(kind, code_ms, overlay_len);
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  Satellite &s = synth.sat(sat);
  s.cn0_dbhz = cn0;
  s.doppler_hz = -4000.0 + 8000.0 * unit(h.rng());
  s.code_phase_chips = s.code_length() * unit(h.rng());
  s.carrier_phase_cycles = unit(h.rng());
  s.first_period = 1000 + static_cast<uint32_t>(h.rng()() % 100000);
  return sat;
}

}  // namespace

int add_galileo(Harness &h, double cn0, int overlay_len) {
  return add_satellite(h, SignalKind::kGalileoE1, 4, overlay_len, cn0);
}

int add_l1c(Harness &h, double cn0, int overlay_len) {
  return add_satellite(h, SignalKind::kGpsL1c, 10, overlay_len, cn0);
}

void place_at_chip(Harness &h, int sat, uint64_t sample, double chip) {
  Satellite &s = h.synth().sat(sat);
  const double k = static_cast<double>(h.synth_index_of(sample));
  s.code_phase_chips = chip - s.code_rate() * k / kSampleRate;
}

uint64_t next_dump_sample(Harness &h, int channel, uint64_t not_before) {
  h.sync_model();
  const cg::SlotState &slot = h.model().slot(channel);
  const uint64_t now = h.model().next_sample();
  if (!slot.active || slot.arming) throw TestAbort("channel " + std::to_string(channel) + " is not running");
  if (slot.dump_due && now >= not_before) return now;

  // Advance the prompt as step 6 does until a dump falls due
  uint32_t frac = slot.code_frac;
  uint32_t chip_in_ms = slot.chip_in_ms;
  uint32_t ms_in_code = slot.ms_in_code;
  uint32_t ms_count = slot.ms_count;
  const uint32_t code_ms = slot.active_set.code_ms;
  for (uint64_t m = now; m < now + 40 * kSamplesPerMs; ++m) {
    const uint64_t sum = static_cast<uint64_t>(frac) + slot.code_freq;
    frac = static_cast<uint32_t>(sum);
    if ((sum >> 32) == 0) continue;
    if (++chip_in_ms < 1023) continue;
    chip_in_ms = 0;
    ms_count = std::min(ms_count + 1, 31u);
    const bool epoch = ++ms_in_code == code_ms;
    if (epoch) ms_in_code = 0;
    if (ms_count >= slot.dump_ms || (epoch && slot.dump_ms <= code_ms)) {
      ms_count = 0;
      if (m + 1 >= not_before) return m + 1;
    }
  }
  throw TestAbort("no dump due on channel " + std::to_string(channel));
}

uint64_t sample_at_chip(Harness &h, int channel, uint32_t chip, uint64_t not_before) {
  h.sync_model();
  const cg::SlotState &slot = h.model().slot(channel);
  const uint32_t length = 1023u * slot.active_set.code_ms;
  uint32_t frac = slot.code_frac;
  uint32_t position = slot.chip;
  const uint64_t now = h.model().next_sample();
  for (uint64_t m = now; m < now + 40 * kSamplesPerMs; ++m) {
    if (m >= not_before && position == chip) return m;
    const uint64_t sum = static_cast<uint64_t>(frac) + slot.code_freq;
    frac = static_cast<uint32_t>(sum);
    if (sum >> 32) position = (position + 1) % length;
  }
  throw TestAbort("channel " + std::to_string(channel) + " never reaches chip " + std::to_string(chip));
}

uint64_t last_dump_sample(Harness &h, int channel) {
  const auto &log = h.dump_log(channel);
  if (log.empty()) throw TestAbort("no dump yet on channel " + std::to_string(channel));
  return log.back().sample;
}

void read_channel_state(Harness &h, int channel) {
  const uint32_t base = reg::channel(channel);
  for (uint32_t offset : {reg::kChStatus, reg::kChFlags, reg::kChCarrFreq, reg::kChCodeFreq}) h.read(base + offset);
  for (uint32_t offset = reg::kActBase; offset <= reg::kActBase + 0x18; offset += 4) h.read(base + offset);
}

}  // namespace tb
