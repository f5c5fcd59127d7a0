// Sample FIFO overflow and the pacer

#include <algorithm>
#include <cstdint>
#include <vector>

#include "host_ops.h"
#include "regmap.h"
#include "test_util.h"
#include "tests.h"

namespace tb {

namespace {

constexpr int kChannel = 23;
constexpr int kFastRatio = 9;   // core cycles per ADC cycle while the FIFO fills
constexpr int kSlowRatio = 11;  // while the backlog drains
constexpr int kNominalRatio = 10;
constexpr uint64_t kBacklogAdcCycles = 3000;
constexpr uint64_t kDrainAdcCycles = 400;
constexpr uint64_t kStrobeSpacing = 10;
constexpr uint64_t kFifoDepth = 16;
constexpr uint64_t kProbeSlack = 1;     // the probe shows a strobe after the FIFO read
constexpr uint64_t kPointerSlack = 4;   // read pointer crossing into the ADC domain, in strobes
constexpr uint64_t kMaxSkip = 8;        // ADC samples passed over between two strobes
constexpr uint64_t kChainSamples = 3;   // samples read from the FIFO and still in the cleaning chain
constexpr uint8_t kScale = 48;          // finer requantizer, so that the rails tell samples apart
constexpr double kStartChip = 985.5;    // first millisecond boundary about 1,500 samples in

// ADC samples and strobes seen by the taps; each strobe is paired with the
// oldest ADC sample after the previous strobe's whose requantized rails
// equal its own, and the samples passed over are the dropped ones
class StreamMonitor {
 public:
  struct Taken {
    int8_t i;
    int8_t q;
    uint64_t cycle;
    uint64_t strobes;  // strobes seen before the input register took it
  };

  struct Strobe {
    uint64_t index;
    uint64_t cycle;
    int8_t i;
    int8_t q;
    uint64_t taken_end;  // one past the last ADC sample taken before it
    uint64_t k;          // ADC sample it carries
  };

  StreamMonitor(Harness &h, uint8_t scale) : h_(h), scale_(scale) {}
  ~StreamMonitor() {
    h_.set_adc_tap(nullptr);
    h_.set_strobe_tap(nullptr);
  }
  StreamMonitor(const StreamMonitor &) = delete;
  StreamMonitor &operator=(const StreamMonitor &) = delete;

  // Start at 10:1 while every strobe carries the next ADC sample
  void start() {
    h_.set_adc_tap([this](const Harness::AdcSample &s) { on_adc(s); });
    h_.set_strobe_tap([this](const Harness::StrobeSeen &s) { on_strobe(s); });
  }

  const std::vector<Strobe> &strobes() const { return strobes_; }
  bool has(uint64_t k) const { return started_ && k >= base_ && k < end(); }
  const Taken &taken(uint64_t k) const { return taken_[k - base_]; }
  uint64_t end() const { return base_ + taken_.size(); }
  uint64_t dropped() const { return dropped_; }
  uint64_t first_drop() const { return first_drop_; }
  bool lost() const { return lost_; }

  // ADC samples taken and not yet carried by a strobe, dropped ones included
  uint64_t in_flight() const { return strobes_.empty() ? 0 : end() - strobes_.back().k - 1; }

 private:
  void on_adc(const Harness::AdcSample &s) {
    if (!started_) {
      base_ = s.k;
      started_ = true;
    }
    if (s.k != end()) {
      h_.error("ADC sample %llu taken after %llu", static_cast<unsigned long long>(s.k),
               static_cast<unsigned long long>(end() - 1));
      lost_ = true;
      return;
    }
    taken_.push_back(Taken{s.i, s.q, h_.cycle(), static_cast<uint64_t>(strobes_.size())});
  }

  void on_strobe(const Harness::StrobeSeen &s) {
    if (lost_ || !started_) return;

    // The first strobe carries the sample after the one the harness paired last
    if (!aligned_) {
      const uint64_t k = h_.synth_index_of(s.index);
      if (k < base_) return;
      next_k_ = k;
      aligned_ = true;
    }

    if (!strobes_.empty() && s.index != strobes_.back().index + 1) {
      h_.error("strobe %llu follows strobe %llu", static_cast<unsigned long long>(s.index),
               static_cast<unsigned long long>(strobes_.back().index));
    }

    // Oldest matching sample after the previous strobe's
    for (uint64_t k = next_k_; k < end() && k <= next_k_ + kMaxSkip; ++k) {
      const Taken &t = taken(k);
      if (cg::requantize(t.i, scale_) != s.i || cg::requantize(t.q, scale_) != s.q) continue;
      if (k > next_k_ && dropped_ == 0) first_drop_ = next_k_;
      dropped_ += k - next_k_;
      next_k_ = k + 1;
      strobes_.push_back(Strobe{s.index, h_.cycle(), s.i, s.q, end(), k});
      return;
    }
    h_.error("strobe %llu carries (%d, %d), which none of ADC samples %llu to %llu requantizes to",
             static_cast<unsigned long long>(s.index), s.i, s.q, static_cast<unsigned long long>(next_k_),
             static_cast<unsigned long long>(std::min(end(), next_k_ + kMaxSkip + 1) - 1));
    lost_ = true;
  }

  Harness &h_;
  uint8_t scale_;
  bool started_ = false;
  bool aligned_ = false;
  bool lost_ = false;
  uint64_t base_ = 0;
  uint64_t next_k_ = 0;
  uint64_t dropped_ = 0;
  uint64_t first_drop_ = 0;
  std::vector<Taken> taken_;
  std::vector<Strobe> strobes_;
};

// Run a number of ADC cycles at a ratio, calling a step hook every cycle
template <typename Hook>
void run_adc_cycles(Harness &h, uint64_t count, Hook hook) {
  const uint64_t end = h.adc_cycles() + count;
  const uint64_t limit = h.cycle() + count * 20 + 1000;
  while (h.adc_cycles() < end) {
    h.step();
    hook();
    if (h.cycle() > limit) throw TestAbort("ADC clock stopped");
  }
}

// Strobe spacing from the probe: never below ten cycles, and exactly ten
// whenever the next strobe's sample had been in the FIFO for an ADC cycle
// at the previous strobe, that is when the second sample after it had been
// taken
struct SpacingSummary {
  uint64_t pairs = 0;
  uint64_t backed_up = 0;
  uint64_t min_spacing = ~0ull;
  uint64_t max_spacing = 0;
};

SpacingSummary check_spacing(Harness &h, const StreamMonitor &monitor, size_t first, size_t last) {
  SpacingSummary summary;
  const auto &strobes = monitor.strobes();
  for (size_t n = first; n + 1 < last && n + 1 < strobes.size(); ++n) {
    const auto &a = strobes[n];
    const auto &b = strobes[n + 1];
    const uint64_t spacing = b.cycle - a.cycle;
    ++summary.pairs;
    summary.min_spacing = std::min(summary.min_spacing, spacing);
    summary.max_spacing = std::max(summary.max_spacing, spacing);
    h.check(spacing >= kStrobeSpacing, "strobes %llu and %llu are %llu cycles apart",
            static_cast<unsigned long long>(a.index), static_cast<unsigned long long>(b.index),
            static_cast<unsigned long long>(spacing));
    if (b.k + 2 + kChainSamples < a.taken_end) {
      ++summary.backed_up;
      h.check(spacing == kStrobeSpacing,
              "strobes %llu and %llu are %llu cycles apart with ADC sample %llu waiting in the FIFO",
              static_cast<unsigned long long>(a.index), static_cast<unsigned long long>(b.index),
              static_cast<unsigned long long>(spacing), static_cast<unsigned long long>(b.k));
    }
  }
  return summary;
}

// FIFO occupancy from the pairing: the samples written and not yet carried
// by a strobe when a sample is written, which is when the next one is taken
struct OccupancySummary {
  uint64_t max_occupancy = 0;
  uint64_t min_at_drop = ~0ull;
  uint64_t drops = 0;
};

OccupancySummary check_occupancy(Harness &h, const StreamMonitor &monitor) {
  OccupancySummary summary;
  const auto &strobes = monitor.strobes();
  if (strobes.empty()) return summary;
  const uint64_t first = strobes.front().k;
  const uint64_t last = strobes.back().k;
  size_t m = 0;  // next strobe carrying a sample above j
  for (uint64_t j = first; j < last; ++j) {
    if (!monitor.has(j + 1)) break;
    while (m < strobes.size() && strobes[m].k <= j) ++m;
    const bool dropped = m == 0 || strobes[m - 1].k != j;

    // Samples up to j still in the FIFO when j is written, j excluded if dropped
    const uint64_t seen = monitor.taken(j + 1).strobes;
    const uint64_t held = m > seen ? m - seen : 0;
    if (!dropped) {
      summary.max_occupancy = std::max(summary.max_occupancy, held);
      h.check(held <= kFifoDepth + kProbeSlack + kChainSamples, "ADC sample %llu written with %llu samples ahead in the FIFO",
              static_cast<unsigned long long>(j), static_cast<unsigned long long>(held));
    } else {
      ++summary.drops;
      summary.min_at_drop = std::min(summary.min_at_drop, held);
      h.check(held + kPointerSlack >= kFifoDepth, "ADC sample %llu dropped with %llu samples in the FIFO",
              static_cast<unsigned long long>(j), static_cast<unsigned long long>(held));
    }
  }
  return summary;
}

uint32_t read_status(Harness &h) { return h.read(reg::kIrqStatus); }

}  // namespace

void test_fifo_overflow(Harness &h) {
  // Finer requantizer, status cleared, FIFO_OVERFLOW and SAMPLE_GAP enabled
  h.write(reg::kFeCtrl, kScale);
  h.write(reg::kIrqStatus, 0x7F);
  h.write(reg::kIrqEnable, reg::kIrqFifoOverflow | reg::kIrqSampleGap);
  h.check(read_status(h) == 0, "IRQ_STATUS not clear before the backlog");
  h.run_cycles(4);
  h.check(!h.irq(), "irq high before the backlog");

  // One open-loop channel whose first dump falls inside the backlog
  const int sat = add_galileo(h);
  const Satellite &s = h.synth().sat(sat);
  load_code(h, kChannel, s);
  h.check(write_settings(h, kChannel, settings_for(s)), "channel %d: settings refused", kChannel);
  const uint64_t apply = h.sample() + 300;
  place_at_chip(h, sat, apply, kStartChip);
  HandoffCommand command;
  command.apply = static_cast<uint32_t>(apply);
  command.position = h.synth().position_at(sat, h.synth_index_of(apply));
  command.dump_ms = 1;
  command.overlay_wipe = true;
  h.check(issue_handoff(h, kChannel, command), "channel %d: handoff refused", kChannel);
  h.info("channel %d handed off at sample %llu, Galileo pilot at %.1f dB-Hz", kChannel,
         static_cast<unsigned long long>(apply), s.cn0_dbhz);

  StreamMonitor monitor(h, kScale);
  monitor.start();
  h.run_until_sample(apply + 20);

  // Backlog: the ADC at 9 core cycles per sample
  h.info("ADC at %d core cycles per sample from sample %llu", kFastRatio,
         static_cast<unsigned long long>(h.sample()));
  h.set_adc_ratio(kFastRatio);
  uint64_t irq_rise = 0;
  bool flagged = false;
  run_adc_cycles(h, kBacklogAdcCycles, [&] {
    if (irq_rise == 0 && h.irq()) irq_rise = h.cycle();
    if (flagged || monitor.dropped() == 0) return;

    // The first drop is seen at the next strobe; the model learns of it here
    flagged = true;
    h.info("ADC sample %llu dropped, first seen at sample %llu",
           static_cast<unsigned long long>(monitor.first_drop()), static_cast<unsigned long long>(h.sample()));
    h.sync_model();
    h.model().raise_irq(cg::kIrqFifoOverflow);
    h.check(h.irq(), "irq low with FIFO_OVERFLOW enabled after a dropped sample");
  });
  h.check(flagged, "no ADC sample dropped in %llu ADC cycles at %d core cycles per sample",
          static_cast<unsigned long long>(kBacklogAdcCycles), kFastRatio);
  if (!flagged) return;
  const uint64_t first_write = monitor.taken(monitor.first_drop() + 1).cycle;
  h.check(irq_rise > first_write, "irq rose in cycle %llu, the first dropped sample was written in cycle %llu",
          static_cast<unsigned long long>(irq_rise), static_cast<unsigned long long>(first_write));

  // Status during the backlog
  uint32_t status = read_status(h);
  h.check((status & reg::kIrqFifoOverflow) != 0, "FIFO_OVERFLOW clear during the backlog (0x%02x)", status);
  h.check((status & reg::kIrqSampleGap) == 0, "SAMPLE_GAP set during the backlog (0x%02x)", status);
  h.read(reg::kFeStatus);
  h.read(reg::kSampleLo);
  h.info("backlog of %llu ADC samples in flight, %llu dropped so far",
         static_cast<unsigned long long>(monitor.in_flight()), static_cast<unsigned long long>(monitor.dropped()));
  const uint64_t dumps_before = h.dumps_matched(kChannel);

  // Drain at 11 core cycles per sample, then back to 10
  h.set_adc_ratio(kSlowRatio);
  run_adc_cycles(h, kDrainAdcCycles, [] {});
  const size_t drain_last = monitor.strobes().size();
  const uint64_t drops_after_drain = monitor.dropped();
  h.check(monitor.in_flight() <= 3 + kChainSamples, "%llu ADC samples still in flight after %llu ADC cycles at %d",
          static_cast<unsigned long long>(monitor.in_flight()), static_cast<unsigned long long>(kDrainAdcCycles),
          kSlowRatio);
  status = read_status(h);
  h.check((status & reg::kIrqSampleGap) == 0, "SAMPLE_GAP set after the drain (0x%02x)", status);
  h.set_adc_ratio(kNominalRatio);
  h.info("backlog drained at sample %llu, ADC back at %d core cycles per sample",
         static_cast<unsigned long long>(h.sample()), kNominalRatio);

  // Strobe spacing, pairing and FIFO occupancy over the backlog
  h.check(!monitor.lost(), "strobes not paired with ADC samples");
  const SpacingSummary spacing = check_spacing(h, monitor, 0, drain_last);
  h.info("%llu strobe pairs, %llu with the FIFO backed up, spacing %llu to %llu cycles",
         static_cast<unsigned long long>(spacing.pairs), static_cast<unsigned long long>(spacing.backed_up),
         static_cast<unsigned long long>(spacing.min_spacing), static_cast<unsigned long long>(spacing.max_spacing));
  h.check(spacing.backed_up >= kBacklogAdcCycles / 2, "only %llu strobes with the FIFO backed up",
          static_cast<unsigned long long>(spacing.backed_up));
  const OccupancySummary occupancy = check_occupancy(h, monitor);
  h.info("%llu ADC samples dropped, FIFO held at most %llu, at least %llu at a drop",
         static_cast<unsigned long long>(occupancy.drops), static_cast<unsigned long long>(occupancy.max_occupancy),
         static_cast<unsigned long long>(occupancy.min_at_drop));
  h.check(occupancy.drops == monitor.dropped(), "%llu drops counted, %llu passed over in the pairing",
          static_cast<unsigned long long>(occupancy.drops), static_cast<unsigned long long>(monitor.dropped()));

  // At least the arrivals beyond one strobe per ten cycles and the FIFO are dropped
  const uint64_t fast_strobes = kBacklogAdcCycles * kFastRatio / kStrobeSpacing + 1;
  const uint64_t least = kBacklogAdcCycles - fast_strobes - kFifoDepth - 8;
  h.check(monitor.dropped() >= least, "%llu ADC samples dropped, at least %llu expected",
          static_cast<unsigned long long>(monitor.dropped()), static_cast<unsigned long long>(least));

  // W1C: another bit leaves FIFO_OVERFLOW set, its own bit clears it
  h.write(reg::kIrqStatus, reg::kIrqSampleGap);
  status = read_status(h);
  h.check((status & reg::kIrqFifoOverflow) != 0, "FIFO_OVERFLOW cleared by a write of SAMPLE_GAP (0x%02x)", status);
  h.write(reg::kIrqStatus, reg::kIrqFifoOverflow);
  status = read_status(h);
  h.check((status & reg::kIrqFifoOverflow) == 0, "FIFO_OVERFLOW not cleared by W1C (0x%02x)", status);
  h.run_cycles(4);
  h.check(!h.irq(), "irq high after FIFO_OVERFLOW was cleared");

  // The channel keeps dumping, bit exact, after the backlog
  h.check(h.dumps_matched(kChannel) >= 1, "channel %d: no dump during the backlog", kChannel);
  h.info("channel %d: %llu dumps compared up to the drain, running on at %d:1", kChannel,
         static_cast<unsigned long long>(dumps_before), kNominalRatio);
  for (int n = 0; n < 2; ++n) {
    run_dumps(h, kChannel, 1);
    h.info("channel %d dump of sample %llu compared", kChannel,
           static_cast<unsigned long long>(last_dump_sample(h, kChannel)));
  }

  // No drop and no gap at 10:1
  status = read_status(h);
  h.check((status & (reg::kIrqFifoOverflow | reg::kIrqSampleGap)) == 0,
          "IRQ_STATUS 0x%02x after the backlog at 10:1", status);
  h.check(monitor.dropped() == drops_after_drain, "%llu ADC samples dropped at 10:1",
          static_cast<unsigned long long>(monitor.dropped() - drops_after_drain));
  const SpacingSummary nominal = check_spacing(h, monitor, drain_last - 1, monitor.strobes().size());
  h.info("%llu strobe pairs at 10:1, spacing %llu to %llu cycles", static_cast<unsigned long long>(nominal.pairs),
         static_cast<unsigned long long>(nominal.min_spacing), static_cast<unsigned long long>(nominal.max_spacing));
  h.check(!monitor.lost(), "strobes not paired with ADC samples at 10:1");
  read_channel_state(h, kChannel);
}

}  // namespace tb
