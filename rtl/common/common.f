rtl/common/cg_reset_sync.sv
rtl/common/cg_sync_2ff.sv
rtl/common/cg_pulse_sync.sv
rtl/common/cg_bus_sync.sv
rtl/common/cg_async_fifo.sv
