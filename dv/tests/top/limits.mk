# Field limits: pictures as tall as SIZE.HEIGHT holds, and the engine time of
# jobs that their deadline ends after PYR

# Pictures of 4094 and 4095 rows on the smallest two-chain build and on the
# one-chain build, with the required memory model
TOP_TESTS_pair_limit += pyr_4095_rows
TOP_TESTS_one_chain += pyr_4095_rows
$(TOP_DIR)/pair_limit/pyr_4095_rows.run $(TOP_DIR)/one_chain/pyr_4095_rows.run: \
  $(TOP_DIR)/cases/.directed

# Jobs of one and two levels up to 32 x 32 with a budget of one cycle
TOP_TESTS_pair_limit += deadline_no_flow_cycles
$(TOP_DIR)/pair_limit/deadline_no_flow_cycles.run: $(TOP_DIR)/cases/.directed
