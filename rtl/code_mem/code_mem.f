rtl/code_mem/cg_code_mem.sv
