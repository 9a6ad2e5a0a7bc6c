# Register file unit test

BUILD ?= build
VERILATOR ?= verilator
VL_JOBS ?= 2
CSR_SEED ?= 1
CSR_CASES ?=
# Wall-clock limit of one build's run, in seconds
CSR_TIMEOUT ?= 600

CSR_DIR := $(BUILD)/unit-csr
CSR_BUILDS ?= default pnr_bare
CSR_PARAMS_default := -GCHAINS=2 -GSTAGES=32 -GLINE_W=960 -GCHAIN_W=512 -GSPAD_EN=1 -GPOST_EN=1 -GTRI_EN=1
CSR_PARAMS_pnr_bare := -GSTAGES=8 -GLINE_W=240 -GCHAIN_W=120 -GSPAD_EN=0 -GPOST_EN=0 -GTRI_EN=0
CSR_SRCS := rtl/common/rtm_ram_1r1w.v rtl/common/rtm_fifo.v \
  $(shell cat rtl/csr/files.f rtl/csr/sva.f 2>/dev/null) \
  dv/unit/csr/tb_csr.sv

UNIT_TESTS += test-csr
COVERAGE_FILES += $(addprefix $(CSR_DIR)/,$(addsuffix .dat,$(CSR_BUILDS)))

.PHONY: test-csr

# Compile at -O0: a run takes under a second, so the C++ compile dominates
$(CSR_DIR)/%/Vtb_csr: $(CSR_SRCS) dv/unit/csr/unit.mk rtl/rtm_defs.vh
	@mkdir -p $(CSR_DIR)/$*
	$(VERILATOR) --binary --timing --assert -Wall -j $(VL_JOBS) $(VL_UNIT_GROUPS) \
	  --x-assign unique --x-initial unique --timescale 1ns/1ps \
	  --top-module tb_csr -Mdir $(CSR_DIR)/$* -o Vtb_csr +incdir+rtl \
	  $(CSR_PARAMS_$*) -CFLAGS -O0 $(COVERAGE_UNIT_FLAGS) $(CSR_SRCS)
	$(call vl_prune,$(CSR_DIR)/$*,Vtb_csr)

# Run every build and total the cases
test-csr: $(addprefix $(CSR_DIR)/,$(addsuffix /Vtb_csr,$(CSR_BUILDS)))
	@rm -f $(foreach name,$(CSR_BUILDS),$(call coverage_path,$(CSR_DIR)/$(name).dat,$(CSR_CASES)))
	@scripts/unit_run.sh test-csr $(CSR_DIR) $(CSR_TIMEOUT) '^(test|FAIL|ERROR)|%Error|Assertion' \
	  '$(CSR_BUILDS)' $(CSR_DIR)/{}/Vtb_csr +verilator+rand+reset+2 \
	  +verilator+seed+$(CSR_SEED) $(if $(CSR_CASES),+CASES=$(CSR_CASES)) \
	  $(call coverage_file,$(CSR_DIR)/{}.dat,$(CSR_CASES))
