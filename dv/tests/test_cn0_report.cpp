// Reported C/N0 on the whole-signal scale

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <vector>

#include "host_ops.h"
#include "loop_plan.h"
#include "replica_setup.h"
#include "test_util.h"
#include "tests.h"

namespace tb {

namespace {

constexpr double kPullCn0 = 45.0;
constexpr double kSetCn0 = 35.0;
constexpr double kTolerance = 2.0;
constexpr int kSatellitesPerSignal = 6;
constexpr int kValuesPerChannel = 3;

// A window must lie wholly after the level change: it lasts cn0_ms (20 ms)
// and closes on a dump of up to 10 ms
constexpr uint64_t kSettleSamples = 31 * kSamplesPerMs;

// LOCK_STATUS follows a result up to 512 samples after its dump, so it is
// read 1,024 samples after the dump that closed the window
constexpr uint64_t kReadDelay = 1024;

struct Case {
  bool galileo;
  PromptReplica replica;
  uint8_t offset;  // the specification's table
  const char *part;
  double sum = 0;
  int values = 0;
};

struct Channel {
  int sat = 0;
  int index = 0;  // into the cases
  size_t seen = 0;  // loop log entries looked at
  int queued = 0;
  int values = 0;
  bool left_lock = false;
};

struct PendingRead {
  int channel;
  uint64_t due;
  uint8_t model_cn0;
};

// Lock on the first C/N0 estimate, because the handoff is exact
// The lock indicators and LOSS_MS keep their reset values, which are the
// specification's settings for the scale.
CommonPlan quick_pull_in() {
  CommonPlan plan = reset_plan();
  plan.ctrl.pull_qual = 1;
  plan.ctrl.ovl_confirm = 2;
  plan.ctrl.ovl_errors = 0;
  return plan;
}

void hand_off(Harness &h, int channel, int sat, uint64_t apply) {
  HandoffCommand command;
  command.position = h.synth().position_at(sat, h.synth_index_of(apply));
  command.apply = static_cast<uint32_t>(apply);
  command.dump_ms = 1;
  command.overlay_wipe = false;
  h.check(issue_handoff(h, channel, command), "channel %d: handoff refused", channel);
}

}  // namespace

// Channels of both signals on each prompt replica lock at 45 dB-Hz, the
// signal drops to 35 dB-Hz, and the C/N0 of three windows per channel is
// read through LOCK_STATUS
void test_cn0_report_short(Harness &h) {
  if (!h.loops().enabled()) throw TestAbort("the loop chain is not probed in this build");
  std::vector<Case> cases = {
      {true, PromptReplica::kBoc11, 110, "galileo_boc11"},   {true, PromptReplica::kTm61, 110, "galileo_tm61"},
      {true, PromptReplica::kCombined, 96, "galileo_combination"}, {false, PromptReplica::kBoc11, 76, "l1c_boc11"},
      {false, PromptReplica::kTm61, 76, "l1c_tm61"},          {false, PromptReplica::kCombined, 73, "l1c_combination"},
  };

  // Satellites, each carrying one channel of every replica
  std::vector<int> sats;
  for (int n = 0; n < kSatellitesPerSignal; ++n) sats.push_back(add_galileo(h, kPullCn0, 25));
  for (int n = 0; n < kSatellitesPerSignal; ++n) sats.push_back(add_l1c(h, kPullCn0, 64));
  const int count = 2 * 3 * kSatellitesPerSignal;
  std::vector<Channel> channels(count);
  for (int c = 0; c < count; ++c) {
    const int signal = c / (3 * kSatellitesPerSignal);
    channels[c].index = 3 * signal + c % 3;
    channels[c].sat = sats[signal * kSatellitesPerSignal + (c % (3 * kSatellitesPerSignal)) / 3];
  }

  // Program the settings and the channels
  write_checked(h, common_writes(quick_pull_in()));
  h.axi_timing().max_valid_delay = 1;
  h.axi_timing().ready_prob = 0.9;
  for (int c = 0; c < count; ++c) {
    Case &k = cases[channels[c].index];
    const Satellite &s = h.synth().sat(channels[c].sat);
    LoopPlan plan = replica_plan(s, k.replica, s.code_ms);
    h.check(plan.channel.cn0_offset == k.offset, "channel %d: CN0_OFFSET %u, the table gives %u", c,
            plan.channel.cn0_offset, k.offset);
    plan.channel.cn0_offset = k.offset;
    prepare_replica(h, c, s, k.replica, plan);
    if (c % 6 == 5) h.info("loaded channels up to %d", c);
  }
  for (const Case &k : cases) {
    h.info("%s %s: CN0_OFFSET %u (%.2f dB)", k.galileo ? "E1" : "L1C", replica_name(k.replica), k.offset,
           k.offset / 32.0);
  }

  // Hand off exactly, every channel on one sample
  const uint64_t apply = h.sample() + 40 * 150 + 2000;
  for (int sat : sats) place_at_chip(h, sat, apply, 0.3);
  for (int c = 0; c < count; ++c) hand_off(h, c, channels[c].sat, apply);
  h.check(h.sample() + 64 < apply, "handoffs issued too late");

  // Run to lock on every channel, then drop the level
  uint64_t next_report = 0;
  h.run_until(
      [&] {
        int locked = 0;
        for (int c = 0; c < count; ++c) locked += h.model().slot(c).state == cg::kStateLock;
        if (h.cycle() >= next_report) {
          h.info("%d of %d channels in lock at sample %llu, %.0f core cycles/s", locked, count,
                 static_cast<unsigned long long>(h.model().next_sample()),
                 static_cast<double>(h.cycle()) / std::max(h.wall_seconds(), 1e-3));
          next_report = h.cycle() + 4'000'000;
        }
        return locked == count;
      },
      150 * kSamplesPerMs * 10, "lock on every channel");
  const uint64_t level_sample = h.model().next_sample();
  for (int sat : sats) h.synth().sat(sat).cn0_dbhz = kSetCn0;
  h.info("every channel in lock %.1f ms after the handoff, signal now %.0f dB-Hz",
         static_cast<double>(level_sample - apply) / kSamplesPerMs, kSetCn0);

  // Read each window's C/N0 once its result has reached LOCK_STATUS
  std::vector<PendingRead> reads;
  const uint64_t limit = h.cycle() + 150 * kSamplesPerMs * 10;
  int complete = 0;
  int read_total = 0;
  next_report = h.cycle() + 4'000'000;
  while (complete < count) {
    if (h.cycle() > limit) throw TestAbort("timed out waiting for the C/N0 windows");
    h.run_samples(512);
    if (h.cycle() >= next_report) {
      h.info("%d of %d C/N0 values read, %.0f core cycles/s", read_total, count * kValuesPerChannel,
             static_cast<double>(h.cycle()) / std::max(h.wall_seconds(), 1e-3));
      next_report = h.cycle() + 4'000'000;
    }
    for (int c = 0; c < count; ++c) {
      Channel &ch = channels[c];
      if (h.model().slot(c).state != cg::kStateLock) ch.left_lock = true;
      const auto &log = h.loop_log(c);
      for (; ch.seen < log.size(); ++ch.seen) {
        const cg::LoopTrace &t = log[ch.seen];
        if (!t.lock.cn0_valid || t.dump.state != cg::kStateLock || t.dump.sample < level_sample + kSettleSamples) {
          continue;
        }
        if (ch.queued == kValuesPerChannel) continue;
        reads.push_back({c, t.dump.sample + kReadDelay, t.lock.cn0});
        ++ch.queued;
      }
    }
    for (auto it = reads.begin(); it != reads.end();) {
      if (h.sample() < it->due) {
        ++it;
        continue;
      }
      const PendingRead r = *it;
      it = reads.erase(it);
      const uint32_t status = h.read(cg::ctrl_address(r.channel, cg::kRegLockStatus));
      const uint8_t cn0 = static_cast<uint8_t>(status >> 8);
      h.check(cn0 == r.model_cn0, "channel %d: LOCK_STATUS reports %u dB-Hz, the model's window gave %u", r.channel,
              cn0, r.model_cn0);
      Channel &ch = channels[r.channel];
      Case &k = cases[ch.index];
      k.sum += cn0;
      ++k.values;
      ++read_total;
      if (++ch.values == kValuesPerChannel) ++complete;
    }
  }
  h.info("%d C/N0 values read over %.1f ms at %.0f dB-Hz", count * kValuesPerChannel,
         static_cast<double>(h.model().next_sample() - level_sample) / kSamplesPerMs, kSetCn0);

  // Judge each signal and replica
  for (int index = 0; index < static_cast<int>(cases.size()); ++index) {
    const Case &k = cases[index];
    const int errors_before = h.errors();
    for (int c = 0; c < count; ++c) {
      if (channels[c].index != index) continue;
      h.check(!channels[c].left_lock, "channel %d left lock after the level change", c);
    }
    const double mean = k.values ? k.sum / k.values : 0.0;
    h.info("%s %s: set %.0f dB-Hz, reported %.2f dB-Hz, mean of %d values (%+.2f dB)", k.galileo ? "E1" : "L1C",
           replica_name(k.replica), kSetCn0, mean, k.values, mean - kSetCn0);
    h.check(std::fabs(mean - kSetCn0) <= kTolerance, "%s %s: mean C/N0 %.2f dB-Hz, %.2f dB from the set value",
            k.galileo ? "E1" : "L1C", replica_name(k.replica), mean, mean - kSetCn0);
    const int errors = h.errors() - errors_before;
    h.info("part %s: %s with %d errors", k.part, errors == 0 ? "PASS" : "FAIL", errors);
  }
  h.info("%llu dumps, %llu TLP results and %llu updates compared, worst dump-to-update time %llu core cycles",
         static_cast<unsigned long long>(h.dumps_matched_total()),
         static_cast<unsigned long long>(h.results_matched_total()),
         static_cast<unsigned long long>(h.updates_matched_total()),
         static_cast<unsigned long long>(h.worst_update_cycles()));
  h.info("%llu core cycles at %.0f core cycles/s", static_cast<unsigned long long>(h.cycle()),
         static_cast<double>(h.cycle()) / std::max(h.wall_seconds(), 1e-3));
}

}  // namespace tb
