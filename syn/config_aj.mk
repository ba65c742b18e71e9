export PLATFORM = asap7
export DESIGN_NAME = cph_aj_top
export DESIGN_NICKNAME ?= cph_aj

CPH_ROOT := $(abspath $(dir $(DESIGN_CONFIG))..)
CPH_RTL ?= $(CPH_ROOT)/rtl
export WORK_HOME ?= $(CPH_ROOT)/build/syn

# sources from the anti-jam file list, whose paths are relative to rtl/
CPH_FLIST := $(shell sed -e 's://.*::' $(CPH_RTL)/cph_aj.f)
export VERILOG_FILES = $(addprefix $(CPH_RTL)/,$(filter %.sv %.v,$(CPH_FLIST)))
export VERILOG_INCLUDE_DIRS = $(addprefix $(CPH_RTL)/,$(patsubst +incdir+%,%,$(filter +incdir+%,$(CPH_FLIST))))
export SDC_FILE = $(CPH_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# units kept as hierarchy so that the report can count each one's cells
CPH_UNITS = $(foreach u,in blank notch quant regs,cph_aj_$(u)$$cph_aj_top.u_$(u))
export SYNTH_KEEP_MODULES ?= $(CPH_UNITS)
export ADDER_MAP_FILE :=

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES)

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
