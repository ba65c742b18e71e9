TOPLEVEL_LANG = verilog
SIM ?= verilator

RTL_DIR ?= $(abspath ../../../rtl)
BUILD_DIR ?= $(abspath ../../../build/meas)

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
  $(RTL_DIR)/meas/cph_meas_sched.sv \
  $(RTL_DIR)/meas/cph_meas_set.sv \
  $(RTL_DIR)/meas/cph_meas_mark.sv \
  $(RTL_DIR)/meas/cph_meas_regs.sv \
  $(RTL_DIR)/meas/cph_meas.sv \
  $(CURDIR)/tb_meas.sv

COCOTB_TOPLEVEL = tb_meas
COCOTB_TEST_MODULES = test_meas
EXTRA_ARGS += --assert -Wno-fatal +incdir+$(RTL_DIR)/common
COCOTB_PLUSARGS += +verilator+rand+reset+2 +verilator+seed+1

include $(shell cocotb-config --makefiles)/Makefile.sim

# cocotb writes results.xml even when tests fail, so fail the make run on any failure element
.PHONY: check
check: sim
	@test -f $(COCOTB_RESULTS_FILE)
	@! grep -q -e "<failure" -e "<error" $(COCOTB_RESULTS_FILE)

.DEFAULT_GOAL := check
