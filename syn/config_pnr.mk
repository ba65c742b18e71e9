# Layout runs at one engine and 32 acquisition correlators because the
# full-size block is well past what routes in a session. Synthesis and timing
# of the full size come from config.mk.
export DESIGN_NICKNAME = cph_pnr
export VERILOG_TOP_PARAMS = NumEngines 1 AcqCorrelators 32

include $(dir $(DESIGN_CONFIG))config.mk
