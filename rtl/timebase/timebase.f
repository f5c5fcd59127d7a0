rtl/timebase/cg_timebase.sv
