// Top-level test cases

#pragma once

#include <cstdint>
#include <vector>

#include "harness.h"

namespace tb {

using TestFunction = void (*)(Harness &);

// Build a test runs on; long runs go to the multithreaded one
enum class Build { kDefault, kFast };

struct TestCase {
  const char *name;
  TestFunction run;
  uint64_t watchdog_cycles;
  Build build = Build::kDefault;
};

const std::vector<TestCase> &test_table();

// Registers and host port
void test_reg_smoke(Harness &h);
void test_axil_random(Harness &h);

// Open-loop tracking
void test_open_loop_one(Harness &h);
void test_open_loop_all40(Harness &h);
void test_replica_kinds(Harness &h);
void test_code_lengths(Harness &h);
void test_dump_periods(Harness &h);
void test_overlay(Harness &h);
void test_code_step_minus2(Harness &h);
void test_cmd_on_epoch(Harness &h);
void test_accum_saturation(Harness &h);
void test_code_load_while_running(Harness &h);

// Resets in traffic
void test_reset_adc_mid(Harness &h);
void test_reset_core_mid(Harness &h);

// Cases from the design review
void test_handoff_running(Harness &h);
void test_cmd_apply_passed(Harness &h);
void test_commit_protocol(Harness &h);
void test_handoff_new_length(Harness &h);

// Measurement epochs and latches
void test_measurements(Harness &h);
void test_epoch_drop(Harness &h);
void test_meas_read_during_stall(Harness &h);

// Sample FIFO and pacer
void test_fifo_overflow(Harness &h);

// PPS and event marks at the ADC port
void test_time_ref_resets(Harness &h);
void test_time_ref_adc_window(Harness &h);
void test_time_ref_pps_lead(Harness &h);

// Front end
void test_fe_adc_reset_overflow(Harness &h);

// Register accesses inside an engine rotation
void test_rotation_access(Harness &h);
// Replica performance
void test_replica_snr_loss(Harness &h);
void test_dual_combination(Harness &h);
void test_multipath_discriminators(Harness &h);

// Memory port and record rings
void test_axi_mem_check(Harness &h);
void test_records_meas_one(Harness &h);
void test_records_meas_all40(Harness &h);
void test_records_stall_state(Harness &h);
void test_records_ring_full(Harness &h);
void test_records_error_restart(Harness &h);
void test_records_dumps(Harness &h);
void test_records_pps_events(Harness &h);
void test_records_reset_adc(Harness &h);
void test_records_reset_core(Harness &h);
void test_records_source_drops(Harness &h);
void test_records_source_drops_both(Harness &h);
void test_records_aw_after_w(Harness &h);
void test_records_irq_quiet(Harness &h);
void test_records_acq(Harness &h);
void test_acq_capture_gap(Harness &h);
void test_records_tracking_one(Harness &h);
void test_records_tracking_all40(Harness &h);
// Sample front end
void test_fe_dc_removal(Harness &h);
void test_fe_agc(Harness &h);
void test_fe_blanker(Harness &h);
void test_fe_notch_two_cw(Harness &h);
void test_fe_jammer_saturation(Harness &h);
void test_fe_stage_bypass(Harness &h);
void test_fe_reset_adc_notch(Harness &h);
void test_fe_blank_auto_burst(Harness &h);
void test_fe_blank_auto_low_start(Harness &h);
void test_fe_blank_commit_restart(Harness &h);
void test_fe_blank_auto_random(Harness &h);
void test_fe_blank_auto_dropout(Harness &h);
void test_fe_blank_auto_zero_start(Harness &h);

// Closed tracking loops
void test_loops_galileo_lock(Harness &h);
void test_loops_l1c_lock(Harness &h);
void test_loops_large_doppler(Harness &h);
void test_loops_half_cycle(Harness &h);
void test_loops_overlay_search(Harness &h);
void test_loops_bump_jump(Harness &h);
void test_loops_loss_reacq(Harness &h);
void test_loops_stale_lost(Harness &h);
void test_loops_all40_latency(Harness &h);
void test_loops_mode_change(Harness &h);
void test_loops_accuracy_45(Harness &h);
void test_loops_accuracy_35(Harness &h);
void test_loops_accuracy_35_tracked(Harness &h);
void test_loops_accuracy_levels(Harness &h);

// Forty channels dumping on one sample
void test_integrity_dump_burst(Harness &h);
void test_integrity_step_burst(Harness &h);
void test_integrity_host_step(Harness &h);
void test_integrity_coef_banks(Harness &h);
// Short closed-loop runs of the per-landing tier
void test_loops_galileo_lock_short(Harness &h);
void test_loops_l1c_lock_short(Harness &h);
void test_loops_large_doppler_short(Harness &h);
void test_loops_half_cycle_short(Harness &h);
void test_loops_overlay_search_short(Harness &h);
void test_loops_bump_jump_short(Harness &h);
void test_loops_loss_reacq_short(Harness &h);

// Short runs of the front-end stages and of a dump burst
void test_fe_stages_short(Harness &h);
void test_fe_count_clear_short(Harness &h);
void test_fe_commit_random(Harness &h);
void test_dump_burst_short(Harness &h);

// Acquisition from the ADC port and handoff
void test_acq_handoff(Harness &h);
void test_acq_handoff_l1c(Harness &h);

// Pull-in from the acquisition's accuracy and the reported C/N0
void test_pullin_trials_45(Harness &h);
void test_pullin_trials_35(Harness &h);
void test_cn0_report_short(Harness &h);

}  // namespace tb
