export PLATFORM = asap7
export DESIGN_NAME = cph_top
export DESIGN_NICKNAME ?= cph

CPH_ROOT := $(abspath $(dir $(DESIGN_CONFIG))..)
CPH_RTL ?= $(CPH_ROOT)/rtl
export WORK_HOME ?= $(CPH_ROOT)/build/syn

# sources from the default file list, whose paths are relative to rtl/
CPH_FLIST := $(shell sed -e 's://.*::' $(CPH_RTL)/cph.f)
export VERILOG_FILES = $(addprefix $(CPH_RTL)/,$(filter %.sv %.v,$(CPH_FLIST)))
export VERILOG_INCLUDE_DIRS = $(addprefix $(CPH_RTL)/,$(patsubst +incdir+%,%,$(filter +incdir+%,$(CPH_FLIST))))
export SDC_FILE = $(CPH_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export VERILOG_DEFINES += -DCPH_ASAP7_MACROS

# the RAM wrappers tile these macros
CPH_MACROS = fakeram7_128x64 fakeram7_256x256 fakeram7_2048x39 \
  fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(CPH_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(CPH_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export SYNTH_ARGS = -noabc

# units kept as hierarchy so that the report can count each one's cells
CPH_UNITS = cph_fe$$cph_top.u_fe cph_corr$$cph_top.u_corr cph_loop$$cph_top.g_loops.u_loop \
  cph_acq$$cph_top.g_acq.u_acq cph_meas$$cph_top.u_meas cph_host$$cph_top.u_host \
  $(foreach e,0 1 2 3,cph_code$$cph_top.u_corr.g_engine[$(e)].u_code)
export SYNTH_KEEP_MODULES ?= $(CPH_UNITS)
export ADDER_MAP_FILE :=

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
