rtl/frontend/cg_fe_pacer.sv
rtl/frontend/cg_fe_requant.sv
rtl/frontend/cg_frontend.sv
