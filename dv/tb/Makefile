# Top-level testbench

ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
RTL_ROOT ?= $(ROOT)
BUILD ?= $(ROOT)/build/tb
VERILATOR ?= verilator
BUILD_JOBS ?= 2
TEST_JOBS ?= 4
TEST ?= all
SEED ?= 1
OUTPUT_SPLIT ?= 5000
CXX_OPT ?= -O2
X_ASSIGN ?= unique
THREADS ?= 1

# Optimization of the run-once code (constructors and the initial settle)
# The coverage build compiles it with -O0, because some of its files take
# minutes at -O1 and run only once.
SLOW_OPT ?= -O1
CFLAGS_OPT ?= $(CXX_OPT)

# Second build for long runs, still with assertions and random initial values
# Extra threads only slow the bench down when CI runs a job on every core.
ifeq ($(VARIANT),fast)
  THREADS := 1
  CXX_OPT := -O3
  X_ASSIGN := fast
endif
THREAD_FLAGS := $(if $(filter-out 1,$(THREADS)),--threads $(THREADS))

# Compiler profile feedback: build with PGO=generate, run a closed-loop test
# from the build folder, then rebuild in the same folder with PGO=use
PGO ?=
PGO_DIR ?= $(BUILD)/pgo
# A function whose profile no longer matches only loses its feedback. That
# happens when the compiler cache gives the instrumented build an object
# compiled from the same source in another folder.
PGO_USE_CFLAGS := -fprofile-use=$(PGO_DIR) -fprofile-partial-training -Wno-missing-profile \
                  -Wno-error=coverage-mismatch
PGO_CFLAGS := $(if $(filter generate,$(PGO)),-fprofile-generate=$(PGO_DIR)) \
              $(if $(filter use,$(PGO)),$(PGO_USE_CFLAGS))
PGO_LDFLAGS := $(if $(filter generate,$(PGO)),-fprofile-generate=$(PGO_DIR))

FILELIST := $(RTL_ROOT)/rtl/cg_top_sim.f
RTL_SRC := $(wildcard $(RTL_ROOT)/rtl/*.f $(RTL_ROOT)/rtl/*/*.f $(RTL_ROOT)/rtl/*/*.sv $(RTL_ROOT)/dv/models/*.sv)
MODEL_SRC := $(sort $(wildcard $(ROOT)/dv/model/cg_*.cpp))
TB_SRC := $(sort $(wildcard $(ROOT)/dv/tb/*.cpp)) \
          $(sort $(wildcard $(ROOT)/dv/tests/*.cpp))
TB_HDR := $(wildcard $(ROOT)/dv/tb/*.h $(ROOT)/dv/tests/*.h $(ROOT)/dv/model/*.h $(ROOT)/dv/cover/*.h $(ROOT)/dv/cover/*.sv)
BIN := $(BUILD)/cg_tb
TB_CFLAGS := -std=c++20 -I$(ROOT)/dv/tb -I$(ROOT)/dv/tests -I$(ROOT)/dv/model

# Tests, model and stimulus never include the design's headers, so they are
# compiled once, outside Verilator, with flags of their own. Every build of
# the bench (both passes of the profile-fed build, the coverage build and
# the planted-fault copies) then links the same objects, or takes them from
# the compiler cache.
BENCH_OPT ?= -O2
DESIGN_SRC := $(ROOT)/dv/tb/harness.cpp $(ROOT)/dv/tb/main.cpp
BENCH_SRC := $(filter-out $(DESIGN_SRC),$(TB_SRC)) $(MODEL_SRC)
BENCH_OBJ := $(patsubst $(ROOT)/%.cpp,$(BUILD)/bench/%.o,$(BENCH_SRC))
BENCH_LIB := $(BUILD)/bench/libbench.a

# Assertions on and X replaced by random values; the harness also draws the
# initial flop values from the test seed
# The model is split into many small files, so the compile runs in parallel and
# a build that differs in one module, such as a planted fault, reuses most of
# the cached objects.
VFLAGS := --cc --exe --build -O3 --assert --x-assign $(X_ASSIGN) --x-initial unique $(THREAD_FLAGS) \
          --top-module tb_top --no-timing -Wno-fatal -Wno-lint -Wno-style \
          --output-split $(OUTPUT_SPLIT) --output-groups 0 \
          -CFLAGS "$(CFLAGS_OPT) $(PGO_CFLAGS) $(TB_CFLAGS)" \
          $(if $(PGO_LDFLAGS),-LDFLAGS "$(PGO_LDFLAGS)") \
          -MAKEFLAGS "OPT_FAST=$(CXX_OPT) OPT_SLOW=$(SLOW_OPT) OPT_GLOBAL=$(CXX_OPT)" \
          -j $(BUILD_JOBS) -Mdir $(BUILD)/obj -o $(BIN)

.PHONY: build pgo test list clean bench-lib

build: $(BIN)

bench-lib: $(BENCH_LIB)

$(BUILD)/bench/%.o: $(ROOT)/%.cpp $(TB_HDR)
	@mkdir -p $(dir $@)
	$(OBJCACHE) $(CXX) $(BENCH_OPT) $(TB_CFLAGS) -c -o $@ $<

$(BENCH_LIB): $(BENCH_OBJ)
	rm -f $@
	ar rcs $@ $^

# Build with profile feedback in one folder: instrumented build, a short
# training run, then the final build from the profile, skipped when no
# source has changed since the last one
# The objects and precompiled headers are deleted between the builds because
# their rules do not depend on the compiler flags. The second build compiles
# the C++ that the first one generated, with the profile, and does not run
# Verilator again.
pgo: $(BUILD)/pgo.done

$(BUILD)/pgo.done: $(FILELIST) $(RTL_SRC) $(ROOT)/dv/tb/tb_top.sv $(TB_SRC) $(TB_HDR) $(MODEL_SRC) \
                   $(lastword $(MAKEFILE_LIST))
	rm -rf $@ $(BIN) $(PGO_DIR) $(BUILD)/obj/*.o $(BUILD)/obj/*.gch
	$(MAKE) -f $(lastword $(MAKEFILE_LIST)) BUILD=$(BUILD) PGO=generate build
	cd $(BUILD) && ./cg_tb open_loop_one 1 > pgo_training.log
	rm -f $(BIN) $(BUILD)/obj/*.o $(BUILD)/obj/*.a $(BUILD)/obj/*.gch
	$(MAKE) -C $(BUILD)/obj -f Vtb_top.mk -j $(BUILD_JOBS) \
	  VM_USER_CFLAGS="$(CXX_OPT) $(PGO_USE_CFLAGS) $(TB_CFLAGS)" VM_USER_LDLIBS=$(BENCH_LIB) \
	  OPT_FAST=$(CXX_OPT) OPT_SLOW=-O1 OPT_GLOBAL=$(CXX_OPT)
	touch $@

# Compile the bench library on every job first, because make test calls
# this makefile without -j
# The binary is removed first, because Verilator's makefile does not relink
# it when only the bench library has changed.
$(BIN): $(FILELIST) $(RTL_SRC) $(ROOT)/dv/tb/tb_top.sv $(TB_SRC) $(TB_HDR) $(MODEL_SRC)
	@mkdir -p $(BUILD)
	rm -f $(BIN)
	$(MAKE) -f $(lastword $(MAKEFILE_LIST)) -j $(BUILD_JOBS) bench-lib
	cd $(RTL_ROOT) && $(VERILATOR) $(VFLAGS) -f $(FILELIST) $(ROOT)/dv/tb/tb_top.sv $(DESIGN_SRC) $(BENCH_LIB)

test: $(BIN)
	$(BIN) --jobs $(TEST_JOBS) $(TEST) $(SEED)

list: $(BIN)
	$(BIN) --list

clean:
	rm -rf $(BUILD)
