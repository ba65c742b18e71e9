# The whole block does not fit one layout run even at one engine and 32
# acquisition correlators (about 249,000 cells), so the layout takes units of
# the default file list one at a time, each from this config and the block's
# SDC. CPH_PNR_UNIT names the unit and CPH_PNR_PARAMS_<unit> its parameters.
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

include $(dir $(DESIGN_CONFIG))config.mk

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

# the top's own logic at the parameters of the unit layouts, units as black boxes (make sta-top)
ifeq ($(CPH_PNR_GLUE),1)
export DESIGN_NAME = cph_top
export DESIGN_NICKNAME = pnr_cph_top_glue
export VERILOG_TOP_PARAMS = $(CPH_PNR_PARAMS_cph_corr) $(CPH_PNR_PARAMS_cph_acq)
export SYNTH_BLACKBOXES = cph_fe cph_corr cph_loop cph_meas cph_acq cph_host
endif
