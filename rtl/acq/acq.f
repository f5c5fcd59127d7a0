rtl/acq/cg_acq_pkg.sv
rtl/acq/cg_acq_twiddle_pkg.sv
rtl/acq/cg_acq_fft_delay.sv
rtl/acq/cg_acq_fft_bf.sv
rtl/acq/cg_acq_fft_twiddle.sv
rtl/acq/cg_acq_fft.sv
rtl/acq/cg_acq_decim_front.sv
rtl/acq/cg_acq_decim_back.sv
rtl/acq/cg_acq_decim_mac.sv
rtl/acq/cg_acq_decim.sv
rtl/acq/cg_acq_snap.sv
rtl/acq/cg_acq_code.sv
rtl/acq/cg_acq_cand.sv
rtl/acq/cg_acq_mix.sv
rtl/acq/cg_acq_store.sv
rtl/acq/cg_acq_corr.sv
rtl/acq/cg_acq_power.sv
rtl/acq/cg_acq_detect.sv
rtl/acq/cg_acq_queue.sv
rtl/acq/cg_acq_plan.sv
rtl/acq/cg_acq_sum.sv
rtl/acq/cg_acq_search.sv
rtl/acq/cg_acq.sv
