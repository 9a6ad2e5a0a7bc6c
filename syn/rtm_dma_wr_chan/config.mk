# DMA write channel, laid out once as a hard block of rtm_dma

# Keep the name when the parent flow passes its own on the command line
override DESIGN_NAME := rtm_dma_wr_chan
override DESIGN_NICKNAME := rotuma_dma_rtm_dma_wr_chan
RTM_UNIT = dma

RTM_HARD_BLOCK = 1

include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk
