# Engine unit testbench build

ENGINE_TB_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
ENGINE_TB_ROOT := $(abspath $(ENGINE_TB_DIR)/../..)
ENGINE_TB_RTL_ROOT ?= $(ENGINE_TB_ROOT)
ENGINE_TB_BUILD ?= $(ENGINE_TB_ROOT)/build/engine_tb
ENGINE_TB_JOBS ?= 2
ENGINE_TB_TESTS ?=
VERILATOR ?= verilator

# The run-once code (constructors and the initial settle) can be compiled
# without optimization, as the coverage build does, because it runs once.
SLOW_OPT ?= -O2

ENGINE_TB_RTL := \
  rtl/pkg/cg_pkg.sv \
  -f rtl/engine/engine.f \
  -f rtl/replica/replica.f \
  -f rtl/code_mem/code_mem.f \
  rtl/common/cg_sync_2ff.sv \
  rtl/common/cg_ram_sp.sv \
  dv/models/fakeram7_2048x39.sv \
  dv/models/fakeram7_64x256.sv \
  dv/models/fakeram7_256x256.sv \
  $(ENGINE_TB_ROOT)/dv/engine_tb/tb_engine.sv

ENGINE_TB_CPP := \
  $(ENGINE_TB_ROOT)/dv/engine_tb/main.cpp \
  $(ENGINE_TB_ROOT)/dv/engine_tb/bench.cpp \
  $(ENGINE_TB_ROOT)/dv/engine_tb/tests_common.cpp \
  $(ENGINE_TB_ROOT)/dv/engine_tb/tests_update.cpp \
  $(ENGINE_TB_ROOT)/dv/engine_tb/tests_slots.cpp \
  $(ENGINE_TB_ROOT)/dv/engine_tb/tests_random.cpp \
  $(ENGINE_TB_ROOT)/dv/engine_tb/tests_acq.cpp \
  $(ENGINE_TB_ROOT)/dv/engine_tb/tests_steps.cpp \
  $(ENGINE_TB_ROOT)/dv/engine_tb/tests_boundary.cpp \
  $(ENGINE_TB_ROOT)/dv/engine_tb/tests_corners.cpp \
  $(ENGINE_TB_ROOT)/dv/model/cg_model.cpp \
  $(ENGINE_TB_ROOT)/dv/model/cg_model_rec.cpp \
  $(ENGINE_TB_ROOT)/dv/model/cg_fe_model.cpp

ENGINE_TB_FLAGS := \
  --cc --exe --build \
  --top-module tb_engine \
  -O3 --assert \
  --x-assign unique --x-initial unique \
  --output-split 5000 --output-groups 0 \
  -Wno-fatal \
  -j $(ENGINE_TB_JOBS) \
  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=$(SLOW_OPT) OPT_GLOBAL=-O2" \
  -CFLAGS "-std=c++20 -I$(ENGINE_TB_ROOT)/dv/model -I$(ENGINE_TB_ROOT)/dv/engine_tb" \
  --Mdir $(ENGINE_TB_BUILD)

ENGINE_TB_BIN := $(ENGINE_TB_BUILD)/Vtb_engine

.PHONY: engine_tb engine_tb_run

engine_tb: $(ENGINE_TB_BIN)

# Rebuild every time; Verilator skips the work when nothing changed
.PHONY: $(ENGINE_TB_BIN)
$(ENGINE_TB_BIN):
	@echo "engine_tb: building in $(ENGINE_TB_BUILD)"
	@mkdir -p $(ENGINE_TB_BUILD)
	cd $(ENGINE_TB_RTL_ROOT) && $(VERILATOR) $(ENGINE_TB_FLAGS) $(ENGINE_TB_RTL) $(ENGINE_TB_CPP)

engine_tb_run: $(ENGINE_TB_BIN)
	$(ENGINE_TB_BIN) +verilator+rand+reset+2 $(ENGINE_TB_TESTS)
