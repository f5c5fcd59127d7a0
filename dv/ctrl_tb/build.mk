# Channel controller smoke bench
#
# make -f dv/ctrl_tb/build.mk ctrl_tb        build the bench
# make -f dv/ctrl_tb/build.mk ctrl_tb_run    build and run it

CTRL_TB_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
CTRL_TB_ROOT := $(abspath $(CTRL_TB_DIR)/../..)
CTRL_TB_RTL_ROOT ?= $(CTRL_TB_ROOT)
CTRL_TB_BUILD ?= $(CTRL_TB_ROOT)/build/ctrl_tb
CTRL_TB_JOBS ?= 2
VERILATOR ?= verilator

CTRL_TB_RTL := \
  -f rtl/loop/ctrl_elab.f \
  dv/models/fakeram7_64x256.sv \
  dv/models/fakeram7_256x256.sv \
  rtl/loop/cg_lock_log_pkg.sv \
  rtl/loop/cg_lock_norm.sv \
  rtl/loop/cg_lock_div.sv \
  rtl/loop/cg_lock_est.sv \
  $(CTRL_TB_ROOT)/dv/ctrl_tb/tb_ctrl.sv

CTRL_TB_FLAGS := \
  --binary --timing --assert \
  --top-module tb_ctrl \
  --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style \
  -j $(CTRL_TB_JOBS) \
  --Mdir $(CTRL_TB_BUILD) -o Vtb_ctrl

CTRL_TB_BIN := $(CTRL_TB_BUILD)/Vtb_ctrl

.PHONY: ctrl_tb ctrl_tb_run $(CTRL_TB_BIN)

ctrl_tb: $(CTRL_TB_BIN)

# Rebuild every time; Verilator skips the work when nothing changed
$(CTRL_TB_BIN):
	@echo "ctrl_tb: building in $(CTRL_TB_BUILD)"
	@mkdir -p $(CTRL_TB_BUILD)
	cd $(CTRL_TB_RTL_ROOT) && $(VERILATOR) $(CTRL_TB_FLAGS) $(CTRL_TB_RTL)

ctrl_tb_run: $(CTRL_TB_BIN)
	$(CTRL_TB_BIN) +verilator+rand+reset+2 +verilator+quiet
