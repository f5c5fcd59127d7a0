// Testbench AXI4 write memory

#include "axi_mem.h"

#include <algorithm>
#include <cstdarg>
#include <cstdio>

namespace tb {

namespace {

constexpr uint32_t kBurstIncr = 1;
constexpr uint32_t kBeatSize = 3;  // 8 bytes
constexpr uint32_t kMaxLen = 15;
constexpr uint64_t kPage = 4096;
constexpr size_t kMaxEarlyBeats = 32;

}  // namespace

AxiMem::AxiMem(uint64_t seed, Report report) : rng_(seed), report_(std::move(report)) {}

void AxiMem::fail(const char *format, ...) {
  char text[512];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  if (report_) report_(std::string("memory: ") + text);
}

void AxiMem::reset() {
  bursts_.clear();
  early_beats_.clear();
  answering_ = nullptr;
  out_ = AxiSlavePins{};
  have_last_ = false;
  stall_left_ = 0;
}

void AxiMem::inject_range(uint64_t lo, uint64_t hi, uint32_t resp, int count) {
  ranges_.push_back(Injection{lo, hi, resp, count});
}

void AxiMem::inject_burst(uint64_t number, uint32_t resp) { by_number_[number] = resp; }

void AxiMem::clear_injections() {
  ranges_.clear();
  by_number_.clear();
}

size_t AxiMem::bursts_open() const { return bursts_.size(); }

bool AxiMem::mid_burst() const {
  for (const auto &open : bursts_) {
    if (open->beats > 0 && !open->complete) return true;
  }
  return false;
}

bool AxiMem::idle() const { return bursts_.empty() && early_beats_.empty() && !out_.bvalid; }

// Handshakes

void AxiMem::check_quiet(const AxiMasterPins &pins) {
  if (pins.awvalid) fail("awvalid in reset");
  if (pins.wvalid) fail("wvalid in reset");
  have_last_ = false;
  clocks_out_of_reset_ = 0;
}

void AxiMem::check_stable(const AxiMasterPins &pins) {
  if (!have_last_) return;

  // A valid that was not taken stays up with the same payload
  if (last_.awvalid && !last_aw_fire_) {
    if (!pins.awvalid) fail("awvalid dropped before awready");
    else if (pins.awid != last_.awid || pins.awaddr != last_.awaddr || pins.awlen != last_.awlen ||
             pins.awsize != last_.awsize || pins.awburst != last_.awburst) {
      fail("AW changed while waiting for awready (0x%010llx len %u to 0x%010llx len %u)",
           static_cast<unsigned long long>(last_.awaddr), last_.awlen,
           static_cast<unsigned long long>(pins.awaddr), pins.awlen);
    }
  }
  if (last_.wvalid && !last_w_fire_) {
    if (!pins.wvalid) fail("wvalid dropped before wready");
    else if (pins.wdata != last_.wdata || pins.wstrb != last_.wstrb || pins.wlast != last_.wlast) {
      fail("W changed while waiting for wready");
    }
  }
}

void AxiMem::clock(const AxiMasterPins &pins, uint64_t cycle) {
  cycle_ = cycle;
  check_stable(pins);

  // Response taken
  if (out_.bvalid && pins.bready) {
    AxiBurst &burst = answering_->burst;
    burst.b_cycle = cycle;
    worst_b_wait_ = std::max(worst_b_wait_, cycle - burst.last_cycle);
    if (burst.resp != kAxiOkay) ++errors_answered_;
    answered_.push_back(burst);
    const Open *taken = answering_;
    bursts_.erase(std::find_if(bursts_.begin(), bursts_.end(),
                               [taken](const std::unique_ptr<Open> &open) { return open.get() == taken; }));
    answering_ = nullptr;
    out_.bvalid = false;
    if (listener_) listener_(answered_.back());
  }

  // The core leaves reset two to three cycles after its reset pin rises
  ++clocks_out_of_reset_;
  if (rules_.bready_high && clocks_out_of_reset_ > 4 && !pins.bready) fail("bready low out of reset");
  last_aw_fire_ = pins.awvalid && out_.awready;
  last_w_fire_ = pins.wvalid && out_.wready;
  if (last_aw_fire_) accept_aw(pins, cycle);
  if (last_w_fire_) accept_w(pins, cycle);
  last_ = pins;
  have_last_ = true;
}

void AxiMem::accept_aw(const AxiMasterPins &pins, uint64_t cycle) {
  auto open = std::make_unique<Open>();
  AxiBurst &burst = open->burst;
  burst.number = next_number_++;
  burst.id = pins.awid;
  burst.addr = pins.awaddr;
  burst.len = pins.awlen;
  burst.size = pins.awsize;
  burst.burst = pins.awburst;
  burst.aw_cycle = cycle;

  // Burst rules of the port
  if (pins.awburst != kBurstIncr) fail("burst %llu: awburst %u, not INCR", (unsigned long long)burst.number, pins.awburst);
  if (pins.awsize != kBeatSize) fail("burst %llu: awsize %u, not 8 bytes", (unsigned long long)burst.number, pins.awsize);
  if (pins.awlen > kMaxLen) fail("burst %llu: awlen %u, over 16 beats", (unsigned long long)burst.number, pins.awlen);
  if (rules_.awcache >= 0 && pins.awcache != static_cast<uint32_t>(rules_.awcache)) {
    fail("burst %llu: awcache 0x%x", (unsigned long long)burst.number, pins.awcache);
  }
  if (rules_.awprot >= 0 && pins.awprot != static_cast<uint32_t>(rules_.awprot)) {
    fail("burst %llu: awprot 0x%x", (unsigned long long)burst.number, pins.awprot);
  }
  if (pins.awaddr & 7) {
    fail("burst %llu: address 0x%010llx not aligned to the beat", (unsigned long long)burst.number,
         static_cast<unsigned long long>(pins.awaddr));
  }
  const uint64_t end = pins.awaddr + 8ull * (pins.awlen + 1);
  if (pins.awaddr / kPage != (end - 1) / kPage) {
    fail("burst %llu: 0x%010llx, %u beats, crosses a 4 KB boundary", (unsigned long long)burst.number,
         static_cast<unsigned long long>(pins.awaddr), pins.awlen + 1);
  }
  if (!windows_.empty()) {
    bool inside = false;
    for (const auto &[lo, hi] : windows_) inside |= pins.awaddr >= lo && end <= hi;
    if (!inside) {
      fail("burst %llu: 0x%010llx, %u beats, outside every ring", (unsigned long long)burst.number,
           static_cast<unsigned long long>(pins.awaddr), pins.awlen + 1);
    }
  }

  // Beats that came ahead of this AW belong to it
  Open *target = open.get();
  bursts_.push_back(std::move(open));
  if (rules_.max_outstanding > 0 && static_cast<int>(bursts_.size()) > rules_.max_outstanding) {
    fail("%zu bursts outstanding", bursts_.size());
  }
  while (!early_beats_.empty() && !target->complete) {
    take_beat(*target, early_beats_.front());
    early_beats_.pop_front();
  }
}

void AxiMem::accept_w(const AxiMasterPins &pins, uint64_t cycle) {
  ++beats_;
  const WBeat beat{pins.wdata, pins.wstrb, pins.wlast, cycle};
  for (auto &open : bursts_) {
    if (!open->complete) {
      if (rules_.w_after_aw && open->burst.aw_cycle >= cycle) {
        fail("burst %llu: beat in the cycle of its AW handshake", (unsigned long long)open->burst.number);
      }
      take_beat(*open, beat);
      return;
    }
  }
  if (rules_.w_after_aw) fail("W beat before its AW");
  early_beats_.push_back(beat);
}

void AxiMem::take_beat(Open &open, const WBeat &beat) {
  AxiBurst &burst = open.burst;
  const bool last = open.beats == burst.len;
  burst.data.push_back(beat.data);
  burst.strb.push_back(beat.strb);
  ++open.beats;
  if (beat.last != last) {
    fail("burst %llu at 0x%010llx: wlast %d on beat %u of %u", (unsigned long long)burst.number,
         static_cast<unsigned long long>(burst.addr), beat.last, open.beats, burst.len + 1);
  }
  if (!last && !beat.last) return;

  // The burst is whole; its response waits at least until the next cycle
  open.complete = true;
  burst.last_cycle = std::max(beat.cycle, burst.aw_cycle);
  std::uniform_int_distribution<int> delay(timing_.bdelay_min, std::max(timing_.bdelay_min, timing_.bdelay_max));
  open.due = burst.last_cycle + static_cast<uint64_t>(delay(rng_));
  burst.resp = decide_resp(burst);
  if (burst.resp == kAxiOkay) store(burst);
}

uint32_t AxiMem::decide_resp(const AxiBurst &burst) {
  const auto hit = by_number_.find(burst.number);
  if (hit != by_number_.end()) return hit->second;
  const uint64_t end = burst.addr + 8ull * (burst.len + 1);
  for (Injection &range : ranges_) {
    if (range.count == 0 || burst.addr >= range.hi || end <= range.lo) continue;
    if (range.count > 0) --range.count;
    return range.resp;
  }
  return kAxiOkay;
}

void AxiMem::store(const AxiBurst &burst) {
  for (size_t beat = 0; beat < burst.data.size(); ++beat) {
    for (int lane = 0; lane < 8; ++lane) {
      if (!((burst.strb[beat] >> lane) & 1)) continue;
      const uint64_t addr = burst.addr + 8 * beat + static_cast<uint64_t>(lane);
      Page &page = pages_.try_emplace(addr / kPage).first->second;
      if (!page.touched) {
        page.data.fill(fill_);
        page.touched = true;
      }
      page.data[addr % kPage] = static_cast<uint8_t>(burst.data[beat] >> (8 * lane));
      page.written[addr % kPage] = true;
    }
  }
}

// Outputs

AxiSlavePins AxiMem::drive() {
  std::bernoulli_distribution aw(timing_.awready);
  std::bernoulli_distribution w(timing_.wready);
  std::bernoulli_distribution stall(timing_.stall_chance);

  if (stall_left_ == 0 && timing_.stall_chance > 0 && stall(rng_)) {
    std::uniform_int_distribution<int> length(timing_.stall_min, std::max(timing_.stall_min, timing_.stall_max));
    stall_left_ = length(rng_);
  }
  const bool stalled = held_ || stall_left_ > 0;
  if (stall_left_ > 0) --stall_left_;

  const bool room = static_cast<int>(bursts_.size()) < timing_.max_bursts;
  out_.awready = !stalled && room && aw(rng_) && (!timing_.aw_after_w || !early_beats_.empty());
  out_.wready = !stalled && early_beats_.size() < kMaxEarlyBeats && w(rng_);

  // Raise a response; one ID answers in AW order, IDs may overtake each other
  if (!out_.bvalid && !stalled) {
    std::vector<Open *> ready;
    uint32_t seen = 0;
    for (auto &open : bursts_) {
      const uint32_t bit = 1u << (open->burst.id & 31);
      const bool first_of_id = !(seen & bit);
      seen |= bit;
      if (!first_of_id) continue;
      if (open->complete && open->due <= cycle_) ready.push_back(open.get());
      if (!timing_.reorder_ids) break;
    }
    if (!ready.empty()) {
      answering_ = ready[rng_() % ready.size()];
      if (answering_->burst.last_cycle > cycle_) fail("response raised before the last beat");
      out_.bvalid = true;
      out_.bid = answering_->burst.id;
      out_.bresp = answering_->burst.resp;
    }
  }
  return out_;
}

// Contents

uint8_t AxiMem::byte(uint64_t addr) const {
  const auto page = pages_.find(addr / kPage);
  if (page == pages_.end() || !page->second.touched) return fill_;
  return page->second.data[addr % kPage];
}

std::vector<uint8_t> AxiMem::bytes(uint64_t addr, size_t count) const {
  std::vector<uint8_t> out(count);
  for (size_t n = 0; n < count; ++n) out[n] = byte(addr + n);
  return out;
}

uint64_t AxiMem::word(uint64_t addr) const {
  uint64_t value = 0;
  for (int n = 7; n >= 0; --n) value = (value << 8) | byte(addr + static_cast<uint64_t>(n));
  return value;
}

bool AxiMem::written(uint64_t addr) const {
  const auto page = pages_.find(addr / kPage);
  return page != pages_.end() && page->second.written[addr % kPage];
}

void AxiMem::fill(uint64_t addr, size_t count, uint8_t value) {
  for (size_t n = 0; n < count; ++n) {
    Page &page = pages_.try_emplace((addr + n) / kPage).first->second;
    if (!page.touched) {
      page.data.fill(fill_);
      page.touched = true;
    }
    page.data[(addr + n) % kPage] = value;
    page.written[(addr + n) % kPage] = false;
  }
}

}  // namespace tb
