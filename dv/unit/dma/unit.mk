# DMA unit test

BUILD ?= build
VERILATOR ?= verilator
VL_JOBS ?= 2

# DMA_UNIT_BLOCK=1 builds the layout build of rtm_dma, with the channels at their defaults and
# the read slices in rtm_dma, into a folder of its own. It is not part of make ci. That build
# ignores the FIFO depth parameters of rtm_dma, so their warning is turned off.
DMA_UNIT_BLOCK ?= 0
DMA_UNIT_BUILD := $(if $(filter 1,$(DMA_UNIT_BLOCK)),block,default)
DMA_UNIT_DIR := $(BUILD)/unit-dma$(if $(filter 1,$(DMA_UNIT_BLOCK)),-block)
DMA_UNIT_DEFINES := $(if $(filter 1,$(DMA_UNIT_BLOCK)),+define+RTM_DMA_CHAN_BLOCK -Wno-UNUSEDPARAM)
DMA_UNIT_BIN := $(DMA_UNIT_DIR)/obj/Vrtm_dma_tb
DMA_UNIT_SEED ?= 1
# Comma list of case names to run, empty for every case
DMA_CASES ?=
# Wall-clock limit of the run, in seconds
DMA_TIMEOUT ?= 1800
DMA_UNIT_RTL := rtl/common/rtm_fifo.v rtl/common/rtm_ram_1r1w.v rtl/common/rtm_stream_sva.sv \
  formal/fifo/rtm_fifo_sva.sv formal/dma/rtm_dma_resp_sva.sv formal/dma/rtm_dma_path_sva.sv \
  formal/dma/rtm_dma_burst_sva.sv \
  $(shell cat rtl/dma/files.f rtl/dma/sva.f)
DMA_UNIT_TB := dv/unit/dma/rtm_dma_tb_pkg.sv dv/unit/dma/rtm_dma_tb.sv

UNIT_TESTS += test-dma
COVERAGE_FILES += $(DMA_UNIT_DIR)/$(DMA_UNIT_BUILD).dat

.PHONY: test-dma

# The testbench's clock task is inlined at every call site, which gives about
# 30 MB of C++. At -O0 it compiles in a fifth of the CPU time of -O1, and the
# slower simulation still ends within two minutes.
$(DMA_UNIT_BIN): $(DMA_UNIT_RTL) $(DMA_UNIT_TB) rtl/rtm_defs.vh rtl/dma/files.f rtl/dma/sva.f
	@mkdir -p $(DMA_UNIT_DIR)
	$(VERILATOR) --binary --timing --assert -Wall -j $(VL_JOBS) $(VL_UNIT_GROUPS) \
	  --x-assign unique --x-initial unique $(COVERAGE_UNIT_FLAGS) \
	  --top-module rtm_dma_tb -Mdir $(DMA_UNIT_DIR)/obj -o Vrtm_dma_tb \
	  +incdir+rtl $(DMA_UNIT_DEFINES) $(DMA_UNIT_RTL) $(DMA_UNIT_TB) \
	  -CFLAGS -O0
	$(call vl_prune,$(DMA_UNIT_DIR)/obj,Vrtm_dma_tb)

# Run the simulation and report its counts
test-dma: $(DMA_UNIT_BIN)
	@rm -f $(call coverage_path,$(DMA_UNIT_DIR)/$(DMA_UNIT_BUILD).dat,$(DMA_CASES))
	@scripts/unit_run.sh test-dma $(DMA_UNIT_DIR) $(DMA_TIMEOUT) '' \
	  $(DMA_UNIT_BUILD) $(DMA_UNIT_BIN) +SEED=$(DMA_UNIT_SEED) +verilator+rand+reset+2 \
	  +verilator+seed+$(DMA_UNIT_SEED) $(if $(strip $(DMA_CASES)),+CASES=$(strip $(DMA_CASES))) \
	  $(call coverage_file,$(DMA_UNIT_DIR)/$(DMA_UNIT_BUILD).dat,$(DMA_CASES))
