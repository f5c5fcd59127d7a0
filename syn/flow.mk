# Synthesis and layout targets

CG_REPO := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

SYN_WORK ?= $(abspath $(CG_REPO)/..)/build/syn
SYN_CORES ?= 2
SYN_UNITS ?= cg_frontend cg_timebase cg_host_if cg_code_mem cg_dump_arb cg_replica cg_corr_engine \
  cg_tlp cg_rec_writer cg_acq_fft cg_acq
PNR_UNITS ?= cg_frontend cg_timebase cg_host_if cg_code_mem cg_dump_arb cg_replica $(ENGINE_PARTS)
ENGINE_PARTS ?= cg_engine_acc_pilot cg_engine_acc_boc6 cg_engine_pipe cg_engine_regs \
  cg_engine_dump_buf cg_engine_update cg_engine_meas
PNR_TABLE_UNITS ?= $(sort $(notdir $(patsubst %/logs,%,$(wildcard $(SYN_WORK)/*/logs))))

# Netlists of the stitched top
# Every unit of cg_top is synthesized alone, and the engine from its parts. The builds that
# depend on EngineIndex are made once per engine, and the two glue builds leave their units as
# black boxes.
ENGINE_INDICES ?= 0 1 2 3
TOP_UNITS ?= cg_frontend cg_timebase cg_code_mem cg_dump_arb cg_tlp cg_lock_est cg_chan_ctrl \
  cg_host_if cg_rec_writer cg_acq
ENGINE_BLOCKS ?= cg_engine_regs cg_engine_pipe cg_engine_acc_pilot cg_engine_acc_boc6 \
  cg_engine_dump_buf cg_engine_meas cg_replica
STITCH_BUILDS = $(TOP_UNITS) $(ENGINE_BLOCKS) \
  $(foreach index,$(ENGINE_INDICES),cg_engine_update_e$(index) cg_corr_engine_e$(index)) cg_top_glue
STITCH_DIR = $(SYN_WORK)/cg_top_stitched

define engine_variant
build_unit.cg_engine_update_e$(1) := cg_engine_update
build_params.cg_engine_update_e$(1) := EngineIndex $(1)
build_unit.cg_corr_engine_e$(1) := cg_corr_engine
build_params.cg_corr_engine_e$(1) := EngineIndex $(1)
build_boxes.cg_corr_engine_e$(1) := $(ENGINE_BLOCKS) cg_engine_update
endef
$(foreach index,$(ENGINE_INDICES),$(eval $(call engine_variant,$(index))))
build_unit.cg_top_glue := cg_top
build_boxes.cg_top_glue := $(TOP_UNITS) cg_corr_engine
build_unit = $(or $(build_unit.$(1)),$(1))
build_flags = UNIT=$(call build_unit,$(1)) CG_BUILD=$(1) WORK_HOME=$(SYN_WORK)/$(1) \
  VERILOG_TOP_PARAMS="$(build_params.$(1))" CG_BOXES="$(build_boxes.$(1))" \
  CG_FILE_LIST=$(call unit_file_list,$(call build_unit,$(1)))

# Rebuild a netlist when any source or flow file changes
STITCH_INPUTS := $(wildcard $(CG_REPO)/rtl/*.f $(CG_REPO)/rtl/*/*.f $(CG_REPO)/rtl/*/*.sv) \
  $(CG_REPO)/syn/config.mk $(CG_REPO)/syn/constraints.sdc
build_netlist = $(SYN_WORK)/$(1)/results/asap7/$(1)/base/1_2_yosys.v
netlist_build = $(word 1,$(subst /, ,$(patsubst $(SYN_WORK)/%,%,$(1))))
STITCH_NETLISTS = $(foreach build,$(STITCH_BUILDS),$(call build_netlist,$(build)))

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

.PHONY: synth synth-whole gate-netlist gate-reset gate-reset-top gate-open-loop synth-units synth-engine-parts pnr pnr-table flow-check

flow-check:
	@if [ -z "$(FLOW_HOME)" ] || [ ! -f "$(FLOW_HOME)/Makefile" ]; then \
	  echo "flow: FLOW_HOME must point to the OpenROAD flow"; exit 1; \
	fi
	@case "$(SYN_WORK)/" in \
	  ("$(CG_REPO)/"*) echo "flow: SYN_WORK must lie outside the repository"; exit 1 ;; \
	esac

# Synthesize every unit, stitch them and time the full design
synth: flow-check $(STITCH_NETLISTS)
	$(CG_REPO)/scripts/synth_stitch.py $(SYN_WORK) $(STITCH_DIR) $(STITCH_BUILDS)
	rm -f $(STITCH_DIR)/cg_timing_stitched.rpt
	cd $(STITCH_DIR) && CG_TIMING_STAGE=stitched CG_TIMING_REPORT=$(STITCH_DIR)/cg_timing_stitched.rpt \
	  $(SYN_FLOW) UNIT=cg_top CG_BUILD=cg_top_stitched run RUN_SCRIPT=$(CG_REPO)/syn/unit_timing.tcl \
	  RUN_LOG_NAME_STEM=cg_timing_stitched
	$(CG_REPO)/scripts/timing_summary.sh $(STITCH_DIR)/cg_timing_stitched.rpt

# Synthesize one build of the stitched top
$(STITCH_NETLISTS): $(STITCH_INPUTS)
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) netlist-$(call netlist_build,$@)

# Stop at the Yosys netlist, because a glue netlist cannot be linked before stitching
netlist-%: flow-check
	@echo "netlist: $* in $(SYN_WORK)/$*"
	mkdir -p $(SYN_WORK)/$*
	cd $(SYN_WORK)/$* && $(SYN_FLOW) $(call build_flags,$*) clean_synth
	cd $(SYN_WORK)/$* && $(SYN_FLOW) $(call build_flags,$*) $(call build_netlist,$*)
	test -s $(call build_netlist,$*)

# Synthesize the whole top in one run
synth-whole: synth-cg_top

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

# Gate-level checks of the stitched netlist
GATE_DIR = $(SYN_WORK)/gate
GATE_NETLIST = $(STITCH_DIR)/results/asap7/cg_top_stitched/base/1_stitched.v
GATE_CELL_MODELS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v))
GATE_CELLS = $(GATE_CELL_MODELS) $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_MODELS = $(addprefix $(CG_REPO)/dv/models/,fakeram7_2048x39.sv fakeram7_256x256.sv \
  fakeram7_64x256.sv)
GATE_TIMEOUT ?= 2400
GATE_MEMORY_KB ?= 8000000

gate-netlist: flow-check
	@test -s $(GATE_NETLIST) || { echo "gate: $(GATE_NETLIST) is missing, run make synth"; exit 1; }
	@test "$(words $(GATE_CELL_MODELS))" = 5 || { echo "gate: ASAP7 cell models not found"; exit 1; }

# Release the reset of each unit netlist from unknown state in Icarus
# The whole netlist needs more memory than Icarus can have here, so every instance of cg_top is
# checked alone, each engine with its parts.
GATE_UNITS ?= $(TOP_UNITS) $(addprefix cg_corr_engine_e,$(ENGINE_INDICES))
GATE_PIECES = $(dir $(GATE_NETLIST))builds
gate_unit_builds = $(if $(filter cg_corr_engine_e%,$(1)),$(1) $(ENGINE_BLOCKS) \
  cg_engine_update_$(lastword $(subst _, ,$(1))),$(1))

# A unit that fails does not stop the others, and the target fails at the end.
define gate_unit_reset
	rm -f $(GATE_DIR)/reset_$(1).log
	-$(CG_REPO)/scripts/gate_reset_bench.py $(1) $(GATE_DIR)/tb_$(1).sv \
	  $(addprefix $(GATE_PIECES)/,$(addsuffix .v,$(call gate_unit_builds,$(1)))) && \
	iverilog -g2012 -s tb_gate_unit -o $(GATE_DIR)/reset_$(1).vvp $(GATE_DIR)/tb_$(1).sv \
	  $(addprefix $(GATE_PIECES)/,$(addsuffix .v,$(call gate_unit_builds,$(1)))) $(GATE_MODELS) \
	  $(GATE_CELLS) 2> $(GATE_DIR)/reset_$(1).warnings && \
	vvp -n $(GATE_DIR)/reset_$(1).vvp | tee $(GATE_DIR)/reset_$(1).log

endef

gate-reset: gate-netlist
	mkdir -p $(GATE_DIR)
	$(foreach unit,$(GATE_UNITS),$(call gate_unit_reset,$(unit)))
	@failed=""; for unit in $(GATE_UNITS); do \
	  grep -qs "^gate_reset: $$unit PASS" $(GATE_DIR)/reset_$$unit.log || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "gate-reset: FAIL:$$failed"; exit 1; fi; \
	echo "gate-reset: every unit leaves reset with its control outputs known"

# Release the reset of the whole netlist in Icarus
gate-reset-top: gate-netlist
	mkdir -p $(GATE_DIR)
	iverilog -g2012 -s tb_gate_reset -o $(GATE_DIR)/reset.vvp $(CG_REPO)/dv/gate/tb_gate_reset.sv \
	  $(GATE_NETLIST) $(GATE_MODELS) $(GATE_CELLS)
	vvp -n $(GATE_DIR)/reset.vvp | tee $(GATE_DIR)/reset.log
	grep -q '^gate_reset: PASS' $(GATE_DIR)/reset.log

# Run open_loop_one on the netlist in the top-level bench
# The build is limited in time and memory, and a build that hits either limit fails.
gate-open-loop: gate-netlist
	mkdir -p $(GATE_DIR)/tb
	printf '%s\n' +define+CG_GATE_LEVEL +incdir+$(dir $(GATE_NETLIST)) $(CG_REPO)/rtl/pkg/cg_pkg.sv \
	  $(CG_REPO)/rtl/acq/cg_acq_pkg.sv \
	  $(GATE_NETLIST) $(GATE_MODELS) $(GATE_CELLS) > $(GATE_DIR)/tb.f
	ulimit -v $(GATE_MEMORY_KB) && timeout $(GATE_TIMEOUT) /usr/bin/time -v \
	  $(MAKE) --no-print-directory -C $(CG_REPO) -f dv/tb/Makefile FILELIST=$(GATE_DIR)/tb.f \
	  BUILD=$(GATE_DIR)/tb build 2>&1 | tee $(GATE_DIR)/build.log; test $${PIPESTATUS[0]} -eq 0
	cd $(GATE_DIR)/tb && ./cg_tb open_loop_one 1 | tee $(GATE_DIR)/open_loop_one.log; \
	  test $${PIPESTATUS[0]} -eq 0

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
