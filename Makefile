# Chlef-GNSS build and check targets

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
TOP := cg_top

.PHONY: all lint lint-verilator lint-slang elab test model-test tb engine-tb mutants clean model

all: lint elab test

# Lint the shipped build with both front ends
lint: lint-verilator lint-slang

# The tracking-loop processor and the channel controller are not in the top yet, so each is
# its own build
TLP_FILES := rtl/pkg/cg_pkg.sv -f rtl/tlp/tlp.f rtl/common/cg_ram_sp.sv
CTRL_FILES := -f rtl/loop/ctrl_elab.f

lint-verilator:
	@echo "lint: verilator -Wall on $(TOP)"
	verilator --lint-only -Wall --top-module $(TOP) -f rtl/cg_top_sim.f
	@echo "lint: verilator -Wall on cg_tlp"
	verilator --lint-only -Wall --top-module cg_tlp $(TLP_FILES) dv/models/fakeram7_2048x39.sv
	@echo "lint: verilator -Wall on cg_chan_ctrl"
	verilator --lint-only -Wall --top-module cg_chan_ctrl $(CTRL_FILES)
	@echo "lint: verilator clean"

lint-slang:
	@echo "lint: slang on $(TOP)"
	slang --quiet --top $(TOP) -f rtl/cg_top_sim.f
	@echo "lint: slang on cg_tlp"
	slang --quiet --top cg_tlp $(TLP_FILES) dv/models/fakeram7_2048x39.sv
	@echo "lint: slang on cg_chan_ctrl"
	slang --quiet --top cg_chan_ctrl $(CTRL_FILES)
	@echo "lint: slang clean"

# Elaborate with Yosys and look for latches, loops and bad nets
elab:
	OUT=$(BUILD)/elab scripts/elab.sh
	OUT=$(BUILD)/elab_tlp TOP=cg_tlp FILELIST=rtl/tlp/tlp_elab.f scripts/elab.sh
	OUT=$(BUILD)/elab_ctrl TOP=cg_chan_ctrl FILELIST=rtl/loop/ctrl_elab.f scripts/elab.sh

# Self-checking tests
test:
	BUILD=$(BUILD) JOBS=$(JOBS) scripts/run_tests.sh

# Protocol models of the record rings, outside CI
model:
	OUT=$(BUILD)/model_check scripts/model.sh

# Planted faults, one build per row
mutants:
	BUILD=$(BUILD) JOBS=$(JOBS) scripts/mutants.sh

clean:
	rm -rf $(BUILD)

# Synthesis and layout, outside CI
include syn/flow.mk
