ROOT := $(abspath ../..)
DV_DIR := $(abspath ..)
GATE_DIR := $(abspath .)
BUILD_DIR ?= $(ROOT)/build/gate

# ORFS releases that write no 1_synth.v keep the same netlist as 1_2_yosys.v
PNR_RESULTS := $(ROOT)/build/syn/results/asap7/pnr_cph_top/base
NETLIST ?= $(firstword $(wildcard $(PNR_RESULTS)/1_synth.v $(PNR_RESULTS)/1_2_yosys.v) \
  $(PNR_RESULTS)/1_synth.v)

STDCELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
STDCELLS = $(sort $(wildcard $(STDCELL_DIR)/*RVT*.v)) $(STDCELL_DIR)/empty.v
GATE_NETLIST := $(BUILD_DIR)/cph_top_gate.v

# reduced build of make synth-reduced (CPH_PNR_PARAMS_cph_top in syn/config_pnr.mk)
GATE_PARAMS := NumEngines=1 AcqCorrelators=32

# the RTL of that build as Verilog for Icarus, with the macro models in place of the RAM arrays
RTL_DIR ?= $(ROOT)/rtl
RTL_NETLIST := $(BUILD_DIR)/cph_top_rtl.v
MACRO_MODELS := $(wildcard $(GATE_DIR)/fakeram7_*.v) $(wildcard $(GATE_DIR)/fakeregfile_*.v)

# random macro contents for the model check, as for its flops without reset
MACRO_SEED ?= 11

ifeq ($(GATE_CHECK),)

.PHONY: all netlist model known rtl-netlist rtl
.DEFAULT_GOAL := all

define check_result
result=$(BUILD_DIR)/$(1)/results.xml; \
if [ ! -f $$result ] || ! grep -q "<testcase" $$result; then \
  echo "gate $(1): FAILED, $(2) left no results (log $(BUILD_DIR)/$(1).log)"; status=1; \
elif grep -q "<failure\|<error" $$result; then \
  echo "gate $(1): FAILED, $(2) (log $(BUILD_DIR)/$(1).log)"; status=1; \
else \
  echo "gate $(1): passed, $(2), $$(cat $(BUILD_DIR)/$(1).seconds) s"; \
fi
endef

all: model known
	@status=0; \
	$(call check_result,model,test_gate_model.test_ca_dumps on icarus); \
	$(call check_result,known,test_gate_x.test_outputs_known on icarus); \
	exit $$status

netlist:
	@test -n "$(FLOW_HOME)" || { echo "gate: FLOW_HOME is not set"; exit 1; }
	@test -f "$(NETLIST)" || { echo "gate: netlist $(NETLIST) not found, run make synth-reduced or give NETLIST=<file>"; exit 1; }
	@test -n "$(wildcard $(STDCELL_DIR)/*RVT*.v)" || { echo "gate: no *RVT*.v cell models in $(STDCELL_DIR)"; exit 1; }
	@test -f $(STDCELL_DIR)/empty.v || { echo "gate: $(STDCELL_DIR)/empty.v not found"; exit 1; }
	@for tool in iverilog vvp cocotb-config; do \
	  command -v $$tool > /dev/null || { echo "gate: $$tool not found"; exit 1; }; \
	done
	@mkdir -p $(BUILD_DIR)
	@sed 's/^module cph_top(/module cph_top_gate(/' $(NETLIST) > $(GATE_NETLIST).new
	@test "$$(grep -c '^module cph_top_gate(' $(GATE_NETLIST).new)" = 1 || \
	  { echo "gate: $(NETLIST) holds no module cph_top"; exit 1; }
	@for macro in $$(grep -Eo '^ *fake(ram|regfile)[0-9a-z_]* ' $(GATE_NETLIST).new | sort -u); do \
	  test -f $(GATE_DIR)/$$macro.v || { echo "gate: no simulation model for $$macro"; exit 1; }; \
	done
	@# keep the old copy when nothing changed, so the simulator does not rebuild
	@if cmp -s $(GATE_NETLIST).new $(GATE_NETLIST); then rm $(GATE_NETLIST).new; \
	  else mv $(GATE_NETLIST).new $(GATE_NETLIST); fi
	@echo "gate: netlist $(NETLIST)"

# Flops without reset and macro contents start unknown, so a record that carries a word never
# written, or a flop never loaded, fails.
rtl-netlist:
	@for tool in yosys iverilog vvp cocotb-config; do \
	  command -v $$tool > /dev/null || { echo "gate: $$tool not found"; exit 1; }; \
	done
	@mkdir -p $(BUILD_DIR)
	@yosys -q -l $(BUILD_DIR)/rtl-netlist.log -p "read_verilog -sv -lib $(MACRO_MODELS); \
	    read_slang -D SYNTHESIS -D CPH_ASAP7_MACROS --compat=vcs --ignore-assertions --top cph_top \
	    $(addprefix -G ,$(GATE_PARAMS)) -F $(RTL_DIR)/cph.f; \
	    hierarchy -check -top cph_top; proc; opt_clean; bwmuxmap; \
	    setundef -undriven -random 7; rename cph_top cph_top_gate; \
	    write_verilog -noattr $(RTL_NETLIST).new" > /dev/null || \
	  { tail -20 $(BUILD_DIR)/rtl-netlist.log; echo "gate: yosys could not convert the RTL"; exit 1; }
	@if cmp -s $(RTL_NETLIST).new $(RTL_NETLIST); then rm $(RTL_NETLIST).new; \
	  else mv $(RTL_NETLIST).new $(RTL_NETLIST); fi
	@echo "gate: RTL of the reduced build in $(RTL_NETLIST)"

rtl: rtl-netlist
	@mkdir -p $(BUILD_DIR)/$@
	@rm -f $(BUILD_DIR)/$@/results.xml
	@echo "gate $@: started, log $(BUILD_DIR)/$@.log"
	+@start=$$(date +%s); \
	NO_COLOR=1 COCOTB_ANSI_OUTPUT=0 $(MAKE) --no-print-directory GATE_CHECK=$@ BUILD_DIR=$(BUILD_DIR) \
	  > $(BUILD_DIR)/$@.log 2>&1 || true; \
	echo $$(( $$(date +%s) - start )) > $(BUILD_DIR)/$@.seconds
	@status=0; \
	$(call check_result,rtl,test_gate_model.test_ca_dumps on the RTL in icarus); \
	exit $$status

model known: netlist
	@mkdir -p $(BUILD_DIR)/$@
	@rm -f $(BUILD_DIR)/$@/results.xml
	@echo "gate $@: started, log $(BUILD_DIR)/$@.log"
	+@start=$$(date +%s); \
	NO_COLOR=1 COCOTB_ANSI_OUTPUT=0 $(MAKE) --no-print-directory GATE_CHECK=$@ BUILD_DIR=$(BUILD_DIR) \
	  NETLIST=$(NETLIST) > $(BUILD_DIR)/$@.log 2>&1 || true; \
	echo $$(( $$(date +%s) - start )) > $(BUILD_DIR)/$@.seconds

else

# Both checks run in Icarus. Verilator took over 20 minutes and 6.5 GB only to
# translate the netlist, and its C++ build did not fit in memory next to a
# layout run, while Icarus builds in under a minute.
SIM = icarus
TOPLEVEL_LANG = verilog
COCOTB_TOPLEVEL = tb_top
SIM_BUILD = $(BUILD_DIR)/$(GATE_CHECK)/sim_build
COCOTB_RESULTS_FILE = $(BUILD_DIR)/$(GATE_CHECK)/results.xml
VERILOG_SOURCES = $(DV_DIR)/lib/cph_tb_player.sv $(DV_DIR)/lib/cph_tb_engine.sv $(DV_DIR)/top/tb_top.sv \
  $(GATE_DIR)/cph_top.sv $(GATE_DIR)/cph_fakeram_model.v $(GATE_DIR)/cph_fakeregfile_model.v $(MACRO_MODELS)
VERILOG_INCLUDE_DIRS = $(DV_DIR)/lib
CUSTOM_COMPILE_DEPS = $(wildcard $(DV_DIR)/lib/*.svh)
ifeq ($(GATE_CHECK),rtl)
VERILOG_SOURCES += $(RTL_NETLIST)
GATE_NETLIST := $(RTL_NETLIST)
else
VERILOG_SOURCES += $(GATE_NETLIST) $(STDCELLS)
endif
COMPILE_ARGS += $(addprefix -Ptb_top.,$(GATE_PARAMS))
COCOTB_RANDOM_SEED ?= 1234

ifeq ($(GATE_CHECK),model)
COCOTB_TEST_MODULES = test_gate_model
COCOTB_PLUSARGS += +macro_seed=$(MACRO_SEED)
else ifeq ($(GATE_CHECK),rtl)
COCOTB_TEST_MODULES = test_gate_model
else
COCOTB_TEST_MODULES = test_gate_x
endif

export GATE_NETLIST
export CPH_SAMPLE_FILE = $(BUILD_DIR)/$(GATE_CHECK)/samples.hex
COCOTB_PLUSARGS += +samples=$(CPH_SAMPLE_FILE)
export PYTHONPATH := $(GATE_DIR):$(DV_DIR)/top:$(DV_DIR)/lib:$(DV_DIR)/model:$(PYTHONPATH)
export TMPDIR = /tmp

include $(shell cocotb-config --makefiles)/Makefile.sim

endif
