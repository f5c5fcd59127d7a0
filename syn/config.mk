# Chlef-GNSS flow configuration

# Locate the repository from this file
CG_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
CG_ROOT := $(abspath $(CG_SYN_DIR)/..)

# Pick the unit
# A build other than the unit itself is a variant for the stitched top, with its own parameters
# or with its sub-units left as black boxes.
UNIT ?= cg_top
CG_BUILD ?= $(UNIT)

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(CG_BUILD)
export VERILOG_TOP_PARAMS ?=

# Empty the units of a glue build, or cut them out of a layout partition
# slang refuses a black box with type parameters, so the units are elaborated and then emptied.
export CG_BOXES ?=
export CG_CUT ?=
ifneq ($(strip $(CG_BOXES) $(CG_CUT)),)
  export SYNTH_CANONICALIZE_TCL = $(CG_SYN_DIR)/synth_boxes.tcl
endif

# Expand the design file list
# Nested -f lists are read recursively, relative to the repository root. A missing list or
# source file stops the flow here rather than in the middle of elaboration.
CG_FILE_LIST ?= rtl/cg_top.f
CG_LIST_WORDS := $(shell cd $(CG_ROOT) && expand() { \
    if [ ! -f "$$1" ]; then echo "missing:$$1"; return; fi; \
    while read -r word name rest || [ -n "$$word" ]; do \
      case "$$word" in \
        (-f) expand "$$name" ;; \
        ("" | //* | \#*) ;; \
        (-* | +*) echo "option:$$word" ;; \
        (*) echo "$$word" ;; \
      esac; \
    done < "$$1"; \
  }; expand $(CG_FILE_LIST))
CG_BAD_WORDS := $(filter missing:% option:%,$(CG_LIST_WORDS))
ifneq ($(CG_BAD_WORDS),)
  $(error $(CG_FILE_LIST) has entries the flow cannot use: $(CG_BAD_WORDS))
endif
CG_SOURCES := $(addprefix $(CG_ROOT)/,$(CG_LIST_WORDS))
CG_MISSING := $(filter-out $(wildcard $(CG_SOURCES)),$(CG_SOURCES))
ifneq ($(CG_MISSING),)
  $(error source files in $(CG_FILE_LIST) not found: $(CG_MISSING))
endif

# Add the macro ports
# The macro has no RTL, so slang reads its port list from the blackbox and the flow takes the
# Liberty view.
export VERILOG_FILES = $(CG_SOURCES) $(CG_SYN_DIR)/fakeram7_2048x39_blackbox.v \
  $(CG_SYN_DIR)/fakeram7_256x256_blackbox.v $(CG_SYN_DIR)/fakeram7_64x256_blackbox.v
export SDC_FILE = $(CG_SYN_DIR)/constraints.sdc

# Read the RTL through slang
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# Synthesize the large units hierarchically
# Their sub-blocks are mapped one at a time, which keeps run time and memory down. The small
# units are flattened.
ifneq ($(filter $(CG_BUILD),cg_top cg_corr_engine cg_acq),)
  export SYNTH_HIERARCHICAL ?= 1
else
  export SYNTH_HIERARCHICAL ?= 0
endif

# Add the SRAM macros
CG_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256
export ADDITIONAL_LEFS = $(foreach macro,$(CG_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(CG_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Time setup at WC and hold at both corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Size the floorplan
export MACRO_PLACE_HALO = 2 2
CG_SPREAD_PARTS = cg_engine_acc_pilot cg_engine_acc_boc6 cg_engine_pipe cg_engine_regs \
  cg_engine_dump_buf cg_engine_meas
ifneq ($(strip $(CG_CUT)),)
  # Give the pins of a layout partition two layers each way
  # A cut leaves a port for every pin of the removed instances that the partition's own cells
  # drive or read.
  ifeq ($(CG_BUILD),cg_corr_engine_own)
    # Size the engine's own logic by its pins
    # Its three selects read the settings, commands and updates of every slot, which gives 6,363
    # ports for 568 um2 of cells. At 4 % the die was 119 um wide and the select fanout missed
    # setup by 44.6 ps, and the pins need about 90 um.
    export CORE_UTILIZATION ?= 6
  else ifeq ($(CG_BUILD),cg_tlp_own)
    # Fit the die to the coefficient macros, which are 166.6 um tall
    # Its 1,905 pins fit on M4 and M5. With M6 as well, global routing overflowed on M6 along
    # the edges.
    export CORE_UTILIZATION ?= 28
    export CORE_ASPECT_RATIO ?= 1.4
    export IO_PLACER_H ?= M4
    export IO_PLACER_V ?= M5
  else ifeq ($(CG_BUILD),cg_acq_own)
    # Leave room between the 16 snapshot and register macros
    # At 40 % a clock buffer could not be placed after clock-tree synthesis.
    export CORE_UTILIZATION ?= 30
  else
    export CORE_UTILIZATION ?= 40
  endif
  export PLACE_DENSITY ?= 0.60
  export IO_PLACER_H ?= M4 M6
  export IO_PLACER_V ?= M5 M7
else ifneq ($(filter $(UNIT),$(CG_SPREAD_PARTS)),)
  # Give the engine parts room to route
  # At 45 % utilization the boc6 accumulator part still had 4,550 detailed routing violations
  # after the first pass, and at 30 % both accumulator parts routed clean in five passes or
  # fewer. Cell padding, a lower density and spread pins left about as many violations after the
  # first pass, so they are not used. The update store keeps the defaults, at which it routed
  # clean and met timing.
  ifeq ($(UNIT),cg_engine_regs)
    # Size the registers part by its pins
    # Its 6,490 ports need a die perimeter of about 623 um, and at 30 % utilization the
    # perimeter is 517 um.
    export CORE_UTILIZATION ?= 20
  else
    export CORE_UTILIZATION ?= 30
  endif
  export PLACE_DENSITY ?= 0.50
else ifeq ($(UNIT),cg_frontend)
  # Spread the front end
  # At 45 % utilization its first layout had 7,475 detailed routing violations after a fifth of
  # the first pass, around the notch multipliers, and the router passed 11.9 GB.
  export CORE_UTILIZATION ?= 30
  export PLACE_DENSITY ?= 0.50
else ifeq ($(UNIT),cg_host_if)
  # Size the host interface by its pins
  # Its 1,382 ports need a perimeter of about 133 um at two tracks per pin, so the die is set by
  # the pins rather than by its 211 um2 of cells.
  export CORE_UTILIZATION ?= 12
  export PLACE_DENSITY ?= 0.60
else ifeq ($(UNIT),cg_dump_arb)
  # Size the dump arbiter by its pins, on two layers each way
  # Its four dump inputs and one output give 4,052 ports. On M4 and M5 alone they need a die of
  # 110 um, whose clock tree left 820 input paths short of hold by up to 190 ps, more than the
  # hold repair could mend. With M6 and M7 as well the die is 71 um and 106 buffers mend hold.
  export CORE_UTILIZATION ?= 15
  export PLACE_DENSITY ?= 0.60
  export IO_PLACER_H ?= M4 M6
  export IO_PLACER_V ?= M5 M7
else ifeq ($(UNIT),cg_dump_fifo)
  # Give the dump queue's pins two layers each way
  # Its input and output records give 1,622 ports.
  export CORE_UTILIZATION ?= 35
  export PLACE_DENSITY ?= 0.60
  export IO_PLACER_H ?= M4 M6
  export IO_PLACER_V ?= M5 M7
else ifeq ($(UNIT),cg_code_mem)
  # Fit the die to the four macros
  # Each macro is 166.6 um tall with its pins along one side. At 30 % utilization the die was
  # 218 um wide, the clock reached the flops after 356 ps at WC, and the hold repair of the
  # input paths stopped at its buffer limit.
  export CORE_UTILIZATION ?= 55
  export CORE_ASPECT_RATIO ?= 1.4
  export PLACE_DENSITY ?= 0.60
else ifeq ($(UNIT),cg_top)
  export CORE_UTILIZATION ?= 30
  export PLACE_DENSITY ?= 0.55
else
  export CORE_UTILIZATION ?= 45
  export PLACE_DENSITY ?= 0.60
endif
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN ?= 2

# Repair hold after the clock tree with a larger buffer allowance
# The units with macros or with a thousand ports or more have large dies for their cells, so
# their clock trees are long against the 5 % minimum input delay.
# The layout partitions are repaired the same way, because their ports are set by the cut.
CG_HOLD_UNITS = cg_code_mem cg_dump_arb cg_dump_fifo cg_chan_ctrl cg_rec_writer
ifneq ($(filter $(UNIT),$(CG_HOLD_UNITS))$(strip $(CG_CUT)),)
  export CG_HOLD_BUFFER_PERCENT ?= 60
  export SKIP_CTS_REPAIR_TIMING = 1
  export POST_CTS_TCL = $(CG_SYN_DIR)/cts_repair.tcl
endif
