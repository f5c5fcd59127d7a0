// Acquisition testbench driver

#include "bench.h"

#include <cstdio>
#include <random>
#include <stdexcept>

#include "Vtb_acq.h"
#include "verilated.h"

#include "../cover/coverage_file.h"

namespace acq_tb {

namespace {
constexpr int kPoints = 8192;

int64_t sign_extend(uint64_t value, int width) {
  const uint64_t sign = uint64_t{1} << (width - 1);
  value &= (uint64_t{1} << width) - 1;
  return static_cast<int64_t>(value ^ sign) - static_cast<int64_t>(sign);
}
}  // namespace

Bench::Bench(uint64_t seed, int argc, char **argv) : seed_(seed), rng_(seed * 7919 + 1) {
  context_ = std::make_unique<VerilatedContext>();
  context_->commandArgs(argc, argv);
  context_->randSeed(static_cast<int>(seed & 0x7fffffff));
  top_ = std::make_unique<Vtb_acq>(context_.get());
  top_->clk = 0;
  top_->rst_n = 0;
  top_->valid_i = 0;
  top_->cap_in_valid = 0;
  top_->cap_arm = 0;
  top_->cap_read = 0;
  top_->code_start = 0;
  top_->code_rd_ready = 0;
  top_->code_rsp_valid = 0;
  top_->code_ready = 0;
  top_->cand_clear = 0;
  top_->cand_valid = 0;
  top_->mix_start = 0;
  top_->corr_valid = 0;
  top_->pow_clear = 0;
  top_->pow_valid = 0;
  top_->det_start = 0;
  top_->mix_energy_only = 0;
  top_->eval();
  for (int i = 0; i < 4; ++i) tick();
  top_->rst_n = 1;
  tick();
}

Bench::~Bench() {
  top_->final();
  cg_cover::write(*context_);
}

int Bench::in_width() const { return 16; }
int Bench::out_width() const { return 24; }

void Bench::tick() {
  top_->clk = 1;
  top_->eval();
  top_->clk = 0;
  top_->eval();
  ++cycles_;
}

std::vector<Frame> Bench::run(const std::vector<FftJob> &jobs, int gap_every, int idle_between) {
  std::vector<Frame> outputs;
  Frame current(kPoints);
  int filled = 0;
  std::mt19937_64 gaps(seed_ ^ 0x5bd1e995ULL);
  const uint64_t in_mask = (uint64_t{1} << in_width()) - 1;

  // Collect an output of the last cycle's inputs
  auto collect = [&]() {
    if (!top_->valid_o) return;
    if (outputs.size() >= jobs.size()) throw std::runtime_error("more output frames than jobs");
    if (first_output_ == 0) first_output_ = cycles_;
    unsigned bin = 0;
    for (int b = 0; b < 13; ++b) bin |= ((filled >> b) & 1u) << (12 - b);
    if (top_->bin_o != bin) ++bin_errors_;
    current[filled] = Sample{sign_extend(top_->re_o, out_width()), sign_extend(top_->im_o, out_width())};
    if (++filled == kPoints) {
      outputs.push_back(current);
      filled = 0;
    }
  };

  // Feed every job, stalling now and then when asked
  first_output_ = 0;
  first_input_ = cycles_;
  for (const auto &job : jobs) {
    for (int n = 0; n < kPoints;) {
      const bool stall = gap_every > 0 && gaps() % gap_every == 0;
      top_->valid_i = !stall;
      top_->inverse_i = job.inverse;
      top_->re_i = static_cast<uint32_t>(static_cast<uint64_t>(job.input[n].real()) & in_mask);
      top_->im_i = static_cast<uint32_t>(static_cast<uint64_t>(job.input[n].imag()) & in_mask);
      top_->eval();
      const bool taken = top_->valid_i && top_->ready_o;
      collect();
      tick();
      if (taken) ++n;
    }

    // Leave the input idle before the next job when asked
    top_->valid_i = 0;
    for (int idle = 0; idle < idle_between; ++idle) {
      top_->eval();
      collect();
      tick();
    }
  }

  // Let the engine flush itself
  top_->valid_i = 0;
  for (int wait = 0; wait < 4 * kPoints && outputs.size() < jobs.size(); ++wait) {
    top_->eval();
    collect();
    tick();
  }
  if (outputs.size() != jobs.size()) throw std::runtime_error("output frames missing after the flush");
  return outputs;
}

void Bench::arm(const Capture &capture) {
  top_->cap_arm = 1;
  top_->cap_start = capture.start;
  top_->cap_length = capture.length;
  top_->cap_scale = capture.scale;
  tick();
  top_->cap_arm = 0;
}

void Bench::stream(const std::vector<Sample> &samples) {
  for (const auto &x : samples) {
    top_->cap_in_valid = 1;
    top_->cap_in_index = next_index_++;
    top_->cap_in_i = static_cast<uint16_t>(x.real()) & 0xfff;
    top_->cap_in_q = static_cast<uint16_t>(x.imag()) & 0xfff;
    tick();
    top_->cap_in_valid = 0;
    for (int c = 1; c < 10; ++c) tick();
  }
}

bool Bench::capture_busy() {
  top_->eval();
  return top_->cap_busy;
}

uint32_t Bench::read_row(uint32_t row) {
  top_->cap_read = 1;
  top_->cap_read_row = row;
  tick();
  top_->cap_read = 0;
  top_->eval();
  return top_->cap_read_data;
}

std::vector<int64_t> Bench::code_block(int channel, int block, const std::vector<uint32_t> &pilot,
                                       uint64_t blank, int &read_errors) {
  std::vector<int64_t> samples;
  top_->code_start = 1;
  top_->code_channel = channel;
  top_->code_block = block;
  top_->code_blank = blank;
  tick();
  top_->code_start = 0;

  // Answer one read at a time after two to five cycles
  int64_t answer_at = -1;
  uint32_t answer = 0;
  for (int cycle = 0; cycle < 200000 && samples.size() < 8192; ++cycle) {
    top_->code_rd_ready = (rng_() % 4) != 0;
    top_->code_ready = (rng_() % 3) != 0;
    top_->code_rsp_valid = answer_at == 0;
    top_->code_rsp_data = answer;
    top_->eval();
    if (answer_at >= 0) --answer_at;
    if (top_->code_rd_valid && top_->code_rd_ready) {
      if (answer_at >= 0) ++read_errors;
      const int engine = channel / 10;
      const int slot = channel % 10;
      if (top_->code_rd_engine != engine || top_->code_rd_slot != slot || top_->code_rd_word >= pilot.size()) {
        ++read_errors;
      } else {
        answer = pilot[top_->code_rd_word];
      }
      answer_at = 2 + rng_() % 4;
    }
    if (top_->code_valid && top_->code_ready) {
      samples.push_back(sign_extend(top_->code_sample, 16));
      if (top_->code_last != (samples.size() == 8192)) ++read_errors;
    }
    tick();
  }
  top_->code_ready = 0;
  top_->code_rsp_valid = 0;
  top_->eval();
  return samples;
}

void Bench::clear_candidates(int period_samples) {
  top_->cand_clear = 1;
  top_->cand_period = period_samples;
  tick();
  top_->cand_clear = 0;
}

void Bench::offer(uint32_t value, int phase, int bin, int gap) {
  top_->cand_valid = 1;
  top_->cand_value = value;
  top_->cand_phase = phase;
  top_->cand_bin = static_cast<uint8_t>(bin) & 0x7f;
  tick();
  top_->cand_valid = 0;
  for (int c = 0; c < gap; ++c) tick();
}

Bench::Entry Bench::candidate(int index) {
  top_->cand_read = index;
  top_->eval();
  return {top_->cand_read_valid != 0, top_->cand_read_value, static_cast<int>(top_->cand_read_phase),
          static_cast<int>(sign_extend(top_->cand_read_bin, 7))};
}

std::vector<Sample> Bench::mix_window(int window, uint32_t frequency, int &exponent, bool energy_only,
                                      int *cycles) {
  std::vector<Sample> spectrum;
  exponent = -1;
  top_->mix_start = 1;
  top_->mix_window = window;
  top_->mix_frequency = frequency;
  top_->mix_energy_only = energy_only;
  tick();
  top_->mix_start = 0;
  for (int cycle = 0; cycle < 40000 && spectrum.size() < 8192; ++cycle) {
    top_->eval();
    if (energy_only && top_->mix_exponent_valid) {
      exponent = top_->mix_exponent;
      if (cycles) *cycles = cycle + 1;
      tick();
      return spectrum;
    }
    if (top_->mix_exponent_valid) {
      exponent = top_->mix_exponent;
      top_->store_exponent = top_->mix_exponent;
    }
    if (top_->store_valid)
      spectrum.push_back(Sample{sign_extend(top_->store_re, 8), sign_extend(top_->store_im, 8)});
    tick();
  }
  return spectrum;
}

std::vector<Bench::CorrOutput> Bench::correlate(const std::vector<CorrInput> &inputs) {
  std::vector<CorrOutput> outputs;
  auto pack = [](auto get, int bits) {
    uint64_t word = 0;
    for (int l = 0; l < 4; ++l) word |= (static_cast<uint64_t>(get(l)) & ((uint64_t{1} << bits) - 1)) << (bits * l);
    return word;
  };
  for (size_t n = 0; n < inputs.size() + 16; ++n) {
    top_->corr_valid = n < inputs.size();
    if (n < inputs.size()) {
      const auto &in = inputs[n];
      top_->corr_lane_on = (1u << in.lanes) - 1;
      top_->corr_signal_re = pack([&](int l) { return in.signal[l][0]; }, 8);
      top_->corr_signal_im = pack([&](int l) { return in.signal[l][1]; }, 8);
      top_->corr_code_re = pack([&](int l) { return in.code[l][0]; }, 8);
      top_->corr_code_im = pack([&](int l) { return in.code[l][1]; }, 8);
      top_->corr_cosine = pack([&](int l) { return in.cosine[l]; }, 16);
      top_->corr_sine = pack([&](int l) { return in.sine[l]; }, 16);
      top_->corr_shift = pack([&](int l) { return in.shift[l]; }, 4);
      top_->corr_partial_on = in.partial_on;
      top_->corr_partial_re = static_cast<uint32_t>(in.partial[0]) & 0x1fffff;
      top_->corr_partial_im = static_cast<uint32_t>(in.partial[1]) & 0x1fffff;
    }
    top_->eval();
    if (top_->corr_out_valid) {
      outputs.push_back({{sign_extend(top_->corr_out_partial_re, 21), sign_extend(top_->corr_out_partial_im, 21)},
                         {sign_extend(top_->corr_out_re, 16), sign_extend(top_->corr_out_im, 16)}});
    }
    tick();
  }
  top_->corr_valid = 0;
  return outputs;
}

void Bench::clear_power() {
  top_->pow_clear = 1;
  tick();
  top_->pow_clear = 0;
}

uint64_t Bench::noise() {
  top_->eval();
  return top_->pow_noise;
}

std::vector<Bench::PowerCell> Bench::power_block(const std::vector<Sample> &block, bool first, bool last,
                                                 int offset, int period, int bin) {
  std::vector<PowerCell> cells;
  top_->pow_first = first;
  top_->pow_last = last;
  top_->pow_offset = offset;
  top_->pow_period = period;
  top_->pow_bin = static_cast<uint8_t>(bin) & 0x7f;
  auto collect = [&]() {
    if (top_->pow_cell_valid)
      cells.push_back({top_->pow_cell_value, static_cast<int>(top_->pow_cell_phase),
                       static_cast<int>(sign_extend(top_->pow_cell_bin, 7))});
  };
  for (int p = 0; p < 8192;) {
    const bool stall = rng_() % 6 == 0;
    top_->pow_valid = !stall;
    unsigned lag = 0;
    for (int b = 0; b < 13; ++b) lag |= ((p >> b) & 1u) << (12 - b);
    top_->pow_lag = lag;
    top_->pow_re = static_cast<uint32_t>(block[p].real()) & 0xffffff;
    top_->pow_im = static_cast<uint32_t>(block[p].imag()) & 0xffffff;
    top_->eval();
    collect();
    tick();
    if (!stall) ++p;
  }
  top_->pow_valid = 0;
  for (int c = 0; c < 20 || !top_->pow_idle; ++c) {
    top_->eval();
    collect();
    tick();
  }
  return cells;
}

bool Bench::detect(uint32_t value, uint32_t cells, uint16_t cfar, uint64_t noise, int &latency) {
  top_->det_start = 1;
  top_->det_value = value;
  top_->det_cells = cells;
  top_->det_cfar = cfar;
  top_->det_noise = noise;
  tick();
  top_->det_start = 0;
  for (latency = 1; latency < 20; ++latency) {
    top_->eval();
    if (top_->det_done) return top_->det_detected;
    tick();
  }
  throw std::runtime_error("detection test never finished");
}

}  // namespace acq_tb
