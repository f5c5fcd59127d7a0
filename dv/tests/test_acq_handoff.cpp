// Acquisition and handoff from the ADC port

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <vector>

#include "cg_acq_regs.h"
#include "host_ops.h"
#include "loop_plan.h"
#include "rec_check.h"
#include "regmap.h"
#include "test_util.h"
#include "tests.h"

namespace tb {

namespace {

constexpr double kBinHz = 125.0;
constexpr uint64_t kCaptureLead = 2000;
constexpr uint64_t kHandoffLead = 1500;
constexpr uint64_t kSearchTarget = 8'184'000;  // 20 ms of core time
constexpr uint64_t kUpdateBound = 5120;
constexpr uint64_t kRing0Base = 0x02'4000'0000ull;

// A short Galileo overlay keeps the overlay search, which needs one code
// period per bit, inside the run time of the test. Its length is odd, so no
// rotation of it equals the inverse of another. The L1C overlay has its full
// length, because its index comes with the handoff.
struct Trial {
  SignalKind kind = SignalKind::kGalileoE1;
  double cn0 = 45.0;
  bool cn0_of_pilot = false;
  int overlay_len = 7;
  int channel = 5;
  double doppler_hz = 2310.0;
  int track_ms = 4;
  int cn0_ms = 4;
  uint64_t lock_ms = 200;
};

// The acquisition target: the L1C pilot alone at 42 dB-Hz, the data at its split
Trial l1c_trial() {
  Trial trial;
  trial.kind = SignalKind::kGpsL1c;
  trial.cn0 = 42.0;
  trial.cn0_of_pilot = true;
  trial.overlay_len = 1800;
  trial.channel = 22;
  trial.doppler_hz = -1830.0;
  trial.track_ms = 20;
  trial.cn0_ms = 5;
  trial.lock_ms = 300;
  return trial;
}

void write_all(Harness &h, const std::vector<RegWrite> &writes) {
  for (const RegWrite &w : writes) h.check(h.write(w.first, w.second), "write 0x%05x refused", w.first);
}

const char *state_name(int state) {
  static const char *const kNames[] = {"idle", "waiting", "pull-in", "overlay sync", "lock", "reacquisition", "lost"};
  return state >= 0 && state <= 6 ? kNames[state] : "other";
}

// Distance of two code phases around the code period
double circular(double a, double b, double period) {
  double d = std::fmod(a - b, period);
  if (d > period / 2) d -= period;
  if (d < -period / 2) d += period;
  return d;
}

// Code phase and frequency words that a channel takes from a peak
struct Estimate {
  double chips = 0;  // at receiver time date
  uint64_t date = 0;
  double carrier_hz = 0;
  double code_rate = 0;
};

Estimate estimate_from(uint32_t code_word, uint32_t bin_word, int32_t doppler_word, uint64_t date) {
  Estimate e;
  const int phase = static_cast<int>(code_word & 0xFFFF);
  const int bin = static_cast<int8_t>(bin_word & 0xFF);
  const double f0 = static_cast<double>(doppler_word) * 4.092e6 / 4294967296.0;
  e.chips = (phase + 0.5) / 4.0;
  e.date = date;
  e.carrier_hz = f0 + kBinHz * bin;
  e.code_rate = kChipRate * (1.0 + e.carrier_hz / kCarrierL1);
  return e;
}

void run_trial(Harness &h, const Trial &trial) {
  if (!h.loops().enabled()) throw TestAbort("the loop chain is not probed in this build");
  const bool galileo = trial.kind == SignalKind::kGalileoE1;
  const int sat = galileo ? add_galileo(h, trial.cn0, trial.overlay_len) : add_l1c(h, trial.cn0, trial.overlay_len);
  Satellite &s = h.synth().sat(sat);
  s.cn0_of_pilot = trial.cn0_of_pilot;
  s.doppler_hz = trial.doppler_hz;
  const int channel = trial.channel;
  const int code_ms = s.code_ms;
  const double period_chips = s.code_length();
  h.info("%s at %.0f dB-Hz (%s) and %.1f Hz, overlay of %d bits, channel %d", galileo ? "Galileo E1" : "GPS L1C",
         s.cn0_dbhz, trial.cn0_of_pilot ? "pilot alone" : "pilot and data", s.doppler_hz, trial.overlay_len, channel);

  // Program the channel with the pull-in set for a handoff from the search
  // The Galileo overlay is searched in hardware, and the L1C index is given.
  LoopPlan plan = loop_plan(code_ms, trial.track_ms, galileo, kTrackPllHz, kTrackDllHz, kAcqPullIn);
  plan.channel.cn0_offset = cn0_offset(galileo, PromptReplica::kBoc11);
  cg::Settings settings = settings_for(s);
  settings.off_ve = -32;
  settings.off_vl = 32;
  settings.tlp_mode = plan.tlp_mode;
  load_code(h, channel, s);
  h.check(write_settings(h, channel, settings), "channel %d: settings refused", channel);
  write_all(h, loop_writes(channel, plan));
  CommonPlan common = common_plan();
  common.lock.cn0_ms = static_cast<uint8_t>(trial.cn0_ms);
  write_all(h, common_writes(common));

  // Set up the search
  cg::acq::SearchSettings search;
  search.channel = channel;
  search.period_ms = code_ms;
  search.coherent = 4;
  search.blocks = 1;
  const uint32_t length = static_cast<uint32_t>(cg::acq::samples_needed(search) + 3) & ~3u;
  write_all(h, {{reg::kAcqSearch, reg::acq_search(channel, code_ms, 4, 1)},
                {reg::kAcqDoppler, 0},
                {reg::kAcqLength, length},
                {reg::kIrqEnable, reg::kIrqAcqDone}});
  const uint64_t start = h.sample() + kCaptureLead;
  write_all(h, {{reg::kAcqCaptureLo, static_cast<uint32_t>(start)},
                {reg::kAcqCaptureHi, static_cast<uint32_t>(start >> 32)},
                {reg::kAcqCtrl, reg::kAcqCtrlCapture | reg::kAcqCtrlRecord}});

  // Hold awready low until the model has offered the record, so that the
  // record cannot reach memory before the model knows it
  RecordChecker records(h);
  h.check(records.setup_ring(0, kRing0Base, 64, 0), "ring 0 setup refused");
  const double awready = h.memory().timing().awready;
  h.memory().timing().awready = 0.0;

  // Start the capture and read the snapshot registers it sets
  AccessPtr go = h.post_write(reg::kAcqStart, 1);
  h.wait(go);
  h.check(!go->slverr, "ACQ_START refused");
  if (go->slverr) return;
  const uint64_t started = go->response_cycle;
  for (uint32_t addr : {reg::kAcqSnapLo, reg::kAcqSnapHi, reg::kAcqSnapLength}) h.read(addr);
  const uint64_t capture_end = start + 10 * (static_cast<uint64_t>(length) - 1);
  h.info("capture of %u samples from sample %llu, search of channel %d with K %d, M 4, N 1", length,
         static_cast<unsigned long long>(start), channel, code_ms);

  // Wait for the last snapshot sample, then for ACQ_DONE on the irq pin
  h.run_until([&] { return h.sample() >= capture_end; }, 10 * (capture_end - h.sample()) + 100'000, "capture end");
  const uint64_t captured = h.cycle();
  h.info("capture complete at sample %llu, search running", static_cast<unsigned long long>(h.sample()));
  h.run_until([&] { return h.irq(); }, 2 * kSearchTarget, "ACQ_DONE");
  const uint64_t done = h.cycle();
  const uint64_t search_cycles = done - captured;
  h.info("search time %llu core cycles from the last snapshot sample (target %llu), %llu from the ACQ_START response",
         static_cast<unsigned long long>(search_cycles), static_cast<unsigned long long>(kSearchTarget),
         static_cast<unsigned long long>(done - started));
  h.check(search_cycles <= kSearchTarget, "search took %llu core cycles", static_cast<unsigned long long>(search_cycles));

  // Give the model the end of the search and compare every result register
  h.post_model_event([&h](cg::Model &) { h.check(h.acq().finish(), "the model has no search result"); });
  h.sync_model();
  h.memory().timing().awready = awready;

  // Compare the acquisition record in ring 0 with the model's
  records.drain(200'000);
  h.run_cycles(100);
  h.wait_host_idle();
  h.acq().settled();
  h.check(records.written(0) == 1, "%llu acquisition records in ring 0, expected 1",
          static_cast<unsigned long long>(records.written(0)));
  h.info("acquisition record in ring 0 compared");
  h.read(reg::kAcqStatus);
  h.read(reg::kAcqExponent);
  h.read(reg::kAcqNoiseLo);
  h.read(reg::kAcqNoiseHi);
  uint32_t value[3], code[3], bin[3];
  for (int p = 0; p < 3; ++p) {
    value[p] = h.read(reg::kAcqPeakValue[p]);
    code[p] = h.read(reg::kAcqPeakCode[p]);
    bin[p] = h.read(reg::kAcqPeakBin[p]);
    h.info("peak %d: value 0x%05x, phase %u (chip %u), bin %d, valid %u, detected %u", p, value[p], code[p] & 0xFFFF,
           code[p] >> 16, static_cast<int8_t>(bin[p] & 0xFF), (bin[p] >> 8) & 1, (bin[p] >> 9) & 1);
  }
  for (uint32_t addr : {reg::kAcqSnapLo, reg::kAcqSnapHi, reg::kAcqSnapLength}) h.read(addr);
  h.check((h.read(reg::kIrqStatus) & reg::kIrqAcqDone) != 0, "IRQ_STATUS.ACQ_DONE clear after the search");
  h.write(reg::kIrqStatus, reg::kIrqAcqDone);
  h.write(reg::kIrqEnable, 0);

  // Judge peak 0 against the synthesizer's truth at the snapshot date
  const uint64_t date = start - cg::acq::kDecimDelay;
  const double truth_samples = 4.0 * std::fmod(s.chips_at(h.synth_index_of(date)), period_chips);
  const double phase_error = circular((code[0] & 0xFFFF) + 0.5, truth_samples, 4.0 * period_chips);
  const double bin_error = static_cast<int8_t>(bin[0] & 0xFF) - s.doppler_hz / kBinHz;
  h.info("peak 0 is %+.2f samples and %+.2f bins from the truth", phase_error, bin_error);
  h.check(std::fabs(phase_error) <= 1.0 && std::fabs(bin_error) <= 1.0, "peak 0 is not within one sample and one bin");

  // Hand off at the next code epoch of the estimate, at chip 0.3
  const Estimate e = estimate_from(code[0], bin[0], 0, date);
  const double samples_per_chip = kSampleRate / e.code_rate;
  const uint64_t earliest = h.sample() + kHandoffLead;
  const double chips_now = e.chips + static_cast<double>(earliest - date) / samples_per_chip;
  const double to_epoch = period_chips * std::ceil((chips_now - 0.3) / period_chips) + 0.3 - chips_now;
  const uint64_t apply = earliest + static_cast<uint64_t>(std::ceil(to_epoch * samples_per_chip));
  double chips = std::fmod(e.chips + static_cast<double>(apply - date) / samples_per_chip, period_chips);
  const double whole = std::floor(chips);
  const HandoffPosition truth = h.synth().position_at(sat, h.synth_index_of(apply));
  HandoffCommand command;
  command.apply = static_cast<uint32_t>(apply);
  command.dump_ms = 1;
  command.overlay_wipe = false;
  HandoffPosition &p = command.position;
  p.code_frac = static_cast<uint32_t>(std::ldexp(chips - whole, 32));
  p.ms_in_code = static_cast<uint8_t>(static_cast<int>(whole) / kChipsPerMs);
  p.chip_in_ms = static_cast<uint16_t>(static_cast<int>(whole) % kChipsPerMs);
  p.carr_freq = static_cast<int32_t>(std::llround(std::ldexp(e.carrier_hz / kSampleRate, 32)));
  p.code_freq = static_cast<uint32_t>(std::llround(std::ldexp(e.code_rate / kSampleRate, 32)));

  // Give the L1C period and overlay index, which the host takes from receiver time
  if (!galileo) {
    p.period = truth.period;
    p.overlay_index = truth.overlay_index;
  }
  h.check(issue_handoff(h, channel, command), "channel %d: handoff refused", channel);
  h.check(h.sample() + 64 < apply, "handoff issued too late");
  const double truth_chips = truth.ms_in_code * 1023.0 + truth.chip_in_ms + std::ldexp(truth.code_frac, -32);
  h.info("handoff at sample %llu, chip %.3f and %.1f Hz, %+.3f chip and %+.1f Hz from the truth",
         static_cast<unsigned long long>(apply), chips, e.carrier_hz, circular(chips, truth_chips, period_chips),
         e.carrier_hz - s.doppler_hz);

  // Run to lock, reporting every state change
  uint8_t last = h.model().slot(channel).state;
  h.run_until(
      [&] {
        const uint8_t now = h.model().slot(channel).state;
        if (now != last) {
          h.info("channel %d: %s at sample %llu, %.0f core cycles/s", channel, state_name(now),
                 static_cast<unsigned long long>(h.model().next_sample()),
                 static_cast<double>(h.cycle()) / std::max(h.wall_seconds(), 1e-3));
          last = now;
        }
        return now == cg::kStateLock || now == cg::kStateLost;
      },
      trial.lock_ms * kSamplesPerMs * 10, "lock");
  h.check(h.model().slot(channel).state == cg::kStateLock, "channel %d did not reach lock", channel);

  // Two dumps of the track period on the track set
  const uint64_t target = h.dumps_matched(channel) + 2;
  h.run_until([&] { return h.dumps_matched(channel) >= target; }, 3 * trial.track_ms * kSamplesPerMs * 10,
              "track dumps");
  h.check(h.model().slot(channel).state == cg::kStateLock, "channel %d left lock", channel);
  h.run_cycles(kUpdateBound);
  h.sync_model();

  // Compare the overlay decision and the loops with the truth
  const auto &log = h.loop_log(channel);
  const cg::LoopTrace *entry = nullptr;
  for (const cg::LoopTrace &t : log) {
    if (t.decision.update && t.update.state == cg::kStateLock && t.dump.state == cg::kStateOverlaySync) entry = &t;
  }
  h.check(entry != nullptr, "no update entered lock");
  if (entry) {
    const uint32_t expected_step = galileo ? truth.overlay_index : 0;
    h.info("overlay step %u (truth index %u at the handoff), half cycle %d", entry->update.overlay_step,
           truth.overlay_index, entry->decision.half_cycle);
    h.check(entry->update.overlay_step == expected_step, "overlay step %u, expected %u", entry->update.overlay_step,
            expected_step);
  }
  const cg::SlotState &slot = h.model().slot(channel);
  const HandoffPosition now = h.synth().position_at(sat, h.synth_index_of(h.model().next_sample()));
  const double code_error =
      circular(slot.chip + std::ldexp(slot.code_frac, -32),
               now.ms_in_code * 1023.0 + now.chip_in_ms + std::ldexp(now.code_frac, -32), period_chips);
  const double freq_error = std::ldexp(static_cast<double>(slot.carr_freq) - now.carr_freq, -32) * kSampleRate;
  h.info("in lock: %+.4f chip and %+.2f Hz from the truth", code_error, freq_error);
  h.check(std::fabs(code_error) < 0.05, "code %.4f chip from the truth", code_error);
  h.check(std::fabs(freq_error) < 5.0, "carrier %.2f Hz from the truth", freq_error);

  read_channel_state(h, channel);
  h.read(cg::ctrl_address(channel, cg::kRegOverlayStatus));
  h.info("%llu dumps, %llu TLP results and %llu updates compared, worst dump-to-update time %llu core cycles",
         static_cast<unsigned long long>(h.dumps_matched(channel)),
         static_cast<unsigned long long>(h.results_matched_total()),
         static_cast<unsigned long long>(h.updates_matched_total()),
         static_cast<unsigned long long>(h.worst_update_cycles()));
  h.info("%llu core cycles at %.0f core cycles/s", static_cast<unsigned long long>(h.cycle()),
         static_cast<double>(h.cycle()) / std::max(h.wall_seconds(), 1e-3));
}

}  // namespace

void test_acq_handoff(Harness &h) { run_trial(h, Trial{}); }

void test_acq_handoff_l1c(Harness &h) { run_trial(h, l1c_trial()); }

}  // namespace tb
