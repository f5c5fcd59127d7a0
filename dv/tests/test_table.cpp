// Test table

#include "tests.h"

namespace tb {

const std::vector<TestCase> &test_table() {
  static const std::vector<TestCase> table = {
      {"reg_smoke", test_reg_smoke, 500'000},
      {"open_loop_one", test_open_loop_one, 5'000'000},
      {"open_loop_all40", test_open_loop_all40, 4'000'000},
      {"replica_kinds", test_replica_kinds, 4'000'000},
      {"code_lengths", test_code_lengths, 3'000'000},
      {"dump_periods", test_dump_periods, 10'000'000},
      {"overlay", test_overlay, 3'000'000},
      {"code_step_minus2", test_code_step_minus2, 4'000'000},
      {"cmd_on_epoch", test_cmd_on_epoch, 4'000'000},
      {"accum_saturation", test_accum_saturation, 18'000'000},
      {"code_load_while_running", test_code_load_while_running, 4'000'000},
      {"reset_adc_mid", test_reset_adc_mid, 4'000'000},
      {"reset_core_mid", test_reset_core_mid, 4'000'000},
      {"axil_random", test_axil_random, 1'000'000},
      {"handoff_running", test_handoff_running, 6'000'000},
      {"cmd_apply_passed", test_cmd_apply_passed, 3'000'000},
      {"commit_protocol", test_commit_protocol, 7'000'000},
      {"handoff_new_length", test_handoff_new_length, 4'000'000},
      {"measurements", test_measurements, 2'500'000},
      {"epoch_drop", test_epoch_drop, 2'000'000},
      {"meas_read_during_stall", test_meas_read_during_stall, 2'000'000},
      {"fifo_overflow", test_fifo_overflow, 1'500'000},
      {"rotation_access", test_rotation_access, 6'000'000},
      {"replica_snr_loss", test_replica_snr_loss, 400'000'000},
      {"dual_combination", test_dual_combination, 8'000'000},
      {"multipath_discriminators", test_multipath_discriminators, 12'000'000},
      {"axi_mem_check", test_axi_mem_check, 500'000},
      {"records_meas_one", test_records_meas_one, 3'000'000},
      {"records_meas_all40", test_records_meas_all40, 4'000'000},
      {"records_stall_state", test_records_stall_state, 1'500'000},
      {"records_ring_full", test_records_ring_full, 2'500'000},
      {"records_error_restart", test_records_error_restart, 3'000'000},
      {"records_dumps", test_records_dumps, 3'500'000},
      {"records_pps_events", test_records_pps_events, 1'000'000},
      {"records_reset_adc", test_records_reset_adc, 2'500'000},
      {"records_reset_core", test_records_reset_core, 2'500'000},
      {"records_source_drops", test_records_source_drops, 2'000'000},
      {"records_source_drops_both", test_records_source_drops_both, 2'000'000},
      {"records_aw_after_w", test_records_aw_after_w, 2'000'000},
      {"records_irq_quiet", test_records_irq_quiet, 500'000},
      {"records_tracking_one", test_records_tracking_one, 7'000'000},
      {"records_tracking_all40", test_records_tracking_all40, 4'500'000},
      {"loops_galileo_lock", test_loops_galileo_lock, 70'000'000, Build::kFast},
      {"loops_l1c_lock", test_loops_l1c_lock, 70'000'000, Build::kFast},
      {"loops_large_doppler", test_loops_large_doppler, 70'000'000, Build::kFast},
      {"loops_half_cycle", test_loops_half_cycle, 70'000'000, Build::kFast},
      {"loops_overlay_search", test_loops_overlay_search, 120'000'000, Build::kFast},
      {"loops_bump_jump", test_loops_bump_jump, 90'000'000, Build::kFast},
      {"loops_loss_reacq", test_loops_loss_reacq, 150'000'000, Build::kFast},
      {"loops_all40_latency", test_loops_all40_latency, 8'000'000},
      {"loops_mode_change", test_loops_mode_change, 10'000'000},
      {"loops_accuracy_45", test_loops_accuracy_45, 110'000'000, Build::kFast},
      {"loops_accuracy_35", test_loops_accuracy_35, 110'000'000, Build::kFast},
      {"loops_accuracy_35_tracked", test_loops_accuracy_35_tracked, 110'000'000, Build::kFast},
  };
  return table;
}

}  // namespace tb
