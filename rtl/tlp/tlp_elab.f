rtl/pkg/cg_pkg.sv
-f rtl/tlp/tlp.f
rtl/common/cg_ram_sp.sv
