# cpu limit 20
[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS --top cg_fv_steps cg_pkg.sv cg_engine_pkg.sv cg_engine_steps.sv cg_fv_steps.sv
prep -top cg_fv_steps

[files]
rtl/pkg/cg_pkg.sv
rtl/engine/cg_engine_pkg.sv
rtl/engine/cg_engine_steps.sv
dv/formal/cg_fv_steps.sv
