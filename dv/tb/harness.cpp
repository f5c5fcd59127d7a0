// Top-level test harness

#include "harness.h"

#include <algorithm>
#include <chrono>
#include <cstdarg>
#include <cstddef>
#include <cstdio>
#include <string>

#include "Vtb_top.h"
#include "cg_fe_model.h"
#include "cg_model_rec.h"
#include "regmap.h"
#include "verilated.h"

#include "../cover/coverage_file.h"

namespace tb {

namespace {

constexpr uint64_t kTicksPerCore = 8;
constexpr uint64_t kTicksPerAdc = 80;
constexpr uint64_t kGapCycles = 32;
constexpr uint64_t kStrobeSpacing = 10;
constexpr size_t kResyncLength = 12;
constexpr size_t kResyncSearch = 64;
constexpr size_t kKeptAtRelease = 3;
constexpr uint64_t kChainDrainCycles = 40;  // FIFO read to strobe through the front-end chain, with margin
constexpr uint64_t kLossySettle = 32;
constexpr int kMaxMessages = 60;
constexpr uint64_t kMaxAssertionFailures = 20;
constexpr uint64_t kProgressCycles = 5'000'000;

double now_seconds() {
  using Clock = std::chrono::steady_clock;
  return std::chrono::duration<double>(Clock::now().time_since_epoch()).count();
}

int32_t sign_extend(uint32_t value, int width) {
  const uint32_t sign = 1u << (width - 1);
  value &= (width == 32) ? 0xFFFFFFFFu : ((1u << width) - 1);
  return static_cast<int32_t>((value ^ sign) - sign);
}

// Bit field of a wide Verilator port
uint32_t wide_field(const uint32_t *words, int lsb, int width) {
  uint64_t pair = words[lsb / 32];
  if ((lsb % 32) + width > 32) pair |= static_cast<uint64_t>(words[lsb / 32 + 1]) << 32;
  return static_cast<uint32_t>((pair >> (lsb % 32)) & ((1ull << width) - 1));
}

std::string describe_settings_diff(const cg::Settings &a, const cg::Settings &b) {
  std::string out;
  auto field = [&](const char *name, long long x, long long y) {
    if (x == y) return;
    char text[96];
    std::snprintf(text, sizeof text, " settings.%s %lld/%lld", name, x, y);
    out += text;
  };
  field("pilot_sel", a.pilot_sel, b.pilot_sel);
  field("b6_blank", a.b6_blank, b.b6_blank);
  field("b6_invert", a.b6_invert, b.b6_invert);
  field("code_ms", a.code_ms, b.code_ms);
  field("overlay_len", a.overlay_len, b.overlay_len);
  field("mask", static_cast<long long>(a.mask), static_cast<long long>(b.mask));
  field("off_ve", a.off_ve, b.off_ve);
  field("off_e", a.off_e, b.off_e);
  field("off_l", a.off_l, b.off_l);
  field("off_vl", a.off_vl, b.off_vl);
  field("off_e6", a.off_e6, b.off_e6);
  field("off_l6", a.off_l6, b.off_l6);
  field("rho", a.rho, b.rho);
  field("beta", a.beta, b.beta);
  field("tlp_mode", a.tlp_mode, b.tlp_mode);
  field("coef_bank", a.coef_bank, b.coef_bank);
  return out;
}

}  // namespace

struct Harness::Sampled {
  bool awready = false, wready = false, bvalid = false, arready = false, rvalid = false;
  uint32_t bresp = 0, rresp = 0, rdata = 0;

  AxiMasterPins mem;

  bool strobe_valid = false;
  uint64_t strobe_index = 0;
  bool strobe_epoch = false;
  int8_t strobe_i = 0, strobe_q = 0;

  bool pps = false;
  bool dump_fire = false;
  cg::DumpRecord dump;
  DumpExtra extra;

  bool tlp_fire = false;
  cg::TlpResult tlp;
  cg::LoopInfo info;

  bool lock_fire = false;
  cg::LockResult lock;

  bool update_fire = false;
  cg::UpdateRecord update;
};

Harness::Harness(const Options &options)
    : options_(options),
      context_(std::make_unique<VerilatedContext>()),
      synth_(options.seed * 7919 + 17),
      rng_(options.seed),
      memory_(options.seed * 104729 + 3, [this](const std::string &text) { error("%s", text.c_str()); }) {
  // Start from random flop values and keep going past assertion failures
  context_->randReset(options.rand_reset);
  context_->randSeed(static_cast<int>(options.seed % 1000003) + 1);
  context_->fatalOnError(false);
  context_->errorLimit(1 << 30);
  context_->assertOn(options.assertions);
  const char *program[] = {"cg_tb"};
  context_->commandArgs(1, program);
  for (const std::string &plusarg : options.plusargs) {
    const char *argv[] = {"cg_tb", plusarg.c_str()};
    context_->commandArgsAdd(2, argv);
  }
  top_ = std::make_unique<Vtb_top>(context_.get(), "tb_top");

  adc_phase_ = options.adc_phase >= 0 ? options.adc_phase % static_cast<int>(kTicksPerAdc)
                                      : static_cast<int>(rng_() % kTicksPerAdc);
  adc_ticks_ = kTicksPerAdc;
  adc_rise_tick_ = adc_phase_ > 0 ? static_cast<uint64_t>(adc_phase_) : kTicksPerAdc;
  adc_fall_tick_ = (static_cast<uint64_t>(adc_phase_) + kTicksPerAdc / 2) % kTicksPerAdc;

  // Hold both domains in reset
  top_->clk_core = 0;
  top_->clk_adc = 0;
  top_->rst_core_n = 1;
  top_->rst_adc_n = 1;
  top_->event_in = 0;
  top_->acq_preload_valid = 0;
  top_->acq_hold_valid = 0;
  top_->s_awvalid = 0;
  top_->s_wvalid = 0;
  top_->s_arvalid = 0;
  top_->s_bready = 0;
  top_->s_rready = 0;
  top_->s_awprot = 0;
  top_->s_arprot = 0;
  top_->m_awready = 0;
  top_->m_wready = 0;
  top_->m_bvalid = 0;
  top_->m_bid = 0;
  top_->m_bresp = 0;
  pins_.k = synth_.index();
  synth_.next(pins_.i, pins_.q);
  top_->adc_i = static_cast<uint8_t>(pins_.i);
  top_->adc_q = static_cast<uint8_t>(pins_.q);
  eval();

  // Assert the resets with a falling edge, which the asynchronous resets need
  top_->rst_core_n = 0;
  top_->rst_adc_n = 0;
  eval();

  // A flop whose reset input starts low from its random initial value sees
  // no falling edge, and Verilator resets it only at its first clock edge.
  // Clock both domains twice with assertions off, as a reset held since
  // power-up would have done, before any check starts.
  context_->assertOn(false);
  for (int edge = 0; edge < 4; ++edge) {
    top_->clk_core = edge % 2 == 0;
    top_->clk_adc = edge % 2 == 0;
    eval();
  }
  context_->assertOn(options.assertions);

  // Close the loops in the model when the build carries the loop chain, or
  // answer the loop blocks as reserved
  loops_.set_enabled(options.closed_loops && top_->loop_chain);
  loops_.set_post_updates(false);
  model_.attach_loops(&loops_);
  model_.track_coef_results(true);
  model_.attach_block(&acq_);

  start_time_ = now_seconds();
  next_progress_ = kProgressCycles;
}

Harness::~Harness() {
  top_->final();
  cg_cover::write(*context_);
}

void Harness::eval() {
  context_->time(cycle_);
  top_->eval();
}

double Harness::wall_seconds() const { return now_seconds() - start_time_; }

// Messages

void Harness::info(const char *format, ...) {
  char text[1024];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  std::printf("[%s] %10llu  %s\n", options_.test.c_str(), static_cast<unsigned long long>(cycle_),
              text);
  std::fflush(stdout);
}

void Harness::error(const char *format, ...) {
  ++errors_;
  if (errors_ > kMaxMessages) return;
  char text[2048];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  std::printf("[%s] %10llu  ERROR %s\n", options_.test.c_str(),
              static_cast<unsigned long long>(cycle_), text);
  if (errors_ == kMaxMessages) {
    std::printf("[%s] further errors are counted only\n", options_.test.c_str());
  }
  std::fflush(stdout);
}

void Harness::check(bool condition, const char *format, ...) {
  if (condition) return;
  char text[2048];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  error("%s", text);
}

int Harness::errors() const { return errors_ + static_cast<int>(context_->errorCount()); }

bool Harness::irq() const { return top_->irq; }

uint32_t Harness::agc_gain() const { return top_->agc_gain; }

uint64_t Harness::synth_index_of(uint64_t sample) const {
  if (!stream_known_) throw TestAbort("ADC stream position unknown");
  return static_cast<uint64_t>(static_cast<int64_t>(sample) + stream_offset_);
}

uint64_t Harness::dumps_matched_total() const {
  uint64_t total = 0;
  for (uint64_t count : matched_) total += count;
  return total;
}

// Clocks

void Harness::step() {
  const uint64_t end = (cycle_ + 1) * kTicksPerCore;
  for (uint64_t t = tick_ + 1; t <= end; ++t) {
    const bool core_rise = t % kTicksPerCore == 0;
    const bool core_fall = t % kTicksPerCore == kTicksPerCore / 2;
    const bool adc_rise = t == adc_rise_tick_;
    const bool adc_fall = t == adc_fall_tick_;
    if (!core_rise && !core_fall && !adc_rise && !adc_fall) continue;

    // Sample everything a rising edge will act on
    Sampled sampled;
    if (core_rise && adc_release_pending_ && cycle_ >= adc_reset_cycle_ + kChainDrainCycles) finish_adc_release();
    if (core_rise) sample_outputs(sampled);
    if (adc_rise && !adc_reset_) {
      pins_.tick = t;
      adc_queue_.push_back(pins_);
      if (adc_tap_) adc_tap_(pins_);
    }

    if (core_rise) top_->clk_core = 1;
    if (core_fall) top_->clk_core = 0;
    if (adc_rise) top_->clk_adc = 1;
    if (adc_fall) top_->clk_adc = 0;
    eval();

    // Drive the next ADC sample
    if (adc_rise) {
      ++adc_edges_;
      adc_rise_tick_ = t + adc_ticks_;
      adc_fall_tick_ = t + adc_ticks_ / 2;
      settle_lossy();
      pins_.k = synth_.index();
      synth_.set_gain_word(top_->agc_gain);
      synth_.next(pins_.i, pins_.q);
      top_->adc_i = static_cast<uint8_t>(pins_.i);
      top_->adc_q = static_cast<uint8_t>(pins_.q);
    }

    if (core_rise) {
      ++cycle_;
      free_coef_banks();
      on_axi(sampled);
      on_memory(sampled);
      on_strobe(sampled);
      stamp_marks();
      if (sampled.pps != pps_level_) {
        pps_level_ = sampled.pps;
        pps_log_.emplace_back(cycle_, pps_level_);
      }
      on_dump(sampled);
      on_loop_streams(sampled);
      check_gap();
      drive_axi();
      drive_memory();
      process_events(false);
    }
  }
  tick_ = end;

  if (cycle_ >= next_progress_) {
    next_progress_ += kProgressCycles;
    const double seconds = wall_seconds();
    info("sample %llu, %llu dumps compared, %.0f core cycles/s",
         static_cast<unsigned long long>(last_index_),
         static_cast<unsigned long long>(dumps_matched_total()),
         seconds > 0 ? static_cast<double>(cycle_) / seconds : 0.0);
  }
  if (context_->errorCount() > kMaxAssertionFailures) {
    throw TestAbort("more than " + std::to_string(kMaxAssertionFailures) + " assertion failures");
  }
  if (cycle_ > options_.watchdog_cycles) {
    throw TestAbort("watchdog expired after " + std::to_string(cycle_) + " core cycles");
  }
}

// A result frees the coefficient bank of its dump at the end of the cycle
// it leaves the TLP, and an access is served in the cycle before its answer,
// so the model frees the bank ahead of accesses answered two cycles later
void Harness::free_coef_banks() {
  while (!coef_frees_.empty() && coef_frees_.front().first + 2 <= cycle_) {
    const int channel = coef_frees_.front().second;
    coef_frees_.pop_front();
    post_model_event([channel](cg::Model &model) { model.coef_result_left(channel); });
  }
}

int Harness::adc_ratio() const { return static_cast<int>(adc_ticks_ / kTicksPerCore); }

void Harness::set_adc_ratio(int core_cycles) {
  if (core_cycles < 2) throw TestAbort("ADC period below two core cycles");
  adc_ticks_ = static_cast<uint64_t>(core_cycles) * kTicksPerCore;
  if (adc_ticks_ < kTicksPerAdc) lossy_ = true;
  settle_edges_ = 0;
}

// Once the ADC has run at 10:1 or slower for a while the FIFO drops no more
// samples, and the stream is found again as after a reset
void Harness::settle_lossy() {
  if (!lossy_ || adc_ticks_ < kTicksPerAdc) return;
  if (++settle_edges_ < kLossySettle) return;
  lossy_ = false;
  resync_ = true;
}

void Harness::run_cycles(uint64_t cycles) {
  for (uint64_t n = 0; n < cycles; ++n) step();
}

void Harness::run_samples(uint64_t samples) {
  const uint64_t target = strobes_since_reset_ + samples;
  const uint64_t limit = cycle_ + samples * 40 + 1000;
  while (strobes_since_reset_ < target) {
    step();
    if (cycle_ > limit) throw TestAbort("strobes stopped");
  }
}

void Harness::run_until_sample(uint64_t index) {
  if (strobe_seen() && last_index_ >= index) return;
  const uint64_t ahead = strobe_seen() ? index - last_index_ : index + 1;
  const uint64_t limit = cycle_ + ahead * 40 + 1000;
  while (!strobe_seen() || last_index_ < index) {
    step();
    if (cycle_ > limit) throw TestAbort("strobes stopped before sample " + std::to_string(index));
  }
}

void Harness::run_until(const std::function<bool()> &done, uint64_t max_cycles, const char *what) {
  const uint64_t limit = cycle_ + max_cycles;
  while (!done()) {
    step();
    if (cycle_ > limit) throw TestAbort(std::string("timed out waiting for ") + what);
  }
}

// Resets

void Harness::power_on() {
  events_.push_back(Event{EventKind::kCoreReset, cycle_});
  run_cycles(40 + rng_() % 40);

  // Release the two domains in a seeded order
  if (rng_() % 2) {
    set_adc_reset(false);
    run_cycles(rng_() % 30);
    set_core_reset(false);
  } else {
    set_core_reset(false);
    run_cycles(rng_() % 30);
    set_adc_reset(false);
  }
  run_until([this] { return strobe_seen(); }, 2000, "the first strobe");
  run_samples(kResyncLength + 2);
  sync_model();
  info("out of reset, ADC edge %d/80 of a sample period after the core edge", adc_phase_);
}

void Harness::set_core_reset(bool asserted) {
  if (asserted == core_reset_) return;
  top_->rst_core_n = !asserted;
  if (asserted) {
    // The master is reset with the core, so outstanding accesses are lost
    drop_pending_host();
    memory_.reset();
    marks_pending_.clear();
    marks_due_.clear();
    coef_frees_.clear();
    top_->m_awready = 0;
    top_->m_wready = 0;
    top_->m_bvalid = 0;
    if (resync_count_ > 0) resync(true);
    events_.push_back(Event{EventKind::kCoreReset, cycle_});
    strobes_since_reset_ = 0;
    gap_raised_ = false;
  } else {
    if (resync_count_ > 0) resync(true);
    trim_adc_queue();
    resync_ = true;
  }
  core_reset_ = asserted;
  eval();
}

void Harness::set_adc_reset(bool asserted) {
  if (asserted == adc_reset_) return;
  top_->rst_adc_n = !asserted;
  if (asserted) {
    if (adc_release_pending_) finish_adc_release();
    adc_reset_cycle_ = cycle_;
  } else {
    if (resync_count_ > 0) resync(true);
    adc_release_k_ = pins_.k;
    adc_release_pending_ = true;
    if (cycle_ >= adc_reset_cycle_ + kChainDrainCycles) finish_adc_release();
  }
  adc_reset_ = asserted;
  eval();
}

// Keep the few samples taken just before the release and look for the stream
// in the strobes that follow
void Harness::finish_adc_release() {
  size_t before = 0;
  for (const AdcSample &sample : adc_queue_) before += sample.k < adc_release_k_;
  for (; before > kKeptAtRelease; --before) adc_queue_.pop_front();
  resync_ = true;
  adc_release_pending_ = false;
}

void Harness::drop_pending_host() {
  for (AccessPtr *op : {&write_op_, &read_op_}) {
    if (!*op) continue;
    (*op)->aborted = true;
    (*op)->done = true;
    op->reset();
  }
  awvalid_ = wvalid_ = arvalid_ = false;
  top_->s_awvalid = 0;
  top_->s_wvalid = 0;
  top_->s_arvalid = 0;
}

// Outputs before a rising edge

void Harness::sample_outputs(Sampled &s) const {
  const Vtb_top &t = *top_;
  s.awready = t.s_awready;
  s.wready = t.s_wready;
  s.bvalid = t.s_bvalid;
  s.bresp = t.s_bresp;
  s.arready = t.s_arready;
  s.rvalid = t.s_rvalid;
  s.rresp = t.s_rresp;
  s.rdata = t.s_rdata;

  s.mem.awvalid = t.m_awvalid;
  s.mem.awid = t.m_awid;
  s.mem.awaddr = t.m_awaddr;
  s.mem.awlen = t.m_awlen;
  s.mem.awsize = t.m_awsize;
  s.mem.awburst = t.m_awburst;
  s.mem.awcache = t.m_awcache;
  s.mem.awprot = t.m_awprot;
  s.mem.wvalid = t.m_wvalid;
  s.mem.wdata = t.m_wdata;
  s.mem.wstrb = t.m_wstrb;
  s.mem.wlast = t.m_wlast;
  s.mem.bready = t.m_bready;

  s.pps = t.pps_out;
  s.strobe_valid = t.strobe_valid;
  if (s.strobe_valid) {
    s.strobe_index = t.strobe_index;
    s.strobe_epoch = t.strobe_epoch;
    s.strobe_i = static_cast<int8_t>(sign_extend(t.strobe_i, 4));
    s.strobe_q = static_cast<int8_t>(sign_extend(t.strobe_q, 4));
  }

  s.tlp_fire = t.tlp_valid && t.tlp_ready;
  if (s.tlp_fire) {
    cg::TlpResult &r = s.tlp;
    r.channel = t.tlp_channel;
    r.sample = t.tlp_sample;
    r.cmd_seq = t.tlp_cmd_seq;
    r.restart = t.tlp_restart;
    r.closed_loop = t.tlp_closed_loop;
    r.exponent = t.tlp_exponent;
    r.prompt_i = static_cast<int16_t>(t.tlp_prompt_i);
    r.prompt_q = static_cast<int16_t>(t.tlp_prompt_q);
    r.phase_error = static_cast<int32_t>(t.tlp_phase_error);
    r.freq_error = static_cast<int32_t>(t.tlp_freq_error);
    r.code_error = sign_extend(t.tlp_code_error, 18);
    r.carr_freq = static_cast<int32_t>(t.tlp_carr_freq);
    r.code_freq = t.tlp_code_freq;
    r.carr_step = static_cast<int32_t>(t.tlp_carr_step);
    r.dump_ms = t.tlp_dump_ms;
    r.overlay_wipe = t.tlp_overlay_wipe;
    cg::LoopInfo &info = s.info;
    info.state = t.tlp_info_state;
    info.ms_in_code = t.tlp_info_ms_in_code;
    info.overlay_index = t.tlp_info_overlay_index;
    info.overlay_bit = t.tlp_info_overlay_bit;
    info.code_ms = t.tlp_info_code_ms;
    info.overlay_len = t.tlp_info_overlay_len;
    info.off_ve = static_cast<int8_t>(t.tlp_info_off_ve);
    info.off_vl = static_cast<int8_t>(t.tlp_info_off_vl);
    info.saturated = t.tlp_info_saturated;
    int16_t *rails[6] = {&info.ve_i, &info.ve_q, &info.p_i, &info.p_q, &info.vl_i, &info.vl_q};
    for (int n = 0; n < 6; ++n) *rails[n] = static_cast<int16_t>(wide_field(t.tlp_info_rails.data(), 16 * n, 16));
  }

  s.lock_fire = t.lock_valid && t.lock_ready;
  if (s.lock_fire) {
    s.lock.tlp.channel = t.lock_channel;
    s.lock.lock = t.lock_flags;
    s.lock.cn0_valid = t.lock_cn0_valid;
    s.lock.cn0 = t.lock_cn0;
    s.lock.pli = static_cast<int16_t>(t.lock_pli);
  }

  s.update_fire = t.update_valid && t.update_ready;
  if (s.update_fire) {
    cg::UpdateRecord &u = s.update;
    u.channel = t.update_channel;
    u.apply = t.update_apply;
    u.cmd_seq = t.update_cmd_seq;
    u.carr_freq = static_cast<int32_t>(t.update_carr_freq);
    u.code_freq = t.update_code_freq;
    u.code_step = static_cast<int8_t>(t.update_code_step);
    u.carr_step = static_cast<int32_t>(t.update_carr_step);
    u.overlay_step = t.update_overlay_step;
    u.dump_ms = t.update_dump_ms;
    u.overlay_wipe = t.update_overlay_wipe;
    u.state = t.update_state;
    u.lock = t.update_lock;
    u.cn0 = t.update_cn0;
  }

  s.dump_fire = t.dump_valid && t.dump_ready;
  if (!s.dump_fire) return;
  cg::DumpRecord &d = s.dump;
  d.channel = t.dump_channel;
  d.sample = t.dump_sample;
  d.period_count = t.dump_period_count;
  d.ms_in_code = t.dump_ms_in_code;
  d.overlay_index = t.dump_overlay_index;
  d.carr_freq = static_cast<int32_t>(t.dump_carr_freq);
  d.code_freq = t.dump_code_freq;
  d.settings.pilot_sel = t.dump_pilot_sel;
  d.settings.b6_blank = t.dump_b6_blank;
  d.settings.b6_invert = t.dump_b6_invert;
  d.settings.code_ms = t.dump_code_ms;
  d.settings.overlay_len = t.dump_overlay_len;
  d.settings.mask = t.dump_mask;
  const uint64_t offsets = t.dump_offsets;
  d.settings.off_ve = static_cast<int8_t>(offsets >> 0);
  d.settings.off_e = static_cast<int8_t>(offsets >> 8);
  d.settings.off_l = static_cast<int8_t>(offsets >> 16);
  d.settings.off_vl = static_cast<int8_t>(offsets >> 24);
  d.settings.off_e6 = static_cast<int8_t>(offsets >> 32);
  d.settings.off_l6 = static_cast<int8_t>(offsets >> 40);
  d.settings.rho = static_cast<int16_t>(t.dump_rho);
  d.settings.beta = static_cast<int16_t>(t.dump_beta);
  d.settings.tlp_mode = t.dump_tlp_mode;
  d.settings.coef_bank = t.dump_coef_bank;
  d.dump_ms = t.dump_dump_ms;
  d.overlay_wipe = t.dump_overlay_wipe;
  d.saturated = t.dump_saturated;
  d.restart = t.dump_restart;
  d.cmd_seq = t.dump_cmd_seq;
  s.extra.state = t.dump_state;
  s.extra.overlay_bit = t.dump_overlay_bit;
  d.state = t.dump_state;
  d.overlay_bit = t.dump_overlay_bit;
  for (int tap = 0; tap < cg::kNumTaps; ++tap) {
    d.acc[tap].i = sign_extend(wide_field(t.dump_acc_i.data(), tap * cg::kAccWidth, cg::kAccWidth),
                               cg::kAccWidth);
    d.acc[tap].q = sign_extend(wide_field(t.dump_acc_q.data(), tap * cg::kAccWidth, cg::kAccWidth),
                               cg::kAccWidth);
  }
}

// Host master

AccessPtr Harness::post_write(uint32_t addr, uint32_t data, uint8_t strb) {
  auto access = std::make_shared<Access>();
  access->write = true;
  access->addr = addr;
  access->data = data;
  access->strb = strb;
  host_queue_.push_back(access);
  return access;
}

AccessPtr Harness::post_read(uint32_t addr) {
  auto access = std::make_shared<Access>();
  access->addr = addr;
  host_queue_.push_back(access);
  return access;
}

void Harness::wait(const AccessPtr &access, uint64_t max_cycles) {
  const uint64_t limit = cycle_ + max_cycles;
  while (!access->done) {
    step();
    if (cycle_ > limit) {
      char text[128];
      std::snprintf(text, sizeof text, "no response to the %s of 0x%05x", access->write ? "write" : "read",
                    access->addr);
      throw TestAbort(text);
    }
  }
}

bool Harness::write(uint32_t addr, uint32_t data, uint8_t strb) {
  AccessPtr access = post_write(addr, data, strb);
  wait(access);
  return !access->slverr && !access->aborted;
}

uint32_t Harness::read(uint32_t addr, bool *okay) {
  AccessPtr access = post_read(addr);
  wait(access);
  if (okay) *okay = !access->slverr && !access->aborted;
  return access->rdata;
}

void Harness::wait_host_idle(uint64_t max_cycles) {
  run_until([this] { return host_queue_.empty() && !write_op_ && !read_op_; }, max_cycles,
            "the host accesses to finish");
}

void Harness::cancel_queued() {
  for (const AccessPtr &access : host_queue_) {
    access->aborted = true;
    access->done = true;
  }
  host_queue_.clear();
}

void Harness::on_axi(const Sampled &s) {
  // Write address, data and response
  if (write_op_) {
    const bool both_done = aw_done_ && w_done_;
    if (awvalid_ && s.awready) aw_done_ = true;
    if (wvalid_ && s.wready) w_done_ = true;
    if (s.bvalid) {
      if (!both_done) error("bvalid before the AW and W handshakes of the write to 0x%05x", write_op_->addr);
      if (!b_seen_) {
        b_seen_ = true;
        write_op_->slverr = s.bresp != 0;
        write_op_->response_cycle = cycle_;
        events_.push_back(Event{EventKind::kAccess, cycle_, {}, true, {}, write_op_});
      }
      if (bready_) {
        write_op_->done = true;
        write_op_.reset();
      }
    }
  } else if (s.bvalid && !core_reset_) {
    error("bvalid with no write outstanding");
  }

  // Read address and data
  if (read_op_) {
    const bool ar_was_done = ar_done_;
    if (arvalid_ && s.arready) ar_done_ = true;
    if (s.rvalid) {
      if (!ar_was_done) error("rvalid before the AR handshake of the read of 0x%05x", read_op_->addr);
      if (!r_seen_) {
        r_seen_ = true;
        read_op_->slverr = s.rresp != 0;
        read_op_->rdata = s.rdata;
        read_op_->response_cycle = cycle_;
        events_.push_back(Event{EventKind::kAccess, cycle_, {}, true, {}, read_op_});
      }
      if (rready_) {
        read_op_->done = true;
        read_op_.reset();
      }
    }
  } else if (s.rvalid && !core_reset_) {
    error("rvalid with no read outstanding");
  }
}

void Harness::drive_axi() {
  std::uniform_int_distribution<int> delay(0, std::max(0, timing_.max_valid_delay));
  std::bernoulli_distribution ready(timing_.ready_prob);

  // Start queued accesses in order
  while (!core_reset_ && !host_queue_.empty()) {
    const AccessPtr &next = host_queue_.front();
    if (timing_.serial && (write_op_ || read_op_)) break;
    if (next->write && !write_op_) {
      write_op_ = next;
      aw_delay_ = delay(rng_);
      w_delay_ = delay(rng_);
      aw_done_ = w_done_ = b_seen_ = false;
    } else if (!next->write && !read_op_) {
      read_op_ = next;
      ar_delay_ = delay(rng_);
      ar_done_ = r_seen_ = false;
    } else {
      break;
    }
    next->issue_cycle = cycle_;
    host_queue_.pop_front();
  }

  // Raise each valid after its delay and hold it to the handshake
  auto hold = [](bool done, int &countdown) {
    if (done) return false;
    if (countdown > 0) {
      --countdown;
      return false;
    }
    return true;
  };
  awvalid_ = write_op_ && hold(aw_done_, aw_delay_);
  wvalid_ = write_op_ && hold(w_done_, w_delay_);
  arvalid_ = read_op_ && hold(ar_done_, ar_delay_);
  bready_ = ready(rng_);
  rready_ = ready(rng_);

  Vtb_top &t = *top_;
  t.s_awvalid = awvalid_;
  t.s_wvalid = wvalid_;
  t.s_arvalid = arvalid_;
  t.s_bready = bready_;
  t.s_rready = rready_;
  if (write_op_) {
    t.s_awaddr = write_op_->addr;
    t.s_wdata = write_op_->data;
    t.s_wstrb = write_op_->strb;
    t.s_awprot = write_op_->addr & 7;
  }
  if (read_op_) {
    t.s_araddr = read_op_->addr;
    t.s_arprot = (read_op_->addr >> 2) & 7;
  }
}

// Memory on the master port

void Harness::on_memory(const Sampled &s) {
  if (core_reset_) {
    memory_.check_quiet(s.mem);
    return;
  }
  memory_.clock(s.mem, cycle_);
}

void Harness::drive_memory() {
  if (core_reset_) return;
  const AxiSlavePins pins = memory_.drive();
  top_->m_awready = pins.awready;
  top_->m_wready = pins.wready;
  top_->m_bvalid = pins.bvalid;
  top_->m_bid = pins.bid;
  top_->m_bresp = pins.bresp;
}

// Strobe monitor

void Harness::on_strobe(const Sampled &s) {
  if (!s.strobe_valid) return;
  if (core_reset_) {
    error("strobe %llu during core reset", static_cast<unsigned long long>(s.strobe_index));
    return;
  }

  if (strobe_tap_) strobe_tap_(StrobeSeen{s.strobe_index, s.strobe_epoch, s.strobe_i, s.strobe_q});

  // Every index once, in order, at most one per ten cycles
  const uint64_t expected = strobes_since_reset_ == 0 ? 0 : last_index_ + 1;
  check(s.strobe_index == expected, "strobe carries sample %llu, expected %llu",
        static_cast<unsigned long long>(s.strobe_index), static_cast<unsigned long long>(expected));
  if (strobes_since_reset_ > 0) {
    check(cycle_ - last_strobe_cycle_ >= kStrobeSpacing, "strobes %llu cycles apart",
          static_cast<unsigned long long>(cycle_ - last_strobe_cycle_));
  }
  last_index_ = s.strobe_index;
  last_strobe_cycle_ = cycle_;
  strobe_cycles_[s.strobe_index % strobe_cycles_.size()] = cycle_;
  ++strobes_since_reset_;
  gap_raised_ = false;

  Event event{EventKind::kStrobe, cycle_};
  event.strobe = StrobeSeen{s.strobe_index, s.strobe_epoch, s.strobe_i, s.strobe_q};

  // Pair the strobe with the oldest ADC sample still in flight, passing over
  // the samples the FIFO dropped while it may drop them
  if (!resync_) {
    const size_t dropped = lossy_ ? lossy_match(event.strobe) : 0;
    if (adc_queue_.size() <= dropped) {
      error("strobe %llu with no ADC sample in flight", static_cast<unsigned long long>(s.strobe_index));
    } else {
      adc_queue_.erase(adc_queue_.begin(), adc_queue_.begin() + static_cast<std::ptrdiff_t>(dropped));
      event.adc = adc_queue_.front();
      adc_queue_.pop_front();
      stream_offset_ = static_cast<int64_t>(event.adc.k) - static_cast<int64_t>(s.strobe_index);
      stream_known_ = true;
    }
    event.resolved = true;
    events_.push_back(event);
    return;
  }
  events_.push_back(event);
  ++resync_count_;
  resync(false);
}

// A reset empties the sample FIFO, and the samples it held never reach a
// strobe. The stream is found again as the first run of queued ADC samples
// whose requantized rails equal those of the next twelve strobes.
void Harness::resync(bool force) {
  if (resync_count_ == 0) return;
  if (resync_count_ < kResyncLength && !force) return;

  // Bring the model up to the first unresolved strobe, so that its front end
  // holds the filter state that the first of them met
  process_events(false);
  const cg::FrontEndModel start = stream_front_end();

  // Unresolved strobes are the newest ones, because processing stops at them
  const size_t count = resync_count_;
  std::vector<Event *> strobes;
  for (size_t n = events_.size(); n-- > 0 && strobes.size() < count;) {
    if (events_[n].kind == EventKind::kStrobe && !events_[n].resolved) {
      strobes.insert(strobes.begin(), &events_[n]);
    }
  }

  size_t offset = 0;
  bool found = false;
  for (size_t d = 0; d <= kResyncSearch && d + count <= adc_queue_.size(); ++d) {
    bool all = true;
    cg::FrontEndModel trial = start;
    for (size_t j = 0; j < count && all; ++j) {
      const AdcSample &adc = adc_queue_[d + j];
      const StrobeSeen &seen = strobes[j]->strobe;
      trial.step(adc.i, adc.q);
      all = trial.out_i() == seen.i && trial.out_q() == seen.q;
    }
    if (all) {
      offset = d;
      found = true;
      break;
    }
  }
  if (!found) {
    error("no run of ADC samples matches the %zu strobes after the reset", count);
  }

  // Drop the samples the reset discarded and pair the rest
  for (size_t d = 0; d < offset; ++d) adc_queue_.pop_front();
  for (Event *event : strobes) {
    if (!adc_queue_.empty()) {
      event->adc = adc_queue_.front();
      adc_queue_.pop_front();
    }
    event->resolved = true;
  }
  if (!strobes.empty()) {
    stream_offset_ = static_cast<int64_t>(strobes.back()->adc.k) -
                     static_cast<int64_t>(strobes.back()->strobe.index);
    stream_known_ = true;
  }
  if (options_.verbose) info("ADC stream aligned after dropping %zu samples", offset);
  resync_count_ = 0;
  resync_ = false;
}

// Front end that the next unresolved strobe meets, at its reset state after
// a pending core reset. Register writes still queued behind the model are
// not in it, so a test does not write the front end across a reset.
cg::FrontEndModel Harness::stream_front_end() {
  bool reset_pending = false;
  for (const Event &event : events_) reset_pending |= event.kind == EventKind::kCoreReset;
  if (reset_pending) return cg::FrontEndModel();
  return model_.front_end();
}

// Queued samples in front of the oldest one whose requantized rails equal
// those of a strobe; these are the samples the FIFO dropped
size_t Harness::lossy_match(const StrobeSeen &seen) {
  const cg::FrontEndModel start = stream_front_end();
  for (size_t d = 0; d <= kResyncSearch && d < adc_queue_.size(); ++d) {
    const AdcSample &adc = adc_queue_[d];
    cg::FrontEndModel trial = start;
    trial.step(adc.i, adc.q);
    if (trial.out_i() == seen.i && trial.out_q() == seen.q) return d;
  }
  error("strobe %llu carries (%d, %d), which no ADC sample in flight requantizes to",
        static_cast<unsigned long long>(seen.index), seen.i, seen.q);
  return 0;
}

// Keep only the last few samples before a reset ends, so that the search
// after it need not assume how long the synchronizers take
void Harness::trim_adc_queue() {
  while (adc_queue_.size() > kKeptAtRelease) adc_queue_.pop_front();
}

void Harness::check_gap() {
  if (core_reset_ || strobes_since_reset_ == 0 || gap_raised_) return;
  if (cycle_ - last_strobe_cycle_ > kGapCycles) {
    gap_raised_ = true;
    events_.push_back(Event{EventKind::kGap, cycle_});
  }
}

// Dump monitor

void Harness::on_dump(const Sampled &s) {
  if (!s.dump_fire) return;
  if (core_reset_) {
    error("dump during core reset");
    return;
  }
  const int channel = s.dump.channel;
  if (channel >= cg::kNumChannels) {
    error("dump from channel %d", channel);
    return;
  }
  dut_dumps_[channel].push_back(s.dump);
  if (dump_tap_) dump_tap_(s.dump, s.extra);

  // The record writer copies the dump as it passes here
  const uint64_t sample = s.dump.sample;
  post_model_event([channel, sample](cg::Model &model) { model.rec().dump_passed(channel, sample); });
  match_dumps(channel);
}

// Loop streams

void Harness::on_loop_streams(const Sampled &s) {
  if (!s.tlp_fire && !s.update_fire && !s.lock_fire) return;
  if (core_reset_) {
    error("loop stream transfer during core reset");
    return;
  }
  if (s.tlp_fire) {
    const int channel = s.tlp.channel;
    if (channel >= cg::kNumChannels) {
      error("TLP result for channel %d", channel);
    } else {
      dut_results_[channel].push_back({s.tlp, s.info});
      if (result_tap_) result_tap_(s.tlp, s.info);

      coef_frees_.emplace_back(cycle_, channel);
    }
  }
  if (s.lock_fire) {
    const int channel = s.lock.tlp.channel;
    if (channel >= cg::kNumChannels) {
      error("lock estimator result for channel %d", channel);
    } else {
      dut_locks_[channel].push_back(s.lock);
    }
  }
  if (s.update_fire) {
    const int channel = s.update.channel;
    if (channel >= cg::kNumChannels) {
      error("update for channel %d", channel);
      return;
    }

    // Time from the dump sample's strobe to the update leaving the controller
    const uint64_t dump_sample = static_cast<uint32_t>(s.update.apply - cg::kUpdateDelay);
    const uint64_t full = (last_index_ & ~0xFFFFFFFFull) | dump_sample;
    const uint64_t sample = full > last_index_ ? full - (1ull << 32) : full;
    if (last_index_ - sample < strobe_cycles_.size()) {
      const uint64_t latency = cycle_ - strobe_cycles_[sample % strobe_cycles_.size()];
      worst_update_cycles_ = std::max(worst_update_cycles_, latency);
    }
    dut_updates_[channel].push_back({s.update, cycle_});

    // Post the model's own update for this dump to its slot now, as the
    // design does, so that CH_STATUS and LATE_UPDATE follow the design
    Event event{EventKind::kUpdate, cycle_};
    event.channel = channel;
    events_.push_back(event);
  }
}

void Harness::match_loops(int channel) {
  auto &ref = model_results_[channel];
  auto &dut = dut_results_[channel];
  while (!ref.empty() && !dut.empty()) {
    compare_result(dut.front().result, dut.front().info, ref.front());
    loop_log_[channel].push_back(ref.front());
    ++results_matched_[channel];
    ref.pop_front();
    dut.pop_front();
  }
  // Lock flags, C/N0 and PLI of every result
  auto &ref_locks = model_locks_[channel];
  auto &dut_locks = dut_locks_[channel];
  while (!ref_locks.empty() && !dut_locks.empty()) {
    const cg::LockResult &d = dut_locks.front();
    const cg::LockResult &r = ref_locks.front();
    check(d.lock == r.lock && d.cn0_valid == r.cn0_valid && d.cn0 == r.cn0 && d.pli == r.pli,
          "channel %d lock estimator result of sample %llu differs (design/model): lock %d/%d cn0_valid %d/%d "
          "cn0 %d/%d pli %d/%d",
          channel, static_cast<unsigned long long>(r.tlp.sample), d.lock, r.lock, d.cn0_valid, r.cn0_valid, d.cn0,
          r.cn0, d.pli, r.pli);
    ref_locks.pop_front();
    dut_locks.pop_front();
  }
  while (!ref_locks.empty() && ref_locks.front().tlp.sample + kDumpLag < model_.next_sample()) {
    error("channel %d: no lock estimator result for the dump of sample %llu", channel,
          static_cast<unsigned long long>(ref_locks.front().tlp.sample));
    ref_locks.pop_front();
  }

  auto &ref_updates = model_updates_[channel];
  auto &dut_updates = dut_updates_[channel];
  while (!ref_updates.empty() && !dut_updates.empty()) {
    compare_update(dut_updates.front().update, ref_updates.front());
    ++updates_matched_[channel];
    ref_updates.pop_front();
    dut_updates.pop_front();
  }

  // Anything the model made that the design has not given in time
  const uint64_t now = model_.next_sample();
  while (!ref.empty() && ref.front().dump.sample + kDumpLag < now) {
    error("channel %d: no TLP result for the dump of sample %llu", channel,
          static_cast<unsigned long long>(ref.front().dump.sample));
    loop_log_[channel].push_back(ref.front());
    ref.pop_front();
  }
  while (!ref_updates.empty() &&
         static_cast<int32_t>(static_cast<uint32_t>(now) - ref_updates.front().apply) > static_cast<int32_t>(kDumpLag)) {
    error("channel %d: no update for apply sample %u", channel, ref_updates.front().apply);
    ref_updates.pop_front();
  }
  while (!dut.empty() && ref.empty() && dut.front().result.sample < now) {
    error("channel %d: the design gave a TLP result for sample %llu, the model did not", channel,
          static_cast<unsigned long long>(dut.front().result.sample));
    dut.pop_front();
  }
  while (!dut_updates.empty() && ref_updates.empty() &&
         static_cast<int32_t>(dut_updates.front().update.apply - cg::kUpdateDelay - static_cast<uint32_t>(now)) < 0) {
    error("channel %d: the design gave an update for apply sample %u, the model did not", channel,
          dut_updates.front().update.apply);
    dut_updates.pop_front();
  }
}

void Harness::compare_result(const cg::TlpResult &dut, const cg::LoopInfo &info, const cg::LoopTrace &ref) {
  const cg::TlpResult &r = ref.tlp;
  const cg::LoopInfo &ri = ref.lock.info;
  if (dut == r && info == ri) return;
  std::string diff;
  auto field = [&](const char *name, long long x, long long y) {
    if (x == y) return;
    char text[96];
    std::snprintf(text, sizeof text, " %s %lld/%lld", name, x, y);
    diff += text;
  };
  field("channel", dut.channel, r.channel);
  field("sample", static_cast<long long>(dut.sample), static_cast<long long>(r.sample));
  field("cmd_seq", dut.cmd_seq, r.cmd_seq);
  field("restart", dut.restart, r.restart);
  field("closed_loop", dut.closed_loop, r.closed_loop);
  field("exponent", dut.exponent, r.exponent);
  field("prompt_i", dut.prompt_i, r.prompt_i);
  field("prompt_q", dut.prompt_q, r.prompt_q);
  field("phase_error", dut.phase_error, r.phase_error);
  field("freq_error", dut.freq_error, r.freq_error);
  field("code_error", dut.code_error, r.code_error);
  field("carr_freq", dut.carr_freq, r.carr_freq);
  field("code_freq", dut.code_freq, r.code_freq);
  field("carr_step", dut.carr_step, r.carr_step);
  field("dump_ms", dut.dump_ms, r.dump_ms);
  field("overlay_wipe", dut.overlay_wipe, r.overlay_wipe);
  field("info.state", info.state, ri.state);
  field("info.ms_in_code", info.ms_in_code, ri.ms_in_code);
  field("info.overlay_index", info.overlay_index, ri.overlay_index);
  field("info.overlay_bit", info.overlay_bit, ri.overlay_bit);
  field("info.code_ms", info.code_ms, ri.code_ms);
  field("info.overlay_len", info.overlay_len, ri.overlay_len);
  field("info.off_ve", info.off_ve, ri.off_ve);
  field("info.off_vl", info.off_vl, ri.off_vl);
  field("info.saturated", info.saturated, ri.saturated);
  field("info.ve_i", info.ve_i, ri.ve_i);
  field("info.ve_q", info.ve_q, ri.ve_q);
  field("info.p_i", info.p_i, ri.p_i);
  field("info.p_q", info.p_q, ri.p_q);
  field("info.vl_i", info.vl_i, ri.vl_i);
  field("info.vl_q", info.vl_q, ri.vl_q);
  error("channel %d TLP result of sample %llu differs (design/model):%s", ref.dump.channel,
        static_cast<unsigned long long>(ref.dump.sample), diff.c_str());
}

void Harness::compare_update(const cg::UpdateRecord &dut, const cg::UpdateRecord &ref) {
  if (dut == ref) return;
  std::string diff;
  auto field = [&](const char *name, long long x, long long y) {
    if (x == y) return;
    char text[96];
    std::snprintf(text, sizeof text, " %s %lld/%lld", name, x, y);
    diff += text;
  };
  field("channel", dut.channel, ref.channel);
  field("apply", dut.apply, ref.apply);
  field("cmd_seq", dut.cmd_seq, ref.cmd_seq);
  field("carr_freq", dut.carr_freq, ref.carr_freq);
  field("code_freq", dut.code_freq, ref.code_freq);
  field("code_step", dut.code_step, ref.code_step);
  field("carr_step", dut.carr_step, ref.carr_step);
  field("overlay_step", dut.overlay_step, ref.overlay_step);
  field("dump_ms", dut.dump_ms, ref.dump_ms);
  field("overlay_wipe", dut.overlay_wipe, ref.overlay_wipe);
  field("state", dut.state, ref.state);
  field("lock", dut.lock, ref.lock);
  field("cn0", dut.cn0, ref.cn0);
  error("channel %d update for apply sample %u differs (design/model):%s", ref.channel, ref.apply, diff.c_str());
}

uint64_t Harness::updates_matched_total() const {
  uint64_t total = 0;
  for (uint64_t count : updates_matched_) total += count;
  return total;
}

uint64_t Harness::results_matched_total() const {
  uint64_t total = 0;
  for (uint64_t count : results_matched_) total += count;
  return total;
}

void Harness::match_dumps(int channel) {
  auto &ref = model_dumps_[channel];
  auto &dut = dut_dumps_[channel];
  while (!ref.empty() && !dut.empty()) {
    compare_dump(dut.front(), ref.front());
    dump_log_[channel].push_back(ref.front());
    ++matched_[channel];
    ref.pop_front();
    dut.pop_front();
  }

  const uint64_t now = model_.next_sample();
  while (!ref.empty() && ref.front().sample + kDumpLag < now) {
    error("channel %d: the dump of sample %llu never reached the probe", channel,
          static_cast<unsigned long long>(ref.front().sample));
    ref.pop_front();
  }
  while (!dut.empty() && ref.empty() && dut.front().sample < now) {
    error("channel %d: the design dumped on sample %llu, the model did not", channel,
          static_cast<unsigned long long>(dut.front().sample));
    dut.pop_front();
  }
}

void Harness::compare_dump(const cg::DumpRecord &dut, const cg::DumpRecord &ref) {
  if (dut == ref) return;
  std::string diff;
  auto field = [&](const char *name, long long x, long long y) {
    if (x == y) return;
    char text[96];
    std::snprintf(text, sizeof text, " %s %lld/%lld", name, x, y);
    diff += text;
  };
  field("channel", dut.channel, ref.channel);
  field("sample", static_cast<long long>(dut.sample), static_cast<long long>(ref.sample));
  field("period_count", dut.period_count, ref.period_count);
  field("ms_in_code", dut.ms_in_code, ref.ms_in_code);
  field("overlay_index", dut.overlay_index, ref.overlay_index);
  field("carr_freq", dut.carr_freq, ref.carr_freq);
  field("code_freq", dut.code_freq, ref.code_freq);
  diff += describe_settings_diff(dut.settings, ref.settings);
  field("dump_ms", dut.dump_ms, ref.dump_ms);
  field("overlay_wipe", dut.overlay_wipe, ref.overlay_wipe);
  field("saturated", dut.saturated, ref.saturated);
  field("restart", dut.restart, ref.restart);
  field("cmd_seq", dut.cmd_seq, ref.cmd_seq);
  field("state", dut.state, ref.state);
  field("overlay_bit", dut.overlay_bit, ref.overlay_bit);
  static const char *const kTaps[cg::kNumTaps] = {"VE", "E", "P", "L", "VL", "E6", "P6", "L6", "DP"};
  for (int tap = 0; tap < cg::kNumTaps; ++tap) {
    char name[16];
    std::snprintf(name, sizeof name, "%s.i", kTaps[tap]);
    field(name, dut.acc[tap].i, ref.acc[tap].i);
    std::snprintf(name, sizeof name, "%s.q", kTaps[tap]);
    field(name, dut.acc[tap].q, ref.acc[tap].q);
  }
  error("channel %d dump of sample %llu differs (design/model):%s", ref.channel,
        static_cast<unsigned long long>(ref.sample), diff.c_str());
}

// Model events

void Harness::process_events(bool force) {
  while (!events_.empty()) {
    Event &event = events_.front();
    switch (event.kind) {
      case EventKind::kStrobe: {
        if (!event.resolved) {
          if (!force) return;
          resync(true);
        }
        if (!force && cycle_ < event.cycle + kReadWindow) return;
        order_rotation(event);

        // A read answered shortly after this strobe may show the state
        // before it, because the engines take several cycles per rotation
        for (size_t n = 1; n < events_.size(); ++n) {
          Event &later = events_[n];
          if (later.kind == EventKind::kStrobe) continue;
          if (later.kind == EventKind::kAccess && !later.access->write &&
              rotation_slot(later.access->addr) < 0 && later.cycle < event.cycle + kReadWindow) {
            uint32_t data = 0;
            const bool okay = model_.read(later.access->addr, data);
            later.access->candidates.emplace_back(okay, data);
          }
          break;
        }
        apply_strobe(event);
        break;
      }
      case EventKind::kAccess:
        if (hold_front_end_commit(event, force)) return;
        if (!event.access->compared) apply_access(event);
        break;
      case EventKind::kCoreReset:
        front_end_before_valid_ = false;
        count_offsets_.clear();
        model_.reset_core();
        for (int channel = 0; channel < cg::kNumChannels; ++channel) {
          model_results_[channel].clear();
          model_updates_[channel].clear();
          model_locks_[channel].clear();
          model_posts_[channel].clear();
          dut_locks_[channel].clear();
          if (!dut_results_[channel].empty() || !dut_updates_[channel].empty()) {
            error("channel %d: the design gave a TLP result or update the model did not", channel);
          }
          dut_results_[channel].clear();
          dut_updates_[channel].clear();
        }
        for (int channel = 0; channel < cg::kNumChannels; ++channel) {
          model_dumps_[channel].clear();
          for (const cg::DumpRecord &dump : dut_dumps_[channel]) {
            error("channel %d: the design dumped on sample %llu, the model did not", channel,
                  static_cast<unsigned long long>(dump.sample));
          }
          dut_dumps_[channel].clear();
        }
        break;
      case EventKind::kGap:
        model_.sample_gap();
        break;
      case EventKind::kCall:
        event.call(model_);
        break;
      case EventKind::kUpdate: {
        auto &posts = model_posts_[event.channel];
        if (posts.empty()) {
          error("channel %d: the design delivered an update the model did not make", event.channel);
        } else {
          model_.update(posts.front());
          posts.pop_front();
        }
        break;
      }
    }
    events_.pop_front();
  }
}

void Harness::apply_strobe(Event &event) {
  const StrobeSeen &seen = event.strobe;
  if (model_.next_sample() != seen.index) {
    error("model expects sample %llu, the strobe carries %llu",
          static_cast<unsigned long long>(model_.next_sample()), static_cast<unsigned long long>(seen.index));
  }
  model_.observe_epoch(seen.epoch);
  front_end_before_ = model_.front_end();
  front_end_before_valid_ = true;
  model_.rec().time_strobe(event.cycle);
  model_.strobe(event.adc.i, event.adc.q);
  if (port_tap_) port_tap_(PortSample{seen.index, event.cycle, event.adc});
  if (model_strobe_tap_) model_strobe_tap_(seen.index, model_.last_i(), model_.last_q());

  // The strobe carries the requantized ADC sample it came from
  if (model_.last_i() != seen.i || model_.last_q() != seen.q) {
    error("strobe %llu carries (%d, %d), ADC sample %llu (%d, %d) requantizes to (%d, %d)",
          static_cast<unsigned long long>(seen.index), seen.i, seen.q,
          static_cast<unsigned long long>(event.adc.k), event.adc.i, event.adc.q, model_.last_i(),
          model_.last_q());
  }
  if (model_.last_epoch() != seen.epoch) {
    error("strobe %llu epoch flag %d, model %d", static_cast<unsigned long long>(seen.index), seen.epoch,
          model_.last_epoch());
  }

  // Collect the model's dumps and pair them
  auto &dumps = model_.dumps();
  uint64_t touched = 0;
  while (!dumps.empty()) {
    const int channel = dumps.front().channel;
    model_dumps_[channel].push_back(dumps.front());
    dumps.pop_front();
    touched |= 1ull << channel;
  }
  for (int channel = 0; channel < cg::kNumChannels; ++channel) {
    if ((touched >> channel) & 1 || seen.index % 64 == 0) match_dumps(channel);
  }

  // Collect what the model's loop units made of them
  auto &trace = loops_.trace();
  while (!trace.empty()) {
    cg::LoopTrace &t = trace.front();
    const int channel = t.dump.channel;
    if (t.decision.update) {
      model_updates_[channel].push_back(t.update);
      model_posts_[channel].push_back(t.update);
    }
    model_locks_[channel].push_back(t.lock);
    model_results_[channel].push_back(t);
    trace.pop_front();
  }
  for (int channel = 0; channel < cg::kNumChannels; ++channel) {
    if ((touched >> channel) & 1 || seen.index % 64 == 0) match_loops(channel);
  }
}

void Harness::apply_access(Event &event) {
  Access &access = *event.access;
  bool okay = false;
  uint32_t data = 0;
  // Bits that depend on memory timing are left to the tests
  bool loose_response = false;
  BlockModel *block = block_model_ && block_model_->owns(access.addr) ? block_model_ : nullptr;
  const uint32_t loose =
      block ? block->unpredictable(access.addr) : model_.unpredictable(access.addr, loose_response);
  if (access.write) {
    // A write without all four strobes answers SLVERR and changes nothing
    const bool clears = !block && (access.strb & 0xF) == 0xF &&
                        (access.addr == reg::kBlankCount || access.addr == reg::kReqClips);
    if (clears) clear_front_end_count(access);
    okay = (access.strb & 0xF) == 0xF &&
           (block ? block->write(access.addr, access.data) : model_.write(access.addr, access.data));
    if (cg::FrontEndModel::owns(access.addr)) front_end_before_valid_ = false;
    check(loose_response || access.slverr == !okay, "write 0x%08x to 0x%05x (wstrb %x): design %s, model %s",
          access.data, access.addr, access.strb, access.slverr ? "SLVERR" : "OKAY", okay ? "OKAY" : "SLVERR");
  } else {
    okay = block ? block->read(access.addr, data) : model_.read(access.addr, data);
    access.candidates.emplace_back(okay, data);
    if (cg::FrontEndModel::owns(access.addr) || access.addr == reg::kFeStatus) add_front_end_candidates(access, data);
    if (!block) add_count_offsets(access);
    bool any = false;
    for (const auto &[candidate_okay, candidate_data] : access.candidates) {
      any |= (loose_response || candidate_okay == !access.slverr) && ((candidate_data ^ access.rdata) & ~loose) == 0;
    }
    check(any, "read of 0x%05x: design %s 0x%08x, model %s 0x%08x", access.addr,
          access.slverr ? "SLVERR" : "OKAY", access.rdata, okay ? "OKAY" : "SLVERR", data);
  }
  access.compared = true;
  access.model_okay = okay;
  access.model_data = data;
}

// An immediate FE_COMMIT takes the first sample that the pacer pops in or
// after the cycle of the write's response, and that sample reaches the
// probe kPopToProbe cycles after its pop. The model is told that sample as
// a timed commit once its strobe has been seen.
bool Harness::hold_front_end_commit(const Event &event, bool force) {
  const Access &access = *event.access;
  if (!access.write || access.addr != reg::kFeCommit || access.compared || (access.data & 3) != 0) return false;
  uint64_t index = model_.next_sample() + kFrontEndLead;
  bool found = false;
  for (const Event &later : events_) {
    if (later.kind == EventKind::kStrobe && later.cycle >= access.response_cycle + kPopToProbe) {
      index = later.strobe.index;
      found = true;
      break;
    }
  }
  if (!found && !force) return true;
  if (!found) error("no strobe seen for the immediate FE_COMMIT answered in cycle %llu",
                    static_cast<unsigned long long>(access.response_cycle));
  if (options_.verbose) {
    info("immediate FE_COMMIT answered in cycle %llu goes to sample %llu",
         static_cast<unsigned long long>(access.response_cycle), static_cast<unsigned long long>(index));
  }
  model_.front_end().commit_on(static_cast<uint32_t>(index));
  return false;
}

// Front-end states that a register access can meet, from the sample before
// the last strobe to kFrontEndLead samples after it, because the stages run
// ahead of the strobes; false when a core reset lies in that span
bool Harness::front_end_window(std::vector<cg::FrontEndModel> &states) {
  states.clear();
  if (front_end_before_valid_) states.push_back(front_end_before_);
  states.push_back(model_.front_end());

  // Collect the samples already in the chain
  std::vector<AdcSample> ahead;
  for (size_t n = 1; n < events_.size() && ahead.size() < kFrontEndLead; ++n) {
    if (events_[n].kind == EventKind::kCoreReset) return false;
    if (events_[n].kind != EventKind::kStrobe) continue;
    if (!events_[n].resolved) break;
    ahead.push_back(events_[n].adc);
  }
  if (!resync_) {
    for (size_t n = 0; n < adc_queue_.size() && ahead.size() < kFrontEndLead; ++n) ahead.push_back(adc_queue_[n]);
  }

  // Step a copy of the model through them
  cg::FrontEndModel trial = model_.front_end();
  for (const AdcSample &adc : ahead) {
    trial.step(adc.i, adc.q);
    states.push_back(trial);
  }
  return true;
}

// A front-end state read shows the state that one sample of the window left.
// The two notch bits of FE_STATUS may come from different samples.
void Harness::add_front_end_candidates(Access &access, uint32_t model_data) {
  std::vector<cg::FrontEndModel> states;
  if (!front_end_window(states)) return;
  for (const cg::FrontEndModel &state : states) {
    uint32_t data = 0;
    const bool okay = state.read(access.addr, data);
    if (access.addr != reg::kFeStatus) access.candidates.emplace_back(okay, data);
  }
  if (access.addr != reg::kFeStatus) return;
  for (const cg::FrontEndModel &first : states) {
    for (const cg::FrontEndModel &second : states) {
      const uint32_t bits = (first.status_bits() & 0xA) | (second.status_bits() & 0x4);
      access.candidates.emplace_back(true, (model_data & 1) | bits);
    }
  }
}

// A clearing write belongs to one sample of the same window, and the model
// clears at the last strobe. The design's count then differs from the
// model's by the samples counted between the two, which stays fixed until
// the next clear, so the harness keeps one difference per sample of the
// window and drops those that a later read rules out.
void Harness::clear_front_end_count(const Access &access) {
  std::vector<int64_t> &offsets = count_offsets_[access.addr];
  offsets.assign(1, 0);
  std::vector<cg::FrontEndModel> states;
  if (!front_end_window(states)) return;

  // Take the difference for every sample of the window
  uint32_t now = 0;
  model_.front_end().read(access.addr, now);
  for (const cg::FrontEndModel &state : states) {
    uint32_t count = 0;
    state.read(access.addr, count);
    const int64_t offset = static_cast<int64_t>(now) - static_cast<int64_t>(count);
    if (std::find(offsets.begin(), offsets.end(), offset) == offsets.end()) offsets.push_back(offset);
  }
  if (options_.verbose) {
    std::string list;
    for (int64_t offset : offsets) list += " " + std::to_string(offset);
    info("clear of 0x%05x answered in cycle %llu leaves the model's count plus one of:%s", access.addr,
         static_cast<unsigned long long>(access.response_cycle), list.c_str());
  }
}

// Add the differences of the last clear to every candidate of a count read
void Harness::add_count_offsets(Access &access) {
  const auto found = count_offsets_.find(access.addr);
  if (found == count_offsets_.end() || found->second == std::vector<int64_t>{0}) return;

  // Keep the differences that some candidate matches
  const std::vector<std::pair<bool, uint32_t>> base = access.candidates;
  std::vector<int64_t> kept;
  for (int64_t offset : found->second) {
    bool matched = false;
    for (const auto &[okay, data] : base) {
      const int64_t value = std::clamp<int64_t>(static_cast<int64_t>(data) + offset, 0, 0xFFFFFFFFll);
      if (offset != 0) access.candidates.emplace_back(okay, static_cast<uint32_t>(value));
      matched |= okay == !access.slverr && static_cast<uint32_t>(value) == access.rdata;
    }
    if (matched) kept.push_back(offset);
  }
  if (kept.empty()) return;
  if (options_.verbose && kept.size() < found->second.size()) {
    std::string list;
    for (int64_t offset : kept) list += " " + std::to_string(offset);
    info("read of 0x%05x keeps the count differences%s", access.addr, list.c_str());
  }
  found->second = kept;
}

void Harness::post_model_event(std::function<void(cg::Model &)> call) {
  Event event{EventKind::kCall, cycle_};
  event.call = std::move(call);
  events_.push_back(std::move(event));
}

// Acquisition snapshot preload

void Harness::acq_preload_row(uint32_t row, uint32_t word) {
  top_->acq_preload_valid = 1;
  top_->acq_preload_row = row;
  top_->acq_preload_word = word;
  step();
  top_->acq_preload_valid = 0;
}

void Harness::acq_hold_snapshot(uint64_t date, uint32_t length) {
  top_->acq_hold_valid = 1;
  top_->acq_hold_date = date;
  top_->acq_hold_length = length;
  step();
  top_->acq_hold_valid = 0;
}

// Event marks

void Harness::set_event_in(uint32_t bits) {
  bits &= 3;
  for (int input = 0; input < 2; ++input) {
    const uint32_t bit = 1u << input;
    if ((bits & bit) && !(event_in_ & bit) && !core_reset_) marks_pending_.emplace_back(input, cycle_ + 1);
  }
  event_in_ = bits;
  top_->event_in = static_cast<uint8_t>(bits);
}

// A rise driven after edge c is taken by edge c + 1, which is the mark's
// cycle here. The synchronizer shows it two cycles later, when the enable
// is tested, and the model stamps it when it is published.
void Harness::stamp_marks() {
  for (size_t n = 0; n < marks_pending_.size();) {
    const auto [input, rise] = marks_pending_[n];
    if (rise + 2 > cycle_) {
      ++n;
      continue;
    }
    const int which = input;
    const uint64_t at = rise;
    post_model_event([which, at](cg::Model &model) { model.rec().mark(which, at); });
    marks_due_.push_back(rise + cg::kPortLatency + 1);
    marks_pending_.erase(marks_pending_.begin() + static_cast<std::ptrdiff_t>(n));
  }

  while (!marks_due_.empty() && marks_due_.front() <= cycle_) {
    marks_due_.pop_front();
    const uint64_t now = cycle_;
    post_model_event([now](cg::Model &model) { model.rec().publish_marks(now); });
  }
}

void Harness::sync_model() {
  process_events(true);
  for (int channel = 0; channel < cg::kNumChannels; ++channel) {
    match_dumps(channel);
    match_loops(channel);
  }
}

void Harness::finish() {
  wait_host_idle();
  run_samples(kDumpLag + 50);
  sync_model();
  for (int channel = 0; channel < cg::kNumChannels; ++channel) {
    for (const cg::DumpRecord &dump : dut_dumps_[channel]) {
      error("channel %d: the design dumped on sample %llu, the model did not", channel,
            static_cast<unsigned long long>(dump.sample));
    }
    dut_dumps_[channel].clear();
    for (const SeenResult &seen : dut_results_[channel]) {
      error("channel %d: the design gave a TLP result for sample %llu, the model did not", channel,
            static_cast<unsigned long long>(seen.result.sample));
    }
    for (const SeenUpdate &seen : dut_updates_[channel]) {
      error("channel %d: the design gave an update for apply sample %u, the model did not", channel,
            seen.update.apply);
    }
    if (!dut_locks_[channel].empty()) {
      error("channel %d: the design gave %zu lock estimator results the model did not", channel,
            dut_locks_[channel].size());
    }
    dut_results_[channel].clear();
    dut_updates_[channel].clear();
    dut_locks_[channel].clear();
  }
  if (context_->errorCount() > 0) {
    info("%d assertion failures in the design or wrapper", static_cast<int>(context_->errorCount()));
  }
}

}  // namespace tb
