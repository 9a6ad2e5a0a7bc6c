# Solver stage, laid out once as the hard block of rtm_iter

# Keep the name when the parent flow passes its own on the command line
override DESIGN_NAME := rtm_iter_stage
override DESIGN_NICKNAME := rotuma_iter_rtm_iter_stage
RTM_UNIT = iter

include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

# The parent routes over the block on M6 and M7 and lands its supply stripes
# on the block's M5 grid, so the block stops at M5. The lower utilization
# makes up for the two routing layers it gives up.
export MAX_ROUTING_LAYER = M5
export PDN_TCL = $(RTM_ROOT)/syn/pdn_stage.tcl
export CORE_UTILIZATION = 30
