// Replica performance tests

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdlib>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "cg_composite.h"
#include "cg_snr_estimate.h"
#include "cg_tlp_model.h"
#include "host_ops.h"
#include "test_util.h"
#include "tests.h"

namespace tb {

namespace {

constexpr int kVe = 0, kE = 1, kP = 2, kL = 3, kVl = 4, kE6 = 5, kP6 = 6, kL6 = 7;

// CBOC('-') pilot weights in 2^-14 units, rounded
constexpr int16_t kCbocRho = 15622;  // sqrt(10/11)
constexpr int16_t kCbocBeta = 4940;  // sqrt(1/11)
constexpr int16_t kUnitWeight = 16384;

double db(double ratio) { return 10.0 * std::log10(ratio); }

// Handoff position of a satellite, moved by a code offset in chips
HandoffPosition position_with_offset(Harness &h, int sat, uint64_t apply, double offset) {
  Satellite &s = h.synth().sat(sat);
  const double saved = s.code_phase_chips;
  s.code_phase_chips += offset;
  const HandoffPosition position = h.synth().position_at(sat, h.synth_index_of(apply));
  s.code_phase_chips = saved;
  return position;
}

// Open-loop start of a channel in the terms of the composite correlator
cg::OpenLoopStart open_loop_start(uint64_t apply, const HandoffPosition &p, bool b6_invert) {
  cg::OpenLoopStart start;
  start.apply = apply;
  start.carr_phase = p.carr_phase;
  start.carr_freq = p.carr_freq;
  start.code_freq = p.code_freq;
  start.code_frac = p.code_frac;
  start.chip_in_ms = p.chip_in_ms;
  start.ms_in_code = p.ms_in_code;
  start.overlay_index = p.overlay_index;
  start.overlay_wipe = true;
  start.b6_invert = b6_invert;
  return start;
}

cg::PilotCode pilot_code(const Satellite &s) {
  cg::PilotCode code;
  code.chips = s.pilot_code;
  code.overlay = s.overlay;
  code.mask = kTmbocMask;
  code.code_ms = static_cast<uint8_t>(s.code_ms);
  return code;
}

// One channel of a test: satellite, settings and code offset from the
// satellite's true code phase
struct ChannelPlan {
  int channel = 0;
  int sat = 0;
  cg::Settings settings;
  double offset = 0.0;
  HandoffPosition position;
};

// Load every channel, then hand them all off on one sample
uint64_t start_all(Harness &h, std::vector<ChannelPlan> &plans) {
  h.axi_timing().max_valid_delay = 1;
  h.axi_timing().ready_prob = 0.9;
  for (size_t n = 0; n < plans.size(); ++n) {
    ChannelPlan &plan = plans[n];
    load_code(h, plan.channel, h.synth().sat(plan.sat));

    // Clear every coefficient word, because the coefficient memory is not reset
    for (int bank = 0; bank < 2; ++bank) {
      for (int set = 0; set < 2; ++set) {
        for (int k = 0; k < 8; ++k) {
          h.check(h.write(cg::TlpModel::address(plan.channel, bank, set, k), 0), "channel %d: coefficient refused",
                  plan.channel);
        }
      }
    }
    h.check(write_settings(h, plan.channel, plan.settings), "channel %d: settings refused", plan.channel);
    if (n % 10 == 9 || n + 1 == plans.size()) h.info("loaded %zu of %zu channels", n + 1, plans.size());
  }

  const uint64_t apply = h.sample() + 400 + 25 * plans.size();
  for (ChannelPlan &plan : plans) {
    plan.position = position_with_offset(h, plan.sat, apply, plan.offset);
    HandoffCommand command;
    command.apply = static_cast<uint32_t>(apply);
    command.position = plan.position;
    command.dump_ms = 1;
    command.overlay_wipe = true;
    h.check(issue_handoff(h, plan.channel, command), "channel %d: handoff refused", plan.channel);
  }
  h.check(h.sample() + 64 < apply, "handoffs issued too late");
  h.info("%zu handoffs at sample %llu", plans.size(), static_cast<unsigned long long>(apply));
  return apply;
}

void run_until_dumps(Harness &h, const std::vector<ChannelPlan> &plans, uint64_t count) {
  const uint64_t cycles = (count + 2) * 520'000;
  uint64_t next_report = 0;
  h.run_until(
      [&] {
        uint64_t least = UINT64_MAX;
        for (const ChannelPlan &plan : plans) least = std::min<uint64_t>(least, h.dump_log(plan.channel).size());
        if (least >= next_report) {
          h.info("%llu of %llu dumps on every channel, %.0f s", static_cast<unsigned long long>(least),
                 static_cast<unsigned long long>(count), h.wall_seconds());
          next_report = least + 4;
        }
        return least >= count;
      },
      cycles, "dumps on every channel");
}

// Dumps of each pilot's phase in the SNR test. The CG_SNR_MS environment
// variable sets another count, up to 200, which the watchdog allows.
int snr_phase_ms() {
  const char *text = std::getenv("CG_SNR_MS");
  if (text == nullptr) return 20;
  return static_cast<int>(std::clamp<long>(std::strtol(text, nullptr, 10), 4, 200));
}

// Channel types: pilot_sel and BOC(6,1) blanking of each
struct ChannelType {
  uint8_t pilot_sel;
  bool b6_blank;
};
constexpr ChannelType kTypeA = {0, false};
constexpr ChannelType kTypeB = {2, true};
constexpr ChannelType kTypeC = {1, true};
constexpr ChannelType kTypeD = {3, false};

// One row of the SNR table: the channel type and tap that carry the pure
// replica, and its local waveform
struct LossRow {
  const char *label;
  int type;
  int tap;
  cg::LocalWaveform waveform;
};

}  // namespace

void test_replica_snr_loss(Harness &h) {
  const int phase_ms = snr_phase_ms();
  const double cn0 = 86.0;

  // A quieter ADC input keeps the strong pilot and the noise inside the
  // requantizer's range, with a step of one noise sigma
  h.synth().set_noise_sigma(16.0);
  const int cboc = add_galileo(h, cn0);
  const int tmboc = add_l1c(h, cn0);
  const int sats[2] = {cboc, tmboc};
  // Keep the Doppler at 1.5 to 4 kHz either way. Below that, the
  // pure-to-composite ratio wanders over whole dumps and the standard error
  // understates the spread, as the model's SNR self-test shows.
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  for (int sat : sats) {
    Satellite &s = h.synth().sat(sat);
    s.data_enabled = false;
    s.doppler_hz = (unit(h.rng()) < 0.5 ? -1.0 : 1.0) * (1500.0 + 2500.0 * unit(h.rng()));
  }
  h.synth().sat(tmboc).enabled = false;
  h.info("Doppler %.0f Hz on CBOC and %.0f Hz on TMBOC", h.synth().sat(cboc).doppler_hz,
         h.synth().sat(tmboc).doppler_hz);
  h.info("CBOC pilot alone for %d ms, then TMBOC pilot alone for %d ms, both at %.0f dB-Hz less the data share",
         phase_ms, phase_ms, cn0);

  // Twenty channels per pilot on the true code phase, types A to D in turn
  static const ChannelType types[4] = {kTypeA, kTypeB, kTypeC, kTypeD};
  std::vector<ChannelPlan> plans;
  for (int s = 0; s < 2; ++s) {
    for (int j = 0; j < 20; ++j) {
      ChannelPlan plan;
      plan.channel = 20 * s + j;
      plan.sat = sats[s];
      plan.settings = settings_for(h.synth().sat(sats[s]));
      plan.settings.pilot_sel = types[j % 4].pilot_sel;
      plan.settings.b6_blank = types[j % 4].b6_blank;
      plan.settings.off_ve = -96;
      plan.settings.off_e = -32;
      plan.settings.off_l = 32;
      plan.settings.off_vl = 96;
      plan.settings.off_e6 = -32;
      plan.settings.off_l6 = 32;
      plans.push_back(plan);
    }
  }

  // Rows: every pure replica, carried by its first channel of each pilot
  const LossRow rows[6] = {{"pilot BOC(1,1)", 0, kP, cg::pilot_tap_waveform(0)},
                           {"pilot BOC(6,1)", 2, kP, cg::pilot_tap_waveform(1)},
                           {"pilot BOC(1,1) blanked", 1, kP, cg::pilot_tap_waveform(2)},
                           {"pilot BOC(6,1) blanked", 3, kP, cg::pilot_tap_waveform(3)},
                           {"BOC(6,1) taps", 0, kP6, cg::boc61_tap_waveform(false)},
                           {"BOC(6,1) taps blanked", 1, kP6, cg::boc61_tap_waveform(true)}};
  const uint64_t apply = start_all(h, plans);

  // Correlators on the same samples give each replica's noise gain: the
  // six rows and the matched composite of each pilot
  std::vector<std::unique_ptr<cg::CompositeCorrelator>> gains;
  for (int s = 0; s < 2; ++s) {
    const ChannelPlan &plan = plans[20 * s];
    const Satellite &sat = h.synth().sat(plan.sat);
    const cg::OpenLoopStart start = open_loop_start(apply, plan.position, plan.settings.b6_invert);
    for (const LossRow &row : rows) {
      gains.push_back(std::make_unique<cg::CompositeCorrelator>(pilot_code(sat), start, row.waveform,
                                                                std::vector<int8_t>{0}));
    }
    const cg::PilotKind pilot = s == 0 ? cg::PilotKind::kCboc : cg::PilotKind::kTmboc;
    gains.push_back(std::make_unique<cg::CompositeCorrelator>(pilot_code(sat), start, cg::matched_waveform(pilot),
                                                              std::vector<int8_t>{0}));
  }
  h.set_strobe_tap([&](const Harness::StrobeSeen &seen) {
    for (auto &gain : gains) gain->sample(seen.index, seen.i, seen.q);
  });

  // Run the CBOC phase, then swap the pilots. Samples in flight still
  // carry the old one, so the TMBOC phase counts from 64 samples later.
  run_until_dumps(h, plans, phase_ms + 2);
  h.synth().sat(cboc).enabled = false;
  h.synth().sat(tmboc).enabled = true;
  const uint64_t swap = h.sample() + 64;
  h.info("pilots swapped at sample %llu", static_cast<unsigned long long>(swap));
  size_t first_tmboc = 1;
  {
    const auto &log = h.dump_log(20);
    while (first_tmboc < log.size() && log[first_tmboc - 1].sample < swap) ++first_tmboc;
  }
  run_until_dumps(h, plans, first_tmboc + phase_ms + 1);
  h.set_strobe_tap(nullptr);

  // Dumps of each phase: full milliseconds only, the CBOC ones before the swap
  const size_t first[2] = {1, first_tmboc};
  for (int s = 0; s < 2; ++s) {
    const auto &log = h.dump_log(20 * s);
    h.check(log.size() >= first[s] + phase_ms, "pilot %d: %zu dumps", s, log.size());
    if (s == 0) h.check(log[phase_ms].sample < swap, "CBOC phase overlaps the swap");
  }

  // Taps with the same replica at the same position agree on every channel
  int mismatches = 0;
  for (int s = 0; s < 2; ++s) {
    const auto &a0 = h.dump_log(20 * s);
    for (int j = 0; j < 20; ++j) {
      const auto &log = h.dump_log(20 * s + j);
      const auto &same = h.dump_log(20 * s + j % 4);
      const auto &c_log = h.dump_log(20 * s + 2);
      const auto &d_log = h.dump_log(20 * s + 3);
      const auto &b_log = h.dump_log(20 * s + 1);
      for (size_t d = 0; d < first[s] + phase_ms; ++d) {
        mismatches += !(log[d].acc[kP] == same[d].acc[kP]) + !(log[d].acc[kP6] == same[d].acc[kP6]);
        if (j == 0) {
          mismatches += !(c_log[d].acc[kP] == a0[d].acc[kP6]) + !(c_log[d].acc[kP] == d_log[d].acc[kP6]);
          mismatches += !(d_log[d].acc[kP] == b_log[d].acc[kP6]) + !(d_log[d].acc[kP] == c_log[d].acc[kP6]);
        }
      }
    }
  }
  h.check(mismatches == 0, "%d dumps differ between taps that carry the same replica", mismatches);

  // Loss of each row against the matched composite of the same dumps
  const double a = std::sqrt(10.0 / 11.0);
  const double b = std::sqrt(1.0 / 11.0);
  h.info("%-6s %-24s %9s %9s %8s %8s %6s", "pilot", "replica", "measured", "model", "diff", "std err", "dumps");
  double worst_diff = 0.0;
  double worst_error = 0.0;
  double worst_tap = 0.0;
  for (int s = 0; s < 2; ++s) {
    const bool is_cboc = s == 0;
    const char *pilot_name = is_cboc ? "CBOC" : "TMBOC";
    const cg::PilotKind pilot = is_cboc ? cg::PilotKind::kCboc : cg::PilotKind::kTmboc;
    const auto &pair_log = h.dump_log(20 * s + (is_cboc ? 0 : 1));
    const auto &matched = gains[7 * s + 6]->sums();
    for (int r = 0; r < 6; ++r) {
      const LossRow &row = rows[r];
      const auto &peak_log = h.dump_log(20 * s + row.type);
      const auto &own = gains[7 * s + r]->sums();
      std::vector<double> pure, composite;
      double pure_gain = 0.0;
      double composite_gain = 0.0;
      for (size_t d = first[s]; d < first[s] + phase_ms; ++d) {
        const uint64_t sample = peak_log[d].sample;
        auto at = [&](const std::vector<cg::CompositeCorrelator::Sum> &sums) {
          const auto it = std::find_if(sums.begin(), sums.end(), [&](const auto &x) { return x.sample == sample; });
          if (it == sums.end()) throw TestAbort("no correlator sum ends at dump sample " + std::to_string(sample));
          return *it;
        };
        const auto own_sum = at(own);
        const auto matched_sum = at(matched);
        const double x = pair_log[d].acc[kP].i;
        const double y = pair_log[d].acc[kP6].i;
        pure.push_back(peak_log[d].acc[row.tap].i);
        composite.push_back(is_cboc ? a * x + b * y : x + y);
        pure_gain += own_sum.energy[0];
        composite_gain += matched_sum.energy[0];

        // The design's taps are the correlations the gains belong to
        worst_tap = std::max({worst_tap, std::abs(pure.back() - own_sum.i[0]),
                              std::abs(composite.back() - matched_sum.i[0])});
      }
      const cg::LossEstimate e = cg::paired_loss(pure, composite, pure_gain, composite_gain);

      // Print the composite's scatter beside the white-noise figure once per pilot
      if (r == 0) {
        double mean = 0.0;
        double square = 0.0;
        for (double v : composite) {
          mean += v / composite.size();
          square += v * v / composite.size();
        }
        const double count = static_cast<double>(composite.size());
        const double scatter = std::sqrt(std::max(0.0, square - mean * mean) * count / (count - 1.0));
        h.info("%s composite: mean %.0f, scatter %.0f per dump, requantized white noise alone %.0f", pilot_name, mean,
               scatter, std::sqrt(composite_gain / composite.size() * (1.0 + 1.0 / 12.0)));
      }
      const double model = cg::snr_degradation_db(pilot, row.waveform);
      const double diff = e.loss_db - model;
      h.info("%-6s %-24s %9.3f %9.3f %8.3f %8.3f %6d", pilot_name, row.label, e.loss_db, model, diff,
             e.std_error_db, e.dumps);
      worst_diff = std::max(worst_diff, std::abs(diff));
      worst_error = std::max(worst_error, e.std_error_db);
      h.check(std::isfinite(e.loss_db) && std::abs(diff) <= 0.3, "%s on %s: measured %.3f dB, model %.3f dB",
              row.label, pilot_name, e.loss_db, model);
      h.check(e.std_error_db < 0.05, "%s on %s: standard error %.3f dB is not well under 0.1 dB", row.label,
              pilot_name, e.std_error_db);
    }
  }
  h.check(worst_tap <= 1e-6, "taps differ from the replica correlation by %.3g", worst_tap);
  h.info("largest difference %.3f dB (target 0.3), largest standard error %.3f dB", worst_diff, worst_error);
}

namespace {

// Normalized taps of a dump and the combination of the specification
struct Combined {
  int shift = 0;
  int16_t x[cg::kNumTaps][2]{};
  int16_t y[3][2]{};  // E, P, L
};

Combined combine_dump(const cg::DumpRecord &dump) {
  Combined c;
  c.shift = cg::tlp::normalize_shift(dump.acc);
  for (int t = 0; t < cg::kNumTaps; ++t) {
    c.x[t][0] = static_cast<int16_t>(dump.acc[t].i >> c.shift);
    c.x[t][1] = static_cast<int16_t>(dump.acc[t].q >> c.shift);
  }
  const bool combine = dump.settings.tlp_mode & cg::kModeCombine;
  for (int t = 0; t < 3; ++t) {
    for (int rail = 0; rail < 2; ++rail) {
      c.y[t][rail] = combine ? cg::tlp::combine(c.x[kE + t][rail], c.x[kE6 + t][rail], dump.settings.rho,
                                                dump.settings.beta)
                             : c.x[kE + t][rail];
    }
  }
  return c;
}

// TLP results seen on the loop stream, per channel
class ResultLog {
 public:
  explicit ResultLog(Harness &h) : h_(h) {
    h_.set_result_tap([this](const cg::TlpResult &result, const cg::LoopInfo &) {
      results_[result.channel].push_back(result);
    });
  }
  ~ResultLog() { h_.set_result_tap(nullptr); }
  ResultLog(const ResultLog &) = delete;
  ResultLog &operator=(const ResultLog &) = delete;

  const std::vector<cg::TlpResult> &of(int channel) const { return results_[channel]; }

  // Result of the dump that ends on a sample, or none
  const cg::TlpResult *find(int channel, uint64_t sample) const {
    for (const cg::TlpResult &r : results_[channel]) {
      if ((r.sample & 0xFFFFFFFFull) == (sample & 0xFFFFFFFFull)) return &r;
    }
    return nullptr;
  }

 private:
  Harness &h_;
  std::array<std::vector<cg::TlpResult>, cg::kNumChannels> results_;
};

// Largest change of e_c = 2^16 N / D when each rail of E, P and L may be
// off by up to its own radius, plus the truncation
double code_error_bound(const double e[2], const double p[2], const double l[2], double radius_e, double radius_p,
                        double radius_l) {
  const double root2 = std::sqrt(2.0);
  const double p_norm = std::hypot(p[0], p[1]);
  const double delta_norm = std::hypot(l[0] - e[0], l[1] - e[1]);
  const double dp = root2 * radius_p;
  const double dd = root2 * (radius_e + radius_l);
  const double low = p_norm - dp;
  if (low <= 0.0) return 1e30;
  const double exact = ((l[0] - e[0]) * p[0] + (l[1] - e[1]) * p[1]) / (p_norm * p_norm);
  const double numerator = dd * p_norm + delta_norm * dp + dd * dp;
  const double denominator = 2.0 * p_norm * dp + dp * dp;
  return 65536.0 * (numerator + std::abs(exact) * denominator) / (low * low) + 1.0;
}

}  // namespace

void test_dual_combination(Harness &h) {
  // Strong pilots, so that the normalization shifts every dump
  const int cboc = add_galileo(h, 65.0);
  const int tmboc = add_l1c(h, 65.0);

  // CBOC and blanked TMBOC with the dot product and with TM61
  struct Case {
    const char *label;
    int sat;
    ChannelType type;
    uint8_t code_mode;
    int16_t rho;
    int16_t beta;
  };
  const Case cases[4] = {{"CBOC, dot product", cboc, kTypeA, cg::kCodeDot, kCbocRho, kCbocBeta},
                         {"TMBOC blanked, dot product", tmboc, kTypeB, cg::kCodeDot, kUnitWeight, kUnitWeight},
                         {"CBOC, TM61", cboc, kTypeA, cg::kCodeTm61, kCbocRho, kCbocBeta},
                         {"TMBOC blanked, TM61", tmboc, kTypeB, cg::kCodeTm61, kUnitWeight, kUnitWeight}};
  std::vector<ChannelPlan> plans;
  for (int n = 0; n < 4; ++n) {
    ChannelPlan plan;
    plan.channel = 10 * n + 3 * n;
    plan.sat = cases[n].sat;
    plan.settings = settings_for(h.synth().sat(plan.sat));
    plan.settings.pilot_sel = cases[n].type.pilot_sel;
    plan.settings.b6_blank = cases[n].type.b6_blank;
    plan.settings.off_ve = -24;
    plan.settings.off_e = -8;
    plan.settings.off_l = 8;
    plan.settings.off_vl = 24;
    plan.settings.off_e6 = -8;
    plan.settings.off_l6 = 8;
    plan.settings.rho = cases[n].rho;
    plan.settings.beta = cases[n].beta;
    plan.settings.tlp_mode = cg::tlp_mode(cases[n].code_mode, true, cg::kCarrierPll, false, true, false);
    plans.push_back(plan);
  }
  const ResultLog results(h);
  const uint64_t apply = start_all(h, plans);

  // Composite correlators on the same samples, with exact weights
  std::vector<std::unique_ptr<cg::CompositeCorrelator>> references;
  for (const ChannelPlan &plan : plans) {
    const Satellite &sat = h.synth().sat(plan.sat);
    const cg::PilotKind pilot = sat.kind == SignalKind::kGalileoE1 ? cg::PilotKind::kCboc : cg::PilotKind::kTmboc;
    references.push_back(std::make_unique<cg::CompositeCorrelator>(
        pilot_code(sat), open_loop_start(apply, plan.position, plan.settings.b6_invert),
        cg::matched_waveform(pilot), std::vector<int8_t>{plan.settings.off_e, 0, plan.settings.off_l}));
  }
  h.set_strobe_tap([&](const Harness::StrobeSeen &seen) {
    for (auto &reference : references) reference->sample(seen.index, seen.i, seen.q);
  });
  run_until_dumps(h, plans, 10);
  h.set_strobe_tap(nullptr);

  // Let the last dumps through the processor
  h.run_cycles(4000);

  // Every TLP result of the design against the composite correlation
  for (size_t n = 0; n < plans.size(); ++n) {
    const Case &c = cases[n];
    const ChannelPlan &plan = plans[n];
    const cg::LocalWaveform matched = cg::matched_waveform(c.sat == cboc ? cg::PilotKind::kCboc
                                                                         : cg::PilotKind::kTmboc);
    const double rho_error = std::abs(c.rho / 16384.0 - matched.rho);
    const double beta_error = std::abs(c.beta / 16384.0 - matched.beta);
    const bool tm61 = c.code_mode == cg::kCodeTm61;
    int compared = 0;
    int least_shift = 99;
    int most_shift = 0;
    double worst_linear = 0.0;
    double worst_prompt = 0.0;
    double worst_code = 0.0;
    for (const cg::DumpRecord &dump : h.dump_log(plan.channel)) {
      const auto &sums = references[n]->sums();
      const auto sum = std::find_if(sums.begin(), sums.end(), [&](const auto &s) { return s.sample == dump.sample; });
      const cg::TlpResult *result = results.find(plan.channel, dump.sample);
      if (sum == sums.end() || result == nullptr) {
        h.error("%s: dump at sample %llu has %s", c.label, static_cast<unsigned long long>(dump.sample),
                result == nullptr ? "no TLP result" : "no composite correlation");
        continue;
      }

      // The exponent follows the normalization rule
      const int shift = cg::tlp::normalize_shift(dump.acc);
      h.check(result->exponent == shift, "%s: exponent %d, normalization gives %d", c.label, result->exponent,
              shift);
      const double scale = std::ldexp(1.0, result->exponent);
      least_shift = std::min<int>(least_shift, result->exponent);
      most_shift = std::max<int>(most_shift, result->exponent);

      // Each rail of E, P and L: the taps against the composite, and the
      // radius within which the 16-bit combination must fall
      double reference[3][2];
      double radius[3];
      for (int t = 0; t < 3; ++t) {
        radius[t] = 0.0;
        for (int rail = 0; rail < 2; ++rail) {
          reference[t][rail] = rail ? sum->q[t] : sum->i[t];
          const double v = rail ? dump.acc[kE + t].q : dump.acc[kE + t].i;
          const double v6 = rail ? dump.acc[kE6 + t].q : dump.acc[kE6 + t].i;
          const double linear = matched.rho * v + matched.beta * v6;
          worst_linear = std::max(worst_linear, std::abs(linear - reference[t][rail]));
          h.check(std::abs(linear - reference[t][rail]) <= 1e-6 * (1.0 + std::abs(reference[t][rail])),
                  "%s: tap %d rail %d, taps give %.3f, composite %.3f", c.label, t, rail, linear,
                  reference[t][rail]);
          radius[t] = std::max(radius[t], rho_error * std::abs(v) + beta_error * std::abs(v6) +
                                              (std::abs(c.rho) + std::abs(c.beta)) * (scale - 1.0) / 16384.0 +
                                              scale / 2.0 + 1e-9);
        }
      }

      // The design's combined prompt
      const double prompt[2] = {result->prompt_i * scale, result->prompt_q * scale};
      for (int rail = 0; rail < 2; ++rail) {
        const double error = std::abs(prompt[rail] - reference[1][rail]);
        worst_prompt = std::max(worst_prompt, error / radius[1]);
        h.check(error <= radius[1], "%s: prompt rail %d %.1f, composite %.1f, bound %.1f", c.label, rail,
                prompt[rail], reference[1][rail], radius[1]);
      }

      // The design's code error. The dot product takes the combined E and
      // L, so it checks them against the composite too; TM61 takes the
      // uncombined BOC(6,1) pair and the uncombined prompt.
      double expected;
      double bound;
      if (tm61) {
        const double e6[2] = {static_cast<double>(dump.acc[kE6].i), static_cast<double>(dump.acc[kE6].q)};
        const double p[2] = {static_cast<double>(dump.acc[kP].i), static_cast<double>(dump.acc[kP].q)};
        const double l6[2] = {static_cast<double>(dump.acc[kL6].i), static_cast<double>(dump.acc[kL6].q)};
        const double d = p[0] * p[0] + p[1] * p[1];
        expected = d > 0.0 ? 65536.0 * ((l6[0] - e6[0]) * p[0] + (l6[1] - e6[1]) * p[1]) / d : 0.0;
        bound = code_error_bound(e6, p, l6, scale, scale, scale);
      } else {
        const double d = reference[1][0] * reference[1][0] + reference[1][1] * reference[1][1];
        expected = d > 0.0 ? 65536.0 *
                                 ((reference[2][0] - reference[0][0]) * reference[1][0] +
                                  (reference[2][1] - reference[0][1]) * reference[1][1]) /
                                 d
                           : 0.0;
        bound = code_error_bound(reference[0], reference[1], reference[2], radius[0], radius[1], radius[2]);
      }
      expected = std::clamp(expected, -131072.0, 131071.0);
      const double code_error = std::abs(result->code_error - expected);
      worst_code = std::max(worst_code, code_error / bound);
      h.check(code_error <= bound, "%s: code error %d, composite gives %.1f, bound %.1f", c.label,
              result->code_error, expected, bound);
      ++compared;
    }
    h.check(compared >= 10, "%s: only %d dumps compared", c.label, compared);
    h.check(results.of(plan.channel).size() == h.dump_log(plan.channel).size(), "%s: %zu TLP results for %zu dumps",
            c.label, results.of(plan.channel).size(), h.dump_log(plan.channel).size());
    h.info("%-28s %d results, shifts %d to %d, taps against composite %.2g, prompt %.2f and code error %.2f of "
           "their bounds",
           c.label, compared, least_shift, most_shift, worst_linear, worst_prompt, worst_code);
  }
}

void test_multipath_discriminators(Harness &h) {
  const double cn0 = 48.0;
  const double echo_amplitude = 0.5;
  const double delays[6] = {0.05, 0.1, 0.2, 0.35, 0.5, 1.0};
  const double phases[2] = {0.0, 0.5};
  const double step = 1.0 / 64.0;
  const int dumps = 16;

  // Settings of the dot-product and double-delta channels
  auto settings = [&](int sat, uint8_t code_mode) {
    cg::Settings set = settings_for(h.synth().sat(sat));
    set.pilot_sel = 0;
    set.off_ve = -8;
    set.off_e = -4;
    set.off_l = 4;
    set.off_vl = 8;
    set.off_e6 = -4;
    set.off_l6 = 4;
    set.rho = kCbocRho;
    set.beta = kCbocBeta;
    set.tlp_mode = cg::tlp_mode(code_mode, true, cg::kCarrierPll, false, true, false);
    return set;
  };
  const uint8_t modes[2] = {cg::kCodeDot, cg::kCodeDoubleDelta};

  // One clean satellite gives the discriminator gain from prompts a
  // sixty-fourth of a chip either side
  std::vector<ChannelPlan> plans;
  const int clean = add_galileo(h, cn0);
  for (int m = 0; m < 2; ++m) {
    for (int k = -1; k <= 1; ++k) {
      ChannelPlan plan;
      plan.channel = 34 + 3 * m + (k + 1);
      plan.sat = clean;
      plan.settings = settings(clean, modes[m]);
      plan.offset = k * step;
      plans.push_back(plan);
    }
  }

  // Reflected paths at half the direct amplitude, in phase and opposed
  std::vector<int> echo_sats;
  for (double phase : phases) {
    for (double delay : delays) {
      const int sat = add_galileo(h, cn0);
      Satellite &s = h.synth().sat(sat);
      s.echo_delay_chips = delay;
      s.echo_amplitude = echo_amplitude;
      s.echo_phase_cycles = phase;
      for (int m = 0; m < 2; ++m) {
        ChannelPlan plan;
        plan.channel = 2 * static_cast<int>(echo_sats.size()) + m;
        plan.sat = sat;
        plan.settings = settings(sat, modes[m]);
        plans.push_back(plan);
      }
      echo_sats.push_back(sat);
    }
  }
  h.info("%zu satellites at %.0f dB-Hz, %zu with a reflected path of amplitude %.2f", echo_sats.size() + 1, cn0,
         echo_sats.size(), echo_amplitude);
  const ResultLog results(h);
  start_all(h, plans);
  run_until_dumps(h, plans, dumps + 1);
  h.run_cycles(4000);

  // Code error of the design against the double-precision twin on every
  // dump, and the mean error after the partial first dump
  cg::TlpModel coefs;
  cg::TlpTwin twin(coefs);
  std::vector<double> mean_fixed(cg::kNumChannels, 0.0), mean_twin(cg::kNumChannels, 0.0);
  std::vector<double> spread(cg::kNumChannels, 0.0);
  int compared = 0;
  double worst_ratio = 0.0;
  for (const ChannelPlan &plan : plans) {
    const auto &log = h.dump_log(plan.channel);
    std::vector<double> errors;
    for (int d = 0; d <= dumps; ++d) {
      const cg::DumpRecord &dump = log[d];
      const cg::TlpResult *seen = results.find(plan.channel, dump.sample);
      if (seen == nullptr) {
        h.error("channel %d dump %d: no TLP result", plan.channel, d);
        continue;
      }
      const cg::TlpResult &fixed = *seen;
      const cg::TwinResult exact = twin.process(dump);

      // Error bound from the 16-bit taps: each combined rail is within
      // three units of the exact value, and the shifted very early and
      // very late difference adds one and a half
      const Combined c = combine_dump(dump);
      const bool double_delta = (dump.settings.tlp_mode & 3) == cg::kCodeDoubleDelta;
      const double unit = double_delta ? 4.5 : 3.0;
      double prompt = 0.0, delta = 0.0;
      for (int rail = 0; rail < 2; ++rail) {
        double difference = c.y[2][rail] - c.y[0][rail];
        if (double_delta) difference -= (c.x[kVl][rail] - c.x[kVe][rail]) >> 1;
        prompt += c.y[1][rail] * static_cast<double>(c.y[1][rail]);
        delta += difference * difference;
      }
      prompt = std::sqrt(prompt);
      delta = std::sqrt(delta);
      const double bound =
          prompt > 0.0 ? 65536.0 * std::sqrt(2.0) * unit * (2.0 * prompt + 3.0 * delta) / (prompt * prompt) + 2.0
                       : 0.0;
      const double expected = std::clamp(exact.code_error, -131072.0, 131071.0);
      const double error = std::abs(fixed.code_error - expected);
      worst_ratio = std::max(worst_ratio, bound > 0.0 ? error / bound : 0.0);
      h.check(error <= bound, "channel %d dump %d: code error %d, twin %.1f, bound %.1f", plan.channel, d,
              fixed.code_error, exact.code_error, bound);
      ++compared;
      if (d == 0) continue;
      errors.push_back(fixed.code_error);
      mean_fixed[plan.channel] += fixed.code_error / static_cast<double>(dumps);
      mean_twin[plan.channel] += exact.code_error / static_cast<double>(dumps);
    }
    for (double e : errors) spread[plan.channel] += (e - mean_fixed[plan.channel]) * (e - mean_fixed[plan.channel]);
    spread[plan.channel] = std::sqrt(spread[plan.channel] / (dumps - 1) / dumps);
  }
  h.info("%d dumps, code error within %.2f of its bound", compared, worst_ratio);

  // Gain per chip of each discriminator; a positive error means the
  // incoming code is ahead, so the error falls as the prompt moves ahead
  double gain[2], gain_twin[2];
  for (int m = 0; m < 2; ++m) {
    const int base = 34 + 3 * m;
    gain[m] = (mean_fixed[base] - mean_fixed[base + 2]) / (2.0 * step);
    gain_twin[m] = (mean_twin[base] - mean_twin[base + 2]) / (2.0 * step);
    const double lag = -mean_fixed[base + 1] / gain[m];
    h.info("%s: gain %.4g per chip (twin %.4g), lag without reflection %.4f chip",
           m ? "double delta" : "dot product", gain[m], gain_twin[m], lag);
    h.check(gain[m] > 0.0, "%s: discriminator gain is not positive", m ? "double delta" : "dot product");
    h.check(std::abs(lag) < 0.01, "%s: lag of %.4f chip without a reflection", m ? "double delta" : "dot product",
            lag);
  }

  // Multipath error envelope: the delay by which each discriminator would
  // settle behind the direct path, in chips and metres
  const double metres_per_chip = 299792458.0 / 1.023e6;
  h.info("%8s %6s %10s %10s %10s %10s %10s %10s", "delay", "phase", "dot", "dot twin", "dot m", "dd", "dd twin",
         "dd m");
  for (size_t n = 0; n < echo_sats.size(); ++n) {
    const Satellite &s = h.synth().sat(echo_sats[n]);
    const int dot = static_cast<int>(2 * n);
    const int dd = dot + 1;
    const double dot_lag = -mean_fixed[dot] / gain[0];
    const double dd_lag = -mean_fixed[dd] / gain[1];
    h.info("%8.3f %6.2f %10.4f %10.4f %10.2f %10.4f %10.4f %10.2f", s.echo_delay_chips, s.echo_phase_cycles, dot_lag,
           -mean_twin[dot] / gain_twin[0], dot_lag * metres_per_chip, dd_lag, -mean_twin[dd] / gain_twin[1],
           dd_lag * metres_per_chip);
    h.info("%8s %6s %10.4f %10s %10s %10.4f", "", "+/-", spread[dot] / gain[0], "", "", spread[dd] / gain[1]);
  }
}

}  // namespace tb
