rtl/host/cg_host_global.sv
rtl/host/cg_host_if.sv
