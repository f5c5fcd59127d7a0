// Code memory acquisition read port

#include <functional>
#include <string>
#include <vector>

#include "tests.h"

namespace engine_tb {

namespace {

constexpr int kPilotWords = 320;

// Slot kept idle for host traffic, and its pilot words the host rewrites
constexpr int kHostSlot = 2;
constexpr int kHostFirstWord = 160;

uint32_t apply_ahead(Bench &bench, uint32_t lo, uint32_t hi) {
  return static_cast<uint32_t>(bench.next_sample()) + bench.random(lo, hi);
}

void fill_pilot(Bench &bench, int slot, int first, int last) {
  for (int word = first; word <= last && !bench.stopped(); ++word) {
    bench.write(code_base(slot) + kPilotBase + 4 * word, static_cast<uint32_t>(bench.rng()));
  }
}

void report(Bench &bench, const std::string &phase) {
  bench.note(phase + ": " + std::to_string(bench.acq_accepted()) + " acquisition reads accepted, " +
             std::to_string(bench.acq_responses()) + " answered, " + std::to_string(bench.acq_lost()) +
             " lost in resets, " + std::to_string(bench.acq_stalls()) +
             " request cycles stalled, " + std::to_string(bench.dumps_checked()) + " dumps checked");
}

// Run until this many more reads are answered
void run_reads(Bench &bench, uint64_t count, uint64_t limit_cycles, const char *what) {
  const uint64_t target = bench.acq_responses() + count;
  bench.run_until([&]() { return bench.acq_responses() >= target; }, limit_cycles, what);
}

void start_channels(Bench &bench, const std::vector<int> &slots, bool load) {
  for (size_t n = 0; n < slots.size() && !bench.stopped(); ++n) {
    Channel channel;
    channel.slot = slots[n];
    channel.settings = random_settings(bench, 4, 25);
    channel.handoff = random_handoff(bench, channel.settings, apply_ahead(bench, 300, 600));
    if (n % 2 == 1) channel.handoff.code_freq = bench.random(0xC0000000u, 0xF0000000u);
    start_channel(bench, channel, load);
  }
}

}  // namespace

// Acquisition reads alone, beside window refills, host traffic and a core reset
ENGINE_TEST(13, acq_reads, 0x0E51D00D, 1000000) {
  // Any slot, any pilot word
  const std::function<bool(int &, int &)> any_word = [&](int &slot, int &word) {
    slot = static_cast<int>(bench.random(0, kSlots - 1));
    word = static_cast<int>(bench.random(0, kPilotWords - 1));
    return true;
  };

  // Words of the host slot that the host does not rewrite
  const std::function<bool(int &, int &)> clear_of_host = [&](int &slot, int &word) {
    slot = static_cast<int>(bench.random(0, kSlots - 1));
    word = static_cast<int>(bench.random(0, (slot == kHostSlot ? kHostFirstWord : kPilotWords) - 1));
    return true;
  };

  // Idle port from power-up
  bench.run_cycles(20000);
  report(bench, "idle after power-up");

  // Pilot code of every slot through the host path
  for (int slot = 0; slot < kSlots; ++slot) fill_pilot(bench, slot, 0, kPilotWords - 1);
  bench.note("pilot code written for ten slots");

  // First, last and one inner word of every slot, back to back
  bench.set_acq_valid_chance(1.0);
  for (int slot = 0; slot < kSlots; ++slot) {
    bench.acq_read(slot, 0);
    bench.acq_read(slot, kPilotWords - 1);
    bench.acq_read(slot, static_cast<int>(bench.random(1, kPilotWords - 2)));
  }
  bench.acq_wait_idle(20000);
  report(bench, "directed reads");

  // Random reads at several request rates
  bench.set_acq_source(any_word);
  for (double rate : {1.0, 0.5, 0.1}) {
    bench.set_acq_valid_chance(rate);
    run_reads(bench, 1500, 100000, "random acquisition reads");
    report(bench, "random reads at request rate " + std::to_string(rate).substr(0, 4));
  }
  bench.set_acq_source(nullptr);
  bench.acq_wait_idle(20000);
  bench.run_cycles(5000);

  // Channels running with window refills
  const std::vector<int> running = {1, 4, 7, 8};
  start_channels(bench, running, true);
  bench.note("four channels handed off");
  bench.set_acq_source(clear_of_host);
  bench.set_acq_valid_chance(0.6);
  for (int slot : running) bench.wait_model_dump(slot, 100000);
  const uint64_t dumps_before = bench.dumps_checked();
  const double rates[] = {0.2, 0.6, 0.9, 1.0, 0.4, 1.0, 0.8, 0.3, 1.0, 0.5};
  for (double rate : rates) {
    if (bench.stopped()) break;
    bench.set_acq_valid_chance(rate);
    bench.run_samples(2000);
  }
  report(bench, "reads beside four running channels");
  if (bench.dumps_checked() < dumps_before + 4 * 4) {
    bench.fail("test setup: only " + std::to_string(bench.dumps_checked() - dumps_before) +
               " dumps checked while reads ran beside the channels");
  }

  // Host reads and writes the idle slot while reads and refills run
  bench.set_acq_valid_chance(0.7);
  std::vector<int> data_written;
  std::vector<int> overlay_written;
  int host_writes = 0;
  int host_reads = 0;
  const uint32_t host_base = code_base(kHostSlot);
  for (int op = 0; op < 600 && !bench.stopped(); ++op) {
    switch (bench.random(0, 5)) {
      case 0:
      case 1: {
        const uint32_t word = bench.random(kHostFirstWord, kPilotWords - 1);
        bench.write(host_base + kPilotBase + 4 * word, static_cast<uint32_t>(bench.rng()));
        ++host_writes;
        break;
      }
      case 2:
        bench.read(host_base + kPilotBase + 4 * bench.random(0, kPilotWords - 1));
        ++host_reads;
        break;
      case 3: {
        const int word = static_cast<int>(bench.random(0, kPilotWords - 1));
        bench.write(host_base + kDataBase + 4 * word, static_cast<uint32_t>(bench.rng()));
        data_written.push_back(word);
        ++host_writes;
        break;
      }
      case 4: {
        const int word = static_cast<int>(bench.random(0, 63));
        bench.write(host_base + kOverlayBase + 4 * word, static_cast<uint32_t>(bench.rng()));
        overlay_written.push_back(word);
        ++host_writes;
        break;
      }
      default:
        if (!data_written.empty() && bench.chance(0.5)) {
          bench.read(host_base + kDataBase + 4 * data_written[bench.random(0, static_cast<uint32_t>(data_written.size()) - 1)]);
        } else if (!overlay_written.empty()) {
          bench.read(host_base + kOverlayBase + 4 * overlay_written[bench.random(0, static_cast<uint32_t>(overlay_written.size()) - 1)]);
        } else {
          bench.read(host_base + kPilotBase + 4 * bench.random(0, kHostFirstWord - 1));
        }
        ++host_reads;
        break;
    }
    if (op % 200 == 199) {
      report(bench, std::to_string(host_writes) + " host writes and " + std::to_string(host_reads) +
                        " host reads of slot " + std::to_string(kHostSlot));
    }
  }

  // The rewritten words read back as last written
  bench.set_acq_source(nullptr);
  bench.acq_wait_idle(20000);
  bench.set_acq_valid_chance(0.8);
  for (int word = kHostFirstWord; word < kPilotWords; ++word) bench.acq_read(kHostSlot, word);
  bench.acq_wait_idle(20000);
  report(bench, "rewritten words of slot " + std::to_string(kHostSlot) + " read back");

  // Long idle stretch with the channels running
  bench.run_samples(3000);
  report(bench, "idle port beside the channels");

  // Core reset with reads in flight
  bench.set_acq_source(any_word);
  bench.set_acq_valid_chance(1.0);
  bench.run_cycles(bench.random(50, 200));
  bench.run_until([&]() { return bench.acq_outstanding() > 0; }, 1000, "an acquisition read in flight");
  bench.core_reset(static_cast<int>(bench.random(3, 12)));
  bench.set_acq_source(nullptr);
  bench.run_cycles(30000);
  report(bench, "idle port after the core reset");

  // Code kept through the reset
  bench.set_acq_source(any_word);
  bench.set_acq_valid_chance(0.5);
  run_reads(bench, 2000, 100000, "acquisition reads after the reset");
  report(bench, "reads after the core reset");

  // Restart two channels from the kept code, with reads running
  bench.set_acq_source(clear_of_host);
  const uint64_t restart_dumps = bench.dumps_checked();
  start_channels(bench, {4, 8}, false);
  for (int slot : {4, 8}) bench.wait_model_dump(slot, 100000);
  bench.run_samples(6000);
  if (bench.dumps_checked() < restart_dumps + 2) bench.fail("test setup: no dumps after the restart");
  bench.set_acq_source(nullptr);
  bench.acq_wait_idle(20000);
  report(bench, "reads beside the restarted channels");
}

}  // namespace engine_tb
