# Directed top-level tests: corner cases, column stripes, scratchpad and full-size runs

DIRECTED_CASE_GEN := dv/tests/cases/directed_cases.py

# Striped build: C = CHAIN_W - 2 * STAGES = 24 core columns a stripe
TOP_VARIANTS += striped
TOP_PARAMS_striped := -GSTAGES=8 -GLINE_W=960 -GCHAIN_W=40 -GSPAD_EN=1 -GPOST_EN=1 -GTRI_EN=1
TOP_TESTS_striped += stripe_levels stripe_early_stop stripe_deadline stripe_abort_reset \
  stripe_vs_unstriped stripe_spad

TOP_TESTS_default += zero_gradient flow_off_image level_135_rows tri_early_stop_first_pass \
  tri_abort tri_reset_mid_pass spad_regions
TOP_TESTS_no_spad += spad_regions

DIRECTED_RUNS := $(addprefix default/,zero_gradient flow_off_image level_135_rows \
  tri_early_stop_first_pass tri_abort tri_reset_mid_pass spad_regions) \
  no_spad/spad_regions $(addprefix striped/,$(TOP_TESTS_striped))

# Frames of the directed tests
$(TOP_DIR)/cases/.directed: $(DIRECTED_CASE_GEN)
	@mkdir -p $(TOP_DIR)/cases
	$(PYTHON) $(DIRECTED_CASE_GEN) --out $(TOP_DIR)/cases
	@touch $@

$(addprefix $(TOP_DIR)/,$(addsuffix .run,$(DIRECTED_RUNS))): $(TOP_DIR)/cases/.directed

# The striped flow is compared with the model of an unstriped build
$(TOP_DIR)/striped/stripe_vs_unstriped.run: $(MODEL_OUT)/rtm_model_run
$(TOP_DIR)/striped/stripe_vs_unstriped.run: TOP_RUN_ARGS += +MODEL_RUN=$(MODEL_OUT)/rtm_model_run

# Full-size runs, one at a time, outside CI. The stripe run has its own build
# with a 200-pixel chain, so that levels 1 to 3 are striped.
TOP_PARAMS_wide_stripes := -GSTAGES=8 -GLINE_W=960 -GCHAIN_W=200 -GSPAD_EN=1 -GPOST_EN=1 -GTRI_EN=1
FULL_RUN_ARGS := +TIMEOUT=16000000

.PHONY: target-three-frame target-deadline target-deadline-slow target-stripe-spad

define full_size_target
$(1): $(TOP_DIR)/$(2)/obj/Vrtm_tb $(TOP_DIR)/cases/.full
	$$(MAKE) --no-print-directory TOP_TIMEOUT=$$(TARGET_TIMEOUT) TOP_RUN_ARGS=$$(FULL_RUN_ARGS) \
	  $$(TOP_DIR)/$(2)/$(3).run
	@tail -n 30 $$(TOP_DIR)/$(2)/$(3).log
	@[ "$$$$(cat $$(TOP_DIR)/$(2)/$(3).result)" = pass ]
endef

$(eval $(call full_size_target,target-three-frame,default,target_three_frame))
$(eval $(call full_size_target,target-deadline,default,target_deadline))
$(eval $(call full_size_target,target-deadline-slow,default,target_deadline_slow))
$(eval $(call full_size_target,target-stripe-spad,wide_stripes,target_stripe_spad))
