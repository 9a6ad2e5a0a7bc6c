# Pass lengths against the nominal lengths of the deadline rule

# The sweep runs where every pass is seen at the port: the build without the
# scratchpad, and the striped build on levels 1 and 2
TOP_TESTS_no_spad += pass_lengths
TOP_TESTS_striped += pass_lengths
$(TOP_DIR)/no_spad/pass_lengths.run $(TOP_DIR)/striped/pass_lengths.run: $(TOP_DIR)/cases/.directed

# Known failures. With the required memory model, SOLVE0 below the coarsest
# level overruns its nominal length on levels narrower than about 40 pixels
# (no_spad), and GRAD and SOLVE on the narrow stripes of 163 x 25 overrun
# theirs (striped). The engine computes these lengths, so the test stays as it is.
TOP_KNOWN_FAIL += no_spad/pass_lengths striped/pass_lengths
