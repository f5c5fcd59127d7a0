// Loop update and host command tests

#include <string>

#include "tests.h"

namespace engine_tb {

namespace {

Channel make_channel(Bench &bench, int slot, int code_ms, int overlay_len, uint32_t lead) {
  Channel channel;
  channel.slot = slot;
  channel.settings = random_settings(bench, code_ms, overlay_len);
  channel.handoff = random_handoff(bench, channel.settings, static_cast<uint32_t>(bench.next_sample()) + lead);
  return channel;
}

// Read back what the model says every slot holds
void compare_status(Bench &bench, int slot) {
  const uint32_t base = channel_base(slot);
  bench.read(base + kChStatus);
  bench.read(base + kChFlags);
  bench.read(base + kChCarrFreq);
  bench.read(base + kChCodeFreq);
}

void expect_flag(Bench &bench, int slot, uint32_t flag, bool set, const char *label) {
  const bool model_set = (bench.model().slot(kFirstChannel + slot).flags & flag) != 0;
  if (model_set != set) {
    bench.fail(std::string("test setup: model ") + label + " flag of slot " + std::to_string(slot) + " is " +
               (model_set ? "set" : "clear"));
  }
  const uint32_t flags = bench.channel_flags(slot);
  if (((flags & flag) != 0) != set) {
    bench.fail(std::string(label) + " flag of slot " + std::to_string(slot) + " reads " +
               ((flags & flag) ? "set" : "clear"));
  }
}

void wait_for_dumps(Bench &bench, int slot, uint64_t count) {
  while (!bench.stopped() && bench.model_dump_count(slot) < count) bench.wait_model_dump(slot, 200000);
}

}  // namespace

// Loop updates applied on their apply sample
ENGINE_TEST(1, update_basic, 0x0E51D001, 30000000) {
  const int slots[] = {2, 7};
  for (int slot : slots) start_channel(bench, make_channel(bench, slot, 4, 25, 400), true);

  uint64_t updates = 0;
  bench.on_dump([&](const cg::DumpRecord &dump) {
    bench.send_update(random_update(bench, dump), bench.cycle() + bench.random(10, 2000));
    ++updates;
  });
  while (!bench.stopped() && bench.dumps_checked() < 40) {
    if (bench.next_sample() > 800000) {
      bench.fail("only " + std::to_string(bench.dumps_checked()) + " dumps in 800000 samples");
      break;
    }
    bench.run_samples(3000);
    for (int slot : slots) compare_status(bench, slot);
  }
  bench.note(std::to_string(updates) + " updates sent");
  for (int slot : slots) {
    const uint32_t flags = bench.model().slot(kFirstChannel + slot).flags;
    if (flags != 0) bench.fail("test setup: model flags " + hex(flags) + " on slot " + std::to_string(slot));
  }
}

// Loop update and host command on one sample
ENGINE_TEST(2, update_and_cmd_same_sample, 0x0E51D002, 30000000) {
  const int slot = 4;
  const Channel channel = make_channel(bench, slot, 4, 25, 400);
  start_channel(bench, channel, true);

  // NCO command and update on the same apply sample
  for (int round = 0; round < 3 && !bench.stopped(); ++round) {
    const cg::DumpRecord dump = bench.wait_model_dump(slot, 100000);
    cg::UpdateRecord update = random_update(bench, dump);
    update.code_step = static_cast<int8_t>(bench.random(0, 255));
    update.carr_step = static_cast<int32_t>(bench.random(0, 0xFFFFFFFFu));
    bench.send_update(update);
    const int32_t carr_freq = dump.carr_freq - 70000 + static_cast<int32_t>(bench.random(0, 140000));
    const uint32_t code_freq = fast_code_freq(bench);
    const int8_t code_step = static_cast<int8_t>(bench.random(0, 255));
    const int32_t carr_step = static_cast<int32_t>(bench.random(0, 0xFFFFFFFFu));
    const int dump_ms = round == 1 ? 2 : -1;
    if (!bench.issue_nco(slot, update.apply, carr_freq, code_freq, carr_step, code_step, dump_ms, round == 2)) {
      bench.fail("NCO command refused");
    }
    bench.wait_updates();
    bench.run_until_sample(dump.sample + kUpdateDelay + 2);
    compare_status(bench, slot);
    if (bench.model().slot(kFirstChannel + slot).carr_freq != carr_freq) {
      bench.fail("test setup: model did not take the host frequency");
    }
  }

  // Settle on 1 ms dumps
  {
    const cg::DumpRecord dump = bench.wait_model_dump(slot, 100000);
    cg::UpdateRecord update = hold_update(dump, static_cast<uint32_t>(dump.sample) + kUpdateDelay);
    update.dump_ms = 1;
    bench.send_update(update);
    wait_for_dumps(bench, slot, bench.model_dump_count(slot) + 2);
  }

  // NCO command and update on a dump sample
  for (int round = 0; round < 2 && !bench.stopped(); ++round) {
    const cg::DumpRecord dump = bench.wait_model_dump(slot, 100000);
    bench.run_samples(10);
    const cg::SlotState &state = bench.model().slot(kFirstChannel + slot);
    if (state.dump_ms != 1) bench.fail("test setup: dump period is not 1 ms");
    const uint64_t position = (static_cast<uint64_t>(state.chip_in_ms) << 32) | state.code_frac;
    const uint64_t boundary = 1023ull << 32;
    const uint64_t ahead = (boundary - position + state.code_freq - 1) / state.code_freq;
    const uint64_t apply_sample = bench.next_sample() + ahead;
    const uint32_t apply = static_cast<uint32_t>(apply_sample);
    cg::UpdateRecord update = random_update(bench, dump);
    update.apply = apply;
    update.dump_ms = 1;
    update.code_step = round == 0 ? -128 : 127;
    bench.send_update(update);
    if (!bench.issue_nco(slot, apply, state.carr_freq + 5000, state.code_freq + 999,
                         static_cast<int32_t>(bench.random(0, 0xFFFFFFFFu)), round == 0 ? -100 : 100, 1, round == 1)) {
      bench.fail("NCO command on a dump sample refused");
    }
    bench.wait_updates();
    const uint64_t dumps = bench.model_dump_count(slot);
    bench.run_until_sample(apply_sample + 2);
    if (bench.model_dump_count(slot) == dumps || bench.last_model_dump(slot).sample != apply) {
      bench.fail("test setup: no dump on the apply sample " + std::to_string(apply));
    }
    compare_status(bench, slot);
  }

  // Handoff on the apply sample of an update delivered before arming
  {
    const cg::DumpRecord dump = bench.wait_model_dump(slot, 100000);
    cg::UpdateRecord update = random_update(bench, dump);
    bench.send_update(update);
    bench.wait_updates();
    Handoff h = random_handoff(bench, channel.settings, update.apply);
    bench.handoff(slot, h);
    bench.run_until_sample(dump.sample + kUpdateDelay + 2);
    compare_status(bench, slot);
  }

  // Handoff on the apply sample of an update delivered while arming
  {
    const cg::DumpRecord dump = bench.wait_model_dump(slot, 100000);
    const uint32_t apply = static_cast<uint32_t>(dump.sample) + kUpdateDelay;
    Handoff h = random_handoff(bench, channel.settings, apply);
    bench.handoff(slot, h);
    bench.run_until_sample(dump.sample + kUpdateDelay - 20);
    if (!(bench.channel_status(slot) & 2u)) bench.fail("slot not arming 20 samples before its handoff");
    bench.send_update(random_update(bench, dump));
    bench.wait_updates();
    bench.run_until_sample(dump.sample + kUpdateDelay + 2);
    compare_status(bench, slot);
  }
  wait_for_dumps(bench, slot, bench.model_dump_count(slot) + 3);
}

// A second command while one is pending
ENGINE_TEST(3, second_cmd_pending, 0x0E51D003, 20000000) {
  const int slot = 6;
  const Channel channel = make_channel(bench, slot, 4, 25, 400);
  start_channel(bench, channel, true);
  const uint32_t base = channel_base(slot);
  bench.wait_model_dump(slot, 100000);

  // Pending NCO command refuses every further issue
  const uint32_t apply = static_cast<uint32_t>(bench.next_sample()) + 3000;
  const int32_t carr_freq = channel.handoff.carr_freq + 12345;
  if (!bench.issue_nco(slot, apply, carr_freq, channel.handoff.code_freq + 777, 0x40000000, 17)) {
    bench.fail("first NCO command refused");
  }
  bench.read(base + kCmdIssue);
  bench.read(base + kChStatus);
  bench.write(base + kCmdCarrFreq, 0x01020304);
  bench.write(base + kCmdCodeFreq, 0x05060708);
  bench.write(base + kCmdCodeStep, 0x80);
  bench.write(base + kCmdApply, apply + 100);
  bench.expect_write(base + kCmdIssue, kCmdNco, true);
  bench.expect_write(base + kCmdIssue, kCmdHandoff, true);
  bench.expect_write(base + kCmdIssue, kCmdStop, true);
  bench.expect_write(base + kCmdIssue, 0, true);
  for (uint32_t offset = kCmdApply; offset <= kCmdDump; offset += 4) bench.read(base + offset);
  bench.run_until_sample(apply + 2);
  compare_status(bench, slot);
  if (bench.model().slot(kFirstChannel + slot).carr_freq != carr_freq) {
    bench.fail("test setup: model did not apply the first command");
  }
  wait_for_dumps(bench, slot, bench.model_dump_count(slot) + 2);

  // Lead limits of the apply sample, with the sample index frozen
  const auto try_issue = [&](int target, uint32_t lead, bool refused) {
    bench.pause_strobes(true);
    const uint32_t last = static_cast<uint32_t>(bench.next_sample() - 1);
    bench.write(channel_base(target) + kCmdApply, last + lead);
    bench.expect_write(channel_base(target) + kCmdIssue, kCmdNco, refused);
    bench.pause_strobes(false);
  };
  bench.expect_write(base + kCmdIssue, 0, true);
  try_issue(slot, 0, true);
  try_issue(slot, 63, true);
  try_issue(slot, 0x80000000u, true);
  try_issue(slot, 0xFFFFFFF0u, true);
  try_issue(slot, 64, false);
  bench.run_samples(80);
  compare_status(bench, slot);
  try_issue(slot, 0x7FFFFFFFu, false);
  bench.read(base + kChStatus);
  try_issue(slot, 200, true);
  wait_for_dumps(bench, slot, bench.model_dump_count(slot) + 2);
}

// Update computed before a handoff is dropped whole
ENGINE_TEST(4, stale_update_after_handoff, 0x0E51D004, 30000000) {
  const int slot = 1;
  Channel channel = make_channel(bench, slot, 4, 25, 400);
  start_channel(bench, channel, true);
  bench.wait_model_dump(slot, 100000);

  for (int variant = 0; variant < 2 && !bench.stopped(); ++variant) {
    // Prepare the new satellite ahead of the dump
    Handoff h = random_handoff(bench, channel.settings, 0);
    h.carr_freq = channel.handoff.carr_freq + 300000 + variant * 1000;
    const uint32_t base = channel_base(slot);
    bench.write(base + kCmdCarrFreq, static_cast<uint32_t>(h.carr_freq));
    bench.write(base + kCmdCodeFreq, h.code_freq);
    bench.write(base + kCmdCarrPhase, h.carr_phase);
    bench.write(base + kCmdCodeFrac, h.code_frac);
    bench.write(base + kCmdCodePos, h.chip_in_ms | (h.ms_in_code << 10));
    bench.write(base + kCmdOverlay, h.overlay);
    bench.write(base + kCmdPeriod, h.period);
    bench.write(base + kCmdDump, 1);

    // Hand off 100 samples after the dump
    const cg::DumpRecord dump = bench.wait_model_dump(slot, 100000);
    const uint32_t start = static_cast<uint32_t>(dump.sample) + 100;
    bench.write(base + kCmdApply, start);
    bench.expect_write(base + kCmdIssue, kCmdHandoff, false);

    // Deliver the stale update after the handoff, or while arming
    cg::UpdateRecord update = random_update(bench, dump);
    update.carr_freq = channel.handoff.carr_freq;
    bench.run_until_sample(variant == 0 ? dump.sample + 200 : dump.sample + 75);
    bench.send_update(update);
    bench.wait_updates();
    bench.run_until_sample(dump.sample + kUpdateDelay + 2);
    expect_flag(bench, slot, kFlagUpdateDiscard, true, "UPDATE_DISCARD");
    compare_status(bench, slot);

    // Later dumps carry the new frequency
    const uint64_t seen = bench.model_dump_count(slot);
    wait_for_dumps(bench, slot, seen + 2);
    if (bench.last_model_dump(slot).carr_freq != h.carr_freq) {
      bench.fail("test setup: model dump does not carry the handoff frequency");
    }
    bench.write(base + kChFlags, kFlagUpdateDiscard);
    bench.read(base + kChFlags);
    channel.handoff = h;
  }
}

// Update delivered after its apply sample
ENGINE_TEST(5, late_update, 0x0E51D005, 30000000) {
  const int slot = 8;
  const Channel channel = make_channel(bench, slot, 4, 25, 400);
  start_channel(bench, channel, true);
  const uint32_t base = channel_base(slot);

  const uint32_t lateness[] = {6, 1, 0, 40};
  for (uint32_t late : lateness) {
    const cg::DumpRecord dump = bench.wait_model_dump(slot, 100000);
    cg::UpdateRecord update = random_update(bench, dump);
    update.code_step = static_cast<int8_t>(bench.random(0, 255));
    update.carr_step = static_cast<int32_t>(bench.random(0, 0xFFFFFFFFu));
    bench.run_until_sample(dump.sample + kUpdateDelay + late);
    bench.send_update(update);
    bench.wait_updates();
    bench.run_samples(3);
    compare_status(bench, slot);
    expect_flag(bench, slot, kFlagLateUpdate, late > 0, "LATE_UPDATE");
    bench.write(base + kChFlags, kFlagLateUpdate);
    bench.read(base + kChFlags);
  }
  wait_for_dumps(bench, slot, bench.model_dump_count(slot) + 2);
}

// A second update replaces a pending one
ENGINE_TEST(6, update_overrun, 0x0E51D006, 30000000) {
  const int slot = 0;
  const Channel channel = make_channel(bench, slot, 4, 25, 400);
  start_channel(bench, channel, true);
  const uint32_t base = channel_base(slot);

  for (int variant = 0; variant < 3 && !bench.stopped(); ++variant) {
    const cg::DumpRecord dump = bench.wait_model_dump(slot, 100000);
    cg::UpdateRecord first = random_update(bench, dump);
    first.code_step = 40;
    cg::UpdateRecord second = random_update(bench, dump);
    if (variant == 1) second.apply = first.apply + 50;
    if (variant == 2) second.apply = first.apply - 200;
    bench.send_update(first);
    bench.wait_updates();
    bench.run_samples(bench.random(1, 100));
    bench.read(base + kChStatus);
    bench.send_update(second);
    bench.wait_updates();
    bench.run_until_sample(dump.sample + kUpdateDelay + 60);
    compare_status(bench, slot);
    expect_flag(bench, slot, kFlagUpdateOverrun, true, "UPDATE_OVERRUN");
    bench.write(base + kChFlags, kFlagUpdateOverrun);
    bench.read(base + kChFlags);
  }
  wait_for_dumps(bench, slot, bench.model_dump_count(slot) + 2);
}

}  // namespace engine_tb
