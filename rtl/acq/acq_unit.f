rtl/pkg/cg_pkg.sv
-f rtl/common/common.f
rtl/common/cg_ram_sp.sv
-f rtl/acq/acq.f
