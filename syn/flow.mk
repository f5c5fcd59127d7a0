# Synthesis and layout targets

CG_REPO := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

SYN_WORK ?= $(abspath $(CG_REPO)/..)/build/syn
SYN_CORES ?= 2
SYN_UNITS ?= cg_frontend cg_timebase cg_host_if cg_code_mem cg_dump_arb cg_replica cg_corr_engine \
  cg_tlp cg_rec_writer cg_acq_fft cg_acq
PNR_UNITS ?= cg_frontend cg_timebase cg_host_if cg_code_mem cg_dump_arb cg_replica
ENGINE_PARTS ?= cg_engine_acc_pilot cg_engine_acc_boc6 cg_engine_pipe cg_engine_regs \
  cg_engine_dump_buf cg_engine_update cg_engine_meas
PNR_TABLE_UNITS ?= $(sort $(notdir $(patsubst %/logs,%,$(wildcard $(SYN_WORK)/*/logs))))

# Read the acquisition units from their own list, which leaves out the rest of the design
unit_file_list = $(if $(filter cg_acq%,$(1)),rtl/acq/acq_unit.f,rtl/cg_top.f)

SYN_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CG_REPO)/syn/config.mk NUM_CORES=$(SYN_CORES)

# Run the unit timing script on one stage
# $(1) is the unit and $(2) the stage, synth or final.
define syn_timing
	rm -f $(SYN_WORK)/$(1)/cg_timing_$(2).rpt
	cd $(SYN_WORK)/$(1) && CG_TIMING_STAGE=$(2) \
	  CG_TIMING_REPORT=$(SYN_WORK)/$(1)/cg_timing_$(2).rpt \
	  $(SYN_FLOW) UNIT=$(1) CG_FILE_LIST=$(call unit_file_list,$(1)) run RUN_SCRIPT=$(CG_REPO)/syn/unit_timing.tcl \
	  RUN_LOG_NAME_STEM=cg_timing_$(2)
endef

.PHONY: synth synth-units synth-engine-parts pnr pnr-table flow-check

flow-check:
	@if [ -z "$(FLOW_HOME)" ] || [ ! -f "$(FLOW_HOME)/Makefile" ]; then \
	  echo "flow: FLOW_HOME must point to the OpenROAD flow"; exit 1; \
	fi
	@case "$(SYN_WORK)/" in \
	  ("$(CG_REPO)/"*) echo "flow: SYN_WORK must lie outside the repository"; exit 1 ;; \
	esac

# Synthesize and time the full design
synth: synth-cg_top

# Synthesize and time each unit
synth-units: $(addprefix synth-,$(SYN_UNITS))

synth-%: flow-check
	@echo "synth: $* in $(SYN_WORK)/$*"
	mkdir -p $(SYN_WORK)/$*
	cd $(SYN_WORK)/$* && $(SYN_FLOW) UNIT=$* CG_FILE_LIST=$(call unit_file_list,$*) clean_synth
	cd $(SYN_WORK)/$* && $(SYN_FLOW) UNIT=$* CG_FILE_LIST=$(call unit_file_list,$*) synth
	$(call syn_timing,$*,synth)
	$(CG_REPO)/scripts/timing_summary.sh $(SYN_WORK)/$*/cg_timing_synth.rpt

# Synthesize and time each layout part of the engine
synth-engine-parts: $(addprefix synth-,$(ENGINE_PARTS))

# Lay out every unit
# A failing unit does not stop the others, and the target fails at the end.
pnr: flow-check
	@failed=""; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) pnr-$$unit || \
	    failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr: failed:$$failed"; exit 1; fi; \
	echo "pnr: every unit routed and timed"

pnr-%: flow-check
	@echo "pnr: $* in $(SYN_WORK)/$*"
	mkdir -p $(SYN_WORK)/$*
	cd $(SYN_WORK)/$* && $(SYN_FLOW) UNIT=$* CG_FILE_LIST=$(call unit_file_list,$*) finish
	$(call syn_timing,$*,final)
	$(CG_REPO)/scripts/timing_summary.sh --require-met $(SYN_WORK)/$*/cg_timing_final.rpt

# Tabulate the layout figures of every unit with a build folder
pnr-table:
	@if [ -z "$(PNR_TABLE_UNITS)" ]; then echo "pnr-table: no unit folder in $(SYN_WORK)"; exit 1; fi
	$(CG_REPO)/scripts/pnr_table.py $(addprefix $(SYN_WORK)/,$(PNR_TABLE_UNITS))
