RTL_DIR ?= $(abspath ../../../rtl)
BUILD_DIR ?= $(abspath ../../../build/verify/aj-system)

# coverage build
COVERAGE ?= 0
ifeq ($(COVERAGE),1)
COMPILE_ARGS += --coverage-line --coverage-user
SIM_ARGS += +verilator+coverage+file+$(SIM_BUILD)/coverage.dat
endif
# cocotb reads COVERAGE from the environment as its own python coverage switch
unexport COVERAGE

AJ_DIR := $(abspath ..)
DV_DIR := $(abspath ../..)

TOPLEVEL_LANG = verilog
SIM = verilator
COCOTB_TOPLEVEL = tb_system
COCOTB_TEST_MODULES = test_system
SIM_BUILD = $(BUILD_DIR)/sim_build
COCOTB_RESULTS_FILE ?= $(BUILD_DIR)/results.xml
VERILOG_SOURCES = $(DV_DIR)/lib/cph_tb_player.sv $(DV_DIR)/lib/cph_tb_engine.sv $(abspath tb_system.sv)
VERILOG_INCLUDE_DIRS = $(DV_DIR)/lib
CUSTOM_COMPILE_DEPS = $(wildcard $(RTL_DIR)/*.f $(RTL_DIR)/*/*.sv $(RTL_DIR)/*/*.svh $(DV_DIR)/lib/*.svh) $(abspath tb_system.vlt)

COMPILE_ARGS += -F $(RTL_DIR)/cph.f -F $(RTL_DIR)/cph_aj.f --assert -Wno-fatal -Wno-lint -Wno-style
COMPILE_ARGS += --x-assign unique --x-initial unique
BUILD_ARGS += OPT_FAST=-O2 OPT_GLOBAL=-O2
COCOTB_PLUSARGS += +verilator+rand+reset+2 +verilator+seed+13
COCOTB_PLUSARGS += +samples=$(BUILD_DIR)/samples.hex
COCOTB_RANDOM_SEED ?= 1357

export CPH_SAMPLE_FILE = $(BUILD_DIR)/samples.hex
export PYTHONPATH := $(AJ_DIR)/top:$(AJ_DIR)/model:$(DV_DIR)/track:$(DV_DIR)/lib:$(DV_DIR)/model:$(PYTHONPATH)
export TMPDIR = /tmp

.DEFAULT_GOAL := check

.PHONY: check
check:
	@rm -f $(COCOTB_RESULTS_FILE)
	-@$(MAKE) --no-print-directory sim
	@if [ ! -f $(COCOTB_RESULTS_FILE) ]; then echo "aj system: no results"; exit 1; \
	elif grep -q "<failure\|<error" $(COCOTB_RESULTS_FILE); then echo "aj system: FAILED"; exit 1; \
	else echo "aj system: passed"; fi

include $(shell cocotb-config --makefiles)/Makefile.sim

# only the testbench top is reached from python
COMPILE_ARGS := $(filter-out --public-flat-rw,$(COMPILE_ARGS)) $(abspath tb_system.vlt)
