// Saturation and code-epoch corner tests

#include <string>
#include <utility>

#include "tests.h"

namespace engine_tb {

namespace {

constexpr uint64_t kSaturationLimit = 1'400'000;  // samples
constexpr uint64_t kPollSamples = 50'000;

// Replica without blanking, so every tap of the prompt chip adds
cg::Settings plain_settings(Bench &bench) {
  cg::Settings settings = random_settings(bench, 4, 25);
  settings.pilot_sel = 0;
  settings.b6_blank = false;
  return settings;
}

int clamped_values(const cg::DumpRecord &dump) {
  constexpr int32_t kHigh = (1 << (cg::kAccWidth - 1)) - 1;
  constexpr int32_t kLow = -(1 << (cg::kAccWidth - 1));
  int count = 0;
  for (const cg::Acc &acc : dump.acc) {
    for (int32_t value : {acc.i, acc.q}) count += value == kHigh || value == kLow;
  }
  return count;
}

}  // namespace

// Full-scale input on a stopped code NCO until the accumulators clamp
// A 1 ms dump adds at most 28 per sample and cannot reach the 26-bit limit, so the code NCO is
// held on one chip for about 1.2 M samples and then restarted to close the integration.
ENGINE_TEST(24, saturation_stopped_code, 0x0E51D018, 16000000) {
  const int slot = 3;
  const int channel = kFirstChannel + slot;
  bench.set_stimulus([](uint64_t) { return std::make_pair(int8_t{127}, int8_t{127}); });
  bench.set_strobe_gap(10, 10);

  // Hand off on the last chip of the code with both NCOs stopped
  Channel start;
  start.slot = slot;
  start.settings = plain_settings(bench);
  start.handoff.apply = static_cast<uint32_t>(bench.next_sample() + 400);
  start.handoff.carr_phase = 0x0800'0000u;
  start.handoff.code_frac = 0x7000'0000u;
  start.handoff.chip_in_ms = 1022;
  start.handoff.ms_in_code = 3;
  start.handoff.dump_ms = 1;
  start_channel(bench, start, true);
  bench.run_until_sample(start.handoff.apply + 2);
  bench.note("input requantized to (" + std::to_string(bench.model().last_i()) + ", " +
             std::to_string(bench.model().last_q()) + ")");

  // Integrate until the model flags saturation, then a little longer
  while (!bench.stopped() && !bench.model().slot(channel).saturated) {
    if (bench.next_sample() > start.handoff.apply + kSaturationLimit) {
      bench.fail("test setup: model not saturated after " + std::to_string(kSaturationLimit) + " samples");
      return;
    }
    bench.run_samples(kPollSamples);
  }
  bench.note("model saturated by sample " + std::to_string(bench.next_sample()));
  bench.run_samples(2000);

  // Restart the code NCO, so the prompt crosses the code period end and dumps
  const uint32_t apply = static_cast<uint32_t>(bench.next_sample() + 200);
  if (!bench.issue_nco(slot, apply, 0, fast_code_freq(bench), 0, 0)) bench.fail("NCO command refused");
  const cg::DumpRecord dump = bench.wait_model_dump(slot, 20000);
  const int clamped = clamped_values(dump);
  bench.note("dump of sample " + std::to_string(dump.sample) + ": saturated " + std::to_string(dump.saturated) +
             ", " + std::to_string(clamped) + " clamped values");
  if (!dump.saturated || clamped == 0) bench.fail("test setup: model dump is not saturated");

  // Close a second integration on the running code, which starts from zero again
  const cg::DumpRecord next = bench.wait_model_dump(slot, 20000);
  if (next.saturated) bench.fail("test setup: the dump after the saturated one is saturated");
  bench.drain();
  if (bench.dumps_checked() < 2) bench.fail("only " + std::to_string(bench.dumps_checked()) + " dumps checked");
}

// Host NCO commands on the sample that opens a code period with a dump
ENGINE_TEST(25, nco_on_code_epoch, 0x0E51D019, 4000000) {
  const int slot = 6;
  Channel start;
  start.slot = slot;
  start.settings = random_settings(bench, 4, 25);
  start.handoff = random_handoff(bench, start.settings, static_cast<uint32_t>(bench.next_sample() + 400));
  start.handoff.dump_ms = 1;
  start_channel(bench, start, true);

  // Aim at the next code epoch, and one sample either side of it
  for (int offset : {0, -1, 1}) {
    bench.wait_model_dump(slot, 20000);
    bench.run_samples(10);
    const cg::SlotState &state = bench.model().slot(kFirstChannel + slot);
    const uint64_t position = ((static_cast<uint64_t>(state.ms_in_code) * 1023 + state.chip_in_ms) << 32) |
                              state.code_frac;
    const uint64_t boundary = (static_cast<uint64_t>(state.active_set.code_ms) * 1023) << 32;
    const uint64_t ahead = (boundary - position + state.code_freq - 1) / state.code_freq;
    const uint64_t epoch = bench.next_sample() + ahead;
    const uint32_t apply = static_cast<uint32_t>(epoch + offset);
    bench.note("code epoch expected on sample " + std::to_string(epoch) + ", command on " + std::to_string(apply));
    if (!bench.issue_nco(slot, apply, state.carr_freq + 3000, state.code_freq + 777, 0, 0, 1, offset == 1)) {
      bench.fail("NCO command refused");
    }
    bench.run_until_sample(epoch + 4);
  }
  bench.drain();
}

}  // namespace engine_tb
