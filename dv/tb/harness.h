// Top-level test harness

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <utility>
#include <vector>

#include "axi_mem.h"
#include "cg_acq_regs.h"
#include "cg_loop_model.h"
#include "cg_fe_model.h"
#include "cg_model.h"
#include "synth.h"

class Vtb_top;
class VerilatedContext;

namespace tb {

struct Options {
  std::string test;
  uint64_t seed = 1;
  uint64_t watchdog_cycles = 20'000'000;
  int adc_phase = -1;  // ADC edge in 1/8 core cycle after a core edge; -1 draws it
  bool verbose = false;
  int rand_reset = 2;  // Verilator initial values: 0 zeros, 2 random
  bool assertions = true;
  std::vector<std::string> plusargs;  // handed to the design, for $value$plusargs
  bool closed_loops = true;  // model the TLP, lock estimators and controller
};

// Slot of a channel register address, or -1 for any other address
int rotation_slot(uint32_t addr);

// Raised when a test runs out of time or cannot go on
struct TestAbort : std::runtime_error {
  using std::runtime_error::runtime_error;
};

// Random timing of the AXI4-Lite master
struct AxiTiming {
  int max_valid_delay = 3;  // cycles before AW, W or AR is raised
  double ready_prob = 0.6;  // chance of bready or rready in a cycle
  bool serial = true;       // start an access only when the previous one is done
};

// One AXI4-Lite access and its outcome
struct Access {
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  uint8_t strb = 0xF;

  // Design side
  bool done = false;
  bool aborted = false;
  bool slverr = false;
  uint32_t rdata = 0;
  uint64_t issue_cycle = 0;
  uint64_t response_cycle = 0;

  // Model side
  bool compared = false;
  bool model_okay = true;
  uint32_t model_data = 0;
  std::vector<std::pair<bool, uint32_t>> candidates;  // reads: values before nearby strobes
};
using AccessPtr = std::shared_ptr<Access>;

// Register block that the reference model does not cover, answered by a
// model of the test's own in order with the other accesses
struct BlockModel {
  virtual ~BlockModel() = default;
  virtual bool owns(uint32_t addr) const = 0;
  virtual bool write(uint32_t addr, uint32_t data) = 0;
  virtual bool read(uint32_t addr, uint32_t &data) = 0;
  virtual uint32_t unpredictable(uint32_t addr) const = 0;
};

class Harness {
 public:
  explicit Harness(const Options &options);
  ~Harness();
  Harness(const Harness &) = delete;
  Harness &operator=(const Harness &) = delete;

  // Time
  void step();  // one core cycle
  void run_cycles(uint64_t cycles);
  void run_samples(uint64_t samples);
  void run_until_sample(uint64_t index);
  void run_until(const std::function<bool()> &done, uint64_t max_cycles, const char *what);
  uint64_t cycle() const { return cycle_; }
  uint64_t sample() const { return last_index_; }  // index of the last strobe seen
  bool strobe_seen() const { return strobes_since_reset_ > 0; }

  // Resets
  void power_on();  // both domains through reset, up to the first strobe
  void set_core_reset(bool asserted);
  void set_adc_reset(bool asserted);
  bool in_core_reset() const { return core_reset_; }

  // Host accesses; every response is compared with the model
  AccessPtr post_write(uint32_t addr, uint32_t data, uint8_t strb = 0xF);
  AccessPtr post_read(uint32_t addr);
  void wait(const AccessPtr &access, uint64_t max_cycles = 20000);
  bool write(uint32_t addr, uint32_t data, uint8_t strb = 0xF);  // true on OKAY
  uint32_t read(uint32_t addr, bool *okay = nullptr);
  void wait_host_idle(uint64_t max_cycles = 100000);
  void cancel_queued();  // drop accesses that have not started
  AxiTiming &axi_timing() { return timing_; }

  // Reference model, a few cycles behind the design
  cg::Model &model() { return model_; }
  void set_block_model(BlockModel *block) { block_model_ = block; }

  // Acquisition snapshot preload through the engine's simulation-only tasks,
  // one core cycle each
  void acq_preload_row(uint32_t row, uint32_t word);
  void acq_hold_snapshot(uint64_t date, uint32_t length);
  void sync_model();  // apply every event seen so far

  // Run a step on the model in order with the strobes and accesses seen so far
  void post_model_event(std::function<void(cg::Model &)> call);
  // Acquisition registers of the model
  cg::acq::AcqRegs &acq() { return acq_; }

  // Loop units of the model, and every dump through them per channel
  cg::LoopModel &loops() { return loops_; }
  const std::vector<cg::LoopTrace> &loop_log(int channel) const { return loop_log_[channel]; }
  uint64_t updates_matched(int channel) const { return updates_matched_[channel]; }
  uint64_t updates_matched_total() const;
  uint64_t results_matched_total() const;

  // Core cycles from a dump leaving the arbiter to its update leaving the
  // controller, worst case since the last clear
  uint64_t worst_update_cycles() const { return worst_update_cycles_; }
  void clear_update_timing() { worst_update_cycles_ = 0; }

  // Called after the model has processed each strobe
  void set_model_strobe_tap(std::function<void(uint64_t, int8_t, int8_t)> tap) {
    model_strobe_tap_ = std::move(tap);
  }

  // Dumps compared with the model, per channel
  const std::vector<cg::DumpRecord> &dump_log(int channel) const { return dump_log_[channel]; }
  uint64_t dumps_matched(int channel) const { return matched_[channel]; }
  uint64_t dumps_matched_total() const;

  // Drain the pipelines and run the closing checks
  void finish();

  // Checks and messages
  void check(bool condition, const char *format, ...) __attribute__((format(printf, 3, 4)));
  void error(const char *format, ...) __attribute__((format(printf, 2, 3)));
  void info(const char *format, ...) __attribute__((format(printf, 2, 3)));
  int errors() const;

  // Memory on the AXI4 master, reset with the core
  AxiMem &memory() { return memory_; }

  // Stimulus
  Synth &synth() { return synth_; }
  std::mt19937_64 &rng() { return rng_; }
  uint64_t synth_index_of(uint64_t sample) const;  // ADC sample behind a strobe index

  // Pins
  bool irq() const;
  uint32_t agc_gain() const;
  uint64_t adc_cycles() const { return adc_edges_; }

  // ADC clock period in core cycles, from the ADC cycle after the current
  // one on; 10 is the nominal ratio. While the ADC runs faster the sample
  // FIFO may drop samples, so each strobe is paired with the oldest ADC
  // sample in flight whose requantized rails equal its own. The stream is
  // found again by the rule of a reset once the ADC has run at 10 or slower
  // for a while.
  void set_adc_ratio(int core_cycles);
  int adc_ratio() const;

  // Taps for a test: every ADC sample the input register takes, and every
  // strobe on the probe in the core cycle it is seen
  struct AdcSample {
    uint64_t k;
    int8_t i;
    int8_t q;
    uint64_t tick;  // rising edge that took it, in 1/8 core cycle from core edge 0
  };

  struct StrobeSeen {
    uint64_t index;
    bool epoch;
    int8_t i;  // requantized rails
    int8_t q;
  };

  void set_adc_tap(std::function<void(const AdcSample &)> tap) { adc_tap_ = std::move(tap); }
  void set_strobe_tap(std::function<void(const StrobeSeen &)> tap) { strobe_tap_ = std::move(tap); }

  // Every strobe as the model takes it, with its cycle and the ADC sample
  // paired with it
  struct PortSample {
    uint64_t index;
    uint64_t cycle;
    AdcSample adc;
  };
  void set_port_tap(std::function<void(const PortSample &)> tap) { port_tap_ = std::move(tap); }
  static constexpr uint64_t kTicksPerCycle = 8;

  // Every dump on the dump stream probe, in stream order, with the loop
  // fields that the model's dump record does not hold
  struct DumpExtra {
    uint8_t state = 0;
    bool overlay_bit = false;
  };
  void set_dump_tap(std::function<void(const cg::DumpRecord &, const DumpExtra &)> tap) { dump_tap_ = std::move(tap); }

  // Every TLP result on the loop stream probe, in stream order
  void set_result_tap(std::function<void(const cg::TlpResult &, const cg::LoopInfo &)> tap) {
    result_tap_ = std::move(tap);
  }

  // Event-mark inputs; a rising edge is stamped from the strobes seen and
  // passed to the model as a mark
  void set_event_in(uint32_t bits);
  uint32_t event_in() const { return event_in_; }
  bool marks_held() const { return !marks_pending_.empty() || !marks_due_.empty(); }  // not yet published

  // pps_out changes, each with the core cycle from which the new level shows
  const std::vector<std::pair<uint64_t, bool>> &pps_log() const { return pps_log_; }

  double wall_seconds() const;

 private:
  enum class EventKind { kStrobe, kAccess, kCoreReset, kGap, kCall, kUpdate };

  struct Event {
    EventKind kind;
    uint64_t cycle;
    StrobeSeen strobe{};
    bool resolved = false;
    AdcSample adc{};
    AccessPtr access;
    std::function<void(cg::Model &)> call;
    int channel = 0;
  };

  struct Sampled;

  // Simulation steps
  void eval();
  void sample_outputs(Sampled &s) const;
  void core_edge();
  void adc_rising();
  void drive_axi();
  void drive_memory();

  // Monitors
  void on_axi(const Sampled &s);
  void on_memory(const Sampled &s);
  void on_strobe(const Sampled &s);
  void on_dump(const Sampled &s);
  void on_loop_streams(const Sampled &s);
  void free_coef_banks();
  void match_loops(int channel);
  void compare_result(const cg::TlpResult &dut, const cg::LoopInfo &dut_info, const cg::LoopTrace &ref);
  void compare_update(const cg::UpdateRecord &dut, const cg::UpdateRecord &ref);
  void check_gap();
  void trim_adc_queue();
  void finish_adc_release();
  void settle_lossy();
  cg::FrontEndModel stream_front_end();
  size_t lossy_match(const StrobeSeen &seen);

  // Model side
  void process_events(bool force);
  void apply_strobe(Event &event);
  void apply_access(Event &event);
  bool front_end_window(std::vector<cg::FrontEndModel> &states);
  void add_front_end_candidates(Access &access, uint32_t model_data);
  void clear_front_end_count(const Access &access);
  void add_count_offsets(Access &access);
  bool hold_front_end_commit(const Event &event, bool force);
  void order_rotation(const Event &strobe);  // rotation.cpp
  void resync(bool force);
  void match_dumps(int channel);
  void compare_dump(const cg::DumpRecord &dut, const cg::DumpRecord &ref);
  void drop_pending_host();

  Options options_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_top> top_;
  BlockModel *block_model_ = nullptr;
  cg::Model model_;
  cg::acq::AcqRegs acq_{model_};
  cg::LoopModel loops_;
  Synth synth_;
  std::mt19937_64 rng_;

  // Clocks in 1/8 core cycle
  uint64_t tick_ = 0;
  uint64_t cycle_ = 0;
  uint64_t adc_edges_ = 0;
  int adc_phase_ = 0;
  uint64_t adc_ticks_ = 80;  // ADC period in 1/8 core cycle
  uint64_t adc_rise_tick_ = 0;
  uint64_t adc_fall_tick_ = 0;
  bool core_reset_ = true;
  bool adc_reset_ = true;
  // Samples in the front-end chain at an ADC reset still reach a strobe, so the
  // queue is trimmed only once the chain has drained
  bool adc_release_pending_ = false;
  uint64_t adc_reset_cycle_ = 0;
  uint64_t adc_release_k_ = 0;

  // ADC stream
  std::deque<AdcSample> adc_queue_;
  AdcSample pins_{};
  bool resync_ = false;
  size_t resync_count_ = 0;
  bool stream_known_ = false;
  int64_t stream_offset_ = 0;  // synth index minus strobe index
  bool lossy_ = false;          // the FIFO may drop samples
  uint64_t settle_edges_ = 0;   // ADC edges at 10:1 or slower since a faster ratio
  std::function<void(const AdcSample &)> adc_tap_;
  std::function<void(const StrobeSeen &)> strobe_tap_;
  std::function<void(const PortSample &)> port_tap_;
  std::function<void(const cg::DumpRecord &, const DumpExtra &)> dump_tap_;
  std::function<void(const cg::TlpResult &, const cg::LoopInfo &)> result_tap_;

  // Event marks and PPS
  void stamp_marks();
  uint32_t event_in_ = 0;
  std::vector<std::pair<int, uint64_t>> marks_pending_;  // input, cycle of the rise
  std::deque<uint64_t> marks_due_;  // cycles in which held marks are published
  bool pps_level_ = false;
  std::vector<std::pair<uint64_t, bool>> pps_log_;

  // Strobes
  uint64_t last_index_ = 0;
  uint64_t last_strobe_cycle_ = 0;
  uint64_t strobes_since_reset_ = 0;
  bool gap_raised_ = false;

  // Host master
  AxiTiming timing_;
  std::deque<AccessPtr> host_queue_;
  AccessPtr write_op_, read_op_;
  int aw_delay_ = 0, w_delay_ = 0, ar_delay_ = 0;
  bool aw_done_ = false, w_done_ = false, ar_done_ = false;
  bool b_seen_ = false, r_seen_ = false;
  bool awvalid_ = false, wvalid_ = false, arvalid_ = false, bready_ = false, rready_ = false;
  std::vector<AccessPtr> outstanding_;

  // Memory on the master port
  AxiMem memory_;

  // Model events
  std::deque<Event> events_;
  static constexpr uint64_t kReadWindow = 24;   // cycles a read may lag a strobe
  static constexpr uint64_t kDumpLag = 600;     // samples a dump may take to the probe
  static constexpr size_t kFrontEndLead = 3;    // samples the chain may be ahead of the probe
  static constexpr uint64_t kPopToProbe = 28;   // cycles from the pacer pop to the strobe probe

  // Dumps
  std::array<std::deque<cg::DumpRecord>, cg::kNumChannels> model_dumps_;
  std::array<std::deque<cg::DumpRecord>, cg::kNumChannels> dut_dumps_;
  std::array<std::vector<cg::DumpRecord>, cg::kNumChannels> dump_log_;
  std::array<uint64_t, cg::kNumChannels> matched_{};
  int dump_diffs_reported_ = 0;

  // Loop streams
  struct SeenResult {
    cg::TlpResult result;
    cg::LoopInfo info;
  };
  struct SeenUpdate {
    cg::UpdateRecord update;
    uint64_t cycle = 0;
  };
  std::array<std::deque<cg::LoopTrace>, cg::kNumChannels> model_results_;
  std::array<std::deque<cg::UpdateRecord>, cg::kNumChannels> model_updates_;
  std::array<std::deque<SeenResult>, cg::kNumChannels> dut_results_;
  std::array<std::deque<SeenUpdate>, cg::kNumChannels> dut_updates_;
  std::array<std::deque<cg::LockResult>, cg::kNumChannels> dut_locks_;
  std::array<std::deque<cg::LockResult>, cg::kNumChannels> model_locks_;
  std::array<std::deque<cg::UpdateRecord>, cg::kNumChannels> model_posts_;
  std::array<std::vector<cg::LoopTrace>, cg::kNumChannels> loop_log_;
  std::array<uint64_t, cg::kNumChannels> results_matched_{};
  std::array<uint64_t, cg::kNumChannels> updates_matched_{};
  uint64_t worst_update_cycles_ = 0;
  std::deque<std::pair<uint64_t, int>> coef_frees_;  // cycle a result left the TLP, channel
  std::array<uint64_t, 1024> strobe_cycles_{};
  std::function<void(uint64_t, int8_t, int8_t)> model_strobe_tap_;

  // Front end as it was before the last strobe, for state reads that show
  // the sample before it; cleared by a front-end write or a core reset
  cg::FrontEndModel front_end_before_;
  bool front_end_before_valid_ = false;

  // Differences from the model's BLANK_COUNT and REQ_CLIPS that the last
  // clearing write can leave, one for each sample it may belong to
  std::map<uint32_t, std::vector<int64_t>> count_offsets_;

  // Result
  int errors_ = 0;
  uint64_t next_progress_ = 0;
  double start_time_ = 0.0;
};

}  // namespace tb
