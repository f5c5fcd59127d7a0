// Replica performance tests

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdlib>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "cg_composite.h"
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

// Run length of the SNR test in milliseconds, a third with the satellites
// on and two thirds with noise alone. The CG_SNR_MS environment variable
// sets another length, up to 900 ms, which the watchdog allows.
uint64_t snr_run_ms() {
  const char *text = std::getenv("CG_SNR_MS");
  if (text == nullptr) return 48;
  return std::clamp<uint64_t>(std::strtoull(text, nullptr, 10), 12, 900);
}

// Replica kinds of the SNR test
enum ReplicaKind { kBoc11, kBoc61, kBoc11Blanked, kBoc61Blanked, kCboc, kTmboc };

// Channel types: pilot_sel and BOC(6,1) blanking of each
struct ChannelType {
  uint8_t pilot_sel;
  bool b6_blank;
};
constexpr ChannelType kTypeA = {0, false};
constexpr ChannelType kTypeB = {2, true};
constexpr ChannelType kTypeC = {1, true};
constexpr ChannelType kTypeD = {3, false};

ReplicaKind pilot_kind(uint8_t pilot_sel) {
  static const ReplicaKind kinds[4] = {kBoc11, kBoc61, kBoc11Blanked, kBoc61Blanked};
  return kinds[pilot_sel & 3];
}

ReplicaKind boc61_kind(bool blank) { return blank ? kBoc61Blanked : kBoc61; }

// Series of one tap rail over the dumps, and the kind of replica behind it
struct Series {
  ReplicaKind kind;
  std::vector<double> values;
};

double mean_without(const std::vector<double> &values, int skip) {
  double sum = 0.0;
  int count = 0;
  for (size_t d = 0; d < values.size(); ++d) {
    if (static_cast<int>(d) == skip) continue;
    sum += values[d];
    ++count;
  }
  return sum / count;
}

// Noise variance of a replica kind, pooled over every series of that kind,
// each about its own mean, leaving out one dump (none with skip -1)
double pooled_variance(const std::vector<Series> &series, ReplicaKind kind, int skip) {
  double sum = 0.0;
  double degrees = 0.0;
  for (const Series &s : series) {
    if (s.kind != kind) continue;
    const double mean = mean_without(s.values, skip);
    for (size_t d = 0; d < s.values.size(); ++d) {
      if (static_cast<int>(d) != skip) sum += (s.values[d] - mean) * (s.values[d] - mean);
    }
    degrees += static_cast<double>(s.values.size()) - (skip >= 0 ? 2.0 : 1.0);
  }
  return sum / degrees;
}

// Squared mean of a prompt series, less the bias its own scatter adds
double signal_power(const std::vector<double> &values, int skip) {
  const double mean = mean_without(values, skip);
  double scatter = 0.0;
  int count = 0;
  for (size_t d = 0; d < values.size(); ++d) {
    if (static_cast<int>(d) == skip) continue;
    scatter += (values[d] - mean) * (values[d] - mean);
    ++count;
  }
  return mean * mean - scatter / (count - 1) / count;
}

// Delete-one jackknife standard error of an estimate over n units
double jackknife_error(int units, const std::function<double(int)> &estimate) {
  std::vector<double> partial(units);
  double mean = 0.0;
  for (int d = 0; d < units; ++d) mean += (partial[d] = estimate(d)) / units;
  double spread = 0.0;
  for (double value : partial) spread += (value - mean) * (value - mean);
  return std::sqrt(spread * (units - 1) / units);
}

// One row of the SNR table
struct LossRow {
  const char *label;
  cg::PilotKind pilot;
  ReplicaKind kind;
  int peak_channel;
  int peak_tap;
  cg::LocalWaveform waveform;
};

}  // namespace

void test_replica_snr_loss(Harness &h) {
  const uint64_t run_ms = snr_run_ms();
  const int signal_ms = static_cast<int>(run_ms / 3);
  const int noise_ms = static_cast<int>(run_ms - run_ms / 3);
  const double cn0 = 62.0;
  const int cboc = add_galileo(h, cn0);
  const int tmboc = add_l1c(h, cn0);
  const int sats[2] = {cboc, tmboc};
  h.info("CBOC and TMBOC pilots at %.0f dB-Hz for %d ms, then noise alone for %d ms", cn0, signal_ms, noise_ms);

  // Four peak channels per satellite on the true code phase, one per
  // channel type, and sixteen more of types A and B 5 to 170 chips off it
  std::vector<ChannelPlan> plans;
  for (int s = 0; s < 2; ++s) {
    for (int j = 0; j < 20; ++j) {
      static const ChannelType types[4] = {kTypeA, kTypeB, kTypeC, kTypeD};
      const ChannelType type = j < 4 ? types[j] : types[j % 2];
      ChannelPlan plan;
      plan.channel = 20 * s + j;
      plan.sat = sats[s];
      plan.settings = settings_for(h.synth().sat(sats[s]));
      plan.settings.pilot_sel = type.pilot_sel;
      plan.settings.b6_blank = type.b6_blank;
      plan.settings.off_ve = -96;
      plan.settings.off_e = -32;
      plan.settings.off_l = 32;
      plan.settings.off_vl = 96;
      plan.settings.off_e6 = -32;
      plan.settings.off_l6 = 32;
      plan.offset = j < 4 ? 0.0 : 5.5 + 11.0 * (j - 4);
      plans.push_back(plan);
    }
  }
  start_all(h, plans);

  // Signal phase
  run_until_dumps(h, plans, signal_ms + 1);

  // Switch the satellites off. Samples already in flight still carry them,
  // so the noise phase starts 64 samples later.
  for (int sat : sats) h.synth().sat(sat).enabled = false;
  const uint64_t noise_from = h.sample() + 64;
  h.info("satellites off from sample %llu", static_cast<unsigned long long>(noise_from));
  std::vector<size_t> first_noise(plans.size());
  run_until_dumps(h, plans, signal_ms + noise_ms + 4);
  for (size_t n = 0; n < plans.size(); ++n) {
    const auto &log = h.dump_log(plans[n].channel);
    size_t d = 1;
    while (d < log.size() && log[d - 1].sample < noise_from) ++d;
    first_noise[n] = d;
  }
  h.run_until(
      [&] {
        for (size_t n = 0; n < plans.size(); ++n) {
          if (h.dump_log(plans[n].channel).size() < first_noise[n] + noise_ms) return false;
        }
        return true;
      },
      (noise_ms + 4) * 520'000, "noise dumps");

  // Taps that carry the same replica at the same position agree
  int mismatches = 0;
  for (int s = 0; s < 2; ++s) {
    const auto &a_log = h.dump_log(20 * s + 0);
    const auto &b_log = h.dump_log(20 * s + 1);
    const auto &c_log = h.dump_log(20 * s + 2);
    const auto &d_log = h.dump_log(20 * s + 3);
    const size_t count = std::min({a_log.size(), b_log.size(), c_log.size(), d_log.size()});
    for (size_t d = 0; d < count; ++d) {
      mismatches += !(c_log[d].acc[kP] == a_log[d].acc[kP6]) + !(c_log[d].acc[kP] == d_log[d].acc[kP6]);
      mismatches += !(d_log[d].acc[kP] == b_log[d].acc[kP6]) + !(d_log[d].acc[kP] == c_log[d].acc[kP6]);
    }
  }
  h.check(mismatches == 0, "%d dumps differ between taps that carry the same replica", mismatches);

  // Noise series of types A and B, with the composites formed from the
  // pilot and BOC(6,1) taps at the same offsets
  const double a = std::sqrt(10.0 / 11.0);
  const double b = std::sqrt(1.0 / 11.0);
  std::vector<Series> noise;
  for (size_t n = 0; n < plans.size(); ++n) {
    const cg::Settings &set = plans[n].settings;
    const bool type_a = set.pilot_sel == kTypeA.pilot_sel;
    const bool type_b = set.pilot_sel == kTypeB.pilot_sel;
    if (!type_a && !type_b) continue;
    const auto &log = h.dump_log(plans[n].channel);
    for (int rail = 0; rail < 2; ++rail) {
      auto series = [&](ReplicaKind kind, const std::function<double(const cg::DumpRecord &)> &value) {
        Series s{kind, {}};
        for (int d = 0; d < noise_ms; ++d) s.values.push_back(value(log[first_noise[n] + d]));
        noise.push_back(s);
      };
      auto tap = [rail](const cg::DumpRecord &dump, int t) {
        return static_cast<double>(rail ? dump.acc[t].q : dump.acc[t].i);
      };
      for (int t = kVe; t <= kVl; ++t) {
        series(pilot_kind(set.pilot_sel), [&](const cg::DumpRecord &dump) { return tap(dump, t); });
      }
      for (int t = kE6; t <= kL6; ++t) {
        series(boc61_kind(set.b6_blank), [&](const cg::DumpRecord &dump) { return tap(dump, t); });
      }
      for (int t = kE; t <= kL; ++t) {
        series(type_a ? kCboc : kTmboc, [&](const cg::DumpRecord &dump) {
          return type_a ? a * tap(dump, t) + b * tap(dump, t + 4) : tap(dump, t) + tap(dump, t + 4);
        });
      }
    }
  }

  // Rows: every pure replica on both pilots
  std::vector<LossRow> rows;
  for (int s = 0; s < 2; ++s) {
    const cg::PilotKind pilot = s == 0 ? cg::PilotKind::kCboc : cg::PilotKind::kTmboc;
    const int base = 20 * s;
    rows.push_back({"pilot BOC(1,1)", pilot, kBoc11, base + 0, kP, cg::pilot_tap_waveform(0)});
    rows.push_back({"pilot BOC(6,1)", pilot, kBoc61, base + 2, kP, cg::pilot_tap_waveform(1)});
    rows.push_back({"pilot BOC(1,1) blanked", pilot, kBoc11Blanked, base + 1, kP, cg::pilot_tap_waveform(2)});
    rows.push_back({"pilot BOC(6,1) blanked", pilot, kBoc61Blanked, base + 3, kP, cg::pilot_tap_waveform(3)});
    rows.push_back({"BOC(6,1) taps", pilot, kBoc61, base + 0, kP6, cg::boc61_tap_waveform(false)});
    rows.push_back({"BOC(6,1) taps blanked", pilot, kBoc61Blanked, base + 1, kP6, cg::boc61_tap_waveform(true)});
  }

  // Loss of each row against the matched composite of the same samples.
  // The standard error is a delete-one-millisecond jackknife within each
  // phase, the two variances added.
  h.info("%-6s %-24s %9s %9s %8s %8s %8s %8s", "pilot", "replica", "measured", "model", "diff", "std err", "signal",
         "noise");
  double worst_diff = 0.0;
  double worst_error = 0.0;
  for (const LossRow &row : rows) {
    const bool is_cboc = row.pilot == cg::PilotKind::kCboc;
    const char *pilot_name = is_cboc ? "CBOC" : "TMBOC";
    const auto &peak_log = h.dump_log(row.peak_channel);
    const auto &pair_log = h.dump_log(is_cboc ? 0 : 21);
    std::vector<double> peak, composite;
    for (int d = 1; d <= signal_ms; ++d) {
      peak.push_back(peak_log[d].acc[row.peak_tap].i);
      const double x = pair_log[d].acc[kP].i;
      const double y = pair_log[d].acc[kP6].i;
      composite.push_back(is_cboc ? a * x + b * y : x + y);
    }
    const ReplicaKind composite_kind = is_cboc ? kCboc : kTmboc;
    auto loss = [&](int skip_signal, int skip_noise) {
      const double gain = signal_power(peak, skip_signal) / signal_power(composite, skip_signal);
      return db(gain * pooled_variance(noise, composite_kind, skip_noise) /
                pooled_variance(noise, row.kind, skip_noise));
    };
    const double measured = loss(-1, -1);
    const double signal_error = jackknife_error(signal_ms, [&](int d) { return loss(d, -1); });
    const double noise_error = jackknife_error(noise_ms, [&](int d) { return loss(-1, d); });
    const double std_error = std::hypot(signal_error, noise_error);
    const double model = cg::snr_degradation_db(row.pilot, row.waveform);
    const double diff = measured - model;
    h.info("%-6s %-24s %9.3f %9.3f %8.3f %8.3f %8.3f %8.3f", pilot_name, row.label, measured, model, diff, std_error,
           signal_error, noise_error);
    worst_diff = std::max(worst_diff, std::abs(diff));
    worst_error = std::max(worst_error, std_error);
    h.check(std::isfinite(measured) && std::abs(diff) <= 0.3, "%s on %s: measured %.3f dB, model %.3f dB",
            row.label, pilot_name, measured, model);
    h.check(std_error < 0.05, "%s on %s: standard error %.3f dB is not well under 0.1 dB", row.label, pilot_name,
            std_error);
  }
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

  // Every combined E, P and L against the composite correlation
  for (size_t n = 0; n < plans.size(); ++n) {
    const Case &c = cases[n];
    const ChannelPlan &plan = plans[n];
    const cg::LocalWaveform matched = cg::matched_waveform(c.sat == cboc ? cg::PilotKind::kCboc
                                                                         : cg::PilotKind::kTmboc);
    const double rho_error = std::abs(c.rho / 16384.0 - matched.rho);
    const double beta_error = std::abs(c.beta / 16384.0 - matched.beta);
    cg::TlpModel tlp;
    int compared = 0;
    int least_shift = 99;
    int most_shift = 0;
    double worst_ratio = 0.0;
    double worst_linear = 0.0;
    for (const cg::DumpRecord &dump : h.dump_log(plan.channel)) {
      const auto &sums = references[n]->sums();
      const auto sum = std::find_if(sums.begin(), sums.end(), [&](const auto &s) { return s.sample == dump.sample; });
      if (sum == sums.end()) {
        h.error("%s: no composite correlation ends at dump sample %llu", c.label,
                static_cast<unsigned long long>(dump.sample));
        continue;
      }
      const Combined combined = combine_dump(dump);
      const double scale = std::ldexp(1.0, combined.shift);
      least_shift = std::min(least_shift, combined.shift);
      most_shift = std::max(most_shift, combined.shift);
      for (int t = 0; t < 3; ++t) {
        for (int rail = 0; rail < 2; ++rail) {
          const double reference = rail ? sum->q[t] : sum->i[t];
          const double v = rail ? dump.acc[kE + t].q : dump.acc[kE + t].i;
          const double v6 = rail ? dump.acc[kE6 + t].q : dump.acc[kE6 + t].i;

          // Both taps together are the composite replica
          const double linear = matched.rho * v + matched.beta * v6;
          worst_linear = std::max(worst_linear, std::abs(linear - reference));
          h.check(std::abs(linear - reference) <= 1e-6 * (1.0 + std::abs(reference)),
                  "%s: tap %d rail %d, taps give %.3f, composite %.3f", c.label, t, rail, linear, reference);

          // The 16-bit combination, within its weight rounding, the
          // normalization shift and the final rounding
          const double bound = rho_error * std::abs(v) + beta_error * std::abs(v6) +
                               (std::abs(c.rho) + std::abs(c.beta)) * (scale - 1.0) / 16384.0 + scale / 2.0 + 1e-9;
          const double error = std::abs(combined.y[t][rail] * scale - reference);
          worst_ratio = std::max(worst_ratio, error / bound);
          h.check(error <= bound, "%s: tap %d rail %d, combined %.1f, composite %.1f, bound %.1f", c.label, t, rail,
                  combined.y[t][rail] * scale, reference, bound);
        }
      }

      // The loop model's prompt is the same combination
      const cg::TlpResult result = tlp.process(dump);
      h.check(result.exponent == combined.shift && result.prompt_i == combined.y[1][0] &&
                  result.prompt_q == combined.y[1][1],
              "%s: TLP model prompt (%d, %d) << %d, combination (%d, %d) << %d", c.label, result.prompt_i,
              result.prompt_q, result.exponent, combined.y[1][0], combined.y[1][1], combined.shift);
      ++compared;
    }
    h.check(compared >= 10, "%s: only %d dumps compared", c.label, compared);
    h.info("%-28s %d dumps, shifts %d to %d, taps against composite %.2g, combination error %.2f of its bound",
           c.label, compared, least_shift, most_shift, worst_linear, worst_ratio);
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
  start_all(h, plans);
  run_until_dumps(h, plans, dumps + 1);

  // Code error of the loop model against the double-precision twin on
  // every dump, and the mean error after the partial first dump
  cg::TlpModel tlp;
  cg::TlpTwin twin(tlp);
  std::vector<double> mean_fixed(cg::kNumChannels, 0.0), mean_twin(cg::kNumChannels, 0.0);
  std::vector<double> spread(cg::kNumChannels, 0.0);
  int compared = 0;
  double worst_ratio = 0.0;
  for (const ChannelPlan &plan : plans) {
    const auto &log = h.dump_log(plan.channel);
    std::vector<double> errors;
    for (int d = 0; d <= dumps; ++d) {
      const cg::DumpRecord &dump = log[d];
      const cg::TlpResult fixed = tlp.process(dump);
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
