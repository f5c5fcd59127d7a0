# cpu limit 60
[options]
mode bmc
depth 25

[engines]
smtbmc yices

[script]
read_verilog -sv fakeram7_64x256.sv
read_slang -DFORMAL -DSYNTHESIS --top cg_fv_rec cg_pkg.sv cg_acq_pkg.sv cg_ram_sp.sv cg_rec_fifo.sv cg_rec_dump_buf.sv cg_rec_regs.sv cg_rec_build.sv cg_rec_axi.sv cg_rec_writer.sv cg_fv_rec.sv
prep -top cg_fv_rec

[files]
dv/models/fakeram7_64x256.sv
rtl/pkg/cg_pkg.sv
rtl/acq/cg_acq_pkg.sv
rtl/common/cg_ram_sp.sv
rtl/record/cg_rec_fifo.sv
rtl/record/cg_rec_dump_buf.sv
rtl/record/cg_rec_regs.sv
rtl/record/cg_rec_build.sv
rtl/record/cg_rec_axi.sv
rtl/record/cg_rec_writer.sv
dv/formal/cg_fv_rec.sv
