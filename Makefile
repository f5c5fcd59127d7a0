# Chlef-GNSS build and check targets

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
TOP := cg_top

.PHONY: all lint lint-verilator lint-slang elab test model-test tb engine-tb mutants clean model

all: lint elab test

# Lint the shipped build with both front ends
lint: lint-verilator lint-slang

lint-verilator:
	@echo "lint: verilator -Wall on $(TOP)"
	verilator --lint-only -Wall --top-module $(TOP) -f rtl/cg_top_sim.f
	@echo "lint: verilator clean"

lint-slang:
	@echo "lint: slang on $(TOP)"
	slang --quiet --top $(TOP) -f rtl/cg_top_sim.f
	@echo "lint: slang clean"

# Elaborate with Yosys and look for latches, loops and bad nets
elab:
	OUT=$(BUILD)/elab scripts/elab.sh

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
