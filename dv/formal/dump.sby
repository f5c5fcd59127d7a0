# cpu limit 60
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -DSYNTHESIS --top cg_fv_dump cg_pkg.sv cg_dump_arb.sv cg_dump_fifo.sv cg_fv_dump.sv

prep -top cg_fv_dump

[files]
rtl/pkg/cg_pkg.sv
rtl/top/cg_dump_arb.sv
rtl/top/cg_dump_fifo.sv
dv/formal/cg_fv_dump.sv
