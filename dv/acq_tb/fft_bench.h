// FFT testbench driver

#pragma once

#include <complex>
#include <cstdint>
#include <memory>
#include <vector>

class Vcg_acq_fft;
class VerilatedContext;

namespace acq_tb {

using Sample = std::complex<int64_t>;
using Frame = std::vector<Sample>;

struct FftJob {
  Frame input;
  bool inverse = false;
};

class FftBench {
 public:
  FftBench(uint64_t seed, int argc, char **argv);
  ~FftBench();

  // Stream the jobs back to back, then one frame of zeros to flush them out;
  // the outputs come back in natural bin order
  std::vector<Frame> run(const std::vector<FftJob> &jobs, int gap_every = 0);

  uint64_t cycles() const { return cycles_; }
  int in_width() const;
  int out_width() const;

 private:
  void tick();

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vcg_acq_fft> top_;
  uint64_t cycles_ = 0;
  uint64_t seed_;
};

}  // namespace acq_tb
