rtl/host/cg_host_global.sv
rtl/host/cg_host_if.sv
rtl/host/cg_reg_reserved.sv
