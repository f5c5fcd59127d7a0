// Register and host port tests

#include <cstdint>
#include <vector>

#include "host_ops.h"
#include "regmap.h"
#include "tests.h"

namespace tb {

namespace {

constexpr uint32_t kIdValue = 0x43474E31;
constexpr uint32_t kVersionValue = 0x00010000;
constexpr uint32_t kConfigValue = 40u | (4u << 8) | (10u << 12) | (512u << 16);
constexpr uint32_t kReplicaReset = (4u << 4) | (25u << 8);

// Compare the irq pin with the model once the pin has settled
void check_irq(Harness &h, const char *when) {
  h.run_cycles(4);
  h.sync_model();
  h.check(h.irq() == h.model().irq(), "irq %d %s, model %d", h.irq(), when, h.model().irq());
}

void expect_slverr(Harness &h, uint32_t addr) {
  bool okay = true;
  const uint32_t data = h.read(addr, &okay);
  h.check(!okay, "read of undefined address 0x%05x answered OKAY", addr);
  h.check(data == 0, "read of undefined address 0x%05x returned 0x%08x", addr, data);
  h.check(!h.write(addr, 0xA5A5A5A5), "write to undefined address 0x%05x answered OKAY", addr);
}

}  // namespace

void test_reg_smoke(Harness &h) {
  // Check identification
  h.info("identification registers");
  h.check(h.read(reg::kId) == kIdValue, "ID");
  h.check(h.read(reg::kVersion) == kVersionValue, "VERSION");
  h.check(h.read(reg::kConfig) == kConfigValue, "CONFIG");

  // Read reset values
  h.info("reset values");
  for (uint32_t addr : {reg::kIrqStatus, reg::kIrqEnable, reg::kSampleHi, reg::kEpochPeriod,
                        reg::kEpochNextLo, reg::kEpochNextHi, reg::kEpochCtrl, reg::kMeasStatus,
                        reg::kMeasSampleLo, reg::kMeasSampleHi, reg::kEpochDrops, reg::kFeCtrl,
                        reg::kFeStatus, reg::kFeGain}) {
    h.read(addr);
  }
  h.check(h.read(reg::kFeCtrl) == 16, "FE_CTRL reset value");
  h.check(h.read(reg::kFeGain) == 32, "FE_GAIN reset value");
  h.check(h.agc_gain() == 32, "agc_gain %u after reset", h.agc_gain());
  for (int channel : {0, 13, 39}) {
    const uint32_t base = reg::channel(channel);
    for (uint32_t offset = 0; offset <= reg::kMeasState; offset += 4) {
      if (offset == 0x4C) continue;
      h.read(base + offset);
    }
    for (uint32_t offset = reg::kActBase; offset <= reg::kActBase + 0x18; offset += 4) h.read(base + offset);
    h.check(h.read(base + reg::kSetReplica) == kReplicaReset, "channel %d SET_REPLICA reset value", channel);
    h.check(h.read(base + reg::kActBase) == kReplicaReset, "channel %d ACT_REPLICA reset value", channel);
  }

  // Probe undefined addresses
  h.info("undefined addresses");
  for (uint32_t addr : {0x0000Cu, 0x00018u, 0x000FCu, 0x00168u, 0x0022Cu, 0x00298u, 0x00324u, 0x0FFFCu,
                        reg::channel(0) + 0x4C, reg::channel(5) + 0x78, reg::channel(39) + 0x9C,
                        reg::channel(39) + 0xFC, 0x10A00u, 0x13A00u, 0x14000u, 0x7FFFCu,
                        reg::code_mem(0) + 0x500, reg::code_mem(21) + 0xD00, reg::code_mem(39) + 0xF00,
                        0x8A000u, 0xC0000u, 0xFFFFCu}) {
    expect_slverr(h, addr);
  }

  // Refuse partial writes
  h.info("partial write strobes");
  for (uint8_t strb : {0x0, 0x1, 0x3, 0x7, 0xE, 0x8}) {
    h.check(!h.write(reg::kIrqEnable, 0x7F, strb), "IRQ_ENABLE write with wstrb %x answered OKAY", strb);
    h.check(!h.write(reg::kFeGain, 0x11, strb), "FE_GAIN write with wstrb %x answered OKAY", strb);
  }
  h.check(h.read(reg::kIrqEnable) == 0, "IRQ_ENABLE changed by partial writes");
  h.check(h.read(reg::kFeGain) == 32, "FE_GAIN changed by partial writes");

  // Write and read back
  h.info("read and write");
  h.write(reg::kIrqEnable, 0xFFFFFFFF);
  h.read(reg::kIrqEnable);
  h.write(reg::kIrqEnable, 0);
  h.write(reg::kEpochPeriod, 0x12345678);
  h.read(reg::kEpochPeriod);
  h.write(reg::kEpochPeriod, 0);
  const uint32_t base = reg::channel(26);
  h.write(base + reg::kCmdCarrFreq, 0xDEADBEEF);
  h.write(base + reg::kCmdCodePos, 0xFFFFFFFF);
  h.write(base + reg::kCmdDump, 0xFFFFFFFF);
  h.read(base + reg::kCmdCarrFreq);
  h.read(base + reg::kCmdCodePos);
  h.read(base + reg::kCmdDump);
  h.write(reg::code_mem(26) + 0x4FC, 0x89ABCDEF);
  h.write(reg::code_mem(26) + 0xEFC, 0x01234567);
  h.check(h.read(reg::code_mem(26) + 0x4FC) == 0x89ABCDEF, "pilot code word read back");
  h.check(h.read(reg::code_mem(26) + 0xEFC) == 0x01234567, "overlay word read back");

  // Send a gain word to the RF port
  h.info("gain word");
  h.write(reg::kFeGain, 0x15);
  const uint64_t edges = h.adc_cycles();
  h.run_until([&] { return h.agc_gain() == 0x15 || h.adc_cycles() > edges + 9; }, 200, "agc_gain");
  h.check(h.agc_gain() == 0x15, "agc_gain %u nine ADC cycles after FE_GAIN", h.agc_gain());

  // Raise MEAS_READY with a single epoch
  h.info("status, enable and irq");
  check_irq(h, "with nothing enabled");
  const uint64_t epoch = h.sample() + 200;
  h.write(reg::kEpochNextLo, static_cast<uint32_t>(epoch));
  h.write(reg::kEpochNextHi, static_cast<uint32_t>(epoch >> 32));
  h.write(reg::kEpochPeriod, 0);
  h.write(reg::kEpochCtrl, 1);
  h.run_until_sample(epoch + 40);
  h.check((h.read(reg::kIrqStatus) & reg::kIrqMeasReady) != 0, "MEAS_READY not set by the epoch");
  h.read(reg::kEpochCtrl);
  h.read(reg::kMeasStatus);
  h.check(h.read(reg::kMeasSampleLo) == static_cast<uint32_t>(epoch), "MEAS_SAMPLE_LO");
  h.read(reg::kMeasSampleHi);
  h.read(reg::channel(0) + reg::kMeasState);
  h.read(reg::channel(0) + reg::kMeasChip);
  check_irq(h, "with MEAS_READY set and not enabled");

  // Enable, clear by W1C, and check the pin each time
  h.write(reg::kIrqEnable, reg::kIrqMeasReady);
  check_irq(h, "with MEAS_READY enabled");
  h.check(h.irq(), "irq low with MEAS_READY set and enabled");
  h.write(reg::kIrqStatus, reg::kIrqSampleGap);
  check_irq(h, "after clearing a bit that was not set");
  h.write(reg::kIrqStatus, reg::kIrqMeasReady);
  check_irq(h, "after W1C of MEAS_READY");
  h.check(!h.irq(), "irq high after W1C");
  h.check((h.read(reg::kIrqStatus) & reg::kIrqMeasReady) == 0, "MEAS_READY still set after W1C");

  // Free the bank, then find none to free
  h.check(h.write(reg::kMeasRelease, 0), "MEAS_RELEASE with a full bank answered SLVERR");
  h.check(!h.write(reg::kMeasRelease, 0), "MEAS_RELEASE with no full bank answered OKAY");
  h.read(reg::kMeasStatus);
  h.read(reg::channel(0) + reg::kMeasState);

  // Raise SAMPLE_GAP with a short ADC reset
  h.info("sample gap");
  h.write(reg::kIrqEnable, reg::kIrqSampleGap);
  h.set_adc_reset(true);
  h.run_cycles(200);
  h.set_adc_reset(false);
  h.run_samples(40);
  h.check((h.read(reg::kIrqStatus) & reg::kIrqSampleGap) != 0, "SAMPLE_GAP not set after an ADC reset");
  check_irq(h, "with SAMPLE_GAP set and enabled");
  h.write(reg::kIrqStatus, 0xFFFFFFFF);
  check_irq(h, "after clearing every bit");
  h.check((h.read(reg::kIrqStatus) & reg::kIrqSampleGap) == 0, "SAMPLE_GAP still set after W1C");
  h.write(reg::kIrqEnable, 0);
}

void test_axil_random(Harness &h) {
  std::mt19937_64 &rng = h.rng();
  AxiTiming &timing = h.axi_timing();
  timing.serial = false;
  timing.max_valid_delay = 6;
  timing.ready_prob = 0.4;

  // Build an address pool across every block
  std::vector<uint32_t> read_only = {reg::kId, reg::kVersion, reg::kConfig, reg::kSampleLo, reg::kSampleHi,
                                     reg::kMeasStatus, reg::kMeasSampleLo, reg::kEpochDrops, reg::kFeCtrl,
                                     reg::kFeStatus};
  std::vector<uint32_t> writable = {reg::kIrqEnable, reg::kEpochPeriod, reg::kEpochNextLo, reg::kEpochNextHi,
                                    reg::kFeGain};
  for (int channel : {1, 10, 22, 35}) {
    const uint32_t base = reg::channel(channel);
    for (uint32_t offset = reg::kSetReplica; offset <= reg::kSetTlp; offset += 4) writable.push_back(base + offset);
    for (uint32_t offset = reg::kCmdApply; offset <= reg::kCmdDump; offset += 4) writable.push_back(base + offset);
    for (uint32_t offset : {reg::kChStatus, reg::kChFlags, reg::kChCarrFreq, reg::kMeasPeriod}) {
      read_only.push_back(base + offset);
    }
    read_only.push_back(base + reg::kActBase + 4 * (channel % 7));
    const uint32_t code = reg::code_mem(channel);
    for (int n = 0; n < 4; ++n) {
      writable.push_back(code + 4 * static_cast<uint32_t>(rng() % 320));
      writable.push_back(code + reg::kCodeData + 4 * static_cast<uint32_t>(rng() % 320));
      writable.push_back(code + reg::kCodeOverlay + 4 * static_cast<uint32_t>(rng() % 64));
    }
  }
  const std::vector<uint32_t> undefined = {0x0000C, 0x00160, 0x002FC, reg::channel(3) + 0x4C,
                                           reg::code_mem(4) + 0x600, 0x14000, 0xC0004};

  // Values that stay in range most of the time
  auto value_for = [&](uint32_t addr) -> uint32_t {
    const uint32_t offset = addr & 0xFF;
    const bool channel = addr >= 0x10000 && addr < 0x80000;
    if (channel && offset == reg::kSetReplica) {
      return static_cast<uint32_t>(rng() % 4) | static_cast<uint32_t>(rng() % 4) << 2 |
             static_cast<uint32_t>(rng() % 12) << 4 | static_cast<uint32_t>(rng() % 2100) << 8;
    }
    if (channel && (offset == reg::kSetTaps || offset == reg::kSetTaps6)) {
      uint32_t word = 0;
      for (int lane = 0; lane < 4; ++lane) {
        const int value = static_cast<int>(rng() % 201) - 100;
        word |= static_cast<uint32_t>(static_cast<uint8_t>(value)) << (8 * lane);
      }
      return word;
    }
    return static_cast<uint32_t>(rng());
  };

  // Give the code words a value first, because code memory is not reset
  for (uint32_t addr : writable) {
    if (addr >= 0x80000) h.post_write(addr, static_cast<uint32_t>(rng()));
  }
  h.wait_host_idle();

  // Post interleaved reads and writes
  const int kAccesses = 800;
  h.info("%d accesses with random valid and ready timing", kAccesses);
  std::vector<AccessPtr> accesses;
  for (int n = 0; n < kAccesses; ++n) {
    const int pick = static_cast<int>(rng() % 100);
    if (pick < 40) {
      const uint32_t addr = writable[rng() % writable.size()];
      const uint8_t strb = (rng() % 16 == 0) ? static_cast<uint8_t>(rng() % 15) : 0xF;
      accesses.push_back(h.post_write(addr, value_for(addr), strb));
    } else if (pick < 85) {
      const bool pick_writable = rng() % 2;
      const auto &pool = pick_writable ? writable : read_only;
      accesses.push_back(h.post_read(pool[rng() % pool.size()]));
    } else if (pick < 92) {
      accesses.push_back(h.post_write(undefined[rng() % undefined.size()], static_cast<uint32_t>(rng())));
    } else {
      accesses.push_back(h.post_read(undefined[rng() % undefined.size()]));
    }
    if (n % 200 == 199) {
      h.wait_host_idle();
      h.info("%d accesses done", n + 1);
    }
  }
  h.wait_host_idle();

  // Read every writable register back
  timing.serial = true;
  for (uint32_t addr : writable) h.read(addr);
  h.sync_model();
  int refused = 0;
  for (const AccessPtr &access : accesses) refused += access->slverr;
  h.info("%d of %d accesses answered SLVERR", refused, kAccesses);
}

}  // namespace tb
