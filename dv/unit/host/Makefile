RTL_DIR ?= $(abspath ../../../rtl)
BUILD_DIR ?= $(abspath ../../../build/host)

SIM ?= verilator
TOPLEVEL_LANG = verilog
COCOTB_TOPLEVEL = tb_host
COCOTB_TEST_MODULES = test_host
SIM_BUILD = $(BUILD_DIR)/sim_build
COCOTB_RESULTS_FILE = $(BUILD_DIR)/results.xml
export COCOTB_RESULTS_FILE

VERILOG_SOURCES = $(RTL_DIR)/pkg/cph_pkg.sv \
                  $(RTL_DIR)/host/cph_host_irq.sv \
                  $(RTL_DIR)/host/cph_host_regs.sv \
                  $(RTL_DIR)/host/cph_host_arb.sv \
                  $(RTL_DIR)/host/cph_host_ring.sv \
                  $(RTL_DIR)/host/cph_host.sv \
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
	@echo "host: all tests passed"

include $(shell cocotb-config --makefiles)/Makefile.sim
