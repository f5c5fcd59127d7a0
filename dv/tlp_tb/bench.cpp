// Tracking-loop processor testbench harness

#include "bench.h"

#include <algorithm>
#include <cinttypes>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>

#include "Vtb_tlp.h"
#include "verilated.h"

namespace tlp_tb {

namespace {

constexpr int kAccWidth = cg::kAccWidth;
constexpr uint64_t kStallCycles = 20000;
constexpr int kDefaultReports = 12;

// Write a field into a wide Verilator port
template <typename Wide>
void set_bits(Wide &wide, int lsb, int width, uint64_t value) {
  for (int b = 0; b < width; ++b) {
    const int bit = lsb + b;
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> b) & 1) {
      wide[bit / 32] |= mask;
    } else {
      wide[bit / 32] &= ~mask;
    }
  }
}

int64_t sign_extend(uint64_t value, int width) {
  const uint64_t sign = uint64_t{1} << (width - 1);
  value &= (sign << 1) - 1;
  return static_cast<int64_t>(value ^ sign) - static_cast<int64_t>(sign);
}

}  // namespace

std::vector<TestCase> &test_registry() {
  static std::vector<TestCase> tests;
  return tests;
}

Bench::Bench(const std::string &name, uint64_t seed, uint64_t max_cycles, int argc, char **argv)
    : name_(name), max_cycles_(max_cycles), context_(std::make_unique<VerilatedContext>()), rng_(seed) {
  context_->commandArgs(argc, argv);
  context_->randSeed(static_cast<int>(seed & 0x7FFFFFFF));
  top_ = std::make_unique<Vtb_tlp>(context_.get(), "tb_tlp");
  limit_ = max_cycles_;

  // Print more errors with +tlp+reports+N
  const std::string reports = context_->commandArgsPlusMatch("tlp+reports+");
  max_reports_ = reports.empty() ? kDefaultReports : std::atoi(reports.c_str() + std::strlen("+tlp+reports+"));

  // Start with every input idle and the unit in reset
  top_->clk = 0;
  top_->rst_n = 0;
  top_->dump_valid = 0;
  top_->result_ready = 0;
  top_->reg_valid = 0;
  top_->eval();
}

Bench::~Bench() { top_->final(); }

void Bench::error(const char *format, ...) {
  ++errors_;
  if (errors_ > max_reports_) return;
  std::printf("[%s] ERROR at cycle %" PRIu64 ": ", name_.c_str(), cycle_);
  va_list args;
  va_start(args, format);
  std::vprintf(format, args);
  va_end(args);
  std::printf("\n");
  if (errors_ == max_reports_) std::printf("[%s] further errors are counted only\n", name_.c_str());
  std::fflush(stdout);
}

void Bench::progress(const char *format, ...) {
  std::printf("[%s] ", name_.c_str());
  va_list args;
  va_start(args, format);
  std::vprintf(format, args);
  va_end(args);
  std::printf("\n");
  std::fflush(stdout);
}

void Bench::clear_stats() { stats_ = Stats{}; }

void Bench::enter_reset(int cycles) {
  in_reset_ = true;
  reset_cycles_ = cycles;
  reset_elapsed_ = 0;

  // Drop every dump the unit has not finished, and any access under way
  queue_.clear();
  expected_.clear();
  presenting_ = false;
  gap_left_ = 0;
  continuous_ = false;
  result_held_ = false;
  if (op_.active && !op_.done) {
    op_.done = true;
    op_.aborted = true;
  }
  reg_gap_ = 0;
  model_.reset();
}

void Bench::reset(int cycles) {
  enter_reset(cycles);
  while (in_reset_) tick();
}

void Bench::reset_at(uint64_t delay, int cycles) {
  reset_armed_ = true;
  reset_delay_ = delay;
  reset_length_ = cycles;
}

void Bench::tick() {
  if (cycle_ >= limit_) throw Timeout("watchdog: test ran past " + std::to_string(max_cycles_) + " cycles");
  if (pending() > 0 && cycle_ - last_progress_ > kStallCycles && ready_probability > 0) {
    throw Timeout("no dump accepted and no result returned for " + std::to_string(kStallCycles) + " cycles");
  }
  if (reset_armed_) {
    if (reset_delay_ == 0) {
      reset_armed_ = false;
      enter_reset(reset_length_);
    } else {
      --reset_delay_;
    }
  }

  // Drive this cycle's inputs
  top_->clk = 0;
  for (int word = 0; word < (2 * cg::kNumChannels + 31) / 32; ++word) top_->coef_hold[word] = 0;
  for (int c = 0; c < cg::kNumChannels; ++c) {
    for (int b = 0; b < cg::kCoefBanks; ++b) {
      if (hold[c][b]) top_->coef_hold[(2 * c + b) / 32] |= 1u << ((2 * c + b) % 32);
    }
  }
  if (in_reset_) {
    top_->rst_n = 0;
    top_->dump_valid = 0;
    top_->result_ready = 0;
    top_->reg_valid = 0;
  } else {
    top_->rst_n = 1;
    drive_dump();
    drive_result_ready();
    drive_reg();
  }
  top_->eval();

  // Check the handshakes that complete on this edge
  if (in_reset_) {
    check_reset_outputs();
  } else {
    sample_outputs();
  }

  top_->clk = 1;
  top_->eval();
  context_->timeInc(1);
  ++cycle_;

  if (in_reset_) {
    ++reset_elapsed_;
    if (reset_elapsed_ >= reset_cycles_) {
      in_reset_ = false;
      last_progress_ = cycle_;
    }
  }
}

void Bench::run(uint64_t cycles) {
  for (uint64_t n = 0; n < cycles; ++n) tick();
}

void Bench::wait_until(const std::function<bool()> &done, const char *what) {
  const uint64_t start = cycle_;
  while (!done()) {
    if (cycle_ - start > kStallCycles * 4) throw Timeout(std::string("timed out waiting for ") + what);
    tick();
  }
}

void Bench::drain(uint64_t quiet) {
  wait_until([&] { return pending() == 0 && !access_busy(); }, "the results to drain");
  run(quiet);
  if (!expected_.empty()) error("%zu results missing after the drain", expected_.size());
}

void Bench::start_access(bool write, uint32_t addr, uint32_t wdata) {
  if (access_busy()) throw std::logic_error("register access started while another is under way");
  op_ = RegOp{};
  op_.active = true;
  op_.write = write;
  op_.addr = addr;
  op_.wdata = wdata;
}

bool Bench::wait_access(uint32_t &rdata) {
  wait_until([&] { return !access_busy(); }, "a register response");
  op_.active = false;
  rdata = op_.rdata;
  return !op_.error && !op_.aborted;
}

bool Bench::write(uint32_t addr, uint32_t data) {
  uint32_t unused = 0;
  start_access(true, addr, data);
  return wait_access(unused);
}

bool Bench::read(uint32_t addr, uint32_t &data) {
  start_access(false, addr, 0);
  return wait_access(data);
}

void Bench::write_coef(int channel, int bank, int set, int k, cg::CoefWord word) {
  const uint32_t data = static_cast<uint16_t>(word.mantissa) | (uint32_t{word.shift} << 16);
  if (!write(cg::TlpModel::address(channel, bank, set, k), data)) {
    error("coefficient write to channel %d bank %d set %d word %d failed", channel, bank, set, k);
  }
}

cg::TlpResult Bench::send(const cg::DumpRecord &dump) {
  Pending p;
  p.dump = dump;
  p.result = model_.process(dump);
  queue_.push_back(p);
  return p.result;
}

bool Bench::channel_busy(int channel) const {
  return std::any_of(expected_.begin(), expected_.end(),
                     [&](const Expected &e) { return e.dump.channel == channel; });
}

int Bench::coef_channel(uint32_t addr) {
  const uint32_t engine = (addr >> 12) & 0xF;
  const uint32_t slot = (addr >> 8) & 0xF;
  if ((addr >> 14) != (cg::kCoefBase >> 14) || engine >= cg::kNumEngines || slot >= cg::kNumSlots) return -1;
  return static_cast<int>(engine * cg::kNumSlots + slot);
}

bool Bench::bank_busy(int channel, int bank) const {
  auto uses = [&](const cg::DumpRecord &d) { return d.channel == channel && d.settings.coef_bank == (bank != 0); };
  if (hold[channel][bank]) return true;
  if (presenting_ && presented_at_ < cycle_ && uses(queue_.front().dump)) return true;
  return std::any_of(expected_.begin(), expected_.end(), [&](const Expected &e) { return uses(e.dump); });
}

bool Bench::bank_in_use(int channel, int bank) const {
  auto uses = [&](const cg::DumpRecord &d) { return d.channel == channel && d.settings.coef_bank == (bank != 0); };
  return std::any_of(queue_.begin(), queue_.end(), [&](const Pending &p) { return uses(p.dump); }) ||
         std::any_of(expected_.begin(), expected_.end(), [&](const Expected &e) { return uses(e.dump); });
}

void Bench::drive_dump() {
  if (!presenting_) {
    if (gap_left_ > 0) {
      --gap_left_;
      continuous_ = false;
    } else if (!queue_.empty() && !(spacing && channel_busy(queue_.front().dump.channel))) {
      presenting_ = true;
      presented_at_ = cycle_;
      const cg::DumpRecord &d = queue_.front().dump;
      const cg::Settings &s = d.settings;
      top_->dump_channel = d.channel;
      top_->dump_sample = d.sample;
      top_->dump_period_count = d.period_count;
      top_->dump_ms_in_code = d.ms_in_code;
      top_->dump_overlay_index = d.overlay_index;
      top_->dump_carr_freq = static_cast<uint32_t>(d.carr_freq);
      top_->dump_code_freq = d.code_freq;
      top_->dump_pilot_sel = s.pilot_sel;
      top_->dump_b6_blank = s.b6_blank;
      top_->dump_b6_invert = s.b6_invert;
      top_->dump_code_ms = s.code_ms;
      top_->dump_overlay_len = s.overlay_len;
      top_->dump_mask = s.mask;
      const int8_t offsets[6] = {s.off_ve, s.off_e, s.off_l, s.off_vl, s.off_e6, s.off_l6};
      uint64_t packed = 0;
      for (int n = 0; n < 6; ++n) packed |= uint64_t{static_cast<uint8_t>(offsets[n])} << (8 * n);
      top_->dump_offsets = packed;
      top_->dump_rho = static_cast<uint16_t>(s.rho);
      top_->dump_beta = static_cast<uint16_t>(s.beta);
      top_->dump_tlp_mode = s.tlp_mode;
      top_->dump_coef_bank = s.coef_bank;
      top_->dump_dump_ms = d.dump_ms;
      top_->dump_overlay_wipe = d.overlay_wipe;
      top_->dump_saturated = d.saturated;
      top_->dump_restart = d.restart;
      top_->dump_cmd_seq = d.cmd_seq;
      top_->dump_state = d.state & 0xF;
      top_->dump_overlay_bit = d.overlay_bit;
      for (int t = 0; t < cg::kNumTaps; ++t) {
        set_bits(top_->dump_acc_i, t * kAccWidth, kAccWidth, static_cast<uint32_t>(d.acc[t].i));
        set_bits(top_->dump_acc_q, t * kAccWidth, kAccWidth, static_cast<uint32_t>(d.acc[t].q));
      }
    } else {
      continuous_ = false;
    }
  }
  top_->dump_valid = presenting_;
}

void Bench::drive_result_ready() {
  std::uniform_real_distribution<double> u(0, 1);
  top_->result_ready = ready_probability >= 1 || u(rng_) < ready_probability;
}

void Bench::drive_reg() {
  if (op_.active && !op_.done && reg_gap_ == 0) {
    // Take the busy state of the first cycle, in which the unit decides a status read and a
    // write to a busy bank
    const int channel = coef_channel(op_.addr);
    if (!op_.driven && channel >= 0) {
      op_.busy = bank_busy(channel, (op_.addr >> 6) & 1);
      op_.status = (bank_busy(channel, 0) ? 1u : 0u) | (bank_busy(channel, 1) ? 2u : 0u);
    }
    op_.driven = true;
    top_->reg_valid = 1;
    top_->reg_write = op_.write;
    top_->reg_addr = op_.addr;
    top_->reg_wdata = op_.wdata;
  } else {
    if (reg_gap_ > 0) --reg_gap_;
    top_->reg_valid = 0;
    top_->reg_addr = static_cast<uint32_t>(rng_()) & 0xFFFFF;
    top_->reg_wdata = static_cast<uint32_t>(rng_());
    top_->reg_write = rng_() & 1;
  }
}

void Bench::check_reset_outputs() {
  if (!check_reset_ports || reset_elapsed_ == 0) return;
  if (top_->dump_ready) error("dump_ready high in reset");
  if (top_->result_valid) error("result_valid high in reset");
  if (top_->reg_ready) error("register ready high in reset");
}

cg::TlpResult Bench::read_result() const {
  cg::TlpResult r;
  r.channel = top_->result_channel;
  r.sample = top_->result_sample;
  r.cmd_seq = top_->result_cmd_seq;
  r.restart = top_->result_restart;
  r.closed_loop = top_->result_closed_loop;
  r.exponent = top_->result_exponent;
  r.prompt_i = static_cast<int16_t>(top_->result_prompt_i);
  r.prompt_q = static_cast<int16_t>(top_->result_prompt_q);
  r.phase_error = static_cast<int32_t>(top_->result_phase_error);
  r.freq_error = static_cast<int32_t>(top_->result_freq_error);
  r.code_error = static_cast<int32_t>(sign_extend(top_->result_code_error, 18));
  r.carr_freq = static_cast<int32_t>(top_->result_carr_freq);
  r.code_freq = top_->result_code_freq;
  r.carr_step = static_cast<int32_t>(top_->result_carr_step);
  r.dump_ms = top_->result_dump_ms;
  r.overlay_wipe = top_->result_overlay_wipe;
  return r;
}

cg::LoopInfo Bench::read_info() const {
  cg::LoopInfo info;
  info.state = top_->result_info_state;
  info.ms_in_code = top_->result_info_ms_in_code;
  info.overlay_index = top_->result_info_overlay_index;
  info.overlay_bit = top_->result_info_overlay_bit;
  info.code_ms = top_->result_info_code_ms;
  info.overlay_len = top_->result_info_overlay_len;
  info.off_ve = static_cast<int8_t>(top_->result_info_off_ve);
  info.off_vl = static_cast<int8_t>(top_->result_info_off_vl);
  info.saturated = top_->result_info_saturated;
  int16_t *rails[6] = {&info.ve_i, &info.ve_q, &info.p_i, &info.p_q, &info.vl_i, &info.vl_q};
  for (int n = 0; n < 6; ++n) *rails[n] = static_cast<int16_t>(top_->result_info_rails[n / 2] >> (16 * (n % 2)));
  return info;
}

void Bench::compare(const cg::TlpResult &got, const Expected &want) {
  const cg::TlpResult &w = want.result;

  // The loop information is the dump's, with the normalized uncombined rails
  const cg::LoopInfo info = read_info();
  const cg::LoopInfo expected_info = cg::loop_info(want.dump);
  if (!(info == expected_info)) {
    error("result %" PRIu64 " loop information differs: state %d/%d ms_in_code %d/%d overlay_index %d/%d overlay_bit %d/%d "
          "code_ms %d/%d overlay_len %d/%d off_ve %d/%d off_vl %d/%d saturated %d/%d P (%d,%d)/(%d,%d) VE (%d,%d)/(%d,%d) "
          "VL (%d,%d)/(%d,%d)",
          results_checked_, info.state, expected_info.state, info.ms_in_code, expected_info.ms_in_code,
          info.overlay_index, expected_info.overlay_index, info.overlay_bit, expected_info.overlay_bit, info.code_ms,
          expected_info.code_ms, info.overlay_len, expected_info.overlay_len, info.off_ve, expected_info.off_ve,
          info.off_vl, expected_info.off_vl, info.saturated, expected_info.saturated, info.p_i, info.p_q,
          expected_info.p_i, expected_info.p_q, info.ve_i, info.ve_q, expected_info.ve_i, expected_info.ve_q,
          info.vl_i, info.vl_q, expected_info.vl_i, expected_info.vl_q);
  }
  if (got == w) return;
  std::string fields;
  char line[160];
  auto field = [&](const char *name, long long g, long long e) {
    if (g == e) return;
    std::snprintf(line, sizeof line, "\n    %-12s got %lld expected %lld", name, g, e);
    fields += line;
  };
  field("channel", got.channel, w.channel);
  field("sample", static_cast<long long>(got.sample), static_cast<long long>(w.sample));
  field("cmd_seq", got.cmd_seq, w.cmd_seq);
  field("restart", got.restart, w.restart);
  field("closed_loop", got.closed_loop, w.closed_loop);
  field("exponent", got.exponent, w.exponent);
  field("prompt_i", got.prompt_i, w.prompt_i);
  field("prompt_q", got.prompt_q, w.prompt_q);
  field("phase_error", got.phase_error, w.phase_error);
  field("freq_error", got.freq_error, w.freq_error);
  field("code_error", got.code_error, w.code_error);
  field("carr_freq", got.carr_freq, w.carr_freq);
  field("code_freq", got.code_freq, w.code_freq);
  field("carr_step", got.carr_step, w.carr_step);
  field("dump_ms", got.dump_ms, w.dump_ms);
  field("overlay_wipe", got.overlay_wipe, w.overlay_wipe);
  const cg::DumpRecord &d = want.dump;
  std::string taps;
  for (int t = 0; t < cg::kNumTaps; ++t) {
    std::snprintf(line, sizeof line, " (%d,%d)", d.acc[t].i, d.acc[t].q);
    taps += line;
  }
  error("result %" PRIu64 " differs: channel %d mode 0x%02x bank %d restart %d rho %d beta %d Fd %d Cd %u taps%s%s",
        results_checked_, d.channel, d.settings.tlp_mode, d.settings.coef_bank, d.restart, d.settings.rho,
        d.settings.beta, d.carr_freq, d.code_freq, taps.c_str(), fields.c_str());
}

void Bench::sample_outputs() {
  // Dump accepted on this edge
  if (presenting_ && top_->dump_ready) {
    Expected e;
    e.dump = queue_.front().dump;
    e.result = queue_.front().result;
    e.accepted = cycle_;
    queue_.pop_front();
    expected_.push_back(e);
    presenting_ = false;
    if (continuous_ && stats_.accepted > 0) {
      stats_.max_interval = std::max(stats_.max_interval, cycle_ - last_accept_);
      ++stats_.intervals;
    }
    ++stats_.accepted;
    stats_.max_in_flight = std::max<uint64_t>(stats_.max_in_flight, expected_.size());
    last_accept_ = cycle_;
    continuous_ = true;
    last_progress_ = cycle_;
    std::uniform_real_distribution<double> u(0, 1);
    if (gap_probability > 0 && u(rng_) < gap_probability) {
      gap_left_ = 1 + static_cast<int>(rng_() % static_cast<uint64_t>(max_gap));
    }
  }

  // Result offered on this edge
  if (top_->result_valid) {
    const cg::TlpResult got = read_result();
    if (result_held_ && !(got == last_result_)) error("result changed while valid was high and ready low");
    if (expected_.empty()) {
      error("result for channel %d with no dump outstanding", got.channel);
    } else {
      Expected &head = expected_.front();
      if (!head.seen) {
        head.seen = true;
        const uint64_t latency = cycle_ - head.accepted;
        stats_.max_latency = std::max(stats_.max_latency, latency);
        stats_.latency_sum += latency;
      }
      if (top_->result_ready) {
        compare(got, head);
        ++results_checked_;
        ++stats_.results;
        expected_.pop_front();
        last_progress_ = cycle_;
      }
    }
    result_held_ = !top_->result_ready;
    last_result_ = got;
  } else {
    if (result_held_) error("result_valid dropped before the result was taken");
    result_held_ = false;
  }

  // Register access answered on this edge
  if (top_->reg_ready) {
    if (!top_->reg_valid) {
      error("register ready with no request");
    } else {
      op_.done = true;
      op_.error = top_->reg_error;
      op_.rdata = top_->reg_rdata;
      last_progress_ = cycle_;
      const int channel = coef_channel(op_.addr);
      const uint32_t offset = op_.addr & 0xFF;
      if (channel >= 0 && offset == kCoefStatus) {
        if (op_.error) error("COEF_STATUS access 0x%05x answered error", op_.addr);
        if (!op_.write && op_.rdata != op_.status) {
          error("COEF_STATUS of channel %d = 0x%x, expected 0x%x", channel, op_.rdata, op_.status);
        }
      } else if (channel >= 0 && op_.write && offset < kCoefStatus && (offset & 3) == 0 && op_.busy) {
        if (!op_.error) error("write 0x%05x to a busy bank answered without error", op_.addr);
      } else if (op_.write) {
        const bool ok = model_.write(op_.addr, op_.wdata);
        if (op_.error == ok) {
          error("write 0x%05x = 0x%08x answered error %d, expected %d", op_.addr, op_.wdata, op_.error, !ok);
        }
      } else {
        uint32_t want = 0;
        const bool ok = model_.read(op_.addr, want);
        if (op_.error == ok) {
          error("read 0x%05x answered error %d, expected %d", op_.addr, op_.error, !ok);
        } else if (ok && op_.rdata != want) {
          error("read 0x%05x = 0x%08x, expected 0x%08x", op_.addr, op_.rdata, want);
        }
      }
      reg_gap_ = 1 + static_cast<int>(rng_() % 3);
    }
  }
}

}  // namespace tlp_tb
