# cpu limit 180
[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_slang -DFORMAL -DSYNTHESIS --top cg_fv_fifo cg_reset_sync.sv cg_sync_2ff.sv cg_async_fifo.sv cg_fv_fifo.sv
prep -top cg_fv_fifo

[files]
rtl/common/cg_reset_sync.sv
rtl/common/cg_sync_2ff.sv
rtl/common/cg_async_fifo.sv
dv/formal/cg_fv_fifo.sv
