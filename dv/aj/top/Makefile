RTL_DIR ?= $(abspath ../../../rtl)
BUILD_DIR ?= $(abspath ../../../build/verify/aj)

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

ifeq ($(AJ_SIM),)

.PHONY: all model sim
.DEFAULT_GOAL := all

all: model sim
	@status=0; \
	if [ ! -f $(BUILD_DIR)/results_model.xml ] || grep -q "<failure\|<error" $(BUILD_DIR)/results_model.xml; then \
	  echo "aj model: FAILED"; status=1; \
	else echo "aj model: passed"; fi; \
	result=$(BUILD_DIR)/results.xml; \
	if [ ! -f $$result ]; then echo "aj top: no results"; status=1; \
	elif grep -q "<failure\|<error" $$result; then echo "aj top: FAILED"; status=1; \
	else echo "aj top: passed"; fi; \
	exit $$status

model:
	@mkdir -p $(BUILD_DIR)
	-@cd $(AJ_DIR)/model && TMPDIR=/tmp python3 -m pytest -q -p no:cacheprovider \
	  --junitxml=$(BUILD_DIR)/results_model.xml test_model.py

sim:
	-@$(MAKE) --no-print-directory AJ_SIM=1 RTL_DIR=$(RTL_DIR) BUILD_DIR=$(BUILD_DIR)

else

TOPLEVEL_LANG = verilog
SIM = verilator
COCOTB_TOPLEVEL = tb_aj
COCOTB_TEST_MODULES ?= test_aj_regs,test_aj_stream,test_aj_random,test_aj_reset,test_aj_blank
SIM_BUILD = $(BUILD_DIR)/sim_build
COCOTB_RESULTS_FILE = $(BUILD_DIR)/results.xml
VERILOG_SOURCES = $(DV_DIR)/lib/cph_tb_player.sv $(abspath tb_aj.sv)
CUSTOM_COMPILE_DEPS = $(RTL_DIR)/cph_aj.f $(wildcard $(RTL_DIR)/aj/*.sv $(RTL_DIR)/common/*.sv*) \
	$(abspath tb_aj.vlt)

COMPILE_ARGS += -F $(RTL_DIR)/cph_aj.f --assert -Wno-fatal -Wno-lint -Wno-style
COMPILE_ARGS += --x-assign unique --x-initial unique
BUILD_ARGS += OPT_FAST=-O2 OPT_GLOBAL=-O2
COCOTB_PLUSARGS += +verilator+rand+reset+2 +verilator+seed+7
COCOTB_PLUSARGS += +adc_file=$(BUILD_DIR)/adc.hex +cmd_file=$(BUILD_DIR)/cmd.hex
COCOTB_PLUSARGS += +out_file=$(BUILD_DIR)/out.hex +log_file=$(BUILD_DIR)/log.hex
COCOTB_PLUSARGS += +irq_file=$(BUILD_DIR)/irq.hex
COCOTB_RANDOM_SEED ?= 1234

export AJ_BUILD_DIR = $(BUILD_DIR)
export PYTHONPATH := $(AJ_DIR)/top:$(AJ_DIR)/model:$(DV_DIR)/model:$(PYTHONPATH)
export TMPDIR = /tmp

include $(shell cocotb-config --makefiles)/Makefile.sim

# only the testbench top is reached from python
COMPILE_ARGS := $(filter-out --public-flat-rw,$(COMPILE_ARGS)) $(abspath tb_aj.vlt)

endif
