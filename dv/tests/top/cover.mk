# Directed top-level tests for cover points of the test plan

# AXI error responses on every channel, and deadline refusals of every pass
# kind. The refusals of FINAL at the coarse levels and of PROP need passes that
# outlast their nominal length, which the build without the scratchpad gives
# with slow memory, because its level 3 and 4 planes are in memory.
TOP_TESTS_default += cover_axi_errors
TOP_TESTS_no_spad += cover_deadline_final cover_deadline_prop cover_deadline_zero
