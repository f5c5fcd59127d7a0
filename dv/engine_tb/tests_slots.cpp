// Dump stream, slot rotation and code window tests

#include <string>
#include <vector>

#include "tests.h"

namespace engine_tb {

namespace {

// Prompt position of a slot as the model holds it, and where it will be
struct Track {
  uint64_t chips = 0;  // unwrapped chip count from the current chip
  uint32_t chip = 0;
  uint32_t overlay = 0;
  bool epoch_sample = false;
};

Track predict(const cg::SlotState &slot, uint32_t length, uint32_t overlay_len, uint64_t ahead) {
  const unsigned __int128 position =
      (static_cast<unsigned __int128>(slot.chip) << 32) + slot.code_frac +
      static_cast<unsigned __int128>(slot.code_freq) * ahead;
  Track track;
  track.chips = static_cast<uint64_t>(position >> 32);
  track.chip = static_cast<uint32_t>(track.chips % length);
  const uint64_t epochs = track.chips / length;
  track.overlay = static_cast<uint32_t>((slot.overlay_index + epochs) % overlay_len);
  if (ahead > 0) {
    const unsigned __int128 before = position - slot.code_freq;
    track.epoch_sample = static_cast<uint64_t>(before >> 32) / length != epochs;
  }
  return track;
}

}  // namespace

// Slots dump twice while the stream is stalled
ENGINE_TEST(7, dump_backpressure, 0x0E51D007, 40000000) {
  const int slots[] = {0, 5, 9};
  for (int slot : slots) {
    Channel channel;
    channel.slot = slot;
    channel.settings = random_settings(bench, 4, 25);
    channel.handoff = random_handoff(bench, channel.settings, static_cast<uint32_t>(bench.next_sample()) + 400);
    start_channel(bench, channel, true);
  }
  for (int slot : slots) bench.wait_model_dump(slot, 100000);

  // Hold the stream over two to three dumps of every slot
  bench.note("dump stream stalled");
  bench.hold_dumps(true);
  bench.run_samples(11000);
  for (int slot : slots) bench.read(channel_base(slot) + kChFlags);
  bench.hold_dumps(false);
  bench.note("dump stream released, " + std::to_string(bench.dumps_dropped()) + " dumps expected dropped");
  bench.run_samples(200);
  for (int slot : slots) {
    const uint32_t base = channel_base(slot);
    bench.read(base + kChFlags);
    bench.write(base + kChFlags, kFlagDumpOverrun);
    bench.read(base + kChFlags);
  }
  if (bench.dumps_dropped() < 3) bench.fail("test setup: fewer drops than stalled slots");

  // Random backpressure drops nothing
  const uint64_t dropped = bench.dumps_dropped();
  bench.set_dump_ready_chance(0.05);
  bench.run_samples(16000);
  bench.set_dump_ready_chance(0.75);
  if (bench.dumps_dropped() != dropped) bench.fail("test setup: drops under light backpressure");
  for (int slot : slots) bench.read(channel_base(slot) + kChFlags);
}

// All ten slots dump on one sample and take updates together
ENGINE_TEST(8, all_slots_same_sample, 0x0E51D008, 60000000) {
  bench.set_strobe_gap(10, 10);
  for (int slot = 0; slot < kSlots; ++slot) bench.load_code(slot, 4, 25);
  const uint32_t apply = static_cast<uint32_t>(bench.next_sample()) + 3000;
  Handoff common = random_handoff(bench, random_settings(bench, 4, 25), apply);
  common.ms_in_code = 3;
  common.chip_in_ms = 1000;
  for (int slot = 0; slot < kSlots; ++slot) {
    Channel channel;
    channel.slot = slot;
    channel.settings = random_settings(bench, 4, 25);
    channel.handoff = common;
    channel.handoff.carr_freq = static_cast<int32_t>(bench.random(0, 1u << 29)) - (1 << 28);
    channel.handoff.carr_phase = bench.random(0, 0xFFFFFFFFu);
    channel.handoff.overlay = bench.random(0, 24);
    channel.handoff.overlay_wipe = bench.chance(0.5);
    start_channel(bench, channel, false);
  }
  bench.note("ten handoffs issued for sample " + std::to_string(apply));

  int round = 0;
  std::vector<cg::UpdateRecord> batch;
  bench.on_dump([&](const cg::DumpRecord &dump) {
    cg::UpdateRecord update = random_update(bench, dump);
    static const uint8_t kPeriods[] = {1, 2, 4, 1};
    update.dump_ms = kPeriods[round % 4];
    if (round < 6) {
      update.code_freq = dump.code_freq;
      update.code_step = 0;
    }
    batch.push_back(update);
    if (batch.size() == kSlots) {
      for (const auto &record : batch) bench.send_update(record);
      batch.clear();
      ++round;
    }
  });
  while (!bench.stopped() && round < 10) {
    if (bench.next_sample() > 400000) {
      bench.fail("only " + std::to_string(round) + " rounds of dumps in 400000 samples");
      break;
    }
    bench.run_samples(2000);
  }
  for (int slot = 0; slot < kSlots; ++slot) bench.read(channel_base(slot) + kChFlags);
  const uint32_t irq = bench.model().irq_status();
  if (irq & (cg::kIrqLateUpdate | cg::kIrqUpdateOverrun)) bench.fail("test setup: model saw late or replaced updates");
}

// Code steps at window word boundaries, the overlay and the code epoch
ENGINE_TEST(9, code_step_window, 0x0E51D009, 60000000) {
  struct Target {
    const char *label;
    int slot;
    int32_t chip;  // chip before the step, negative counts back from the code end
    int8_t step;
    int overlay;   // overlay index before the step, -1 for any
    bool epoch_sample;
  };

  // Channel with a 1 ms code and a 40-bit overlay, and a Galileo-sized one
  Channel short_code;
  short_code.slot = 3;
  short_code.settings = random_settings(bench, 1, 40);
  short_code.handoff = random_handoff(bench, short_code.settings, static_cast<uint32_t>(bench.next_sample()) + 400);
  short_code.handoff.overlay_wipe = true;
  short_code.handoff.code_freq = 0xE0000000u + bench.random(0, 1u << 24);
  start_channel(bench, short_code, true);
  Channel long_code;
  long_code.slot = 6;
  long_code.settings = random_settings(bench, 4, 25);
  long_code.handoff = random_handoff(bench, long_code.settings, static_cast<uint32_t>(bench.next_sample()) + 400);
  long_code.handoff.overlay_wipe = true;
  start_channel(bench, long_code, true);
  bench.run_samples(500);

  const Target targets[] = {
      {"back over a word boundary", 6, 32 * 5, -128, -1, false},
      {"back from one chip past a word", 6, 32 * 9 + 1, -128, -1, false},
      {"forward over a word boundary", 6, 32 * 20 - 1, 127, -1, false},
      {"forward from two chips before a word", 6, 32 * 40 - 2, 127, -1, false},
      {"back over the epoch", 6, 0, -128, -1, true},
      {"forward over the epoch", 6, -1, 127, -1, false},
      {"back into the partial last word", 6, 1, -128, -1, false},
      {"forward over the epoch onto overlay word 1", 3, -1, 127, 31, false},
      {"back over the epoch to overlay word 0", 3, 0, -128, 32, true},
      {"back from chip 1 to overlay word 0", 3, 1, -128, 32, false},
      {"forward over the overlay wrap", 3, -2, 127, 39, false},
      {"back over the overlay wrap", 3, 0, -128, 0, true},
      {"back over the overlay wrap from chip 1", 3, 1, -128, 0, false},
      {"back within the partial last word", 3, 1022, -128, -1, false},
  };

  for (int pass = 0; pass < 2 && !bench.stopped(); ++pass) {
    for (const Target &target : targets) {
      if (bench.stopped()) break;
      const int channel = kFirstChannel + target.slot;
      const cg::SlotState &state = bench.model().slot(channel);
      const uint32_t length = 1023u * state.active_set.code_ms;
      const uint32_t overlay_len = state.active_set.overlay_len;
      const uint32_t chip = target.chip < 0 ? length + target.chip : static_cast<uint32_t>(target.chip);

      // Find the first sample ahead with the prompt on the target
      uint64_t ahead = 0;
      for (uint64_t n = 30; n < 400000; ++n) {
        const Track track = predict(state, length, overlay_len, n);
        if (track.chip != chip) continue;
        if (target.overlay >= 0 && static_cast<int>(track.overlay) != target.overlay) continue;
        if (target.epoch_sample && !track.epoch_sample) continue;
        ahead = n + (pass == 1 && !target.epoch_sample ? 1 : 0);
        break;
      }
      if (ahead == 0) {
        bench.fail(std::string("test setup: no sample found for ") + target.label);
        continue;
      }

      // Step on that sample, keeping the rates
      cg::UpdateRecord update;
      update.channel = static_cast<uint8_t>(channel);
      const uint64_t apply = bench.next_sample() + ahead;
      update.apply = static_cast<uint32_t>(apply);
      update.cmd_seq = state.cmd_seq;
      update.carr_freq = state.carr_freq;
      update.code_freq = state.code_freq;
      update.code_step = target.step;
      update.carr_step = static_cast<int32_t>(bench.random(0, 0xFFFFFFFFu));
      update.dump_ms = 1;
      update.overlay_wipe = true;
      update.state = 4;
      update.lock = 3;
      update.cn0 = 40;
      bench.send_update(update);
      bench.wait_updates();
      bench.run_until_sample(apply + 300);
      bench.note(std::string(target.label) + " on sample " + std::to_string(update.apply));
    }
  }
  bench.run_samples(5000);
}

}  // namespace engine_tb
