// ADC resets and the overflow flag

#include <cstdint>

#include "regmap.h"
#include "test_util.h"
#include "tests.h"

namespace tb {

namespace {

constexpr int kRounds = 24;
constexpr int kFastRatio = 9;
constexpr int kNominalRatio = 10;
constexpr uint64_t kBurstAdcCycles = 400;

// Hold the ADC reset for a number of ADC edges, then release it at a random core phase
void pulse_adc_reset(Harness &h, uint64_t hold) {
  h.set_adc_reset(true);
  const uint64_t edges = h.adc_cycles();
  h.run_until([&] { return h.adc_cycles() >= edges + hold; }, 4000, "ADC cycles in reset");
  h.run_cycles(h.rng()() % 10);
  h.set_adc_reset(false);
}

// Fill the FIFO past full until it has dropped an odd number of samples
void overflow_once(Harness &h) {
  h.set_adc_ratio(kFastRatio);
  const uint64_t edges = h.adc_cycles();
  h.run_until([&] { return h.adc_cycles() >= edges + kBurstAdcCycles; }, 40000, "ADC cycles at 9:1");
  h.set_adc_ratio(kNominalRatio);
  h.run_samples(200);
  h.sync_model();
  h.model().raise_irq(cg::kIrqFifoOverflow);
}

}  // namespace

void test_fe_adc_reset_overflow(Harness &h) {
  h.write(reg::kIrqStatus, 0x7FFFF);
  h.write(reg::kIrqEnable, reg::kIrqFifoOverflow);

  int false_flags = 0;
  for (int round = 0; round < kRounds; ++round) {
    // Leave the overflow toggle high in every second round
    if (round % 2 == 1) {
      overflow_once(h);
      const uint32_t status = h.read(reg::kIrqStatus);
      h.check((status & reg::kIrqFifoOverflow) != 0, "round %d: no FIFO_OVERFLOW from the burst", round);
      h.write(reg::kIrqStatus, reg::kIrqFifoOverflow | reg::kIrqSampleGap);
    }

    // Reset the ADC domain alone for 1 to 24 ADC cycles
    h.run_cycles(h.rng()() % 97);
    const uint64_t hold = 1 + h.rng()() % 24;
    const uint64_t before = h.sample();
    pulse_adc_reset(h, hold);
    h.run_samples(300);

    const uint32_t status = h.read(reg::kIrqStatus);
    const bool flagged = (status & reg::kIrqFifoOverflow) != 0;
    if (flagged) ++false_flags;
    h.info("round %d: ADC reset for %llu ADC cycles after sample %llu, IRQ_STATUS 0x%05x", round,
           static_cast<unsigned long long>(hold), static_cast<unsigned long long>(before), status);
    h.check(!flagged, "round %d: FIFO_OVERFLOW raised by an ADC reset", round);
    h.check((status & reg::kIrqSampleGap) != 0, "round %d: SAMPLE_GAP not raised by the ADC reset", round);
    h.write(reg::kIrqStatus, status);
  }
  h.info("%d of %d ADC resets raised FIFO_OVERFLOW", false_flags, kRounds);
}

}  // namespace tb
