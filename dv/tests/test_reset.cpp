// Resets in mid-traffic

#include <cstdint>
#include <vector>

#include "host_ops.h"
#include "regmap.h"
#include "test_util.h"
#include "tests.h"

namespace tb {

namespace {

constexpr uint32_t kGain = 0x2A;

// Two running channels on one satellite
int start_pair(Harness &h) {
  const int sat = add_galileo(h, 50.0);
  for (int channel : {0, 17}) {
    load_code(h, channel, h.synth().sat(sat));
    h.check(write_settings(h, channel, settings_for(h.synth().sat(sat))), "settings refused");
  }
  const uint64_t apply = h.sample() + 400;
  for (int channel : {0, 17}) {
    HandoffCommand command;
    command.apply = static_cast<uint32_t>(apply);
    command.position = h.synth().position_at(sat, h.synth_index_of(apply));
    h.check(issue_handoff(h, channel, command), "channel %d: handoff refused", channel);
  }
  run_dumps(h, 0, 1);
  return sat;
}

// Keep the host port busy with reads
void post_traffic(Harness &h, int count) {
  const uint32_t addrs[6] = {reg::kSampleLo, reg::kIrqStatus, reg::kFeStatus, reg::channel(0) + reg::kChStatus,
                             reg::channel(17) + reg::kChCarrFreq, reg::kConfig};
  for (int n = 0; n < count; ++n) h.post_read(addrs[n % 6]);
}

}  // namespace

void test_reset_adc_mid(Harness &h) {
  const int sat = start_pair(h);
  h.write(reg::kFeGain, kGain);
  h.run_cycles(200);
  h.check(h.agc_gain() == kGain, "agc_gain %u before the reset", h.agc_gain());

  for (int round = 0; round < 2; ++round) {
    // Assert the ADC reset in mid-integration under host traffic
    const uint64_t mid = last_dump_sample(h, 0) + kSamplesPerMs / 2 + 977 * static_cast<uint64_t>(round);
    h.run_until_sample(mid);
    post_traffic(h, 12);
    h.run_cycles(h.rng()() % 40);
    const uint64_t before = h.sample();
    h.info("ADC reset after sample %llu", static_cast<unsigned long long>(before));
    h.set_adc_reset(true);
    const int hold = round == 0 ? 3 : 40;
    const uint64_t edges = h.adc_cycles();
    h.run_until([&] { return h.adc_cycles() >= edges + hold; }, 2000, "ADC cycles");
    h.check(h.agc_gain() == 32, "agc_gain %u in ADC reset", h.agc_gain());

    // Release it and access the host port in the first cycle after
    h.axi_timing().max_valid_delay = 0;
    h.set_adc_reset(false);
    AccessPtr first = h.post_read(reg::channel(17) + reg::kChStatus);
    h.wait_host_idle();
    h.check(first->done && !first->aborted, "access after the ADC reset did not complete");
    h.axi_timing() = AxiTiming();

    // Samples resume with the next index, SAMPLE_GAP is raised and the gain
    // word comes back from the register
    h.run_samples(100);
    h.check(h.sample() > before, "no strobe after the ADC reset");
    h.check((h.read(reg::kIrqStatus) & reg::kIrqSampleGap) != 0, "SAMPLE_GAP not raised by the ADC reset");
    h.write(reg::kIrqStatus, reg::kIrqSampleGap);
    h.read(reg::kIrqStatus);
    h.check(h.agc_gain() == kGain, "agc_gain %u after the ADC reset", h.agc_gain());
    run_dumps(h, 0, 1);
  }

  // The channels keep going through the gap
  run_dumps(h, 17, 1);
  (void)sat;
  read_channel_state(h, 0);
}

void test_reset_core_mid(Harness &h) {
  const int sat = start_pair(h);
  h.write(reg::kFeGain, kGain);
  h.write(reg::kIrqEnable, reg::kIrqMeasReady | reg::kIrqSampleGap);

  // Assert the core reset with accesses in flight
  h.run_until_sample(last_dump_sample(h, 0) + kSamplesPerMs / 3);
  post_traffic(h, 8);
  h.post_write(reg::channel(5) + reg::kCmdCarrFreq, 0x12345678);
  h.run_cycles(20 + h.rng()() % 30);
  h.info("core reset after sample %llu", static_cast<unsigned long long>(h.sample()));
  h.set_core_reset(true);
  h.run_cycles(60);
  h.check(h.agc_gain() == kGain, "agc_gain %u in core reset", h.agc_gain());
  h.check(!h.irq(), "irq high in core reset");

  // Queue accesses so that they start in the first cycle after the reset
  h.cancel_queued();
  h.axi_timing().max_valid_delay = 0;
  AccessPtr read_id = h.post_read(reg::kId);
  AccessPtr write_enable = h.post_write(reg::kIrqEnable, reg::kIrqSampleGap);
  h.run_cycles(20);
  h.check(!read_id->done, "read completed during core reset");
  h.set_core_reset(false);
  const uint64_t released = h.cycle();
  h.wait(read_id);
  h.wait(write_enable);
  h.info("first access after the reset completed %llu cycles after release",
         static_cast<unsigned long long>(read_id->response_cycle - released));
  h.check(!read_id->aborted && !read_id->slverr && read_id->rdata == 0x43474E31, "ID read after the core reset");
  h.axi_timing() = AxiTiming();

  // Everything is back at reset values and the sample index restarts at 0
  h.run_until([&] { return h.strobe_seen(); }, 2000, "strobes after the core reset");
  h.run_samples(20);
  for (uint32_t addr : {reg::kIrqStatus, reg::kIrqEnable, reg::kFeGain, reg::kFeCtrl, reg::kSampleLo,
                        reg::channel(0) + reg::kChStatus, reg::channel(17) + reg::kChStatus,
                        reg::channel(5) + reg::kCmdCarrFreq, reg::channel(0) + reg::kSetReplica}) {
    h.read(addr);
  }

  // A channel started afresh is bit exact again
  load_code(h, 0, h.synth().sat(sat));
  h.check(write_settings(h, 0, settings_for(h.synth().sat(sat))), "settings refused");
  HandoffCommand command = plan_handoff(h, sat, 300, 1, true);
  h.check(issue_handoff(h, 0, command), "handoff after the core reset refused");
  run_dumps(h, 0, 2);
}

}  // namespace tb
