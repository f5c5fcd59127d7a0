-f rtl/cg_top.f
dv/models/fakeram7_2048x39.sv
dv/models/fakeram7_64x256.sv
dv/models/fakeram7_256x256.sv
