# Repair after clock-tree synthesis

# Repair with a larger buffer allowance
# In a unit whose die is set by its macros or pins, the clock can reach the flops 350 ps after
# the clock port, so every path from an input port to a flop needs hold buffers. The flow
# stops at buffers of a fifth of the instance count, which such a unit passes before hold is
# met.
repair_timing_helper -max_buffer_percent $::env(CG_HOLD_BUFFER_PERCENT)

# Legalize the inserted buffers
if {[catch { detailed_placement } message]} {
  error "cts_repair: detailed placement failed: $message"
}
check_placement -verbose
