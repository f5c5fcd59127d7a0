// Channel programming through the host port

#include "host_ops.h"

#include <cmath>

#include "regmap.h"

namespace tb {

cg::Settings settings_for(const Satellite &sat) {
  cg::Settings settings;
  settings.pilot_sel = 0;
  settings.b6_blank = false;
  settings.b6_invert = sat.kind == SignalKind::kGalileoE1;
  settings.code_ms = static_cast<uint8_t>(sat.code_ms);
  settings.overlay_len = static_cast<uint16_t>(sat.overlay.size());
  settings.mask = kTmbocMask;
  settings.off_ve = -96;
  settings.off_e = -16;
  settings.off_l = 16;
  settings.off_vl = 96;
  settings.off_e6 = -6;
  settings.off_l6 = 6;
  settings.rho = 0x4000;
  settings.beta = 0x1000;
  settings.tlp_mode = 0;
  settings.coef_bank = false;
  return settings;
}

uint32_t replica_word(const cg::Settings &s) {
  return (s.pilot_sel & 3u) | (s.b6_blank ? 1u << 2 : 0) | (s.b6_invert ? 1u << 3 : 0) |
         ((s.code_ms & 0xFu) << 4) | ((s.overlay_len & 0xFFFu) << 8);
}

uint32_t taps_word(const cg::Settings &s) {
  return static_cast<uint8_t>(s.off_ve) | static_cast<uint32_t>(static_cast<uint8_t>(s.off_e)) << 8 |
         static_cast<uint32_t>(static_cast<uint8_t>(s.off_l)) << 16 |
         static_cast<uint32_t>(static_cast<uint8_t>(s.off_vl)) << 24;
}

uint32_t taps6_word(const cg::Settings &s) {
  return static_cast<uint8_t>(s.off_e6) | static_cast<uint32_t>(static_cast<uint8_t>(s.off_l6)) << 8;
}

uint32_t weights_word(const cg::Settings &s) {
  return static_cast<uint16_t>(s.rho) | static_cast<uint32_t>(static_cast<uint16_t>(s.beta)) << 16;
}

uint32_t tlp_word(const cg::Settings &s) { return s.tlp_mode | (s.coef_bank ? 1u << 8 : 0); }

bool write_settings(Harness &h, int channel, const cg::Settings &settings, bool commit) {
  const uint32_t base = reg::channel(channel);
  bool okay = true;
  okay &= h.write(base + reg::kSetReplica, replica_word(settings));
  okay &= h.write(base + reg::kSetMaskLo, static_cast<uint32_t>(settings.mask));
  okay &= h.write(base + reg::kSetMaskHi, static_cast<uint32_t>(settings.mask >> 32) & 1);
  okay &= h.write(base + reg::kSetTaps, taps_word(settings));
  okay &= h.write(base + reg::kSetTaps6, taps6_word(settings));
  okay &= h.write(base + reg::kSetWeights, weights_word(settings));
  okay &= h.write(base + reg::kSetTlp, tlp_word(settings));
  if (commit) okay &= h.write(base + reg::kSetCommit, 1);
  return okay;
}

void load_code(Harness &h, int channel, const Satellite &sat) {
  const uint32_t base = reg::code_mem(channel);
  auto load = [&](uint32_t offset, const std::vector<uint8_t> &bits) {
    const std::vector<uint32_t> words = Synth::pack(bits);
    for (size_t w = 0; w < words.size(); ++w) h.post_write(base + offset + 4 * static_cast<uint32_t>(w), words[w]);
  };
  load(reg::kCodePilot, sat.pilot_code);
  load(reg::kCodeData, sat.data_code);
  load(reg::kCodeOverlay, sat.overlay);
  h.wait_host_idle(2'000'000);
}

bool issue_handoff(Harness &h, int channel, const HandoffCommand &command) {
  const uint32_t base = reg::channel(channel);
  const HandoffPosition &p = command.position;
  h.write(base + reg::kCmdApply, command.apply);
  h.write(base + reg::kCmdCarrFreq, static_cast<uint32_t>(p.carr_freq));
  h.write(base + reg::kCmdCodeFreq, p.code_freq);
  h.write(base + reg::kCmdCarrPhase, p.carr_phase);
  h.write(base + reg::kCmdCodeFrac, p.code_frac);
  h.write(base + reg::kCmdCodePos, (p.chip_in_ms & 0x3FFu) | (static_cast<uint32_t>(p.ms_in_code & 0xF) << 10));
  h.write(base + reg::kCmdOverlay, p.overlay_index & 0x7FFu);
  h.write(base + reg::kCmdPeriod, p.period);
  h.write(base + reg::kCmdDump, (command.dump_ms & 0x1Fu) | (command.overlay_wipe ? 1u << 8 : 0));
  return h.write(base + reg::kCmdIssue, reg::kCmdHandoff);
}

HandoffCommand plan_handoff(Harness &h, int sat_index, uint64_t lead, uint8_t dump_ms, bool wipe) {
  HandoffCommand command;
  const uint64_t apply = h.sample() + lead;
  command.apply = static_cast<uint32_t>(apply);
  command.position = h.synth().position_at(sat_index, h.synth_index_of(apply));
  command.dump_ms = dump_ms;
  command.overlay_wipe = wipe;
  return command;
}

Tracking start_channel(Harness &h, int channel, int sat_index, uint8_t dump_ms, bool wipe,
                       const cg::Settings *settings, uint64_t lead) {
  const Satellite &sat = h.synth().sat(sat_index);
  load_code(h, channel, sat);
  h.check(write_settings(h, channel, settings ? *settings : settings_for(sat)),
          "channel %d: settings refused", channel);
  Tracking tracking;
  tracking.channel = channel;
  tracking.sat = sat_index;
  tracking.handoff = plan_handoff(h, sat_index, lead, dump_ms, wipe);
  h.check(issue_handoff(h, channel, tracking.handoff), "channel %d: handoff refused", channel);
  return tracking;
}

void run_dumps(Harness &h, int channel, uint64_t count) {
  const uint64_t target = h.dumps_matched(channel) + count;
  h.run_until([&] { return h.dumps_matched(channel) >= target; }, count * 900'000 + 500'000, "dumps");
}

CorrelationSummary summarize(const std::vector<cg::DumpRecord> &dumps, size_t first) {
  CorrelationSummary summary;
  for (size_t n = first; n < dumps.size(); ++n) {
    const auto &acc = dumps[n].acc;
    auto power = [](const cg::Acc &a) {
      return static_cast<double>(a.i) * a.i + static_cast<double>(a.q) * a.q;
    };
    summary.prompt += power(acc[2]);
    summary.edge += 0.5 * (power(acc[0]) + power(acc[4]));
    summary.prompt_i += std::abs(static_cast<double>(acc[2].i));
    summary.prompt_q += std::abs(static_cast<double>(acc[2].q));
    ++summary.count;
  }
  if (summary.count > 0) {
    summary.prompt /= summary.count;
    summary.edge /= summary.count;
    summary.prompt_i /= summary.count;
    summary.prompt_q /= summary.count;
  }
  return summary;
}

bool issue_nco(Harness &h, int channel, const NcoCommand &command) {
  const uint32_t base = reg::channel(channel);
  h.write(base + reg::kCmdApply, command.apply);
  h.write(base + reg::kCmdCarrFreq, static_cast<uint32_t>(command.carr_freq));
  h.write(base + reg::kCmdCodeFreq, command.code_freq);
  h.write(base + reg::kCmdCarrPhase, static_cast<uint32_t>(command.carr_step));
  h.write(base + reg::kCmdCodeStep, static_cast<uint8_t>(command.code_step));
  h.write(base + reg::kCmdDump, (command.dump_ms & 0x1Fu) | (command.overlay_wipe ? 1u << 8 : 0) |
                                    (command.stage ? 1u << 9 : 0));
  return h.write(base + reg::kCmdIssue, reg::kCmdNco);
}

bool issue_stop(Harness &h, int channel, uint32_t apply) {
  const uint32_t base = reg::channel(channel);
  h.write(base + reg::kCmdApply, apply);
  return h.write(base + reg::kCmdIssue, reg::kCmdStop);
}

}  // namespace tb
