// Paired SNR loss estimator on the model

#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>
#include <vector>

#include "cg_composite.h"
#include "cg_model.h"
#include "cg_snr_estimate.h"
#include "synth.h"

namespace {

using tb::SignalKind;

int passed = 0;
double noise_sigma = 16.0;
uint8_t requantizer_scale = 16;
int failed = 0;

void check(bool condition, const std::string &what) {
  if (condition) {
    ++passed;
  } else {
    ++failed;
    std::printf("FAIL %s\n", what.c_str());
  }
}

// Replicas of the rows, as pilot_sel 0 to 3
const char *const kReplicaNames[4] = {"BOC(1,1)", "BOC(6,1)", "BOC(1,1) blanked", "BOC(6,1) blanked"};

struct RunResult {
  cg::LossEstimate rows[2][4];  // pilot, replica
};

RunResult run_pilot(uint64_t seed, double cn0, int signal_ms, uint8_t fe_scale, int only);

// One seeded run of each pilot alone, without its data component, every
// replica on its own correlator beside the matched composite on the same
// samples. The other pilot and the data component would add their code
// cross-correlation, which grows with the signal as the noise does not.
// The Doppler is kept at 1.5 to 4 kHz either way. Below that, the
// pure-to-composite ratio wanders over whole dumps and the spread exceeds
// the own error, most likely because the sample grid then drifts slowly
// past the BOC(6,1) edges.
RunResult run_once(uint64_t seed, double cn0, int signal_ms, uint8_t fe_scale) {
  RunResult result;
  for (int p = 0; p < 2; ++p) {
    const RunResult one = run_pilot(seed, cn0, signal_ms, fe_scale, p);
    for (int r = 0; r < 4; ++r) result.rows[p][r] = one.rows[p][r];
  }
  return result;
}

RunResult run_pilot(uint64_t seed, double cn0, int signal_ms, uint8_t fe_scale, int only) {
  tb::Synth synth(seed);
  synth.set_noise_sigma(noise_sigma);
  std::mt19937_64 rng(seed * 7919 + 11);
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  const int sats[2] = {synth.add_satellite(SignalKind::kGalileoE1, 4, 25),
                       synth.add_satellite(SignalKind::kGpsL1c, 10, 25)};
  for (int sat : sats) {
    tb::Satellite &s = synth.sat(sat);
    s.cn0_dbhz = cn0;
    s.doppler_hz = (unit(rng) < 0.5 ? -1.0 : 1.0) * (1500.0 + 2500.0 * unit(rng));
    s.code_phase_chips = s.code_length() * unit(rng);
    s.carrier_phase_cycles = unit(rng);
    s.first_period = 1000 + static_cast<uint32_t>(rng() % 100000);
    s.data_enabled = false;
  }
  synth.sat(sats[1 - only]).enabled = false;

  // Correlators: four pure replicas and the matched one per pilot
  const uint64_t apply = 1000;
  std::vector<cg::CompositeCorrelator> correlators;
  for (int p = 0; p < 2; ++p) {
    const tb::Satellite &s = synth.sat(sats[p]);
    const tb::HandoffPosition pos = synth.position_at(sats[p], apply);
    cg::PilotCode code;
    code.chips = s.pilot_code;
    code.overlay = s.overlay;
    code.mask = tb::kTmbocMask;
    code.code_ms = static_cast<uint8_t>(s.code_ms);
    cg::OpenLoopStart start;
    start.apply = apply;
    start.carr_phase = pos.carr_phase;
    start.carr_freq = pos.carr_freq;
    start.code_freq = pos.code_freq;
    start.code_frac = pos.code_frac;
    start.chip_in_ms = pos.chip_in_ms;
    start.ms_in_code = pos.ms_in_code;
    start.overlay_index = pos.overlay_index;
    start.b6_invert = s.kind == SignalKind::kGalileoE1;
    for (uint8_t sel = 0; sel < 4; ++sel) {
      correlators.emplace_back(code, start, cg::pilot_tap_waveform(sel), std::vector<int8_t>{0});
    }
    const cg::PilotKind kind = p == 0 ? cg::PilotKind::kCboc : cg::PilotKind::kTmboc;
    correlators.emplace_back(code, start, cg::matched_waveform(kind), std::vector<int8_t>{0});
  }

  // Feed requantized samples until every correlator has its dumps. The
  // TMBOC pilot is measured after the CBOC phase, as the top-level test
  // does, because the estimate depends on the time since the handoff.
  const size_t skip = only == 1 ? static_cast<size_t>(signal_ms) + 2 : 0;
  const size_t wanted = static_cast<size_t>(signal_ms) + 1 + skip;
  for (uint64_t n = 0;; ++n) {
    int8_t i = 0;
    int8_t q = 0;
    synth.next(i, q);
    const int8_t ri = cg::requantize(i, fe_scale);
    const int8_t rq = cg::requantize(q, fe_scale);
    bool done = true;
    for (int c = 5 * only; c < 5 * only + 5; ++c) {
      correlators[c].sample(n, ri, rq);
      done = done && correlators[c].sums().size() >= wanted;
    }
    if (done) break;
  }

  // Estimate from full dumps only
  RunResult result;
  for (int p = only; p == only; ++p) {
    const auto &matched = correlators[5 * p + 4].sums();
    for (int r = 0; r < 4; ++r) {
      const auto &pure = correlators[5 * p + r].sums();
      std::vector<double> x, y;
      double pure_energy = 0.0;
      double matched_energy = 0.0;
      for (size_t d = 1 + skip; d < wanted; ++d) {
        x.push_back(pure[d].i[0]);
        y.push_back(matched[d].i[0]);
        pure_energy += pure[d].energy[0];
        matched_energy += matched[d].energy[0];
      }
      result.rows[p][r] = cg::paired_loss(x, y, pure_energy, matched_energy);
    }
  }
  return result;
}

}  // namespace

int main(int argc, char **argv) {
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  const int seeds = argc > 1 ? std::atoi(argv[1]) : 30;
  const int signal_ms = argc > 2 ? std::atoi(argv[2]) : 10;
  std::vector<double> levels = {86.0};
  if (argc > 3) {
    levels.clear();
    for (int a = 3; a < argc; ++a) levels.push_back(std::atof(argv[a]));
  }
  if (const char *text = std::getenv("CG_NOISE_SIGMA")) noise_sigma = std::atof(text);
  if (const char *text = std::getenv("CG_FE_SCALE")) requantizer_scale = static_cast<uint8_t>(std::atoi(text));
  std::printf("paired loss estimator: %d seeds of %d ms per level\n", seeds, signal_ms);

  for (double cn0 : levels) {
    double sum[2][4] = {};
    double square[2][4] = {};
    double error_sum[2][4] = {};
    for (int s = 0; s < seeds; ++s) {
      const RunResult run = run_once(static_cast<uint64_t>(s) + 1, cn0, signal_ms, requantizer_scale);
      if ((s + 1) % 10 == 0) std::printf("%.0f dB-Hz: %d of %d seeds\n", cn0, s + 1, seeds);
      for (int p = 0; p < 2; ++p) {
        for (int r = 0; r < 4; ++r) {
          sum[p][r] += run.rows[p][r].loss_db;
          square[p][r] += run.rows[p][r].loss_db * run.rows[p][r].loss_db;
          error_sum[p][r] += run.rows[p][r].std_error_db;
        }
      }
    }

    // Mean against the expression, and the seed spread against the
    // estimator's own standard error
    std::printf("%.0f dB-Hz\n%-6s %-18s %9s %9s %8s %9s %9s %7s\n", cn0, "pilot", "replica", "mean", "model", "diff",
                "spread", "std err", "ratio");
    for (int p = 0; p < 2; ++p) {
      const cg::PilotKind kind = p == 0 ? cg::PilotKind::kCboc : cg::PilotKind::kTmboc;
      for (int r = 0; r < 4; ++r) {
        const double mean = sum[p][r] / seeds;
        const double spread = std::sqrt(std::max(0.0, (square[p][r] - seeds * mean * mean) / (seeds - 1)));
        const double error = error_sum[p][r] / seeds;
        const double model = cg::snr_degradation_db(kind, cg::pilot_tap_waveform(static_cast<uint8_t>(r)));
        const double diff = mean - model;
        std::printf("%-6s %-18s %9.3f %9.3f %8.3f %9.3f %9.3f %7.2f\n", p ? "TMBOC" : "CBOC", kReplicaNames[r], mean,
                    model, diff, spread, error, spread / error);
        const std::string row = std::string(p ? "TMBOC " : "CBOC ") + kReplicaNames[r] + " at " +
                                std::to_string(static_cast<int>(cn0)) + " dB-Hz";

        // Unbiased within four standard errors of the mean. The own error
        // must not understate the seed spread; it may overstate it a little
        // where the replica is close to the composite.
        check(std::abs(diff) <= 4.0 * spread / std::sqrt(seeds) + 0.02, row + ": mean off the expression");
        check(spread / error > 0.6 && spread / error < 1.33, row + ": standard error does not match the spread");
      }
    }
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
