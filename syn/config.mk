# OpenROAD flow configuration of the layout build

export PLATFORM = asap7

# Whole design by default, one unit with DESIGN_NAME=rtm_<unit>
export DESIGN_NAME ?= rtm_top
RTM_UNIT ?= $(patsubst rtm_%,%,$(DESIGN_NAME))
export DESIGN_NICKNAME ?= rotuma_$(RTM_UNIT)

# Collect the sources from the design file lists
RTM_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
RTM_COMMON := $(shell grep -v -e '^[-+]' -e 'rtm_top.v' $(RTM_ROOT)/rtl/rtm.f)
ifeq ($(DESIGN_NAME),rtm_top)
  RTM_LISTS := $(shell sed -n 's/^-f //p' $(RTM_ROOT)/rtl/rtm.f)
  RTM_SOURCES := $(RTM_COMMON) rtl/rtm_top.v
else
  RTM_LISTS := rtl/$(RTM_UNIT)/files.f
  RTM_SOURCES := $(RTM_COMMON)
endif
RTM_MISSING := $(filter-out $(wildcard $(addprefix $(RTM_ROOT)/,$(RTM_LISTS))),$(addprefix $(RTM_ROOT)/,$(RTM_LISTS)))
ifneq ($(strip $(RTM_MISSING)),)
  $(error missing file lists: $(RTM_MISSING))
endif
export VERILOG_FILES = $(addprefix $(RTM_ROOT)/,$(RTM_SOURCES) \
  $(foreach list,$(RTM_LISTS),$(shell cat $(RTM_ROOT)/$(list))))
export VERILOG_INCLUDE_DIRS = $(RTM_ROOT)/rtl
export SDC_FILE = $(RTM_ROOT)/syn/constraints.sdc

# Layout size: two chains of 8 stages, 240-pixel lines and a 32 KiB
# scratchpad. A chain takes 128 columns, so the pair takes
# 2 * floor8(128 - 8) = 240. A unit too large for one run at this size
# changes RTM_LINE_W or adds its own below.
RTM_LINE_W = 240
RTM_CHAIN_W = 128
export VERILOG_TOP_PARAMS = CHAINS 2 STAGES 8 LINE_W $(RTM_LINE_W) CHAIN_W $(RTM_CHAIN_W) SPAD_EN 1 SPAD_KIB 32 POST_EN 1 TRI_EN 1

# The two samplers and the output FIFO of rtm_warp do not shrink with the
# line, and its upsampler lines are flops at 240 pixels, so it uses 32
ifeq ($(DESIGN_NAME),rtm_warp)
  RTM_LINE_W = 32
endif

# Most of rtm_pyr is the filter of each level, whatever the line width,
# so it is laid out with the first two of its four levels
ifeq ($(DESIGN_NAME),rtm_pyr)
  export VERILOG_TOP_PARAMS += LEVELS 2
endif

# Map the RAM wrappers to the macros
export VERILOG_DEFINES = -D RTM_ASAP7_MACROS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# Leave the adders to abc rather than the platform adder cells
export ADDER_MAP_FILE :=

# Macros the wrappers may choose, make pnr-macros counts them per unit.
# At the layout size the design holds 135 fakeregfile_128x64 (warp 64,
# iter 54, dma 8, grad 4, pyr 3, post 2), 36 fakeregfile_64x64 (dma),
# 26 fakeregfile_32x46 (csr) and, with SPAD_KIB 32, 4 fakeram7_256x256
# (spad, one per bank).
RTM_MACROS = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46 \
  fakeram7_256x256 fakeram7_2048x39 fakeram7_128x64 fakeram7_256x32
RTM_MACRO_LIBS = $(foreach macro,$(RTM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export ADDITIONAL_LEFS = $(foreach macro,$(RTM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(RTM_MACRO_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# Lay out the solver in three levels: the stage once as a hard block, the
# chain once with eight stage blocks, and rtm_iter with two chain blocks.
# The flow adds each block's abstract and its _typ model, which synthesis
# reads, and the timing reads the model of each corner instead. A parent
# reads its block from the model, not from its source, and instantiates it
# without parameters (the block is laid out at its own).
ifeq ($(DESIGN_NAME),rtm_iter_chain)
  export BLOCKS = rtm_iter_stage
  export VERILOG_FILES := $(filter-out %/rtm_iter_stage.v,$(VERILOG_FILES))
  export VERILOG_DEFINES += -D RTM_ITER_STAGE_BLOCK
  RTM_BLOCK_DIR = $(WORK_HOME)/results/$(PLATFORM)/$(DESIGN_NICKNAME)_rtm_iter_stage/$(FLOW_VARIANT)
  RTM_BLOCK_WC_LIBS = $(RTM_BLOCK_DIR)/rtm_iter_stage_WC.lib
  RTM_BLOCK_BC_LIBS = $(RTM_BLOCK_DIR)/rtm_iter_stage_BC.lib
  export PDN_TCL = $(RTM_ROOT)/syn/pdn_blocks.tcl
endif
ifeq ($(DESIGN_NAME),rtm_iter)
  export BLOCKS = rtm_iter_chain
  export VERILOG_FILES := $(filter-out %/rtm_iter_chain.v %/rtm_iter_stage.v %/rtm_iter_gdelay.v,$(VERILOG_FILES))
  export VERILOG_DEFINES += -D RTM_ITER_CHAIN_BLOCK
  RTM_BLOCK_DIR = $(WORK_HOME)/results/$(PLATFORM)/$(DESIGN_NICKNAME)_rtm_iter_chain/$(FLOW_VARIANT)
  RTM_BLOCK_WC_LIBS = $(RTM_BLOCK_DIR)/rtm_iter_chain_WC.lib
  RTM_BLOCK_BC_LIBS = $(RTM_BLOCK_DIR)/rtm_iter_chain_BC.lib
  export PDN_TCL = $(RTM_ROOT)/syn/pdn_blocks.tcl
  export RTM_BLOCK_GRID = M6

  # Tap the clock of each chain block early by its own insertion delay
  # before the timing repair of the clock tree step
  export SKIP_CTS_REPAIR_TIMING = 1
  export POST_CTS_TCL = $(RTM_ROOT)/syn/block_clock.tcl
  export RTM_CLOCK_BLOCKS = rtm_iter_chain
  export RTM_CLOCK_BLOCK_LIBS = $(RTM_BLOCK_WC_LIBS)
endif

# Lay out one read and one write channel and place them as the eleven hard
# blocks of rtm_dma, six read and five write. RD0 to RD3 are built like the
# others, with their output slices in rtm_dma.
# A check run (RTM_BLOCK_CHECK=1) synthesizes the parent before the blocks
# exist, so it takes them as black boxes from their source instead.
ifeq ($(DESIGN_NAME),rtm_dma)
  RTM_DMA_BLOCKS = rtm_dma_rd_chan rtm_dma_wr_chan
  export VERILOG_DEFINES += -D RTM_DMA_CHAN_BLOCK
  ifeq ($(RTM_BLOCK_CHECK),1)
    export SYNTH_BLACKBOXES = $(RTM_DMA_BLOCKS)
  else
    export BLOCKS = $(RTM_DMA_BLOCKS)
    export VERILOG_FILES := $(filter-out $(foreach block,$(RTM_DMA_BLOCKS),%/$(block).v),$(VERILOG_FILES))
    RTM_BLOCK_WC_LIBS = $(foreach block,$(RTM_DMA_BLOCKS),$(WORK_HOME)/results/$(PLATFORM)/$(DESIGN_NICKNAME)_$(block)/$(FLOW_VARIANT)/$(block)_WC.lib)
    RTM_BLOCK_BC_LIBS = $(foreach block,$(RTM_DMA_BLOCKS),$(WORK_HOME)/results/$(PLATFORM)/$(DESIGN_NICKNAME)_$(block)/$(FLOW_VARIANT)/$(block)_BC.lib)
  endif
  export PDN_TCL = $(RTM_ROOT)/syn/pdn_blocks.tcl
endif

# Slow and fast corners, the macros have a single timing view
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(RTM_MACRO_LIBS) $(RTM_BLOCK_WC_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(RTM_MACRO_LIBS) $(RTM_BLOCK_BC_LIBS)

# Repair hold to 5 ps above zero: detailed routing moves the hold slack of
# a repaired path by a few picoseconds either way
export HOLD_SLACK_MARGIN = 5

# Repair the gradient unit's hold to 40 ps, as the solver stage's: its
# global-routing estimate left a macro data pin at -0.0 ps at BC, and such
# pins lost up to 29 ps between global and detailed routing in the stage
ifeq ($(DESIGN_NAME),rtm_grad)
  export HOLD_SLACK_MARGIN = 40
endif

# Repair the scratchpad's hold to 40 ps as well: with the 5 ps margin its
# detailed routing left -2.9 ps at BC
ifeq ($(DESIGN_NAME),rtm_spad)
  export HOLD_SLACK_MARGIN = 40
endif

# Floorplan and placement
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55
# The hard blocks stop at M5 or M6, and their parents keep wider channels
# between them for the routing on the lower layers
ifneq ($(filter rtm_iter rtm_iter_chain,$(DESIGN_NAME)),)
  export MACRO_PLACE_HALO = 10 10
else
  export MACRO_PLACE_HALO = 2 2
endif

# The RAM pins crowded the routing of the DMA channel blocks and of the
# scratchpad, where the macro placer left macros between the logic and the
# pins of others. Place them at the two core sides with their pins facing
# the logic, and widen the halo on the pin side for the fan-out.
# The ports then go on the top and bottom sides only, where no macro
# stands between them and the logic.
ifneq ($(filter rtm_dma_rd_chan rtm_dma_wr_chan rtm_spad,$(DESIGN_NAME)),)
  export MACRO_PLACE_HALO = 6 2
  export MACRO_PLACEMENT_TCL = $(RTM_ROOT)/syn/edge_macros.tcl
  export PLACE_PINS_ARGS = -exclude left:* -exclude right:*
endif

# The macro placer finds no balanced partition of eight equal blocks, so the
# chain's stages are placed by a script in a die sized for them. The chain
# takes its ports on the left side only, where rtm_iter keeps its own logic.
ifeq ($(DESIGN_NAME),rtm_iter_chain)
  export CORE_UTILIZATION =
  export DIE_AREA = 0 0 660 450
  export CORE_AREA = 2 2 658 448
  export MACRO_PLACEMENT_TCL = $(RTM_ROOT)/syn/chain_macros.tcl
  export PLACE_PINS_ARGS = -exclude right:* -exclude top:* -exclude bottom:*
endif

# Stack the two chains at the right of a column that holds the logic of
# rtm_iter, with its ports on the left side
ifeq ($(DESIGN_NAME),rtm_iter)
  export CORE_UTILIZATION =
  export DIE_AREA = 0 0 780 960
  export CORE_AREA = 2 2 778 958
  export MACRO_PLACEMENT_TCL = $(RTM_ROOT)/syn/iter_macros.tcl
  export PLACE_PINS_ARGS = -exclude right:* -exclude top:* -exclude bottom:*
endif

# The macro placer stacked the DMA channel blocks along the die edges with
# their pin edges 20 um from each other or 12 um from the die edge, and
# global routing overflowed there. A script places them in three rows of
# four with 37 um channels for their pins instead. No rows are left in the
# narrow gaps beside a block: with cells there, the hold repair after global
# routing stalled in its incremental routing. The ports stay off the sides where
# a block row stands, and the command ports and the reset, which reach every
# block, are kept at the middle of the top edge.
ifeq ($(DESIGN_NAME),rtm_dma)
  export CORE_UTILIZATION =
  export DIE_AREA = 0 0 360 372
  export CORE_AREA = 2 2 358 370
  export MACRO_PLACEMENT_TCL = $(RTM_ROOT)/syn/dma_macros.tcl
  export IO_CONSTRAINTS = $(RTM_ROOT)/syn/dma_pins.tcl
  export MACRO_ROWS_HALO_X = 6.5
  export MACRO_ROWS_HALO_Y = 4
  export PLACE_PINS_ARGS = -exclude left:22-110 -exclude left:143-231 -exclude left:264-352 \
    -exclude right:22-110 -exclude right:143-231 -exclude right:264-352
endif

# Repair the hold of rtm_dma to 20 ps and its slew to 10 % below the limit.
# The clock pins of its blocks hang on long leaf nets, and the last
# placement and routing update of the global routing step moved the hold
# slack of port paths into the blocks from +5.0 to -10.0 ps and left the
# fan-out of the read data 7 % over the slew limit.
ifeq ($(DESIGN_NAME),rtm_dma)
  export HOLD_SLACK_MARGIN = 20
  export SLEW_MARGIN = 10
endif

# A hard block stops at M5, where its supply pins are, so that its parent
# routes over it on M6 and M7 and lands its M6 stripes on the block's grid.
# The lower utilization makes up for the two layers the block gives up.
ifeq ($(RTM_HARD_BLOCK),1)
  export MAX_ROUTING_LAYER = M5
  export PDN_TCL = $(RTM_ROOT)/syn/pdn_block.tcl
  export CORE_UTILIZATION = 30
endif

# The chain is a hard block with hard blocks of its own. It routes up to M6,
# over its stages on M6 only, and brings its grid out as M6 pins, so that
# rtm_iter routes over it on M7 and lands M7 stripes on it.
ifeq ($(DESIGN_NAME),rtm_iter_chain)
  export MAX_ROUTING_LAYER = M6
endif
