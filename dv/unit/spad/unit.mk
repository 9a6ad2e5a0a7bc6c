# Scratchpad unit test

BUILD ?= build
VERILATOR ?= verilator
VL_JOBS ?= 2
SPAD_SEED ?= 1
SPAD_CASES ?=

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
	$(VERILATOR) --binary --timing --assert -Wall -j $(VL_JOBS) \
	  --x-assign unique --x-initial unique --timescale 1ns/1ps \
	  --top-module tb_spad -Mdir $(SPAD_DIR)/$* -o Vtb_spad +incdir+rtl \
	  $(SPAD_PARAMS_$*) -CFLAGS -O0 $(COVERAGE_UNIT_FLAGS) $(SPAD_SRCS)

# Run each build and pass only on its own clean summary line
test-spad: $(addprefix $(SPAD_DIR)/,$(addsuffix /Vtb_spad,$(SPAD_BUILDS)))
	@pass=0; fail=0; \
	for name in $(SPAD_BUILDS); do \
	  echo "test-spad: $$name started"; \
	  rm -f $(call coverage_path,$(SPAD_DIR)/$$name.dat,$(SPAD_CASES)); \
	  timeout 900 $(SPAD_DIR)/$$name/Vtb_spad +SEED=$(SPAD_SEED) +verilator+rand+reset+2 \
	    +verilator+seed+$(SPAD_SEED) $(if $(strip $(SPAD_CASES)),+CASES=$(strip $(SPAD_CASES))) \
	    $(call coverage_file,$(SPAD_DIR)/$$name.dat,$(SPAD_CASES)) \
	    > $(SPAD_DIR)/$$name.log 2>&1 || true; \
	  grep -E '^(case|FAIL|ERROR)|%Error|Assertion' $(SPAD_DIR)/$$name.log || true; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(SPAD_DIR)/$$name.log | tail -n 1); \
	  if [ -z "$$line" ] || grep -q '%Error\|Assertion failed\|%Fatal' $(SPAD_DIR)/$$name.log; then \
	    echo "test-spad: $$name did not finish cleanly"; fail=$$((fail + 1)); \
	  else \
	    echo "test-spad: $$name $$line"; \
	    pass=$$((pass + $$(echo "$$line" | cut -d' ' -f1))); \
	    fail=$$((fail + $$(echo "$$line" | cut -d' ' -f3))); \
	  fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]
