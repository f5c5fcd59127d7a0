// Forty channels dumping on one sample: records, steps and coefficient banks

#include <algorithm>
#include <array>
#include <cstdint>
#include <vector>

#include "cg_tlp_model.h"
#include "host_ops.h"
#include "rec_check.h"
#include "regmap.h"
#include "test_util.h"
#include "tests.h"

namespace tb {

namespace {

constexpr int kChannels = cg::kNumChannels;
constexpr uint64_t kRingBase = 0x3C'0000'1000ull;
constexpr uint32_t kBigRing = 256;
constexpr uint32_t kSmallRing = 41;  // room for 20 dump records of two units

// Half a chip per sample, so a millisecond is 2,046 samples
constexpr uint32_t kHalfChip = 0x80000000u;
constexpr uint64_t kMsSamples = 2046;
constexpr uint32_t kClosedLoop = 0x80;

void fast_host(Harness &h) {
  h.axi_timing().max_valid_delay = 0;
  h.axi_timing().ready_prob = 1.0;
  h.axi_timing().serial = true;
}

// Memory with random ready, response latency and stalls
void random_memory(Harness &h) {
  AxiMemTiming &t = h.memory().timing();
  t.awready = 0.6;
  t.wready = 0.7;
  t.bdelay_min = 0;
  t.bdelay_max = 12;
  t.stall_chance = 0.0003;
  t.stall_min = 40;
  t.stall_max = 300;
  t.max_bursts = 12;
  AxiMasterRules &rules = h.memory().rules();
  rules.w_after_aw = false;
  rules.max_outstanding = 8;
  rules.bready_high = true;
  rules.awcache = 0b0010;
  rules.awprot = 0;
}

uint32_t coef_addr(int channel, int bank, int set, int k) { return cg::TlpModel::address(channel, bank, set, k); }

uint32_t coef_status(int channel) { return coef_addr(channel, 0, 0, 0) + 0x80; }

// All forty channels on one code phase at half a chip per sample, so they
// dump on the same samples; every coefficient word is cleared first
void start_forty(Harness &h, uint32_t tlp_mode) {
  fast_host(h);
  const int sat = add_galileo(h, 45.0);
  for (int channel = 0; channel < kChannels; ++channel) {
    load_code(h, channel, h.synth().sat(sat));
    for (int bank = 0; bank < 2; ++bank) {
      for (int set = 0; set < 2; ++set) {
        for (int k = 0; k < cg::kCoefWords; ++k) h.post_write(coef_addr(channel, bank, set, k), 0);
      }
    }
    cg::Settings settings = settings_for(h.synth().sat(sat));
    settings.tlp_mode = static_cast<uint8_t>(tlp_mode);
    h.check(write_settings(h, channel, settings), "channel %d: settings refused", channel);
    if (channel % 10 == 9) h.info("loaded %d of %d channels", channel + 1, kChannels);
  }

  const uint64_t apply = h.sample() + 800;
  HandoffCommand command;
  command.apply = static_cast<uint32_t>(apply);
  command.dump_ms = 1;
  command.overlay_wipe = true;
  command.position.code_frac = 0x1234'5678;
  command.position.chip_in_ms = 1000;
  command.position.ms_in_code = 3;
  command.position.period = 500;
  command.position.code_freq = kHalfChip;
  for (int channel = 0; channel < kChannels; ++channel) {
    command.position.carr_freq = static_cast<int32_t>(h.rng()() % 0x0200'0000) - 0x0100'0000;
    command.position.carr_phase = static_cast<uint32_t>(h.rng()());
    h.check(issue_handoff(h, channel, command), "channel %d: handoff refused", channel);
  }
  h.check(h.sample() + 64 < apply, "handoffs issued too late");
  h.run_until_sample(apply + 1);
  h.info("%d channels running from sample %llu", kChannels, static_cast<unsigned long long>(apply));
}

// Every channel on the code phase of channel 0
bool aligned(Harness &h) {
  h.sync_model();
  const cg::SlotState &first = h.model().slot(0);
  for (int channel = 1; channel < kChannels; ++channel) {
    const cg::SlotState &s = h.model().slot(channel);
    if (s.chip != first.chip || s.code_frac != first.code_frac || s.ms_count != first.ms_count ||
        s.rewound != first.rewound || s.period_count != first.period_count) {
      return false;
    }
  }
  return true;
}

void check_no_overrun(Harness &h) {
  const uint32_t irq = h.read(reg::kIrqStatus);
  h.check((irq & reg::kIrqDumpOverrun) == 0, "DUMP_OVERRUN raised");
  for (int channel = 0; channel < kChannels; ++channel) {
    const uint32_t flags = h.read(reg::channel(channel) + reg::kChFlags);
    h.check((flags & 1u) == 0, "channel %d: DUMP_OVERRUN flag set", channel);
  }
}

// Run through a burst of forty dump records and let them all be written
void run_burst(Harness &h, RecordChecker &check, uint64_t dump) {
  h.run_until_sample(dump + 600);
  check.drain(400'000);
  h.run_cycles(20);
  check.poll();
}

void record_dumps(Harness &h, bool on) {
  h.write(reg::kDumpRecLo, on ? 0xFFFF'FFFFu : 0);
  h.write(reg::kDumpRecHi, on ? 0xFF : 0);
}

// Give ring 1 a new size while no dump is recorded
void move_ring(Harness &h, RecordChecker &check, uint32_t size) {
  record_dumps(h, false);
  check.drain(400'000);
  check.consume(1);
  h.check(h.write(reg::ring(1, reg::kRingCtrl), 0), "ring 1 disable refused");
  h.run_until([&] { return (h.read(reg::ring(1, reg::kRingStatus)) & reg::kRingStatusBusy) == 0; }, 200'000,
              "ring 1 to go idle");
  h.check(check.setup_ring(1, kRingBase, size), "ring 1 setup with %u units refused", size);
  h.write(reg::ring(1, reg::kRingDrops), 0);
  record_dumps(h, true);
}

// Host NCO command that keeps the words and steps the code phase
bool host_step(Harness &h, int channel, uint64_t apply, int8_t step, uint32_t code_freq) {
  const cg::SlotState &s = h.model().slot(channel);
  NcoCommand command;
  command.apply = static_cast<uint32_t>(apply);
  command.carr_freq = s.carr_freq;
  command.code_freq = code_freq;
  command.carr_step = 0;
  command.code_step = step;
  return issue_nco(h, channel, command);
}

}  // namespace

// Forty dump records on one sample, eight times, then with a small ring and
// with the W channel held over two bursts
void test_integrity_dump_burst(Harness &h) {
  RecordChecker check(h);
  start_forty(h, 0);
  h.run_until_sample(next_dump_sample(h, 0, h.sample() + 1) + 400);
  h.check(check.setup_ring(1, kRingBase, kBigRing), "ring 1 setup refused");
  random_memory(h);
  h.axi_timing() = AxiTiming();
  record_dumps(h, true);

  // Eight bursts into a ring with room, consumed between them
  for (int burst = 0; burst < 8; ++burst) {
    const uint64_t dump = next_dump_sample(h, 0, h.sample() + 1);
    run_burst(h, check, dump);
    check.consume(1);
    h.info("burst %d on sample %llu, %llu dump records written", burst, static_cast<unsigned long long>(dump),
           static_cast<unsigned long long>(check.written(1)));
  }
  record_dumps(h, false);
  h.check(check.written(1) == 8 * kChannels, "%llu dump records written, expected %d",
          static_cast<unsigned long long>(check.written(1)), 8 * kChannels);
  uint32_t drops = h.read(reg::ring(1, reg::kRingDrops));
  uint32_t source = h.read(reg::kSourceDrops);
  h.check(drops == 0, "RING1_DROPS %u with room in the ring", drops);
  h.check((source & 0xFFFF) == 0, "SOURCE_DROPS counts %u dump records lost at the buffer", source & 0xFFFF);
  h.check(check.seq_gaps(1) == 0, "ring 1 shows %llu gaps", static_cast<unsigned long long>(check.seq_gaps(1)));

  // A ring of 41 units takes 20 records of every burst and drops 20
  move_ring(h, check, kSmallRing);
  const uint64_t written = check.written(1);
  for (int burst = 0; burst < 8; ++burst) {
    const uint64_t dump = next_dump_sample(h, 0, h.sample() + 1);
    run_burst(h, check, dump);
    check.consume(1);
  }
  record_dumps(h, false);
  h.sync_model();
  drops = h.read(reg::ring(1, reg::kRingDrops));
  h.info("small ring: %llu records written, RING1_DROPS %u, model %u", static_cast<unsigned long long>(check.written(1) - written),
         drops, h.model().rec().ring(1).drops);
  h.check(drops == 8 * 20, "RING1_DROPS %u, expected 160", drops);
  h.check(h.model().rec().ring(1).drops == drops, "RING1_DROPS %u, model %u", drops, h.model().rec().ring(1).drops);
  h.check(check.written(1) - written == 8 * 20, "%llu records written into the small ring, expected 160",
          static_cast<unsigned long long>(check.written(1) - written));
  source = h.read(reg::kSourceDrops);
  h.check((source & 0xFFFF) == 0, "SOURCE_DROPS counts %u dump records with a small ring", source & 0xFFFF);

  // W held from an empty buffer over two bursts: the buffer keeps 40, loses 40
  move_ring(h, check, kBigRing);
  const uint64_t first = next_dump_sample(h, 0, h.sample() + 300);
  h.run_until_sample(first - 200);
  check.drain(100'000);
  h.memory().hold(true);
  h.post_model_event([](cg::Model &model) { model.rec().hold_writes(true); });
  h.run_until_sample(first + kMsSamples + 300);
  h.memory().hold(false);
  h.post_model_event([](cg::Model &model) { model.rec().hold_writes(false); });
  h.info("W channel held from sample %llu to %llu over two bursts", static_cast<unsigned long long>(first - 200),
         static_cast<unsigned long long>(h.sample()));
  record_dumps(h, false);
  check.drain(400'000);
  check.consume(1);
  h.sync_model();
  source = h.read(reg::kSourceDrops);
  drops = h.read(reg::ring(1, reg::kRingDrops));
  h.info("held W: SOURCE_DROPS 0x%08x, model %u dump records; RING1_DROPS %u", source,
         h.model().rec().dump_buffer_drops(), drops);
  h.check((source & 0xFFFF) == 40, "SOURCE_DROPS counts %u dump records, expected 40", source & 0xFFFF);
  h.check(h.model().rec().dump_buffer_drops() == 40, "model lost %u dump records at the buffer, expected 40",
          h.model().rec().dump_buffer_drops());
  h.check(drops == 0, "RING1_DROPS %u after the held bursts", drops);
  h.check((h.read(reg::kIrqStatus) & reg::kIrqRecordDrop) != 0, "RECORD_DROP not raised");
  check.check_pointer(1);
  check_no_overrun(h);
}

// Bump-jump and host steps around a dump sample shared by forty channels
void test_integrity_step_burst(Harness &h) {
  start_forty(h, 0);
  static const int8_t kSizes[] = {32, -32, 96, -96, 1, -1, 63, -63, 64, -64, 65, -65, -128, 127};
  constexpr int kKinds = sizeof kSizes / sizeof kSizes[0];
  static const int kOffsets[] = {0, -1, 1, -2, 2};

  int round = 0;
  for (int offset : kOffsets) {
    h.sync_model();
    const uint64_t dump = next_dump_sample(h, 0, h.sample() + 900);
    const uint64_t apply = dump + offset;

    // One step per channel on the same sample
    std::array<int, kChannels> moved{};
    for (int channel = 0; channel < kChannels; ++channel) {
      const int8_t size = kSizes[(channel + 3 * round) % kKinds];
      moved[channel] = size;
      h.check(host_step(h, channel, apply, size, kHalfChip), "channel %d: step command refused", channel);
    }
    h.check(h.sample() + 1 < apply, "step commands for sample %llu issued late", static_cast<unsigned long long>(apply));
    h.run_until_sample(apply + 2);

    // Undo in the middle of the millisecond, in two parts for -128
    const uint64_t undo = dump + 1000;
    h.sync_model();
    for (int channel = 0; channel < kChannels; ++channel) {
      const int back = std::clamp(-moved[channel], -128, 127);
      moved[channel] += back;
      h.check(host_step(h, channel, undo, static_cast<int8_t>(back), kHalfChip), "channel %d: undo refused", channel);
    }
    h.run_until_sample(undo + 2);
    h.sync_model();
    for (int channel = 0; channel < kChannels; ++channel) {
      if (moved[channel] == 0) continue;
      h.check(host_step(h, channel, undo + 300, static_cast<int8_t>(-moved[channel]), kHalfChip),
              "channel %d: second undo refused", channel);
    }
    h.run_until_sample(undo + 302);
    h.check(aligned(h), "channels not on one code phase after the round on sample %llu",
            static_cast<unsigned long long>(apply));
    h.info("steps on sample %llu (dump sample %+d), %llu dumps matched", static_cast<unsigned long long>(apply), offset,
           static_cast<unsigned long long>(h.dumps_matched_total()));
    ++round;
  }
  h.run_samples(2 * kMsSamples);
  h.sync_model();
  for (int channel = 0; channel < kChannels; ++channel) {
    h.check(h.dumps_matched(channel) >= 8, "channel %d gave %llu dumps", channel,
            static_cast<unsigned long long>(h.dumps_matched(channel)));
  }
  check_no_overrun(h);
}

// Host step forward one chip before a dump boundary: the update of the step
// dump is discarded and the host's words stay
void test_integrity_host_step(Harness &h) {
  start_forty(h, kClosedLoop);
  const int channels[] = {0, 13, 26, 39};
  static const int8_t kForward[] = {64, 100, 127, 70};
  run_dumps(h, 0, 2);

  for (int n = 0; n < 4; ++n) {
    const int channel = channels[n];
    const uint32_t base = reg::channel(channel);
    h.write(base + reg::kChFlags, 0xF);

    // Just after an update, find the next dump boundary and its chip 1022
    run_dumps(h, channel, 1);
    const uint64_t last = last_dump_sample(h, channel);
    h.run_until_sample(last + cg::kUpdateDelay + 20);
    h.sync_model();
    const cg::SlotState &s = h.model().slot(channel);
    const uint64_t dump = next_dump_sample(h, channel, h.sample() + 400);
    const uint64_t position = (static_cast<uint64_t>(s.chip_in_ms) << 32) | s.code_frac;
    const uint64_t chips = (dump - h.model().next_sample()) * s.code_freq + position;
    const uint64_t target = ((chips >> 32) / 1023 * 1023 - 1) << 32;
    const uint64_t apply = h.model().next_sample() + (target - position + s.code_freq - 1) / s.code_freq;
    const uint8_t seq = s.cmd_seq;
    const int32_t host_freq = s.carr_freq - 54321;

    NcoCommand command;
    command.apply = static_cast<uint32_t>(apply);
    command.carr_freq = host_freq;
    command.code_freq = s.code_freq;
    command.code_step = kForward[n];
    h.check(issue_nco(h, channel, command), "channel %d: NCO command refused", channel);
    h.run_until_sample(apply + cg::kUpdateDelay + 4);
    h.sync_model();

    // The step dump carries the cmd_seq from before the command
    bool found = false;
    for (const cg::DumpRecord &d : h.dump_log(channel)) {
      if (d.sample != apply) continue;
      found = true;
      h.check(d.cmd_seq == seq, "channel %d: step dump carries cmd_seq %u, expected %u", channel, d.cmd_seq, seq);
    }
    h.check(found, "channel %d: no step dump on sample %llu", channel, static_cast<unsigned long long>(apply));
    const uint32_t flags = h.read(base + reg::kChFlags);
    const uint32_t freq = h.read(base + reg::kChCarrFreq);
    h.check((flags & 8u) != 0, "channel %d: UPDATE_DISCARD not set", channel);
    h.check(static_cast<int32_t>(freq) == host_freq, "channel %d: carrier word 0x%08x, host wrote 0x%08x", channel,
            freq, static_cast<uint32_t>(host_freq));
    h.info("channel %d: step %d on sample %llu, stale update discarded", channel, kForward[n],
           static_cast<unsigned long long>(apply));
  }
  h.run_samples(2 * kMsSamples);
  check_no_overrun(h);
}

// Bank switches under forty dumps on one sample, and writes racing the copy
void test_integrity_coef_banks(Harness &h) {
  start_forty(h, 0);
  run_dumps(h, 0, 2);

  // Switch every channel to bank 1 at the next dump
  uint64_t dump = next_dump_sample(h, 0, h.sample() + 600);
  for (int channel = 0; channel < kChannels; ++channel) {
    h.check(h.write(reg::channel(channel) + reg::kSetTlp, 1u << 8), "channel %d: SET_TLP refused", channel);
    h.check(h.write(reg::channel(channel) + reg::kSetCommit, 1), "channel %d: commit refused", channel);
  }
  h.check(h.sample() < dump, "bank switch committed after the dump sample");
  h.run_until([&] { return h.read(reg::channel(kChannels - 1) + reg::kSetCommit) == 0; }, 100'000,
              "the commit to be copied");

  // The old bank is held by the dumps still in the TLP
  std::vector<AccessPtr> writes;
  for (int channel = 0; channel < kChannels; ++channel) writes.push_back(h.post_write(coef_addr(channel, 0, 0, 0), 1));
  h.wait_host_idle();
  int refused = 0;
  for (const AccessPtr &w : writes) refused += w->slverr;
  h.info("%d of 40 writes to the old bank refused right after the switch on sample %llu", refused,
         static_cast<unsigned long long>(dump));
  h.check(refused > 0, "no write to the old bank refused while forty dumps were in the TLP");

  // Each old bank frees by the dump sample plus 512, and is then written
  for (int channel = 0; channel < kChannels; ++channel) {
    h.run_until([&] { return (h.read(coef_status(channel)) & 1u) == 0; }, 100'000, "the old bank to free");
    h.check(h.sample() <= dump + cg::kUpdateDelay, "channel %d: old bank free only on sample %llu", channel,
            static_cast<unsigned long long>(h.sample()));
    h.check(h.write(coef_addr(channel, 0, 0, 0), 2), "channel %d: write to the freed bank refused", channel);
    h.check(h.read(coef_status(channel)) == 2u, "channel %d: COEF_STATUS not 2 after the switch", channel);
  }

  // Name bank 0 again and write it word by word across the copy
  dump = next_dump_sample(h, 0, h.sample() + 600);
  for (int channel = 0; channel < 10; ++channel) {
    h.check(h.write(reg::channel(channel) + reg::kSetTlp, 0), "channel %d: SET_TLP refused", channel);
    h.check(h.write(reg::channel(channel) + reg::kSetCommit, 1), "channel %d: commit refused", channel);
  }
  h.run_until_sample(dump - 3);
  writes.clear();
  for (int k = 0; k < cg::kCoefWords; ++k) {
    for (int set = 0; set < 2; ++set) {
      for (int channel = 0; channel < 10; ++channel) {
        writes.push_back(h.post_write(coef_addr(channel, 0, set, k), 0x0002'0100u + static_cast<uint32_t>(k)));
      }
    }
  }
  h.wait_host_idle();
  int accepted = 0;
  for (const AccessPtr &w : writes) accepted += !w->slverr;
  h.info("writes to the newly named bank across the copy on sample %llu: %d accepted, %zu refused",
         static_cast<unsigned long long>(dump), accepted, writes.size() - accepted);
  run_dumps(h, 0, 2);
  check_no_overrun(h);
}

}  // namespace tb
