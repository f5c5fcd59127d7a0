# Tracking-loop processor testbench build
#
# make -f dv/tlp_tb/build.mk tlp_tb          build the testbench
# make -f dv/tlp_tb/build.mk tlp_tb_run      build and run every test
# make -f dv/tlp_tb/build.mk tlp_model_selftest
#
# TLP_TB_TESTS picks tests by name. The binary takes test names, --list,
# and Verilator plusargs; run it with +verilator+rand+reset+2.

TLP_TB_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
TLP_TB_ROOT := $(abspath $(TLP_TB_DIR)/../..)
TLP_TB_RTL_ROOT ?= $(TLP_TB_ROOT)
TLP_TB_BUILD ?= $(TLP_TB_ROOT)/build/tlp_tb
TLP_TB_JOBS ?= 2
TLP_TB_TESTS ?=
TLP_TB_FILELIST ?= rtl/tlp/tlp.f
VERILATOR ?= verilator

# The run-once code (constructors and the initial settle) can be compiled
# without optimization, as the coverage build does, because it runs once.
SLOW_OPT ?= -O2
CXX ?= g++

TLP_TB_RTL := \
  rtl/pkg/cg_pkg.sv \
  -f $(TLP_TB_FILELIST) \
  rtl/common/cg_ram_sp.sv \
  dv/models/fakeram7_2048x39.sv \
  dv/models/fakeram7_64x256.sv \
  dv/models/fakeram7_256x256.sv \
  $(TLP_TB_ROOT)/dv/tlp_tb/tb_tlp.sv

TLP_TB_CPP := \
  $(TLP_TB_ROOT)/dv/tlp_tb/main.cpp \
  $(TLP_TB_ROOT)/dv/tlp_tb/bench.cpp \
  $(TLP_TB_ROOT)/dv/tlp_tb/stimulus.cpp \
  $(TLP_TB_ROOT)/dv/tlp_tb/tests.cpp \
  $(TLP_TB_ROOT)/dv/model/cg_tlp_model.cpp

TLP_TB_FLAGS := \
  --cc --exe --build \
  --top-module tb_tlp \
  -O3 --assert \
  --x-assign unique --x-initial unique \
  --output-split 5000 --output-groups 0 \
  -Wno-fatal \
  -j $(TLP_TB_JOBS) \
  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=$(SLOW_OPT) OPT_GLOBAL=-O2" \
  -CFLAGS "-std=c++20 -I$(TLP_TB_ROOT)/dv/model -I$(TLP_TB_ROOT)/dv/tlp_tb" \
  --Mdir $(TLP_TB_BUILD)

TLP_TB_BIN := $(TLP_TB_BUILD)/Vtb_tlp
TLP_SELFTEST_BIN := $(TLP_TB_BUILD)/tlp_model_selftest

.PHONY: tlp_tb tlp_tb_run tlp_model_selftest $(TLP_TB_BIN)

tlp_tb: $(TLP_TB_BIN)

# Rebuild every time; Verilator skips the work when nothing changed
$(TLP_TB_BIN):
	@echo "tlp_tb: building in $(TLP_TB_BUILD)"
	@mkdir -p $(TLP_TB_BUILD)
	cd $(TLP_TB_RTL_ROOT) && $(VERILATOR) $(TLP_TB_FLAGS) $(TLP_TB_RTL) $(TLP_TB_CPP)

tlp_tb_run: $(TLP_TB_BIN)
	$(TLP_TB_BIN) +verilator+rand+reset+2 $(TLP_TB_TESTS)

$(TLP_SELFTEST_BIN): $(TLP_TB_ROOT)/dv/model/tlp_model_selftest.cpp $(TLP_TB_ROOT)/dv/model/cg_tlp_model.cpp \
                     $(TLP_TB_ROOT)/dv/model/cg_tlp_model.h $(TLP_TB_ROOT)/dv/model/cg_model.h
	@mkdir -p $(TLP_TB_BUILD)
	$(CXX) -std=c++20 -O2 -Wall -Wextra -I$(TLP_TB_ROOT)/dv/model -o $@ \
	  $(TLP_TB_ROOT)/dv/model/tlp_model_selftest.cpp $(TLP_TB_ROOT)/dv/model/cg_tlp_model.cpp

tlp_model_selftest: $(TLP_SELFTEST_BIN)
	$(TLP_SELFTEST_BIN)
