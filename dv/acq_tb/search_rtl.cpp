// Acquisition search bench on the RTL

#include <cstdio>
#include <deque>
#include <map>
#include <random>

#include "Vtb_acq_search.h"
#include "search_bench.h"
#include "verilated.h"

#include "../cover/coverage_file.h"

namespace acq_tb {

namespace {

constexpr int kSlots = 10;
constexpr int kRegTimeout = 64;
constexpr int kResetCycles = 5;

class RtlTarget : public Target {
 public:
  RtlTarget(uint64_t seed, int argc, char **argv) : rng_(seed * 6151 + 7) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    context_->randSeed(static_cast<int>(seed & 0x7fffffff));
    top_ = std::make_unique<Vtb_acq_search>(context_.get());
    top_->clk = 0;
    top_->rst_n = 0;
    quiet_inputs();
    top_->eval();
    for (int i = 0; i < kResetCycles; ++i) tick();
    top_->rst_n = 1;
    tick();
  }

  ~RtlTarget() override {
    top_->final();
    cg_cover::write(*context_);
  }

  bool write(uint32_t address, uint32_t data) override { return access(true, address, data, nullptr); }

  uint32_t read(uint32_t address, bool *error) override {
    uint32_t data = 0;
    const bool ok = access(false, address, 0, &data);
    if (error) *error = !ok;
    return data;
  }

  void set_input(const cg::acq::InputStream *input) override { input_ = input; }
  uint64_t next_index() const override { return next_index_; }

  void align_to_strobe() override {
    while (cycles_ % kCyclesPerSample != 1) tick();
  }
  void set_pilot(int channel, const std::vector<uint32_t> &words) override { pilot_[channel] = words; }

  // Write one row per cycle through the engine's simulation-only tasks
  void preload(const cg::acq::Snapshot &snapshot) override {
    const int rows = static_cast<int>(snapshot.samples.size() + 3) / 4;
    for (int row = 0; row < rows; ++row) {
      top_->preload_valid = 1;
      top_->preload_row = static_cast<uint32_t>(row);
      top_->preload_word = cg::acq::snapshot_row(snapshot, row >> 11, row & 2047);
      tick();
    }
    top_->preload_valid = 0;
    top_->hold_valid = 1;
    top_->hold_date = snapshot.date;
    top_->hold_length = static_cast<uint32_t>(snapshot.samples.size());
    tick();
    top_->hold_valid = 0;

    // Let the hold take effect at the next rising edge before any register access
    tick();
  }

  void idle(uint64_t count) override {
    for (uint64_t c = 0; c < count; ++c) tick();
  }

  int64_t wait_done(uint64_t limit) override {
    const uint64_t first = done_pulses_;
    for (uint64_t c = 0; c < limit; ++c) {
      tick();
      if (done_pulses_ != first) return static_cast<int64_t>(c + 1);
    }
    return -1;
  }

  void core_reset() override {
    top_->rst_n = 0;
    reads_.clear();
    for (int i = 0; i < kResetCycles; ++i) tick();
  }

  // The write is presented in the cycle in which rst_n rises
  bool write_after_reset(uint32_t address, uint32_t data) override {
    top_->rst_n = 1;
    return access(true, address, data, nullptr);
  }

  void hold_records(bool hold) override { hold_records_ = hold; }

  bool write_after_record(uint32_t address, uint32_t data) override {
    hold_records_ = false;
    const size_t before = records_.size();
    for (int c = 0; c < 100000 && records_.size() == before; ++c) tick();
    if (records_.size() == before) {
      std::printf("  no record taken in 100,000 cycles\n");
      ++port_errors_;
    }
    return access(true, address, data, nullptr);
  }

  uint64_t cycles() const override { return cycles_; }
  uint64_t done_pulses() const override { return done_pulses_; }

  std::vector<Record> take_records() override {
    std::vector<Record> out;
    out.swap(records_);
    return out;
  }

  int port_errors() const override { return port_errors_; }
  bool measures_time() const override { return true; }
  const char *name() const override { return "RTL"; }

 private:
  struct Read {
    int wait;
    uint32_t data;
  };

  void quiet_inputs() {
    top_->reg_valid = 0;
    top_->reg_write = 0;
    top_->reg_addr = 0;
    top_->reg_wdata = 0;
    top_->tap_valid = 0;
    top_->tap_index = 0;
    top_->tap_i = 0;
    top_->tap_q = 0;
    top_->code_rd_ready = 0;
    top_->code_rsp_valid = 0;
    top_->code_rsp_data = 0;
    top_->record_ready = 0;
    top_->preload_valid = 0;
    top_->preload_row = 0;
    top_->preload_word = 0;
    top_->hold_valid = 0;
    top_->hold_date = 0;
    top_->hold_length = 0;
  }

  bool access(bool is_write, uint32_t address, uint32_t data, uint32_t *rdata) {
    top_->reg_valid = 1;
    top_->reg_write = is_write;
    top_->reg_addr = address;
    top_->reg_wdata = data;
    for (int c = 0; c < kRegTimeout; ++c) {
      drive();
      top_->eval();
      if (top_->reg_ready) {
        const bool ok = !top_->reg_error;
        if (rdata) *rdata = top_->reg_rdata;
        tick();
        top_->reg_valid = 0;
        top_->reg_write = 0;
        return ok;
      }
      tick();
    }
    top_->reg_valid = 0;
    std::printf("  register 0x%03x gave no response in %d cycles\n", address, kRegTimeout);
    ++port_errors_;
    return false;
  }

  // Inputs of the coming cycle: tap strobe, code memory answers, record backpressure
  void drive() {
    const bool strobe = cycles_ % kCyclesPerSample == 0;
    top_->tap_valid = strobe;
    if (strobe) {
      int32_t i = 0;
      int32_t q = 0;
      if (input_) input_->sample(static_cast<int64_t>(next_index_), i, q);
      top_->tap_index = next_index_;
      top_->tap_i = static_cast<uint16_t>(i) & 0xFFF;
      top_->tap_q = static_cast<uint16_t>(q) & 0xFFF;
    }
    top_->code_rd_ready = (rng_() % 4) != 0;
    top_->code_rsp_valid = !reads_.empty() && reads_.front().wait == 0;
    top_->code_rsp_data = top_->code_rsp_valid ? reads_.front().data : 0;
    top_->record_ready = !hold_records_ && (rng_() % 3) != 0;
  }

  // Sample the outputs at the clock edge
  void observe() {
    if (top_->code_rsp_valid) reads_.pop_front();
    for (auto &r : reads_) r.wait = r.wait > 0 ? r.wait - 1 : 0;
    if (top_->code_rd_valid && top_->code_rd_ready) {
      const int channel = top_->code_rd_engine * kSlots + top_->code_rd_slot;
      const auto it = pilot_.find(channel);
      uint32_t word = 0;
      if (it == pilot_.end() || top_->code_rd_word >= it->second.size()) {
        std::printf("  code read of channel %d word %u has no pilot word\n", channel, top_->code_rd_word);
        ++port_errors_;
      } else {
        word = it->second[top_->code_rd_word];
      }
      const int after = reads_.empty() ? 0 : reads_.back().wait;
      reads_.push_back({std::max(after, 1 + static_cast<int>(rng_() % 4)), word});
    }
    if (top_->done_evt) ++done_pulses_;
    if (top_->record_valid && top_->record_ready) records_.push_back(record_bytes());
  }

  // Lay the record fields out as bytes 4 to 63 of the acquisition record
  Record record_bytes() const {
    Record bytes{};
    auto put = [&](int at, uint64_t value, int count) {
      for (int b = 0; b < count; ++b) bytes[at + b] = static_cast<uint8_t>(value >> (8 * b));
    };
    put(4, top_->record_channel, 1);
    put(5, top_->record_period, 1);
    put(6, top_->record_coherent, 1);
    put(7, top_->record_blocks, 1);
    put(8, top_->record_date, 8);
    put(16, top_->record_noise, 8);
    put(24, top_->record_doppler, 4);
    put(28, top_->record_cfar, 2);
    put(30, top_->record_exponent, 1);
    put(31, top_->record_peak_valid | (top_->record_peak_detected << 4), 1);
    for (int p = 0; p < 3; ++p) {
      const uint32_t bin = (top_->record_peak_bin >> (7 * p)) & 0x7F;
      put(32 + 8 * p, top_->record_peak_value[p], 4);
      put(36 + 8 * p, top_->record_peak_phase >> (16 * p), 2);
      put(38 + 8 * p, bin & 0x40 ? bin | 0x80 : bin, 1);
    }
    return bytes;
  }

  void tick() {
    drive();
    top_->eval();
    if (top_->tap_valid) ++next_index_;
    if (top_->rst_n) observe();
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
    ++cycles_;
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_acq_search> top_;
  std::mt19937_64 rng_;
  const cg::acq::InputStream *input_ = nullptr;
  std::map<int, std::vector<uint32_t>> pilot_;
  std::deque<Read> reads_;
  std::vector<Record> records_;
  uint64_t cycles_ = 0;
  uint64_t next_index_ = 0;
  uint64_t done_pulses_ = 0;
  int port_errors_ = 0;
  bool hold_records_ = false;
};

}  // namespace

std::unique_ptr<Target> make_target(uint64_t seed, int argc, char **argv) {
  return std::make_unique<RtlTarget>(seed, argc, argv);
}

}  // namespace acq_tb
