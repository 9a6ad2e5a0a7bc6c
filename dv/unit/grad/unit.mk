# Gradient unit test

BUILD ?= build
VERILATOR ?= verilator
VL_JOBS ?= 2
GRAD_SEED ?= 1
GRAD_CASES ?=
# Wall-clock limit of one build's run, in seconds
GRAD_TIMEOUT ?= 600

# Run alone, the fragment reads the model sources itself
ifeq ($(firstword $(MAKEFILE_LIST)),dv/unit/grad/unit.mk)
include dv/model/model.mk
endif

GRAD_DIR := $(BUILD)/unit-grad
GRAD_BUILDS := line960
GRAD_PARAMS_line960 := -GLINE_W=960
GRAD_RTL := $(shell cat rtl/grad/files.f 2>/dev/null)
GRAD_SVA := $(shell cat rtl/grad/sva.f 2>/dev/null)
GRAD_SRCS := rtl/common/rtm_fifo.v rtl/common/rtm_ram_1r1w.v rtl/common/rtm_stream_sva.sv \
  $(GRAD_RTL) $(GRAD_SVA) dv/unit/grad/tb_grad.sv
GRAD_CPP = dv/unit/grad/grad_dpi.cpp $(RTM_MODEL_DP_SRCS)

UNIT_TESTS += test-grad
COVERAGE_FILES += $(addprefix $(GRAD_DIR)/,$(addsuffix .dat,$(GRAD_BUILDS)))

.PHONY: test-grad

$(GRAD_DIR)/%/Vtb_grad: $(GRAD_SRCS) dv/unit/grad/grad_dpi.cpp $(wildcard dv/model/*.cpp dv/model/*.h) dv/unit/grad/unit.mk rtl/rtm_defs.vh
	@if [ -z "$(RTM_MODEL_DP_SRCS)" ]; then echo "ERROR: dv/model/model.mk defines no RTM_MODEL_DP_SRCS"; exit 1; fi
	@mkdir -p $(GRAD_DIR)/$*
	$(VERILATOR) --binary --timing --assert -Wall -j $(VL_JOBS) $(VL_UNIT_GROUPS) \
	  --x-assign unique --x-initial unique --timescale 1ns/1ps $(COVERAGE_UNIT_FLAGS) \
	  --top-module tb_grad -Mdir $(GRAD_DIR)/$* -o Vtb_grad +incdir+rtl \
	  $(GRAD_PARAMS_$*) $(GRAD_SRCS) \
	  -CFLAGS "-I$(CURDIR)/dv/model" $(VL_OPT) \
	  $(addprefix $(CURDIR)/,$(GRAD_CPP))
	$(call vl_prune,$(GRAD_DIR)/$*,Vtb_grad)

# Run every build and total the cases
test-grad: $(addprefix $(GRAD_DIR)/,$(addsuffix /Vtb_grad,$(GRAD_BUILDS)))
	@rm -f $(foreach name,$(GRAD_BUILDS),$(call coverage_path,$(GRAD_DIR)/$(name).dat,$(GRAD_CASES)))
	@scripts/unit_run.sh test-grad $(GRAD_DIR) $(GRAD_TIMEOUT) '' \
	  '$(GRAD_BUILDS)' $(GRAD_DIR)/{}/Vtb_grad +SEED=$(GRAD_SEED) +verilator+rand+reset+2 \
	  +verilator+seed+$(GRAD_SEED) $(if $(strip $(GRAD_CASES)),+CASES=$(GRAD_CASES)) \
	  $(call coverage_file,$(GRAD_DIR)/{}.dat,$(GRAD_CASES))
