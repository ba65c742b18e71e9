RTL_DIR ?= $(abspath ../../../rtl)
BUILD_DIR ?= $(abspath ../../../build/code)

# coverage build
COVERAGE ?= 0
ifeq ($(COVERAGE),1)
COMPILE_ARGS += --coverage-line --coverage-user
SIM_ARGS += +verilator+coverage+file+$(SIM_BUILD)/coverage.dat
endif
# cocotb reads COVERAGE from the environment as its own python coverage switch
unexport COVERAGE

ENABLE_L2C ?= 1
ENABLE_L5 ?= 1
export ENABLE_L2C
export ENABLE_L5

SIM ?= verilator
TOPLEVEL_LANG = verilog
COCOTB_TOPLEVEL = cph_code
COCOTB_TEST_MODULES = test_cph_code

VERILOG_SOURCES = $(RTL_DIR)/pkg/cph_pkg.sv \
                  $(RTL_DIR)/code/cph_code_step.sv \
                  $(RTL_DIR)/code/cph_code.sv
VERILOG_INCLUDE_DIRS = $(RTL_DIR)/common

SIM_BUILD = $(BUILD_DIR)/sim_build_l2c$(ENABLE_L2C)_l5$(ENABLE_L5)
COCOTB_RESULTS_FILE = $(BUILD_DIR)/results_l2c$(ENABLE_L2C)_l5$(ENABLE_L5).xml

EXTRA_ARGS += --assert -Wno-fatal --x-assign unique --x-initial unique
EXTRA_ARGS += -GEnableL2c=$(ENABLE_L2C) -GEnableL5=$(ENABLE_L5)
COCOTB_PLUSARGS += +verilator+rand+reset+2 +verilator+seed+7

export PYTHONPATH := $(CURDIR):$(PYTHONPATH)
export TMPDIR ?= /tmp

include $(shell cocotb-config --makefiles)/Makefile.sim

# default build plus the builds without L2C and without L2C and L5
.PHONY: all_builds
all_builds:
	$(MAKE) ENABLE_L2C=1 ENABLE_L5=1
	$(MAKE) ENABLE_L2C=0 ENABLE_L5=1
	$(MAKE) ENABLE_L2C=0 ENABLE_L5=0

# chip-continuity properties of the formal harness, run as concurrent SVA on random stimulus
FORMAL_DIR ?= $(abspath ../../../formal/code)
CONTINUITY_BUILD = $(BUILD_DIR)/continuity

.PHONY: continuity
continuity:
	mkdir -p $(CONTINUITY_BUILD)
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  -I$(RTL_DIR)/common --top-module cph_code_fv_tb -Mdir $(CONTINUITY_BUILD) -o Vcontinuity \
	  $(RTL_DIR)/pkg/cph_pkg.sv $(RTL_DIR)/code/cph_code_step.sv $(RTL_DIR)/code/cph_code.sv \
	  $(FORMAL_DIR)/cph_code_fv.sv $(FORMAL_DIR)/cph_code_fv_tb.sv
	$(CONTINUITY_BUILD)/Vcontinuity +verilator+seed+5

# cocotb writes results.xml even when tests fail, so fail the run on any failure element
.PHONY: check
check: sim continuity
	@test -f $(COCOTB_RESULTS_FILE)
	@! grep -q -e "<failure" -e "<error" $(COCOTB_RESULTS_FILE)

.DEFAULT_GOAL := check
