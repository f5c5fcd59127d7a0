# Top-level testbench

ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
BUILD ?= $(ROOT)/build/tb
VERILATOR ?= verilator
BUILD_JOBS ?= 2
TEST_JOBS ?= 4
TEST ?= all
SEED ?= 1

FILELIST := $(ROOT)/rtl/cg_top_sim.f
RTL_SRC := $(wildcard $(ROOT)/rtl/*.f $(ROOT)/rtl/*/*.f $(ROOT)/rtl/*/*.sv $(ROOT)/dv/models/*.sv)
MODEL_SRC := $(addprefix $(ROOT)/dv/model/,cg_model.cpp cg_tlp_model.cpp cg_loop_model.cpp cg_twin_model.cpp)
TB_SRC := $(addprefix $(ROOT)/dv/tb/,main.cpp harness.cpp synth.cpp host_ops.cpp) \
          $(sort $(wildcard $(ROOT)/dv/tests/*.cpp))
TB_HDR := $(wildcard $(ROOT)/dv/tb/*.h $(ROOT)/dv/tests/*.h $(ROOT)/dv/model/*.h)
BIN := $(BUILD)/cg_tb

# Assertions on and X replaced by random values; the harness also draws the
# initial flop values from the test seed
VFLAGS := --cc --exe --build -O3 --assert --x-assign unique --x-initial unique \
          --top-module tb_top --no-timing -Wno-fatal -Wno-lint -Wno-style \
          -CFLAGS "-O2 -std=c++20 -I$(ROOT)/dv/tb -I$(ROOT)/dv/tests -I$(ROOT)/dv/model" \
          -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2" \
          -j $(BUILD_JOBS) -Mdir $(BUILD)/obj -o $(BIN)

.PHONY: build test list clean

build: $(BIN)

$(BIN): $(FILELIST) $(RTL_SRC) $(ROOT)/dv/tb/tb_top.sv $(TB_SRC) $(TB_HDR) $(MODEL_SRC)
	@mkdir -p $(BUILD)
	cd $(ROOT) && $(VERILATOR) $(VFLAGS) -f $(FILELIST) dv/tb/tb_top.sv $(TB_SRC) $(MODEL_SRC)

test: $(BIN)
	$(BIN) --jobs $(TEST_JOBS) $(TEST) $(SEED)

list: $(BIN)
	$(BIN) --list

clean:
	rm -rf $(BUILD)
