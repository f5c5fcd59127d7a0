// Measurement records with closed loops

#include <cmath>
#include <cstdint>
#include <vector>

#include "host_ops.h"
#include "loop_plan.h"
#include "rec_check.h"
#include "regmap.h"
#include "test_util.h"
#include "tests.h"

namespace tb {

namespace {

constexpr uint64_t kRingBase = 0x0C'0000'0F80ull;
constexpr uint32_t kEpochPeriod = static_cast<uint32_t>(kSamplesPerMs / 2);

const char *state_name(int state) {
  static const char *const kNames[] = {"idle", "waiting", "pull-in", "overlay sync", "lock", "reacquisition", "lost"};
  return state >= 0 && state <= 6 ? kNames[state] : "other";
}

void write_all(Harness &h, const std::vector<RegWrite> &writes) {
  for (const RegWrite &w : writes) h.check(h.write(w.first, w.second), "write 0x%05x refused", w.first);
}

// Give the memory random ready, response and stall timing
void random_memory(Harness &h) {
  AxiMemTiming &t = h.memory().timing();
  t.awready = 0.6;
  t.wready = 0.7;
  t.bdelay_min = 0;
  t.bdelay_max = 12;
  t.stall_chance = 0.0003;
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

// Lower PULL_QUAL to 3 and the PLI time constant to 4 ms so that pull-in
// ends within a short run
void program_common(Harness &h) {
  CommonPlan common = common_plan();
  common.lock.cn0_ms = 4;
  common.lock.pli_shift = 2;
  common.ctrl.pull_qual = 3;
  write_all(h, common_writes(common));
}

// Load a channel and hand it off accurately on 1 ms dumps without wipe
void start_tracking(Harness &h, int channel, int sat, uint64_t apply) {
  const Satellite &s = h.synth().sat(sat);
  LoopPlan plan = loop_plan(s.code_ms, 2 * s.code_ms, false);
  plan.channel.cn0_offset = cn0_offset(s.kind == SignalKind::kGalileoE1, PromptReplica::kBoc11);
  cg::Settings settings = settings_for(s);
  settings.off_ve = -32;
  settings.off_vl = 32;
  settings.tlp_mode = plan.tlp_mode;
  load_code(h, channel, s);
  h.check(write_settings(h, channel, settings), "channel %d: settings refused", channel);
  write_all(h, loop_writes(channel, plan));

  HandoffCommand handoff;
  handoff.position = h.synth().position_at(sat, h.synth_index_of(apply));
  handoff.apply = static_cast<uint32_t>(apply);
  handoff.dump_ms = 1;
  handoff.overlay_wipe = false;
  h.check(issue_handoff(h, channel, handoff), "channel %d: handoff refused", channel);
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

// Follow the model's state of each channel
struct StateWatch {
  std::vector<int> channels;
  std::vector<uint8_t> last;
  std::vector<int> changes;

  explicit StateWatch(const std::vector<int> &list)
      : channels(list), last(list.size(), 0xFF), changes(list.size(), -1) {}

  void look(Harness &h, bool report) {
    for (size_t n = 0; n < channels.size(); ++n) {
      const uint8_t now = h.model().slot(channels[n]).state;
      if (now == last[n]) continue;
      if (report) {
        h.info("channel %d: %s at sample %llu", channels[n], state_name(now),
               static_cast<unsigned long long>(h.model().next_sample()));
      }
      last[n] = now;
      ++changes[n];
    }
  }
};

// Run the epochs while software empties ring 0
void run_epochs(Harness &h, RecordChecker &check, StateWatch &watch, uint64_t first, int epochs, bool report) {
  for (int k = 0; k < epochs; ++k) {
    const uint64_t until = first + static_cast<uint64_t>(k) * kEpochPeriod + 20;
    while (h.sample() < until) {
      for (int step = 0; step < 8; ++step) {
        h.run_cycles(50);
        check.watch_pointer(0);
        watch.look(h, report);
      }
      check.poll();
      check.judge_watches();
      check.consume(0);
    }
    h.info("epoch %d at sample %llu, %llu records written", k,
           static_cast<unsigned long long>(first + static_cast<uint64_t>(k) * kEpochPeriod),
           static_cast<unsigned long long>(check.written(0)));
  }
  h.write(reg::kEpochCtrl, 0);
  h.wait_host_idle();
  check.judge_watches();
  check.drain(400'000);
  check.consume(0);
}

void report_loops(Harness &h) {
  h.info("%llu TLP results and %llu updates compared", static_cast<unsigned long long>(h.results_matched_total()),
         static_cast<unsigned long long>(h.updates_matched_total()));
}

void tracking_records(Harness &h, const std::vector<int> &channels, int satellites, int epochs) {
  if (!h.loops().enabled()) throw TestAbort("the loop chain is not probed in this build");
  RecordChecker check(h);

  // Spread the channels over Galileo pilots
  std::vector<int> sats;
  for (int n = 0; n < satellites; ++n) sats.push_back(add_galileo(h, 48.0));
  program_common(h);
  h.axi_timing().max_valid_delay = 0;
  h.axi_timing().ready_prob = 1.0;
  h.axi_timing().serial = true;

  // Hand every channel off on one sample at a code epoch
  const uint64_t apply = h.sample() + 150 * channels.size() + 2000;
  for (int sat : sats) place_at_chip(h, sat, apply, 0.3);
  for (size_t n = 0; n < channels.size(); ++n) start_tracking(h, channels[n], sats[n % sats.size()], apply);
  h.check(h.sample() + 64 < apply, "handoffs issued too late");

  // Enable measurement records and start the epochs after the handoff
  h.check(check.setup_ring(0, kRingBase, 2048, 64), "ring 0 setup refused");
  h.check(h.write(reg::kRecCtrl, reg::kRecCtrlMeas), "REC_CTRL refused");
  random_memory(h);
  h.axi_timing() = AxiTiming();
  const uint64_t first = apply + 200;
  program_epochs(h, first, kEpochPeriod);

  StateWatch watch(channels);
  run_epochs(h, check, watch, first, epochs, channels.size() <= 4);
  check.check_pointer(0);

  // Check one record per epoch and the states the loops set
  h.check(check.written(0) == static_cast<uint64_t>(epochs), "%llu measurement records written, expected %d",
          static_cast<unsigned long long>(check.written(0)), epochs);
  h.check(h.read(reg::ring(0, reg::kRingDrops)) == 0, "RING0_DROPS not 0");
  h.check(h.read(reg::kEpochDrops) == 0, "EPOCH_DROPS not 0");
  int moved = 0;
  for (size_t n = 0; n < channels.size(); ++n) {
    if (watch.last[n] != cg::kStateWaiting && watch.last[n] != 0) ++moved;
  }
  h.info("%d of %zu channels past the waiting state", moved, channels.size());
  h.check(moved == static_cast<int>(channels.size()), "%d of %zu channels left the waiting state", moved,
          channels.size());
  for (int channel : channels) {
    h.check(h.updates_matched(channel) > 0, "channel %d: no loop update compared", channel);
    h.check(h.model().slot(channel).cn0 != 0, "channel %d: C/N0 still 0 at the end", channel);
  }
  report_loops(h);
}

}  // namespace

void test_records_tracking_one(Harness &h) {
  const std::vector<int> channels = {9};
  tracking_records(h, channels, 1, 22);

  // Check that pull-in ended, so the last records carry the new state
  const uint8_t state = h.model().slot(9).state;
  h.info("channel 9 ends in %s, lock flags %u, C/N0 %u", state_name(state), h.model().slot(9).lock,
         h.model().slot(9).cn0);
  h.check(state != cg::kStatePullIn && state != cg::kStateWaiting, "channel 9 still in %s", state_name(state));
}

void test_records_tracking_all40(Harness &h) {
  std::vector<int> channels;
  for (int channel = 0; channel < cg::kNumChannels; ++channel) channels.push_back(channel);
  tracking_records(h, channels, 8, 11);
}

}  // namespace tb
