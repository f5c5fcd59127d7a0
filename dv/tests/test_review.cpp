// Cases from the design review

#include <algorithm>
#include <cstdint>
#include <vector>

#include "host_ops.h"
#include "regmap.h"
#include "test_util.h"
#include "tests.h"

namespace tb {

namespace {

void start_on(Harness &h, int channel, int sat, uint64_t lead = 400) {
  const Tracking tracking = start_channel(h, channel, sat, 1, true, nullptr, lead);
  (void)tracking;
}

}  // namespace

void test_handoff_running(Harness &h) {
  // The second satellite has the codes of the first, because rewriting the
  // code of a running channel leaves its correlations undefined
  const int first = add_galileo(h, 50.0);
  const int second = add_galileo(h, 50.0);
  h.synth().sat(second).pilot_code = h.synth().sat(first).pilot_code;
  h.synth().sat(second).data_code = h.synth().sat(first).data_code;
  h.synth().sat(second).overlay = h.synth().sat(first).overlay;
  start_on(h, 3, first);
  start_on(h, 4, first);
  run_dumps(h, 3, 2);

  // New settings committed before the handoff, copied at arming
  cg::Settings settings = settings_for(h.synth().sat(second));
  settings.pilot_sel = 2;

  // Channel 3: arming starts 22 samples before a dump, which is dropped
  const uint64_t dump = next_dump_sample(h, 3, h.sample() + 400);
  h.check(write_settings(h, 3, settings), "settings refused");
  HandoffCommand command;
  command.apply = static_cast<uint32_t>(dump + 10);
  command.position = h.synth().position_at(second, h.synth_index_of(dump + 10));
  h.check(issue_handoff(h, 3, command), "handoff onto a running channel refused");
  h.info("channel 3: old dump due on %llu, handoff on %u", static_cast<unsigned long long>(dump), command.apply);

  // Read the status while the slot arms
  h.run_until_sample(dump - 10);
  h.read(reg::channel(3) + reg::kChStatus);
  h.read(reg::channel(3) + reg::kCmdIssue);
  h.run_until_sample(dump + 30);
  h.read(reg::channel(3) + reg::kChStatus);

  // Channel 4: handoff in mid-integration, the partial integration is lost
  const uint64_t mid = last_dump_sample(h, 4) + kSamplesPerMs / 2;
  h.run_until_sample(mid - 300);
  command.apply = static_cast<uint32_t>(mid);
  command.position = h.synth().position_at(second, h.synth_index_of(mid));
  h.check(issue_handoff(h, 4, command), "mid-integration handoff refused");

  run_dumps(h, 3, 3);
  run_dumps(h, 4, 2);
  for (const cg::DumpRecord &record : h.dump_log(3)) {
    h.check(record.sample != dump, "channel 3 dumped on sample %llu while arming",
            static_cast<unsigned long long>(dump));
  }
  for (int channel : {3, 4}) {
    const auto &log = h.dump_log(channel);
    bool restarted = false;
    for (const cg::DumpRecord &record : log) restarted |= record.restart && record.sample > dump;
    h.check(restarted, "channel %d: no restart dump after the handoff", channel);
  }
  read_channel_state(h, 3);
}

void test_cmd_apply_passed(Harness &h) {
  const int sat = add_galileo(h, 50.0);
  start_on(h, 8, sat);
  run_dumps(h, 8, 1);
  const HandoffPosition words = h.synth().position_at(sat, 0);

  for (int channel : {7, 8}) {
    const uint32_t base = reg::channel(channel);
    h.info("channel %d: refused issues", channel);
    NcoCommand nco;
    nco.carr_freq = words.carr_freq;
    nco.code_freq = words.code_freq;

    // Apply sample passed, too close, or too far ahead
    for (int64_t ahead : {-100ll, -1ll, 20ll, (1ll << 31) + 200}) {
      nco.apply = static_cast<uint32_t>(static_cast<int64_t>(h.sample()) + ahead);
      h.check(!issue_nco(h, channel, nco), "channel %d: NCO command %lld samples ahead accepted", channel,
              static_cast<long long>(ahead));
      h.check((h.read(base + reg::kChStatus) & 4) == 0, "channel %d: command pending after a refusal", channel);
      h.read(base + reg::kCmdIssue);
    }

    // Kind 0 is refused
    h.check(!h.write(base + reg::kCmdIssue, 0), "channel %d: kind 0 accepted", channel);

    // A command in time is accepted, a second one while it waits is not
    nco.apply = static_cast<uint32_t>(h.sample() + 400);
    h.check(issue_nco(h, channel, nco), "channel %d: NCO command in time refused", channel);
    h.read(base + reg::kCmdIssue);
    h.check(!issue_stop(h, channel, static_cast<uint32_t>(h.sample() + 300)),
            "channel %d: second command accepted while one is pending", channel);
    h.run_until_sample(nco.apply + 5);
    h.read(base + reg::kChStatus);
    nco.apply = static_cast<uint32_t>(h.sample() + 200);
    h.check(issue_nco(h, channel, nco), "channel %d: command after the apply sample refused", channel);
    h.run_until_sample(nco.apply + 5);
  }
  run_dumps(h, 8, 2);
}

void test_commit_protocol(Harness &h) {
  const int sat = add_galileo(h, 50.0);
  const int channel = 2;
  const uint32_t base = reg::channel(channel);
  start_on(h, channel, sat);
  run_dumps(h, channel, 1);

  // Setting writes without a commit are never used
  h.info("setting writes without commit");
  h.check(h.write(base + reg::kSetReplica, replica_word(settings_for(h.synth().sat(sat))) | 1), "SET_REPLICA");
  run_dumps(h, channel, 2);
  h.check(h.write(base + reg::kSetTaps, 0x30F0F030), "SET_TAPS");
  run_dumps(h, channel, 1);
  for (uint32_t offset = reg::kActBase; offset <= reg::kActBase + 0x18; offset += 4) h.read(base + offset);
  h.read(base + reg::kSetCommit);

  // Writing 0 to SET_COMMIT does nothing
  h.write(base + reg::kSetCommit, 0);
  h.read(base + reg::kSetCommit);
  run_dumps(h, channel, 1);

  // Out-of-range fields are refused
  h.info("out-of-range settings");
  for (uint32_t code_ms : {0u, 11u, 15u}) {
    h.check(!h.write(base + reg::kSetReplica, (code_ms << 4) | (25u << 8)), "code_ms %u accepted", code_ms);
  }
  for (uint32_t length : {0u, 2049u, 4095u}) {
    h.check(!h.write(base + reg::kSetReplica, (4u << 4) | (length << 8)), "overlay_len %u accepted", length);
  }
  for (uint32_t taps : {0x00000061u, 0x9F000000u, 0x00800000u}) {
    h.check(!h.write(base + reg::kSetTaps, taps), "SET_TAPS 0x%08x accepted", taps);
  }
  h.check(!h.write(base + reg::kSetTaps6, 0x6100), "SET_TAPS6 out of range accepted");
  h.read(base + reg::kSetReplica);
  h.read(base + reg::kSetTaps);

  // Commit mid-integration; the set is locked until the next dump
  h.info("commit and lock");
  const uint64_t mid = last_dump_sample(h, channel) + kSamplesPerMs / 2;
  h.run_until_sample(mid);
  h.check(h.write(base + reg::kSetCommit, 1), "commit refused");
  h.check(h.read(base + reg::kSetCommit) == 1, "SET_COMMIT does not read 1");
  h.check(!h.write(base + reg::kSetTaps, 0x20100C08), "SET_TAPS accepted while committed");
  h.check(!h.write(base + reg::kSetWeights, 0x12345678), "SET_WEIGHTS accepted while committed");
  h.check(!h.write(base + reg::kSetCommit, 1), "second commit accepted");
  h.check(!h.write(base + reg::kSetMaskLo, 0xFFFF), "SET_MASK_LO accepted while committed");
  h.read(base + reg::kSetTaps);

  // The dump takes the set and unlocks
  run_dumps(h, channel, 1);
  h.run_samples(50);
  h.check(h.read(base + reg::kSetCommit) == 0, "SET_COMMIT still 1 after the dump");
  for (uint32_t offset = reg::kActBase; offset <= reg::kActBase + 0x18; offset += 4) h.read(base + offset);
  h.check(h.write(base + reg::kSetTaps, 0x20100C08), "SET_TAPS refused after the dump");
  run_dumps(h, channel, 2);

  // A commit on an idle channel waits for the arming of its handoff
  h.check(h.write(reg::channel(12) + reg::kSetCommit, 1), "commit on an idle channel refused");
  h.run_samples(500);
  h.check(h.read(reg::channel(12) + reg::kSetCommit) == 1, "idle channel lost its commit");
  load_code(h, 12, h.synth().sat(sat));
  HandoffCommand command = plan_handoff(h, sat, 300, 1, true);
  h.check(issue_handoff(h, 12, command), "handoff refused");
  run_dumps(h, 12, 1);
  h.check(h.read(reg::channel(12) + reg::kSetCommit) == 0, "commit not taken by the arming");
}

void test_handoff_new_length(Harness &h) {
  // The 4 ms code is the start of the 10 ms code, so the code memory of
  // the channel serves both without a reload
  const int long_sat = add_l1c(h, 50.0, 64);
  const int short_sat = add_galileo(h, 50.0, 25);
  Satellite &longer = h.synth().sat(long_sat);
  Satellite &shorter = h.synth().sat(short_sat);
  std::copy(longer.pilot_code.begin(), longer.pilot_code.begin() + 4092, shorter.pilot_code.begin());
  std::copy(longer.data_code.begin(), longer.data_code.begin() + 4092, shorter.data_code.begin());
  std::copy(longer.overlay.begin(), longer.overlay.begin() + 25, shorter.overlay.begin());

  const int channel = 6;
  start_on(h, channel, long_sat);
  run_dumps(h, channel, 2);

  // Commit the 4 ms set right after a dump and hand off before the next
  const uint64_t dumped = last_dump_sample(h, channel);
  h.check(h.sample() < dumped + 300, "late after the dump");
  h.check(write_settings(h, channel, settings_for(shorter)), "4 ms settings refused");
  const uint64_t apply = dumped + 2000;
  place_at_chip(h, short_sat, apply, 3500.0);
  HandoffCommand command;
  command.apply = static_cast<uint32_t>(apply);
  command.position = h.synth().position_at(short_sat, h.synth_index_of(apply));
  h.info("handoff from the 10,230 to the 4,092 chip code at chip %u of ms %u, sample %llu",
         command.position.chip_in_ms, command.position.ms_in_code, static_cast<unsigned long long>(apply));
  h.check(issue_handoff(h, channel, command), "handoff refused");

  // The new length holds from the start sample: the epoch comes at chip 4,092
  run_dumps(h, channel, 3);
  const auto &log = h.dump_log(channel);
  bool wrapped = false;
  for (const cg::DumpRecord &record : log) {
    if (record.sample > apply && record.settings.code_ms == 4 && record.ms_in_code == 0) wrapped = true;
  }
  h.check(wrapped, "no code epoch of the 4 ms code after the handoff");
  const CorrelationSummary summary = summarize(log, log.size() - 2);
  h.check(summary.prompt > 6.0 * summary.edge, "channel lost the signal after the new code length");
  read_channel_state(h, channel);
}

}  // namespace tb
