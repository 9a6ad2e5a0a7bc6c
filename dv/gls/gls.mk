# Gate-level checks of the synthesized top

GLS_DIR := $(BUILD)/gls
GLS_PARAMS ?= STAGES=8 LINE_W=240 CHAIN_W=240 SPAD_EN=1 SPAD_KIB=32 POST_EN=1 TRI_EN=1
GLS_SYNTH_JOBS ?= 2
GLS_SYNTH_CACHE ?= $(BUILD)/synth/cache
GLS_NETLIST := $(GLS_DIR)/synth/top/netlist.v
GLS_STAT := $(GLS_DIR)/synth/top/stat.txt

GLS_TB_PARAMS := $(addprefix -G,$(GLS_PARAMS))
GLS_TEST ?= gls_one_job
GLS_SEED ?= 1
GLS_TIMEOUT ?= 7200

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
	@newer=$$(find rtl -newer $(GLS_NETLIST) -name '*.v' | head -n 3); \
	  [ -z "$$newer" ] || echo "gls: NOTE the netlist is older than $$newer, run make gls-netlist again"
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

# Top-level testbench on the netlist, in Verilator, without the bound checkers of the RTL.
# Module inlining is off because the inlining pass of Verilator 5.052 walks the cell list
# of a module once per cell, and had not finished after 15 minutes on this netlist.
GLS_TB_BIN := $(GLS_DIR)/tb/obj/Vrtm_tb

$(GLS_TB_BIN): $(GLS_NETLIST) $(GLS_MACROS) $(TB_DEPS) $(RTM_MODEL_SRCS) dv/gls/gls.mk
	@mkdir -p $(GLS_DIR)/tb
	@echo "gls-test: building the testbench on the netlist"
	@start=$$(date +%s); \
	nice $(VERILATOR) --binary --timing --assert $(TB_WARN) -Wno-SPECIFYIGN -j $(VL_JOBS) \
	  --x-assign unique --x-initial unique --timescale 1ns/1ps -fno-inline -DRTM_NETLIST \
	  --top-module rtm_tb -Mdir $(GLS_DIR)/tb/obj -o Vrtm_tb \
	  -Irtl -Idv/tb -Idv/tests/top $(GLS_TB_PARAMS) \
	  $(GLS_NETLIST) $(GLS_MACROS) $(GLS_CELLS) $(TB_SRCS) \
	  -CFLAGS "-O1 -I$(CURDIR)/dv/model -I$(CURDIR)/include" \
	  $(addprefix $(CURDIR)/,$(RTM_MODEL_SRCS)) > $(GLS_DIR)/tb/build.log 2>&1 || \
	  { grep -e '%Error' $(GLS_DIR)/tb/build.log | head -n 20; tail -n 5 $(GLS_DIR)/tb/build.log; \
	    echo "gls-test: FAIL, the testbench does not build on the netlist"; exit 1; }; \
	echo "gls-test: built in $$(( $$(date +%s) - start )) s"

gls-test: gls-inputs
	@$(MAKE) --no-print-directory $(GLS_TB_BIN) $(CASE_DIR)/.done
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
