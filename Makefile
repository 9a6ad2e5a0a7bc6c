# Rotuma-OFA build and test

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help

BUILD ?= build
VERILATOR ?= verilator
# Threads of Verilator, and the C++ compile jobs of a Verilator build under a
# make without -j. Under make -j Verilator leaves the compile to the job server.
VL_JOBS ?= 2
PYTHON ?= python3

# Compile the code that runs every cycle at -O1 and leave the constructors and
# initial blocks (the Slow files) at -O0, Verilator's own default for them. An
# -O in -CFLAGS would apply to both.
VL_OPT := -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_GLOBAL=-O1 -MAKEFLAGS OPT_SLOW=-O0

# Delete the generated sources and objects of a Verilator build once its
# executable is linked, keeping only the files named. CI does this (CI=true)
# because nothing after the link reads them, and the compile cache holds the
# objects that a later build of the same files needs.
VL_PRUNE ?= $(if $(filter true,$(CI)),1,0)
vl_prune = $(if $(filter 1,$(VL_PRUNE)),@find $(1) -type f $(foreach keep,$(2),! -name $(keep)) -delete)

# Compile each generated file of a unit build on its own. Verilator would
# otherwise join them into one file per build job, and the build of a mutant,
# which changes one line, would compile a whole joined file again (half of the
# model on two cores).
VL_UNIT_GROUPS := --output-groups 0

# Cache the C++ compiles of the Verilator builds, so that a mutant's build,
# which changes one line, recompiles only the files that the line touches.
# The base folder turns the absolute paths of the compiles into relative ones,
# so that the copies of the tree under the mutant folder hit the entries of
# the unit test builds. CI builds each top-level variant once and runs no
# mutant on it, so those compiles bypass the cache there.
ifneq ($(shell command -v ccache 2> /dev/null),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
endif
TOP_CACHE_OFF := $(if $(filter true,$(CI)),CCACHE_DISABLE=1)

UNIT_TESTS :=

# Model, unit, register and double-precision model fragments. Some unit
# fragments include the model fragment again, so the test list is
# deduplicated below.
include $(wildcard dv/model/model.mk)
include $(wildcard dv/unit/*/unit.mk)
include $(wildcard doc/regs.mk)
include $(wildcard dv/pymodel/pymodel.mk)
include $(wildcard formal/formal.mk)
include $(wildcard syn/syn.mk)
UNIT_TESTS := $(sort $(UNIT_TESTS))

RTL_UNITS := csr seq dma spad pyr warp grad iter prop post

# Top-level testbench, built for the default build of two chains, for one
# without the three-frame option (where the MODE descriptor error can occur)
# and for one without the scratchpad. The one-chain build is in
# dv/tests/top/chains.mk.
TOP_DIR := $(BUILD)/top
TOP_TESTS := regs queue validate one_level_one_pass one_level_three_passes \
  reset_mid_pass abort axi_error stray rewrite_between_pushes four_levels \
  seq_start pyramid_record three_frame deadline_reset early_stop_first_pass
TOP_VARIANTS := default no_tri no_spad
TOP_PARAMS_default := -GCHAINS=2 -GSTAGES=32 -GLINE_W=960 -GCHAIN_W=512 -GSPAD_EN=1 -GPOST_EN=1 -GTRI_EN=1
TOP_PARAMS_no_tri := -GCHAINS=2 -GSTAGES=32 -GLINE_W=960 -GCHAIN_W=512 -GSPAD_EN=1 -GPOST_EN=1 -GTRI_EN=0
TOP_PARAMS_no_spad := -GCHAINS=2 -GSTAGES=32 -GLINE_W=960 -GCHAIN_W=512 -GSPAD_EN=0 -GPOST_EN=1 -GTRI_EN=1
TOP_TESTS_default = $(TOP_TESTS)
TOP_TESTS_no_tri := validate
TOP_TESTS_no_spad := four_levels

# Further test lists and variants, each fragment appending to TOP_VARIANTS,
# TOP_PARAMS_<variant> and TOP_TESTS_<variant>
include $(sort $(wildcard dv/tests/top/*.mk))

# Code coverage and cover points over the unit and top-level runs
include dv/coverage/coverage.mk

TOP_RUNS = $(foreach v,$(sort $(TOP_VARIANTS)),$(addprefix $(v)/,$(TOP_TESTS_$(v))))
TOP_SEED ?= 1
TOP_TIMEOUT ?= 900
TARGET_TIMEOUT ?= 7200
TOP_RUN_ARGS ?=
CASE_DIR := $(TOP_DIR)/cases
CASE_GEN := dv/tests/cases/translate_minimal.py
TB_SRCS := dv/tb/rtm_apb_if.sv dv/tb/rtm_axi_if.sv dv/tb/rtm_sys_if.sv dv/tb/rtm_tb_pkg.sv \
  dv/tests/top/rtm_top_tests_pkg.sv dv/tb/rtm_tb.sv
TB_DEPS := $(TB_SRCS) $(wildcard dv/tb/*.svh) $(wildcard dv/tests/top/*.svh) $(wildcard formal/*/*_sva.sv formal/*/*.svh) \
  $(wildcard dv/coverage/*.vlt dv/coverage/*.cpp)

# Mutants
MUTANT_TABLE := dv/mutants/table.csv
# Units whose mutants run in CI, added as each unit's own tests pass
MUTANT_UNITS ?= csr seq dma spad pyr warp grad iter prop post
MUTANT_TIMEOUT ?= 1800
# Mutant runs at once. Under make -j each run also takes a job slot.
MUTANT_JOBS ?= 1
# Mutants not killed, still without a new test or an equivalence proof, each a line of
# the README's known issues. They are reported but do not fail the target.
MUTANT_KNOWN_SURVIVORS ?=
# Rows to run, empty for every row of MUTANT_UNITS
MUTANT_IDS ?=

# Continuous integration, the longest targets first so that they start on
# the first free cores
CI_TARGETS ?= $(if $(strip $(MUTANT_UNITS)),mutants) test-top formal \
  $(filter test-seq test-iter test-warp,$(UNIT_TESTS)) \
  $(filter-out test-seq test-iter test-warp,$(UNIT_TESTS)) accuracy lint elab coefficients coverage

.PHONY: help lint elab test test-top target-default mutants mutants-draw mutants-relocate ci \
  check-rtl-lists tb-build top-cases

help:
	@echo "Targets:"
	@echo "  lint            Verilator -Wall and slang on every shipped build"
	@echo "  elab            Yosys elaboration: latches, loops, undriven and multiply driven nets"
	@echo "  test            every unit test and test-top"
	@echo "  test-top        top-level tests, one simulation each: $(TOP_RUNS)"
	@echo "  target-default  full-size default job, latency and traffic (not part of test)"
	@echo "  target-default-one-chain  the same on the one-chain build"
	@echo "  target-three-frame, target-deadline, target-deadline-slow, target-stripe-spad"
	@echo "                  the other full-size runs (not part of test)"
	@echo "  coverage        line and branch coverage of rtl/ and the cover points, over test and test-top"
	@echo "  model           C++ reference model command-line build (model-test runs its self-test)"
	@echo "  mutants         run the mutant table (MUTANT_UNITS=\"csr dma\" or MUTANT_IDS=\"M01 M05\" selects rows)"
	@echo "  mutants-draw    add drawn rows (MUTANT_COUNT=3 MUTANT_DRAW_UNITS=spad MUTANT_SINCE=<rev>)"
	@echo "  mutants-relocate  move rows whose line moved, by their old text"
	@echo "  formal          SymbiYosys proofs (formal/)"
	@echo "  formal-long     the longest proofs, outside ci (FORMAL_LONG_RUNS)"
	@echo "  coefficients    default filter coefficients against their derivation"
	@echo "  accuracy        fixed-point against double model, small sequences"
	@echo "  accuracy-full   the same at 1920 x 1080"
	@echo "  wordlength      the word-length study of the datapath chapter"
	@echo "  synth           Yosys synthesis and timing on ASAP7 (SYNTH_TOP=rtm_<unit>)"
	@echo "  gls-netlist     netlist of the layout-size top for the gate-level checks"
	@echo "  gls             gls-xstart and gls-test on that netlist (not part of ci)"
	@echo "  gls-xstart      the netlist from X in Icarus, control outputs known after reset"
	@echo "  gls-test        one top-level test on the netlist in Verilator (GLS_TEST=gls_one_job)"
	@echo "  ci              every check above but the full-size runs, synthesis and gls"
	@echo "Unit tests found: $(UNIT_TESTS)"
	@echo "Variables: BUILD=$(BUILD) VL_JOBS=$(VL_JOBS) TOP_SEED=$(TOP_SEED)"
	@echo "  RANDOM_SEEDS=\"$(RANDOM_SEEDS)\" RANDOM_OTHER_SEEDS=\"$(RANDOM_OTHER_SEEDS)\" (random top-level runs)"

# Report missing unit file lists before anything reads rtl/rtm.f
check-rtl-lists:
	@missing=""; \
	for unit in $(RTL_UNITS); do \
	  for list in files.f sva.f; do \
	    [ -f rtl/$$unit/$$list ] || missing="$$missing rtl/$$unit/$$list"; \
	  done; \
	done; \
	if [ -n "$$missing" ]; then \
	  echo "ERROR: missing unit file lists:$$missing"; \
	  exit 1; \
	fi

lint:
	scripts/lint.sh

elab:
	BUILD=$(BUILD) scripts/elab.sh

test: $(UNIT_TESTS) test-top

# Test inputs
top-cases: $(CASE_DIR)/.done

$(CASE_DIR)/.done: $(CASE_GEN)
	@mkdir -p $(CASE_DIR)
	$(PYTHON) $(CASE_GEN) --out $(CASE_DIR)
	@touch $@

$(CASE_DIR)/.full: $(CASE_GEN)
	@mkdir -p $(CASE_DIR)
	$(PYTHON) $(CASE_GEN) --out $(CASE_DIR) --full
	@touch $@ $(CASE_DIR)/.done

# Testbench build. Lint and style warnings are off here because Verilator
# reports every virtual-interface signal as undriven or unused; make lint runs
# the RTL through -Wall on its own.
TB_WARN := -Wall -Wno-lint -Wno-style

tb-build: $(foreach v,$(sort $(TOP_VARIANTS)),$(TOP_DIR)/$(v)/obj/Vrtm_tb)

$(TOP_DIR)/%/obj/Vrtm_tb: $(TB_DEPS) $(RTM_MODEL_SRCS) rtl/rtm.f rtl/sva.f $(wildcard rtl/*.v rtl/*.vh rtl/*/*.v rtl/*/*.sv rtl/*/*.f) | check-rtl-lists
	@if [ -z "$(RTM_MODEL_SRCS)" ]; then echo "ERROR: dv/model/model.mk is missing or defines no RTM_MODEL_SRCS"; exit 1; fi
	@if [ -z "$(TOP_PARAMS_$*)" ]; then echo "ERROR: no testbench variant $*"; exit 1; fi
	@mkdir -p $(TOP_DIR)/$*
	$(TOP_CACHE_OFF) $(VERILATOR) --binary --timing --assert $(TB_WARN) -j $(VL_JOBS) \
	  --x-assign unique --x-initial unique $(COVERAGE_TOP_FLAGS) \
	  --top-module rtm_tb -Mdir $(TOP_DIR)/$*/obj -o Vrtm_tb \
	  -Idv/tb -Idv/tests/top $(TOP_PARAMS_$*) \
	  -f rtl/rtm.f -f rtl/sva.f $(TB_SRCS) \
	  -CFLAGS "-I$(CURDIR)/dv/model -I$(CURDIR)/include" $(VL_OPT) \
	  $(addprefix $(CURDIR)/,$(RTM_MODEL_SRCS) $(COVERAGE_TOP_SRCS))
	$(call vl_prune,$(TOP_DIR)/$*/obj,Vrtm_tb)

# Run one test of one variant into its own log and result file. A run that
# TOP_TIMEOUT stops is named as such in its log and in the output, because a
# wall-clock stop says nothing about the design (the testbench's own cycle
# watchdog is a check).
$(TOP_DIR)/%.run: $(CASE_DIR)/.done
	@variant=$$(dirname $*); name=$$(basename $*); \
	bin=$(TOP_DIR)/$$variant/obj/Vrtm_tb; \
	rm -f $(TOP_DIR)/$*.result $(call coverage_path,$(TOP_DIR)/$*.dat); \
	echo "test-top: $* started"; \
	status=127; \
	if [ -x $$bin ]; then \
	  status=0; \
	  timeout $(TOP_TIMEOUT) $$bin +TEST=$$name +SEED=$(TOP_SEED) \
	    +CASES=$(CASE_DIR) +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED) $(TOP_RUN_ARGS) \
	    $(call coverage_file,$(TOP_DIR)/$*.dat) \
	    > $(TOP_DIR)/$*.log 2>&1 || status=$$?; \
	fi; \
	if [ $$status -eq 0 ]; then echo pass > $(TOP_DIR)/$*.result; \
	else echo fail > $(TOP_DIR)/$*.result; fi; \
	if [ $$status -eq 124 ]; then \
	  [ -z "$$(tail -c 1 $(TOP_DIR)/$*.log)" ] || echo >> $(TOP_DIR)/$*.log; \
	  echo "test-top: $* stopped by the wall-clock limit of $(TOP_TIMEOUT) s (TOP_TIMEOUT)" \
	    | tee -a $(TOP_DIR)/$*.log; \
	fi; \
	echo "test-top: $* $$(cat $(TOP_DIR)/$*.result) (log $(TOP_DIR)/$*.log)"

# Known failures: each is a line of the README's known issues. They still run
# and are reported, but do not fail the target. One that passes is reported
# so that its line can leave the list. The fragments under dv/tests/top add
# their own.
TOP_KNOWN_FAIL +=

test-top: tb-build $(CASE_DIR)/.done
	@$(MAKE) --no-print-directory -k $(addprefix $(TOP_DIR)/,$(addsuffix .run,$(TOP_RUNS))) || true
	@pass=0; fail=0; known=0; \
	for run in $(TOP_RUNS); do \
	  result=$$(cat $(TOP_DIR)/$$run.result 2>/dev/null || echo fail); \
	  listed=no; for k in $(TOP_KNOWN_FAIL); do [ "$$k" = "$$run" ] && listed=yes; done; \
	  if [ "$$result" = pass ]; then pass=$$((pass + 1)); \
	    [ $$listed = yes ] && echo "NOTE $$run passes but is listed as a known failure"; \
	  elif [ $$listed = yes ]; then known=$$((known + 1)); \
	    echo "KNOWN FAILURE $$run (README known issues), last lines of $(TOP_DIR)/$$run.log:"; \
	    tail -n 8 $(TOP_DIR)/$$run.log 2>/dev/null | sed 's/^/  /' || true; \
	  else fail=$$((fail + 1)); echo "FAIL $$run, last lines of $(TOP_DIR)/$$run.log:"; \
	    tail -n 15 $(TOP_DIR)/$$run.log 2>/dev/null | sed 's/^/  /' || true; fi; \
	done; \
	echo "test-top: $$known known failures"; \
	echo "test-top: $$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

target-default: $(TOP_DIR)/default/obj/Vrtm_tb $(CASE_DIR)/.full
	$(MAKE) --no-print-directory TOP_TIMEOUT=$(TARGET_TIMEOUT) TOP_RUN_ARGS=+TIMEOUT=15000000 \
	  $(TOP_DIR)/default/target_default.run
	@tail -n 30 $(TOP_DIR)/default/target_default.log
	@[ "$$(cat $(TOP_DIR)/default/target_default.result)" = pass ]

# Reference model targets live in the model fragment
ifeq ($(wildcard dv/model/model.mk),)
model model-test:
	@echo "ERROR: dv/model/model.mk is missing"
	@exit 1
endif

# Mutants, built with the coverage options of the unit tests so that every
# file that the mutated line leaves alone comes from the compile cache
mutants:
	$(PYTHON) scripts/mutants.py run --table $(MUTANT_TABLE) --build $(BUILD)/mutants \
	  --baseline-build $(abspath $(BUILD)) \
	  --timeout $(MUTANT_TIMEOUT) --jobs $(MUTANT_JOBS) --make-args COVERAGE_DATA=0 $(if $(strip $(MUTANT_UNITS)),--units $(MUTANT_UNITS)) \
	  $(if $(strip $(MUTANT_KNOWN_SURVIVORS)),--known $(MUTANT_KNOWN_SURVIVORS)) \
	  $(if $(strip $(MUTANT_IDS)),--ids $(MUTANT_IDS))

mutants-draw:
	$(PYTHON) scripts/mutants.py draw --table $(MUTANT_TABLE) \
	  $(if $(MUTANT_COUNT),--count $(MUTANT_COUNT)) $(if $(MUTANT_DRAW_UNITS),--units $(MUTANT_DRAW_UNITS)) \
	  $(if $(MUTANT_SINCE),--since $(MUTANT_SINCE))

# Move rows whose line moved to the only line that still holds their old text.
# MUTANT_DROP_GONE=1 retires the rows whose line is gone.
mutants-relocate:
	$(PYTHON) scripts/mutants.py relocate --table $(MUTANT_TABLE) $(if $(MUTANT_DROP_GONE),--drop-gone)

# Continuous integration over every target, one log each
ci:
	@rm -rf $(BUILD)/ci
	@mkdir -p $(BUILD)/ci
	@date +%s > $(BUILD)/ci/start
	@$(MAKE) --no-print-directory -k $(addprefix ci-run-,$(CI_TARGETS)) || true
	@pass=0; fail=0; \
	echo "ci: target, result, wall and CPU seconds"; \
	for name in $(CI_TARGETS); do \
	  result=$$(cat $(BUILD)/ci/$$name.result 2>/dev/null || echo fail); \
	  read -r wall user system < $(BUILD)/ci/$$name.time 2>/dev/null || { wall=-; user=0; system=0; }; \
	  cpu=$$(awk -v u="$$user" -v s="$$system" 'BEGIN { printf "%.0f", u + s }'); \
	  printf 'ci:   %-24s %-4s %8s s wall %8s s CPU\n' "$$name" "$$result" "$$wall" "$$cpu"; \
	  if [ "$$result" = pass ]; then pass=$$((pass + 1)); \
	  else fail=$$((fail + 1)); echo "FAIL $$name"; fi; \
	done; \
	echo "ci: whole run $$(( $$(date +%s) - $$(cat $(BUILD)/ci/start) )) s wall"; \
	echo "ci: $$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

# Start the mutants after the unit tests and elab, so that their baselines reuse
# those builds instead of building them again, and their own builds find the
# objects of the unit builds in the compile cache
ci-run-mutants: $(addprefix ci-run-,$(filter-out test-top,$(filter test-% elab,$(CI_TARGETS))))

# Let the model self-test link the model's command-line build before the
# accuracy run starts, so that two targets never link it at the same time
ci-run-accuracy: $(if $(filter model-test,$(CI_TARGETS)),ci-run-model-test)

# Merge the coverage data after the tests that write it, without running them again
ci-run-coverage: $(addprefix ci-run-,$(filter test-%,$(CI_TARGETS)))
ci-run-coverage: export COVERAGE_TESTS :=

# Time each target with the shell keyword, which counts the CPU time of
# every child process as well
ci-run-%:
	@echo "ci: $* started"
	@TIMEFORMAT='%0R %U %S'; \
	{ time $(MAKE) --no-print-directory $* > $(BUILD)/ci/$*.log 2>&1; } 2> $(BUILD)/ci/$*.time \
	  && echo pass > $(BUILD)/ci/$*.result || echo fail > $(BUILD)/ci/$*.result
	@read -r wall user system < $(BUILD)/ci/$*.time; \
	echo "===== ci: $* $$(cat $(BUILD)/ci/$*.result) in $$wall s"
	@cat $(BUILD)/ci/$*.log

# Gate-level checks, read last because they use the testbench and case variables
include $(wildcard dv/gls/gls.mk)
