rtl/pkg/cg_pkg.sv
-f rtl/common/common.f
rtl/common/cg_ram_sp.sv
-f rtl/frontend/frontend.f
-f rtl/timebase/timebase.f
-f rtl/replica/replica.f
-f rtl/engine/engine.f
-f rtl/code_mem/code_mem.f
-f rtl/host/host.f
-f rtl/tlp/tlp.f
-f rtl/loop/loop.f
-f rtl/acq/acq.f
-f rtl/record/record.f
rtl/top/cg_dump_arb.sv
rtl/top/cg_dump_fifo.sv
rtl/top/cg_top.sv
