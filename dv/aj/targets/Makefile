RTL_DIR ?= $(abspath ../../../rtl)
BUILD_DIR ?= $(abspath ../../../build/verify/aj-targets)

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

export PYTHONPATH := $(AJ_DIR)/targets:$(AJ_DIR)/top:$(AJ_DIR)/model:$(DV_DIR)/model:$(PYTHONPATH)
export NUMBA_CACHE_DIR = $(BUILD_DIR)/numba
export TMPDIR = /tmp

ifeq ($(AJ_SIM),)

.PHONY: all model sim
.DEFAULT_GOAL := all

# the long runs use the model, the RTL runs the first samples of every case
all: model sim
	@status=0; \
	if [ ! -f $(BUILD_DIR)/results_model.xml ] || grep -q "<failure\|<error" $(BUILD_DIR)/results_model.xml; then \
	  echo "aj targets: FAILED"; status=1; \
	else echo "aj targets: passed"; fi; \
	result=$(BUILD_DIR)/results.xml; \
	if [ ! -f $$result ]; then echo "aj targets rtl: no results"; status=1; \
	elif grep -q "<failure\|<error" $$result; then echo "aj targets rtl: FAILED"; status=1; \
	else echo "aj targets rtl: passed"; fi; \
	exit $$status

model:
	@mkdir -p $(BUILD_DIR)
	@rm -f $(BUILD_DIR)/results_model.xml
	-@python3 -m pytest -q -s -rA -p no:cacheprovider --junitxml=$(BUILD_DIR)/results_model.xml test_targets.py

sim:
	@rm -f $(BUILD_DIR)/results.xml
	-@$(MAKE) --no-print-directory AJ_SIM=1 RTL_DIR=$(RTL_DIR) BUILD_DIR=$(BUILD_DIR)

else

TOPLEVEL_LANG = verilog
SIM = verilator
COCOTB_TOPLEVEL = tb_aj
COCOTB_TEST_MODULES = test_match
SIM_BUILD = $(BUILD_DIR)/sim_build
COCOTB_RESULTS_FILE = $(BUILD_DIR)/results.xml
VERILOG_SOURCES = $(DV_DIR)/lib/cph_tb_player.sv $(AJ_DIR)/top/tb_aj.sv
CUSTOM_COMPILE_DEPS = $(RTL_DIR)/cph_aj.f $(wildcard $(RTL_DIR)/aj/*.sv $(RTL_DIR)/common/*.sv*) \
	$(AJ_DIR)/top/tb_aj.vlt

COMPILE_ARGS += -F $(RTL_DIR)/cph_aj.f --assert -Wno-fatal -Wno-lint -Wno-style
COMPILE_ARGS += --x-assign unique --x-initial unique
BUILD_ARGS += OPT_FAST=-O2 OPT_GLOBAL=-O2
COCOTB_PLUSARGS += +verilator+rand+reset+2 +verilator+seed+7
COCOTB_PLUSARGS += +adc_file=$(BUILD_DIR)/adc.hex +cmd_file=$(BUILD_DIR)/cmd.hex
COCOTB_PLUSARGS += +out_file=$(BUILD_DIR)/out.hex +log_file=$(BUILD_DIR)/log.hex
COCOTB_PLUSARGS += +irq_file=$(BUILD_DIR)/irq.hex
COCOTB_RANDOM_SEED ?= 2468

export AJ_BUILD_DIR = $(BUILD_DIR)

include $(shell cocotb-config --makefiles)/Makefile.sim

# only the testbench top is reached from python
COMPILE_ARGS := $(filter-out --public-flat-rw,$(COMPILE_ARGS)) $(AJ_DIR)/top/tb_aj.vlt

endif
