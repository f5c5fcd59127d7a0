// Engine testbench stimulus helpers

#include "tests.h"

namespace engine_tb {

namespace {

int8_t random_offset(Bench &bench, int lo, int hi) {
  return static_cast<int8_t>(static_cast<int>(bench.random(0, hi - lo)) + lo);
}

}  // namespace

cg::Settings random_settings(Bench &bench, int code_ms, int overlay_len) {
  cg::Settings s;
  s.pilot_sel = static_cast<uint8_t>(bench.random(0, 3));
  s.b6_blank = bench.chance(0.5);
  s.b6_invert = bench.chance(0.5);
  s.code_ms = static_cast<uint8_t>(code_ms);
  s.overlay_len = static_cast<uint16_t>(overlay_len);
  s.mask = (static_cast<uint64_t>(bench.random(0, 1)) << 32) | bench.random(0, 0xFFFFFFFFu);
  s.off_ve = random_offset(bench, -96, -33);
  s.off_e = random_offset(bench, -32, -1);
  s.off_l = random_offset(bench, 1, 32);
  s.off_vl = random_offset(bench, 33, 96);
  s.off_e6 = random_offset(bench, -96, 0);
  s.off_l6 = random_offset(bench, 0, 96);
  s.rho = static_cast<int16_t>(bench.random(0, 0xFFFF));
  s.beta = static_cast<int16_t>(bench.random(0, 0xFFFF));
  s.tlp_mode = static_cast<uint8_t>(bench.random(0, 255));
  s.coef_bank = bench.chance(0.5);
  return s;
}

// Code rate near a quarter chip per sample, so a millisecond is about 4,092
// samples and tests see many dumps
uint32_t fast_code_freq(Bench &bench) { return (1u << 30) + bench.random(0, 1u << 24) - (1u << 23); }

Handoff random_handoff(Bench &bench, const cg::Settings &settings, uint32_t apply) {
  Handoff h;
  h.apply = apply;
  h.carr_freq = static_cast<int32_t>(bench.random(0, 1u << 29)) - (1 << 28);
  h.code_freq = fast_code_freq(bench);
  h.carr_phase = bench.random(0, 0xFFFFFFFFu);
  h.code_frac = bench.random(0, 0xFFFFFFFFu);
  h.chip_in_ms = bench.random(0, 1022);
  h.ms_in_code = bench.random(0, settings.code_ms - 1);
  h.overlay = bench.random(0, settings.overlay_len - 1);
  h.period = bench.random(0, 0xFFFFFFFFu);
  h.dump_ms = 1;
  h.overlay_wipe = bench.chance(0.5);
  return h;
}

void start_channel(Bench &bench, const Channel &channel, bool load) {
  if (load) bench.load_code(channel.slot, channel.settings.code_ms, channel.settings.overlay_len);
  bench.write_settings(channel.slot, channel.settings, true);
  bench.handoff(channel.slot, channel.handoff);
}

cg::UpdateRecord random_update(Bench &bench, const cg::DumpRecord &dump) {
  cg::UpdateRecord u;
  u.channel = dump.channel;
  u.apply = static_cast<uint32_t>(dump.sample) + kUpdateDelay;
  u.cmd_seq = dump.cmd_seq;
  u.carr_freq = dump.carr_freq + static_cast<int32_t>(bench.random(0, 200000)) - 100000;
  u.code_freq = dump.code_freq + bench.random(0, 4000) - 2000;
  u.code_step = bench.chance(0.4) ? static_cast<int8_t>(bench.random(0, 255)) : 0;
  u.carr_step = bench.chance(0.4) ? static_cast<int32_t>(bench.random(0, 0xFFFFFFFFu)) : 0;
  static const uint8_t kPeriods[] = {1, 1, 2, 3, 4, 4, 5, 8};
  u.dump_ms = kPeriods[bench.random(0, 7)];
  u.overlay_wipe = bench.chance(0.5);
  u.state = static_cast<uint8_t>(bench.random(2, 6));
  u.lock = static_cast<uint8_t>(bench.random(0, 3));
  u.cn0 = static_cast<uint8_t>(bench.random(0, 255));
  return u;
}

// Update that keeps the channel as it runs
cg::UpdateRecord hold_update(const cg::DumpRecord &dump, uint32_t apply) {
  cg::UpdateRecord u;
  u.channel = dump.channel;
  u.apply = apply;
  u.cmd_seq = dump.cmd_seq;
  u.carr_freq = dump.carr_freq;
  u.code_freq = dump.code_freq;
  u.dump_ms = dump.dump_ms;
  u.overlay_wipe = dump.overlay_wipe;
  u.state = 4;
  u.lock = 3;
  u.cn0 = 45;
  return u;
}

}  // namespace engine_tb
