rtl/frontend/cg_fe_pacer.sv
rtl/frontend/cg_fe_dc.sv
rtl/frontend/cg_fe_blank.sv
rtl/frontend/cg_fe_notch.sv
rtl/frontend/cg_fe_requant.sv
rtl/frontend/cg_fe_agc.sv
rtl/frontend/cg_fe_regs.sv
rtl/frontend/cg_frontend.sv
