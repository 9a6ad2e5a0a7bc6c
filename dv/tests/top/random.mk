# Constrained-random top-level runs

# Seeds of the default build, and of the builds without three-frame mode, without
# the scratchpad and without the post option
RANDOM_SEEDS ?= 1 2 3
RANDOM_OTHER_SEEDS ?= 1 2

TOP_VARIANTS += no_post
TOP_PARAMS_no_post := -GSTAGES=32 -GLINE_W=960 -GCHAIN_W=960 -GSPAD_EN=1 -GPOST_EN=0 -GTRI_EN=1

RANDOM_TESTS := $(addprefix random_,$(RANDOM_SEEDS))
RANDOM_SMALL_TESTS := $(addprefix random_small_,$(RANDOM_OTHER_SEEDS))
TOP_TESTS_default += $(RANDOM_TESTS)
TOP_TESTS_no_tri += $(RANDOM_SMALL_TESTS)
TOP_TESTS_no_spad += $(RANDOM_SMALL_TESTS)
TOP_TESTS_no_post += $(RANDOM_SMALL_TESTS)

RANDOM_RUNS := $(addprefix default/,$(RANDOM_TESTS)) \
  $(foreach v,no_tri no_spad no_post,$(addprefix $(v)/,$(RANDOM_SMALL_TESTS)))

# Pictures with translation, zoom and rotation for every size the random jobs draw
# This fragment is read before the Makefile defines CASE_DIR and TB_DEPS, so
# prerequisites are named here in full
RANDOM_CASE_GEN := dv/tests/cases/gen_random_cases.py
RANDOM_CASE_DIR := $(TOP_DIR)/cases/random
RANDOM_TB_DEPS := $(wildcard dv/tb/*.sv dv/tb/*.svh dv/tests/top/*.sv dv/tests/top/*.svh formal/*/*_sva.sv)

$(RANDOM_CASE_DIR)/.done: $(RANDOM_CASE_GEN) dv/tests/cases/gen_cases.py
	@mkdir -p $(RANDOM_CASE_DIR)
	$(PYTHON) $(RANDOM_CASE_GEN) --out $(RANDOM_CASE_DIR)
	@touch $@

$(addprefix $(TOP_DIR)/,$(addsuffix .run,$(RANDOM_RUNS))): $(RANDOM_CASE_DIR)/.done
test-top: $(RANDOM_CASE_DIR)/.done

# Coverage build: covergroups and --coverage-user, kept apart from the test
# builds so that they stay fast. A failing run stops on a fatal error and writes no
# coverage data, so the coverage build is the one without the scratchpad, whose
# random runs pass.
COVER_DIR := $(BUILD)/top_cover
COVER_SEEDS ?= $(RANDOM_SEEDS)
COVER_VARIANT ?= no_spad

.PHONY: coverage-random

$(COVER_DIR)/obj/Vrtm_tb: $(RANDOM_TB_DEPS) $(RTM_MODEL_SRCS) rtl/rtm.f rtl/sva.f $(wildcard rtl/*.v rtl/*.vh rtl/*/*.v rtl/*/*.sv rtl/*/*.f) | check-rtl-lists
	@mkdir -p $(COVER_DIR)
	$(VERILATOR) --binary --timing --assert $(TB_WARN) -j $(VL_JOBS) \
	  --x-assign unique --x-initial unique --coverage-user +define+RTM_COVERAGE \
	  --top-module rtm_tb -Mdir $(COVER_DIR)/obj -o Vrtm_tb \
	  -Idv/tb -Idv/tests/top $(TOP_PARAMS_$(COVER_VARIANT)) \
	  -f rtl/rtm.f -f rtl/sva.f $(TB_SRCS) \
	  -CFLAGS "-O1 -I$(CURDIR)/dv/model -I$(CURDIR)/include" \
	  $(addprefix $(CURDIR)/,$(RTM_MODEL_SRCS))

coverage-random: $(COVER_DIR)/obj/Vrtm_tb $(TOP_DIR)/cases/.done $(RANDOM_CASE_DIR)/.done
	@rm -f $(COVER_DIR)/*.dat
	@for seed in $(COVER_SEEDS); do \
	  echo "coverage-random: seed $$seed"; \
	  timeout $(TOP_TIMEOUT) $(COVER_DIR)/obj/Vrtm_tb +TEST=random_$$seed +SEED=$(TOP_SEED) \
	    +CASES=$(CASE_DIR) +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED) \
	    +verilator+coverage+file+$(COVER_DIR)/random_$$seed.dat > $(COVER_DIR)/random_$$seed.log 2>&1 \
	    || echo "coverage-random: seed $$seed failed, see $(COVER_DIR)/random_$$seed.log"; \
	done
	@ls $(COVER_DIR)/random_*.dat > /dev/null 2>&1 || { echo "coverage-random: no run wrote coverage data"; exit 1; }
	verilator_coverage --write $(COVER_DIR)/merged.dat $(COVER_DIR)/random_*.dat
	@grep "^C '.*v_covergroup" $(COVER_DIR)/merged.dat | \
	  sed -E "s/^C '.*\x01h\x02([^\x01']*)[^ ]*' ([0-9]+)$$/\2 \1/" | sort -k2 > $(COVER_DIR)/bins.txt
	@echo "coverage-random: $$(awk '$$1 > 0' $(COVER_DIR)/bins.txt | wc -l) of $$(wc -l < $(COVER_DIR)/bins.txt) bins hit, list in $(COVER_DIR)/bins.txt"
	@awk '$$1 == 0 {print "coverage-random: bin not hit " $$2}' $(COVER_DIR)/bins.txt
