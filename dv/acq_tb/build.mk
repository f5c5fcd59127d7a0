# Acquisition testbench build
#
# make -f dv/acq_tb/build.mk acq_tb          build the FFT testbench
# make -f dv/acq_tb/build.mk acq_tb_run      build and run every test
#
# ACQ_TB_TESTS picks tests by name. The binary takes test names, --list,
# and Verilator plusargs; run it with +verilator+rand+reset+2.

ACQ_TB_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
ACQ_TB_ROOT := $(abspath $(ACQ_TB_DIR)/../..)
ACQ_TB_RTL_ROOT ?= $(ACQ_TB_ROOT)
ACQ_TB_BUILD ?= $(ACQ_TB_ROOT)/build/acq_tb
ACQ_TB_JOBS ?= 2
ACQ_TB_TESTS ?=
VERILATOR ?= verilator

# The run-once code (constructors and the initial settle) can be compiled
# without optimization, as the coverage build does, because it runs once.
SLOW_OPT ?= -O2

ACQ_TB_RTL := \
  rtl/pkg/cg_pkg.sv \
  rtl/common/cg_ram_sp.sv \
  dv/models/fakeram7_2048x39.sv \
  dv/models/fakeram7_256x256.sv \
  dv/models/fakeram7_64x256.sv \
  -f rtl/acq/acq.f \
  $(ACQ_TB_ROOT)/dv/acq_tb/tb_acq.sv

ACQ_TB_CPP := \
  $(ACQ_TB_ROOT)/dv/acq_tb/main.cpp \
  $(ACQ_TB_ROOT)/dv/acq_tb/bench.cpp \
  $(ACQ_TB_ROOT)/dv/acq_tb/candidate_merges.cpp \
  $(ACQ_TB_ROOT)/dv/model/cg_acq_fft.cpp \
  $(ACQ_TB_ROOT)/dv/model/cg_acq_model.cpp \
  $(ACQ_TB_ROOT)/dv/model/cg_acq_search.cpp

ACQ_TB_FLAGS := \
  --cc --exe --build \
  --top-module tb_acq \
  -O3 --assert \
  --x-assign unique --x-initial unique \
  --output-split 5000 --output-groups 0 \
  -Wno-fatal \
  -j $(ACQ_TB_JOBS) \
  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=$(SLOW_OPT) OPT_GLOBAL=-O2" \
  -CFLAGS "-std=c++20 -I$(ACQ_TB_ROOT)/dv/model -I$(ACQ_TB_ROOT)/dv/acq_tb -I$(ACQ_TB_ROOT)/dv/tb" \
  --Mdir $(ACQ_TB_BUILD)

ACQ_TB_BIN := $(ACQ_TB_BUILD)/Vtb_acq

.PHONY: acq_tb acq_tb_run $(ACQ_TB_BIN)

acq_tb: $(ACQ_TB_BIN)

# Rebuild every time; Verilator skips the work when nothing changed
$(ACQ_TB_BIN):
	@echo "acq_tb: building in $(ACQ_TB_BUILD)"
	@mkdir -p $(ACQ_TB_BUILD)
	cd $(ACQ_TB_RTL_ROOT) && $(VERILATOR) $(ACQ_TB_FLAGS) $(ACQ_TB_RTL) $(ACQ_TB_CPP)

acq_tb_run: $(ACQ_TB_BIN)
	$(ACQ_TB_BIN) +verilator+rand+reset+2 $(ACQ_TB_TESTS)

# Whole-search tests of the engine top
#
# make -f dv/acq_tb/build.mk acq_search_tb        build against cg_acq
# make -f dv/acq_tb/build.mk acq_search_run       build and run, ACQ_SEARCH_TESTS picks tests
# make -f dv/acq_tb/build.mk acq_search_model_run the same tests on the model stand-in

ACQ_SEARCH_BUILD ?= $(ACQ_TB_ROOT)/build/acq_search_tb
ACQ_SEARCH_TESTS ?=
CXX ?= g++

ACQ_SEARCH_CPP := \
  $(ACQ_TB_ROOT)/dv/acq_tb/search_main.cpp \
  $(ACQ_TB_ROOT)/dv/acq_tb/search_exponents.cpp \
  $(ACQ_TB_ROOT)/dv/model/cg_acq_fft.cpp \
  $(ACQ_TB_ROOT)/dv/model/cg_acq_model.cpp \
  $(ACQ_TB_ROOT)/dv/model/cg_acq_search.cpp \
  $(ACQ_TB_ROOT)/dv/model/cg_fe_model.cpp \
  $(ACQ_TB_ROOT)/dv/tb/synth.cpp

ACQ_SEARCH_INCLUDES := -I$(ACQ_TB_ROOT)/dv/model -I$(ACQ_TB_ROOT)/dv/acq_tb -I$(ACQ_TB_ROOT)/dv/tb

ACQ_SEARCH_FLAGS := \
  --cc --exe --build \
  --top-module tb_acq_search \
  -O3 --assert \
  --x-assign unique --x-initial unique \
  --output-split 5000 --output-groups 0 \
  -Wno-fatal \
  -j $(ACQ_TB_JOBS) \
  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=$(SLOW_OPT) OPT_GLOBAL=-O2" \
  -CFLAGS "-std=c++20 $(ACQ_SEARCH_INCLUDES)" \
  --Mdir $(ACQ_SEARCH_BUILD)

ACQ_SEARCH_BIN := $(ACQ_SEARCH_BUILD)/Vtb_acq_search
ACQ_SEARCH_MODEL_BIN := $(ACQ_SEARCH_BUILD)/acq_search_model

.PHONY: acq_search_tb acq_search_run acq_search_model_run $(ACQ_SEARCH_BIN)

acq_search_tb: $(ACQ_SEARCH_BIN)

$(ACQ_SEARCH_BIN):
	@echo "acq_search_tb: building in $(ACQ_SEARCH_BUILD)"
	@mkdir -p $(ACQ_SEARCH_BUILD)
	cd $(ACQ_TB_RTL_ROOT) && $(VERILATOR) $(ACQ_SEARCH_FLAGS) \
	  rtl/pkg/cg_pkg.sv rtl/common/cg_ram_sp.sv dv/models/fakeram7_2048x39.sv \
	  dv/models/fakeram7_256x256.sv dv/models/fakeram7_64x256.sv -f rtl/acq/acq.f \
	  $(ACQ_TB_ROOT)/dv/acq_tb/tb_acq_search.sv \
	  $(ACQ_SEARCH_CPP) $(ACQ_TB_ROOT)/dv/acq_tb/search_rtl.cpp

acq_search_run: $(ACQ_SEARCH_BIN)
	$(ACQ_SEARCH_BIN) +verilator+rand+reset+2 $(ACQ_SEARCH_TESTS)

$(ACQ_SEARCH_MODEL_BIN): $(ACQ_SEARCH_CPP) $(ACQ_TB_ROOT)/dv/acq_tb/search_model.cpp \
                         $(ACQ_TB_ROOT)/dv/acq_tb/search_bench.h
	@mkdir -p $(ACQ_SEARCH_BUILD)
	$(CXX) -O2 -std=c++20 -Wall -Wextra $(ACQ_SEARCH_INCLUDES) -o $@ \
	  $(ACQ_SEARCH_CPP) $(ACQ_TB_ROOT)/dv/acq_tb/search_model.cpp

acq_search_model_run: $(ACQ_SEARCH_MODEL_BIN)
	$(ACQ_SEARCH_MODEL_BIN) $(ACQ_SEARCH_TESTS)
