// Engine unit testbench harness

#include "bench.h"

#include <cinttypes>
#include <cstdio>

#include "Vtb_engine.h"
#include "verilated.h"

#include "../cover/coverage_file.h"

namespace engine_tb {

namespace {

// Strobes are held this long after the last one around timing-sensitive
// accesses, so that every slot of the last sample has been processed.
constexpr uint64_t kQuietCycles = 40;

// An update accepted this close to its apply sample is followed by a strobe
// pause, so that it reaches the slot before the next rotation.
constexpr uint64_t kUpdateGuardCycles = 24;

// A dump taken within this many cycles after its slot's next dump strobe
// makes the drop prediction ambiguous.
constexpr uint64_t kDropWindowCycles = 40;

constexpr uint64_t kAccessLimitCycles = 20000;
constexpr uint64_t kAcqLimitCycles = 2000;
constexpr int kPilotWords = 320;
constexpr uint64_t kProgressSamples = 20000;
constexpr int kMaxMessages = 40;

int32_t sign_extend(uint64_t value, int width) {
  const uint64_t sign = 1ull << (width - 1);
  value &= (1ull << width) - 1;
  return static_cast<int32_t>(static_cast<int64_t>(value ^ sign) - static_cast<int64_t>(sign));
}

uint64_t wide_field(const uint32_t *words, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; ++bit) {
    const int index = lsb + bit;
    value |= static_cast<uint64_t>((words[index / 32] >> (index % 32)) & 1u) << bit;
  }
  return value;
}

std::string settings_text(const cg::Settings &s) {
  char text[256];
  std::snprintf(text, sizeof text,
                "sel=%u blank=%d inv=%d code_ms=%u ovl_len=%u mask=%s off=%d/%d/%d/%d/%d/%d rho=%d beta=%d "
                "mode=%u bank=%d",
                s.pilot_sel, s.b6_blank, s.b6_invert, s.code_ms, s.overlay_len, hex(s.mask).c_str(), s.off_ve,
                s.off_e, s.off_l, s.off_vl, s.off_e6, s.off_l6, s.rho, s.beta, s.tlp_mode, s.coef_bank);
  return text;
}

}  // namespace

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%" PRIx64, value);
  return text;
}

Bench::Bench(const std::string &name, uint64_t seed, uint64_t max_cycles, int argc, char **argv)
    : rng(seed), name_(name), max_cycles_(max_cycles) {
  context_ = std::make_unique<VerilatedContext>();
  context_->fatalOnError(false);
  context_->assertOn(true);
  context_->randReset(2);
  context_->randSeed(static_cast<int>(seed & 0x7fffffff));
  context_->commandArgs(argc, argv);
  top_ = std::make_unique<Vtb_engine>(context_.get(), "tb_engine");
  stimulus_ = [this](uint64_t) {
    std::normal_distribution<double> noise(0.0, 40.0);
    auto rail = [&]() {
      const double x = noise(rng);
      return static_cast<int8_t>(x > 127.0 ? 127 : (x < -128.0 ? -128 : static_cast<int>(x)));
    };
    const int8_t i = rail();
    return std::make_pair(i, rail());
  };
}

Bench::~Bench() {
  top_->final();
  cg_cover::write(*context_);
}

uint32_t Bench::random(uint32_t lo, uint32_t hi) {
  return std::uniform_int_distribution<uint32_t>(lo, hi)(rng);
}

bool Bench::chance(double p) { return std::bernoulli_distribution(p)(rng); }

void Bench::fail(const std::string &message) {
  ++errors_;
  if (messages_++ < kMaxMessages) {
    std::printf("  [%s] FAIL at sample %" PRIu64 " cycle %" PRIu64 ": %s\n", name_.c_str(), next_sample(), cycle_,
                message.c_str());
  }
}

void Bench::note(const std::string &message) {
  std::printf("  [%s] sample %" PRIu64 ": %s\n", name_.c_str(), next_sample(), message.c_str());
  std::fflush(stdout);
}

// Reset
void Bench::reset() {
  model_.reset_core();

  // Give the reset a falling edge, as the level from power-up would reset
  // the flops in silicon
  top_->clk = 0;
  top_->rst_n = 1;
  top_->eval();
  top_->rst_n = 0;
  top_->strobe_valid = 0;
  top_->reg_valid = 0;
  top_->update_valid = 0;
  top_->dump_ready = 0;
  top_->meas_full = 0;
  top_->meas_bank = 0;
  top_->acq_valid = 0;
  top_->acq_slot = 0;
  top_->acq_word = 0;
  top_->eval();
  for (int i = 0; i < 8; ++i) {
    top_->clk = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
  }
  top_->clk = 0;
  top_->eval();
  top_->rst_n = 1;
  for (int i = 0; i < 4; ++i) {
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
  }
  if (context_->gotError()) {
    fail("assertion failed during reset");
    stopped_ = true;
  }
  next_strobe_cycle_ = cycle_ + random(2, 20);
  refresh_meas();
}

// Reset in mid-traffic; what was in flight is lost on both sides
void Bench::core_reset(int cycles) {
  note("core reset for " + std::to_string(cycles) + " cycles");
  updates_.clear();
  update_active_ = false;
  update_quiet_ = false;
  guard_until_ = 0;
  for (int slot = 0; slot < kSlots; ++slot) {
    expected_[slot].clear();
    held_[slot] = false;
    drop_strobe_cycle_[slot] = 0;
  }
  late_events_ = 0;
  overrun_events_ = 0;
  dump_overrun_events_ = 0;
  if (!acq_outstanding_.empty() || acq_active_) {
    note(std::to_string(acq_outstanding_.size()) + " acquisition reads in flight lost" +
         (acq_active_ ? ", one request withdrawn" : ""));
  }
  const bool acq_used = acq_source_ || acq_accepted_ > 0;
  acq_lost_ += acq_outstanding_.size();
  acq_outstanding_.clear();
  acq_queue_.clear();
  acq_active_ = false;
  model_.reset_core();

  // Assert the reset between two edges
  top_->clk = 0;
  top_->strobe_valid = 0;
  top_->rst_n = 0;
  top_->eval();

  // Offer traffic that no port may take while in reset
  for (int i = 0; i < cycles; ++i) {
    const bool offer = i + 1 < cycles;
    top_->reg_valid = offer;
    top_->reg_write = 0;
    top_->reg_addr = (i & 1) ? code_base(0) : channel_base(0) + kChStatus;
    top_->update_valid = offer;
    top_->dump_ready = 1;
    top_->acq_valid = offer && acq_used;
    top_->acq_slot = i % kSlots;
    top_->acq_word = i % kPilotWords;
    top_->eval();
    const bool acq_ready = top_->acq_valid && top_->acq_ready;
    if (top_->reg_ready || top_->update_ready || top_->dump_valid || acq_ready || top_->acq_rsp_valid) {
      fail(std::string("port active in reset:") + (top_->reg_ready ? " register ready" : "") +
           (top_->update_ready ? " update ready" : "") + (top_->dump_valid ? " dump valid" : "") +
           (acq_ready ? " acquisition ready" : "") + (top_->acq_rsp_valid ? " acquisition response valid" : ""));
    }
    top_->clk = 1;
    top_->eval();
    ++cycle_;
    top_->clk = 0;
    top_->eval();
  }

  // Release, and let the next access start on the first cycle
  top_->reg_valid = 0;
  top_->update_valid = 0;
  top_->acq_valid = 0;
  top_->rst_n = 1;
  top_->eval();
  refresh_meas();
  bus_not_before_ = cycle_;
  last_strobe_cycle_ = 0;
  next_strobe_cycle_ = cycle_ + random(2, 20);
  if (context_->gotError()) {
    fail("assertion failed around the core reset");
    stopped_ = true;
  }
}

// Time
bool Bench::strobe_held() const {
  if (paused_ || cycle_ < guard_until_) return true;
  if (bus_op_ && bus_op_->quiet) return true;
  if (update_quiet_) return true;
  if (!updates_.empty() && updates_.front().not_before <= cycle_) {
    const int32_t lead = static_cast<int32_t>(updates_.front().record.apply - static_cast<uint32_t>(next_sample()));
    if (lead < 2) return true;
  }
  return false;
}

void Bench::step() {
  if (stopped_) return;
  top_->clk = 0;
  top_->strobe_valid = 0;
  top_->strobe_epoch = 0;
  top_->reg_valid = bus_active_;
  top_->update_valid = update_active_;
  top_->acq_valid = acq_active_;
  drive_bus();
  drive_update();
  drive_acq();
  dump_ready_ = !hold_dumps_ && chance(ready_chance_);
  top_->dump_ready = dump_ready_;
  top_->eval();

  // Keep a strobe off the cycle on which a register access completes
  if (cycle_ >= next_strobe_cycle_ && !strobe_held() && !(bus_active_ && top_->reg_ready)) {
    drive_strobe();
    top_->eval();
  }

  // Handshakes of this cycle, in the order the model sees them
  if (bus_active_ && top_->reg_ready) complete_bus();
  if (update_active_ && top_->update_ready) complete_update();
  if (top_->dump_valid && top_->dump_ready) take_dump();

  // Acquisition response first, so that a request accepted on this cycle is
  // not yet outstanding
  if (top_->acq_rsp_valid) take_acq_response();
  if (acq_active_ && top_->acq_ready) {
    accept_acq();
  } else if (acq_active_) {
    ++acq_stalls_;
  }
  if (top_->late_update_evt) ++late_events_;
  if (top_->update_overrun_evt) ++overrun_events_;
  if (top_->dump_overrun_evt) ++dump_overrun_events_;

  top_->clk = 1;
  top_->eval();
  ++cycle_;

  if (context_->gotError() || context_->gotFinish()) {
    fail("simulation stopped (assertion or $stop/$finish)");
    stopped_ = true;
  }
  if (cycle_ > max_cycles_) {
    fail("watchdog: cycle limit " + std::to_string(max_cycles_) + " reached");
    stopped_ = true;
  }
  if (next_sample() >= next_progress_sample_) {
    std::printf("  [%s] sample %" PRIu64 ", cycle %" PRIu64 ", %" PRIu64 " dumps checked\n", name_.c_str(),
                next_sample(), cycle_, dumps_checked_);
    std::fflush(stdout);
    next_progress_sample_ = next_sample() + kProgressSamples;
  }
}

void Bench::run_cycles(uint64_t count) {
  for (uint64_t i = 0; i < count && !stopped_; ++i) step();
}

void Bench::run_samples(uint64_t count) { run_until_sample(next_sample() + count); }

void Bench::run_until_sample(uint64_t sample) {
  while (!stopped_ && next_sample() < sample) step();
}

bool Bench::run_until(const std::function<bool()> &done, uint64_t limit_cycles, const char *what) {
  const uint64_t end = cycle_ + limit_cycles;
  while (!stopped_ && !done()) {
    if (cycle_ >= end) {
      fail(std::string("timed out waiting for ") + what);
      return false;
    }
    step();
  }
  return !stopped_;
}

// Strobe generator
void Bench::drive_strobe() {
  const uint64_t index = next_sample();
  const auto [adc_i, adc_q] = stimulus_(index);
  model_.strobe(adc_i, adc_q);

  // Follow the bank the model filled; a dropped epoch reaches no engine
  const bool epoch = model_.last_epoch() && !model_.last_epoch_dropped();
  const bool bank = epoch && model_.last_epoch_bank() == 1;

  top_->strobe_valid = 1;
  top_->strobe_index = index;
  top_->strobe_epoch = epoch;
  top_->strobe_epoch_bank = bank;
  top_->strobe_i = static_cast<uint8_t>(model_.last_i()) & 0xF;
  top_->strobe_q = static_cast<uint8_t>(model_.last_q()) & 0xF;
  last_strobe_cycle_ = cycle_;
  next_strobe_cycle_ = cycle_ + random(gap_lo_, gap_hi_);
  model_strobe_dumps();
  refresh_meas();
}

void Bench::refresh_meas() {
  const uint32_t status = model_read(kMeasStatus);
  top_->meas_full = (status & 3u) != 0;
  top_->meas_bank = (status >> 2) & 1u;
}

// Register bus driver
void Bench::drive_bus() {
  if (!bus_op_ || bus_active_) return;
  if (cycle_ < bus_not_before_) return;
  if (bus_op_->quiet && cycle_ < last_strobe_cycle_ + kQuietCycles) return;
  top_->reg_valid = 1;
  top_->reg_write = bus_op_->write;
  top_->reg_addr = bus_op_->addr;
  top_->reg_wdata = bus_op_->data;
  bus_active_ = true;
}

void Bench::complete_bus() {
  BusOp &op = *bus_op_;
  op.result.error = top_->reg_error;
  op.result.rdata = op.write ? 0 : top_->reg_rdata;
  if (op.write) {
    op.result.model_error = !model_.write(op.addr, op.data);
  } else {
    uint32_t data = 0;
    op.result.model_error = !model_.read(op.addr, data);
    op.result.model_rdata = data;
  }

  // Code memory is not reset, so only written words have an expected value
  bool known = true;
  const bool code_block = (op.addr >> 16) == 8 + kEngine;
  const int code_slot = (op.addr >> 12) & 0xF;
  const int code_word = (op.addr >> 2) & 0x3FF;
  if (code_block && code_slot < kSlots) {
    if (op.write && !op.result.model_error) {
      code_written_[code_slot][code_word] = true;
      code_data_[code_slot][code_word] = op.data;
    }
    known = code_written_[code_slot][code_word];
  }

  if (op.compare) {
    if (op.result.error != op.result.model_error) {
      fail(std::string(op.write ? "write " : "read ") + hex(op.addr) + (op.write ? " data " + hex(op.data) : "") +
           ": response " + (op.result.error ? "SLVERR" : "OKAY") + ", model " +
           (op.result.model_error ? "SLVERR" : "OKAY"));
    } else if (!op.write && !op.result.error && known && op.result.rdata != op.result.model_rdata) {
      fail("read " + hex(op.addr) + ": " + hex(op.result.rdata) + ", model " + hex(op.result.model_rdata));
    }
  }
  op.done = true;
  bus_active_ = false;
  bus_op_ = nullptr;
  bus_not_before_ = cycle_ + 1 + random(0, 6);
}

Access Bench::run_access(bool write, uint32_t addr, uint32_t data, bool quiet, bool compare) {
  BusOp op;
  op.write = write;
  op.addr = addr;
  op.data = data;
  op.quiet = quiet;
  op.compare = compare;
  bus_op_ = &op;
  const uint64_t end = cycle_ + kAccessLimitCycles;
  while (!stopped_ && !op.done) {
    if (cycle_ >= end) {
      fail(std::string("register ") + (write ? "write " : "read ") + hex(addr) + " got no ready");
      stopped_ = true;
      break;
    }
    step();
  }
  if (!op.done) {
    bus_op_ = nullptr;
    bus_active_ = false;
    top_->reg_valid = 0;
  }
  return op.result;
}

// Channel status changes while a rotation is in flight, so reads and the
// writes whose answer or effect depends on that status are kept clear of it.
// The command parameter registers are plain holding registers and the code
// memory is not timed by the rotation.
bool Bench::needs_quiet(uint32_t addr, bool write) {
  if ((addr >> 16) != 1) return false;
  const uint32_t offset = addr & 0xFF;
  if (write && offset >= kCmdApply && offset <= kCmdDump) return false;
  return true;
}

Access Bench::write(uint32_t addr, uint32_t data) {
  return run_access(true, addr, data, needs_quiet(addr, true), true);
}

Access Bench::read(uint32_t addr) { return run_access(false, addr, 0, needs_quiet(addr, false), true); }

Access Bench::expect_write(uint32_t addr, uint32_t data, bool error) {
  Access result = run_access(true, addr, data, needs_quiet(addr, true), true);
  if (!stopped_ && result.model_error != error) {
    fail("write " + hex(addr) + " data " + hex(data) + ": model answered " +
         (result.model_error ? "SLVERR" : "OKAY") + ", test expected " + (error ? "SLVERR" : "OKAY"));
  }
  return result;
}

void Bench::model_write(uint32_t addr, uint32_t data) {
  if (!model_.write(addr, data)) fail("model refused its own write to " + hex(addr));
  refresh_meas();
}

uint32_t Bench::model_read(uint32_t addr) {
  uint32_t data = 0;
  model_.read(addr, data);
  return data;
}

// Update driver
void Bench::send_update(const cg::UpdateRecord &record, uint64_t not_before_cycle) {
  UpdateItem item;
  item.record = record;
  item.not_before = not_before_cycle;
  updates_.push_back(item);
}

void Bench::drive_update() {
  if (update_active_ || updates_.empty()) return;
  const UpdateItem &item = updates_.front();
  if (cycle_ < item.not_before) return;
  const int32_t lead = static_cast<int32_t>(item.record.apply - static_cast<uint32_t>(next_sample()));
  update_quiet_ = lead < 2;
  if (update_quiet_ && cycle_ < last_strobe_cycle_ + kQuietCycles) return;

  const cg::UpdateRecord &r = item.record;
  top_->update_valid = 1;
  top_->update_channel = r.channel;
  top_->update_apply = r.apply;
  top_->update_cmd_seq = r.cmd_seq & 0xF;
  top_->update_carr_freq = static_cast<uint32_t>(r.carr_freq);
  top_->update_code_freq = r.code_freq;
  top_->update_code_step = static_cast<uint8_t>(r.code_step);
  top_->update_carr_step = static_cast<uint32_t>(r.carr_step);
  top_->update_overlay_step = r.overlay_step & 0x7FF;
  top_->update_dump_ms = r.dump_ms & 0x1F;
  top_->update_overlay_wipe = r.overlay_wipe;
  top_->update_state = r.state & 0xF;
  top_->update_lock = r.lock & 3;
  top_->update_cn0 = r.cn0;
  update_active_ = true;
}

void Bench::complete_update() {
  const cg::UpdateRecord &record = updates_.front().record;
  model_.update(record);
  const int32_t lead = static_cast<int32_t>(record.apply - static_cast<uint32_t>(next_sample()));
  if (update_quiet_ || lead < 2) guard_until_ = cycle_ + kUpdateGuardCycles;
  updates_.pop_front();
  update_active_ = false;
  update_quiet_ = false;
}

void Bench::wait_updates() {
  run_until([this]() { return updates_.empty(); }, 200000, "loop updates to be accepted");
}

// Acquisition read port
bool Bench::code_word(int slot, int word, uint32_t &data) const {
  if (slot < 0 || slot >= kSlots || word < 0 || word >= 1024 || !code_written_[slot][word]) return false;
  data = code_data_[slot][word];
  return true;
}

void Bench::drive_acq() {
  if (!acq_outstanding_.empty() && cycle_ - acq_outstanding_.front().accepted > kAcqLimitCycles) {
    const AcqRead &read = acq_outstanding_.front();
    fail("acquisition read slot " + std::to_string(read.slot) + " word " + std::to_string(read.word) +
         " accepted at cycle " + std::to_string(read.accepted) + " got no response in " +
         std::to_string(kAcqLimitCycles) + " cycles");
    stopped_ = true;
    return;
  }
  if (acq_active_) {
    if (cycle_ - acq_since_ > kAcqLimitCycles) {
      fail("acquisition read slot " + std::to_string(acq_slot_) + " word " + std::to_string(acq_word_) +
           " got no ready in " + std::to_string(kAcqLimitCycles) + " cycles");
      stopped_ = true;
    }
    return;
  }
  if (acq_queue_.empty() && !acq_source_) return;
  if (!chance(acq_valid_chance_)) return;
  int slot = 0;
  int word = 0;
  if (!acq_queue_.empty()) {
    slot = acq_queue_.front().first;
    word = acq_queue_.front().second;
    acq_queue_.pop_front();
  } else if (!acq_source_ || !acq_source_(slot, word)) {
    return;
  }
  uint32_t data = 0;
  if (word >= kPilotWords || !code_word(slot, kPilotBase / 4 + word, data)) {
    fail("test setup: acquisition read of slot " + std::to_string(slot) + " word " + std::to_string(word) +
         ", which the test never wrote");
    return;
  }
  top_->acq_valid = 1;
  top_->acq_slot = slot;
  top_->acq_word = word;
  acq_slot_ = slot;
  acq_word_ = word;
  acq_since_ = cycle_;
  acq_active_ = true;
}

void Bench::accept_acq() {
  AcqRead read;
  read.slot = acq_slot_;
  read.word = acq_word_;
  read.accepted = cycle_;
  code_word(read.slot, kPilotBase / 4 + read.word, read.data);
  acq_outstanding_.push_back(read);
  ++acq_accepted_;
  acq_active_ = false;
}

void Bench::take_acq_response() {
  const uint32_t data = top_->acq_rdata;
  if (acq_outstanding_.empty()) {
    fail("acquisition response valid with no read outstanding, data " + hex(data) + ", " +
         std::to_string(acq_accepted_) + " accepted, " + std::to_string(acq_responses_) + " answered");
    return;
  }
  const AcqRead read = acq_outstanding_.front();
  acq_outstanding_.pop_front();
  ++acq_responses_;
  if (data != read.data) {
    fail("acquisition read " + std::to_string(acq_responses_) + " (slot " + std::to_string(read.slot) + " word " +
         std::to_string(read.word) + ", accepted at cycle " + std::to_string(read.accepted) + "): " + hex(data) +
         ", written " + hex(read.data));
  }
}

bool Bench::acq_wait_idle(uint64_t limit_cycles) {
  return run_until([this]() { return acq_queue_.empty() && !acq_active_ && acq_outstanding_.empty(); },
                   limit_cycles, "acquisition reads to be answered");
}

// Dump sink
void Bench::model_strobe_dumps() {
  auto &dumps = model_.dumps();
  while (!dumps.empty()) {
    const cg::DumpRecord record = dumps.front();
    dumps.pop_front();
    const int slot = static_cast<int>(record.channel) - kFirstChannel;
    if (slot < 0 || slot >= kSlots) {
      fail("model dumped channel " + std::to_string(record.channel) + " outside the engine");
      continue;
    }
    ++model_dump_count_[slot];
    last_model_dump_[slot] = record;

    // The model knows no stream timing. A slot whose last dump has not been
    // taken yet drops the new one, so the drop is predicted from what the
    // sink held and reported to the model as the engine's overrun.
    if (held_[slot]) {
      ++dumps_dropped_;
      model_.dump_overrun(record.channel);
      drop_strobe_cycle_[slot] = cycle_;
      note("channel " + std::to_string(record.channel) + " dump of sample " + std::to_string(record.sample) +
           " expected dropped");
      continue;
    }
    expected_[slot].push_back(record);
    held_[slot] = true;
    drop_strobe_cycle_[slot] = 0;
  }
}

cg::DumpRecord Bench::wait_model_dump(int slot, uint64_t limit_samples) {
  const uint64_t count = model_dump_count_[slot];
  const uint64_t end = next_sample() + limit_samples;
  while (!stopped_ && model_dump_count_[slot] == count) {
    if (next_sample() >= end) {
      fail("model emitted no dump of slot " + std::to_string(slot) + " within " + std::to_string(limit_samples) +
           " samples (test setup)");
      stopped_ = true;
      break;
    }
    step();
  }
  return last_model_dump_[slot];
}

void Bench::take_dump() {
  cg::DumpRecord seen;
  seen.channel = top_->dump_channel;
  seen.sample = top_->dump_sample;
  seen.period_count = top_->dump_period_count;
  seen.ms_in_code = top_->dump_ms_in_code;
  seen.overlay_index = top_->dump_overlay_index;
  seen.carr_freq = static_cast<int32_t>(top_->dump_carr_freq);
  seen.code_freq = top_->dump_code_freq;
  seen.settings.pilot_sel = top_->dump_pilot_sel;
  seen.settings.b6_blank = top_->dump_b6_blank;
  seen.settings.b6_invert = top_->dump_b6_invert;
  seen.settings.code_ms = top_->dump_code_ms;
  seen.settings.overlay_len = top_->dump_overlay_len;
  seen.settings.mask = top_->dump_mask;
  const uint64_t offsets = top_->dump_offsets;
  seen.settings.off_ve = static_cast<int8_t>(offsets >> 0);
  seen.settings.off_e = static_cast<int8_t>(offsets >> 8);
  seen.settings.off_l = static_cast<int8_t>(offsets >> 16);
  seen.settings.off_vl = static_cast<int8_t>(offsets >> 24);
  seen.settings.off_e6 = static_cast<int8_t>(offsets >> 32);
  seen.settings.off_l6 = static_cast<int8_t>(offsets >> 40);
  seen.settings.rho = static_cast<int16_t>(top_->dump_rho);
  seen.settings.beta = static_cast<int16_t>(top_->dump_beta);
  seen.settings.tlp_mode = top_->dump_tlp_mode;
  seen.settings.coef_bank = top_->dump_coef_bank;
  seen.dump_ms = top_->dump_dump_ms;
  seen.overlay_wipe = top_->dump_overlay_wipe;
  seen.saturated = top_->dump_saturated;
  seen.restart = top_->dump_restart;
  seen.cmd_seq = top_->dump_cmd_seq;
  seen.state = top_->dump_state;
  seen.overlay_bit = top_->dump_overlay_bit;
  for (int tap = 0; tap < cg::kNumTaps; ++tap) {
    seen.acc[tap].i = sign_extend(wide_field(top_->dump_acc_i.data(), tap * cg::kAccWidth, cg::kAccWidth), 26);
    seen.acc[tap].q = sign_extend(wide_field(top_->dump_acc_q.data(), tap * cg::kAccWidth, cg::kAccWidth), 26);
  }

  const int slot = static_cast<int>(seen.channel) - kFirstChannel;
  if (slot < 0 || slot >= kSlots) {
    fail("dump from channel " + std::to_string(seen.channel) + " outside the engine");
    return;
  }
  if (drop_strobe_cycle_[slot] != 0 && cycle_ - drop_strobe_cycle_[slot] < kDropWindowCycles) {
    fail("dump of channel " + std::to_string(seen.channel) +
         " taken too close to its next dump to predict the drop (testbench timing)");
  }
  held_[slot] = false;
  drop_strobe_cycle_[slot] = 0;
  if (expected_[slot].empty()) {
    fail("unexpected dump: channel " + std::to_string(seen.channel) + " sample " + std::to_string(seen.sample));
    return;
  }
  const cg::DumpRecord expected = expected_[slot].front();
  expected_[slot].pop_front();
  compare_dump(seen, expected);
  ++dumps_checked_;
  if (dump_callback_) dump_callback_(expected);
}

void Bench::compare_dump(const cg::DumpRecord &seen, const cg::DumpRecord &expected) {
  if (seen == expected) return;
  std::string text = "dump channel " + std::to_string(expected.channel) + " sample " +
                     std::to_string(expected.sample) + " differs:";
  auto field = [&](const char *label, int64_t got, int64_t want) {
    if (got != want) text += std::string(" ") + label + "=" + std::to_string(got) + " (model " + std::to_string(want) + ")";
  };
  field("channel", seen.channel, expected.channel);
  field("sample", static_cast<int64_t>(seen.sample), static_cast<int64_t>(expected.sample));
  field("period_count", seen.period_count, expected.period_count);
  field("ms_in_code", seen.ms_in_code, expected.ms_in_code);
  field("overlay_index", seen.overlay_index, expected.overlay_index);
  field("carr_freq", seen.carr_freq, expected.carr_freq);
  field("code_freq", seen.code_freq, expected.code_freq);
  field("dump_ms", seen.dump_ms, expected.dump_ms);
  field("overlay_wipe", seen.overlay_wipe, expected.overlay_wipe);
  field("saturated", seen.saturated, expected.saturated);
  field("restart", seen.restart, expected.restart);
  field("cmd_seq", seen.cmd_seq, expected.cmd_seq);
  field("state", seen.state, expected.state);
  field("overlay_bit", seen.overlay_bit, expected.overlay_bit);
  if (!(seen.settings == expected.settings)) {
    text += " settings {" + settings_text(seen.settings) + "} (model {" + settings_text(expected.settings) + "})";
  }
  static const char *const kTapNames[cg::kNumTaps] = {"VE", "E", "P", "L", "VL", "E6", "P6", "L6", "DP"};
  for (int tap = 0; tap < cg::kNumTaps; ++tap) {
    if (!(seen.acc[tap] == expected.acc[tap])) {
      text += std::string(" ") + kTapNames[tap] + "=(" + std::to_string(seen.acc[tap].i) + "," +
              std::to_string(seen.acc[tap].q) + ") (model (" + std::to_string(expected.acc[tap].i) + "," +
              std::to_string(expected.acc[tap].q) + "))";
    }
  }
  fail(text);
}

uint64_t Bench::dumps_pending() const {
  uint64_t count = 0;
  for (const auto &queue : expected_) count += queue.size();
  return count;
}

void Bench::drain() {
  const bool hold = hold_dumps_;
  const double ready = ready_chance_;
  hold_dumps_ = false;
  ready_chance_ = 1.0;
  const uint64_t saved_guard = guard_until_;
  guard_until_ = cycle_ + 400;
  const uint64_t end = cycle_ + 300;
  while (!stopped_ && cycle_ < end) step();
  guard_until_ = saved_guard;
  hold_dumps_ = hold;
  ready_chance_ = ready;
  for (int slot = 0; slot < kSlots; ++slot) {
    for (const auto &record : expected_[slot]) {
      fail("missing dump: channel " + std::to_string(record.channel) + " sample " + std::to_string(record.sample));
    }
    expected_[slot].clear();
    held_[slot] = false;
  }
}

// Event bits
void Bench::check_events() {
  const uint32_t irq = model_.irq_status();
  auto compare = [&](const char *label, bool model_set, uint64_t seen) {
    if (model_set != (seen != 0)) {
      fail(std::string(label) + ": " + std::to_string(seen) + " pulses from the engine, expected " +
           (model_set ? "at least one" : "none"));
    }
  };
  compare("LATE_UPDATE", (irq & cg::kIrqLateUpdate) != 0, late_events_);
  compare("UPDATE_OVERRUN", (irq & cg::kIrqUpdateOverrun) != 0, overrun_events_);
  compare("DUMP_OVERRUN", (irq & cg::kIrqDumpOverrun) != 0, dump_overrun_events_);
}

void Bench::finish() {
  if (!stopped_) drain();
  if (!stopped_) check_events();
}

// Channel helpers
void Bench::load_code(int slot, int code_ms, int overlay_len) {
  const int code_words = (1023 * code_ms + 31) / 32;
  const int overlay_words = (overlay_len + 31) / 32;
  const uint32_t base = code_base(slot);
  for (int word = 0; word < code_words && !stopped_; ++word) {
    write(base + kPilotBase + 4 * word, static_cast<uint32_t>(rng()));
    write(base + kDataBase + 4 * word, static_cast<uint32_t>(rng()));
  }
  for (int word = 0; word < overlay_words && !stopped_; ++word) {
    write(base + kOverlayBase + 4 * word, static_cast<uint32_t>(rng()));
  }
}

void Bench::write_settings(int slot, const cg::Settings &s, bool commit) {
  const uint32_t base = channel_base(slot);
  const uint32_t replica = (s.pilot_sel & 3u) | (s.b6_blank ? 4u : 0u) | (s.b6_invert ? 8u : 0u) |
                           ((s.code_ms & 0xFu) << 4) | ((s.overlay_len & 0xFFFu) << 8);
  write(base + kSetReplica, replica);
  write(base + kSetMaskLo, static_cast<uint32_t>(s.mask));
  write(base + kSetMaskHi, static_cast<uint32_t>(s.mask >> 32) & 1u);
  write(base + kSetTaps, static_cast<uint8_t>(s.off_ve) | static_cast<uint8_t>(s.off_e) << 8 |
                             static_cast<uint8_t>(s.off_l) << 16 | static_cast<uint32_t>(static_cast<uint8_t>(s.off_vl)) << 24);
  write(base + kSetTaps6, static_cast<uint8_t>(s.off_e6) | static_cast<uint8_t>(s.off_l6) << 8);
  write(base + kSetWeights, static_cast<uint16_t>(s.rho) | static_cast<uint32_t>(static_cast<uint16_t>(s.beta)) << 16);
  write(base + kSetTlp, s.tlp_mode | (s.coef_bank ? 0x100u : 0u));
  if (commit) write(base + kSetCommit, 1);
}

void Bench::handoff(int slot, const Handoff &h) {
  const uint32_t base = channel_base(slot);
  write(base + kCmdApply, h.apply);
  write(base + kCmdCarrFreq, static_cast<uint32_t>(h.carr_freq));
  write(base + kCmdCodeFreq, h.code_freq);
  write(base + kCmdCarrPhase, h.carr_phase);
  write(base + kCmdCodeFrac, h.code_frac);
  write(base + kCmdCodePos, (h.chip_in_ms & 0x3FFu) | ((h.ms_in_code & 0xFu) << 10));
  write(base + kCmdOverlay, h.overlay & 0x7FFu);
  write(base + kCmdPeriod, h.period);
  write(base + kCmdDump, (h.dump_ms & 0x1Fu) | (h.overlay_wipe ? 0x100u : 0u));
  expect_write(base + kCmdIssue, kCmdHandoff, false);
}

bool Bench::issue_nco(int slot, uint32_t apply, int32_t carr_freq, uint32_t code_freq, int32_t carr_step,
                      int8_t code_step, int dump_ms, bool wipe) {
  const uint32_t base = channel_base(slot);
  write(base + kCmdApply, apply);
  write(base + kCmdCarrFreq, static_cast<uint32_t>(carr_freq));
  write(base + kCmdCodeFreq, code_freq);
  write(base + kCmdCarrPhase, static_cast<uint32_t>(carr_step));
  write(base + kCmdCodeStep, static_cast<uint8_t>(code_step));
  const uint32_t stage = dump_ms > 0 ? (0x200u | (static_cast<uint32_t>(dump_ms) & 0x1Fu) | (wipe ? 0x100u : 0u)) : 0u;
  write(base + kCmdDump, stage);
  return !write(base + kCmdIssue, kCmdNco).error;
}

uint32_t Bench::channel_status(int slot) { return read(channel_base(slot) + kChStatus).rdata; }

uint32_t Bench::channel_flags(int slot) { return read(channel_base(slot) + kChFlags).rdata; }

}  // namespace engine_tb
