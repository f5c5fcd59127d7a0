// Acquisition testbench driver

#pragma once

#include <complex>
#include <cstdint>
#include <memory>
#include <random>
#include <vector>

class Vtb_acq;
class VerilatedContext;

namespace acq_tb {

using Sample = std::complex<int64_t>;
using Frame = std::vector<Sample>;

struct FftJob {
  Frame input;
  bool inverse = false;
};

class Bench {
 public:
  Bench(uint64_t seed, int argc, char **argv);
  ~Bench();

  // Stream the jobs back to back and wait for the engine to flush them out;
  // the outputs come back in output position order
  std::vector<Frame> run(const std::vector<FftJob> &jobs, int gap_every = 0, int idle_between = 0);

  // Drive the cleaned stream, one sample every ten cycles, from index
  // next_index() on, and arm a capture when asked
  struct Capture {
    uint64_t start = 0;
    uint32_t length = 0;
    uint32_t scale = 128;
  };
  void arm(const Capture &capture);
  void stream(const std::vector<Sample> &samples);
  uint64_t next_index() const { return next_index_; }
  bool capture_busy();

  // Read one snapshot row through the search port
  uint32_t read_row(uint32_t row);

  // Generate code block `block` of a channel, answering the reads from
  // `pilot` (the channel's pilot words) with random stalls and latency
  std::vector<int64_t> code_block(int channel, int block, const std::vector<uint32_t> &pilot, uint64_t blank,
                                  int &read_errors);

  // Candidate list: clear it for a code period, offer one cell, read an entry
  struct Entry {
    bool valid = false;
    uint32_t value = 0;
    int phase = 0;
    int bin = 0;
  };
  void clear_candidates(int period_samples);
  void offer(uint32_t value, int phase, int bin, int gap);
  Entry candidate(int index);

  // Mix one snapshot window into the FFT and collect the scaled spectrum in
  // output order, with the exponent the mixer found
  // A pass for the energy alone returns no spectrum and counts its cycles
  std::vector<Sample> mix_window(int window, uint32_t frequency, int &exponent, bool energy_only = false,
                                 int *cycles = nullptr);

  // Product sum: one input per cycle, outputs collected in order
  struct CorrInput {
    int lanes = 4;
    int64_t signal[4][2];
    int64_t code[4][2];
    int32_t cosine[4];
    int32_t sine[4];
    int shift[4];
    bool partial_on = false;
    int64_t partial[2];
  };
  struct CorrOutput {
    int64_t partial[2];
    int64_t sum[2];
  };
  std::vector<CorrOutput> correlate(const std::vector<CorrInput> &inputs);

  // Non-coherent row: stream one block of IFFT output in output order
  // (lag = rev(position)), stalling now and then, and collect the cells
  struct PowerCell {
    uint32_t value;
    int phase;
    int bin;
  };
  void clear_power();
  std::vector<PowerCell> power_block(const std::vector<Sample> &block, bool first, bool last, int offset,
                                     int period, int bin);
  uint64_t noise();

  // Detection test of one peak
  bool detect(uint32_t value, uint32_t cells, uint16_t cfar, uint64_t noise, int &latency);

  uint64_t cycles() const { return cycles_; }
  // Cycles from the first input of the last run to its first output
  int bin_errors() const { return bin_errors_; }
  uint64_t latency() const { return first_output_ - first_input_; }
  int in_width() const;
  int out_width() const;

 private:
  void tick();

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_acq> top_;
  uint64_t cycles_ = 0;
  uint64_t next_index_ = 0;
  uint64_t first_input_ = 0;
  int bin_errors_ = 0;
  uint64_t first_output_ = 0;
  uint64_t seed_;
  std::mt19937_64 rng_;
};

}  // namespace acq_tb
