# Pass lengths against the nominal lengths of the deadline rule

# The sweep runs where every pass is seen at the port: the build without the
# scratchpad, and the striped build on levels 1 and 2
TOP_TESTS_no_spad += pass_lengths
TOP_TESTS_striped += pass_lengths
$(TOP_DIR)/no_spad/pass_lengths.run $(TOP_DIR)/striped/pass_lengths.run: $(TOP_DIR)/cases/.directed

# The layout-size build of one chain (spad32) times SOLVE0 over a whole level
# of 239 and 240 x 5 pixels, where the warp cache wait is not hidden. The
# striped build also times SOLVE at 239 x 5 in 10 stripes of 24 core columns.
TOP_TESTS_spad32 += pass_lengths
$(TOP_DIR)/spad32/pass_lengths.run: $(TOP_DIR)/cases/.directed

# Two chains of 28 columns give a pair of 32 and stripes of 16 core columns,
# the most stripes of any build: SOLVE at 120 x 4 in 8 stripes and at
# 239 x 5 in 15. It is the only build whose striped passes are divided and
# decided by the deadline rule.
TOP_VARIANTS += narrow_stripes
TOP_PARAMS_narrow_stripes := -GCHAINS=2 -GSTAGES=8 -GLINE_W=240 -GCHAIN_W=28 -GSPAD_EN=1 -GSPAD_KIB=32 -GPOST_EN=1 -GTRI_EN=1
TOP_TESTS_narrow_stripes := pass_lengths
$(TOP_DIR)/narrow_stripes/pass_lengths.run: $(TOP_DIR)/cases/.directed
