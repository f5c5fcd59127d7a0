// Tracking-loop processor tests

#include <algorithm>
#include <array>
#include <cmath>
#include <vector>

#include "stimulus.h"

namespace tlp_tb {

namespace {

constexpr uint64_t kMaxInterval = 64;
constexpr uint64_t kMaxLatency = 256;

// Channels in the order the dump arbiter takes one dump from each engine
std::vector<int> arbiter_order() {
  std::vector<int> order;
  for (int s = 0; s < cg::kNumSlots; ++s) {
    for (int e = 0; e < cg::kNumEngines; ++e) order.push_back(e * cg::kNumSlots + s);
  }
  return order;
}

std::vector<uint32_t> all_coef_addresses() {
  std::vector<uint32_t> addrs;
  for (int ch = 0; ch < cg::kNumChannels; ++ch) {
    for (int bank = 0; bank < cg::kCoefBanks; ++bank) {
      for (int set = 0; set < cg::kCoefSets; ++set) {
        for (int k = 0; k < cg::kCoefWords; ++k) addrs.push_back(cg::TlpModel::address(ch, bank, set, k));
      }
    }
  }
  return addrs;
}

void read_all(Bench &bench, const std::vector<uint32_t> &addrs) {
  uint32_t data = 0;
  for (uint32_t addr : addrs) bench.read(addr, data);
}

// Keep a few dumps queued so that channels interleave
void throttle(Bench &bench, size_t depth) {
  while (bench.pending() >= depth) bench.tick();
}

// Loop context of one channel in the closed-loop tests
struct Channel {
  int number = 0;
  Signal signal;
  uint8_t mode = 0;
  bool bank = false;
  int32_t carr = 0;
  uint32_t code = 0;
  int dumps = 0;
  bool started = false;
};

void handoff(std::mt19937_64 &rng, Channel &c) {
  std::uniform_real_distribution<double> u(-1, 1);
  c.signal.amplitude = std::ldexp(1.0, 12 + static_cast<int>(rng() % 13));
  c.signal.phase = u(rng) * 0.5;
  c.signal.frequency = u(rng) * 0.02;
  c.signal.code = u(rng) * 0.2;
  c.signal.code_rate = u(rng) * 0.002;
  c.signal.noise = c.signal.amplitude * 0.01;
  c.carr = static_cast<int32_t>(u(rng) * (1 << 27));
  c.code = 2800000000u + static_cast<uint32_t>(rng() % 1000000);
}

cg::DumpRecord loop_dump(Bench &bench, Channel &c, bool restart) {
  cg::DumpRecord d = random_dump(bench.rng(), c.number, c.mode, c.bank, restart);
  d.acc = signal_taps(bench.rng(), c.signal);
  d.carr_freq = c.carr;
  d.code_freq = c.code;
  return d;
}

// Feed the loop words back as the engine would at the apply sample
void apply(Channel &c, const cg::TlpResult &r) {
  if (!r.closed_loop) return;
  c.carr = r.carr_freq;
  c.code = r.code_freq;
}

}  // namespace

// Coefficient registers: every word of every channel, then the holes
void test_coef_regs(Bench &bench) {
  const std::vector<uint32_t> addrs = all_coef_addresses();
  bench.progress("writing %zu coefficient words", addrs.size());
  for (uint32_t addr : addrs) bench.write(addr, static_cast<uint32_t>(bench.random()));

  bench.progress("reading them back in random order");
  std::vector<uint32_t> shuffled = addrs;
  std::shuffle(shuffled.begin(), shuffled.end(), bench.rng());
  read_all(bench, shuffled);

  bench.progress("writing and reading back one word at a time");
  uint32_t data = 0;
  for (int n = 0; n < 300; ++n) {
    const uint32_t addr = addrs[bench.random() % addrs.size()];
    bench.write(addr, static_cast<uint32_t>(bench.random()));
    bench.read(addr, data);
  }

  bench.progress("accessing slots 10 to 15 of every engine");
  for (int e = 0; e < cg::kNumEngines; ++e) {
    for (int s = cg::kNumSlots; s < 16; ++s) {
      const uint32_t base = cg::kCoefBase + 0x1000 * e + 0x100 * s;
      for (uint32_t offset : {0x00u, 0x1Cu, 0x40u, 0x7Cu, static_cast<uint32_t>(bench.random() % 32) * 4}) {
        if (bench.write(base + offset, static_cast<uint32_t>(bench.random()))) {
          bench.error("write to 0x%05x answered without error", base + offset);
        }
        if (bench.read(base + offset, data)) bench.error("read of 0x%05x answered without error", base + offset);
      }
    }
  }

  bench.progress("accessing COEF_STATUS and offsets 0x84 to 0xFC of valid slots");
  for (int ch : {0, 9, 10, 19, 20, 29, 30, 39, static_cast<int>(bench.random() % 40)}) {
    const uint32_t base = cg::TlpModel::address(ch, 0, 0, 0);
    if (!bench.write(base + Bench::kCoefStatus, static_cast<uint32_t>(bench.random()))) {
      bench.error("write to COEF_STATUS of channel %d answered with error", ch);
    }
    if (!bench.read(base + Bench::kCoefStatus, data)) bench.error("read of COEF_STATUS of channel %d failed", ch);
    for (uint32_t offset = 0x84; offset < 0x100; offset += 4) {
      if (bench.write(base + offset, static_cast<uint32_t>(bench.random()))) {
        bench.error("write to 0x%05x answered without error", base + offset);
      }
      if (bench.read(base + offset, data)) bench.error("read of 0x%05x answered without error", base + offset);
    }
  }

  bench.progress("checking that the refused writes changed nothing");
  read_all(bench, addrs);
}

// One channel through every mode, set and bank
void test_modes_single(Bench &bench) {
  const int ch = 17;
  write_channel_coefs(bench, ch, CoefRange::kLoop);
  bench.gap_probability = 0.3;
  bench.ready_probability = 0.7;

  int combos = 0;
  int dumps = 0;
  for (int code = 0; code < 4; ++code) {
    for (int combine = 0; combine < 2; ++combine) {
      for (int carrier = 0; carrier < 3; ++carrier) {
        for (int assist = 0; assist < 2; ++assist) {
          for (int set = 0; set < 2; ++set) {
            for (int bank = 0; bank < 2; ++bank) {
              const bool closed = bench.random() % 4 != 0;
              const uint8_t mode = cg::tlp_mode(static_cast<uint8_t>(code), combine, static_cast<uint8_t>(carrier),
                                                assist, set, closed);
              for (int j = 0; j < 4; ++j) {
                const bool restart = j == 0 || bench.random() % 8 == 0;
                cg::DumpRecord d = random_dump(bench.rng(), ch, mode, bank, restart);
                d.acc = random_taps(bench.rng(), static_cast<Magnitude>((dumps + j) % kMagnitudes));
                bench.send(d);
              }
              dumps += 4;
              ++combos;
            }
          }
        }
      }
      bench.wait_until([&] { return bench.pending() == 0; }, "the mode group to finish");
      bench.progress("%d of 192 mode combinations, %lu results checked", combos,
                     static_cast<unsigned long>(bench.results_checked()));
    }
  }
  bench.drain();
}

// Every channel state against modes that the acquiring states override
void test_mode_by_state(Bench &bench) {
  const int ch = 23;
  write_channel_coefs(bench, ch, CoefRange::kLoop);
  bench.gap_probability = 0.2;
  bench.ready_probability = 0.8;

  int dumps = 0;
  for (uint8_t state = 0; state < 16; ++state) {
    for (int n = 0; n < 12; ++n) {
      const uint8_t mode = static_cast<uint8_t>(random_mode(bench.rng()) | (n % 2 ? cg::kModeTrackSet : 0));
      cg::DumpRecord d = random_dump(bench.rng(), ch, mode, (n / 2) % 2 != 0, n == 0);
      d.state = state;
      d.overlay_bit = (n / 4) % 2 != 0;
      d.acc = random_taps(bench.rng(), static_cast<Magnitude>(n % kMagnitudes));
      bench.send(d);
      ++dumps;
    }
    bench.wait_until([&] { return bench.pending() == 0; }, "the state group to finish");
    bench.progress("state %u done, %d dumps, %lu results checked", state, dumps,
                   static_cast<unsigned long>(bench.results_checked()));
  }
  bench.drain();
}

// All channels dumping on one sample
void test_stream_40(Bench &bench) {
  const std::vector<int> order = arbiter_order();
  bench.progress("writing coefficients of 40 channels");
  for (int ch = 0; ch < cg::kNumChannels; ++ch) write_channel_coefs(bench, ch, CoefRange::kLoop);

  std::vector<Channel> channels(cg::kNumChannels);
  for (int ch = 0; ch < cg::kNumChannels; ++ch) {
    Channel &c = channels[ch];
    c.number = ch;
    handoff(bench.rng(), c);
    c.mode = random_mode(bench.rng()) | cg::kModeClosedLoop;
    c.bank = bench.random() & 1;
  }
  auto burst = [&](bool restart) {
    for (int ch : order) apply(channels[ch], bench.send(loop_dump(bench, channels[ch], restart)));
  };

  // Measure with every result taken at once
  bench.gap_probability = 0;
  bench.ready_probability = 1;
  bench.clear_stats();
  burst(true);
  bench.drain();
  check_budget(bench, "40 restart dumps back to back", kMaxInterval, kMaxLatency);

  // Backpressure
  bench.progress("three bursts with result backpressure");
  bench.clear_stats();
  bench.ready_probability = 0.4;
  for (int n = 0; n < 3; ++n) burst(false);
  bench.drain();
  bench.progress("%lu results under backpressure, %lu in flight at most",
                 static_cast<unsigned long>(bench.stats().results),
                 static_cast<unsigned long>(bench.stats().max_in_flight));

  // Hold the results back and let them go
  bench.progress("holding result_ready low for 3000 cycles");
  bench.clear_stats();
  bench.ready_probability = 0;
  burst(false);
  bench.run(3000);
  bench.progress("%lu dumps accepted while no result was taken", static_cast<unsigned long>(bench.stats().accepted));
  bench.ready_probability = 1;
  bench.drain();

  // Measure again over two bursts in a row
  bench.clear_stats();
  burst(false);
  burst(false);
  bench.drain();
  check_budget(bench, "80 dumps back to back", kMaxInterval, kMaxLatency);
}

// Loop state carried across long interleaved sequences
void test_loop_state(Bench &bench) {
  const std::array<int, 8> numbers = {3, 8, 12, 19, 25, 31, 36, 39};
  std::vector<Channel> channels;
  for (int ch : numbers) {
    write_channel_coefs(bench, ch, CoefRange::kLoop);
    Channel c;
    c.number = ch;
    handoff(bench.rng(), c);
    c.mode = random_mode(bench.rng()) | cg::kModeClosedLoop;
    c.bank = bench.random() & 1;
    channels.push_back(c);
  }
  bench.gap_probability = 0.3;
  bench.ready_probability = 0.6;

  const int total = 4000;
  int restarts = 0;
  int bank_switches = 0;
  for (int n = 0; n < total; ++n) {
    throttle(bench, 6);
    Channel &c = channels[bench.random() % channels.size()];

    // Restart now and then, as a handoff would
    bool restart = !c.started;
    if (c.started && bench.random() % 40 == 0) {
      handoff(bench.rng(), c);
      restart = true;
      ++restarts;
    }
    c.started = true;

    // Change the mode every so often; open-loop dumps still move the state
    if (++c.dumps % 25 == 0) c.mode = random_mode(bench.rng());

    // Rewrite the idle bank and switch to it
    if (c.dumps % 60 == 0 && !bench.bank_in_use(c.number, !c.bank)) {
      write_bank(bench, c.number, !c.bank, CoefRange::kLoop);
      c.bank = !c.bank;
      ++bank_switches;
    }

    apply(c, bench.send(loop_dump(bench, c, restart)));
    if ((n + 1) % 500 == 0) {
      bench.progress("%d of %d dumps sent, %lu results checked, %d restarts, %d bank switches", n + 1, total,
                     static_cast<unsigned long>(bench.results_checked()), restarts, bank_switches);
    }
  }
  bench.drain();
}

// Random modes, coefficients, dumps and backpressure
void test_random_mix(Bench &bench) {
  bench.progress("writing full-range coefficients of 40 channels");
  for (int ch = 0; ch < cg::kNumChannels; ++ch) write_channel_coefs(bench, ch, CoefRange::kFull);

  std::array<bool, cg::kNumChannels> started{};
  std::array<bool, cg::kNumChannels> bank{};
  const double ready_levels[] = {1, 0.8, 0.5, 0.15};
  const double gap_levels[] = {0, 0.3, 0.7};
  const int total = 12000;
  uint32_t data = 0;
  for (int n = 0; n < total; ++n) {
    if (n % 1000 == 0) {
      bench.ready_probability = ready_levels[bench.random() % 4];
      bench.gap_probability = gap_levels[bench.random() % 3];
      bench.progress("%d of %d dumps sent, %lu results checked, ready %.2f, gaps %.1f", n, total,
                     static_cast<unsigned long>(bench.results_checked()), bench.ready_probability,
                     bench.gap_probability);
    }
    throttle(bench, 8);

    // Prefer a few channels now and then so that dumps wait on their channel
    const int ch = static_cast<int>(bench.random() % 4 == 0 ? bench.random() % 3 : bench.random() % 40);
    if (bench.random() % 16 == 0) bank[ch] = !bank[ch];
    const bool restart = !started[ch] || bench.random() % 12 == 0;
    started[ch] = true;
    bench.send(random_dump(bench.rng(), ch, random_mode(bench.rng()), bank[ch], restart));

    // Rewrite a bank that no dump in flight reads
    if (n % 250 == 125) {
      const int target = static_cast<int>(bench.random() % 40);
      const int b = static_cast<int>(bench.random() % 2);
      if (!bench.bank_in_use(target, b)) write_bank(bench, target, b, CoefRange::kFull);
    }

    // Read a coefficient under traffic
    if (n % 20 == 7) {
      const int k = static_cast<int>(bench.random() % (cg::kCoefWords - 1));
      bench.read(cg::TlpModel::address(ch, bench.random() % 2, bench.random() % 2, k), data);
    }
  }
  bench.drain();
}

// Dumps of one channel with no gap between them
void test_back_to_back(Bench &bench) {
  std::vector<Channel> channels;
  for (int ch : {5, 6, 7}) {
    write_channel_coefs(bench, ch, CoefRange::kLoop);
    Channel c;
    c.number = ch;
    handoff(bench.rng(), c);
    c.mode = cg::tlp_mode(cg::kCodeDot, false, cg::kCarrierPll, true, true, true);
    channels.push_back(c);
  }
  bench.spacing = false;
  bench.gap_probability = 0;
  bench.ready_probability = 1;

  bench.progress("100 dumps of channel 5 back to back");
  for (int n = 0; n < 100; ++n) apply(channels[0], bench.send(loop_dump(bench, channels[0], n == 0)));
  bench.drain();

  bench.progress("channels 6 and 7 alternating");
  for (int n = 0; n < 200; ++n) {
    Channel &c = channels[1 + n % 2];
    apply(c, bench.send(loop_dump(bench, c, n < 2)));
  }
  bench.drain();

  bench.progress("three channels at random with backpressure");
  bench.ready_probability = 0.5;
  for (int n = 0; n < 300; ++n) {
    throttle(bench, 6);
    Channel &c = channels[bench.random() % 3];
    if (n % 50 == 0) c.mode = random_mode(bench.rng());
    const bool restart = bench.random() % 20 == 0;
    if (restart) handoff(bench.rng(), c);
    apply(c, bench.send(loop_dump(bench, c, restart)));
  }
  bench.drain();
}

// Reset under traffic, then a dump and an access in the first cycle after it
void test_reset_traffic(Bench &bench) {
  const std::array<int, 6> numbers = {0, 11, 22, 33, 4, 39};
  for (int ch : numbers) write_channel_coefs(bench, ch, CoefRange::kLoop);
  bench.check_reset_ports = true;
  bench.gap_probability = 0.2;
  bench.ready_probability = 0.5;

  for (int round = 0; round < 4; ++round) {
    // Traffic with every channel started by a restart, since the loop
    // state is defined only after one
    std::array<bool, cg::kNumChannels> started{};
    auto send_random = [&](int ch) {
      const bool restart = !started[ch] || bench.random() % 10 == 0;
      started[ch] = true;
      bench.send(random_dump(bench.rng(), ch, random_mode(bench.rng()), bench.random() & 1, restart));
    };
    for (int n = 0; n < 60; ++n) {
      throttle(bench, 6);
      send_random(numbers[bench.random() % numbers.size()]);
    }

    // Reset in mid-traffic, once with an access under way
    const uint64_t delay = 20 + bench.random() % 200;
    bench.progress("round %d: reset %lu cycles into the traffic", round, static_cast<unsigned long>(delay));
    bench.reset_at(delay, 4 + static_cast<int>(bench.random() % 8));
    const uint32_t victim = cg::TlpModel::address(numbers[1], 1, 0, 3);
    bool access_started = false;
    while (!bench.in_reset()) {
      if (round % 2 == 1 && !access_started) {
        bench.start_access(true, victim, 0x00050123);
        access_started = true;
      }
      if (bench.pending() < 6) send_random(numbers[bench.random() % numbers.size()]);
      bench.tick();
    }

    // Queue a restart dump and a write for the first cycle after the reset
    started = {};
    if (access_started) {
      uint32_t unused = 0;
      bench.wait_access(unused);
    }
    send_random(numbers[0]);
    bench.start_access(true, victim, 0x000A7FFF);
    uint32_t data = 0;
    bench.wait_access(data);
    bench.read(victim, data);
    bench.progress("round %d: first dump and write after the reset done", round);

    for (int n = 0; n < 60; ++n) {
      throttle(bench, 6);
      send_random(numbers[bench.random() % numbers.size()]);
    }
    bench.drain();
  }
}

// Busy banks: held by the channel, held by a dump in flight, and the bank
// left by the last of 40 dumps on one sample
void test_bank_busy(Bench &bench) {
  const int ch = 13;
  const uint32_t status = cg::TlpModel::address(ch, 0, 0, 0) + Bench::kCoefStatus;
  uint32_t data = 0;
  auto expect = [&](bool ok, const char *what) {
    if (!ok) bench.error("%s", what);
  };

  for (int n = 0; n < cg::kNumChannels; ++n) write_channel_coefs(bench, n, CoefRange::kLoop);

  bench.progress("bank 0 of channel %d held by the channel", ch);
  bench.hold[ch][0] = true;
  expect(!bench.write(cg::TlpModel::address(ch, 0, 0, 2), 0x00030123), "write to a held bank accepted");
  expect(!bench.write(cg::TlpModel::address(ch, 0, 1, 7), 0), "write to the reserved word of a held bank accepted");
  expect(bench.read(cg::TlpModel::address(ch, 0, 1, 4), data), "read of a held bank refused");
  expect(bench.write(cg::TlpModel::address(ch, 1, 0, 2), 0x00030123), "write to the free bank refused");
  expect(bench.read(status, data) && data == 1, "COEF_STATUS does not show bank 0 alone");
  bench.hold[ch][0] = false;
  expect(bench.write(cg::TlpModel::address(ch, 0, 0, 2), 0x00040321), "write after the hold refused");
  expect(bench.read(status, data) && data == 0, "COEF_STATUS not clear after the hold");

  bench.progress("bank 1 of channel %d held by a dump whose result waits", ch);
  bench.ready_probability = 0;
  bench.send(random_dump(bench.rng(), ch, random_mode(bench.rng()), true, true));
  bench.wait_until([&] { return bench.bank_busy(ch, 1); }, "the dump to be offered");
  bench.run(400);
  expect(!bench.write(cg::TlpModel::address(ch, 1, 1, 5), 0x00020001), "write to a bank in flight accepted");
  expect(bench.write(cg::TlpModel::address(ch, 0, 1, 5), 0x00020001), "write to the other bank refused");
  expect(bench.read(status, data) && data == 2, "COEF_STATUS does not show bank 1 alone");
  bench.ready_probability = 1;
  bench.drain();
  expect(bench.read(status, data) && data == 0, "COEF_STATUS not clear after the result");
  expect(bench.write(cg::TlpModel::address(ch, 1, 1, 5), 0x00020001), "write after the result refused");

  bench.progress("40 dumps on bank 0, rewriting bank 0 of the last channel until it frees");
  const std::vector<int> order = arbiter_order();
  for (int n : order) bench.send(random_dump(bench.rng(), n, random_mode(bench.rng()), false, true));
  const int last = order.back();
  bench.wait_until([&] { return bench.bank_busy(last, 0); }, "the last dump to be offered");
  const uint64_t start = bench.cycle();
  int refused = 0;
  while (!bench.write(cg::TlpModel::address(last, 0, 0, 1), 0x00010007)) {
    ++refused;
    if (bench.cycle() - start > 20000) {
      bench.error("bank 0 of channel %d still busy after 20,000 cycles", last);
      break;
    }
  }
  expect(refused > 0, "no write was refused while the last dump was in flight");
  expect(!bench.bank_in_use(last, 0), "write accepted while the last dump was unfinished");
  bench.progress("%d writes refused over %lu cycles", refused, static_cast<unsigned long>(bench.cycle() - start));
  bench.drain();
}

namespace {

const Register registered[] = {
    Register({"coef_regs", 101, 400000, 1, test_coef_regs}),
    Register({"modes_single", 202, 3000000, 2, test_modes_single}),
    Register({"stream_40", 303, 1000000, 3, test_stream_40}),
    Register({"loop_state", 404, 6000000, 4, test_loop_state}),
    Register({"random_mix", 505, 12000000, 5, test_random_mix}),
    Register({"back_to_back", 606, 1500000, 6, test_back_to_back}),
    Register({"reset_traffic", 707, 1000000, 7, test_reset_traffic}),
    Register({"mode_by_state", 808, 2000000, 8, test_mode_by_state}),
    Register({"bank_busy", 909, 400000, 9, test_bank_busy}),
};

}  // namespace

}  // namespace tlp_tb
