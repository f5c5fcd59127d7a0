# Lock estimator testbench build
#
# make -f dv/lock_tb/build.mk lock_tb        build the testbench
# make -f dv/lock_tb/build.mk lock_tb_run    build and run every test
#
# The binary takes test names (random, edges, reset), --list, a seed and
# Verilator plusargs; run it with +verilator+rand+reset+2.

LOCK_TB_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
LOCK_TB_ROOT := $(abspath $(LOCK_TB_DIR)/../..)
LOCK_TB_RTL_ROOT ?= $(LOCK_TB_ROOT)
LOCK_TB_BUILD ?= $(LOCK_TB_ROOT)/build/lock_tb
LOCK_TB_JOBS ?= 2
LOCK_TB_TESTS ?=
VERILATOR ?= verilator

# The run-once code (constructors and the initial settle) can be compiled
# without optimization, as the coverage build does, because it runs once.
SLOW_OPT ?= -O2

LOCK_TB_RTL := \
  rtl/pkg/cg_pkg.sv \
  rtl/common/cg_ram_sp.sv \
  dv/models/fakeram7_64x256.sv \
  dv/models/fakeram7_256x256.sv \
  rtl/loop/cg_lock_log_pkg.sv \
  rtl/loop/cg_lock_norm.sv \
  rtl/loop/cg_lock_div.sv \
  rtl/loop/cg_lock_est.sv \
  $(LOCK_TB_ROOT)/dv/lock_tb/tb_lock.sv

LOCK_TB_CPP := \
  $(LOCK_TB_ROOT)/dv/lock_tb/main.cpp \
  $(LOCK_TB_ROOT)/dv/model/cg_model.cpp \
  $(LOCK_TB_ROOT)/dv/model/cg_model_rec.cpp \
  $(LOCK_TB_ROOT)/dv/model/cg_fe_model.cpp \
  $(LOCK_TB_ROOT)/dv/model/cg_tlp_model.cpp \
  $(LOCK_TB_ROOT)/dv/model/cg_loop_model.cpp

LOCK_TB_FLAGS := \
  --cc --exe --build \
  --top-module tb_lock \
  -O3 --assert \
  --x-assign unique --x-initial unique \
  -Wno-fatal \
  -j $(LOCK_TB_JOBS) \
  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=$(SLOW_OPT) OPT_GLOBAL=-O2" \
  -CFLAGS "-std=c++20 -I$(LOCK_TB_ROOT)/dv/model" \
  --Mdir $(LOCK_TB_BUILD)

LOCK_TB_BIN := $(LOCK_TB_BUILD)/Vtb_lock

.PHONY: lock_tb lock_tb_run $(LOCK_TB_BIN)

lock_tb: $(LOCK_TB_BIN)

# Rebuild every time; Verilator skips the work when nothing changed
$(LOCK_TB_BIN):
	@echo "lock_tb: building in $(LOCK_TB_BUILD)"
	@mkdir -p $(LOCK_TB_BUILD)
	cd $(LOCK_TB_RTL_ROOT) && $(VERILATOR) $(LOCK_TB_FLAGS) $(LOCK_TB_RTL) $(LOCK_TB_CPP)

lock_tb_run: $(LOCK_TB_BIN)
	$(LOCK_TB_BIN) +verilator+rand+reset+2 $(LOCK_TB_TESTS)
