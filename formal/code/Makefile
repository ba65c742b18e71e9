RTL_DIR ?= $(abspath ../../rtl)
BUILD_DIR ?= $(abspath ../../build/code/formal)

SOURCES = $(RTL_DIR)/pkg/cph_pkg.sv \
          $(RTL_DIR)/code/cph_code_step.sv \
          $(RTL_DIR)/code/cph_code.sv \
          cph_code_fv.sv

export TMPDIR ?= /tmp

.PHONY: all prove cover sim

all: prove cover sim

prove:
	sby -f -d $(BUILD_DIR)/bmc cph_code.sby bmc
	sby -f -d $(BUILD_DIR)/prove cph_code.sby prove

cover:
	sby -f -d $(BUILD_DIR)/cover cph_code.sby cover

sim:
	mkdir -p $(BUILD_DIR)/sim
	verilator --binary --timing --assert -Wno-fatal -I$(RTL_DIR)/common \
	  --top-module cph_code_fv_tb -Mdir $(BUILD_DIR)/sim $(SOURCES) cph_code_fv_tb.sv
	$(BUILD_DIR)/sim/Vcph_code_fv_tb +verilator+seed+5
