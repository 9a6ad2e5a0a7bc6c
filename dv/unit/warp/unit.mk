# Warp unit test

BUILD ?= build
VERILATOR ?= verilator
VL_JOBS ?= 2

# Run alone, the fragment needs the model's source list itself
ifeq ($(firstword $(MAKEFILE_LIST)),dv/unit/warp/unit.mk)
include dv/model/model.mk
endif

WARP_DIR := $(BUILD)/unit-warp
WARP_SEED ?= 1
WARP_TIMEOUT ?= 600
WARP_CASES ?=
WARP_RTL := rtl/common/rtm_fifo.v rtl/common/rtm_ram_1r1w.v rtl/common/rtm_unpack.v \
  rtl/common/rtm_stream_sva.sv
WARP_TB := dv/unit/warp/rtm_warp_tb.sv
WARP_DPI := dv/unit/warp/warp_dpi.cpp
WARP_DEPS := $(WARP_RTL) $(WARP_TB) $(WARP_DPI) rtl/rtm_defs.vh rtl/warp/files.f rtl/warp/sva.f \
  $(wildcard rtl/warp/*.v rtl/warp/*.sv dv/model/*.cpp dv/model/*.h)

# Default build and the small build without the second cache
WARP_BUILDS := default small
WARP_PARAMS_default := -GLINE_W=960 -GTRI_EN=1
WARP_PARAMS_small := -GLINE_W=240 -GTRI_EN=0

UNIT_TESTS += test-warp
COVERAGE_FILES += $(addprefix $(WARP_DIR)/,$(addsuffix .dat,$(WARP_BUILDS)))

.PHONY: test-warp

$(WARP_DIR)/%/Vrtm_warp_tb: $(WARP_DEPS)
	@if [ -z "$(RTM_MODEL_DP_SRCS)" ]; then \
	  echo "ERROR: dv/model/model.mk defines no RTM_MODEL_DP_SRCS"; exit 1; fi
	@mkdir -p $(WARP_DIR)/$*
	$(VERILATOR) --binary --timing --assert -Wall -j $(VL_JOBS) $(VL_UNIT_GROUPS) \
	  --x-assign unique --x-initial unique $(COVERAGE_UNIT_FLAGS) \
	  --top-module rtm_warp_tb -Mdir $(WARP_DIR)/$* -o Vrtm_warp_tb \
	  +incdir+rtl $(WARP_PARAMS_$*) \
	  $(WARP_RTL) -f rtl/warp/files.f -f rtl/warp/sva.f $(WARP_TB) \
	  -CFLAGS "-I$(CURDIR)/dv/model" $(VL_OPT) \
	  $(CURDIR)/$(WARP_DPI) $(addprefix $(CURDIR)/,$(RTM_MODEL_DP_SRCS))
	$(call vl_prune,$(WARP_DIR)/$*,Vrtm_warp_tb)

# Run every build and total the cases
test-warp: $(foreach b,$(WARP_BUILDS),$(WARP_DIR)/$(b)/Vrtm_warp_tb)
	@rm -f $(foreach name,$(WARP_BUILDS),$(call coverage_path,$(WARP_DIR)/$(name).dat,$(WARP_CASES)))
	@scripts/unit_run.sh test-warp $(WARP_DIR) $(WARP_TIMEOUT) '' \
	  '$(WARP_BUILDS)' $(WARP_DIR)/{}/Vrtm_warp_tb +verilator+rand+reset+2 \
	  +verilator+seed+$(WARP_SEED) $(if $(strip $(WARP_CASES)),+CASES=$(WARP_CASES)) \
	  $(call coverage_file,$(WARP_DIR)/{}.dat,$(WARP_CASES))
