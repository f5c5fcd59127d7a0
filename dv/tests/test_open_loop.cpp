// Open-loop tracking tests

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <string>
#include <vector>

#include "host_ops.h"
#include "regmap.h"
#include "test_util.h"
#include "tests.h"

namespace tb {

namespace {

// Load code and settings of a channel
void prepare(Harness &h, int channel, int sat, const cg::Settings *settings = nullptr) {
  const Satellite &s = h.synth().sat(sat);
  load_code(h, channel, s);
  h.check(write_settings(h, channel, settings ? *settings : settings_for(s)), "channel %d: settings refused",
          channel);
}

// Hand a channel off onto a satellite placed on a chosen chip at the start
void handoff_at_chip(Harness &h, int channel, int sat, uint64_t apply, double chip, uint8_t dump_ms, bool wipe) {
  place_at_chip(h, sat, apply, chip);
  HandoffCommand command;
  command.apply = static_cast<uint32_t>(apply);
  command.position = h.synth().position_at(sat, h.synth_index_of(apply));
  command.dump_ms = dump_ms;
  command.overlay_wipe = wipe;
  h.check(issue_handoff(h, channel, command), "channel %d: handoff refused", channel);
}

// Start sample that leaves room for a number of handoffs to be written
uint64_t start_sample(Harness &h, int handoffs) { return h.sample() + 300 + 30 * static_cast<uint64_t>(handoffs); }

void run_until_all(Harness &h, const std::vector<int> &channels, uint64_t dumps, uint64_t max_cycles) {
  std::vector<uint64_t> target;
  for (int channel : channels) target.push_back(h.dumps_matched(channel) + dumps);
  h.run_until(
      [&] {
        for (size_t n = 0; n < channels.size(); ++n) {
          if (h.dumps_matched(channels[n]) < target[n]) return false;
        }
        return true;
      },
      max_cycles, "dumps on every channel");
}

void check_tracking(Harness &h, int channel, size_t first) {
  const CorrelationSummary summary = summarize(h.dump_log(channel), first);
  h.info("channel %d: prompt power %.3g, edge power %.3g over %d dumps", channel, summary.prompt, summary.edge,
         summary.count);
  h.check(summary.count > 0 && summary.prompt > 6.0 * summary.edge, "channel %d does not see its satellite",
          channel);
}

}  // namespace

void test_open_loop_one(Harness &h) {
  const int sat = add_galileo(h);
  const int channel = 13;
  const Satellite &s = h.synth().sat(sat);
  h.info("Galileo pilot at %.1f dB-Hz, %.1f Hz, code phase %.2f chips", s.cn0_dbhz, s.doppler_hz,
         s.code_phase_chips);

  // Hand off and collect 1 ms dumps
  Tracking tracking = start_channel(h, channel, sat, 1, true);
  h.info("handoff at sample %u", tracking.handoff.apply);
  run_dumps(h, channel, 3);
  read_channel_state(h, channel);

  // The pilot shows on the prompt, in phase, and not 1.5 chips away
  const CorrelationSummary summary = summarize(h.dump_log(channel), 1);
  h.info("prompt power %.3g, edge power %.3g, |P.i| %.0f, |P.q| %.0f", summary.prompt, summary.edge,
         summary.prompt_i, summary.prompt_q);
  h.check(summary.prompt > 6.0 * summary.edge, "pilot not found on the prompt tap");
  h.check(summary.prompt_i > 3.0 * summary.prompt_q, "prompt not in phase");

  // Step the carrier a quarter cycle and back, mid-integration
  NcoCommand nco;
  nco.carr_freq = tracking.handoff.position.carr_freq;
  nco.code_freq = tracking.handoff.position.code_freq;
  nco.carr_step = 0x40000000;
  nco.apply = static_cast<uint32_t>(last_dump_sample(h, channel) + kSamplesPerMs + kSamplesPerMs / 2);
  h.check(issue_nco(h, channel, nco), "NCO command refused");
  h.run_until_sample(nco.apply + 1);
  nco.carr_step = -0x40000000;
  nco.carr_freq += 3;
  nco.apply += static_cast<uint32_t>(kSamplesPerMs / 2);
  h.check(issue_nco(h, channel, nco), "second NCO command refused");
  run_dumps(h, channel, 2);
  read_channel_state(h, channel);
}

void test_open_loop_all40(Harness &h) {
  // Eight satellites, five channels on each
  std::vector<int> sats;
  for (int n = 0; n < 8; ++n) sats.push_back(n % 2 ? add_l1c(h, 48.0) : add_galileo(h, 48.0));
  for (int n = 0; n < 4; ++n) h.synth().sat(sats[n]).doppler_hz = 1500.0;

  // Give two satellites a reflected path
  for (int n : {2, 5}) {
    Satellite &s = h.synth().sat(sats[n]);
    s.echo_delay_chips = 0.35;
    s.echo_amplitude = 0.5;
    s.echo_phase_cycles = 0.3;
  }

  // Load every channel
  h.axi_timing().max_valid_delay = 1;
  h.axi_timing().ready_prob = 0.9;
  for (int channel = 0; channel < cg::kNumChannels; ++channel) {
    const Satellite &s = h.synth().sat(sats[channel % 8]);
    load_code(h, channel, s);
    h.check(write_settings(h, channel, settings_for(s)), "channel %d: settings refused", channel);
    if (channel % 8 == 7) h.info("loaded channels up to %d", channel);
  }

  // Start all channels on one sample; the first four satellites share a
  // chip phase, so their twenty channels dump on the same samples
  const uint64_t apply = h.sample() + 900;
  for (int n = 0; n < 4; ++n) place_at_chip(h, sats[n], apply, 1023.0 * (n % 4) + 400.25);
  for (int channel = 0; channel < cg::kNumChannels; ++channel) {
    HandoffCommand command;
    command.apply = static_cast<uint32_t>(apply);
    command.position = h.synth().position_at(sats[channel % 8], h.synth_index_of(apply));
    command.dump_ms = 1;
    command.overlay_wipe = true;
    h.check(issue_handoff(h, channel, command), "channel %d: handoff refused", channel);
  }
  h.info("40 handoffs at sample %llu, now at %llu", static_cast<unsigned long long>(apply),
         static_cast<unsigned long long>(h.sample()));
  h.check(h.sample() + 64 < apply, "handoffs issued too late");

  // Three dumps on every channel
  std::vector<int> all;
  for (int channel = 0; channel < cg::kNumChannels; ++channel) all.push_back(channel);
  run_until_all(h, all, 3, 2'500'000);
  for (int channel : {0, 9, 22, 39}) check_tracking(h, channel, 1);
  for (int channel = 0; channel < cg::kNumChannels; channel += 7) read_channel_state(h, channel);
}

void test_replica_kinds(Harness &h) {
  const int tmboc = add_l1c(h, 50.0);
  const int cboc = add_galileo(h, 50.0);
  h.synth().sat(cboc).echo_delay_chips = 0.2;
  h.synth().sat(cboc).echo_amplitude = 0.4;

  // Every pilot_sel, with and without blanking and inversion
  struct Kind {
    uint8_t pilot_sel;
    bool b6_blank;
    bool b6_invert;
  };
  const Kind kinds[8] = {{0, false, false}, {1, false, false}, {2, false, false}, {3, false, false},
                         {0, true, false},  {1, true, true},   {2, true, true},   {3, true, false}};
  std::vector<int> channels;
  for (int n = 0; n < 16; ++n) {
    const int sat = n < 8 ? tmboc : cboc;
    const int channel = n < 8 ? n : 10 + (n - 8);
    cg::Settings settings = settings_for(h.synth().sat(sat));
    settings.pilot_sel = kinds[n % 8].pilot_sel;
    settings.b6_blank = kinds[n % 8].b6_blank;
    settings.b6_invert = kinds[n % 8].b6_invert != (sat == cboc);
    if (n == 15) settings.mask = h.rng()() & ((1ull << 33) - 1);
    prepare(h, channel, sat, &settings);
    channels.push_back(channel);
  }
  const uint64_t apply = start_sample(h, 16);
  for (int n = 0; n < 16; ++n) {
    HandoffCommand command;
    command.apply = static_cast<uint32_t>(apply);
    command.position = h.synth().position_at(n < 8 ? tmboc : cboc, h.synth_index_of(apply));
    h.check(issue_handoff(h, channels[n], command), "channel %d: handoff refused", channels[n]);
  }
  h.info("16 replica kinds running from sample %llu", static_cast<unsigned long long>(apply));
  run_until_all(h, channels, 2, 2'000'000);

  // Change replica and mask on four channels; they switch at their next dump
  for (int n = 0; n < 4; ++n) {
    cg::Settings settings = settings_for(h.synth().sat(tmboc));
    settings.pilot_sel = static_cast<uint8_t>((n + 1) % 4);
    settings.b6_blank = n % 2;
    settings.mask = kTmbocMask ^ (1ull << (7 * n + 1));
    h.check(write_settings(h, channels[n], settings), "channel %d: new settings refused", channels[n]);
  }
  run_until_all(h, channels, 2, 2'000'000);
  for (int channel : {0, 4, 10, 14}) read_channel_state(h, channel);
}

void test_code_lengths(Harness &h) {
  const int galileo = add_galileo(h, 50.0);
  const int l1c = add_l1c(h, 50.0);
  const int short_code = h.synth().add_satellite(SignalKind::kGalileoE1, 1, 25);
  h.synth().sat(short_code).cn0_dbhz = 50.0;
  h.synth().sat(short_code).doppler_hz = -700.0;
  h.synth().sat(short_code).first_period = 5000;

  // Start each code 300 chips before its epoch
  prepare(h, 20, galileo);
  prepare(h, 30, l1c);
  prepare(h, 25, short_code);
  const uint64_t apply = start_sample(h, 3);
  handoff_at_chip(h, 20, galileo, apply, 4092.0 - 300.0, 1, true);
  handoff_at_chip(h, 30, l1c, apply, 10230.0 - 300.0, 1, true);
  handoff_at_chip(h, 25, short_code, apply, 1023.0 - 300.0, 1, true);
  h.info("4,092, 10,230 and 1,023 chip codes from sample %llu", static_cast<unsigned long long>(apply));
  run_until_all(h, {20, 25, 30}, 3, 2'000'000);

  // Every channel crossed its code epoch and kept the signal
  for (int channel : {20, 25, 30}) {
    bool wrapped = false;
    for (const cg::DumpRecord &dump : h.dump_log(channel)) wrapped |= dump.ms_in_code == 0;
    h.check(wrapped, "channel %d never crossed a code epoch", channel);
    check_tracking(h, channel, 1);
  }
}

void test_dump_periods(Harness &h) {
  const int galileo = add_galileo(h, 50.0);
  const int l1c = add_l1c(h, 50.0);

  // Periods from 1 to 20 ms on both code lengths
  const uint8_t galileo_periods[4] = {1, 2, 4, 7};
  const uint8_t l1c_periods[4] = {1, 5, 10, 3};
  std::vector<int> channels;
  for (int n = 0; n < 5; ++n) {
    prepare(h, n, galileo);
    prepare(h, 10 + n, l1c);
  }
  const uint64_t apply = start_sample(h, 10);
  for (int n = 0; n < 4; ++n) {
    handoff_at_chip(h, n, galileo, apply, 4092.0 - 1500.0, galileo_periods[n], true);
    handoff_at_chip(h, 10 + n, l1c, apply, 10230.0 - 2500.0, l1c_periods[n], true);
    channels.push_back(n);
    channels.push_back(10 + n);
  }

  // A 20 ms period, with the code NCO four times as fast so that it dumps
  // every 5 ms of samples
  for (int channel : {4, 14}) {
    HandoffCommand command;
    command.apply = static_cast<uint32_t>(apply);
    command.position = h.synth().position_at(channel == 4 ? galileo : l1c, h.synth_index_of(apply));
    command.position.code_freq *= 4;
    command.dump_ms = 20;
    h.check(issue_handoff(h, channel, command), "channel %d: handoff refused", channel);
  }

  // Stage a new period on channel 0 through an NCO command
  run_dumps(h, 0, 2);
  NcoCommand nco;
  nco.apply = static_cast<uint32_t>(last_dump_sample(h, 0) + kSamplesPerMs / 2);
  nco.carr_freq = h.synth().position_at(galileo, 0).carr_freq;
  nco.code_freq = h.synth().position_at(galileo, 0).code_freq;
  nco.stage = true;
  nco.dump_ms = 2;
  nco.overlay_wipe = true;
  h.check(issue_nco(h, 0, nco), "staging NCO command refused");

  run_until_all(h, {4, 14}, 2, 6'000'000);
  run_until_all(h, channels, 1, 4'500'000);
  for (int channel : {0, 1, 10, 11}) check_tracking(h, channel, 1);
}

void test_overlay(Harness &h) {
  // Galileo overlays of 40 bits, L1C overlays of 1,800 bits
  const int word_boundary = add_galileo(h, 50.0, 40);
  const int wrap = add_galileo(h, 50.0, 40);
  const int long_wrap = add_l1c(h, 50.0, 1800);
  const int long_boundary = add_l1c(h, 50.0, 1800);
  Synth &synth = h.synth();

  // Force a transition at each crossing under test
  synth.sat(word_boundary).overlay[31] = 0;
  synth.sat(word_boundary).overlay[32] = 1;
  synth.sat(wrap).overlay[39] = 1;
  synth.sat(wrap).overlay[0] = 0;
  synth.sat(long_wrap).overlay[1799] = 0;
  synth.sat(long_wrap).overlay[0] = 1;
  synth.sat(long_boundary).overlay[31] = 1;
  synth.sat(long_boundary).overlay[32] = 0;
  synth.sat(word_boundary).first_period = 40 * 57 + 31;
  synth.sat(wrap).first_period = 40 * 91 + 39;
  synth.sat(long_wrap).first_period = 1800 * 3 + 1799;
  synth.sat(long_boundary).first_period = 1800 * 5 + 31;

  // Start 200 chips before each epoch
  prepare(h, 5, word_boundary);
  prepare(h, 9, word_boundary);
  prepare(h, 16, wrap);
  prepare(h, 27, long_wrap);
  prepare(h, 38, long_boundary);
  const uint64_t apply = start_sample(h, 5);
  handoff_at_chip(h, 5, word_boundary, apply, 4092.0 - 200.0, 1, true);
  handoff_at_chip(h, 9, word_boundary, apply, 4092.0 - 200.0, 1, false);
  handoff_at_chip(h, 16, wrap, apply, 4092.0 - 200.0, 1, true);
  handoff_at_chip(h, 27, long_wrap, apply, 10230.0 - 200.0, 1, true);
  handoff_at_chip(h, 38, long_boundary, apply, 10230.0 - 200.0, 1, true);
  h.info("overlay crossings 31 to 32, 39 to 0 and 1,799 to 0 after sample %llu",
         static_cast<unsigned long long>(apply));
  const std::vector<int> channels = {5, 9, 16, 27, 38};
  run_until_all(h, channels, 3, 2'000'000);

  // Every channel went through its crossing on the expected index
  const uint16_t after[5] = {32, 32, 0, 0, 32};
  for (size_t n = 0; n < channels.size(); ++n) {
    bool seen = false;
    for (const cg::DumpRecord &dump : h.dump_log(channels[n])) seen |= dump.overlay_index == after[n];
    h.check(seen, "channel %d never reached overlay index %u", channels[n], after[n]);
  }
  for (int channel : {5, 16, 27, 38}) check_tracking(h, channel, 1);
}

void test_code_step_minus2(Harness &h) {
  const int sat = add_galileo(h, 50.0);
  const double start_chip = 4092.0 - 1.6 * 1023.0;

  // Seven channels on one satellite
  std::vector<int> channels;
  for (int channel = 30; channel < 37; ++channel) {
    prepare(h, channel, sat);
    channels.push_back(channel);
  }
  const uint64_t apply = start_sample(h, 7);
  for (int channel : channels) handoff_at_chip(h, channel, sat, apply, start_chip, 1, true);
  h.run_until_sample(apply + 200);

  // Steps and the prompt chips they are applied on
  struct Step {
    int8_t step;
    uint32_t chip;
    const char *what;
  };
  const Step steps[7] = {
      {-128, 4092 - 1023 - 500, "back two chips mid-millisecond"},
      {-128, 4092 - 1023 + 1, "back across a millisecond boundary"},
      {-128, 1, "back across the code epoch"},
      {-128, 32 * 120 + 1, "back across a code word"},
      {127, 4092 - 1023 - 1, "forward across a millisecond boundary"},
      {64, 2, "forward one chip"},
      {-1, 4092 - 1023, "back a 64th on the first chip of a millisecond"},
  };
  const HandoffPosition words = h.synth().position_at(sat, h.synth_index_of(apply));
  const uint64_t not_before = h.sample() + 600;
  for (int n = 0; n < 7; ++n) {
    NcoCommand nco;
    nco.carr_freq = words.carr_freq;
    nco.code_freq = words.code_freq;
    nco.code_step = steps[n].step;
    nco.apply = static_cast<uint32_t>(sample_at_chip(h, channels[n], steps[n].chip, not_before));
    h.info("channel %d: step %d (%s) at sample %u", channels[n], steps[n].step, steps[n].what, nco.apply);
    h.check(issue_nco(h, channels[n], nco), "channel %d: NCO command refused", channels[n]);
  }
  run_until_all(h, channels, 3, 2'500'000);
  for (int channel : channels) read_channel_state(h, channel);
}

void test_cmd_on_epoch(Harness &h) {
  // A 1 ms code, so that every dump is on a code epoch
  const int sat = h.synth().add_satellite(SignalKind::kGalileoE1, 1, 25);
  h.synth().sat(sat).cn0_dbhz = 50.0;
  h.synth().sat(sat).first_period = 7000;
  std::vector<int> channels;
  for (int channel = 0; channel < 7; ++channel) {
    prepare(h, channel, sat);
    channels.push_back(channel);
  }
  const uint64_t apply = start_sample(h, 7);
  for (int channel : channels) handoff_at_chip(h, channel, sat, apply, 600.0, 1, true);
  run_until_all(h, channels, 1, 1'000'000);

  // Find a dump far enough ahead for every command
  const HandoffPosition words = h.synth().position_at(sat, h.synth_index_of(h.sample()));
  const uint64_t dump = next_dump_sample(h, 0, h.sample() + 1500);
  h.info("commands around the dump and epoch sample %llu", static_cast<unsigned long long>(dump));

  // NCO command with both phase steps on the dump sample
  NcoCommand nco;
  nco.carr_freq = words.carr_freq + 1000;
  nco.code_freq = words.code_freq + 50;
  nco.carr_step = 0x20000000;
  nco.code_step = -128;
  nco.apply = static_cast<uint32_t>(dump);
  h.check(issue_nco(h, 0, nco), "NCO command on the dump sample refused");

  // Staged period change on the dump sample
  NcoCommand stage = nco;
  stage.carr_step = 0;
  stage.code_step = 0;
  stage.stage = true;
  stage.dump_ms = 2;
  stage.overlay_wipe = false;
  h.check(issue_nco(h, 1, stage), "staging command on the dump sample refused");

  // Handoff and stop on the dump sample
  HandoffCommand handoff;
  handoff.apply = static_cast<uint32_t>(dump);
  handoff.position = h.synth().position_at(sat, h.synth_index_of(dump));
  h.check(issue_handoff(h, 2, handoff), "handoff on the dump sample refused");
  h.check(issue_stop(h, 3, static_cast<uint32_t>(dump)), "stop on the dump sample refused");

  // Commands one sample either side of it
  nco.apply = static_cast<uint32_t>(dump - 1);
  h.check(issue_nco(h, 4, nco), "NCO command before the dump sample refused");
  nco.apply = static_cast<uint32_t>(dump + 1);
  h.check(issue_nco(h, 5, nco), "NCO command after the dump sample refused");

  // New replica committed a few samples before the dump
  h.run_until_sample(dump - 40);
  cg::Settings settings = settings_for(h.synth().sat(sat));
  settings.pilot_sel = 1;
  settings.off_e = -20;
  h.check(write_settings(h, 6, settings), "settings refused");
  h.check(h.sample() + 3 < dump, "commit landed too close to the dump");

  run_until_all(h, {0, 1, 2, 4, 5, 6}, 2, 2'500'000);
  for (int channel : channels) read_channel_state(h, channel);
}

void test_accum_saturation(Harness &h) {
  // A CW 40 dB above the noise, frozen code phase and a carrier NCO on it
  Interferer cw;
  cw.freq_hz = 2345.0;
  cw.amplitude = 100.0 * h.synth().noise_sigma();
  cw.phase_cycles = 0.125;
  h.synth().add_interferer(cw);
  // An all-zero code keeps the replica constant while the code NCO runs
  // out the integration, so clamped values stay clamped to the dump
  const int sat = add_galileo(h, 45.0);
  Satellite &zero = h.synth().sat(sat);
  zero.enabled = false;
  std::fill(zero.pilot_code.begin(), zero.pilot_code.end(), 0);
  std::fill(zero.data_code.begin(), zero.data_code.end(), 0);
  std::fill(zero.overlay.begin(), zero.overlay.end(), 0);
  const int channel = 21;
  load_code(h, channel, h.synth().sat(sat));
  h.check(write_settings(h, channel, settings_for(h.synth().sat(sat))), "settings refused");

  // The prompt stays on one chip, so every replica is constant and each
  // accumulator grows by up to 28 per sample
  const uint64_t apply = h.sample() + 500;
  const double seconds = static_cast<double>(h.synth_index_of(apply)) / kSampleRate;
  HandoffCommand command;
  command.apply = static_cast<uint32_t>(apply);
  command.position.carr_freq = static_cast<int32_t>(std::llround(std::ldexp(cw.freq_hz / kSampleRate, 32)));
  command.position.carr_phase = static_cast<uint32_t>(
      std::ldexp(std::fmod(cw.phase_cycles + cw.freq_hz * seconds, 1.0), 32));
  command.position.code_freq = 0;
  command.position.chip_in_ms = 1022;
  command.position.ms_in_code = 3;
  command.position.code_frac = 0x70000000;
  command.dump_ms = 20;
  command.overlay_wipe = true;
  h.check(issue_handoff(h, channel, command), "handoff refused");

  // After 1.3 M samples run the code NCO near one chip per sample, so that
  // the 20 ms integration ends 20,460 samples later. The fraction then
  // falls from 0x70000000 to about 0x20000000 and the BOC(1,1) sign holds.
  const uint64_t release = apply + 1'300'000;
  h.run_until_sample(release - 2000);
  h.info("accumulating, now at sample %llu", static_cast<unsigned long long>(h.sample()));
  NcoCommand nco;
  nco.apply = static_cast<uint32_t>(release);
  nco.carr_freq = command.position.carr_freq;
  nco.code_freq = 0xFFFF0000u;
  h.check(issue_nco(h, channel, nco), "NCO command refused");
  run_dumps(h, channel, 1);

  // The dump is saturated and clamped
  const cg::DumpRecord &dump = h.dump_log(channel).back();
  int clamped = 0;
  for (const cg::Acc &acc : dump.acc) {
    for (int32_t value : {acc.i, acc.q}) clamped += value == 33554431 || value == -33554432;
  }
  h.info("dump of sample %llu: saturated %d, %d clamped values", static_cast<unsigned long long>(dump.sample),
         dump.saturated, clamped);
  h.check(dump.saturated && clamped > 0, "the integration did not reach saturation");
}

void test_code_load_while_running(Harness &h) {
  const int sat = add_galileo(h, 50.0);
  const int other = add_l1c(h, 50.0);
  const std::vector<int> running = {0, 1, 2, 11};
  for (int channel : running) prepare(h, channel, sat);
  const uint64_t apply = start_sample(h, 4);
  for (int channel : running) handoff_at_chip(h, channel, sat, apply, 2000.5, 1, true);
  run_until_all(h, running, 1, 1'000'000);

  // Load two channels back to back while the others run
  h.axi_timing().max_valid_delay = 0;
  h.axi_timing().ready_prob = 1.0;
  h.info("loading channels 5 and 15 through the aperture");
  load_code(h, 5, h.synth().sat(other));
  load_code(h, 15, h.synth().sat(other));
  for (int word = 0; word < 320; ++word) {
    h.post_write(reg::code_mem(9) + 4 * static_cast<uint32_t>(word), static_cast<uint32_t>(h.rng()()));
  }
  h.wait_host_idle(500'000);
  for (int word = 0; word < 320; word += 17) h.read(reg::code_mem(5) + reg::kCodeData + 4 * static_cast<uint32_t>(word));

  // Start the loaded channel and keep the others going
  h.axi_timing() = AxiTiming();
  h.check(write_settings(h, 5, settings_for(h.synth().sat(other))), "settings refused");
  HandoffCommand command = plan_handoff(h, other, 400, 1, true);
  h.check(issue_handoff(h, 5, command), "handoff refused");
  run_until_all(h, {0, 1, 2, 5, 11}, 3, 2'000'000);
  check_tracking(h, 5, 1);
  check_tracking(h, 11, 1);
}

}  // namespace tb
