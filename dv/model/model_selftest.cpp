// Chlef-GNSS model self-test

#include <chrono>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <vector>

#include "cg_model.h"
#include "cg_model_rec.h"

using namespace cg;

namespace {

int failures = 0;
int checks = 0;

#define CHECK(cond)                                                      \
  do {                                                                   \
    ++checks;                                                            \
    if (!(cond)) {                                                       \
      ++failures;                                                        \
      std::printf("  FAIL %s:%d: %s\n", __FILE__, __LINE__, #cond);     \
    }                                                                    \
  } while (0)

#define CHECK_EQ(got, expected)                                          \
  do {                                                                   \
    ++checks;                                                            \
    long long got_value = (long long)(got);                              \
    long long expected_value = (long long)(expected);                    \
    if (got_value != expected_value) {                                   \
      ++failures;                                                        \
      std::printf("  FAIL %s:%d: %s = %lld, expected %lld\n", __FILE__,  \
                  __LINE__, #got, got_value, expected_value);            \
    }                                                                    \
  } while (0)

// Register map
uint32_t channel_base(int channel) {
  return 0x10000 + 0x1000 * (channel / kNumSlots) + 0x100 * (channel % kNumSlots);
}

uint32_t code_base(int channel) {
  return 0x80000 + 0x10000 * (channel / kNumSlots) + 0x1000 * (channel % kNumSlots);
}

enum : uint32_t {
  kIrqStatusReg = 0x010,
  kIrqEnableReg = 0x014,
  kEpochPeriodReg = 0x108,
  kEpochNextLoReg = 0x10C,
  kEpochNextHiReg = 0x110,
  kEpochCtrlReg = 0x114,
  kMeasStatusReg = 0x118,
  kMeasReleaseReg = 0x11C,
  kMeasSampleLoReg = 0x120,
  kMeasSampleHiReg = 0x124,
  kEpochDropsReg = 0x128,
  kSetReplica = 0x00,
  kSetMaskLo = 0x04,
  kSetMaskHi = 0x08,
  kSetTaps = 0x0C,
  kSetTaps6 = 0x10,
  kSetWeights = 0x14,
  kSetTlp = 0x18,
  kSetCommit = 0x1C,
  kCmdApply = 0x20,
  kCmdCarrFreq = 0x24,
  kCmdCodeFreq = 0x28,
  kCmdCarrPhase = 0x2C,
  kCmdCodeFrac = 0x30,
  kCmdCodePos = 0x34,
  kCmdCodeStep = 0x38,
  kCmdOverlay = 0x3C,
  kCmdPeriod = 0x40,
  kCmdDump = 0x44,
  kCmdIssue = 0x48,
  kChStatus = 0x50,
  kChFlags = 0x54,
  kChCarrFreq = 0x58,
  kChCodeFreq = 0x5C,
  kMeasPeriod = 0x60,
  kMeasChip = 0x64,
  kMeasCodeFrac = 0x68,
  kMeasCycles = 0x6C,
  kMeasCarrFrac = 0x70,
  kMeasState = 0x74,
  kActReplica = 0x80,
  kActWeights = 0x94,
};

uint32_t read_reg(Model &model, uint32_t addr) {
  uint32_t data = 0xDEADBEEF;
  bool ok = model.read(addr, data);
  if (!ok) {
    ++failures;
    std::printf("  FAIL read of 0x%05x answered SLVERR\n", addr);
  }
  return data;
}

void write_reg(Model &model, uint32_t addr, uint32_t data) {
  if (!model.write(addr, data)) {
    ++failures;
    std::printf("  FAIL write of 0x%08x to 0x%05x answered SLVERR\n", data, addr);
  }
}

uint32_t taps_word(int ve, int e, int l, int vl) {
  return uint8_t(ve) | (uint32_t(uint8_t(e)) << 8) | (uint32_t(uint8_t(l)) << 16) |
         (uint32_t(uint8_t(vl)) << 24);
}

uint32_t replica_word(int pilot_sel, bool b6_blank, bool b6_invert, int code_ms,
                      int overlay_len) {
  return pilot_sel | (b6_blank << 2) | (b6_invert << 3) | (code_ms << 4) |
         (overlay_len << 8);
}

struct Handoff {
  uint32_t apply = 0;
  uint32_t carr_freq = 0;
  uint32_t code_freq = 0;
  uint32_t carr_phase = 0;
  uint32_t code_frac = 0;
  uint32_t chip_in_ms = 0;
  uint32_t ms_in_code = 0;
  uint32_t overlay = 0;
  uint32_t period = 0;
  uint32_t dump_ms = 1;
  bool wipe = false;
};

bool issue_handoff(Model &model, int channel, const Handoff &h) {
  uint32_t base = channel_base(channel);
  write_reg(model, base + kCmdApply, h.apply);
  write_reg(model, base + kCmdCarrFreq, h.carr_freq);
  write_reg(model, base + kCmdCodeFreq, h.code_freq);
  write_reg(model, base + kCmdCarrPhase, h.carr_phase);
  write_reg(model, base + kCmdCodeFrac, h.code_frac);
  write_reg(model, base + kCmdCodePos, h.chip_in_ms | (h.ms_in_code << 10));
  write_reg(model, base + kCmdOverlay, h.overlay);
  write_reg(model, base + kCmdPeriod, h.period);
  write_reg(model, base + kCmdDump, h.dump_ms | (uint32_t(h.wipe) << 8));
  return model.write(base + kCmdIssue, 1);
}

void set_code_bit(Model &model, int channel, uint32_t region, int bit) {
  uint32_t addr = code_base(channel) + region + 4 * (bit / 32);
  uint32_t word = read_reg(model, addr);
  write_reg(model, addr, word | (1u << (bit % 32)));
}

void clear_code(Model &model, int channel) {
  for (int k = 0; k < 320; ++k) {
    write_reg(model, code_base(channel) + 4 * k, 0);
    write_reg(model, code_base(channel) + 0x800 + 4 * k, 0);
  }
  for (int k = 0; k < 64; ++k) write_reg(model, code_base(channel) + 0xE00 + 4 * k, 0);
}

void run_to(Model &model, uint64_t sample, int8_t adc_i, int8_t adc_q) {
  while (model.next_sample() < sample) model.strobe(adc_i, adc_q);
}

void check_acc(const DumpRecord &dump, int tap, int32_t i, int32_t q) {
  if (dump.acc[tap].i != i || dump.acc[tap].q != q) {
    ++failures;
    std::printf("  FAIL channel %d tap %d: (%d, %d), expected (%d, %d)\n", dump.channel,
                tap, dump.acc[tap].i, dump.acc[tap].q, i, q);
  }
  ++checks;
}

// Check all nine taps against replica values times the wiped-off sample
void check_taps(const DumpRecord &dump, const int (&r)[kNumTaps], int32_t wi, int32_t wq) {
  for (int tap = 0; tap < kNumTaps; ++tap) check_acc(dump, tap, r[tap] * wi, r[tap] * wq);
}

void section(const char *name) { std::printf("%s\n", name); }

// Requantizer

void test_requantizer() {
  section("requantizer edge values");
  CHECK_EQ(requantize(127, 16), 7);
  CHECK_EQ(requantize(-128, 16), -7);
  CHECK_EQ(requantize(0, 16), 0);
  CHECK_EQ(requantize(7, 16), 0);
  CHECK_EQ(requantize(8, 16), 1);
  CHECK_EQ(requantize(-1, 16), 0);
  CHECK_EQ(requantize(-8, 16), 0);
  CHECK_EQ(requantize(-9, 16), -1);
  CHECK_EQ(requantize(-24, 16), -1);
  CHECK_EQ(requantize(-25, 16), -2);
  CHECK_EQ(requantize(119, 16), 7);
  CHECK_EQ(requantize(-120, 16), -7);
  CHECK_EQ(requantize(100, 0), 0);
  CHECK_EQ(requantize(-128, 0), 0);
  CHECK_EQ(requantize(-128, 255), -7);
  CHECK_EQ(requantize(127, 255), 7);
  CHECK_EQ(requantize(1, 128), 1);
  CHECK_EQ(requantize(-1, 128), 0);
  CHECK_EQ(requantize(-2, 128), -1);
  CHECK_EQ(requantize(-1, 127), 0);
  CHECK_EQ(requantize(-2, 64), 0);
  CHECK_EQ(requantize(-3, 64), -1);
}

// Register map, reset values and SLVERR rules

void test_registers() {
  section("register map and reset values");
  Model model;
  uint32_t data = 0;

  // Global
  CHECK_EQ(read_reg(model, 0x000), 0x43474E31);
  CHECK_EQ(read_reg(model, 0x004), 0x00010000);
  CHECK_EQ(read_reg(model, 0x008), 0x0200A428);
  CHECK_EQ(read_reg(model, kIrqStatusReg), 0);
  CHECK_EQ(read_reg(model, kIrqEnableReg), 0);
  CHECK_EQ(read_reg(model, 0x200), 16);
  CHECK_EQ(read_reg(model, 0x204), 0);
  CHECK_EQ(read_reg(model, 0x208), 32);
  CHECK_EQ(read_reg(model, kMeasStatusReg), 0);

  // Channel reset values
  for (int channel : {0, 9, 10, 39}) {
    uint32_t base = channel_base(channel);
    CHECK_EQ(read_reg(model, base + kSetReplica), 0x1940);
    CHECK_EQ(read_reg(model, base + kActReplica), 0x1940);
    CHECK_EQ(read_reg(model, base + kSetMaskLo), 0);
    CHECK_EQ(read_reg(model, base + kSetCommit), 0);
    CHECK_EQ(read_reg(model, base + kChStatus), 0);
    CHECK_EQ(read_reg(model, base + kChFlags), 0);
    CHECK_EQ(read_reg(model, base + kCmdApply), 0);
    CHECK_EQ(read_reg(model, base + kCmdIssue), 0);
  }

  // Undefined addresses answer SLVERR and read 0
  const uint32_t undefined[] = {
      0x00C,   0x018,   0x0FC,   0x168,   0x1FC,   0x22C,   0x324,   0x0FFFC,
      0x1004C, 0x10078, 0x1007C, 0x1009C, 0x100FC, 0x10A00, 0x10F54, 0x13A00,
      0x14000, 0x7FFFC, 0x80500, 0x807FC, 0x80D00, 0x80DFC, 0x80F00, 0x80FFC,
      0x8A000, 0xBA000, 0xC0000, 0xFFFFC, 0x00002, 0x10021,
  };
  for (uint32_t addr : undefined) {
    data = 0x1234;
    bool ok = model.read(addr, data);
    if (ok || data != 0) {
      ++failures;
      std::printf("  FAIL read of undefined 0x%05x: ok %d data 0x%x\n", addr, ok, data);
    }
    if (model.write(addr, 0xFFFFFFFF)) {
      ++failures;
      std::printf("  FAIL write to undefined 0x%05x accepted\n", addr);
    }
    checks += 2;
  }

  // Edges of the code aperture
  for (uint32_t offset : {0x000u, 0x4FCu, 0x800u, 0xCFCu, 0xE00u, 0xEFCu}) {
    uint32_t addr = code_base(37) + offset;
    write_reg(model, addr, 0xA5A50000 | offset);
    CHECK_EQ(read_reg(model, addr), 0xA5A50000 | offset);
  }

  // Read-only registers ignore writes
  write_reg(model, 0x000, 0);
  CHECK_EQ(read_reg(model, 0x000), 0x43474E31);
  write_reg(model, channel_base(3) + kChStatus, 0xFFFFFFFF);
  CHECK_EQ(read_reg(model, channel_base(3) + kChStatus), 0);

  // Reserved bits
  write_reg(model, 0x200, 0xFFFFFF21);
  CHECK_EQ(read_reg(model, 0x200), 0x21);
  write_reg(model, 0x208, 0xFFFFFFFF);
  CHECK_EQ(read_reg(model, 0x208), 63);
  write_reg(model, kIrqEnableReg, 0xFFFFFFFF);
  CHECK_EQ(read_reg(model, kIrqEnableReg), 0x7FFFF);
  write_reg(model, channel_base(4) + kCmdCodePos, 0xFFFFFFFF);
  CHECK_EQ(read_reg(model, channel_base(4) + kCmdCodePos), 0x3FFF);
  write_reg(model, channel_base(4) + kCmdDump, 0xFFFFFFFF);
  CHECK_EQ(read_reg(model, channel_base(4) + kCmdDump), 0x31F);
  write_reg(model, channel_base(4) + kCmdOverlay, 0xFFFFFFFF);
  CHECK_EQ(read_reg(model, channel_base(4) + kCmdOverlay), 0x7FF);

  section("settings range and commit rules");
  uint32_t base = channel_base(14);

  // Out of range fields are refused whole
  CHECK(!model.write(base + kSetReplica, replica_word(1, 0, 0, 0, 25)));
  CHECK(!model.write(base + kSetReplica, replica_word(1, 0, 0, 11, 25)));
  CHECK(!model.write(base + kSetReplica, replica_word(1, 0, 0, 4, 0)));
  CHECK(!model.write(base + kSetReplica, replica_word(1, 0, 0, 4, 2049)));
  CHECK(!model.write(base + kSetTaps, taps_word(-97, 0, 0, 0)));
  CHECK(!model.write(base + kSetTaps, taps_word(0, 0, 0, 97)));
  CHECK(!model.write(base + kSetTaps6, taps_word(0, -128, 0, 0)));
  CHECK_EQ(read_reg(model, base + kSetReplica), 0x1940);
  CHECK_EQ(read_reg(model, base + kSetTaps), 0);

  // Limits are accepted
  write_reg(model, base + kSetReplica, replica_word(3, 1, 1, 10, 2048) | 0xFFF00000);
  CHECK_EQ(read_reg(model, base + kSetReplica), replica_word(3, 1, 1, 10, 2048));
  write_reg(model, base + kSetReplica, replica_word(2, 0, 1, 1, 1));
  CHECK_EQ(read_reg(model, base + kSetReplica), replica_word(2, 0, 1, 1, 1));
  write_reg(model, base + kSetTaps, taps_word(-96, -1, 1, 96));
  CHECK_EQ(read_reg(model, base + kSetTaps), taps_word(-96, -1, 1, 96));
  write_reg(model, base + kSetTaps6, 0xFFFF0000 | taps_word(-96, 96, 0, 0));
  CHECK_EQ(read_reg(model, base + kSetTaps6), taps_word(-96, 96, 0, 0));
  write_reg(model, base + kSetMaskHi, 0xFFFFFFFF);
  CHECK_EQ(read_reg(model, base + kSetMaskHi), 1);
  write_reg(model, base + kSetTlp, 0xFFFFFFFF);
  CHECK_EQ(read_reg(model, base + kSetTlp), 0x1FF);
  CHECK_EQ(read_reg(model, base + kActReplica), 0x1940);

  // Writing 0 to SET_COMMIT does nothing
  write_reg(model, base + kSetCommit, 0);
  CHECK_EQ(read_reg(model, base + kSetCommit), 0);

  // Outstanding commit locks every setting register
  write_reg(model, base + kSetCommit, 1);
  CHECK_EQ(read_reg(model, base + kSetCommit), 1);
  for (uint32_t offset = kSetReplica; offset <= kSetCommit; offset += 4)
    CHECK(!model.write(base + offset, 0x10));
  CHECK_EQ(read_reg(model, base + kSetTaps), taps_word(-96, -1, 1, 96));
  CHECK(model.write(base + kCmdApply, 5));

  // IRQ_STATUS is W1C and irq follows the enable
  model.raise_irq(kIrqSampleGap | kIrqFifoOverflow | kIrqDumpOverrun);
  write_reg(model, kIrqEnableReg, 0);
  CHECK(!model.irq());
  write_reg(model, kIrqEnableReg, kIrqFifoOverflow);
  CHECK(model.irq());
  write_reg(model, kIrqStatusReg, kIrqFifoOverflow | kIrqSampleGap);
  CHECK_EQ(read_reg(model, kIrqStatusReg), kIrqDumpOverrun);
  CHECK(!model.irq());

  // Core reset keeps code memory only
  model.reset_core();
  CHECK_EQ(read_reg(model, base + kSetCommit), 0);
  CHECK_EQ(read_reg(model, base + kSetTaps), 0);
  CHECK_EQ(read_reg(model, 0x200), 16);
  CHECK_EQ(read_reg(model, kIrqStatusReg), 0);
  CHECK_EQ(read_reg(model, code_base(37) + 0xEFC), 0xA5A50EFC);
}

// Host command lead check

void test_command_lead() {
  section("command lead check and refusals");
  Model model;
  uint32_t base = channel_base(21);

  // Before the first strobe the last processed index is taken as -1
  write_reg(model, base + kCmdApply, 62);
  CHECK(!model.write(base + kCmdIssue, 2));
  write_reg(model, base + kCmdApply, 63);
  CHECK(model.write(base + kCmdIssue, 2));
  CHECK_EQ(read_reg(model, base + kCmdIssue), 1);
  CHECK_EQ(read_reg(model, base + kChStatus) & 4, 4);

  // A second command while one is pending
  write_reg(model, base + kCmdApply, 1000);
  CHECK(!model.write(base + kCmdIssue, 2));
  CHECK(!model.write(base + kCmdIssue, 3));

  // Executed on sample 63
  run_to(model, 63, 0, 0);
  CHECK_EQ(read_reg(model, base + kCmdIssue), 1);
  model.strobe(0, 0);
  CHECK_EQ(read_reg(model, base + kCmdIssue), 0);
  CHECK_EQ((read_reg(model, base + kChStatus) >> 24) & 15, 1);

  // Lead measured from the last processed sample, 1000
  run_to(model, 1001, 0, 0);
  write_reg(model, base + kCmdApply, 1000 + 63);
  CHECK(!model.write(base + kCmdIssue, 2));
  write_reg(model, base + kCmdApply, 1000);
  CHECK(!model.write(base + kCmdIssue, 2));
  write_reg(model, base + kCmdApply, 1000 + 0x80000000u);
  CHECK(!model.write(base + kCmdIssue, 2));
  write_reg(model, base + kCmdApply, 1000 + 0x7FFFFFFFu);
  CHECK(model.write(base + kCmdIssue, 3));
  CHECK(!model.write(base + kCmdIssue, 3));

  // Kind 0 is refused and the parameters stay
  Model fresh;
  write_reg(fresh, base + kCmdApply, 500);
  CHECK(!fresh.write(base + kCmdIssue, 0));
  CHECK(!fresh.write(base + kCmdIssue, 4));
  CHECK_EQ(read_reg(fresh, base + kCmdIssue), 0);
  CHECK_EQ(read_reg(fresh, base + kCmdApply), 500);
  CHECK(fresh.write(base + kCmdIssue, 1));
  CHECK_EQ(read_reg(fresh, base + kCmdApply), 500);
}

// Carrier table through single-sample dumps

void test_carrier_table() {
  section("carrier table, all sixteen phases");
  Model model;

  // Every channel sits on the last chip of a 4 ms code, so one sample
  // crosses the code epoch and the dump holds exactly one product
  Handoff h;
  h.apply = 100;
  h.code_frac = 0x10000000;
  h.code_freq = 0xFFFFFFFF;
  h.chip_in_ms = 1022;
  h.ms_in_code = 3;
  for (int k = 0; k < 16; ++k) {
    clear_code(model, 20 + k);
    h.carr_phase = uint32_t(k) << 28;
    CHECK(issue_handoff(model, 20 + k, h));
  }

  // Input 80, -48 requantizes to 5, -3
  run_to(model, 102, 80, -48);
  CHECK_EQ(model.last_i(), 5);
  CHECK_EQ(model.last_q(), -3);
  CHECK_EQ(model.dumps().size(), 16);

  for (int k = 0; k < 16 && !model.dumps().empty(); ++k) {
    DumpRecord dump = model.dumps().front();
    model.dumps().pop_front();
    double angle = 2 * M_PI * (k + 0.5) / 16;
    int c = int(std::lround(3 * std::cos(angle)));
    int s = int(std::lround(3 * std::sin(angle)));
    int32_t wi = 5 * c + -3 * s;
    int32_t wq = -3 * c - 5 * s;
    CHECK_EQ(dump.channel, 20 + k);
    CHECK_EQ(dump.sample, 101);
    for (int tap = 0; tap < kNumTaps; ++tap) check_acc(dump, tap, wi, wq);
  }
}

// Tap positions and replica signs on single samples

void test_tap_signs() {
  section("tap positions and replica signs");
  Model model;
  const int channels[3] = {0, 1, 12};

  // Codes: pilot chip 4091 and 1 are 1, data all 0
  for (int channel : channels) {
    clear_code(model, channel);
    set_code_bit(model, channel, 0x000, 4091);
    set_code_bit(model, channel, 0x000, 1);
    set_code_bit(model, channel, 0xE00, 0);
  }
  set_code_bit(model, 12, 0xE00, 24);

  // Settings of the three cases
  const uint32_t replica[3] = {replica_word(2, 1, 1, 4, 25), replica_word(3, 0, 0, 4, 25),
                               replica_word(1, 0, 0, 4, 25)};
  const uint32_t mask_lo[3] = {0x40000001, 0x40000001, 0};
  const uint32_t mask_hi[3] = {0, 1, 0};
  const bool wipe[3] = {true, false, true};
  for (int n = 0; n < 3; ++n) {
    uint32_t base = channel_base(channels[n]);
    write_reg(model, base + kSetReplica, replica[n]);
    write_reg(model, base + kSetMaskLo, mask_lo[n]);
    write_reg(model, base + kSetMaskHi, mask_hi[n]);
    write_reg(model, base + kSetTaps, taps_word(-96, -40, 30, 96));
    write_reg(model, base + kSetTaps6, taps_word(-7, 40, 0, 0));
    write_reg(model, base + kSetCommit, 1);

    Handoff h;
    h.apply = 200;
    h.carr_phase = 0xA0000000;
    h.code_frac = 0x9E000000;
    h.code_freq = 0xFFFFFFFF;
    h.chip_in_ms = 1022;
    h.ms_in_code = 3;
    h.overlay = 24;
    h.period = 100;
    h.wipe = wipe[n];
    CHECK(issue_handoff(model, channels[n], h));
  }

  // Input 48, -24 is 3, -1; with k = 10 (cos -2, sin -2) wi = -4, wq = 8
  run_to(model, 202, 48, -24);
  CHECK_EQ(model.dumps().size(), 3);
  if (model.dumps().size() != 3) return;

  // Prompt top bits 39, low bits 512: the taps land on
  //   VE chip 4090 mod 31, tap_frac[31:16] 7680, b11 0, v 1
  //   E  chip 4090 mod 31, 65024, b11 1, v 11
  //   P  chip 4091 mod 32, 40448, b11 1, v 7
  //   L  chip 0 mod 0 (epoch +1), 5632, b11 0, v 1
  //   VL chip 1 mod 1 (epoch +1), 7680, b11 0, v 1
  //   E6 chip 4091 mod 32, 33280, v 6
  //   L6 chip 0 mod 0 (epoch +1), 15872, v 2
  const int expected[3][kNumTaps] = {
      {1, -1, 1, 0, 1, 0, 0, 1, -1},
      {0, 0, 1, -1, 0, -1, 1, 1, -1},
      {1, 1, -1, 1, -1, 1, -1, -1, -1},
  };
  for (int n = 0; n < 3; ++n) {
    const DumpRecord &dump = model.dumps()[n];
    CHECK_EQ(dump.channel, channels[n]);
    CHECK_EQ(dump.sample, 201);
    CHECK_EQ(dump.period_count, 101);
    CHECK_EQ(dump.ms_in_code, 0);
    CHECK_EQ(dump.overlay_index, 0);
    CHECK_EQ(dump.code_freq, 0xFFFFFFFF);
    CHECK(dump.restart);
    CHECK_EQ(dump.cmd_seq, 1);
    CHECK_EQ(dump.dump_ms, 1);
    CHECK_EQ(dump.overlay_wipe, wipe[n]);
    CHECK(!dump.saturated);
    CHECK_EQ(dump.settings.pilot_sel, replica[n] & 3);
    CHECK_EQ(dump.settings.off_l6, 40);
    check_taps(dump, expected[n], -4, 8);
  }
  model.dumps().clear();
}

// Handoff with a closed-form dump

void test_closed_form() {
  section("handoff and closed-form dumps");
  Model model;
  const int channel = 3;
  const uint32_t base = channel_base(channel);

  // Pilot chips 0 to 99 and data chips 0 to 31 are 1; overlay bit 4 is 1
  clear_code(model, channel);
  for (int bit = 0; bit < 100; ++bit) set_code_bit(model, channel, 0x000, bit);
  write_reg(model, code_base(channel) + 0x800, 0xFFFFFFFF);
  write_reg(model, code_base(channel) + 0xE00, 0x10);

  write_reg(model, base + kSetTaps, taps_word(-96, -32, 32, 96));
  write_reg(model, base + kSetTaps6, taps_word(-16, 16, 0, 0));
  write_reg(model, base + kSetCommit, 1);

  Handoff h;
  h.apply = 1000;
  h.carr_phase = 0x30000000;
  h.code_freq = 0x55555556;
  h.overlay = 5;
  h.period = 7;
  h.wipe = true;
  CHECK(issue_handoff(model, channel, h));

  // Arming on sample a - 32 copies the committed set
  run_to(model, 968, 8, 24);
  CHECK_EQ(read_reg(model, base + kChStatus) & 7, 4);
  CHECK_EQ(read_reg(model, base + kSetCommit), 1);
  model.strobe(8, 24);
  CHECK_EQ(read_reg(model, base + kChStatus) & 7, 6);
  CHECK_EQ(read_reg(model, base + kSetCommit), 0);
  CHECK_EQ(read_reg(model, base + kActReplica + 0x0C), taps_word(-96, -32, 32, 96));
  run_to(model, 1001, 8, 24);
  CHECK_EQ(read_reg(model, base + kChStatus) & 0xFF, 0x21);

  // Three samples per chip with prompt fractions 0, 1/3 and 2/3 (top bits
  // 0, 21, 42), so one millisecond is 3,069 samples. With k = 3 (cos 1,
  // sin 3) and input (1, 2), wi = 7 and wq = -1. Over chips 0 to 1022 the
  // pilot sign sum is 823 and the data sign sum 959. Taps before chip 0
  // take overlay bit 4, which is 1, and flip:
  //   P  = S(c)                          823
  //   E  = S(c) - 2 S'(c-1)              823 - 2 * 821 = -819
  //   VE = S'(c-1) - 2 S'(c-2)           821 - 2 * 819 = -817
  //   L  = S(c+1) - 2 S(c)               825 - 1646 = -821
  //   VL = S(c+2) - 2 S(c+1)             827 - 1650 = -823
  //   E6 = 2 S(c) - S'(c-1)              1646 - 821 = 825
  //   P6 = -S(c)                         -823
  //   L6 = S(c)                          823
  //   DP = data sum                      959
  run_to(model, 1000 + 3070, 8, 24);
  CHECK_EQ(model.dumps().size(), 1);
  if (model.dumps().size() != 1) return;
  DumpRecord first = model.dumps().front();
  model.dumps().pop_front();
  const int sums[kNumTaps] = {-817, -819, 823, -821, -823, 825, -823, 823, 959};
  check_taps(first, sums, 7, -1);
  CHECK_EQ(first.channel, channel);
  CHECK_EQ(first.sample, 1000 + 3069);
  CHECK_EQ(first.period_count, 7);
  CHECK_EQ(first.ms_in_code, 1);
  CHECK_EQ(first.overlay_index, 5);
  CHECK_EQ(first.carr_freq, 0);
  CHECK_EQ(first.code_freq, 0x55555556);
  CHECK_EQ(first.dump_ms, 1);
  CHECK(first.overlay_wipe);
  CHECK(first.restart);
  CHECK(!first.saturated);
  CHECK_EQ(first.cmd_seq, 1);
  CHECK_EQ(first.settings.off_vl, 96);

  // Commit new weights inside the second integration
  write_reg(model, base + kSetWeights, 0x12345678);
  write_reg(model, base + kSetCommit, 1);
  CHECK_EQ(read_reg(model, base + kActWeights), 0);

  // Chips 1023 to 2045 are all +1
  run_to(model, 1000 + 2 * 3069 + 1, 8, 24);
  CHECK_EQ(model.dumps().size(), 1);
  if (model.dumps().size() != 1) return;
  DumpRecord second = model.dumps().front();
  model.dumps().pop_front();
  const int flat[kNumTaps] = {-1023, -1023, 1023, -1023, -1023, 1023, -1023, 1023, 1023};
  check_taps(second, flat, 7, -1);
  CHECK_EQ(second.sample, 1000 + 2 * 3069);
  CHECK_EQ(second.ms_in_code, 2);
  CHECK(!second.restart);
  CHECK_EQ(second.settings.rho, 0);
  CHECK_EQ(read_reg(model, base + kActWeights), 0x12345678);
  CHECK_EQ(read_reg(model, base + kSetCommit), 0);
}

// Accumulator saturation

void test_saturation() {
  section("accumulator saturation");
  Model model;
  const int channel = 39;
  clear_code(model, channel);
  set_code_bit(model, channel, 0x000, 4091);

  // Prompt in the second half of chip 4091, so b11 stays 1 until the carry
  // after N = ceil(2^31 / 1536) = 1,398,102 samples. Input (7, 7) at k = 0
  // gives wi = 28 and wq = 14, so P.i = 28 N clamps and P.q = 14 N does not.
  Handoff h;
  h.apply = 64;
  h.code_frac = 0x80000000;
  h.code_freq = 1536;
  h.chip_in_ms = 1022;
  h.ms_in_code = 3;
  CHECK(issue_handoff(model, channel, h));

  const uint64_t length = 1398102;
  run_to(model, 64 + length, 127, 127);
  CHECK_EQ(model.dumps().size(), 0);
  CHECK(model.slot(channel).saturated);
  model.strobe(127, 127);
  CHECK_EQ(model.dumps().size(), 1);
  if (model.dumps().size() != 1) return;
  const DumpRecord &dump = model.dumps().front();
  CHECK_EQ(dump.sample, 64 + length);
  CHECK(dump.saturated);
  check_acc(dump, 2, 33554431, 14 * int32_t(length));
  check_acc(dump, 0, 33554431, 14 * int32_t(length));
  check_acc(dump, 8, -33554432, -14 * int32_t(length));
  CHECK(!model.slot(channel).saturated);
}

// Loop updates

void test_updates() {
  section("loop updates, cmd_seq discard, late and overrun");
  Model model;
  const int channel = 5;
  const uint32_t base = channel_base(channel);
  clear_code(model, channel);

  // Prompt on chip 5 moving 1/16 chip per sample
  Handoff h;
  h.apply = 100;
  h.carr_freq = 0x01000000;
  h.code_freq = 0x10000000;
  h.chip_in_ms = 5;
  h.dump_ms = 1;
  CHECK(issue_handoff(model, channel, h));
  run_to(model, 101, 0, 0);
  CHECK_EQ(read_reg(model, base + kChStatus), 0x01000021);

  // Update from before the handoff is discarded whole
  UpdateRecord stale;
  stale.channel = channel;
  stale.apply = 150;
  stale.cmd_seq = 0;
  stale.carr_freq = 0x7777;
  stale.state = 4;
  model.update(stale);
  CHECK_EQ(read_reg(model, base + kChStatus) & 8, 8);
  run_to(model, 151, 0, 0);
  CHECK_EQ(read_reg(model, base + kChStatus) & 8, 0);
  CHECK_EQ(read_reg(model, base + kChFlags), kFlagUpdateDiscard);
  CHECK_EQ(read_reg(model, base + kChCarrFreq), 0x01000000);
  CHECK_EQ((read_reg(model, base + kChStatus) >> 4) & 15, 2);
  write_reg(model, base + kChFlags, kFlagUpdateDiscard);
  CHECK_EQ(read_reg(model, base + kChFlags), 0);

  // Matching update on sample 180: before it the prompt is on chip 10 with
  // fraction 0, the step of -3/64 takes it to chip 9 at 61/64, and the new
  // rate of 2/64 leaves it at 63/64. The carrier has 80 samples of the old
  // word, then the step and one sample of the new word.
  UpdateRecord good;
  good.channel = channel;
  good.apply = 180;
  good.cmd_seq = 1;
  good.carr_freq = -0x00100000;
  good.code_freq = 0x08000000;
  good.code_step = -3;
  good.carr_step = -0x51000000;
  good.dump_ms = 2;
  good.overlay_wipe = true;
  good.state = 4;
  good.lock = 3;
  good.cn0 = 45;
  model.update(good);
  run_to(model, 180, 0, 0);
  CHECK_EQ(read_reg(model, base + kChCarrFreq), 0x01000000);
  model.strobe(0, 0);
  CHECK_EQ(read_reg(model, base + kChCarrFreq), 0xFFF00000);
  CHECK_EQ(read_reg(model, base + kChCodeFreq), 0x08000000);
  CHECK_EQ(read_reg(model, base + kChStatus), 0x012D0341);
  CHECK_EQ(read_reg(model, base + kChFlags), 0);
  const SlotState &s = model.slot(channel);
  CHECK_EQ(s.chip, 9);
  CHECK_EQ(s.chip_in_ms, 9);
  CHECK_EQ(s.mod33, 9);
  CHECK_EQ(s.code_frac, 0xFC000000);
  CHECK_EQ(s.carr_phase, 0x50000000u - 0x51000000u - 0x00100000u);
  CHECK_EQ(s.carr_cycles, 0xFFFFFFFF);
  CHECK(s.next_valid);
  CHECK_EQ(s.next_dump_ms, 2);
  CHECK(s.next_wipe);

  // Late update is applied on the next sample
  UpdateRecord late = good;
  late.apply = uint32_t(model.next_sample() - 1);
  late.carr_freq = 0x00200000;
  late.code_step = 0;
  late.carr_step = 0;
  model.update(late);
  CHECK_EQ(read_reg(model, base + kChFlags), 0);
  model.strobe(0, 0);
  CHECK_EQ(read_reg(model, base + kChCarrFreq), 0x00200000);
  CHECK_EQ(read_reg(model, base + kChFlags), kFlagLateUpdate);
  CHECK_EQ(model.irq_status(), kIrqLateUpdate);

  // A second update before the apply sample replaces the first
  UpdateRecord first = good;
  first.apply = uint32_t(model.next_sample() + 5);
  first.code_step = 0;
  first.carr_step = 0;
  first.carr_freq = 0x1111;
  UpdateRecord replacement = first;
  replacement.carr_freq = 0x2222;
  model.update(first);
  model.update(replacement);
  CHECK_EQ(read_reg(model, base + kChFlags), kFlagLateUpdate | kFlagUpdateOverrun);
  CHECK_EQ(model.irq_status(), kIrqLateUpdate | kIrqUpdateOverrun);
  run_to(model, first.apply + 1, 0, 0);
  CHECK_EQ(read_reg(model, base + kChCarrFreq), 0x2222);
  write_reg(model, base + kChFlags, 0xF);
  write_reg(model, kIrqStatusReg, 0xFFFFFFFF);

  section("update and host command on one sample");
  const uint32_t q = uint32_t(model.next_sample() + 100);
  write_reg(model, base + kCmdApply, q);
  write_reg(model, base + kCmdCarrFreq, 0x00030000);
  write_reg(model, base + kCmdCodeFreq, 0x08000000);
  write_reg(model, base + kCmdCarrPhase, 0x00000100);
  write_reg(model, base + kCmdCodeStep, 0);
  write_reg(model, base + kCmdDump, 0);
  CHECK(model.write(base + kCmdIssue, 2));
  UpdateRecord shared = good;
  shared.apply = q;
  shared.carr_freq = 0x00050000;
  shared.code_step = 0;
  shared.carr_step = 0x00001000;
  model.update(shared);
  run_to(model, q, 0, 0);
  const uint64_t before = (uint64_t(s.carr_cycles) << 32) | s.carr_phase;
  model.strobe(0, 0);
  const uint64_t after = (uint64_t(s.carr_cycles) << 32) | s.carr_phase;
  CHECK_EQ(after - before, 0x00001000 + 0x00000100 + 0x00030000);
  CHECK_EQ(read_reg(model, base + kChCarrFreq), 0x00030000);
  CHECK_EQ(s.cmd_seq, 2);
  CHECK(s.restart);
  CHECK_EQ(read_reg(model, base + kChFlags), 0);

  // The next update still carries the old cmd_seq and is dropped
  UpdateRecord old = good;
  old.apply = uint32_t(model.next_sample() + 3);
  model.update(old);
  run_to(model, old.apply + 1, 0, 0);
  CHECK_EQ(read_reg(model, base + kChFlags), kFlagUpdateDiscard);
  CHECK_EQ(read_reg(model, base + kChCarrFreq), 0x00030000);

  section("stop command");
  run_to(model, model.next_sample() + 100, 0, 0);
  UpdateRecord pending = good;
  pending.cmd_seq = 2;
  pending.apply = uint32_t(model.next_sample() + 200);
  model.update(pending);
  write_reg(model, base + kCmdApply, uint32_t(model.next_sample() + 64));
  CHECK(model.write(base + kCmdIssue, 3));
  model.dumps().clear();
  run_to(model, model.next_sample() + 65, 0, 0);
  CHECK_EQ(read_reg(model, base + kChStatus), 0x03000000);
  CHECK(!s.dump_due);
  run_to(model, model.next_sample() + 5000, 0, 0);
  CHECK_EQ(model.dumps().size(), 0);
}

// Code phase steps across the code epoch

void test_phase_steps() {
  section("phase steps and measurement latch");
  Model model;
  const int channel = 7;
  const uint32_t base = channel_base(channel);

  // Prompt held on chip 0 at 10/64
  Handoff h;
  h.apply = 100;
  h.carr_phase = 0x40000000;
  h.code_frac = 0x28000000;
  h.period = 50;
  CHECK(issue_handoff(model, channel, h));
  run_to(model, 101, 0, 0);

  // Step back 20/64 of a chip and half a cycle of carrier
  write_reg(model, base + kCmdApply, 300);
  write_reg(model, base + kCmdCarrFreq, 0);
  write_reg(model, base + kCmdCodeFreq, 0);
  write_reg(model, base + kCmdCarrPhase, 0x80000000);
  write_reg(model, base + kCmdCodeStep, 0xEC);
  write_reg(model, base + kCmdDump, 5 | (1 << 8) | (1 << 9));
  CHECK(model.write(base + kCmdIssue, 2));

  // Epoch on the sample after the step
  write_reg(model, kEpochNextLoReg, 301);
  write_reg(model, kEpochNextHiReg, 0);
  write_reg(model, kEpochPeriodReg, 0);
  write_reg(model, kEpochCtrlReg, 1);
  run_to(model, 302, 0, 0);
  CHECK_EQ(read_reg(model, kEpochCtrlReg), 0);
  CHECK_EQ(read_reg(model, kEpochNextLoReg), 301);
  CHECK_EQ(read_reg(model, kMeasStatusReg), 1);
  CHECK_EQ(read_reg(model, kMeasSampleLoReg), 301);
  CHECK_EQ(read_reg(model, kMeasSampleHiReg), 0);
  CHECK_EQ(read_reg(model, base + kMeasPeriod), 49);
  CHECK_EQ(read_reg(model, base + kMeasChip), 4091);
  CHECK_EQ(read_reg(model, base + kMeasCodeFrac), 0xD8000000);
  CHECK_EQ(read_reg(model, base + kMeasCycles), 0xFFFFFFFF);
  CHECK_EQ(read_reg(model, base + kMeasCarrFrac), 0xC0000000);
  CHECK_EQ(read_reg(model, base + kMeasState), 0x21);
  CHECK_EQ(read_reg(model, channel_base(8) + kMeasState), 0);

  const SlotState &s = model.slot(channel);
  CHECK_EQ(s.chip_in_ms, 1022);
  CHECK_EQ(s.ms_in_code, 3);
  CHECK_EQ(s.mod33, 32);
  CHECK_EQ(s.overlay_index, 24);
  CHECK_EQ(s.ms_count, 0);
  CHECK(!s.dump_due);
  CHECK(s.next_valid);
  CHECK_EQ(s.next_dump_ms, 5);
  CHECK_EQ(s.cmd_seq, 2);

  // Step forward 127/64: 54 + 127 = 181, two chips across the epoch
  write_reg(model, base + kCmdApply, 400);
  write_reg(model, base + kCmdCarrPhase, 0);
  write_reg(model, base + kCmdCodeStep, 127);
  write_reg(model, base + kCmdDump, 0);
  CHECK(model.write(base + kCmdIssue, 2));
  run_to(model, 401, 0, 0);
  CHECK_EQ(s.chip, 1);
  CHECK_EQ(s.chip_in_ms, 1);
  CHECK_EQ(s.ms_in_code, 0);
  CHECK_EQ(s.mod33, 1);
  CHECK_EQ(s.period_count, 50);
  CHECK_EQ(s.overlay_index, 0);
  CHECK_EQ(s.code_frac, 0xD4000000);
  CHECK_EQ(model.dumps().size(), 0);
}

// Code steps across a millisecond boundary

void issue_nco(Model &model, int channel, uint32_t apply, uint32_t code_freq, int8_t step) {
  const uint32_t base = channel_base(channel);
  write_reg(model, base + kCmdApply, apply);
  write_reg(model, base + kCmdCarrFreq, 0x00020000);
  write_reg(model, base + kCmdCodeFreq, code_freq);
  write_reg(model, base + kCmdCarrPhase, 0);
  write_reg(model, base + kCmdCodeStep, uint8_t(step));
  write_reg(model, base + kCmdDump, 0);
  CHECK(model.write(base + kCmdIssue, 2));
}

void test_step_boundaries() {
  section("step boundaries, rewound and the step dump");
  Model model;
  const int channel = 12;
  const uint32_t base = channel_base(channel);
  clear_code(model, channel);

  // Prompt held at chip 1021 of the last millisecond, at 32/64
  Handoff h;
  h.apply = 100;
  h.code_freq = 0;
  h.code_frac = 0x80000000;
  h.chip_in_ms = 1021;
  h.ms_in_code = 3;
  h.overlay = 24;
  h.period = 7;
  CHECK(issue_handoff(model, channel, h));
  run_to(model, 101, 20, -10);
  const SlotState &s = model.slot(channel);
  const int32_t wi = model.last_i() * 3 + model.last_q();

  // Forward step of 127/64 over the code epoch makes a step dump
  issue_nco(model, channel, 300, 0, 127);
  run_to(model, 300, 20, -10);
  CHECK_EQ(model.dumps().size(), 0u);
  run_to(model, 301, 20, -10);
  CHECK_EQ(model.dumps().size(), 1u);
  if (!model.dumps().empty()) {
    const DumpRecord &d = model.dumps().front();
    CHECK_EQ(d.sample, 300);
    CHECK_EQ(d.cmd_seq, 1);
    CHECK(d.restart);
    CHECK_EQ(d.period_count, 8);
    CHECK_EQ(d.ms_in_code, 0);
    CHECK_EQ(d.overlay_index, 0);
    CHECK_EQ(d.carr_freq, 0);
    CHECK_EQ(d.state, 2);
    CHECK_EQ(d.acc[8].i, -200 * wi);
  }
  model.dumps().clear();
  CHECK_EQ(s.chip_in_ms, 0);
  CHECK_EQ(s.cmd_seq, 2);
  CHECK(s.restart);
  CHECK(!s.rewound);
  CHECK_EQ(s.ms_count, 0);
  CHECK_EQ(s.acc[8].i, wi);

  // Its update carries the old cmd_seq and is discarded
  UpdateRecord stale;
  stale.channel = channel;
  stale.apply = 300 + kUpdateDelay;
  stale.cmd_seq = 1;
  stale.carr_freq = 0x5555;
  stale.dump_ms = 1;
  stale.state = 4;
  model.update(stale);
  run_to(model, 300 + kUpdateDelay + 1, 20, -10);
  CHECK_EQ(read_reg(model, base + kChFlags), kFlagUpdateDiscard);
  CHECK_EQ(read_reg(model, base + kChCarrFreq), 0x00020000);
  write_reg(model, base + kChFlags, kFlagUpdateDiscard);

  // Back over the boundary just counted sets rewound, and the way forward
  // again does not count it
  issue_nco(model, channel, 1000, 0, -128);
  run_to(model, 1001, 20, -10);
  CHECK(s.rewound);
  CHECK_EQ(s.chip_in_ms, 1021);
  CHECK_EQ(s.period_count, 7);
  issue_nco(model, channel, 1100, 0, 127);
  run_to(model, 1101, 20, -10);
  CHECK(!s.rewound);
  CHECK_EQ(s.chip_in_ms, 0);
  CHECK_EQ(s.ms_count, 0);
  CHECK_EQ(model.dumps().size(), 0u);

  // Twice back, then the first NCO crossing is not counted and the second is
  issue_nco(model, channel, 1200, 0, -128);
  run_to(model, 1201, 20, -10);
  CHECK(s.rewound);
  issue_nco(model, channel, 1300, 0x40000000, 0);
  run_to(model, 1301 + 16, 20, -10);
  CHECK(!s.rewound);
  CHECK_EQ(model.dumps().size(), 0u);
  run_to(model, 1301 + 4 * 1023 + 16, 20, -10);
  CHECK_EQ(model.dumps().size(), 1u);
  if (!model.dumps().empty()) CHECK_EQ(model.dumps().front().restart, 1);
  model.dumps().clear();

  // A step back on a dump sample does not dump the boundary twice
  const uint64_t dump = model.next_sample() + 4092 - 8;
  run_to(model, dump - 200, 20, -10);
  issue_nco(model, channel, uint32_t(model.next_sample() + 190), 0x40000000, 0);
  run_to(model, model.next_sample() + 191, 20, -10);
  model.dumps().clear();
  uint64_t next_dump = 0;
  while (model.dumps().empty()) model.strobe(20, -10);
  next_dump = model.dumps().front().sample;
  model.dumps().clear();
  issue_nco(model, channel, uint32_t(next_dump + 4092), 0x40000000, -128);
  run_to(model, next_dump + 4092, 20, -10);
  const bool on_dump_sample = s.dump_due;
  run_to(model, next_dump + 4093, 20, -10);
  CHECK(on_dump_sample);
  CHECK_EQ(model.dumps().size(), 1u);
  CHECK(s.rewound);
  model.dumps().clear();
  run_to(model, next_dump + 4092 + 40, 20, -10);
  CHECK(!s.rewound);
  CHECK_EQ(model.dumps().size(), 0u);
  run_to(model, next_dump + 2 * 4092 + 40, 20, -10);
  CHECK_EQ(model.dumps().size(), 1u);
  CHECK_EQ(model.dumps().front().sample, next_dump + 2 * 4092 + 8);
  model.dumps().clear();

  // A handoff clears rewound
  const uint64_t later = next_dump + 3 * 4092 + 8;
  issue_nco(model, channel, uint32_t(later), 0x40000000, -128);
  run_to(model, later + 1, 20, -10);
  CHECK(s.rewound);
  Handoff again = h;
  again.apply = uint32_t(model.next_sample() + 100);
  CHECK(issue_handoff(model, channel, again));
  run_to(model, again.apply + 1, 20, -10);
  CHECK(!s.rewound);
  model.dumps().clear();
}

// Coefficient banks held by the active set and by dumps in flight

class CoefStub : public LoopHook {
 public:
  bool decodes(uint32_t addr) const override { return addr >= 0x30000 && addr < 0x34000; }
  bool write(uint32_t addr, uint32_t) override { return (addr & 0xFF) <= 0x7C; }
  bool read(uint32_t addr, uint32_t &data) override {
    data = 0;
    return (addr & 0xFF) <= 0x7C;
  }
  void reset() override {}
  bool process(const DumpRecord &, UpdateRecord &, uint32_t &) override { return false; }
};

void test_coef_banks() {
  section("busy coefficient banks and COEF_STATUS");
  Model model;
  CoefStub stub;
  model.attach_loops(&stub);
  model.track_coef_results(true);
  const int channel = 27;
  const uint32_t base = channel_base(channel);
  const uint32_t coef = 0x30000 + 0x1000 * (channel / kNumSlots) + 0x100 * (channel % kNumSlots);
  clear_code(model, channel);

  // An idle slot uses no bank
  CHECK_EQ(read_reg(model, coef + 0x80), 0);
  write_reg(model, coef + 0x00, 1);
  write_reg(model, coef + 0x7C, 1);
  write_reg(model, coef + 0x80, 3);
  CHECK(!model.write(coef + 0x84, 0));

  // Bank 0 is busy from the handoff on, the reserved word included
  Handoff h;
  h.apply = 100;
  h.code_freq = 0x40000000;
  h.chip_in_ms = 1000;
  CHECK(issue_handoff(model, channel, h));
  run_to(model, 68, 0, 0);
  CHECK_EQ(read_reg(model, coef + 0x80), 0);
  run_to(model, 69, 0, 0);
  CHECK_EQ(read_reg(model, coef + 0x80), 1);
  run_to(model, 101, 0, 0);
  CHECK(!model.write(coef + 0x00, 1));
  CHECK(!model.write(coef + 0x3C, 1));
  write_reg(model, coef + 0x40, 1);
  CHECK_EQ(read_reg(model, coef + 0x00), 0);

  // Switch to bank 1 at the next dump; bank 0 stays busy for that dump
  write_reg(model, base + kSetTlp, 0x100);
  write_reg(model, base + kSetCommit, 1);
  while (model.dumps().empty()) model.strobe(0, 0);
  model.dumps().clear();
  CHECK_EQ(read_reg(model, base + kSetCommit), 0);
  CHECK_EQ(read_reg(model, coef + 0x80), 3);
  CHECK(!model.write(coef + 0x00, 1));
  CHECK(!model.write(coef + 0x40, 1));
  model.coef_result_left(channel);
  CHECK_EQ(read_reg(model, coef + 0x80), 2);
  write_reg(model, coef + 0x00, 1);

  // A stop frees the active bank once the last dump has left
  while (model.dumps().empty()) model.strobe(0, 0);
  model.dumps().clear();
  write_reg(model, base + kCmdApply, uint32_t(model.next_sample() + 64));
  CHECK(model.write(base + kCmdIssue, 3));
  run_to(model, model.next_sample() + 65, 0, 0);
  CHECK_EQ(read_reg(model, coef + 0x80), 2);
  model.coef_result_left(channel);
  CHECK_EQ(read_reg(model, coef + 0x80), 0);
  write_reg(model, coef + 0x40, 1);

  // Arming with a committed set makes its bank busy
  write_reg(model, base + kSetTlp, 0x000);
  write_reg(model, base + kSetCommit, 1);
  Handoff again = h;
  again.apply = uint32_t(model.next_sample() + 100);
  CHECK(issue_handoff(model, channel, again));
  run_to(model, again.apply - 32, 0, 0);
  CHECK_EQ(read_reg(model, coef + 0x80), 0);
  run_to(model, again.apply - 31, 0, 0);
  CHECK_EQ(read_reg(model, coef + 0x80), 1);
  CHECK(!model.write(coef + 0x00, 1));

  // Without tracking a result leaves with its dump
  Model plain;
  plain.attach_loops(&stub);
  clear_code(plain, channel);
  CHECK(issue_handoff(plain, channel, h));
  run_to(plain, 101, 0, 0);
  write_reg(plain, base + kSetTlp, 0x100);
  write_reg(plain, base + kSetCommit, 1);
  while (plain.dumps().empty()) plain.strobe(0, 0);
  CHECK_EQ(read_reg(plain, coef + 0x80), 2);
}

// Dump buffer of 40 records while the writes are held

void test_dump_buffer() {
  section("dump buffer of 40 records and its drops");
  Model model;
  RecModel &rec = model.rec();
  const uint32_t ring1 = 0x340;
  write_reg(model, ring1 + 0x08, 41);
  write_reg(model, ring1 + 0x18, 1);
  write_reg(model, 0x384, 0xFFFFFFFF);
  write_reg(model, 0x388, 0xFF);

  auto pass = [&](int channel, uint64_t sample) {
    DumpRecord d;
    d.channel = uint8_t(channel);
    d.sample = sample;
    rec.dump_record(d, 0, false);
    rec.dump_passed(channel, sample);
  };

  // The first record waits for its beats, 39 wait behind it, the 41st is lost
  rec.hold_writes(true);
  for (int channel = 0; channel < kNumChannels; ++channel) pass(channel, 1000);
  CHECK_EQ(rec.dump_buffer_fill(), 40);
  CHECK_EQ(rec.offered(1).size(), 1u);
  pass(3, 5092);
  CHECK_EQ(rec.dump_buffer_drops(), 1);
  CHECK_EQ(read_reg(model, 0x38C), 1);
  CHECK((model.irq_status() & kIrqRecordDrop) != 0);

  // On release ring 1 takes 20 records of two units and drops 20
  rec.hold_writes(false);
  CHECK_EQ(rec.offered(1).size(), 40u);
  CHECK_EQ(rec.ring(1).drops, 20);
  for (size_t n = 0; n < rec.offered(1).size(); ++n) {
    CHECK_EQ(rec.offered(1)[n].seq, n);
    CHECK_EQ(rec.offered(1)[n].dropped, n >= 20);
  }

  // A disabled ring drops every record at once, so the buffer never fills
  write_reg(model, 0x38C, 0);
  write_reg(model, ring1 + 0x18, 0);
  rec.hold_writes(true);
  for (int channel = 0; channel < kNumChannels; ++channel) pass(channel, 9000);
  pass(5, 14000);
  CHECK_EQ(rec.dump_buffer_fill(), 0);
  CHECK_EQ(rec.dump_buffer_drops(), 0);
  CHECK_EQ(rec.ring(1).drops, 61);
  rec.hold_writes(false);
}

// One waiting mark per input while the writes are held

void test_waiting_marks() {
  section("waiting marks while the writes are held");
  Model model;
  RecModel &rec = model.rec();
  write_reg(model, 0x308, 64);
  write_reg(model, 0x318, 1);
  write_reg(model, 0x140, 3);
  write_reg(model, 0x380, 2);
  for (uint64_t n = 0; n < 4; ++n) rec.strobe(n);

  // Input 1 blocks the writer, a pair waits, two pairs are lost
  rec.hold_writes(true);
  rec.mark(1, 10);
  for (uint64_t c : {20, 40, 60}) {
    rec.mark(0, c);
    rec.mark(1, c);
  }
  rec.publish_marks(200);
  CHECK_EQ(rec.offered(0).size(), 1u);
  CHECK_EQ(read_reg(model, 0x38C), 4u << 16);
  CHECK_EQ(rec.stamp(0).count, 3);
  CHECK_EQ(rec.stamp(1).count, 4);
  CHECK((model.irq_status() & kIrqRecordDrop) != 0);

  // On release the waiting pair follows in mark order
  rec.hold_writes(false);
  CHECK_EQ(rec.offered(0).size(), 3u);
  CHECK_EQ(rec.offered(0)[1].source, 0);
  CHECK_EQ(rec.offered(0)[2].source, 1);
  CHECK_EQ(rec.offered(0)[2].seq, 2);
}

// Measurement banks

void test_measurement_banks() {
  section("measurement banks, release and drops");
  Model model;
  uint32_t data = 0;

  // Nothing full yet
  CHECK(!model.read(channel_base(0) + kMeasPeriod, data));
  CHECK(!model.write(kMeasReleaseReg, 1));
  CHECK_EQ(read_reg(model, kMeasSampleLoReg), 0);

  write_reg(model, kIrqEnableReg, kIrqMeasReady);
  write_reg(model, kEpochPeriodReg, 100);
  write_reg(model, kEpochNextLoReg, 10);
  write_reg(model, kEpochCtrlReg, 1);

  // Epochs on 10 and 110 fill both banks, 210 is dropped
  run_to(model, 11, 0, 0);
  CHECK(model.last_epoch());
  CHECK_EQ(model.last_epoch_bank(), 0);
  CHECK(model.irq());
  run_to(model, 111, 0, 0);
  CHECK(model.last_epoch());
  CHECK_EQ(model.last_epoch_bank(), 1);
  run_to(model, 211, 0, 0);
  CHECK(!model.last_epoch());
  CHECK(model.last_epoch_dropped());
  CHECK_EQ(read_reg(model, kEpochDropsReg), 1);
  CHECK_EQ(model.irq_status(), kIrqMeasReady | kIrqEpochDrop);
  CHECK_EQ(read_reg(model, kMeasStatusReg), 3);
  CHECK_EQ(read_reg(model, kMeasSampleLoReg), 10);
  CHECK_EQ(read_reg(model, kEpochNextLoReg), 310);
  CHECK_EQ(read_reg(model, channel_base(0) + kMeasState), 0);

  // Release the oldest, then 310 fills bank 0
  write_reg(model, kMeasReleaseReg, 0);
  CHECK_EQ(read_reg(model, kMeasStatusReg), 6);
  CHECK_EQ(read_reg(model, kMeasSampleLoReg), 110);
  run_to(model, 311, 0, 0);
  CHECK_EQ(read_reg(model, kMeasStatusReg), 7);
  CHECK_EQ(model.meas_sample(0), 310);
  write_reg(model, kMeasReleaseReg, 0);
  CHECK_EQ(read_reg(model, kMeasStatusReg), 1);
  CHECK_EQ(read_reg(model, kMeasSampleLoReg), 310);
  write_reg(model, kMeasReleaseReg, 0);
  CHECK_EQ(read_reg(model, kMeasStatusReg), 4);
  CHECK(!model.write(kMeasReleaseReg, 0));
  CHECK(!model.read(channel_base(0) + kMeasChip, data));
  CHECK_EQ(data, 0);

  // Epoch above 2^32
  Model high;
  write_reg(high, kEpochNextLoReg, 5);
  write_reg(high, kEpochNextHiReg, 1);
  write_reg(high, kEpochCtrlReg, 1);
  run_to(high, 6, 0, 0);
  CHECK(!high.last_epoch());
  CHECK_EQ(read_reg(high, kMeasStatusReg), 0);

  // Sample counter capture
  CHECK_EQ(read_reg(high, 0x100), 6);
  CHECK_EQ(read_reg(high, 0x104), 0);
}

// Arming drops the pending update and dump

void test_arming() {
  section("handoff arming over a running channel");
  Model model;
  const int channel = 33;
  const uint32_t base = channel_base(channel);
  clear_code(model, channel);

  // Channel dumping every millisecond at 40 samples per chip
  Handoff h;
  h.apply = 64;
  h.code_freq = 0x06666666;
  CHECK(issue_handoff(model, channel, h));
  run_to(model, 64 + 40920 * 2 - 100, 0, 0);
  CHECK_EQ(model.dumps().size(), 1);
  model.dumps().clear();

  // Rehandoff that arms about 70 samples before the next dump
  const SlotState &s = model.slot(channel);
  UpdateRecord pending;
  pending.channel = channel;
  pending.cmd_seq = 1;
  pending.apply = uint32_t(model.next_sample() + 1000);
  model.update(pending);
  Handoff again = h;
  again.apply = uint32_t(model.next_sample() + 64);
  again.chip_in_ms = 100;
  CHECK(issue_handoff(model, channel, again));
  run_to(model, again.apply - 31, 0, 0);
  CHECK(s.arming);
  CHECK(!s.update_pending);
  CHECK(!s.dump_due);
  const uint32_t frozen = s.code_frac;
  run_to(model, again.apply, 0, 0);
  CHECK_EQ(s.code_frac, frozen);
  CHECK_EQ(read_reg(model, base + kChStatus) & 0x0F, 0x07);
  model.strobe(0, 0);
  CHECK_EQ(read_reg(model, base + kChStatus), 0x02000021);
  CHECK_EQ(s.chip, 100);
  CHECK_EQ(s.mod33, 1);
  CHECK_EQ(model.dumps().size(), 0);
}

// Rings, record formats, PPS and event marks

void test_record_path() {
  section("record rings, formats, PPS and event marks");
  Model model;
  RecModel &rec = model.rec();
  const uint32_t ring0 = 0x300;
  uint32_t data = 0;

  // Ring registers and their refusals
  CHECK(!model.write(ring0 + 0x08, 1));
  CHECK(!model.write(ring0 + 0x18, 1));
  write_reg(model, ring0 + 0x00, 0x12345678);
  CHECK_EQ(read_reg(model, ring0 + 0x00), 0x12345640);
  write_reg(model, ring0 + 0x04, 0x1AB);
  CHECK_EQ(read_reg(model, ring0 + 0x04), 0xAB);
  write_reg(model, ring0 + 0x08, 20);
  CHECK(!model.write(ring0 + 0x10, 20));
  write_reg(model, ring0 + 0x10, 19);
  write_reg(model, ring0 + 0x10, 0);
  write_reg(model, ring0 + 0x18, 1);
  CHECK(!model.write(ring0 + 0x08, 40));
  CHECK(!model.read(ring0 + 0x24, data));
  CHECK(!model.write(0x394, 0));

  // Two epochs with measurement records; the second does not fit 20 units
  write_reg(model, 0x380, 1);
  CHECK(!model.write(kMeasReleaseReg, 0));
  write_reg(model, kEpochPeriodReg, 100);
  write_reg(model, kEpochNextLoReg, 10);
  write_reg(model, kEpochCtrlReg, 1);
  run_to(model, 111, 0, 0);
  CHECK_EQ(rec.offered(0).size(), 2u);
  const RingRecord &first = rec.offered(0)[0];
  const RingRecord &second = rec.offered(0)[1];
  CHECK(!first.dropped);
  CHECK(second.dropped);
  CHECK_EQ(first.bytes.size(), 1024u);
  CHECK_EQ(first.bytes[0], 1);
  CHECK_EQ(first.bytes[1], 16);
  CHECK_EQ(first.bytes[2] | (first.bytes[3] << 8), 0);
  CHECK_EQ(second.bytes[2] | (second.bytes[3] << 8), 1);
  CHECK_EQ(first.bytes[4], 40);
  CHECK_EQ(first.bytes[8], 10);
  CHECK_EQ(second.bytes[8], 110);
  CHECK_EQ(rec.ring(0).drops, 1);
  CHECK((model.irq_status() & kIrqRecordDrop) != 0);
  CHECK_EQ(read_reg(model, kMeasStatusReg), 0);

  // WRITE moves when the record completes
  rec.record_done(0, true);
  CHECK_EQ(rec.ring(0).write, 16);
  CHECK_EQ(rec.fill(0), 16);

  // An error stops the ring until it is enabled again
  rec.ring_error(0);
  CHECK_EQ(read_reg(model, ring0 + 0x18), 0);
  CHECK_EQ(read_reg(model, ring0 + 0x1C), 1);
  write_reg(model, ring0 + 0x18, 1);
  CHECK_EQ(read_reg(model, ring0 + 0x1C), 0);

  // Channel entry layout
  MeasRecord latches[40] = {};
  latches[3].code_frac = 0x11223344;
  latches[3].period_count = 0x55667788;
  latches[3].carr_frac = 0x99AABBCC;
  latches[3].carr_cycles = 0xDDEEFF00;
  latches[3].chip = 0x3ABC;
  latches[3].cn0 = 45;
  latches[3].state = 4;
  latches[3].lock = 3;
  latches[3].active = true;
  const std::vector<uint8_t> meas = format_meas(0x0102030405060708ull, latches, 40);
  const size_t at = 16 + 24 * 3;
  CHECK_EQ(meas[8], 0x08);
  CHECK_EQ(meas[15], 0x01);
  CHECK_EQ(meas[at], 0x44);
  CHECK_EQ(meas[at + 3], 0x11);
  CHECK_EQ(meas[at + 4], 0x88);
  CHECK_EQ(meas[at + 8], 0xCC);
  CHECK_EQ(meas[at + 12], 0x00);
  CHECK_EQ(meas[at + 15], 0xDD);
  CHECK_EQ(meas[at + 16], 0xBC);
  CHECK_EQ(meas[at + 17], 0x3A);
  CHECK_EQ(meas[at + 18], 45);
  CHECK_EQ(meas[at + 19], 0xB4);

  // Dump record layout
  DumpRecord dump;
  dump.channel = 27;
  dump.sample = 0x123456789ull;
  dump.period_count = 0xCAFEF00D;
  dump.ms_in_code = 9;
  dump.overlay_index = 0x5A5;
  dump.carr_freq = -2;
  dump.code_freq = 0x80000001;
  dump.settings.pilot_sel = 3;
  dump.settings.b6_invert = true;
  dump.settings.code_ms = 10;
  dump.settings.tlp_mode = 0x95;
  dump.settings.coef_bank = true;
  dump.settings.rho = -3;
  dump.settings.beta = 0x4000;
  dump.dump_ms = 20;
  dump.overlay_wipe = true;
  dump.restart = true;
  dump.cmd_seq = 6;
  dump.acc[8].i = -1;
  dump.acc[8].q = 0x1234567;
  const std::vector<uint8_t> bytes = format_dump(dump, 5, true);
  CHECK_EQ(bytes.size(), 128u);
  CHECK_EQ(bytes[0], 2);
  CHECK_EQ(bytes[1], 2);
  CHECK_EQ(bytes[4], 27);
  CHECK_EQ(bytes[5], 0xB4);
  CHECK_EQ(bytes[6], 0x96);
  CHECK_EQ(bytes[7], 0x15);
  CHECK_EQ(bytes[8], 0x89);
  CHECK_EQ(bytes[12], 0x01);
  CHECK_EQ(bytes[16], 0x0D);
  CHECK_EQ(bytes[20], 0xA5);
  CHECK_EQ(bytes[21], 0x05);
  CHECK_EQ(bytes[24], 0xFE);
  CHECK_EQ(bytes[27], 0xFF);
  CHECK_EQ(bytes[31], 0x80);
  CHECK_EQ(bytes[32], 0xAB);
  CHECK_EQ(bytes[33], 0x95);
  CHECK_EQ(bytes[34], 1);
  CHECK_EQ(bytes[36], 0xFD);
  CHECK_EQ(bytes[37], 0xFF);
  CHECK_EQ(bytes[39], 0x40);
  CHECK_EQ(bytes[104], 0xFF);
  CHECK_EQ(bytes[107], 0xFF);
  CHECK_EQ(bytes[108], 0x67);
  CHECK_EQ(bytes[111], 0x01);
  CHECK_EQ(bytes[112], 0);

  // Marks are held L cycles and stamped against the strobes
  Model marks;
  RecModel &timebase = marks.rec();
  timebase.mark(0, 5);
  timebase.publish_marks(1000);
  CHECK_EQ(read_reg(marks, 0x14C), 0);
  write_reg(marks, 0x140, 3);
  timebase.mark(0, 3);
  timebase.publish_marks(3 + kPortLatency);
  CHECK(timebase.marks_held());
  timebase.publish_marks(3 + kPortLatency + 1);
  CHECK(!timebase.marks_held());
  CHECK_EQ(read_reg(marks, 0x144), 0);
  CHECK_EQ(read_reg(marks, 0x14C), 15u | (1u << 16));

  // Strobes 0 to 4 one interval apart from cycle 100, then a gap
  for (uint64_t n = 0; n < 5; ++n) {
    timebase.time_strobe(100 + 10 * n);
    timebase.strobe(n);
  }
  timebase.mark(1, 40);
  timebase.mark(0, 60);
  timebase.mark(1, 98);
  timebase.publish_marks(200);
  CHECK_EQ(timebase.marks().size(), 4u);
  CHECK_EQ(timebase.marks()[1].stamp.sample, 0);
  CHECK_EQ(timebase.marks()[1].stamp.cycle, 15);
  CHECK(!timebase.marks()[1].stamp.valid);
  CHECK_EQ(timebase.marks()[2].stamp.sample, 1);
  CHECK_EQ(timebase.marks()[2].stamp.cycle, 1);
  CHECK(timebase.marks()[2].stamp.valid);
  CHECK_EQ(timebase.marks()[3].stamp.sample, 4);
  CHECK_EQ(timebase.marks()[3].stamp.cycle, 9);
  CHECK(timebase.marks()[3].stamp.valid);
  CHECK_EQ(read_reg(marks, 0x150), 4);
  CHECK_EQ(read_reg(marks, 0x158), 9u | 16u | (2u << 16));
  timebase.mark(1, 100);
  timebase.publish_marks(300);
  CHECK_EQ(read_reg(marks, 0x150), 4);
  CHECK_EQ(read_reg(marks, 0x158), 11u | (3u << 16));
  CHECK_EQ(marks.irq_status() & kIrqEventMark, kIrqEventMark);
  CHECK(timebase.offered(0).empty());

  // The event record carries the valid bit
  EventStamp stamp;
  stamp.sample = 9;
  stamp.cycle = 3;
  stamp.count = 2;
  stamp.valid = true;
  CHECK_EQ(format_event(1, stamp)[5], 0x13);

  // A pulse starts D strobes ahead and clears a single enable
  Model pps;
  RecModel &pacer = pps.rec();
  write_reg(pps, 0x130, 10);
  write_reg(pps, 0x13C, 0);
  write_reg(pps, 0x12C, 0x31);
  for (uint64_t n = 0; n <= 12; ++n) {
    pacer.time_strobe(500 + 10 * n);
    pacer.strobe(n);
  }
  CHECK_EQ(pacer.pulses().size(), 1u);
  CHECK_EQ(pacer.pulses().front().sample, 10);
  CHECK_EQ(pacer.pulses().front().start, 540);
  CHECK_EQ(pacer.pulses().front().rise(), 540 + 1 + 9 + 3);
  CHECK_EQ(pacer.pulses().front().width, 1);
  CHECK_EQ(read_reg(pps, 0x12C), 0x30);
  CHECK_EQ(read_reg(pps, 0x15C), 0);

  // A gap between the start and the pulse's sample flags it invalid
  write_reg(pps, 0x130, 20);
  write_reg(pps, 0x12C, 1);
  for (uint64_t n = 13; n <= 22; ++n) {
    pacer.time_strobe(500 + 10 * n + (n >= 17 ? 35 : 0));
    pacer.strobe(n);
  }
  CHECK_EQ(pacer.pulses().size(), 2u);
  CHECK_EQ(read_reg(pps, 0x15C), 1);
  CHECK_EQ(read_reg(pps, 0x160), 20);
  CHECK_EQ(read_reg(pps, 0x164), 0);
  write_reg(pps, 0x15C, 1);
  CHECK_EQ(read_reg(pps, 0x15C), 0);

  // A PPS_NEXT inside the lead is skipped and advances
  write_reg(pps, 0x130, 25);
  write_reg(pps, 0x138, 100);
  write_reg(pps, 0x12C, 1);
  pacer.time_strobe(1000);
  pacer.strobe(23);
  CHECK_EQ(pacer.pulses().size(), 2u);
  CHECK_EQ(read_reg(pps, 0x15C), 2);
  CHECK_EQ(read_reg(pps, 0x130), 125);
  CHECK_EQ(read_reg(pps, 0x12C), 1);
}

// Speed with every slot active

void test_speed() {
  section("model speed, 40 active slots");
  Model model;
  std::mt19937 random(1);

  for (int channel = 0; channel < kNumChannels; ++channel) {
    uint32_t base = channel_base(channel);
    for (int k = 0; k < 320; ++k) {
      write_reg(model, code_base(channel) + 4 * k, random());
      write_reg(model, code_base(channel) + 0x800 + 4 * k, random());
    }
    for (int k = 0; k < 64; ++k) write_reg(model, code_base(channel) + 0xE00 + 4 * k, random());
    bool l1c = channel & 1;
    write_reg(model, base + kSetReplica,
              replica_word(channel & 3, l1c, 0, l1c ? 10 : 4, l1c ? 1800 : 25));
    write_reg(model, base + kSetMaskLo, 0x40080041);
    write_reg(model, base + kSetTaps, taps_word(-48, -8, 8, 48));
    write_reg(model, base + kSetTaps6, taps_word(-4, 4, 0, 0));
    write_reg(model, base + kSetCommit, 1);

    Handoff h;
    h.apply = 100;
    h.carr_freq = random();
    h.code_freq = 0x06666666 + (random() & 0xFFF);
    h.code_frac = random();
    h.chip_in_ms = random() % 1023;
    h.wipe = true;
    CHECK(issue_handoff(model, channel, h));
  }
  run_to(model, 101, 0, 0);

  std::vector<int8_t> samples(1 << 16);
  for (auto &value : samples) value = int8_t(random());

  const uint64_t count = 400000;
  size_t dumps = 0;
  auto start = std::chrono::steady_clock::now();
  for (uint64_t n = 0; n < count; ++n) {
    model.strobe(samples[n & 0xFFFF], samples[(n * 7 + 3) & 0xFFFF]);
    dumps += model.dumps().size();
    model.dumps().clear();
  }
  double seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
  CHECK(dumps > 300);
  std::printf("  %" PRIu64 " samples, %zu dumps, %.2f s, %.0f samples/s\n", count, dumps,
              seconds, count / seconds);
}

}  // namespace

int main() {
  test_requantizer();
  test_registers();
  test_command_lead();
  test_carrier_table();
  test_tap_signs();
  test_closed_form();
  test_saturation();
  test_updates();
  test_phase_steps();
  test_step_boundaries();
  test_coef_banks();
  test_dump_buffer();
  test_waiting_marks();
  test_measurement_banks();
  test_arming();
  test_record_path();
  test_speed();

  std::printf("%d checks, %d failures\n", checks, failures);
  if (failures != 0) {
    std::printf("model self-test FAILED\n");
    std::printf("%d passed, %d failed\n", checks - failures, failures);
    return 1;
  }
  std::printf("model self-test passed\n");
  std::printf("%d passed, 0 failed\n", checks);
  return 0;
}
