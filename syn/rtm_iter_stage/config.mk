# Solver stage, laid out once as the hard block of rtm_iter_chain

# Keep the name when the parent flow passes its own on the command line.
# The nickname is the chain's followed by the block name, where the flow's
# BLOCKS option of the chain looks for it.
override DESIGN_NAME := rtm_iter_stage
override DESIGN_NICKNAME := rotuma_iter_rtm_iter_chain_rtm_iter_stage
RTM_UNIT = iter

RTM_HARD_BLOCK = 1

include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

# Build the stage at the line of its chain
RTM_LINE_W = $(RTM_CHAIN_W)

# The address and data pins of the line macros lost up to 29 ps of hold
# slack between global and detailed routing (+5.6 ps repaired, -23.4 ps at
# BC after routing), because their clock pins are reached later than the
# estimate. Repair the stage's hold to 40 ps above zero instead of 5.
export HOLD_SLACK_MARGIN = 40
