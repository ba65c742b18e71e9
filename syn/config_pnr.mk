# Neither block fits one layout run (the engine is about 165,000 cells even at one
# engine and 32 acquisition correlators, the anti-jam block 137,000), so the layout
# takes their units one at a time, each from this config and the SDC. CPH_PNR_UNIT
# names the unit and CPH_PNR_PARAMS_<unit> its parameters.
CPH_PNR_UNIT ?= cph_code
# every unit takes the parameters of its instance in a top of one engine and eight
# acquisition correlators, so that make sta-top can join the unit layouts
CPH_PNR_PARAMS_cph_acq = AcqCorrelators 8
CPH_PNR_PARAMS_cph_corr = NumEngines 1
CPH_PNR_PARAMS_cph_loop = NumEngines 1
CPH_PNR_PARAMS_cph_meas = NumEngines 1
CPH_PNR_PARAMS_cph_host = NumEngines 1
# the whole block at reduced size, synthesized only (make synth-reduced), for the gate-level run
CPH_PNR_PARAMS_cph_top = NumEngines 1 AcqCorrelators 32
# the snapshot macros are 167 um tall, so the acquisition core is made taller
CPH_PNR_UTIL_cph_acq = 25
# at the block's 40% the correlator's detailed placement found no site for 50 cells between its
# register-file macros
CPH_PNR_UTIL_cph_corr = 30
# With the block's halo the loop's and the correlator's macros were placed less than 2 um apart
# beyond their halos, a channel too narrow for the power straps, so they get a wider halo. At 4 um
# two correlator macros sat 8 um apart, and the 4 um of rows between their row halos held no VDD
# strap of the 5.4 um pitch, so the correlator takes 4.5 um.
CPH_PNR_HALO_cph_loop = 4 4
CPH_PNR_HALO_cph_corr = 4.5 4.5
# The write data of the snapshot macros lost 45 ps of hold slack from global to detailed
# route against the block's 30 ps margin, so the acquisition unit repairs hold with a larger one.
CPH_PNR_HOLD_MARGIN_cph_acq = 50

# the anti-jam units and their top come from the anti-jam file list
ifneq ($(filter cph_aj_%,$(CPH_PNR_UNIT) $(CPH_PNR_GLUE)),)
include $(dir $(DESIGN_CONFIG))config_aj.mk
else
include $(dir $(DESIGN_CONFIG))config.mk
endif

# The inputs that each unit takes from its block's own ports, whose hold is repaired with a
# further margin (constraint.sdc).
CPH_PNR_PORT_INPUTS_cph_fe = sample_strobe_i sample_l1_i sample_l2_i sample_l5_i
CPH_PNR_PORT_INPUTS_cph_host = paddr_i psel_i penable_i pwrite_i pwdata_i pstrb_i pprot_i \
  awready_i wready_i bid_i bresp_i bvalid_i
CPH_PNR_PORT_INPUTS_cph_aj_in = adc_strobe_i adc_i
CPH_PNR_PORT_INPUTS_cph_aj_regs = paddr_i psel_i penable_i pwrite_i pwdata_i pstrb_i pprot_i
export CPH_PORT_INPUTS = $(CPH_PNR_PORT_INPUTS_$(CPH_PNR_UNIT))
export CPH_PORT_HOLD_MARGIN = 120

# Routed parasitics add up to about 15 ps to the hold slack that repair saw at global route
# (macro write data at the fast corner), so hold is repaired with a margin.
export HOLD_SLACK_MARGIN ?= 30

export DESIGN_NAME = $(CPH_PNR_UNIT)
export DESIGN_NICKNAME = pnr_$(CPH_PNR_UNIT)
export VERILOG_TOP_PARAMS = $(CPH_PNR_PARAMS_$(CPH_PNR_UNIT))
export SYNTH_KEEP_MODULES =
ifneq ($(CPH_PNR_UTIL_$(CPH_PNR_UNIT)),)
export CORE_UTILIZATION = $(CPH_PNR_UTIL_$(CPH_PNR_UNIT))
endif
ifneq ($(CPH_PNR_HOLD_MARGIN_$(CPH_PNR_UNIT)),)
export HOLD_SLACK_MARGIN = $(CPH_PNR_HOLD_MARGIN_$(CPH_PNR_UNIT))
endif
ifneq ($(CPH_PNR_HALO_$(CPH_PNR_UNIT)),)
export MACRO_PLACE_HALO = $(CPH_PNR_HALO_$(CPH_PNR_UNIT))
endif

# a top's own logic at the parameters of the unit layouts, units as black boxes (make sta-top)
ifneq ($(CPH_PNR_GLUE),)
export CPH_PORT_INPUTS =
endif
ifeq ($(CPH_PNR_GLUE),cph_top)
export DESIGN_NAME = cph_top
export DESIGN_NICKNAME = pnr_cph_top_glue
export VERILOG_TOP_PARAMS = $(CPH_PNR_PARAMS_cph_corr) $(CPH_PNR_PARAMS_cph_acq)
export SYNTH_BLACKBOXES = cph_fe cph_corr cph_loop cph_meas cph_acq cph_host
endif
ifeq ($(CPH_PNR_GLUE),cph_aj_top)
export DESIGN_NAME = cph_aj_top
export DESIGN_NICKNAME = pnr_cph_aj_top_glue
export VERILOG_TOP_PARAMS =
export SYNTH_BLACKBOXES = cph_aj_in cph_aj_blank cph_aj_notch cph_aj_quant cph_aj_regs
endif
