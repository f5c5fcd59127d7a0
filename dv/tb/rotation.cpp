// Channel accesses that meet an engine rotation

#include <vector>

#include "harness.h"

namespace tb {

namespace {

constexpr uint32_t kChannelFirst = 0x10000;
constexpr uint32_t kChannelLast = 0x13FFF;
constexpr uint32_t kCoefFirst = 0x30000;
constexpr uint32_t kCoefLast = 0x33FFF;
constexpr uint32_t kCoefLastWord = 0x7C;
constexpr uint32_t kCoefBankBytes = 0x40;

// A coefficient access is served in the cycle before its answer, and a step
// changes the busy state at the end of one of its cycles s + 1 to s + 8, so
// answers from s + 3 to s + 9 may meet either state
constexpr uint64_t kCoefSettled = 9;

// Answer cycles, counted from the strobe, that bound the step of slot s
constexpr uint64_t kBeforeStep = 2;  // answered by cycle s + 2: before the step
constexpr uint64_t kHeldCycles = 8;  // no answer in cycles s + 3 to s + 10
constexpr uint64_t kLeadSwitch = 3;  // from cycle 3 the lead counts from the new strobe

}  // namespace

// Channel of a word in a coefficient bank, or -1
int coef_channel(uint32_t addr) {
  if (addr < kCoefFirst || addr > kCoefLast || (addr & 3) != 0 || (addr & 0xFF) > kCoefLastWord) return -1;
  const int slot = static_cast<int>((addr >> 8) & 15);
  if (slot >= cg::kNumSlots) return -1;
  return static_cast<int>((addr - kCoefFirst) >> 12) * cg::kNumSlots + slot;
}

int rotation_slot(uint32_t addr) {
  if (addr < kChannelFirst || addr > kChannelLast) return -1;
  const int slot = static_cast<int>((addr >> 8) & 15);
  return slot < cg::kNumSlots ? slot : -1;
}

// Apply the channel accesses ordered before their slot's step of this strobe
void Harness::order_rotation(const Event &strobe) {
  std::vector<size_t> before;
  bool past_next = false;
  for (size_t n = 1; n < events_.size(); ++n) {
    const Event &later = events_[n];
    if (later.kind == EventKind::kCoreReset) break;
    if (later.kind == EventKind::kStrobe) {
      past_next = true;
      continue;
    }
    if (later.kind != EventKind::kAccess) continue;
    const Access &access = *later.access;

    // A coefficient write answered while its slot steps may meet the busy
    // state from before or after the step. It is placed before the strobe
    // when the design's answer matches the state before, else after it.
    // The steps of the high slots end after the next strobe has arrived.
    const int coef = access.write && !access.compared ? coef_channel(access.addr) : -1;
    if (coef >= 0 && later.cycle >= strobe.cycle && (access.strb & 0xF) == 0xF) {
      const uint64_t offset = later.cycle - strobe.cycle;
      const uint64_t slot_start = static_cast<uint64_t>(coef % cg::kNumSlots);
      if (offset > slot_start + kCoefSettled) continue;
      const int bank = static_cast<int>((access.addr & 0xFF) / kCoefBankBytes);
      const bool busy_before = (model_.coef_busy(coef) >> bank) & 1;
      if (offset <= slot_start + kBeforeStep || (offset <= slot_start + kCoefSettled && access.slverr == busy_before)) {
        before.push_back(n);
      }
      continue;
    }

    const int slot = rotation_slot(access.addr);
    if (past_next || slot < 0 || access.compared || later.cycle < strobe.cycle) continue;

    // Pass over an access the host interface refuses, because it never reaches the engine
    if ((access.addr & 3) != 0 || (access.write && (access.strb & 0xF) != 0xF)) continue;

    // Check that the engine held the access while the slot was in its step
    const uint64_t offset = later.cycle - strobe.cycle;
    const uint64_t step = static_cast<uint64_t>(slot) + kBeforeStep;
    if (offset > step && offset <= step + kHeldCycles) {
      error("access to 0x%05x answered %llu cycles after the strobe of sample %llu, inside the step of slot %d",
            access.addr, static_cast<unsigned long long>(offset),
            static_cast<unsigned long long>(strobe.strobe.index), slot);
    }
    if (offset <= step) before.push_back(n);
  }

  // Apply them in the order they were answered, ahead of the strobe
  // Each is marked as compared, so the event queue passes over it later.
  for (const size_t n : before) {
    Event &event = events_[n];
    Access &access = *event.access;
    if (access.write && event.cycle >= strobe.cycle + kLeadSwitch) {
      const bool okay = (access.strb & 0xF) == 0xF && model_.write_in_rotation(access.addr, access.data);
      check(access.slverr == !okay, "write 0x%08x to 0x%05x in the rotation: design %s, model %s", access.data,
            access.addr, access.slverr ? "SLVERR" : "OKAY", okay ? "OKAY" : "SLVERR");
      access.compared = true;
      access.model_okay = okay;
    } else {
      apply_access(event);
    }
  }
}

}  // namespace tb
