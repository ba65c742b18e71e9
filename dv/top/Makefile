RTL_DIR ?= $(abspath ../../rtl)
BUILD_DIR ?= $(abspath ../../build/verify/top)

# coverage build
COVERAGE ?= 0
ifeq ($(COVERAGE),1)
COMPILE_ARGS += --coverage-line --coverage-user
SIM_ARGS += +verilator+coverage+file+$(SIM_BUILD)/coverage.dat
endif
# cocotb reads COVERAGE from the environment as its own python coverage switch
unexport COVERAGE

DV_DIR := $(abspath ..)

# top-level builds: default (all features) and l1 (no L2C, no L5)
TOP_BUILDS ?= default l1

ifeq ($(TOP_BUILD),)

.PHONY: all model $(TOP_BUILDS)
.DEFAULT_GOAL := all

all: model $(TOP_BUILDS)
	@status=0; \
	if [ ! -f $(BUILD_DIR)/results_model.xml ] || grep -q "<failure\|<error" $(BUILD_DIR)/results_model.xml; then \
	  echo "model: FAILED"; status=1; \
	else echo "model: passed"; fi; \
	for build in $(TOP_BUILDS); do \
	  result=$(BUILD_DIR)/$$build/results_$$build.xml; \
	  if [ ! -f $$result ]; then echo "top $$build: no results"; status=1; \
	  elif grep -q "<failure\|<error" $$result; then echo "top $$build: FAILED"; status=1; \
	  else echo "top $$build: passed"; fi; \
	done; exit $$status

model:
	@mkdir -p $(BUILD_DIR)
	-@cd $(DV_DIR)/model && TMPDIR=/tmp python3 -m pytest -q -p no:cacheprovider \
	  --junitxml=$(BUILD_DIR)/results_model.xml test_model.py

$(TOP_BUILDS):
	-@$(MAKE) --no-print-directory TOP_BUILD=$@ RTL_DIR=$(RTL_DIR) BUILD_DIR=$(BUILD_DIR)

else

TOPLEVEL_LANG = verilog
SIM = verilator
COCOTB_TOPLEVEL = tb_top
SIM_BUILD = $(BUILD_DIR)/$(TOP_BUILD)/sim_build
COCOTB_RESULTS_FILE = $(BUILD_DIR)/$(TOP_BUILD)/results_$(TOP_BUILD).xml
VERILOG_SOURCES = $(DV_DIR)/lib/cph_tb_player.sv $(DV_DIR)/lib/cph_tb_engine.sv $(abspath tb_top.sv)
VERILOG_INCLUDE_DIRS = $(DV_DIR)/lib
CUSTOM_COMPILE_DEPS = $(wildcard $(RTL_DIR)/*.f $(RTL_DIR)/*/*.sv $(RTL_DIR)/*/*.svh $(DV_DIR)/lib/*.svh) $(abspath tb_top.vlt)

ifeq ($(TOP_BUILD),l1)
FLIST := $(or $(wildcard $(RTL_DIR)/cph_l1.f),$(RTL_DIR)/cph.f)
COMPILE_ARGS += -GEnableL2c=0 -GEnableL5=0
COCOTB_TEST_MODULES = test_l1
else
FLIST := $(RTL_DIR)/cph.f
COCOTB_TEST_MODULES = test_top,test_top_more,test_top_visit,test_top_load,test_top_sync
endif

COMPILE_ARGS += -F $(FLIST) --assert -Wno-fatal -Wno-lint -Wno-style
COMPILE_ARGS += --x-assign unique --x-initial unique
BUILD_ARGS += OPT_FAST=-O2 OPT_GLOBAL=-O2
COCOTB_PLUSARGS += +verilator+rand+reset+2 +verilator+seed+7
COCOTB_PLUSARGS += +samples=$(BUILD_DIR)/$(TOP_BUILD)/samples.hex
COCOTB_RANDOM_SEED ?= 1234

export CPH_SAMPLE_FILE = $(BUILD_DIR)/$(TOP_BUILD)/samples.hex
export PYTHONPATH := $(DV_DIR)/top:$(DV_DIR)/track:$(DV_DIR)/lib:$(DV_DIR)/model:$(PYTHONPATH)
export TMPDIR = /tmp

include $(shell cocotb-config --makefiles)/Makefile.sim

# only the testbench top is reached from python, and dropping the global flag runs about four times faster
COMPILE_ARGS := $(filter-out --public-flat-rw,$(COMPILE_ARGS)) $(abspath tb_top.vlt)

endif
