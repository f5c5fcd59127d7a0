// Measurement epoch and latch tests

#include <algorithm>
#include <array>
#include <cstdint>
#include <deque>
#include <vector>

#include "host_ops.h"
#include "regmap.h"
#include "test_util.h"
#include "tests.h"

namespace tb {

namespace {

// Samples to wait after an epoch strobe before its bank is read. The bank
// becomes readable 32 core cycles after the strobe, and four samples are
// 40 cycles.
constexpr uint64_t kSettleSamples = 4;

constexpr uint32_t kMeasIrqBits = reg::kIrqMeasReady | reg::kIrqEpochDrop;

// MEAS_STATUS words
constexpr uint32_t kBank0Full = 1u << 0;
constexpr uint32_t kBank1Full = 1u << 1;
constexpr uint32_t kReadBank1 = 1u << 2;

// Latch contents worked out from the commands the test issued, without the
// reference model
class LatchPredictor {
 public:
  void handoff(uint64_t apply, const HandoffPosition &position, uint32_t length) {
    Event event;
    event.kind = Kind::kArm;
    event.sample = apply - 32;
    events_.push_back(event);
    event.kind = Kind::kHandoff;
    event.sample = apply;
    event.position = position;
    event.length = length;
    events_.push_back(event);
  }

  void nco(uint64_t apply, const NcoCommand &command) {
    Event event;
    event.kind = Kind::kNco;
    event.sample = apply;
    event.nco = command;
    events_.push_back(event);
  }

  void stop(uint64_t apply) {
    Event event;
    event.kind = Kind::kStop;
    event.sample = apply;
    events_.push_back(event);
  }

  cg::MeasRecord at(uint64_t epoch) const {
    std::vector<Event> events = events_;
    std::stable_sort(events.begin(), events.end(),
                     [](const Event &a, const Event &b) { return a.sample < b.sample; });
    State state;
    for (const Event &event : events) {
      if (event.sample > epoch) break;
      advance(state, event.sample);
      apply(state, event);
    }
    advance(state, epoch);

    cg::MeasRecord record;
    record.active = state.active;
    record.state = state.state;
    record.period_count = state.period;
    record.chip = static_cast<uint16_t>(state.code >> 32);
    record.code_frac = static_cast<uint32_t>(state.code);
    record.carr_cycles = static_cast<uint32_t>(state.carr >> 32);
    record.carr_frac = static_cast<uint32_t>(state.carr);
    return record;
  }

 private:
  enum class Kind { kArm, kHandoff, kNco, kStop };

  struct Event {
    Kind kind = Kind::kStop;
    uint64_t sample = 0;
    HandoffPosition position;
    uint32_t length = 0;
    NcoCommand nco;
  };

  struct State {
    bool active = false;
    bool arming = false;
    uint8_t state = 0;
    uint64_t carr = 0;  // {carr_cycles, carr_phase}
    int32_t carr_freq = 0;
    uint64_t code = 0;  // chip * 2^32 + code_frac
    uint32_t code_freq = 0;
    uint32_t period = 0;
    uint32_t length = 1;
    uint64_t last = 0;  // first sample not yet advanced
  };

  static void advance(State &s, uint64_t to) {
    if (s.active && !s.arming && to > s.last) {
      const uint64_t count = to - s.last;
      s.carr += count * static_cast<uint64_t>(static_cast<int64_t>(s.carr_freq));
      const uint64_t modulus = static_cast<uint64_t>(s.length) << 32;
      const unsigned __int128 code = s.code + static_cast<unsigned __int128>(count) * s.code_freq;
      s.period += static_cast<uint32_t>(code / modulus);
      s.code = static_cast<uint64_t>(code % modulus);
    }
    s.last = std::max(s.last, to);
  }

  static void apply(State &s, const Event &event) {
    switch (event.kind) {
      case Kind::kArm:
        s.arming = true;
        break;
      case Kind::kHandoff: {
        const HandoffPosition &p = event.position;
        s.active = true;
        s.arming = false;
        s.state = 2;
        s.carr = p.carr_phase;
        s.carr_freq = p.carr_freq;
        s.code_freq = p.code_freq;
        s.length = event.length;
        s.code = (static_cast<uint64_t>(1023u * p.ms_in_code + p.chip_in_ms) << 32) | p.code_frac;
        s.period = p.period;
        break;
      }
      case Kind::kNco: {
        const NcoCommand &c = event.nco;
        s.carr_freq = c.carr_freq;
        s.code_freq = c.code_freq;
        s.carr += static_cast<uint64_t>(static_cast<int64_t>(c.carr_step));

        // Move the prompt by the step and carry through the code epoch
        const int64_t modulus = static_cast<int64_t>(s.length) << 32;
        int64_t code = static_cast<int64_t>(s.code) + static_cast<int64_t>(c.code_step) * (1ll << 26);
        if (code < 0) {
          code += modulus;
          --s.period;
        } else if (code >= modulus) {
          code -= modulus;
          ++s.period;
        }
        s.code = static_cast<uint64_t>(code);
        break;
      }
      case Kind::kStop:
        s.active = false;
        s.arming = false;
        s.state = 0;
        break;
    }
  }

  std::vector<Event> events_;
};

using Predictors = std::array<LatchPredictor, cg::kNumChannels>;

uint32_t state_word(const cg::MeasRecord &m) {
  return static_cast<uint32_t>(m.active) | (static_cast<uint32_t>(m.state & 15) << 4) |
         (static_cast<uint32_t>(m.lock & 3) << 8) | (static_cast<uint32_t>(m.cn0) << 16);
}

// Expected value of one MEAS_* channel register
uint32_t latch_word(const cg::MeasRecord &m, uint32_t offset) {
  switch (offset) {
    case reg::kMeasPeriod:
      return m.period_count;
    case reg::kMeasChip:
      return m.chip & 0x3FFFu;
    case reg::kMeasCodeFrac:
      return m.code_frac;
    case reg::kMeasCycles:
      return m.carr_cycles;
    case reg::kMeasCarrFrac:
      return m.carr_frac;
    default:
      return state_word(m);
  }
}

const char *latch_name(uint32_t offset) {
  switch (offset) {
    case reg::kMeasPeriod:
      return "MEAS_PERIOD";
    case reg::kMeasChip:
      return "MEAS_CHIP";
    case reg::kMeasCodeFrac:
      return "MEAS_CODE_FRAC";
    case reg::kMeasCycles:
      return "MEAS_CYCLES";
    case reg::kMeasCarrFrac:
      return "MEAS_CARR_FRAC";
    default:
      return "MEAS_STATE";
  }
}

constexpr std::array<uint32_t, 6> kLatchOffsets = {reg::kMeasPeriod, reg::kMeasChip,   reg::kMeasCodeFrac,
                                                   reg::kMeasCycles, reg::kMeasCarrFrac, reg::kMeasState};

// Load fast, so that setup stays short
void fast_host(Harness &h) {
  h.axi_timing().max_valid_delay = 0;
  h.axi_timing().ready_prob = 1.0;
  h.axi_timing().serial = true;
}

// Start a channel and record its handoff
Tracking start_predicted(Harness &h, Predictors &predict, int channel, int sat) {
  const Tracking tracking = start_channel(h, channel, sat, 1, true);
  predict[channel].handoff(tracking.handoff.apply, tracking.handoff.position,
                           static_cast<uint32_t>(h.synth().sat(sat).code_length()));
  return tracking;
}

// Hand a running channel off again, onto the same satellite
void rehandoff(Harness &h, Predictors &predict, int channel, int sat, uint64_t apply) {
  HandoffCommand command;
  command.apply = static_cast<uint32_t>(apply);
  command.position = h.synth().position_at(sat, h.synth_index_of(apply));
  command.dump_ms = 1;
  command.overlay_wipe = true;
  h.check(issue_handoff(h, channel, command), "channel %d: handoff at sample %llu refused", channel,
          static_cast<unsigned long long>(apply));
  predict[channel].handoff(apply, command.position, static_cast<uint32_t>(h.synth().sat(sat).code_length()));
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

// Wait until the bank of an epoch has become readable
void settle(Harness &h, uint64_t epoch) { h.run_until_sample(epoch + kSettleSamples); }

// Fail when host accesses that must sit between epochs ran into the next one
void check_before(Harness &h, uint64_t next_epoch, const char *what) {
  h.check(h.sample() + 1 < next_epoch, "%s ran up to sample %llu, into the epoch at %llu", what,
          static_cast<unsigned long long>(h.sample()), static_cast<unsigned long long>(next_epoch));
}

void expect_status(Harness &h, uint32_t expected, const char *when) {
  const uint32_t status = h.read(reg::kMeasStatus);
  h.check(status == expected, "MEAS_STATUS 0x%x %s, expected 0x%x", status, when, expected);
}

void expect_irq_status(Harness &h, uint32_t expected, const char *when) {
  const uint32_t status = h.read(reg::kIrqStatus) & kMeasIrqBits;
  h.check(status == expected, "IRQ_STATUS measurement bits 0x%x %s, expected 0x%x", status, when, expected);
}

void expect_drops(Harness &h, uint32_t expected) {
  const uint32_t drops = h.read(reg::kEpochDrops);
  h.check(drops == expected, "EPOCH_DROPS %u, expected %u", drops, expected);
}

// Compare the irq pin with the model once the pin has settled
void check_irq(Harness &h, const char *when) {
  h.run_cycles(4);
  h.sync_model();
  h.check(h.irq() == h.model().irq(), "irq %d %s, model %d", h.irq(), when, h.model().irq());
}

// Read MEAS_SAMPLE_* and every channel's latch of the oldest full bank
void check_bank(Harness &h, const Predictors &predict, uint64_t epoch) {
  const uint32_t low = h.read(reg::kMeasSampleLo);
  const uint32_t high = h.read(reg::kMeasSampleHi);
  h.check((static_cast<uint64_t>(high) << 32 | low) == epoch, "MEAS_SAMPLE 0x%08x%08x, expected epoch %llu", high,
          low, static_cast<unsigned long long>(epoch));
  for (int channel = 0; channel < cg::kNumChannels; ++channel) {
    const cg::MeasRecord expected = predict[channel].at(epoch);
    for (uint32_t offset : kLatchOffsets) {
      bool okay = false;
      const uint32_t value = h.read(reg::channel(channel) + offset, &okay);
      h.check(okay && value == latch_word(expected, offset),
              "channel %d %s of epoch %llu: %s 0x%08x, expected 0x%08x", channel, latch_name(offset),
              static_cast<unsigned long long>(epoch), okay ? "OKAY" : "SLVERR", value, latch_word(expected, offset));
    }
  }
}

// Expect SLVERR from MEAS_* and 0 from MEAS_SAMPLE_* with no bank readable
void check_no_bank(Harness &h) {
  h.check(h.read(reg::kMeasSampleLo) == 0 && h.read(reg::kMeasSampleHi) == 0, "MEAS_SAMPLE not 0 with no full bank");
  for (int channel : {0, 17, 39}) {
    for (uint32_t offset : kLatchOffsets) {
      bool okay = true;
      const uint32_t value = h.read(reg::channel(channel) + offset, &okay);
      h.check(!okay, "channel %d %s answered OKAY (0x%08x) with no full bank", channel, latch_name(offset), value);
    }
  }
  h.check(!h.write(reg::kMeasRelease, 0), "MEAS_RELEASE answered OKAY with no full bank");
}

void release(Harness &h) { h.check(h.write(reg::kMeasRelease, 1), "MEAS_RELEASE refused"); }

// Random host traffic around epochs
class Traffic {
 public:
  Traffic(Harness &h, const Predictors &predict, const std::vector<int> &running) : h_(h), predict_(predict) {
    for (uint32_t addr : {reg::kId, reg::kConfig, reg::kSampleLo, reg::kSampleHi, reg::kEpochPeriod,
                          reg::kEpochNextLo, reg::kEpochNextHi, reg::kEpochCtrl, reg::kEpochDrops, reg::kIrqEnable,
                          reg::kFeCtrl, reg::kFeStatus, reg::kFeGain}) {
      others_.push_back(addr);
    }
    for (int channel : running) {
      const uint32_t base = reg::channel(channel);
      for (uint32_t offset : {reg::kChStatus, reg::kChFlags, reg::kChCarrFreq, reg::kChCodeFreq, reg::kActBase,
                              reg::kCmdIssue}) {
        others_.push_back(base + offset);
      }
      channels_.push_back(channel);
    }
    channels_.push_back(0);
    channels_.push_back(39);
  }

  // Keep a few accesses in flight up to a sample, with bank reads of the
  // oldest full bank if one is given
  void run_until(uint64_t until, const uint64_t *bank_epoch) {
    std::mt19937_64 &rng = h_.rng();
    std::deque<AccessPtr> open;
    while (h_.sample() < until) {
      while (!open.empty() && open.front()->done) open.pop_front();
      while (open.size() < 4) {
        const int pick = static_cast<int>(rng() % 100);
        if (bank_epoch && pick < 45) {
          open.push_back(post_bank_read(*bank_epoch));
        } else if (pick < 90) {
          open.push_back(h_.post_read(others_[rng() % others_.size()]));
        } else {
          open.push_back(post_harmless_write());
        }
        ++posted_;
      }
      h_.run_cycles(4);
    }
    h_.wait_host_idle();
  }

  // Compare every bank read with the prediction
  void check_bank_reads() {
    for (const BankRead &read : bank_reads_) {
      const Access &access = *read.access;
      h_.check(access.done && !access.aborted && !access.slverr && access.rdata == read.expected,
               "bank read of 0x%05x (epoch %llu) at cycle %llu: %s 0x%08x, expected 0x%08x", access.addr,
               static_cast<unsigned long long>(read.epoch), static_cast<unsigned long long>(access.response_cycle),
               access.slverr ? "SLVERR" : "OKAY", access.rdata, read.expected);
    }
    checked_ += bank_reads_.size();
    bank_reads_.clear();
  }

  uint64_t posted() const { return posted_; }
  uint64_t bank_reads_checked() const { return checked_; }

 private:
  struct BankRead {
    AccessPtr access;
    uint64_t epoch;
    uint32_t expected;
  };

  AccessPtr post_bank_read(uint64_t epoch) {
    std::mt19937_64 &rng = h_.rng();
    BankRead read;
    read.epoch = epoch;
    if (rng() % 8 == 0) {
      const bool high = rng() % 2;
      read.access = h_.post_read(high ? reg::kMeasSampleHi : reg::kMeasSampleLo);
      read.expected = high ? static_cast<uint32_t>(epoch >> 32) : static_cast<uint32_t>(epoch);
    } else {
      const int channel = channels_[rng() % channels_.size()];
      const uint32_t offset = kLatchOffsets[rng() % kLatchOffsets.size()];
      read.access = h_.post_read(reg::channel(channel) + offset);
      read.expected = latch_word(predict_[channel].at(epoch), offset);
    }
    bank_reads_.push_back(read);
    return read.access;
  }

  // Writes that change nothing the channels or the timebase use
  AccessPtr post_harmless_write() {
    std::mt19937_64 &rng = h_.rng();
    const uint32_t idle = reg::channel(38);
    switch (rng() % 3) {
      case 0:
        return h_.post_write(reg::kFeGain, static_cast<uint32_t>(rng() % 64));
      case 1:
        return h_.post_write(idle + reg::kCmdCarrFreq, static_cast<uint32_t>(rng()));
      default:
        return h_.post_write(idle + reg::kSetWeights, static_cast<uint32_t>(rng()));
    }
  }

  Harness &h_;
  const Predictors &predict_;
  std::vector<uint32_t> others_;
  std::vector<int> channels_;
  std::vector<BankRead> bank_reads_;
  uint64_t posted_ = 0;
  uint64_t checked_ = 0;
};

}  // namespace

void test_measurements(Harness &h) {
  const int galileo_a = add_galileo(h, 50.0);
  const int galileo_b = add_galileo(h, 48.0);
  const int l1c = add_l1c(h, 50.0);
  for (int sat : {galileo_a, galileo_b, l1c}) {
    const Satellite &s = h.synth().sat(sat);
    h.info("satellite %d: %.1f Hz, code phase %.2f chips", sat, s.doppler_hz, s.code_phase_chips);
  }

  // Assign channel roles, leaving channel 20 idle
  const int on_dump = 3;
  const int on_handoff = 14;
  const int on_nco = 25;
  const int stopped = 36;
  const int on_arming = 8;
  const int channels[5] = {on_dump, on_handoff, on_nco, stopped, on_arming};
  const int sats[5] = {galileo_a, galileo_b, l1c, galileo_a, l1c};

  // Hand off five channels with host-written NCO words
  Predictors predict;
  fast_host(h);
  uint64_t last_apply = 0;
  for (int n = 0; n < 5; ++n) {
    const Tracking tracking = start_predicted(h, predict, channels[n], sats[n]);
    last_apply = std::max<uint64_t>(last_apply, tracking.handoff.apply);
    h.info("channel %d handed off at sample %u", channels[n], tracking.handoff.apply);
  }
  h.axi_timing() = AxiTiming();
  h.run_until_sample(last_apply + 1);

  // Put the first epoch on a dump of one channel
  const uint32_t period = 4092;
  const uint64_t first = next_dump_sample(h, on_dump, h.sample() + 300);
  std::array<uint64_t, 7> epoch;
  for (size_t k = 0; k < epoch.size(); ++k) epoch[k] = first + k * period;
  program_epochs(h, first, period);
  h.write(reg::kIrqStatus, kMeasIrqBits);
  h.info("epochs every %u samples from sample %llu, a dump of channel %d", period,
         static_cast<unsigned long long>(first), on_dump);

  // Read and release the first epoch
  settle(h, epoch[0]);
  expect_status(h, kBank0Full, "after epoch 0");
  expect_irq_status(h, reg::kIrqMeasReady, "after epoch 0");
  h.write(reg::kIrqStatus, reg::kIrqMeasReady);
  check_bank(h, predict, epoch[0]);
  release(h);
  expect_status(h, kReadBank1, "after releasing epoch 0");

  // Schedule commands on and around later epochs
  const HandoffPosition nco_words = h.synth().position_at(l1c, h.synth_index_of(epoch[3]));
  NcoCommand nco;
  nco.apply = static_cast<uint32_t>(epoch[3]);
  nco.carr_freq = nco_words.carr_freq;
  nco.code_freq = nco_words.code_freq;
  nco.carr_step = static_cast<int32_t>(h.rng()());
  nco.code_step = static_cast<int8_t>(-37);
  h.check(issue_nco(h, on_nco, nco), "NCO command on epoch 3 refused");
  predict[on_nco].nco(epoch[3], nco);
  rehandoff(h, predict, on_handoff, galileo_b, epoch[2]);
  rehandoff(h, predict, on_arming, l1c, epoch[4] + 32);
  const uint64_t stop_sample = epoch[1] + 1000;
  h.check(issue_stop(h, stopped, static_cast<uint32_t>(stop_sample)), "stop command refused");
  predict[stopped].stop(stop_sample);
  h.info("handoff on epoch 2, NCO steps on epoch 3, arming on epoch 4, stop at sample %llu",
         static_cast<unsigned long long>(stop_sample));
  check_before(h, epoch[1], "epoch 0 reads and commands");

  // Read and release epoch 1
  settle(h, epoch[1]);
  expect_status(h, kBank1Full | kReadBank1, "after epoch 1");
  check_bank(h, predict, epoch[1]);
  release(h);
  expect_status(h, 0, "after releasing epoch 1");
  check_before(h, epoch[2], "epoch 1 reads");
  h.info("epoch 1 at sample %llu compared", static_cast<unsigned long long>(epoch[1]));

  // Hold epoch 2 over the next epoch
  settle(h, epoch[2]);
  expect_status(h, kBank0Full, "after epoch 2");
  check_bank(h, predict, epoch[2]);
  check_before(h, epoch[3], "epoch 2 reads");

  // Read both banks in the order they were filled
  settle(h, epoch[3]);
  expect_status(h, kBank0Full | kBank1Full, "after epoch 3");
  check_bank(h, predict, epoch[2]);
  release(h);
  expect_status(h, kBank1Full | kReadBank1, "after releasing epoch 2");
  check_bank(h, predict, epoch[3]);
  release(h);
  expect_status(h, 0, "after releasing epoch 3");
  check_before(h, epoch[4], "epoch 3 reads");
  h.info("epochs 2 and 3 compared after both banks filled");

  // Read and release epochs 4 and 5
  for (int k = 4; k <= 5; ++k) {
    settle(h, epoch[k]);
    const bool bank1 = k % 2;
    expect_status(h, bank1 ? kBank1Full | kReadBank1 : kBank0Full, "after a later epoch");
    expect_irq_status(h, reg::kIrqMeasReady, "after a later epoch");
    h.write(reg::kIrqStatus, reg::kIrqMeasReady);
    check_bank(h, predict, epoch[k]);
    release(h);
    expect_status(h, bank1 ? 0 : kReadBank1, "after a release");
    check_before(h, epoch[k + 1], "later epoch reads");
    h.info("epoch %d at sample %llu compared", k, static_cast<unsigned long long>(epoch[k]));
  }
  h.check(h.write(reg::kEpochCtrl, 0), "EPOCH_CTRL write refused");
  expect_drops(h, 0);

  // Confirm a dump on the first epoch
  h.sync_model();
  bool found = false;
  for (const cg::DumpRecord &dump : h.dump_log(on_dump)) found |= dump.sample == first;
  h.check(found, "channel %d has no dump on epoch sample %llu", on_dump, static_cast<unsigned long long>(first));
  for (int channel : channels) read_channel_state(h, channel);
}

void test_epoch_drop(Harness &h) {
  const int galileo = add_galileo(h, 50.0);
  const int l1c = add_l1c(h, 50.0);
  Predictors predict;
  fast_host(h);
  start_predicted(h, predict, 5, galileo);
  const Tracking last = start_predicted(h, predict, 33, l1c);
  h.axi_timing() = AxiTiming();
  h.run_until_sample(last.handoff.apply + 1);

  // Find nothing readable before the first epoch
  h.info("no bank before the first epoch");
  h.write(reg::kIrqStatus, 0xFFFFFFFF);
  h.check(h.write(reg::kIrqEnable, kMeasIrqBits), "IRQ_ENABLE write refused");
  expect_status(h, 0, "after reset");
  check_no_bank(h);
  check_irq(h, "before any epoch");

  const uint32_t period = 4092;
  const uint64_t first = h.sample() + 400;
  std::array<uint64_t, 6> epoch;
  for (size_t k = 0; k < epoch.size(); ++k) epoch[k] = first + k * period;
  program_epochs(h, first, period);

  // Time MEAS_READY on the irq pin from the epoch strobe
  h.run_until_sample(first - 1);
  h.run_until([&] { return h.sample() >= first; }, 100, "the epoch strobe");
  const uint64_t strobe_cycle = h.cycle();
  h.run_until([&] { return h.irq(); }, 200, "MEAS_READY on irq");
  const uint64_t delay = h.cycle() - strobe_cycle;
  h.info("irq rose %llu core cycles after the epoch strobe", static_cast<unsigned long long>(delay));
  h.check(delay >= 30 && delay <= 36, "irq rose %llu cycles after the epoch strobe, expected about 33",
          static_cast<unsigned long long>(delay));

  // Read the bank as soon as irq is up. Channel 39 is the last slot to
  // write its latch.
  expect_status(h, kBank0Full, "right after irq");
  bool okay = false;
  h.read(reg::channel(39) + reg::kMeasState, &okay);
  h.check(okay, "MEAS_STATE of channel 39 refused right after irq");

  settle(h, epoch[0]);
  check_bank(h, predict, epoch[0]);
  h.write(reg::kIrqStatus, reg::kIrqMeasReady);
  check_irq(h, "after clearing MEAS_READY");
  check_before(h, epoch[1], "epoch 0 reads");

  // Fill bank 1
  settle(h, epoch[1]);
  expect_status(h, kBank0Full | kBank1Full, "after epoch 1");
  expect_irq_status(h, reg::kIrqMeasReady, "after epoch 1");
  h.write(reg::kIrqStatus, reg::kIrqMeasReady);

  // Drop two epochs whole
  h.info("both banks full, two epochs dropped");
  settle(h, epoch[2]);
  expect_drops(h, 1);
  expect_irq_status(h, reg::kIrqEpochDrop, "after the first drop");
  check_irq(h, "after the first drop");
  h.check(h.irq(), "irq low with EPOCH_DROP set and enabled");
  h.check(h.read(reg::kEpochNextLo) == static_cast<uint32_t>(epoch[3]), "EPOCH_NEXT did not advance over a drop");
  expect_status(h, kBank0Full | kBank1Full, "after the first drop");
  h.write(reg::kIrqStatus, reg::kIrqEpochDrop);
  check_irq(h, "after clearing EPOCH_DROP");
  h.check(!h.irq(), "irq high after clearing EPOCH_DROP");

  settle(h, epoch[3]);
  expect_drops(h, 2);
  expect_irq_status(h, reg::kIrqEpochDrop, "after the second drop");
  h.write(reg::kIrqStatus, reg::kIrqEpochDrop);

  // Check that the drops left both banks as they were
  check_bank(h, predict, epoch[0]);
  release(h);
  expect_status(h, kBank1Full | kReadBank1, "after releasing epoch 0");
  check_bank(h, predict, epoch[1]);
  check_before(h, epoch[4], "reads after the drops");

  // Fill bank 0 again after a release
  settle(h, epoch[4]);
  expect_status(h, kBank0Full | kBank1Full | kReadBank1, "after epoch 4");
  expect_irq_status(h, reg::kIrqMeasReady, "after epoch 4");
  expect_drops(h, 2);
  release(h);
  expect_status(h, kBank0Full, "after releasing epoch 1");
  check_bank(h, predict, epoch[4]);
  release(h);
  expect_status(h, kReadBank1, "with both banks released");
  check_no_bank(h);
  h.check(h.write(reg::kEpochCtrl, 0), "EPOCH_CTRL write refused");
  check_before(h, epoch[5], "epoch 4 reads");
  h.write(reg::kIrqStatus, kMeasIrqBits);

  // Run a single epoch with a period of 0
  h.info("single epochs");
  const uint64_t single = h.sample() + 300;
  program_epochs(h, single, 0);
  settle(h, single);
  h.check(h.read(reg::kEpochCtrl) == 0, "EPOCH_CTRL still enabled after a single epoch");
  h.check(h.read(reg::kEpochNextLo) == static_cast<uint32_t>(single), "EPOCH_NEXT moved after a single epoch");
  expect_status(h, kBank1Full | kReadBank1, "after a single epoch");
  check_bank(h, predict, single);
  h.write(reg::kIrqStatus, kMeasIrqBits);
  h.run_samples(2 * period);
  expect_status(h, kBank1Full | kReadBank1, "long after a single epoch");
  expect_irq_status(h, 0, "long after a single epoch");

  // Fill bank 0 with a second single epoch and drop a third
  const uint64_t second = h.sample() + 300;
  program_epochs(h, second, 0);
  settle(h, second);
  expect_status(h, kBank0Full | kBank1Full | kReadBank1, "after the second single epoch");
  const uint64_t third = h.sample() + 300;
  program_epochs(h, third, 0);
  settle(h, third);
  expect_drops(h, 3);
  h.check(h.read(reg::kEpochCtrl) == 0, "EPOCH_CTRL still enabled after a dropped single epoch");
  h.check(h.read(reg::kEpochNextLo) == static_cast<uint32_t>(third), "EPOCH_NEXT moved after a dropped single epoch");
  expect_irq_status(h, reg::kIrqMeasReady | reg::kIrqEpochDrop, "after the dropped single epoch");
  check_irq(h, "after the dropped single epoch");
  check_bank(h, predict, single);
  release(h);
  check_bank(h, predict, second);
  release(h);
  expect_status(h, kReadBank1, "at the end");
}

void test_meas_read_during_stall(Harness &h) {
  const int galileo = add_galileo(h, 50.0);
  const int l1c = add_l1c(h, 50.0);
  const int other = add_galileo(h, 47.0);
  Predictors predict;
  fast_host(h);
  const std::vector<int> running = {2, 17, 28};
  const int sats[3] = {galileo, l1c, other};
  uint64_t last_apply = 0;
  for (int n = 0; n < 3; ++n) {
    const Tracking tracking = start_predicted(h, predict, running[n], sats[n]);
    last_apply = std::max<uint64_t>(last_apply, tracking.handoff.apply);
  }
  h.axi_timing() = AxiTiming();
  h.run_until_sample(last_apply + 1);

  const uint32_t period = 2000;
  const uint64_t first = h.sample() + 400;
  std::array<uint64_t, 8> epoch;
  for (size_t k = 0; k < epoch.size(); ++k) epoch[k] = first + k * period;
  program_epochs(h, first, period);
  Traffic traffic(h, predict, running);
  auto random_timing = [&](int max_valid_delay, double ready_prob) {
    h.axi_timing().serial = false;
    h.axi_timing().max_valid_delay = max_valid_delay;
    h.axi_timing().ready_prob = ready_prob;
  };

  // Read bank 0 while epoch 1 fills bank 1 and epochs 2 and 3 are dropped
  settle(h, epoch[0]);
  h.info("bank 0 read across epochs 1 to 3");
  random_timing(4, 0.4);
  traffic.run_until(epoch[3] + 200, &epoch[0]);
  traffic.check_bank_reads();
  h.axi_timing() = AxiTiming();
  expect_status(h, kBank0Full | kBank1Full, "after epoch 3");
  expect_drops(h, 2);
  release(h);
  check_before(h, epoch[4], "round 1");

  // Read bank 1 across epoch 4 with long read stalls
  h.info("bank 1 read across epoch 4, rready mostly low");
  random_timing(2, 0.05);
  traffic.run_until(epoch[4] + 200, &epoch[1]);
  traffic.check_bank_reads();
  h.axi_timing() = AxiTiming();
  expect_status(h, kBank0Full | kBank1Full | kReadBank1, "after epoch 4");
  release(h);
  check_before(h, epoch[5], "round 2");

  // Read bank 0 across epoch 5 with late valids
  h.info("bank 0 read across epoch 5, late valids");
  random_timing(8, 0.3);
  traffic.run_until(epoch[5] + 200, &epoch[4]);
  traffic.check_bank_reads();
  h.axi_timing() = AxiTiming();
  expect_status(h, kBank0Full | kBank1Full, "after epoch 5");
  release(h);
  check_bank(h, predict, epoch[5]);
  release(h);
  expect_status(h, 0, "with both banks released");
  check_before(h, epoch[6], "round 3");

  // Keep reading other registers over an epoch into empty banks
  h.info("other registers across epoch 6");
  random_timing(3, 0.3);
  traffic.run_until(epoch[6] + 200, nullptr);
  h.axi_timing() = AxiTiming();
  expect_status(h, kBank0Full, "after epoch 6");
  check_bank(h, predict, epoch[6]);
  release(h);
  h.check(h.write(reg::kEpochCtrl, 0), "EPOCH_CTRL write refused");
  expect_drops(h, 2);
  h.info("%llu accesses posted, %llu bank reads compared", static_cast<unsigned long long>(traffic.posted()),
         static_cast<unsigned long long>(traffic.bank_reads_checked()));
}

}  // namespace tb
