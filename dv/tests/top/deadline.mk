# Pass lengths against the nominal lengths of the deadline rule

# The sweep runs where every pass is seen at the port: the build without the
# scratchpad, and the striped build on levels 1 and 2
TOP_TESTS_no_spad += pass_lengths
TOP_TESTS_striped += pass_lengths
$(TOP_DIR)/no_spad/pass_lengths.run $(TOP_DIR)/striped/pass_lengths.run: $(TOP_DIR)/cases/.directed
