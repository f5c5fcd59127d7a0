# cpu limit 60
[options]
mode bmc
depth 13

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS --top cg_fv_rec_axi cg_pkg.sv cg_rec_fifo.sv cg_rec_axi.sv cg_fv_rec_axi.sv
prep -top cg_fv_rec_axi

[files]
rtl/pkg/cg_pkg.sv
rtl/record/cg_rec_fifo.sv
rtl/record/cg_rec_axi.sv
dv/formal/cg_fv_rec_axi.sv
