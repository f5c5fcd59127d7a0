# cpu limit 240
[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -sv fakeram7_2048x39_blackbox.v
read_verilog -sv fakeram7_64x256_blackbox.v
read_slang -DFORMAL -DSYNTHESIS --top cg_fv_tlp cg_pkg.sv cg_tlp_atan_pkg.sv cg_tlp_pkg.sv cg_tlp_norm.sv cg_tlp_mul.sv cg_tlp_alu.sv cg_tlp_cordic.sv cg_tlp_div.sv cg_tlp_regfile_bank.sv cg_tlp_regfile.sv cg_tlp_state.sv cg_tlp_coef.sv cg_tlp.sv cg_ram_sp.sv cg_fv_tlp.sv
hierarchy -top cg_fv_tlp
prep -top cg_fv_tlp

[files]
syn/fakeram7_2048x39_blackbox.v
syn/fakeram7_64x256_blackbox.v
rtl/pkg/cg_pkg.sv
rtl/tlp/cg_tlp_atan_pkg.sv
rtl/tlp/cg_tlp_pkg.sv
rtl/tlp/cg_tlp_norm.sv
rtl/tlp/cg_tlp_mul.sv
rtl/tlp/cg_tlp_alu.sv
rtl/tlp/cg_tlp_cordic.sv
rtl/tlp/cg_tlp_div.sv
rtl/tlp/cg_tlp_regfile_bank.sv
rtl/tlp/cg_tlp_regfile.sv
rtl/tlp/cg_tlp_state.sv
rtl/tlp/cg_tlp_coef.sv
rtl/tlp/cg_tlp.sv
rtl/common/cg_ram_sp.sv
dv/formal/cg_fv_tlp.sv
