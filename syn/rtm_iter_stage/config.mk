# Solver stage, laid out once as the hard block of rtm_iter

# Keep the name when the parent flow passes its own on the command line
override DESIGN_NAME := rtm_iter_stage
override DESIGN_NICKNAME := rotuma_iter_rtm_iter_stage
RTM_UNIT = iter

RTM_HARD_BLOCK = 1

include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk
