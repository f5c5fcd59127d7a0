# Dump buffer testbench build
#
# make -f dv/rec_tb/build.mk rec_tb        build the testbench
# make -f dv/rec_tb/build.mk rec_tb_run    build and run every test
#
# The binary takes test names (burst, random, reset) and --list.

REC_TB_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
REC_TB_ROOT := $(abspath $(REC_TB_DIR)/../..)
REC_TB_RTL_ROOT ?= $(REC_TB_ROOT)
REC_TB_BUILD ?= $(REC_TB_ROOT)/build/rec_tb
REC_TB_JOBS ?= 2
REC_TB_TESTS ?=
VERILATOR ?= verilator

REC_TB_RTL := \
  rtl/pkg/cg_pkg.sv \
  rtl/common/cg_ram_sp.sv \
  dv/models/fakeram7_2048x39.sv \
  dv/models/fakeram7_64x256.sv \
  dv/models/fakeram7_256x256.sv \
  rtl/record/cg_rec_dump_buf.sv \
  $(REC_TB_ROOT)/dv/rec_tb/tb_rec_dump_buf.sv

REC_TB_FLAGS := \
  --cc --exe --build \
  --top-module tb_rec_dump_buf \
  -O3 --assert \
  --x-assign unique --x-initial unique \
  -Wno-fatal \
  -j $(REC_TB_JOBS) \
  -CFLAGS "-O2 -std=c++20" \
  --Mdir $(REC_TB_BUILD)

REC_TB_BIN := $(REC_TB_BUILD)/Vtb_rec_dump_buf

.PHONY: rec_tb rec_tb_run $(REC_TB_BIN)

rec_tb: $(REC_TB_BIN)

# Rebuild every time; Verilator skips the work when nothing changed
$(REC_TB_BIN):
	@echo "rec_tb: building in $(REC_TB_BUILD)"
	@mkdir -p $(REC_TB_BUILD)
	cd $(REC_TB_RTL_ROOT) && $(VERILATOR) $(REC_TB_FLAGS) $(REC_TB_RTL) $(REC_TB_ROOT)/dv/rec_tb/main.cpp

rec_tb_run: $(REC_TB_BIN)
	$(REC_TB_BIN) +verilator+rand+reset+2 $(REC_TB_TESTS)
