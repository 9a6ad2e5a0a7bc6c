# Gate-level checks of the synthesized top

GLS_DIR := $(BUILD)/gls
GLS_PARAMS ?= CHAINS=2 STAGES=8 LINE_W=240 CHAIN_W=128 SPAD_EN=1 SPAD_KIB=32 POST_EN=1 TRI_EN=1
GLS_SYNTH_JOBS ?= 2
GLS_SYNTH_CACHE ?= $(BUILD)/synth/cache
GLS_NETLIST := $(GLS_DIR)/synth/top/netlist.v
GLS_STAT := $(GLS_DIR)/synth/top/stat.txt
GLS_SIM_DIR := $(GLS_DIR)/sim
GLS_SIM_MODULES := $(GLS_SIM_DIR)/modules
GLS_SIM_NETLIST := $(GLS_SIM_MODULES)/rtm_top.v

GLS_TB_PARAMS := $(addprefix -G,$(GLS_PARAMS))
GLS_TEST ?= gls_one_job
GLS_SEED ?= 1
GLS_TIMEOUT ?= 7200
GLS_VL_FLAGS ?=

# Cell models of the platform, used where they lie
GLS_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS = $(sort $(wildcard $(GLS_CELL_DIR)/*RVT*.v)) $(GLS_CELL_DIR)/empty.v
GLS_MACROS := $(sort $(wildcard syn/models/*.v))

.PHONY: gls gls-netlist gls-xstart gls-test gls-inputs

# Synthesize the layout-size top into one netlist, without the timing run
gls-netlist:
	@echo "gls: synthesizing rtm_top with $(GLS_PARAMS) into $(GLS_DIR)/synth"
	@start=$$(date +%s); \
	nice $(MAKE) --no-print-directory -f syn/syn.mk synth-netlist BUILD=$(GLS_DIR) SYNTH_TOP=rtm_top \
	  SYNTH_PARAMS="$(GLS_PARAMS)" SYNTH_JOBS=$(GLS_SYNTH_JOBS) SYNTH_CACHE=$(GLS_SYNTH_CACHE) \
	  FLOW_HOME=$(FLOW_HOME); \
	echo "gls: netlist written in $$(( $$(date +%s) - start )) s"
	@awk '/=== design hierarchy ===/ { top = 1 } top && /cells$$/ { print "gls: " $$1 " cells in the linked hierarchy"; exit }' \
	  $(GLS_STAT)

# Refuse to run without the netlist and its tools
gls-inputs:
	@[ -f $(GLS_NETLIST) ] || { echo "gls: FAIL no netlist $(GLS_NETLIST), run make gls-netlist first"; exit 1; }
	@[ -n "$(FLOW_HOME)" ] && [ -f $(GLS_CELL_DIR)/empty.v ] || \
	  { echo "gls: FAIL no ASAP7 cell models, FLOW_HOME does not point to the layout flow"; exit 1; }
	@newer=$$(find rtl -newer $(GLS_NETLIST) \( -name '*.v' -o -name '*.vh' \) | head -n 3 | tr '\n' ' '); \
	  [ -z "$$newer" ] || { echo "gls: FAIL the netlist is older than $$newer, run make gls-netlist again"; exit 1; }
	@grep -q -E '^[[:space:]]*initial' $(GLS_NETLIST) && \
	  { echo "gls: FAIL the netlist holds initial values"; exit 1; } || true

# Start the netlist from X in Icarus and check the control outputs after reset
gls-xstart: gls-inputs
	@mkdir -p $(GLS_DIR)/xstart
	@echo "gls-xstart: compiling the netlist with the cell and macro models"
	@start=$$(date +%s); \
	if ! iverilog -g2005 -o $(GLS_DIR)/xstart/xstart.vvp -s rtm_gls_xstart_tb \
	    $(GLS_NETLIST) $(GLS_MACROS) $(GLS_CELLS) dv/gls/rtm_gls_macro_x.v dv/gls/rtm_gls_xstart_tb.v \
	    > $(GLS_DIR)/xstart/build.log 2>&1; then \
	  grep -v -e 'sorry: ifnone with an edge-sensitive path' $(GLS_DIR)/xstart/build.log | tail -n 20; \
	  echo "gls-xstart: FAIL, the netlist does not compile in Icarus"; exit 1; \
	fi; \
	echo "gls-xstart: simulating"; \
	nice vvp -n $(GLS_DIR)/xstart/xstart.vvp > $(GLS_DIR)/xstart/run.log 2>&1 || true; \
	grep '^gls-xstart:' $(GLS_DIR)/xstart/run.log || true; \
	echo "gls-xstart: $$(( $$(date +%s) - start )) s wall, log $(GLS_DIR)/xstart/run.log"; \
	grep -q '^gls-xstart: PASS' $(GLS_DIR)/xstart/run.log

# Translate the netlist for Verilator: every cell becomes the logic function of its
# liberty entry and every flop a plain register, while the netlist modules and the
# macro instances stay. Verilator 5.052 did not finish a build of the netlist with
# the cells as module instances, with or without inlining.
$(GLS_SIM_NETLIST): $(GLS_NETLIST) dv/gls/gls_translate.tcl
	@rm -rf $(GLS_SIM_MODULES)
	@mkdir -p $(GLS_SIM_DIR)
	@echo "gls-test: translating the netlist through the liberty cell functions"
	@start=$$(date +%s); \
	RTM_NETLIST=$(GLS_NETLIST) RTM_OUT=$(GLS_SIM_DIR) RTM_STD_LIBS="$(SYNTH_STD_LIBS)" \
	  RTM_MACRO_LIBS="$(SYNTH_MACRO_LIBS)" nice yosys -q -l $(GLS_SIM_DIR)/translate.log \
	  -c dv/gls/gls_translate.tcl > /dev/null 2>&1 || \
	  { grep -i -m 5 -e error $(GLS_SIM_DIR)/translate.log; rm -rf $(GLS_SIM_MODULES); \
	    echo "gls-test: FAIL, the netlist does not translate, see $(GLS_SIM_DIR)/translate.log"; exit 1; }; \
	sed 's/^/gls-test: /' $(GLS_SIM_DIR)/translate.txt; \
	echo "gls-test: translated in $$(( $$(date +%s) - start )) s"
	@if grep -q -E '^[[:space:]]*initial' $(GLS_SIM_MODULES)/*.v; then \
	  rm -rf $(GLS_SIM_MODULES); echo "gls-test: FAIL the translated netlist holds initial values"; exit 1; fi

# Large units of the translated netlist, each built alone as a library that the
# testbench build links. One build of the whole netlist took more than 6 GB, and
# the hierarchical mode of Verilator 5.052 refuses --timing in its blocks, so the
# blocks are made here with --lib-create and without --timing.
GLS_BLOCK_DIR := $(GLS_DIR)/tb/blocks
GLS_BLOCKS := rtm_dma rtm_grad rtm_iter rtm_iter_stage rtm_post rtm_pyr rtm_spad rtm_warp
GLS_BLOCK_LIBS := $(foreach block,$(GLS_BLOCKS),$(GLS_BLOCK_DIR)/$(block)/lib$(block).a)
GLS_BLOCK_WRAPPERS := $(foreach block,$(filter-out rtm_iter_stage,$(GLS_BLOCKS)),$(GLS_BLOCK_DIR)/$(block)/$(block).sv)

# Build one block library, $(1) is the module and $(2) the wrappers of its blocks.
# A library wrapper makes each output depend on every input, which Verilator
# reports as a loop between the blocks (UNOPTFLAT) and settles by iteration. The
# wrapper ports that Verilator renamed for C++ (abort) get their netlist names back.
define gls_block
$(GLS_BLOCK_DIR)/$(1)/lib$(1).a: $(GLS_SIM_NETLIST) $(GLS_MACROS) $(2) dv/gls/gls.mk dv/gls/gls_wrapper_ports.py
	@mkdir -p $(GLS_BLOCK_DIR)
	@echo "gls-test: building $(1) of the translated netlist"
	@start=$$$$(date +%s); \
	nice $(VERILATOR) --cc --build -j $(VL_JOBS) --lib-create $(1) --top-module $(1) \
	  $(TB_WARN) -Wno-SYMRSVDWORD -Wno-UNOPTFLAT --x-assign unique --x-initial unique $(GLS_VL_FLAGS) \
	  -Mdir $(GLS_BLOCK_DIR)/$(1) $(2) $(GLS_SIM_MODULES)/$(1).v $(GLS_MACROS) \
	  -CFLAGS -O1 > $(GLS_BLOCK_DIR)/$(1).log 2>&1 || \
	  { grep -e '%Error' $(GLS_BLOCK_DIR)/$(1).log | head -n 20; tail -n 5 $(GLS_BLOCK_DIR)/$(1).log; \
	    echo "gls-test: FAIL, $(1) of the netlist does not build"; exit 1; }; \
	echo "gls-test: $(1) built in $$$$(( $$$$(date +%s) - start )) s"
	@$(PYTHON) dv/gls/gls_wrapper_ports.py $(GLS_BLOCK_DIR)/$(1)/$(1).sv
endef

# The solver stage is built before the solver chain that holds it
$(foreach block,$(filter-out rtm_iter,$(GLS_BLOCKS)),$(eval $(call gls_block,$(block))))
$(eval $(call gls_block,rtm_iter,$(GLS_BLOCK_DIR)/rtm_iter_stage/rtm_iter_stage.sv))
$(GLS_BLOCK_DIR)/rtm_iter_stage/rtm_iter_stage.sv: $(GLS_BLOCK_DIR)/rtm_iter_stage/librtm_iter_stage.a

# Top-level testbench on the translated netlist, without the bound checkers of the RTL.
# The top, the registers, the sequencer and the propagation unit are read from the
# translated modules, and the other units through their library wrappers. The module
# directory is searched ahead of rtl/, and the dependency list is checked for RTL files.
GLS_TB_BIN := $(GLS_DIR)/tb/obj/Vrtm_tb

$(GLS_TB_BIN): $(GLS_BLOCK_LIBS) $(GLS_MACROS) $(TB_DEPS) $(RTM_MODEL_SRCS) dv/gls/gls.mk
	@mkdir -p $(GLS_DIR)/tb
	@echo "gls-test: building the testbench on the translated netlist"
	@start=$$(date +%s); \
	nice $(VERILATOR) --binary --timing --assert $(TB_WARN) -Wno-SYMRSVDWORD -Wno-UNOPTFLAT -j $(VL_JOBS) \
	  --x-assign unique --x-initial unique --timescale 1ns/1ps -DRTM_NETLIST $(GLS_VL_FLAGS) \
	  --top-module rtm_tb -Mdir $(GLS_DIR)/tb/obj -o Vrtm_tb \
	  -y $(GLS_SIM_MODULES) -Irtl -Idv/tb -Idv/tests/top $(GLS_TB_PARAMS) \
	  $(GLS_BLOCK_WRAPPERS) $(GLS_MACROS) $(TB_SRCS) \
	  -CFLAGS "-O1 -I$(CURDIR)/dv/model -I$(CURDIR)/include" \
	  $(abspath $(RTM_MODEL_SRCS) $(COVERAGE_TOP_SRCS) $(GLS_BLOCK_LIBS)) > $(GLS_DIR)/tb/build.log 2>&1 || \
	  { grep -e '%Error' $(GLS_DIR)/tb/build.log | head -n 20; tail -n 5 $(GLS_DIR)/tb/build.log; \
	    echo "gls-test: FAIL, the testbench does not build on the netlist"; exit 1; }; \
	if grep -h -o -E '(^|[[:space:]])rtl/[^[:space:]]*\.s?v([[:space:]]|$$)' $(GLS_DIR)/tb/obj/*.d | grep -q .; then \
	  rm -f $@; echo "gls-test: FAIL, the build read RTL modules instead of the netlist"; exit 1; fi; \
	echo "gls-test: built in $$(( $$(date +%s) - start )) s"

gls-test: gls-inputs
	@$(MAKE) --no-print-directory $(GLS_TB_BIN) $(CASE_DIR)/.done $(CASE_DIR)/.directed
	@echo "gls-test: $(GLS_TEST) on the netlist, seed $(GLS_SEED)"
	@start=$$(date +%s); \
	result=fail; \
	if timeout $(GLS_TIMEOUT) nice $(GLS_TB_BIN) +TEST=$(GLS_TEST) +SEED=$(GLS_SEED) +CASES=$(CASE_DIR) \
	    +verilator+rand+reset+2 +verilator+seed+$(GLS_SEED) > $(GLS_DIR)/tb/$(GLS_TEST).log 2>&1; then \
	  result=pass; \
	fi; \
	grep -e '^rtm_dpi_job_check:' -e 'FAIL' $(GLS_DIR)/tb/$(GLS_TEST).log | head -n 40 || true; \
	tail -n 2 $(GLS_DIR)/tb/$(GLS_TEST).log; \
	awk '/^rtm_dpi_job_check: tag .* writes logged, 0 mismatches$$/ { jobs++; writes += $$(NF - 4) } \
	  END { printf "gls-test: %d jobs matched the model, %d AXI write beats compared\n", jobs, writes }' \
	  $(GLS_DIR)/tb/$(GLS_TEST).log; \
	echo "gls-test: $(GLS_TEST) $$result in $$(( $$(date +%s) - start )) s wall, log $(GLS_DIR)/tb/$(GLS_TEST).log"; \
	[ $$result = pass ]

# Both checks on an existing netlist
gls:
	@mkdir -p $(GLS_DIR)
	@rm -f $(GLS_DIR)/*.result
	@for check in gls-xstart gls-test; do \
	  start=$$(date +%s); \
	  if $(MAKE) --no-print-directory $$check; then result=pass; else result=fail; fi; \
	  echo "$$result $$(( $$(date +%s) - start ))" > $(GLS_DIR)/$$check.result; \
	done
	@pass=0; fail=0; \
	for check in gls-xstart gls-test; do \
	  read -r result wall < $(GLS_DIR)/$$check.result; \
	  echo "gls: $$check $$result in $$wall s"; \
	  if [ $$result = pass ]; then pass=$$((pass + 1)); else fail=$$((fail + 1)); fi; \
	done; \
	echo "gls: $$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]
