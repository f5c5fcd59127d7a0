rtl/pkg/cg_pkg.sv
rtl/loop/cg_ctrl_pkg.sv
rtl/loop/cg_ctrl_overlay.sv
rtl/loop/cg_ctrl_regs.sv
rtl/loop/cg_chan_ctrl.sv
rtl/common/cg_ram_sp.sv
