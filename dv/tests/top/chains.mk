# Two solver chains: the one-chain build beside the two-chain default, the
# pair's width limit, and stripes divided between the chains

# One chain over the whole line, the default build before the second chain.
# It keeps the random, corner-case and full-size runs. This fragment is read
# before directed.mk and random.mk, so their folders are named in full.
TOP_VARIANTS += one_chain
TOP_PARAMS_one_chain := -GCHAINS=1 -GSTAGES=32 -GLINE_W=960 -GCHAIN_W=960 -GSPAD_EN=1 -GPOST_EN=1 -GTRI_EN=1
ONE_CHAIN_CORNERS := zero_gradient flow_off_image level_135_rows tri_early_stop_first_pass \
  tri_abort tri_reset_mid_pass spad_regions
TOP_TESTS_one_chain = $(RANDOM_TESTS) $(ONE_CHAIN_CORNERS)
$(addprefix $(TOP_DIR)/one_chain/,$(addsuffix .run,$(ONE_CHAIN_CORNERS))): $(TOP_DIR)/cases/.directed

# Directed tests of the default build: fused final passes whose chains lag
# by part of a row, reset and abort with both chains busy, the deadline
# sweep over full-width split passes with the required memory model, and
# preemption at every boundary of a job whose level 1 is split into ranges
# of unequal width
CHAIN_DEFAULT_TESTS := pair_final_lag pair_reset_abort pair_deadline
TOP_TESTS_default += $(CHAIN_DEFAULT_TESTS) pair_preempt_boundaries
$(addprefix $(TOP_DIR)/default/,$(addsuffix .run,$(CHAIN_DEFAULT_TESTS))): $(TOP_DIR)/cases/.directed
$(TOP_DIR)/default/pair_deadline.run: TOP_RUN_ARGS += +TIMEOUT=6000000
$(TOP_DIR)/default/pair_preempt_boundaries.run: TOP_RUN_ARGS += +TIMEOUT=12000000

# STAGES = 8 and CHAIN_W = 20 give a pair of 16 columns and no room for a
# stripe, so a level 1 of 16 columns runs and one of 17 is a size error
TOP_VARIANTS += pair_limit
TOP_PARAMS_pair_limit := -GCHAINS=2 -GSTAGES=8 -GLINE_W=32 -GCHAIN_W=20 -GSPAD_EN=1 -GPOST_EN=1 -GTRI_EN=1
TOP_TESTS_pair_limit := pair_limit
$(TOP_DIR)/pair_limit/pair_limit.run: $(TOP_DIR)/cases/.directed

# STAGES = 8 and CHAIN_W = 60: CHAIN_W - STAGES is not a multiple of 8, the
# pair takes 96 columns and stripes have 80 core columns, each divided at a cut
TOP_VARIANTS += chain_striped
TOP_PARAMS_chain_striped := -GCHAINS=2 -GSTAGES=8 -GLINE_W=960 -GCHAIN_W=60 -GSPAD_EN=1 -GPOST_EN=1 -GTRI_EN=1
TOP_TESTS_chain_striped := chain_stripe_vs_unstriped chain_stripe_levels pass_lengths
$(addprefix $(TOP_DIR)/chain_striped/,$(addsuffix .run,$(TOP_TESTS_chain_striped))): \
  $(TOP_DIR)/cases/.directed
$(TOP_DIR)/chain_striped/chain_stripe_vs_unstriped.run: $(MODEL_OUT)/rtm_model_run
$(TOP_DIR)/chain_striped/chain_stripe_vs_unstriped.run: TOP_RUN_ARGS += +MODEL_RUN=$(MODEL_OUT)/rtm_model_run

# The default job at full size on the one-chain build, outside CI, so that
# the README can give both builds' figures
.PHONY: target-default-one-chain

target-default-one-chain: $(TOP_DIR)/one_chain/obj/Vrtm_tb $(TOP_DIR)/cases/.full
	$(MAKE) --no-print-directory TOP_TIMEOUT=$(TARGET_TIMEOUT) TOP_RUN_ARGS=+TIMEOUT=15000000 \
	  $(TOP_DIR)/one_chain/target_default.run
	@tail -n 30 $(TOP_DIR)/one_chain/target_default.log
	@[ "$$(cat $(TOP_DIR)/one_chain/target_default.result)" = pass ]
