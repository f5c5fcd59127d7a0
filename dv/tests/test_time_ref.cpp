// PPS and event marks at the ADC port

#include <algorithm>
#include <cstdint>
#include <map>
#include <vector>

#include "cg_model_rec.h"
#include "rec_check.h"
#include "regmap.h"
#include "tests.h"

namespace tb {

namespace {

constexpr uint64_t kRingBase = 0x03'0000'0000ull;
constexpr int64_t kLatency = static_cast<int64_t>(cg::kPortLatency);
constexpr int64_t kTick = static_cast<int64_t>(Harness::kTicksPerCycle);
constexpr int64_t kResetCycles = 100;  // ADC reset length around the marks

// Harness cycles count the edge that samples a signal, one after the cycle
// in which it changed, so every cycle here is taken back by one.
struct PortTimes {
  struct Strobe {
    int64_t cycle;  // S(n)
    int64_t tick;   // T(n) in 1/8 cycle
    bool timed;     // the ADC ran at 10:1 since the last reset
  };
  std::map<uint64_t, Strobe> strobes;
  uint64_t timed_from = 0;  // harness cycle of the first strobe known to be timed
  int64_t checked = 0;
  int64_t failed = 0;

  int64_t reference(uint64_t n) const { return strobes.at(n).cycle - kLatency; }
};

void watch_port(Harness &h, PortTimes &times) {
  h.set_port_tap([&h, &times](const Harness::PortSample &s) {
    const auto tick = static_cast<int64_t>(s.adc.tick);
    const bool timed = s.cycle >= times.timed_from;
    times.strobes[s.index] = PortTimes::Strobe{static_cast<int64_t>(s.cycle) - 1, tick, timed};
    if (!timed) return;

    // Simulation rule: R(n) <= T(n) < R(n) + 1
    const int64_t r = times.reference(s.index) * kTick;
    ++times.checked;
    if (tick >= r && tick < r + kTick) return;
    if (++times.failed <= 5) {
      h.error("sample %llu: ADC edge at %.3f, R(n) = %lld", static_cast<unsigned long long>(s.index),
              static_cast<double>(tick) / kTick, static_cast<long long>(r / kTick));
    }
  });
}

// Forget strobes before a core reset, once the model has taken them
void restart_port(Harness &h, PortTimes &times) {
  h.sync_model();
  times.strobes.clear();
}

// Raise an input for a few cycles; its mark cycle is the current one
int64_t pulse_event(Harness &h, int input) {
  const auto cycle = static_cast<int64_t>(h.cycle());
  h.set_event_in(h.event_in() | (1u << input));
  h.run_cycles(3);
  h.set_event_in(h.event_in() & ~(1u << input));
  return cycle;
}

void read_stamp(Harness &h, int input) {
  h.read(reg::kEventSampleLo[input]);
  h.read(reg::kEventSampleHi[input]);
  h.read(reg::kEventInfo[input]);
}

// Check the published marks against the ADC-port times of their samples
void judge_marks(Harness &h, const PortTimes &times, size_t &judged, int64_t &valid, int64_t &invalid) {
  h.sync_model();
  auto &marks = h.model().rec().marks();
  for (; judged < marks.size(); ++judged) {
    const cg::MarkSeen &mark = marks[judged];
    const int64_t c = static_cast<int64_t>(mark.cycle) - 1;
    const cg::EventStamp &s = mark.stamp;
    if (!s.valid) {
      ++invalid;
      continue;
    }
    ++valid;
    const auto found = times.strobes.find(s.sample);
    if (found == times.strobes.end() || !found->second.timed) continue;

    // The stamp names the last sample with R(n) <= c, and p = c - R(n)
    const int64_t r = times.reference(s.sample);
    h.check(c - static_cast<int64_t>(s.cycle) == r, "mark in cycle %lld stamped (%llu, %u), R(n) = %lld",
            static_cast<long long>(c), static_cast<unsigned long long>(s.sample), s.cycle, static_cast<long long>(r));
    const auto next = times.strobes.find(s.sample + 1);
    if (next != times.strobes.end()) {
      h.check(times.reference(s.sample + 1) > c, "mark in cycle %lld stamped %llu, R(n + 1) = %lld",
              static_cast<long long>(c), static_cast<unsigned long long>(s.sample),
              static_cast<long long>(times.reference(s.sample + 1)));
    }

    // Within one cycle of the sample at the port
    const int64_t t = found->second.tick;
    const int64_t at = (c - static_cast<int64_t>(s.cycle)) * kTick;
    h.check(t >= at - kTick && t < at + kTick, "mark in cycle %lld: sample %llu at the port at %.3f",
            static_cast<long long>(c), static_cast<unsigned long long>(s.sample), static_cast<double>(t) / kTick);
  }
}

// Take the pulses the model started, and check each one of an unbroken run
// against the reference time of its sample
void collect_pulses(Harness &h, const PortTimes &times, std::vector<cg::PpsPulse> &pulses) {
  h.sync_model();
  auto &started = h.model().rec().pulses();
  for (; !started.empty(); started.pop_front()) {
    const cg::PpsPulse &pulse = started.front();
    pulses.push_back(pulse);
    const auto found = times.strobes.find(pulse.sample);
    if (found == times.strobes.end() || !found->second.timed) continue;
    bool unbroken = true;
    for (uint64_t n = pulse.sample - cg::kPpsLead; n < pulse.sample && unbroken; ++n) {
      const auto a = times.strobes.find(n);
      const auto b = times.strobes.find(n + 1);
      unbroken = a != times.strobes.end() && b != times.strobes.end() && b->second.cycle - a->second.cycle == 10;
    }
    if (!unbroken) continue;

    // Rise in cycle R(n_p) + 1 + phase
    const int64_t rise = static_cast<int64_t>(pulse.rise()) - 1;
    h.check(rise == times.reference(pulse.sample) + 1 + pulse.phase, "pulse of %llu rises in %lld, R(n) = %lld",
            static_cast<unsigned long long>(pulse.sample), static_cast<long long>(rise),
            static_cast<long long>(times.reference(pulse.sample)));
  }
}

// pps_out edges against the pulses the model started
void judge_pulses(Harness &h, const PortTimes &times, std::vector<cg::PpsPulse> &pulses) {
  collect_pulses(h, times, pulses);
  std::vector<std::pair<uint64_t, bool>> expected;
  for (const cg::PpsPulse &pulse : pulses) {
    expected.emplace_back(pulse.rise(), true);
    expected.emplace_back(pulse.rise() + pulse.width, false);
  }
  h.info("%zu PPS pulses started, %zu pps_out edges seen", pulses.size(), h.pps_log().size());
  h.check(h.pps_log() == expected, "%zu pps_out edges, the model gives %zu", h.pps_log().size(), expected.size());
  for (size_t n = 0; n < std::min(expected.size(), h.pps_log().size()); ++n) {
    if (expected[n] == h.pps_log()[n]) continue;
    h.info("edge %zu: pps_out %d in cycle %llu, expected %d in cycle %llu", n, h.pps_log()[n].second,
           static_cast<unsigned long long>(h.pps_log()[n].first), expected[n].second,
           static_cast<unsigned long long>(expected[n].first));
    break;
  }
}

void program_pps(Harness &h, uint64_t next, uint32_t period, uint32_t width, uint32_t phase) {
  h.write(reg::kPpsCtrl, 0);
  h.write(reg::kPpsNextLo, static_cast<uint32_t>(next));
  h.write(reg::kPpsNextHi, static_cast<uint32_t>(next >> 32));
  h.write(reg::kPpsPeriod, period);
  h.write(reg::kPpsWidth, width);
  h.write(reg::kPpsCtrl, 1 | (phase << 4));
}

void start_records(Harness &h, RecordChecker &check) {
  h.axi_timing().max_valid_delay = 0;
  h.axi_timing().ready_prob = 1.0;
  h.check(check.setup_ring(0, kRingBase, 256, 0), "ring 0 setup refused");
  h.write(reg::kEventCtrl, 3);
  h.write(reg::kRecCtrl, reg::kRecCtrlEvent);
}

// Marks at every cycle of two samples, one input after the other
void sweep_marks(Harness &h, RecordChecker &check) {
  for (int offset = 0; offset < 24; ++offset) {
    h.run_cycles(7 + static_cast<uint64_t>(offset));
    pulse_event(h, offset % 2);
    if (offset % 6 == 5) {
      h.run_cycles(kLatency + 10);
      read_stamp(h, 0);
      read_stamp(h, 1);
      check.poll();
      check.consume(0);
    }
  }
}

}  // namespace

// Reset each domain alone at several phases and FIFO fills, then stamp marks
// and place pulses against the samples at the ADC port
void test_time_ref_resets(Harness &h) {
  PortTimes times;
  watch_port(h, times);
  RecordChecker check(h);
  start_records(h, check);
  size_t judged = 0;
  int64_t valid = 0;
  int64_t invalid = 0;
  std::vector<cg::PpsPulse> pulses;
  h.write(reg::kIrqStatus, 0x7FFFF);

  for (int round = 0; round < 12; ++round) {
    // Raise the FIFO fill by up to three samples
    const int extra = round % 4;
    if (extra > 0) {
      times.timed_from = UINT64_MAX;
      h.set_adc_ratio(9);
      const uint64_t edges = h.adc_cycles();
      h.run_until([&] { return h.adc_cycles() >= edges + 10 * static_cast<uint64_t>(extra); }, 2000,
                  "ADC cycles at 9:1");
      h.set_adc_ratio(10);
      h.run_samples(20);
    }

    // Reset one domain, released at one of ten phases of the ADC clock
    const bool core = round % 3 == 2;
    h.run_cycles(static_cast<uint64_t>(round % 10));
    h.info("round %d: %s reset, FIFO fill raised by %d, release phase %d", round, core ? "core" : "ADC", extra,
           round % 10);
    if (core) {
      collect_pulses(h, times, pulses);
      restart_port(h, times);
      check.drain(50'000);
      h.set_core_reset(true);
      check.core_reset();
      h.run_cycles(40 + static_cast<uint64_t>(round));
      times.timed_from = h.cycle();
      h.set_core_reset(false);
      h.run_cycles(3);
      start_records(h, check);

      // Marks soon after the release may come before R(0)
      pulse_event(h, 0);
    } else {
      h.set_adc_reset(true);
      h.run_cycles(30 + static_cast<uint64_t>(round));
      times.timed_from = h.cycle();
      h.set_adc_reset(false);
    }
    h.run_until([&] { return h.strobe_seen(); }, 2000, "strobes after the reset");
    h.run_samples(12);

    // Marks at known samples, and one pulse per round
    const uint32_t phase = static_cast<uint32_t>(round * 3 % 10);
    program_pps(h, h.sample() + 40, 0, 4, phase);
    sweep_marks(h, check);
    h.run_samples(30);
    judge_marks(h, times, judged, valid, invalid);
    h.write(reg::kIrqStatus, 0x7FFFF);
  }

  judge_pulses(h, times, pulses);
  check.drain(100'000);
  h.info("%lld strobes checked at the ADC port, %lld valid and %lld invalid marks",
         static_cast<long long>(times.checked), static_cast<long long>(valid), static_cast<long long>(invalid));
  h.check(times.checked > 1000, "only %lld strobes timed", static_cast<long long>(times.checked));
  h.check(valid > 200, "only %lld valid marks", static_cast<long long>(valid));
  h.set_port_tap(nullptr);
}

// Marks and a pulse around the assertion of an ADC reset
void test_time_ref_adc_window(Harness &h) {
  PortTimes times;
  watch_port(h, times);
  RecordChecker check(h);
  start_records(h, check);
  size_t judged = 0;
  int64_t valid = 0;
  int64_t invalid = 0;

  // Mark cycle minus the cycle of the assertion, for input 0 and input 1
  const std::vector<std::pair<int64_t, int64_t>> offsets = {
      {1, 0},           {-1, 5},          {-kLatency - 1, -kLatency}, {-kLatency + 1, -kLatency + 5},
      {-kLatency - 5, -2}, {-kLatency + 9, 12}, {-20, 40},              {-kLatency + 20, 80},
      {100, 120},       {140, 160},
  };
  int64_t early_invalid = 0;
  int64_t inside_valid = 0;
  int pulses_invalid = 0;
  for (size_t round = 0; round < offsets.size(); ++round) {
    h.run_samples(40 + round);
    const uint64_t index_before = h.sample();
    const int64_t first = std::min(offsets[round].first, offsets[round].second);
    const int64_t lead = std::max<int64_t>(0, -first);

    // A pulse whose sample falls in the reset on every second round
    if (round % 2 == 1) program_pps(h, h.sample() + 12, 0, 3, 0);

    // Raise each input at its offset from the assertion, for two cycles
    const auto now = static_cast<int64_t>(h.cycle());
    const int64_t assert_cycle = now + lead + 4;
    const int64_t rise[2] = {assert_cycle + offsets[round].first, assert_cycle + offsets[round].second};
    const int64_t release = assert_cycle + kResetCycles;
    for (int64_t k = now; k <= std::max({release, rise[0], rise[1]}) + 2; ++k) {
      if (k == assert_cycle) h.set_adc_reset(true);
      if (k == release) h.set_adc_reset(false);
      uint32_t bits = 0;
      for (int input = 0; input < 2; ++input) bits |= (k >= rise[input] && k < rise[input] + 2) ? 1u << input : 0u;
      h.set_event_in(bits);
      h.step();
    }
    h.run_until([&] { return h.sample() > index_before + 20; }, 4000, "strobes after the ADC reset");
    h.run_samples(20);
    read_stamp(h, 0);
    read_stamp(h, 1);
    if (h.read(reg::kPpsStatus) & reg::kPpsStatusInvalid) ++pulses_invalid;
    h.read(reg::kPpsInvalidLo);
    h.read(reg::kPpsInvalidHi);
    h.write(reg::kPpsStatus, reg::kPpsStatusInvalid | reg::kPpsStatusSkipped);

    // Compare the flags with the rules that hold whatever the phase
    h.sync_model();
    auto &marks = h.model().rec().marks();
    for (size_t k = judged; k < marks.size(); ++k) {
      const int64_t offset = static_cast<int64_t>(marks[k].cycle) - 1 - assert_cycle;
      h.info("round %zu: input %d marked %lld cycles from the assertion, stamp (%llu, %u) %s", round,
             marks[k].input, static_cast<long long>(offset), static_cast<unsigned long long>(marks[k].stamp.sample),
             marks[k].stamp.cycle, marks[k].stamp.valid ? "valid" : "invalid");
      if (offset < -kLatency && !marks[k].stamp.valid) ++early_invalid;
      if (offset >= 0 && offset < kResetCycles && marks[k].stamp.valid) ++inside_valid;
    }
    judge_marks(h, times, judged, valid, invalid);
    check.poll();
    check.consume(0);
  }

  std::vector<cg::PpsPulse> pulses;
  judge_pulses(h, times, pulses);
  check.drain(100'000);
  h.check(early_invalid == 0, "%lld marks more than L cycles before the reset flagged invalid",
          static_cast<long long>(early_invalid));
  h.check(inside_valid == 0, "%lld marks inside the ADC reset flagged valid", static_cast<long long>(inside_valid));
  h.info("%lld valid and %lld invalid marks around ADC resets, %d pulses flagged invalid",
         static_cast<long long>(valid), static_cast<long long>(invalid), pulses_invalid);
  h.check(pulses_invalid > 0, "no pulse across an ADC reset flagged invalid");
  h.set_port_tap(nullptr);
}

// PPS_NEXT inside the lead skips the pulse and advances, from the reset
// value and while running
void test_time_ref_pps_lead(Harness &h) {
  PortTimes times;
  watch_port(h, times);
  h.axi_timing().max_valid_delay = 0;
  h.axi_timing().ready_prob = 1.0;

  // Reset value 0 with a period: every strobe skips until PPS_NEXT is ahead
  h.write(reg::kPpsPeriod, 300);
  h.write(reg::kPpsWidth, 2);
  h.write(reg::kPpsCtrl, 1);
  const uint64_t from = h.sample();
  h.run_until([&] { return h.pps_log().size() >= 2; }, 40'000, "the first pulse after PPS_NEXT = 0");
  h.check(h.read(reg::kPpsStatus) & reg::kPpsStatusSkipped, "no skip flag for PPS_NEXT = 0");
  h.read(reg::kPpsNextLo);
  h.info("first pulse %llu samples after enabling", static_cast<unsigned long long>(h.sample() - from));
  h.write(reg::kPpsCtrl, 0);
  h.write(reg::kPpsStatus, reg::kPpsStatusSkipped);

  // Single pulses written just inside and just outside the lead
  int skipped = 0;
  int sent = 0;
  for (uint64_t ahead = 2; ahead <= 14; ++ahead) {
    h.run_cycles(h.rng()() % 10);
    const size_t edges = h.pps_log().size();
    const uint64_t next = h.sample() + ahead;
    program_pps(h, next, 0, 2, static_cast<uint32_t>(ahead % 10));
    h.run_samples(20);
    const uint32_t status = h.read(reg::kPpsStatus);
    const uint32_t ctrl = h.read(reg::kPpsCtrl);
    h.read(reg::kPpsNextLo);
    const bool pulsed = h.pps_log().size() > edges;
    h.info("PPS_NEXT %llu samples ahead: %s, PPS_STATUS %u", static_cast<unsigned long long>(ahead),
           pulsed ? "pulse" : "skipped", status);
    h.check(pulsed != ((status & reg::kPpsStatusSkipped) != 0), "PPS_NEXT %llu ahead: neither one pulse nor a skip",
            static_cast<unsigned long long>(ahead));
    h.check((ctrl & 1) == 0, "PPS_NEXT %llu ahead: enable still set", static_cast<unsigned long long>(ahead));
    skipped += !pulsed;
    sent += pulsed;
    h.write(reg::kPpsStatus, reg::kPpsStatusSkipped);
  }

  // A running train moved inside the lead keeps its period
  program_pps(h, h.sample() + 50, 100, 3, 5);
  h.run_samples(120);
  h.write(reg::kPpsNextLo, static_cast<uint32_t>(h.sample() + 3));
  h.run_samples(250);
  h.read(reg::kPpsStatus);
  h.read(reg::kPpsNextLo);
  h.write(reg::kPpsCtrl, 0);
  h.run_samples(20);

  std::vector<cg::PpsPulse> pulses;
  judge_pulses(h, times, pulses);
  h.info("%d single pulses sent and %d skipped", sent, skipped);
  h.check(skipped > 0 && sent > 0, "the lead was not crossed: %d sent, %d skipped", sent, skipped);
  h.set_port_tap(nullptr);
}

}  // namespace tb
