rtl/loop/cg_ctrl_pkg.sv
rtl/loop/cg_ctrl_overlay.sv
rtl/loop/cg_ctrl_regs.sv
rtl/loop/cg_chan_ctrl.sv
rtl/loop/cg_lock_log_pkg.sv
rtl/loop/cg_lock_norm.sv
rtl/loop/cg_lock_div.sv
rtl/loop/cg_lock_est.sv
