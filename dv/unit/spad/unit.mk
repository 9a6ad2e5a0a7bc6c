# Scratchpad unit test

BUILD ?= build
VERILATOR ?= verilator
VL_JOBS ?= 2
SPAD_SEED ?= 1
SPAD_CASES ?=
# Wall-clock limit of one build's run, in seconds
SPAD_TIMEOUT ?= 900

SPAD_DIR := $(BUILD)/unit-spad
SPAD_BUILDS := kib512 kib32
SPAD_PARAMS_kib512 := -GSPAD_KIB=512
SPAD_PARAMS_kib32 := -GSPAD_KIB=32
SPAD_SRCS := dv/unit/spad/waivers.vlt rtl/common/rtm_ram_1p.v \
  $(shell cat rtl/spad/files.f rtl/spad/sva.f 2>/dev/null) dv/unit/spad/tb_spad.sv

UNIT_TESTS += test-spad
COVERAGE_FILES += $(addprefix $(SPAD_DIR)/,$(addsuffix .dat,$(SPAD_BUILDS)))

.PHONY: test-spad

$(SPAD_DIR)/%/Vtb_spad: $(SPAD_SRCS) dv/unit/spad/unit.mk rtl/rtm_defs.vh rtl/spad/files.f rtl/spad/sva.f
	@mkdir -p $(SPAD_DIR)/$*
	$(VERILATOR) --binary --timing --assert -Wall -j $(VL_JOBS) $(VL_UNIT_GROUPS) \
	  --x-assign unique --x-initial unique --timescale 1ns/1ps \
	  --top-module tb_spad -Mdir $(SPAD_DIR)/$* -o Vtb_spad +incdir+rtl \
	  $(SPAD_PARAMS_$*) -CFLAGS -O0 $(COVERAGE_UNIT_FLAGS) $(SPAD_SRCS)
	$(call vl_prune,$(SPAD_DIR)/$*,Vtb_spad)

# Run every build and total the cases
test-spad: $(addprefix $(SPAD_DIR)/,$(addsuffix /Vtb_spad,$(SPAD_BUILDS)))
	@rm -f $(foreach name,$(SPAD_BUILDS),$(call coverage_path,$(SPAD_DIR)/$(name).dat,$(SPAD_CASES)))
	@scripts/unit_run.sh test-spad $(SPAD_DIR) $(SPAD_TIMEOUT) '^(case|FAIL|ERROR)|%Error|Assertion' \
	  '$(SPAD_BUILDS)' $(SPAD_DIR)/{}/Vtb_spad +SEED=$(SPAD_SEED) +verilator+rand+reset+2 \
	  +verilator+seed+$(SPAD_SEED) $(if $(strip $(SPAD_CASES)),+CASES=$(strip $(SPAD_CASES))) \
	  $(call coverage_file,$(SPAD_DIR)/{}.dat,$(SPAD_CASES))
