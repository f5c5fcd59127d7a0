// Code steps at millisecond boundaries

#include <algorithm>
#include <array>
#include <functional>
#include <string>
#include <vector>

#include "tests.h"

namespace engine_tb {

namespace {

constexpr uint64_t kChipsPerMs = 1023;

// Half a chip per sample, so a millisecond is 2,046 samples and a chip two
constexpr uint32_t kHalfChip = 0x80000000u;

// Samples to wait after an update's apply sample before the next update of
// the slot is sent. The strobe of a sample reaches the model at once, but
// the engine steps a slot up to 18 cycles later, and an update that arrives
// before that step replaces the pending one.
constexpr uint64_t kAfterApply = 4;

const int8_t kKeySizes[kSlots] = {-128, -65, -64, -63, -1, 1, 63, 64, 65, 127};

// Samples from the next one until the prompt starts a sample at or past
// chip `chips` counted from the start of its current millisecond
uint64_t samples_to_chip(const cg::SlotState &s, uint64_t chips) {
  const uint64_t position = (static_cast<uint64_t>(s.chip_in_ms) << 32) | s.code_frac;
  const uint64_t target = chips << 32;
  if (target <= position || s.code_freq == 0) return 0;
  return (target - position + s.code_freq - 1) / s.code_freq;
}

// First sample of the next millisecond at least `lead` samples ahead
uint64_t next_boundary(Bench &bench, int slot, uint64_t lead) {
  const cg::SlotState &s = bench.model().slot(kFirstChannel + slot);
  for (uint64_t ms = 1; ms < 40; ++ms) {
    const uint64_t ahead = samples_to_chip(s, kChipsPerMs * ms);
    if (ahead >= lead) return bench.next_sample() + ahead;
  }
  bench.fail("test setup: no boundary ahead of slot " + std::to_string(slot));
  return bench.next_sample() + lead;
}

// Every slot on the same code phase as slot 0
bool aligned(Bench &bench) {
  const cg::SlotState &first = bench.model().slot(kFirstChannel);
  for (int slot = 1; slot < kSlots; ++slot) {
    const cg::SlotState &s = bench.model().slot(kFirstChannel + slot);
    if (s.chip != first.chip || s.code_frac != first.code_frac || s.ms_in_code != first.ms_in_code ||
        s.period_count != first.period_count || s.ms_count != first.ms_count || s.rewound != first.rewound) {
      return false;
    }
  }
  return true;
}

// Update that steps the code phase and keeps everything else
cg::UpdateRecord step_update(Bench &bench, int slot, uint32_t apply, int8_t step, uint8_t dump_ms) {
  const cg::SlotState &s = bench.model().slot(kFirstChannel + slot);
  cg::UpdateRecord u;
  u.channel = static_cast<uint8_t>(kFirstChannel + slot);
  u.apply = apply;
  u.cmd_seq = s.cmd_seq;
  u.carr_freq = s.carr_freq;
  u.code_freq = s.code_freq;
  u.code_step = step;
  u.carr_step = static_cast<int32_t>(bench.random(0, 0xFFFFFFFFu));
  u.dump_ms = dump_ms;
  u.overlay_wipe = true;
  u.state = 4;
  u.lock = 3;
  u.cn0 = 44;
  return u;
}

// Ten slots on one code phase with the overlay wiped, so all dump together
void start_aligned(Bench &bench, uint32_t code_freq, uint32_t chip_in_ms, uint32_t ms_in_code, int dump_ms) {
  bench.set_strobe_gap(10, 12);
  for (int slot = 0; slot < kSlots; ++slot) bench.load_code(slot, 4, 25);
  const uint32_t apply = static_cast<uint32_t>(bench.next_sample()) + 2000;
  Handoff common = random_handoff(bench, random_settings(bench, 4, 25), apply);
  common.code_freq = code_freq;
  common.chip_in_ms = chip_in_ms;
  common.ms_in_code = ms_in_code;
  common.dump_ms = static_cast<uint32_t>(dump_ms);
  common.overlay_wipe = true;
  for (int slot = 0; slot < kSlots; ++slot) {
    Channel channel;
    channel.slot = slot;
    channel.settings = random_settings(bench, 4, 25);
    channel.handoff = common;
    channel.handoff.carr_freq = static_cast<int32_t>(bench.random(0, 1u << 29)) - (1 << 28);
    channel.handoff.carr_phase = bench.random(0, 0xFFFFFFFFu);
    start_channel(bench, channel, false);
  }
  bench.run_until_sample(apply + 1);
  bench.note("ten slots running from sample " + std::to_string(apply));
}

// Dumps of one slot never come closer than 900 samples and never repeat a
// sample; every dump is also kept for the test
struct DumpWatch {
  std::array<uint64_t, kSlots> last{};
  std::array<uint64_t, kSlots> count{};
  uint64_t closest = ~0ull;
  std::vector<cg::DumpRecord> log;

  void attach(Bench &bench, std::function<void(const cg::DumpRecord &)> also = nullptr) {
    bench.on_dump([this, &bench, also](const cg::DumpRecord &dump) {
      const int slot = dump.channel - kFirstChannel;
      if (count[slot] > 0) {
        if (dump.sample <= last[slot]) {
          bench.fail("slot " + std::to_string(slot) + " dumped sample " + std::to_string(dump.sample) +
                     " after sample " + std::to_string(last[slot]));
        } else {
          closest = std::min(closest, dump.sample - last[slot]);
          if (dump.sample - last[slot] <= 900) {
            bench.fail("slot " + std::to_string(slot) + " dumped on samples " + std::to_string(last[slot]) + " and " +
                       std::to_string(dump.sample));
          }
        }
      }
      last[slot] = dump.sample;
      ++count[slot];
      log.push_back(dump);
      if (also) also(dump);
    });
  }
};

// Check that nothing was dropped or overrun and every slot reads back clean
void check_clean(Bench &bench) {
  for (int slot = 0; slot < kSlots; ++slot) {
    const uint32_t flags = bench.channel_flags(slot);
    if (flags & kFlagDumpOverrun) bench.fail("DUMP_OVERRUN on slot " + std::to_string(slot));
  }
  if (bench.dumps_dropped() != 0) bench.fail(std::to_string(bench.dumps_dropped()) + " dumps dropped");
  if (bench.model().irq_status() & (cg::kIrqDumpOverrun | cg::kIrqLateUpdate | cg::kIrqUpdateOverrun)) {
    bench.fail("test setup: model raised an overrun or a late update");
  }
}

// One step per slot on sample `boundary + offset`, by update or host command
// or both, then the opposite move in the middle of the millisecond
struct SlotStep {
  int8_t update_step = 0;
  int8_t host_step = 0;
  bool use_update = true;
  bool use_host = false;
};

void step_round(Bench &bench, uint64_t boundary, int offset, const std::array<SlotStep, kSlots> &steps,
                uint8_t dump_ms) {
  const uint64_t apply = boundary + offset;

  // Issue the host commands ahead of their sample
  for (int slot = 0; slot < kSlots; ++slot) {
    if (!steps[slot].use_host) continue;
    const cg::SlotState &s = bench.model().slot(kFirstChannel + slot);
    if (!bench.issue_nco(slot, static_cast<uint32_t>(apply), s.carr_freq, s.code_freq,
                         static_cast<int32_t>(bench.random(0, 0xFFFFFFFFu)), steps[slot].host_step)) {
      bench.fail("NCO command of slot " + std::to_string(slot) + " refused");
    }
  }
  for (int slot = 0; slot < kSlots; ++slot) {
    if (steps[slot].use_update) {
      bench.send_update(step_update(bench, slot, static_cast<uint32_t>(apply), steps[slot].update_step, dump_ms));
    }
  }
  bench.wait_updates();
  if (bench.next_sample() > apply) bench.fail("test setup: steps for sample " + std::to_string(apply) + " sent late");
  bench.run_until_sample(apply + kAfterApply);

  // Undo the move in the middle of the millisecond, in parts of at most -128 or +127
  std::array<int, kSlots> left{};
  for (int slot = 0; slot < kSlots; ++slot) {
    left[slot] = -((steps[slot].use_update ? steps[slot].update_step : 0) +
                   (steps[slot].use_host ? steps[slot].host_step : 0));
  }
  uint64_t undo = boundary + kChipsPerMs;
  for (int part = 0; part < 3; ++part) {
    bool any = false;
    for (int slot = 0; slot < kSlots; ++slot) {
      if (left[slot] == 0) continue;
      const int piece = std::clamp(left[slot], -128, 127);
      left[slot] -= piece;
      bench.send_update(step_update(bench, slot, static_cast<uint32_t>(undo), static_cast<int8_t>(piece), dump_ms));
      any = true;
    }
    if (!any) break;
    bench.wait_updates();
    bench.run_until_sample(undo + kAfterApply);
    undo += 8;
  }
  if (!aligned(bench)) bench.fail("test setup: slots not on one code phase after the round at " + std::to_string(apply));
}

// All ten slots on one dump sample with a step of every size at, before and
// after it, for one dump period
void sweep_period(Bench &bench, uint8_t dump_ms, bool full) {
  static const int kKeyOffsets[] = {-2, -1, 0, 1, 2};
  static const int kSweepOffsets[] = {-6, -3, -1, 0, 1, 3, 5, -4};
  int round = 0;

  // Key sizes on each side of the boundary, a third of them by host command
  for (int offset : kKeyOffsets) {
    if (bench.stopped()) return;
    std::array<SlotStep, kSlots> steps{};
    for (int slot = 0; slot < kSlots; ++slot) {
      SlotStep &step = steps[slot];
      const int8_t size = kKeySizes[(slot + round) % kSlots];
      step.use_host = (slot + round) % 3 == 0;
      step.use_update = !step.use_host;
      (step.use_host ? step.host_step : step.update_step) = size;
    }
    step_round(bench, next_boundary(bench, 0, 400), offset, steps, dump_ms);
    ++round;
  }

  // Update and host command on one sample make one move of up to four chips
  static const int8_t kPairs[][2] = {{127, 127}, {-128, -128}, {127, -128}, {-128, 127}, {64, 64},
                                     {-64, -65}, {63, 1},      {-1, -63},   {100, 27},   {-100, -28}};
  for (int offset : {-3, -1, 0, 1}) {
    if (bench.stopped()) return;
    std::array<SlotStep, kSlots> steps{};
    for (int slot = 0; slot < kSlots; ++slot) {
      steps[slot].use_update = true;
      steps[slot].use_host = true;
      steps[slot].update_step = kPairs[(slot + round) % kSlots][0];
      steps[slot].host_step = kPairs[(slot + round) % kSlots][1];
    }
    step_round(bench, next_boundary(bench, 0, 400), offset, steps, dump_ms);
    ++round;
  }
  if (!full) return;

  // Every size from -128 to 127 once
  for (int first = -128; first <= 127 && !bench.stopped(); first += kSlots) {
    std::array<SlotStep, kSlots> steps{};
    for (int slot = 0; slot < kSlots; ++slot) {
      const int size = first + slot > 127 ? first + slot - 256 : first + slot;
      steps[slot].update_step = static_cast<int8_t>(size);
    }
    step_round(bench, next_boundary(bench, 0, 400), kSweepOffsets[round % 8], steps, dump_ms);
    ++round;
  }
}

// Switch every slot to a new dump period at its next dump
void switch_period(Bench &bench, uint8_t dump_ms) {
  const uint64_t boundary = next_boundary(bench, 0, 400);
  for (int slot = 0; slot < kSlots; ++slot) {
    bench.send_update(step_update(bench, slot, static_cast<uint32_t>(boundary - 100), 0, dump_ms));
  }
  bench.wait_updates();
  const uint64_t limit = bench.next_sample() + 30 * 2046;
  while (!bench.stopped() && bench.model().slot(kFirstChannel).dump_ms != dump_ms) {
    if (bench.next_sample() > limit) {
      bench.fail("test setup: dump period " + std::to_string(dump_ms) + " not taken");
      return;
    }
    bench.run_samples(100);
  }
  bench.note("dump period " + std::to_string(dump_ms) + " ms from about sample " + std::to_string(bench.next_sample()));
}

}  // namespace

// Steps of every size around a dump boundary shared by ten slots
ENGINE_TEST(20, step_boundary_sweep, 0x0E51D014, 60000000) {
  DumpWatch watch;
  watch.attach(bench);
  start_aligned(bench, kHalfChip, 900, 3, 1);

  for (uint8_t dump_ms : {1, 4, 20}) {
    if (bench.stopped()) break;
    if (dump_ms != 1) switch_period(bench, dump_ms);
    sweep_period(bench, dump_ms, dump_ms == 1);
    bench.note("steps done with " + std::to_string(dump_ms) + " ms dumps, " + std::to_string(bench.dumps_checked()) +
               " dumps checked");
  }
  check_clean(bench);
  if (watch.closest != ~0ull) bench.note("closest dumps of one slot " + std::to_string(watch.closest) + " samples apart");
}

// Step back on a dump sample, then forward over the same boundary 64 samples later
ENGINE_TEST(21, step_back_then_forward, 0x0E51D015, 30000000) {
  DumpWatch watch;
  watch.attach(bench);
  start_aligned(bench, kHalfChip, 900, 3, 1);
  static const int8_t kBack[] = {-128, -100, -65, -64, -128, -90, -70, -64, -127, -80};

  for (int round = 0; round < 4 && !bench.stopped(); ++round) {
    const uint64_t boundary = next_boundary(bench, 0, 400);
    const uint64_t back_at = boundary + (round % 2);

    // Back with the prompt stopped, half of the slots by host command
    for (int slot = 0; slot < kSlots; ++slot) {
      const cg::SlotState &s = bench.model().slot(kFirstChannel + slot);
      if ((slot + round) % 2 == 0) {
        if (!bench.issue_nco(slot, static_cast<uint32_t>(back_at), s.carr_freq, 0, 0, kBack[slot])) {
          bench.fail("NCO command of slot " + std::to_string(slot) + " refused");
        }
      } else {
        cg::UpdateRecord u = step_update(bench, slot, static_cast<uint32_t>(back_at), kBack[slot], 1);
        u.code_freq = 0;
        bench.send_update(u);
      }
    }
    bench.wait_updates();
    bench.run_until_sample(back_at + kAfterApply);
    for (int slot = 0; slot < kSlots; ++slot) {
      if (!bench.model().slot(kFirstChannel + slot).rewound) {
        bench.fail("test setup: slot " + std::to_string(slot) + " not rewound after the step back");
      }
    }

    // Forward again 64 samples later by update, or 104 samples later by host
    // command because of its lead, and restart every slot on sample 104
    const uint64_t forward_at = back_at + 64;
    const uint64_t restart_at = back_at + 104;
    for (int slot = 0; slot < kSlots; ++slot) {
      const cg::SlotState &s = bench.model().slot(kFirstChannel + slot);
      const int8_t forward = static_cast<int8_t>(std::min(127, -kBack[slot] + 2));
      if ((slot + round) % 3 == 0) {
        if (!bench.issue_nco(slot, static_cast<uint32_t>(restart_at), s.carr_freq, kHalfChip, 0, forward)) {
          bench.fail("NCO command of slot " + std::to_string(slot) + " refused");
        }
      } else {
        cg::UpdateRecord u = step_update(bench, slot, static_cast<uint32_t>(forward_at), forward, 1);
        u.code_freq = 0;
        bench.send_update(u);
      }
    }
    bench.wait_updates();
    bench.run_until_sample(forward_at + kAfterApply);
    for (int slot = 0; slot < kSlots; ++slot) {
      if ((slot + round) % 3 == 0) continue;
      cg::UpdateRecord u = step_update(bench, slot, static_cast<uint32_t>(restart_at), 0, 1);
      u.code_freq = kHalfChip;
      bench.send_update(u);
    }
    bench.wait_updates();
    bench.run_until_sample(forward_at + 600);
    const uint64_t step_dumps = static_cast<uint64_t>(
        std::count_if(watch.log.begin(), watch.log.end(), [&](const cg::DumpRecord &dump) {
          return dump.sample + 8 >= boundary && dump.sample <= forward_at + 600;
        }));
    if (step_dumps != kSlots) {
      bench.fail(std::to_string(step_dumps) + " dumps of ten slots around one boundary, expected ten");
    }
    for (int slot = 0; slot < kSlots; ++slot) {
      const cg::SlotState &s = bench.model().slot(kFirstChannel + slot);
      if (s.rewound) bench.fail("test setup: slot " + std::to_string(slot) + " still rewound");
    }
    bench.note("back on sample " + std::to_string(back_at) + " and forward from " + std::to_string(forward_at) +
               ", " + std::to_string(step_dumps) + " dumps");

    // Put every slot back on one phase for the next round
    for (int slot = 0; slot < kSlots; ++slot) {
      const cg::SlotState &first = bench.model().slot(kFirstChannel);
      const cg::SlotState &s = bench.model().slot(kFirstChannel + slot);
      const int64_t gap = (static_cast<int64_t>(first.chip) - s.chip) * 64 +
                          (static_cast<int64_t>(first.code_frac >> 26) - (s.code_frac >> 26));
      if (gap < -128 || gap > 127) bench.fail("test setup: slots too far apart to realign");
      bench.send_update(step_update(bench, slot, static_cast<uint32_t>(bench.next_sample() + 300),
                                    static_cast<int8_t>(gap), 1));
    }
    bench.wait_updates();
    bench.run_samples(310);
    if (!aligned(bench)) bench.fail("test setup: slots not realigned");
  }
  bench.run_samples(3 * 2046);
  check_clean(bench);
}

// Steps back over a boundary that does not dump keep the 20 ms dumps on the epoch
ENGINE_TEST(22, step_back_dump_20ms, 0x0E51D016, 40000000) {
  DumpWatch watch;
  watch.attach(bench);
  start_aligned(bench, 0xF0000000u, 0, 0, 20);

  // Step back over the second to seventh boundary of each integration, and
  // forward over some of them
  int boundaries = 0;
  while (!bench.stopped() && watch.count[0] < 3) {
    if (bench.next_sample() > 400000) {
      bench.fail("only " + std::to_string(watch.count[0]) + " dumps of slot 0 in 400000 samples");
      break;
    }
    const uint64_t boundary = next_boundary(bench, 0, 200);
    const uint32_t counted = bench.model().slot(kFirstChannel).ms_count + 1u;
    if (counted < 2 || counted > 7) {
      bench.run_until_sample(boundary + 10);
      continue;
    }
    const bool back = counted % 3 != 0;
    std::array<SlotStep, kSlots> steps{};
    for (int slot = 0; slot < kSlots; ++slot) {
      const int8_t size = back ? kKeySizes[slot % 4] : kKeySizes[6 + slot % 4];
      steps[slot].use_host = slot % 4 == 1;
      steps[slot].use_update = !steps[slot].use_host;
      (steps[slot].use_host ? steps[slot].host_step : steps[slot].update_step) = size;
    }
    step_round(bench, boundary, back ? 1 : -1, steps, 20);
    ++boundaries;
  }
  bench.drain();
  bench.note(std::to_string(boundaries) + " boundaries stepped over");

  // Every dump lies on the code epoch, 20 ms apart
  std::array<uint32_t, kSlots> last_period{};
  std::array<int, kSlots> count{};
  for (const cg::DumpRecord &dump : watch.log) {
    const int slot = dump.channel - kFirstChannel;
    if (dump.ms_in_code != 0 || dump.dump_ms != 20) {
      bench.fail("slot " + std::to_string(slot) + " dump of sample " + std::to_string(dump.sample) +
                 " at ms_in_code " + std::to_string(dump.ms_in_code) + " with dump_ms " + std::to_string(dump.dump_ms));
    }
    if (count[slot] > 0 && dump.period_count != last_period[slot] + 5) {
      bench.fail("slot " + std::to_string(slot) + " dump of sample " + std::to_string(dump.sample) + " is " +
                 std::to_string(dump.period_count - last_period[slot]) + " code periods after the last");
    }
    last_period[slot] = dump.period_count;
    ++count[slot];
  }
  for (int slot = 0; slot < kSlots; ++slot) {
    if (count[slot] < 3) bench.fail("slot " + std::to_string(slot) + " gave " + std::to_string(count[slot]) + " dumps");
  }
  check_clean(bench);
}

// Host step forward one chip before a boundary: the step dump's update is stale
ENGINE_TEST(23, host_step_stale_update, 0x0E51D017, 30000000) {
  const int slot = 5;
  start_aligned(bench, kHalfChip, 900, 1, 1);
  const int channel = kFirstChannel + slot;

  // Loop updates for every dump, from the dump's own cmd_seq
  std::vector<cg::DumpRecord> seen;
  DumpWatch watch;
  watch.attach(bench, [&](const cg::DumpRecord &dump) {
    if (dump.channel != channel) return;
    seen.push_back(dump);
    cg::UpdateRecord u = hold_update(dump, static_cast<uint32_t>(dump.sample) + kUpdateDelay);
    u.carr_freq = dump.carr_freq + 5000;
    u.dump_ms = 1;
    u.overlay_wipe = true;
    bench.send_update(u);
  });

  static const int8_t kForward[] = {64, 65, 100, 127};
  for (int8_t forward : kForward) {
    if (bench.stopped()) break;
    bench.run_samples(600);
    const cg::SlotState &s = bench.model().slot(channel);
    uint64_t ahead = samples_to_chip(s, kChipsPerMs - 1);
    if (ahead < 300) ahead = samples_to_chip(s, 2 * kChipsPerMs - 1);
    const uint64_t apply = bench.next_sample() + ahead;
    const int32_t host_freq = s.carr_freq - 123456;
    const uint8_t seq_before = s.cmd_seq;
    const size_t first = seen.size();
    if (!bench.issue_nco(slot, static_cast<uint32_t>(apply), host_freq, s.code_freq, 0, forward)) {
      bench.fail("NCO command refused");
    }
    bench.run_until_sample(apply + kUpdateDelay + 2);
    bench.wait_updates();

    // The step dump carries the old cmd_seq and its update is dropped
    bool step_dump = false;
    for (size_t n = first; n < seen.size(); ++n) {
      if (seen[n].sample != apply) continue;
      step_dump = true;
      if (seen[n].cmd_seq != seq_before) bench.fail("step dump does not carry the cmd_seq from before the command");
    }
    if (!step_dump) bench.fail("no step dump on the apply sample " + std::to_string(apply));
    const uint32_t flags = bench.channel_flags(slot);
    if (!(flags & kFlagUpdateDiscard)) bench.fail("UPDATE_DISCARD not set by the step dump's update");
    const uint32_t freq = bench.read(channel_base(slot) + kChCarrFreq).rdata;
    if (static_cast<int32_t>(freq) != host_freq) {
      bench.fail("carrier word " + hex(freq) + " after the stale update, host gave " + hex(static_cast<uint32_t>(host_freq)));
    }
    bench.write(channel_base(slot) + kChFlags, kFlagUpdateDiscard);
    bench.note("forward step " + std::to_string(forward) + " on sample " + std::to_string(apply) + " gave a stale update");

    // The next dump carries the new cmd_seq and restart, and its update is applied
    bench.run_samples(2 * 2046 + 600);
    bench.wait_updates();
    bool later = false;
    for (size_t n = first; n < seen.size(); ++n) {
      if (seen[n].sample <= apply) continue;
      if (!later && (!seen[n].restart || seen[n].cmd_seq != s.cmd_seq)) {
        bench.fail("dump after the step dump lacks restart or the new cmd_seq");
      }
      later = true;
    }
    if (bench.channel_flags(slot) & kFlagUpdateDiscard) bench.fail("later update discarded");
  }
  check_clean(bench);
}

}  // namespace engine_tb
