# Sequencer unit test

BUILD ?= build
VERILATOR ?= verilator
VL_JOBS ?= 2
SEQ_SEED ?= 1
# Comma-separated case names, empty for every case
SEQ_CASES ?=
# Wall-clock limit of one build's run, in seconds
SEQ_TIMEOUT ?= 900

SEQ_DIR := $(BUILD)/unit-seq
SEQ_BUILDS ?= default no_post_tri pnr striped two two_striped
SEQ_PARAMS_default := -GSTAGES=32 -GLINE_W=960 -GCHAIN_W=960 -GSPAD_EN=1 -GSPAD_KIB=512 \
  -GPOST_EN=1 -GTRI_EN=1
SEQ_PARAMS_no_post_tri := -GSTAGES=32 -GLINE_W=960 -GCHAIN_W=960 -GSPAD_EN=0 -GSPAD_KIB=512 \
  -GPOST_EN=0 -GTRI_EN=0
SEQ_PARAMS_pnr := -GSTAGES=8 -GLINE_W=240 -GCHAIN_W=240 -GSPAD_EN=1 -GSPAD_KIB=32 \
  -GPOST_EN=1 -GTRI_EN=1
SEQ_PARAMS_striped := -GSTAGES=8 -GLINE_W=240 -GCHAIN_W=40 -GSPAD_EN=1 -GSPAD_KIB=32 \
  -GPOST_EN=1 -GTRI_EN=1
SEQ_PARAMS_two := -GSTAGES=32 -GLINE_W=960 -GCHAINS=2 -GCHAIN_W=512 -GSPAD_EN=1 -GSPAD_KIB=512 \
  -GPOST_EN=1 -GTRI_EN=1
# CHAIN_W - STAGES is not a multiple of 8 here, so the pair takes 96 columns
SEQ_PARAMS_two_striped := -GSTAGES=8 -GLINE_W=240 -GCHAINS=2 -GCHAIN_W=60 -GSPAD_EN=1 -GSPAD_KIB=32 \
  -GPOST_EN=1 -GTRI_EN=1
SEQ_SRCS := dv/unit/seq/waivers.vlt \
  $(shell cat rtl/seq/files.f rtl/seq/sva.f 2>/dev/null) dv/unit/seq/tb_seq.sv

UNIT_TESTS += test-seq
COVERAGE_FILES += $(addprefix $(SEQ_DIR)/,$(addsuffix .dat,$(SEQ_BUILDS)))

.PHONY: test-seq

$(SEQ_DIR)/%/Vtb_seq: $(SEQ_SRCS) dv/unit/seq/unit.mk rtl/rtm_defs.vh
	@mkdir -p $(SEQ_DIR)/$*
	$(VERILATOR) --binary --timing --assert -Wall -j $(VL_JOBS) $(VL_UNIT_GROUPS) \
	  --x-assign unique --x-initial unique --timescale 1ns/1ps \
	  --top-module tb_seq -Mdir $(SEQ_DIR)/$* -o Vtb_seq +incdir+rtl \
	  $(SEQ_PARAMS_$*) -CFLAGS -O0 $(COVERAGE_UNIT_FLAGS) $(SEQ_SRCS)
	$(call vl_prune,$(SEQ_DIR)/$*,Vtb_seq)

# Run every build and total the cases
test-seq: $(addprefix $(SEQ_DIR)/,$(addsuffix /Vtb_seq,$(SEQ_BUILDS)))
	@rm -f $(foreach name,$(SEQ_BUILDS),$(call coverage_path,$(SEQ_DIR)/$(name).dat,$(SEQ_CASES)))
	@scripts/unit_run.sh test-seq $(SEQ_DIR) $(SEQ_TIMEOUT) '^(test|FAIL|ERROR|scenarios)|%Error|Assertion' \
	  '$(SEQ_BUILDS)' $(SEQ_DIR)/{}/Vtb_seq +SEED=$(SEQ_SEED) +verilator+rand+reset+2 \
	  +verilator+seed+$(SEQ_SEED) $(if $(SEQ_CASES),+CASES=$(SEQ_CASES)) \
	  $(call coverage_file,$(SEQ_DIR)/{}.dat,$(SEQ_CASES))
