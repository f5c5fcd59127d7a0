// Register accesses inside an engine rotation

#include <algorithm>
#include <array>
#include <cstdint>
#include <map>
#include <string>
#include <utility>
#include <vector>

#include "host_ops.h"
#include "regmap.h"
#include "test_util.h"
#include "tests.h"

namespace tb {

namespace {

// Post delays after a strobe, enough to reach the engine on every cycle of a rotation
constexpr int kDelays = 20;

enum Kind {
  kStatusRead,
  kFreqRead,
  kIssueMeetsExec,
  kIssueLead,
  kSettingAtDump,
  kCommitAtDump,
  kActiveRead,
  kMeasRead,
  kCodeWrite,
  kCodeRead,
  kKinds
};

const char *const kKindNames[kKinds] = {
    "CH_STATUS read",  "CH_CARR_FREQ read",   "CMD_ISSUE at execution", "CMD_ISSUE lead",
    "SET_WEIGHTS at dump", "SET_COMMIT at dump", "ACT_WEIGHTS read",  "MEAS_CHIP read",
    "code write",      "code read",
};

struct Coverage {
  std::array<uint32_t, kDelays> delays{};
  uint32_t before = 0;  // answered before the slot's step of the sample
  uint32_t after = 0;
  uint32_t held = 0;  // answered later than the fastest answer of its kind
  uint64_t fastest = ~0ull;
};

class Placer {
 public:
  explicit Placer(Harness &h) : h_(h) {
    h_.set_strobe_tap([this](const Harness::StrobeSeen &seen) { strobes_[seen.index] = h_.cycle(); });
    h_.axi_timing().max_valid_delay = 0;
    h_.axi_timing().ready_prob = 1.0;
  }
  ~Placer() { h_.set_strobe_tap(nullptr); }

  // Post one access a given number of cycles after the strobe of a sample
  AccessPtr place(Kind kind, uint64_t sample, int delay, int slot, bool write, uint32_t addr, uint32_t data = 0) {
    h_.run_until_sample(sample);
    h_.run_cycles(static_cast<uint64_t>(delay));
    const uint64_t posted = h_.cycle();
    AccessPtr access = write ? h_.post_write(addr, data) : h_.post_read(addr);
    h_.wait(access);
    note(kind, delay, slot, sample + 1, posted, access->response_cycle);
    return access;
  }

  // Print the placements and check that every delay was used
  void report() {
    for (int kind = 0; kind < kKinds; ++kind) {
      const Coverage &c = coverage_[kind];
      std::string missing;
      for (int delay = 0; delay < kDelays; ++delay) {
        if (c.delays[delay] == 0) missing += " " + std::to_string(delay);
      }
      h_.info("%-24s %3u before the step, %3u after, %3u held by the engine", kKindNames[kind], c.before, c.after,
              c.held);
      h_.check(missing.empty(), "%s never posted at delays%s", kKindNames[kind], missing.c_str());
      h_.check(c.before > 0 && c.after > 0, "%s not seen on both sides of a step", kKindNames[kind]);
    }
  }

 private:
  // Count a probe against the step of the sample after the one it waited for
  void note(Kind kind, int delay, int slot, uint64_t target, uint64_t posted, uint64_t answered) {
    Coverage &c = coverage_[kind];
    ++c.delays[delay % kDelays];

    const auto strobe = strobes_.find(target);
    const bool before = strobe == strobes_.end() || answered <= strobe->second + static_cast<uint64_t>(slot) + 2;
    ++(before ? c.before : c.after);

    const uint64_t latency = answered - posted;
    if (latency < c.fastest) c.fastest = latency;
    if (latency > c.fastest) ++c.held;
    while (strobes_.size() > 64) strobes_.erase(strobes_.begin());
  }

  Harness &h_;
  std::map<uint64_t, uint64_t> strobes_;  // strobe index to the cycle it was seen
  std::array<Coverage, kKinds> coverage_{};
};

// Channels of the command probes, one per slot of engine 1
int command_channel(int slot) { return 10 + slot; }

// Reads of status and frequency around the execution of an NCO command
void probe_command_reads(Harness &h, Placer &placer) {
  h.info("status and frequency reads around an NCO command");
  for (int round = 0; round < 2 * kDelays; ++round) {
    const int slot = (round * 3) % cg::kNumSlots;
    const int channel = command_channel(slot);
    const int delay = round % kDelays;
    const Kind kind = round < kDelays ? kStatusRead : kFreqRead;
    NcoCommand command;
    command.apply = static_cast<uint32_t>(h.sample() + 80);
    command.carr_freq = static_cast<int32_t>(h.rng()());
    command.code_freq = static_cast<uint32_t>(h.rng()());
    h.check(issue_nco(h, channel, command), "channel %d: NCO command refused", channel);
    const uint32_t offset = kind == kStatusRead ? reg::kChStatus : reg::kChCarrFreq;
    placer.place(kind, command.apply - 1, delay, slot, false, reg::channel(channel) + offset);
  }
}

// A second command issued while the first executes
void probe_issue_at_exec(Harness &h, Placer &placer) {
  h.info("command issue meeting the execution of the previous command");
  for (int delay = 0; delay < kDelays; ++delay) {
    const int slot = (delay * 7) % cg::kNumSlots;
    const int channel = command_channel(slot);
    NcoCommand command;
    command.apply = static_cast<uint32_t>(h.sample() + 80);
    command.carr_freq = static_cast<int32_t>(h.rng()());
    h.check(issue_nco(h, channel, command), "channel %d: NCO command refused", channel);
    const uint32_t second = command.apply + 100;
    h.write(reg::channel(channel) + reg::kCmdApply, second);
    placer.place(kIssueMeetsExec, command.apply - 1, delay, slot, true, reg::channel(channel) + reg::kCmdIssue,
                 reg::kCmdNco);
    h.run_until_sample(second + 1);
  }
}

// Commands whose lead is exactly the minimum counted from the strobe before the post
void probe_issue_lead(Harness &h, Placer &placer) {
  h.info("command issue with the shortest lead");
  for (int round = 0; round < 2 * kDelays; ++round) {
    const int slot = (round * 3 + 1) % cg::kNumSlots;
    const int channel = command_channel(slot);
    const int delay = round % kDelays;
    // The lead is 64 when the engine has last seen the strobe of sample, so
    // the boundary falls on the rotation of the next one
    const uint64_t sample = h.sample() + 4;
    const uint32_t apply = static_cast<uint32_t>(sample + 64);
    h.write(reg::channel(channel) + reg::kCmdApply, apply);
    h.check(h.sample() < sample, "CMD_APPLY write ran past sample %llu", static_cast<unsigned long long>(sample));
    placer.place(kIssueLead, sample, delay, slot, true, reg::channel(channel) + reg::kCmdIssue, reg::kCmdStop);
    h.run_until_sample(apply + 1);
  }
}

// Setting writes, commits and active-set reads on dump samples
void probe_dumps(Harness &h, Placer &placer, const std::vector<int> &channels) {
  h.info("setting writes and commits on dump samples");
  const Kind kinds[] = {kCommitAtDump, kSettingAtDump, kActiveRead};
  int probe = 0;
  for (int round = 0; round < 3; ++round) {
    // Visit the channels in the order of their next dumps
    std::vector<std::pair<uint64_t, int>> dumps;
    for (const int channel : channels) dumps.emplace_back(next_dump_sample(h, channel, h.sample() + 300), channel);
    std::sort(dumps.begin(), dumps.end());

    for (const auto &[dump, channel] : dumps) {
      const int slot = channel % cg::kNumSlots;
      const uint32_t base = reg::channel(channel);

      // Change the weights and commit them on some probes, well before the dump
      h.run_until_sample(dump - 150);
      const uint32_t weights = static_cast<uint32_t>(h.rng()());
      h.write(base + reg::kSetWeights, weights);
      if ((probe / 3) % 2 == 0) h.write(base + reg::kSetCommit, 1);

      const Kind kind = kinds[probe % 3];
      const int delay = (probe / 3) % kDelays;
      if (kind == kCommitAtDump) {
        placer.place(kind, dump - 1, delay, slot, true, base + reg::kSetCommit, 1);
      } else if (kind == kSettingAtDump) {
        placer.place(kind, dump - 1, delay, slot, true, base + reg::kSetWeights, weights ^ 0x00010001u);
      } else {
        placer.place(kind, dump - 1, delay, slot, false, base + reg::kActBase + reg::kSetWeights);
      }
      ++probe;
    }
  }
}

// Measurement reads and code memory accesses, which no step changes
void probe_other(Harness &h, Placer &placer) {
  h.info("measurement reads and code memory accesses");
  const uint64_t epoch = h.sample() + 100;
  h.write(reg::kEpochCtrl, 0);
  h.write(reg::kEpochPeriod, 0);
  h.write(reg::kEpochNextHi, static_cast<uint32_t>(epoch >> 32));
  h.write(reg::kEpochNextLo, static_cast<uint32_t>(epoch));
  h.write(reg::kEpochCtrl, 1);
  h.run_until_sample(epoch + 20);

  for (int round = 0; round < 2 * kDelays; ++round) {
    const int slot = (round * 3 + 2) % cg::kNumSlots;
    const int delay = round % kDelays;
    const uint64_t sample = h.sample() + 1;
    placer.place(kMeasRead, sample, delay, slot, false, reg::channel(slot) + reg::kMeasChip);
    const uint32_t word = reg::code_mem(20 + slot) + 4u * static_cast<uint32_t>(round);
    placer.place(kCodeWrite, sample + 2, delay, slot, true, word, static_cast<uint32_t>(h.rng()()));
    placer.place(kCodeRead, sample + 4, delay, slot, false, round % 2 ? word : reg::code_mem(slot) + 8);
  }
  h.write(reg::kMeasRelease, 0);
}

}  // namespace

void test_rotation_access(Harness &h) {
  // Start engines 0 and 3 with their dumps spread over the millisecond
  const int sat = add_galileo(h, 50.0);
  std::vector<int> running;
  for (int index = 0; index < 2 * cg::kNumSlots; ++index) {
    const int channel = index < cg::kNumSlots ? index : 20 + index;
    const Satellite &satellite = h.synth().sat(sat);
    load_code(h, channel, satellite);
    h.check(write_settings(h, channel, settings_for(satellite)), "channel %d: settings refused", channel);
    HandoffCommand command = plan_handoff(h, sat, 600, 1, true);
    command.position.chip_in_ms = static_cast<uint16_t>((command.position.chip_in_ms + 47 * index) % 1023);
    h.check(issue_handoff(h, channel, command), "channel %d: handoff refused", channel);
    running.push_back(channel);
  }
  run_dumps(h, 0, 1);

  Placer placer(h);
  probe_command_reads(h, placer);
  probe_issue_at_exec(h, placer);
  probe_issue_lead(h, placer);
  probe_other(h, placer);
  probe_dumps(h, placer, running);
  run_dumps(h, 39, 2);
  placer.report();
}

}  // namespace tb
