// Testbench memory against a software master

#include <cstdint>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "axi_mem.h"
#include "tests.h"

namespace tb {

namespace {

struct Planned {
  uint32_t id = 0;
  uint64_t addr = 0;
  uint32_t len = 0;
  std::vector<uint64_t> data;
  uint32_t resp = kAxiOkay;
  bool aw_done = false;
  uint32_t beats_done = 0;
  uint64_t last_cycle = 0;
  uint64_t aw_cycle = 0;
};

// Random bursts with AW and W on their own timing, W sometimes ahead of AW
class SoftMaster {
 public:
  SoftMaster(Harness &h, AxiMem &mem, uint64_t seed) : h_(h), mem_(mem), rng_(seed) {}

  void plan(int count, uint64_t base, uint64_t span) {
    for (int n = 0; n < count; ++n) {
      Planned p;
      p.id = static_cast<uint32_t>(rng_() % 4);
      p.len = static_cast<uint32_t>(rng_() % 16);
      const uint64_t bytes = 8ull * (p.len + 1);
      uint64_t addr = base + (rng_() % (span / 8)) * 8;
      if (addr / 4096 != (addr + bytes - 1) / 4096) addr = (addr + bytes - 1) / 4096 * 4096;
      p.addr = addr;
      for (uint32_t beat = 0; beat <= p.len; ++beat) p.data.push_back(rng_());
      if (rng_() % 10 == 0) {
        p.resp = rng_() % 2 ? kAxiSlvErr : kAxiDecErr;
        mem_.inject_burst(static_cast<uint64_t>(n), p.resp);
      }
      planned_.push_back(p);
    }
  }

  // Drive until every burst is answered
  void run(uint64_t max_cycles) {
    uint64_t cycle = 0;
    AxiMasterPins pins;
    while (answered_ < planned_.size()) {
      if (++cycle > max_cycles) {
        h_.error("software master: %zu of %zu bursts answered", answered_, planned_.size());
        return;
      }

      // Handshakes of the edge
      const AxiSlavePins out = mem_.outputs();
      const bool aw_fire = pins.awvalid && out.awready;
      const bool w_fire = pins.wvalid && out.wready;
      const bool b_fire = out.bvalid && pins.bready;
      if (b_fire) take_response(out, cycle);
      mem_.clock(pins, cycle);
      if (aw_fire) {
        planned_[next_aw_].aw_done = true;
        planned_[next_aw_].aw_cycle = cycle;
        ++next_aw_;
      }
      if (w_fire) {
        Planned &p = planned_[next_w_];
        if (++p.beats_done == p.len + 1) {
          p.last_cycle = cycle;
          ++next_w_;
        }
      }
      mem_.drive();

      // Next valids; W may run up to two bursts ahead of AW
      if (!pins.awvalid || aw_fire) {
        pins.awvalid = next_aw_ < planned_.size() && rng_() % 3 != 0;
        if (pins.awvalid) {
          const Planned &p = planned_[next_aw_];
          pins.awid = p.id;
          pins.awaddr = p.addr;
          pins.awlen = p.len;
          pins.awsize = 3;
          pins.awburst = 1;
        }
      }
      if (!pins.wvalid || w_fire) {
        pins.wvalid = next_w_ < planned_.size() && next_w_ < next_aw_ + 2 && rng_() % 3 != 0;
        if (pins.wvalid) {
          const Planned &p = planned_[next_w_];
          pins.wdata = p.data[p.beats_done];
          pins.wstrb = 0xFF;
          pins.wlast = p.beats_done == p.len;
        }
      }
      pins.bready = rng_() % 4 != 0;
    }
  }

  // Memory contents after every OKAY burst in AW order
  void check_contents() {
    std::map<uint64_t, uint8_t> expected;
    for (const Planned &p : planned_) {
      if (p.resp != kAxiOkay) continue;
      for (uint32_t beat = 0; beat <= p.len; ++beat) {
        for (int lane = 0; lane < 8; ++lane) {
          expected[p.addr + 8 * beat + static_cast<uint64_t>(lane)] = static_cast<uint8_t>(p.data[beat] >> (8 * lane));
        }
      }
    }
    size_t wrong = 0;
    for (const auto &[addr, value] : expected) wrong += mem_.byte(addr) != value;
    h_.check(wrong == 0, "software master: %zu of %zu bytes differ", wrong, expected.size());
  }

  size_t reordered() const { return reordered_; }

 private:
  void take_response(const AxiSlavePins &out, uint64_t cycle) {
    // The oldest open burst of the ID answers, and only after its last beat
    size_t index = planned_.size();
    for (size_t n = 0; n < planned_.size(); ++n) {
      if (!answered_flags_.count(n) && planned_[n].id == out.bid) {
        index = n;
        break;
      }
    }
    if (index == planned_.size()) {
      h_.error("software master: response for ID %u with nothing open", out.bid);
      return;
    }
    const Planned &p = planned_[index];
    h_.check(p.aw_done && p.beats_done == p.len + 1 && p.last_cycle < cycle && p.aw_cycle < cycle,
             "software master: burst %zu answered before its AW and last beat", index);
    h_.check(out.bresp == p.resp, "software master: burst %zu answered %u, expected %u", index, out.bresp, p.resp);
    for (size_t n = 0; n < index; ++n) reordered_ += !answered_flags_.count(n);
    answered_flags_[index] = true;
    ++answered_;
  }

  Harness &h_;
  AxiMem &mem_;
  std::mt19937_64 rng_;
  std::vector<Planned> planned_;
  size_t next_aw_ = 0;
  size_t next_w_ = 0;
  size_t answered_ = 0;
  std::map<size_t, bool> answered_flags_;
  size_t reordered_ = 0;
};

// Count the protocol reports of one bad burst
int reports_for(const AxiMasterPins &aw, const std::vector<AxiMasterPins> &beats, bool drop_aw_valid) {
  int reports = 0;
  AxiMem mem(7, [&](const std::string &) { ++reports; });
  mem.timing().awready = 1.0;
  mem.timing().wready = 1.0;
  uint64_t cycle = 0;
  mem.drive();
  AxiMasterPins pins = aw;
  if (drop_aw_valid) {
    // Raise awvalid while the memory is held, then drop it
    mem.hold(true);
    mem.drive();
    mem.clock(pins, ++cycle);
    pins.awvalid = false;
    mem.clock(pins, ++cycle);
    return reports;
  }
  mem.clock(pins, ++cycle);
  mem.drive();
  for (const AxiMasterPins &beat : beats) {
    mem.clock(beat, ++cycle);
    mem.drive();
  }
  return reports;
}

}  // namespace

void test_axi_mem_check(Harness &h) {
  // Random traffic with stalls, response delays and errors
  for (int round = 0; round < 3; ++round) {
    int reports = 0;
    AxiMem mem(h.rng()(), [&](const std::string &text) {
      ++reports;
      h.error("%s", text.c_str());
    });
    mem.timing().stall_chance = round == 2 ? 0.01 : 0.0;
    mem.timing().stall_min = 20;
    mem.timing().stall_max = 200;
    mem.timing().bdelay_max = round == 1 ? 60 : 6;
    mem.timing().reorder_ids = round != 0;
    SoftMaster master(h, mem, h.rng()());
    master.plan(400, 0x12'3456'0000ull + 0x1000ull * static_cast<uint64_t>(round), 3 * 4096);
    master.run(200000);
    master.check_contents();
    h.info("round %d: %llu bursts, %llu beats, %llu errors answered, %zu answered ahead of an older burst",
           round, static_cast<unsigned long long>(mem.bursts_accepted()),
           static_cast<unsigned long long>(mem.beats_accepted()),
           static_cast<unsigned long long>(mem.errors_answered()), master.reordered());
    h.check(mem.idle(), "round %d: memory not idle at the end", round);
    if (round == 0) h.check(master.reordered() == 0, "responses reordered with reordering off");
    if (round == 2) h.check(master.reordered() > 0, "no response was reordered across IDs");
  }

  // Each broken rule is reported
  AxiMasterPins aw;
  aw.awvalid = true;
  aw.awaddr = 0x1000 - 16;
  aw.awlen = 3;
  aw.awsize = 3;
  aw.awburst = 1;
  auto beat = [](bool last) {
    AxiMasterPins pins;
    pins.wvalid = true;
    pins.wstrb = 0xFF;
    pins.wlast = last;
    return pins;
  };
  const std::vector<AxiMasterPins> four = {beat(false), beat(false), beat(false), beat(true)};
  h.check(reports_for(aw, four, false) == 1, "4 KB crossing not reported");

  AxiMasterPins good = aw;
  good.awaddr = 0x2000;
  h.check(reports_for(good, four, false) == 0, "a legal burst was reported");
  h.check(reports_for(good, {beat(false), beat(false), beat(true), beat(true)}, false) >= 1, "early wlast not reported");
  h.check(reports_for(good, {beat(false), beat(false), beat(false), beat(false)}, false) >= 1, "missing wlast not reported");

  AxiMasterPins odd = good;
  odd.awsize = 2;
  h.check(reports_for(odd, four, false) == 1, "awsize 2 not reported");
  odd = good;
  odd.awburst = 2;
  h.check(reports_for(odd, four, false) == 1, "WRAP burst not reported");
  odd = good;
  odd.awlen = 16;
  std::vector<AxiMasterPins> seventeen(16, beat(false));
  seventeen.push_back(beat(true));
  h.check(reports_for(odd, seventeen, false) == 1, "17-beat burst not reported");
  h.check(reports_for(good, {}, true) == 1, "awvalid dropped before awready not reported");

  // W changed while waiting
  int reports = 0;
  AxiMem mem(9, [&](const std::string &) { ++reports; });
  mem.hold(true);
  mem.drive();
  AxiMasterPins w = beat(false);
  w.wdata = 1;
  mem.clock(w, 1);
  w.wdata = 2;
  mem.clock(w, 2);
  h.check(reports == 1, "W payload change not reported");
  h.info("protocol checks report every broken rule");
}

}  // namespace tb
