# Acquisition engine testbench build
#
# make -f dv/acq_top_tb/build.mk acq_top_tb        build the engine testbench
# make -f dv/acq_top_tb/build.mk acq_top_tb_run    build and run the short tests
#
# The binary takes test names (refusals, reset, preload, gap_edges, galileo, l1c, galileo_m1,
# l1c_n2), a seed, and Verilator plusargs.

ACQ_TOP_TB_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
ACQ_TOP_TB_ROOT := $(abspath $(ACQ_TOP_TB_DIR)/../..)
ACQ_TOP_TB_RTL_ROOT ?= $(ACQ_TOP_TB_ROOT)
ACQ_TOP_TB_BUILD ?= $(ACQ_TOP_TB_ROOT)/build/acq_top_tb
ACQ_TOP_TB_JOBS ?= 2
ACQ_TOP_TB_TESTS ?= refusals reset
VERILATOR ?= verilator

# The run-once code (constructors and the initial settle) can be compiled
# without optimization, as the coverage build does, because it runs once.
SLOW_OPT ?= -O2

ACQ_TOP_TB_RTL := \
  rtl/pkg/cg_pkg.sv \
  rtl/common/cg_ram_sp.sv \
  dv/models/fakeram7_2048x39.sv \
  dv/models/fakeram7_256x256.sv \
  dv/models/fakeram7_64x256.sv \
  -f rtl/acq/acq.f \
  $(ACQ_TOP_TB_ROOT)/dv/acq_top_tb/tb_acq_top.sv

ACQ_TOP_TB_CPP := \
  $(ACQ_TOP_TB_ROOT)/dv/acq_top_tb/main.cpp \
  $(ACQ_TOP_TB_ROOT)/dv/model/cg_acq_fft.cpp \
  $(ACQ_TOP_TB_ROOT)/dv/model/cg_acq_model.cpp \
  $(ACQ_TOP_TB_ROOT)/dv/model/cg_acq_search.cpp \
  $(ACQ_TOP_TB_ROOT)/dv/tb/synth.cpp

ACQ_TOP_TB_FLAGS := \
  --cc --exe --build \
  --top-module tb_acq_top \
  -O3 --assert \
  --x-assign unique --x-initial unique \
  --output-split 5000 --output-groups 0 \
  -Wno-fatal \
  -j $(ACQ_TOP_TB_JOBS) \
  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=$(SLOW_OPT) OPT_GLOBAL=-O2" \
  -CFLAGS "-std=c++20 -I$(ACQ_TOP_TB_ROOT)/dv/model -I$(ACQ_TOP_TB_ROOT)/dv/tb" \
  --Mdir $(ACQ_TOP_TB_BUILD)

ACQ_TOP_TB_BIN := $(ACQ_TOP_TB_BUILD)/Vtb_acq_top

.PHONY: acq_top_tb acq_top_tb_run $(ACQ_TOP_TB_BIN)

acq_top_tb: $(ACQ_TOP_TB_BIN)

# Rebuild every time; Verilator skips the work when nothing changed
$(ACQ_TOP_TB_BIN):
	@echo "acq_top_tb: building in $(ACQ_TOP_TB_BUILD)"
	@mkdir -p $(ACQ_TOP_TB_BUILD)
	cd $(ACQ_TOP_TB_RTL_ROOT) && $(VERILATOR) $(ACQ_TOP_TB_FLAGS) $(ACQ_TOP_TB_RTL) $(ACQ_TOP_TB_CPP)

acq_top_tb_run: $(ACQ_TOP_TB_BIN)
	$(ACQ_TOP_TB_BIN) +verilator+rand+reset+2 $(ACQ_TOP_TB_TESTS)
