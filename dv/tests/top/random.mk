# Constrained-random top-level runs

# Seeds of the default build, and of the builds without three-frame mode, without
# the scratchpad and without the post option
RANDOM_SEEDS ?= 1 2 3
RANDOM_OTHER_SEEDS ?= 1 2

TOP_VARIANTS += no_post
TOP_PARAMS_no_post := -GCHAINS=2 -GSTAGES=32 -GLINE_W=960 -GCHAIN_W=512 -GSPAD_EN=1 -GPOST_EN=0 -GTRI_EN=1

RANDOM_TESTS := $(addprefix random_,$(RANDOM_SEEDS))
RANDOM_SMALL_TESTS := $(addprefix random_small_,$(RANDOM_OTHER_SEEDS))
TOP_TESTS_default += $(RANDOM_TESTS)
TOP_TESTS_no_tri += $(RANDOM_SMALL_TESTS)
TOP_TESTS_no_spad += $(RANDOM_SMALL_TESTS)
TOP_TESTS_no_post += $(RANDOM_SMALL_TESTS)

RANDOM_RUNS := $(addprefix default/,$(RANDOM_TESTS)) $(addprefix one_chain/,$(RANDOM_TESTS)) \
  $(foreach v,no_tri no_spad no_post,$(addprefix $(v)/,$(RANDOM_SMALL_TESTS)))

# Pictures with translation, zoom and rotation for every size the random jobs draw
# This fragment is read before the Makefile defines CASE_DIR, so prerequisites
# are named here in full
RANDOM_CASE_GEN := dv/tests/cases/gen_random_cases.py
RANDOM_CASE_DIR := $(TOP_DIR)/cases/random

$(RANDOM_CASE_DIR)/.done: $(RANDOM_CASE_GEN) dv/tests/cases/gen_cases.py
	@mkdir -p $(RANDOM_CASE_DIR)
	$(PYTHON) $(RANDOM_CASE_GEN) --out $(RANDOM_CASE_DIR)
	@touch $@

$(addprefix $(TOP_DIR)/,$(addsuffix .run,$(RANDOM_RUNS))): $(RANDOM_CASE_DIR)/.done
test-top: $(RANDOM_CASE_DIR)/.done
