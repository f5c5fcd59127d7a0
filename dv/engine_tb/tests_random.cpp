// Random command, update and setting mix

#include <array>
#include <string>

#include "tests.h"

namespace engine_tb {

namespace {

struct SlotPlan {
  int code_ms = 4;
  int overlay_len = 25;
};

const int kCodePeriods[] = {1, 2, 4, 4, 10};

bool slot_idle(Bench &bench, int slot) {
  const cg::SlotState &state = bench.model().slot(kFirstChannel + slot);
  return !state.active && !state.arming && !state.command_pending;
}

bool slot_running(Bench &bench, int slot) {
  const cg::SlotState &state = bench.model().slot(kFirstChannel + slot);
  return state.active && !state.arming && !state.command_pending;
}

uint32_t command_apply(Bench &bench, uint32_t lo, uint32_t hi) {
  return static_cast<uint32_t>(bench.next_sample()) + bench.random(lo, hi);
}

struct MixOptions {
  int gap_lo = 10;
  int gap_hi = 14;
  double ready_chance = 0.6;
  double late_chance = 0.03;
  bool fast_codes = false;
  int operations = 400;
};

void random_mix_body(Bench &bench, const MixOptions &options) {
  bench.set_strobe_gap(options.gap_lo, options.gap_hi);
  std::array<SlotPlan, kSlots> plans;
  for (int slot = 0; slot < kSlots; ++slot) {
    plans[slot].code_ms = kCodePeriods[bench.random(0, 4)];
    plans[slot].overlay_len = bench.chance(0.3) ? static_cast<int>(bench.random(1, 2048)) : 25;
    bench.load_code(slot, plans[slot].code_ms, plans[slot].overlay_len);
  }
  bench.note("code loaded for ten slots");

  // Start most slots
  for (int slot = 0; slot < kSlots; ++slot) {
    if (slot % 4 == 3) continue;
    Channel channel;
    channel.slot = slot;
    channel.settings = random_settings(bench, plans[slot].code_ms, plans[slot].overlay_len);
    channel.handoff = random_handoff(bench, channel.settings, command_apply(bench, 500, 3000));
    if (options.fast_codes) channel.handoff.code_freq = bench.random(0x80000000u, 0xF0000000u);
    start_channel(bench, channel, false);
  }

  // Close the loops on most dumps, a few of them late
  bench.on_dump([&](const cg::DumpRecord &dump) {
    if (!bench.chance(0.9)) return;
    cg::UpdateRecord update = random_update(bench, dump);
    const int slot = dump.channel - kFirstChannel;
    if (update.dump_ms > plans[slot].code_ms && dump.ms_in_code != 0) update.dump_ms = 1;
    const uint64_t delay = bench.chance(options.late_chance) ? 9000 : bench.random(10, 3000);
    bench.send_update(update, bench.cycle() + delay);
  });
  bench.set_dump_ready_chance(options.ready_chance);

  const uint32_t read_offsets[] = {kChStatus, kChFlags, kChCarrFreq, kChCodeFreq, kSetReplica, kSetTaps,
                                   kSetCommit, kCmdIssue, kActReplica, kActReplica + 0x04, kActReplica + 0x0C,
                                   kActReplica + 0x14, kActReplica + 0x18, kMeasPeriod, kMeasChip,
                                   kMeasCodeFrac, kMeasCycles, kMeasCarrFrac, kMeasState, 0x4C, 0x7C, 0xFC};
  int operations[9] = {};
  int meas_reads = 0;
  for (int op = 0; op < options.operations && !bench.stopped(); ++op) {
    bench.run_samples(bench.random(50, 2500));
    const int slot = static_cast<int>(bench.random(0, kSlots - 1));
    const uint32_t base = channel_base(slot);
    const uint32_t kind = bench.random(0, 99);

    if (kind < 15) {
      // NCO command on a running slot
      if (!slot_running(bench, slot)) continue;
      const cg::SlotState &state = bench.model().slot(kFirstChannel + slot);
      const int32_t carr_freq = state.carr_freq + static_cast<int32_t>(bench.random(0, 100000)) - 50000;
      const int dump_ms = bench.chance(0.3) ? 1 : -1;
      bench.issue_nco(slot, command_apply(bench, 64, 1500), carr_freq, state.code_freq + bench.random(0, 999),
                      static_cast<int32_t>(bench.random(0, 0xFFFFFFFFu)), static_cast<int8_t>(bench.random(0, 255)),
                      dump_ms, bench.chance(0.5));
      ++operations[0];
    } else if (kind < 22) {
      // Stop a running slot
      if (!slot_running(bench, slot)) continue;
      bench.write(base + kCmdApply, command_apply(bench, 64, 600));
      bench.write(base + kCmdIssue, kCmdStop);
      ++operations[1];
    } else if (kind < 37) {
      // Hand off a slot, with new settings
      if (bench.model().slot(kFirstChannel + slot).command_pending) continue;
      Channel channel;
      channel.slot = slot;
      channel.settings = random_settings(bench, plans[slot].code_ms, plans[slot].overlay_len);
      channel.handoff = random_handoff(bench, channel.settings, command_apply(bench, 100, 2000));
      channel.handoff.dump_ms = bench.random(1, plans[slot].code_ms);
      if (options.fast_codes && bench.chance(0.5)) channel.handoff.code_freq = bench.random(0x80000000u, 0xF0000000u);
      if (!bench.model().slot(kFirstChannel + slot).committed) {
        bench.write_settings(slot, channel.settings, true);
      }
      bench.handoff(slot, channel.handoff);
      ++operations[2];
    } else if (kind < 45) {
      // Rewrite the code of an idle slot
      if (!slot_idle(bench, slot) || bench.model().slot(kFirstChannel + slot).committed) continue;
      plans[slot].code_ms = kCodePeriods[bench.random(0, 4)];
      plans[slot].overlay_len = bench.chance(0.5) ? static_cast<int>(bench.random(1, 2048)) : 25;
      bench.load_code(slot, plans[slot].code_ms, plans[slot].overlay_len);
      bench.write_settings(slot, random_settings(bench, plans[slot].code_ms, plans[slot].overlay_len), true);
      ++operations[3];
    } else if (kind < 58) {
      // Commit new settings on a running slot
      if (bench.model().slot(kFirstChannel + slot).committed) {
        bench.expect_write(base + kSetTaps, 0, true);
        continue;
      }
      bench.write_settings(slot, random_settings(bench, plans[slot].code_ms, plans[slot].overlay_len),
                           bench.chance(0.8));
      ++operations[4];
    } else if (kind < 80) {
      // Read back registers and code
      for (int count = 0; count < 4; ++count) {
        bench.read(base + read_offsets[bench.random(0, sizeof read_offsets / sizeof read_offsets[0] - 1)]);
      }
      bench.read(code_base(slot) + 4 * bench.random(0, 0x3FF));
      ++operations[5];
    } else if (kind < 86) {
      // Clear flags
      bench.read(base + kChFlags);
      bench.write(base + kChFlags, bench.random(0, 15));
      bench.read(base + kChFlags);
      ++operations[6];
    } else if (kind < 94) {
      // Schedule a measurement epoch
      const uint64_t next = bench.next_sample() + bench.random(20, 3000);
      bench.model_write(kEpochNextLo, static_cast<uint32_t>(next));
      bench.model_write(kEpochNextHi, static_cast<uint32_t>(next >> 32));
      bench.model_write(kEpochPeriod, bench.chance(0.5) ? 0 : bench.random(500, 5000));
      bench.model_write(kEpochCtrl, 1);
      ++operations[7];
    } else {
      // Read and release a measurement bank
      for (int s = 0; s < kSlots; ++s) {
        if (!bench.read(channel_base(s) + kMeasCycles).error) ++meas_reads;
        bench.read(channel_base(s) + kMeasState);
      }
      if (bench.model_read(kMeasStatus) & 3u) bench.model_write(kMeasRelease, 1);
      if (bench.chance(0.5)) bench.model_write(kEpochCtrl, 0);
      ++operations[8];
    }
  }
  bench.note("operations: " + std::to_string(operations[0]) + " NCO, " + std::to_string(operations[1]) + " stop, " +
             std::to_string(operations[2]) + " handoff, " + std::to_string(operations[3]) + " code rewrite, " +
             std::to_string(operations[4]) + " settings, " + std::to_string(operations[5]) + " reads, " +
             std::to_string(operations[6]) + " flag clears, " + std::to_string(operations[7]) + " epochs, " +
             std::to_string(operations[8]) + " releases, " + std::to_string(meas_reads) + " measurement reads");
}

}  // namespace

ENGINE_TEST(10, random_mix, 0x0E51D00A, 150000000) { random_mix_body(bench, MixOptions{}); }

// Shortest strobe gap, code rates up to 0.94 chip per sample, more late updates
ENGINE_TEST(12, random_mix_tight, 0x0E51D00C, 150000000) {
  MixOptions options;
  options.gap_lo = 10;
  options.gap_hi = 10;
  options.ready_chance = 0.3;
  options.late_chance = 0.08;
  options.fast_codes = true;
  options.operations = 300;
  random_mix_body(bench, options);
}

// Core reset with dumps, updates and commands in flight
ENGINE_TEST(11, reset_mid_traffic, 0x0E51D00B, 40000000) {
  const int slots[] = {1, 4, 8};
  std::array<cg::Settings, kSlots> settings{};
  for (int slot : slots) {
    Channel channel;
    channel.slot = slot;
    channel.settings = random_settings(bench, 4, 25);
    channel.handoff = random_handoff(bench, channel.settings, command_apply(bench, 400, 600));
    settings[slot] = channel.settings;
    start_channel(bench, channel, true);
  }
  bench.on_dump([&](const cg::DumpRecord &dump) {
    bench.send_update(random_update(bench, dump), bench.cycle() + bench.random(10, 3000));
  });
  bench.run_samples(15000);

  for (int round = 0; round < 3 && !bench.stopped(); ++round) {
    // Leave dumps, updates and a command in flight
    bench.hold_dumps(true);
    const cg::SlotState &state = bench.model().slot(kFirstChannel + 4);
    bench.issue_nco(4, command_apply(bench, 2000, 4000), state.carr_freq, state.code_freq, 0, 3);
    bench.run_samples(bench.random(3000, 9000));
    bench.core_reset(static_cast<int>(bench.random(3, 12)));
    bench.hold_dumps(false);

    // Access on the first cycle after the reset, then read back the reset state
    if (round == 1) {
      bench.read(channel_base(slots[0]) + kChStatus);
    } else {
      bench.read(code_base(slots[0]) + kPilotBase + 4 * bench.random(0, 127));
    }
    for (int slot : slots) {
      const uint32_t base = channel_base(slot);
      bench.read(base + kChStatus);
      bench.read(base + kChFlags);
      bench.read(base + kChCarrFreq);
      bench.read(base + kSetReplica);
      bench.read(base + kActReplica);
      bench.read(base + kCmdApply);
      bench.read(base + kCmdIssue);
      bench.read(code_base(slot) + kDataBase + 4 * bench.random(0, 127));
    }

    // Restart from the code kept through the reset
    const uint64_t checked = bench.dumps_checked();
    for (int slot : slots) {
      Channel channel;
      channel.slot = slot;
      channel.settings = random_settings(bench, 4, 25);
      channel.handoff = random_handoff(bench, channel.settings, command_apply(bench, 300, 600));
      start_channel(bench, channel, false);
    }
    while (!bench.stopped() && bench.dumps_checked() < checked + 12) {
      if (bench.next_sample() > 200000) {
        bench.fail("too few dumps after the reset");
        break;
      }
      bench.run_samples(2000);
    }
  }
}

}  // namespace engine_tb
