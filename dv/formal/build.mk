# Simulation bench of the proof harnesses
#
# make -f dv/formal/build.mk formal_tb        build the bench
# make -f dv/formal/build.mk formal_tb_run    build and run it

FORMAL_TB_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
FORMAL_TB_ROOT := $(abspath $(FORMAL_TB_DIR)/../..)
FORMAL_TB_BUILD ?= $(FORMAL_TB_ROOT)/build/formal/tb
FORMAL_TB_JOBS ?= 2
VERILATOR ?= verilator

FORMAL_TB_RTL := \
  rtl/pkg/cg_pkg.sv \
  rtl/acq/cg_acq_pkg.sv \
  rtl/top/cg_dump_arb.sv \
  rtl/top/cg_dump_fifo.sv \
  rtl/common/cg_reset_sync.sv \
  rtl/common/cg_sync_2ff.sv \
  rtl/common/cg_async_fifo.sv \
  rtl/engine/cg_engine_pkg.sv \
  rtl/engine/cg_engine_pick.sv \
  rtl/engine/cg_engine_steps.sv \
  rtl/engine/cg_engine_regs.sv \
  $(filter-out rtl/pkg/cg_pkg.sv,$(shell cat $(FORMAL_TB_ROOT)/rtl/tlp/tlp.f)) \
  rtl/common/cg_ram_sp.sv \
  dv/models/fakeram7_2048x39.sv \
  dv/models/fakeram7_64x256.sv \
  dv/models/fakeram7_256x256.sv \
  -f rtl/record/record.f \
  dv/formal/cg_fv_dump.sv \
  dv/formal/cg_fv_fifo.sv \
  dv/formal/cg_fv_steps.sv \
  dv/formal/cg_fv_regs.sv \
  dv/formal/cg_fv_tlp.sv \
  dv/formal/cg_fv_rec.sv \
  dv/formal/cg_fv_rec_axi.sv \
  dv/formal/tb_formal.sv

FORMAL_TB_FLAGS := \
  --binary --timing --assert \
  --top-module tb_formal \
  -O3 --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style \
  -j $(FORMAL_TB_JOBS) \
  --Mdir $(FORMAL_TB_BUILD) -o Vtb_formal

FORMAL_TB_BIN := $(FORMAL_TB_BUILD)/Vtb_formal

.PHONY: formal_tb formal_tb_run $(FORMAL_TB_BIN)

formal_tb: $(FORMAL_TB_BIN)

# Rebuild every time; Verilator skips the work when nothing changed
$(FORMAL_TB_BIN):
	@echo "formal_tb: building in $(FORMAL_TB_BUILD)"
	@mkdir -p $(FORMAL_TB_BUILD)
	cd $(FORMAL_TB_ROOT) && $(VERILATOR) $(FORMAL_TB_FLAGS) $(FORMAL_TB_RTL)

formal_tb_run: $(FORMAL_TB_BIN)
	$(FORMAL_TB_BIN) +verilator+rand+reset+2
