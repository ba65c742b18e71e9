RTL_DIR ?= $(abspath ../../../rtl)
BUILD_DIR ?= $(abspath ../../../build/loop)

# coverage build
COVERAGE ?= 0
ifeq ($(COVERAGE),1)
COMPILE_ARGS += --coverage-line --coverage-user
SIM_ARGS += +verilator+coverage+file+$(SIM_BUILD)/coverage.dat
endif
# cocotb reads COVERAGE from the environment as its own python coverage switch
unexport COVERAGE

SIM ?= verilator
TOPLEVEL_LANG = verilog
TOPLEVEL = tb_loop
COCOTB_TEST_MODULES = test_loop
SIM_BUILD = $(BUILD_DIR)/sim_build
COCOTB_RESULTS_FILE = $(BUILD_DIR)/results.xml

VERILOG_SOURCES = \
	$(RTL_DIR)/pkg/cph_pkg.sv \
	$(RTL_DIR)/loop/cph_loop_pkg.sv \
	$(RTL_DIR)/common/cph_ram_sp.sv \
	$(RTL_DIR)/common/cph_ram_1r1w.sv \
	$(RTL_DIR)/loop/cph_loop_mul.sv \
	$(RTL_DIR)/loop/cph_loop_div.sv \
	$(RTL_DIR)/loop/cph_loop_cordic.sv \
	$(RTL_DIR)/loop/cph_loop_intake.sv \
	$(RTL_DIR)/loop/cph_loop_sync.sv \
	$(RTL_DIR)/loop/cph_loop_cn0.sv \
	$(RTL_DIR)/loop/cph_loop_seq.sv \
	$(RTL_DIR)/loop/cph_loop_filter.sv \
	$(RTL_DIR)/loop/cph_loop_core.sv \
	$(RTL_DIR)/loop/cph_loop_regs.sv \
	$(RTL_DIR)/loop/cph_loop.sv \
	$(CURDIR)/tb_loop.sv

COMPILE_ARGS += --timing --assert -I$(RTL_DIR)/common -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique -O3
COCOTB_PLUSARGS += +verilator+rand+reset+2 +verilator+seed+7 \
	+noise_file=$(BUILD_DIR)/noise.mem +result_file=$(BUILD_DIR)/result.txt

export LOOP_BUILD_DIR := $(BUILD_DIR)
export PYTHONPATH := $(abspath ../../lib):$(abspath ../../model):$(CURDIR):$(PYTHONPATH)
export TMPDIR ?= /tmp

.DEFAULT_GOAL := check

include $(shell cocotb-config --makefiles)/Makefile.sim

# cocotb leaves the exit code at zero when a test fails
.PHONY: check
check: sim
	@test -f $(COCOTB_RESULTS_FILE)
	@! grep -q "<failure" $(COCOTB_RESULTS_FILE)
