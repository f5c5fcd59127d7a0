// Record ring, PPS and event-mark tests

#include <algorithm>
#include <cstdint>
#include <map>
#include <vector>

#include "host_ops.h"
#include "rec_check.h"
#include "regmap.h"
#include "test_util.h"
#include "tests.h"

namespace tb {

namespace {

// Ring 0 starts four units below a 4 KB boundary, so that one-unit bursts
// and wraps both occur; ring 1 sits high in the 40-bit space
constexpr uint64_t kRing0Base = 0x0A'1234'0F00ull;
constexpr uint64_t kRing1Base = 0xF7'FFFF'E000ull;
constexpr uint32_t kEpochPeriod = static_cast<uint32_t>(kSamplesPerMs / 2);

void fast_host(Harness &h) {
  h.axi_timing().max_valid_delay = 0;
  h.axi_timing().ready_prob = 1.0;
  h.axi_timing().serial = true;
}

// Memory with random ready and response timing and the writer's own rules
void busy_memory(Harness &h, double stalls = 0.0003) {
  AxiMemTiming &t = h.memory().timing();
  t.awready = 0.6;
  t.wready = 0.7;
  t.bdelay_min = 0;
  t.bdelay_max = 12;
  t.stall_chance = stalls;
  t.stall_min = 40;
  t.stall_max = 500;
  t.max_bursts = 12;
  AxiMasterRules &rules = h.memory().rules();
  rules.w_after_aw = false;
  rules.max_outstanding = 8;
  rules.bready_high = true;
  rules.awcache = 0b0010;
  rules.awprot = 0;
}

void program_epochs(Harness &h, uint64_t first, uint32_t period) {
  bool okay = h.write(reg::kEpochCtrl, 0);
  okay &= h.write(reg::kEpochPeriod, period);
  okay &= h.write(reg::kEpochNextHi, static_cast<uint32_t>(first >> 32));
  okay &= h.write(reg::kEpochNextLo, static_cast<uint32_t>(first));
  okay &= h.write(reg::kEpochCtrl, 1);
  h.check(okay, "epoch setup refused");
  h.check(h.sample() + 64 < first, "epoch at sample %llu programmed too late", static_cast<unsigned long long>(first));
}

// Run to a sample while software empties the rings and reads WRITE
void run_consuming(Harness &h, RecordChecker &check, uint64_t until, bool consume = true) {
  while (h.sample() < until) {
    for (int k = 0; k < 8; ++k) {
      h.run_cycles(50);
      check.watch_pointer(k % 2);
    }
    check.poll();
    check.judge_watches();
    if (consume) {
      check.consume(0);
      check.consume(1);
    }
  }
  h.wait_host_idle();
  check.judge_watches();
}

void expect_reg(Harness &h, uint32_t addr, uint32_t expected, const char *name) {
  const uint32_t value = h.read(addr);
  h.check(value == expected, "%s reads 0x%x, expected 0x%x", name, value, expected);
}

// Channels handed off onto a few satellites, dumps every millisecond
std::vector<int> start_channels(Harness &h, const std::vector<int> &channels, int satellites) {
  std::vector<int> sats;
  for (int n = 0; n < satellites; ++n) sats.push_back(n % 2 ? add_l1c(h, 48.0) : add_galileo(h, 48.0));
  for (size_t n = 0; n < channels.size(); ++n) {
    const Satellite &s = h.synth().sat(sats[n % sats.size()]);
    load_code(h, channels[n], s);
    h.check(write_settings(h, channels[n], settings_for(s)), "channel %d: settings refused", channels[n]);
  }
  const uint64_t apply = h.sample() + 300 + 30 * channels.size();
  for (size_t n = 0; n < channels.size(); ++n) {
    HandoffCommand command;
    command.apply = static_cast<uint32_t>(apply);
    command.position = h.synth().position_at(sats[n % sats.size()], h.synth_index_of(apply));
    h.check(issue_handoff(h, channels[n], command), "channel %d: handoff refused", channels[n]);
  }
  h.run_until_sample(apply + 10);
  h.info("%zu channels running from sample %llu", channels.size(), static_cast<unsigned long long>(apply));
  return sats;
}

// Measurement records of a number of epochs, every one compared
void meas_run(Harness &h, RecordChecker &check, int epochs, uint32_t period) {
  const uint64_t first = h.sample() + 600;
  program_epochs(h, first, period);
  for (int k = 0; k < epochs; ++k) {
    run_consuming(h, check, first + static_cast<uint64_t>(k) * period + 20);
    h.info("epoch %d at sample %llu, %llu records written", k,
           static_cast<unsigned long long>(first + static_cast<uint64_t>(k) * period),
           static_cast<unsigned long long>(check.written(0)));
  }
  h.write(reg::kEpochCtrl, 0);
  check.drain(400'000);
  check.consume(0);
}

}  // namespace

void test_records_meas_one(Harness &h) {
  RecordChecker check(h);
  fast_host(h);
  const int sat = add_galileo(h);
  start_channel(h, 13, sat, 1, true);
  run_dumps(h, 13, 1);

  // Ring 0 of 100 units wraps every six records
  h.check(check.setup_ring(0, kRing0Base, 100, 16), "ring 0 setup refused");
  h.write(reg::kIrqEnable, reg::kIrqRingWritten[0] | reg::kIrqRingThreshold[0]);
  h.check(h.write(reg::kRecCtrl, reg::kRecCtrlMeas), "REC_CTRL refused");
  h.check(!h.write(reg::kMeasRelease, 0), "MEAS_RELEASE accepted while the writer owns the banks");
  busy_memory(h);
  h.axi_timing() = AxiTiming();

  meas_run(h, check, 9, kEpochPeriod / 2);
  check.check_pointer(0);
  h.check(check.written(0) == 9, "%llu measurement records written, expected 9",
          static_cast<unsigned long long>(check.written(0)));
  expect_reg(h, reg::ring(0, reg::kRingDrops), 0, "RING0_DROPS");
  expect_reg(h, reg::kEpochDrops, 0, "EPOCH_DROPS");
  const uint32_t irq = h.read(reg::kIrqStatus);
  h.check((irq & reg::kIrqRingWritten[0]) && (irq & reg::kIrqRingThreshold[0]),
          "IRQ_STATUS 0x%x without RING0_WRITTEN and RING0_THRESHOLD", irq);
  h.check(h.irq(), "irq low with ring interrupts enabled");
  h.info("worst response wait %llu cycles", static_cast<unsigned long long>(h.memory().worst_b_wait()));
}

void test_records_meas_all40(Harness &h) {
  RecordChecker check(h);
  fast_host(h);
  std::vector<int> channels;
  for (int channel = 0; channel < cg::kNumChannels; ++channel) channels.push_back(channel);
  start_channels(h, channels, 8);

  h.check(check.setup_ring(0, kRing0Base, 4096, 0), "ring 0 setup refused");
  h.write(reg::kRecCtrl, reg::kRecCtrlMeas);
  busy_memory(h);
  h.axi_timing() = AxiTiming();
  meas_run(h, check, 4, kEpochPeriod);
  check.check_pointer(0);
  h.check(check.written(0) == 4, "%llu records written, expected 4", static_cast<unsigned long long>(check.written(0)));
}

// A state change between the epoch and the record while memory is stalled
void test_records_stall_state(Harness &h) {
  RecordChecker check(h);
  fast_host(h);
  const int sat = add_galileo(h);
  start_channel(h, 5, sat, 1, true);
  run_dumps(h, 5, 1);
  load_code(h, 7, h.synth().sat(sat));
  h.check(write_settings(h, 7, settings_for(h.synth().sat(sat))), "settings refused");
  h.check(check.setup_ring(0, kRing0Base, 200, 0), "ring 0 setup refused");
  h.write(reg::kRecCtrl, reg::kRecCtrlMeas);
  busy_memory(h, 0.0);

  // Stall the memory, then three epochs 1,000 samples apart
  h.memory().hold(true);
  const uint64_t first = h.sample() + 400;
  program_epochs(h, first, 1000);

  // Channel 5 stops and channel 7 starts inside the window of the first epoch
  h.check(issue_stop(h, 5, static_cast<uint32_t>(first + 150)), "stop refused");
  HandoffCommand handoff = plan_handoff(h, sat, 0, 1, true);
  handoff.apply = static_cast<uint32_t>(first + 300);
  handoff.position = h.synth().position_at(sat, h.synth_index_of(first + 300));
  h.check(issue_handoff(h, 7, handoff), "handoff refused");
  h.run_until_sample(first + 2100);
  h.write(reg::kEpochCtrl, 0);
  const uint32_t drops = h.read(reg::kEpochDrops);
  h.info("memory stalled through three epochs, %u dropped", drops);
  h.check(h.read(reg::kRecStatus) & 1, "REC_STATUS.meas_busy clear with a record stalled");

  // Release the memory; every record shows its own epoch
  h.memory().hold(false);
  check.drain(400'000);
  check.check_pointer(0);
  h.info("%llu records written after the stall", static_cast<unsigned long long>(check.written(0)));
  h.check(check.written(0) + drops == 3, "%llu records and %u drops for three epochs",
          static_cast<unsigned long long>(check.written(0)), drops);
}

// A ring that fills drops whole records until software makes room
void test_records_ring_full(Harness &h) {
  RecordChecker check(h);
  fast_host(h);
  start_channel(h, 22, add_galileo(h), 1, true);
  h.check(check.setup_ring(0, kRing0Base, 40, 32), "ring 0 setup refused");

  // Registers an enabled ring refuses, and undefined offsets
  h.check(!h.write(reg::ring(0, reg::kRingSize), 64), "SIZE written while the ring is enabled");
  h.check(!h.write(reg::ring(0, reg::kRingBaseLo), 0), "BASE_LO written while the ring is enabled");
  h.check(!h.write(reg::ring(0, reg::kRingRead), 40), "READ of 40 accepted with SIZE 40");
  h.check(!h.write(reg::ring(0, reg::kRingRead), 0x100005), "READ with bit 20 set accepted");
  h.check(!h.write(reg::ring(1, reg::kRingCtrl), 1), "ring 1 enabled with SIZE 0");
  h.check(!h.write(reg::ring(1, reg::kRingSize), 1), "SIZE of 1 accepted");
  h.check(!h.write(reg::ring(1, reg::kRingSize), 0x100005), "SIZE with bit 20 set accepted");
  for (uint32_t offset = 0; offset < 0x100; offset += 4) h.read(reg::kRingBase + offset);
  h.write(reg::ring(1, reg::kRingBaseHi), 0xFFFFFFFF);
  h.write(reg::ring(1, reg::kRingThreshold), 0xFFFFFFFF);
  h.write(reg::kDumpRecHi, 0xFFFFFFFF);
  for (uint32_t offset : {reg::kRingBaseHi, reg::kRingThreshold}) h.read(reg::ring(1, offset));
  h.read(reg::kDumpRecHi);
  h.write(reg::kDumpRecHi, 0);
  h.write(reg::kRecCtrl, reg::kRecCtrlMeas);
  busy_memory(h);

  // Two records fit in 39 units, the next two are dropped
  const uint64_t first = h.sample() + 400;
  program_epochs(h, first, 3000);
  run_consuming(h, check, first + 3 * 3000 + 100, false);
  h.write(reg::kEpochCtrl, 0);
  check.drain(200'000);
  h.check(check.written(0) == 2, "%llu records in a ring of 40 units", static_cast<unsigned long long>(check.written(0)));
  expect_reg(h, reg::ring(0, reg::kRingDrops), 2, "RING0_DROPS");
  h.check(check.seq_gaps(0) == 0, "sequence gap before the drops");
  const uint32_t irq = h.read(reg::kIrqStatus);
  h.check((irq & reg::kIrqRecordDrop) && (irq & reg::kIrqRingThreshold[0]), "IRQ_STATUS 0x%x after the drops", irq);
  check.check_pointer(0);

  // Make room and clear the counter; the next record carries the gap
  check.consume(0);
  h.write(reg::ring(0, reg::kRingDrops), 1);
  h.write(reg::kIrqStatus, reg::kIrqRecordDrop);
  program_epochs(h, h.sample() + 400, 3000);
  run_consuming(h, check, h.sample() + 3000 + 1000);
  h.write(reg::kEpochCtrl, 0);
  check.drain(200'000);
  h.check(check.written(0) == 4, "%llu records after READ moved", static_cast<unsigned long long>(check.written(0)));
  h.check(check.seq_gaps(0) == 2, "sequence numbers skip %llu, expected the 2 dropped",
          static_cast<unsigned long long>(check.seq_gaps(0)));
  expect_reg(h, reg::ring(0, reg::kRingDrops), 0, "RING0_DROPS after the clear");
}

// An error response stops the ring until it is enabled again
void test_records_error_restart(Harness &h) {
  RecordChecker check(h);
  fast_host(h);
  start_channel(h, 31, add_l1c(h), 1, true);
  h.check(check.setup_ring(0, kRing0Base, 64, 0), "ring 0 setup refused");
  h.write(reg::kRecCtrl, reg::kRecCtrlMeas);
  h.write(reg::kIrqEnable, reg::kIrqRingError);
  busy_memory(h);

  // SLVERR on the second burst of the third record
  const uint64_t third = kRing0Base + 32 * 64;
  h.memory().inject_range(third + 128, third + 192, kAxiSlvErr, 1);
  const uint64_t first = h.sample() + 400;
  program_epochs(h, first, 2500);
  run_consuming(h, check, first + 4 * 2500 + 100);
  h.write(reg::kEpochCtrl, 0);
  h.run_until([&] { return !(h.read(reg::ring(0, reg::kRingStatus)) & reg::kRingStatusBusy); }, 200'000,
              "ring 0 idle");
  check.poll();
  h.check(check.written(0) == 2 && check.failed(0) == 1, "%llu written and %llu failed records, expected 2 and 1",
          static_cast<unsigned long long>(check.written(0)), static_cast<unsigned long long>(check.failed(0)));
  expect_reg(h, reg::ring(0, reg::kRingCtrl), 0, "RING0_CTRL after the error");
  expect_reg(h, reg::ring(0, reg::kRingStatus), reg::kRingStatusError, "RING0_STATUS after the error");
  expect_reg(h, reg::ring(0, reg::kRingDrops), 2, "RING0_DROPS after the error");
  h.check(h.irq(), "irq low after RING_ERROR");
  check.check_pointer(0);

  // Enable it again; writing resumes at WRITE
  h.check(h.write(reg::ring(0, reg::kRingCtrl), 1), "re-enable refused");
  check.restarted(0);
  expect_reg(h, reg::ring(0, reg::kRingStatus), 0, "RING0_STATUS after the re-enable");
  program_epochs(h, h.sample() + 400, 2500);
  run_consuming(h, check, h.sample() + 2 * 2500 + 1000);
  h.write(reg::kEpochCtrl, 0);
  check.drain(200'000);
  check.check_pointer(0);
  h.check(check.written(0) == 5, "%llu records after the restart, expected 5",
          static_cast<unsigned long long>(check.written(0)));
}

// Dump records of the enabled channels; an error on ring 1 leaves ring 0 running
void test_records_dumps(Harness &h) {
  RecordChecker check(h);
  fast_host(h);
  start_channels(h, {3, 17, 21, 30}, 4);
  h.check(check.setup_ring(1, kRing1Base, 64, 0), "ring 1 setup refused");
  h.check(check.setup_ring(0, kRing0Base, 128, 0), "ring 0 setup refused");
  h.write(reg::kDumpRecLo, (1u << 3) | (1u << 17) | (1u << 21));
  busy_memory(h);
  h.axi_timing() = AxiTiming();

  // Nine dumps of the three channels
  run_consuming(h, check, h.sample() + 3 * kSamplesPerMs);
  check.drain(300'000);
  check.consume(1);
  h.info("%llu dump records written", static_cast<unsigned long long>(check.written(1)));
  h.check(check.written(1) >= 8, "%llu dump records in 3 ms of three channels",
          static_cast<unsigned long long>(check.written(1)));
  expect_reg(h, reg::kSourceDrops, 0, "SOURCE_DROPS");
  check.check_pointer(1);

  // Every channel's dumps, with channel 39 at the top of DUMP_REC_HI
  h.write(reg::kDumpRecLo, 0xFFFFFFFF);
  h.write(reg::kDumpRecHi, 0xFF);
  run_consuming(h, check, h.sample() + kSamplesPerMs);
  h.info("%llu dump records written with every channel enabled", static_cast<unsigned long long>(check.written(1)));

  // DECERR on ring 1 while ring 0 takes measurement records
  h.write(reg::kRecCtrl, reg::kRecCtrlMeas);
  check.allow_source_skips = true;
  check.exact_seq = false;
  const uint64_t next = kRing1Base + 64ull * check.expected_write(1);
  h.memory().inject_range(next, next + 64ull * 64, kAxiDecErr, 1);
  program_epochs(h, h.sample() + 400, 5000);
  run_consuming(h, check, h.sample() + 2 * 5000 + 1000);
  h.write(reg::kEpochCtrl, 0);
  h.write(reg::kDumpRecLo, 0);
  h.write(reg::kDumpRecHi, 0);
  check.drain(300'000);
  expect_reg(h, reg::ring(1, reg::kRingCtrl), 0, "RING1_CTRL after DECERR");
  h.check(check.written(0) == 3, "%llu measurement records while ring 1 was stopped",
          static_cast<unsigned long long>(check.written(0)));
  check.check_pointer(0);
  check.check_pointer(1);
}

// PPS edges and event stamps against the strobes seen
void test_records_pps_events(Harness &h) {
  RecordChecker check(h);
  check.exact_seq = false;
  fast_host(h);
  h.check(check.setup_ring(0, kRing0Base, 64, 0), "ring 0 setup refused");
  h.write(reg::kEventCtrl, 3);
  h.write(reg::kRecCtrl, reg::kRecCtrlEvent);
  h.write(reg::kIrqEnable, reg::kIrqEventMark);
  busy_memory(h);

  // Four pulses of five cycles with a phase of 3, then a single pulse at phase 9
  uint64_t next = h.sample() + 200;
  h.write(reg::kPpsNextLo, static_cast<uint32_t>(next));
  h.write(reg::kPpsNextHi, static_cast<uint32_t>(next >> 32));
  h.write(reg::kPpsPeriod, 700);
  h.write(reg::kPpsWidth, 5);
  h.write(reg::kPpsCtrl, 1 | (3 << 4));
  h.run_until_sample(next + 3 * 700 + 20);
  h.write(reg::kPpsCtrl, 0);
  next = h.sample() + 200;
  h.write(reg::kPpsNextLo, static_cast<uint32_t>(next));
  h.write(reg::kPpsPeriod, 0);
  h.write(reg::kPpsWidth, 0);
  h.write(reg::kPpsCtrl, 1 | (9 << 4));
  h.run_until_sample(next + 30);
  expect_reg(h, reg::kPpsCtrl, 9 << 4, "PPS_CTRL after a single pulse");

  // Compare pps_out with the pulses the model started
  h.sync_model();
  h.info("%zu PPS pulses started, %zu pps_out edges seen", h.model().rec().pulses().size(), h.pps_log().size());
  std::vector<std::pair<uint64_t, bool>> expected;
  for (const cg::PpsPulse &pulse : h.model().rec().pulses()) {
    const uint64_t start = pulse.rise();
    expected.emplace_back(start, true);
    expected.emplace_back(start + pulse.width, false);
  }
  h.check(expected.size() == 10, "%zu PPS edges expected, 10 wanted", expected.size());
  h.check(h.pps_log() == expected, "pps_out edges differ from the model's %zu edges (%zu seen)", expected.size(),
          h.pps_log().size());
  for (size_t n = 0; n < std::min(expected.size(), h.pps_log().size()); ++n) {
    if (expected[n] != h.pps_log()[n]) {
      h.info("edge %zu: pps_out %d in cycle %llu, expected %d in cycle %llu", n, h.pps_log()[n].second,
             static_cast<unsigned long long>(h.pps_log()[n].first), expected[n].second,
             static_cast<unsigned long long>(expected[n].first));
      break;
    }
  }

  // Marks at every offset from a strobe, on one input and on both
  int marks = 0;
  for (int n = 0; n < 24; ++n) {
    if (n == 12) h.set_adc_ratio(20);
    h.run_cycles(h.rng()() % 23);
    const uint32_t bits = n % 5 == 4 ? 3u : (1u << (n % 2));
    h.set_event_in(bits);
    h.run_cycles(2 + h.rng()() % 4);
    h.set_event_in(0);
    marks += __builtin_popcount(bits);
    h.run_cycles(300);
    for (int input = 0; input < 2; ++input) {
      h.read(reg::kEventSampleLo[input]);
      h.read(reg::kEventSampleHi[input]);
      h.read(reg::kEventInfo[input]);
    }
  }
  h.set_adc_ratio(10);
  h.info("%d marks on the two inputs", marks);
  check.drain(200'000);
  h.check(static_cast<int>(check.written(0)) == marks, "%llu event records for %d marks",
          static_cast<unsigned long long>(check.written(0)), marks);
  h.check(h.irq(), "irq low after event marks");

  // An input that is disabled gives no mark
  h.write(reg::kEventCtrl, 2);
  h.set_event_in(1);
  h.run_cycles(5);
  h.set_event_in(0);
  h.run_cycles(300);
  h.read(reg::kEventSampleLo[0]);
  h.read(reg::kEventInfo[0]);
  h.read(reg::kPpsStatus);
  check.drain(100'000);
}

// ADC reset while records flow; no sample index repeats and records go on
void test_records_reset_adc(Harness &h) {
  RecordChecker check(h);
  fast_host(h);
  std::vector<uint64_t> epochs;
  h.set_strobe_tap([&](const Harness::StrobeSeen &seen) {
    if (seen.epoch) epochs.push_back(seen.index);
  });
  start_channels(h, {2, 12}, 1);
  h.check(check.setup_ring(0, kRing0Base, 256, 0), "ring 0 setup refused");
  h.check(check.setup_ring(1, kRing1Base, 128, 0), "ring 1 setup refused");
  h.write(reg::kDumpRecLo, (1u << 2) | (1u << 12));
  h.write(reg::kEventCtrl, 1);
  h.write(reg::kRecCtrl, reg::kRecCtrlMeas | reg::kRecCtrlEvent);
  busy_memory(h);
  program_epochs(h, h.sample() + 400, kEpochPeriod);
  run_consuming(h, check, h.sample() + 2 * kEpochPeriod);

  // Reset the ADC domain in mid-traffic; the next strobe carries an epoch
  const uint64_t before = h.sample();
  h.info("ADC reset after sample %llu", static_cast<unsigned long long>(before));
  h.set_adc_reset(true);

  // Strobes in flight when the reset is asserted still arrive, so the epoch
  // goes on the index SAMPLE_LO names once they are through
  h.run_cycles(60);
  const uint64_t resume = h.read(reg::kSampleLo) | static_cast<uint64_t>(h.read(reg::kSampleHi)) << 32;
  h.info("strobes stopped after sample %llu", static_cast<unsigned long long>(h.sample()));
  bool okay = h.write(reg::kEpochCtrl, 0);
  okay &= h.write(reg::kEpochNextLo, static_cast<uint32_t>(resume));
  okay &= h.write(reg::kEpochNextHi, static_cast<uint32_t>(resume >> 32));
  okay &= h.write(reg::kEpochCtrl, 1);
  h.check(okay, "epoch setup in the ADC reset refused");
  const uint64_t edges = h.adc_cycles();
  h.run_until([&] { return h.adc_cycles() >= edges + 40; }, 4000, "ADC cycles");

  // A register access and a mark in the first cycle after the reset
  h.set_adc_reset(false);
  AccessPtr first = h.post_read(reg::ring(0, reg::kRingWrite));
  h.set_event_in(1);
  h.run_cycles(3);
  h.set_event_in(0);
  h.wait(first);
  h.check(first->done && !first->aborted && !first->slverr, "access after the ADC reset failed");
  h.run_samples(20);
  h.check(h.read(reg::kIrqStatus) & reg::kIrqSampleGap, "SAMPLE_GAP not raised by the ADC reset");
  run_consuming(h, check, h.sample() + 2 * kEpochPeriod);
  h.write(reg::kEpochCtrl, 0);
  h.write(reg::kDumpRecLo, 0);
  check.drain(300'000);
  check.check_pointer(0);
  check.check_pointer(1);
  h.set_strobe_tap(nullptr);
  for (uint64_t epoch : epochs) h.info("epoch on sample %llu", static_cast<unsigned long long>(epoch));
  h.check(epochs.size() >= 4 && epochs[2] == resume, "%zu epochs, the third on sample %llu", epochs.size(),
          static_cast<unsigned long long>(epochs.size() > 2 ? epochs[2] : 0));
}

// Core reset in the middle of a burst, with the memory reset too
void test_records_reset_core(Harness &h) {
  RecordChecker check(h);
  fast_host(h);
  start_channels(h, {4, 25}, 2);
  h.check(check.setup_ring(1, kRing1Base, 64, 0), "ring 1 setup refused");
  h.write(reg::kDumpRecLo, (1u << 4) | (1u << 25));
  busy_memory(h, 0.0);
  h.memory().timing().wready = 0.3;
  run_consuming(h, check, h.sample() + 2 * kSamplesPerMs);

  // Wait for a burst with part of its beats taken
  h.run_until([&] { return h.memory().mid_burst(); }, 400'000, "a burst in flight");
  h.info("core reset after %llu beats, in the middle of a burst",
         static_cast<unsigned long long>(h.memory().beats_accepted()));
  h.set_core_reset(true);
  check.core_reset();
  h.run_cycles(50);
  h.check(h.memory().idle(), "memory not idle in reset");

  // Accesses queued to start in the first cycle after the reset
  h.cancel_queued();
  AccessPtr ctrl = h.post_read(reg::ring(1, reg::kRingCtrl));
  AccessPtr size = h.post_read(reg::ring(1, reg::kRingSize));
  h.set_core_reset(false);
  h.wait(ctrl);
  h.wait(size);
  h.check(!ctrl->slverr && ctrl->rdata == 0 && !size->slverr && size->rdata == 0,
          "ring 1 registers after the core reset: CTRL 0x%x, SIZE 0x%x", ctrl->rdata, size->rdata);
  h.run_until([&] { return h.strobe_seen(); }, 2000, "strobes after the core reset");
  h.sync_model();

  // The first record after the reset: an event mark
  h.check(check.setup_ring(0, kRing0Base, 64, 0), "ring 0 setup after the reset refused");
  h.write(reg::kEventCtrl, 1);
  h.write(reg::kRecCtrl, reg::kRecCtrlEvent);
  h.set_event_in(1);
  h.run_cycles(4);
  h.set_event_in(0);
  check.drain(100'000);
  h.check(check.written(0) == 1, "%llu records after the core reset", static_cast<unsigned long long>(check.written(0)));
  h.check(h.memory().bursts_accepted() > 0, "no burst at all");
  check.check_pointer(0);
}

// Dumps and marks lost before the rings while the memory stalls
void test_records_source_drops(Harness &h) {
  RecordChecker check(h);
  check.exact_seq = false;
  fast_host(h);

  // Eight channels on one satellite dump on the same samples
  std::vector<int> channels;
  for (int channel = 0; channel < 8; ++channel) channels.push_back(channel * 5);
  const int sat = add_galileo(h, 50.0);
  for (int channel : channels) {
    load_code(h, channel, h.synth().sat(sat));
    h.check(write_settings(h, channel, settings_for(h.synth().sat(sat))), "channel %d: settings refused", channel);
  }
  const HandoffCommand handoff = plan_handoff(h, sat, 400, 1, true);
  for (int channel : channels) h.check(issue_handoff(h, channel, handoff), "channel %d: handoff refused", channel);
  run_dumps(h, 0, 1);

  h.check(check.setup_ring(0, kRing0Base, 64, 0), "ring 0 setup refused");
  h.check(check.setup_ring(1, kRing1Base, 64, 0), "ring 1 setup refused");
  uint32_t enable = 0;
  for (int channel : channels) enable |= 1u << channel;
  h.write(reg::kDumpRecLo, enable);
  h.write(reg::kDumpRecHi, 0);
  h.write(reg::kEventCtrl, 1);
  h.write(reg::kRecCtrl, reg::kRecCtrlEvent);
  busy_memory(h, 0.0);

  // Hold the memory across the next dump sample and mark four times
  const uint64_t dump = next_dump_sample(h, 0, h.sample() + 100);
  h.run_until_sample(dump - 50);
  h.memory().hold(true);
  h.post_model_event([](cg::Model &model) { model.rec().hold_writes(true); });
  for (int mark = 0; mark < 4; ++mark) {
    h.set_event_in(1);
    h.run_cycles(3);
    h.set_event_in(0);
    h.run_cycles(200);
  }
  h.run_until_sample(dump + 200);
  h.info("memory held from sample %llu to %llu across the dump of eight channels",
         static_cast<unsigned long long>(dump - 50), static_cast<unsigned long long>(h.sample()));
  h.memory().hold(false);
  h.post_model_event([](cg::Model &model) { model.rec().hold_writes(false); });
  check.drain(300'000);
  h.sync_model();

  // The 40-record buffer keeps all eight dumps. The first mark blocks the
  // writer and the second waits, so the third and fourth are lost.
  const uint32_t drops = h.read(reg::kSourceDrops);
  h.info("SOURCE_DROPS 0x%08x, %llu records in ring 1, %llu in ring 0", drops,
         static_cast<unsigned long long>(check.written(1)), static_cast<unsigned long long>(check.written(0)));
  h.check((drops & 0xFFFF) == 0, "SOURCE_DROPS counts %u dumps lost with eight in the buffer", drops & 0xFFFF);
  h.check((drops >> 16) == 2u, "SOURCE_DROPS counts %u marks lost, 2 expected from four marks on one input", drops >> 16);
  h.check(h.model().rec().dump_buffer_drops() == 0, "model lost %u dump records", h.model().rec().dump_buffer_drops());
  h.check(check.written(1) >= 8, "%llu dump records written, eight expected",
          static_cast<unsigned long long>(check.written(1)));
  h.check(check.skipped(0) == 0 && check.skipped(1) == 0, "records missing against the model: %llu marks, %llu dumps",
          static_cast<unsigned long long>(check.skipped(0)), static_cast<unsigned long long>(check.skipped(1)));
  h.check(h.read(reg::kIrqStatus) & reg::kIrqRecordDrop, "RECORD_DROP not raised");
  h.write(reg::kSourceDrops, 0);
  expect_reg(h, reg::kSourceDrops, 0, "SOURCE_DROPS after the clear");
  h.write(reg::kDumpRecLo, 0);
}

void test_records_source_drops_both(Harness &h) {
  RecordChecker check(h);
  check.exact_seq = false;
  fast_host(h);

  // Eight channels on one satellite dump on the same samples
  std::vector<int> channels;
  for (int channel = 0; channel < 8; ++channel) channels.push_back(channel * 5);
  const int sat = add_galileo(h, 50.0);
  for (int channel : channels) {
    load_code(h, channel, h.synth().sat(sat));
    h.check(write_settings(h, channel, settings_for(h.synth().sat(sat))), "channel %d: settings refused", channel);
  }
  const HandoffCommand handoff = plan_handoff(h, sat, 400, 1, true);
  for (int channel : channels) h.check(issue_handoff(h, channel, handoff), "channel %d: handoff refused", channel);
  run_dumps(h, 0, 1);

  h.check(check.setup_ring(0, kRing0Base, 64, 0), "ring 0 setup refused");
  h.check(check.setup_ring(1, kRing1Base, 64, 0), "ring 1 setup refused");
  uint32_t enable = 0;
  for (int channel : channels) enable |= 1u << channel;
  h.write(reg::kDumpRecLo, enable);
  h.write(reg::kDumpRecHi, 0);
  h.write(reg::kEventCtrl, 3);
  h.write(reg::kRecCtrl, reg::kRecCtrlEvent);
  busy_memory(h, 0.0);

  // Hold the memory across the next dump sample, mark input 1 and then both
  // inputs together three times. The order in which the writer takes the
  // waiting marks of the two inputs is not specified, so the first mark
  // leaves only input 0 waiting when the first pair arrives.
  const uint64_t dump = next_dump_sample(h, 0, h.sample() + 100);
  h.run_until_sample(dump - 50);
  h.memory().hold(true);
  h.post_model_event([](cg::Model &model) { model.rec().hold_writes(true); });
  for (int mark = 0; mark < 4; ++mark) {
    h.set_event_in(mark == 0 ? 2 : 3);
    h.run_cycles(3);
    h.set_event_in(0);
    h.run_cycles(200);
  }
  h.run_until_sample(dump + 200);
  h.info("memory held from sample %llu to %llu across the dump of eight channels",
         static_cast<unsigned long long>(dump - 50), static_cast<unsigned long long>(h.sample()));
  h.memory().hold(false);
  h.post_model_event([](cg::Model &model) { model.rec().hold_writes(false); });
  check.drain(300'000);
  h.sync_model();

  // The 40-record buffer keeps all eight dumps. The first mark blocks the
  // writer, the first pair waits and the two later pairs are lost.
  const uint32_t drops = h.read(reg::kSourceDrops);
  h.info("SOURCE_DROPS 0x%08x, %llu records in ring 1, %llu in ring 0", drops,
         static_cast<unsigned long long>(check.written(1)), static_cast<unsigned long long>(check.written(0)));
  h.check((drops & 0xFFFF) == 0, "SOURCE_DROPS counts %u dumps lost with eight in the buffer", drops & 0xFFFF);
  h.check((drops >> 16) == 4u, "SOURCE_DROPS counts %u marks lost, 4 expected from three pairs behind one mark", drops >> 16);
  h.check(h.model().rec().dump_buffer_drops() == 0, "model lost %u dump records", h.model().rec().dump_buffer_drops());
  h.check(check.written(1) >= 8, "%llu dump records written, eight expected",
          static_cast<unsigned long long>(check.written(1)));
  h.check(check.skipped(0) == 0 && check.skipped(1) == 0, "records missing against the model: %llu marks, %llu dumps",
          static_cast<unsigned long long>(check.skipped(0)), static_cast<unsigned long long>(check.skipped(1)));
  h.check(h.read(reg::kIrqStatus) & reg::kIrqRecordDrop, "RECORD_DROP not raised");
  h.write(reg::kSourceDrops, 0);
  expect_reg(h, reg::kSourceDrops, 0, "SOURCE_DROPS after the clear");
  h.write(reg::kDumpRecLo, 0);
}

// A memory that raises awready only once a beat of the burst has arrived, as AXI allows
void test_records_aw_after_w(Harness &h) {
  RecordChecker check(h);
  fast_host(h);
  const int sat = add_galileo(h);
  start_channel(h, 13, sat, 1, true);
  run_dumps(h, 13, 1);

  h.check(check.setup_ring(0, kRing0Base, 100, 16), "ring 0 setup refused");
  h.check(h.write(reg::kRecCtrl, reg::kRecCtrlMeas), "REC_CTRL refused");
  busy_memory(h);
  h.memory().timing().aw_after_w = true;
  h.memory().rules().w_after_aw = false;
  h.axi_timing() = AxiTiming();

  meas_run(h, check, 4, kEpochPeriod / 2);
  check.check_pointer(0);
  h.check(check.written(0) == 4, "%llu measurement records written, expected 4",
          static_cast<unsigned long long>(check.written(0)));
  expect_reg(h, reg::kEpochDrops, 0, "EPOCH_DROPS");
}

}  // namespace tb
