rtl/engine/cg_engine_pkg.sv
rtl/engine/cg_engine_pick.sv
rtl/engine/cg_engine_wipeoff.sv
rtl/engine/cg_engine_steps.sv
rtl/engine/cg_engine_code_move.sv
rtl/engine/cg_engine_advance.sv
rtl/engine/cg_engine_pipe.sv
rtl/engine/cg_engine_acc_lane.sv
rtl/engine/cg_engine_acc_bank.sv
rtl/engine/cg_engine_acc_pilot.sv
rtl/engine/cg_engine_acc_boc6.sv
rtl/engine/cg_engine_dump_buf.sv
rtl/engine/cg_engine_meas.sv
rtl/engine/cg_engine_update.sv
rtl/engine/cg_engine_regs.sv
rtl/engine/cg_corr_engine.sv
