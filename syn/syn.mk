# Synthesis and layout on ASAP7

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

BUILD ?= build
PYTHON ?= python3
FLOW_HOME ?=
SYNTH_DIR := $(BUILD)/synth

# Default build at full size, or one unit with SYNTH_TOP=rtm_<unit>
SYNTH_TOP ?= rtm_top
SYNTH_PARAMS ?= CHAINS=2 STAGES=32 LINE_W=960 CHAIN_W=512 SPAD_EN=1 SPAD_KIB=512 POST_EN=1 TRI_EN=1
SYNTH_UNITS ?= csr seq dma pyr warp grad iter prop post spad
SYNTH_PERIOD := 1667

# Modules kept as their own netlist, each mapped once per parameter set
SYNTH_KEEP ?= rtm_csr rtm_seq rtm_dma rtm_pyr rtm_warp rtm_grad rtm_iter rtm_iter_stage \
  rtm_prop rtm_post rtm_spad
SYNTH_JOBS ?= 3
SYNTH_CACHE ?= $(SYNTH_DIR)/cache

# ABC script: speed is the layout flow script, fast the shorter built-in one
SYNTH_ABC ?= speed

# Slow-corner cells, with the same cells left out as in the layout flow
ASAP7_DIR = $(FLOW_HOME)/platforms/asap7
ASAP7_LIB = $(ASAP7_DIR)/lib/NLDM
SYNTH_DFF_LIB = $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
SYNTH_STD_LIBS = $(ASAP7_LIB)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(SYNTH_DFF_LIB) \
  $(ASAP7_LIB)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYNTH_MACROS = fakeram7_256x256 fakeram7_2048x39 fakeram7_128x64 fakeram7_256x32 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
SYNTH_MACRO_LIBS = $(foreach macro,$(SYNTH_MACROS),$(ASAP7_LIB)/$(macro).lib)
SYNTH_LEFS = $(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef $(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
  $(foreach macro,$(SYNTH_MACROS),$(ASAP7_DIR)/lef/$(macro).lef)
SYNTH_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

SYNTH_ENV = TMPDIR=/tmp \
  RTM_STD_LIBS="$(SYNTH_STD_LIBS)" \
  RTM_DFF_LIB="$(SYNTH_DFF_LIB)" \
  RTM_MACRO_LIBS="$(SYNTH_MACRO_LIBS)" \
  RTM_LEFS="$(SYNTH_LEFS)" \
  RTM_DONT_USE="$(SYNTH_DONT_USE)" \
  RTM_PERIOD=$(SYNTH_PERIOD) \
  RTM_ABC_SCRIPT=$(if $(filter speed,$(SYNTH_ABC)),$(FLOW_HOME)/scripts/abc_speed.script) \
  RTM_ABC_DRIVER=BUFx2_ASAP7_75t_R \
  RTM_ABC_LOAD=3.898 \
  RTM_TIEHI="TIEHIx1_ASAP7_75t_R H" \
  RTM_TIELO="TIELOx1_ASAP7_75t_R L" \
  RTM_SDC=syn/constraints.sdc

# Synthesize one top into a linked netlist, $(1) is the module and $(2) the unit name.
# The coarse steps run on the whole design, then every kept module is mapped
# on its own, SYNTH_JOBS at a time, and the netlists are linked again.
define synth_netlist_one
	@echo "synth: $(1) into $(SYNTH_DIR)/$(2)"
	@rm -rf $(SYNTH_DIR)/$(2)
	@mkdir -p $(SYNTH_DIR)/$(2)/modules
	@if [ "$(1)" = rtm_top ]; then \
	  echo "-f rtl/rtm.f" > $(SYNTH_DIR)/$(2)/files.f; \
	else \
	  grep -v -e '^-f' -e 'rtm_top.v' rtl/rtm.f > $(SYNTH_DIR)/$(2)/files.f; \
	  echo "-f rtl/$(2)/files.f" >> $(SYNTH_DIR)/$(2)/files.f; \
	fi
	@echo "synth: elaborating $(1) and running the coarse steps"
	@$(SYNTH_ENV) RTM_TOP=$(1) RTM_FLIST=$(SYNTH_DIR)/$(2)/files.f RTM_OUT=$(SYNTH_DIR)/$(2) \
	  RTM_PARAMS="$(SYNTH_PARAMS)" RTM_KEEP="$(SYNTH_KEEP)" PYTHON=$(PYTHON) \
	  yosys -q -l $(SYNTH_DIR)/$(2)/yosys.log -c syn/synth_elab.tcl > /dev/null 2>&1 || \
	  { echo "synth: $(1) elaboration FAILED, see $(SYNTH_DIR)/$(2)/yosys.log"; \
	    grep -i -m 5 -e error $(SYNTH_DIR)/$(2)/yosys.log || true; }
	@if [ -f $(SYNTH_DIR)/$(2)/coarse.il ]; then \
	  echo "synth: mapping $$(wc -l < $(SYNTH_DIR)/$(2)/modules.txt) modules, $(SYNTH_JOBS) at a time"; \
	  $(SYNTH_ENV) PYTHON=$(PYTHON) xargs -P $(SYNTH_JOBS) -I {} \
	    syn/map_module.sh $(SYNTH_DIR)/$(2) {} $(SYNTH_CACHE) \
	    < $(SYNTH_DIR)/$(2)/map_order.txt || true; \
	  $(SYNTH_ENV) RTM_TOP=$(1) RTM_OUT=$(SYNTH_DIR)/$(2) \
	    yosys -q -l $(SYNTH_DIR)/$(2)/link.log -c syn/synth_link.tcl > /dev/null 2>&1 || \
	    { echo "synth: $(1) linking FAILED, see $(SYNTH_DIR)/$(2)/link.log"; \
	      grep -i -m 5 -e error $(SYNTH_DIR)/$(2)/link.log || true; }; \
	fi
endef

# Synthesize and time one top
define synth_one
	$(call synth_netlist_one,$(1),$(2))
	$(call sta_one,$(1),$(2))
endef

# Time one synthesized top
define sta_one
	@rm -f $(SYNTH_DIR)/$(2)/timing.txt $(SYNTH_DIR)/$(2)/setup_paths.txt \
	  $(SYNTH_DIR)/$(2)/unit_pins.txt $(SYNTH_DIR)/$(2)/boundary_paths.txt
	@if [ -f $(SYNTH_DIR)/$(2)/stat.json ] && [ -f $(SYNTH_DIR)/$(2)/leaves.txt ]; then \
	  echo "synth: buffering $$(wc -l < $(SYNTH_DIR)/$(2)/leaves.txt) modules alone, $(SYNTH_JOBS) at a time"; \
	  rm -f $(SYNTH_DIR)/$(2)/modules/*.buffered.v; \
	  $(SYNTH_ENV) RTM_OUT=$(SYNTH_DIR)/$(2) xargs -P $(SYNTH_JOBS) -I {} sh -c \
	    'RTM_MODULE={} openroad -no_init -no_splash -exit syn/sta_module.tcl > $(SYNTH_DIR)/$(2)/modules/{}.sta.log 2>&1 \
	      && grep "^sta:" $(SYNTH_DIR)/$(2)/modules/{}.sta.log \
	      || echo "synth: {} buffering FAILED, see $(SYNTH_DIR)/$(2)/modules/{}.sta.log"' \
	    < $(SYNTH_DIR)/$(2)/leaves.txt || true; \
	fi
	@if [ -f $(SYNTH_DIR)/$(2)/stat.json ] && [ -s $(SYNTH_DIR)/$(2)/instances.txt ]; then \
	  echo "synth: listing the loads behind the unit inputs of $(1)"; \
	  $(SYNTH_ENV) RTM_TOP=$(1) RTM_UNIT=$(2) RTM_OUT=$(SYNTH_DIR)/$(2) \
	    openroad -no_init -no_splash -exit syn/unit_pins.tcl > $(SYNTH_DIR)/$(2)/unit_pins.log 2>&1 \
	    && grep "^sta:" $(SYNTH_DIR)/$(2)/unit_pins.log \
	    || echo "synth: $(1) unit input loads FAILED, see $(SYNTH_DIR)/$(2)/unit_pins.log"; \
	fi
	@if [ -f $(SYNTH_DIR)/$(2)/stat.json ]; then \
	  echo "synth: timing $(1)"; \
	  $(SYNTH_ENV) RTM_TOP=$(1) RTM_UNIT=$(2) RTM_OUT=$(SYNTH_DIR)/$(2) \
	    openroad -no_init -no_splash -exit syn/sta.tcl > $(SYNTH_DIR)/$(2)/sta.log 2>&1 || \
	    echo "synth: $(1) timing FAILED, see $(SYNTH_DIR)/$(2)/sta.log"; \
	fi
endef

.PHONY: synth synth-netlist synth-units synth-summary synth-ram-check pnr pnr-check

synth-tools:
	@[ -n "$(FLOW_HOME)" ] && [ -d "$(ASAP7_DIR)" ] || { echo "synth: FLOW_HOME does not point to the layout flow"; exit 1; }
	@command -v yosys > /dev/null || { echo "synth: yosys not found"; exit 1; }
	@command -v openroad > /dev/null || { echo "synth: openroad not found"; exit 1; }
.PHONY: synth-tools

synth: synth-tools
	$(call synth_one,$(SYNTH_TOP),$(if $(filter rtm_top,$(SYNTH_TOP)),top,$(patsubst rtm_%,%,$(SYNTH_TOP))))
	@$(PYTHON) syn/summary.py $(SYNTH_DIR) $(if $(filter rtm_top,$(SYNTH_TOP)),top,$(patsubst rtm_%,%,$(SYNTH_TOP)))

# Linked netlist of SYNTH_TOP without the timing run
synth-netlist: synth-tools
	$(call synth_netlist_one,$(SYNTH_TOP),$(if $(filter rtm_top,$(SYNTH_TOP)),top,$(patsubst rtm_%,%,$(SYNTH_TOP))))
	@netlist=$(SYNTH_DIR)/$(if $(filter rtm_top,$(SYNTH_TOP)),top,$(patsubst rtm_%,%,$(SYNTH_TOP)))/netlist.v; \
	  if [ -f $$netlist ]; then echo "synth: netlist written to $$netlist"; \
	  else echo "synth: no netlist, $$netlist is missing"; exit 1; fi

synth-units: synth-tools
	@for unit in $(SYNTH_UNITS); do \
	  if [ -f rtl/$$unit/files.f ]; then \
	    $(MAKE) --no-print-directory -f syn/syn.mk synth-unit-one BUILD=$(BUILD) SYNTH_UNIT=$$unit \
	      SYNTH_PARAMS="$(SYNTH_PARAMS)" || true; \
	  else \
	    echo "synth: rtm_$$unit has no file list rtl/$$unit/files.f"; \
	  fi; \
	done
	@$(PYTHON) syn/summary.py $(SYNTH_DIR) $(SYNTH_UNITS)

synth-unit-one:
	$(call synth_one,rtm_$(SYNTH_UNIT),$(SYNTH_UNIT))

# Time an existing netlist again, SYNTH_UNIT=<unit>
synth-sta: synth-tools
	$(call sta_one,$(if $(filter top,$(SYNTH_UNIT)),rtm_top,rtm_$(SYNTH_UNIT)),$(SYNTH_UNIT))
	@$(PYTHON) syn/summary.py $(SYNTH_DIR) $(SYNTH_UNIT)
.PHONY: synth-unit-one synth-sta

# Check the macro mapping of the RAM wrappers against a reference array
RAM_CHECK_DIR := $(BUILD)/syn-ram-check
RAM_CHECK_SRCS := rtl/common/rtm_ram_1p.v rtl/common/rtm_ram_1r1w.v $(wildcard syn/models/*.v) \
  syn/tb/rtm_ram_map_check.sv syn/tb/rtm_ram_map_tb.sv

synth-ram-check:
	@echo "ram check: building the mapped wrappers in $(RAM_CHECK_DIR)"
	@mkdir -p $(RAM_CHECK_DIR)
	@verilator --binary --timing --assert -Wall -DRTM_ASAP7_MACROS --x-assign unique --x-initial unique \
	  -j 2 --top-module rtm_ram_map_tb -Mdir $(RAM_CHECK_DIR)/obj $(RAM_CHECK_SRCS) \
	  > $(RAM_CHECK_DIR)/build.log 2>&1 || \
	  { tail -n 20 $(RAM_CHECK_DIR)/build.log; echo "ram check: build FAILED"; echo "0 passed, 1 failed"; exit 1; }
	@$(RAM_CHECK_DIR)/obj/Vrtm_ram_map_tb +verilator+rand+reset+2 +verilator+seed+1

# Count the macros of every unit at the layout sizes
PNR_PARAMS ?= CHAINS=2 STAGES=8 LINE_W=240 CHAIN_W=128 SPAD_EN=1 SPAD_KIB=32 POST_EN=1 TRI_EN=1
PNR_MACRO_DIR := $(BUILD)/pnr-macros

pnr-macros: synth-tools
	@pass=0; fail=0; \
	for unit in $(SYNTH_UNITS) top; do \
	  dir=$(PNR_MACRO_DIR)/$$unit; mkdir -p $$dir; rm -f $$dir/macros.txt; \
	  if [ $$unit = top ]; then top=rtm_top; echo "-f rtl/rtm.f" > $$dir/files.f; \
	  else top=rtm_$$unit; grep -v -e '^-f' -e 'rtm_top.v' rtl/rtm.f > $$dir/files.f; \
	    echo "-f rtl/$$unit/files.f" >> $$dir/files.f; fi; \
	  if [ $$unit != top ] && [ ! -f rtl/$$unit/files.f ]; then \
	    echo "pnr-macros: $$top FAILED, rtl/$$unit/files.f is missing"; fail=$$((fail + 1)); continue; fi; \
	  if $(SYNTH_ENV) RTM_TOP=$$top RTM_OUT=$$dir RTM_FLIST=$$dir/files.f RTM_PARAMS="$(PNR_PARAMS)" \
	    RTM_MACROS="$(SYNTH_MACROS)" yosys -q -l $$dir/yosys.log -c syn/macros.tcl > /dev/null 2>&1; then \
	    echo "pnr-macros: $$top $$(awk '$$2 > 0 {printf "%s x%s ", $$1, $$2}' $$dir/macros.txt)"; pass=$$((pass + 1)); \
	  else echo "pnr-macros: $$top FAILED, see $$dir/yosys.log"; fail=$$((fail + 1)); fi; \
	done; \
	echo "$$pass passed, $$fail failed"; [ $$fail -eq 0 ]
.PHONY: pnr-macros

# Layout flow at the layout size, every top in PNR_TOPS one after the
# other, or the one in PNR_TOP. The hard blocks of a top go first.
PNR_TOPS = rtm_iter rtm_prop rtm_csr rtm_seq rtm_post rtm_spad rtm_grad rtm_warp rtm_dma rtm_pyr
PNR_TOP ?=
PNR_DIR = $(abspath $(BUILD))/pnr
PNR_CORES ?= $(shell nproc)
# The detailed router's memory grows with its threads, so a parent with hard
# blocks can run on fewer cores than its blocks. The solver with its two
# chain blocks peaked at 21.8 GB on 5 cores, so it takes at most 5.
PNR_BLOCK_CORES ?= $(PNR_CORES)
PNR_ITER_CORES ?= 5
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile WORK_HOME=$(PNR_DIR) NUM_CORES=$(PNR_CORES)
PNR_BLOCK = $(PNR_FLOW) DESIGN_CONFIG=$(CURDIR)/syn/$$block/config.mk NUM_CORES=$(PNR_BLOCK_CORES)
PNR_DESIGN = $(PNR_FLOW) DESIGN_CONFIG=$(CURDIR)/syn/config.mk DESIGN_NAME=$(PNR_ONE)
PNR_CORNERS = RUN_SCRIPT=$(CURDIR)/syn/pnr_corners.tcl RUN_LOG_NAME_STEM=6_corners

# Hard blocks of a top, each with its own config.mk under syn/, in the
# order of their layout. The solver's stage is a block of its chain.
pnr_blocks = $(if $(filter rtm_iter,$(1)),rtm_iter_stage rtm_iter_chain) \
  $(if $(filter rtm_dma,$(1)),rtm_dma_rd_chan rtm_dma_wr_chan)

# Flow folder of a block, whose nickname is its parent's followed by the
# block name
pnr_block_run = rotuma_$(patsubst rtm_%,%,$(1))_$(if $(filter rtm_iter_stage,$(2)),rtm_iter_chain_)$(2)

# Flow folders of a top, its blocks first
pnr_runs = $(foreach block,$(call pnr_blocks,$(1)),$(call pnr_block_run,$(1),$(block))) \
  rotuma_$(patsubst rtm_%,%,$(1))

pnr: synth-tools
	@fail=0; \
	for top in $(or $(PNR_TOP),$(PNR_TOPS)); do \
	  cores=$(PNR_CORES); \
	  if [ $$top = rtm_iter ] && [ $$cores -gt $(PNR_ITER_CORES) ]; then cores=$(PNR_ITER_CORES); fi; \
	  $(MAKE) --no-print-directory -f syn/syn.mk pnr-one BUILD=$(BUILD) PNR_ONE=$$top PNR_CORES=$$cores \
	    PNR_BLOCK_CORES=$(PNR_BLOCK_CORES) \
	    || { echo "pnr: $$top FAILED in the flow"; fail=1; }; \
	done; \
	$(MAKE) --no-print-directory -f syn/syn.mk pnr-report BUILD=$(BUILD) PNR_TOP="$(PNR_TOP)" || fail=1; \
	[ $$fail -eq 0 ]

# Lay out one top, its hard blocks first. The abstract of each block is
# written once per corner and once as the _typ model that the parent's
# synthesis reads.
pnr-one:
	@echo "pnr: $(PNR_ONE) through the layout flow into $(PNR_DIR) on $(PNR_CORES) cores, blocks on $(PNR_BLOCK_CORES)"
	@for block in $(call pnr_blocks,$(PNR_ONE)); do \
	  echo "pnr: $$block as a hard block of $(PNR_ONE)"; \
	  $(PNR_BLOCK) generate_abstract; \
	  $(PNR_BLOCK) do-generate_abstract CORNERS=; \
	  $(PNR_BLOCK) run $(PNR_CORNERS); \
	done
	$(PNR_DESIGN) finish
	$(PNR_DESIGN) run $(PNR_CORNERS)

# Report every top laid out so far, or the one in PNR_TOP, from the flow
# folders in PNR_REPORT_DIRS
PNR_REPORT_DIRS ?= $(PNR_DIR)

pnr-report:
	@$(PYTHON) syn/pnr_report.py $(PNR_REPORT_DIRS) -- $(foreach top,$(or $(PNR_TOP),$(PNR_TOPS)),$(call pnr_runs,$(top)))

# Time the last step of each run in the flow folders of PNR_STA_WORK, or
# the step in PNR_STA_ODB, with constraints.sdc at both corners. A placed
# step gets a clock tree first, without the flow's timing repair.
PNR_STA_WORK ?= $(PNR_DIR)
PNR_STA_CORES ?= 2
PNR_STA_TOPS = $(or $(PNR_TOP),rtm_iter_stage $(filter-out rtm_iter,$(PNR_TOPS)))
pnr_sta_run = $(if $(filter rtm_iter_stage,$(1)),$(call pnr_block_run,rtm_iter,$(1)),rotuma_$(patsubst rtm_%,%,$(1)))
pnr_sta_config = $(CURDIR)/syn/$(if $(filter rtm_iter_stage,$(1)),rtm_iter_stage/)config.mk

pnr-sta:
	@fail=0; \
	$(foreach top,$(PNR_STA_TOPS),\
	results=$(abspath $(PNR_STA_WORK))/results/asap7/$(call pnr_sta_run,$(top))/base; \
	echo "pnr-sta: $(top) from $$results"; \
	if [ ! -d $$results ]; then echo "pnr-sta: $(top) FAILED, no flow folder"; fail=1; \
	else $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile WORK_HOME=$(abspath $(BUILD))/pnr-sta NUM_CORES=$(PNR_STA_CORES) \
	  DESIGN_CONFIG=$(call pnr_sta_config,$(top)) DESIGN_NAME=$(top) \
	  PNR_STA_RESULTS=$$results PNR_STA_ODB=$(PNR_STA_ODB) \
	  RUN_SCRIPT=$(CURDIR)/syn/pnr_sta.tcl RUN_LOG_NAME_STEM=pnr_sta run \
	  || { echo "pnr-sta: $(top) FAILED"; fail=1; }; fi; ) \
	[ $$fail -eq 0 ]

# Check the flow configuration up to synthesis, synthesizing again every
# time because the flow does not see a change of the configuration. The
# blocks of rtm_dma are synthesized first, and the parent takes them as black
# boxes, because their models exist only after their layout. Its check ends
# with the Yosys netlist: the black boxes read from source carry parameters,
# which the netlist reader of OpenROAD rejects.
PNR_CHECK_TOP = $(or $(PNR_TOP),rtm_top)
PNR_CHECK_BLOCKS = $(filter rtm_dma_%,$(call pnr_blocks,$(PNR_CHECK_TOP)))
PNR_CHECK = $(PNR_FLOW) DESIGN_CONFIG=$(CURDIR)/syn/config.mk DESIGN_NAME=$(PNR_CHECK_TOP) RTM_BLOCK_CHECK=1
PNR_CHECK_GOAL = $(if $(strip $(PNR_CHECK_BLOCKS)),$(PNR_DIR)/results/asap7/rotuma_$(patsubst rtm_%,%,$(PNR_CHECK_TOP))/base/1_2_yosys.v,synth)

pnr-check: synth-tools
	@echo "pnr-check: $(PNR_CHECK_TOP) through flow synthesis into $(PNR_DIR)"
	@for block in $(PNR_CHECK_BLOCKS); do \
	  echo "pnr-check: $$block as a hard block of $(PNR_CHECK_TOP)"; \
	  $(PNR_BLOCK) clean_synth; \
	  $(PNR_BLOCK) synth; \
	done
	$(PNR_CHECK) clean_synth
	$(PNR_CHECK) $(PNR_CHECK_GOAL)
.PHONY: pnr-one pnr-report pnr-sta
