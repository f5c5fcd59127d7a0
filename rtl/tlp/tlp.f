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
