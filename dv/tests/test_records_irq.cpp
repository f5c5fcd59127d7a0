// Record interrupt with no record traffic

#include <cstdint>

#include "regmap.h"
#include "test_util.h"
#include "tests.h"

namespace tb {

namespace {

// Compare RECORD_DROP and the irq pin with the model
void expect_no_drop(Harness &h, const char *when) {
  h.sync_model();
  const bool expected = (h.model().irq_status() & reg::kIrqRecordDrop) != 0;
  const bool seen = (h.read(reg::kIrqStatus) & reg::kIrqRecordDrop) != 0;
  h.info("%s: RECORD_DROP %s, model %s", when, seen ? "set" : "clear", expected ? "set" : "clear");
  h.check(seen == expected, "%s: RECORD_DROP %s, model %s", when, seen ? "set" : "clear",
          expected ? "set" : "clear");
  h.check(h.irq() == h.model().irq(), "%s: irq %d, model %d", when, h.irq(), h.model().irq());
}

}  // namespace

// No ring is enabled, so nothing can be dropped
void test_records_irq_quiet(Harness &h) {
  h.write(reg::kIrqEnable, reg::kIrqRecordDrop);
  h.run_cycles(200);
  expect_no_drop(h, "after the power-on reset");

  // Repeat after a core reset
  h.set_core_reset(true);
  h.run_cycles(50);
  h.set_core_reset(false);
  h.run_until([&] { return h.strobe_seen(); }, 2000, "strobes after the core reset");
  h.write(reg::kIrqEnable, reg::kIrqRecordDrop);
  h.run_cycles(200);
  expect_no_drop(h, "after a core reset");
}

}  // namespace tb
