// Paired SNR loss estimator

#pragma once

#include <vector>

namespace cg {

// Loss of a pure replica against the matched composite, from in-phase
// rails of the same dumps and the noise gain (sum of r^2 over the wiped
// samples) of each replica over those dumps
struct LossEstimate {
  double loss_db = 0.0;
  double std_error_db = 0.0;
  double signal_ratio = 0.0;  // mean pure over mean composite
  double energy_ratio = 0.0;  // composite noise gain over pure noise gain
  int dumps = 0;
};

// The white noise after the requantizer gives every rail a variance of
// sigma^2 times its noise gain, so the noise ratio is exact and only the
// signal ratio carries an error. Its standard error is the delta-method
// one of a ratio of paired means, from the scatter of pure - g composite.
LossEstimate paired_loss(const std::vector<double> &pure, const std::vector<double> &composite, double pure_energy,
                         double composite_energy);

}  // namespace cg
