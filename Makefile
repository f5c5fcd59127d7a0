# Chlef-GNSS build and check targets

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
TOP := cg_top

.PHONY: all lint lint-verilator lint-slang lint-acq elab test regress coverage model-test tb engine-tb mutants formal clean model

all: lint elab test

# Lint the shipped build with both front ends
lint: lint-verilator lint-slang lint-acq

lint-verilator:
	@echo "lint: verilator -Wall on $(TOP)"
	verilator --lint-only -Wall --top-module $(TOP) -f rtl/cg_top_sim.f
	@echo "lint: verilator clean"

lint-slang:
	@echo "lint: slang on $(TOP)"
	slang --quiet --top $(TOP) -f rtl/cg_top_sim.f
	@echo "lint: slang clean"

# Lint the acquisition units one by one as well as inside cg_top
# Package parameters that another unit uses are unused in a single unit, so
# that warning is off here only.
ACQ_UNITS := cg_acq_fft cg_acq_decim cg_acq_snap cg_acq_code cg_acq_cand cg_acq_mix \
             cg_acq_store cg_acq_corr cg_acq_power cg_acq_detect cg_acq_queue cg_acq_plan \
             cg_acq_search cg_acq cg_acq_decim_front cg_acq_decim_back cg_acq_decim_mac
lint-acq:
	@for unit in $(ACQ_UNITS); do \
	  echo "lint: verilator -Wall and slang on $$unit"; \
	  verilator --lint-only -Wall -Wno-UNUSEDPARAM --top-module $$unit -f rtl/cg_top_sim.f || exit 1; \
	  slang --quiet --top $$unit -f rtl/cg_top_sim.f || exit 1; \
	done
	@echo "lint: acquisition units clean"

# Elaborate with Yosys and look for latches, loops and bad nets
elab:
	OUT=$(BUILD)/elab scripts/elab.sh

# Self-checking tests, the per-landing tier and the longer runs
# Pass TESTS unexpanded, because make would read the "$|" of a pattern such
# as '^tb/a$|^tb/b$' as one of its own variables.
test:
	BUILD=$(BUILD) JOBS=$(JOBS) TIER=test TESTS='$(value TESTS)' scripts/run_tests.sh

regress:
	BUILD=$(BUILD) JOBS=$(JOBS) TIER=regress TESTS='$(value TESTS)' scripts/run_tests.sh

# Line, branch and cover-point coverage of the RTL from coverage builds of the suites
coverage:
	BUILD=$(BUILD) JOBS=$(JOBS) scripts/coverage.sh
# Proofs of the dump path, sample FIFO, engine commands, TLP contexts and record writer
formal:
	OUT=$(BUILD)/formal scripts/formal.sh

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
