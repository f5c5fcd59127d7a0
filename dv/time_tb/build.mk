# Front-end and timebase bench build
#
# make -f dv/time_tb/build.mk time_tb       build the bench
# make -f dv/time_tb/build.mk time_tb_run   build and run every case
#
# The bench drives the ADC port and the event inputs of the front end and the
# timebase alone, and checks strobes, PPS edges and event stamps against the
# ADC edges it drove.

TIME_TB_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
TIME_TB_ROOT := $(abspath $(TIME_TB_DIR)/../..)
TIME_TB_RTL_ROOT ?= $(TIME_TB_ROOT)
TIME_TB_BUILD ?= $(TIME_TB_ROOT)/build/time_tb
TIME_TB_JOBS ?= 1
TIME_TB_CASES := latency marks pps lead
VERILATOR ?= verilator

TIME_TB_RTL := \
  $(TIME_TB_RTL_ROOT)/rtl/pkg/cg_pkg.sv \
  $(TIME_TB_RTL_ROOT)/rtl/common/cg_reset_sync.sv \
  $(TIME_TB_RTL_ROOT)/rtl/common/cg_sync_2ff.sv \
  $(TIME_TB_RTL_ROOT)/rtl/common/cg_pulse_sync.sv \
  $(TIME_TB_RTL_ROOT)/rtl/common/cg_bus_sync.sv \
  $(TIME_TB_RTL_ROOT)/rtl/common/cg_async_fifo.sv \
  $(TIME_TB_RTL_ROOT)/rtl/frontend/cg_fe_pacer.sv \
  $(TIME_TB_RTL_ROOT)/rtl/frontend/cg_fe_dc.sv \
  $(TIME_TB_RTL_ROOT)/rtl/frontend/cg_fe_blank.sv \
  $(TIME_TB_RTL_ROOT)/rtl/frontend/cg_fe_notch.sv \
  $(TIME_TB_RTL_ROOT)/rtl/frontend/cg_fe_requant.sv \
  $(TIME_TB_RTL_ROOT)/rtl/frontend/cg_fe_agc.sv \
  $(TIME_TB_RTL_ROOT)/rtl/frontend/cg_fe_regs.sv \
  $(TIME_TB_RTL_ROOT)/rtl/frontend/cg_frontend.sv \
  $(TIME_TB_RTL_ROOT)/rtl/timebase/cg_timebase_marks.sv \
  $(TIME_TB_RTL_ROOT)/rtl/timebase/cg_timebase.sv \
  $(TIME_TB_ROOT)/dv/time_tb/tb_time.sv

TIME_TB_FLAGS := \
  --cc --exe --build \
  --top-module tb_time \
  -O2 --assert --no-timing \
  --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style \
  -CFLAGS "-std=c++20 -O2" \
  -j $(TIME_TB_JOBS) \
  --Mdir $(TIME_TB_BUILD) \
  -o Vtb_time

TIME_TB_BIN := $(TIME_TB_BUILD)/Vtb_time

.PHONY: time_tb time_tb_run $(TIME_TB_BIN)

time_tb: $(TIME_TB_BIN)

# Rebuild every time; Verilator skips the work when nothing changed
$(TIME_TB_BIN):
	@echo "time_tb: building in $(TIME_TB_BUILD)"
	@mkdir -p $(TIME_TB_BUILD)
	$(VERILATOR) $(TIME_TB_FLAGS) $(TIME_TB_RTL) $(TIME_TB_ROOT)/dv/time_tb/main.cpp

time_tb_run: time_tb
	for name in $(TIME_TB_CASES); do \
	  $(TIME_TB_BIN) $$name 1 || exit 1; \
	done
