rtl/loop/cg_lock_log_pkg.sv
rtl/loop/cg_lock_norm.sv
rtl/loop/cg_lock_div.sv
rtl/loop/cg_lock_est.sv
