TOPLEVEL_LANG = verilog
SIM ?= verilator

RTL_DIR ?= $(abspath ../../../rtl)
BUILD_DIR ?= $(abspath ../../../build/corr)

# coverage build
COVERAGE ?= 0
ifeq ($(COVERAGE),1)
COMPILE_ARGS += --coverage-line --coverage-user
SIM_ARGS += +verilator+coverage+file+$(SIM_BUILD)/coverage.dat
HOLDOFF_COVERAGE = --coverage-line --coverage-user
HOLDOFF_COVERAGE_FILE = +verilator+coverage+file+$(HOLDOFF_BUILD)/coverage.dat
endif
# cocotb reads COVERAGE from the environment as its own python coverage switch
unexport COVERAGE

SIM_BUILD = $(BUILD_DIR)/sim_build
COCOTB_RESULTS_FILE = $(BUILD_DIR)/results.xml

VERILOG_SOURCES = \
  $(RTL_DIR)/pkg/cph_pkg.sv \
  $(RTL_DIR)/corr/cph_corr_pkg.sv \
  $(RTL_DIR)/common/cph_ram_1r1w.sv \
  $(RTL_DIR)/code/cph_code_step.sv \
  $(RTL_DIR)/code/cph_code.sv \
  $(RTL_DIR)/corr/cph_corr_cmd.sv \
  $(RTL_DIR)/corr/cph_corr_mbox.sv \
  $(RTL_DIR)/corr/cph_corr_nco.sv \
  $(RTL_DIR)/corr/cph_corr_accum.sv \
  $(RTL_DIR)/corr/cph_corr_status.sv \
  $(RTL_DIR)/corr/cph_corr_engine.sv \
  $(RTL_DIR)/corr/cph_corr_regs.sv \
  $(RTL_DIR)/corr/cph_corr.sv \
  $(CURDIR)/tb_corr.sv

COCOTB_TOPLEVEL = tb_corr
COCOTB_TEST_MODULES = test_corr
EXTRA_ARGS += --assert -Wno-fatal +incdir+$(RTL_DIR)/common
COCOTB_PLUSARGS += +verilator+rand+reset+2 +verilator+seed+5

include $(shell cocotb-config --makefiles)/Makefile.sim

# update hold-off properties of the formal harness, run as concurrent SVA on random stimulus
FORMAL_DIR ?= $(abspath ../../../formal/corr)
HOLDOFF_BUILD = $(BUILD_DIR)/holdoff

.PHONY: holdoff
holdoff:
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style $(HOLDOFF_COVERAGE) \
	  +incdir+$(RTL_DIR)/common --top-module tb_holdoff -Mdir $(HOLDOFF_BUILD) -o Vholdoff \
	  $(RTL_DIR)/pkg/cph_pkg.sv $(RTL_DIR)/corr/cph_corr_pkg.sv $(RTL_DIR)/common/cph_ram_1r1w.sv \
	  $(RTL_DIR)/corr/cph_corr_cmd.sv $(RTL_DIR)/corr/cph_corr_mbox.sv $(RTL_DIR)/corr/cph_corr_nco.sv \
	  $(RTL_DIR)/corr/cph_corr_accum.sv $(RTL_DIR)/corr/cph_corr_status.sv \
	  $(RTL_DIR)/corr/cph_corr_engine.sv $(FORMAL_DIR)/cph_corr_holdoff.sv $(FORMAL_DIR)/tb_holdoff.sv
	$(HOLDOFF_BUILD)/Vholdoff +verilator+seed+3 $(HOLDOFF_COVERAGE_FILE)

# cocotb writes results.xml even when tests fail, so fail the run on any failure element
.PHONY: check
check: sim holdoff
	@test -f $(COCOTB_RESULTS_FILE)
	@! grep -q -e "<failure" -e "<error" $(COCOTB_RESULTS_FILE)

.DEFAULT_GOAL := check
