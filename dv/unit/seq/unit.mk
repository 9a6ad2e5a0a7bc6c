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
SEQ_BUILDS ?= default no_post_tri pnr striped
SEQ_PARAMS_default := -GSTAGES=32 -GLINE_W=960 -GCHAIN_W=960 -GSPAD_EN=1 -GSPAD_KIB=512 \
  -GPOST_EN=1 -GTRI_EN=1
SEQ_PARAMS_no_post_tri := -GSTAGES=32 -GLINE_W=960 -GCHAIN_W=960 -GSPAD_EN=0 -GSPAD_KIB=512 \
  -GPOST_EN=0 -GTRI_EN=0
SEQ_PARAMS_pnr := -GSTAGES=8 -GLINE_W=240 -GCHAIN_W=240 -GSPAD_EN=1 -GSPAD_KIB=32 \
  -GPOST_EN=1 -GTRI_EN=1
SEQ_PARAMS_striped := -GSTAGES=8 -GLINE_W=240 -GCHAIN_W=40 -GSPAD_EN=1 -GSPAD_KIB=32 \
  -GPOST_EN=1 -GTRI_EN=1
SEQ_SRCS := dv/unit/seq/waivers.vlt \
  $(shell cat rtl/seq/files.f rtl/seq/sva.f 2>/dev/null) dv/unit/seq/tb_seq.sv

UNIT_TESTS += test-seq
COVERAGE_FILES += $(addprefix $(SEQ_DIR)/,$(addsuffix .dat,$(SEQ_BUILDS)))

.PHONY: test-seq

$(SEQ_DIR)/%/Vtb_seq: $(SEQ_SRCS) dv/unit/seq/unit.mk rtl/rtm_defs.vh
	@mkdir -p $(SEQ_DIR)/$*
	$(VERILATOR) --binary --timing --assert -Wall -j $(VL_JOBS) \
	  --x-assign unique --x-initial unique --timescale 1ns/1ps \
	  --top-module tb_seq -Mdir $(SEQ_DIR)/$* -o Vtb_seq +incdir+rtl \
	  $(SEQ_PARAMS_$*) -CFLAGS -O0 $(COVERAGE_UNIT_FLAGS) $(SEQ_SRCS)

test-seq: $(addprefix $(SEQ_DIR)/,$(addsuffix /Vtb_seq,$(SEQ_BUILDS)))
	@pass=0; fail=0; \
	for name in $(SEQ_BUILDS); do \
	  echo "test-seq: $$name started"; \
	  rm -f $(call coverage_path,$(SEQ_DIR)/$$name.dat,$(SEQ_CASES)); \
	  status=0; \
	  timeout $(SEQ_TIMEOUT) $(SEQ_DIR)/$$name/Vtb_seq +SEED=$(SEQ_SEED) +verilator+rand+reset+2 \
	    +verilator+seed+$(SEQ_SEED) $(if $(SEQ_CASES),+CASES=$(SEQ_CASES)) \
	    $(call coverage_file,$(SEQ_DIR)/$$name.dat,$(SEQ_CASES)) \
	    > $(SEQ_DIR)/$$name.log 2>&1 || status=$$?; \
	  grep -E '^(test|FAIL|ERROR|scenarios)|%Error|Assertion' $(SEQ_DIR)/$$name.log || true; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(SEQ_DIR)/$$name.log | tail -n 1 || true); \
	  if [ -z "$$line" ] || grep -q '%Error\|Assertion failed\|%Fatal' $(SEQ_DIR)/$$name.log; then \
	    echo "test-seq: $$name did not finish cleanly, last lines of $(SEQ_DIR)/$$name.log:"; \
	    tail -n 8 $(SEQ_DIR)/$$name.log | awk '{ print "  " $$0 }'; \
	    [ $$status -ne 124 ] || echo "test-seq: $$name stopped by the wall-clock limit of $(SEQ_TIMEOUT) s"; \
	    fail=$$((fail + 1)); \
	  else \
	    echo "test-seq: $$name $$line"; \
	    pass=$$((pass + $$(echo "$$line" | cut -d' ' -f1))); \
	    fail=$$((fail + $$(echo "$$line" | cut -d' ' -f3))); \
	  fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]
