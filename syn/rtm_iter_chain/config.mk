# Solver chain, laid out once with its stage blocks as the hard block of rtm_iter

# Keep the name when the parent flow passes its own on the command line
override DESIGN_NAME := rtm_iter_chain
override DESIGN_NICKNAME := rotuma_iter_rtm_iter_chain
RTM_UNIT = iter

include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk
