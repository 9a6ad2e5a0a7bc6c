# Two camera contexts: directed tests of the design review findings

TOP_TESTS_default += ctx_high_halted ctx_high_flood ctx_abort ctx_global_abort ctx_deadline \
  ctx_traffic_tri ctx_traffic_tri_level3
TOP_TESTS_no_spad += ctx_high_flood

# Two preemptions that both spill the level-3 image take a default three-frame
# job over 60 MB by the formulas of the specification (README known issues)
TOP_KNOWN_FAIL += default/ctx_traffic_tri_level3
