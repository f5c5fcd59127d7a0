// Code steps across millisecond boundaries

#include <algorithm>
#include <array>
#include <cstdlib>
#include <string>
#include <vector>

#include "tests.h"

namespace engine_tb {

namespace {

constexpr uint64_t kBoundary = 1023ull << 32;

// Two dumps of one slot are more than this many samples apart
constexpr uint64_t kMinDumpGap = 900;

enum class Source { update, command, both };
enum class Timing { at, before, after };

struct StepCase {
  Source source = Source::update;
  int8_t update_step = 0;
  int8_t command_step = 0;
};

struct SlotPlan {
  int code_ms = 4;
  int dump_ms = 1;
};

const char *source_name(Source source) {
  switch (source) {
    case Source::update:
      return "update";
    case Source::command:
      return "command";
    default:
      return "update and command";
  }
}

const char *timing_name(Timing timing) {
  switch (timing) {
    case Timing::at:
      return "on the dump sample";
    case Timing::before:
      return "before the boundary";
    default:
      return "after the boundary";
  }
}

// First sample after the NCO's next millisecond boundary, with no step on the way
uint64_t next_boundary_sample(Bench &bench, int slot) {
  const cg::SlotState &s = bench.model().slot(kFirstChannel + slot);
  const uint64_t position = (static_cast<uint64_t>(s.chip_in_ms) << 32) | s.code_frac;
  return bench.next_sample() + (kBoundary - position + s.code_freq - 1) / s.code_freq;
}

// Update that keeps the rates and the dump period and makes one code step
cg::UpdateRecord step_update(Bench &bench, int slot, uint64_t apply, int8_t step, int dump_ms) {
  const cg::SlotState &s = bench.model().slot(kFirstChannel + slot);
  cg::UpdateRecord u;
  u.channel = static_cast<uint8_t>(kFirstChannel + slot);
  u.apply = static_cast<uint32_t>(apply);
  u.cmd_seq = s.cmd_seq;
  u.carr_freq = s.carr_freq;
  u.code_freq = s.code_freq;
  u.code_step = step;
  u.carr_step = static_cast<int32_t>(bench.random(0, 0xFFFFFFFFu));
  u.dump_ms = static_cast<uint8_t>(dump_ms);
  u.overlay_wipe = s.overlay_wipe;
  u.state = 4;
  u.lock = 3;
  u.cn0 = 45;
  return u;
}

// Start every slot on one code phase and rate, so that all dump on one sample
void start_aligned(Bench &bench, const std::vector<SlotPlan> &plans, uint32_t code_freq) {
  bench.set_strobe_gap(10, 10);
  for (int slot = 0; slot < kSlots; ++slot) bench.load_code(slot, plans[slot].code_ms, 25);
  const uint32_t apply = static_cast<uint32_t>(bench.next_sample()) + 3000;
  const uint32_t code_frac = bench.random(0, 0xFFFFFFFFu);
  for (int slot = 0; slot < kSlots; ++slot) {
    Channel channel;
    channel.slot = slot;
    channel.settings = random_settings(bench, plans[slot].code_ms, 25);
    channel.handoff = random_handoff(bench, channel.settings, apply);
    channel.handoff.code_freq = code_freq;
    channel.handoff.code_frac = code_frac;
    channel.handoff.chip_in_ms = 1000;
    channel.handoff.dump_ms = static_cast<uint32_t>(plans[slot].dump_ms);
    start_channel(bench, channel, false);
  }
  bench.note("ten slots handed off for sample " + std::to_string(apply));
  bench.run_until_sample(apply + 1);
}

// Check that no slot dumps twice close together and that nothing is dropped
class DumpWatch {
 public:
  explicit DumpWatch(Bench &bench) : bench_(bench) {
    bench.on_dump([this](const cg::DumpRecord &dump) {
      const int slot = static_cast<int>(dump.channel) - kFirstChannel;
      if (seen_[slot] && dump.sample - last_[slot] <= kMinDumpGap) {
        bench_.fail("slot " + std::to_string(slot) + " dumped on samples " + std::to_string(last_[slot]) + " and " +
                    std::to_string(dump.sample) + ", closer than " + std::to_string(kMinDumpGap));
      }
      seen_[slot] = true;
      last_[slot] = dump.sample;
      ++count_[slot];
    });
  }

  void check(const std::string &where) {
    if (bench_.dumps_dropped() != 0 || bench_.dump_overrun_events() != 0) {
      bench_.fail(where + ": " + std::to_string(bench_.dumps_dropped()) + " dumps dropped, " +
                  std::to_string(bench_.dump_overrun_events()) + " DUMP_OVERRUN pulses");
    }
  }

  uint64_t count(int slot) const { return count_[slot]; }

 private:
  Bench &bench_;
  std::array<bool, kSlots> seen_{};
  std::array<uint64_t, kSlots> last_{};
  std::array<uint64_t, kSlots> count_{};
};

// Undo the steps of a round in the middle of the millisecond, in chunks an update can carry
void compensate(Bench &bench, const std::vector<SlotPlan> &plans, const std::array<int, kSlots> &moved,
                uint64_t first_apply, uint64_t spacing) {
  std::array<int, kSlots> left{};
  for (int slot = 0; slot < kSlots; ++slot) left[slot] = -moved[slot];
  for (uint64_t apply = first_apply; !bench.stopped(); apply += spacing) {
    bool any = false;
    for (int slot = 0; slot < kSlots; ++slot) {
      if (left[slot] == 0) continue;
      const int chunk = std::clamp(left[slot], -128, 127);
      bench.send_update(step_update(bench, slot, apply, static_cast<int8_t>(chunk), plans[slot].dump_ms));
      left[slot] -= chunk;
      any = true;
    }
    if (!any) break;
    bench.wait_updates();
    bench.run_until_sample(apply + 2);
  }
}

// Apply one round of steps around the next boundary and bring the slots back in step
// Returns the number of step dumps, the dumps on the sample of a step before the boundary.
int run_round(Bench &bench, const std::vector<SlotPlan> &plans, const std::array<StepCase, kSlots> &cases,
               const std::array<Timing, kSlots> &timings, const std::array<int, kSlots> &offsets, uint64_t lead,
               uint64_t compensate_after, uint64_t spacing) {
  // Find a boundary far enough ahead for the command lead
  uint64_t dump = next_boundary_sample(bench, 0);
  while (!bench.stopped() && dump < bench.next_sample() + lead) {
    bench.run_until_sample(dump + 4);
    dump = next_boundary_sample(bench, 0);
  }
  for (int slot = 1; slot < kSlots; ++slot) {
    if (next_boundary_sample(bench, slot) != dump) {
      bench.fail("test setup: slot " + std::to_string(slot) + " out of step with slot 0");
      return 0;
    }
  }

  // Issue the commands first, then the updates
  std::array<uint64_t, kSlots> apply{};
  std::array<int, kSlots> moved{};
  for (int slot = 0; slot < kSlots; ++slot) {
    const int offset = timings[slot] == Timing::at ? 0 : offsets[slot];
    apply[slot] = timings[slot] == Timing::before ? dump - offset : dump + offset;
    const StepCase &c = cases[slot];
    if (c.source == Source::update) continue;
    const cg::SlotState &s = bench.model().slot(kFirstChannel + slot);
    if (!bench.issue_nco(slot, static_cast<uint32_t>(apply[slot]), s.carr_freq, s.code_freq,
                         static_cast<int32_t>(bench.random(0, 0xFFFFFFFFu)), c.command_step)) {
      bench.fail("NCO command of slot " + std::to_string(slot) + " refused");
    }
    moved[slot] += c.command_step;
  }
  for (int slot = 0; slot < kSlots; ++slot) {
    const StepCase &c = cases[slot];
    if (c.source == Source::command) continue;
    bench.send_update(step_update(bench, slot, apply[slot], c.update_step, plans[slot].dump_ms));
    moved[slot] += c.update_step;
  }
  bench.wait_updates();
  bench.run_until_sample(dump + 16);

  // Count the step dumps
  int step_dumps = 0;
  for (int slot = 0; slot < kSlots; ++slot) {
    if (timings[slot] == Timing::before && bench.last_model_dump(slot).sample == apply[slot]) ++step_dumps;
  }

  compensate(bench, plans, moved, dump + compensate_after, spacing);
  return step_dumps;
}

}  // namespace

// Every code step size from updates and commands around a boundary that all slots dump on
ENGINE_TEST(14, step_boundary_sizes, 0x0E51D00E, 120000000) {
  const std::vector<SlotPlan> plans(kSlots, SlotPlan{4, 1});
  start_aligned(bench, plans, fast_code_freq(bench));
  DumpWatch watch(bench);
  bench.set_dump_ready_chance(1.0 / 16);
  bench.wait_model_dump(0, 10000);

  // List every step size from both sources and some summed pairs
  std::vector<StepCase> cases;
  for (int step = -128; step <= 127; ++step) {
    if (step == 0) continue;
    cases.push_back({Source::update, static_cast<int8_t>(step), 0});
    cases.push_back({Source::command, 0, static_cast<int8_t>(step)});
  }
  const int8_t extremes[] = {-128, -96, -1, 1, 96, 127};
  for (int8_t a : extremes) {
    for (int8_t b : extremes) cases.push_back({Source::both, a, b});
  }
  std::shuffle(cases.begin(), cases.end(), bench.rng);
  bench.note(std::to_string(cases.size()) + " step cases in " + std::to_string((cases.size() + kSlots - 1) / kSlots) +
             " rounds");

  // Place each case on, before or after the boundary
  // A quarter chip per sample puts a step of s/64 chip within s/16 samples of the boundary.
  size_t next = 0;
  int step_dumps = 0;
  for (int round = 0; next < cases.size() && !bench.stopped(); ++round) {
    std::array<StepCase, kSlots> chosen{};
    std::array<Timing, kSlots> timings{};
    std::array<int, kSlots> offsets{};
    for (int slot = 0; slot < kSlots; ++slot) {
      if (next < cases.size()) chosen[slot] = cases[next++];
      const int total = chosen[slot].update_step + chosen[slot].command_step;
      timings[slot] = static_cast<Timing>((round + slot) % 3);
      offsets[slot] = 1 + static_cast<int>(bench.random(0, static_cast<uint32_t>(std::abs(total) / 16 + 1)));
    }
    step_dumps += run_round(bench, plans, chosen, timings, offsets, 500, 1500, 600);
    watch.check("round " + std::to_string(round));
    if (round % 10 == 0) {
      const int slot = round % kSlots;
      bench.note("round " + std::to_string(round) + ", slot " + std::to_string(slot) + " stepped " +
                 std::to_string(chosen[slot].update_step + chosen[slot].command_step) + "/64 chip by " +
                 source_name(chosen[slot].source) + " " + timing_name(timings[slot]));
    }
  }

  bench.run_samples(5000);
  for (int slot = 0; slot < kSlots; ++slot) bench.read(channel_base(slot) + kChFlags);
  bench.note(std::to_string(step_dumps) + " step dumps");
  if (step_dumps == 0) bench.fail("test setup: no step crossed a boundary forward");
  watch.check("end");
  if (bench.model().irq_status() & cg::kIrqDumpOverrun) bench.fail("model raised DUMP_OVERRUN");
}

// Steps across dump and non-dump boundaries with dump periods of 1 to 20 ms
ENGINE_TEST(15, step_boundary_periods, 0x0E51D00F, 120000000) {
  const std::vector<SlotPlan> plans = {{4, 1},   {4, 2},   {4, 3},  {4, 4},  {4, 20},
                                       {10, 10}, {10, 20}, {1, 1},  {1, 5},  {1, 20}};
  start_aligned(bench, plans, 0xE0000000u + bench.random(0, 1u << 24));
  DumpWatch watch(bench);
  bench.set_dump_ready_chance(1.0 / 16);

  // One random step per slot on each of 120 boundaries
  // At 0.875 chip per sample a two-chip step reaches three samples from the boundary.
  const int rounds = 120;
  int step_dumps = 0;
  for (int round = 0; round < rounds && !bench.stopped(); ++round) {
    std::array<StepCase, kSlots> chosen{};
    std::array<Timing, kSlots> timings{};
    std::array<int, kSlots> offsets{};
    for (int slot = 0; slot < kSlots; ++slot) {
      StepCase &c = chosen[slot];
      c.source = static_cast<Source>(bench.random(0, 2));
      if (c.source != Source::command) c.update_step = static_cast<int8_t>(bench.random(0, 255));
      if (c.source != Source::update) c.command_step = static_cast<int8_t>(bench.random(0, 255));
      timings[slot] = static_cast<Timing>(bench.random(0, 2));
      offsets[slot] = static_cast<int>(bench.random(1, 3));
    }
    step_dumps += run_round(bench, plans, chosen, timings, offsets, 450, 100, 150);
    watch.check("round " + std::to_string(round));
    if (round % 20 == 0) bench.note("round " + std::to_string(round) + " of " + std::to_string(rounds));
  }

  bench.run_samples(30000);
  bench.note(std::to_string(step_dumps) + " step dumps");
  if (step_dumps == 0) bench.fail("test setup: no step crossed a boundary forward");
  for (int slot = 0; slot < kSlots; ++slot) {
    bench.read(channel_base(slot) + kChFlags);
    bench.note("slot " + std::to_string(slot) + ": " + std::to_string(plans[slot].dump_ms) + " ms dumps, " +
               std::to_string(watch.count(slot)) + " checked");
  }
  watch.check("end");
}

// A host command's forward step across a boundary, and the stale update of its dump
ENGINE_TEST(16, host_step_stale_dump, 0x0E51D010, 60000000) {
  const int slot = 5;
  Channel channel;
  channel.slot = slot;
  channel.settings = random_settings(bench, 4, 25);
  channel.handoff = random_handoff(bench, channel.settings, static_cast<uint32_t>(bench.next_sample()) + 400);
  start_channel(bench, channel, true);
  DumpWatch watch(bench);
  const uint32_t base = channel_base(slot);
  const int channel_number = kFirstChannel + slot;

  // Expect the host words to hold after the stale update
  const auto expect_host_words = [&](int32_t carr_freq, const char *variant) {
    const cg::SlotState &s = bench.model().slot(channel_number);
    if (s.carr_freq != carr_freq) {
      bench.fail(std::string(variant) + ": model carrier word " + hex(static_cast<uint32_t>(s.carr_freq)) +
                 " is not the host's " + hex(static_cast<uint32_t>(carr_freq)));
    }
    bench.read(base + kChCarrFreq);
    bench.read(base + kChCodeFreq);
    const uint32_t flags = bench.channel_flags(slot);
    if (!(flags & kFlagUpdateDiscard) || !(s.flags & kFlagUpdateDiscard)) {
      bench.fail(std::string(variant) + ": UPDATE_DISCARD not set");
    }
    bench.write(base + kChFlags, kFlagUpdateDiscard);
  };

  // Expect the dump after the command to carry its sequence number and restart
  const auto expect_next_dump = [&](uint8_t seq, int32_t carr_freq, const char *variant) {
    const cg::DumpRecord next = bench.wait_model_dump(slot, 20000);
    if (next.cmd_seq != ((seq + 1) & 15) || !next.restart || next.carr_freq != carr_freq) {
      bench.fail(std::string(variant) + ": dump of sample " + std::to_string(next.sample) + " has cmd_seq " +
                 std::to_string(next.cmd_seq) + " restart " + std::to_string(next.restart) +
                 ", expected cmd_seq " + std::to_string((seq + 1) & 15) + " with restart and the host word");
    }
  };

  for (int variant = 0; variant < 4 && !bench.stopped(); ++variant) {
    const char *label = variant == 0   ? "forward step one chip before the boundary"
                        : variant == 1 ? "forward step with an older update pending"
                        : variant == 2 ? "forward step one chip before an epoch"
                                       : "forward step back over a dumped boundary";
    bench.note(label);
    bench.wait_model_dump(slot, 20000);
    bench.run_samples(200);

    // Find the boundary and the sample one chip before it
    const cg::SlotState &s = bench.model().slot(channel_number);
    uint64_t dump = next_boundary_sample(bench, slot);
    if (variant == 2) {
      while (!bench.stopped() && bench.model().slot(channel_number).ms_in_code != channel.settings.code_ms - 1) {
        bench.run_until_sample(dump + 4);
        dump = next_boundary_sample(bench, slot);
      }
    }
    const uint64_t position = (static_cast<uint64_t>(s.chip_in_ms) << 32) | s.code_frac;
    const uint64_t one_chip = kBoundary - (1ull << 32);
    const uint64_t before = bench.next_sample() + (one_chip - position) / s.code_freq;
    const uint8_t seq = s.cmd_seq;
    const int32_t old_carr = s.carr_freq;
    const int32_t host_carr = old_carr + 123457 + 1000 * variant;
    const uint32_t host_code = s.code_freq + 999;

    if (variant < 3) {
      // Command on the sample one chip before the boundary, 1.5 chips forward
      const uint64_t apply = before;
      if (!bench.issue_nco(slot, static_cast<uint32_t>(apply), host_carr, host_code, 0x20000000, 96)) {
        bench.fail(std::string(label) + ": command refused");
      }
      cg::DumpRecord previous = bench.last_model_dump(slot);
      if (variant == 1) {
        cg::UpdateRecord older = hold_update(previous, static_cast<uint32_t>(apply) + 100);
        older.carr_freq = old_carr;
        bench.send_update(older);
        bench.wait_updates();
      }
      bench.run_until_sample(apply + 2);

      // The step dump ends on the sample before the command and carries the old sequence number
      const cg::DumpRecord step_dump = bench.last_model_dump(slot);
      if (step_dump.sample != apply || step_dump.cmd_seq != seq || step_dump.restart) {
        bench.fail(std::string(label) + ": last dump of sample " + std::to_string(step_dump.sample) + " cmd_seq " +
                   std::to_string(step_dump.cmd_seq) + " restart " + std::to_string(step_dump.restart) +
                   ", expected a step dump of sample " + std::to_string(apply) + " with cmd_seq " +
                   std::to_string(seq) + " and no restart");
      }
      if (variant == 1) {
        bench.run_until_sample(apply + 102);
        expect_host_words(host_carr, label);
      }

      // Deliver the loops' update of the step dump 512 samples later
      cg::UpdateRecord stale = hold_update(step_dump, static_cast<uint32_t>(step_dump.sample) + kUpdateDelay);
      stale.carr_freq = old_carr - 5000;
      bench.send_update(stale);
      bench.wait_updates();
      bench.run_until_sample(step_dump.sample + kUpdateDelay + 2);
      expect_host_words(host_carr, label);
      expect_next_dump(seq, host_carr, label);
    } else {
      // Step back over the boundary just dumped, then forward across it by command
      bench.run_until_sample(dump - 100);
      if (!bench.issue_nco(slot, static_cast<uint32_t>(dump) + 3, host_carr, host_code, 0, 96)) {
        bench.fail(std::string(label) + ": command refused");
      }
      bench.send_update(step_update(bench, slot, dump + 2, -128, 1));
      bench.wait_updates();
      const cg::DumpRecord at_boundary = bench.wait_model_dump(slot, 200);
      const uint64_t dumps = bench.model_dump_count(slot);
      bench.run_until_sample(dump + 10);
      if (at_boundary.sample != dump || bench.model_dump_count(slot) != dumps) {
        bench.fail(std::string(label) + ": expected one dump on sample " + std::to_string(dump) + ", got " +
                   std::to_string(bench.model_dump_count(slot) - dumps + 1) + " from sample " +
                   std::to_string(at_boundary.sample));
      }
      cg::UpdateRecord stale = hold_update(at_boundary, static_cast<uint32_t>(dump) + kUpdateDelay);
      stale.carr_freq = old_carr - 5000;
      bench.send_update(stale);
      bench.wait_updates();
      bench.run_until_sample(dump + kUpdateDelay + 2);
      expect_host_words(host_carr, label);
      expect_next_dump(static_cast<uint8_t>(seq), host_carr, label);
    }
    watch.check(label);
  }
  bench.run_samples(3000);
}

}  // namespace engine_tb
