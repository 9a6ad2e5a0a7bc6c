# Output stage unit test, propagation and post-processing together, with and
# without the post option

BUILD ?= build
VERILATOR ?= verilator
VL_JOBS ?= 2
POST_SEED ?= 1
POST_CASES ?=
# Wall-clock limit of one build's run, in seconds
POST_TIMEOUT ?= 600

# Run alone, the fragment reads the model sources itself
ifeq ($(firstword $(MAKEFILE_LIST)),dv/unit/post/unit.mk)
include dv/model/model.mk
endif

POST_DIR := $(BUILD)/unit-post
POST_BUILDS := post_en1 post_en0
POST_PARAMS_post_en1 := -GPOST_EN=1 -GLINE_W=960
POST_PARAMS_post_en0 := -GPOST_EN=0 -GLINE_W=960
POST_RTL := $(shell cat rtl/prop/files.f rtl/post/files.f 2>/dev/null)
POST_SVA := $(shell cat rtl/prop/sva.f rtl/post/sva.f 2>/dev/null)
POST_SRCS := rtl/common/rtm_fifo.v rtl/common/rtm_pack.v rtl/common/rtm_ram_1r1w.v \
  rtl/common/rtm_stream_sva.sv $(POST_RTL) $(POST_SVA) dv/unit/post/tb_post.sv
POST_CPP = dv/unit/post/post_dpi.cpp $(RTM_MODEL_DP_SRCS)

UNIT_TESTS += test-post
COVERAGE_FILES += $(addprefix $(POST_DIR)/,$(addsuffix .dat,$(POST_BUILDS)))

.PHONY: test-post

$(POST_DIR)/%/Vtb_post: $(POST_SRCS) dv/unit/post/post_dpi.cpp $(wildcard dv/model/*.cpp dv/model/*.h) dv/unit/post/unit.mk rtl/rtm_defs.vh
	@if [ -z "$(RTM_MODEL_DP_SRCS)" ]; then echo "ERROR: dv/model/model.mk defines no RTM_MODEL_DP_SRCS"; exit 1; fi
	@mkdir -p $(POST_DIR)/$*
	$(VERILATOR) --binary --timing --assert -Wall -j $(VL_JOBS) $(VL_UNIT_GROUPS) \
	  --x-assign unique --x-initial unique --timescale 1ns/1ps $(COVERAGE_UNIT_FLAGS) \
	  --top-module tb_post -Mdir $(POST_DIR)/$* -o Vtb_post +incdir+rtl \
	  $(POST_PARAMS_$*) $(POST_SRCS) \
	  -CFLAGS "-I$(CURDIR)/dv/model" $(VL_OPT) \
	  $(addprefix $(CURDIR)/,$(POST_CPP))
	$(call vl_prune,$(POST_DIR)/$*,Vtb_post)

# Run every build and total the cases
test-post: $(addprefix $(POST_DIR)/,$(addsuffix /Vtb_post,$(POST_BUILDS)))
	@rm -f $(foreach name,$(POST_BUILDS),$(call coverage_path,$(POST_DIR)/$(name).dat,$(POST_CASES)))
	@scripts/unit_run.sh test-post $(POST_DIR) $(POST_TIMEOUT) '' \
	  '$(POST_BUILDS)' $(POST_DIR)/{}/Vtb_post +SEED=$(POST_SEED) +verilator+rand+reset+2 \
	  +verilator+seed+$(POST_SEED) $(if $(strip $(POST_CASES)),+CASES=$(POST_CASES)) \
	  $(call coverage_file,$(POST_DIR)/{}.dat,$(POST_CASES))
