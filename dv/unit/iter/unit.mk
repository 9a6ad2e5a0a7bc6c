# Solver chain unit test: one build holding the chain at five sizes

BUILD ?= build
VERILATOR ?= verilator
VL_JOBS ?= 2

# Run from the repository root alone, the fragment brings the model sources
ifeq ($(filter Makefile,$(notdir $(MAKEFILE_LIST))),)
include dv/model/model.mk
endif

ITER_OUT := $(BUILD)/unit-iter
ITER_BIN := $(ITER_OUT)/Vrtm_iter_tb
ITER_SEED ?= 1
# Wall-clock limit of the run, in seconds
ITER_TIMEOUT ?= 300
ITER_CASES ?=

ITER_TB := dv/unit/iter/rtm_iter_tb_cases.sv dv/unit/iter/rtm_iter_tb_run.sv dv/unit/iter/rtm_iter_tb.sv
ITER_DPI := dv/unit/iter/iter_dpi.cpp
ITER_DEPS := rtl/common/rtm_fifo.v rtl/common/rtm_ram_1r1w.v rtl/common/rtm_stream_sva.sv \
  rtl/rtm_defs.vh rtl/iter/files.f rtl/iter/sva.f $(wildcard rtl/iter/*.v rtl/iter/*.sv) \
  $(wildcard formal/iter_chain/*_sva.sv formal/iter_hold/*_sva.sv formal/iter_hold/*.svh) \
  $(ITER_TB) $(ITER_DPI) $(wildcard dv/model/*.cpp dv/model/*.h)

# Bind the stall hold checker of every stage here only. It samples the whole
# state of a stage each clock, which would slow the 32-stage top-level runs.
ITER_STAGE_HOLD_SVA := formal/iter_hold/rtm_iter_stage_hold_sva.sv

UNIT_TESTS += test-iter
COVERAGE_FILES += $(ITER_OUT)/default.dat

.PHONY: test-iter

# Build the testbench with the model's datapath functions
$(ITER_BIN): $(ITER_DEPS)
	@if [ -z "$(RTM_MODEL_DP_SRCS)" ]; then echo "ERROR: dv/model/model.mk defines no RTM_MODEL_DP_SRCS"; exit 1; fi
	@mkdir -p $(ITER_OUT)
	@echo "test-iter: building"
	$(VERILATOR) --binary --timing --assert -Wall -j $(VL_JOBS) $(VL_UNIT_GROUPS) --timescale 1ns/1ps \
	  --x-assign unique --x-initial unique $(COVERAGE_UNIT_FLAGS) \
	  --top-module rtm_iter_tb -Mdir $(ITER_OUT)/obj -o ../Vrtm_iter_tb \
	  +incdir+rtl rtl/common/rtm_fifo.v rtl/common/rtm_ram_1r1w.v rtl/common/rtm_stream_sva.sv \
	  -f rtl/iter/files.f -f rtl/iter/sva.f $(ITER_STAGE_HOLD_SVA) $(ITER_TB) \
	  -CFLAGS "-I$(CURDIR)/dv/model" $(VL_OPT) \
	  $(CURDIR)/$(ITER_DPI) $(addprefix $(CURDIR)/,$(RTM_MODEL_DP_SRCS)) > $(ITER_OUT)/build.log 2>&1 \
	  || { tail -n 40 $(ITER_OUT)/build.log; exit 1; }
	$(call vl_prune,$(ITER_OUT)/obj)

# Run the simulation and report its counts
test-iter: $(ITER_BIN)
	@rm -f $(call coverage_path,$(ITER_OUT)/default.dat,$(ITER_CASES))
	@scripts/unit_run.sh test-iter $(ITER_OUT) $(ITER_TIMEOUT) '^[^-[]' \
	  default $(ITER_BIN) +verilator+rand+reset+2 +verilator+seed+$(ITER_SEED) \
	  $(if $(strip $(ITER_CASES)),+CASES=$(ITER_CASES)) \
	  $(call coverage_file,$(ITER_OUT)/default.dat,$(ITER_CASES))

# Two-chain unit test: one build for each size, both with CHAINS = 2
ITER_PAIR_OUT := $(BUILD)/unit-iter-pair
ITER_PAIR_BUILDS ?= s4w20 s8w60
ITER_PAIR_PARAMS_s4w20 := -GSTAGES=4 -GCHAIN_W=20
ITER_PAIR_PARAMS_s8w60 := -GSTAGES=8 -GCHAIN_W=60
# Odd stage count, so that pairs from the row start straddle both range ends
ITER_PAIR_PARAMS_s5w47 := -GSTAGES=5 -GCHAIN_W=47
# Chain size of the default two-chain build, for the joined passes whose FIFO
# depths only show at full size
ITER_PAIR_PARAMS_s32w512 := -GSTAGES=32 -GCHAIN_W=512
ITER_PAIR_SEED ?= 1
ITER_PAIR_TIMEOUT ?= 300
ITER_PAIR_CASES ?=
# Drawn passes a build, and one drawn striped level for every six
ITER_PAIR_RANDOM ?= 6
# Cases that fail for a listed known issue, comma separated. They run and are
# reported but do not fail the target. None is listed now.
ITER_PAIR_KNOWN_FAIL ?=
# The bound checkers of the unit, left out only to try the testbench on a body
# whose checkers do not match its ports yet
ITER_PAIR_SVA ?= -f rtl/iter/sva.f
ITER_PAIR_TB := dv/unit/iter/rtm_iter_tb_cases.sv dv/unit/iter/rtm_iter_pair_tb.sv
ITER_PAIR_DEPS := $(filter-out $(ITER_TB),$(ITER_DEPS)) $(ITER_PAIR_TB) dv/unit/iter/rtm_iter_pair_restart.svh \
  dv/unit/iter/unit.mk

# Passes cut by clear or reset and followed at once by the next pass, and
# passes back to back under back-pressure. test-iter-pair runs them with the
# rest, and test-iter-restart runs them alone.
ITER_RESTART_CASES := clear_start_* clear_solve* clear_final_* clear_prop_* clear_grad_* \
  clear_held_* clear_last_* clear_done_* reset_* pressure_*
ITER_LIST_SPACE := $(subst ,, )
ITER_LIST_COMMA := ,

UNIT_TESTS += test-iter-pair
COVERAGE_FILES += $(addprefix $(ITER_PAIR_OUT)/,$(addsuffix .dat,$(ITER_PAIR_BUILDS)))

.PHONY: test-iter-pair test-iter-restart

test-iter-restart:
	@$(MAKE) --no-print-directory test-iter-pair \
	  ITER_PAIR_CASES='$(subst $(ITER_LIST_SPACE),$(ITER_LIST_COMMA),$(strip $(ITER_RESTART_CASES)))'

$(ITER_PAIR_OUT)/%/Vrtm_iter_pair_tb: $(ITER_PAIR_DEPS)
	@if [ -z "$(RTM_MODEL_DP_SRCS)" ]; then echo "ERROR: dv/model/model.mk defines no RTM_MODEL_DP_SRCS"; exit 1; fi
	@mkdir -p $(ITER_PAIR_OUT)/$*
	@echo "test-iter-pair: building $*"
	$(VERILATOR) --binary --timing --assert -Wall -j $(VL_JOBS) $(VL_UNIT_GROUPS) --timescale 1ns/1ps \
	  --x-assign unique --x-initial unique $(COVERAGE_UNIT_FLAGS) \
	  --top-module rtm_iter_pair_tb -Mdir $(ITER_PAIR_OUT)/$* -o Vrtm_iter_pair_tb \
	  $(ITER_PAIR_PARAMS_$*) +incdir+rtl +incdir+dv/unit/iter rtl/common/rtm_fifo.v rtl/common/rtm_ram_1r1w.v \
	  rtl/common/rtm_stream_sva.sv -f rtl/iter/files.f $(ITER_PAIR_SVA) $(ITER_PAIR_TB) \
	  -CFLAGS "-I$(CURDIR)/dv/model" $(VL_OPT) \
	  $(CURDIR)/$(ITER_DPI) $(addprefix $(CURDIR)/,$(RTM_MODEL_DP_SRCS)) > $(ITER_PAIR_OUT)/$*.build.log 2>&1 \
	  || { tail -n 40 $(ITER_PAIR_OUT)/$*.build.log; exit 1; }
	$(call vl_prune,$(ITER_PAIR_OUT)/$*,Vrtm_iter_pair_tb)

# Run every build and total the cases
test-iter-pair: $(addprefix $(ITER_PAIR_OUT)/,$(addsuffix /Vrtm_iter_pair_tb,$(ITER_PAIR_BUILDS)))
	@rm -f $(foreach name,$(ITER_PAIR_BUILDS),$(call coverage_path,$(ITER_PAIR_OUT)/$(name).dat,$(ITER_PAIR_CASES)))
	@scripts/unit_run.sh test-iter-pair $(ITER_PAIR_OUT) $(ITER_PAIR_TIMEOUT) '^(case|PASS|FAIL|KNOWN|rtm_iter|[0-9])' \
	  '$(ITER_PAIR_BUILDS)' $(ITER_PAIR_OUT)/{}/Vrtm_iter_pair_tb +SEED=$(ITER_PAIR_SEED) +RANDOM=$(ITER_PAIR_RANDOM) +verilator+rand+reset+2 \
	  +verilator+seed+$(ITER_PAIR_SEED) $(if $(strip $(ITER_PAIR_CASES)),'+CASES=$(ITER_PAIR_CASES)') \
	  $(if $(strip $(ITER_PAIR_KNOWN_FAIL)),+KNOWN=$(ITER_PAIR_KNOWN_FAIL)) \
	  $(call coverage_file,$(ITER_PAIR_OUT)/{}.dat,$(ITER_PAIR_CASES))
