# Solver stage, laid out once as the hard block of rtm_iter

# Keep the name when the parent flow passes its own on the command line
override DESIGN_NAME := rtm_iter_stage
override DESIGN_NICKNAME := rotuma_iter_rtm_iter_stage
RTM_UNIT = iter

RTM_HARD_BLOCK = 1

include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

# The address and data pins of the line macros lost up to 29 ps of hold
# slack between global and detailed routing (+5.6 ps repaired, -23.4 ps at
# BC after routing), because their clock pins are reached later than the
# estimate. Repair the stage's hold to 40 ps above zero instead of 5.
export HOLD_SLACK_MARGIN = 40
