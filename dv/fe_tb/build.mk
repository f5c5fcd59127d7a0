# Front-end notch bench build
#
# make -f dv/fe_tb/build.mk fe_tb       build the bench and its vectors
# make -f dv/fe_tb/build.mk fe_tb_run   build and run both cases
#
# The bench reads one vector file per case, written by notch_vectors from
# the notch pair of the front-end model.

FE_TB_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
FE_TB_ROOT := $(abspath $(FE_TB_DIR)/../..)
FE_TB_RTL_ROOT ?= $(FE_TB_ROOT)
FE_TB_BUILD ?= $(FE_TB_ROOT)/build/fe_tb
FE_TB_JOBS ?= 1
FE_TB_CASES := notch_lobes notch_same notch_watch notch_alone
VERILATOR ?= verilator
CXX ?= g++
FE_TB_MODEL := $(FE_TB_ROOT)/dv/model
FE_TB_VECTORS := $(FE_TB_BUILD)/notch_vectors

FE_TB_RTL := \
  $(FE_TB_RTL_ROOT)/rtl/pkg/cg_pkg.sv \
  $(FE_TB_RTL_ROOT)/rtl/frontend/cg_fe_notch.sv \
  $(FE_TB_ROOT)/dv/fe_tb/tb_fe_notch.sv

FE_TB_FLAGS := \
  --binary --timing \
  --top-module tb_fe_notch \
  -O2 --assert \
  --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style \
  -j $(FE_TB_JOBS) \
  --Mdir $(FE_TB_BUILD)

FE_TB_BIN := $(FE_TB_BUILD)/Vtb_fe_notch

.PHONY: fe_tb fe_tb_run $(FE_TB_BIN)

fe_tb: $(FE_TB_BIN) $(addprefix $(FE_TB_BUILD)/,$(addsuffix .txt,$(FE_TB_CASES)))

# Rebuild every time; Verilator skips the work when nothing changed
$(FE_TB_BIN):
	@echo "fe_tb: building in $(FE_TB_BUILD)"
	@mkdir -p $(FE_TB_BUILD)
	$(VERILATOR) $(FE_TB_FLAGS) $(FE_TB_RTL)

$(FE_TB_VECTORS): $(FE_TB_ROOT)/dv/fe_tb/notch_vectors.cpp $(FE_TB_MODEL)/cg_fe_model.cpp $(FE_TB_MODEL)/cg_fe_model.h
	@mkdir -p $(FE_TB_BUILD)
	$(CXX) -std=c++20 -O2 -Wall -Wextra -I$(FE_TB_MODEL) -o $@ $< $(FE_TB_MODEL)/cg_fe_model.cpp

$(FE_TB_BUILD)/notch_%.txt: $(FE_TB_VECTORS)
	$(FE_TB_VECTORS) --case $* --out $@

fe_tb_run: fe_tb
	for name in $(FE_TB_CASES); do \
	  $(FE_TB_BIN) +verilator+rand+reset+2 +vectors=$(FE_TB_BUILD)/$$name.txt || exit 1; \
	done
