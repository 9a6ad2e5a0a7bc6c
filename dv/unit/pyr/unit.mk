# Pyramid unit test, at the default and the layout line length

BUILD ?= build
VERILATOR ?= verilator
VL_JOBS ?= 2
PYR_SEED ?= 1
PYR_CASES ?=
# Wall-clock limit of one build's run, in seconds
PYR_TIMEOUT ?= 600

# Run alone, the fragment reads the model sources itself
ifeq ($(firstword $(MAKEFILE_LIST)),dv/unit/pyr/unit.mk)
include dv/model/model.mk
endif

PYR_DIR := $(BUILD)/unit-pyr
PYR_BUILDS ?= line960 line240
PYR_PARAMS_line960 := -GLINE_W=960
PYR_PARAMS_line240 := -GLINE_W=240
PYR_RTL := $(shell cat rtl/pyr/files.f 2>/dev/null)
PYR_SVA := $(shell cat rtl/pyr/sva.f 2>/dev/null)
PYR_SRCS := rtl/common/rtm_fifo.v rtl/common/rtm_ram_1r1w.v rtl/common/rtm_pack.v rtl/common/rtm_stream_sva.sv \
  $(PYR_RTL) $(PYR_SVA) dv/unit/pyr/tb_pyr.sv
PYR_CPP = dv/unit/pyr/pyr_dpi.cpp $(RTM_MODEL_DP_SRCS)

UNIT_TESTS += test-pyr
COVERAGE_FILES += $(addprefix $(PYR_DIR)/,$(addsuffix .dat,$(PYR_BUILDS)))

.PHONY: test-pyr

# Compile at -O0: a run takes about a second, so the C++ compile dominates
$(PYR_DIR)/%/Vtb_pyr: $(PYR_SRCS) dv/unit/pyr/pyr_dpi.cpp $(wildcard dv/model/*.cpp dv/model/*.h) dv/unit/pyr/unit.mk rtl/rtm_defs.vh
	@if [ -z "$(RTM_MODEL_DP_SRCS)" ]; then echo "ERROR: dv/model/model.mk defines no RTM_MODEL_DP_SRCS"; exit 1; fi
	@mkdir -p $(PYR_DIR)/$*
	$(VERILATOR) --binary --timing --assert -Wall -j $(VL_JOBS) $(VL_UNIT_GROUPS) \
	  --x-assign unique --x-initial unique --timescale 1ns/1ps $(COVERAGE_UNIT_FLAGS) \
	  --top-module tb_pyr -Mdir $(PYR_DIR)/$* -o Vtb_pyr +incdir+rtl \
	  $(PYR_PARAMS_$*) $(PYR_SRCS) \
	  -CFLAGS "-O0 -I$(CURDIR)/dv/model" \
	  $(addprefix $(CURDIR)/,$(PYR_CPP))
	$(call vl_prune,$(PYR_DIR)/$*,Vtb_pyr)

# Run every build and total the cases
test-pyr: $(addprefix $(PYR_DIR)/,$(addsuffix /Vtb_pyr,$(PYR_BUILDS)))
	@rm -f $(foreach name,$(PYR_BUILDS),$(call coverage_path,$(PYR_DIR)/$(name).dat,$(PYR_CASES)))
	@scripts/unit_run.sh test-pyr $(PYR_DIR) $(PYR_TIMEOUT) '' \
	  '$(PYR_BUILDS)' $(PYR_DIR)/{}/Vtb_pyr +SEED=$(PYR_SEED) +verilator+rand+reset+2 \
	  +verilator+seed+$(PYR_SEED) $(if $(PYR_CASES),+CASES=$(PYR_CASES)) \
	  $(call coverage_file,$(PYR_DIR)/{}.dat,$(PYR_CASES))
