// Short runs of the front-end stages and a dump burst

#include <cstdint>
#include <utility>
#include <vector>

#include "cg_tlp_model.h"
#include "host_ops.h"
#include "rec_check.h"
#include "regmap.h"
#include "test_util.h"
#include "tests.h"

namespace tb {

namespace {

using RegWrite = std::pair<uint32_t, uint32_t>;

// FE_STAGE fields
constexpr uint32_t kStageDc = 1u << 0;
constexpr uint32_t kStageBlank = 1u << 1;
constexpr uint32_t kStageBlankAuto = 1u << 2;
constexpr uint32_t kStageAgc = 1u << 3;
constexpr uint32_t kStageAgcFreeze = 1u << 4;
constexpr uint32_t kStageRoundSym = 1u << 5;
constexpr uint32_t kStageReqBypass = 1u << 6;

// Reset words of the notch registers, written back to cover their decode
constexpr uint32_t kNotchSepReset = 1638;
constexpr uint32_t kNotchCtrlReset = 0x0808E600;
constexpr uint32_t kNotchInitReset[2] = {0x338725F5, 0xCC7925F5};
constexpr uint32_t kNotchDetReset = 0x01000000;

constexpr uint64_t kWindowSamples = 256;

// Half a chip per sample, so a millisecond of code is 2,046 samples
constexpr uint32_t kHalfChip = 0x80000000u;
constexpr uint64_t kRingBase = 0x3C'0000'1000ull;
constexpr uint32_t kRingUnits = 256;

void fast_host(Harness &h) {
  h.axi_timing().max_valid_delay = 0;
  h.axi_timing().ready_prob = 1.0;
  h.axi_timing().serial = true;
}

void stage_writes(Harness &h, const std::vector<RegWrite> &writes) {
  for (const auto &[addr, data] : writes) {
    h.check(h.write(addr, data), "staged write 0x%08x to 0x%05x refused", data, addr);
  }
}

// Commit the staged settings on a chosen sample and check FE_APPLIED
uint64_t commit_ahead(Harness &h, const std::vector<RegWrite> &writes) {
  stage_writes(h, writes);
  const uint64_t sample = h.sample() + 300;
  h.check(h.write(reg::kFeApply, static_cast<uint32_t>(sample)), "FE_APPLY write refused");
  h.check(h.write(reg::kFeCommit, 1), "FE_COMMIT refused");
  h.run_until_sample(sample + 2);
  const uint32_t applied = h.read(reg::kFeApplied);
  h.check(applied == static_cast<uint32_t>(sample), "FE_APPLIED %u, commit on sample %llu", applied,
          static_cast<unsigned long long>(sample));
  h.info("stage 0x%03x committed on sample %llu", h.read(reg::kFeStage), static_cast<unsigned long long>(sample));
  return sample;
}

// Read every state register of the front end, which the harness compares with the model
void read_state(Harness &h) {
  for (uint32_t addr : {reg::kFeStatus, reg::kFeGain, reg::kDcI, reg::kDcQ, reg::kBlankCount, reg::kBlankThresh,
                        reg::kBlankWindow, reg::kAgcHigh, reg::kAgcLow, reg::kAgcWindows, reg::kReqClips}) {
    h.read(addr);
  }
}

uint32_t coef_addr(int channel, int bank, int set, int k) { return cg::TlpModel::address(channel, bank, set, k); }

void record_dumps(Harness &h, bool on) {
  h.write(reg::kDumpRecLo, on ? 0xFFFF'FFFFu : 0);
  h.write(reg::kDumpRecHi, on ? 0xFF : 0);
}

// Every cleaning stage on for a few AGC windows of 256 samples, then the
// window limits, the bypass, a cancelled commit and the stages off again
// The harness compares every strobe and every register access with the
// model, so the test itself only drives the settings.
void run_fe_stages(Harness &h, bool clear_counters) {
  fast_host(h);
  h.synth().set_dc_offset(7.5, -4.0);
  h.synth().rf_gain().enabled = true;
  PulsedInterferer pulses;
  pulses.freq_hz = 1.3e6;
  pulses.peak_amplitude = 300.0;
  pulses.pair_rate_hz = 20000.0;
  pulses.first_peak_s = 20e-6;
  h.synth().add_pulsed(pulses);
  h.info("DC offset, pulse pairs at 20 kHz and the RF gain model on");

  // Stage every register, with a DC shift of 0 and a window below the range
  std::vector<RegWrite> writes = {
      {reg::kDcCtrl, 0},
      {reg::kBlankCtrl, 1600u | (5u << 16)},
      {reg::kBlankAuto, 18u | (2u << 16)},
      {reg::kAgcCtrl, 0u | (16u << 8) | (40u << 16)},
      {reg::kAgcTarget, 8u | (64u << 8)},
      {reg::kNotchSep, kNotchSepReset},
      {reg::kFeStage, kStageDc | kStageBlank | kStageBlankAuto | kStageAgc | kStageRoundSym},
  };
  for (int n = 0; n < 2; ++n) {
    writes.push_back({reg::notch_base(n) + reg::kNotchCtrl, kNotchCtrlReset});
    writes.push_back({reg::notch_base(n) + reg::kNotchInit, kNotchInitReset[n]});
    writes.push_back({reg::notch_base(n) + reg::kNotchDet, kNotchDetReset});
  }
  h.write(reg::kFeGain, 0);
  commit_ahead(h, writes);

  // Run the loop from gain 0, then from gain 63
  h.run_samples(4 * kWindowSamples);
  read_state(h);
  h.info("gain word %u after four windows from 0", h.read(reg::kFeGain));
  h.write(reg::kFeGain, 63);
  h.run_samples(4 * kWindowSamples + 100);
  read_state(h);
  h.info("gain word %u after four windows from 63", h.read(reg::kFeGain));

  // Clear the counters while pulses arrive, raise the scale so the requantizer clips
  if (clear_counters) {
    h.write(reg::kBlankCount, 0);
    h.write(reg::kReqClips, 0);
    h.info("BLANK_COUNT and REQ_CLIPS cleared");
  }
  h.write(reg::kFeCtrl, 64);
  h.run_samples(kWindowSamples);
  read_state(h);

  // Take a window above the range, freeze the loop and bypass the requantizer
  commit_ahead(h, {{reg::kDcCtrl, 15},
                   {reg::kAgcCtrl, 31u | (16u << 8) | (112u << 16)},
                   {reg::kFeStage, kStageDc | kStageBlank | kStageAgc | kStageAgcFreeze | kStageReqBypass}});
  h.run_samples(2 * kWindowSamples);
  read_state(h);

  // Cancel a commit; a staged write while it is pending answers SLVERR
  h.check(h.write(reg::kFeApply, static_cast<uint32_t>(h.sample() + 5000)), "FE_APPLY write refused");
  h.check(h.write(reg::kFeCommit, 1), "FE_COMMIT refused");
  h.check(!h.write(reg::kDcCtrl, 3), "DC_CTRL write accepted while a commit is pending");
  h.check(h.write(reg::kFeCommit, 2), "FE_COMMIT cancel refused");
  h.run_samples(50);
  read_state(h);

  // Turn every stage off with an immediate commit and run one more window
  stage_writes(h, {{reg::kAgcCtrl, 8u | (16u << 8) | (112u << 16)}, {reg::kFeStage, 0}});
  h.check(h.write(reg::kFeCommit, 0), "immediate FE_COMMIT refused");
  h.write(reg::kFeCtrl, 16);
  h.run_samples(kWindowSamples + 50);
  read_state(h);
  h.info("FE_APPLIED %u, BLANK_COUNT %u, REQ_CLIPS %u, AGC_WINDOWS %u", h.read(reg::kFeApplied),
         h.read(reg::kBlankCount), h.read(reg::kReqClips), h.read(reg::kAgcWindows));
}

}  // namespace

void test_fe_stages_short(Harness &h) { run_fe_stages(h, false); }

// The same run with BLANK_COUNT and REQ_CLIPS cleared while the blanker is on
void test_fe_count_clear_short(Harness &h) { run_fe_stages(h, true); }

// Three channels on each engine dump on the same samples into ring 1, so the
// dump arbiter and the TLP queue fill and wait
void test_dump_burst_short(Harness &h) {
  static const int kChannels[] = {0, 4, 9, 10, 14, 19, 20, 24, 29, 30, 34, 39};
  constexpr int kCount = sizeof kChannels / sizeof kChannels[0];
  RecordChecker check(h);
  fast_host(h);

  // Load code and clear both coefficient banks, because the coefficient RAM is not reset
  const int sat = add_galileo(h, 45.0);
  for (int channel : kChannels) {
    load_code(h, channel, h.synth().sat(sat));
    for (int bank = 0; bank < 2; ++bank) {
      for (int set = 0; set < 2; ++set) {
        for (int k = 0; k < cg::kCoefWords; ++k) h.post_write(coef_addr(channel, bank, set, k), 0);
      }
    }
    h.check(write_settings(h, channel, settings_for(h.synth().sat(sat))), "channel %d: settings refused", channel);
  }
  h.check(check.setup_ring(1, kRingBase, kRingUnits), "ring 1 setup refused");
  record_dumps(h, true);
  h.info("%d channels loaded, dump records on", kCount);

  // Hand every channel off onto one code phase
  const uint64_t apply = h.sample() + 600;
  HandoffCommand command;
  command.apply = static_cast<uint32_t>(apply);
  command.dump_ms = 1;
  command.position.code_frac = 0x1234'5678;
  command.position.chip_in_ms = 1000;
  command.position.ms_in_code = 3;
  command.position.period = 77;
  command.position.code_freq = kHalfChip;
  for (int channel : kChannels) {
    command.position.carr_freq = static_cast<int32_t>(h.rng()() % 0x0200'0000) - 0x0100'0000;
    command.position.carr_phase = static_cast<uint32_t>(h.rng()());
    h.check(issue_handoff(h, channel, command), "channel %d: handoff refused", channel);
  }
  h.check(h.sample() + 64 < apply, "handoffs issued too late");
  h.run_until_sample(apply + 1);
  h.info("%d channels running from sample %llu", kCount, static_cast<unsigned long long>(apply));

  // Two bursts, each drained into the ring
  for (int burst = 0; burst < 2; ++burst) {
    const uint64_t dump = next_dump_sample(h, kChannels[0], h.sample() + 1);
    h.run_until_sample(dump + 600);
    check.drain(400'000);
    h.run_cycles(20);
    check.poll();
    check.consume(1);
    h.info("burst %d on sample %llu, %llu dump records written", burst, static_cast<unsigned long long>(dump),
           static_cast<unsigned long long>(check.written(1)));
  }
  record_dumps(h, false);
  h.check(check.written(1) == 2 * kCount, "%llu dump records written, expected %d",
          static_cast<unsigned long long>(check.written(1)), 2 * kCount);
  h.check(check.failed(1) == 0, "%llu dump records differ from the model",
          static_cast<unsigned long long>(check.failed(1)));
  h.check(check.seq_gaps(1) == 0, "ring 1 shows %llu gaps", static_cast<unsigned long long>(check.seq_gaps(1)));
  const uint32_t drops = h.read(reg::ring(1, reg::kRingDrops));
  h.check(drops == 0, "RING1_DROPS %u with room in the ring", drops);
  check.check_pointer(1);
}

}  // namespace tb
