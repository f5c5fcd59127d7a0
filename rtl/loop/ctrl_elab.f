rtl/pkg/cg_pkg.sv
-f rtl/loop/loop.f
