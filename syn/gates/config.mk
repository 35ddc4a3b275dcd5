# Whole block at LDG_CFG_GATES, synthesized for its gate-level case with the routed blocks' settings
PNR_UNIT := chan_buf
include $(dir $(lastword $(MAKEFILE_LIST)))../pnr/config.mk

export DESIGN_NAME = ldg_top
export DESIGN_NICKNAME = ldg_top_gates
export VERILOG_TOP_PARAMS = CFG '{1,16,16,16,32,17,8,256,160,4}
# The flat technology mapping of the whole block ran for hours, so each module is mapped on its
# own, as in make synth
export SYNTH_HIERARCHICAL = 1
