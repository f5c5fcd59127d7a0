// Testbench AXI4 write memory

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <unordered_map>
#include <utility>
#include <vector>

namespace tb {

constexpr uint32_t kAxiOkay = 0;
constexpr uint32_t kAxiSlvErr = 2;
constexpr uint32_t kAxiDecErr = 3;

// Master outputs as sampled before a rising edge
struct AxiMasterPins {
  bool awvalid = false;
  uint32_t awid = 0;
  uint64_t awaddr = 0;
  uint32_t awlen = 0;
  uint32_t awsize = 0;
  uint32_t awburst = 0;
  uint32_t awcache = 0;
  uint32_t awprot = 0;
  bool wvalid = false;
  uint64_t wdata = 0;
  uint32_t wstrb = 0;
  bool wlast = false;
  bool bready = false;
};

// Memory outputs for the next cycle
struct AxiSlavePins {
  bool awready = false;
  bool wready = false;
  bool bvalid = false;
  uint32_t bid = 0;
  uint32_t bresp = 0;
};

struct AxiMemTiming {
  double awready = 0.7;  // chance of awready in a cycle
  double wready = 0.7;
  int bdelay_min = 0;  // cycles from the last beat to bvalid
  int bdelay_max = 6;
  double stall_chance = 0.0;  // chance per cycle of a stall of every channel
  int stall_min = 100;
  int stall_max = 600;
  int max_bursts = 8;       // bursts accepted and not yet answered
  bool reorder_ids = true;  // answer different IDs out of order
  bool aw_after_w = false;  // awready only while a beat waits for its AW
};

// Rules of one master that go beyond AXI
struct AxiMasterRules {
  bool w_after_aw = false;  // no beat before the cycle after its AW handshake
  int max_outstanding = 0;  // bursts from AW handshake to B response; 0 for any
  bool bready_high = false;  // bready held high out of reset
  int awcache = -1;          // required AW attributes; -1 for any
  int awprot = -1;
};

// One burst as the memory saw it
struct AxiBurst {
  uint64_t number = 0;  // in AW order since the memory was built
  uint32_t id = 0;
  uint64_t addr = 0;
  uint32_t len = 0;
  uint32_t size = 0;
  uint32_t burst = 0;
  std::vector<uint64_t> data;
  std::vector<uint32_t> strb;
  uint32_t resp = kAxiOkay;
  uint64_t aw_cycle = 0;
  uint64_t last_cycle = 0;  // W beat with wlast
  uint64_t b_cycle = 0;     // B handshake
};

class AxiMem {
 public:
  using Report = std::function<void(const std::string &)>;
  using Listener = std::function<void(const AxiBurst &)>;

  AxiMem(uint64_t seed, Report report);

  AxiMemTiming &timing() { return timing_; }
  AxiMasterRules &rules() { return rules_; }

  // Port state back to idle; the contents stay, as a memory behind a reset
  // interconnect keeps them
  void reset();

  // Forced stall of every channel, for as long as it is set
  void hold(bool stalled) { held_ = stalled; }
  bool held() const { return held_; }

  // Answer bursts that touch [lo, hi) with resp, count times (-1 for ever)
  void inject_range(uint64_t lo, uint64_t hi, uint32_t resp, int count = 1);

  // Answer the burst with this AW number with resp
  void inject_burst(uint64_t number, uint32_t resp);
  void clear_injections();

  // Bursts must fall inside one of these windows once any is given
  void allow(uint64_t lo, uint64_t hi) { windows_.push_back({lo, hi}); }
  void clear_windows() { windows_.clear(); }

  // One rising edge: act on the handshakes of the pins sampled before it
  void clock(const AxiMasterPins &pins, uint64_t cycle);

  // In reset the master must keep every valid low
  void check_quiet(const AxiMasterPins &pins);

  // Outputs after the edge
  AxiSlavePins drive();
  const AxiSlavePins &outputs() const { return out_; }

  // Contents; a byte never written reads as the fill pattern
  uint8_t byte(uint64_t addr) const;
  std::vector<uint8_t> bytes(uint64_t addr, size_t count) const;
  uint64_t word(uint64_t addr) const;
  bool written(uint64_t addr) const;
  void fill(uint64_t addr, size_t count, uint8_t value);

  // Called on every B handshake
  void set_listener(Listener listener) { listener_ = std::move(listener); }

  // Bursts answered since the memory was built, and counts
  const std::vector<AxiBurst> &answered() const { return answered_; }
  uint64_t bursts_accepted() const { return next_number_; }
  uint64_t beats_accepted() const { return beats_; }
  uint64_t errors_answered() const { return errors_answered_; }
  size_t bursts_open() const;
  bool mid_burst() const;  // some burst has part of its beats
  bool idle() const;

  // Longest time a burst waited from its last beat to its B handshake
  uint64_t worst_b_wait() const { return worst_b_wait_; }

 private:
  struct Open {
    AxiBurst burst;
    uint32_t beats = 0;
    bool complete = false;
    uint64_t due = 0;
  };

  struct WBeat {
    uint64_t data;
    uint32_t strb;
    bool last;
    uint64_t cycle;
  };

  struct Injection {
    uint64_t lo, hi;
    uint32_t resp;
    int count;
  };

  void fail(const char *format, ...) __attribute__((format(printf, 2, 3)));
  void accept_aw(const AxiMasterPins &pins, uint64_t cycle);
  void accept_w(const AxiMasterPins &pins, uint64_t cycle);
  void take_beat(Open &open, const WBeat &beat);
  void check_stable(const AxiMasterPins &pins);
  uint32_t decide_resp(const AxiBurst &burst);
  void store(const AxiBurst &burst);

  AxiMemTiming timing_;
  AxiMasterRules rules_;
  std::mt19937_64 rng_;
  Report report_;
  Listener listener_;

  // Port state
  AxiSlavePins out_;
  AxiMasterPins last_{};
  bool have_last_ = false;
  bool last_aw_fire_ = false;
  bool last_w_fire_ = false;
  uint64_t clocks_out_of_reset_ = 0;
  bool held_ = false;
  int stall_left_ = 0;
  uint64_t cycle_ = 0;
  std::deque<std::unique_ptr<Open>> bursts_;  // AW order; W beats fill the oldest incomplete
  std::deque<WBeat> early_beats_;              // W ahead of its AW
  Open *answering_ = nullptr;

  // Injections
  std::vector<Injection> ranges_;
  std::map<uint64_t, uint32_t> by_number_;
  std::vector<std::pair<uint64_t, uint64_t>> windows_;

  // Contents in 4 KB pages
  struct Page {
    std::array<uint8_t, 4096> data{};
    std::array<bool, 4096> written{};
    bool touched = false;
  };
  std::unordered_map<uint64_t, Page> pages_;
  uint8_t fill_ = 0xA5;

  // Record
  std::vector<AxiBurst> answered_;
  uint64_t next_number_ = 0;
  uint64_t beats_ = 0;
  uint64_t errors_answered_ = 0;
  uint64_t worst_b_wait_ = 0;
};

}  // namespace tb
