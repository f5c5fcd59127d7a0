# Synthesis and layout targets

CG_REPO := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

SYN_WORK ?= $(abspath $(CG_REPO)/..)/build/syn
SYN_UNITS ?= cg_frontend cg_timebase cg_host_if cg_code_mem cg_dump_arb cg_replica cg_corr_engine \
  cg_tlp cg_rec_writer cg_acq_fft cg_acq
ENGINE_PARTS ?= cg_engine_acc_pilot cg_engine_acc_boc6 cg_engine_pipe cg_engine_regs \
  cg_engine_dump_buf cg_engine_update cg_engine_meas

# Layout units
# Every unit of cg_top is laid out alone, the largest first, and the engine by its parts. The
# TLP, the acquisition engine and the logic of cg_top and of the engine top outside their units
# are laid out as the partitions and units below. pnr also fails on every entry of PNR_UNBUILT,
# which has no layout.
PNR_UNITS ?= cg_engine_pipe cg_engine_regs cg_chan_ctrl cg_acq_corr cg_tlp_regfile_bank \
  cg_frontend cg_acq_fft_0_3 cg_acq_fft_4_6 cg_acq_fft_7_9 cg_acq_fft_10_12 cg_replica \
  cg_acq_search_own cg_engine_acc_pilot cg_rec_writer cg_dump_fifo cg_acq_decim_front \
  cg_acq_decim_back cg_engine_acc_boc6 cg_acq_sum_own cg_tlp_own cg_engine_dump_buf \
  cg_engine_meas cg_acq_decim_mac cg_acq_cand cg_acq_detect cg_tlp_alu cg_dump_arb \
  cg_timebase cg_engine_update cg_tlp_cordic cg_tlp_div cg_acq_own cg_code_mem cg_tlp_mul \
  cg_corr_engine_own cg_host_if cg_top_own
PNR_UNBUILT ?= cg_lock_est

# Share the machine between layouts
# The registers part peaked at 18.7 GB in detailed routing, so one layout runs for every 20 GB
# of memory, and the cores are split between them.
ifndef PNR_JOBS
  PNR_JOBS := $(shell awk '/^MemTotal:/ { jobs = int($$2 / 20000000); print (jobs < 1) ? 1 : jobs }' /proc/meminfo)
endif
ifndef SYN_CORES
  SYN_CORES := $(shell echo $$(( $$(nproc) / $(PNR_JOBS) > 0 ? $$(nproc) / $(PNR_JOBS) : 1 )))
endif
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

# Units laid out inside the TLP and the decimator
# The two context banks of the TLP are the same module without parameters, so one layout stands
# for both, and so do the two multipliers. The decimator itself holds only its three parts.
TLP_UNITS = cg_tlp_regfile_bank cg_tlp_alu cg_tlp_cordic cg_tlp_div cg_tlp_mul
DECIM_UNITS = cg_acq_decim_front cg_acq_decim_back cg_acq_decim_mac

# Layout partitions
# A partition is a unit with some of its instances cut out, and the pins of those instances
# become its ports. Each cut pattern names the module of the instances and their path from the
# unit, with ? for the $ between them and for the brackets of a generate scope. The FFT is laid
# out as four partitions of its stages, and each holds the FFT's own counters as well.
FFT_STAGES = 0 1 2 3 4 5 6 7 8 9 10 11 12
FFT_TWIDDLE_STAGES = 1 3 5 7 9 11
fft_stage_cut = cg_acq_fft_bf?cg_acq_fft.gen_stage?$(1)?.u_butterfly \
  $(if $(filter $(1),$(FFT_TWIDDLE_STAGES)),cg_acq_fft_twiddle?cg_acq_fft.gen_stage?$(1)?.gen_twiddle.u_twiddle)
fft_keep = $(foreach stage,$(filter-out $(1),$(FFT_STAGES)),$(call fft_stage_cut,$(stage)))

define partition
build_unit.$(1) := $(2)
build_cut.$(1) := $(3)
endef
$(eval $(call partition,cg_top_own,cg_top,$(foreach unit,$(TOP_UNITS) cg_corr_engine cg_dump_fifo,$(unit)?cg_top.*)))
$(eval $(call partition,cg_corr_engine_own,cg_corr_engine,$(foreach part,$(ENGINE_BLOCKS) cg_engine_update,$(part)?cg_corr_engine.*)))
$(eval $(call partition,cg_tlp_own,cg_tlp,$(foreach unit,$(TLP_UNITS),$(unit)?cg_tlp.*)))
$(eval $(call partition,cg_acq_own,cg_acq,cg_acq_search?cg_acq.* $(foreach unit,$(DECIM_UNITS),$(unit)?cg_acq.*)))
$(eval $(call partition,cg_acq_search_own,cg_acq_search,$(foreach unit,cg_acq_fft cg_acq_sum cg_acq_cand cg_acq_detect,$(unit)?cg_acq_search.*)))
$(eval $(call partition,cg_acq_sum_own,cg_acq_sum,cg_acq_corr?cg_acq_sum.*))
$(eval $(call partition,cg_acq_fft_0_3,cg_acq_fft,$(call fft_keep,0 1 2 3)))
$(eval $(call partition,cg_acq_fft_4_6,cg_acq_fft,$(call fft_keep,4 5 6)))
$(eval $(call partition,cg_acq_fft_7_9,cg_acq_fft,$(call fft_keep,7 8 9)))
$(eval $(call partition,cg_acq_fft_10_12,cg_acq_fft,$(call fft_keep,10 11 12)))

build_unit = $(or $(build_unit.$(1)),$(1))
build_flags = UNIT=$(call build_unit,$(1)) CG_BUILD=$(1) WORK_HOME=$(SYN_WORK)/$(1) \
  VERILOG_TOP_PARAMS="$(build_params.$(1))" CG_BOXES="$(build_boxes.$(1))" \
  CG_CUT="$(build_cut.$(1))" CG_FILE_LIST=$(call unit_file_list,$(call build_unit,$(1)))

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
# $(1) is the unit and $(2) the stage, synth, final or retime.
define syn_timing
	rm -f $(SYN_WORK)/$(1)/cg_timing_$(2).rpt
	cd $(SYN_WORK)/$(1) && CG_TIMING_STAGE=$(2) \
	  CG_TIMING_REPORT=$(SYN_WORK)/$(1)/cg_timing_$(2).rpt \
	  $(SYN_FLOW) $(call build_flags,$(1)) run RUN_SCRIPT=$(CG_REPO)/syn/unit_timing.tcl \
	  RUN_LOG_NAME_STEM=cg_timing_$(2)
endef

.PHONY: synth synth-whole gate-netlist gate-reset gate-reset-top gate-build gate-build-hier \
  gate-open-loop gate-reset-random gate-tb-model synth-units synth-engine-parts pnr pnr-table flow-check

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
GATE_TIMEOUT ?= 5400
GATE_RUN_TIMEOUT ?= 14400
GATE_MEMORY_KB ?= 6000000
GATE_FREE_GB ?= 8
GATE_FREE_WAIT ?= 1800
GATE_JOBS ?= 2
GATE_NICE ?= 5
GATE_CXX_OPT ?= -O0
GATE_SPLIT ?= 20000
GATE_OBJCACHE ?=
GATE_SEEDS ?= 1 2 3 4
GATE_TB = $(GATE_DIR)/tb
GATE_LIMITS = ulimit -v $(GATE_MEMORY_KB) && nice -n $(GATE_NICE)

gate-netlist: flow-check
	@test -s $(GATE_NETLIST) || { echo "gate: $(GATE_NETLIST) is missing, run make synth"; exit 1; }
	@test -s $(dir $(GATE_NETLIST))cg_gate_taps.svh || { echo "gate: tap macros are missing"; exit 1; }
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
	$(CG_REPO)/scripts/gate_free_memory.sh $(GATE_FREE_GB) $(GATE_FREE_WAIT)
	$(GATE_LIMITS) iverilog -g2012 -s tb_gate_reset -o $(GATE_DIR)/reset.vvp \
	  $(CG_REPO)/dv/gate/tb_gate_reset.sv $(GATE_NETLIST) $(GATE_MODELS) $(GATE_CELLS)
	$(GATE_LIMITS) vvp -n $(GATE_DIR)/reset.vvp | tee $(GATE_DIR)/reset.log
	grep -q '^gate_reset: PASS' $(GATE_DIR)/reset.log

# Build the top-level testbench on the netlist, one Verilator library per unit
# Verilator cannot hold the whole netlist in GATE_MEMORY_KB, not even to parse it for its own
# hierarchical mode, so every unit of cg_top is made a library of its own from its netlist alone,
# and the bench is built on the glue netlist and the wrappers of those libraries. The engine
# parts are made once and shared by the four engines. The build stops at GATE_TIMEOUT seconds
# or GATE_MEMORY_KB of virtual memory in any process, and either limit fails it.
GATE_LIB = $(GATE_TB)/lib
GATE_SRC = $(GATE_TB)/src
GATE_PARTS = $(ENGINE_BLOCKS) $(addprefix cg_engine_update_e,$(ENGINE_INDICES))
GATE_ENGINES = $(addprefix cg_corr_engine_e,$(ENGINE_INDICES))
gate_lib = $(GATE_LIB)/$(1)/lib$(1).a
gate_wrapper = $(GATE_LIB)/$(1)/$(1).sv
gate_engine_parts = $(ENGINE_BLOCKS) cg_engine_update_$(lastword $(subst _, ,$(1)))
gate_reverse = $(if $(1),$(call gate_reverse,$(wordlist 2,$(words $(1)),$(1))) $(firstword $(1)))

# Split the large units further, one library per submodule of GATE_SPLIT_CELLS cells or more
# The acquisition engine in one Verilator run would take more than GATE_MEMORY_KB.
GATE_SPLIT_UNITS ?= cg_acq
GATE_SPLIT_CELLS ?= 5000
ifneq ($(filter gate-build gate-open-loop gate-reset-random gate-tb-model $(GATE_TB)/%,$(MAKECMDGOALS)),)
-include $(foreach unit,$(GATE_SPLIT_UNITS),$(GATE_SRC)/$(unit).mk)
endif
$(GATE_SRC)/%.mk: $(GATE_PIECES)/%.v
	mkdir -p $(GATE_SRC)
	$(CG_REPO)/scripts/gate_split.py $* $< $(GATE_SPLIT_CELLS) $(GATE_SRC)
GATE_SUBLIBS = $(foreach unit,$(GATE_SPLIT_UNITS),$(filter-out $(unit),$(gate_split.$(unit))))
GATE_LIB_UNITS = $(GATE_PARTS) $(GATE_ENGINES) $(TOP_UNITS) $(GATE_SUBLIBS)
gate_lib_inputs = $(or $(gate_source.$(1)),$(GATE_PIECES)/$(1).v) \
  $(if $(filter $(GATE_ENGINES),$(1)),$(foreach part,$(call gate_engine_parts,$(1)),$(call gate_wrapper,$(part)))) \
  $(foreach below,$(gate_below.$(1)),$(call gate_wrapper,$(below)))
GATE_VFLAGS = --cc --build -j 1 -O3 --x-assign unique --x-initial unique --no-timing -Wno-fatal \
  -Wno-lint -Wno-style --output-split $(GATE_SPLIT) --output-groups 0 -CFLAGS "$(GATE_CXX_OPT)" \
  -MAKEFLAGS "OPT_FAST=$(GATE_CXX_OPT) OPT_SLOW=-O0 OPT_GLOBAL=$(GATE_CXX_OPT)"

define gate_lib_rule
$(call gate_lib,$(1)): $(call gate_lib_inputs,$(1))
	@echo "gate-build: verilating $(1)"
	rm -rf $(GATE_LIB)/$(1)
	mkdir -p $(GATE_LIB)/$(1)
	cd $(GATE_LIB)/$(1) && OBJCACHE=$(GATE_OBJCACHE) /usr/bin/time -v -o $(GATE_LIB)/$(1).time \
	  verilator $(GATE_VFLAGS) --lib-create $(1) --prefix V$(1) --top-module $(1) -Mdir . \
	  $$^ $(GATE_MODELS) $(GATE_CELLS) > $(GATE_LIB)/$(1).log 2>&1 || \
	  { tail -n 20 $(GATE_LIB)/$(1).log; echo "gate-build: FAIL, $(1) did not build"; exit 1; }
	@echo "gate-build: $(1) done"

$(call gate_wrapper,$(1)): $(call gate_lib,$(1)) ;

endef
$(foreach unit,$(GATE_LIB_UNITS),$(eval $(call gate_lib_rule,$(unit))))

# Link every library ahead of the libraries that it calls
GATE_TB_FILES = $(GATE_PIECES)/cg_top_glue.v \
  $(foreach unit,$(TOP_UNITS) $(GATE_ENGINES),$(call gate_wrapper,$(unit))) $(GATE_CELLS) \
  $(foreach unit,$(GATE_ENGINES) $(GATE_PARTS) $(TOP_UNITS) $(call gate_reverse,$(GATE_SUBLIBS)), \
    $(call gate_lib,$(unit)))

# Build the testbench model on the libraries
# The testbench makefile follows its file list but not the libraries or the glue netlist named in
# it, so the list is touched whenever one of them is newer than the model.
gate-tb-model: $(foreach unit,$(GATE_LIB_UNITS),$(call gate_lib,$(unit)))
	printf '%s\n' +define+CG_GATE_LEVEL +incdir+$(dir $(GATE_NETLIST)) \
	  $(CG_REPO)/rtl/pkg/cg_pkg.sv $(CG_REPO)/rtl/acq/cg_acq_pkg.sv $(GATE_TB_FILES) > $(GATE_TB)/tb.f.new
	cmp -s $(GATE_TB)/tb.f.new $(GATE_TB)/tb.f || mv $(GATE_TB)/tb.f.new $(GATE_TB)/tb.f
	for input in $(GATE_PIECES)/cg_top_glue.v $(foreach unit,$(GATE_LIB_UNITS),$(call gate_lib,$(unit))); do \
	  test $$input -ot $(GATE_TB)/cg_tb 2>/dev/null || touch $(GATE_TB)/tb.f; \
	done
	@echo "gate-build: verilating the testbench on the glue netlist"
	$(MAKE) --no-print-directory -C $(CG_REPO) -f dv/tb/Makefile FILELIST=$(GATE_TB)/tb.f \
	  BUILD=$(GATE_TB) BUILD_JOBS=$(GATE_JOBS) CXX_OPT=$(GATE_CXX_OPT) SLOW_OPT=-O0 \
	  OBJCACHE=$(GATE_OBJCACHE) build

gate-build: gate-netlist
	mkdir -p $(GATE_LIB)
	$(CG_REPO)/scripts/gate_free_memory.sh $(GATE_FREE_GB) $(GATE_FREE_WAIT)
	@echo "gate-build: $(words $(GATE_LIB_UNITS)) libraries, $(GATE_JOBS) jobs, $(GATE_MEMORY_KB) kB and $(GATE_TIMEOUT) s at most"
	set -o pipefail; $(GATE_LIMITS) timeout $(GATE_TIMEOUT) /usr/bin/time -v -o $(GATE_TB)/build.time \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j $(GATE_JOBS) gate-tb-model \
	  2>&1 | tee $(GATE_TB)/build.log
	$(CG_REPO)/scripts/gate_build_figures.sh $(GATE_TB)/build.time $(GATE_LIB)/*.time

# Build the same testbench in Verilator's hierarchical mode, one block per unit module
# This build fails here, because the first Verilator run parses the whole netlist and needs more
# than GATE_MEMORY_KB. It is kept to measure that limit.
gate-build-hier: gate-netlist
	mkdir -p $(GATE_DIR)/hier
	$(CG_REPO)/scripts/gate_hier_blocks.py $(GATE_NETLIST) $(GATE_DIR)/hier/blocks.vlt
	printf '%s\n' +define+CG_GATE_LEVEL +incdir+$(dir $(GATE_NETLIST)) $(GATE_DIR)/hier/blocks.vlt \
	  $(CG_REPO)/rtl/pkg/cg_pkg.sv $(CG_REPO)/rtl/acq/cg_acq_pkg.sv \
	  $(GATE_NETLIST) $(GATE_MODELS) $(GATE_CELLS) > $(GATE_DIR)/hier/tb.f
	$(CG_REPO)/scripts/gate_free_memory.sh $(GATE_FREE_GB) $(GATE_FREE_WAIT)
	set -o pipefail; $(GATE_LIMITS) timeout $(GATE_TIMEOUT) /usr/bin/time -v -o $(GATE_DIR)/hier/build.time \
	  $(MAKE) --no-print-directory -C $(CG_REPO) -f dv/tb/Makefile FILELIST=$(GATE_DIR)/hier/tb.f \
	  BUILD=$(GATE_DIR)/hier BUILD_JOBS=$(GATE_JOBS) VERILATOR="verilator --hierarchical" \
	  CXX_OPT=$(GATE_CXX_OPT) SLOW_OPT=-O0 build 2>&1 | tee $(GATE_DIR)/hier/build.log
	$(CG_REPO)/scripts/gate_build_figures.sh $(GATE_DIR)/hier/build.time

# Run open_loop_one on the netlist
# The harness compares every dump, loop result and record with the model as the RTL tests do.
gate-open-loop: gate-build
	@echo "gate-open-loop: open_loop_one seed 1, $(GATE_RUN_TIMEOUT) s at most"
	cd $(GATE_TB) && set -o pipefail && $(GATE_LIMITS) timeout $(GATE_RUN_TIMEOUT) \
	  ./cg_tb open_loop_one 1 2>&1 | tee $(GATE_DIR)/open_loop_one.log
	grep -q '^\[open_loop_one\] PASS' $(GATE_DIR)/open_loop_one.log
	grep -q '^1 passed, 0 failed$$' $(GATE_DIR)/open_loop_one.log

# Release the reset of the whole netlist from random state on the Verilator build
# Verilator has two states, so each seed starts every flop and macro word from other values, and
# the control outputs must follow the same course on every seed.
gate-reset-random: gate-build
	$(MAKE) --no-print-directory -C $(GATE_TB)/obj -f Vtb_top.mk -f $(CG_REPO)/dv/gate/gate_reset.mk \
	  GATE_SOURCE=$(CG_REPO)/dv/gate gate_reset
	rm -f $(GATE_DIR)/reset_seed_*.log
	set -o pipefail; for seed in $(GATE_SEEDS); do \
	  ($(GATE_LIMITS) timeout 1800 $(GATE_TB)/obj/gate_reset $$seed) 2>&1 | \
	    tee $(GATE_DIR)/reset_seed_$$seed.log || exit 1; \
	done
	$(CG_REPO)/scripts/gate_reset_compare.py $(addprefix $(GATE_DIR)/reset_seed_,$(addsuffix .log,$(GATE_SEEDS)))

# Lay out every unit
# A failing unit does not stop the others, and the target fails at the end.
pnr: flow-check
	-$(MAKE) --no-print-directory -k -j $(PNR_JOBS) -f $(firstword $(MAKEFILE_LIST)) \
	  $(addprefix pnr-,$(PNR_UNITS))
	@failed=""; \
	for unit in $(PNR_UNITS); do \
	  test -f $(SYN_WORK)/$$unit/pnr.pass || failed="$$failed $$unit"; \
	done; \
	status=0; \
	if [ -n "$$failed" ]; then echo "pnr: failed:$$failed"; status=1; fi; \
	if [ -n "$(strip $(PNR_UNBUILT))" ]; then echo "pnr: not laid out: $(strip $(PNR_UNBUILT))"; status=1; fi; \
	if [ $$status -eq 0 ]; then echo "pnr: every unit routed and timed"; fi; \
	exit $$status

pnr-%: flow-check
	@echo "pnr: $* in $(SYN_WORK)/$*, $(SYN_CORES) cores"
	mkdir -p $(SYN_WORK)/$*
	rm -f $(SYN_WORK)/$*/pnr.pass
	cd $(SYN_WORK)/$* && $(SYN_FLOW) $(call build_flags,$*) finish
	$(call syn_timing,$*,final)
	$(CG_REPO)/scripts/timing_summary.sh --require-met $(SYN_WORK)/$*/cg_timing_final.rpt
	touch $(SYN_WORK)/$*/pnr.pass

# Time a finished layout against the present constraints
retime-%: flow-check
	@test -s $(SYN_WORK)/$*/results/asap7/$*/base/6_final.odb || \
	  { echo "retime: $* has no finished layout in $(SYN_WORK)/$*"; exit 1; }
	$(call syn_timing,$*,retime)
	$(CG_REPO)/scripts/timing_summary.sh --require-met $(SYN_WORK)/$*/cg_timing_retime.rpt

# Tabulate the layout figures of every unit with a build folder
pnr-table:
	@if [ -z "$(PNR_TABLE_UNITS)" ]; then echo "pnr-table: no unit folder in $(SYN_WORK)"; exit 1; fi
	$(CG_REPO)/scripts/pnr_table.py $(addprefix $(SYN_WORK)/,$(PNR_TABLE_UNITS))
