# cpu limit 60
[options]
mode bmc
depth 21

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS --top cg_fv_rec cg_pkg.sv cg_acq_pkg.sv cg_rec_fifo.sv cg_rec_regs.sv cg_rec_build.sv cg_rec_axi.sv cg_rec_writer.sv cg_fv_rec.sv
prep -top cg_fv_rec

[files]
rtl/pkg/cg_pkg.sv
rtl/acq/cg_acq_pkg.sv
rtl/record/cg_rec_fifo.sv
rtl/record/cg_rec_regs.sv
rtl/record/cg_rec_build.sv
rtl/record/cg_rec_axi.sv
rtl/record/cg_rec_writer.sv
dv/formal/cg_fv_rec.sv
