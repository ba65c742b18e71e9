RTL_DIR ?= $(abspath ../../../rtl)
BUILD_DIR ?= $(abspath ../../../build/host)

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
COCOTB_TOPLEVEL = tb_host
COCOTB_TEST_MODULES = test_host
SIM_BUILD = $(BUILD_DIR)/sim_build
COCOTB_RESULTS_FILE = $(BUILD_DIR)/results.xml
export COCOTB_RESULTS_FILE

VERILOG_SOURCES = $(RTL_DIR)/pkg/cph_pkg.sv \
                  $(RTL_DIR)/host/cph_host_irq.sv \
                  $(RTL_DIR)/host/cph_host_cmd.sv \
                  $(RTL_DIR)/host/cph_host_regs.sv \
                  $(RTL_DIR)/host/cph_host_arb.sv \
                  $(RTL_DIR)/host/cph_host_ring.sv \
                  $(RTL_DIR)/host/cph_host.sv \
                  $(RTL_DIR)/corr/cph_corr_regs.sv \
                  $(RTL_DIR)/loop/cph_loop_regs.sv \
                  $(RTL_DIR)/meas/cph_meas_regs.sv \
                  $(RTL_DIR)/acq/cph_acq_regs.sv \
                  $(CURDIR)/tb_beat_source.sv \
                  $(CURDIR)/tb_host.sv

COMPILE_ARGS += --assert -I$(RTL_DIR)/common -Wno-fatal -Wno-WIDTH -Wno-VARHIDDEN
COMPILE_ARGS += --x-assign unique --x-initial unique
COCOTB_PLUSARGS += +verilator+rand+reset+2 +verilator+seed+7

.PHONY: check
check:
	@mkdir -p $(BUILD_DIR)
	@rm -f $(COCOTB_RESULTS_FILE)
	$(MAKE) sim
	@test -f $(COCOTB_RESULTS_FILE) || { echo "host: no results file"; exit 1; }
	@if grep -q "<failure" $(COCOTB_RESULTS_FILE); then echo "host: test failures"; exit 1; fi
	$(MAKE) reduced
	$(MAKE) ring
	@echo "host: all tests passed"

# second build with L2C, L5, acquisition and loops left out
REDUCED_DIR = $(BUILD_DIR)/reduced
REDUCED_PARAMS = -GEnableL2c=0 -GEnableL5=0 -GEnableAcq=0 -GEnableLoops=0

.PHONY: reduced
reduced:
	@mkdir -p $(REDUCED_DIR)
	@rm -f $(REDUCED_DIR)/results.xml
	$(MAKE) sim SIM_BUILD=$(REDUCED_DIR)/sim_build COCOTB_RESULTS_FILE=$(REDUCED_DIR)/results.xml \
	  COCOTB_TEST_MODULES=test_host_reduced EXTRA_ARGS="$(REDUCED_PARAMS)"
	@test -f $(REDUCED_DIR)/results.xml || { echo "host reduced: no results file"; exit 1; }
	@if grep -q "<failure" $(REDUCED_DIR)/results.xml; then echo "host reduced: test failures"; exit 1; fi

# record path properties of the formal harness, run as concurrent SVA on random stimulus
FORMAL_DIR ?= $(abspath ../../../formal/ring)
RING_BUILD = $(BUILD_DIR)/ring
ifeq ($(COVERAGE),1)
RING_COVERAGE = --coverage-line --coverage-user
RING_COVERAGE_FILE = +verilator+coverage+file+$(RING_BUILD)/coverage.dat
endif

.PHONY: ring
ring:
	@mkdir -p $(RING_BUILD)
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style $(RING_COVERAGE) \
	  --x-assign unique --x-initial unique +incdir+$(RTL_DIR)/common --top-module tb_ring_fv \
	  -Mdir $(RING_BUILD) -o Vring $(RTL_DIR)/pkg/cph_pkg.sv $(RTL_DIR)/host/cph_host_arb.sv \
	  $(RTL_DIR)/host/cph_host_ring.sv $(FORMAL_DIR)/cph_ring_fv.sv $(FORMAL_DIR)/tb_ring_fv.sv
	$(RING_BUILD)/Vring +verilator+seed+3 +verilator+rand+reset+2 $(RING_COVERAGE_FILE)

include $(shell cocotb-config --makefiles)/Makefile.sim
