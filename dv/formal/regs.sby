# cpu limit 40
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS --top cg_fv_regs cg_pkg.sv cg_engine_pkg.sv cg_engine_pick.sv cg_engine_regs.sv cg_fv_regs.sv
prep -top cg_fv_regs

[files]
rtl/pkg/cg_pkg.sv
rtl/engine/cg_engine_pkg.sv
rtl/engine/cg_engine_pick.sv
rtl/engine/cg_engine_regs.sv
dv/formal/cg_fv_regs.sv
