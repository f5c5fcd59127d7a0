rtl/timebase/cg_timebase_marks.sv
rtl/timebase/cg_timebase.sv
