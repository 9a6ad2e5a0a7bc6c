# One-cycle resets from random power-up contents and in mid-traffic

# The pair-limit build (two chains of 8 stages, 32-pixel lines) is the
# smallest two-chain build that CI compiles. Each run draws its power-up
# contents from a seed of its own.
RESET_ONE_CYCLE_TESTS := reset_one_cycle_1 reset_one_cycle_2
TOP_TESTS_pair_limit += $(RESET_ONE_CYCLE_TESTS)
$(addprefix $(TOP_DIR)/pair_limit/,$(addsuffix .run,$(RESET_ONE_CYCLE_TESTS))): $(TOP_DIR)/cases/.directed
$(TOP_DIR)/pair_limit/reset_one_cycle_1.run: TOP_RUN_ARGS += +verilator+seed+$(TOP_SEED)1
$(TOP_DIR)/pair_limit/reset_one_cycle_2.run: TOP_RUN_ARGS += +verilator+seed+$(TOP_SEED)2
