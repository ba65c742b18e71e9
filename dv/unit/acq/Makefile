TOPLEVEL_LANG = verilog
SIM ?= verilator

RTL_DIR ?= $(abspath ../../../rtl)
BUILD_DIR ?= $(abspath ../../../build/acq)

# coverage build
COVERAGE ?= 0
ifeq ($(COVERAGE),1)
COMPILE_ARGS += --coverage-line --coverage-user
SIM_ARGS += +verilator+coverage+file+$(SIM_BUILD)/coverage.dat
endif
# cocotb reads COVERAGE from the environment as its own python coverage switch
unexport COVERAGE

SIM_BUILD = $(BUILD_DIR)/sim_build
COCOTB_RESULTS_FILE = $(BUILD_DIR)/results.xml

VERILOG_SOURCES = \
  $(RTL_DIR)/pkg/cph_pkg.sv \
  $(RTL_DIR)/common/cph_ram_sp.sv \
  $(RTL_DIR)/acq/cph_acq_cell.sv \
  $(RTL_DIR)/acq/cph_acq_bank.sv \
  $(RTL_DIR)/acq/cph_acq_replica.sv \
  $(RTL_DIR)/acq/cph_acq_capture.sv \
  $(RTL_DIR)/acq/cph_acq_snapshot.sv \
  $(RTL_DIR)/acq/cph_acq_mag.sv \
  $(RTL_DIR)/acq/cph_acq_noncoh.sv \
  $(RTL_DIR)/acq/cph_acq_tracker.sv \
  $(RTL_DIR)/acq/cph_acq_regs.sv \
  $(RTL_DIR)/acq/cph_acq.sv \
  $(CURDIR)/tb_acq.sv

COCOTB_TOPLEVEL = tb_acq
COCOTB_TEST_MODULES = test_acq
EXTRA_ARGS += --assert -Wno-fatal +incdir+$(RTL_DIR)/common
BUILD_ARGS += OPT_FAST=-O2
COCOTB_PLUSARGS += +verilator+rand+reset+2 +verilator+seed+11 +samples=$(BUILD_DIR)/samples.hex

export ACQ_BUILD_DIR := $(BUILD_DIR)
export PYTHONPATH := $(CURDIR):$(abspath $(CURDIR)/../../lib):$(abspath $(CURDIR)/../../model):$(PYTHONPATH)
export TMPDIR ?= /tmp

include $(shell cocotb-config --makefiles)/Makefile.sim

# the search runs millions of cycles, so only the testbench ports are made public
COMPILE_ARGS := $(filter-out --public-flat-rw,$(COMPILE_ARGS)) --public-depth 1

# cocotb writes results.xml even when tests fail, so fail the make run on any failure element
.PHONY: check
$(COCOTB_RESULTS_FILE): $(CURDIR)/test_acq.py $(CURDIR)/acq_model.py

check: $(COCOTB_RESULTS_FILE)
	@test -f $(COCOTB_RESULTS_FILE)
	@! grep -q -e "<failure" -e "<error" $(COCOTB_RESULTS_FILE)

.DEFAULT_GOAL := check
