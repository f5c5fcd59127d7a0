// Paired SNR loss estimator

#include "cg_snr_estimate.h"

#include <cmath>
#include <limits>

namespace cg {

LossEstimate paired_loss(const std::vector<double> &pure, const std::vector<double> &composite, double pure_energy,
                         double composite_energy) {
  LossEstimate e;
  const size_t count = std::min(pure.size(), composite.size());
  e.dumps = static_cast<int>(count);
  if (count < 2 || pure_energy <= 0.0 || composite_energy <= 0.0) {
    e.loss_db = e.std_error_db = std::numeric_limits<double>::quiet_NaN();
    return e;
  }

  // Ratio of the paired means
  double pure_mean = 0.0;
  double composite_mean = 0.0;
  for (size_t d = 0; d < count; ++d) {
    pure_mean += pure[d] / count;
    composite_mean += composite[d] / count;
  }
  const double g = pure_mean / composite_mean;

  // Scatter of the residual; the shared noise cancels in part
  double scatter = 0.0;
  for (size_t d = 0; d < count; ++d) {
    const double residual = pure[d] - g * composite[d];
    scatter += residual * residual;
  }
  const double g_error = std::sqrt(scatter / (count - 1) / count) / std::abs(composite_mean);

  e.signal_ratio = g;
  e.energy_ratio = composite_energy / pure_energy;
  e.loss_db = 20.0 * std::log10(std::abs(g)) + 10.0 * std::log10(e.energy_ratio);
  e.std_error_db = 20.0 / std::log(10.0) * g_error / std::abs(g);
  return e;
}

}  // namespace cg
