RTL_DIR ?= $(abspath ../../rtl)
BUILD_DIR ?= $(abspath ../../build/track)

# coverage build
COVERAGE ?= 0
ifeq ($(COVERAGE),1)
COMPILE_ARGS += --coverage-line --coverage-user
SIM_ARGS += +verilator+coverage+file+$(SIM_BUILD)/coverage.dat
endif
# cocotb reads COVERAGE from the environment as its own python coverage switch
unexport COVERAGE

DV_DIR := $(abspath ..)

TOPLEVEL_LANG = verilog
SIM = verilator
COCOTB_TOPLEVEL = tb_top
COCOTB_TEST_MODULES = test_track,test_coherent
SIM_BUILD = $(BUILD_DIR)/sim_build
COCOTB_RESULTS_FILE ?= $(BUILD_DIR)/results_track.xml
VERILOG_SOURCES = $(DV_DIR)/lib/cph_tb_player.sv $(DV_DIR)/lib/cph_tb_engine.sv $(DV_DIR)/top/tb_top.sv
VERILOG_INCLUDE_DIRS = $(DV_DIR)/lib
CUSTOM_COMPILE_DEPS = $(wildcard $(RTL_DIR)/*.f $(RTL_DIR)/*/*.sv $(RTL_DIR)/*/*.svh $(DV_DIR)/lib/*.svh) $(DV_DIR)/top/tb_top.vlt

COMPILE_ARGS += -F $(RTL_DIR)/cph.f --assert -Wno-fatal -Wno-lint -Wno-style
COMPILE_ARGS += --x-assign unique --x-initial unique
BUILD_ARGS += OPT_FAST=-O2 OPT_GLOBAL=-O2
COCOTB_PLUSARGS += +verilator+rand+reset+2 +verilator+seed+11
COCOTB_PLUSARGS += +samples=$(BUILD_DIR)/samples.hex
COCOTB_RANDOM_SEED ?= 4321

export CPH_SAMPLE_FILE = $(BUILD_DIR)/samples.hex
export PYTHONPATH := $(DV_DIR)/track:$(DV_DIR)/top:$(DV_DIR)/lib:$(DV_DIR)/model:$(PYTHONPATH)
export TMPDIR = /tmp

.DEFAULT_GOAL := check

.PHONY: check
check:
	@rm -f $(COCOTB_RESULTS_FILE)
	-@$(MAKE) --no-print-directory sim
	@if [ ! -f $(COCOTB_RESULTS_FILE) ]; then echo "track: no results"; exit 1; \
	elif grep -q "<failure\|<error" $(COCOTB_RESULTS_FILE); then echo "track: FAILED"; exit 1; \
	else echo "track: passed"; fi

include $(shell cocotb-config --makefiles)/Makefile.sim

# only the testbench top is reached from python, and dropping the global flag runs about four times faster
COMPILE_ARGS := $(filter-out --public-flat-rw,$(COMPILE_ARGS)) $(DV_DIR)/top/tb_top.vlt
