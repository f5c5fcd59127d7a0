-f rtl/cg_top.f
dv/models/fakeram7_2048x39.sv
